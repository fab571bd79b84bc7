# Alora-OHP

Alora-OHP is a SONET/SDH overhead processor and STS-1 cross-connect for
4 × STS-192/STM-64 or 1 × STS-768/STM-256 on a 128-bit line bus, written in
SystemVerilog for ASAP7 at 311.04 MHz. It terminates the section, line and
high-order path overhead of 768 STS-1 time slots, interprets and regenerates
their pointers, carries the payload from the receive clock to the transmit clock
through per-slot elastic stores, and switches it in a 768 × 768 time-slot
interchange. Each port runs SONET or SDH rules, chosen by a register.

```
 rx_data ─► aoh_rxfrm ─► aoh_rxline ─► aoh_hoptr ─┬─► aoh_hopoh ──┐
 (rx_clk)   A1/A2, B1,   B2, M1,       pointers,   │   B3, C2, G1, │
            J0, D1-D3    K1/K2, S1     SPE marks   │   H4, J1      ├─► aoh_bermon
                                                   │               │   PM, EXC/DEG
                                                   ├─► aoh_alarm ◄─┘
                                                   │   consequent actions,
                                                   │   drop bus, status channel, irq
                                                   ▼        │
                                                 aoh_es     │ rx_clk → tx_clk
                                          elastic stores    ▼
 tx_data ◄─ aoh_txoh ◄──── aoh_xc ◄──── aoh_ptrgen ◄── AIS-P, RDI, REI
 (tx_clk)   TOH, POH,    768 × 768     pointers,
            add bus,     TSI, SNCP     justification
            scrambler

 AXI4-Lite ─► aoh_csr: registers, register bridge to rx_clk, port configuration
```

`doc/interface.rst` specifies every port and register and is the reference for
the model and the tests. `doc/design_review.rst` records the faults found in
the plan and their fixes, and `doc/known-issues.rst` lists what is missing,
failing or weak.

## Features

- Framing at any byte offset in both line modes, OOF, LOF, LOS, descrambling,
  B1, J0 (1 or 16 bytes) with TIM, section DCC.
- B2 per STS-1, REI-L from M1 and M0, K1/K2, AIS-L, RDI-L and S1 with each
  standard's persistence, line DCC, E1, F1 and E2.
- Pointer interpretation of 768 slots with NDF, 8-of-10 or majority voting per
  port, AIS-P, LOP-P and the Telcordia LOP window with bit-error tolerant
  classification, concatenation from STS-3c to STS-768c in any mix with LOP-C
  and AIS-C.
- B3, C2 (UNEQ, PLM, PDI, VC-AIS), G1 (REI-P, RDI-P, ERDI-P), H4 and LOM, and
  J1 traces of 16 or 64 bytes with TIM for all 768 slots.
- One-second PM counters (N_EBC, F_EBC, N_DS, F_DS, PJC) with threshold
  crossing alerts, EXC/DEG and DEG(EB) with SF and SD.
- Per-slot state of the pointer interpreter, the path overhead unit and the
  PM unit in one 1R1W RAM a lane, read ahead of each slot's turn and written
  back, with a clearing sweep after reset.
- Elastic stores with exact fill levels, group recentering and member
  realignment, pointer generation with hysteresis and minimum spacing, AIS-P
  insertion.
- 768 × 768 cross-connect with hitless bank swap, bank copy and SNCP/UPSR
  selection on signal fail ahead of signal degrade.
- Transmit section, line and path overhead, add bus, DCC insertion and
  scrambling, with NDF on every source or mode change.
- Consequent-action matrix per standard, status channel with exact REI
  transfer, masked interrupt tree, AXI4-Lite registers with a register bridge.
- Low-order termination of one STS-48 lane chosen by register (`aoh_lo`):
  1,344 VT1.5 or 1,008 TU-12, V1V2 interpretation with the high-order pointer
  rules, V5 (BIP-2, REI-V, RFI-V, RDI-V, ERDI-V, signal label with UNEQ-V,
  PLM-V and VC-AIS), K4 extended signal label, J2 traces of 16 or 64 bytes with
  TIM-V, AIS-V and V5 marks on the drop bus. On the transmit side the add slots
  of the lane get VT structure with fixed VT pointers and NDF, generated V5, J2
  and K4, and AIS-V or unequipped per VT.

The default build carries `aoh_lo`, and `BUILD=nolo` leaves it out. With its
lanes disabled, which is the reset state, the two builds behave alike at every
port, except that the status channel of the alarm unit carries one VT record
more per sweep. VT defects reach the VT registers and interrupt of the alarm
unit and the VT counters of the PM unit, and the transmit side sends the REI-V,
RDI-V and ERDI-V of each VT.

## Release candidate

The block is a candidate for release 1.0. A release passes `make regress` on
one commit, with every feature listed above, no known data corruption or hang,
and every routed unit netlist proved equal to its RTL. Since the last full
regression the SNCP selector switches at the next row start, within one frame,
the random runs draw SNCP protection, the failing random run seed 212 is
mended, and seven faults found at the ports are mended (POH bytes after an
increment, path records after hold, REI-L with M0, VT placement at NDF, VT
table reads with the RAM macros, the justification spacing after a repaired
NDF and the PM seconds count after a transmit reset). The layout now bounds
the paths between the clocks and shares the port budgets of unit pairs with
logic on both sides. These are still open:

| Item | State |
| --- | --- |
| Regression | `make regress` has not been run on the present tree |
| Equivalence of `txoh` | Every part of the routed netlist of 7f20856 is proved except the submodule `aoh_txoh_path`, whose proof against its RTL gave no answer, so the check fails (`doc/known-issues.rst`, "Failing netlist checks") |
| Coverage | Every run passed, every unit at 90% or more and 89 of 89 cover points on the RTL of 024b551. The RTL of seven units, the model and the harness changed since, so `make coverage` must run again on the present tree and the check fails |
| Netlist checks | Done on 7f20856: every unit netlist passes `make netlist-reset` and the 8-frame top-level run of `make sim-netlist-all` (12 of 12) |

The figures of the last full checks are under "Layout of the units" and
"Measured results".

## Using it

You need Verilator 5, slang, Python 3, g++ or clang++ with llvm-profdata, and make, and the simulator and
synthesis tools named in `tools/README.rst`. `make model` also needs Rumur (`apt-get install rumur`).

```
make lint test elab          # lint every build, the per-landing tests, synthesis lint
make test BUILD=nolo         # top-level runs of the build without aoh_lo
make test BUILD=noxc         # top-level runs of the build without aoh_xc
make regress                 # every test, build and mutant, then the unit netlists and coverage (not in CI, before a release)
make mutants                 # one-line RTL faults against the unit tests
make synth                   # synthesis and timing of every unit (not in CI)
make synth-block             # the units and the whole block as one design (not in CI)
make pnr UNITS="csr rxfrm"   # place and route of units, and their table (not in CI)
make equiv UNITS="csr"       # routed unit netlists against the RTL (not in CI)
make test-units-macros       # unit testbenches of the units with RAM macros
make coverage                # line, branch and cover point coverage in Verilator (in make regress, not in CI)
make formal                  # proofs of the FIFO, reset crossing, register bridge, pointer machine, elastic store and cross-connect
make model                   # Murphi models of the planned LCAS protocol in Rumur (not in CI)
make netlist-reset           # each unit netlist from unknown flops out of reset (after make synth, not in CI)
make sim-netlist UNIT=rxfrm  # a short top-level run with one unit's netlist, synthesized first if needed (not in CI)
make sim-netlist-all         # the same run with each unit's netlist in turn (not in CI)
make test BUILD=macros       # short top-level run with the RAM macro models
build/aoh_sim --ports 4x192 --std sonet,sdh,sonet,sdh --frames 96 --ber 1e-3 --seed 11
```

`make test` runs the per-landing tests of every unit testbench in `dv/tb/`
and the top-level runs of `dv/tests/top.list` for the build, and
`make regress` adds the long tests of the `regress.list` files and then
`make coverage`. Coverage is not part of the per-landing CI, because its
19,937 CPU s do not fit the CI time on two cores. The harness of
the default build is `build/aoh_sim` (a link to `build/default/aoh_sim`). A top-level run prints per-port defects, PM
counters and the target figures, then PASS or FAIL against the reference model.
Runs listed in `dv/tests/known_failures.list` are reported as known failures
and do not fail the target. CI runs `bash .ci/run`.

`--scenario random` draws a whole run (standards, concatenation maps, SNCP
groups and a spaced list of events) from `--seed`, and prints its plan as a
scenario file so
that a failing seed can be replayed. `doc/verification.rst` describes the test
lists, the scenario files, the random runs and the test pool.

## Layout of the units

The block is about 1.6 million cells and 1,165 RAM macros after synthesis
(`make synth-block`), too large to place and route as one design on a shared
machine, so it is laid out unit by unit, as the requirements allow past 40,000
cells. `make pnr` takes the synthesis netlist of each unit through the stock
OpenROAD flow for ASAP7, each in its own folder `build/pnr/<unit>/`, and
prints a table of cells, area, utilization, setup and hold slack at the slow
(WC) and fast (BC) corners, router DRC count and unrouted nets. `UNITS`
selects the units and `NUM_CORES` the threads of each run (2 by default).
The settings are in `syn/pnr/`: one `config.mk` and one SDC serve every unit,
and the unit's clocks, port lists, RAM macros and floorplan figures are chosen
by its name. The RAM macros have all their signal pins on one long edge, and
the macro placer packed them 0.27 µm apart, where the router could not reach
the pins. The macros of `es`, `lo`, `xc` and `txoh` are therefore placed by
`syn/pnr/macro_columns.tcl`, which stacks them in pairs of columns, back to
back with the pins facing out, with a channel of at least 14 µm
(`MACRO_CHANNEL`) beside every pin edge. For `es` and `lo` the pairs are
packed from the left of the core, and for `xc` and `txoh` they are spread over
the core in a grid. The other units with macros use the macro placer.
`syn/pnr/pin_sides.tcl` spreads the wide buses of `xc` and `txoh` (selector
inputs, consequent actions and slot types) along the die edges, one stretch a
lane, because the pin placer gathered them in a few hundred micrometres of one
edge, where global routing could not carry them.
`make pnr` and `make equiv` take every unit of `syn/synth.cfg` unless
`UNITS` names some.

Both clocks run at 3,215 ps. Every port gets a minimum delay of 20 ps
(inputs) or 0 ps (outputs) and a maximum delay of a quarter of the period
(804 ps), except the ports that share a boundary budget. A register-to-register
path with logic on both sides of a unit boundary is timed only if the maximum
delays of its two ports add up to the period. Such a pair gets half the period
(1,608 ps) on each side, or three quarters (2,412 ps) on the side whose own
logic fits in a quarter less 100 ps while the other side keeps the quarter. A
port whose other side is a flop, with at most one gate, keeps the quarter. The
pairs and their reasons are listed as `SHARED_<unit>` in `syn/pnr/config.mk`,
from an audit of the synthesized units, and the synthesis SDCs carry the same
budgets. The paths between the two clocks, which are plesiochronous, are
bounded instead of cut: every bit that enters a two-flop synchronizer must
arrive within half a period (1,607.5 ps), and every other path between the
clocks within one period, both without clock latency, and hold is not checked
between the clocks. The crossing column gives the worst slack of these paths.
Resets are timed like any other input. A unit passes when every net is routed,
the router reports no DRC violation and no setup or hold slack is negative at
either corner. `make equiv` proves the routed netlist of each unit equal to
its RTL. The commands of the router and the checker, and how the table is
read from the flow's reports, are described in `tools/README.rst`.

Every unit was laid out, proved and checked from commit 7f20856, which holds
the RTL and settings of the present tree (the later commits change documents
and the netlist reset check's list of data outputs only). Every unit passes:
every net is routed, the router reports no DRC violation, no setup or hold
slack is negative at either corner, and the paths between the clocks meet
their bound. Cells leave out taps, fillers and decaps. The minutes are the
wall time of the layout on two cores, four layouts at a time, and of the
proof with the synthesis that `make equiv` runs first, three proofs at a time.
The proof of `txoh` is split into parts, and one of them, `aoh_txoh_path`
against its RTL, gave no answer, so that check fails (`doc/known-issues.rst`,
"Failing netlist checks").

| Unit | Cells | Macros | Area (µm²) | Utilization | Setup WC, BC (ps) | Hold WC, BC (ps) | Crossing (ps) | Layout (min) | Equivalence (min) |
| --- | ---: | ---: | ---: | ---: | --- | --- | ---: | ---: | ---: |
| `rxfrm` | 15,820 | 0 | 1,980 | 49% | +1,607.2, +2,020.7 | +11.9, +13.4 | - | 0.6 | 0.1 |
| `rxline` | 43,785 | 0 | 6,759 | 48% | +1,503.5, +1,956.2 | +17.8, +15.5 | - | 1.1 | 0.2 |
| `hoptr` | 77,548 | 32 | 17,224 | 49% | +1,180.4, +1,785.3 | +18.1, +13.7 | - | 1.8 | 0.5 |
| `hopoh` | 155,673 | 252 | 78,493 | 32% | +1,399.3, +2,021.0 | +18.9, +12.2 | - | 4.7 | 0.9 |
| `bermon` | 178,477 | 148 | 54,815 | 32% | +1,083.5, +1,746.0 | +10.4, +12.8 | - | 5.0 | 1.0 |
| `es` | 109,467 | 192 | 59,088 | 32% | +863.9, +1,251.0 | +28.4, +19.7 | +1,459.3 | 2.8 | 0.4 |
| `csr` | 15,110 | 0 | 1,907 | 35% | +522.0, +669.7 | +28.3, +16.3 | +1,453.1 | 0.6 | 0.1 |
| `alarm` | 333,468 | 33 | 49,361 | 50% | +185.1, +477.0 | +18.9, +16.9 | +992.7 | 8.2 | 1.9 |
| `ptrgen` | 269,972 | 0 | 37,143 | 49% | +658.6, +1,170.0 | +40.2, +18.2 | - | 5.1 | 2.1 |
| `xc` | 340,050 | 192 | 115,565 | 42% | +895.3, +1,609.9 | +39.7, +24.0 | - | 11.6 | 1.4 |
| `txoh` | 389,595 | 50 | 69,644 | 49% | +228.9, +528.4 | +29.6, +19.9 | - | 9.2 | no answer |
| `lo` | 219,960 | 840 | 218,806 | 32% | +201.5, +489.6 | +35.3, +12.3 | no path | 13.8 | 1.0 |

The worst setup paths at WC are `lo` from `in.qt` into its position stage,
`alarm` from `cfg_tx.ctype` straight through to `ca.ca`, a shared-budget port,
and `txoh` from `lo.own`, a shared-budget port, into its payload stage.

## Measured results

Figures were taken on an 8-core machine shared with other work, so wall times
are pessimistic and speeds are given per CPU second.

| Item | Result | Measured by |
| --- | --- | --- |
| Lint | Verilator `-Wall`, slang and the Verible format check clean on the default, `nolo` and `noxc` builds | `make lint` |
| Synthesis lint | no latch, loop, undriven or multiply driven net in any build | `make elab` |
| Unit testbenches | 10 testbenches, 316 tests: 194 in `make test` and 122 more in `make regress`. All 194 passed in the last CI run. They include the 13 tests of per-slot table hazards (`doc/verification.rst`, "Per-slot table hazards") and the tests of the mended port faults below. `make test-units-macros` now runs the `lo` testbench too, and every test of the seven units of `MACRO_UNITS` passed there (136 of 136) on the low-order change | `make test` in `bash .ci/run`, `make test-units-macros` |
| Target 1: BER 1e-3, 96 frames, 768 slots | 0 OOF, 0 LOP and 0 false pointer events on 4 × STS-192 over 96 frames (mixed standards, seed 11), which measures the target, with every one of 6,456 counter reads equal to the model (B1, B2, REI-L, B3, REI-P, PJE) and no mismatch among 57.8 million drop and 56.9 million transmit bytes. The 24-frame run of 1 × STS-768 (SDH, seed 12) checks that line mode under the same errors: 0 OOF, 0 LOP, 0 false pointer events and 6,168 counter reads equal | `make test` |
| Target 2: AIS-P and RDI within the table's bounds | `alt_ais_ptr`, `ndf_after_justification`, `ci_corrupt_192c`, `reset_rx` and `reset_tx` pass against the model in CI, and `lof_under_aisl` (one run with the events on a SONET and an SDH port), back in `make test`, passed in `make test-top`. `lof_alone` (LOF without AIS-L on a SONET and an SDH port, in `make regress`) passes when run alone. `directed_ptr`, `rx_dec_h3` and `ais_timing_sweep`, now in `make regress`, passed when run with the `aoh_hoptr` RAM move, and these figures of `ais_timing_sweep` come from its run before the move: 548 LOP-P declarations, 537 of them within 400 cycles of the transmit H1 of the output head that carries them, reach every offset from 0 to 399 cycles before it, every one with all-ones H1H2 at the first or second H1 (at the first from 139 cycles before it) and the first all-ones byte at most 1.33 µs after declaration | `make test`, `make regress` |
| Target 3: ±100 ppm, 256 frames | +100,−100 ppm (seed 13): no slip, 28,224 transmit decrements, every one of 768 heads within one justification of the model's ideal store (27,456 sent against 27,648), and the run passes. −100,+100 ppm (seed 14): no slip, 29,952 transmit increments, and the 768 tracked heads sent exactly the 29,184 justifications of the ideal store | `make test` |
| Path overhead defects | `path_defects` (36 frames, seed 51), back in `make test`, passed in `make test-top`: PLM-P, PDI-P, VC-AIS, UNEQ-P, RDI-P, ERDI-P and LOM on SONET and SDH ports, with every path status, alarm state and event read, the drop AIS and the transmit G1 codes of add slots equal to the model. The 103-frame run (seed 52), last run before the per-slot RAM move, also raises and clears TIM-P and `TRACE_STABLE` on a 16-byte trace of a SONET and an SDH port and passes, with 5,928 path status, alarm state and event reads, 669 transmit G1 codes and 181 accepted trace bytes equal to the model | `make test-top`, `make regress` |
| Target 2 for VT and TU: AIS-V within the table's bounds | `lo_vt15` (VT1.5, seed 61) and `lo_tu12` (TU-12, seed 62), now in `make regress`, passed against the model in their last runs, with every drop byte of the lane, its AIS-V and V5 marks and the region 9 tables compared. The first AIS-V drop byte came at most 4.5 µs (VT1.5, 29 onsets) and 3.7 µs (TU-12, 2 onsets) after the record that declared it, against 500 µs and 1,000 µs. With `--lo-alarm` (seed 63 in CI, seed 64 in `make regress`) the same scenarios pass with `VT_STATE`, `VT_EBC` and the transmit V5 and K4 of the lane compared | `make test`, `make regress` |
| SNCP, bank copy and add groups | The selector acts once per row. `sncp_sf` (AIS-P and LOP-P, both inputs failed, a switch on a swap boundary), `sncp_sd_hold` (EXC and DEG with hold-off, wait-to-restore and revertive return), `sncp_snapshot` and `sncp_group` (STS-3c and STS-12c groups, in `make regress`) pass against the model. In these runs the bank copy, the writes refused during a copy or a pending swap, the map reads and the STS-3c add group set by its head alone agreed with the model. `sncp_snapshot` places AIS-P declarations on both sides of the row 3 snapshot on every port, and its 192 switches came at most 4,508 cycles after the input's H2, inside the required 38,880 cycles (125 µs). Random runs draw SNCP groups with defects on both sources | `make test`, `make regress` |
| Faults found at the ports | Each has a run of `make test` that failed on the RTL before its mend and passes now. `poh_inc_hold` (seed 91): `REI_COUNT` 15 on every head after an increment from offsets 695, 782 and 608 (17 and 12 before), and `PATH_N_EBC` 2 after a hold that hides J1 and B3 of one SPE (3 before). `m0_pm_reset` (seed 92): {M0, M1} of 336 and 1,144 with `M0_EN` on 4 × STS-192 (255 before), and `PM_SECONDS` 0 after a transmit reset under a high `pm_strobe` (1 before). `spacing_swap` (seed 81): no output head justifies within 3 frames of the NDF of a map swap, a selector switch or a mode change (42 violations before). `lo_ndf_v2` (seed 65): V5 placed from the V2 of a VT NDF, with `VT_EBC` 0 (521 mismatches before). The `macros` run (`make regress`) reads `VT_CFG` and `TX_VT_CFG` back (24 wrong words before). The unit tests `hopoh/justify_poh`, `hopoh/hold_spe`, `alarm/rei_l_clip`, `csr/pm_reset`, `esgen/swap_spacing`, `lo/cfg_tables` (macro build) and `lo/ndf_v2` failed on the old RTL too | `make test`, `make regress` |
| Per-slot tables at the top level | The M1 to M4 runs of the design review pass against the model: B3 and REI-P of STS-48c and STS-3c groups at 1e-3 (seeds 71 and 72) and every B3 count 0 without errors (seed 73), a map restart with configuration and counts read before and after (`map_restart`), a change of group types on a running SONET and SDH port with the map rewritten for the same frame boundary (`map_regroup`, seed 91) or two frames from the line in either order (`map_regroup_lag`, seed 92), and on 1 × STS-768 (`map_regroup_768`, seed 93), all three passed in `make test-top` with their lines of `dv/tests/regress.list` (174, 219 and 191 CPU s), every register's reset value after each reset (`reset_values`, 49,194 values), path records across a PM edge (`pm_straddle`), SNCP on EXC and DEG with `PATH_STATE` and `TCA_SUMMARY` (`sncp_sd_tca`), and PJE reads that meet their update (`pje_read_update`). Seed 73 runs in CI, the others in `make regress` | `make test`, `make regress` |
| Random runs with cross-connect swaps | Random runs draw two to four bank swaps to other sources with multicast and protect mode, and the model follows the map. Seed 41 passes in CI, seed 42 in `make regress`, and 43 to 47 and 101 to 105 passed when run by hand. Seeds 102 to 104 first failed on a fault of the harness's payload trackers (zero bytes of unequipped groups, and a silent jump before a slot settled), which the scenarios `uneq_192c` and `jump_unsettled` of `make regress` now hold | `make test`, `make regress` |
| Line and branch coverage | 98.6% of the lines and 98.1% of the branches of the RTL, every unit at 90% or more, and all 89 cover points of the test plan hit. Per unit, lines and branches: `alarm` 98.5% and 97.1%, `bermon` 95.9% and 95.9%, `common` 99.6% and 100%, `csr` 97.4% and 99.0%, `es` 98.5% and 94.8%, `hopoh` 99.3% and 100%, `hoptr` 98.7% and 98.5%, `lo` 99.5% and 98.6%, `ptrgen` 100% and 97.8%, `rxfrm` 100% and 98.2%, `rxline` 97.2% and 98.6%, `txoh` 97.7% and 99.5%, `xc` 100% and 95.7%. Every run and test of the lists passed: 7 top-level runs and 119 unit tests of 10 testbenches. Run in parts (`COV_PARTS`) with three jobs on the RTL of 024b551: 1,354 CPU s of unit builds and 18,583 CPU s of runs on a shared machine, not in CI. The check fails, because the `txoh` and SNCP model change of 02c8548 was merged after the `txoh` and `top` parts ran (Known issues, "Coverage below target") | `make coverage` |
| Layout of the units | All twelve units pass at both corners with every net routed, no router DRC violation and the bound between the clocks met, laid out from 7f20856. The worst setup slack is +185.1 ps at WC (`alarm`), the worst hold slack +10.4 ps (`bermon` at WC), and the worst crossing slack +992.7 ps (`alarm`). Each unit took 0.6 to 13.8 minutes on two cores (table under "Layout of the units") | `make pnr` |
| Equivalence of the routed unit netlists | The routed netlists of eleven units of 7f20856 are proved equal to their RTL, with every RAM macro compared at its pins, in 0.1 to 2.1 minutes each with the synthesis it runs first. The routed `txoh` netlist is proved equal to its synthesized netlist register by register (0.2 minutes), and the top of that netlist with its submodules as boxes, `aoh_txoh_regs`, `aoh_txoh_trace` and `aoh_txoh_line` are proved equal to their RTL. The proof of `aoh_txoh_path` gave no answer after 11.4 minutes at 11.7 GB, so the `txoh` check fails | `make equiv` |
| Synthesis of the whole block | Synthesized as one design: 1,653,600 cells, 410,319 flops, 1,739 macros (1,499 `fakeregfile_64x64` and 240 `fakeram7_256x32`, 8.11 Mbit), 649,244 µm², in 22.0 minutes on two threads. The layout estimate meets the clock with 6 ps to spare (one figure for the design), and the slack before repair is −5,331 ps on `rx_clk` (`aoh_lo`) and −10,723 ps on `tx_clk` (`aoh_es`). The sum of the units is 1,662,934 cells, 410,980 flops, 1,739 macros and 650,843 µm², and every unit meets the clock by the layout estimate, with 4 ps (`txoh`) to 848 ps (`csr`) to spare. The synthesis before the per-slot RAM move gave 2,550,489 cells and 701,702 flops as the sum of the units | `make synth-block` |
| Synthesis of `aoh_lo` | 80,436 cells, 10,387 flops, 840 `fakeregfile_64x64` macros (3.44 Mbit), 201,363 µm². Worst setup slack by the layout estimate +50 ps. Before repair −7,286 ps on `rx_clk` and −3,781 ps on `tx_clk` | `make synth` |
| Per-slot state in RAM | `aoh_hoptr` 354,188 → 64,862 cells, 100,353 → 14,826 flops, 0 → 32 macros, 50,930 → 15,755 µm², +19 → +36 ps by the layout estimate. `aoh_hopoh` 449,257 → 115,002 cells, 135,203 → 27,278 flops, 102 → 150 macros, 93,565 → 54,038 µm², +39 → +22 ps. `aoh_bermon` 434,612 → 141,858 cells, 121,275 → 23,973 flops, 76 → 108 macros, 81,149 → 43,392 µm², +16 → +20 ps. Each run synthesized the one unit before and after its move; the unit tests of the three units pass in the default and the macro build. Since every deep table is tiled from the 64-word register file, the three units hold 32, 252 and 148 macros | `make synth UNITS=UNIT`, `make test-units-macros` |
| Formal proofs | `afifo` (lost, duplicated or reordered words, overrun, leaving bound) in full and under resets of either side through the reset crossing (no word of an earlier reset read) to 40 steps on two clocks and 60 cycles on one clock, `ptr_fsm` (LOP from alternating AIS and normal pointers, NDF after a justification) in full, `rst_xing` (other half at rest since the last reset before either half is released, no request taking an earlier acknowledge, release within 16 and 18 cycles of a lone reset and 27 and 28 of a repeated one) in full on one clock, the release and request checks to 40 steps on two clocks and the 2- and 3-edge bounds in full on two clocks, with up to three edges of one clock between edges of the other, `csr` (one response per access within 37 cycles, SLVERR in receive reset, no late answer taken) to 80 cycles on one clock, every cover reached: 20 passed, 0 failed in 238.0 CPU s with the `es` and `xc` sets | `make formal` |
| LCAS protocol models | The handshake of one LCAS VCG (three members, one add and one remove outstanding, errored packets and `PACKET_ERR`, late and lost returns, a member failure, a receive reset) passes with 151,461 states in 28 to 39 s on two threads, and the sink entry pipeline with 61,710 states in about 1 s. LCAS is specified but not built, so no test covers it yet | `make model` |
| Mutants | 31 rows in `dv/mutants/mutants.tsv`, deliberate test bugs applied to a copy of the sources: 30 drawn rows and row 37, a fault reported from outside. The per-slot RAM move removed the lines of rows 6, 8, 10, 12 and 26, and rows 32 to 36 were drawn in their place with the table's draw. Each row is killed by the unit test its row names, or is row 22, proved equivalent by its eqy proof, or row 3, waived with its reason. Row 36 survived every hoptr test and is killed by the new test `hoptr/h1_in_sweep/1` Rows 20, 23, 24, 25, 27, 30 and 33 follow their lines, which the mended RTL moved. All 31 rows passed in the last CI. Row 37 negates the write condition of the four control registers of the alarm unit, so that a read clears the register it reads. It passed all 26 earlier alarm unit tests when run on the copy, and is killed by the new unit test `alarm/ctrl_regs/52` and, at the ports of `aoh_top`, by the new run `alarm_ctrl_read` (seed 93), which reads each of them back twice after writing it and checks the AIS-P that the written `CA_ENABLE` gives after those reads (`doc/verification.rst`, "Scenario runs") | `make mutants`, `make test` in `bash .ci/run` |
| Unit test, proof and mutant CPU time | 805 CPU s for the 194 unit tests of `make test`, 285 CPU s for `make formal` and 159 CPU s for the 31 mutants in the last CI run. Each mutant runs the one test its row names and elaborates the design in slang before it | `bash .ci/run` |
| Harness speed | In the last CI, with the compiler profile, the 256-frame runs ran at 23,768 and 23,022 receive cycles per CPU second (seeds 13 and 14) and the 96-frame run at 22,234 (seed 11), with eight jobs beside each other and four layouts on the same machine. The plain build ran at 6,867 to 8,538 receive cycles per CPU second in `make speed` on one core (`doc/verification.rst`, "Test levels") | `bash .ci/run`, `make speed` |
| Regression | On commit `effbcbf` with five jobs: 381 of 381 jobs passed (every unit test of both lists, every top-level run of `top.list` and `regress.list` in the default, `nolo`, `noxc` and macro builds, `make formal`, lint, synthesis lint and the 30 mutants), in 3,779 s of wall time and 19,423 CPU seconds. Random seed 212 was added to `regress.list` as a known failure after that run, and passes since a fault of the drop tracker and one of the model were mended (`doc/verification.rst`, "Random runs"). An earlier run on `cd746bd` with four jobs passed 365 of 365 | `make regress JOBS=5` |
| CI | 255 passed, 0 failed, no known failures, in 515 s of wall time and 3,881 s of CPU time in one pool of 8 jobs on a clean clone of `e3347d9` with an empty home folder. The pool's replay on two slots gave 1,941 s (32 minutes), against the 80-minute limit. The commits after it move the irq set-up and the `CA_ENABLE` defect draw of the alarm unit tests into shared tasks and correct texts; the whole alarm list (27 tests) and mutant rows 15 to 17 and 37 were run again on them and pass or are killed | `bash .ci/run` |

## Repository layout

| Folder | Contents |
| --- | --- |
| `rtl/` | Package, interfaces, common wrappers, one folder per unit, top level, and the file lists `aoh.f`, `aoh_nolo.f`, `aoh_noxc.f`; `rtl/lo/gen_vt_map.py` generates the VT position table `rtl/lo/aoh_lo_vt_map.sv` |
| `dv/tb/` | Unit testbenches, each with its `tests.list` and `regress.list` |
| `dv/checkers/` | Assertion checkers bound to the units |
| `dv/harness/`, `dv/model/` | Top-level C++ harness and transaction-level reference model (`build/<build>/aoh_sim`) |
| `dv/tests/` | Top-level test lists (`top.list`, `regress.list`), scenario cases and the list of known failures |
| `dv/mutants/` | Mutant table and its script |
| `dv/formal/` | Proof sets, one folder each, and their runner |
| `dv/protocol/` | Murphi models of link protocols, one folder each, and their runner |
| `dv/netlist/` | Netlist reset check and the top-level build with a unit netlist |
| `dv/coverage/` | Coverage script, run lists, cover points and exclusions |
| `doc/` | Specification, verification, design review, known issues |
| `syn/` | Constraints of the block and of each unit, and the synthesis settings; `syn/pnr/` holds the layout settings and SDC shared by the units |
| `dv/macros/` | Simulation models of the ASAP7 RAM macros |
| `include/` | Register header for software |
| `tools/` | Tool commands and versions |

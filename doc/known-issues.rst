Known issues
============

Each line is a failing test, a missed target, a feature that is not built yet or
a known weakness, with its reason. A failing test listed here is also named in
``dv/tests/known_failures.list``, so it stays in the suite without failing CI.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Reason
   * - ``make coverage`` in CI
     - ``make coverage`` measures line, branch and cover point coverage in
       Verilator (Verification, "Coverage"), and ``make regress`` runs it.
       It is not part of ``bash .ci/run``, because it does not fit the CI
       time on two cores. Its last run took 19,937 CPU s of unit builds and
       runs, about 2.8 hours on two idle cores, which is more than the
       44 minutes left of the 80-minute limit beside the two-slot replay of CI.
   * - Synthesis of the whole block as one design in ``make synth``
     - ``make synth`` synthesizes each unit apart and gives the block the sums
       of the units and the worst path of each clock among them. It reads the
       block SDC against the linked top only. The whole block is synthesized
       as one design by ``make synth-block``, because it takes about
       22 minutes and 5 GB on two threads more. Its layout estimate gives one
       slack for the whole design, not one per clock. The reset crossing and
       the two absent-region stubs of ``aoh_top`` are in no unit's figures.
   * - Virtual concatenation (``aoh_vcat``)
     - The unit is specified in the interface specification (section
       "Virtual concatenation (aoh_vcat)"), with its VCG drop and add buses
       and its registers in regions 6 and 13, but it has no RTL, no model and
       no test yet. No build has its ports, ``BUILD=novcat`` does not exist
       yet, and ``include/aoh_regs.h`` does not hold its registers. Design
       review cases V3, V4, W1 to W3, W6 and W10 to W12 stay open until it is
       built.
   * - LCAS
     - Specified in the vcat section ("LCAS (planned)") and checked in two
       Murphi models by ``make model`` (Verification, "LCAS protocol
       models"), but not built. It has no RTL, no reference model and
       no test, and the vcat section still sends the LCAS fields of H4 as
       constants. The tests L1 to L24, P1 and P2 that the models gave are to
       be added with the RTL. Design review cases V1, V2, V5 and W4 to W9 stay
       open until it is built.

Coverage below target
---------------------

The requirement is 90% of the lines and of the branches of every unit. The
last ``make coverage`` (Verification, "Coverage") passed every run and test,
measured every unit at 90% or more with no line excluded and hit all 89 cover
points, but it did not meet the target. Its data come from the RTL and
harness of 024b551, and the RTL of ``hopoh``, ``lo``, ``ptrgen``, ``xc``,
``txoh``, ``alarm`` and ``csr``, the model and the harness have changed since,
so the merge fails on those parts. The whole of ``make coverage`` must be run
again on the present tree, which took 19,937 CPU s last time, and it was not
run. Most branches that no run reaches are the saturation arms of
counters, which the hardware reaches, so they stay counted.

Cover points
------------

The last ``make coverage`` hit all 89 points of the test plan (Verification,
"Cover points") and missed none, so ``dv/coverage/misses.list`` holds no
entry. Among them are the points that the run before had missed
(``top_lof``, ``top_tim_p``, ``hoptr_lop_p``, ``hoptr_lop_ndf``,
``hoptr_ais_c``, ``hoptr_lop_c``, ``pm_exc_line`` and ``ptrgen_ais``). The
test plan has one gap that is not a point of the list:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Gap
     - Reason
   * - SNCP switch causes at the top level
     - The harness counts no selector switch by its defect (AIS-P, LOP-P, port
       failure, EXC, DEG), because the model keeps its switch decisions to
       itself. The causes are counted per condition in ``dv/tb/xc``.

Layout
------

``make pnr`` lays out every unit of ``syn/synth.cfg`` apart on two cores
(``NUM_CORES=2``). On 7f20856 all twelve pass at both corners with every net
routed, no router DRC violation and the bound between the clocks met (README,
"Layout of the units"). The tightest are ``alarm`` (+185.1 ps at WC, from
``cfg_tx.ctype`` straight through to the shared-budget port ``ca.ca``), ``lo``
(+201.5 ps) and ``txoh`` (+228.9 ps, from the shared-budget port ``lo.own``).
Before the add-bus share of ``txoh`` and ``lo`` was registered, ``txoh``
passed with +130.9 ps on a path into ``lo.pre_j1`` that the quarter budgets of
both units left untimed across the boundary.

Failing unit tests
------------------

No unit test fails.

Failing top-level runs
----------------------

No top-level run fails.

Failing mutant rows
-------------------

No mutant row fails.

Failing netlist checks
----------------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - Case
   * - ``make equiv UNITS=txoh``
     - The routed ``txoh`` netlist is not proved equal to its RTL. Synthesis
       of ``txoh`` keeps the RTL names of its registers, merges or drops none
       of them, and keeps the borders of ``aoh_txoh_regs``,
       ``aoh_txoh_trace``, ``aoh_txoh_path`` and ``aoh_txoh_line``, so that
       the proof is split into parts. On the layout of 7f20856 all parts but
       one pass, and a part that gives no answer fails the check.

       .. list-table::
          :header-rows: 1

          * - Part
            - Result
          * - Routed against synthesized netlist, register by register
            - Proved in 0.2 minutes, 1.4 GB
          * - Top with the four submodules as boxes
            - Proved in under 0.1 minutes, 0.2 GB
          * - ``aoh_txoh_regs``
            - Proved in 0.5 minutes, 1.4 GB
          * - ``aoh_txoh_line``
            - Proved in 0.2 minutes, 0.6 GB
          * - ``aoh_txoh_trace``
            - Proved in 0.6 minutes, 1.6 GB, without a reset
          * - ``aoh_txoh_path``
            - No answer after 11.4 minutes, at 11.7 GB

       Earlier layouts gave the same result for ``aoh_txoh_path`` (out of a
       9 GB cap after 7.8 minutes with the reset held, and out of time with
       the flat netlist after 45 and 59 minutes). ``aoh_txoh_path`` holds the
       request decode and the per-lane tables of 48 entries, whose reads by a
       six-bit round can pass their end in the RTL, where the reference of
       the check holds an unknown value. Splitting it into smaller modules,
       for example one module a lane, or bounding the index was not tried.

Every other routed unit netlist of 7f20856 is proved equal to its RTL, every
unit netlist of synthesis passes ``make netlist-reset``, and the 8-frame
top-level run with each of the twelve unit netlists passes
(``make sim-netlist-all``). The netlist checks are not part of CI, and the
top-level runs with the netlists are the last step of ``make regress``.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - The ``irq`` output in the top-level runs
     - The model takes no part of ``irq``, so no top-level run compares it,
       and only ``alarm_ctrl_read`` writes ``IRQ_CTRL.EN``. It is checked
       in the alarm unit tests ``events`` and ``ctrl_regs`` only. The
       register reads of ``alarm_ctrl_read`` show at the ports of ``aoh_top``
       a fault that clears ``IRQ_CTRL``, but a fault in the path from the
       event bits to ``irq`` would pass every top-level run.
   * - Length of the netlist step of ``make regress``
     - The twelve netlist runs of ``make sim-netlist-all`` took 32 minutes one
       after the other on 7f20856, 1.4 to 4.7 minutes each with synthesis and
       build, and their 8-frame runs 68 to 238 CPU s.
   * - Checkers of a replaced unit
     - The checkers that bind into the modules of the unit that runs as a
       netlist are left out of its build, so a netlist run checks that unit
       only at its ports, against the model.
   * - Transmit payload tracker at an SNCP switch inside a LOS frame
     - A draft of ``sncp_los_revert`` in which the selector switched at the
       start of LOS, in mid-frame on the working input, failed the harness's
       transmit payload tracker (644 wrong bytes from slot 0 in frame 9),
       while the model passed it with either SNCP model. The draft was not
       kept and the case was not traced, so whether the tracker or the block
       is at fault is not known.
   * - B3 at the start of LOS
     - LOS holds the downstream units from the output word that starts in the
       first line word with LOS (receive framer, "LOS and hold"). Where a
       port's frames do not start at the first byte of its lanes, the bytes of
       that line word which complete the output word before are processed as
       received, so a B3 byte among them is compared with the zeroed line byte
       and can count up to eight errors. ``los_b3`` shows three slots counting
       3 to 5 errors at one LOS onset. A real line gives such a byte before its
       LOS is detected, so the count is that of any LOS, but the block could
       hold the whole output word instead.
   * - Change shown only by an errored LCAS packet (planned)
     - An errored packet keeps the member's previous accepted values, and the
       control period is skipped only when the member was in ADD or DNU, its
       previous packet was errored too, or another member's packet shows a
       change (vcat section, "LCAS sink"). Two changes show on no member that
       has not failed: the far source sets the member with the errored packet
       to DNU, or removes it while the member below is in DNU or every member
       that the removal renumbers has failed. The VCG then delivers one
       control period (2 ms) with its previous members, as a G.7042 sink does.
       The next accepted packet corrects it.
   * - LCAS toggle that acknowledges no change (planned)
     - After a receive reset the sink toggles RS-Ack once its members'
       packets are accepted, whether the far source has a change outstanding
       or not, and an entry that you enable while its far member is in use
       does the same. A member that has failed through that toggle is still
       at none seen, so its first accepted packet gives one more toggle when
       it comes back. A far source that applies a change while such a toggle
       is on its way takes it as the acknowledge of that change and reads
       MST under the old numbering. A receive reset that comes before the far
       source has seen the sink's latest toggle can also cancel it, because
       the far source may miss the level between the two toggles, and it then
       waits with FOP until you clear ``TX_VCG_CFG.LCAS``. The sink cannot
       tell these cases apart, and the handshake model leaves them out
       (Verification, "LCAS protocol models").
   * - LCAS removal with two failed members (planned)
     - When you remove the last member of an LCAS VCG while the member below
       it is in DNU and has failed at the far sink as well, the far sink sees
       no change and makes no RS-Ack toggle. The source then waits with FOP
       and applies no other change until one of the two members recovers, or
       until you clear ``TX_VCG_CFG.LCAS``. ``PACKET_ERR`` makes two failed
       members more likely, because a stuck H4 bit can hold a member failed
       for a long time. With two members failed, the sink can also leave the
       SQ of a failed member in ADD unchanged at a toggle, so its first packet
       counts the acknowledged change again and gives a second toggle, which
       cancels the first when the far source misses the return packet between
       them. The handshake model has one member failed at a time,
       ``PACKET_ERR`` included, and does not reach these cases.
   * - Reach of the LCAS models
     - The models of ``make model`` are small: one VCG of three members, at
       most two commands, one member failure, three errored packets and one
       receive reset per run, a time-out of 3 control periods, and no GID, MST
       cycle, mailbox sweep or differential delay. What they leave out is
       listed in Verification, "LCAS protocol models".
   * - Start-up LOF count of the model
     - Before the first alignment the model places the framer's check words
       on line word 46 after the release of reset, which follows the aligner's
       two-cycle input delay and the harness's reset timing, and it counts a
       confirming word that falls on such a check word once. No run has put a
       confirming word within one line word of a check word, so that case of
       the model is not exercised.
   * - Reach of the netlist checks
     - The reset check of the unit netlists runs with idle inputs only, so it
       shows that reset brings every control output to a known value, not
       that traffic keeps it known. Fields that a valid, a request or a
       command qualifies are not checked (``dv/netlist/data_outputs.txt``).
       The top-level run with a netlist is built with the two-state options
       of the Verilator harness, so it checks the function of the netlist and
       not its unknown values, and it runs without the checkers of the
       replaced unit. The whole block's
       netlist is not simulated.
   * - Release after a repeated reset of one domain
     - A reset that comes while the request of an earlier reset is still up
       waits for that handshake to close, so the release table under "Resets"
       gives 27 and 28 cycles after a repeated reset, against 16 and 18 after
       a lone one. ``make formal`` proves the table with both domains on one
       clock only (``rst_xing`` set, ``time`` task). On two clocks the figures
       are checked only by ``aoh_rst_xing_chk`` in simulation, counted in
       edges of each clock, and the checker holds 28 for both halves after a
       repeated reset.
   * - Bounded proofs of the register bridge and of the FIFO under resets
     - ``make formal`` proves the ``csr`` set to 80 cycles and the FIFO under
       resets to 40 steps on two clocks (``reset``) and to 60 cycles on one
       clock (``reset_one``), not in full. The PDR engine had not finished the
       ``csr`` set after about 3 minutes, nor the ``reset`` task in 3 minutes
       or the ``reset_one`` task in 90 seconds. k-induction did not close the
       two-clock sets either, because its traces start from free values of the
       inputs sampled at the clock edges. Since a new request of the reset
       crossing waits for the earlier handshake, the 40 steps of ``reset``
       reach no read after a reset that follows the start-up reset, and only
       ``reset_one`` reaches such reads. The bridge proof runs both domains from
       one clock, so it takes the clocks in phase only, and within its depth it
       reaches no late answer whose tag differs from the open request. A late
       unit answer that the receive side drops after a crossing reset is
       reached.
   * - Reset crossing at unequal clock rates
     - ``make formal`` proves the release and request checks of the
       ``rst_xing`` set with both domains on one clock, because on two clocks
       they do not fit the budget of ``make formal``. With at most three edges
       of one clock between two edges of the other, a run by hand of the
       release checks alone passed in 224.6 CPU seconds, with each reset held
       only for the first three edges of its own clock, and a run of the
       release and request checks together was stopped unfinished after about
       5 minutes. In ``make formal`` only the 3-edge bound is proved on two
       clocks, and the release and request checks are bounded there to 40
       steps (``bmc`` task). The FIFO reset task passes its 40 steps
       with up to four and six edges as well (runs by hand), but those steps
       reach no read after a later reset. The specified 311.04 MHz clocks give
       at most two edges.
   * - Consequent-action entries marked "?" in the behavior table
     - The SONET actions for UNEQ-P and TIM-P (ERDI connectivity and no AIS by
       default), PLM-P giving AIS on both standards, and VC-AIS as a server
       defect are readings of the table and of G.783 and GR-253 that were not
       checked against the standards' own text. ``CA_ENABLE`` in region 1
       makes the optional ones selectable.
   * - M0 and M1 positions on SDH ports
     - M1 is taken from STS-1 #3 and M0 from STS-1 #4 on both standards. The
       SDH positions were not checked against G.707.
   * - J1 traces at the top level
     - TIM-P and ``TRACE_STABLE`` are raised and cleared on the 16-byte format
       only, on one SDH port and on one SONET port set to that format
       (``path_defects``, 103 frames). Three whole 64-byte messages take at least
       192 frames, so on that format the top level checks only the capture of one
       message and ``TRACE_STABLE`` staying clear, and TIM is left to the hopoh
       unit test ``trace64``. The hopoh section does not say whether an LF
       that aligns a 64-byte trace at an unexpected position is written at
       byte 63, so the model leaves that byte unjudged until the next message
       writes it.
   * - Accepted J1 trace
     - The accepted-trace RAM holds the bytes as last received, and is a
       stable accepted message only while the slot's trace-stable bit is set.
       CRC-7 is not checked on its own. A J1 byte is lost when the slot's next
       J1 arrives while the previous one still waits in its lane queue, which
       can only follow a pointer jump during a queue backlog.
   * - SNCP switch time
     - A switch takes effect at the next output row start after the row
       snapshot that sees the condition, so it comes at most the selector
       latency plus one row plus 48 cycles (220 ``rx_clk`` and 4,376 ``tx_clk``
       cycles, about 14.8 µs) after the declaration. The xc unit test
       ``late_snapshot`` measured 4,366 cycles from the selector input to the
       first output byte from the new source, 14.77 µs with the selector
       latency. The alarm unit test ``sel_latency`` measured the latency to the
       staging set at 0.696 µs at most, of the 0.733 µs bound of the 53-record
       sweep. At the top level the model checks every switch against the
       requirement of 125 µs (38,880 cycles) from the declaration span to the
       first output byte from the new source, with ``HOLD_OFF`` frames added,
       and not against the 14.8 µs of the design, because it knows a
       declaration only within a span. In ``sncp_snapshot`` (seed 44) the
       longest of 192 AIS-P switches came 4,508 cycles after the H2 of its
       input (Verification, "SNCP switch time"). The harness cannot see the
       staging set, so a declaration's distance from the snapshot is known
       only from its neighbours.
   * - Payload at an SNCP switch
     - From the switch row to the H1H2 of the next row 3 the output carries the
       new source's bytes under the old source's pointer. The SPE in progress
       is cut at the switch row, and the far end can count one B3 error for
       the SPE that spans the switch. In ``sncp_sf`` (seed 41) the model listed
       B3 violations at the line on slots 0, 256, 320, 512 and 516 in frames
       11 to 18, the frames of the switches. They were not traced one by one.
   * - Conditions of the SNCP selector
     - SF is taken from the server defects (AIS-P, LOP-P, AIS-C, LOP-C,
       VC-AIS, and the port's LOS, LOF, AIS-L and TIM-S where it fails the
       port), EXC and ``rx_lost``, so
       UNEQ-P, TIM-P and PLM-P do not select away from a source although they
       can give AIS downstream. ``HOLD_OFF`` applies to SF and SD alike. ``rx_lost`` is
       common to all ports, so a receive reset gives SF on every source and no
       selector switches during it.
   * - Transmit VT pointer range
     - ``TX_VT_CFG.POINTER`` above 103 (VT1.5) or 139 (TU-12) is sent as
       written, and the VT's bytes are then placed by a pointer that the far
       end rejects. No register flags it.
   * - Transmit VTs after a restart
     - Every VT sends AIS-V from the end of the sweep to its next V1 byte, up to
       one multiframe (500 µs), and J2 bytes are 0x00 until the next fetch, up
       to two multiframes.
   * - Transmit J2 traces on SDH ports
     - Each VT keeps 64 bytes, of which an SDH port sends 16, so a quarter of
       the 688 kbit trace RAM serves SONET only.
   * - NDF after a swap into SNCP mode
     - In ``sncp_sf``, ``sncp_sd_hold`` and ``sncp_group`` the heads that the
       swap at frame 4 puts into SNCP mode send NDF at the H1 of the next
       frame. Every head of every port sends NDF in that frame (transmit
       cycles 194,521 to 233,400) as the start-up pointer after the stores
       recenter, and ``src_change`` stays low, so this is no source change.
       It also means these runs cannot tell a wrong source-change NDF of the
       swap from the start-up NDF. The xc unit test ``sncp_entry`` checks
       ``src_change`` for that swap on every output byte.
   * - SNCP prediction of the model
     - The model knows a declaration only within a span (Verification, "SNCP
       switch time") and places each row snapshot 99 ``tx_clk`` cycles before
       the line row start to within 32 cycles. Where a span and the selector
       latency cross a snapshot, it keeps both outcomes until the head's
       payload or its next H1 tells them apart. A source in AIS-P has no
       receive history, so a row that it may carry is told apart by the H1
       alone. The payload look-up compares 8 bytes without their J1 marks
       with the whole receive history of each possible source, so it cannot
       tell two sources that sent the same bytes. Steps are judged two frames
       late, so a failure is reported up to two frames after the row or H1
       that shows it, and a ``SWITCH_COUNT`` read within 200 cycles of a row
       start has one switch of slack each way. The line EXC and DEG, DEG(EB)
       and ``rx_lost`` are not modelled as conditions, and the add group check
       counts add requests per member but does not compare the add bytes. The
       path integrators start at the first PM edge, and their window is
       counted from the first errored record, so a window longer than one
       frame can be placed one record apart from the block's.
   * - Transmit payload tracker at an SNCP switch
     - The harness's transmit payload tracker takes the source of an output
       group from the model at each H1H2 only. A switch and a switch back
       before the next row 3 give no NDF, so the tracker would count the bytes
       of the other source as errors there. No drawn or directed defect is
       short enough to make that happen, because every one lasts 3 frames or
       more.
   * - Map change in the transmit domain
     - The transmit copy of the concatenation map switches at the transmit
       frame boundary, up to a frame apart from the receive copy, so a group's
       transmit consequent actions can be inconsistent for up to one sweep
       after a map change.
   * - Area of per-slot tables
     - ``aoh_ptrgen`` keeps 4,176 bits a lane of per-slot state in flops, with
       its write enables and read multiplexers, which is most of its area
       ("Per-slot state in flops" below).
   * - RAM macro models
     - ``dv/macros`` holds models of ``fakeram7_256x32``,
       ``fakeregfile_128x64`` and ``fakeregfile_64x64`` written from the
       platform's Liberty and LEF pin lists. For both register files these two
       agree on one read and one write port (``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``,
       ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``), which
       the wrapper uses. The platform's Verilog models of those macros carry
       the one-port pins of the fakeram models and is not used. The models
       give unknown read data after a cycle without enable and spoil every
       word on a write with an unknown enable or address. The macro build
       runs in the unit testbenches of the units that hold a macro
       (``make test-units-macros``) and in one 16-frame top-level run
       (``make test BUILD=macros``), not in the rest of the top-level list.
   * - Port budgets that rely on a flop
     - A port pair between two units whose one side is a flop, with at most
       one gate, keeps a quarter of the period on both ports, so the two
       maximum delays add up to half the period (``syn/pnr/config.mk``,
       shared budgets). These pairs are timed only because that side is short
       (75 to 113 ps before buffering, for example ``ca.rei_p_take``), which
       an audit of the synthesized units found. A layout would not catch a
       new gate on such a side, so the audit must be repeated when a port
       between the units of ``aoh_top`` changes. ``rx_busy_tx`` comes from
       the reset crossing in ``aoh_top``, which no unit layout holds, and its
       quarter is assumed. In ``aoh_alarm`` it passes straight through to
       ``ca.rdi_l``, ``ca.rx_lost`` and ``vt_ca.ca``.
   * - Configuration path through the alarm unit
     - The closest shared-budget path runs from ``cfg_tx.ctype`` and
       ``cfg_tx.mode`` straight through ``aoh_alarm`` to ``ca.ca``, with 4 ps
       to spare by the estimate of ``make synth`` and +185 ps in the layout of
       the budget change. Registering ``ca.ca`` would change its cycle timing.
   * - Options synchronizer of the alarm unit
     - ``CA_ENABLE`` crosses to ``rx_clk`` as a word of several bits through
       one two-flop synchronizer, without Gray code or a handshake, so in the
       cycle after a register write the receive side can see some bits new
       and others old. The word changes only on a register write, and the
       mix lasts one cycle.
   * - Timing before placement
     - ``make synth`` times each unit at the ASAP7 slow corner with its own
       SDC, in which every port has a quarter of the period (804 ps) as its
       maximum input or output delay, unless it shares a boundary budget. A unit passes when synthesis's estimate
       of the layout meets the clock. The slack of its timing with ideal
       clocks and nets as synthesized is printed too and is negative in most
       units, down to several nanoseconds where a table read or a
       configuration word fans out to thousands of pins without buffers.
       Those nets are left to placement (see "Layout" above). The worst
       such path of the block (−9,575 ps) runs in ``aoh_lo`` from the region 9
       access address through a decode that drives 57 pins unbuffered, and
       the unit meets the clock by the layout estimate. Paths from the
       reset inputs and hold are timed only after placement, by
       ``make pnr`` with ``syn/pnr/unit.sdc``. The ports of the boundary pairs
       that share a budget carry the same maximum delays as in the layout.
   * - RAM macros of the low-order tables
     - ``aoh_lo`` keeps its 1,344-entry VT tables in ``fakeregfile_64x64``
       macros, 21 for every 64 bits of width, so its 840 macros take
       196,627 µm² of the unit's 201,363 µm² (``make synth``). The
       transmit J2 words of region 15 are kept in pairs, in 8 banks of
       64 bits (168 macros instead of 336), and a register write to
       ``TX_J2`` reads its pair and writes it back with its own word
       replaced, because ``aoh_ram_1r1w`` has no write mask. The two 8-bit
       J2 byte tables of the transmit pipeline (``u_j2_even``,
       ``u_j2_odd``) still fill 42 macros to an eighth of their width.
   * - Synthesis lint warning SV-276
     - Reads of 48-entry tables with a 6-bit round index are reported as able
       to pass the end of the table. The index never exceeds 47. The count
       rose from 99 to 100 in the default build (69 to 70 in ``nolo``) with the
       NDF report table of ``aoh_xc``, and the line of the new note was not
       identified.
   * - Ideal store without the cross-connect
     - The model's ideal store takes the head decision 102 ``tx_clk`` cycles
       before the H1 is on ``tx_data``, 48 of them in the cross-connect. The
       specification gives no transmit latency for ``BUILD=noxc``, so there the
       ideal store can be one byte off the block's store. No run of
       that build has a clock offset.
   * - Random runs
     - The SNCP draw of random runs fails its sources only by AIS-P and LOP-P,
       and by the AIS-L and LOS of the other draws where they fall on an SNCP
       source. EXC, DEG and SD are left to the SNCP scenarios, and SNCP groups
       are STS-48c at most. A drawn map of 4 × STS-192 differs per port, which
       ``--map`` cannot give, so the printed plan of such a seed does not
       replay it exactly. A random run with ``--map`` gives a plan that does.
       The harness leaves payload bytes after UNEQ-P to the model. The model takes label defects (UNEQ-P,
       VC-AIS) from the path record after H4, which can fall in rows 0 to 2
       of the next receive frame, and does not judge the drop bus of the
       frame in which a defect is declared.
   * - Pointer window after a source change
     - A source change sends NDF at once, however soon it follows another
       pointer change. When a swap moves an output group 3 frames after its
       old source sent the NDF that ends AIS-P, the transmit line carries
       AIS-P, NDF, two normal pointers, NDF and normal pointers. Depending on
       the length of the AIS-P run, the 8-frame LOP window of the hoptr
       section then expires, and an interpreter downstream is in LOP-P for 2
       frames (``random`` seed 45, slots 199 and 467). The specification allows this, and the model takes the
       pointer accepted after that LOP as no new pointer of the block.
   * - Coverage run
     - The coverage build of the harness runs about 3.6 times slower than the
       normal build, so the run has seven top-level runs of 269 frames in all
       and part of the unit tests (Verification, "Coverage"). Lines and
       branches are counted per source line over all instances, so a line
       that one lane executes counts as hit for all lanes. The esgen
       testbench builds in about 90 CPU s with loops of more than four passes
       kept as loops. With no unrolling at all, Verilator lost the
       non-blocking writes of the AIS-P flags that ``ais`` makes in a loop of
       three, and ``ais`` seeds 1 and 2 and ``ais_sweep`` failed with bytes not
       forced. ``ais`` seed 1 passes with loops of up to four passes unrolled,
       and ``ais_sweep`` passes with its loops over 192 slots marked for full
       unrolling as well.
       ``tx_reset`` seed 2 fails in Verilator on the checker's "round did not
       advance" in the cycle after its one-cycle reset and is left out of the
       list. The simulator passes it, so Verilator's ``disable iff`` appears
       not to cover an attempt that straddles a one-cycle reset. That was not
       examined further. The bermon and alarm testbenches are built at
       ``-O0``, so their tests run about 6 and 14 times slower than at
       ``-O1``, which the shorter builds more than repay.
   * - Clocks of the lo testbench
     - The testbench's clocks (``#1`` and ``#1.0001``, with no time scale)
       round to the same period at the default precision of both tools (1 ps
       in Verilator, 1 ns in the simulator), so every receive and transmit
       edge falls in one time step and the two halves of ``aoh_lo`` never
       drift apart in a unit test. The testbench drives every input with
       non-blocking writes and reads the outputs before they change, so the
       block sees the same inputs in either tool. Its test tasks and its
       clocked model, however, share model state through blocking writes at
       the same edge, and which of them runs first is the tool's choice. All
       lo tests pass in both tools, but that order was not made fixed.
   * - CI time on two cores
     - The last ``bash .ci/run``, on a clean clone of ``7f20856``, passed 252
       jobs in 4,264 CPU s, and the pool's two-slot replay gave 2,132 s
       (36 minutes) against the 80-minute limit. It ran beside four layouts
       on the same machine, so its CPU times are pessimistic. No run on a machine
       with two cores was made. A run added to ``dv/tests/top.list`` or a unit
       test added to a ``tests.list`` must be weighed against the margin, and
       longer ones go to the regress lists.
   * - Profile build of the harness
     - The training run of the default build is 2 frames long, and its own
       verdict is FAIL, because the pointers of the 768 slots are not all
       acquired by then. Only its cycle count is required, and a training
       run that ends without one fails the build. The profile covers the
       paths of that one run. The profile build with g++
       (``-fprofile-generate``) took 495 CPU s, and its ``make speed`` run gave
       the same output as the plain build at 11,089 to 17,068 receive cycles
       per CPU second, against 11,936 to 21,180 for the clang++ build run
       beside it. The shared machine spreads both too widely to rank the two
       compilers, so the top-level times were measured with clang++ only.
       ``llvm-profdata`` must be installed beside clang++, and CI installs it
       with ``llvm``.
   * - TIM-V and ``TRACE_STABLE`` of the VTs
     - The two 1,344-bit vectors stay in flops outside the trace engine's state
       RAM. In that RAM they would need a third read port, because the overhead
       stage reads TIM-V for each record and the registers read both for
       ``VT_STATUS`` while the engine reads its own state. One-bit copies with a
       reader each are under the 4,096-bit macro limit, so the RAM wrapper would
       keep them in flops as well.
   * - VT records after a low-order restart
     - The alarm unit keeps each VT's latest record until the VT sends the next
       one. After a restart of the receive lane of ``aoh_lo``, or while the
       lane is disabled, ``VT_STATE``, the VT events and the transmit VT action
       therefore show the state from before the restart, although the drop
       bus already carries AIS-V from the lane's own cleared state.
   * - VT tables of the alarm unit
     - The receive VT table (1,344 × 14 bits) and the transmit state (84 ×
       224 bits) and action (84 × 80 bits) tables go through
       ``aoh_ram_1r1w``. The 12,096 VT event bits stay in flops, grouped by
       flag, because ``VT_SUMMARY`` reads nine flags of 32 VTs at once while a
       crossing record sets bits and a register write clears them in the same
       cycle. The REI-V counts (2,688 bits on each side) are under the macro
       limit and stay in flops.
   * - VT tables of the performance monitor
     - The two counter banks (1,344 × 35 bits each) and the EXC and DEG
       windows (1,344 × 72 bits) go through ``aoh_ram_1r1w``. The EXC and DEG
       states (2,688 bits) and the VT alerts (5,376 bits) stay in flops,
       because the registers read them at any time while records update
       them. The bermon testbench passes in the macro build
       (``make test-units-macros`` with ``MACRO_UNITS=bermon``) with these
       RAMs.
   * - Builds of the alarm and performance units
     - The alarm and bermon testbenches are built with ``AOH_HAS_LO``, so the
       52-record sweep of ``BUILD=nolo`` is checked only by the top-level runs
       of that build. The figures of ``make synth`` are those of the default
       build, with ``AOH_HAS_LO``, and none is taken for ``BUILD=nolo``.
   * - VT crossing latency
     - The alarm unit test ``vt_latency`` (seed 43) measured 27.6 µs at worst
       over 12 records placed at random, against the bound of 8,925
       ``rx_clk`` plus 8 ``tx_clk`` cycles (28.7 µs). The records are not
       placed at the worst phase of their block's read.
   * - Low-order events at the top level
     - The VT persistence rules count multiframes, so the two low-order
       scenarios carry only the events that fit about 36 frames. TIM-V needs
       three whole J2 traces (at least 192 frames on SDH, 768 on SONET),
       RDI-V, RFI-V and ERDI-V on SONET need 10 multiframes after the label
       and LOP-V from NORM needs 8 invalid multiframes, so these are left to
       the unit testbench, as are the extended signal label and the J2
       windows. The drop marks of a VT are judged from its first record on,
       because the marks before it are the subject of ``lo/ais_restart``.
   * - Map change at the top level
     - ``map_regroup`` and ``map_regroup_lag`` change the group types of one
       lane on a SONET and an SDH port of 4 × STS-192, between four STS-3c
       and an STS-12c with STS-1s, and ``map_regroup_768`` splits an STS-48c
       of 1 × STS-768 into four STS-12c and joins them again. No run changes
       an STS-192c or STS-768c. The SNCP and PM models keep the groups of the
       start of the run, so a regrouped port must not be under SNCP or judged
       across a PM edge. The transmit monitor, like the model, takes the new
       groups at the first transmit frame after the write that releases the
       map is answered. If the block takes the map at a transmit frame
       boundary that falls between the write and its answer, both expect the
       new groups one frame after the block sends them. The runs place the
       release in mid-frame on the receive side, but where it falls in the
       transmit frame was not measured.
   * - Transmit payload after a restart
     - A restart of a running port stops the writes into its stores, and the
       transmit side reads on until AIS-P of the first LOP record. Reads of
       an empty store return whatever it holds (elastic store section), so
       the model does not judge the transmit payload or the all-ones onsets
       of the outputs fed by the port from the restart to the end of the AIS
       bound after that record (one frame plus the bound). The block counts
       one slip on every slot of the port at each restart. Before this window
       was left free, ``map_restart`` with seed 92 failed on 8 transmit bytes
       and one all-ones onset in it, ``map_regroup`` with seed 92 on four
       all-ones onsets and ``map_regroup_lag`` with seed 92 on ten.
   * - Path PM model
     - The model takes ``N_DS`` and ``F_DS`` from its frame records with one
       frame of slack at each edge, and judges ``PATH_TCA`` and
       ``TCA_SUMMARY`` only for ``N_EBC``, ``F_EBC`` and the PJC counts.
       DEG(EB) is not modelled, so ``PATH_STATE`` must read it as 0, and the
       clearing of EXC, DEG and DEG(EB) by a restart is not modelled, so no run
       restarts a port while they are declared. Line counters of region 8 are
       not judged. A crossing or a clear within 3 µs of a read may or may not
       show, so an alert that lags its record by less than that is not caught.
   * - Read meeting an update
     - No port shows the cycle in which a register read reaches a slot's
       entry, so ``pje_read_update`` places its reads across the slot's H2
       but cannot show that one of them met the update in the flop design.
       The unit tests see that cycle in the answer, and hoptr ``meet_all``
       and hopoh ``meet_all`` check reads at and beside the updates of
       many slots (Verification, "Per-slot table hazards").
   * - Reset values
     - ``--reset-values`` compares the registers that the register map gives
       a reset value and that traffic does not change. Status, event and
       counter registers are left to the model, and the expected J1 traces
       and the J2 trace windows are not read. It assumes the default build
       for ``BUILD``.
   * - ``VT_PJE`` beyond 2^24 adjustments
     - The difference is taken modulo 2^24 between running totals, so a VT
       read less than once every 2^24 adjustments (about 9 hours at the
       highest adjustment rate) reads a wrong count.
   * - Region 5 latency
     - Every slot access of the path overhead unit waits for the slot's turn
       in its lane table, so it is answered 3 to 50 cycles after its request,
       and up to 97 cycles after a reset, against 3 cycles for ``SLOT_CFG``
       and ``SLOT_STATUS`` before. This stays inside the 128-cycle time-out of
       the register bridge. At a new alignment of the stream timing an access
       can wait for one more turn, and a restart pass starts again. The hopoh
       checker allows for the longer wait, but no unit test moves the stream
       timing, so neither case is exercised.
   * - Slot table reads of ``aoh_hoptr``
     - Each lane reads a word of its table in every cycle, although only the
       H1 and H2 turns, register reads and restart passes use it. Reading only
       for those turns would save most of the read power of the 32 macros. The
       restart pass would then have to start one cycle later, because the word
       of the first turn after ``cfg.restart`` is read before the restart is
       seen.
   * - Skipped turns of ``aoh_hopoh``
     - A turn skipped at a new alignment of the stream timing is the only case
       in which a slot's entry could be read again before its write-back. The
       hoptr test ``jump_turns`` moves the stream timing, but the hopoh
       testbench drives a fixed frame timing, so no hopoh test skips a turn
       ("Region 5 latency" above).
   * - Worst path of ``aoh_hoptr``
     - The sweep flag selects the write word of all 16 tables (16 × 115 bits).
       It is the worst path by the layout estimate of ``make synth`` (+36 ps).
   * - Reach of the formal proofs
     - The elastic store proof runs one lane with two slots, and the
       cross-connect proof cuts out the column buffers and the lane maps, so
       the bank contents, the copy into the standby bank and the selector
       rules are checked by the xc unit tests alone (Verification, "Formal
       proofs").
   * - Simulation time of the elastic store lane checker
     - ``aoh_es_lane_chk`` keeps a model of all 768 slots. In the simulator
       the esgen test ``ppm`` (seed 1, 128 frames) took 21.2 to 22.5 CPU s
       with it and 17.0 to 18.1 without it, in runs side by side, and the
       esgen list took 369 CPU s against 267 before, on a loaded machine.
   * - Harness rebuild after a model header change
     - Changing a header under ``dv/model`` does not rebuild every harness
       object that includes it. A stale object once made the harness crash
       in ``Model::add_count``. Remove ``build/<build>/obj`` after such a
       change.
   * - First error of a Verilator unit build
     - The unit testbenches built in Verilator stop at the first ``$error``,
       so a coverage run reports only the first mismatch of a test.
   * - Random numbers of the unit testbenches
     - The unit testbenches draw from ``$urandom``, whose stream differs
       between the simulator and Verilator, so one seed gives other stimulus
       in each. A fixed expectation built on drawn stimulus can pass in one
       and fail in the other, as ``defect_edges`` did. The other hoptr tests
       were not reviewed for this.
   * - Reach of the regroup runs
     - No run regroups an STS-192c or STS-768c group, the three runs give
       every port the same ``--rx-phase``, a regrouped port must not be under
       SNCP or judged across a PM edge, and no planted fault was used to show
       that the runs catch one.
   * - Instance names in the reset crossing proofs
     - The covers of the ``rst_xing`` proof set name the instances
       ``u_half_a`` and ``u_half_b``, so a rename of either breaks them.
   * - POH place after lost marks
     - The hopoh section does not say whether a slot that loses its marks
       (LOP-P, AIS-P, LOP-C) starts its POH place again. The model carries the
       place on, so marks that come back before the next J1 are numbered from
       the place of the old SPE. No run was checked for this case, so the
       block's behaviour there is not confirmed.
   * - Reach of ``poh_inc_hold``
     - Of the four offsets of the run, 521 moves F2 past the stuff byte, and
       the frame builder sends F2 as 0, so the run does not catch a wrong
       numbering at that offset. The path status reads of port 0 did not show
       the wrong H4 and C2 of the old block either. Only ``REI_COUNT`` did.
   * - LOS shorter than a frame
     - No section says what the transmit side shows for a LOS that ends
       inside a frame. The model allows all ones on the outputs of the port
       from the start of such a LOS to 3 frames after its end and does not
       require RDI-L for it, and the transmit payload tracker skips those
       outputs for 4 frames. This excuse applies to every LOS of every run.
   * - VT bytes skipped by an NDF
     - The lo section does not say what the VT bytes between the V2 of an NDF
       and the new V5 carry. The line builder fills them with payload, which
       is what makes a V5 taken at the old offset count REI-V in
       ``lo_ndf_v2``.
   * - Receive LOP-P after a start-up NDF and two justifications
     - In a draft of ``spacing_swap``, port 1 got a far-end decrement 3
       frames after its start-up NDF and an increment 1 frame after the new
       offset was accepted. The model declared LOP-P on all 192 slots and the
       block did not. The justifications were moved in the kept run, and
       which side is right was not worked out.
   * - Repaired NDFs three frames apart
     - Two NDFs of one output head three frames apart, after the start-up NDF
       or AIS-P, let the 8-frame LOP window of a far end's interpreter
       expire, as under "Pointer window after a source change". The NDFs of
       ``spacing_swap`` are three normal pointers apart for that reason.
   * - Low-order add requests after a ``TX_CFG`` write
     - The add requests of ``aoh_lo_tx`` leave from flops, decoded one cycle
       ahead. In the one cycle after a ``TX_CFG`` write that moves the lane
       or changes its mapping, the request in flight keeps the lane and K4
       index it was decoded with.

Per-slot state in flops
-----------------------

``aoh_hoptr``, ``aoh_hopoh`` and ``aoh_bermon`` keep the per-slot state that
each lane indexes by its own round in one ``aoh_ram_1r1w`` table a lane, which
the synthesis build maps to ``fakeregfile_64x64`` macros. Their interface
sections say which state stays in flops and why: the marking state of
``aoh_hoptr`` (15 bits a slot), which members read in other rounds and lanes,
the B3 group parity and the J1 queues of ``aoh_hopoh`` (1,056 bits a lane),
and the EXC, DEG, DEG(EB), SF, SD and TCA bits of ``aoh_bermon``, which are
read for every round at once. ``make synth``, run for each unit alone, gave
these figures before and after the move.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (µm²)
     - Slack by the layout estimate
     - Slack before repair
   * - ``aoh_hoptr`` before
     - 354,188
     - 100,353
     - 0
     - 50,929.9
     - +19 ps
     - −306 ps
   * - ``aoh_hoptr`` after
     - 64,862
     - 14,826
     - 32
     - 15,754.8
     - +36 ps
     - −52 ps
   * - ``aoh_hopoh`` before
     - 449,257
     - 135,203
     - 102
     - 93,565
     - +39 ps
     - −9,480 ps
   * - ``aoh_hopoh`` after
     - 115,002
     - 27,278
     - 150
     - 54,038
     - +22 ps
     - −10,011 ps
   * - ``aoh_bermon`` before
     - 434,612
     - 121,275
     - 76
     - 81,148.7
     - +16 ps
     - −1,821 ps
   * - ``aoh_bermon`` after
     - 141,858
     - 23,973
     - 108
     - 43,392.4
     - +20 ps
     - −1,921 ps

The worst path before repair of ``aoh_hopoh`` runs from the round of its write
stage through the B3 compare and the counter add to the table's write data,
and that of ``aoh_bermon`` through its VT registers. ``aoh_ptrgen`` still holds
4,176 bits a lane of per-slot state in flops (30,400 µm², 89% of the unit), and
``aoh_xc`` (4,080 bits a lane), ``aoh_txoh`` (3,712) and ``aoh_alarm`` (3,101)
stay under the 4,096-bit limit of the RAM wrapper and keep their flops.

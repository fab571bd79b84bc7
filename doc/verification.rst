Verification
============

The block is checked at two levels. Unit testbenches in ``dv/tb/<unit>`` drive
one unit through its interfaces and compare it with a model of that unit, and
the top-level harness ``build/<build>/aoh_sim`` drives ``aoh_top`` through its
flat ports and compares every output with the transaction-level reference
model in ``dv/model``. The model and the top-level tests are written from
``doc/interface.rst`` alone. Where the model and the block disagree, the
specification decides which of them is fixed.

Every run starts from random initial state, with the bound checkers of
``dv/checkers`` and their assertions on.

Test lists
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``dv/tb/<unit>/tests.list``
     - One unit test a line: name, seed and plusargs. These run in
       ``make test`` and in CI.
   * - ``dv/tb/<unit>/regress.list``
     - Further unit tests in the same format, which only ``make regress`` runs.
   * - ``dv/tests/top.list``
     - One top-level run a line: the build, then the ``aoh_sim`` arguments.
       These run in ``make test`` and in CI.
   * - ``dv/tests/regress.list``
     - Further top-level runs in the same format, which only ``make regress``
       runs.
   * - ``dv/tests/cases/*.scn``
     - Scenario files named by ``--scenario``. Each line places one event at a
       receive frame.
   * - ``dv/tests/known_failures.list``
     - Unit tests and top-level runs that fail on the present RTL. Each has a
       reason in ``doc/known-issues.rst``. A listed run is reported as KNOWN
       and does not fail ``make test``, and a listed run that passes is
       reported with a note. ``--frames`` is ignored when runs are matched.
   * - ``dv/mutants/mutants.tsv``
     - The one-line RTL faults, deliberate test bugs that ``make mutants``
       applies to a copy of the sources only, each with the unit test that
       must catch it
       (``<unit>/<name>/<seed>`` of that unit's ``tests.list``). A row that
       gives only the unit runs the whole list until a test fails, as a newly
       drawn row does until its test is chosen.

``make test`` runs everything in one pool of ``JOBS`` slots (``nproc`` by
default), longest first. The pool builds each harness it needs, starts a
build's runs when the build is done, and prints each job's result with its
receive cycles, wall time and CPU time. CI runs the same pool with the lint
and synthesis lint steps, the ``default``, ``nolo`` and ``noxc`` builds and the
mutants.

At the end the pool replays its jobs on two slots, in its own order and with
the CPU time that each job took, and prints that wall time next to half the
total CPU time, which no order can beat. Every CI log therefore states the
wall time of the same work on a two-core machine. Because the builds start
first and the longest runs follow them, the replay of the last ``bash .ci/run``
log came within a few seconds of that bound. To replay the log of an earlier
pool with the current lists without running anything, add ``--replay LOG`` to
the ``dv/run_tests.py`` command that ``make test`` prints. A job that the log
does not name, such as a run whose length changed, then counts with its
estimated time.

Test levels
-----------

The suite has two levels, because CI must finish on a two-core machine.
``make test``, which ``bash .ci/run`` calls with lint and synthesis lint in the
same pool, is the per-landing level. ``make regress`` runs everything: both
levels of lists, the ``macros`` build with its top-level run and
``make test-units-macros``, lint, synthesis lint and the mutants. When that
pool has ended, it runs ``make sim-netlist-all``, one short top-level run with
the netlist of each unit ("Netlist checks" below), and then ``make coverage``
("Coverage"), and fails if any part fails. The netlist runs come after the
pool and one at a time, because the build of a large netlist takes several GB
(4.1 GB with ``bermon``) and can take more than an hour. A unit whose netlist
is missing or out of date is synthesized first, so that a regression on a
fresh tree checks netlists of its own RTL and never fails for want of a
netlist. ``make regress`` runs outside CI and must pass before a release. No
test that passes leaves the suite. A run taken out of CI moves to a regress
list.

The last ``make regress JOBS=2`` ran on commit ``9599fb0`` on the shared
machine. Of its 363 jobs, 361 passed, ``lof_alone`` failed as a listed known
failure and mutant row 29 failed because its line had moved, so the target
failed. Both are mended since: ``lof_alone`` passes against the corrected
model, and row 29 follows its line and is killed by ``lo/reset_tx/1``. All
four builds passed. The pool took 10,307 s (172 minutes) of wall time and
22,342 CPU seconds on two jobs: top-level runs 14,028 s, unit tests 4,315 s,
``make test-units-macros`` 2,058 s, builds 1,019 s, proofs 511 s, mutants
335 s, lint and synthesis lint 76 s. The unit tests in the simulator took about
1.3 CPU seconds for each second of wall time.

The two-slot replay of that log with the arguments of ``bash .ci/run`` gives
5,097 s (85 minutes) for the lists of that commit, against the limit of 75
minutes of that time. Every job of the suite is named in the log, so no estimate enters
it. Five runs then moved from ``dv/tests/top.list`` to
``dv/tests/regress.list`` (``lof_under_aisl``, ``b1_slip``, ``lo_tu12`` with
``--lo-alarm``, random seed 42 and ``sncp_group``), and the replay of the same
log with the lists of that time gives 4,374 s (73 minutes). The last ``bash .ci/run`` with
those lists gave a replay of 4,090 s (68 minutes).

``lof_under_aisl`` and ``b1_slip``, corner cases that the requirements name,
and ``path_defects`` seed 51, which measures target 2 for the path defects,
are back in ``dv/tests/top.list``. To make room for them, the default harness
is built with a compiler profile (``make sim``). The build compiles an
instrumented harness, makes a 2-frame training run with bit errors and a clock
offset, and compiles the fast model code and the harness again with the
profile. This takes about 330 CPU s more than a plain build, and the runs keep
their random initial state, assertions and verdicts. The ``nolo`` and ``noxc``
builds run one short run each in CI and are built without a profile.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Measurement
     - Plain build
     - Profile build
     - Measured by
   * - Receive cycles per CPU second of the ``make speed`` run on one core,
       three runs each, taken in pairs
     - 6,867, 7,749 and 8,538
     - 13,730, 13,651 and 13,679
     - ``make speed``
   * - Receive cycles per CPU second of the 256-frame runs (seeds 13 and 14)
     - 7,833 and 7,916
     - 13,986 and 13,730
     - ``bash .ci/run`` before, ``make test-top`` after
   * - Receive cycles per CPU second of the 96-frame run (seed 11)
     - 8,059
     - 11,768
     - ``bash .ci/run`` before, ``make test-top`` after
   * - CPU time of the default build
     - 216 s
     - 543 s
     - ``make sim``

The plain ``make speed`` figures come from a build of the parent commit with
the same compiler (clang++ 14). In ``make test-top`` with two jobs, the 17
default runs of ``dv/tests/top.list`` took 3,326 CPU s and all passed. The
three runs that returned took 216 s (``lof_under_aisl``), 124 s (``b1_slip``)
and 135 s (``path_defects``), and the two 256-frame runs 725 s and 741 s,
where the last CI spent about 2,500 s on those two. The target lines, counter
reads and byte counts of the three target runs are those of the last CI. The
``make speed`` run, the per-slot table run without errors (seed 73) and
``sncp_sf`` were run with both builds, and their output differs only in the
cycle line.

The two-slot replay of the present CI comes to about 3,520 s (59 minutes),
from ``--replay`` on the ``make test`` command of ``bash .ci/run``. No CI log
of these lists exists yet, so the replay was fed a log that holds
the CPU times of the 17 default runs and of the default build measured above,
the plain build time for ``nolo`` and ``noxc``, and the figures of the last CI
run for the unit tests (1,686 s, spread over each testbench's tests), the
proofs (474 s), the mutants (354 s), lint and synthesis lint (65 s). The two
short runs of ``nolo`` and ``noxc`` count with the pool's estimates. Four
further runs of 14 to 32 frames, at about 60 to 100 CPU s each, raise the
replay to about 3,700 s (62 minutes). The machine was shared by other work
with a load of about 16 on eight cores, so the CPU times are pessimistic.

``ndf_lead_port`` and ``los_b3`` have joined ``dv/tests/top.list`` as well.
Run in a pool of one job on the loaded shared machine they took 102 and 114
CPU seconds, which the four further runs above allow for.

``sncp_snapshot`` and random seed 210, which draws SNCP protection, have
joined ``make test`` as well, and random seed 41 (32 frames, no SNCP drawn)
moved to ``dv/tests/regress.list`` to make room. Run by hand on the shared
machine, the two took 103 and 182 CPU s.

The first ``bash .ci/run`` with these lists, on a clean clone of ``f901b20``,
passed 237 jobs in 6,269 CPU s, and its two-slot replay gave 3,138 s
(52 minutes).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Group
     - ``make test`` (CI)
     - ``make regress`` adds
   * - Target runs
     - All three at full length (seeds 11, 13 and 14) and the 24-frame
       1 × STS-768 BER run (seed 12), which is the only top-level run of that
       line mode in CI
     - The 40-frame run with ``--rx-phase 4061`` and the 48-frame 1 × STS-768
       run with a mixed map at ±100 ppm (seed 15)
   * - Corner cases of the requirements
     - One run each: ``alt_ais_ptr``, ``ndf_after_justification``,
       ``ci_corrupt_192c``, ``lof_under_aisl`` and ``b1_slip``
     - ``lof_alone``
   * - Resets
     - ``reset_rx`` and ``reset_tx``
     -
   * - Other scenarios
     - ``sncp_sf``, ``sncp_sd_hold``, ``sncp_snapshot``, ``lo_vt15`` with
       ``--lo-alarm`` (seed 63), ``path_defects`` (36 frames, seed 51), of
       the per-slot table runs below the M1 run without errors,
       ``ndf_lead_port`` and ``los_b3``, which hold the two faults of random
       seed 212, ``poh_inc_hold``, ``m0_pm_reset``, ``spacing_swap``,
       ``lo_ndf_v2`` and ``alarm_ctrl_read``
     - ``ais_timing_sweep``, ``directed_ptr``, ``rx_dec_h3``, ``sncp_group``,
       ``sncp_los_revert``, ``lo_tu12`` with ``--lo-alarm`` (seed 64),
       ``lo_vt15`` and ``lo_tu12`` without ``--lo-alarm`` (seeds 61 and 62),
       ``path_defects`` (103 frames, seed 52), the other per-slot table runs,
       and ``uneq_192c`` and ``jump_unsettled`` for the payload trackers
   * - Other builds
     - One short run each of ``nolo`` and ``noxc``
     - The random runs of ``nolo`` and ``noxc`` (seeds 46 and 47), the
       ``macros`` runs (seed 33 and ``alarm_ctrl_read``) and ``make
       test-units-macros``
   * - Random runs
     - Seed 210 on 4 × STS-192, with SNCP groups and switches
     - Seeds 41 to 45, 101 to 105, 212, 213 and the SNCP seeds 202, 205, 208
       and 209, five of them on 1 × STS-768
   * - Unit testbenches
     - One seed of each test name, the ``esgen`` resets with both reset
       lengths, every ``xc`` SNCP condition type and every ``csr`` test. Thirteen
       ``lo`` tests, one of each group of features, with no ``k4_ext`` or
       ``j2``
     - The other seeds and modes, ``lo`` ``k4_ext`` and ``j2`` (over 90 CPU
       seconds each) and the other ``lo`` tests (41 lines of its
       ``regress.list`` in all), and ``esgen``
       ``ais_sweep`` and ``tx_wrap``
   * - Mutants
     - All rows, each against the test of ``tests.list`` that its row names
     -
   * - Unit netlists
     -
     - One 8-frame run of the harness with each of the twelve unit netlists in
       place of its RTL (``make sim-netlist-all``)

The runs with ``--lo-alarm`` stand for the plain ``lo_vt15`` and ``lo_tu12``
runs in CI. They configure the same lane and events and add the VT side of the
alarm and performance units and the transmit half of ``aoh_lo``, whose add
slots then replace the through slots of that lane. The through payload of the
lane is therefore checked in ``make regress`` only.

Target runs
-----------

Two requirements are measured by fixed top-level runs of ``dv/tests/top.list``,
so ``make test`` and CI measure both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Run
   * - Bit error rate 1e-3 over 96 frames on all 768 slots, with no false
       pointer event, LOP or OOF
     - ``--ports 4x192 --std sonet,sdh,sonet,sdh --frames 96 --ber 1e-3 --seed 11``.
       Its four ports carry all 768 slots on both standards.
   * - ±100 ppm between the receive and transmit clocks over 256 frames, with
       no slip and every head within one justification of the model
     - ``--ppm +100,-100 --frames 256 --seed 13`` and ``--ppm -100,+100
       --frames 256 --seed 14``.

The 1 × STS-768 run at the same error rate (seed 12) checks that line mode
under errors, with the same checks, and is not the target measurement. It runs
24 frames, in which the port registers are polled three times before the final
reads of every slot.

Scenario runs
-------------

A scenario run is as long as its checks need and no longer, because the
default harness takes about 2.5 to 4 CPU seconds a frame (``make test-top``).
The length is the frame of the last event, plus the longest entry or exit
time that the scenario checks, plus two frames. The times come from the specification, for
example 24 frames of OOF for LOF and 24 frames in frame to clear it, 8 frames for
LOP-P, 3 equal pointers to leave LOP-P or AIS-P, 5 frames (SONET) or 3 frames
(SDH) for AIS-L and RDI-L, and the transmit AIS bound of one or two frames.
The ports are in frame with valid pointers from frame 5, so events can start
there. A map swap must not take effect before that, because a head then still
sends the all-ones H1H2 of start-up where the model looks for its NDF. When you
move the events of a scenario, every check it had must still fall inside the
run, and the run must be repeated.

``lof_under_aisl`` shows how the phases are placed. It acts on port 0 (SONET)
and port 1 (SDH) of one run. AIS-L starts at frame 6 and is declared in frame
10 (SONET) or 8 (SDH). The framing bytes are errored from
frame 16 to 47, which gives OOF in frame 19 or 20 and LOF in frame 40 or 41
while AIS-L is in force. K2 is normal again from frame 64. Because LOF holds
the line unit, AIS-L stays until LOF clears in frame 73 and clears 4 (SONET) or
2 (SDH) frames after that. The harness polls the port registers every 8 frames.
In the 84 frames of the run they read AIS-L alone at frame 16, OOF from frame
24, OOF with LOF at frame 48 and LOF in frame from frame 56, and the
final reads come 7 (SONET) or 9 (SDH) frames after AIS-L clears.

LOF comes 21 frames after OOF rather than 24 in both runs, because the ports
leave reset out of frame and the three check words before their first
alignment (frames 0 to 2) still count. Both scenarios lose frame less than 24
frames after that alignment, so the counts have not been cleared (receive
framer, "LOF").

``lof_alone`` (``make regress``) raises LOF without AIS-L, so the port failure
itself must switch the slots to AIS. The framing bytes of port 0 (SONET) and
port 1 (SDH) are errored from frame 8 to 37. OOF follows in frame 11 or 12 and
LOF in frame 32 or 33. The alignment is kept, so while the ports are only out
of frame the payload of their slots must reach the drop bus and the transmit
side unchanged, which needs the held pointer states. From LOF on, every slot of the
two ports must be all ones on the drop bus and at the transmit side within the
AIS bound, and RDI-L must be sent. The framing pattern returns in frame 38, the
ports are in frame from frame 39 and LOF clears in frame 63, three frames
before the run ends. Ports 2 and 3 carry no events and must pass unchanged
throughout. Run alone with ``make test-top``, it passed with 29.4 million
transmit and 24.5 million drop bytes, 52,992 drop AIS frames and 822 status
reads checked against the model and no mismatch.

``ndf_lead_port`` and ``los_b3`` hold the two faults that random seed 212
found (see "Random runs"), each on its own. ``ndf_lead_port`` (SDH, 14 frames)
starts every pointer at offset 28 (``--pointer 28``) and begins the frames of
port 1 21,000 words before those of port 0 and the frames of port 3 8,000 words
after them (``--rx-phase 30000,9000,30000,38000``). In frame 9, STS-1 #152 of
ports 1 and 3 gets NDF to offset 706, in rows 0 to 2 of the next frame, and
STS-1 #151 NDF to offset 10. The first leaves an SPE of 1,461 bytes on the drop
bus, from the J1 byte at 28 to the one at 706 of the next frame, and the second
one of 765 bytes. On port 1 both come before port 0 begins frame 9, so a drop
tracker that restarts at the frame start of port 0 fails the run. The run ends
5 frames after the NDF, when the trackers have judged the slots' regular SPEs
again.

``los_b3`` (SDH, 16 frames) takes seed 212 for the phase of its ports, which
begins the frames of port 3 at byte 3 of its lanes, and starts every pointer at
434 (``--pointer 434``), so that the B3 byte of every head is the last byte of
its frame. LOS on port 3 from frame 8 to 10 zeroes the line word that carries
the first byte of frame 8 and the B3 bytes of slots 765 to 767 at the end of
frame 7. Their output word starts in the line word before, so they are not held,
and their B3 counts 3, 3 and 5 violations (receive framer, "LOS and hold"). A
model that holds every byte of a line word with LOS counts none of them and
fails the end-of-run reads of ``B3_COUNT``. Three frames of LOS give no OOF on
SDH, and the run ends 5 frames after LOS, when the slots of port 3 have left
AIS on the drop bus and the transmit side.

``poh_inc_hold`` (SONET, 18 frames) starts every pointer at 695
(``--pointer 695``), which puts the POH column in column 89, with J1 in row 1
and B3 in row 2. It checks two rules of the path overhead, one on each of the
first two ports.

On port 0, STS-1 #1 to #3 take NDF to 782, 608 and 521 in frame 5, and the
other heads stay at 695. Every head sends C2 ``0x52`` and REI-P 3 in five
consecutive SPEs, and the increment comes in the frame of the third SPE's H1H2
(frame 10). The stuff byte after H3 moves the POH byte due in column 89 of row
3 to column 3 of row 4, and every later POH byte of that SPE comes one row
later (G.707, GR-253). The model numbers those bytes by their place in the SPE,
so ``REI_COUNT`` must read 15 on every head of the port. The harness reads it
for STS-1 #1 to #4 in frame 16 and for every head at the end, and it reads the
path status of the same four heads every frame.

On port 1, every SPE from frame 8 to 11 carries one B3 violation and REI-P 3,
and ``pm_strobe`` rises in frames 6 and 14. In frame 10 a LOS pulse of 6,000
receive cycles starts at round 24 of the J1 column and ends after the B3
column. Rounds 24 to 47 lose both their J1 and their B3 byte to the hold, and
rounds 0 to 23 only the B3 byte. A record counts only the bytes of its own
SPE, so the SPE of frame 10 carries a B3 count of 0, the B3 byte of frame 11
is not compared, and the snapshot read in frame 15 must show ``PATH_N_EBC`` 2
on every head of the port. STS-1 #1, #8 and #9 (rounds 0, 24 and 40) are add
heads from frame 4, so their G1 sends back the B3 counts of the same receive
slots. The model pairs the B3 count of each path record with the REI-P of the
slot's add head within 5 µs, as it pairs B2 counts with REI-L, and a take
clears the sum and clips it to 8.

The LOS ends inside the frame, so no frame record shows it. The model then
allows all ones on the outputs of the port until 3 frames after the LOS and
does not require RDI-L, whose wish the transmit side samples once a frame. The
transmit tracker skips the outputs of the port for 4 frames, and the model
checks their bytes against the line. If you move the pulse, its start must
stay inside the J1 column and its end after the B3 column, or the run no longer
has rounds of both kinds.

``m0_pm_reset`` (SONET, 26 frames) sets ``PORT_CTRL.M0_EN`` of transmit ports
0 and 3 in frame 5. In frames 6, 8, 10 and 12, all 8 bits of the B2 bytes of
the first 42 STS-1 of ports 0 and 1 and of the first 143 STS-1 of port 3 are
inverted, which gives 336 and 1,144 B2 violations in each of those receive
frames. The transmit REI-L must then be ``{M0, M1}`` = 336 on port 0 and
1,144 on port 3, and M1 = 255 on port 1, which has no M0.

In the same run, ``pm_strobe`` rises in frame 14 and stays high for 120,000
receive cycles, over a transmit reset of 2,000 cycles in frame 15 and a
receive reset of 2,000 cycles in frame 16. A strobe that is high when a reset
ends has no rising edge, so ``PM_SECONDS`` read in frame 19 must be 0 and
``STATUS`` of region 8 must show no accepted edge. The strobe rises once more
in frame 21, and the final read of ``PM_SECONDS`` must be 1.

Run one at a time on the shared machine with the plain build,
``poh_inc_hold`` took 65 CPU s and ``m0_pm_reset`` 96 CPU s.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Action
     - Effect
   * - ``los pulse W N``
     - LOS on the event's port for ``N`` line words, from word ``W`` of the
       frame, counted from the word that holds the first byte of the frame.
   * - ``b2 BITS COUNT``
     - Inverts ``BITS`` bits of the B2 bytes of the first ``COUNT`` STS-1 of
       the port in line order. Without ``COUNT`` every STS-1 of the port, or
       the event's slot, is errored.
   * - ``pm hold N``
     - Raises ``pm_strobe`` at the frame start of port 0 and holds it high for
       ``N`` receive cycles.
``spacing_swap`` (SONET, +100,−100 ppm, 20 frames) checks that no output head
justifies within 3 frames after an NDF that the transmit overhead unit makes
when the head's source or mode changes. ``INC_LEVEL`` 7 and ``DEC_LEVEL`` 9,
written at frame 3, keep most heads justifying whenever the spacing allows.
The map writes of frame 5 and the swap of frame 6 rotate outputs 1 to 24 of
port 0 by one input and exchange STS-1 #25 of ports 0 and 1, and outputs 1 to 8
of port 3 become SNCP groups protected by the same slots of port 2. Far-end
increments on port 0 (frame 8) and decrements on port 1 (frame 9) move the
fill of every head of those ports. AIS-P on the working inputs of port 3 from
frame 10 switches the selectors to port 2, whose sources get far-end decrements
at frame 14. Slots 40 to 47 of port 2 are unequipped from frame 9 and through
again from frame 13, and their sources get far-end decrements at frame 15.
Every change sends NDF at its head, and the hold-off check of the transmit
monitor ("Clock offset runs") and the model's payload check judge the frames
after it. The NDFs of one head must be at least three normal pointers apart,
because two NDFs three frames apart, with AIS-P or the start-up NDF before
them, expire the 8-frame LOP window of a far end (hoptr section), after which
the model rightly finds the payload lost. The run took 73 CPU seconds.

Each of these top-level runs has unit tests beside it that failed on the RTL
before the mend they hold and pass on the present RTL:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit test
     - What it checks
   * - hopoh ``justify_poh`` (``justify_poh_1x768`` in ``regress.list``)
     - About 900 justifications with every head's POH column in the one SPE
       column of the short row, so every case of moved POH bytes, with each
       record against the testbench's model
   * - hopoh ``hold_spe``
     - A port of STS-1 heads held four times, half a row to five rows, and
       257 records of SPEs whose J1 fell in hold, with their B3 and REI counts
   * - alarm ``rei_l_clip`` (``+mode768`` in ``regress.list``)
     - REI-L takes of 336, 1,144 and counts around 255, 1,536 and 6,144 on
       every port, against the clip of the line mode
   * - csr ``pm_reset``
     - ``PM_SECONDS`` 0 after transmit resets of 1, 2 and 40 cycles under a
       high ``pm_strobe``, and 1 after one edge
   * - esgen ``swap_spacing``
     - A lane-swap map taking effect at frame 7 at 150 ppm, then far-end
       increments on every head: none of 330 output heads justifies before
       frame 11
   * - xc ``ndf_scan``
     - Swaps, SNCP switches, multicast and a reset in row 3: every spacing
       restart on ``hold`` matches a report of its row 3 source
   * - lo ``cfg_tables``
     - ``VT_CFG`` and ``TX_VT_CFG`` of six VTs after the sweeps and after
       writes. It fails on the old RTL in the macro build only
       (``make test-units-macros``)
   * - lo ``ndf_v2``
     - Eight VTs moved by NDF or by three new pointers with the old, the new,
       both or neither offset in the V2 frame, and one NDF back

``alarm_ctrl_read`` (seed 93, 14 frames, ``--std sonet,sdh,sonet,sdh``) writes
``IRQ_CTRL`` 1, ``SLOT_MASK`` 0x1A5, ``PORT_MASK`` 0x5A and ``CA_ENABLE``
0x0F0F in frame 2. Frame 3 reads each of the four twice in a row and frame 4
five times more in another order, ending on ``CA_ENABLE``, and every read must
give the written value (``check reg``). With that ``CA_ENABLE``, UNEQ-P gives
AIS downstream on the SONET ports, so C2 0x00 on STS-1 #11 of port 0 from
frame 5 must bring AIS-P on its transmit output, which the model checks. A
copy of the RTL whose control registers take the write data of every cycle
without a write (mutant row 37) failed 10 of the 14 reads, each giving 0, and
the model found the AIS-P missing, in the default and in the macro build. The run is in ``make test`` on the default
build and in ``make regress`` on the macro build. It took 34 CPU s on the
default build and 90 CPU s on the macro build, with other jobs running beside
it.

The alarm unit test ``ctrl_regs`` (seed 52) writes random values to the four
registers in three rounds with random standards and group maps. It reads
each twice in a row and then 16 times in a random order, between reads of
``IRQ_STATUS`` and ``SLOT_STATE`` and writes of 0 to ``SLOT_EVENT``, and then
compares the actions of 96 path defects and TIM-S on random ports with the
written ``CA_ENABLE``. Last, ``irq`` raised by the PLM-P event of one slot
must stay high over three reads each of ``IRQ_CTRL`` and ``SLOT_MASK`` and
fall once ``IRQ_CTRL.EN`` is cleared.

Clock offset runs
-----------------

The transmit monitor of the harness interprets the pointer of every output head
as a far end would. An increment or decrement must come at least 4 frames after
the head's previous increment, decrement or NDF, whether that NDF moved a locked
pointer or was the first pointer after AIS-P, a framing loss or a regroup. This
is the pointer generator rule of G.707 and GR-253, so it holds for every run
and every value of ``MIN_SPACING``, and the run fails with a line such as
``port 0 slot 0 frame 9: increment 3 frames after an NDF``. The first eight
violations are printed as they happen.

The model follows the justifications of every head with an ideal elastic store
that uses the ``INC_LEVEL``, ``DEC_LEVEL`` and ``MIN_SPACING`` written in the
run, or their reset values. An NDF sent by a through head restarts the spacing
of the head's source as a justification of the source in that frame would, so
a source that also feeds its own output is held off there too. The store
decides where the block decides, 102 ``tx_clk`` cycles before the head's H1
is on ``tx_data`` (3 in the pointer generator, 48 in the cross-connect and 51 in
the transmit overhead unit), and counts only the receive bytes that are in the
store then. A byte counts 9 or 10 ``rx_clk`` cycles after its line word (the
framer, the line and pointer units, and the edge that writes the store's input)
plus 5 ``tx_clk`` cycles of the crossing. The starting fill is taken from the
block's first justification. A head passes when its net justification count
over the run is within one of the ideal store's.

Because both sides pause for the three overhead columns, 0 to 3 bytes of a slot
can be in flight at the decision, and the number changes as the two frame
phases drift. The run with ``--rx-phase 4061`` at -100,+100 ppm moves the
overhead columns of every receive port through that window within 40 frames.

AIS timing sweep
----------------

The run ``ais_timing_sweep`` places LOP-P declarations at every offset from 0
to 399 cycles before the transmit H1 of an output head that carries the
declared input. The offset is counted from the input slot's own H2 in the frame
of the declaration to the output head's next H1, in whole cycles. Each
declaration is one NDF, three normal pointers and eight NDF with the same
offset, so that the LOP window restarts at a known frame and LOP-P is declared
at the eighth NDF.

Three means spread the offsets:

* At +100,−100 ppm the receive frame moves 7.78 cycles a frame against the
  transmit frame.
* ``--rx-phase`` places each port 100 cycles further from the H1 than the one
  before, so each port covers one quarter of the range in 14 frames.
* The cross-connect map sends each declaring input to an output head 0 to 7
  rounds later (``xc map``, working mode, swapped in at frame 5), which adds 0
  to 7 cycles. In each of the frames 17 to 30 every port declares on eight
  inputs, one for each round difference, so the offsets of one frame lie one
  cycle apart and overlap the next frame's. Port 0 also sends inputs to heads
  1 to 32 rounds earlier in its first four frames, which fill the offsets
  below its first one.

The phases in ``dv/tests/top.list`` were found with a short run of the same
scenario, which gave the offset of each port's first declaration. Moving a
port's ``--rx-phase`` by one word moves its offsets by one cycle the other way,
so you must repeat that step when the receive or transmit latency of the block
changes.

The scenario line ``ais_sweep 0 399`` names the offsets that the run must reach.
The model prints the offsets reached and the lowest and highest of each port,
and the run fails when an offset of the range is missing. Each declaration
must give all-ones H1H2 at the output head's first H1 when that H1 comes at
least 300 cycles after the declaration (status latency, column delays and
margin), and at the second H1 otherwise, and the first all-ones byte within
the AIS bound of the behavior table. An output head that the map or the
selector has moved to another input is not expected to send the AIS of the
declared input.

SNCP switch time
----------------

The selector of an SNCP group applies its rules once per row, from the SF and
SD that the alarm unit latches at the start of every row of the transmit frame,
and its choice holds for the output row that starts 48 cycles later
(cross-connect section, "Selector"). The model steps the selector of every
output head at the start of each line row, and takes the snapshot as 99 cycles
before it, uncertain by 32 cycles. ``HOLD_OFF`` and ``WTR`` count 9 rows a
frame. The model knows a declaration only within a span:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Span
   * - AIS-P, LOP-P
     - From the input's H2 byte for 200 cycles, or for one row where only the
       AIS action of a member shows the defect.
   * - EXC, DEG of the path
     - 200 cycles either side of the path record, which leaves after the H4
       byte, four rows after the B3 byte that it counts.
   * - Port failure (LOS, LOF, AIS-L)
     - From the start of the receive frame in which the failure is declared
       or cleared to one row after the end of that frame.

Where a span and the selector latency (228 cycles) cross a snapshot, the model
keeps both outcomes as candidate selector states. The line shows the output
only at H1H2 and in the payload, so the candidates are told apart in two ways:

* In a row whose source differs between the candidates, the first 8 payload
  bytes of the head are looked up in the receive history of each possible
  source, and the candidates whose source did not send them are dropped. A
  source in AIS-P has no history, so its rows tell nothing.
* At each H1 the NDF bit must show whether the head's source in row 3
  differs from its source in row 3 of the frame before. A switch in rows 0 to
  3 is announced in the same frame and one in rows 4 to 8 in the next, and a
  switch and a switch back before row 3 give no NDF. NDF without a source
  change is allowed where the source itself may have sent a new pointer, and
  an all-ones H1 rules out only the candidates whose source cannot be sending
  all ones.

A port failure is known to the model only at the end of its receive frame. The
model therefore judges each step two frames late, when every declaration before
it is known, and follows the line in the meantime with a replay of the later
steps. Reads of ``SWITCH_COUNT`` and ``SEL_STATE`` are judged at the same
point. A read within 200 cycles of a row start may show that row's switch or
not, so ``SWITCH_COUNT`` then has one switch of slack each way and
``SEL_STATE`` is not judged.

Every switch is measured from the span of the latest condition change of
either source to the first output byte from the new source, the ``out.tt`` row
start of the switch row, and the model prints each switch with its row and
its time in cycles. A switch fails the run when it comes more than 38,880
cycles (125 µs) after the end of the span, with ``HOLD_OFF`` frames added, or
the larger of ``WTR`` and ``HOLD_OFF`` for a switch after a condition has
cleared. A condition that was already there when a swap gave the head its
entry is counted from the first snapshot under that entry, because a head in
working or protect mode clears its timer. That bound is the requirement's. The row rule itself gives at most
the selector latency plus one row plus 48 cycles (about 4,600 cycles), which
the xc unit test ``late_snapshot`` checks. The report line of the run gives the
longest switch beyond its wait, counted from the end of its span, which is the
figure held against the bound, and from the start of its span. A port failure
has a span of about a frame, so the second figure can then exceed the bound
without a fault.

The worst case is a declaration that reaches the staging set of the alarm unit
just after a row snapshot, which the switch then follows by more than one row.
``sncp_snapshot`` (seed 44, 14 frames, ``make test``) produces it on all four
ports. The heads of rounds 0 to 47 of each port select STS-1 #1 to #48 as
working and #49 to #96 as protect, and AIS-P starts on every working input in
frame 8. Within a port the H2 of each round comes one cycle later than the one
before, and ``--rx-phase 38743,38733,38723,38713`` moves each port 10 cycles
earlier than the one before, so that the declarations of every port fall on
both sides of the snapshot of row 3 of one transmit frame. A head whose
declaration makes that snapshot switches in row 3 and sends NDF in the same
frame, and one that misses it switches in row 4 and sends NDF in the next
frame, so the run checks both announcements of the row 3 rule.

The scenario line ``sncp_snapshot 16`` makes the run fail unless some input
round has one declaration that missed the first row snapshot after it and one
that made it, with span starts at most 16 cycles apart. The model prints the
closest pair. If the receive or transmit latency of the block changes, the run
can fail this check, and the phases must then be found again with a short run
that prints the switches of every head. Moving every phase by one word moves
the H2 of every input one cycle later against the snapshot. With
``--rx-phase 38713,38703,38693,38683`` 191 of the 192 declarations made the
snapshot, and with ``38773,38763,38753,38743`` 168 missed it.

In the run with the listed phases, rounds 0 to 30 of port 0, 0 to 20 of port
1, 0 to 10 of port 2 and round 0 of port 3 missed the snapshot, and the rounds
after them made it. The sweep of the alarm unit reads the rounds in order, so
a later round can still be taken by a sweep that has passed an earlier one.
The last round that missed had its H2 128, 148, 168 or 188 cycles before the
``out.tt`` start of row 3, and the next round made it with one cycle less. The
64 switches that missed came 4,448 to 4,508 cycles after the H2 of their
input, and the 128 that made it 111 to 187 cycles after it, against the bound
of 38,880 cycles. All 192 were told apart by the H1, and the 128 in row 3 also
by their payload. The run took 103 CPU s.

Mutants
-------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs, applied to
a copy of the sources and never to the product. A unit's share of the 30 drawn
one-line faults is drawn into the table once its own tests pass (``make
mutants-draw UNIT=<unit>``). Row 37 was not drawn: it is a fault reported from
outside, which passed every test of the lists and is kept in the table with
the test written for it. ``make mutants`` applies each row to a copy of the sources,
checks that the copy elaborates and compiles, and runs the unit test that the
row names (a row that names only its unit runs the unit's list until a test
fails). A row that every test passes counts only when
its eqy proof in ``dv/mutants/proofs`` holds or the table gives a waiver.

The ``aoh_lo`` rows were drawn after all 47 tests of ``dv/tb/lo/tests.list``
passed. Row 5 of ``aoh_rxline`` was removed because its fault failed lint,
which left that unit one data row short of its share. Row 31 was drawn in its
place with the ``shuf`` draw and the operator list of ``dv/mutants/mutants.py``,
because its ``draw`` command then added no rows to a unit that already had
some.

The per-slot RAM move of ``aoh_hoptr``, ``aoh_hopoh`` and ``aoh_bermon``
removed the lines of rows 6, 8, 10, 12 and 26, so those rows and the proof of
row 10 left the table, and row 7 follows its unchanged line to its new
number. ``make mutants-draw UNIT=<unit> CONTROL=<n> DATA=<n>`` drew rows 32 to
36 in their place with the same ``shuf`` draw and operator list, each of the
kind of the row it replaces, from lines not already in the table. Rows 32 to 35
were killed by tests of the list at their first run. Row 36 sets the
``h1_taken`` flag in the reset entry of the ``aoh_hoptr`` table and passed
every hoptr test, so ``h1_in_sweep`` was written for it. That test releases
reset in the H1 column, so that rounds 20 to 47 of every lane take their H1
byte inside the clearing sweep and their H2 byte after it, and it fails the
copy in frame 16, where the LOP window of those slots ends one frame late.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Row
     - Fault
     - Result
   * - 29
     - ``aoh_lo_tx_regs.sv`` line 105, ``sel.active`` set by ``TX_CFG.ENABLE``
       or by the lane having no error and no sweep (``&&`` to ``||``)
     - Killed. The copy passed lint, compiled and passed ``smoke`` seed 1,
       and ``reset_tx`` seed 1 then failed with ``TX_STATUS`` reading ACTIVE
       after the sweep while ENABLE was clear.
   * - 30
     - ``aoh_lo_regs.sv`` line 175, ``busy`` kept set at the acknowledge
       (``1'b0`` to ``1'b1``)
     - Killed by ``smoke`` seed 1 through the checker of ``aoh_lo_regs``,
       which requires the access engine to be idle in the cycle after an
       answer without a new request. Before that check the copy passed all 47
       tests, because the engine only went on stepping and repeating reads
       that no port shows outside ``ack``.
   * - 31
     - ``aoh_rxline.sv`` line 123, read enable of the B2 parity RAM held low
       (``1'b1`` to ``1'b0``)
     - Killed by ``oof_lof`` seed 1 of ``dv/tb/rxfrm``, whose B2 counts of
       every port read X against 0. Run as a whole list, the copy first passed
       ``align_192`` and ``align_768``, which do not compare the B2 counts.
   * - 37
     - ``aoh_alarm_regs.sv`` line 117, the write condition of ``IRQ_CTRL``,
       ``SLOT_MASK``, ``PORT_MASK`` and ``CA_ENABLE`` negated
       (``access && we`` to ``!(access && we)``). A write then lands one
       cycle late, and a read of one of the four, which carries write data 0,
       clears it.
     - Passed all 26 earlier alarm unit tests, which read each of the four
       at most once after writing it. Killed by the alarm unit test
       ``ctrl_regs`` seed 52, whose second read of ``IRQ_CTRL`` gives 0, and
       at the ports of ``aoh_top`` by the top-level run ``alarm_ctrl_read``
       (below, "Scenario runs").

Random runs
-----------

``--scenario random`` draws a whole run from ``--seed``. The draw gives each
port's standard (unless ``--std`` is given), a concatenation map per port that
mixes STS-1 with STS-3c, STS-12c, STS-48c and STS-192c (and STS-768c in
1 × STS-768 mode, unless ``--map`` is given), and a list of events. The events
are justifications, NDF and silent pointer jumps, AIS-P, LOP-P from invalid
pointers or from repeated NDF, UNEQ-P, B1, B2 and B3 errors, REI-P, AIS-L,
RDI-L, LOS, K1/K2 and S1 changes, cross-connect bank swaps, SNCP protection
and register reads during traffic. Without ``--frames`` the run is 32 frames
long.

::

   build/default/aoh_sim --ports 4x192 --scenario random --frames 32 --seed 41

The run prints its plan in the syntax of the scenario files before it starts,
so you can save the lines to a case file and replay a failing seed as an
ordinary scenario. Events are spaced so that the specification decides the
outcome of each.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Event
     - Rule
   * - Any pointer, AIS-P, LOP-P, UNEQ-P, B3 or REI-P episode
     - One at a time per path, with 4 to 6 quiet frames after a pointer change
       so that the 3-frame spacing of the interpreter never applies.
   * - AIS-L and LOS
     - No path episode on the port from 2 frames before to 6 (AIS-L) or 8
       (LOS) frames after the end.
   * - RDI-L, K1/K2, S1
     - One at a time per port, and never during AIS-L or LOS.
   * - LOP-P from repeated NDF
     - One NDF, three normal pointers and then nine NDF with the same offset,
       so that the LOP window restarts at a known frame and both LOP rules fall
       on the eighth NDF.
   * - LOP-P from invalid pointers
     - Nine or ten frames with an offset above 782, so that the words are
       never taken as new pointers.
   * - Bank swap
     - Two to four per run, at least 7 frames apart, so a short run may hold
       fewer. The first one drawn falls on a frame that already holds other
       events.
   * - SNCP defect
     - One at a time per input head, and cleared before the group leaves SNCP
       mode. A defect that does not overlap the one before starts at least
       ``WTR`` frames after it has cleared.
   * - Every episode
     - Ends 4 frames before the end of the run.

A silent jump keeps the old framing at the receiver until the third new
pointer, and the harness's payload trackers follow the line order across it.
When the new offset passes the port's increment or decrement vote against the
old one, the receiver takes the first frame as a justification and its framing
moves by one byte until it accepts the new offset at the third new pointer, 3
frames later. The trackers skip that group for the 7 frames of the episode,
and the drop tracker then waits for a mark at the new offset. A tracker that
has not yet taken the SPE number of a slot when the jump is sent skips the
slot for the same 7 frames (8 on the transmit side) and starts again at the
next mark.

An unequipped path sends zero bytes in place of the payload pattern. The
trackers count them as wrong bytes, and a run with UNEQ-P leaves the byte check
to the model. Zero bytes never set or move the SPE number of a tracker,
because in an STS-48c or STS-192c some members have three pattern positions in
a row at which zero implies the same wrong number (``uneq_192c``).

A pointer event that restarts the SPE (NDF, AIS, invalid pointers), LOS, OOF,
AIS-L, UNEQ-P or a slip restarts the drop tracker of the slots it touches for 4
frames (10 for a slip), from the frame start of the event's own port. The ports
of a 4 × STS-192 run begin their frames at random phases, up to a frame apart.
Seed 212 failed while that restart came at the frame start of port 0: port 1
begins its frames 20,776 words before port 0, so the NDF of slot 391 from offset
28 to 706 in frame 17 left its SPE of 1,461 bytes, which the hoptr section's
SPE marks give, on the drop bus before the tracker restarted. The same seed
showed that the model held every byte of a line word with LOS, where the
receive framer holds the output words that start in such a line word. Port 3
begins its frames at byte 3 of its lanes, so the B3 byte of slot 766, one of
the last three bytes of frame 8, came in the first line word of LOS but in an
output word that started in the word before. The block counted its difference
from the parity, one bit, as the receive framer section asks, and the model now
takes for every byte the LOS of the line word in which its output word starts.
``ndf_lead_port`` and ``los_b3`` (see "Scenario runs") hold the two cases.
Both were found with ``--trace-slot SLOT``, which makes the harness print the
drop marks, tracker restarts and length errors of one slot, the frame starts of
its port, and the model's pointers, J1 marks, B3 checks and hold edges for it.

The model checks a random run as it checks a directed one. The harness also
reads back the accepted K1/K2 (``APS``) 5 frames after a change and the
accepted S1 (``SSM``) 11 (SONET) or 6 (SDH) frames after one.

Each bank swap is drawn as a new active map, and the plan writes the standby
entries that differ from it as ``xc map`` lines in the frame of the swap, one
line per output group. The standby bank holds the map that was active before
the previous swap, so the plan keeps track of both banks. The maps are drawn as
follows:

* Output groups take input groups of their own type, in any port, so members
  follow their head in order.
* For about two thirds of the group types, two to eight groups of the type are
  rotated among themselves, within 384 STS-1 per swap.
* The first swap also sends one input group to two to four other output groups
  of its type (multicast), where the map has three groups of a type that fits.
* A quarter of the moved groups get protect mode with their source as protect
  and a drawn group of the same type as working.
* In a run with two swaps or more, the last swap and a quarter of the others
  after the first return to the identity map. Such a swap needs no write when
  the standby bank still holds that map.

Two frames after a swap the harness expects ``SWAP``
to show the other bank with no swap pending, ``SWAP_COUNT`` to count it and up
to eight of the written head entries to read back from ``MAP_ACTIVE``. The
model checks the response of every map write.

The model follows the active map through every swap, and the transmit
monitor takes the source of each output group from it at each head pointer
(the same path as in the SNCP runs). An output group whose source changes must
send NDF with the offset of the new source's J1 in the first frame from the new
bank, and every SPE byte of the new source must then follow once and in order.
Silent pointer jumps, slips and their quiet frames are applied to the output
slots that carry the input group at the time. A build without the
cross-connect must answer DECERR to the swap request and to ``SWAP_COUNT``, and
its output keeps the identity map.

SNCP protection is drawn from a random stream of its own, so every other event
of a seed is the same as in a run without it. In four of five swaps that draw a
new map, the plan puts one to four output groups into SNCP mode, within 96
STS-1, each with a working and a protect input group of its own type (STS-1 to
STS-48c). Three quarters of the swaps that follow, the swaps to the identity
map included, keep the SNCP groups of the swap before, so a group stays in
SNCP mode for one or more swap intervals. Before the first SNCP swap the plan
writes the selector settings:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Setting
     - Draw
   * - ``HOLD_OFF``
     - 0 in half of the runs, 1 or 2 frames in a quarter each.
   * - ``WTR``
     - 0, 1 or 2 frames.
   * - ``CTRL.REVERTIVE``
     - Set in half of the runs.

Each SNCP group then gets up to three defects on its sources, in turn on the
working, the protect and the working source, and one in five of them on the
other source instead. A defect is AIS-P of 3 +
``HOLD_OFF`` to 5 + ``HOLD_OFF`` frames, or, in a quarter of those that have
room, LOP-P from nine or ten invalid pointers. Those lengths make the selector
switch unless the other source is failed as well. A third of the defects after
the first overlap the one before, so that both sources are failed for a while
and the selector must stay or return. A defect is placed only where its input
head and port are free of the other episodes, so a busy run draws fewer. The
line defects of the other draws (AIS-L and LOS) can fall on an SNCP source
too. The plan reads ``SWITCH_COUNT`` and ``SEL_STATE`` of every SNCP head
before its entry can change, and the model judges both. The ``drawn`` line of
the plan counts the SNCP groups and defects. Of seeds 201 to 211 and 213 with
28 frames, 9 of the twelve 4 × STS-192 plans and 9 of the twelve 1 × STS-768
plans drew SNCP groups, and 8 and 7 of them drew defects on their sources.

The model predicts every selector switch of the SNCP groups and checks it at
the line ("SNCP switch time"). On the row selector, seed 210 of ``make test``
(4 × STS-192, 28 frames) made three switches, one of them on LOS of the port
of a working source. The SNCP seeds of ``make regress`` made four switches
(seed 208, 1 × STS-768), three (202), one (209) and none (205, 1 × STS-768,
whose two sources failed within a frame of each other under a ``HOLD_OFF`` of
2). Of the older seeds of that list, 42, 44, 45, 102, 105 and 212 now draw SNCP
groups as well, and so does seed 47 of the ``noxc`` build, where every
cross-connect access must answer DECERR. All of these runs passed, seed 212
once its drop tracker and model faults were mended (above).

Random seed 213 (4 × STS-192, 28 frames, ``make regress``) showed that the
model placed the end of a port failure too late. A revertive group with a
``WTR`` of 2 had its working source on port 1, which had LOS in frames 8 to 10.
The selector takes the end of LOS from the change of the line status at the
start of frame 11, so the block returned to the working source at row 4 of a
later frame. The model had taken the end at the H2 pointer record of frame 11
and allowed the return only from row 7. The model now gives the end of a port
failure the same frame span as its start (table above), and the run passes.
``sncp_los_revert`` (SDH, 17 frames, seed 213, ``make regress``) holds the case
alone. Its swap puts two heads into SNCP mode while their working sources on
port 1 have LOS, and they return to them two frames after LOS ends. With a
``WTR`` of 1 the return falls on all-ones bytes of the working sources, which
have not yet left AIS at the transmit side, so the run would pass on the old
model as well.

The printed plan holds the ``xc map`` and ``xc_swap`` lines, so a failing seed
can be replayed from a case file with the same ``--std`` and ``--map``. A drawn
map of 4 × STS-192 differs per port, which ``--map`` cannot give, so to replay
such a run you give ``--map`` to the random run as well.

Low-order lane
--------------

``--lo PORT:STS48`` enables one ``aoh_lo`` lane in the receive domain and gives
its 48 slots VT structure on the line. The option sets the lane's map entries
to three STS-1 on a SONET port and to STS-3c on an SDH port, so the lane fits
its mapping, and the harness writes ``LO_CFG`` with the rest of the
configuration, before any slot has a pointer. Every VT then carries a fixed
pointer, V5 with correct BIP-2 and label ``010``, a J2 trace of its standard's
length (16 bytes with the CRC-7 marker on SDH, 64 bytes ending in CR LF on
SONET), N2, K4 at 0 and a payload pattern. VT ``v`` starts with pointer
``(37v + 5) mod 78`` (VT1.5) or ``mod 105`` (TU-12), so no V5 is in the V1
frame. The head's H4 counts the multiframe as for every other slot.

``--lo-alarm`` adds the checks that need the VT side of ``aoh_alarm`` and
``aoh_bermon``: ``VT_STATE`` of region 1, ``VT_EBC`` of region 8 and the
transmit side. It puts the lane's slots in add mode in ``aoh_txoh`` (the
VC-4 heads alone on SDH, whose members take the head's mode) and writes
``TX_CFG`` for the same lane, so every transmit VT is built with the reset
``TX_VT_CFG`` (pointer 0, label ``001``).

Scenario lines of the form ``frame F port P vt V KIND [VALUE]`` act on VT ``V``
of the lane (the VT number of the lo section).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Kind
     - Effect from the next multiframe
   * - ``ais on``, ``ais off``
     - Every byte of the VT all ones, V1 to V4 included. The first V1V2 after
       ``off`` carries NDF with the old pointer.
   * - ``invalid on``, ``invalid off``
     - Pointer offset with bits 9 and 8 set, out of range and never an
       increment or decrement.
   * - ``ndf N``, ``inc``, ``dec``
     - One new pointer with NDF, or one justification. The VC is placed at
       ``N`` from the byte after that V2, and the bytes before its first V5
       carry payload. Keep the pointer away from the V3 frame boundary
       (offsets 25 and 26, or 34 and 35) for a justification.
   * - ``label L``, ``rdi on``, ``rei on``, ``rfi on``
     - V5 fields of every following V5.
   * - ``bip2 N [B]``
     - Inverts one (``B`` = 1) or both BIP-2 bits of the next ``N`` V5 bytes.
   * - ``j2 TEXT``
     - Sends another J2 trace.
   * - ``lom on``, ``lom off``
     - H4 of the VT's head stuck at phase 0, which gives LOM after 8 frames and
       puts every SPE of the slot in the V1 frame until then.
   * - ``exp_label L``
     - Writes ``EXP_LABEL`` of the VT in ``VT_CFG``.

The model takes the lane's receive bytes from its own line model and runs the
lo section on them: the multiframe from the head's H4 with the LOM rule of the
hopoh section, V1V2 with the pointer rules of the hoptr section per
multiframe, V5 placement from the byte after V2 for a new offset (NDF, the
third equal new pointer, or the V2 at which the VT reaches NORM) and from V3
for a justification or a state other than NORM, BIP-2 over complete VCs,
REI-V, RFI-V,
label, RDI-V and ERDI-V with their persistence, one record per VT and
multiframe, and the action of each record. It then checks:

* every drop byte of the lane against the line, ``drop_ais`` against the
  action of the VT (or LOM of the SPE) byte by byte, and ``drop_v5`` on each V5
  byte of a VT in NORM without either, from the VT's first record on,
* ``LO_STATUS``, ``SLOT_MF``, ``VT_STATUS``, ``VT_POINTER`` and ``VT_PJE``
  against the model's values in the span of the register bridge,
* with ``--lo-alarm``, ``VT_STATE`` in the span of the status channel,
  ``VT_EBC`` of the second between the last two PM edges (BIP-2 and REI-V
  counts on SONET, errored records on SDH), and every transmit V5 after the
  first two of a VT: BIP-2 over the previous VC as sent, the label, RDI-V
  against the action of the receive VT, K4 ERDI-V, and the REI-V bits against
  the receive records with BIP-2 errors.

The harness reads the tables of the VTs named in the scenario every frame and
those of all VTs at the end. AIS-V is timed from the record that declares it to
its first drop byte (target 2 for VT and TU), and the run prints the worst
time against the bound of the behavior table (500 µs on SONET, 1,000 µs on
SDH). The payload trackers of the harness check only the SPE length of the
lane's slots, because the model compares their bytes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Scenario
     - Events
   * - ``lo_vt15``
     - VT1.5 on lane 6 (``--lo 1:2``): LOP-V from invalid pointers until
       frame 14, AIS-V from frame 14 to 28, UNEQ-V and PLM-V from the labels,
       BIP-2 errors and REI-V bits from frame 15, NDF, increment and decrement
       at frame 16, LOM of one STS-1 from frame 20 to 30, and PM edges at
       frames 14 and 26.
   * - ``lo_tu12``
     - The same on TU-12 on lane 9 (``--std sdh --lo 2:1``), with VC-AIS and
       RDI-V in addition and LOM of one VC-4 (63 VTs).
   * - ``lo_ndf_v2``
     - VT1.5 on lane 6 with ``--lo-alarm``: at frame 16, NDF on nine VTs whose
       old offset, new offset, both or neither lie in the V2 frame (offsets 0
       to 25), and PM edges at frames 14 and 26.

``dv/tests/top.list`` runs each scenario for 36 frames without and with
``--lo-alarm``. The persistence rules count multiframes of four frames, so the
runs are as long as the slowest entry: the VTs reach NORM about 13 frames
into the run, the labels are accepted about 20 frames later, and LOM clears
about 5 frames after its H4 is right again. RDI-V on SONET (10 multiframes) and
TIM-V (3 whole traces, at least 192 frames on SDH) do not fit a short run and
are not in these scenarios.

``lo_ndf_v2`` (28 frames, seed 65) moves VTs 300 to 305, 308, 310 and 312 with
NDF. The new offsets are 0, 3, 12, 20 and 25 in the V2 frame and 50, 60, 70 and
90 outside it, from old offsets of 5 to 66. The model expects ``drop_v5`` on
the V5 at the new offset from the byte after the V2 that carries the NDF, and
no mark on the byte at the old offset. No BIP-2 error or REI-V bit is sent, so
``VT_EBC`` of the second from frame 14 to 26 must read 0 for every moved VT.
That second holds the record after the NDF multiframe, which counts its V5
bytes. The run took 101 CPU seconds.

``--vt-tables`` checks the per-VT configuration tables at the ports, with or
without a lane enabled. After the configuration the harness reads ``BUILD``
and polls ``LO_STATUS`` and ``TX_STATUS`` until neither shows ``CLEARING``. It
then reads ``VT_CFG`` and ``TX_VT_CFG`` of VTs 0, 1, 27, 28, 1,343 and one VT
drawn from the seed, which must answer OKAY with the reset values 0x001 and
0x100, writes a value into every defined field of each entry, different for
each VT, and reads the entries back. A wrong word, an error response or a check
that has not ended by the end of the run fails it. The ``macros`` run of
``dv/tests/top.list`` (16 frames, seed 33) carries the option, so the RAM macro
build of the tables is checked in ``make regress``. That run took 105 CPU
seconds.

Path overhead defects
---------------------

``path_defects`` raises and clears the label, G1, H4 and trace defects of
``aoh_hopoh`` on their own STS-1 slots, with ports 0 and 2 SONET and ports 1
and 3 SDH. Each defect is held long enough for its integration, and the run
is as short as the slowest of them allows. The J1 trace needs three whole
16-byte messages to raise TIM-P and three more to clear it, 96 frames from the
first message that the slot takes, so TIM-P has its own run of 103 frames. Both
runs use the same file::

   build/default/aoh_sim --scenario path_defects --std sonet,sdh,sonet,sdh --frames 36 --seed 51
   build/default/aoh_sim --scenario path_defects --std sonet,sdh,sonet,sdh --frames 103 --seed 52

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - Defect
     - Port, STS-1
     - Stimulus
   * - PLM-P
     - 0 to 3, 10
     - ``EXP_C2`` and C2 are ``0x02``. C2 is ``0x13`` from frame 6 to 12, and
       from frame 22 to 28 on port 0, whose add slot first sends the server
       code of the reset for 20 frames.
   * - PDI-P
     - 0, 11
     - C2 is ``0xE3`` from frame 6 to 12.
   * - VC-AIS
     - 1, 11
     - C2 is ``0xFF`` from frame 6 to 12.
   * - UNEQ-P
     - 2 and 3, 11
     - C2 is ``0x00`` from frame 22 to 28 on port 2 and from frame 6 to 12 on
       port 3, with the rest of the SPE equipped.
   * - RDI-P, ERDI-P
     - 0, 12 to 15
     - G1 bits 5 to 7 are ``100``, ``010``, ``101`` and ``110`` up to frame 14.
   * - RDI-P
     - 1, 12 and 13
     - G1 bits 5 to 7 are ``100`` and ``110`` from frame 6 to 12. The SDH port
       reports ERDI ``000``.
   * - LOM
     - 0 and 1, 16
     - H4 keeps one phase from frame 8 to 17.
   * - TIM-P
     - 0 and 1, 20
     - ``TRACE_16`` and ``TIM_EN`` are set, also on the SONET port, and a trace
       that differs from the expected one starts with its byte 0 in frame 5.
       The expected trace is sent from frame 53. TIM-P is raised at the J1 of
       frame 52 and cleared at the J1 of frame 100, and the record that carries
       it can fall in the next frame.
   * - Accepted trace
     - 0 to 2, 20
     - The 64-byte trace of port 2 starts at its byte 60 in frame 5, so that its
       CR and LF align the slot in frame 8 and its first whole message ends in
       frame 72. The accepted traces are read in frames 30, 60, 76 and 101.

The ``poh`` scenario action writes ``EXP_C2``, the expected trace and the
trace settings of a slot, and ``poh watch`` makes the harness read
``SLOT_STATUS`` of region 5 and ``SLOT_STATE`` and ``SLOT_EVENT`` of region 1
for the slot once a frame, writing back the event bits that it read.
``poh capture`` reads the slot's 64 bytes of the accepted trace (region 7). The
``h4`` action holds the H4 phase of a slot while it is on. The ``j1`` action
sends a trace in the port's format, and ``j1 TEXT 16`` or ``j1 TEXT 64 FIRST``
choose the format and the byte sent in the event's frame.

The model dates every path state by the H4 byte of the record that carries
it. A read of ``SLOT_STATUS`` must show the UNEQ, PLM, PDI, VC-AIS, RDI,
ERDI and LOM fields of the state in force 3 µs before the read or of a later
state up to 45 µs after it, because the block may change a field at its C2 or
G1 byte, up to three rows before the record. A read of ``SLOT_STATE`` must show
the slot's flags, and its action record while no pointer or port defect is
present, of the state in force 4 µs before the read or up to 2 µs after it.
``SLOT_EVENT`` must have the bit of every flag that changed between the last
clear and the read, and no other path bit, with the same margins. The
frame of every entry and exit is therefore checked to within a third of a
frame.

TIM and ``TRACE_STABLE`` in ``SLOT_STATUS`` change at the J1 byte that
completes a message, five rows before the record. The model dates them by that byte,
and a read must show the state in force 4 µs before the read or a later one.
The model also keeps the accepted trace RAM as the trace rules write it. Each
byte of a ``poh capture`` read must be the last byte written at its position,
or the byte before it when the last one was written less than 4 µs before the
read. Positions that no byte has reached since the start are not judged, and
neither is byte 63 after an LF that aligns a 64-byte trace at another position,
because the hopoh section does not say whether that LF is written.

The drop bus must carry AIS for PLM-P and VC-AIS, for UNEQ-P and TIM-P as
``CA_ENABLE`` gives, and for the server defects, as in the other runs. STS-1
numbers 10 and 20 of ports 0 and 1 and number 11 of ports 1 to 3 are switched
to add mode in frame 6, and the code in G1 bits 5 to 7 of each must be the
code of the action record of the receive slot within the behavior table's
bound (one frame on SONET ports, two on SDH ports) plus 4 µs. A G1 byte is
judged once the model has closed the receive frames of every port up to the
byte, because a path record dated before the byte can belong to a frame that
ends after it. A code other than the no-defect code must be held for 20 frames
(SONET) or one frame (SDH) before it changes.

TIM-P and ``TRACE_STABLE`` on the 64-byte format are not run, because three
whole 64-byte messages take at least 192 frames. The capture of one 64-byte
message and ``TRACE_STABLE`` staying clear on it are checked instead. The
``irq`` output is not compared, only the event bits behind it. The H4 phase is
held from frame 8, because the specification does not say whether the first H4
byte after reset is in sequence.

Formal proofs
-------------

``make formal`` proves properties of the asynchronous FIFO, the reset crossing,
the register bridge and the shared pointer state machine with SymbiYosys, the
SystemVerilog front end of Yosys (``read_slang``) and the solvers named in the
table. ``dv/formal/run_formal.py`` runs every task of every
``dv/formal/<set>/<set>.sby`` in ``build/formal/<set>/<task>``, prints the
result of each task as it ends, with its mode, depth, engine and CPU time, and
closes with the line ``N passed, M failed``. A task passes only when
SymbiYosys reports PASS. A failed or undecided proof, an error, a missing file
and a time-out (900 s a task) fail the task, and a failed task fails the
target.

Each set has a harness module ``aoh_<unit>_formal`` next to its ``.sby`` file.
It instantiates the RTL, drives the inputs freely and holds the resets for the
first three edges of each clock, because every flop starts at random. The reset
crossing set holds both resets until each clock has had three edges, as at
power-up, because a flop whose clock has not yet run still holds its random
value. The front end takes immediate assertions and a clocked
``assert property`` of one expression, but no implication or sequence, so each
property is built from harness logic and asserted as one expression. The same properties are written
as concurrent assertions in the bound checkers, which run in every unit test
and top-level run. The cover task of each set reaches the trigger of every
property, which shows that no proof holds only because its trigger cannot
happen.

The FIFO set and the ``bound`` and ``bmc`` tasks of the reset crossing set run with
``multiclock on``, in which each clock is a free input and the proof takes
every order of edges. The ``prove`` task of the FIFO set takes any ratio of the
clocks. These two tasks and the ``reset`` task of the FIFO set use
``dv/formal/lib/aoh_clock_ratio.sv`` with ``RATIO`` = 3, which allows at most
three edges of one clock between two edges of the other. The two 311.04 MHz
clocks give at most two at every phase.

The ``bmc`` task of the reset crossing set runs on two clocks as well. The
other tasks of the reset crossing set, the cover of the FIFO under resets
and the register bridge set run both domains from one clock (``multiclock off``
in the ``.sby`` file, or one clock net in the harness). On two clocks the PDR
engine needs about 225 CPU seconds for the release checks of the crossing
alone, which does not fit the budget of ``make formal``, and the two-clock model
of ``aoh_csr`` reached only 45 steps in four minutes, short of a bridge access
after a reset. These proofs cover the two clocks in phase, and the timing of the
synchronizers at other phases is left to the ``bound`` task and to simulation.
A trace on one clock is also a trace of the two-clock model, so the covers on
one clock show that the two-clock triggers can happen as well, in fewer steps.

Note that the front end ignores the ``anyconst`` attribute and drives the
variable with x, which the optimizer then folds to a constant. A harness that
needs a free constant uses a flop that keeps its own value and starts at a free
value.

.. list-table::
   :header-rows: 1
   :widths: 10 36 12 8 8 10 7 9

   * - Proof set
     - Property
     - Checker
     - Mode
     - Depth
     - Engine
     - Result
     - CPU time
   * - ``afifo``
     - No write is accepted over an unread word, and no read is accepted
       while no word is inside.
     - ``aoh_afifo_chk``
     - prove
     - full
     - abc pdr
     - PASS
     - 17.5 s, one task for the three rows
   * - ``afifo``
     - Every read returns the word written with the same index, for an
       arbitrary index and word, so no word is lost, duplicated or reordered.
     - ``aoh_afifo_chk``
     - prove
     - full
     - abc pdr
     - PASS
     -
   * - ``afifo``
     - A word inside is read at the latest on the third read request, so a
       word with k words ahead of it leaves within k + 3 requests.
     - ``aoh_afifo_chk``
     - prove
     - full
     - abc pdr
     - PASS
     -
   * - ``afifo``
     - With both resets free through the reset crossing, every read returns a
       word written in the reader's own reset epoch, so no word written before
       a reset of either domain is read once the reading half has been at rest
       after that reset.
     - ``aoh_afifo_chk``
     - bmc
     - 40 steps (two clocks), 60 cycles (one clock)
     - abc bmc3
     - PASS
     - 2.0 s and 6.6 s
   * - ``rst_xing``
     - A half starts to run only when the other half has been at rest (held,
       or still in the state its last reset gave it) since the start of the
       latest reset episode of either domain, a one-cycle reset included, and
       each half is held from the first edge of its own reset. One clock.
     - ``aoh_rst_xing_chk``
     - prove
     - full
     - abc pdr
     - PASS
     - 0.8 s, one task for the two rows
   * - ``rst_xing``
     - A request is withdrawn only after the other side has sampled it while
       its half was held, so no request takes the acknowledge of an earlier
       one. One clock.
     - ``aoh_rst_xing_chk``
     - prove
     - full
     - abc pdr
     - PASS
     -
   * - ``rst_xing``
     - The two rows above on two clocks, with ``RATIO`` = 3. The 40 steps
       reach a request kept up through a reset of its side and withdrawn
       after its acknowledge (step 34 of a two-clock cover run by hand).
     - ``aoh_rst_xing_chk``
     - bmc
     - 40 steps
     - abc bmc3
     - PASS
     - 46.8 s
   * - ``rst_xing``
     - A running half enters reset within 2 (half a, receive) or 3 (half b,
       transmit) edges of its own clock after a reset episode of the other
       domain starts. The checker holds 3 for both halves. Two clocks.
     - ``aoh_rst_xing_chk``
     - prove
     - full
     - abc pdr
     - PASS
     - 10.0 s
   * - ``rst_xing``
     - Each half is released within the cycles of the release table under
       "Resets": 16 and 18 cycles after a lone reset, and 28 (the half of the
       domain reset last) and 27 (the other half) after any other reset,
       power-up included. The checker holds 28 for both halves after a
       repeated reset, counted in edges of each clock. One clock.
     - ``aoh_rst_xing_chk``
     - prove
     - full
     - abc pdr
     - PASS
     - 4.1 s
   * - ``csr``
     - Every access gets exactly one response, of its own kind, and no access
       is accepted while one is open.
     - ``aoh_csr_chk``
     - bmc
     - 80 cycles
     - abc bmc3
     - PASS
     - 21.9 s, one task for the four rows
   * - ``csr``
     - The response comes within 37 cycles of the address handshake, with units
       that answer within 4 cycles, the wait for the crossing after a transmit
       reset included. The checker holds the access time-out instead (260
       cycles).
     - ``aoh_csr_chk``
     - bmc
     - 80 cycles
     - abc bmc3
     - PASS
     -
   * - ``csr``
     - An access to a receive region (2 to 8) answers SLVERR when the receive
       domain is in reset from its address handshake to its response.
     - ``aoh_csr_chk``
     - bmc
     - 80 cycles
     - abc bmc3
     - PASS
     -
   * - ``csr``
     - A good read carries the answer of its own access, so an answer that
       comes after its access was ended is never taken for a later one.
     - ``aoh_csr_chk``
     - bmc
     - 80 cycles
     - abc bmc3
     - PASS
     -
   * - ``ptr_fsm``
     - Alternating AIS and normal pointers give LOP by the ninth frame.
     - ``aoh_ptr_fsm_chk``
     - prove
     - full
     - abc pdr
     - PASS
     - 52.7 s, one task for the two rows
   * - ``ptr_fsm``
     - An NDF enable in the frame after an accepted justification is accepted
       at once, against the spacing of 3 frames.
     - ``aoh_ptr_fsm_chk``
     - prove
     - full
     - abc pdr
     - PASS
     -
   * - ``afifo``
     - Cover of every trigger above
     -
     - cover
     - 50 steps
     - smtbmc yices
     - PASS
     - 0.7 s
   * - ``afifo``
     - Cover of reads after resets of each domain and of a full FIFO after two
       receive resets, through the reset crossing, on one clock
     -
     - cover
     - 32 cycles
     - smtbmc yices
     - PASS
     - 1.2 s
   * - ``rst_xing``
     - Cover of every trigger of the first three rows, of a request kept up
       through a reset of its side, and of both halves released after three
       episodes of domain a, on one clock
     -
     - cover
     - 40 cycles
     - smtbmc yices
     - PASS
     - 1.4 s
   * - ``rst_xing``
     - Cover of each release time of the table one cycle before its bound,
       on one clock
     -
     - cover
     - 50 cycles
     - smtbmc yices
     - PASS
     - 2.0 s
   * - ``csr``
     - Cover of every trigger above, a good read after a dropped late answer
       and a wait of exactly the response bound included
     -
     - cover
     - 64 cycles
     - smtbmc yices
     - PASS
     - 20.5 s
   * - ``ptr_fsm``
     - Cover of every trigger above, from NORM and with each vote rule
     -
     - cover
     - 30 frames
     - smtbmc yices
     - PASS
     - 0.6 s

The last ``make formal`` passed all 20 of its tasks in 238.0 CPU seconds,
the ``es`` and ``xc`` sets below included, and the CPU times of the table come
from that run. A step of a two-clock set is one change of the clock inputs, so
a rising edge takes at least two steps. A step of a one-clock task is one
cycle.

Each set was run by hand once against a copy of its RTL with one planted
fault, and each failed as it should. The FIFO's full flag compared one pointer
bit too few, the crossing released half a without waiting for the busy flag of
domain b (step 31 of a 50-step bmc run of the ``bound`` harness) and, in
another copy, without its own handshake (step 38 of the ``prove`` harness),
the bridge answered OKAY to a receive region while the receive domain was in
reset, and the pointer machine took an NDF only outside the spacing. The
crossing as it was before a reset kept its request up fails the ``prove`` task
of ``rst_xing`` at step 7, where a reset withdraws a request that the other
side has not sampled. ``make formal`` does not run these copies.

The sets are small instances of the units and keep to what each property
needs:

* ``afifo`` takes 4 words of 2 bits and one reset of both sides at the start in
  its ``prove`` task. The relations between the counts, the pointers, the
  synchronizer stages and the memory word of the chosen index are asserted
  together with the three properties as one expression. The PDR engine proves
  that conjunction in about half a minute and had not proved the properties
  alone in several minutes.
* The ``reset`` task of ``afifo`` runs ``aoh_afifo_reset_formal``, which
  drives both raw resets freely through ``aoh_rst_xing``, each launched from a
  flop of its own clock. Each side's epoch is the sum of the episodes of both
  domains at its last edge at rest, the writer writes its epoch as the data,
  and each read must return the reader's epoch. Reads between the start of a
  newer episode and the reader's next rest are left out, because a running
  half keeps going for up to 3 cycles. The check is bounded to 40 steps on
  two clocks and to 60 cycles on one clock (``reset_one``). The 40 steps reach
  no read after a reset that follows the start-up reset, because the two-clock
  covers of such reads were not reached by step 47. The 60 cycles reach a read
  after a reset of each domain (covers at cycles 28 and 29). The PDR engine had
  not closed the two-clock task in 3 minutes, nor the one-clock task in 90
  seconds. A copy of the crossing that releases a half while the other half's
  crossing reset is low but its pointers are not yet reset fails the task at
  step 21, with a read of a word written before a receive reset.
* ``rst_xing`` launches each raw reset from a flop of its clock, counts a reset
  episode from the first edge of a raw reset however long the reset lasts, and
  notes the other domain's episode count at every edge at which a half is at
  rest. A release is checked against that note. The harness numbers the
  requests of each side and passes the number through plain flops beside the
  unit's synchronizer, so that the other side's view of a request carries its
  number. A request may fall only when the other side has sampled that number
  while its half was held. The release times count the cycles since the last
  reset cycle and mark a lone reset when both halves ran at its first edge and
  the other domain stays out of reset. The ``prove``, ``time`` and cover tasks
  run on one clock and close in seconds. On two clocks with ``RATIO`` = 3, a
  run by hand of the release checks alone passed in 224.6 CPU seconds, and a
  run of the release and request checks together was stopped unfinished after
  about 5 minutes, so ``make formal`` checks them on two clocks with the
  ``bmc`` task to 40 steps. The 3-edge bound is proved on two clocks. A copy
  of the crossing in which each side echoes the other's busy flag, without a
  four-phase handshake, releases a half without a common reset at step 26
  with ``RATIO`` = 3. These runs are not part of ``make formal``.
* ``csr`` takes ``aoh_csr`` with ``aoh_csr_rx`` and the real reset crossing,
  and replaces ``aoh_csr_cfg`` with a stub that reads 0, because the
  configuration copies take no part in the handshake. Each region has a unit
  that answers once, 1 to 4 cycles after its request, with its region and
  offset as read data and a free error flag. Addresses take free regions and
  two offset bits, and write data three bits. Every flop of this set starts at
  0 instead of at random, so that the data bits that never change fold away.
  The checker compares a good read with the last answer of the receive side
  for the request's tag instead. The response bound of 37 cycles is the
  longest wait for the receive half after a transmit reset followed by a
  bridge access, taken from the release table under "Resets" for a repeated
  reset, and the harness gives its terms. The cover reaches the bound at step
  63, after a second transmit reset that comes while the handshake of the
  first is open, so a bound one lower fails, and the bmc depth of 80 includes
  the response of that access.
* ``ptr_fsm`` runs one head from its restart state, one frame a cycle. The
  harness classifies a free 16-bit H1H2 word by the rules of the pointer
  interpreter's specification, and the vote rule is chosen once. A
  justification counts when the two frames before it are normal pointers in
  NORM and its word has at least two zero bits, as every word a transmitter
  sends does. Otherwise the LOP window can expire in the frame of the NDF,
  which then gives LOP as specified. The checker is bound to each lane of
  ``aoh_hoptr`` and keeps the same runs per slot. The VT pointer interpreter of
  ``aoh_lo`` uses the same module and has no such checker.

Elastic store and cross-connect
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two proof sets check with SymbiYosys what the unit tests reach only by chance.
Each folder of ``dv/formal`` holds one ``.sby`` file and its harness, and the
file lists its sources relative to its own folder, as SymbiYosys resolves them
from the folder it runs in. To run a set by hand, go to its folder and name a
work folder under ``build/``, for example::

   cd dv/formal/es
   TMPDIR=/tmp sby -j 2 -f --prefix ../../../build/formal/es es.sby

Every task must end in PASS. A proof that stops at its depth without closing
is reported as UNKNOWN and counts as a failure.

The elastic store set (``dv/formal/es``) runs one ``aoh_es_lane`` with two
slots, through the lane's ``STORE_ROUNDS`` and ``STORE_DEPTH`` parameters,
once with stores of 8 bytes and once with the full 16. The harness keeps a
model of the fill and the slip flag of every slot from the rules of the
elastic store section and follows one byte, chosen by the solver, from its
write to its read. The byte is dropped from the check when a centering or an
adjustment moves the read position past it. The inputs keep to the read port
rules (one command a cycle, adjustments of -4 to +4, centering deltas of -8 to
+7, scaled to -4 to +3 for 8-byte stores). A write into the slot of a
centering or adjustment in the same cycle is counted before the command, as the
elastic store section specifies, and two covers reach a centering to a full
store and an adjustment that fails only because of that write.

The cross-connect set (``dv/formal/xc``) runs the whole ``aoh_xc`` with its
column buffers (``aoh_xc_buf``) and lane maps (``aoh_xc_map``) as cut points,
whose outputs the solver chooses freely in every cycle. The harness advances
``in.tt`` by one word a cycle from any start, so frame boundaries come within a
few cycles, and drives the registers through the same one-access-at-a-time
handshake as the register bridge. Frame positions in the properties are counted
from ``in.tt`` by the harness, not taken from the unit's stage positions. The
heads of groups are found from the concatenation rules of the interface
specification.

.. list-table::
   :header-rows: 1
   :widths: 8 38 8 14 12 8 12

   * - Set
     - Property
     - Mode
     - Depth
     - Engine
     - Result
     - CPU time
   * - es
     - ``fill_report``: the fill answered for a command is the model's fill,
       which starts at half the depth, counts the bytes written and read, and
       takes every centering and adjustment
     - prove
     - full (k = 4)
     - smtbmc yices
     - PASS
     - 6.0 s (8 bytes), 7.1 s (16 bytes)
   * - es
     - ``slip_flagged``: a poll without ``quiet`` reports exactly the slips of
       the slot since its previous poll
     - prove
     - full (k = 4)
     - smtbmc yices
     - PASS
     - same task
   * - es
     - ``byte_order``: a read reaches a written byte after exactly as many
       reads as bytes were ahead of it, and returns it with its mark
     - prove
     - full (k = 4)
     - smtbmc yices
     - PASS
     - same task
   * - es
     - Covers of full and empty stores, a reported slip, a byte read, a byte
       kept across a centering and a byte read after an overflow
     - cover
     - 24
     - smtbmc boolector
     - PASS, all by step 5
     - 1.8 s
   * - xc
     - ``swap_at_frame_start``: the active bank changes only when stage 1 is
       at the frame start, or in reset
     - prove
     - full (k = 8)
     - smtbmc yices
     - PASS
     - 18.0 s
   * - xc
     - ``frame_from_one_bank``: the bank read for each live output word
       changes only at ``out.tt.fs``
     - prove
     - full (k = 8)
     - smtbmc yices
     - PASS
     - same task
   * - xc
     - ``no_map_write_in_copy``, ``map_write_refused``,
       ``no_swap_request_in_copy``, ``no_copy_request_in_copy``,
       ``copy_without_swap``: while a copy is busy no map write reaches a
       bank, a ``MAP_STANDBY`` write is answered with ``err``, no swap or copy
       is accepted, and no swap is pending
     - prove
     - full (k = 8)
     - smtbmc yices
     - PASS
     - same task
   * - xc
     - ``selection_at_boundary``, ``member_follows_head``: a head's selection
       changes only in the first column of a frame at stage 2, and every lane
       takes the working or protect source of its own entry by the selection
       of its head
     - prove
     - full (k = 8)
     - smtbmc yices
     - PASS
     - same task
   * - xc
     - ``ndf_kept_until_scanned``, ``hold_one_slot``, ``hold_from_scan``: an
       NDF report of an output slot stays pending until the scan takes that
       slot or a reset clears it, at most one source a cycle is sent on
       ``hold``, and only two cycles after a scan take
     - prove
     - full (k = 8)
     - smtbmc yices
     - PASS in ``make formal`` of the last CI
     - same task
   * - xc
     - Covers of a swap, a bank change at the live output, a refused map
       write, a refused swap request, a copy, a selector switch, a member
       on its protect source and a spacing restart sent on ``hold``
     - cover
     - 110
     - smtbmc yices
     - PASS, all by step 99 before ``cover_hold`` was added, and PASS in
       ``make formal`` of the last CI with it
     - 38.8 s before ``cover_hold``

The CPU times are those that the proof runner of ``make formal`` printed for
each task, with the tasks run one at a time on the shared machine. The cut points leave out of the cross-connect proofs the bank
contents inside ``aoh_xc_map`` (that the active bank is the one read and the
copy lands in the standby bank) and the selector rules. These stay with the xc
unit tests.

The bound checkers ``aoh_es_lane_chk`` (in ``dv/checkers/aoh_es_chk.sv``) and
``aoh_xc_chk`` state the same properties as concurrent assertions, which the
unit tests and the top-level runs check in the simulator. The lane checker
follows one byte per slot at a time, in all 768 slots.


LCAS protocol models
--------------------

The LCAS rules of the vcat section ("LCAS (planned)") are model-checked in
Murphi before any LCAS RTL exists. ``make model`` runs every model of
``dv/protocol/`` with Rumur. ``dv/protocol/run_models.py`` generates each
verifier with two threads, compiles it with ``-O2 -mcx16`` and runs it with a
limit of 300 s, and prints one line per model with its states, rules and time,
then ``N of M passed``. A model passes only when the verifier reports no error.
A missing ``rumur`` or C compiler, a failed generation or compilation, an
error trace, a failed invariant or assertion, a deadlock, a liveness property
that does not hold and a time-out fail the target. Deadlock detection is set to
``stuck``, because both models have a rule that is always enabled. The target
is not part of CI. You install Rumur with ``apt-get install rumur``.

.. list-table:: Models
   :header-rows: 1
   :widths: 18 42 40

   * - Model
     - Size
     - Checks
   * - ``lcas/handshake.m``
     - One VCG, three members, two in use (SQ 0 NORM, SQ 1 EOS) and one IDLE
       at the start. Up to two add or remove commands, with one add and one
       remove outstanding at a time. One member failure (LOM or AIS) per run,
       and one member failed at a time, ``PACKET_ERR`` included. Up to three
       errored packets per run, at most one per control period, and any
       number for a member in ``PACKET_ERR``. One receive reset at the sink,
       with the entries provisioned again. A return path of one or of two
       control periods, chosen per run, whose packets can be lost. A time-out
       of 3 control periods.
     - The SQs of the members in use are 0 to N − 1. EOS is only on the last
       member in use, which is EOS or DNU. In every control period that the
       sink delivers, both ends use the same members in the same SQ order,
       outside the service hit of a member failure and the two changes that an
       errored packet can hide. Every member that carries payload was a
       window member of the LCAS delay window for the whole control period.
       The source sees no RS-Ack toggle with no change outstanding, other than
       one that the sink made while none was outstanding. No sink member in IDLE receives NORM,
       EOS or DNU, and none in use receives ADD. No time-out while the far end
       answers. From every state, a state with no add or remove outstanding
       can be reached (liveness).
   * - ``lcas/sink_pipeline.m``
     - One lane of two slots with a turn every 4 cycles, each read 2 cycles
       ahead and written back 1 cycle after its turn, one register write and
       one rank engine command outstanding, and an H4 event (packet accepted,
       member failed or nothing) at every turn. A register write provisions
       the entry again and clears its accepted values.
     - No stale read, no lost update, no register write lost, no engine
       command applied to a member that accepted a packet after the engine's
       decision, no packet compared with an entry that still waits for the
       engine command of its turn, every request served within 6 cycles.

The payload check counts the bytes of one position as a sequence split over
the members. The byte of the member at sink rank ``r`` must be the source's
byte number ``r`` of the position, and both ends must read the same number of
bytes. A control period in which the sink skips (for an errored packet, TLCR
or SQNC), in which the far source still fills a member that has failed at the
sink or that the sink holds back for a period, or in which an errored packet
hides one of the two changes of the vcat section, is not compared.

The receive reset comes only when every member is up and the source has seen
the sink's latest RS-Ack level, and no command, failure or errored packet
follows it. The source applies no change while a toggle that the sink made
with no change outstanding is on its way. These limits leave out the cases of
Known issues, "LCAS toggle that acknowledges no change", which the model found
(L21 to L23 below).

.. list-table:: Results of ``make model``
   :header-rows: 1
   :widths: 30 20 20 30

   * - Model
     - States
     - Rules fired
     - Time (two threads)
   * - ``lcas/handshake.m``
     - 151,461
     - 834,516
     - 28 to 39 s
   * - ``lcas/sink_pipeline.m``
     - 61,710
     - 175,992
     - 0.6 to 1.1 s

Both models pass in two runs, on a machine whose load average was about 9 on 8 cores. Most of
the handshake model's time goes to the liveness pass after the search. With
three commands and two failures the search took 190 s for about 2.4 million
states, and the liveness pass did not end within the 300 s. With three
commands and one failure the search took 33 s for about 380,000 states, and
the run was stopped 70 s into the liveness pass with nearly all of it left.
The runs are therefore cut to two commands, one failure and three errored
packets. By their stimulus these limits still reach L1, L3 and L5 to L20. They
do not reach L4, which needs three commands, L2, which needs two errored
packets in one control period, or L21 to L24, which lie outside the limits on
the receive reset and on failed members.

The models leave out the following, which the unit and top-level tests of LCAS
must cover:

* a transmit reset, a receive reset at the source end, and the receive reset
  cases of the limits above,
* GID, the CRC-8 itself and errored packets that pass the CRC,
* the 32 control periods that the MST of one SQ takes to come round (every MST
  arrives together in the model), the mailbox sweep and its FIFO, and so the
  clearing of the received bits at a new far RS-Ack level (design review case
  W5),
* differential delay and the cycle timing of the switch point, since the
  handshake model works in whole control periods,
* more than three members, more than one VCG, two members failed at once,
  more than one errored packet in a control period, a stuck H4 bit that
  errors every packet for ever, and a restart of the far end,
* SQNC, PLCR, PLCT and TLCT,
* register reads and the per-VCG rank engine pass in the pipeline model,
  whose period is 4 cycles in place of 48.

Two members failed at once leave one case that the sink cannot see: the removal
of the last member when the member below it is in DNU and has failed too. The
source then waits with FOP until one of them recovers.

Each counterexample below was found in a first version of a rule, which was
then changed as the table says. Each is a test to add to the LCAS tests when
the unit is built. In the stimulus, the far end is a model of an LCAS source or
sink driven by the harness, members are named by their SQ at the start, and
the VCG starts with SQ 0 in NORM, SQ 1 in EOS and a third member in IDLE. The
states are those explored up to the error under the limits of the model at
that time. L1 to L15 were found with no budget of commands or failures and a
time-out of 4 control periods, and L1 to L14 with CRC errors on any number of
packets in a control period. L17 to L24 were found while the model was brought
to the present rules, some with three commands, two failures and no budget of
errored packets.

.. list-table:: Counterexamples and the tests they give
   :header-rows: 1
   :widths: 6 42 26 26

   * - Test
     - Stimulus
     - Expected
     - First rule that failed
   * - L1
     - The far source starts adding the third member (ADD, SQ 2).
     - The sink toggles RS-Ack once, at the end of the first control period in
       which every member's packet is accepted, and not again.
     - The sink toggled on any SQ change, the source expected none for ADD.
       Found in 118 states.
   * - L2
     - The far source adds the third member and removes SQ 0. In the control
       period of the removal, the packets of the two other members have CRC
       errors.
     - No toggle in that period. One toggle at the end of the next period with
       every packet accepted. The VCG skips the period after the errors.
     - The sink toggled on a partial view, and the source read MST under the
       old numbering and completed the add too early. Found in 385 states.
   * - L3
     - SQ 1 (EOS) fails at the far sink and is set to DNU. You then remove it.
     - SQ 0 becomes EOS.
     - The source moved EOS down only when the removed member was in EOS. Found
       in 1,258 states.
   * - L4
     - Return path of two control periods. You add the third member, remove it
       once the far sink reports MST = OK, and add it again at once.
     - The second add completes only on an MST = OK received after the toggle
       that acknowledges the new ADD.
     - ADD was not a change, and a stale MST = OK completed the second add.
       Found in 10,065 states.
   * - L5
     - The far source removes SQ 0 while SQ 0 fails at the sink. SQ 0 later
       recovers and sends IDLE.
     - One toggle.
     - The first packet after a failure counted as a change. Found in 7,104
       states.
   * - L6
     - SQ 1 (EOS) fails at the sink while the far source adds the third member.
       SQ 1 recovers in DNU, then goes to NORM.
     - One toggle, for the add.
     - The sink kept an EOS flag per member. Found in 13,686 states.
   * - L7
     - The far source removes SQ 0 while SQ 1 (EOS) fails at the sink. SQ 1
       comes back as SQ 0 in DNU, then in EOS.
     - One toggle.
     - The sink tracked the SQ of the EOS member. Found in 15,850 states.
   * - L8
     - Our source adds the third member, whose packets the far sink model
       rejects for longer than ``TIMEOUT``. You then remove SQ 0.
     - FOP after ``TIMEOUT`` control periods. The removal waits for the far
       toggle, and no MST is read before it.
     - The source took the toggle as given at the time-out. Found in 25,420
       states.
   * - L9
     - The third member fails and recovers at the sink. The far source adds it,
       and its first packet after the recovery is ADD.
     - One toggle.
     - No first packet after a failure counted. Found in 112,509 states.
   * - L10
     - The far source adds the third member. It fails at the sink, the add
       completes and the far source removes it. It recovers in IDLE.
     - Two toggles, for the completion and the removal.
     - A first packet after a failure counted when it moved between IDLE and
       ADD. Found in 71,843 states.
   * - L11
     - As L10, with the packet of SQ 0 errored in the period of the completion.
     - Two toggles.
     - A failed member's ADD was completed only in the period of its failure.
       Found in 182,789 states.
   * - L12
     - The far source removes SQ 0 while SQ 1 fails at the sink. SQ 1 recovers
       with its first packet errored, and the far source then removes it.
     - One toggle for each removal, the second when the IDLE of the last member
       is accepted. No FOP.
     - A first packet after a failure never counted for a member in use. Found
       in 301,022 states.
   * - L13
     - The far source removes SQ 1 (EOS) while SQ 0 fails at the sink. SQ 0
       recovers in EOS.
     - One toggle.
     - The sink applied the removal to the failed member but not the EOS move.
       Found in 16,980 states.
   * - L14
     - After a completed add, the far source removes SQ 0. The renumbered
       packets are accepted in a period in which the packet of SQ 0 is errored,
       then the added member fails and recovers.
     - One toggle per change.
     - The change was applied again to a member that had already shown it.
       Found in 104,096 states.
   * - L15
     - An add is outstanding at the far source. It removes SQ 1 (EOS) while SQ
       1 fails at the sink, so the ADD member takes SQ 1. SQ 1 recovers in
       IDLE.
     - One toggle, for the removal.
     - A change of the SQ of a member in ADD was not taken as a removal. Found
       in 1,229,609 states.
   * - L16
     - The far source completes an add while the added member fails at the sink
       and the packet of SQ 0 is errored. It sets the member to DNU during the
       wait. The member recovers and sends DNU.
     - The sink takes DNU, the member carries no payload, no extra toggle.
     - The sink rejected ADD followed by DNU, which is legal. Found in 8,689
       states.
   * - L17
     - The far source removes SQ 0. The packets of SQ 1 are errored in that
       control period and the next, and the far source sets SQ 1, now SQ 0,
       to DNU from an MST that the sink sent under the old numbering.
     - Both control periods are skipped. The VCG delivers no byte of SQ 1
       while it is in DNU at the far source.
     - A second errored packet was skipped only on ADD, DNU or a change shown
       by another member, so the sink read SQ 1 with its old SQ and EOS.
       Found in 432 states.
   * - L18
     - SQ 1 (EOS) fails at the sink and is set to DNU. The far source then
       removes SQ 0, whose packet is errored.
     - The VCG delivers one control period with SQ 0 and is corrected by its
       next accepted packet.
     - The vcat section named only the removal of the member with the highest
       SQ as unseen. Found in 4,091 states.
   * - L19
     - A receive reset at the sink, with SQ 0 later than SQ 1 by 400 bytes.
       The first packets after it (NORM and EOS) are accepted together.
     - Neither member carries payload from the switch point of its first
       packet, and both carry from that of the next. No stale byte.
     - A member carried from its first packet after none seen, before it was
       a window member. Found in 53 states.
   * - L20
     - SQ 0 is removed and SQ 1 (now SQ 0) is in DNU. You remove it too, and a
       receive reset comes at the sink before its packet shows IDLE. The
       entries are provisioned again.
     - The sink toggles once after the reset, and the removal completes
       without FOP.
     - Provisioning set the accepted CTRL of every entry to IDLE, so the
       IDLE of the last member showed no change. Found in 151,448 states.
   * - L21
     - Return path of two control periods. A receive reset at the sink while
       no change is outstanding at the far source, which removes SQ 0 in the
       next packet and adds it again after the toggle. The packets of SQ 0
       are errored for two periods.
     - The far source takes the reset toggle as the acknowledge of the
       removal (Known issues). The test records the stream and the far
       source's states, and must see no byte of a removed member delivered.
     - The reset toggle was taken for the removal, and the sink then
       received ADD for a member it had in use. Found in 202,450 states.
   * - L22
     - SQ 0 fails at the sink and a receive reset comes. SQ 1 is accepted and
       the sink toggles. SQ 0 recovers later.
     - One toggle after the reset and one more when SQ 0 comes back (Known
       issues). The far source takes the second as the new level.
     - A member at none seen through the reset toggle gave a further toggle
       with no change outstanding. Found in 50,935 states.
   * - L23
     - The far source completes an add and the sink toggles. A receive reset
       comes before the far source has seen the toggle, and the return packet
       of the next period is lost.
     - The sink toggles again after the reset. The far source misses the
       first level and waits with FOP (Known issues).
     - The reset toggle cancelled the toggle of the completion. Found in
       610,366 states.
   * - L24
     - An add of the third member is acknowledged. SQ 1 fails at the sink and
       the packets of the third member are errored three times, so it shows
       ``PACKET_ERR``. The far source removes SQ 1, and the third member
       recovers in ADD with SQ 1.
     - Two toggles, the second counting the removal again, which cancels the
       first when the far source misses the return packet between them
       (Known issues).
     - Two members failed at once left the SQ of the member in ADD unchanged
       at the toggle. Found in 188,447 states.
   * - P1
     - A member that has failed completes a packet at the turn at which a rank
       engine command for it is applied. A unit test must force the
       coincidence, because the timing of the stream rules it out.
     - The accepted packet stands and the command is dropped.
     - The command was applied unconditionally after the turn's H4 byte. Found
       in 482 states.
   * - P2
     - In one turn of a slot, a rank engine command for the member is applied,
       its packet is accepted and a register write provisions the entry
       again. A unit test must force the coincidence.
     - The packet is compared with the entry after the command, and the
       entry then shows the written values with no accepted packet.
     - Each of the five other orders of the three writes fails. Those with the
       command after the byte failed in 267 and 409 states, those with the
       register write before the byte in 57, 57 and 218 states.

The rules of the vcat section below were also checked by taking each one out
of the present models, which then fail as the table gives.

.. list-table:: Rules taken out
   :header-rows: 1
   :widths: 40 40 20

   * - Rule taken out
     - Failure
     - States
   * - Skip for an errored member in ADD or DNU
     - An add completes while the added member's packet is errored, and the
       sink reads one member less than the source.
     - 969
   * - Skip for a change shown by another member
     - The far source removes SQ 0, whose packet is errored, while SQ 1 shows
       its new SQ, and the sink reads the removed member.
     - 10,528
   * - Skip for a second errored packet in a row
     - L17.
     - 405
   * - Window members in ADD, NORM, EOS or DNU (design review case W4), with
       the window taken over the carrying members instead
     - An added member carries from the switch point of its first EOS,
       outside the window.
     - 243
   * - Holding back a member that comes from IDLE or none seen
     - L19.
     - 53
   * - None seen after a receive reset (design review case W9), with IDLE
       instead
     - L20, a liveness failure.
     - 151,448

Without ``PACKET_ERR`` the handshake model still passes, because its liveness
property asks only that a handshake can finish, and a member whose packets
stay errored for ever is not in the model. The unit test ``packet_errors``
covers it. Earlier versions of the model showed three more rules in the same
way. Without the rule of design review case V1, the sink keeps ranking a failed
member after the far source has set it to DNU (260 states). A source that takes
MST = OK while a change is outstanding completes an add for a member that the
sink has in IDLE (1,345 states).

Per-slot tables
---------------

These runs check at the ports what the per-slot tables of ``aoh_hoptr``,
``aoh_hopoh`` and ``aoh_bermon`` must keep, so that they catch a fault of
moving those tables from flops into one 1R1W RAM per lane. The cases M1 to M4
are those of the design review.

.. list-table::
   :header-rows: 1
   :widths: 16 40 44

   * - Case
     - Run
     - Checks
   * - M1, B3 of groups
     - ``--map sts48c,sts3c*4,sts1*... --ber 1e-3`` on 4 × STS-192 (seed 71,
       24 frames) and ``--map sts48c*2,sts3c*8,sts1*...`` at 1e-3 on
       1 × STS-768 (seed 72, 16 frames), and the first map without errors
       (seed 73, 12 frames).
     - ``B3_COUNT`` and ``REI_COUNT`` of every head against the model. The
       harness fails when it has not read the B3 count of every head at the
       end, and when a run without errors and events reads a B3 count other
       than 0.
   * - M2, restart
     - ``map_restart`` (seed 74, 18 frames).
     - Port 1 is restarted by rewriting its map under ``HOLD`` with a new
       vote rule. ``port_read`` reads ``CFG_CTRL``, ``PORT_CFG``, the port's
       ``CONCAT`` entries and, for every head, ``SLOT_CFG``, ``B3_COUNT``,
       ``REI_COUNT`` and both PJE counters, before the restart and twice
       after it. The justification, B3 errors and REI-P sent between the
       first read and the restart must be read after it.
   * - M2, reset values
     - ``reset_values`` with ``--reset-values`` (seed 75, 24 frames).
     - Every register with a reset value in the register map, after
       power-up and after each domain's reset alone (below).
   * - M3, records across an edge
     - ``pm_straddle`` with ``--pointer 1`` (seed 76, 17 frames).
     - Snapshots of all path counters of the heads of ports 0 and 1 on both
       sides of an edge that falls among the 48 path records of each lane of
       port 0.
   * - M4, SF, SD and alerts
     - ``sncp_sd_tca`` with ``--pointer 0`` (seed 77, 28 frames).
     - The SNCP switches of ``sncp_sd_hold`` on EXC and DEG from B3 errors,
       ``PATH_STATE`` of the heads, ``PATH_TCA`` and ``TCA_SUMMARY`` read
       right after each crossing and after a clear.
   * - Read meets update
     - ``pje_read_update`` (seed 78, 24 frames).
     - 48 back-to-back reads of ``PJE_INC`` or ``PJE_DEC`` of one slot across
       its H2 in each of four frames in which it justifies.
   * - Access after a reset
     - ``reset_rx`` and ``reset_tx``, and ``reset_values``.
     - The accesses that the block must take first after each reset
       (below).

The M1 run without errors is in ``dv/tests/top.list``. The others are in ``dv/tests/regress.list``, which ``make regress`` runs.

All of these runs pass on the present RTL. In ``pm_straddle`` 16 of the 48
records of each lane of port 0 fall before the edge, and 2,304 pairs of
snapshots add up. ``reset_values`` reads 49,194 registers. In
``pje_read_update`` every justification is read exactly once, by a read in the
middle of its burst.

To see that the check of the error-free M1 run bites, a copy of the harness
that adds 1 to the 100th B3 count it reads was run on that run, and it failed
with the message for a non-zero B3 count.

The runs use these options and scenario actions.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Option or action
     - Effect
   * - ``--pointer N``
     - Every group of every port starts at offset ``N`` instead of a random
       one.
   * - ``--reset-values``
     - Reads the reset values after power-up and each reset (below).
   * - ``pm cycle N``, ``pm straddle cycle N``
     - Raises ``pm_strobe`` ``N`` receive cycles after the frame start of port
       0. ``straddle`` makes the run fail unless the records of some lane fall
       on both sides of an edge.
   * - ``bermon snapshot``
     - Reads ``STATUS``, ``TCA_SUMMARY`` and the eight per-slot tables of
       region 8 for every head of the port, or for the event's slot.
   * - ``pje inc N``, ``pje dec N``
     - ``N`` back-to-back reads of ``PJE_INC`` or ``PJE_DEC`` of the event's
       slot.
   * - ``port_read``
     - Reads the configuration of the port and the path configuration and
       counts of its heads.
   * - ``regroup LIST``
     - The line lays out the groups of the event's port from ``LIST`` (as
       ``--map``) from this frame on. A group with the same head and size runs
       on, and every other starts with NDF. ``map_regroup`` (seed 91, 34
       frames) rewrites the map for the same frame boundary and
       ``map_regroup_lag`` (seed 92, 37 frames) two frames apart in either
       order, and ``map_regroup_768`` (seed 93, 34 frames) does the first on
       1 × STS-768, all in ``make regress``.
   * - ``cycle N`` after a register action
     - Holds the action back by ``N`` receive cycles, as ``row N`` does by
       rows.
   * - ``check reg ADDR VALUE [MASK]``
     - Reads the register at AXI address ``ADDR`` and fails the run unless
       it answers OKAY with ``VALUE`` under ``MASK`` (all ones when left
       out), all hexadecimal. Checks of one frame are read in file order.

Counters read across a justification or a reset are judged by their sum. Each
read must lie in the model's span around the read, as before, and the sum of
all reads of a counter so far must lie between the model's total 3 µs before
the read and its total at the read. A count that a clear-on-read loses or
counts twice next to a read therefore fails even when each value alone fits
its span.

No port shows the cycle in which a read reaches a slot's entry, so
``pje_read_update`` issues its reads back to back from before the slot's H2 to
after it. A block whose reads wait for the slot's turn in the lane then has one
of them pending when the H2 is processed. The reads start 12,600 or 12,900
receive cycles after the frame start of port 0, and the H2 of STS-1 #20
(round 25) comes 13,033 cycles after it. The justification was returned by
read 30 of 48 in the first two frames and by read 10 in the last two.

Performance monitor
~~~~~~~~~~~~~~~~~~~

The model counts ``N_EBC`` and ``F_EBC`` from the B3 and REI-P counts of each
head at its path record (the H4 byte), as violations on SONET ports and as
errored blocks on SDH ports, and ``PJC_POS`` and ``PJC_NEG`` at the pointer
record. ``N_DS`` and ``F_DS`` are taken from the defects of the head's frame
records. A PM edge is accepted 2 receive cycles after the rising strobe, and
not within 48 cycles of a receive reset. A record within 400 cycles of an edge
may fall in either second (a defect second within one frame), and a snapshot
read within 3 µs of an edge is not judged. Reads of region 8 are judged at the
end of the run, when every record is known:

* ``STATUS`` against the number of accepted edges,
* every snapshot table against the counts between the last two edges before
  the read, or 0 before the second edge,
* two snapshots of one head read on either side of an edge, whose sum must
  equal the counts of both seconds together,
* ``PATH_TCA`` and ``TCA_SUMMARY`` against the crossings of ``N_EBC``,
  ``F_EBC`` and both PJC counts and the clears written since, with each
  crossing or clear within 3 µs of the read left open,
* ``PATH_STATE`` against the EXC and DEG integrators of the SNCP model.

Every run also reads ``PM_SECONDS`` at the end, and the model judges each read
of it against the rising edges of ``pm_strobe`` since the transmit reset. An
edge within 100 ns of the release of that reset or of the read may be counted
or not.

In ``pm_straddle`` every head of port 0 has the same pointer, so the path
records of the 48 heads of a lane arrive in consecutive rounds. The model
finds from the two snapshots which side of the edge each record of the
straddling frame fell on, prints for each lane how many fell before it, and
fails when a lane's records do not fall in round order or when no lane has
records on both sides. The strobe rises 34,730 cycles after the frame start,
and the records leave after the H4 bytes of row 8, column 3.

Resets
~~~~~~

``--reset-values`` makes the harness read, before it writes its configuration
after power-up and after each reset, every register that the register map
gives a reset value, in the regions of the domain that was reset (both after
power-up). The table is taken from the register map: the identification,
configuration and settings registers of every region, every entry of
``CONCAT``, ``SLOT_CFG`` of the hopoh and txoh sections, ``MAP_STANDBY`` and
``MAP_ACTIVE``, the transmit J1 traces, ``VT_CFG`` and ``TX_VT_CFG``, and all
snapshot tables, states and alerts of region 8, which read 0 until the first
counted second ends. Status, events and counters that follow the line are
left to the model, and the expected J1 traces are not judged because reset
does not clear them. A value other than the specified one, or a response
other than OKAY, fails the run. The run uses the default build.

With ``probe`` on a reset event the harness accesses the block at the first
moment the specification allows:

* After a receive reset it polls ``STATUS`` until ``RX_BUSY`` reads 0 and then
  reads ``SLOT_CFG`` (reset value ``0x001``), ``PJE_INC`` and ``PATH_N_EBC``
  (0) of slot 81 at once. Each must answer OKAY. The poll resolves the moment
  to the few cycles of one region 0 read. After the one-cycle reset of
  ``reset_rx`` the first poll can already read 0.
* After a transmit reset it drives a read of ``SLOT_CFG`` of the txoh section
  (``0x020A0100``) from the first cycle in which ``tx_rst_n`` is high,
  followed by ``ID``, ``MAP_ACTIVE`` and ``PJE_INC`` of slot 81. The
  address handshake must not come at the clock edge that ends that cycle,
  and each access must answer OKAY with its reset value.

The model takes regions 9 and 15 as present or absent from ``BUILD`` once it
has been read, and until then as absent unless ``--lo`` enables a lane. With
``--reset-values`` the configuration that follows a reset writes only the
registers whose reset value differs from the run's setting, so that it
restarts no port in the middle of traffic.

Per-slot table hazards
----------------------

These unit tests aim at the cycles in which a per-slot table of ``aoh_hoptr``,
``aoh_hopoh`` or ``aoh_bermon`` meets itself: a visit of a slot while the
write-back of its last visit is due, a register read, clear-on-read or
configuration write at the update of the same slot, a restart or reset in the
middle of a read-modify-write, and the first visit after the clearing sweep.
Each test judges the outcome by the unit's section of the interface
specification, and every counter is read out to the end, so a count that a
collision loses or doubles fails the test.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Test
     - Stimulus
     - Checks
   * - hoptr ``meet_all``
     - Every head adjusts in frames 6, 10, 14 and 18, and a third of them take
       an NDF in frame 20. In frames 4 to 20 the test plans 12 reads a frame,
       of heads where it can, answered at the H1 turn, at the H2 turn or one
       turn after it (requests 51 and 50, 49 to 2, and 1 cycle before the
       record). A read whose request cycle has passed behind a slower one is
       skipped. At the end every entry of the three tables is read. Seed 1
       runs 4 × STS-192 and seed 2 (``+mode768``) 1 × STS-768, each with a
       random map.
     - Each answer in the cycle after the turn it is due at, each value equal
       to the model as the read sees it (before the update of its own turn),
       and the reads of each counter adding up to its accepted adjustments.
   * - hoptr ``restart_h2``
     - ``cfg.restart`` in the H2 column (rounds 0, 1, 20, 24 and 47) and in
       the H1 column (round 30), with ports 1 and 2 restarted in the same
       cycle once. Seed 2 restarts port 0 of 1 × STS-768 at H2 rounds 20 and
       47 and H1 round 5. After each restart ``STATUS`` and ``PJE_INC`` are
       read for slots of the restart's own round, the round after it and the
       3 rounds before it.
     - Records, marks and reads against a model that restarts a slot after
       its H2 update when its turn is at or before the restart cycle and
       before it otherwise, and LOP-P or LOP-C in the next frame on every slot
       of the port.
   * - hoptr ``reset_h2``
     - Random pointer traffic with many adjustments, and resets of one cycle
       at H2 rounds 2 and 0 and at H1 round 1, and of three cycles at H2
       round 30. After each sweep all three tables are read for every lane in
       the rounds from 3 before to 1 after the reset's round, whose
       write-backs were in flight.
     - Records from the output of the first input after the reset (held
       frames repeat the restart state), PJE counts of 0 plus what came
       after, and LOP in the next frame on every slot.
   * - hoptr ``jump_turns``
     - The stream position jumps back by 1, 2 and 3 rounds in row 6 of frames
       6, 10 and 14, after every head has adjusted in row 3. At the first two
       jumps a ``PJE_INC`` or ``PJE_DEC`` read is requested so that it is taken
       at a skipped turn of its slot, whose round came in the cycle or the two
       cycles before. At the third a clear-on-read is served 3 cycles before
       the repeated turn of its slot and a second read at that turn. At the
       end every entry is read.
     - The stream, marks and records through the jumps against the model,
       which follows the moved position, each answer at the slot's next turn
       that is not skipped, and a count of 0 for the read at the repeated
       turn.
   * - hopoh ``meet_all``, ``meet_all_1x768``
     - After each J1 of a head one access is planned at a POH byte of the
       same SPE, served at the byte's turn (request 45 cycles before it) or at
       the turn before (46 cycles): ``B3_COUNT`` at B3, ``REI_COUNT`` at G1,
       ``SLOT_STATUS`` at C2, G1 and H4, and a ``SLOT_CFG`` write of a new
       ``EXP_C2`` at C2. Port 1 (port 0 of 1 × STS-768) is restarted without
       hold at a random cycle of frames 15, 30 and 45.
     - Answer cycle and value of every access, the records, whose PLM follows
       the written ``EXP_C2``, and ``SLOT_CFG``, counters and status of every
       slot at the end.
   * - bermon ``visit_meet``
     - Two records of one slot per lane, 1, 2 or 3 cycles apart, in the four
       orders of pointer and path records. Snapshot reads and ``PATH_TCA``
       clears handed to the lane in the cycle after a record of the slot, or
       served by their own visit in the cycle before such a record. Pairs of
       records of one slot on both sides of the bank swap. Every path record
       carries 4 B3 errors, the EXC window is 2 frames with a set value of 8,
       and the ``N_EBC`` and PJC thresholds are reached only by both records
       of a pair.
     - ``sfsd`` of every slot after each group of pairs, ``PATH_TCA`` and
       ``TCA_SUMMARY``, the answer 4 cycles after the request, and every
       snapshot table.
   * - bermon ``sweep_meet``
     - Six strobe edges in known cycles, each with one record on each of
       lanes 0 to 14 placed 2 cycles before to 31 cycles after the turn of
       its round in a sweep that starts at the swap, so that the records meet
       the sweep's visit of their entry just before, at and after it. Lane 15
       gets six snapshot reads a second instead, whose own visits are placed
       the same way, 36 offsets in all.
     - Every snapshot table and the alerts of each second, and the value and
       latency (4 cycles) of each read beside the sweep.

Every test passes in the simulator and in the macro build.
The CPU seconds below are those of ``make test-units UNITS=<unit> JOBS=1`` and
``make test-units-macros MACRO_UNITS=<unit> JOBS=1``, one unit at a time on the
shared machine, with ``UNIT_LISTS="tests.list regress.list"`` for bermon and for
hoptr in the simulator. The hoptr regress entry was run alone in the macro
build, with the simulator command of that target.

.. list-table::
   :header-rows: 1
   :widths: 34 14 16 16

   * - Test
     - List
     - Simulator (CPU s)
     - Macro build (CPU s)
   * - hoptr ``meet_all`` 1, 2
     - ``tests.list``
     - 13.2, 13.7
     - 11.7, 15.1
   * - hoptr ``restart_h2`` 1, 2
     - ``tests.list``
     - 12.8, 12.3
     - 12.3, 13.1
   * - hoptr ``reset_h2`` 1, 2
     - ``tests.list``, ``regress.list``
     - 13.0, 12.0
     - 12.5, 14.0
   * - hoptr ``jump_turns`` 1
     - ``tests.list``
     - 16.0
     - 12.2
   * - hopoh ``meet_all`` 25, ``meet_all_1x768`` 26
     - ``tests.list``
     - 6.9, 6.6
     - 11.4, 11.4
   * - bermon ``visit_meet`` 37, 47
     - ``tests.list``, ``regress.list``
     - 6.8, 4.6
     - 5.9, 7.4
   * - bermon ``sweep_meet`` 38, 48
     - ``tests.list``, ``regress.list``
     - 5.7, 7.0
     - 8.3, 7.7

The lists of each unit passed in both builds with them, but for
``jump_turns`` before the change of the checker described below. The 26 hoptr tests of ``tests.list`` took 251 CPU s in the macro build,
and with ``regress.list`` 34 tests took 383 CPU s in the simulator. The 24 hopoh
tests of ``tests.list`` took 187 and 309 CPU s, and the 34 bermon tests of both
lists 155 and 174 CPU s. ``jump_turns`` first failed on the bound of the hoptr
checker, as described below. No other test of this section found a fault of the block. To
see that the pair checks of ``visit_meet`` bite, a copy of the test that sends
the second record of each pair 1 cycle apart without adding it to the model was
run with seed 37, and it failed on ``sfsd`` in the first check.

Further seeds were run by hand in the simulator and passed: hoptr
``meet_all`` and ``restart_h2`` seeds 3 and 4, ``reset_h2`` seeds 3 and 4 with
``+mode768``, bermon ``visit_meet`` seeds 57 to 59 with ``+std=mixed`` and
``sweep_meet`` seeds 57 to 59 with ``+mode768``, and hopoh ``meet_all`` and
``meet_all_1x768`` seeds 35 and 36.

The hoptr restart rule follows from two sentences of the hoptr section: the turn
of a byte is the cycle in which its word is written back, 2 cycles after the
byte arrives, and the restart pass gives each slot the restart state at its turn
from the cycle after ``cfg.restart``. A first version of the model took the
arrival cycle instead, and the block restarted the slots of the restart's own
round and of the round before it ahead of their H2 update, as the turn rule
says. The hopoh tests clear the model state of the port before the byte of the
cycle before the pulse ("Hold and restart"), and hold a restart back while an
access is served at a turn before that byte and answered after it. The bermon
tests leave 48 cycles without records between two edges, as the bermon section
asks of a testbench. A first version of ``sweep_meet`` raised its second edge
before the sweep of the first had ended, and the lane checker reported the swap
during a sweep.

In ``jump_turns`` the model, the stream, the marks and the records follow the
moved position, and every answer came at the turn that the skipped-turn rule of
the hoptr section gives, with the value of the model. The read taken at a
skipped turn waits for the slot's next turn, 50 cycles after its request at the
jump of 1 round and 51 at the jump of 2 rounds, and the checker's bound of 48
cycles of waiting (``reg_turn_bound``), which follows the section's figure of 2
to 49 cycles from ``req``, failed there. The section gave both rules and no
bound for a read at a skipped turn. The skipped-turn rule is the one that
holds, and the hoptr section now says that such a read waits up to 48 cycles
more. The checker notes a break in the round sequence of any quarter while an
access waits and then allows 96 cycles. With that change ``jump_turns`` seed 1
passes in the simulator, and the checker saw no break of the round sequence in
``meet_all`` seed 1 or ``defect_edges`` seed 2 (1 × STS-768). The hopoh testbench does not
move the stream timing, so a hopoh turn skipped at a new alignment is not
exercised. Records of one bermon slot in consecutive cycles do not come from the
block, whose records of a slot come a frame apart, but the bermon section allows
them. ``drive_records`` of the bermon testbench never sends two path records of
one round in consecutive cycles, and ``visit_meet`` adds them.

Netlist checks
--------------

The synthesized netlist of each unit (``build/synth/<unit>/netlist.v``, written
by ``make synth``) is simulated with the ASAP7 Verilog cell models of the
OpenROAD-flow-scripts platform (RVT) and the RAM macro models of
``dv/macros``. The delays and timing checks of the cell models are off. You
must run ``make synth`` before ``make netlist-reset``, because a missing
netlist fails the reset check of its unit. The top-level runs with a netlist
synthesize the unit themselves when needed.

Reset from unknown flops
~~~~~~~~~~~~~~~~~~~~~~~~

``make netlist-reset`` runs every unit of the synthesis settings, one after the
other, in the simulator. ``UNITS="rxfrm lo"`` selects units. Every flop and
macro word starts at X, because the four-state simulator takes the cell
library's own flop models, which have no initial value.
``dv/netlist/netlist.py`` reads the port list of the netlist and writes a
wrapper under ``build/netlist_reset/<unit>/`` that connects the unit to the
testbench ``dv/netlist/aoh_netlist_reset_tb.sv``. The testbench drives the
unit as follows:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Drive
   * - ``clk``, ``rx_clk``, ``tx_clk``
     - ``rx_clk`` with a period of 3.215 ns and ``tx_clk`` with 3.229 ns, so
       that their edges drift against each other. ``clk`` takes the clock that
       the synthesis settings give the unit.
   * - Resets (``rst_n``, ``rx_rst_n``, ``tx_rst_n``, ``rx_xrst_n``,
       ``tx_xrst_n``)
     - Low for the first 16 ``rx_clk`` cycles, then high in both domains at
       once.
   * - Frame positions of the streams (``qt``, ``tt``)
     - Count from the release of the domain's reset (round, then column, then
       row, with ``fs`` at row 0, column 0, round 0), as the stream sources
       do. Every quarter of ``qt`` carries the same position.
   * - Every other input
     - 0, so that the unit sees no valid, request or command and no line
       data.

Every output that is not data must be 0 or 1 from ``rx_clk`` cycle 4 after the
release of reset to cycle 400. The outputs that carry data are listed in
``dv/netlist/data_outputs.txt``: stream and register data, and fields that a
valid, a request or a command beside them qualifies (for example
``regs.addr``, ``regs.we`` and ``evt.evt``). The answer flags ``ack`` and
``err`` count as control. For each unit the check prints the number of
control bits that are X before the first clock edge, which shows that the
run started from X, and for each output that was X after cycle 4 its first and
last cycle. A unit fails when any control bit is X there, when the simulator
ends with an error or without the testbench's verdict, or after 30 minutes.

``make netlist-reset NETLIST_RTL=1`` runs the same testbench on the RTL of
each unit behind the same ports (``build/netlist_reset_rtl/``), with the
defines of the synthesis settings. An X that the RTL shows too comes from the
design, not from synthesis.

Top-level harness with a netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make sim-netlist UNIT=rxfrm`` builds the top-level harness of the default
build with the netlist of one unit in place of its RTL, in
``build/netlist_<unit>/``, and runs it against the model. The harness is built
by the simulator's Verilator interface (``tools/README.rst``), because
Verilator's own front end did not finish the ``xc`` netlist in 50 minutes. The netlist's module
is renamed, and a wrapper with the RTL's ports and the unit's name connects
it. Verilator cannot read the flop tables of the cell library, so the build
takes the platform's rewritten flop models (``dff.v``) with the combinational
cell models. The checkers that bind into modules of the replaced unit cannot
bind into a netlist, so they are left out of that build, and the target prints
their files. The run is set by ``NETLIST_ARGS``, by default
``--ports 4x192 --std sonet,sdh,sonet,sdh --frames 8 --ber 1e-3 --seed 11``.

The target synthesizes the unit first when its netlist is missing or older
than one of the files that its synthesis reads (the synthesis settings, the
common RTL and the unit's file list with every file it names). A change to
another unit leaves the netlist current. The harness is built again when the
netlist, the RTL, the harness or the model changes. Its C++ is compiled after
the front end has ended, so that the memory of the front end is free by then. A
synthesis that fails removes its netlist, so that a later run cannot take it
as current.

``make sim-netlist-all`` runs this target for every unit of the synthesis
settings, one after the other, and ``UNITS="csr xc"`` selects units. It prints
the commit of the tree, and for each unit its verdict, the CPU time of the run
and the wall and CPU time of synthesis, build and run together, with the log
in ``build/netlist_<unit>/top.log``. A unit passes when the harness ends with
exit status 0, its cycle count and ``PASS``. A failed synthesis or build, a
crash, a run without its verdict or a unit that takes more than three hours
fails the unit, and any failing unit fails the target. Note that a result
holds only for the RTL from which the netlist was synthesized, so the table
below gives that commit.

Results
~~~~~~~

On commit 7f20856 every unit netlist passed ``make netlist-reset``, and
``make sim-netlist-all`` passed 12 of 12 units, each 8-frame run taking 68 to
238 CPU s (``alarm`` the longest) and each unit 1.4 to 4.7 minutes with
synthesis and build. The netlist of ``xc`` first failed the reset check on
``hold.round``, a field that ``hold.slot`` qualifies, which is now listed in
``dv/netlist/data_outputs.txt``, and then passed. The table below is from
earlier commits.

The top-level runs below used the default ``NETLIST_ARGS``. The netlists were
synthesized from commit 0761c94, and those of ``alarm`` and ``xc`` from
d951596, which brings their new RTL. No other unit's RTL differs between the
two commits, so every result holds for the RTL of d951596. The ``txoh`` RTL
changed after that and was synthesized again from e71774d. Each build ran with
one job, two builds or runs at a time, on a machine loaded past its cores, so
the minutes of wall time are pessimistic. The memory is the peak of one
process of the build, which is Verilator's front end.

.. list-table::
   :header-rows: 1
   :widths: 12 22 50 16

   * - Unit
     - Check
     - Result
     - Target
   * - Every unit
     - Reset from unknown flops
     - Pass on the netlists synthesized from commit 9599fb0, for ``txoh``
       from da93d34 and for ``alarm`` and ``xc`` from 653b94c, whose RTL the
       present tree keeps. Every control output is known from the first cycle after
       the release of reset to cycle 400, and in every unit most control bits were X
       before the first clock edge (for example 5,766 of 5,767 in
       ``alarm``, 257 of 410 in ``txoh`` and 82 of 115 in ``lo``).
     - ``make netlist-reset UNITS=UNIT``
   * - ``csr``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_csr_chk``. Synthesis 0.1
       minutes, build 5.3 minutes (260 CPU s, 0.7 GB), run 95 CPU s. It
       passed again in ``make sim-netlist-all UNITS="csr rxfrm"`` on the
       tree with the new ``alarm`` and ``xc`` RTL, with a run of 67 CPU s.
     - ``make sim-netlist UNIT=csr``
   * - ``rxfrm``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_rxfrm_chk``. Synthesis 0.1
       minutes, build 9.6 minutes (289 CPU s, 0.7 GB), run 84 CPU s. It
       passed again in the same ``make sim-netlist-all`` run, with a run of
       75 CPU s.
     - ``make sim-netlist UNIT=rxfrm``
   * - ``rxline``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_rxline_chk``. Synthesis 0.1
       minutes, build 17.9 minutes (603 CPU s, 1.3 GB), run 130 CPU s.
     - ``make sim-netlist UNIT=rxline``
   * - ``hoptr``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_hoptr_chk``,
       ``aoh_hoptr_lane_chk`` and ``aoh_ptr_fsm_chk``. Synthesis 0.8
       minutes, build 22.2 minutes (769 CPU s, 2.0 GB), run 161 CPU s.
     - ``make sim-netlist UNIT=hoptr``
   * - ``hopoh``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_hopoh_chk``. Synthesis 2.7
       minutes, build 22.0 minutes (1,166 CPU s, 3.5 GB), run 282 CPU s.
     - ``make sim-netlist UNIT=hopoh``
   * - ``bermon``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_bermon_chk`` and
       ``aoh_bermon_vt_chk``. Synthesis 2.9 minutes, build 46.2 minutes,
       3.3 of them paused while two other units were synthesized (1,511 CPU
       s, 4.2 GB), run 562 CPU s.
     - ``make sim-netlist UNIT=bermon``
   * - ``es``
     - Top-level run with the netlist
     - Pass against the model, without ``aoh_es_chk``. Synthesis 0.9
       minutes, build 17.7 minutes (913 CPU s, 2.4 GB), run 255 CPU s.
     - ``make sim-netlist UNIT=es``
   * - ``lo``
     - Top-level run with the netlist
     - Pass against the model, without the six checkers of ``aoh_lo``.
       Synthesis 2.7 minutes, build 18.3 minutes (829 CPU s, 3.1 GB), run
       273 CPU s. The first build failed in the harness, not in the
       netlist: the build left out every file of ``rtl/lo/lo.f``, which
       also lists the alarm unit's VT halves, so the binds of
       ``aoh_alarm_vt_chk`` found no ``vt_evt`` or ``vt_ca``. The build
       now keeps the files of other units that the replaced unit's list
       names.
     - ``make sim-netlist UNIT=lo``
   * - ``ptrgen``
     - Top-level run with the netlist
     - Not run. Synthesized in 4.8 minutes (239,732 cells), but its build
       was not started (Known issues, "Failing netlist
       checks").
     - ``make sim-netlist UNIT=ptrgen``
   * - ``txoh``
     - Top-level run with the netlist
     - Not run. Synthesized from e71774d, which brings its new trace RTL
       and keeps its four submodules apart, in 1.3 minutes (332,457 cells),
       but its build was not started (Known issues, "Failing netlist
       checks").
     - ``make sim-netlist UNIT=txoh``
   * - ``alarm``
     - Top-level run with the netlist
     - Not run. Synthesized from d951596 in 2.5 minutes (283,492 cells),
       but its build was not started (Known issues, "Failing netlist
       checks").
     - ``make sim-netlist UNIT=alarm``
   * - ``xc``
     - Top-level run with the netlist
     - Not run to a verdict. Synthesized from d951596 in 0.7 minutes
       (283,406 cells). Its build was stopped after 34 minutes, still in
       Verilator's front end at 3.4 GB (Known issues, "Failing netlist
       checks").
     - ``make sim-netlist UNIT=xc``

Coverage
--------

Line and branch coverage is measured in Verilator, because the simulator
counts neither. ``make coverage`` builds the harness of the default build with
its checkers and ``--coverage-line --coverage-user`` into
``build/coverage/aoh_sim``, builds the unit testbenches in Verilator
(``verilator --binary --timing`` with the same coverage options), and runs the
top-level runs of ``dv/coverage/runs.list`` and the unit tests of
``dv/coverage/units.list``, ``COV_JOBS`` at a time (two by default). Each run
writes its own data file, which the harness does when it is given
``--coverage FILE`` (a build without coverage refuses the option). The data
are merged with ``verilator_coverage``, and ``dv/coverage/coverage.py`` writes
the table of each unit to ``build/coverage/report.txt`` and the cover points
to ``build/coverage/points.txt``.

``make coverage`` is a check, and it passes only when all of the following
hold:

* Every testbench of the list builds, and every run and test of both lists
  passes and writes its data file.
* Every unit reaches 90% of its lines and 90% of its branches.
* Every cover point of the test plan ("Cover points") is hit, or is missed and
  listed with its reason in ``dv/coverage/misses.list``.
* Every line of the merged data is read, and the data of every part were
  taken on the present sources (see below).

An entry of ``dv/coverage/exclusions.txt`` or ``dv/coverage/misses.list``
without a reason, an exclusion that matches no coverage point and a listed
miss that is hit fail as well, so neither list can outlive its cause. The
script prints each problem on a line of its own and ends with
``coverage: target met`` or ``coverage: target not met``.

``make regress`` runs ``make coverage`` over all parts after its pool of
tests, with ``JOBS`` jobs unless you give ``COV_JOBS``, and fails when either
of them fails. Coverage still runs when the pool has failed. It is not part of
CI, because it does not fit the CI time on two cores. The run below took
19,937 CPU s of unit builds and runs, about 2.8 hours on two idle cores, where the two-slot replay of CI leaves about
seven minutes of its 75-minute budget.

The unit testbenches run two-state in this build. Every x that they assign
becomes a random 0 or 1 (``--x-assign unique``), and ``$isunknown`` is never
true. A testbench must therefore mark an expectation that it does not judge
with a flag of its own, never with x, or it fails in Verilator while it passes
in the simulator.

A unit is a folder of ``rtl/`` (``pkg`` is ``rtl/aoh_pkg.sv``). The interfaces
and ``aoh_top`` hold no statements, so they have no coverage points. The
counts are taken per source line over all instances:

* A line is a source line of a statement that one of Verilator's line or
  branch points covers, and it is hit when any instance executes it in any
  run.
* A branch is one arm of an ``if`` (an ``if`` without ``else`` has an empty
  ``else`` arm), of a ``case`` or of a ``?:``.

The requirement is 90% of the lines and of the branches of every unit.
``dv/coverage/exclusions.txt`` lists the lines that are left out of the counts,
each as ``FILE:LINE`` or ``FILE:FIRST-LAST`` with its reason, and only code
that cannot be reached qualifies. It holds no entry at present.

The coverage build of the harness runs about 3.6 times slower than the normal
build (about 1,800 receive cycles per CPU second, or 18 CPU s a frame), so the
top-level runs of the list are mostly short, and the unit tests, which reach
the corners of each unit, carry most of the figures. The list holds seven runs
of 269 frames in all. The two longest start first: ``path_defects`` seed 52
(103 frames) for TIM-P and ``lof_alone`` (66 frames) for LOF. The others are
the scenario ``port_pointer_defects`` (40 frames), which raises and clears
LOS, OOF, AIS-L, RDI-L, AIS-P, LOP-P, AIS-C and LOP-C and makes an increment,
a decrement and an NDF on a SONET and an SDH port, ``path_defects`` seed 51
(36 frames) for the label, G1 and H4 defects, the two 8-frame runs with bit
errors and with a clock offset, and an 8-frame run with an STS-768c.

All ten unit testbenches build in Verilator, and three of them take options
of their own from the ``build`` lines of ``dv/coverage/units.list``:

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Testbench
     - Options
     - Reason
   * - ``esgen``
     - ``--unroll-count 4 --unroll-stmts 1000``
     - Verilator otherwise unrolls the loops over all 768 heads into one
       coroutine of 15 MB of C++ that the compiler had not finished after 20
       CPU minutes. With those loops kept as loops the largest generated file
       is below 2 MB and the build takes about one CPU minute. Loops of up to
       four passes stay unrolled, because Verilator lost the non-blocking
       writes of the AIS-P flags in a loop of three when it unrolled nothing,
       and the larger loops of those writes in ``ais_sweep`` are marked for
       full unrolling.
   * - ``bermon``, ``alarm``
     - ``-MAKEFLAGS OPT_FAST=-O0``
     - Verilator inlines every task and function of these testbenches into
       the coroutine of their test process. For ``bermon`` that is one
       function of about 300,000 lines (19 MB), and ``--output-split`` and
       ``--output-split-cfuncs`` cannot divide a coroutine. At ``-O1`` the
       compiler spends most of the build on that one file. At ``-O0`` the
       C++ is the same, so every coverage point and count is too, and only
       the compiler's work changes.

The figures of these builds are below. ``--unroll-count 4`` made the largest
bermon file 11 MB instead of 19 MB, less gain than ``-O0`` and with the loop
hazard of esgen, and ``-fno-inline-funcs`` is refused because the testbench's
functions use module variables. ``-j`` spreads the compile over cores without
saving CPU time, and a hierarchical build would split the design under test,
not the testbench.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Testbench
     - Build at ``-O1`` (CPU s)
     - Build at ``-O0`` (CPU s)
     - Tests at ``-O1`` (CPU s)
     - Tests at ``-O0`` (CPU s)
   * - ``bermon``
     - 1,605
     - 158
     - 13
     - 79
   * - ``alarm``
     - 659
     - 145
     - 27
     - 381

The ``-O1`` figures come from the run before this one, with the same options
otherwise. A new ``-O1`` build of ``bermon`` was stopped after its largest
file alone had taken 1,135 CPU s.

You can run part of the lists. ``make coverage COV_PARTS="esgen lo"`` builds
and runs only the lists of those testbenches (``top`` names the top-level
runs), keeps the data files of the other parts from their last run, and merges
all of them. Verilator skips a build whose sources and options have not
changed, so a second run of a part starts its tests at once. When a part
starts, it writes the SHA-1 of every source of its build to
``build/coverage/dat/sources_<part>.txt``: the files of the testbench's file
list, or for ``top`` the RTL, the checkers and the C++ of the harness. The
merge compares each record with the present files and fails for every part
that ran on other versions, so the figures never mix the data of two versions
of a file. Note that a change to a unit's RTL makes both its own part and
``top`` stale. A run of the lists that has no data file is left out of the
figures and fails the check.

The last run of ``make coverage`` was made in parts with three jobs on commit
5d922eb, whose RTL is that of 024b551 on the main branch. The parts
``bermon``, ``csr``, ``esgen``, ``hopoh``, ``hoptr``, ``lo``, ``rxfrm`` and
``txoh`` ran on the RTL before the cross-connect and alarm changes, which they
do not build, and ``alarm``, ``xc`` and ``top`` ran after them. Every run
and test passed, every unit reached 90% of its lines and of its branches, and
all 89 cover points were hit. The check still failed, because a change of
``rtl/txoh/aoh_txoh_trace.sv`` and of the SNCP model was merged from the main
branch (02c8548) after the ``txoh`` and ``top`` parts had run, and the merge
named both parts as stale (Known issues, "Coverage below target"). The
machine was shared with other work, so the CPU times below are higher than on
an idle machine, and the harness build was not timed.

.. list-table::
   :header-rows: 1
   :widths: 16 20 14 20

   * - Part
     - Build (CPU s)
     - Runs
     - Runs (CPU s)
   * - ``top``
     - not timed
     - 7
     - 5,103
   * - ``lo``
     - 255
     - 26
     - 6,312
   * - ``esgen``
     - 86
     - 24
     - 5,925
   * - ``hoptr``
     - 196
     - 8
     - 386
   * - ``alarm``
     - 145
     - 12
     - 381
   * - ``rxfrm``
     - 71
     - 7
     - 175
   * - ``txoh``
     - 171
     - 7
     - 114
   * - ``bermon``
     - 158
     - 8
     - 79
   * - ``hopoh``
     - 75
     - 8
     - 62
   * - ``xc``
     - 123
     - 9
     - 45
   * - ``csr``
     - 75
     - 10
     - under 1

The figures of each unit are:

.. list-table::
   :header-rows: 1
   :widths: 16 28 28

   * - Unit
     - Lines hit
     - Branches hit
   * - ``alarm``
     - 647 of 657 (98.5%)
     - 198 of 204 (97.1%)
   * - ``bermon``
     - 602 of 628 (95.9%)
     - 163 of 170 (95.9%)
   * - ``common``
     - 231 of 232 (99.6%)
     - 102 of 102 (100.0%)
   * - ``csr``
     - 303 of 311 (97.4%)
     - 101 of 102 (99.0%)
   * - ``es``
     - 133 of 135 (98.5%)
     - 55 of 58 (94.8%)
   * - ``hopoh``
     - 424 of 427 (99.3%)
     - 130 of 130 (100.0%)
   * - ``hoptr``
     - 155 of 157 (98.7%)
     - 65 of 66 (98.5%)
   * - ``lo``
     - 1,158 of 1,164 (99.5%)
     - 343 of 348 (98.6%)
   * - ``ptrgen``
     - 319 of 319 (100.0%)
     - 90 of 92 (97.8%)
   * - ``rxfrm``
     - 368 of 368 (100.0%)
     - 108 of 110 (98.2%)
   * - ``rxline``
     - 211 of 217 (97.2%)
     - 71 of 72 (98.6%)
   * - ``txoh``
     - 460 of 471 (97.7%)
     - 201 of 202 (99.5%)
   * - ``xc``
     - 219 of 219 (100.0%)
     - 90 of 94 (95.7%)
   * - All units
     - 5,230 of 5,305 (98.6%)
     - 1,717 of 1,750 (98.1%)

Cover points
------------

The cover points of the test plan are counted in the same coverage build. The
unit testbenches hold them as covergroups, and the harness adds its own counts
to the data file that ``--coverage`` writes. Verilator runs covergroups with
plain crosses when ``--coverage-user`` is given, but ``get_coverage()``
returns 0 and ``binsof`` is ignored, so the bins are read from the merged data
file and every bin must be one that the design can reach. A bin is named
``covergroup.coverpoint.bin`` in the testbenches and ``harness.point.bin`` in
the harness, and ``dv/coverage/points.list`` gives each point below with the
pattern of its bins. ``make coverage`` prints each point as hit, when every
bin of its pattern has a count, or missed with its empty bins, and writes the
list to ``build/coverage/points.txt``. A point whose pattern matches no bin at
all fails the check. A missed point must be listed in
``dv/coverage/misses.list`` with its reason, which Known issues ("Cover
points") repeats, or the check fails, and a listed point that is hit fails it
too.

In the last run all 89 points were hit, so ``dv/coverage/misses.list``
holds no entry.

A unit testbench counts its points only on outputs that it has checked against
its model, and the harness counts the events of the reference model in runs
that must pass. The pointer interpreter testbench takes the edges of a slot from
two consecutive records that both matched the model, and its model names the
rule behind each LOP-P entry. A run of 8 NDF enables also expires the LOP
window, in the same frame at the earliest, so an entry where both end together
is counted for the NDF rule, and ``defect_edges`` starts its run in the frame
after the window restarts.

.. list-table::
   :header-rows: 1
   :widths: 22 62 16

   * - Point
     - Covers
     - Counted in
   * - ``los``
     - LOS entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``oof``
     - OOF entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``lof``
     - LOF entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``tim_s``
     - TIM-S entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``ais_l``
     - AIS-L entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``rdi_l``
     - RDI-L entry and exit on both standards
     - ``dv/tb/rxfrm``
   * - ``top_los``
     - LOS entry and exit on both standards
     - harness
   * - ``top_oof``
     - OOF entry and exit on both standards
     - harness
   * - ``top_lof``
     - LOF entry and exit on both standards
     - harness
   * - ``top_ais_l``
     - AIS-L entry and exit on both standards
     - harness
   * - ``top_rdi_l``
     - RDI-L entry and exit on both standards
     - harness
   * - ``top_ais_p``
     - Pointer state AIS (AIS-P) entered and left on both standards
     - harness
   * - ``top_lop_p``
     - Pointer state LOP (LOP-P) entered and left on both standards
     - harness
   * - ``top_ais_c``
     - AIS-C of a group member entered and left on both standards
     - harness
   * - ``top_lop_c``
     - LOP-C of a group member entered and left on both standards
     - harness
   * - ``top_vc_ais``
     - VC-AIS entry and exit on SDH, the only standard with the label
     - harness
   * - ``top_uneq_p``
     - UNEQ-P entry and exit on both standards
     - harness
   * - ``top_plm_p``
     - PLM-P entry and exit on both standards
     - harness
   * - ``top_tim_p``
     - TIM-P entry and exit on both standards
     - harness
   * - ``top_pdi_p``
     - PDI-P entry and exit on SONET, the only standard with the labels
     - harness
   * - ``top_rdi_p``
     - RDI-P entry and exit on both standards
     - harness
   * - ``top_erdi_p``
     - ERDI-P code set and cleared on SONET, because an SDH port reports the
       code as ``000``
     - harness
   * - ``top_lom``
     - LOM entry and exit on both standards
     - harness
   * - ``top_inc``
     - Received pointer increment on both standards
     - harness
   * - ``top_dec``
     - Received pointer decrement on both standards
     - harness
   * - ``top_ndf``
     - Received new data flag on both standards
     - harness
   * - ``top_concatenation``
     - Heads of every concatenation size, STS-1 to STS-768c, in a checked run
     - harness
   * - ``hoptr_ais_p``
     - Pointer state AIS entered and left under the 8-of-10 and the majority rule
     - ``dv/tb/hoptr``
   * - ``hoptr_lop_p``
     - Pointer state LOP entered and left under each vote rule
     - ``dv/tb/hoptr``
   * - ``hoptr_inc``
     - Increment accepted under each vote rule
     - ``dv/tb/hoptr``
   * - ``hoptr_dec``
     - Decrement accepted under each vote rule
     - ``dv/tb/hoptr``
   * - ``hoptr_ndf``
     - New offset accepted (NDF enable or third equal new pointer) under each vote rule
     - ``dv/tb/hoptr``
   * - ``hoptr_lop_invalid``
     - LOP-P entered after 8 invalid pointers
     - ``dv/tb/hoptr``
   * - ``hoptr_lop_ndf``
     - LOP-P entered after 8 NDF enables
     - ``dv/tb/hoptr``
   * - ``hoptr_ais_c``
     - AIS-C entered and left in a member of each group size, STS-3c to STS-768c
     - ``dv/tb/hoptr``
   * - ``hoptr_lop_c``
     - LOP-C entered and left in a member of each group size, STS-3c to STS-768c
     - ``dv/tb/hoptr``
   * - ``hopoh_b3``
     - B3 errors counted on a SONET and on an SDH path
     - ``dv/tb/hopoh``
   * - ``hopoh_tim_16``
     - TIM-P entered and left on a 16-byte trace
     - ``dv/tb/hopoh``
   * - ``hopoh_tim_64``
     - TIM-P entered and left on a 64-byte trace
     - ``dv/tb/hopoh``
   * - ``pm_exc_path``
     - Path EXC (SF) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_exc_line``
     - Line EXC (SF) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_deg_path``
     - Path DEG (SD) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_deg_line``
     - Line DEG (SD) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_degeb_path``
     - Path DEG(EB) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_degeb_line``
     - Line DEG(EB) entered and left on both standards
     - ``dv/tb/bermon``
   * - ``pm_tca_path``
     - Threshold crossing of each path counter (``N_EBC``, ``F_EBC``, ``N_DS``,
       ``F_DS``, ``PJC_POS``, ``PJC_NEG``)
     - ``dv/tb/bermon``
   * - ``pm_tca_line``
     - Threshold crossing of each line counter (``B1_EBC``, ``N_EBC``,
       ``F_EBC``, ``N_DS``, ``F_DS``)
     - ``dv/tb/bermon``
   * - ``ca_port_failure``
     - Action of LOS, LOF or AIS-L alone on a head, both standards
     - ``dv/tb/alarm``
   * - ``ca_tim_s``
     - Action of TIM-S alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_server``
     - Action of AIS-P, LOP-P, VC-AIS, AIS-C or LOP-C alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_all_ones``
     - Action of an all-ones pointer alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_uneq_p``
     - Action of UNEQ-P alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_tim_p``
     - Action of TIM-P alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_plm_p``
     - Action of PLM-P alone, both standards
     - ``dv/tb/alarm``
   * - ``ca_no_action``
     - PDI-P, RDI-P or LOM alone, which give no action, both standards
     - ``dv/tb/alarm``
   * - ``ca_options``
     - Each ``CA_ENABLE`` option on and off with its defect alone
     - ``dv/tb/alarm``
   * - ``reg_okay``
     - OKAY for a read and a write
     - ``dv/tb/csr``
   * - ``reg_decerr``
     - DECERR for a read and a write
     - ``dv/tb/csr``
   * - ``reg_slverr_strobe``
     - SLVERR for a write with partial strobes
     - ``dv/tb/csr``
   * - ``reg_slverr_unit``
     - SLVERR from the error answer of a unit, read and write
     - ``dv/tb/csr``
   * - ``reg_slverr_timeout``
     - SLVERR after the time-out, read and write
     - ``dv/tb/csr``
   * - ``reg_slverr_in_reset``
     - SLVERR for a receive-domain access taken in the receive reset, read and write
     - ``dv/tb/csr``
   * - ``reg_slverr_flight``
     - SLVERR for a receive-domain read in flight when the receive reset arrives
     - ``dv/tb/csr``
   * - ``reset_rx_traffic``
     - Receive reset with an access open, and an access in the first cycle after it
     - ``dv/tb/csr``
   * - ``reset_tx_traffic``
     - Transmit reset with an access open, and an access in the first cycle after it
     - ``dv/tb/csr``
   * - ``ptrgen_inc``
     - Generated increment on a head of each concatenation size
     - ``dv/tb/esgen``
   * - ``ptrgen_dec``
     - Generated decrement on a head of each concatenation size
     - ``dv/tb/esgen``
   * - ``ptrgen_ndf``
     - Generated NDF on a head of each concatenation size
     - ``dv/tb/esgen``
   * - ``ptrgen_ais``
     - AIS-P sent on a head of each concatenation size
     - ``dv/tb/esgen``
   * - ``hysteresis_inc``
     - Fill at ``INC_LEVEL`` and one above it where the spacing allows a justification
     - ``dv/tb/esgen``
   * - ``hysteresis_dec``
     - Fill at ``DEC_LEVEL`` and one below it where the spacing allows a justification
     - ``dv/tb/esgen``
   * - ``sncp_sf_to_ok``
     - SNCP switch from a source with SF to one that is OK
     - ``dv/tb/xc``
   * - ``sncp_sf_to_sd``
     - SNCP switch from a source with SF to one with SD
     - ``dv/tb/xc``
   * - ``sncp_sd_to_ok``
     - SNCP switch from a source with SD to one that is OK
     - ``dv/tb/xc``
   * - ``sncp_wtr``
     - Revertive return to working after WTR
     - ``dv/tb/xc``
   * - ``sncp_hold_off``
     - SNCP switch made when the hold-off time runs out
     - ``dv/tb/xc``
   * - ``sncp_swap_switch``
     - Bank swap and selector switch at the same output frame
     - ``dv/tb/xc``
   * - ``sncp_late_snapshot``
     - Worst-case switch time: SF declared within 400 cycles after a row snapshot of the selector
     - ``dv/tb/xc``
   * - ``vt_ais_v``
     - AIS-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_lop_v``
     - LOP-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_lom``
     - LOM of the VTs of a slot entered and left on both standards
     - ``dv/tb/lo``
   * - ``vt_uneq_v``
     - UNEQ-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_plm_v``
     - PLM-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_vc_ais``
     - VC-AIS of a VT entered and left on SDH, the only standard that has it
     - ``dv/tb/lo``
   * - ``vt_tim_v``
     - TIM-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_rdi_v``
     - RDI-V entry and exit on both standards
     - ``dv/tb/lo``
   * - ``vt_rfi_v``
     - RFI-V entry and exit on SONET, the only standard that has it
     - ``dv/tb/lo``
   * - ``vt_erdi_v``
     - ERDI-V code set and cleared on SONET, the only standard that has it
     - ``dv/tb/lo``
   * - ``vt_pointer``
     - VT pointer increment and decrement on both standards
     - ``dv/tb/lo``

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
     - One unit test a line: name, seed and plusargs.
   * - ``dv/tests/top.list``
     - One top-level run a line: the build, then the ``aoh_sim`` arguments.
   * - ``dv/tests/cases/*.scn``
     - Scenario files named by ``--scenario``. Each line places one event at a
       receive frame.
   * - ``dv/tests/known_failures.list``
     - Unit tests and top-level runs that fail on the present RTL. Each has a
       reason in ``doc/known-issues.rst``. A listed run is reported as KNOWN
       and does not fail ``make test``, and a listed run that passes is
       reported with a note. ``--frames`` is ignored when runs are matched.
   * - ``dv/mutants/mutants.tsv``
     - The one-line RTL faults, each with the unit test list that must catch
       it.

``make test`` runs everything in one pool of ``JOBS`` slots (``nproc`` by
default), longest first. The pool builds each harness it needs, starts a
build's runs when the build is done, and prints each job's result with its
receive cycles, wall time and CPU time. CI runs the same pool with the lint
and synthesis lint steps, the ``default``, ``nolo`` and ``noxc`` builds and the
mutants.

Random runs
-----------

``--scenario random`` draws a whole run from ``--seed``. The draw gives each
port's standard (unless ``--std`` is given), a concatenation map per port that
mixes STS-1 with STS-3c, STS-12c, STS-48c and STS-192c (and STS-768c in
1 × STS-768 mode, unless ``--map`` is given), and a list of events. The events
are justifications, NDF and silent pointer jumps, AIS-P, LOP-P from invalid
pointers or from repeated NDF, UNEQ-P, B1, B2 and B3 errors, REI-P, AIS-L,
RDI-L, LOS, K1/K2 and S1 changes, cross-connect bank swaps and register reads
during traffic. Without ``--frames`` the run is 32 frames long.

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
     - At least 4 frames apart.
   * - Every episode
     - Ends 4 frames before the end of the run.

A silent jump keeps the old framing at the receiver until the third new
pointer, and the harness's payload trackers follow the line order across it.
When the new offset passes the port's increment or decrement vote against the
old one, the receiver takes the first frame as a justification and its framing
moves by one byte, so the trackers skip that group for the 7 frames of the
episode and leave it to the model.

The model checks a random run as it checks a directed one. The harness also
reads back the accepted K1/K2 (``APS``) 5 frames after a change and the
accepted S1 (``SSM``) 11 (SONET) or 6 (SDH) frames after one. A bank swap
rewrites four standby entries with their own slot and requests a swap, and 2
frames later the harness expects ``SWAP`` to show the other bank with no swap
pending, ``SWAP_COUNT`` to count it and the rewritten entries to read back from
``MAP_ACTIVE``. No source changes, so the transmit line must carry no NDF and
no payload break at the swap. A build without the cross-connect must answer
DECERR instead. Swaps to other sources are not drawn, because the model and
the transmit monitor do not follow the cross-connect map.

Path overhead defects
---------------------

``path_defects`` raises and clears the label, G1, H4 and trace defects of
``aoh_hopoh`` on their own STS-1 slots, with ports 0 and 2 SONET and ports 1
and 3 SDH. Each defect is held long enough for its integration, and the run
is as short as the slowest of them allows. The J1 trace needs three whole
16-byte messages to raise TIM-P and three to clear it, so it has its own run of
120 frames. Both runs use the same file::

   build/default/aoh_sim --scenario path_defects --std sonet,sdh,sonet,sdh --frames 36 --seed 51
   build/default/aoh_sim --scenario path_defects --std sonet,sdh,sonet,sdh --frames 120 --seed 52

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
     - 1, 20
     - ``TRACE_16`` and ``TIM_EN`` are set with an expected trace that differs
       from the one received. The expected trace is sent from frame 64.

The ``poh`` scenario action writes ``EXP_C2``, the expected trace and the
trace settings of a slot, and ``poh watch`` makes the harness read
``SLOT_STATUS`` of region 5 and ``SLOT_STATE`` and ``SLOT_EVENT`` of region 1
for the slot once a frame, writing back the event bits that it read. The ``h4``
action holds the H4 phase of a slot while it is on.

The model dates every path state by the H4 byte of the record that carries
it. A read of ``SLOT_STATUS`` must show the UNEQ, PLM, PDI, VC-AIS, TIM, RDI,
ERDI and LOM fields of the state in force 3 µs before the read or of a later
state up to 45 µs after it, because the block may change a field at its C2 or
G1 byte, up to three rows before the record. A read of ``SLOT_STATE`` must show
the slot's flags, and its action record while no pointer or port defect is
present, of the state in force 4 µs before the read or up to 2 µs after it.
``SLOT_EVENT`` must have the bit of every flag that changed between the last
clear and the read, and no other path bit, with the same margins. The
frame of every entry and exit is therefore checked to within a third of a
frame.

The drop bus must carry AIS for PLM-P and VC-AIS, for UNEQ-P and TIM-P as
``CA_ENABLE`` gives, and for the server defects, as in the other runs. STS-1
number 10 of port 0 and numbers 10, 11 and 20 of port 1 are switched to add
mode in frame 6, and the code in G1 bits 5 to 7 of each must be the code of
the action record of the receive slot within the behavior table's bound (one
frame on SONET ports, two on SDH ports) plus 4 µs. A code other than the
no-defect code must be held for 20 frames (SONET) or one frame (SDH) before it
changes.

The 64-byte trace format and the TIM-P action on SONET ports are not run,
because three 64-byte messages take 192 frames. The ``irq`` output is not
compared, only the event bits behind it. The H4 phase is held from frame 8,
because the specification does not say whether the first H4 byte after reset
is in sequence.

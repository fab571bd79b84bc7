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
     - The one-line RTL faults, each with the unit test that must catch it
       (``<unit>/<name>/<seed>`` of that unit's ``tests.list``). A row that
       gives only the unit runs the whole list until a test fails, as a newly
       drawn row does until its test is chosen.

``make test`` runs everything in one pool of ``JOBS`` slots (``nproc`` by
default), longest first. The pool builds each harness it needs, starts a
build's runs when the build is done, and prints each job's result with its
receive cycles, wall time and CPU time. CI runs the same pool with the lint
and synthesis lint steps, the ``default``, ``nolo`` and ``noxc`` builds and the
mutants.

Scenario runs
-------------

A scenario run is as long as its checks need and no longer, because the
simulator takes about 13 CPU seconds a frame (``make speed``). The length is
the frame of the last event, plus the longest entry or exit time that the
scenario checks, plus two frames. The times come from the specification, for
example 24 frames of OOF for LOF and 24 frames in frame to clear it, 8 frames for
LOP-P, 3 equal pointers to leave LOP-P or AIS-P, 5 frames (SONET) or 3 frames
(SDH) for AIS-L and RDI-L, and the transmit AIS bound of one or two frames.
The ports are in frame with valid pointers from frame 5, so events can start
there. A map swap must not take effect before that, because a head then still
sends the all-ones H1H2 of start-up where the model looks for its NDF. When you
move the events of a scenario, every check it had must still fall inside the
run, and the run must be repeated.

Clock offset runs
-----------------

The model follows the justifications of every head with an ideal elastic store
that uses the reset values of ``INC_LEVEL``, ``DEC_LEVEL`` and ``MIN_SPACING``.
It decides where the block decides, 102 ``tx_clk`` cycles before the head's H1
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
moves by one byte. It can take further justifications before the third equal
new pointer, so the trackers skip that group for the 7 frames of the episode
and the drop tracker then waits for a mark at the new offset.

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

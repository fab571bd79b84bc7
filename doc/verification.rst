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

Mutants
-------

A unit's share of the 30 one-line faults is drawn into
``dv/mutants/mutants.tsv`` once its own tests pass (``make mutants-draw
UNIT=<unit>``). ``make mutants`` applies each row to a copy of the sources,
checks that the copy passes lint and compiles, and runs the row's unit test
list on it until a test fails. A row that every test passes counts only when
its eqy proof in ``dv/mutants/proofs`` holds or the table gives a waiver.

The ``aoh_lo`` rows were drawn after all 47 tests of ``dv/tb/lo/tests.list``
passed.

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
     - Not killed. The copy passed lint, compiled and passed all 47 tests.
       It has no proof, see ``doc/known-issues.rst``.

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

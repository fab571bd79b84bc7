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
   * - VT side of ``aoh_alarm`` and ``aoh_bermon``
     - Not written yet. The VT records of ``aoh_lo`` reach no register, status
       record 52 is not sent, and a stub answers ``vt_ca`` with no action and
       no REI-V, so the transmit side sends RDI-V 0, REI-V 0 and ERDI-V ``000``
       whatever the receive side finds. LOM has no consequent action on the
       high-order slot.
   * - Top-level runs of the low-order lane
     - The reference model and the frame builder of ``aoh_sim`` have no VT
       structure yet, so no top-level run enables an ``aoh_lo`` lane. The unit
       is checked by its own testbench (``dv/tb/lo``) only, and the top-level
       runs of the default build check that it leaves every port as the
       ``nolo`` build does while its lanes are disabled. AIS-V timing against
       the table's bound (target 2 for TU/VT) and BIP-2 and REI-V counts are
       measured in the unit testbench only.
   * - ``make coverage``, ``make formal``, ``make pnr``
     - Not written yet.
   * - Synthesis of the whole block as one design
     - ``make synth`` synthesizes each unit apart and gives the block the sums
       of the units and the worst path of each clock among them. It reads the
       block SDC against the linked top only. The whole block, about 2.3
       million cells, was not synthesized on the shared machine. The reset
       crossing and the two absent-region stubs of ``aoh_top`` are in no
       unit's figures.

Failing unit tests
------------------

The low-order testbench (``dv/tb/lo``) keeps these tests in its list. Each
fails because the block differs from the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Test
     - Reason
   * - ``lo/ais_restart`` (seeds 1 and 2)
     - After a restart, ``drop.ais`` stays low on the VT bytes of a slot until
       its multiframe is valid (about 1.4 frames), although every VT has the
       AIS-V action of LOP-V from the end of the sweep. A change that marks the
       bytes from the slot's first J1 was tried and not taken, because the rest
       of the testbench expects no marks before a valid frame and would first
       have to follow the new rule. Bytes before a slot's first J1 after a
       reset or lane change cannot be assigned to a VT in any case.
   * - Run
     - Reason
   * - −100,+100 ppm over 256 frames (seed 14)
     - Target 3 is missed on one port. The run has no elastic-store slip, but
       every head of port 3 (SONET, 192 slots) sent 36 increments over 245
       frames where the model's ideal store has 39, so the count is not within
       one. The heads of the other three ports are within one. The
       +100,−100 ppm run (seed 13) passes. Whether the block's justification
       decisions on that port or the model's ideal store are wrong was not
       examined.
   * - ``b1_slip``
     - For the six slots whose pointer status differed, the block's value is
       the model's pointer at the time of the read. Each read fell in the
       frame in which the slot accepted its real pointer again, before the
       model closed that frame, and the model now skips such reads (not
       rerun). The block still counts more B3 and REI-P violations than the
       model on about 30 slots of port 1 after the slips, also in a run with
       the model's counts moved to the B3 and G1 bytes, and the cause is not
       found. The payload trackers skip 10 frames after a slip and then report
       wrong bytes at drop slot 742 in frame 21, which was not examined. A
       slot needs longer than that when a garbage offset leaves its real
       pointer as an increment or decrement indication.
   * - Random run of seed 41 (4 × STS-192, mixed standards, 32 frames)
     - After the model moved its B3 and REI-P counts to the B3 and G1 bytes,
       the model finds no mismatch in this run. The harness's payload
       trackers still fail it: one SPE sequence break on transmit slot 731 in
       frame 17 and SPE length errors on drop slot 605 from frame 12, after
       the silent pointer jumps of the plan. Whether the trackers or the block
       are wrong was not examined.
   * - Random run of seed 45 (4 × STS-192, SDH, 48 frames)
     - The REI-P mismatch seen before the model's counter fix is gone. The
       model now reports 38 transmit payload bytes of slots 515 to 562 as all
       ones where it expects data, and slot 62 sending a normal H1H2 2,015
       cycles after an AIS declaration. These checks came with the transmit
       source tracking and the early all-ones judgement of this landing, and
       whether the model or the block is wrong was not examined.
   * - ``sncp_sd_hold``
     - ``SEL_SF`` and ``SEL_SD`` read 0 during 8 and 2 B3 violations per
       frame with a window of 1, and neither head switches. The scenario gives
       no PM strobe edge, and the integrators of ``aoh_bermon`` start only at
       the first accepted edge (bermon section, "Seconds"), so the block
       follows the specification here and the scenario and the model must add
       the edge. The bermon unit test ``excdeg_stream`` shows EXC and DEG with
       the same settings after an edge.
   * - ``sncp_sf``
     - After the selector fix of this landing (SF from the server defects,
       alarm unit test ``sel_ones``) the run still fails. Output head 320
       moves to its protect input 7.7 frames after the model expects, head
       512 changes source without NDF, and heads 0 and 320 send normal H1H2
       after the model's AIS declaration of their working input. The last
       check does not follow the selection, so the model is wrong there. A
       swap into SNCP mode was also seen to mark heads with NDF although their
       source stays. The xc unit test ``sncp_entry`` repeats that swap and
       sees no source change mark, and the cause was not found.
   * - ``sncp_group``
     - The only mismatches left after the selector fix are the STS-3c head 0
       sending normal H1H2 after the AIS declaration of its working input.
       The model's AIS check does not follow the SNCP selection. Members follow
       the head, and the STS-3c add group set by its head alone passes its
       check.
   * - ``path_defects`` (36 frames, seed 51)
     - The model finds no mismatch: every path status, alarm state and event
       read, the drop AIS and the transmit G1 codes agree with it. The
       harness's transmit payload tracker reports an SPE length error on add
       slot 192 in frame 10. The slot was switched to add mode in frame 6 and
       sent pointer 468 with NDF and then 522 with NDF in the next frame. The
       three other add slots switched in the same frame pass. Whether the
       tracker or the block is wrong was not examined.
   * - ``path_defects`` (120 frames, seed 52)
     - The tracker error on add slot 192 in frame 10 is seen here as well.
       Every read of slot 404 agrees with the model, which raises TIM-P in
       frame 64 and clears it in frame 112. The transmit G1 of the add slot
       404 changes to the RDI code 0.34 frames into both frames, before the
       model's path record that carries the change, and the alarm state read
       0.41 frames earlier still shows the old state. The block's TIM-P
       reaches the transmit side less than a frame before the H4 record of
       the model. Whether the model dates the record late or the block sends
       TIM-P before its H4 record was not examined.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Weakness
     - Reason
   * - Consequent-action entries marked "?" in the behavior table
     - The SONET actions for UNEQ-P and TIM-P (ERDI connectivity and no AIS by
       default), PLM-P giving AIS on both standards, and VC-AIS as a server
       defect are readings of the table and of G.783 and GR-253 that were not
       checked against the standards' own text. ``CA_ENABLE`` in region 1
       makes the optional ones selectable.
   * - M0 and M1 positions on SDH ports
     - M1 is taken from STS-1 #3 and M0 from STS-1 #4 on both standards. The
       SDH positions were not checked against G.707.
   * - Accepted J1 trace
     - The accepted-trace RAM holds the bytes as last received, and is a
       stable accepted message only while the slot's trace-stable bit is set.
       CRC-7 is not checked on its own. A J1 byte is lost when the slot's next
       J1 arrives while the previous one still waits in its lane queue, which
       can only follow a pointer jump during a queue backlog.
   * - SNCP switch time
     - A switch takes effect at an output frame boundary, so it comes at most
       one frame plus the selector latency (216 ``rx_clk`` and 56 ``tx_clk``
       cycles, about 0.9 µs) after the declaration, not strictly within one
       frame. The unit tests measured the latency to the staging set (at most
       0.684 µs of the 0.72 µs bound). At the top level the model measures
       every switch from the declaration span to the line frame, and the two
       switches that fell where the model placed them took 0.44 and 0.82
       frame (bound 1.007). The other switches came early, so
       the bound is not established at the top level.
   * - Conditions of the SNCP selector
     - SF is taken from the server defects (AIS-P, LOP-P, AIS-C, LOP-C,
       VC-AIS, and the port's LOS, LOF and AIS-L), EXC and ``rx_lost``, so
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
   * - SNCP prediction of the model
     - The model knows a declaration only to within a span (AIS-P and LOP-P
       from the H2 byte of their frame to one row later, EXC, DEG and port
       failures from the start of their frame to half a frame after its end)
       and places the snapshot 99 ``tx_clk`` cycles before the line frame
       start to within 32 cycles. Where the span and the selector latency
       cross a snapshot, the model keeps both outcomes and takes the one
       that the line shows by its NDF. The line EXC and DEG, DEG(EB) and
       ``rx_lost`` are not modelled as conditions, and the add group check
       counts add requests per member but does not compare the add bytes.
   * - Map change in the transmit domain
     - The transmit copy of the concatenation map switches at the transmit
       frame boundary, up to a frame apart from the receive copy, so a group's
       transmit consequent actions can be inconsistent for up to one sweep
       after a map change.
   * - Area of per-slot tables
     - Per-slot state that stays in flops, with its write enables and read
       multiplexers, takes most of the area of several units. "Per-slot state
       in flops" below gives the figures of ``make synth``, which prices one
       bit at the area of one bit of a synthesized 48 × 32 one-read one-write
       table (0.455 µm²), and the alternative of one 1R1W table per lane
       through ``aoh_ram_1r1w``, which maps it to ``fakeregfile_128x64``
       macros of 275.2 µm² each (128 words of 64 bits, 48 words used). The
       move is not started.
   * - RAM macro models
     - ``dv/macros`` holds models of ``fakeram7_256x32`` and
       ``fakeregfile_128x64`` written from the platform's Liberty and LEF pin
       lists. For ``fakeregfile_128x64`` these two agree on one read and one
       write port (``rclk``, ``ren_in``, ``raddr_in``, ``rdata_out``,
       ``wclk``, ``wen_in``, ``waddr_in``, ``wdata_in``, ``wmask_in``), which
       the wrapper uses. The platform's Verilog model of that macro carries
       the one-port pins of the fakeram models and is not used. The models
       give unknown read data after a cycle without enable and spoil every
       word on a write with an unknown enable or address. The macro build
       runs in the unit testbenches of the units that hold a macro
       (``make test-units-macros``) and in one 16-frame top-level run
       (``make test BUILD=macros``), not in the rest of the top-level list.
   * - Timing before placement
     - ``make synth`` times each unit at the ASAP7 slow corner with its own
       SDC, in which every port has a quarter of the period (804 ps) as its
       maximum input or output delay. A unit passes when synthesis's estimate
       of the layout meets the clock. The slack of its timing with ideal
       clocks and nets as synthesized is printed too and is negative in most
       units, down to several nanoseconds where a table read or a
       configuration word fans out to thousands of pins without buffers.
       Those nets are left to placement, which is not run yet. Paths from the
       reset inputs are not timed before placement, and hold is not timed at
       all yet, so the minimum port delays of the SDC are unused so far.
   * - Synthesis lint warning SV-276
     - Reads of 48-entry tables with a 6-bit round index are reported as able
       to pass the end of the table. The index never exceeds 47.
   * - Random runs
     - A bank swap rewrites standby entries with their own source only,
       because neither the model nor the transmit monitor follows the
       cross-connect map, so a swap to another source and the SNCP selector
       are not covered by random runs. The harness leaves payload bytes
       after UNEQ-P to the model. The model takes label defects (UNEQ-P,
       VC-AIS) from the path record after H4, which can fall in rows 0 to 2
       of the next receive frame, and does not judge the drop bus of the
       frame in which a defect is declared.
   * - CI time on two cores
     - About 95% of a top-level run is the simulator model of ``aoh_top``,
       which runs at about 2,800 to 3,200 receive cycles per CPU second
       (``make speed``). One ``.ci/run`` took 4,346 s of wall time and 29,677
       s of CPU time on eight cores, with the two 256-frame runs (3,200 s
       each) as the longest chain. On two cores the CPU time alone is over
       four hours, far over the 60-minute budget and the 120-minute limit.
       Compiler options and the harness's own C++ were tried and gave no
       gain, because the harness and the model take about 4% of a run.
       Closing the gap needs a faster model of the RTL or the target runs
       moved out of the per-landing CI.
   * - TIM-V and ``TRACE_STABLE`` of the VTs
     - The two 1,344-bit vectors stay in flops outside the trace engine's state
       RAM. In that RAM they would need a third read port, because the overhead
       stage reads TIM-V for each record and the registers read both for
       ``VT_STATUS`` while the engine reads its own state. One-bit copies with a
       reader each are under the 4,096-bit macro limit, so the RAM wrapper would
       keep them in flops as well.
   * - ``VT_PJE`` beyond 2^24 adjustments
     - The difference is taken modulo 2^24 between running totals, so a VT
       read less than once every 2^24 adjustments (about 9 hours at the
       highest adjustment rate) reads a wrong count.

Per-slot state in flops
-----------------------

The units below hold more than 4,096 bits of per-slot state in flops per lane,
by the figures of ``make synth``. One 1R1W table per lane would pay in area in
each of them. It needs a read of
the slot one cycle ahead of its use and a write-back register of the slot's
width per lane (about 2 × width × 16 flops), and every access of a slot cycle
must fit one read and one write. Register reads of these tables would then
wait for the slot's turn, at most 48 cycles. In ``aoh_hopoh`` and
``aoh_bermon`` the state is already split over several wrappers of under 4,096
bits each (``aoh_bermon`` keeps two banks of each for the one-second
snapshot), so their accesses must be merged first.

.. list-table::
   :header-rows: 1

   * - Unit
     - Bits a lane
     - Bits a slot
     - Flops and multiplexers
     - Macros for one table a lane
     - Area saved before pipeline flops
   * - ``aoh_hoptr``
     - 6,192
     - 129
     - 45,100 µm² (89% of the unit)
     - 48 (3 a lane), 13,209 µm²
     - 31,900 µm²
   * - ``aoh_hopoh``
     - 7,536
     - 157
     - 54,900 µm² (60%)
     - 48 (3 a lane), 13,209 µm²
     - 41,700 µm²
   * - ``aoh_bermon``
     - 6,048
     - 126
     - 44,100 µm² (70%)
     - 32 (2 a lane), 8,806 µm²
     - 35,200 µm²
   * - ``aoh_ptrgen``
     - 4,176
     - 87
     - 30,400 µm² (89%)
     - 32 (2 a lane), 8,806 µm²
     - 21,600 µm²

``aoh_xc`` (4,080 bits a lane) and ``aoh_txoh`` (3,712) stay under the limit.
The two PJE counters of ``aoh_hoptr`` alone (64 bits a slot, 49,152 flops)
would fill one macro a lane, 16 in all (4,403 µm² against about 22,400 µm²).


Performance monitoring (aoh_bermon)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

aoh_bermon keeps the one-second performance counters of every path and every
line, raises threshold-crossing alerts on them, and runs the excessive error
(EXC), degraded (DEG) and degraded-by-errored-blocks (DEG(EB)) integrators that
give signal fail (SF) and signal degrade (SD). It runs in the receive domain and
only listens. It takes the per-frame line counts of aoh_rxfrm and aoh_rxline,
the pointer records of aoh_hoptr and the path records of aoh_hopoh, and drives
SF and SD per slot and per port.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 10 74

   * - Port
     - Modport
     - Description
   * - ``clk``, ``rst_n``
     -
     - ``rx_clk`` and the receive reset.
   * - ``cfg``
     - ``snk``
     - Line mode, standard per port, concatenation map and per-port restart.
   * - ``regs``
     - ``slave``
     - Region 8, the registers below.
   * - ``line_st``
     - ``snk``
     - Port defects (``sec``, ``line``), B1 counts (``b1_valid``,
       ``b1_errors``) and the B2 and REI-L counts (``count``).
   * - ``ptr_evt``
     - ``snk``
     - Pointer records, one per slot and frame.
   * - ``poh_evt``
     - ``snk``
     - Path records, one per head and SPE.
   * - ``pm_strobe``
     - in
     - One-second strobe from the top port, asynchronous.
   * - ``vt_evt``
     - ``snk``
     - VT records of the low-order processor, counted per VT (lo section,
       "Performance monitoring"). Unused in ``BUILD=nolo``.
   * - ``sfsd``
     - ``src``
     - SF and SD per slot (``sf``, ``sd``, indexed ``[lane][round]``) and per
       port (``sf_line``, ``sd_line``).

Seconds
^^^^^^^

``pm_strobe`` is synchronized to ``rx_clk`` by two flops, and each rising edge
ends a second. The synchronizer resets to 1, so a strobe that is high when the
reset ends does not count as an edge. When the rise is first sampled at clock
edge ``k``, the banks swap at edge ``k + 2``. Records sampled at edge ``k + 2``
or earlier count in the old second, and records from edge ``k + 3`` on count in
the new one.

After reset the unit clears its path tables in 48 cycles (see "Path
tables"). An edge during that time is ignored. The time from reset to the first
accepted edge is not counted, and no counter, alert or integrator changes in it. The first accepted
edge starts the first counted second, and the second accepted edge ends it, so
the snapshot holds real counts from the second accepted edge on. ``STATUS``
shows both steps.

Every counter exists twice, in an active bank that counts the current second
and a snapshot bank that holds the last complete second. An accepted edge swaps
the two. Software reads only the snapshot, which stays unchanged for the whole
of the next second.

Counting
^^^^^^^^

Each port follows its standard (``cfg.std``). A SONET port counts BIP
violations and REI values as they come. An SDH port counts errored blocks, where
a block is one frame (B1, B2, REI-L) or one SPE (B3, REI-P) and it is errored
when its count is not 0. This is the rule of the SDH/SONET overhead comparison
of the reference documents.

.. list-table:: Path counters (every head, per second)
   :header-rows: 1
   :widths: 14 86

   * - Counter
     - Counted from
   * - ``N_EBC``
     - ``b3_errors`` of each path record.
   * - ``F_EBC``
     - ``rei`` of each path record.
   * - ``N_DS``
     - 1 when a pointer record shows ``ais`` or ``lop``, or a path record shows
       ``uneq``, ``plm``, ``tim`` or ``vc_ais``.
   * - ``F_DS``
     - 1 when a path record shows ``rdi``, or ``erdi`` is ``101`` (server) or
       ``110`` (connectivity). The payload code ``010`` is not counted.
   * - ``PJC_POS``
     - 1 for each pointer record with ``inc`` (PJE+).
   * - ``PJC_NEG``
     - 1 for each pointer record with ``dec`` (PJE-).

.. list-table:: Line counters (every port, per second)
   :header-rows: 1
   :widths: 14 86

   * - Counter
     - Counted from
   * - ``B1_EBC``
     - ``b1_errors`` on each ``b1_valid`` pulse.
   * - ``N_EBC``
     - ``count.b2_errors`` on each ``count.valid`` pulse.
   * - ``F_EBC``
     - ``count.rei_l`` on each ``count.valid`` pulse.
   * - ``N_DS``
     - 1 when ``sec.los``, ``sec.lof`` or ``line.ais_l`` is high in any cycle
       of the second.
   * - ``F_DS``
     - 1 when ``line.rdi_l`` is high in any cycle of the second.

A slot counts only while it is a head in the concatenation map. Records of
members are ignored, and member entries read 0. The path counters saturate at
65,535 (``N_EBC``, ``F_EBC``) and 8,191 (``PJC_POS``, ``PJC_NEG``), and the
line counters at ``0xFFFFFFFF``. In 1 × STS-768 mode only port 0 counts.

A path counts nothing while its port is held. The unit takes the hold of port
``p`` as ``sec[p].los``, ``sec[p].oof`` or ``sec[p].lof``. The pointer records
that aoh_hoptr repeats during hold are therefore ignored, and path records stop
by themselves. The line defect seconds are taken from the defect levels and
are counted during hold as well, because LOS and LOF are themselves the near-end
defects of the line.

Path tables
^^^^^^^^^^^

Each lane keeps the per-path state of its 48 rounds in one 1R1W RAM with one
entry per round. An entry holds both banks of the six path counters, the EXC
and DEG windows, the errored blocks and run of DEG(EB), and a tag that names
the active bank of the second in which the entry was last visited. A visit
reads the entry, updates it and writes it back in the next cycle, so one read
serves a record whatever it changes. The lane visits an entry for a record of
a head, for a register access to the slot and for the bank sweep. It makes at
most one visit a cycle, in this order:

#. a path record,
#. a pointer record,
#. a register access to one of the per-slot tables,
#. the bank sweep.

A pointer record and a path record of the same lane must never arrive in the
same cycle. The block keeps this rule, because aoh_hoptr presents a pointer
record in the cycle in which the slot's H2 byte (row 3, column 1) leaves it, and
aoh_hopoh sends a path record 3 cycles after the head's H4 byte arrives on that
same stream. Three cycles before an H2 byte the lane carries an H1 or H2 byte,
which is never a POH byte. If both records arrive in one cycle anyway, the lane
drops the pointer record, whatever the two rounds, and handles the path record
as usual. The dropped record changes no counter and no alert.

An accepted edge only flips the active bank. An entry whose tag names the
other bank is visited for the first time in the new second: its old active
bank becomes the snapshot, the other bank starts again from 0, and DEG(EB)
rates the finished second. To make sure that every entry is visited in every
second, each swap starts a sweep of the 48 rounds, which takes the lane's free
cycles. A lane receives at most 48 pointer records and 96 path records in a
frame, so each sweep ends within one frame (38,880 cycles) of the swap, far
inside the second. Each sweep must end before the next edge, so a testbench
that uses shorter seconds must leave every lane 48 cycles without records
between two edges.

After reset, and before any access or record is taken, a sweep writes the
reset value of every entry, in the first 48 cycles in which ``rst_n`` is high.
Every field resets to 0, and the tag to bank 0, which is the active bank after
reset. A second reset during the sweep starts it again.

A restart of a port (``cfg.restart``) clears only the EXC, DEG and DEG(EB)
states, which are flops (see "SF and SD"). It changes no field of the RAM, so
it needs no pass over the entries.

The state that other units or the summaries read for all rounds at once stays
in flops: the EXC, DEG and DEG(EB) state bits, which drive ``sfsd`` of every
slot in every cycle, ``sfsd.sf`` and ``sfsd.sd`` themselves, and the sticky
``PATH_TCA`` bits, which ``TCA_SUMMARY`` reads for 32 slots at once. The VT
tables of the unit are described in the lo section.

Threshold-crossing alerts
^^^^^^^^^^^^^^^^^^^^^^^^^

Each counter type has a threshold register for paths and one for lines. A
counter crosses when an update takes it from below the threshold to the
threshold or above. The crossing sets the counter's sticky bit in the path's
``PATH_TCA`` entry or the port's ``LINE_TCA`` register. A threshold of 0
disables the alert. Because a defect second counts 0 or 1, its threshold is
useful only at 1. The path ``N_DS`` has two sources, the pointer records and the
path records, and each crosses on its own. After you clear the ``N_DS`` bit, the
other source can therefore set it once more in the same second.
``TCA_SUMMARY`` shows which groups of slots and which ports have a sticky bit
set.

EXC and DEG
^^^^^^^^^^^

EXC and DEG integrate BIP violations over a window of frames. The path
integrators of a head take ``b3_errors`` of every path record, and the line
integrators of a port take ``count.b2_errors`` of every ``count.valid`` pulse.
Both standards use violations here, not blocks. Each record or pulse is one
frame of the window. In each frame the integrator adds the violations to its
sum and counts the frame. At the frame that completes ``WINDOW`` frames it
compares the sum:

* when the sum is at least ``SET``, the defect is declared (or stays),
* otherwise, when the sum is below ``CLEAR``, the defect is cleared,
* otherwise the defect keeps its state,

and the sum and the frame count start again from 0. A window of 0 behaves as a
window of 1. The window, set and clear values are registers, separate for EXC
and DEG and for paths and lines. Frames in which records stop (hold) do not
advance the window.

The defaults aim at a bit error rate of 1e-3 for EXC and 1e-6 for DEG. A B3
parity bit covers 783 bits of an STS-1 SPE, so at 1e-3 an STS-1 shows about 3.2
violations per frame and at 1e-4 about 0.6, and at 1e-6 about 50 violations per
second and at 1e-7 about 5. The line defaults assume an STS-192 with 192 times
these numbers. You must program the values for other rates and other targets.

DEG(EB)
^^^^^^^

DEG(EB) counts errored blocks per second on both standards. These are the SPEs
with ``b3_errors`` not 0 for a path and the frames with ``count.b2_errors`` not
0 for a line. At
the end of each second a path with at least one path record, or a port with at
least one ``count.valid`` pulse, in that second
rates it bad when the errored blocks reach ``DEGEB_BLOCKS``, and good
otherwise. A second without records is neither and leaves the state as it
is. DEG(EB) is declared after ``DEGEB_SECONDS`` consecutive bad seconds and
cleared after ``DEGEB_SECONDS`` consecutive good ones, and ``DEGEB_SECONDS`` of
0 behaves as 1. A path is rated when the sweep or its first record of the next
second reaches its entry, within one frame of the edge. A line is rated at the
edge.

SF and SD
^^^^^^^^^

SF is EXC and SD is DEG or DEG(EB), each taken only when its enable bit in
``PATH_CFG`` or ``LINE_CFG`` is set. ``sfsd.sf`` and ``sfsd.sd`` are 1 only at
heads. A member shows 0, and a listener takes the bit of its head. The outputs
follow a change of state one cycle later, and are 0 while the unit is in
reset. A path record sampled at clock edge ``k`` changes the state at edge
``k + 1`` and ``sfsd`` at edge ``k + 2``.

``aoh_alarm`` carries ``sfsd`` to the transmit domain, where SF selects a
cross-connect source away from a path in the same way as AIS-P, and SD does so
when the other source has neither SF nor SD (alarm and xc sections).

A pulse of ``cfg.restart`` for a port clears EXC, DEG and DEG(EB) of its paths
and of the port at the clock edge that samples the pulse, and ``sfsd`` follows
at the next edge. The windows, the counters and the count of consecutive
seconds go on, and the settings keep their values.

Registers
^^^^^^^^^

Region 8 holds the settings and the line registers from offset 0 and eight
per-slot tables at ``BASE + 4 × slot``. Offsets above slot 767 in a table and
other unlisted offsets are reserved. All counters read here are snapshot
values. They do not clear when read, and they read 0 until ``SNAP_VALID`` is
set.

An access to a per-slot table, read or write, is handed to the slot's lane in
the cycle after the request. From that cycle on, the first visit of the slot
serves it: either the visit of a record of the slot, or a visit of its own in
a cycle in which the lane has no record. The answer comes 3 cycles after that
visit. Any other access is
answered 3 cycles after the request. A request made during the sweep after
reset is answered as if it had been made in the last cycle of the sweep.

.. list-table:: Answer latency, in cycles from the request
   :header-rows: 1
   :widths: 40 20 40

   * - Access
     - Lane free
     - Worst case in the block
   * - Settings, status, line and VT registers
     - 3
     - 3
   * - Per-slot tables
     - 4
     - 51
   * - Any, made during the sweep after reset
     - 3 or 4 after the last cycle of the sweep
     - the same, as no record is counted then

The worst case in the block holds because the records of each type come in
round order, one round a cycle, so a lane that is busy for 48 cycles in a row
has passed the slot. With records in any order a table access waits until the
lane has a cycle without records or a record of the slot. An answer later than
the 128-cycle time-out of the register bridge is answered SLVERR by the bridge
(csr section).

A table answer includes every record up to the visit that serves it, and that
visit's own record. ``PATH_STATE`` shows ``SF`` and ``SD`` as they follow from
the states it shows, which ``sfsd`` takes one cycle later. A write to
``PATH_TCA`` takes effect at the visit that serves it. It clears the selected
bits that were set before that visit, and a crossing of the visit's own record
stays set. A crossing is shown by ``TCA_SUMMARY`` to a request made in the cycle
after the record or later.

.. list-table:: Settings and status
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x000``
     - ``STATUS``
     - RO
     - ``0``
     - Fields below.
   * - ``0x004``
     - ``TCA_SUMMARY``
     - RO
     - ``0``
     - Bit ``g`` (0 to 23) is set when a ``PATH_TCA`` entry of slots ``32g``
       to ``32g + 31`` is not 0. Bit ``24 + p`` is set when ``LINE_TCA`` of
       port ``p`` is not 0.
   * - ``0x010``
     - ``PATH_CFG``
     - RW
     - ``0x7``
     - Bit 0 takes EXC into SF, bit 1 takes DEG into SD, bit 2 takes DEG(EB)
       into SD.
   * - ``0x014``
     - ``PATH_EXC_WINDOW``
     - RW
     - ``8``
     - EXC window in frames, bits ``[15:0]``.
   * - ``0x018``
     - ``PATH_EXC_SET``
     - RW
     - ``16``
     - Violations per window that declare EXC, bits ``[19:0]``.
   * - ``0x01C``
     - ``PATH_EXC_CLEAR``
     - RW
     - ``6``
     - Violations per window below which EXC clears, bits ``[19:0]``.
   * - ``0x020``
     - ``PATH_DEG_WINDOW``
     - RW
     - ``8000``
     - DEG window in frames, bits ``[15:0]``.
   * - ``0x024``
     - ``PATH_DEG_SET``
     - RW
     - ``25``
     - Violations per window that declare DEG, bits ``[19:0]``.
   * - ``0x028``
     - ``PATH_DEG_CLEAR``
     - RW
     - ``8``
     - Violations per window below which DEG clears, bits ``[19:0]``.
   * - ``0x02C``
     - ``PATH_DEGEB_BLOCKS``
     - RW
     - ``2400``
     - Errored blocks that make a bad second, bits ``[12:0]``.
   * - ``0x030``
     - ``PATH_DEGEB_SECONDS``
     - RW
     - ``7``
     - Consecutive seconds that declare or clear DEG(EB), bits ``[3:0]``.
   * - ``0x040`` to ``0x060``
     - ``LINE_CFG`` to ``LINE_DEGEB_SECONDS``
     - RW
     - see below
     - The same nine registers for the lines, in the same order. ``SET`` and
       ``CLEAR`` are 32 bits.
   * - ``0x080`` to ``0x094``
     - ``TCA_PATH_N_EBC`` to ``TCA_PATH_PJC_NEG``
     - RW
     - ``0``
     - Path thresholds, bits ``[15:0]``, in the order ``N_EBC``, ``F_EBC``,
       ``N_DS``, ``F_DS``, ``PJC_POS``, ``PJC_NEG``.
   * - ``0x0A0`` to ``0x0B0``
     - ``TCA_LINE_B1_EBC`` to ``TCA_LINE_F_DS``
     - RW
     - ``0``
     - Line thresholds, 32 bits, in the order ``B1_EBC``, ``N_EBC``,
       ``F_EBC``, ``N_DS``, ``F_DS``.

The line defaults are: ``LINE_CFG`` ``0x7``, ``LINE_EXC_WINDOW`` 8,
``LINE_EXC_SET`` 3,072, ``LINE_EXC_CLEAR`` 1,152, ``LINE_DEG_WINDOW`` 8,000,
``LINE_DEG_SET`` 4,800, ``LINE_DEG_CLEAR`` 1,536, ``LINE_DEGEB_BLOCKS`` 2,400
and ``LINE_DEGEB_SECONDS`` 7.

.. list-table:: ``STATUS`` fields
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Description
   * - ``[0]``
     - ``COUNTING``
     - The first edge after reset has been accepted, and the active bank
       counts.
   * - ``[1]``
     - ``SNAP_VALID``
     - The snapshot holds a complete counted second.
   * - ``[31:16]``
     - ``SECONDS``
     - Accepted edges since reset, wrapping at 16 bits.

.. list-table:: Line registers of port ``p`` at ``0x200 + 0x40 × p``
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x00``
     - ``LINE_B1_EBC``
     - RO
     - ``0``
     - Snapshot of ``B1_EBC``.
   * - ``0x04``
     - ``LINE_N_EBC``
     - RO
     - ``0``
     - Snapshot of ``N_EBC``.
   * - ``0x08``
     - ``LINE_F_EBC``
     - RO
     - ``0``
     - Snapshot of ``F_EBC``.
   * - ``0x0C``
     - ``LINE_N_DS``
     - RO
     - ``0``
     - Snapshot of ``N_DS`` in bit 0.
   * - ``0x10``
     - ``LINE_F_DS``
     - RO
     - ``0``
     - Snapshot of ``F_DS`` in bit 0.
   * - ``0x14``
     - ``LINE_STATE``
     - RO
     - ``0``
     - State fields below.
   * - ``0x18``
     - ``LINE_TCA``
     - W1C
     - ``0``
     - Sticky crossings: bit 0 ``B1_EBC``, 1 ``N_EBC``, 2 ``F_EBC``, 3
       ``N_DS``, 4 ``F_DS``.

.. list-table:: Per-slot tables
   :header-rows: 1
   :widths: 10 16 8 12 54

   * - Base
     - Name
     - Access
     - Reset
     - Description
   * - ``0x1000``
     - ``PATH_N_EBC``
     - RO
     - ``0``
     - Snapshot of ``N_EBC``, bits ``[15:0]``.
   * - ``0x2000``
     - ``PATH_F_EBC``
     - RO
     - ``0``
     - Snapshot of ``F_EBC``, bits ``[15:0]``.
   * - ``0x3000``
     - ``PATH_N_DS``
     - RO
     - ``0``
     - Snapshot of ``N_DS`` in bit 0.
   * - ``0x4000``
     - ``PATH_F_DS``
     - RO
     - ``0``
     - Snapshot of ``F_DS`` in bit 0.
   * - ``0x5000``
     - ``PATH_PJC_POS``
     - RO
     - ``0``
     - Snapshot of ``PJC_POS``, bits ``[12:0]``.
   * - ``0x6000``
     - ``PATH_PJC_NEG``
     - RO
     - ``0``
     - Snapshot of ``PJC_NEG``, bits ``[12:0]``.
   * - ``0x7000``
     - ``PATH_STATE``
     - RO
     - ``0``
     - State fields below, 0 for members.
   * - ``0x8000``
     - ``PATH_TCA``
     - W1C
     - ``0``
     - Sticky crossings: bit 0 ``N_EBC``, 1 ``F_EBC``, 2 ``N_DS``, 3
       ``F_DS``, 4 ``PJC_POS``, 5 ``PJC_NEG``.

.. list-table:: ``PATH_STATE`` and ``LINE_STATE`` fields
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Description
   * - ``[0]``
     - ``SF``
     - Signal fail, as driven on ``sfsd``.
   * - ``[1]``
     - ``SD``
     - Signal degrade, as driven on ``sfsd``.
   * - ``[2]``
     - ``EXC``
     - EXC integrator state.
   * - ``[3]``
     - ``DEG``
     - DEG integrator state.
   * - ``[4]``
     - ``DEGEB``
     - DEG(EB) state.

A crossing that is set in the same cycle as a write to ``LINE_TCA`` that
clears it stays set.

Cross-connect (aoh_xc)
~~~~~~~~~~~~~~~~~~~~~~

aoh_xc is a 768 × 768 STS-1 time-slot interchange in the transmit domain. It
sits between the pointer generator and the transmit overhead unit and gives
every output slot the complete STS-1 of one input slot, byte for byte,
including H1, H2, H3 and the ninth bit. Any input slot can feed any number of
output slots. Each output slot has a working and a protect source, and a group
can select between them by itself (SNCP in SDH terms, UPSR in SONET terms).
The unit uses register region 14. When the build leaves it out, output slot
``n`` carries input slot ``n`` one cycle later, ``hold`` repeats ``ndf`` one
cycle later and region 14 answers DECERR.

Each of the 16 output lanes holds its own copy of one column of the input (all
768 slots), written into one of two one-port RAMs while the other is read. The
rounds 46 and 47 of a column are kept in flops, because the first output rounds
of the column are read before the RAM could take them. The connection map and
the selector state are per-slot tables of 48 entries per lane, read once per
lane and cycle.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 16 12 72

   * - Port
     - Modport
     - Description
   * - ``clk``, ``rst_n``
     -
     - ``tx_clk`` and the transmit reset.
   * - ``cfg``
     - ``snk``
     - Transmit copy of the port configuration. ``mode`` and ``ctype`` give
       the output groups.
   * - ``regs``
     - ``slave``
     - Region 14, the registers below.
   * - ``ca``
     - ``sel_snk``
     - Selector snapshot of the alarm unit, SF (``sel_sf``) and SD
       (``sel_sd``) of every input slot.
   * - ``in``
     - ``snk``
     - Transmit stream from the pointer generator.
   * - ``out``
     - ``src``
     - Transmit stream to the transmit overhead unit.
   * - ``ndf``
     - ``snk``
     - Output heads sent with a repaired NDF, from the transmit overhead unit
       (`NDF reports`_).
   * - ``hold``
     - ``src``
     - Source slots whose spacing restarts, to the pointer generator.

Switching
^^^^^^^^^

``out`` is ``in`` delayed by exactly 48 cycles (one column), and ``out.tt`` is
the ``in.tt`` of 48 cycles earlier. ``in.tt`` must advance by one position
every cycle. Lane ``l`` of an output word at round ``r`` is output slot
``16r + l``. It carries ``data``, ``mark``, ``spe``, ``j1`` and ``ais`` of the
selected source slot ``s`` at the same row and column, that is lane ``s mod
16`` of the input word with round ``s div 16`` in the same column.

An output slot takes its source from its entry in the active map bank:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Mode
     - Source
   * - Working (0)
     - Always the working source.
   * - Protect (1)
     - Always the protect source.
   * - SNCP (2)
     - The source chosen by the selector of the group (below).

The source is chosen once per row for each output group, at its head, and
every member uses the same choice with the working or protect source of its
own entry. The mode of a member entry is not used. The group of an output slot
is given by ``cfg.ctype`` of that slot, as for any other unit, so the output
map must name the slots of a source group in the same order. The entry of an
output head should name the head of its source group. A source changes only at
a row start of ``out.tt``, so every row of an output slot (column 0 of a row
to column 0 of the next row) comes from one source, and no row mixes the
members of two sources. A selector switch can take effect at any row, and a
map swap only at ``out.tt.fs`` (row 0).

After reset the unit fills its buffers and clears its tables. In the first
cycle in which ``rst_n`` is high and the 96 cycles after it, every output byte
is zero and ``mark``, ``spe``, ``j1``, ``ais`` and ``src_change`` are low.
``out.tt`` follows ``in.tt`` through the reset.

Source change marking
^^^^^^^^^^^^^^^^^^^^^

The pointer bytes come from the source, so a head that moves to another source
must announce the new pointer with NDF. When the source of an output head in
row 3 differs from its source in row 3 of the previous frame, by a map swap,
by selector switches or both, ``out.src_change`` is high on the H1 and H2
bytes (row 3, columns 0 and 1) of every slot of the group, and low everywhere
else. The transmit overhead unit then sends H1H2 with NDF and the offset of
the new source.

A switch at output rows 0 to 3 is therefore announced in the same frame, and
a switch at rows 4 to 8 in the next frame. A switch and a switch back before
the next row 3 give no NDF, because row 3 carries the same source as in the
frame before.

NDF reports
^^^^^^^^^^^

The transmit overhead unit reports on ``ndf`` every output head whose H1H2 it
sends with a repaired NDF, and the unit passes the report on to the source of
that head, whose spacing then restarts in the pointer generator (ptrgen section,
"Spacing after a repaired NDF"). ``ndf.slot[l]`` high with ``ndf.round`` =
``r`` reports output slot ``16r + l``.

The unit keeps one pending bit per output slot, which a report sets. A scan
visits one output lane a column, lanes 0 to 15 in turn, and within the column
the slot of each round as the selector reaches it, so every slot is visited
once in 768 cycles. At a visit to a pending slot the bit is cleared, and two
cycles later ``hold`` carries the slot's source: ``hold.slot`` has the bit of
the source lane set and ``hold.round`` is the source round. At most one bit of
``hold.slot`` is set in a cycle. A report that arrives in the cycle of the visit
stays pending for the next visit and is not lost.

The source is the one that the selector chose for row 3 of the frame of the
report, taken from the same state that gives ``src_change``, so swaps and
selector switches are already in it and the bank copy does not touch it. That
state is rewritten at row 3 of the next frame, long after the scan has passed
every slot. The pending bits are cleared by reset, and reports that arrive
before the tables are cleared are dropped. A source that feeds several output heads is passed on once for each
report.

Map banks and swaps
^^^^^^^^^^^^^^^^^^^

The map has an active and a standby bank of 768 entries each. You write the
standby bank through ``MAP_STANDBY`` and request a swap by writing 1 to
``SWAP.REQUEST``. ``SWAP.PENDING`` is then 1. The swap takes effect at the first
``out.tt.fs`` that comes at least 5 cycles after the cycle in which the request
is acknowledged, for every output slot at once. The frame that starts there is the
first one taken from the new bank. The former active bank becomes the standby
bank with its contents unchanged. ``PENDING`` is 0 from 43 cycles after that
``out.tt.fs`` on, and ``SWAP_COUNT`` counts the swap in the same cycle. A
request while ``PENDING`` is 1 changes nothing, and a reset drops a pending
swap.

A selector switch and a swap can fall on the same frame start. The selector
then applies its rules to the new active entry, with the selection and the timer
that the head had in the previous row. ``src_change`` compares the sources of
row 3 whichever entry gave them, so a group whose source slot stays the same
across a swap is not marked.

While ``PENDING`` is 1, a write to ``MAP_STANDBY`` is refused. It changes
nothing and is acknowledged with ``err`` = 1 (SLVERR), because a write in that
window would land in either bank depending on the moment of the swap. Wait for
``PENDING`` to read 0, then write the new standby bank. Reads are served
at any time. ``MAP_STANDBY`` and ``MAP_ACTIVE`` read the bank that has that role
in the cycle in which the read is served.

After reset both banks hold output slot ``n`` from input slot ``n`` in working
mode, for working and protect.

Bank copy
^^^^^^^^^

Writing 1 to ``COPY.REQUEST`` copies every entry of the active bank into the
standby bank, so you can change a few entries and swap. ``COPY.BUSY`` is 1 from
the acknowledge of the request until the copy is done. The copy starts when
stage 1 of the unit next reaches round 0 of a column and writes one round of all
16 lanes per cycle, so ``BUSY`` reads 0 from 100 cycles after the acknowledge
on. The active bank, the selectors and the output are not touched.

While ``BUSY`` is 1, the following requests are refused. Each changes nothing
and is acknowledged with ``err`` = 1 (SLVERR):

* a write to ``MAP_STANDBY``,
* a write of 1 to ``SWAP.REQUEST``,
* a write of 1 to ``COPY.REQUEST``.

A write of 1 to ``COPY.REQUEST`` while ``SWAP.PENDING`` is 1 is refused in the
same way, so a copy never overlaps a swap and always copies one bank. A read of
``MAP_STANDBY`` while ``BUSY`` is 1 returns the entry either before or after
the copy. A reset drops a copy in progress, which no longer matters because the
reset loads both banks. A copy requested during the table clear after reset
starts when the clear is done.

Selector
^^^^^^^^

The selector of a group in SNCP mode chooses the source with the better
condition. Each source has one of three conditions, from worst to best:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Condition
     - Cause
   * - SF (2)
     - ``ca.sel_sf`` of the source slot is 1: AIS-P or LOP-P of the path (or
       AIS-C and LOP-C of a member), VC-AIS, a failure of its port (LOS, LOF,
       AIS-L, or TIM-S where it gives AIS, alarm section), EXC
       of the path or the line (where ``aoh_bermon`` takes EXC into SF), or the
       receive domain lost.
   * - SD (1)
     - ``ca.sel_sd`` is 1 and ``ca.sel_sf`` is 0: DEG or DEG(EB) of the path or
       the line, where ``aoh_bermon`` takes them into SD.
   * - OK (0)
     - Neither.

The source slot is the one that the head's active entry names. The alarm unit
reports the conditions of a group on every slot of the group, so a head entry
that names any slot of the source group sees the group's condition.

The selector reads the snapshot of the alarm unit, which is latched at the
start of every row of ``in.tt`` (column 0, round 0) and holds for the rest of
the row. The selector of each head applies its rules once per row from that
snapshot, and the choice holds for every member of the group for the output
row that starts at the next row start of ``out.tt``, 48 cycles later. The
selector applies the first rule that fits, with ``A`` the selected source and
``B`` the other one:

.. list-table::
   :header-rows: 1
   :widths: 6 34 60

   * - Step
     - Condition
     - Action
   * - 1
     - Mode working or protect
     - Select the source of the mode. Clear the timer.
   * - 2
     - Condition of ``B`` better than that of ``A``
     - Switch to ``B`` when the timer has counted 9 × ``HOLD_OFF`` rows of this
       condition, else count one row.
   * - 3
     - ``CTRL.REVERTIVE`` set, protect selected, both sources OK
     - Switch to working when the timer has counted 9 × ``WTR`` rows of this
       condition, else count one row.
   * - 4
     - Any other case
     - Keep the selection. Clear the timer.

A source with an equal or worse condition never wins a switch. SF on ``A`` with
SD on ``B`` switches to ``B``, and SD on ``A`` with SF on ``B`` keeps ``A``. The
timer counts rows of one condition, and starts again from 0 when the
condition of step 2 or 3 changes to the other. A change between SF and SD on
``A`` while ``B`` stays better does not restart it. With ``HOLD_OFF`` = 0 a
switch is made at the first row with the condition. With ``HOLD_OFF`` = ``h``
it is made at row 9\ ``h`` + 1 of an unbroken run, so ``HOLD_OFF`` and ``WTR``
keep their unit of frames. The selector is
non-revertive after reset. A head that changes into SNCP mode by a swap starts
from the selection it had before, and a head in working or protect mode follows
its mode. Each switch of steps 2 and 3 is counted in ``SWITCH_COUNT``.

Switch time
^^^^^^^^^^^

A defect is declared in the receive domain in the ``rx_clk`` cycle in which it
reaches the inputs of ``aoh_alarm``:

* AIS-P and LOP-P (and AIS-C and LOP-C) with the pointer record of
  ``aoh_hoptr`` that first reports them (``ptr_evt.valid``),
* a port failure (LOS, LOF, AIS-L or TIM-S) with the change of ``line_st``,
* EXC and DEG with the change of ``sfsd`` from ``aoh_bermon``, one cycle after
  the record that completes the integrator's window.

The alarm unit puts the condition into its staging set within the selector
latency of at most 220 ``rx_clk`` plus 8 ``tx_clk`` cycles (216 in ``BUILD=nolo``).
The first output row taken from the new source is the first one whose ``in.tt``
row start (48 cycles before its ``out.tt`` row start) comes after that, plus
9 × ``HOLD_OFF`` rows. With ``HOLD_OFF`` = 0 the first output byte from the new
source therefore comes at most the selector latency plus one row (4,320
``tx_clk`` cycles) plus 48 ``tx_clk`` cycles after the declaration, which is
220 ``rx_clk`` plus 4,376 ``tx_clk`` cycles or about 14.8 µs. SNCP and UPSR
require 125 µs (38,880 ``tx_clk`` cycles), on SF and on SD alike. The clearing
of a condition reaches the selector in the same time, and WTR counts from the
first row that sees both sources OK.

The xc unit test ``late_snapshot`` (``make test-units UNITS=xc``) declares SF
and SD one to 40 cycles after a row snapshot and measured 4,366 cycles from the
selector input to the first output byte from the new source, or 4,594 cycles
(14.77 µs) with the selector latency added.

At the line output the new source's bytes follow from the switch row on. Until
the H1H2 of row 3 that carries the new source's offset with NDF
(``aoh_txoh``), in the same frame or the next as above, they are sent under
the old source's pointer. The SPE of the old source that is in progress is
therefore cut at the switch row, and the far end can count one B3 error for
the SPE that spans the switch. Every SPE byte that the old source put into the
output rows before the switch is sent once and in order. From the NDF pointer
on, the bytes of the new source follow from the J1 that it names. A new source
that sends AIS-P is an exception, because its all-ones H1H2 is passed
unchanged and has no NDF. Its first pointer after the AIS-P carries NDF, as at
any end of AIS-P (``aoh_ptrgen``).

Registers
^^^^^^^^^

Region 14 holds six settings and four tables of 768 words at ``BASE + 4 ×
slot``. The settings and every write answer in 2 cycles. A table read waits for
the cycle in which its slot passes the selector and answers within 49 cycles.
The unit clears its tables during the first 52 cycles after reset. A table read
in that time answers at once with the reset value, and a ``MAP_STANDBY`` write
waits until the clear is done.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` REVERTIVE.
   * - ``0x0004``
     - ``HOLD_OFF``
     - RW
     - 0
     - ``[23:0]`` Hold-off time in frames, counted as 9 rows each.
   * - ``0x0008``
     - ``WTR``
     - RW
     - 0
     - ``[23:0]`` Wait-to-restore time in frames, counted as 9 rows each.
   * - ``0x000C``
     - ``SWAP``
     - RW
     - 0
     - Write ``[0]`` REQUEST: 1 requests a swap, 0 does nothing. Read ``[0]``
       PENDING, ``[8]`` the number of the active bank (0 after reset). A
       request while ``COPY.BUSY`` is 1 changes nothing and is acknowledged
       with ``err`` = 1.
   * - ``0x0010``
     - ``SWAP_COUNT``
     - RC
     - 0
     - Swaps carried out. A swap counted in the cycle of the read is kept for
       the next read.
   * - ``0x0014``
     - ``COPY``
     - RW
     - 0
     - Write ``[0]`` REQUEST: 1 copies the active bank into the standby bank, 0
       does nothing. Read ``[0]`` BUSY. A request while ``COPY.BUSY`` or
       ``SWAP.PENDING`` is 1 changes nothing and is acknowledged with ``err``
       = 1.
   * - ``0x1000``
     - ``MAP_STANDBY``
     - RW
     - slot
     - ``[9:0]`` WORKING source slot, ``[25:16]`` PROTECT source slot,
       ``[29:28]`` MODE. A write with a source above 767, with MODE 3 or while
       ``SWAP.PENDING`` or ``COPY.BUSY`` is 1 changes nothing and is
       acknowledged with ``err`` = 1.
   * - ``0x2000``
     - ``MAP_ACTIVE``
     - RO
     - slot
     - The active bank, fields as ``MAP_STANDBY``.
   * - ``0x3000``
     - ``SEL_STATE``
     - RO
     - 0
     - ``[0]`` protect selected. ``[1]`` and ``[2]`` SF, ``[3]`` and ``[4]``
       SD of the working and protect source of the active entry in the latest
       row snapshot. Valid for group heads.
   * - ``0x4000``
     - ``SWITCH_COUNT``
     - RC
     - 0
     - ``[15:0]`` Selector switches of the head, saturating at 65,535. A switch
       in the cycle of the read is counted for the next read.

The reset value ``slot`` of the map tables is ``n | n << 16`` for slot ``n``.
Offsets between the tables and above ``0x4BFC`` are reserved.

Consequent actions and interrupts (aoh_alarm)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``aoh_alarm`` turns the defects of the receive units into consequent actions. In
the receive domain it keeps a per-slot table of the latest pointer and path
records, applies the consequent-action matrix of each port's standard, and
forces all ones on the drop bus for slots with an AIS consequent action. A
status channel carries the result, the REI counts and the per-port line state to
the transmit domain, where the transmit units read it and where the registers,
the sticky event bits and the interrupt live. The same channel carries signal
fail and signal degrade of every path and port from ``aoh_bermon``, from which
the transmit side builds the selector snapshot of the cross-connect.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Modport
     - Description
   * - ``rx_clk``, ``rx_rst_n``, ``rx_xrst_n``
     -
     - Receive clock, receive reset and the receive half of the crossing reset.
   * - ``tx_clk``, ``tx_rst_n``, ``tx_xrst_n``
     -
     - Transmit clock, transmit reset and the transmit half of the crossing
       reset.
   * - ``rx_busy_tx``
     -
     - The receive domain is in reset, seen in ``tx_clk``.
   * - ``cfg_rx``, ``cfg_tx``
     - ``snk``
     - Line mode, standard per port and concatenation map of each domain.
   * - ``regs``
     - ``slave``
     - Region 1, the registers below. Every access is answered two cycles
       after its request.
   * - ``line_st``
     - ``snk``
     - Section and line defects, B2 counts and pass-through bytes per port.
   * - ``ptr_evt``, ``poh_evt``
     - ``snk``
     - Pointer and path records, one per lane and cycle at most.
   * - ``sfsd``
     - ``snk``
     - SF and SD of every path head and every port from ``aoh_bermon``
       (``rx_clk``).
   * - ``rx``
     - ``snk``
     - Receive stream of the pointer interpreter, the source of the drop bus.
   * - ``lo_drop``
     - ``snk``
     - VT marks of the low-order processor for the word on ``rx``. Zero in
       ``BUILD=nolo``.
   * - ``vt_evt``
     - ``snk``
     - VT records of the low-order processor (``rx_clk``). Unused in
       ``BUILD=nolo``.
   * - ``vt_ca``
     - ``alarm``
     - Actions and REI-V of the VTs for the low-order transmit side
       (``tx_clk``). Answers zero in ``BUILD=nolo``.
   * - ``tx_tt``
     - ``snk``
     - Transmit stream. Only ``tt`` is used, for the frame and row starts.
   * - ``ca``
     - ``src``
     - Consequent actions, REI counts, pass-through bytes and the selector
       snapshot for the transmit units.
   * - ``drop_*``, ``irq``
     -
     - Drop bus (``rx_clk``) and interrupt (``tx_clk``), as at the top level.

Receive tables
^^^^^^^^^^^^^^

Each pointer record (``ptr_evt``, valid per lane with its round) replaces the
AIS-P, LOP-P and all-ones flags of its slot. On a member these flags are AIS-C
and LOP-C. Each path record (``poh_evt``) replaces the UNEQ-P, PLM-P, PDI-P,
VC-AIS, TIM-P, RDI-P and LOM flags of its slot and adds its B3 error count to
the slot's REI-P count. Each valid line count of a port (``line_st.count``) adds
its B2 error count to the port's REI-L count. The REI counts saturate at 15
(slot) and 65,535 (port). A slot keeps its flags until its next record, so while
a port is held (out of frame) the actions in force stay.

SF and SD of a head (``sfsd.sf``, ``sfsd.sd``) and of a port (``sfsd.sf_line``,
``sfsd.sd_line``) are not stored. They are read in the cycle in which the head is
swept or the port's record is built.

Port state is taken from ``line_st`` every cycle. A port is failed when it has
LOS, LOF or AIS-L, or TIM-S on an SDH port while its ``SDH_TIM_S_AIS`` bit is
set. The receive unit reports TIM-S only where its TIM detection is enabled. A port is lost when it has LOS or LOF.

Consequent-action matrix
^^^^^^^^^^^^^^^^^^^^^^^^

The matrix follows the SDH/SONET overhead comparison of the reference documents
(rows C2, J1, G1 and H1H2) with G.783 for SDH and GR-253 for SONET. A
concatenated group is treated as one path, as in G.783. Its action is decided
once per sweep when its head is swept, and every member takes the head's action
on the drop bus and at ``ca.ca``. All slots of a group therefore change their
action in the same cycle. The head's decision uses:

* the pointer and path flags of the head,
* AIS-C, LOP-C and the all-ones flag of every member,
* the failure of the port.

A member in AIS-C or LOP-C therefore gives its whole group the actions of
LOP-P. Path flags of members are not used, because only heads send path
records. A failed port gives AIS downstream, RDI-P and the ERDI-P server code to
every slot of the port, and sends RDI-L. An all-ones received pointer gives AIS
downstream before AIS-P is declared. Out of frame alone gives no action.

.. list-table:: Consequent actions
   :header-rows: 1
   :widths: 28 16 14 16 26

   * - Defect
     - SDH AIS downstream
     - SDH RDI-P
     - SONET AIS downstream
     - SONET ERDI-P
   * - LOS, LOF, AIS-L of the port
     - yes
     - yes
     - yes
     - ``101`` server
   * - TIM-S of the port
     - ``SDH_TIM_S_AIS``
     - ``SDH_TIM_S_AIS``
     - no
     - no
   * - AIS-P, LOP-P or VC-AIS of the head, AIS-C or LOP-C of a member
     - yes
     - yes
     - yes
     - ``101`` server
   * - All-ones pointer of any slot of the group
     - yes
     - no
     - yes
     - no
   * - UNEQ-P
     - yes
     - yes
     - ``SONET_UNEQ_AIS``
     - ``110`` connectivity
   * - TIM-P
     - ``SDH_TIM_AIS``
     - yes
     - ``SONET_TIM_AIS``
     - ``110`` connectivity
   * - PLM-P
     - yes
     - no
     - yes
     - ``010`` payload
   * - PDI-P, RDI-P, LOM
     - no
     - no
     - no
     - no

Four actions are options of the standards and are enabled per port in
``CA_ENABLE``. After reset, TIM-S and TIM-P give AIS downstream on SDH ports, as
in G.783 while TIM AIS is not disabled (``TIMAISdis``). UNEQ-P and TIM-P give no
AIS downstream on SONET ports, where GR-253 leaves it as an option. A cleared
``SDH_TIM_S_AIS`` bit takes TIM-S out of the port failure, so RDI-L and the
slot actions of TIM-S are dropped as well. The other bits do not change RDI-P
or the ERDI-P code.

On SONET ports the ERDI-P code is that of the first of server, connectivity and
payload that applies, and ``001`` when none does. The action record of a slot is
``{ais, rdi, erdi[2:0]}``. ``erdi`` is the value for G1 bits 5 to 7 and ``rdi``
is G1 bit 5. On SDH ports ``erdi`` is ``{rdi, 2'b00}``, and on SONET ports
``rdi`` is ``erdi[2]``.

LOM has no action on the high-order path. In the behavior table (H4 row) its
only consequent action is AIS for the VTs (TU-11 and TU-12) of the slot, and
aoh_lo takes it for the slots of its receive lane (lo section, "Consequent
actions and drop bus"). While the SPE of a slot shows LOM, every VT byte of the
slot (on SDH every VT byte of the VC-4) is AIS-V on the drop bus, and the record
of each VT carries LOM with the action of the LOM row, so its transmit VT sends
RDI-V and the ERDI-V server code. Slots outside the low-order lane have no VT
structure in the block, so LOM there gives no action.

Drop bus
^^^^^^^^

The drop bus is the receive stream one ``rx_clk`` cycle later. ``drop_tag``
quarter ``q`` is the stream's ``qt[q]`` of the same word. A lane's byte is all
ones and ``drop_ais`` is high when the AIS consequent action of the slot's group
head from the latest sweep is set, when the slot's latest pointer record is
all-ones, when its port is failed, or when ``lo_drop.ais`` is high for the
word. ``drop_spe``, ``drop_j1`` and ``drop_v5`` are the stream's flags, with
``lo_drop.v5`` added to ``drop_v5``, and are zero while the lane's port is held
or lost.

After a receive reset the first sweep (104 cycles, or 106 with aoh_lo) clears the
receive tables and sends no records. During that sweep the drop marks are zero and only the port
term can force all ones. The sweep leaves every slot in LOP-P, which is the state
the pointer interpreter reports after its own reset, so every through slot sends
AIS-P until the slot's first pointer record shows it in frame.

The port and all-ones terms act from the second cycle after the record or the
line state is presented. The sweep term follows the status latency below.

Status channel
^^^^^^^^^^^^^^

The receive side sweeps the slots in round order, one round of 16 slots every
two ``rx_clk`` cycles, then sends one record per port. In builds with aoh_lo a
VT record follows as record 52 (lo section, "Alarm unit"). A sweep is 52 records
in 104 ``rx_clk`` cycles in ``BUILD=nolo``, and 53 records in 106 cycles with
aoh_lo. Each record goes through an asynchronous FIFO of 8 entries and is
written into the transmit tables in the cycle it leaves the FIFO.

.. list-table:: Status records
   :header-rows: 1
   :widths: 18 82

   * - Record
     - Contents
   * - ``r`` = 0 to 47
     - For each lane ``l``, slot ``16r + l``: the action record, the server
       defect, the REI-P count, the slot's own defect flags (bits 0 to 8 of
       ``SLOT_STATE``), and SF and SD of the slot's group head.
   * - ``48 + p``
     - Port ``p``: the port defect flags (bits 0 to 5 of ``PORT_STATE``), RDI-L,
       SF and SD of the port, the REI-L count, and the E1, F1 and E2 bytes.
   * - 52
     - With aoh_lo only. VT block ``b``: the flags, action and REI-V count of
       VTs ``16b`` to ``16b + 15``, ``b`` going round 0 to 83.

The server defect, SF and SD of a group are read once, when its head is swept,
and every member's record carries the head's values, as for the action record. SF and SD add no
record to the sweep.

A REI count is sent in the record of its slot or port and the receive count is
cleared, so every count crosses once. A count added in the cycle in which it is
sent stays for the next sweep.

The status latency is the time from a record or a line state at the inputs of
``aoh_alarm`` to the new action at ``ca.ca`` or ``ca.rdi_l``. It is at most 110
``rx_clk`` cycles plus 5 ``tx_clk`` cycles with aoh_lo and 108 ``rx_clk`` cycles
plus 5 ``tx_clk`` cycles without it, which is about 0.37 µs (the alarm unit test
``latency``, built with aoh_lo, measured 0.360 µs at worst). The bound holds for every slot of a
group, whichever slot of the group the record belongs to. This is far inside the
125 µs (SONET) and 250 µs (SDH) bound of the behavior table. A write to
``CA_ENABLE`` takes effect within the status latency plus 3 ``rx_clk`` cycles,
counted from its acknowledge.

Transmit side
^^^^^^^^^^^^^

.. list-table:: Transmit outputs (``ca``)
   :header-rows: 1
   :widths: 22 78

   * - Signal
     - Meaning
   * - ``ca[l][r]``
     - Action record of the group head of slot ``16r + l``, from the head's
       latest record. A slot that is not in a group is its own head.
   * - ``rdi_l[p]``
     - Port ``p`` sends RDI-L. High while ``rx_lost``.
   * - ``rx_lost[p]``
     - High for every port while the receive domain is in reset, and after any
       reset until the first complete sweep has arrived.
   * - ``pass[p]``
     - E1, F1 and E2 of port ``p`` from its latest record.
   * - ``rei_p_count[l]``
     - In the cycle after ``rei_p_take[l]``, the REI-P sum of slot
       ``16 × rei_p_round + l`` clipped to 8. Zero otherwise.
   * - ``rei_l_count[p]``
     - In the cycle after ``rei_l_take[p]``, the REI-L sum of port ``p``
       clipped to 1,536 in 4 × STS-192 mode or 6,144 in 1 × STS-768 mode.
       Zero otherwise. A port without M0 sends it as ``min(c, 255)`` in M1
       (txoh section, "REI-L").
   * - ``sel_sf[l][r]``, ``sel_sd[l][r]``
     - SF and SD of slot ``16r + l`` in the selector snapshot (below).

The transmit side adds each record's REI counts to its sums. A slot sum
saturates at 15 and a port sum at 8,191. A take clears the sum, and the excess
above the clip value is dropped. A count that arrives in the cycle of the take
is kept for the next take. Counts that arrive before the first complete sweep
after a reset, and counts not yet sent when a reset arrives, are discarded.

Receive reset
^^^^^^^^^^^^^

``rx_lost`` is the only signal that makes the transmit side send AIS-P after a
receive reset. It rises with ``rx_busy_tx``, one ``tx_clk`` cycle before
``tx_xrst_n`` falls and the elastic stores are held, and stays high until the
first complete sweep after the reset has arrived. That sweep and the ones after
it report every slot in LOP-P (receive tables above) until the pointer
interpreter's first in-frame record for the slot, which comes at the earliest
in the third frame after the reset. The AIS action of every slot is therefore
set from the cycle before the stores are held until the slot's pointer is
valid again, and every head sends all-ones H1H2 at one H1 at least.

Selector snapshot
^^^^^^^^^^^^^^^^^

The transmit side keeps, for every slot, the signal fail and signal degrade
condition that the cross-connect's selector uses:

* SF is the server defect of the slot's latest record (AIS-P, LOP-P, a
  member's AIS-C or LOP-C, VC-AIS, or the failure of the port, which includes
  TIM-S of an SDH port while its ``SDH_TIM_S_AIS`` bit is set), or SF
  of the slot's group head (EXC of the path), or SF of the slot's port (EXC of
  the line), or ``rx_lost``. The all-ones pointer flag, UNEQ-P, TIM-P and PLM-P
  enter the AIS action but not SF, so a path with an all-ones pointer is sent
  as all ones at once and is left by the selector only when AIS-P is declared.
* SD is SD of the slot's group head (DEG or DEG(EB) of the path) or SD of the
  slot's port (DEG or DEG(EB) of the line).

Which integrators feed SF and SD is set in ``aoh_bermon`` (``PATH_CFG`` and
``LINE_CFG``). At every complete sweep, in the cycle after its last port record
is written, the conditions and the AIS actions of all slots are copied from the
latest records into a staging set. At the start of every row of the transmit
frame (row ``r``, column 0, round 0 of ``tx_tt.tt``, ``r`` = 0 to 8), SF and SD
of the staging set are latched as the snapshot, with ``rx_lost`` of that cycle
added to SF. They are on ``ca.sel_sf`` and ``ca.sel_sd`` from the next cycle for
the rest of the row and read in ``SEL_SF`` and ``SEL_SD``. The AIS actions of
the staging set are latched only at the transmit frame start (``tx_tt.tt.fs``)
and read in ``SNAPSHOT`` for the rest of the frame. A selector that reads the
snapshot therefore sees the conditions of one sweep, with the same values on
every slot of a group.

The selector latency is the time from a pointer record, a path record, a line
state or a change of ``sfsd`` at the inputs of ``aoh_alarm`` to the staging set.
It is at most 220 ``rx_clk`` cycles plus 8 ``tx_clk`` cycles with aoh_lo, whose VT
record ends the sweep, and 216 ``rx_clk`` cycles plus 8 ``tx_clk`` cycles without
it (about 0.73 µs).
A condition that reaches the staging set before a transmit row start is in
the snapshot of that row. After a reset the snapshot is all zero until the
first transmit row start, and SF is 1 on every slot while ``rx_lost`` is high
at the row start. The alarm unit test ``sel_row`` (``make test-units
UNITS=alarm``) checks for AIS-P declared at random points of the frame that SF
changes at the first row start after the staging set and the AIS action at the
next frame start.

Interrupts
^^^^^^^^^^

Every slot has nine defect flags and every port seven, and the VT events are
described in the lo section ("Alarm unit"). A sticky event bit is set
when its flag changes in either direction, compared between two records of a
slot or port. Nothing is set by the records of the first sweep after a reset.
The ``RX_LOST`` event of every port is set when ``rx_lost`` rises. A set and a
write of 1 in the same cycle leave the bit set.

A slot or port event counts when its bit in ``SLOT_MASK`` or ``PORT_MASK`` is
1. A port's summary is set when one of its port events or an event of a slot in
its lanes counts. ``irq`` is high when ``IRQ_CTRL.EN`` is 1 and any port
summary or the VT summary (``IRQ_STATUS[4]``) is set, and follows the event bits
within 4 ``tx_clk`` cycles. Event
bits are cleared only by a transmit reset.

Registers (region 1)
^^^^^^^^^^^^^^^^^^^^

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 8 56

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - ``0x0000``
     - ``IRQ_CTRL``
     - RW
     - 0
     - ``[0]`` EN.
   * - ``0x0004``
     - ``IRQ_STATUS``
     - RO
     - 0
     - ``[3:0]`` port summaries. ``[4]`` VT summary, a VT event counts.
       ``[8]`` the ``irq`` output.
   * - ``0x0008``
     - ``SLOT_MASK``
     - RW
     - 0
     - ``[8:0]``, one bit per slot flag.
   * - ``0x000C``
     - ``PORT_MASK``
     - RW
     - 0
     - ``[6:0]``, one bit per port flag.
   * - ``0x0010``
     - ``GROUP_SUMMARY``
     - RO
     - 0
     - ``[23:0]``, bit ``g`` is set when a slot in ``32g`` to ``32g + 31`` has
       an event that counts.
   * - ``0x0014``
     - ``STATUS``
     - RO
     - 
     - ``[0]`` RX_LOST. ``[1]`` a complete sweep has arrived since the last
       reset.
   * - ``0x0018``
     - ``CA_ENABLE``
     - RW
     - ``0xF00F``
     - Bit ``p`` of each field is port ``p``. ``[3:0]`` SDH_TIM_AIS, TIM-P
       gives AIS downstream on an SDH port. ``[7:4]`` SONET_TIM_AIS, TIM-P gives
       AIS downstream on a SONET port. ``[11:8]`` SONET_UNEQ_AIS, UNEQ-P gives
       AIS downstream on a SONET port. ``[15:12]`` SDH_TIM_S_AIS, TIM-S fails
       an SDH port. In 1 × STS-768 mode only bit 0 of each field is used.
   * - ``0x0040 + 4p``
     - ``PORT_STATE[p]``
     - RO
     - 
     - ``[0]`` LOS. ``[1]`` OOF. ``[2]`` LOF. ``[3]`` TIM-S. ``[4]`` AIS-L.
       ``[5]`` RDI-L received. ``[6]`` RX_LOST. ``[16]`` RDI-L sent. ``[17]``
       SF and ``[18]`` SD of the port from its latest record.
   * - ``0x0050 + 4p``
     - ``PORT_EVENT[p]``
     - W1C
     - 0
     - ``[6:0]``, one sticky bit per flag of ``PORT_STATE``.
   * - ``0x0100 + 4w``
     - ``SNAPSHOT[w]``
     - RO
     - 0
     - ``w`` = 0 to 23. Bit ``b`` is the AIS action of slot ``32w + b`` in the
       snapshot of the current frame.
   * - ``0x0180 + 4w``
     - ``SEL_SF[w]``
     - RO
     - 0
     - ``w`` = 0 to 23. Bit ``b`` is SF of slot ``32w + b`` in the snapshot of
       the current row, as on ``ca.sel_sf``.
   * - ``0x0200 + 4w``
     - ``SEL_SD[w]``
     - RO
     - 0
     - ``w`` = 0 to 23. Bit ``b`` is SD of slot ``32w + b`` in the snapshot of
       the current row, as on ``ca.sel_sd``.
   * - ``0x1000 + 4s``
     - ``SLOT_STATE[s]``
     - RO
     - 
     - ``[0]`` AIS-P (AIS-C on a member). ``[1]`` LOP-P (LOP-C on a member).
       ``[2]`` UNEQ-P. ``[3]`` PLM-P. ``[4]`` TIM-P. ``[5]`` VC-AIS. ``[6]``
       RDI-P received. ``[7]`` PDI-P. ``[8]`` LOM.
       ``[16]`` AIS action, ``[17]`` RDI action and ``[20:18]`` ERDI code of
       the slot's latest record. ``[21]`` SF and ``[22]`` SD of the slot's
       group head in the latest record.
   * - ``0x2000 + 4s``
     - ``SLOT_EVENT[s]``
     - W1C
     - 0
     - ``[8:0]``, one sticky bit per flag of ``SLOT_STATE``.

Slot and port state read as undefined until the first complete sweep after a
reset (``STATUS[1]``). ``VT_MASK`` (``0x001C``), ``VT_SUMMARY`` (``0x0300``),
``VT_STATE`` (``0x4000``) and ``VT_EVENT`` (``0x6000``) are given in the lo
section ("Alarm unit").

Low-order processor (aoh_lo)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

aoh_lo terminates the VT1.5 or TU-12 paths of one STS-48 lane. In the receive
domain it reads the stream of the pointer interpreter for the selected lane,
interprets the V1V2 pointer of every VT, checks V5, K4 and J2, sends one record
per VT and multiframe to the alarm and performance units, and marks V5 bytes and
AIS-V on the drop bus. In the transmit domain it builds the VT structure of the
add slots of the selected lane: fixed VT pointers, V5 with BIP-2 and the remote
indications, J2, K4 and the multiframe indicator H4, with the VT payload taken
from the add bus. The lane carries one byte per cycle, every cycle, and the unit
never stalls it.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Port
     - Modport
     - Description
   * - ``rx_clk``, ``rx_rst_n``
     -
     - Receive clock and receive reset.
   * - ``tx_clk``, ``tx_rst_n``
     -
     - Transmit clock and transmit reset.
   * - ``cfg_rx``, ``cfg_tx``
     - ``snk``
     - Line mode, standard and vote rule per port, concatenation map and
       per-port restart of each domain.
   * - ``regs``
     - ``slave``
     - Region 9 (receive domain), the receive registers below.
   * - ``regs_tx``
     - ``slave``
     - Region 15 (transmit domain), the transmit registers below.
   * - ``in``
     - ``snk``
     - Receive stream of the pointer interpreter, the same stream as the alarm
       unit's ``rx``. The unit uses ``data``, ``qt``, ``hold``, ``spe``, ``j1``
       and ``poh`` of the selected lane.
   * - ``h4``
     - ``snk`` (``aoh_h4_if``)
     - H4 phase and LOM of each head from aoh_hopoh.
   * - ``drop``
     - ``src`` (``aoh_lo_drop_if``)
     - ``v5`` and ``ais`` per lane for the word on ``in`` in the same cycle.
   * - ``vt_evt``
     - ``src`` (``aoh_vt_evt_if``)
     - One record per VT and multiframe (``valid``, ``vt``, ``evt``), to
       aoh_alarm and aoh_bermon, and ``sdh``, high while the receive lane
       carries TU-12.
   * - ``add``
     - ``lo`` (``aoh_lo_add_if``)
     - Share of the add bus with aoh_txoh.
   * - ``vt_ca``
     - ``lo`` (``aoh_vt_ca_if``)
     - Remote indications and REI-V of each VT from the transmit side of
       aoh_alarm.

Lane selection
^^^^^^^^^^^^^^

``LO_CFG`` selects the receive lane and ``TX_CFG`` the transmit lane, each with
a port and an STS-48 number (0-based). A lane carries 48 STS-1 time slots, its
rounds 0 to 47, and the STS-48 is found from the interleave of the interface
section.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Line mode
     - Lane
     - STS-1 numbers ``n`` in the lane
   * - 4 × STS-192
     - ``4 × PORT + STS48`` (``STS48`` 0 to 3)
     - ``48 × STS48 + 1`` to ``48 × STS48 + 48`` of the port
   * - 1 × STS-768
     - ``(STS48 mod 4) × 4 + STS48 div 4`` (``STS48`` 0 to 15, ``PORT`` ignored)
     - ``48 × STS48 + 1`` to ``48 × STS48 + 48``

The mapping follows the standard of the lane's port. A SONET port carries
VT1.5 in every STS-1 (28 per STS-1, 1,344 in the lane). An SDH port carries
TU-12 in VC-4 through TUG-3 (63 per VC-4, 1,008 in the lane), with each VC-4 in
an STS-3c map entry of the lane. The concatenation map must fit the mapping:
all 16 entries of the lane hold three STS-1 (0) on a SONET port, or STS-3c (1)
on an SDH port. Otherwise ``CFG_ERR`` is set in ``LO_STATUS`` (or
``TX_STATUS``), and the lane is not processed in that domain: the unit sends no
records, marks nothing on the drop bus and leaves the add bus to aoh_txoh.

VT numbering
^^^^^^^^^^^^

The VT number ``v`` indexes every per-VT table and RAM window. In the slot of
round ``r``

* VT1.5: ``v = 28 × r + 4 × (g - 1) + (t - 1)`` for VT group ``g`` (1 to 7)
  and VT ``t`` (1 to 4) in the group, the GR-253 numbering ``g-t``,
* TU-12: ``v = 21 × r + 3 × (L - 1) + (M - 1)`` for TUG-2 ``L`` (1 to 7) and
  TU-12 ``M`` (1 to 3). The slot of round ``r`` carries TUG-3
  ``K = r div 16 + 1`` of the VC-4 whose head is in round ``r mod 16``, so the
  G.707 number is ``K-L-M`` of that AU-4.

Byte positions
^^^^^^^^^^^^^^

Within a slot, bytes are placed by their SPE column ``c`` (0 to 86) and SPE row
(0 to 8), counted per slot from the last byte marked ``j1`` (column 0, row 0)
over the bytes marked ``spe``. A stuff byte of an increment is not marked and
is not counted, and the H3 byte of a decrement is counted. On a VC-4 the three
slots of the group each count from their own ``j1`` mark, so the head's column
0 is the VC-4 POH and the members' column 0 is the VC-4 fixed stuff.

.. list-table:: SPE columns of a slot
   :header-rows: 1
   :widths: 16 42 42

   * - Column ``c``
     - VT1.5 (STS-1)
     - TU-12 (one TUG-3 per slot)
   * - 0
     - POH
     - VC-4 POH (head) or fixed stuff (members)
   * - 1, 2
     - VT bytes
     - TUG-3 null pointer indication (rows 0 to 2 of column 1) and fixed stuff
   * - 29, 58
     - fixed stuff
     - VT bytes
   * - other
     - payload column ``i = c - 1 - [c > 29] - [c > 58]``
     - payload column ``i = c - 3``

Payload column ``i`` belongs to VT group (TUG-2) ``i mod 7 + 1``. Within the
group, ``j = i div 7`` gives the VT ``t = j mod 4 + 1`` and VT column
``k = j div 4`` (VT1.5), or the TU-12 ``M = j mod 3 + 1`` and column
``k = j div 3`` (TU-12). ``rtl/lo/aoh_lo_vt_map.sv`` holds this table. A VT has
3 (VT1.5) or 4 (TU-12) columns, so one VT frame holds 27 or 36 bytes, and its
byte number is ``3 × row + k`` or ``4 × row + k``. Byte 0 of a VT frame is its
V byte.

Multiframe
^^^^^^^^^^

The VT multiframe is four frames (500 µs). Frame ``f`` = 0, 1, 2, 3 carries V1,
V2, V3 and V4 in byte 0 of every VT of the slot. The unit takes the frame from
the H4 records on ``h4``, sent by aoh_hopoh for each head after its H4 byte: the
SPE that follows an H4 byte with bits 7 and 8 (``H4[1:0]``) equal to ``f`` is
frame ``f`` (G.707 and GR-253, multiframe indicator of the H4 byte). Each slot
of a VC-4 takes the record of its head. A slot's frame is valid from the first
record after reset or restart. Each slot takes the frame, its validity and LOM
of an SPE at the SPE's ``j1`` byte, from the latest record of its head at that
time, with or without LOM. An SPE that starts before the first record is not
valid, and the VTs of a slot without a valid frame are not processed and send
no records. While the frame of the SPE shows LOM, the VTs of the slot (on SDH
the VTs of the whole VC-4) keep their state, count nothing, have every byte
marked AIS-V on the drop bus from the SPE's ``j1`` byte on, and send their
records with ``lom`` set. ``SLOT_MF`` shows the frame, its validity and LOM of
the current SPE of each round.

A byte of the slot in columns 3 to 89 without its ``spe`` mark, other than the
stuff byte of an increment in row 3, column 3, shows that the slot lost its
marks (for example during AIS-P). The slot's frame is then not valid until its
next ``j1`` byte, and the SPE that starts there is processed as if it were
held, so no VC that spans the gap is checked.

VT pointer
^^^^^^^^^^

V1 and V2 form the VT pointer word in the same way as H1 and H2. V1 bits 7 to 4
are the NDF field, bits 3 and 2 the size bits, and V1 bits 1 and 0 with V2 the
10-bit offset. The offset is in range at most at 103 (VT1.5) or 139 (TU-12).
Offset 0 is the VT byte after V2, and offsets run over the VC bytes of the V2,
V3, V4 and V1 frames in that order, 26 (VT1.5) or 35 (TU-12) per frame, so the
V1 frame holds offsets 78 to 103 or 105 to 139 of the multiframe that starts at
the V2 byte before it.

The V1V2 word of each VT is interpreted once per multiframe, at the V2 byte,
with exactly the classification, I/D voting (``cfg.vote_8of10`` of the port),
NORM, AIS and LOP state machine, spacing rule and tolerant LOP window of the
high-order pointer interpreter (aoh_hoptr section), where a frame there is a
multiframe here and the offset range is the one above. The classification does
not look at the size bits. Their last received value is shown in
``VT_POINTER.SS`` (``11`` for VT1.5 and ``10`` for TU-12 when sent to the
standards). There is no concatenation of VTs.

An accepted increment makes the VT byte after V3 a stuff byte, and an accepted
decrement makes V3 a VC byte, both in the V3 frame of the same multiframe. The
adjusted offset, and a state other than NORM, take effect at the V3 byte. A new
offset accepted at a V2 byte, by NDF enabled or by the third equal new pointer,
places the VC from the VT byte after that V2 on, and so does the V2 byte at which
a VT reaches NORM. The first V5 at that offset can then lie in the V2 frame
(offsets 0 to 25 for VT1.5 or 0 to 34 for TU-12). Every accepted increment and
decrement is counted in ``VT_PJE`` when its V2 byte is processed.

The V1 byte is kept until the V2 byte of the same multiframe. A V2 byte that
arrives during hold, or whose V1 byte arrived during hold or LOM or was not
received, is not interpreted: the state does not change and no record is sent.
During LOM a V2 byte is not interpreted either, and the record repeats the state.
V3 bytes during hold or LOM do not apply an adjustment, whose offset then takes
effect at the next V3 byte.

VT path overhead
^^^^^^^^^^^^^^^^

A VT in NORM has its V5 byte at the active offset. Counting the VC bytes from V5
as byte 0 (a decrement's V3 counted, an increment's stuff byte not), J2 is byte
26, N2 byte 52 and K4 byte 78 for VT1.5, and bytes 35, 70 and 105 for TU-12. A
VC is complete when it started at a V5 byte that was processed and none of its
bytes was missed (hold, LOM, a state other than NORM, or a new offset).

.. list-table:: V5 and K4 fields
   :header-rows: 1
   :widths: 22 14 64

   * - Field
     - Bits
     - Processing
   * - BIP-2
     - ``V5[7:6]``
     - Even parity over bits 1, 3, 5, 7 (``V5[7]``) and bits 2, 4, 6, 8
       (``V5[6]``) of every byte of the previous VC, its V5 included. The count
       is the number of the two bits that differ (0 to 2). Only a complete VC
       is checked.
   * - REI-V
     - ``V5[5]``
     - Counted 1 for each V5 byte with the bit set.
   * - RFI-V
     - ``V5[4]``
     - SONET ports only (VT1.5). The state changes after the bit has differed
       from it in 10 consecutive multiframes. 0 on SDH ports.
   * - Signal label
     - ``V5[3:1]``
     - Accepted after 5 consecutive equal values. Defects below.
   * - RDI-V
     - ``V5[0]``
     - The state changes after the bit has differed from it in 5 (SDH) or 10
       (SONET) consecutive multiframes.
   * - ERDI-V
     - ``K4[3:1]``
     - SONET ports only, with ``V5[0]`` giving RDI-V (GR-253, ERDI-V). A code
       is accepted after 10 consecutive equal values. ``000`` on SDH ports.
   * - Extended label
     - ``K4[7]``
     - Read only while the accepted label is ``101``, see below.
   * - Virtual concatenation, APS, reserved
     - ``K4[6:4]``, ``K4[0]``
     - Not processed. They pass through on the drop bus, as does N2.

The label defects follow from the accepted label ``A`` and ``EXP_LABEL`` ``E``
exactly as the C2 defects of the aoh_hopoh section, with 3-bit values:

.. list-table::
   :header-rows: 1
   :widths: 16 16 68

   * - Defect
     - Standard
     - Raised when
   * - UNEQ-V
     - both
     - ``A`` = ``000``.
   * - VC-AIS
     - SDH
     - ``A`` = ``111``.
   * - PLM-V
     - both
     - ``A`` does not match ``E`` and neither defect above is raised, or the
       extended label below is valid and differs from ``EXP_EXT_LABEL``.

``A`` matches ``E`` when they are equal, when ``E`` is ``001`` and ``A`` is not
``000``, or when ``A`` is ``001`` and ``E`` is not ``000``. Until a label is
accepted after reset or restart, none of these defects is raised.

Extended signal label
^^^^^^^^^^^^^^^^^^^^^

While the accepted label is ``101``, K4 bit 1 of 32 consecutive multiframes
forms the sequence of G.707 (extended signal label): bits 1 to 11 are the
alignment signal ``0111 1111 110``, bits 12 to 19 the extended label with its
most significant bit first, bit 20 is 0 and bits 21 to 32 are reserved. The VT
is aligned when the last 11 bits received equal the alignment signal, and
loses alignment when the alignment signal is missing at its expected position
in 2 consecutive sequences, after which it searches again. An extended label is
accepted after 5 consecutive aligned sequences with equal values
(``EXT_VALID``). A change of the accepted V5 label clears the alignment and
``EXT_VALID``.

J2 trace
^^^^^^^^

J2 is a 16-byte trace on SDH ports and a 64-byte trace on SONET ports, as J1 in
the SDH/SONET overhead comparison of the reference documents (J2 row). The
16-byte trace carries the CRC-7 frame start marker of G.707 in byte 0 and the
64-byte trace ends with CR (``0x0D``) and LF (``0x0A``). Alignment, complete
messages, the comparison with the expected trace, TIM-V (``TIM_EN``, 3
consecutive differing and 3 consecutive equal complete messages),
``TRACE_STABLE`` and the writing of the accepted trace follow the J1 rules of
the aoh_hopoh section for the 16-byte and 64-byte formats, per VT, with the
expected and accepted trace windows of region 9. The CRC byte is not checked
separately. The format follows the standard of the lane's port.

Each J2 byte is handed to one trace engine. A VT has at most one byte waiting,
and a newer byte replaces it. The engine visits every VT in turn, one per
cycle, and pauses for accesses to the trace windows, so it takes every waiting
byte within 4,096 cycles. TIM-V and ``TRACE_STABLE`` therefore change within
4,096 cycles of the J2 byte that completes a message. The record of a VT
carries TIM-V as it is when the record is built.

Consequent actions and drop bus
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The unit decides the AIS-V, RDI-V and ERDI-V actions of each VT from its own
defects, following the rows V1V2, V5, K4 and J2 of the behavior table with
G.783 for SDH and GR-253 for SONET. ``LO_CA_ENABLE`` holds the options.

.. list-table::
   :header-rows: 1
   :widths: 30 18 12 18 22

   * - Defect of the VT
     - SDH AIS-V
     - SDH RDI-V
     - SONET AIS-V
     - SONET ERDI-V
   * - AIS-V, LOP-V, LOM, VC-AIS
     - yes
     - yes
     - yes
     - ``101`` server
   * - UNEQ-V
     - yes
     - yes
     - ``SONET_UNEQ_AIS``
     - ``110`` connectivity
   * - TIM-V
     - ``SDH_TIM_AIS``
     - yes
     - ``SONET_TIM_AIS``
     - ``110`` connectivity
   * - PLM-V
     - yes
     - no
     - yes
     - ``010`` payload
   * - RDI-V, ERDI-V, RFI-V
     - no
     - no
     - no
     - no

The ERDI-V code is that of the first of server, connectivity and payload that
applies, and ``001`` when none does. The action is ``{ais, rdi, erdi}`` as for
slots: ``erdi`` is ``{rdi, 00}`` on SDH ports and ``rdi`` is ``erdi[2]`` on
SONET ports. The high-order defects of the slot need no row here, because the
alarm unit already forces the whole slot to all ones and the pointer interpreter
removes its marks.

The action is decided when a record is built, from the defects in that record,
and ``VT_STATUS`` and ``vt_evt`` show the defects at the same time, so a defect
is declared with the record. ``drop.ais[l]`` is high, and the alarm unit forces
the byte to all ones, for every byte of a VT (V bytes included) whose latest
action has AIS-V set, and for every byte of a VT whose SPE shows LOM.
``drop.v5[l]`` is high on the V5 byte of every VT in NORM without either. Both
are zero outside the selected lane, while the lane is not processed, and on
bytes of no VT. A slot's bytes belong to no VT until its first ``j1`` byte
after a reset, a restart or a byte without its ``spe`` mark (Multiframe), because
they cannot be placed. From that ``j1`` byte on, the VT bytes carry the AIS-V
mark of their VT's action whether or not the slot's frame is valid, so after
the clearing sweep every placed VT byte is marked until the VT's first
record. A new action applies from the VT's next byte after its record,
at most one SPE row (about 14 µs) after the declaration, inside the bounds of
500 µs (SONET) and 1,000 µs (SDH). After the clearing sweep every VT has the
AIS-V action of LOP-V until its first record.

Records
^^^^^^^

Each VT sends one record per multiframe on ``vt_evt``, exactly 4 cycles after
its V2 byte is on ``in``, at most one record per cycle. A VT sends no record
for a V2 byte that arrives during hold or without its ``spe`` mark, for a V2
byte whose V1 byte was missed, or while its slot's frame is not valid. The
label, RDI-V, RFI-V and ERDI-V fields show the state after the latest V5 and
K4 bytes, and ``bip2_errors`` and ``rei`` restart from 0 after each record.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``ais``, ``lop``
     - The VT is in AIS or LOP after this V2 byte.
   * - ``lom``
     - The SPE of the V2 byte shows LOM. The other fields then repeat the
       VT's state, with ``inc``, ``dec``, ``bip2_errors`` and ``rei`` at 0.
   * - ``uneq``, ``plm``, ``vc_ais``, ``tim``
     - Label and trace defects.
   * - ``rdi``, ``erdi``, ``rfi``
     - Received RDI-V state, accepted ERDI-V code and RFI-V state.
   * - ``inc``, ``dec``
     - An increment or decrement was accepted at this V2 byte.
   * - ``bip2_errors``
     - Sum of the BIP-2 counts of the V5 bytes since the previous record, 0
       to 4 (normally one V5).
   * - ``rei``
     - Number of V5 bytes with REI-V set since the previous record, at most 3.
   * - ``ca``
     - Action of the VT after this record.

Alarm unit
^^^^^^^^^^

With the unit in the build, aoh_alarm keeps the latest record of every VT. Each
record replaces the nine VT flags of ``VT_STATE`` and the VT's action, and adds
1 to the VT's REI-V count when ``bip2_errors`` is not 0 (saturating at 3). The
status channel carries one VT record per sweep as record number 52, holding the
flags, action and REI-V count of VTs ``16b`` to ``16b + 15`` for block ``b``,
with ``b`` going round 0 to 83. The receive side reads the 16 VTs of the block
in the 16 cycles before the last port record, and a REI-V count is cleared when
it is sent, except a count added in the cycle in which it is sent. A sweep is
then 53 records and 106 ``rx_clk`` cycles, and the status latency of slots is
110 ``rx_clk`` cycles plus 5 ``tx_clk`` cycles. A record reaches ``vt_ca`` and
``VT_STATE`` within 8,925 ``rx_clk`` cycles plus 8 ``tx_clk`` cycles (about
29 µs).

After a receive reset the receive table is cleared in 1,344 cycles, and after
either reset the transmit table is cleared in 84 cycles. A cleared VT has
LOP-V and the server action (``{1, 1, 101}``) until its first record has
crossed. The first record of each block after a reset sets no event bit.

On ``vt_ca`` the transmit side answers ``req`` with ``vt`` in the next cycle.
``ca`` is the VT's latest action, and every VT sends the server code
``{1, 1, 101}`` while ``rx_lost`` is high. ``rei`` is 1 when ``take`` was high,
``rx_lost`` was low and the VT's REI-V count was not 0. A take clears the count
and the excess is dropped, as for REI-P. A count that arrives in the cycle of
the take is kept for the next take.

A VT's event bit is set when one of its flags differs between two crossings of
its record, and a write of 1 clears it. A set and a write of 1 in the same cycle
leave the bit set. ``VT_MASK`` selects the flags that count, ``VT_SUMMARY``
shows the VTs with a counting event and ``IRQ_STATUS[4]`` is set when any VT
event counts. It drives ``irq`` like a port summary, within 4 ``tx_clk``
cycles of the event bit. A register read of ``VT_STATE`` is answered in the
same two cycles as the other registers of region 1, and delays the table
update of a crossing record by one cycle.

.. list-table:: VT registers of region 1
   :header-rows: 1
   :widths: 14 18 8 60

   * - Offset
     - Name
     - Access
     - Fields
   * - ``0x001C``
     - ``VT_MASK``
     - RW
     - ``[8:0]``, one bit per VT flag. Reset 0.
   * - ``0x0300 + 4w``
     - ``VT_SUMMARY[w]``
     - RO
     - ``w`` = 0 to 41. Bit ``b`` is set when VT ``32w + b`` has a counting
       event.
   * - ``0x4000 + 4v``
     - ``VT_STATE[v]``
     - RO
     - ``[0]`` AIS-V. ``[1]`` LOP-V. ``[2]`` LOM. ``[3]`` UNEQ-V. ``[4]``
       PLM-V. ``[5]`` VC-AIS. ``[6]`` TIM-V. ``[7]`` RDI-V. ``[8]`` RFI-V.
       ``[16]`` AIS action, ``[17]`` RDI action, ``[20:18]`` ERDI code.
   * - ``0x6000 + 4v``
     - ``VT_EVENT[v]``
     - W1C
     - ``[8:0]``, one sticky bit per flag of ``VT_STATE``.

``VT_STATE`` and ``VT_EVENT`` above VT 1,343 read as zero. Without the unit in
the build, the four registers read as zero and record 52 is not sent.

Performance monitoring
^^^^^^^^^^^^^^^^^^^^^^

aoh_bermon counts the records per VT and second with the banks, snapshot and
clearing sweep of its path counters. A SONET port counts BIP-2 violations and
REI-V bits, and an SDH port counts errored blocks, where a block is one record
with a non-zero count. The unit takes the standard from ``vt_evt.sdh``.

Each bank holds the four counters of every VT in a RAM of 1,344 entries, each
with an epoch bit that tells whether it belongs to the bank's current second.
After a swap the sweep refreshes one VT in
every cycle without a record, so it ends within 1,344 cycles plus one cycle per
record, far inside the second. The EXC and DEG windows of every VT are kept in
a third RAM of 1,344 entries. After reset the three RAMs are cleared in 1,344
cycles, and records in that time are not counted. EXC and DEG of a VT change
only with its records, so a restart of the lane leaves them as they are.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Counter
     - Counted from
   * - ``N_EBC``
     - ``bip2_errors`` of each record.
   * - ``F_EBC``
     - ``rei`` of each record.
   * - ``N_DS``
     - 1 when a record in the second shows ``ais``, ``lop``, ``lom``,
       ``uneq``, ``plm``, ``vc_ais`` or ``tim``.
   * - ``F_DS``
     - 1 when a record in the second shows ``rdi``, or ``erdi`` ``101`` or
       ``110``.

``N_EBC`` and ``F_EBC`` saturate at 65,535. EXC and DEG run as for paths on
``bip2_errors``, each record being one frame of the window, with their own
settings. SF (EXC) and SD (DEG) of each VT are shown in ``VT_STATE`` and drive
no other unit. Threshold-crossing alerts work as for paths, and
``TCA_SUMMARY[28]`` is set when any ``VT_TCA`` entry is not 0. The defaults aim
at 1e-3 (EXC) and 1e-6 (DEG) on VT1.5, where a BIP-2 bit covers 416 bits.

.. list-table:: VT registers of region 8
   :header-rows: 1
   :widths: 18 24 8 10 40

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0C0``
     - ``VT_CFG``
     - RW
     - ``0x3``
     - Bit 0 takes EXC into SF, bit 1 takes DEG into SD.
   * - ``0x0C4`` to ``0x0CC``
     - ``VT_EXC_WINDOW``, ``_SET``, ``_CLEAR``
     - RW
     - 8, 4, 2
     - EXC window in multiframes and its limits.
   * - ``0x0D0`` to ``0x0D8``
     - ``VT_DEG_WINDOW``, ``_SET``, ``_CLEAR``
     - RW
     - 8000, 4, 1
     - DEG window in multiframes and its limits.
   * - ``0x0E0`` to ``0x0EC``
     - ``TCA_VT_N_EBC`` to ``TCA_VT_F_DS``
     - RW
     - 0
     - Thresholds, 0 disables.
   * - ``0x9000 + 4v``
     - ``VT_EBC[v]``
     - RO
     - 0
     - ``[15:0]`` ``N_EBC``, ``[31:16]`` ``F_EBC`` of the snapshot.
   * - ``0xB000 + 4v``
     - ``VT_STATE[v]``
     - RO
     - 0
     - ``[0]`` ``N_DS``, ``[1]`` ``F_DS`` of the snapshot. ``[8]`` EXC,
       ``[9]`` DEG, ``[10]`` SF, ``[11]`` SD now.
   * - ``0xD000 + 4v``
     - ``VT_TCA[v]``
     - W1C
     - 0
     - Sticky crossings of ``N_EBC``, ``F_EBC``, ``N_DS``, ``F_DS`` in bits 0
       to 3.

Transmit side
^^^^^^^^^^^^^

When ``TX_CFG.ENABLE`` is set and ``TX_STATUS.ACTIVE`` is high, every add slot
of the transmit lane (aoh_txoh mode add) is VT structured. You set the C2 of
those slots in aoh_txoh. The transmit frame counter ``M`` advances at every
transmit frame start seen on ``add.pre_tag``, counts modulo 256 and is 0 after a
transmit reset. Each
slot takes ``M`` at its J1 byte: the SPE that starts while the counter is ``M``
carries VT frame ``M mod 4`` of multiframe ``N = M div 4``, and its H4 byte holds
``(M + 1) mod 4`` in bits 7 and 8 with bits 1 to 6 at 0. A slot is built from
its first J1 byte after the lane becomes active, and its earlier bytes are left
to aoh_txoh.

The VC bytes of a VT are placed by the fixed pointer exactly as the receive side
finds them (VT pointer and VT path overhead sections), with V5 at offset
``POINTER`` and J2, N2 and K4 at VC bytes 26, 52 and 78 (VT1.5) or 35, 70 and
105 (TU-12). No justification is made.

.. list-table:: Bytes of a VT-structured add slot
   :header-rows: 1
   :widths: 28 72

   * - Bytes
     - Source
   * - J1, B3, C2, G1 of a head
     - aoh_txoh, unchanged.
   * - H4 of a head
     - This unit, as above.
   * - F2, Z3, K3, N1 of a head
     - Add bus.
   * - Fixed stuff, VC-4 stuff
     - This unit, ``0x00``.
   * - TUG-3 null pointer indication
     - This unit, ``0x9B``, ``0xE0``, ``0x00`` in rows 0 to 2 of column 1.
   * - V1
     - NDF field ``1001`` when the V1 byte takes the VT out of AIS-V mode or
       out of the state after a sweep, or takes a ``POINTER`` that differs from
       the one of the previous V1, and ``0110`` otherwise. Size bits ``11``
       (VT1.5) or ``10`` (TU-12), offset bits 9 and 8 at 0.
   * - V2
     - Bits 7 to 0 of ``POINTER``.
   * - V3, V4
     - ``0x00``.
   * - V5
     - BIP-2 over the previous VC as sent (its V5 included, V1 to V4 excluded),
       REI-V (``rei`` of the take at this byte), ``RFI``, ``LABEL`` and RDI-V
       (``ca.rdi`` on SDH, ``ca.erdi[2]`` on SONET).
   * - J2
     - Byte ``N mod 16`` (SDH) or ``N mod 64`` (SONET) of the VT's transmit
       trace.
   * - K4
     - Bit 1 is bit ``(N mod 32) + 1`` of the 32-bit sequence of the extended
       signal label section (with ``EXT_LABEL``) when ``LABEL`` is ``101``, and
       0 otherwise. Bits 5 to 7
       are ``ca.erdi`` on SONET and 0 on SDH. The other bits are 0.
   * - N2 and VC payload
     - Add bus.

``MODE`` unequipped sends the VT with a normal pointer and every VC byte 0x00,
and ``MODE`` AIS-V sends every byte of the VT, V1 to V4 included, as all ones.
A VT in either mode takes nothing from the add bus and asks nothing on
``vt_ca``.

A new ``MODE`` or ``POINTER`` takes effect at the VT's next V1 byte. The mode
applies from V1 on, and the pointer is sent in that V1 and V2 and places the VC
bytes from that V2 on. The VC bytes between a V1 and the next V2 are placed
with the pointer in use before that V1, which is 0 after a sweep. ``LABEL``,
``RFI`` and ``EXT_LABEL`` are read at every V5 and K4 byte. ``POINTER`` must be
at most 103 (VT1.5) or 139 (TU-12). From the end of a sweep to its first V1
byte, a VT is sent as AIS-V. BIP-2 restarts at 0 while a VT is not in add mode,
so the first V5 after it enters add mode covers the VC bytes since that V1.

The transmit J2 traces hold 64 bytes per VT. A SONET port sends all 64, and an
SDH port sends bytes 0 to 15 as the 16-byte J2 frame, which you write with its
marker and CRC-7 byte. The bytes of multiframe ``N`` are fetched for all VTs in
the second frame of multiframe ``N - 1`` (``M mod 4 = 1``), taking 2,688 cycles.
A byte written before that frame starts is sent in multiframe ``N``. J2 bytes
are 0x00 until the first fetch after a reset or restart.

Add bus share
^^^^^^^^^^^^^

The add bus is shared through ``add``. The transmit unit's cycles are counted
from the cycle ``P`` in which aoh_txoh presents ``pre_tag``, ``pre_spe`` (every
SPE byte of an add slot, POH included) and ``pre_j1``.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Signals
   * - ``P + 1``
     - Request cycle. ``req_own`` is high on the transmit lane for every byte of
       a built slot except J1, B3, C2 and G1 of a head. ``req_spe`` is high for
       the bytes taken from the add bus, and ``req_v5`` on the V5 byte of every
       VT in add mode. aoh_txoh puts these on ``add_req_spe`` and
       ``add_req_v5`` where ``req_own`` is high.
   * - ``P + 4``
     - ``vt_ca.req`` with ``vt`` for the V5 byte (``take`` high) and the K4
       byte (``take`` low) of every VT in add mode.
   * - ``P + 5``
     - Data cycle (``ADD_LATENCY`` after the request). aoh_txoh passes
       ``add_data``, and takes ``data`` in place of it where ``own`` is high.
       The answer on ``vt_ca`` is used in this cycle.

Per-VT state is read in cycle ``P - 1``, from the position that the slot's
previous byte predicted, and written back in cycle ``P + 6``. Two bytes of one
VT are at least 1,008 cycles apart, so no bypass is needed.


Receive pipeline
^^^^^^^^^^^^^^^^

Per-VT state is kept in RAM and is read, updated and written back for the
bytes of each VT. The bytes of one VT lie 28 (VT1.5) or 21 (TU-12) payload
columns apart in a row, and further apart across a row end, so two bytes of the
same VT, V bytes, V5, J2 and K4 included, are never closer than 1,008 cycles
(1,344 for VT1.5). The pointer stage reads a VT's state ``LOOKAHEAD`` (4)
cycles before the byte and writes it back one cycle after it, and the overhead
stage reads its state 2 cycles after the byte and writes it back 4 cycles after
it, so every update is written long before the VT's next read and no bypass is
needed. The trace engine revisits a VT at most once every 1,344 cycles and
writes its state 2 cycles after reading it.

A slot's position state is updated once per 48 cycles. The unit predicts the
position of each slot's next SPE byte ``LOOKAHEAD`` cycles before the byte and
confirms it with the byte's ``spe`` and ``j1`` marks, which lets the drop marks
be aligned with ``in``. A prediction fails only at a ``j1`` byte, which is
column 0 and carries no VT.

Resets and restart
^^^^^^^^^^^^^^^^^^

After a receive reset the registers of region 9 return to their reset values,
and the unit clears its per-VT state in a sweep of 1,348 cycles
(``LO_STATUS.CLEARING``), during which it sends no records and no drop marks.
After the sweep every VT is in LOP with offset 0 and has the server action
``{1, 1, 101}`` on both standards, the same as the alarm unit gives a cleared
VT, until its first record. Note that on an SDH port a record in LOP-V gives
``{1, 1, 100}`` instead. No label is accepted, RDI-V, RFI-V and TIM-V are 0,
ERDI-V is ``000``, its J2 is unaligned and its slot's multiframe is not valid. A restart clears the same
state and ``SLOT_MF`` but keeps ``VT_CFG`` and ``VT_PJE``, and a restart during
the sweep after a reset starts that sweep again without turning it into a
restart. A restart is caused by ``cfg.restart`` of the lane's port, a write to
``LO_CFG`` that changes it, a change of the lane or of the standard of its
port, and a change of ``CFG_ERR``. Accesses to the per-VT tables and the trace
windows wait for the end of the sweep, and single registers are answered
during it.

After a transmit reset the registers of region 15 return to their reset values,
``M`` is 0, and a sweep of 1,344 cycles (``TX_STATUS.CLEARING``) clears the
per-VT state and sets every ``TX_VT_CFG`` entry to its reset value and every
transmit J2 byte to 0x00, so an add VT never sends old trace contents. A
transmit restart is caused by ``cfg.restart`` of the transmit lane's port, a
write to ``TX_CFG`` that changes it, and a change of ``CFG_ERR``. It runs the
same sweep over the per-VT state only, and keeps ``TX_VT_CFG``, the J2 traces
and ``M``. The lane is not active during either sweep. The receive trace RAMs
are not cleared by any reset.

Registers
^^^^^^^^^

Region 9 is in the receive domain. Single registers answer 2 cycles after the
request, per-VT tables 5 cycles after it, and the trace windows within 12
cycles, and the trace engine pauses for them. Per-VT tables hold VT ``v`` at
``BASE + 4 × v``, and offsets above VT 1,343 read as zero. Writes to read-only
registers and to reserved offsets are ignored, reserved offsets read as zero,
and no access returns an error.

The traces of 1,344 VTs of 64 bytes do not fit the region, so the trace windows
are indirect. ``J2_SELECT`` chooses a VT, and ``J2_EXP`` and ``J2_ACC`` show
its 64 bytes, byte ``b`` at ``BASE + b``, four bytes to a word with the lowest
in bits ``[7:0]``. On SDH ports only bytes 0 to 15 are used. A ``J2_SELECT``
above 1,343 makes both windows read as zero and ignore writes.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``LO_CFG``
     - RW
     - 0
     - ``[3:0]`` STS48, ``[5:4]`` PORT, ``[8]`` ENABLE.
   * - ``0x0004``
     - ``LO_STATUS``
     - RO
     - 
     - ``[0]`` CFG_ERR, the map of the lane does not fit its mapping, shown
       whether or not ENABLE is set. ``[1]`` ACTIVE, the lane is processed.
       ``[2]`` CLEARING. ``[7:4]`` LANE. ``[8]`` 1 for TU-12.
   * - ``0x0008``
     - ``LO_CA_ENABLE``
     - RW
     - ``0x1``
     - ``[0]`` SDH_TIM_AIS. ``[1]`` SONET_TIM_AIS. ``[2]`` SONET_UNEQ_AIS.
   * - ``0x000C``
     - ``J2_SELECT``
     - RW
     - 0
     - ``[10:0]`` VT shown in the trace windows.
   * - ``0x0100 + 4r``
     - ``SLOT_MF[r]``
     - RO
     - 0
     - ``r`` = 0 to 47. ``[1:0]`` frame of the current SPE. ``[2]`` VALID.
       ``[3]`` LOM.
   * - ``0x0400``
     - ``VT_CFG``
     - RW
     - ``0x001``
     - ``[2:0]`` EXP_LABEL. ``[15:8]`` EXP_EXT_LABEL. ``[16]`` TIM_EN.
   * - ``0x1900``
     - ``VT_STATUS``
     - RO
     - ``0x2``
     - ``[1:0]`` STATE (0 NORM, 1 AIS, 2 LOP). ``[2]`` LOM. ``[3]`` UNEQ.
       ``[4]`` PLM. ``[5]`` VC_AIS. ``[6]`` TIM. ``[7]`` RDI. ``[10:8]`` ERDI.
       ``[11]`` RFI. ``[14:12]`` ACC_LABEL. ``[15]`` LABEL_VALID. ``[23:16]``
       ACC_EXT_LABEL. ``[24]`` EXT_VALID. ``[25]`` EXT_ALIGNED. ``[26]``
       TRACE_STABLE.
   * - ``0x2E00``
     - ``VT_POINTER``
     - RO
     - ``0x170000``
     - ``[7:0]`` active offset. ``[9:8]`` SS, the size bits of the last
       interpreted V1. ``[16]`` AIS action, ``[17]`` RDI action, ``[20:18]``
       ERDI code.
   * - ``0x4300``
     - ``VT_PJE``
     - RC
     - 0
     - ``[15:0]`` increments and ``[31:16]`` decrements since the last read,
       each saturating at 65,535 and cleared by the read.
   * - ``0x5800``
     - ``J2_EXP``
     - RW
     - 
     - Expected J2 trace of the selected VT, 64 bytes. Write a VT's trace
       before you set its ``TIM_EN``.
   * - ``0xAC00``
     - ``J2_ACC``
     - RO
     - 
     - Accepted J2 trace of the selected VT, 64 bytes.

``VT_STATUS`` and ``VT_POINTER`` show the VT as of its latest record, except
LOM, TIM and TRACE_STABLE, which are read live. Their reset values are those
after the clearing sweep on a SONET port, and ``VT_POINTER`` reads
``0x130000`` on an SDH port. ``VT_PJE`` is the difference between running totals
of the pointer stage and the totals at the last read, so an adjustment that
lands in the cycle of a read is counted by the next read, and nothing is lost
or counted twice. Counts above 65,535 between two reads are dropped.

A write to ``VT_CFG`` reaches the label check and the trace engine by the time
it is acknowledged, and applies from the VT's next record (labels) or the next
complete message (``TIM_EN``). A write to ``J2_EXP`` applies from the next
trace byte the engine takes for that VT, so a message in progress can be
compared partly against the old and partly against the new trace. A read of
``J2_ACC`` returns the bytes written so far, which during a message in
progress mix the new and the previous message. Two register accesses never
meet, because the region takes one access at a time.

Region 15 is in the transmit domain. Every access answers within 8 cycles. It
answers DECERR in builds without the unit. The transmit traces are too large for
a window per VT, so ``TX_J2`` shows the 64 bytes of the VT selected by
``TX_J2_SEL``, four bytes to a word with the lowest in bits ``[7:0]``.

.. list-table::
   :header-rows: 1
   :widths: 12 16 8 10 54

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``TX_CFG``
     - RW
     - 0
     - ``[3:0]`` STS48, ``[5:4]`` PORT, ``[8]`` ENABLE.
   * - ``0x0004``
     - ``TX_STATUS``
     - RO
     - 0x4
     - ``[0]`` CFG_ERR. ``[1]`` ACTIVE, the lane is built. ``[2]`` CLEARING.
       ``[7:4]`` LANE. ``[8]`` 1 for TU-12.
   * - ``0x0008``
     - ``TX_J2_SEL``
     - RW
     - 0
     - ``[10:0]`` VT shown in ``TX_J2``.
   * - ``0x1000 + 4v``
     - ``TX_VT_CFG``
     - RW
     - ``0x100``
     - ``[7:0]`` POINTER. ``[10:8]`` LABEL. ``[11]`` RFI. ``[19:12]``
       EXT_LABEL. ``[21:20]`` MODE (0 add, 1 unequipped, 2 or 3 AIS-V).
   * - ``0x4000 + b``
     - ``TX_J2``
     - RW
     - 0
     - Byte ``b`` (0 to 63) of the transmit trace of VT ``TX_J2_SEL``.

The outcome of accesses that meet is as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Access
     - Outcome
   * - ``TX_VT_CFG`` or ``TX_J2`` during the sweep after a transmit reset
     - SLVERR. A write is dropped and a read returns 0.
   * - ``TX_VT_CFG`` above VT 1,343 (up to ``0x3FFC``), ``TX_J2`` while
       ``TX_J2_SEL`` is above 1,343, and unlisted offsets
     - A read returns 0 and a write is ignored, with OKAY.
   * - ``TX_VT_CFG`` write in the cycle in which the unit reads the entry
     - The unit uses the old value for that byte and the new one from the
       VT's next byte.
   * - ``TX_J2`` write during the fetch of the same VT
     - A write in a cycle before the fetch reads the VT is sent in multiframe
       ``N``. A write in the same or a later cycle is sent from multiframe
       ``N + 1``.
   * - ``TX_J2`` read during the fetch
     - The fetch reads in every other cycle and the register read takes the
       next free cycle, so the read answers within the 8 cycles.
   * - Write to ``TX_J2_SEL``
     - Applies to every later ``TX_J2`` access.

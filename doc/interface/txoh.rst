Transmit overhead (aoh_txoh)
============================

The transmit overhead unit turns the cross-connect output into the line signal.
It builds add, unequipped and AIS-P slots, generates the path overhead of add
slots, repairs the pointer of every head whose source changes, adds the section
and line overhead of each port, computes B1, B2 and B3 on the bytes actually
sent, and scrambles the frame. It runs in the transmit clock domain and uses
register regions 12 (registers) and 13 (transmit J1 traces).

The unit works on 16 slots per cycle with no stall. Every per-slot table is
split into 16 lanes of 48 entries indexed by round, and is written at most
once per lane per cycle. The input stream is delayed by one column (48
cycles) so that the H1 and H2 bytes of a head are both known before its H1 byte
is sent.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - Transmit clock (``tx_clk``)
   * - ``rst_n``
     - input
     - Synchronous reset, active low
   * - ``cfg``
     - ``aoh_cfg_if.snk``
     - Line mode, standard per port and concatenation map
   * - ``regs``
     - ``aoh_reg_if.slave``
     - Register region 12
   * - ``trace``
     - ``aoh_reg_if.slave``
     - Register region 13, the transmit J1 trace RAM
   * - ``in``
     - ``aoh_tx_stream_if.snk``
     - Cross-connect output, every slot as a complete STS-1 in transmit timing
   * - ``ca``
     - ``aoh_tx_ca_if.snk``
     - Consequent actions, REI counts and pass-through bytes from ``aoh_alarm``
   * - ``line_data``
     - output, 128
     - Scrambled line signal (``tx_data``)
   * - ``lo``
     - ``aoh_lo_add_if.oh``
     - Share of the add bus with the low-order processor (lo section)
   * - ``ndf``
     - ``aoh_ndf_if.src``
     - Through heads sent with a repaired NDF (see `Pointer repair`_)
   * - ``add_req_spe``, ``add_req_j1``, ``add_req_v5``, ``add_tag``
     - output
     - Add bus requests
   * - ``add_data``
     - input, 128
     - Add bytes, ``ADD_LATENCY`` cycles after the request
   * - ``sdcc_data``, ``sdcc_valid``, ``sdcc_ready``
     - 4 × 8, 4, 4
     - Section DCC bytes per port
   * - ``ldcc_data``, ``ldcc_valid``, ``ldcc_ready``
     - 4 × 8, 4, 4
     - Line DCC bytes per port

Timing
------

``line_data`` is the input stream delayed by 51 cycles. The frame position of
a ``line_data`` word is therefore the ``in.tt`` of 51 cycles earlier, and every
overhead position below refers to that position. The add request for a word is
made 7 cycles before the word is on ``line_data``. ``in.tt`` must advance by one
cycle every cycle, as it does from the pointer generator.

The input slot bytes are used as follows. Bytes in columns 3 to 89 and the H1,
H2 and H3 bytes (row 3, columns 0 to 2) of through slots are sent as they
arrive, apart from the pointer repair described below. Every other transport
overhead byte of the input is ignored and rebuilt by this unit. ``in.spe``,
``in.j1`` and ``in.ais`` are not used, because the pointer and the data already
carry that information.

Slot modes
----------

Each output slot has a mode in ``SLOT_CFG``. A new mode or add pointer takes
effect at the slot's next frame boundary (row 0, column 0 of that slot at the
request position, see `Add bus`_).

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Mode
     - What the slot sends
   * - Through (0)
     - The input slot. Its H1H2 is repaired with NDF when its source changes.
   * - Add (1)
     - A fixed pointer (``SLOT_CFG.POINTER``), SPE bytes from the add bus and the
       generated J1, B3, C2 and G1 bytes.
   * - Unequipped (2)
     - A fixed pointer (``SLOT_CFG.POINTER``) and an SPE of all zeros, so J1, B3
       and C2 are zero as well.
   * - AIS-P (3)
     - All ones in H1, H2, H3 and every SPE byte.

Every member of a concatenated group takes the mode and add pointer of its
group head, so you set MODE and POINTER in the head's ``SLOT_CFG`` alone. The
MODE and POINTER fields of a member's ``SLOT_CFG`` are stored and read back but
not used. A member takes its head's values at its own frame boundary in the
same column, so a write to the head's ``SLOT_CFG`` acts on the whole group in
the same frame, however close to the boundary it arrives. The group follows the
map in ``cfg.ctype`` of each cycle, and a slot that leaves a group goes back to
its own fields at its next frame boundary. In add and unequipped modes a head sends ``H1 = 0110 10 pp`` and
``H2 = pppppppp`` (NDF disabled, SS = 10, ``p`` the pointer), members send the
concatenation indication ``H1 = 0x9B``, ``H2 = 0xFF``, and H3 is 0x00. The
pointer counts SPE bytes from the byte after H3, so the default 522 puts J1 at
row 0, column 3.

Pointer repair
~~~~~~~~~~~~~~

A head's H1H2 is sent with NDF enabled (``1001``) in the frame in which

* the slot's mode changes at the frame boundary, or its add pointer changes
  there while it is in add or unequipped mode, or
* the slot is in through mode and ``in.src_change`` was high on any byte of the
  head since its previous H2 byte, up to and including the H2 byte of this
  frame.

In add and unequipped modes the NDF pointer is the slot's add pointer. In
through mode the unit recovers the offset at which the new source's J1 lies
from the input H1H2 and ``in.mark``:

* mark on the head's H1 byte (increment): the I bits (offset bits 9, 7, 5, 3
  and 1) are inverted back and 1 is added, 782 wrapping to 0,
* mark on the head's H2 byte (decrement): the D bits (offset bits 8, 6, 4, 2
  and 0) are inverted back and 1 is subtracted, 0 wrapping to 782,
* otherwise the input offset is used.

The repaired H1 is ``1001`` followed by the input SS bits and offset bits 9 and
8, and H2 is offset bits 7 to 0. No I or D bit is inverted in that frame. An
all-ones input H1H2 is passed unchanged, and so is the H1H2 of a member. A
change into AIS-P mode sends all ones and no NDF.

Every through head whose H1H2 is repaired with NDF is reported on ``ndf``, so
that the pointer generator holds off the justifications of its source for the
spacing (ptrgen section, "Spacing after a repaired NDF"). ``ndf.slot[l]`` is
high for one cycle with ``ndf.round`` = ``r`` in the cycle after ``in.tt`` is at
the head's H2 byte (row 3, column 1, round ``r``). This covers every NDF that
the repair sends in through mode, after a source change and after a change
into through mode from any other mode. Heads in add and unequipped modes,
members and an all-ones H1H2 passed unchanged are not reported.

Add bus
-------

The unit asks for add bytes 4 cycles (``ADD_LATENCY``) before it needs them.
In the request cycle ``add_tag`` is the frame position of the word being
requested, and ``add_req_spe[l]`` is high when lane ``l`` of that word is an SPE
byte of an add slot that comes from the add bus. These are all bytes in columns
3 to 89 of an add slot except the J1, B3, C2 and G1 bytes of a head, which are
generated. ``add_req_j1[l]`` is high on the J1 position of an add head and on
the first SPE byte of an add member (the same column and row). The system must
return the bytes on ``add_data`` exactly 4 cycles later. Lanes without a
request are ignored.

On the lanes that the low-order processor owns in a request cycle
(``lo.req_own``), ``add_req_spe`` and ``add_req_v5`` are taken from
``lo.req_spe`` and ``lo.req_v5``. The unit presents ``lo.pre_tag``,
``lo.pre_spe`` (every SPE byte of an add slot) and ``lo.pre_j1`` one cycle
before the request cycle. In the data cycle it uses ``lo.data`` in place of
``add_data`` on the lanes where ``lo.own`` is high, before B3 is computed, so
B3 covers the bytes as sent. ``add_req_v5`` is 0 in ``BUILD=nolo``.

With pointer ``P`` the SPE byte number ``d`` (0 to 782, J1 is 0) of position
(row, col) is ``d = (87 × ((row + 6) mod 9) + col - 3 - P) mod 783``. The POH
column of a head holds ``d`` = 0 (J1), 87 (B3), 174 (C2), 261 (G1), 348 (F2),
435 (H4), 522 (Z3), 609 (K3) and 696 (N1). Only J1, B3, C2 and G1 are generated.

Generated path overhead
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Byte
     - Value in an add head
   * - J1
     - Byte ``F mod 16`` (16-byte format) or ``F mod 64`` (64-byte format) of
       the slot's trace in region 13, where ``F`` is the unit's frame counter
       (see below). You write every byte of the trace, including the CRC-7
       header of a 16-byte SDH trace and the CR and LF of a 64-byte SONET trace.
   * - B3
     - BIP-8 over every byte of the previous SPE of the group, J1 to the byte
       before the next J1, in all slots of the group, as sent before
       scrambling.
   * - C2
     - ``SLOT_CFG.C2``
   * - G1
     - Bits 7 to 4 carry the REI-P count. Bits 3 to 1 carry the held RDI code,
       and bit 0 is 0.

The frame counter ``F`` (6 bits) is 0 after reset and advances at every
transmit frame start that the unit processes after reset. The J1 bytes of all
add slots for frame ``F`` are read from the trace RAM in row 8 of frame
``F - 1``, 768 reads per frame, into a table of two bytes per slot. A trace byte
must therefore be written before row 8 of the frame before the first frame in
which it is sent.

After a reset every byte of the trace RAM reads as 0, and an add head sends J1
= 0x00 until its slot's trace is written, so no slot sends bytes written before
the reset. The unit keeps a written bit per slot, cleared by reset. The RAM is
not read for a slot whose bit is 0. The first write to such a slot first writes
zero into its 16 words and sets the bit, and then writes the word, so that
write is acknowledged 17 cycles later than other writes.

For the G1 byte of each add head, ``ca.rei_p_take[l]`` pulses with
``ca.rei_p_round`` 4 cycles before the G1 byte is on ``line_data``. The count on
``ca.rei_p_count[l]`` in the next cycle goes into bits 7 to 4.

The RDI code wanted by a slot is ``ca.ca[l][r].erdi`` (G1 bits 5 to 7, which
is ``{rdi, 00}`` on SDH ports and the ERDI-P code on SONET ports). The code
sent is held per slot. A code other than the no-defect code (``001`` on SONET
ports, ``000`` on SDH ports) is sent for at least 20 frames on SONET ports and
1 frame on SDH ports before the sent code may change. From the no-defect code
the sent code follows the wanted code at once.

Through slots keep the POH of their source.

Transport overhead
------------------

Every port gets the same overhead. In 4 × STS-192 mode port ``q`` is quarter
``q``. In 1 × STS-768 mode there is one port and the port 0 registers apply.
STS-1 #1 of a port is lane ``4q`` (or lane 0), round 0. In the table ``#1``
means the byte is sent in STS-1 #1 only and is 0x00 in the other slots of the
port.

.. list-table::
   :header-rows: 1
   :widths: 8 10 16 66

   * - Row
     - Column
     - Byte
     - Value
   * - 0
     - 0, 1
     - A1, A2
     - 0xF6 and 0x28 in every slot
   * - 0
     - 2
     - J0, Z0
     - STS-1 #1 sends J0, every other slot sends ``S1Z0.Z0``
   * - 1
     - 0
     - B1 (#1)
     - BIP-8 over every byte of the port's previous frame after scrambling
   * - 1
     - 1, 2
     - E1, F1 (#1)
     - From ``ca.pass[p]``, or from ``USER`` when the port's ``E1_REG`` or
       ``F1_REG`` bit is set
   * - 2
     - 0 to 2
     - D1 to D3 (#1)
     - Section DCC
   * - 3
     - 0 to 2
     - H1, H2, H3
     - From the slot (see `Slot modes`_)
   * - 4
     - 0
     - B2
     - Every slot, BIP-8 over the slot's previous frame except its section
       overhead (rows 0 to 2, columns 0 to 2), before scrambling
   * - 4
     - 1, 2
     - K1, K2 (#1)
     - ``K1K2.K1`` and ``K1K2.K2``, with K2 bits 2 to 0 replaced by ``110``
       while RDI-L is sent
   * - 5 to 7
     - 0 to 2
     - D4 to D12 (#1)
     - Line DCC
   * - 8
     - 0
     - S1 (#1)
     - ``S1Z0.S1``
   * - 8
     - 1
     - M1, M0
     - M1 in STS-1 #3 (round 32, first lane of the port), M0 in STS-1 #4
       (round 4, first lane). 0x00 in the other slots
   * - 8
     - 2
     - E2 (#1)
     - From ``ca.pass[p]``, or ``USER.E2`` when ``E2_REG`` is set

The bytes of row 0, columns 0 to 2 of every slot (the first 3N bytes of the
frame) are sent unscrambled. Every other byte is added modulo 2 to the frame
synchronous scrambler sequence of x^7 + x^6 + 1, whose register is set to all
ones for the most significant bit of the byte at row 0, column 3 of STS-1 #1.
In 4 × STS-192 mode the sequence runs over the port's bytes in line order (four
per cycle), and in 1 × STS-768 mode over all 16 lanes. The sequence starts
``0xFE, 0x04, 0x18``.

J0 and Z0
~~~~~~~~~

When the port's ``J0_16`` bit is clear, J0 is ``J0_0`` bits 7 to 0 in every
frame (the SONET one-byte trace). When it is set, J0 sends byte ``F mod 16`` of
a 16-byte trace (the SDH format of G.707). Byte 0 is ``1`` followed by the CRC-7
(x^7 + x^3 + 1, most significant bit first) of the 16 bytes with the CRC field
zero, and bytes 1 to 15 are bytes 1 to 15 of ``J0_0`` to ``J0_3`` as written.
The Z0 bytes are sent unscrambled, so their reset value 0xCC is chosen to keep
transitions on the line.

REI-L
~~~~~

``ca.rei_l_take[p]`` pulses once per frame, 2 cycles before the word of row 8,
column 1, round 0 is on ``line_data``, and the count ``c`` arrives one cycle
later. In 1 × STS-768 mode only port 0 is taken.
Without M0, M1 is ``min(c, 255)``. With M0 (1 × STS-768 mode always, and in
4 × STS-192 mode when the port's ``M0_EN`` bit is set), ``{M0, M1}`` is the
16-bit value ``min(c, 8 × N)`` with N = 192 or 768.

RDI-L
~~~~~

The port wants RDI-L while ``ca.rdi_l[p]`` or ``ca.rx_lost[p]`` is high,
sampled 2 cycles before the K2 byte of STS-1 #1 is on ``line_data``. RDI-L starts in the frame in which it is wanted and is
sent for at least 20 frames on SONET ports and 1 frame on SDH ports, and then
for as long as it is wanted.

Line AIS
~~~~~~~~

While the port's ``AIS_L`` bit is set, every byte of the port except the
section overhead (rows 0 to 2, columns 0 to 2) is all ones, from the next word
on. The section overhead, B1 and the scrambler are unchanged, so B1 stays
correct. B2 is all ones as the rest of the line overhead. Because each STS-1
has 801 bytes under B2, an odd number, 0xFF is also the correct BIP-8 of an
all-ones frame, so only the first frame after AIS-L starts or ends shows B2
errors at a receiver, which does not count them during AIS-L. AIS-P slots are
covered by B2 in the same way as any other bytes. B3 is computed on the SPE as
the add stage builds it, before line AIS, so the first B3 of an add slot after
AIS-L ends does not match the all-ones bytes that were sent.

DCC
~~~

Each port has a 4-byte buffer for section DCC and one for line DCC. A byte moves
in when ``valid`` and ``ready`` are both high. ``ready`` is low while the buffer
is full, during reset and during the table clear after reset. Each D byte
position of STS-1 #1 takes the oldest buffered byte, or the idle byte from
``DCC_IDLE`` when the buffer is empty. D1 to D3 use the section buffer, D4 to
D12 the line buffer. In 1 × STS-768 mode only the port 0 buffers are read.

Resets
------

A reset returns every register to its reset value and then clears the per-slot
tables in a sweep of 48 cycles. During the sweep the DCC inputs are not ready,
and register accesses are held and acknowledged after it. The trace RAM reads
as cleared after a reset (`Generated path overhead`_).

Configuration changes
---------------------

The unit reads the line mode, the port standards and the concatenation map from
``cfg`` in every cycle. A change of a port's standard or map therefore affects
the next bytes at once, and the B3 and pointer of an add group whose map changes
are wrong in that frame.

Register region 12
------------------

.. list-table::
   :header-rows: 1
   :widths: 18 14 6 12 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - ``0x000 + 0x40 × p``
     - ``PORT_CTRL``
     - RW
     - 0x0
     - ``[0]`` J0_16, ``[1]`` M0_EN, ``[2]`` AIS_L, ``[3]`` E1_REG,
       ``[4]`` F1_REG, ``[5]`` E2_REG
   * - ``0x004 + 0x40 × p``
     - ``K1K2``
     - RW
     - 0x0
     - ``[7:0]`` K1, ``[15:8]`` K2
   * - ``0x008 + 0x40 × p``
     - ``S1Z0``
     - RW
     - 0xCC00
     - ``[7:0]`` S1, ``[15:8]`` Z0
   * - ``0x00C + 0x40 × p``
     - ``USER``
     - RW
     - 0x0
     - ``[7:0]`` E1, ``[15:8]`` F1, ``[23:16]`` E2
   * - ``0x010 + 0x40 × p``
     - ``DCC_IDLE``
     - RW
     - 0x7E7E
     - ``[7:0]`` section DCC idle byte, ``[15:8]`` line DCC idle byte
   * - ``0x014 + 0x40 × p``
     - ``STATUS``
     - RO
     - 0x6
     - ``[0]`` RDI-L sent, ``[1]`` section DCC buffer empty, ``[2]`` line DCC
       buffer empty
   * - ``0x020 + 0x40 × p`` + 4w
     - ``J0_w`` (w = 0 to 3)
     - RW
     - 0x0
     - J0 bytes ``4w`` to ``4w + 3``, lowest byte in ``[7:0]``
   * - ``0x1000 + 4 × slot``
     - ``SLOT_CFG``
     - RW
     - 0x020A0100
     - ``[1:0]`` MODE, ``[2]`` TRACE_64, ``[15:8]`` C2, ``[25:16]`` POINTER

``p`` is 0 to 3. A ``SLOT_CFG`` write whose POINTER is above 782 changes nothing
and is acknowledged with ``err`` = 1. MODE and POINTER take effect at the slot's
next frame boundary, C2 at once and TRACE_64 at the next J1 prefetch. A read
returns the written value. A member uses MODE and POINTER of its group head.

Register region 13
------------------

Region 13 is the transmit J1 trace RAM, 768 slots of 64 bytes. Byte ``b`` of
slot ``s`` is at offset ``64 × s + b``, four bytes to a word with the lowest
offset in bits ``[7:0]``. Offsets from 0xC000 up are reserved. A 16-byte trace
uses bytes 0 to 15 of its slot. Accesses are acknowledged within 4 cycles
outside the reset sweep, and within 21 cycles for the first write to a slot
after reset.

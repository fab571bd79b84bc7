Pointer generation (aoh_ptrgen)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

aoh_ptrgen owns the transmit frame timing and turns the contents of the elastic
stores into a complete STS-1 for every slot. It reads each slot's store at the
SPE positions of the transmit frame, writes H1, H2 and H3, and decides pointer
justifications from the fill of each group's head. Members of a concatenated
group follow their head. The transport overhead bytes other than H1, H2 and H3
are sent as zero, and the transmit overhead unit fills them.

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
     - Transmit copy of the port configuration: ``mode``, ``ctype`` and
       ``restart``.
   * - ``regs``
     - ``slave``
     - Region 11, the registers below.
   * - ``es``
     - ``gen``
     - Read port of the elastic stores (es section).
   * - ``ca``
     - ``ais_snk``
     - AIS consequent action per slot (``ca[lane][round].ais``) and
       ``rx_lost`` per port, from the alarm unit.
   * - ``hold``
     - ``snk``
     - Spacing restarts from the cross-connect. Slot (``l``,
       ``hold.round``) restarts for every lane ``l`` with ``hold.slot[l]``
       high (`Spacing after a repaired NDF`_).
   * - ``out``
     - ``src``
     - Transmit stream to the cross-connect.

Transmit timing
^^^^^^^^^^^^^^^

The frame position counts from the end of the transmit reset and runs freely:
round 0 to 47, then column 0 to 89, then row 0 to 8. Every port shares it. Each
word on ``out`` carries its position in ``out.tt``, and ``out.tt.fs`` is high at
row 0, column 0, round 0. Lane ``l`` of a word carries slot ``(l, round)``. The
first frame start is on ``out`` four cycles after the reset is released, and
``out.tt`` counts on without a step from the cycle after the reset.

Output bytes
^^^^^^^^^^^^

An SPE position is any position in columns 3 to 89, except the positive stuff
byte (row 3, column 3) in a frame with an increment, plus H3 (row 3, column 2)
in a frame with a decrement. The slot's store is read at every SPE position and
at no other. ``out.spe`` is 1 on SPE positions and ``out.j1`` copies the mark
read with the byte, so consecutive marks of a slot are always 783 SPE bytes
apart.

A decrement from pointer 0 puts the J1 on the H3 byte of the decrement frame.
The next J1 follows at offset 782 before the next H1, so that pointer frame
holds two marks, and the next frame sends pointer 782. In the same way an
increment from pointer 782 moves the J1 to offset 0 of the next pointer frame,
which then holds no mark. Note that the B3 byte of an SPE that starts on H3 is
at offset 86 in the same row as its J1.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Position
     - Byte
   * - H1 (row 3, col 0)
     - Head: ``NDF[3:0]``, ``SS`` = ``10``, pointer bits 9 and 8. Member:
       ``0x9B`` (concatenation indicator ``1001 10 11``).
   * - H2 (row 3, col 1)
     - Head: pointer bits 7 to 0. Member: ``0xFF``.
   * - H3 (row 3, col 2)
     - Store byte in a decrement frame, else ``0x00``.
   * - Stuff byte (row 3, col 3)
     - ``0x00`` in an increment frame, else a store byte.
   * - Other columns 0 to 2
     - ``0x00``.
   * - Columns 3 to 89
     - Store byte.

``NDF`` is ``1001`` when the frame announces a new pointer and ``0110``
otherwise. In an increment frame the I bits (pointer bits 9, 7, 5, 3 and 1) are
inverted, and in a decrement frame the D bits (8, 6, 4, 2 and 0).
``out.mark`` is 1 on the head's H1 in an increment frame and on the head's H2
in a decrement frame, and 0 everywhere else. ``out.src_change`` is always 0.

Pointer offsets
^^^^^^^^^^^^^^^

Offset 0 is row 3, column 3, and the offset of row ``r``, column ``c`` (``c`` of
3 or more) is ``((r + 6) mod 9) × 87 + c - 3``. A pointer frame of a slot runs
from its H1 to its next H1. The offset at which a slot reads its ``j1`` mark in
a pointer frame is recorded. An H3 byte read in a decrement frame has offset
782. If a pointer frame holds more than one mark, the last one counts.

Head decisions
^^^^^^^^^^^^^^

Each head decides once per frame, at its H1, and the decision holds for the
whole group. The decision uses the fill of the head's own store three cycles
before the head's H1 byte is on ``out``, the AIS request two cycles before it,
the offset recorded in the pointer frame that has just ended, and the expected
offset. The expected offset is the pointer of that frame, plus 1 after an
increment or minus 1 after a decrement, modulo 783. The first rule that applies
is taken.

.. list-table::
   :header-rows: 1
   :widths: 6 30 64

   * - Step
     - Condition
     - Decision
   * - 1
     - AIS: ``ca[lane][round].ais`` of the head or ``rx_lost`` of its port
       (AIS-P below).
     - H1H2 all ones. No justification.
   * - 2
     - The group was in AIS in the previous frame, or a recentering was
       requested (below).
     - Recenter the group. H1H2 stay as in the previous frame (all ones after
       AIS, else the old pointer without NDF).
   * - 3
     - The group recentered and has not yet found a mark.
     - If a mark was recorded, send it as the new pointer with NDF. Otherwise
       repeat step 2's H1H2 without recentering.
   * - 4
     - A mark was recorded at another offset than expected.
     - Send the recorded offset as the new pointer with NDF.
   * - 5
     - Fill at least ``DEC_LEVEL`` and spacing allows.
     - Decrement.
   * - 6
     - Fill at most ``INC_LEVEL`` and spacing allows.
     - Increment.
   * - 7
     - None of the above.
     - Send the expected offset.

The spacing allows a justification when at least ``MIN_SPACING`` frames have
passed since the last frame with a justification, an NDF, AIS, a recentering
or a spacing restart (`Spacing after a repaired NDF`_). With the default of 3,
adjustments can come in frames ``F`` and ``F + 4``. An NDF is never held back by
the spacing.

A mark that moves (step 4) is announced in the frame after the one in which it
was read, because the frame's H1 has already been sent when the mark is read.
This one-frame lag applies to every pointer change that comes from the receive
side.

A recentering is requested by a slip of the head, by a member slip that
qualifies (Members below), by ``cfg.restart`` of the group's port, and by reset.
It is carried out at the next H1 of the head. At their H2 every slot of the
group sends ``center`` with ``delta`` = 0 to the stores, so the group is
recentered within one transmit column. A request that comes while the group
waits for its mark (step 3) recenters it again. AIS-P ends one frame after the
alarm unit clears it, and the frame after that carries a new pointer with NDF.
After a transmit reset every group is in AIS for its first frame.

Every slot polls its store at its H1. The poll carries ``quiet`` when the
group's H1H2 were all ones in the previous frame, or when the slot's AIS request
is present four cycles before its H1 byte is on ``out``. Slips while AIS-P is in
force are thus neither counted nor acted on.

Spacing after a repaired NDF
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The transmit overhead unit sends a head's H1H2 with NDF when the head changes
source or mode (txoh section, "Pointer repair"). A far end accepts no increment
or decrement within 3 frames after it accepted a new offset, so the spacing of
the source slot then restarts as if the source had justified in that frame.
The rule at the line output is as follows. An output head that is a through slot and sends NDF in
frame ``F``, whichever unit made the NDF, sends no increment or decrement in
frames ``F + 1`` to ``F + s``, where ``s`` is ``MIN_SPACING`` (3 or more). The
first justification can come in frame ``F + s + 1``.

The restart acts on the source slot, so every output head fed by that source is
held off, including those that sent no NDF. The source slot is the one that the
output head's active map entry names for row 3 of frame ``F`` (xc section,
"NDF reports"), which must be the head of its source group. A restart of a
member slot has no effect. In ``BUILD=noxc`` output slot ``n`` is fed by
slot ``n``. A justification that the source decided for frame ``F`` itself is
folded into the NDF pointer by the pointer repair, and other output heads of
the same source carry it as usual.

Each restart of frame ``F`` is written into the spacing table between row 3,
column 1 and row 3, column 20 of frame ``F`` (``out.tt`` positions). This is
after every head decision of frame ``F``, the last of which is made at row 3,
column 0, round 45, and at least 37,900 cycles before the first decision of
frame ``F + 1``. If a
restart and a decision of the same slot fall in one cycle, the restart wins.

Members
^^^^^^^

A member copies its head's decision at its own H1, which comes later in the same
column or in the same cycle in a higher lane. At that H1 it also compares the
offset of its own SPE-start mark in the pointer frame that has just ended with
the head's. If both were recorded, the head is not recentering, and the
difference ``d`` (member minus head, taken modulo 783 into -391 to 391) is 1
to 4 in size, the member sends ``adjust`` with ``delta`` = ``d`` at its H2. The
member then reads its mark in the same column as its head.

A member slip is judged by the member's own SPE-start marks, so a member that
carries no marks (LOP-C or AIS-C upstream, before the alarm unit raises AIS-P
for the group) cannot disturb its group.

* A slip reported at the member's H1, when the member read its mark in the
  pointer frame that has just ended and in the one before it, is held for one
  frame. If the member reads its mark again in the next pointer frame, the
  group is recentered at the head's following H1.
* Any other member slip recenters that member alone at its H2, with ``delta``
  = 8 minus the fill that its head sampled for this frame's decision (7 when
  that fill is 0). The member then reads within a byte or two of its head's
  column, and the realignment above corrects the rest once its marks return.

Every reported member slip is counted and sets the member's ``SLIP`` bit.

AIS-P
^^^^^

A byte at an SPE position, H3 or the stuff byte is forced to ``0xFF`` when
``ca[lane][round].ais`` of its slot or ``rx_lost`` of its port was 1 in the
cycle before the byte is on ``out``,
or when the group's H1H2 of this frame are all ones. H1 and H2 of head and
members are ``0xFF`` in a frame decided as AIS at the head's H1. ``out.ais`` is
1 on every forced byte. A record that arrives less than the output latency
before a slot's H1 therefore forces its bytes at once and its H1H2 from the next
frame.

After a receive reset, AIS-P comes from the alarm unit alone. ``rx_lost`` is
high from the cycle before the stores are held in reset, and the alarm unit then
reports every slot in LOP-P until its pointer is valid again (alarm section).
Every head therefore sends all-ones H1H2 at one H1 at least and then recenters
with NDF like any other end of AIS-P.

Registers
^^^^^^^^^

Region 11 holds three settings and one table of 768 words at ``BASE + 4 ×
slot``. The settings answer in 2 cycles. A read of ``PJC`` waits for the cycle
in which the slot passes the decision stage and answers within 50 cycles. An
increment or decrement that is counted in the same cycle as the read goes into
the next read.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 10 52

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - ``0x0000``
     - ``INC_LEVEL``
     - RW
     - 5
     - ``[4:0]`` Increment when the head's fill is at most this value.
   * - ``0x0004``
     - ``DEC_LEVEL``
     - RW
     - 11
     - ``[4:0]`` Decrement when the head's fill is at least this value.
   * - ``0x0008``
     - ``MIN_SPACING``
     - RW
     - 3
     - ``[3:0]`` Frames without adjustment between two adjustments, and
       after an NDF. Values below 3 act as 3.
   * - ``0x1000``
     - ``PJC``
     - RC
     - 0
     - ``[15:0]`` increments and ``[31:16]`` decrements generated for the slot.
       Each half is 16 bits and saturates. Only heads count.

The defaults keep the sampled fill between about 2 and 14 at ±200 ppm. The fill
seen at one H1 moves by up to 3 as the receive and transmit frame phases drift,
because both sides pause for the three overhead columns.

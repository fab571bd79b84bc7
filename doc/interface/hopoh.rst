Path overhead (aoh_hopoh)
~~~~~~~~~~~~~~~~~~~~~~~~~

aoh_hopoh terminates the high-order path overhead of every group head in the
receive domain. It takes the stream of the pointer interpreter, computes B3 over
every SPE, evaluates C2, G1 and H4 of each head, checks the J1 trace against an
expected trace in RAM, and sends one record per head and SPE to the alarm unit.
It works for any mix of STS-1 and STS-Nc groups in the concatenation map. The
unit only reads the stream, so it adds no latency to the drop path.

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
     - Region 5, the registers below.
   * - ``exp_trace``
     - ``slave``
     - Region 6, the expected J1 traces.
   * - ``acc_trace``
     - ``slave``
     - Region 7, the accepted J1 traces.
   * - ``in``
     - ``snk``
     - Receive stream from the pointer interpreter. The unit uses ``data``,
       ``qt``, ``hold``, ``spe``, ``j1`` and ``poh``.
   * - ``evt``
     - ``src``
     - Path records, one lane each cycle: ``valid``, ``round`` and ``evt``
       (``poh_evt_t``).
   * - ``h4``
     - ``src`` (``aoh_h4_if``)
     - H4 phase for the low-order processor. ``valid`` and ``round`` are those
       of ``evt`` in the same cycle, ``phase`` is ``H4[1:0]`` of the record's
       SPE and ``lom`` is the record's LOM.

Stream marks
^^^^^^^^^^^^

The unit relies on three per-lane marks of the input stream. ``spe`` is high on
every SPE byte of a slot, POH included. ``j1`` is high on the J1 byte of a head
and on the first SPE byte of every member. ``poh`` is high on the nine POH column
bytes of a head, in the order J1, B3, C2, G1, F2, H4, Z3, K3, N1, normally one
per row. The first of them coincides with ``j1``.

A POH byte is identified by its place in the SPE, not by its row. The byte
marked ``j1`` is byte 0, and every later ``poh`` mark of the slot is the next
byte, up to N1 (byte 8). Marks after byte 8 are ignored until the next ``j1``.
A justification therefore changes no number, although it moves POH bytes to
other rows. After an increment from an offset with ``P mod 87`` = 86, row 3
carries no POH byte and the rest of the SPE comes one row later. After a
decrement from an offset with ``P mod 87`` = 0, row 3 carries two POH bytes, one
in H3 and one in column 89. A J1 carried in H3 after a decrement from pointer 0
is byte 0, and the B3 byte that follows it in row 3 is byte 1.

Marks that arrive while ``hold`` is asserted are counted too, because the
marks go on at the held offset, but their bytes are not processed. A head
processes no POH byte until it has seen its first J1 after reset or restart.
The persistence counts below are in frames, and each frame is one C2, G1 or H4
byte of the head.

B3
^^

Every slot keeps a running BIP-8 of its SPE bytes. The byte marked ``j1`` closes
the previous SPE of the slot and starts the next one with its own value, so the
parity covers every byte from one mark to the byte before the next. When a slot
closes its SPE, its parity is folded into the parity of its group. The head
starts the group value, and every member XORs its parity into it. Members that
close in the same cycle in other lanes (STS-192c and STS-768c) are combined in
that cycle. When the B3 byte of the head arrives, the number of bits that differ
between the group value and B3 (0 to 8) is the B3 count of this SPE.

A group value is only compared when the head and every member saw the whole of
the previous SPE. A slot's SPE is complete when it was started by a mark after
reset or restart and none of its bytes, the starting mark included, arrived
while ``hold`` was asserted for its quarter or lacked its mark. The head starts
the group value with the completeness of its own SPE, and every member that
closes ANDs its own into it.

A slot whose group is not marked (a head in LOP or AIS, a member in LOP-C or
AIS-C) carries no marks and closes no SPE. The unit treats a byte in columns 3
to 89 with ``spe`` at 0 as a missing mark, except the byte in row 3, column 3,
which can be the stuff byte of an increment. A missing mark makes the slot's SPE
in progress incomplete and also marks the current value of its group as not to
be compared, because that slot will not add its parity. The head's next mark
starts a new group value. Because the marks of a slot stop and resume at an H3
byte, the following B3 bytes give a count of 0:

* the B3 byte that checks an SPE which any slot of the group missed in part or
  in whole, including the SPE in which its marks came back,
* the B3 byte of the SPE during which any slot of the group lost its marks,
  when the loss comes before that B3 byte.

C2 and the signal label
^^^^^^^^^^^^^^^^^^^^^^^

A C2 value is accepted when it has been received in 5 consecutive frames. Until
the first value is accepted after reset or restart, ``C2_VALID`` is 0 and none
of the label defects is raised. The defects follow from the accepted value ``A``,
the slot's expected label ``E`` (``EXP_C2``) and the port's standard.

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - Defect
     - Standard
     - Raised when
   * - UNEQ
     - both
     - ``A`` = ``0x00``.
   * - VC-AIS
     - SDH
     - ``A`` = ``0xFF``.
   * - PDI
     - SONET
     - ``A`` is ``0xE1`` to ``0xFC``.
   * - PLM
     - both
     - ``A`` does not match ``E`` and none of the defects above is raised.

``A`` matches ``E`` when they are equal, when ``E`` is ``0x01`` (equipped, non
specific) and ``A`` is not ``0x00``, or when ``A`` is ``0x01`` and ``E`` is not
``0x00``. PLM is evaluated against the current ``EXP_C2``, so a write to it takes
effect in the next record.

UNEQ uses the acceptance rule, which makes it robust to error bursts as the ETSI
rule (EN 300 417-1-1) asks. A burst of errors gives C2 values that change from
frame to frame, so no value is received 5 times in a row and the accepted label
stays. UNEQ is therefore neither raised nor cleared by a burst. It is raised on
the fifth consecutive frame with C2 = ``0x00`` and cleared on the fifth
consecutive frame with the same non-zero value.

G1
^^

G1 bits 1 to 4 (``G1[7:4]``) carry REI-P. Values 0 to 8 are counted as that
number of errors, and values 9 to 15 count 0.

RDI-P is G1 bit 5 (``G1[3]``). The RDI state changes when bit 5 has differed from
it in 5 consecutive frames on an SDH port and 10 on a SONET port.

On SONET ports, G1 bits 5 to 7 (``G1[3:1]``) are taken as the enhanced RDI code.
A code is accepted when it has been received in 10 consecutive frames, and the
record carries the accepted code. On SDH ports the ERDI code is reported as
``000``. The code values are those of GR-253, and the alarm unit interprets
them.

H4 and LOM
^^^^^^^^^^

H4 bits 7 and 8 (``H4[1:0]``) give the phase of the VT and TU multiframe, which is
reported in ``H4_PHASE``. A frame is in sequence when its phase is the previous
frame's phase plus one, modulo 4. LOM is declared after 8 consecutive frames out
of sequence and cleared after 2 consecutive frames in sequence, following the
multiframe alignment of G.783 and the LOM definition of GR-253. A single errored
H4 puts two frames out of sequence, so it never declares LOM.

J1 trace
^^^^^^^^

Each head's J1 byte is put in the queue of its lane. The 16 lane queues feed one
trace engine that handles one byte per cycle, taking the lanes in turn. A slot
has at most one byte waiting, so each queue holds at most 48 entries and cannot
overflow. If a slot's next J1 arrives while its previous byte still waits, the
newer byte replaces the older one.

The format is chosen per slot by ``TRACE_16`` in ``SLOT_CFG``. A J1 byte is
queued with the ``TRACE_16`` and ``TIM_EN`` of its slot at the time the byte
arrives, and the engine applies those to it.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Format
     - Alignment
   * - 16 bytes
     - A byte with bit 7 set is byte 0 of a message, and every other byte has
       bit 7 clear. Byte 0 carries the CRC-7 of G.707. The CRC byte is compared
       with the expected trace like every other byte and is not checked
       separately.
   * - 64 bytes
     - The message ends with CR (``0x0D``) and LF (``0x0A``) in bytes 62 and 63.
       An LF that follows a CR ends a message.

Between alignments every byte takes the next position, and the position wraps
to 0 after the last one (15 or 63). After reset or restart a slot is unaligned
until its first byte with bit 7 set (16-byte format) or its first CR and LF
(64-byte format). A message is complete when it was aligned at its first byte and
reached its last position with no new alignment in between. A 64-byte message
whose last two bytes are not CR and LF is still complete, and it differs from
the expected trace. An alignment at an unexpected
position drops the message in progress and starts a new one. Every received byte
is written at its position to the accepted trace RAM.

Each complete message is compared byte for byte with the expected trace of the
slot (bytes 0 to 15 or 0 to 63 of the slot in region 6). When ``TIM_EN`` is set,
TIM is declared after 3 consecutive complete messages that differ from the
expected trace and cleared after 3 consecutive complete messages that equal it.
When ``TIM_EN`` is clear, TIM is 0. Messages that are not complete change
neither TIM nor ``TRACE_STABLE``.

The first complete message after reset or restart is only stored, because the
old contents of the accepted trace RAM are unknown. After that,
``TRACE_STABLE`` is set when two consecutive complete messages are each
identical, byte for byte, to the contents of the RAM that they overwrite, which
means that 3 identical messages were received in a row. A complete message that
differs clears it. While it is set, the accepted trace RAM holds the accepted
message.

Records
^^^^^^^

A head sends its record in the cycle after its H4 byte has been processed,
which is 3 cycles after the H4 byte is on ``in``. The record is placed on
``evt`` in the head's own lane with ``round`` set to the head's round. Members
send nothing.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Field
     - Value
   * - ``uneq``, ``plm``, ``pdi``, ``vc_ais``
     - Label defects from the accepted C2 and the current ``EXP_C2``.
   * - ``tim``
     - TIM of the slot.
   * - ``rdi``, ``erdi``, ``lom``
     - Current RDI state, accepted ERDI code and LOM.
   * - ``b3_errors``
     - B3 count of this SPE (0 to 8).
   * - ``rei``
     - REI-P count of this SPE (0 to 8).

Both counts start at 0 with every J1 mark of the head, held or not, and return
to 0 once a record has sent them. A record whose B3 or G1 byte arrived in hold
or was never seen therefore carries 0 for it, never a count of an earlier SPE.

Slot tables
^^^^^^^^^^^

Each lane keeps the state of its 48 slots in one table of 48 entries with one
read and one write port. An entry holds the slot's ``SLOT_CFG``, both counters,
the path status, the POH persistence counts, the flag of its first J1, the
place of its next POH byte and the running B3 parity of its SPE, 138 bits in
all. The lane reads the entry of a slot in the cycle before the slot's byte is
processed, updates it with the byte, adds the B3 and REI-P counts in the cycle
after, and writes the entry back. A slot returns only every 48 cycles, so the entry is written long before
it is read again.

The state below does not follow the lane's own round and is kept in flops.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - State
     - Reason
   * - B3 group parity and its valid bit, per head
     - Every member folds its parity into the entry of its head, in the cycles
       after the head and, for STS-192c and STS-768c, from other lanes.
   * - J1 queues
     - A queue holds the bytes that wait for the trace engine, one per slot,
       with the ``TRACE_16`` and ``TIM_EN`` of the slot.
   * - TIM, ``TRACE_STABLE`` and the started flag of the trace state, per slot
     - The trace engine takes one byte a cycle from any lane, in the order of
       the queues.

A table cannot be reset, so after reset the unit writes the reset values into
every entry in a sweep (``SLOT_CFG`` at ``0x001``, everything else at 0). The
sweep takes the 48 cycles that start with the first cycle in which ``rst_n``
is high, and a reset during the sweep starts it again. The bytes on ``in`` in
these 48 cycles are processed as if ``hold`` were asserted. Region 5 serves no
access while the sweep runs, as described under registers.

Hold and restart
^^^^^^^^^^^^^^^^

While ``hold`` is asserted for a quarter, its lanes send no records, count
nothing and change no defect state. POH bytes and J1 bytes arriving then are
ignored by the POH and trace processing, and the B3 accumulation of every slot
that is visited is marked incomplete. A J1 or SPE-start mark during hold still
closes the previous SPE of its slot for B3, so the B3 byte that follows the hold
is compared only when that SPE was complete. The ``poh`` and ``j1`` marks of
held bytes still number the POH bytes and start the record counts, as described
under Stream marks and Records.

A pulse of ``cfg.restart`` for a port clears the POH state of all its slots, as
reset does: the place of the next POH byte, the B3 and group validity, the
accepted C2, RDI, ERDI, LOM, TIM and the trace alignment. Counters and
``SLOT_CFG`` keep their values. The group validity, TIM, ``TRACE_STABLE`` and
the trace alignment are kept in flops and cleared at once. The rest is cleared by a pass of 48 cycles over the
tables of the port's lanes, which reads every entry, clears the fields above in
it, processes the slot's byte as usual and writes the entry back. The pass
covers the bytes on ``in`` from the cycle before the pulse to the 46th cycle
after it. A register access requested from the cycle after the pulse on sees
the restarted slot. If the stream timing takes a new alignment during the pass,
the pass runs again for 48 cycles from the first byte of the new timing, so
every slot is still cleared.

Registers
^^^^^^^^^

Region 5 holds four tables of 768 words at ``BASE + 4 × slot``. Offsets above
slot 767 in a table read as zero.

A read of any table and a write of ``SLOT_CFG`` are served by the slot's lane
at the slot's turn, which is the first byte of the slot on ``in`` from two
cycles before the request on. A read returns the slot's state after that byte,
including a count added for it, and a clear or a write takes effect after it.
The answer comes 5 cycles after that byte, which is 3 to 50 cycles after the
request. Other accesses (offsets above slot 767, unused offsets, writes to the
read-only tables) are answered 2 cycles after the request.

When a counter read meets the update of its counter, because the slot's turn is
the B3 or G1 byte of an SPE, the read returns the count with that SPE added and
the counter starts again from zero, so no count is lost. A read of
``SLOT_STATUS`` at the turn of a C2, G1 or H4 byte shows the state after that
byte. A ``SLOT_CFG`` write applies to the records and J1 bytes of the slot that
come after the answer.

No access is served during the sweep after reset. A request that arrives during
the sweep waits, and is served as if it had been made in the last cycle of the
sweep. A turn is skipped when a later byte of the same slot follows within two
cycles, which only happens at a new alignment of the stream timing, and the
access then waits for the next turn.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 12 50

   * - Base
     - Name
     - Access
     - Reset
     - Description
   * - ``0x1000``
     - ``SLOT_CFG``
     - RW
     - ``0x001``
     - Per-slot configuration, fields below.
   * - ``0x2000``
     - ``SLOT_STATUS``
     - RO
     - ``0``
     - Per-slot path state, fields below.
   * - ``0x3000``
     - ``B3_COUNT``
     - RC
     - ``0``
     - B3 violations of the slot's group, summed over SPEs.
   * - ``0x4000``
     - ``REI_COUNT``
     - RC
     - ``0``
     - REI-P count of the slot's group, summed over SPEs.

Counters belong to heads and stay at zero for members. They are 32 bits,
saturate at ``0xFFFFFFFF`` and clear when read. The B3 count of an SPE is added
to ``B3_COUNT`` when the head's B3 byte is processed, and the REI-P count is
added to ``REI_COUNT`` when its G1 byte is processed. Both are added before the
record of the SPE is sent after the H4 byte, so a read that falls between the B3
byte and the record already includes that SPE.

.. list-table:: ``SLOT_CFG`` fields
   :header-rows: 1
   :widths: 12 18 12 58

   * - Bits
     - Field
     - Reset
     - Description
   * - ``[7:0]``
     - ``EXP_C2``
     - ``0x01``
     - Expected signal label.
   * - ``[8]``
     - ``TRACE_16``
     - 0
     - 1 for the 16-byte J1 format, 0 for the 64-byte format.
   * - ``[9]``
     - ``TIM_EN``
     - 0
     - Enables TIM.

.. list-table:: ``SLOT_STATUS`` fields
   :header-rows: 1
   :widths: 12 18 70

   * - Bits
     - Field
     - Description
   * - ``[7:0]``
     - ``ACC_C2``
     - Accepted C2 value.
   * - ``[8]``
     - ``C2_VALID``
     - A C2 value has been accepted.
   * - ``[9]``
     - ``UNEQ``
     - Unequipped.
   * - ``[10]``
     - ``PLM``
     - Payload label mismatch.
   * - ``[11]``
     - ``PDI``
     - Payload defect indication (SONET).
   * - ``[12]``
     - ``VC_AIS``
     - VC-AIS label (SDH).
   * - ``[13]``
     - ``TIM``
     - Trace identifier mismatch.
   * - ``[14]``
     - ``RDI``
     - RDI-P state.
   * - ``[17:15]``
     - ``ERDI``
     - Accepted ERDI-P code (SONET).
   * - ``[18]``
     - ``LOM``
     - Loss of multiframe.
   * - ``[20:19]``
     - ``H4_PHASE``
     - Phase of the last H4 byte.
   * - ``[21]``
     - ``TRACE_STABLE``
     - The last 3 complete J1 messages were identical.

Trace RAM windows
^^^^^^^^^^^^^^^^^

Regions 6 and 7 hold slot ``s``, byte ``b`` at offset ``64 × s + b``, four bytes
to a word, little-endian within the word. Offsets from ``0xC000`` up read as
zero. Region 6 is read and write, and you
must write a slot's expected trace before you set its ``TIM_EN``. Region 7 is
read only and ignores writes. The RAMs are not cleared by reset, so the windows
do not wait for the sweep after reset. An access to either window answers within
6 cycles, and the trace engine pauses for it.

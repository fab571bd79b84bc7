High-order pointer interpreter (aoh_hoptr)
==========================================

The pointer interpreter reads the H1 and H2 bytes of all 768 STS-1 time slots,
runs one pointer state machine per slot and marks the SPE bytes, the J1 byte
and the POH column of every slot on the receive stream. It sits between the
line overhead unit and the path overhead unit in the receive clock domain and
uses register region 4.

Each of the 16 lanes has its own pipeline with a table of 48 entries, one for
each round. The H1 byte of a slot (row 3, column 0) is held in the table until
the H2 byte of the same slot arrives 48 cycles later (row 3, column 1). The
slot's state is read, updated and written back in that cycle, once per frame.
Every slot then applies the result of its group from its H3 byte (row 3,
column 2) on, so a member never needs the decision of its head in the same
cycle.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Description
   * - ``clk``
     - input
     - Receive clock (``rx_clk``)
   * - ``rst_n``
     - input
     - Synchronous reset, active low
   * - ``cfg``
     - ``aoh_cfg_if.snk``
     - Line mode, vote rule per port, concatenation map, restart per port
   * - ``regs``
     - ``aoh_reg_if.slave``
     - Register region 4
   * - ``in``
     - ``aoh_rx_stream_if.snk``
     - Receive stream from the line overhead unit
   * - ``out``
     - ``aoh_rx_stream_if.src``
     - Receive stream with SPE, J1 and POH marks
   * - ``evt``
     - ``aoh_ptr_evt_if.src``
     - One pointer record per slot and frame

Stream timing
-------------

The output stream is the input stream delayed by 3 cycles. ``data``, ``qt``
and ``hold`` pass unchanged. ``spe``, ``j1`` and ``poh`` are driven by this
unit, and ``v5`` is 0.

The pointer record of a slot is presented on ``evt`` in the cycle in which the
slot's H2 byte leaves on ``out``. In that cycle ``evt.valid[l]`` is 1 and
``evt.round[l]`` holds the round, so the slot is 16 * round + l. This happens
once per frame for every slot, including frames in which the quarter is held.

Slot tables
-----------

Each lane keeps the per-slot state of its own rounds in one RAM of 48 words with
one read and one write port (``aoh_ram_1r1w``). A word holds the H1 byte of the
slot, a flag that the H1 byte was taken after the last reset, the pointer state
with the ``ones`` flag, and the two 32-bit PJE counters. The lane reads the word
of a slot in the cycle in which a byte of the slot arrives on ``in`` and writes
it back two cycles later. That cycle is called the slot's turn, and it is the
cycle before the one in which the byte leaves on ``out``. A round recurs only
every 48 cycles, so a word is never read again before its write-back and no
bypass is needed. If the frame position jumps (a framer that finds a new
alignment), a turn whose round was also seen in one of the two cycles before is
skipped. It does nothing, and a register read waits for the next turn.

The marking state of each slot (group marks, J1 position and the adjustment of
the frame, 15 bits) stays in flops. A member copies the marking state of its
head in its H3 column, and the head can sit in another round of the lane or,
for STS-192c and STS-768c, in round 0 of another lane. These reads do not
follow the lane's own round, so they cannot share the RAM's one read port.

Pointer word
------------

H1 and H2 form a 16-bit word. H1 bits 7 to 4 are the NDF field, H1 bits 3 and 2
are the SS bits and are ignored, and H1 bits 1 and 0 with H2 form the 10-bit
offset. In the offset, bits 9, 7, 5, 3 and 1 are the I bits and bits 8, 6, 4, 2
and 0 are the D bits.

The NDF field is voted 3 of 4. It is enabled when at least 3 of its bits match
1001 and disabled when at least 3 match 0110. Any other value is neither. An
offset is in range when it is at most 782.

Every NDF word that a transmitter sends has at least three zero bits, two in
the NDF field and one in any offset up to 782. The third zero bit is required
so that an all-ones word with two bit errors (one in the NDF field and one in
offset bit 9 or 8) is never taken for an NDF enable.

Each frame of a head is classified as follows, checked in this order.

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - AIS indication
     - H1H2 is all ones
   * - NDF enable
     - NDF enabled, offset in range and at least three zero bits in H1H2
   * - Normal pointer
     - NDF disabled and offset equal to the active offset (only in NORM)
   * - Increment or decrement
     - NDF disabled and the I/D vote below holds (only in NORM and outside the
       spacing of 3 frames below)
   * - New pointer
     - NDF disabled and offset in range, otherwise
   * - Invalid
     - Anything else

Increment and decrement voting
------------------------------

The received offset is compared with the active offset bit by bit. The rule is
chosen per port by ``cfg.vote_8of10``.

With ``vote_8of10`` set (the SONET default) an increment is indicated when at
least 8 of the 10 bits agree with the pattern of inverted I bits and unchanged
D bits. A decrement is indicated when at least 8 of the 10 bits agree with
inverted D bits and unchanged I bits.

With ``vote_8of10`` clear (the SDH default) an increment is indicated when at
least 3 of the 5 I bits are inverted and at most 2 of the 5 D bits are
inverted. A decrement is indicated when at least 3 of the 5 D bits are inverted
and at most 2 of the 5 I bits are inverted.

Head state machine
------------------

A head is in one of three states, NORM, AIS or LOP, which follow G.783
Annex C and GR-253. The active offset changes as follows:

* An increment or decrement indication in NORM is accepted when no increment,
  decrement or new offset was accepted in the previous 3 frames. The active
  offset becomes offset + 1 (782 wraps to 0) or offset - 1 (0 wraps to 782).
  A word that votes as an increment or decrement inside this spacing is a new
  pointer, as in G.783. It counts as invalid, but three equal ones in
  consecutive frames are accepted, so an offset that votes as an adjustment
  against both the old offset and its neighbour is still taken.
* An NDF enable is accepted at once in NORM and AIS. The received offset
  becomes active and the state becomes NORM.
* A new pointer counts as invalid, but the third new pointer in consecutive
  frames with the same offset is accepted in every state, and it ends the run
  of invalid pointers. The offset becomes active and the state becomes NORM.

An accepted new offset, whether by NDF enable or by three equal new pointers,
also starts the spacing of 3 frames. The state changes as follows:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - NORM or LOP
     - AIS
     - AIS indication in 3 consecutive frames
   * - NORM or AIS
     - LOP
     - Invalid pointer in 8 consecutive frames
   * - NORM
     - LOP
     - NDF enable in 8 consecutive frames (the eighth is not accepted)
   * - NORM or AIS
     - LOP
     - The LOP window below expires
   * - AIS
     - NORM
     - NDF enable, or the third equal new pointer
   * - LOP
     - NORM
     - The third equal new pointer

When a frame meets a condition for LOP, LOP is entered and nothing is accepted
in that frame. Every counter of consecutive frames is cleared by a frame that
does not continue it, and all of them are cleared when the state changes. An NDF
enable received in LOP is ignored and breaks the runs of new pointers.

LOP window
----------

The Telcordia rule of the SDH/SONET overhead comparison of the reference
documents declares LOP when an 8-frame window holds neither 3 consecutive
normal nor 3 consecutive AIS pointers. For this window a frame counts with a
tolerant classification:

* normal, when its NDF field is disabled by the 3-of-4 vote and its H1H2 has at
  least two zero bits;
* AIS, when its H1H2 has at most one zero bit;
* neither, otherwise.

Note that there is no offset test in this classification. A persistent
out-of-range offset is caught by the rule of 8 invalid pointers instead.

The window counts frames since it started, and runs are counted from the start
of the window. When a frame completes a run of 3 normal or 3 AIS frames, the
window restarts. When the eighth frame of a window completes no such run, the
window expires and restarts. Alternating AIS and normal pointers therefore give
LOP in the eighth frame of the window. The window starts after reset and
restart and runs in every state, and a change of state does not restart it. It
takes effect only in NORM and AIS.

Concatenation
-------------

The role of a slot comes from ``cfg.ctype`` of its STS-3 position, with the head
given by ``head_round`` and ``head_lane`` of the shared package. Every STS-1
slot and the first slot in time of every STS-3c, STS-12c, STS-48c, STS-192c and
STS-768c is a head. All other slots are members. Any mix of group types can be
configured. The map is read in every cycle, so a port's map must be changed
together with ``cfg.restart`` of that port. The state of a slot that changes
role is not converted.

A member runs the concatenation indicator state machine with the states CONC,
AIS-C and LOP-C. Its frames are classified as follows:

.. list-table::
   :header-rows: 1

   * - Class
     - Condition
   * - AIS indication
     - H1H2 is all ones
   * - Concatenation indicator
     - NDF enabled and offset bits all ones (1001 SS 1111111111)
   * - Invalid
     - Anything else

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Condition
   * - CONC or LOP-C
     - AIS-C
     - AIS indication in 3 consecutive frames
   * - CONC or AIS-C
     - LOP-C
     - Invalid in 8 consecutive frames, or the LOP window expires
   * - AIS-C or LOP-C
     - CONC
     - Concatenation indicator in 3 consecutive frames

The LOP window of a member uses the same tolerant classification, with NDF
enabled in place of disabled for a normal frame. The member state machine has
no effect on its head or on any other member, so a corrupted indicator in one
member of a group changes nothing outside that member.

SPE marks
---------

Offset 0 is the byte in row 3, column 3. Offsets run 87 per row over columns 3
to 89, so offsets 522 to 782 lie in rows 0 to 2 of the next frame. The active
offset and the adjustment of a frame take effect at the H3 byte of the frame and
hold until the next H3 byte of the slot.

A slot carries marks only when its group is marked. A head is marked in NORM. A
member is marked when it is in CONC and its head is in NORM, and it follows the
active offset and the adjustments of its head. A slot that is not marked has
``spe``, ``j1`` and ``poh`` at 0.

For a marked slot with active offset P:

* ``spe`` is 1 for every byte in columns 3 to 89, except the byte in row 3,
  column 3 of a frame with an accepted increment, which is a stuff byte. Fixed
  stuff columns inside the SPE are marked as well.
* ``spe`` is also 1 for the H3 byte of a frame with an accepted decrement.
* ``j1`` is 1 for the byte at offset P, and also for the H3 byte of a frame in
  which a decrement took the offset from 0 to 782. On a member this is the
  SPE-start mark. ``j1`` is never 1 on a stuff byte.
* ``poh`` is 1 only on heads, for every SPE byte in column 3 + (P mod 87). On
  the H3 byte of a decrement, ``poh`` is 1 when the new P mod 87 is 86.

For example, after an increment from 782 to 0 the frame carries no J1 byte,
and the J1 byte of the next SPE is the byte at offset 0 of the next frame.

Pointer records
---------------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``ais``
     - The slot is in AIS (head) or AIS-C (member) after this frame
   * - ``lop``
     - The slot is in LOP (head) or LOP-C (member) after this frame
   * - ``ones``
     - H1H2 of this frame is all ones, reported in the same frame
   * - ``inc``
     - An increment was accepted in this frame (PJE+)
   * - ``dec``
     - A decrement was accepted in this frame (PJE-)
   * - ``ndf``
     - A new offset was accepted in this frame

``inc``, ``dec`` and ``ndf`` are 0 for members. Members follow their head, and
the downstream units take these from the head's record.

Hold, restart and reset
-----------------------

While ``hold[q]`` is 1 in a slot's H2 cycle, the slot's state and counters do
not change and no adjustment is applied in that frame. A held frame is not
counted by any counter or by the LOP window. The record then repeats
``ais``, ``lop`` and ``ones`` of the last frame that was not held, with
``inc``, ``dec`` and ``ndf`` at 0. The SPE marks go on at the held offset.

A reset, or ``cfg.restart[p]`` for the slots of port p, puts each slot in the
restart state:

* LOP for a head, LOP-C for a member, with every counter and the LOP window
  cleared and no pending spacing;
* active offset 0;
* no marks until the slot's group is marked again.

A freshly reset slot therefore reports ``lop`` in its first record and reaches
NORM at the third equal new pointer (CONC at the third concatenation indicator),
with ``ndf`` in that frame. A restart leaves the PJE counters unchanged. A
reset clears them.

After reset the lanes write the reset word into every entry of their tables,
one round per cycle, in the 48 cycles from the first cycle in which ``rst_n``
is high. The reset word holds the restart state, PJE counts of 0 and no taken
H1 byte. A reset during the sweep starts it again. During the sweep every slot
counts as held, with the restart state as the state to repeat, and an H1 byte
that arrives during the sweep is not taken, so the frame of that H1 byte counts
as held too. Register accesses wait for the end of the sweep (see below).

A restart is carried out by a pass of 48 cycles over the lane's table, from the
cycle after ``cfg.restart[p]``. At its turn in the pass each slot gets the
restart state, and its PJE counters and its H1 byte are kept. Because the pass
reaches every slot no later than its next H2 byte, the pointer records, the
marks and the register reads are those of a restart of every slot in the cycle
of ``cfg.restart[p]``. On the drop bus the port's marks therefore stop from the
second drop word before the frame start at which the port restarts. If the frame position jumps during the pass, the pass
goes on until 48 rounds in a row have been visited.

Bit error tolerance
-------------------

A single bit error in one H1H2 word can never cause an adjustment, a new
offset, AIS or LOP:

* An increment or decrement needs at least 8 of 10 or at least 3 of 5 inverted
  bits against the active offset, and one error inverts one bit.
* A new offset needs an NDF enable, which takes 3 errors on a normal word and
  on an all-ones word, or 3 equal new pointers in consecutive frames, which
  errors in single frames do not repeat.
* AIS needs 3 consecutive all-ones words, and a normal word has at least three
  zero bits (two in the NDF field and at least one in any offset up to 782).
* Invalid frames from single errors are isolated and never reach 8 in a row.
* In the LOP window, a normal word with one error still has a disabled NDF vote
  and at least two zero bits, and an all-ones word with one error has one zero
  bit. Single errors therefore never break a run of 3.

At a bit error rate of 1e-3 two errors fall in the same word in about 1.2e-4
of words. Breaking a window needs two such words in the same slot within 3
frames, so 96 frames on 768 slots give no false event. The same holds for a
member when its SS bits contain at least one zero, as in the standard values
(00 for SONET, 10 for SDH).

Registers
---------

Region 4 holds three per-slot tables. The entry of slot s is at the table
base + 4 * s for s from 0 to 767. Writes have no effect, and every other offset
is reserved.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x1000
     - ``STATUS``
     - RO
     - 0x0000_0002 (0x0000_0012 for a member)
     - Per-slot status, fields below
   * - 0x2000
     - ``PJE_INC``
     - RC
     - 0
     - Accepted increments (PJE+), 32-bit saturating, cleared on read
   * - 0x3000
     - ``PJE_DEC``
     - RC
     - 0
     - Accepted decrements (PJE-), 32-bit saturating, cleared on read

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - ``STATE``
     - 0 for NORM or CONC, 1 for AIS or AIS-C, 2 for LOP or LOP-C
   * - 4
     - ``MEMBER``
     - 1 when the slot is a member under the current map
   * - 5
     - ``ONES``
     - ``ones`` of the last frame that was not held
   * - 25:16
     - ``POINTER``
     - Active offset of a head, 0 for a member

Every access is acknowledged with ``err`` at 0. An access is taken in the cycle
after ``req``, or in the first cycle after the reset sweep if that is later. A
write or a read of a reserved offset is acknowledged in the cycle after it is
taken. A read of a per-slot table is carried out at the slot's first turn in or
after the cycle in which it is taken, and ``ack`` follows in the next cycle,
together with a byte of the slot on ``out``. This takes 2 to 49 cycles from
``req``, and at most 96 cycles for an access that arrives in the first cycle of
the sweep. A jump of the frame position can skip the slot's turn or move it
later ("Slot tables"), and the read then waits for the next turn, up to
48 cycles more.

A read sees the entry as it was before the update of its own turn. A read that
is acknowledged in the cycle that presents the slot's pointer record (its H2
byte on ``out``) therefore returns the state, pointer and counts without that
frame's update. If such a read clears ``PJE_INC`` or ``PJE_DEC`` and the frame
has an accepted increment or decrement, the counter is 1 after the read, so no
event is lost.

Alora-OHP interface specification
=================================

Alora-OHP terminates and regenerates SONET and SDH signals for four STS-192/STM-64
ports or one STS-768/STM-256 port on a 128-bit line bus. The receive side finds
the frame, checks the section, line and high-order path overhead of 768 STS-1 time
slots, interprets their pointers and drops every payload byte to the system bus.
Payload that returns to the line crosses to the transmit clock through per-slot
elastic stores, gets a regenerated pointer, passes the STS-1 cross-connect and
leaves with new overhead. Each port follows SONET (GR-253) or SDH (G.707, G.783)
rules, selected by a register at run time. A unit for virtual concatenation
(aoh_vcat) is specified in the last unit section, with LCAS as a planned
addition, but neither is in the RTL of this release.

This page gives what is common to the whole block: clocks, ports, frame geometry,
slot numbering, the register map and the reset rules. The behavior of each unit,
with its registers, is given in the unit sections at the end. The behavior table
of the design is the SDH/SONET overhead comparison of the reference documents.
Every row that is marked y for either standard is implemented with that
standard's value, and each unit section states the value it uses.

Clocks and resets
-----------------

The block has two clock domains, both at 311.04 MHz. ``rx_clk`` is the recovered
receive clock and clocks everything from the line receive bus to the drop bus.
``tx_clk`` is the transmit reference and clocks the pointer generators, the
cross-connect, the transmit overhead, the add bus and AXI4-Lite. The two clocks
are plesiochronous and you can offset them by at least ±100 ppm each. In builds
with aoh_vcat the VCG drop bus runs on ``rx_clk`` and the VCG add bus on
``tx_clk``.

``rx_rst_n`` and ``tx_rst_n`` are active low and synchronous to their own clocks.
Either can be asserted alone, for any number of cycles including one. The reset
state of each domain is passed to the other by a stretched handshake that both
sides acknowledge before the crossings are released, so the other domain sees
even a one-cycle reset. The section on resets below says what each reset does.

``line_mode`` selects 4 × STS-192 (0) or 1 × STS-768 (1). It is a strap: you must
change it only while both resets are asserted, and hold it stable otherwise.

Top-level ports
---------------

All buses are little-endian by lane: lane ``l`` is bits ``[8l+7:8l]`` of a
128-bit bus, and lane 0 carries the byte that is first in time. Bit 7 of a byte
is the first bit on the line (bit 1 in the standards' numbering).

.. list-table:: Clocks, resets and line
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_clk``
     - in
     - 1
     - Receive clock, 311.04 MHz.
   * - ``rx_rst_n``
     - in
     - 1
     - Receive reset, active low, synchronous to ``rx_clk``.
   * - ``tx_clk``
     - in
     - 1
     - Transmit clock, 311.04 MHz. AXI4-Lite is synchronous to it.
   * - ``tx_rst_n``
     - in
     - 1
     - Transmit reset, active low, synchronous to ``tx_clk``.
   * - ``line_mode``
     - in
     - 1
     - 0 for 4 × STS-192, 1 for 1 × STS-768. Static, see above.
   * - ``rx_data``
     - in
     - 128
     - Receive line bus from the SerDes PCS (``rx_clk``), byte aligned, any
       frame phase and any byte offset.
   * - ``rx_los``
     - in
     - 4
     - Loss of signal per port from the PCS (``rx_clk``). In 1 × STS-768 mode
       only bit 0 is used.
   * - ``tx_data``
     - out
     - 128
     - Transmit line bus to the SerDes PCS (``tx_clk``), scrambled.

.. list-table:: Drop bus (``rx_clk``, no backpressure)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``drop_data``
     - out
     - 128
     - Every received byte of every slot, descrambled. Bytes of a slot with an
       AIS consequent action are all ones.
   * - ``drop_spe``
     - out
     - 16
     - Per lane, the byte belongs to the slot's SPE (POH included).
   * - ``drop_j1``
     - out
     - 16
     - Per lane, the byte is the J1 byte of a head, or the first SPE byte of a
       member of a concatenated group.
   * - ``drop_v5``
     - out
     - 16
     - Per lane, the byte is a V5 byte of the VT group. Zero in this build.
   * - ``drop_ais``
     - out
     - 16
     - Per lane, the slot has an AIS consequent action and its byte is forced to
       all ones.
   * - ``drop_tag``
     - out
     - 4 × 18
     - Per quarter ``q``, bits ``[18q+17:18q]``, the frame position of the word:
       ``{fs, row[3:0], col[6:0], round[5:0]}`` (see `Frame timing`_).

.. list-table:: Add bus (``tx_clk``, timed by the block)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``add_req_spe``
     - out
     - 16
     - Per lane, the block needs an add byte for this lane at ``add_tag``.
   * - ``add_req_j1``
     - out
     - 16
     - Per lane, the requested byte is the J1 position of an add slot.
   * - ``add_req_v5``
     - out
     - 16
     - Per lane, the requested byte is the V5 byte of a VT in add mode (lo
       section). Zero in ``BUILD=nolo``.
   * - ``add_tag``
     - out
     - 18
     - Transmit frame position of the request, same format as ``drop_tag``.
   * - ``add_data``
     - in
     - 128
     - The requested bytes, exactly ``ADD_LATENCY`` = 4 ``tx_clk`` cycles after
       the request. Lanes that were not requested are ignored.

The two VCG buses below exist only in builds with aoh_vcat, and
``BUILD=novcat`` leaves them out. The unit is not in the RTL of this release, so
no present build has them. Their timing is given in the vcat section.

.. list-table:: VCG drop bus (``rx_clk``, no backpressure, builds with aoh_vcat)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``vcg_drop_data``
     - out
     - 128
     - Reassembled payload of the VCGs. Lane ``l`` carries the byte of slot
       ``16 × vcg_drop_round + l``, and 0 where it is not valid.
   * - ``vcg_drop_valid``
     - out
     - 16
     - Per lane, the byte is a payload byte of a VCG.
   * - ``vcg_drop_vcg``
     - out
     - 16 × 7
     - Per lane ``l``, bits ``[7l+6:7l]``, the VCG number of the byte.
   * - ``vcg_drop_round``
     - out
     - 6
     - Round of the common read timing of the unit, 0 to 47, one step per
       cycle.

.. list-table:: VCG add bus (``tx_clk``, timed by the block, builds with aoh_vcat)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``vcg_add_req``
     - out
     - 16
     - Per lane, the block needs the next payload byte of a VCG.
   * - ``vcg_add_vcg``
     - out
     - 16 × 7
     - Per lane ``l``, bits ``[7l+6:7l]``, the VCG of the request.
   * - ``vcg_add_tag``
     - out
     - 18
     - Transmit frame position of the requested column, same format as
       ``drop_tag``, ahead of ``add_tag``.
   * - ``vcg_add_data``
     - in
     - 128
     - The requested bytes, exactly ``VCG_ADD_LATENCY`` ``tx_clk`` cycles
       after the request. Lanes that were not requested are ignored.

.. list-table:: Overhead channels
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``rx_sdcc_data``, ``rx_sdcc_valid``
     - out
     - 4 × 8, 4
     - Section DCC (D1 to D3) bytes per port, one ``rx_clk`` valid pulse per
       byte, in line order.
   * - ``rx_ldcc_data``, ``rx_ldcc_valid``
     - out
     - 4 × 8, 4
     - Line DCC (D4 to D12) bytes per port, as above.
   * - ``tx_sdcc_data``, ``tx_sdcc_valid``, ``tx_sdcc_ready``
     - in, in, out
     - 4 × 8, 4, 4
     - Section DCC bytes to send per port (``tx_clk``). A byte moves when valid
       and ready are both high. When the port's buffer is empty, the register
       idle byte is sent.
   * - ``tx_ldcc_data``, ``tx_ldcc_valid``, ``tx_ldcc_ready``
     - in, in, out
     - 4 × 8, 4, 4
     - Line DCC bytes to send per port, as above.
   * - ``pm_strobe``
     - in
     - 1
     - One-second performance-monitoring strobe, asynchronous to both clocks.
       A rising edge marks a second. It must stay high and low for at least
       three cycles of the slower clock.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, active high, ``tx_clk``.

.. list-table:: AXI4-Lite slave (``tx_clk``)
   :header-rows: 1
   :widths: 22 8 8 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``s_axi_awaddr``, ``s_axi_araddr``
     - in
     - 20
     - Byte address. Bits ``[19:16]`` select a region, bits ``[1:0]`` are
       ignored.
   * - ``s_axi_awprot``, ``s_axi_arprot``
     - in
     - 3
     - Ignored.
   * - ``s_axi_wdata``, ``s_axi_rdata``
     - in, out
     - 32
     - Write and read data.
   * - ``s_axi_wstrb``
     - in
     - 4
     - Write strobes, see the csr section.
   * - ``s_axi_bresp``, ``s_axi_rresp``
     - out
     - 2
     - OKAY (0), SLVERR (2) or DECERR (3).
   * - handshakes
     - 
     - 1 each
     - ``awvalid``, ``awready``, ``wvalid``, ``wready``, ``bvalid``,
       ``bready``, ``arvalid``, ``arready``, ``rvalid``, ``rready`` with the
       usual AXI meaning.

Frame geometry
--------------

Lanes, quarters and rounds
~~~~~~~~~~~~~~~~~~~~~~~~~~

The line bus is 16 byte lanes in four quarters of four lanes. Quarter ``q`` is
lanes ``4q`` to ``4q+3``. In 4 × STS-192 mode quarter ``q`` carries port ``q`` at
four bytes per cycle. In 1 × STS-768 mode the four quarters carry port 0 and
their timing is identical. In both modes a row takes 4,320 cycles and a frame
38,880 cycles (125 µs).

Each lane carries 48 STS-1 time slots, each once every 48 cycles. The position of
a slot in that cycle of 48 is its round (0 to 47). Every slot of the block is
numbered

    slot = 16 × round + lane       (0 to 767)

and every per-slot register table is indexed by this number.

Frame timing
~~~~~~~~~~~~

A frame position is ``{fs, row, col, round}``. ``row`` is 0 to 8. ``col`` is the
STS-1 column, 0 to 89, and advances every 48 cycles. Columns 0 to 2 are the
transport overhead of every STS-1 and columns 3 to 89 carry its SPE bytes.
``round`` is 0 to 47, and ``fs`` is high for the cycle at row 0, column 0,
round 0. Rows and columns in this specification count from 0, so the standards'
row 1 is row 0 here.

Interleave and STS-1 numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The STS-N signal is built by the standard multistage byte interleave. In a row,
the byte at position ``p`` of each group of N bytes (N = 192 or 768) belongs to
the STS-1 at interleave position ``p``, and

* in 4 × STS-192 mode, port ``q``: lane = ``4q + (p mod 4)``, round = ``p div 4``,
* in 1 × STS-768 mode: lane = ``p mod 16``, round = ``p div 16``.

Write ``p`` in base-4 digits from the least significant, ``p = d0 + 4 d1 + 16 d2 + ...``,
with the most significant digit in base 3 (the STS-1 within its STS-3). The
SONET STS-1 number ``n`` (1-based, GR-253 numbering) is

* STS-192: ``n = 48 d0 + 12 d1 + 3 d2 + d3 + 1`` with ``p = d0 + 4 d1 + 16 d2 + 64 d3``,
* STS-768: ``n = 192 d0 + 48 d1 + 12 d2 + 3 d3 + d4 + 1`` with
  ``p = d0 + 4 d1 + 16 d2 + 64 d3 + 256 d4``,

where the last digit (``d3`` or ``d4``) is 0 to 2. The SDH AU-4 number is
``(n - 1) div 3 + 1`` and the AU-3 (TUG-3 or STS-1) within it is
``(n - 1) mod 3 + 1``. For example STS-1 #1 of a port is at ``p = 0`` (lane
``4q``, round 0), STS-1 #2 at ``p = 64`` (round 16) and STS-1 #3 at ``p = 128``
(round 32) in 4 × STS-192 mode.

Transport overhead bytes that exist once per port (B1, E1, F1, D1 to D12, K1,
K2, S1, E2, J0) are taken from STS-1 #1. M1 is in row 8, column 1 of STS-1 #3,
and M0 in row 8, column 1 of STS-1 #4.

Concatenation
~~~~~~~~~~~~~

An STS-3 occupies rounds ``r``, ``r+16`` and ``r+32`` of one lane (``r`` = 0 to
15). The concatenation map therefore has one entry per lane and ``r``, 256
entries in all, numbered ``16 × lane + r``. Each entry holds the group type of
its STS-3: three STS-1 (0), STS-3c (1), STS-12c (2), STS-48c (3), STS-192c (4) or
STS-768c (5). Groups lie on standard boundaries:

* an STS-3c is one map entry,
* an STS-12c is the four entries of one lane with the same ``r mod 4``,
* an STS-48c is the sixteen entries of one lane,
* an STS-192c is lanes ``4q`` to ``4q+3`` in 4 × STS-192 mode, and lanes
  ``m``, ``m+4``, ``m+8``, ``m+12`` (``m`` = 0 to 3) in 1 × STS-768 mode,
* an STS-768c is all lanes (1 × STS-768 mode only).

Every entry of a group must hold the group's type. The head of a group is its
STS-1 that comes first in time: round ``r mod 16`` for an STS-3c, ``r mod 4`` for
an STS-12c, round 0 for larger groups, in lane ``4q`` (4 × STS-192) or lane ``m``
(1 × STS-768) for an STS-192c and lane 0 for an STS-768c. The head carries the
pointer and the POH. A map whose entries disagree within a group is not
supported, and the slots of such a group follow their own entries.

Register map
------------

The AXI4-Lite address space is 1 MiB in sixteen regions of 64 KiB. Registers are
32 bits wide at word-aligned byte offsets. Receive-domain regions are reached
through a register bridge and answer SLVERR while the receive domain is in
reset. Unused offsets inside a region read as zero, ignore writes and answer
OKAY. A region whose unit is not in the build answers DECERR.

.. list-table:: Regions
   :header-rows: 1
   :widths: 10 18 10 62

   * - Region
     - Base
     - Domain
     - Contents
   * - 0
     - ``0x00000``
     - tx
     - Identification, status and port configuration (csr section)
   * - 1
     - ``0x10000``
     - tx
     - Consequent actions and interrupts (alarm section)
   * - 2
     - ``0x20000``
     - rx
     - Framing and section overhead (rxfrm section)
   * - 3
     - ``0x30000``
     - rx
     - Line overhead (rxline section)
   * - 4
     - ``0x40000``
     - rx
     - Pointer interpretation (hoptr section)
   * - 5
     - ``0x50000``
     - rx
     - Path overhead (hopoh section)
   * - 6
     - ``0x60000``
     - rx
     - Expected J1 traces, 768 × 64 bytes (hopoh section). From offset
       ``0xC000``, virtual concatenation, receive (vcat section).
   * - 7
     - ``0x70000``
     - rx
     - Accepted J1 traces, 768 × 64 bytes (hopoh section)
   * - 8
     - ``0x80000``
     - rx
     - Error rate monitoring and performance counters (bermon section)
   * - 9
     - ``0x90000``
     - rx
     - Low-order processor, receive (lo section). DECERR in ``BUILD=nolo``.
   * - 10
     - ``0xA0000``
     - tx
     - Elastic stores (es section)
   * - 11
     - ``0xB0000``
     - tx
     - Pointer generation (ptrgen section)
   * - 12
     - ``0xC0000``
     - tx
     - Transmit overhead (txoh section)
   * - 13
     - ``0xD0000``
     - tx
     - Transmit J1 traces, 768 × 64 bytes (txoh section). From offset
       ``0xC000``, virtual concatenation, transmit (vcat section).
   * - 14
     - ``0xE0000``
     - tx
     - Cross-connect (xc section). DECERR in ``BUILD=noxc``.
   * - 15
     - ``0xF0000``
     - tx
     - Low-order processor, transmit (lo section). DECERR in ``BUILD=nolo``.

Per-slot registers are tables at ``BASE + 4 × slot``. Trace RAM windows hold slot
``s``, byte ``b`` at offset ``64 × s + b``, four bytes to a word with the lowest
offset in bits ``[7:0]``. The trace windows of regions 6 and 13 end at offset
``0xBFFF``, and the offsets above hold the registers of aoh_vcat in builds with
that unit. In other builds they read as zero and ignore writes, with OKAY, rather
than answer DECERR, because the regions themselves are present. Unless a unit
section says otherwise, counters are 32 bits, saturate, and clear when read, and
sticky event bits clear when 1 is written to them. ``include/aoh_regs.h`` gives
every region base and register offset for software, except those of aoh_vcat,
which it does not hold yet.

Resets
------

A reset of one domain alone leaves the other domain running. Both halves of every
crossing between the domains (elastic stores, status channel, register bridge)
are held in reset while either domain is in reset, and are released only after
both domains have acknowledged the end of the reset.

The half of the reset domain is held from the first edge of its reset. The
reset also raises a busy flag toward the other domain, which holds its own half
within 3 cycles of its clock, and a request, which the other domain
acknowledges once its half is held. The request and its acknowledge follow a
four-phase handshake. A half is released only when the handshake of its own
domain is complete and the other domain is not busy. Both halves have therefore
been in reset together after the last reset of either domain, and a crossing
never delivers a word written before a reset once its reading half has been
held for that reset.

A reset of one domain, even of one cycle, must be seen by both sides before
either releases, and no request may take the acknowledge of an earlier request.
A reset that comes while the request of an earlier reset is still up keeps that
request up until it is acknowledged and then starts a new handshake, because a
request withdrawn early could still be acknowledged later. Each side also marks
its acknowledge as valid only once it has sampled the request since its own
latest reset, so a reset of the acknowledging side cannot end a handshake early.

Each half is released within the cycles below, counted from the last reset
cycle. A lone reset is a reset of one domain that starts while both halves run
and meets no reset of the other domain. A repeated reset is any other case,
such as a second reset that comes while the handshake of the first is open.

.. list-table:: Release after a reset
   :header-rows: 1
   :widths: 20 40 40

   * - Reset
     - ``rx_xrst_n`` high after at most
     - ``tx_xrst_n`` high after at most
   * - Lone ``rx_rst_n``
     - 10 ``rx_clk`` + 6 ``tx_clk`` cycles
     - 9 ``rx_clk`` + 9 ``tx_clk`` cycles
   * - Lone ``tx_rst_n``
     - 9 ``rx_clk`` + 9 ``tx_clk`` cycles
     - 6 ``rx_clk`` + 10 ``tx_clk`` cycles
   * - Repeated, ``rx_rst_n`` last
     - 28 cycles
     - 27 cycles
   * - Repeated, ``tx_rst_n`` last
     - 27 cycles
     - 28 cycles
   * - Repeated, both last
     - 28 cycles
     - 28 cycles

The repeated figures are given for both domains on one clock, and hold at
power-up as well. ``make formal`` proves every figure of the table on one clock
(``rst_xing`` set, ``time`` task), where the lone figures are 16 and 18 cycles.

A reset of the other domain that starts in the last 2 to 3 cycles before a half
is released is not seen in time. That half then finds the other half already in
reset, so it reads nothing from it, and it is held again within 3 cycles.

While ``rx_rst_n`` is asserted, and until the receive units have cleared their
per-slot tables:

* the transmit side treats every port as lost (``rx_lost`` of the alarm unit,
  from the cycle before the elastic stores are held). Every through slot sends
  AIS-P, every SNCP source has signal fail, and every port sends RDI-L
  upstream from each K2 sample that falls in that time (txoh section, "RDI-L"),
  so a reset that ends between two samples sends no RDI-L,
* the drop bus carries no SPE, J1 or V5 marks, and the VCG drop bus carries no
  valid byte,
* AXI accesses to receive-domain regions answer SLVERR, and an access that is in
  flight when the reset arrives ends with SLVERR,
* the receive-domain registers return to their reset values, and the receive
  copy of the port configuration returns to its default, so you must write the
  configuration and the receive registers again afterwards.

While ``tx_rst_n`` is asserted, AXI, the add bus, the VCG add bus and the DCC
transmit inputs accept nothing (``awready``, ``wready``, ``arready``,
``vcg_add_req`` and the ``tx_*dcc_ready`` outputs are low), the receive side
keeps dropping, and REI counts that were not yet sent are discarded. Transmit
registers return to their reset values, and the transmit J1 trace RAM reads as
zero until each slot is written again.

After either reset, each unit clears its per-slot tables in a sweep before its
ports accept transfers, and the status channel starts a full sweep.

Configuration changes
---------------------

The line mode changes only with both domains held in reset. A change of a port's
standard, voting rule or concatenation map takes effect at that port's next frame
boundary. It restarts the state machines and integrators of the affected slots
and recenters their elastic stores.

Unit sections
-------------

.. include:: interface/csr.rst
.. include:: interface/rxfrm.rst
.. include:: interface/rxline.rst
.. include:: interface/hoptr.rst
.. include:: interface/hopoh.rst
.. include:: interface/es.rst
.. include:: interface/ptrgen.rst
.. include:: interface/txoh.rst
.. include:: interface/alarm.rst
.. include:: interface/bermon.rst
.. include:: interface/xc.rst
.. include:: interface/lo.rst
.. include:: interface/vcat.rst

Registers and configuration (aoh_csr)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``aoh_csr`` is the AXI4-Lite slave of the block. It runs on ``tx_clk``, decodes
the region from address bits ``[19:16]``, and passes each access to the unit of
that region over a register port. Regions of the transmit domain are reached
directly. Regions of the receive domain are reached through the register bridge,
which carries one access at a time to ``rx_clk`` and brings the answer back.
Region 0 lives inside ``aoh_csr`` and holds identification, status and the port
configuration, which is kept in both domains.

Ports
^^^^^

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Modport
     - Description
   * - ``tx_clk``, ``tx_rst_n``, ``tx_xrst_n``
     -
     - Transmit clock, transmit reset and the transmit half of the crossing
       reset.
   * - ``rx_clk``, ``rx_rst_n``, ``rx_xrst_n``
     -
     - Receive clock, receive reset and the receive half of the crossing
       reset.
   * - ``rx_busy_tx``
     -
     - The receive domain is in reset, seen in ``tx_clk``.
   * - ``line_mode``
     -
     - Line mode strap.
   * - ``rx_frame_start``
     -
     - Frame start of each receive port (``rx_clk``).
   * - ``tx_frame_start``
     -
     - Common transmit frame start (``tx_clk``).
   * - ``pm_strobe``
     -
     - One-second strobe, asynchronous.
   * - ``s_axi_*``
     -
     - AXI4-Lite slave, as at the top level.
   * - ``cfg_tx``, ``cfg_rx``
     - ``src``
     - Active configuration of each domain, with ``restart`` per port.
   * - ``reg_<unit>``
     - ``master``
     - One register port per region. Transmit regions (1, 10 to 15) are driven
       in ``tx_clk``, receive regions (2 to 9) in ``rx_clk``. ``reg_lo``
       (region 9) and ``reg_lo_tx`` (region 15) are used only with
       ``AOH_HAS_LO``.

AXI4-Lite transactions
^^^^^^^^^^^^^^^^^^^^^^

The slave handles one transaction at a time. A write is accepted when
``awvalid`` and ``wvalid`` are both high: ``awready`` and ``wready`` are then
asserted together for one cycle. A read is accepted when ``arvalid`` is high and
no complete write (``awvalid`` and ``wvalid``) is offered in the same cycle. A
write that is offered in the same cycle as a read therefore goes first, and the
read is accepted after the write response has been taken. Address bits ``[1:0]``
and ``awprot``/``arprot`` are ignored.

The response is held (``bvalid`` or ``rvalid`` high) until the master takes it
with ``bready`` or ``rready``. The next transaction can be accepted in the cycle
after the response handshake. Because only one transaction is open at a time, a
read that follows a write to the same address returns the written value, and
the outcome of accesses that meet on one address is always that of their order
of acceptance.

Only full-word writes are performed. A write whose ``wstrb`` is not ``4'b1111``
changes nothing and answers SLVERR.

``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low at
every ``tx_clk`` edge that samples ``tx_rst_n`` low and at the first edge that
samples it high. The earliest transfer is therefore accepted at the second edge
that samples ``tx_rst_n`` high. A transaction that was open when the reset arrived is dropped without a
response.

.. list-table:: Response codes
   :header-rows: 1
   :widths: 15 85

   * - Response
     - When
   * - OKAY (0)
     - The access was performed. This includes reserved offsets, which read 0
       and ignore writes, and writes to read-only registers, which are ignored.
   * - SLVERR (2)
     - A write with ``wstrb`` other than ``4'b1111``. An access to a receive
       region (2 to 8) while the receive domain is in reset, or one that is in
       flight when the receive reset arrives. A configuration write whose
       receive copy could not be written for the same reason (its transmit copy
       is written). A unit that answers with its error flag set. A unit that
       does not answer within the access time-out.
   * - DECERR (3)
     - Regions 9 and 15 unless the block is built with the low-order processor
       (define ``AOH_HAS_LO``), and region 14 unless it is built with the
       cross-connect (define ``AOH_HAS_XC``). The access reaches no unit.

The access time-out is 256 ``tx_clk`` cycles, counted from the cycle in which
the access is handed to the region's unit, or to the bridge. A unit of the
transmit domain must answer within 64 cycles. An answer that comes after the
time-out is ignored while no access is pending, but a transmit unit that answers
that late can be taken as answering the next access to it.

Register bridge
^^^^^^^^^^^^^^^

Accesses to regions 2 to 8, and the receive half of configuration writes, cross
to ``rx_clk`` through a four-phase handshake of two synchronized flags. The
request carries the region, the offset, the write flag, the data and a two-bit
tag, and is held stable until the answer has been seen. The receive side starts
the access when it sees the request flag rise, answers with the tag, the error
flag and the read data, and lowers its answer flag when the request flag falls.
The transmit side takes an answer only when its tag matches the open request,
so a late answer is dropped. A new request waits until the previous handshake
has closed.

If the region's unit does not answer within 128 ``rx_clk`` cycles, the receive
side answers SLVERR itself. A read through the bridge takes 14 to 15 ``tx_clk``
cycles from the address handshake to the response when the unit answers in the
cycle after its request, and longer by the unit's own latency.

Both halves of the bridge are reset while either domain is in reset. An access to
a receive region answers SLVERR while ``STATUS.RX_BUSY`` is 1, and an access that
is waiting on the bridge when the receive reset is seen in the transmit domain
ends at once with SLVERR. A write that ends this way may or may not have been
performed before the reset. After a transmit reset alone, an access to a receive
region waits until both halves of the crossing are released (the release table
under "Resets") and then proceeds. Its response comes no later than that of an
access accepted in the cycle in which the second half is released. A
unit access that was started in the receive domain before a crossing reset runs
to its end there (the unit's answer or the 128-cycle time-out) and its result is
dropped, so that the unit's late answer is never taken for a later request.

Port configuration
^^^^^^^^^^^^^^^^^^

Each port has a standard (SONET or SDH) and a pointer voting rule, and the
concatenation map gives the group type of every STS-3 position, as described
under frame geometry. The configuration is held twice: the transmit copy drives the
transmit units and the receive copy drives the receive units. A write to
``CFG_CTRL``, ``PORT_CFG`` or ``CONCAT`` updates the transmit copy at once and
the receive copy through the bridge, and its response is sent when the receive
side has acknowledged.

Each copy has a pending and an active value. A write changes the pending value
and marks the port it belongs to. A ``CONCAT`` entry of lane ``l`` belongs to
port ``l div 4`` in 4 × STS-192 mode and to port 0 in 1 × STS-768 mode. At a
marked port's next frame boundary the active value takes the pending one and
``restart[port]`` of that domain's configuration is high for one cycle, in the
same cycle as the new active value. The boundary is the port's own frame start
in the receive domain and the common transmit frame start in the transmit
domain. A write in the same cycle as the boundary is applied at the following
boundary. While ``CFG_CTRL.HOLD`` is 1 no port applies, so you can write a
whole map with ``HOLD`` set and have every port take it at its first frame
boundary after ``HOLD`` is cleared.

The voting rule is 8 of 10 or majority. With ``VOTE`` = 0 it follows the
standard (8 of 10 on SONET, majority on SDH).

After reset both copies hold the defaults: SONET, ``VOTE`` = 0 and every map
entry 0 (STS-1). A configuration write while the receive domain is in reset
updates only the transmit copy and answers SLVERR. After a receive reset the
receive copy is back at its defaults while the transmit copy keeps its values.
``EVENT.RX_RESET`` tells you that this has happened, and you must then write
the configuration again.

Registers (region 0)
^^^^^^^^^^^^^^^^^^^^

Reads of ``CFG_CTRL``, ``PORT_CFG`` and ``CONCAT`` return the pending value of
the transmit copy.

.. list-table::
   :header-rows: 1
   :widths: 12 14 8 12 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields and side effects
   * - ``0x0000``
     - ``ID``
     - RO
     - ``0x414F4850``
     - Block identifier.
   * - ``0x0004``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - ``[31:16]`` major, ``[15:0]`` minor.
   * - ``0x0008``
     - ``BUILD``
     - RO
     - strap
     - ``[0]`` line mode strap. ``[8]`` low-order processor present (1 with
       ``AOH_HAS_LO``).
       ``[9]`` performance monitor present (1). ``[10]`` cross-connect present
       (1 with ``AOH_HAS_XC``).
   * - ``0x000C``
     - ``SCRATCH``
     - RW
     - 0
     - Free for software.
   * - ``0x0010``
     - ``STATUS``
     - RO
     - 
     - ``[0]`` RX_BUSY, the receive domain is in reset. ``[1]`` BRIDGE_BUSY, a
       bridge handshake is open. ``[7:4]`` PENDING, ports of the transmit copy
       that wait for a frame boundary.
   * - ``0x0014``
     - ``EVENT``
     - W1C
     - 0
     - ``[0]`` RX_RESET, set in every cycle in which the receive domain is seen
       in reset. Set after power-up, because both domains start in reset.
   * - ``0x0018``
     - ``PM_SECONDS``
     - RO
     - 0
     - Number of rising edges of ``pm_strobe``. Wraps at 2\ :sup:`32` and is
       not cleared by a read.
   * - ``0x001C``
     - ``CFG_CTRL``
     - RW
     - 0
     - ``[0]`` HOLD. Configuration write.
   * - ``0x0100 + 4p``
     - ``PORT_CFG[p]``
     - RW
     - 0
     - ``p`` = 0 to 3. ``[0]`` STD, 0 SONET, 1 SDH. ``[2:1]`` VOTE, 0 follows
       the standard, 1 majority, 2 8 of 10, 3 is taken as 0. Configuration
       write.
   * - ``0x0400 + 4e``
     - ``CONCAT[e]``
     - RW
     - 0
     - ``e`` = ``16 × lane + r``, 0 to 255. ``[2:0]`` group type. Values 6 and 7
       are stored as 0. Configuration write.

The seconds count takes ``pm_strobe`` through a two-flop synchronizer and counts
its rising edges in ``tx_clk``. The synchronizer resets to 1, so a strobe that
is high when the transmit reset ends does not count as an edge.

// Register bridge proof harness

module aoh_csr_formal
  import aoh_pkg::*;
(
    input logic       clk,
    input logic       tx_rst_raw_n,
    input logic       rx_rst_raw_n,
    input logic [3:0] aw_region,
    input logic [1:0] aw_offset,
    input logic       s_axi_awvalid,
    input logic [2:0] aw_data,
    input logic [3:0] s_axi_wstrb,
    input logic       s_axi_wvalid,
    input logic       s_axi_bready,
    input logic [3:0] ar_region,
    input logic [1:0] ar_offset,
    input logic       s_axi_arvalid,
    input logic       s_axi_rready,
    input logic [7:0] rx_answer,
    input logic [7:0] rx_error,
    input logic [6:0] tx_answer,
    input logic [6:0] tx_error
);

  // Bound the wait after the address handshake, in cycles of the one clock.
  // The receive half is released at most 27 cycles after the last cycle of a
  // transmit reset (release table, repeated resets), and the first transfer
  // comes 2 cycles after it, which leaves 25. From the release to the response
  // it is 13: request sync 2, receive access 2, unit 4, answer 1, answer sync 2,
  // done 1, response 1. The count starts 1 cycle after the handshake, so the
  // bound is 25 + 13 - 1. A receive reset in the wait ends it no later.
  localparam int RESP_BOUND = 37;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [3:0] FIRST_RX_REGION = 4'd2;
  localparam logic [3:0] LAST_RX_REGION = 4'd8;

  logic                  tx_clk;
  logic                  rx_clk;
  logic                  rx_xrst_n;
  logic                  tx_xrst_n;
  logic                  rx_busy_tx;
  logic [AXI_ADDR_W-1:0] s_axi_awaddr;
  logic [          31:0] s_axi_wdata;
  logic [AXI_ADDR_W-1:0] s_axi_araddr;
  logic                  s_axi_awready;
  logic                  s_axi_wready;
  logic [           1:0] s_axi_bresp;
  logic                  s_axi_bvalid;
  logic                  s_axi_arready;
  logic [          31:0] s_axi_rdata;
  logic [           1:0] s_axi_rresp;
  logic                  s_axi_rvalid;

  // Run both domains on one clock, which keeps the proof small enough to close
  assign tx_clk = clk;
  assign rx_clk = clk;

  // Use a few offsets and data bits, which is all the handshake needs
  assign s_axi_awaddr = {aw_region, 12'd0, aw_offset, 2'b00};
  assign s_axi_araddr = {ar_region, 12'd0, ar_offset, 2'b00};
  assign s_axi_wdata = {29'd0, aw_data};

  aoh_rst_xing u_rst_xing (
      .clk_a        (rx_clk),
      .rst_a_n      (rx_rst_raw_n),
      .clk_b        (tx_clk),
      .rst_b_n      (tx_rst_raw_n),
      .xrst_a_n     (rx_xrst_n),
      .xrst_b_n     (tx_xrst_n),
      .peer_a_busy_b(rx_busy_tx)
  );

  aoh_cfg_if cfg_rx ();
  aoh_cfg_if cfg_tx ();
  aoh_reg_if reg_alarm ();
  aoh_reg_if reg_rxfrm ();
  aoh_reg_if reg_rxline ();
  aoh_reg_if reg_hoptr ();
  aoh_reg_if reg_hopoh ();
  aoh_reg_if reg_hopoh_exp ();
  aoh_reg_if reg_hopoh_acc ();
  aoh_reg_if reg_bermon ();
  aoh_reg_if reg_lo ();
  aoh_reg_if reg_es ();
  aoh_reg_if reg_ptrgen ();
  aoh_reg_if reg_txoh ();
  aoh_reg_if reg_txoh_trace ();
  aoh_reg_if reg_xc ();
  aoh_reg_if reg_lo_tx ();

  aoh_csr u_dut (
      .tx_clk        (tx_clk),
      .tx_rst_n      (tx_rst_raw_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_raw_n),
      .rx_xrst_n     (rx_xrst_n),
      .tx_xrst_n     (tx_xrst_n),
      .rx_busy_tx    (rx_busy_tx),
      .line_mode     (LINE_4X192),
      .rx_frame_start('0),
      .tx_frame_start(1'b0),
      .pm_strobe     (1'b0),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awprot  (3'd0),
      .s_axi_awvalid (s_axi_awvalid),
      .s_axi_awready (s_axi_awready),
      .s_axi_wdata   (s_axi_wdata),
      .s_axi_wstrb   (s_axi_wstrb),
      .s_axi_wvalid  (s_axi_wvalid),
      .s_axi_wready  (s_axi_wready),
      .s_axi_bresp   (s_axi_bresp),
      .s_axi_bvalid  (s_axi_bvalid),
      .s_axi_bready  (s_axi_bready),
      .s_axi_araddr  (s_axi_araddr),
      .s_axi_arprot  (3'd0),
      .s_axi_arvalid (s_axi_arvalid),
      .s_axi_arready (s_axi_arready),
      .s_axi_rdata   (s_axi_rdata),
      .s_axi_rresp   (s_axi_rresp),
      .s_axi_rvalid  (s_axi_rvalid),
      .s_axi_rready  (s_axi_rready),
      .cfg_rx        (cfg_rx),
      .cfg_tx        (cfg_tx),
      .reg_alarm     (reg_alarm),
      .reg_rxfrm     (reg_rxfrm),
      .reg_rxline    (reg_rxline),
      .reg_hoptr     (reg_hoptr),
      .reg_hopoh     (reg_hopoh),
      .reg_hopoh_exp (reg_hopoh_exp),
      .reg_hopoh_acc (reg_hopoh_acc),
      .reg_bermon    (reg_bermon),
      .reg_lo        (reg_lo),
      .reg_es        (reg_es),
      .reg_ptrgen    (reg_ptrgen),
      .reg_txoh      (reg_txoh),
      .reg_txoh_trace(reg_txoh_trace),
      .reg_xc        (reg_xc),
      .reg_lo_tx     (reg_lo_tx)
  );

  // Units of the receive regions, reset with their domain
  aoh_csr_formal_unit #(
      .REGION(4'd2)
  ) u_rxfrm (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[0]),
      .error(rx_error[0]),
      .regs(reg_rxfrm)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd3)
  ) u_rxline (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[1]),
      .error(rx_error[1]),
      .regs(reg_rxline)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd4)
  ) u_hoptr (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[2]),
      .error(rx_error[2]),
      .regs(reg_hoptr)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd5)
  ) u_hopoh (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[3]),
      .error(rx_error[3]),
      .regs(reg_hopoh)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd6)
  ) u_hopoh_exp (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[4]),
      .error(rx_error[4]),
      .regs(reg_hopoh_exp)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd7)
  ) u_hopoh_acc (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[5]),
      .error(rx_error[5]),
      .regs(reg_hopoh_acc)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd8)
  ) u_bermon (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[6]),
      .error(rx_error[6]),
      .regs(reg_bermon)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd9)
  ) u_lo (
      .clk(rx_clk),
      .rst_n(rx_rst_raw_n),
      .answer(rx_answer[7]),
      .error(rx_error[7]),
      .regs(reg_lo)
  );

  // Units of the transmit regions
  aoh_csr_formal_unit #(
      .REGION(4'd1)
  ) u_alarm (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[0]),
      .error(tx_error[0]),
      .regs(reg_alarm)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd10)
  ) u_es (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[1]),
      .error(tx_error[1]),
      .regs(reg_es)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd11)
  ) u_ptrgen (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[2]),
      .error(tx_error[2]),
      .regs(reg_ptrgen)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd12)
  ) u_txoh (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[3]),
      .error(tx_error[3]),
      .regs(reg_txoh)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd13)
  ) u_txoh_trace (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[4]),
      .error(tx_error[4]),
      .regs(reg_txoh_trace)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd14)
  ) u_xc (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[5]),
      .error(tx_error[5]),
      .regs(reg_xc)
  );
  aoh_csr_formal_unit #(
      .REGION(4'd15)
  ) u_lo_tx (
      .clk(tx_clk),
      .rst_n(tx_rst_raw_n),
      .answer(tx_answer[6]),
      .error(tx_error[6]),
      .regs(reg_lo_tx)
  );

  // Hold both raw resets for the first three cycles
  logic [1:0] start_tx = '0;
  logic [1:0] start_rx = '0;
  logic       started;

  always_ff @(posedge tx_clk) if (start_tx != 2'd3) start_tx <= start_tx + 2'd1;
  always_ff @(posedge rx_clk) if (start_rx != 2'd3) start_rx <= start_rx + 2'd1;

  assign started = (start_tx == 2'd3) && (start_rx == 2'd3);

  always_comb begin
    if (start_tx != 2'd3) assume (!tx_rst_raw_n);
    if (start_rx != 2'd3) assume (!rx_rst_raw_n);
  end

  // Follow each transaction from its address handshake to its response handshake
  logic       accept;
  logic       valid;
  logic       taken;
  logic       open_access = 1'b0;
  logic       open_read = 1'b0;
  logic [3:0] open_region = '0;
  logic [1:0] open_offset = '0;
  logic       open_busy = 1'b0;
  logic [5:0] wait_cycles = '0;
  logic       rx_region;
  logic [1:0] resp;

  assign accept = s_axi_awready || s_axi_arready;
  assign valid = s_axi_bvalid || s_axi_rvalid;
  assign taken = (s_axi_bvalid && s_axi_bready) || (s_axi_rvalid && s_axi_rready);
  assign rx_region = (open_region >= FIRST_RX_REGION) && (open_region <= LAST_RX_REGION);
  assign resp = s_axi_rvalid ? s_axi_rresp : s_axi_bresp;

  always_ff @(posedge tx_clk) begin
    if (!tx_rst_raw_n) begin
      open_access <= 1'b0;
    end else if (accept) begin
      open_access <= 1'b1;
      open_read   <= s_axi_arready;
      open_region <= s_axi_arready ? ar_region : aw_region;
      open_offset <= s_axi_arready ? ar_offset : aw_offset;
      open_busy   <= rx_busy_tx;
    end else if (taken) begin
      open_access <= 1'b0;
    end else begin
      open_busy <= open_busy && rx_busy_tx;
    end

    if (!tx_rst_raw_n || !open_access || valid) wait_cycles <= '0;
    else if (wait_cycles != '1) wait_cycles <= wait_cycles + 6'd1;
  end

  always_ff @(posedge tx_clk) begin
    if (started && tx_rst_raw_n) begin
      // Check one response for each access, and no access while one is open
      assert (!(accept && open_access));
      assert (!(valid && !open_access));
      assert (!valid || (s_axi_rvalid == open_read));

      // Check the response comes within the bound
      assert (wait_cycles <= 6'(RESP_BOUND));

      // Check SLVERR while the receive domain stays in reset
      if (valid && open_busy && rx_region) assert (resp == RESP_SLVERR);

      // Check a good read carries its own access's data, never a late answer to an earlier one
      if (s_axi_rvalid && s_axi_rresp == RESP_OKAY && open_region != 4'd0) begin
        assert (s_axi_rdata == {24'd0, open_region, open_offset, 2'b00});
      end
    end
  end

  // Note a unit answer that came after a crossing reset had ended its access
  logic dropped = 1'b0;

  always_ff @(posedge rx_clk) begin
    if (u_dut.u_rx.state == 2'd2 && u_dut.u_rx.abandoned && u_dut.u_rx.sel_ack) dropped <= 1'b1;
  end

  // Show each check can fire
  always_comb begin
    cover (started && valid && rx_region && open_read && resp == RESP_OKAY);
    cover (started && valid && rx_region && open_busy);
    cover (started && wait_cycles == 6'(RESP_BOUND));
    cover (started && dropped && s_axi_rvalid && rx_region && s_axi_rresp == RESP_OKAY);
  end

endmodule

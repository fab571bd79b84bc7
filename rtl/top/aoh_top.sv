// Alora-OHP top level

module aoh_top
  import aoh_pkg::*;
(
    // Clocks and resets
    input logic rx_clk,
    input logic rx_rst_n,
    input logic tx_clk,
    input logic tx_rst_n,
    input logic line_mode,

    // Line receive and transmit
    input  logic [LANES*8-1:0] rx_data,
    input  logic [  PORTS-1:0] rx_los,
    output logic [LANES*8-1:0] tx_data,

    // Drop bus (rx_clk)
    output logic [         LANES*8-1:0] drop_data,
    output logic [           LANES-1:0] drop_spe,
    output logic [           LANES-1:0] drop_j1,
    output logic [           LANES-1:0] drop_v5,
    output logic [           LANES-1:0] drop_ais,
    output logic [QUARTERS*QTIME_W-1:0] drop_tag,

    // Add bus (tx_clk)
    output logic [  LANES-1:0] add_req_spe,
    output logic [  LANES-1:0] add_req_j1,
    output logic [  LANES-1:0] add_req_v5,
    output logic [QTIME_W-1:0] add_tag,
    input  logic [LANES*8-1:0] add_data,

    // Receive DCC (rx_clk)
    output logic [PORTS*8-1:0] rx_sdcc_data,
    output logic [  PORTS-1:0] rx_sdcc_valid,
    output logic [PORTS*8-1:0] rx_ldcc_data,
    output logic [  PORTS-1:0] rx_ldcc_valid,

    // Transmit DCC (tx_clk)
    input  logic [PORTS*8-1:0] tx_sdcc_data,
    input  logic [  PORTS-1:0] tx_sdcc_valid,
    output logic [  PORTS-1:0] tx_sdcc_ready,
    input  logic [PORTS*8-1:0] tx_ldcc_data,
    input  logic [  PORTS-1:0] tx_ldcc_valid,
    output logic [  PORTS-1:0] tx_ldcc_ready,

    // One-second strobe, asynchronous
    input logic pm_strobe,

    // AXI4-Lite (tx_clk)
    input  logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [          31:0] s_axi_wdata,
    input  logic [           3:0] s_axi_wstrb,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [           2:0] s_axi_arprot,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [          31:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Interrupt (tx_clk)
    output logic irq
);

  logic rx_xrst_n;
  logic tx_xrst_n;
  logic rx_busy_tx;
  logic [PORTS-1:0] rx_frame_start;

  // Reset state of each domain, seen by the other
  aoh_rst_xing u_rst_xing (
      .clk_a        (rx_clk),
      .rst_a_n      (rx_rst_n),
      .clk_b        (tx_clk),
      .rst_b_n      (tx_rst_n),
      .xrst_a_n     (rx_xrst_n),
      .xrst_b_n     (tx_xrst_n),
      .peer_a_busy_b(rx_busy_tx)
  );

  // Unit connections
  aoh_cfg_if cfg_rx ();
  aoh_cfg_if cfg_tx ();
  aoh_rx_stream_if s_frm ();
  aoh_rx_stream_if s_line ();
  aoh_rx_stream_if s_ptr ();
  aoh_line_status_if line_st ();
  aoh_ptr_evt_if ptr_evt ();
  aoh_poh_evt_if poh_evt ();
  aoh_es_rd_if es_rd ();
  aoh_tx_stream_if t_gen ();
  aoh_tx_stream_if t_xc ();
  aoh_ndf_if repaired_ndf ();
  aoh_ndf_if spacing_hold ();
  aoh_tx_ca_if tx_ca ();
  aoh_sfsd_if sfsd ();
  aoh_h4_if h4 ();
  aoh_lo_drop_if lo_drop ();
  aoh_lo_add_if lo_add ();
  aoh_vt_evt_if vt_evt ();
  aoh_vt_ca_if vt_ca ();

  // Register regions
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

  for (genvar q = 0; q < PORTS; q++) begin : g_fs
    assign rx_frame_start[q] = s_frm.qt[q].fs;
  end

  // Registers and configuration
  aoh_csr u_csr (
      .tx_clk        (tx_clk),
      .tx_rst_n      (tx_rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_xrst_n     (rx_xrst_n),
      .tx_xrst_n     (tx_xrst_n),
      .rx_busy_tx    (rx_busy_tx),
      .line_mode     (line_mode_e'(line_mode)),
      .rx_frame_start(rx_frame_start),
      .tx_frame_start(t_gen.tt.fs),
      .pm_strobe     (pm_strobe),
      .s_axi_awaddr  (s_axi_awaddr),
      .s_axi_awprot  (s_axi_awprot),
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
      .s_axi_arprot  (s_axi_arprot),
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

  // Receive section
  aoh_rxfrm u_rxfrm (
      .clk       (rx_clk),
      .rst_n     (rx_rst_n),
      .cfg       (cfg_rx),
      .regs      (reg_rxfrm),
      .line_data (rx_data),
      .los       (rx_los),
      .out       (s_frm),
      .status    (line_st),
      .sdcc_data (rx_sdcc_data),
      .sdcc_valid(rx_sdcc_valid)
  );

  // Receive line
  aoh_rxline u_rxline (
      .clk       (rx_clk),
      .rst_n     (rx_rst_n),
      .cfg       (cfg_rx),
      .regs      (reg_rxline),
      .in        (s_frm),
      .out       (s_line),
      .status    (line_st),
      .ldcc_data (rx_ldcc_data),
      .ldcc_valid(rx_ldcc_valid)
  );

  // Pointer interpretation
  aoh_hoptr u_hoptr (
      .clk  (rx_clk),
      .rst_n(rx_rst_n),
      .cfg  (cfg_rx),
      .regs (reg_hoptr),
      .in   (s_line),
      .out  (s_ptr),
      .evt  (ptr_evt)
  );

  // Path overhead
  aoh_hopoh u_hopoh (
      .clk      (rx_clk),
      .rst_n    (rx_rst_n),
      .cfg      (cfg_rx),
      .regs     (reg_hopoh),
      .exp_trace(reg_hopoh_exp),
      .acc_trace(reg_hopoh_acc),
      .in       (s_ptr),
      .evt      (poh_evt),
      .h4       (h4)
  );

  // Error rate monitoring and performance counters
  aoh_bermon u_bermon (
      .clk      (rx_clk),
      .rst_n    (rx_rst_n),
      .cfg      (cfg_rx),
      .regs     (reg_bermon),
      .line_st  (line_st),
      .ptr_evt  (ptr_evt),
      .poh_evt  (poh_evt),
      .pm_strobe(pm_strobe),
      .vt_evt   (vt_evt),
      .sfsd     (sfsd)
  );

  // Low-order processor
`ifdef AOH_HAS_LO
  aoh_lo u_lo (
      .rx_clk  (rx_clk),
      .rx_rst_n(rx_rst_n),
      .tx_clk  (tx_clk),
      .tx_rst_n(tx_rst_n),
      .cfg_rx  (cfg_rx),
      .cfg_tx  (cfg_tx),
      .regs    (reg_lo),
      .regs_tx (reg_lo_tx),
      .in      (s_ptr),
      .h4      (h4),
      .drop    (lo_drop),
      .vt_evt  (vt_evt),
      .add     (lo_add),
      .vt_ca   (vt_ca)
  );
`else
  aoh_reg_absent u_lo_absent (.regs(reg_lo));
  aoh_reg_absent u_lo_tx_absent (.regs(reg_lo_tx));

  // Leave the drop and add buses to the other units
  assign lo_drop.v5 = '0;
  assign lo_drop.ais = '0;
  assign lo_add.req_own = '0;
  assign lo_add.req_spe = '0;
  assign lo_add.req_v5 = '0;
  assign lo_add.own = '0;
  assign lo_add.data = '0;
  assign vt_evt.valid = 1'b0;
  assign vt_evt.vt = '0;
  assign vt_evt.evt = '0;
  assign vt_evt.sdh = 1'b0;
  assign vt_ca.req = 1'b0;
  assign vt_ca.vt = '0;
  assign vt_ca.take = 1'b0;
`endif

  // Elastic stores
  aoh_es u_es (
      .rx_clk   (rx_clk),
      .rx_xrst_n(rx_xrst_n),
      .tx_clk   (tx_clk),
      .tx_rst_n (tx_rst_n),
      .tx_xrst_n(tx_xrst_n),
      .cfg_tx   (cfg_tx),
      .regs     (reg_es),
      .in       (s_ptr),
      .rd       (es_rd)
  );

  // Pointer generation
  aoh_ptrgen u_ptrgen (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .cfg  (cfg_tx),
      .regs (reg_ptrgen),
      .es   (es_rd),
      .ca   (tx_ca),
      .hold (spacing_hold),
      .out  (t_gen)
  );

  // Cross-connect
`ifdef AOH_HAS_XC
  aoh_xc u_xc (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .cfg  (cfg_tx),
      .regs (reg_xc),
      .ca   (tx_ca),
      .in   (t_gen),
      .out  (t_xc),
      .ndf  (repaired_ndf),
      .hold (spacing_hold)
  );
`else
  aoh_xc_bypass u_xc (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .in   (t_gen),
      .out  (t_xc),
      .ndf  (repaired_ndf),
      .hold (spacing_hold)
  );
  aoh_reg_absent u_xc_absent (.regs(reg_xc));
`endif

  // Transmit overhead
  aoh_txoh u_txoh (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .cfg        (cfg_tx),
      .regs       (reg_txoh),
      .trace      (reg_txoh_trace),
      .in         (t_xc),
      .ca         (tx_ca),
      .lo         (lo_add),
      .ndf        (repaired_ndf),
      .line_data  (tx_data),
      .add_req_spe(add_req_spe),
      .add_req_j1 (add_req_j1),
      .add_req_v5 (add_req_v5),
      .add_tag    (add_tag),
      .add_data   (add_data),
      .sdcc_data  (tx_sdcc_data),
      .sdcc_valid (tx_sdcc_valid),
      .sdcc_ready (tx_sdcc_ready),
      .ldcc_data  (tx_ldcc_data),
      .ldcc_valid (tx_ldcc_valid),
      .ldcc_ready (tx_ldcc_ready)
  );

  // Consequent actions, status channel and interrupts
  aoh_alarm u_alarm (
      .rx_clk    (rx_clk),
      .rx_rst_n  (rx_rst_n),
      .rx_xrst_n (rx_xrst_n),
      .tx_clk    (tx_clk),
      .tx_rst_n  (tx_rst_n),
      .tx_xrst_n (tx_xrst_n),
      .rx_busy_tx(rx_busy_tx),
      .cfg_rx    (cfg_rx),
      .cfg_tx    (cfg_tx),
      .regs      (reg_alarm),
      .line_st   (line_st),
      .ptr_evt   (ptr_evt),
      .poh_evt   (poh_evt),
      .sfsd      (sfsd),
      .rx        (s_ptr),
      .lo_drop   (lo_drop),
      .vt_evt    (vt_evt),
      .vt_ca     (vt_ca),
      .tx_tt     (t_gen),
      .ca        (tx_ca),
      .drop_data (drop_data),
      .drop_spe  (drop_spe),
      .drop_j1   (drop_j1),
      .drop_v5   (drop_v5),
      .drop_ais  (drop_ais),
      .drop_tag  (drop_tag),
      .irq       (irq)
  );

endmodule

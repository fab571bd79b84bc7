// Low-order processor of one STS-48 lane

module aoh_lo
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input logic                rx_clk,
    input logic                rx_rst_n,
    input logic                tx_clk,
    input logic                tx_rst_n,
          aoh_cfg_if.snk       cfg_rx,
          aoh_cfg_if.snk       cfg_tx,
          aoh_reg_if.slave     regs,
          aoh_reg_if.slave     regs_tx,
          aoh_rx_stream_if.snk in,
          aoh_h4_if.snk        h4,
          aoh_lo_drop_if.src   drop,
          aoh_vt_evt_if.src    vt_evt,
          aoh_lo_add_if.lo     add,
          aoh_vt_ca_if.lo      vt_ca
);

  // Receive lane and configuration
  lane_sel_t                   rx_sel;
  logic                        rx_restart;
  logic                        rx_cfg_err;
  logic           [       2:0] ca_enable;
  slot_mf_t       [ROUNDS-1:0] slot_mf;
  logic                        vt_cfg_we;
  vt_t                         vt_cfg_vt;
  vt_cfg_t                     vt_cfg_data;

  // Receive pipeline
  rx_pos_t                     pos_ahead;
  rx_pos_t                     pos_now;
  byte_t                       pos_data;
  vc_byte_t                    vc;
  logic                        ca_we;
  vt_t                         ca_vt;
  logic                        ca_ais;
  logic                        j2_we;
  vt_t                         j2_vt;
  byte_t                       j2_data;
  logic                        j2_toggle;
  logic           [   VTS-1:0] tim;
  logic           [   VTS-1:0] trace_stable;

  // Receive register reads
  vt_rd_t                      ptr_rd;
  vt_ptr_status_t              ptr_rdata;
  vt_rd_t                      poh_rd;
  vt_poh_status_t              poh_rdata;

  // Transmit side
  lane_sel_t                   tx_sel;
  logic                        tx_restart;
  logic                        tx_cfg_err;
  vt_rd_t                      tx_cfg_rd;
  vt_tx_cfg_t                  tx_cfg;
  j2_rd_t                      tx_j2_rd;
  byte_t                       tx_j2_data;

  aoh_reg_if exp_win ();
  aoh_reg_if acc_win ();

  // Region 9
  aoh_lo_regs u_regs (
      .clk         (rx_clk),
      .rst_n       (rx_rst_n),
      .cfg         (cfg_rx),
      .regs        (regs),
      .sel         (rx_sel),
      .restart     (rx_restart),
      .cfg_err     (rx_cfg_err),
      .ca_enable   (ca_enable),
      .slot_mf     (slot_mf),
      .vt_cfg_we   (vt_cfg_we),
      .vt_cfg_vt   (vt_cfg_vt),
      .vt_cfg_data (vt_cfg_data),
      .ptr_rd      (ptr_rd),
      .ptr_rdata   (ptr_rdata),
      .poh_rd      (poh_rd),
      .poh_rdata   (poh_rdata),
      .tim         (tim),
      .trace_stable(trace_stable),
      .exp_win     (exp_win),
      .acc_win     (acc_win)
  );

  // Receive byte positions
  aoh_lo_rx_pos u_rx_pos (
      .clk     (rx_clk),
      .rst_n   (rx_rst_n),
      .cfg     (cfg_rx),
      .sel     (rx_sel),
      .restart (rx_restart),
      .in      (in),
      .h4      (h4),
      .ahead   (pos_ahead),
      .now     (pos_now),
      .now_data(pos_data),
      .slot_mf (slot_mf)
  );

  // VT pointers and drop marks
  aoh_lo_rx_ptr u_rx_ptr (
      .clk     (rx_clk),
      .rst_n   (rx_rst_n),
      .cfg     (cfg_rx),
      .sel     (rx_sel),
      .restart (rx_restart),
      .ahead   (pos_ahead),
      .now     (pos_now),
      .now_data(pos_data),
      .drop    (drop),
      .vc      (vc),
      .ca_we   (ca_we),
      .ca_vt   (ca_vt),
      .ca_ais  (ca_ais),
      .rd      (ptr_rd),
      .rdata   (ptr_rdata)
  );

  // VT path overhead and records
  aoh_lo_rx_poh u_rx_poh (
      .clk        (rx_clk),
      .rst_n      (rx_rst_n),
      .cfg        (cfg_rx),
      .sel        (rx_sel),
      .restart    (rx_restart),
      .ca_enable  (ca_enable),
      .vc         (vc),
      .vt_cfg_we  (vt_cfg_we),
      .vt_cfg_vt  (vt_cfg_vt),
      .vt_cfg_data(vt_cfg_data),
      .tim        (tim),
      .evt        (vt_evt),
      .ca_we      (ca_we),
      .ca_vt      (ca_vt),
      .ca_ais     (ca_ais),
      .j2_we      (j2_we),
      .j2_vt      (j2_vt),
      .j2_data    (j2_data),
      .j2_toggle  (j2_toggle),
      .rd         (poh_rd),
      .rdata      (poh_rdata)
  );

  // J2 traces
  aoh_lo_j2 u_j2 (
      .clk         (rx_clk),
      .rst_n       (rx_rst_n),
      .sel         (rx_sel),
      .restart     (rx_restart),
      .j2_we       (j2_we),
      .j2_vt       (j2_vt),
      .j2_data     (j2_data),
      .j2_toggle   (j2_toggle),
      .vt_cfg_we   (vt_cfg_we),
      .vt_cfg_vt   (vt_cfg_vt),
      .vt_cfg_data (vt_cfg_data),
      .exp_win     (exp_win),
      .acc_win     (acc_win),
      .tim         (tim),
      .trace_stable(trace_stable)
  );

  // Region 15
  aoh_lo_tx_regs u_tx_regs (
      .clk      (tx_clk),
      .rst_n    (tx_rst_n),
      .cfg      (cfg_tx),
      .regs     (regs_tx),
      .sel      (tx_sel),
      .restart  (tx_restart),
      .cfg_err  (tx_cfg_err),
      .vt_cfg_rd(tx_cfg_rd),
      .vt_cfg   (tx_cfg),
      .j2_rd    (tx_j2_rd),
      .j2_data  (tx_j2_data)
  );

  // VT add builder
  aoh_lo_tx u_tx (
      .clk      (tx_clk),
      .rst_n    (tx_rst_n),
      .cfg      (cfg_tx),
      .sel      (tx_sel),
      .restart  (tx_restart),
      .add      (add),
      .vt_ca    (vt_ca),
      .vt_cfg_rd(tx_cfg_rd),
      .vt_cfg   (tx_cfg),
      .j2_rd    (tx_j2_rd),
      .j2_data  (tx_j2_data)
  );

  // Tell the counters which rule of the standards the lane follows
  assign vt_evt.sdh = (rx_sel.mapping == MAP_TU12);

  // Gather the status bits shown only in the registers
  logic unused_status;
  assign unused_status = ^{rx_cfg_err, tx_cfg_err};

endmodule

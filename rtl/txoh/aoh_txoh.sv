// Transmit overhead

module aoh_txoh
  import aoh_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
           aoh_cfg_if.snk                     cfg,
           aoh_reg_if.slave                   regs,
           aoh_reg_if.slave                   trace,
           aoh_tx_stream_if.snk               in,
           aoh_tx_ca_if.snk                   ca,
           aoh_lo_add_if.oh                   lo,
           aoh_ndf_if.src                     ndf,
    output logic                [LANES*8-1:0] line_data,
    output logic                [  LANES-1:0] add_req_spe,
    output logic                [  LANES-1:0] add_req_j1,
    output logic                [  LANES-1:0] add_req_v5,
    output logic                [QTIME_W-1:0] add_tag,
    input  logic                [LANES*8-1:0] add_data,
    input  logic                [PORTS*8-1:0] sdcc_data,
    input  logic                [  PORTS-1:0] sdcc_valid,
    output logic                [  PORTS-1:0] sdcc_ready,
    input  logic                [PORTS*8-1:0] ldcc_data,
    input  logic                [  PORTS-1:0] ldcc_valid,
    output logic                [  PORTS-1:0] ldcc_ready
);
  import aoh_txoh_pkg::*;

  logic                              sweep_busy;
  round_t                            sweep_round;
  port_cfg_t [PORTS-1:0]             port_cfg;
  slot_cfg_t [LANES-1:0][ROUNDS-1:0] slot_cfg;
  logic      [PORTS-1:0][       2:0] port_status;
  logic      [      5:0]             frame_count;
  logic                              fetch_start;
  round_t                            j1_round;
  byte_t     [LANES-1:0]             j1_byte;
  byte_t     [LANES-1:0]             pay_data;
  qtime_t                            pay_tt;
  qtime_t                            tag;
  logic      [LANES-1:0]             path_req_spe;
  byte_t     [LANES-1:0]             add_merged;

  // Clear the per-slot tables after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy  <= 1'b1;
      sweep_round <= '0;
    end else if (sweep_busy) begin
      sweep_busy  <= sweep_round != round_t'(ROUNDS - 1);
      sweep_round <= (sweep_round == round_t'(ROUNDS - 1)) ? '0 : sweep_round + 1'b1;
    end
  end

  aoh_txoh_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .regs       (regs),
      .sweep_busy (sweep_busy),
      .sweep_round(sweep_round),
      .port_status(port_status),
      .port_cfg   (port_cfg),
      .slot_cfg   (slot_cfg)
  );

  aoh_txoh_trace u_trace (
      .clk        (clk),
      .rst_n      (rst_n),
      .trace      (trace),
      .sweep_busy (sweep_busy),
      .sweep_round(sweep_round),
      .slot_cfg   (slot_cfg),
      .frame_count(frame_count),
      .fetch_start(fetch_start),
      .j1_round   (j1_round),
      .j1_byte    (j1_byte)
  );

  aoh_txoh_path u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .line_mode    (cfg.mode),
      .port_std     (cfg.std),
      .ctype        (cfg.ctype),
      .in_data      (in.data),
      .in_mark      (in.mark),
      .in_tt        (in.tt),
      .in_src_change(in.src_change),
      .ndf_heads    (ndf.slot),
      .ndf_round    (ndf.round),
      .slot_ca      (ca.ca),
      .rei_p_take   (ca.rei_p_take),
      .rei_p_round  (ca.rei_p_round),
      .rei_p_count  (ca.rei_p_count),
      .sweep_busy   (sweep_busy),
      .sweep_round  (sweep_round),
      .slot_cfg     (slot_cfg),
      .frame_count  (frame_count),
      .fetch_start  (fetch_start),
      .j1_round     (j1_round),
      .j1_byte      (j1_byte),
      .add_req_spe  (path_req_spe),
      .add_req_j1   (add_req_j1),
      .pre_spe      (lo.pre_spe),
      .pre_j1       (lo.pre_j1),
      .pre_tag      (lo.pre_tag),
      .add_tag      (tag),
      .add_data     (add_merged),
      .pay_data     (pay_data),
      .pay_tt       (pay_tt)
  );

  assign add_tag = tag;

  // Share the add bus with the low-order side
  assign add_req_spe = (path_req_spe & ~lo.req_own) | (lo.req_spe & lo.req_own);
  assign add_req_v5 = lo.req_v5 & lo.req_own;
  assign lo.add_data = add_data;

  for (genvar l = 0; l < LANES; l++) begin : g_lo_data
    assign add_merged[l] = lo.own[l] ? lo.data[l] : add_data[8*l+:8];
  end

  aoh_txoh_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .line_mode  (cfg.mode),
      .port_std   (cfg.std),
      .port_cfg   (port_cfg),
      .pay_data   (pay_data),
      .pay_tt     (pay_tt),
      .frame_phase(frame_count[3:0]),
      .sweep_busy (sweep_busy),
      .sweep_round(sweep_round),
      .rdi_l      (ca.rdi_l),
      .rx_lost    (ca.rx_lost),
      .pass       (ca.pass),
      .rei_l_take (ca.rei_l_take),
      .rei_l_count(ca.rei_l_count),
      .sdcc_data  (sdcc_data),
      .sdcc_valid (sdcc_valid),
      .sdcc_ready (sdcc_ready),
      .ldcc_data  (ldcc_data),
      .ldcc_valid (ldcc_valid),
      .ldcc_ready (ldcc_ready),
      .port_status(port_status),
      .line_data  (line_data)
  );

endmodule

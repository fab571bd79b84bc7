// Transmit overhead assertions

module aoh_txoh_chk
  import aoh_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      sweep_busy,
    input logic                                      reg_req,
    input logic                                      reg_ack,
    input logic                                      trace_req,
    input logic                                      trace_ack,
    input logic       [LANES-1:0]                    add_req_spe,
    input logic       [LANES-1:0]                    add_req_j1,
    input logic       [LANES-1:0]                    add_req_v5,
    input logic       [PORTS-1:0]                    sdcc_ready,
    input logic       [PORTS-1:0]                    ldcc_ready,
    input logic       [PORTS-1:0][              2:0] port_status,
    input logic       [PORTS-1:0]                    rei_l_take,
    input logic       [LANES-1:0]                    rei_p_take,
    input logic                                      trace_clear,
    input logic                                      trace_ram_we,
    input logic       [     31:0]                    trace_ram_wdata,
    input qtime_t                                    in_tt,
    input line_mode_e                                mode,
    input ctype_e     [LANES-1:0][STS3_PER_LANE-1:0] ctype,
    input logic       [LANES-1:0]                    ndf_heads,
    input round_t                                    ndf_round
);

  logic reg_open;
  logic trace_open;

  // Track the access in flight of each region
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_open   <= 1'b0;
      trace_open <= 1'b0;
    end else begin
      if (reg_req) begin
        reg_open <= 1'b1;
      end else if (reg_ack) begin
        reg_open <= 1'b0;
      end
      if (trace_req) begin
        trace_open <= 1'b1;
      end else if (trace_ack) begin
        trace_open <= 1'b0;
      end
    end
  end

  // Every request is answered within 64 cycles
  aoh_window_chk #(
      .WHAT("txoh: register access not answered within 64 cycles")
  ) a_reg_answer (
      .clk   (clk),
      .enable(rst_n),
      .start (reg_req),
      .done  (reg_ack)
  );

  aoh_window_chk #(
      .WHAT("txoh: trace access not answered within 64 cycles")
  ) a_trace_answer (
      .clk   (clk),
      .enable(rst_n),
      .start (trace_req),
      .done  (trace_ack)
  );

  // No answer without a request, and one answer per request
  a_reg_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> reg_open);
  a_trace_no_stray :
  assert property (@(posedge clk) disable iff (!rst_n) trace_ack |-> trace_open);
  a_reg_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |=> !reg_ack);
  a_trace_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) trace_ack |=> !trace_ack);

  // Nothing is accepted or requested during reset and the sweep
  a_quiet_in_reset :
  assert property (@(posedge clk) (!rst_n || sweep_busy) |-> (sdcc_ready == '0) && (ldcc_ready == '0));
  a_no_add_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |=> (add_req_spe == '0) && (add_req_j1 == '0));
  a_v5_not_spe :
  assert property (@(posedge clk) disable iff (!rst_n) (add_req_v5 & add_req_spe) == '0);
  a_no_v5_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |=> (add_req_v5 == '0));

  // The sweep follows every reset
  a_sweep_after_reset :
  assert property (@(posedge clk) !rst_n |=> sweep_busy);

  // A DCC buffer is ready whenever it has room
  for (genvar p = 0; p < PORTS; p++) begin : g_dcc
    a_sdcc_ready :
    assert property (@(posedge clk) disable iff (!rst_n) (!sweep_busy && port_status[p][1]) |-> sdcc_ready[p]);
    a_ldcc_ready :
    assert property (@(posedge clk) disable iff (!rst_n) (!sweep_busy && port_status[p][2]) |-> ldcc_ready[p]);
  end

  // A slot's first trace write clears its 16 words and is answered within 21 cycles
  a_trace_clear_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      trace_clear |-> trace_ram_we && trace_ram_wdata == '0);
  a_trace_clear_length :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      trace_clear
  ) |-> trace_clear [* 16] ##1 !trace_clear);
  aoh_window_chk #(
      .LAST(21),
      .WHAT("txoh: first trace write not answered within 21 cycles")
  ) a_trace_first_write (
      .clk   (clk),
      .enable(rst_n),
      .start (trace_req && !sweep_busy),
      .done  (trace_ack)
  );

  // REI-L is taken once per frame and REI-P never during the sweep
  a_rei_l_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) (rei_l_take != '0) |=> (rei_l_take == '0));
  a_no_rei_p_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> (rei_p_take == '0));


  // Repaired NDF reports: heads only, one cycle after their H2 and never in the sweep
  import aoh_txoh_pkg::is_head;

  logic [LANES-1:0] report_head;

  for (genvar l = 0; l < LANES; l++) begin : g_report
    assign report_head[l] = is_head(ctype[l][ndf_round[3:0]], lane_t'(l), ndf_round, mode);
  end

  a_ndf_at_h2 :
  assert property (@(posedge clk) disable iff (!rst_n) ndf_heads != '0 |-> $past(
      in_tt.row == 4'd3 && in_tt.col == 7'd1
  ) && ndf_round == $past(
      in_tt.round
  ));
  a_ndf_heads_only :
  assert property (@(posedge clk) disable iff (!rst_n) (ndf_heads & ~report_head) == '0);
  a_no_ndf_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) $past(sweep_busy) |-> ndf_heads == '0);

endmodule

bind aoh_txoh aoh_txoh_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep_busy     (sweep_busy),
    .reg_req        (regs.req),
    .reg_ack        (regs.ack),
    .trace_req      (trace.req),
    .trace_ack      (trace.ack),
    .add_req_spe    (add_req_spe),
    .add_req_j1     (add_req_j1),
    .add_req_v5     (add_req_v5),
    .sdcc_ready     (sdcc_ready),
    .ldcc_ready     (ldcc_ready),
    .port_status    (port_status),
    .rei_l_take     (ca.rei_l_take),
    .rei_p_take     (ca.rei_p_take),
    .trace_clear    (u_trace.clear_active),
    .trace_ram_we   (u_trace.ram_we),
    .trace_ram_wdata(u_trace.ram_wdata),
    .in_tt          (in.tt),
    .mode           (cfg.mode),
    .ctype          (cfg.ctype),
    .ndf_heads      (ndf.slot),
    .ndf_round      (ndf.round)
);

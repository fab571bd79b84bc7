// Path overhead assertions

module aoh_hopoh_chk
  import aoh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clearing,
    input qtime_t [QUARTERS-1:0] qt,
    input logic regs_req,
    input logic regs_ack,
    input logic exp_req,
    input logic exp_ack,
    input logic acc_req,
    input logic acc_ack,
    input logic [LANES-1:0] evt_valid,
    input poh_evt_t [LANES-1:0] evt_rec,
    input logic [LANES-1:0] queue_ready,
    input logic [LANES-1:0] queue_pop
);

  localparam int REG_LATENCY_MAX = 50;

  logic regs_open;
  logic exp_open;
  logic acc_open;

  // Region 5 answers within 50 cycles of its request, of the end of the clearing sweep or of
  // a new alignment of the stream timing, and never during the sweep
  logic [6:0] regs_wait;
  round_t [QUARTERS-1:0] round_last;
  logic [QUARTERS-1:0] round_jump;
  logic [3:0] jump_seen;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUARTERS; q++) begin
      round_last[q] <= qt[q].round;
    end
  end

  always_comb begin
    for (int q = 0; q < QUARTERS; q++) begin
      round_jump[q] = (qt[q].round != ((round_last[q] == round_t'(ROUNDS - 1)) ? '0 :
                                       round_last[q] + 1'b1));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      jump_seen <= '0;
    end else begin
      jump_seen <= {jump_seen[2:0], |round_jump};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || regs_ack || clearing || (jump_seen != '0)) begin
      regs_wait <= '0;
    end else if (regs_open || regs_req) begin
      regs_wait <= regs_wait + 1'b1;
    end
  end

  a_regs_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_open && !regs_ack |-> 32'(regs_wait) < REG_LATENCY_MAX)
  else $error("hopoh: region 5 access not answered within %0d cycles", REG_LATENCY_MAX);

  a_regs_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !regs_ack)
  else $error("hopoh: region 5 access answered during the clearing sweep");

  // Trace windows answer within 64 cycles with a single pulse
  aoh_window_chk #(
      .WHAT("hopoh: expected trace access not answered within 64 cycles")
  ) a_exp_ack (
      .clk   (clk),
      .enable(rst_n),
      .start (exp_req),
      .done  (exp_ack)
  );

  aoh_window_chk #(
      .WHAT("hopoh: accepted trace access not answered within 64 cycles")
  ) a_acc_ack (
      .clk   (clk),
      .enable(rst_n),
      .start (acc_req),
      .done  (acc_ack)
  );

  a_regs_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |=> !regs_ack);
  a_exp_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) exp_ack |=> !exp_ack);
  a_acc_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |=> !acc_ack);

  // Acknowledge only a request that is still open
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs_open <= 1'b0;
      exp_open  <= 1'b0;
      acc_open  <= 1'b0;
    end else begin
      regs_open <= regs_req || (regs_open && !regs_ack);
      exp_open  <= exp_req || (exp_open && !exp_ack);
      acc_open  <= acc_req || (acc_open && !acc_ack);
    end
  end

  a_regs_open :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack |-> regs_open);
  a_exp_open :
  assert property (@(posedge clk) disable iff (!rst_n) exp_ack |-> exp_open);
  a_acc_open :
  assert property (@(posedge clk) disable iff (!rst_n) acc_ack |-> acc_open);

  // Trace engine takes one queue at a time, never an empty one
  a_pop_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(queue_pop));
  a_pop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_pop & ~queue_ready) == '0);

  // Record counts stay in range
  logic [LANES-1:0] evt_out_of_range;

  for (genvar l = 0; l < LANES; l++) begin : g_evt
    assign evt_out_of_range[l] = evt_valid[l] && ((evt_rec[l].b3_errors > 4'd8) ||
                                                  (evt_rec[l].rei > 4'd8));
  end

  a_evt_range :
  assert property (@(posedge clk) disable iff (!rst_n) evt_out_of_range == '0)
  else $error("hopoh: lanes %b sent a count above 8", evt_out_of_range);

endmodule

module aoh_hopoh_jq_chk
  import aoh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enqueue,
    input logic dequeue,
    input logic [5:0] count,
    input logic [ROUNDS-1:0] pending
);

  // One entry per pending slot, so a queue of 48 entries cannot overflow
  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(enqueue && !dequeue && count >= 6'(ROUNDS)) && count <= 6'(ROUNDS) &&
      32'(count) == $countones(
      pending
  ))
  else $error("hopoh: trace queue count %0d overflows or differs from its pending slots", count);

endmodule

module aoh_hopoh_lane_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       clearing,
    input logic       op_go,
    input logic [3:0] next_place
);

  // A slot's place stops at the byte after N1
  a_place_range :
  assert property (@(posedge clk) disable iff (!rst_n) next_place <= 4'd9)
  else $error("hopoh: POH place %0d past the end of the SPE", next_place);

  // No register access reaches a lane table during the clearing sweep
  a_op_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !op_go)
  else $error("hopoh: register access served during the clearing sweep");

endmodule

bind aoh_hopoh aoh_hopoh_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .clearing   (clearing),
    .qt         (in.qt),
    .regs_req   (regs.req),
    .regs_ack   (regs.ack),
    .exp_req    (exp_trace.req),
    .exp_ack    (exp_trace.ack),
    .acc_req    (acc_trace.req),
    .acc_ack    (acc_trace.ack),
    .evt_valid  (evt.valid),
    .evt_rec    (evt.evt),
    .queue_ready(queue_ready),
    .queue_pop  (queue_pop)
);

bind aoh_hopoh_jq aoh_hopoh_jq_chk u_jq_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .enqueue(enqueue),
    .dequeue(dequeue),
    .count  (count),
    .pending(pending)
);

bind aoh_hopoh_lane aoh_hopoh_lane_chk u_lane_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clearing  (clearing),
    .op_go     (op_go),
    .next_place(entry_next.next_place)
);

// Pointer generation checker

module aoh_ptrgen_chk
  import aoh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input qtime_t             tt,
    input logic   [LANES-1:0] mark,
    input logic   [LANES-1:0] spe,
    input logic   [LANES-1:0] j1,
    input logic   [LANES-1:0] src_change,
    input logic   [LANES-1:0] cmd_read,
    input logic   [LANES-1:0] cmd_poll,
    input logic   [LANES-1:0] cmd_center,
    input logic   [LANES-1:0] cmd_adjust,
    input logic   [LANES-1:0] hold_slot,
    input logic               reg_req,
    input logic               reg_ack,
    input logic               reg_open
);

  logic h1h2;
  logic toh;

  assign h1h2 = (tt.row == 4'd3) && (tt.col <= 7'd1);
  assign toh  = tt.col < 7'(TOH_COLS);

  // Transmit frame counter
  assert property (@(posedge clk) disable iff (!rst_n)
      tt.round != round_t'(ROUNDS - 1) |=> tt.round == $past(
      tt.round
  ) + round_t'(1))
  else $error("ptrgen: round did not advance");

  assert property (@(posedge clk) disable iff (!rst_n)
      tt.fs |-> (tt.row == '0 && tt.col == '0 && tt.round == '0))
  else $error("ptrgen: frame start away from row 0, column 0, round 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      tt.row < row_t'(ROWS) && tt.col < col_t'(COLS) && tt.round < round_t'(ROUNDS))
  else $error("ptrgen: frame position out of range");

  // Output marks
  assert property (@(posedge clk) disable iff (!rst_n) mark != '0 |-> h1h2)
  else $error("ptrgen: justification mark away from H1 and H2");

  assert property (@(posedge clk) disable iff (!rst_n) src_change == '0)
  else $error("ptrgen: source change flag set");

  assert property (@(posedge clk) disable iff (!rst_n) (j1 & ~spe) == '0)
  else $error("ptrgen: J1 mark on a byte outside the SPE");

  assert property (@(posedge clk) disable iff (!rst_n)
      toh && !(tt.row == 4'd3 && tt.col == 7'd2) |-> spe == '0)
  else $error("ptrgen: SPE byte in the transport overhead");

  // Store commands
  logic [LANES-1:0] commands_many;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign commands_many[l] = !$onehot0({cmd_read[l], cmd_poll[l], cmd_center[l], cmd_adjust[l]});
  end

  assert property (@(posedge clk) disable iff (!rst_n) commands_many == '0)
  else $error("ptrgen: lanes %b sent more than one command", commands_many);

  // Spacing restarts come after the decisions of a frame and long before those of the next
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_slot != '0 |-> tt.row == 4'd3 && tt.col >= 7'd1 && tt.col < 7'd20)
  else $error("ptrgen: spacing restart outside row 3, columns 1 to 19");

  // Register handshake
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> reg_open || $past(reg_open))
  else $error("ptrgen: register answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |=> !reg_ack)
  else $error("ptrgen: register answer longer than one cycle");

  aoh_window_chk #(
      .WHAT("ptrgen: register access not answered within 64 cycles")
  ) u_reg_answer (
      .clk   (clk),
      .enable(rst_n),
      .start (reg_req),
      .done  (reg_ack)
  );

endmodule

bind aoh_ptrgen aoh_ptrgen_chk u_ptrgen_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tt        (out.tt),
    .mark      (out.mark),
    .spe       (out.spe),
    .j1        (out.j1),
    .src_change(out.src_change),
    .cmd_read  (es.read),
    .cmd_poll  (es.poll),
    .cmd_center(es.center),
    .cmd_adjust(es.adjust),
    .hold_slot (hold_slot),
    .reg_req   (regs.req),
    .reg_ack   (regs.ack),
    .reg_open  (pending)
);

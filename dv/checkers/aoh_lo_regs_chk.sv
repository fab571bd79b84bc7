// Low-order receive register checker

module aoh_lo_regs_chk (
    input logic clk,
    input logic rst_n,
    input logic clearing,
    input logic req,
    input logic ack,
    input logic err,
    input logic busy
);

  // Check every access is answered within 16 cycles unless a clearing sweep holds it
  reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) req && !clearing |-> ##[1:16] (ack || clearing))
  else $error("aoh_lo_regs: access not answered within 16 cycles");

  reg_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) ack |-> !err)
  else $error("aoh_lo_regs: error response");

  // Check the access engine stops at its answer, so no table step runs without an access
  reg_idle_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) ack && !req |=> !busy)
  else $error("aoh_lo_regs: access engine still busy after its answer");

endmodule

bind aoh_lo_regs aoh_lo_regs_chk u_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .clearing(clearing),
    .req     (regs.req),
    .ack     (regs.ack),
    .err     (regs.err),
    .busy    (busy)
);

// Cross-connect checker

module aoh_xc_chk
  import aoh_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input qtime_t             in_tt,
    input qtime_t             out_tt,
    input logic   [LANES-1:0] out_spe,
    input logic   [LANES-1:0] out_j1,
    input logic   [LANES-1:0] out_ais,
    input logic   [LANES-1:0] out_mark,
    input logic   [LANES-1:0] src_change,
    input logic               live,
    input logic               ready,
    input logic               write_bank,
    input logic               read_bank,
    input logic               active,
    input logic               fs1,
    input logic               swap_pending,
    input logic               swap_done,
    input logic               map_we,
    input logic               copy1,
    input logic               copy_busy,
    input round_t             round1,
    input logic               reg_req,
    input logic               reg_ack,
    input logic               reg_open
);

  // Output timing
  /* verilator lint_off TICKCOUNT */
  assert property (@(posedge clk) disable iff (!rst_n) live |-> out_tt == $past(in_tt, 48))
  else $error("xc: out.tt is not in.tt of 48 cycles earlier");
  /* verilator lint_on TICKCOUNT */

  assert property (@(posedge clk) disable iff (!rst_n)
      !live |=> (out_spe | out_j1 | out_ais | out_mark | src_change) == '0)
  else $error("xc: output flag set before the buffers are filled");

  assert property (@(posedge clk) disable iff (!rst_n)
      src_change != '0 |-> out_tt.row == 4'd3 && out_tt.col <= 7'd1)
  else $error("xc: source change flag away from H1 and H2");

  // Buffer banks
  assert property (@(posedge clk) disable iff (!rst_n)
      live && in_tt.round < 6'(ROUNDS - 2) |-> write_bank != read_bank)
  else $error("xc: buffer bank written and read in one cycle");

  // Map banks and swaps
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active
  ) |-> $past(
      fs1 && swap_pending
  ))
  else $error("xc: banks swapped away from the frame start");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      swap_pending
  ) |-> $past(
      swap_done
  ))
  else $error("xc: swap request dropped before the swap");

  assert property (@(posedge clk) disable iff (!rst_n)
      map_we |-> ready && !swap_pending && !copy_busy)
  else $error("xc: map written while a swap or copy is pending or during the table clear");

  // Bank copy: never with a swap, one whole column of rounds from round 0
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> !swap_pending)
  else $error("xc: copy and swap pending together");

  assert property (@(posedge clk) disable iff (!rst_n) copy1 && !$past(copy1) |-> round1 == '0)
  else $error("xc: copy started away from round 0");

  assert property (@(posedge clk) disable iff (!rst_n) copy1 && round1 != 6'(ROUNDS - 1) |=> copy1)
  else $error("xc: copy stopped before round 47");

  aoh_window_chk #(
      .FIRST(0),
      .LAST (97),
      .WHAT ("xc: copy busy for more than 97 cycles")
  ) u_copy_end (
      .clk   (clk),
      .enable(rst_n),
      .start (copy_busy),
      .done  (!copy_busy)
  );

  // Register handshake
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> $past(reg_open))
  else $error("xc: register answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |=> !reg_ack)
  else $error("xc: register answer longer than one cycle");

  aoh_window_chk #(
      .WHAT("xc: register access not answered within 64 cycles")
  ) u_reg_answer (
      .clk   (clk),
      .enable(rst_n),
      .start (reg_req && !reg_open),
      .done  (reg_ack)
  );

endmodule

bind aoh_xc aoh_xc_chk u_xc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_tt       (in.tt),
    .out_tt      (out.tt),
    .out_spe     (out.spe),
    .out_j1      (out.j1),
    .out_ais     (out.ais),
    .out_mark    (out.mark),
    .src_change  (out.src_change),
    .live        (live),
    .ready       (ready),
    .write_bank  (in.tt.col[0]),
    .read_bank   (bank4),
    .active      (active),
    .fs1         (fs1),
    .swap_pending(swap_pending),
    .swap_done   (swap_done),
    .map_we      (map_we),
    .copy1       (copy1),
    .copy_busy   (copy_busy),
    .round1      (round1),
    .reg_req     (regs.req),
    .reg_ack     (regs.ack),
    .reg_open    (open)
);

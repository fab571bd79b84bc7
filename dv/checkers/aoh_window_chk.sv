// Answer window checker

module aoh_window_chk #(
    parameter int    FIRST = 1,
    parameter int    LAST  = 64,
    parameter string WHAT  = "answer missing"
) (
    input logic clk,
    input logic enable,
    input logic start,
    input logic done
);

  // Checks start |-> ##[FIRST:LAST] done. Open starts wait in a shift register rather than in
  // a sequence, because the simulator evaluates every state of a long sequence in every cycle.
  // A done answers every earlier start, and with FIRST = 0 the start of its own cycle too.
  logic [LAST-1:0] waiting;
  logic            start_waits;

  assign start_waits = start && !(FIRST == 0 && done);

  always_ff @(posedge clk) begin
    if (!enable) begin
      waiting <= '0;
    end else if (done) begin
      waiting <= LAST'(start_waits);
    end else begin
      waiting <= {waiting[LAST-2:0], start_waits};
    end
  end

  // Fail the oldest start that reaches LAST cycles without an answer
  answered :
  assert property (@(posedge clk) disable iff (!enable) waiting[LAST-1] |-> done)
  else $error("%s", WHAT);

  if (FIRST != 0 && FIRST != 1) begin : g_first
    $error("window checker takes FIRST of 0 or 1");
  end

endmodule

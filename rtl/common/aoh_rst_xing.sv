// Reset-state handshake between two clock domains

module aoh_rst_xing (
    input  logic clk_a,
    input  logic rst_a_n,
    input  logic clk_b,
    input  logic rst_b_n,
    output logic xrst_a_n,
    output logic xrst_b_n,
    output logic peer_a_busy_b
);

  localparam int BUSY = 1;

  logic [1:0] state_a;
  logic [1:0] state_b;
  logic [1:0] echo_a;
  logic [1:0] echo_b;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read in full only by the checker, which follows the requests each side takes
  logic [1:0] state_b_seen_a;
  logic [1:0] state_a_seen_b;
  /* verilator lint_on UNUSEDSIGNAL */

  // Let half a take the busy flag of domain b at once, so that it stops in the
  // cycle in which the reset read pointers of b reach it.
  aoh_rst_xing_half #(
      .STOP_ON_PEER_BUSY(1'b1)
  ) u_half_a (
      .clk            (clk_a),
      .rst_n          (rst_a_n),
      .peer_state     (state_b),
      .peer_echo      (echo_b),
      .state          (state_a),
      .echo           (echo_a),
      .peer_state_seen(state_b_seen_a),
      .xrst_n         (xrst_a_n)
  );

  // Let half b wait one cycle more, because peer_a_busy_b must rise one cycle
  // before xrst_b_n falls.
  aoh_rst_xing_half #(
      .STOP_ON_PEER_BUSY(1'b0)
  ) u_half_b (
      .clk            (clk_b),
      .rst_n          (rst_b_n),
      .peer_state     (state_a),
      .peer_echo      (echo_a),
      .state          (state_b),
      .echo           (echo_b),
      .peer_state_seen(state_a_seen_b),
      .xrst_n         (xrst_b_n)
  );

  assign peer_a_busy_b = state_a_seen_b[BUSY];

endmodule

// Reset crossing proof harness

module aoh_rst_xing_formal #(
    parameter int RATIO = 3,
    parameter int CHECK = 0
) (
    input logic clk_a,
    input logic rst_a_in,
    input logic clk_b,
    input logic rst_b_in
);

  localparam int SEEN_BOUND_A = 2;
  localparam int SEEN_BOUND_B = 3;
  localparam int CHECK_HANDSHAKE = 0;
  localparam int CHECK_SEEN = 1;
  localparam int CHECK_TIME = 2;

  // Release times on one clock, in edges after the last reset edge
  localparam int LONE_A_SELF = 16;
  localparam int LONE_A_PEER = 18;
  localparam int LONE_B_SELF = 16;
  localparam int LONE_B_PEER = 18;
  localparam int REPEAT_SELF = 28;
  localparam int REPEAT_PEER = 27;

  logic rst_a_n;
  logic rst_b_n;
  logic xrst_a_n;
  logic xrst_b_n;
  logic peer_a_busy_b;

  aoh_rst_xing u_dut (
      .clk_a        (clk_a),
      .rst_a_n      (rst_a_n),
      .clk_b        (clk_b),
      .rst_b_n      (rst_b_n),
      .xrst_a_n     (xrst_a_n),
      .xrst_b_n     (xrst_b_n),
      .peer_a_busy_b(peer_a_busy_b)
  );

  aoh_clock_ratio #(
      .RATIO(RATIO)
  ) u_clocks (
      .clk_a(clk_a),
      .clk_b(clk_b)
  );

  // Launch each raw reset from a flop of its own clock, as a synchronous reset is
  logic [1:0] start_a = '0;
  logic [1:0] start_b = '0;
  logic       started;

  always_ff @(posedge clk_a) begin
    if (start_a != 2'd3) start_a <= start_a + 2'd1;
    rst_a_n <= rst_a_in;
  end

  always_ff @(posedge clk_b) begin
    if (start_b != 2'd3) start_b <= start_b + 2'd1;
    rst_b_n <= rst_b_in;
  end

  assign started = (start_a == 2'd3) && (start_b == 2'd3);

  // Hold both raw resets until each clock has had three edges, as at power-up,
  // because the flops start at random
  always_comb begin
    if (!started) assume (!rst_a_n && !rst_b_n);
  end

  // Number the reset episodes of each domain
  logic [1:0] episode_a = '0;
  logic [1:0] episode_b = '0;
  logic [1:0] episode_a_next;
  logic [1:0] episode_b_next;
  logic       raw_a_last = 1'b1;
  logic       raw_b_last = 1'b1;

  assign episode_a_next = episode_a + 2'(!rst_a_n && raw_a_last);
  assign episode_b_next = episode_b + 2'(!rst_b_n && raw_b_last);

  always_ff @(posedge clk_a) begin
    raw_a_last <= rst_a_n;
    episode_a  <= episode_a_next;
  end

  always_ff @(posedge clk_b) begin
    raw_b_last <= rst_b_n;
    episode_b  <= episode_b_next;
  end

  // Note the other domain's episodes at each edge at which a half is at rest,
  // that is held in reset or still in the state its last reset gave it. The
  // own episodes need no note, because a half is at rest on the first edge of
  // its own reset (checked below).
  logic       held_a = 1'b1;
  logic       held_b = 1'b1;
  logic [1:0] rest_a = '0;
  logic [1:0] rest_b = '0;

  always_ff @(posedge clk_a) begin
    held_a <= !xrst_a_n;
    if (held_a || !xrst_a_n) rest_a <= episode_b;
  end

  always_ff @(posedge clk_b) begin
    held_b <= !xrst_b_n;
    if (held_b || !xrst_b_n) rest_b <= episode_a;
  end

  // Check a half starts to run only when the other half has been at rest
  // since the start of the latest episode of either domain
  logic release_a;
  logic release_b;
  logic stale_a = 1'b0;
  logic stale_b = 1'b0;

  assign release_a = held_a && xrst_a_n;
  assign release_b = held_b && xrst_b_n;

  always_ff @(posedge clk_a) stale_a <= release_a && (rest_b != episode_a);
  always_ff @(posedge clk_b) stale_b <= release_b && (rest_a != episode_b);

  // Check a running half enters reset within a bound after an episode of the other domain
  logic [1:0] seen_b_in_a = '0;
  logic [1:0] seen_a_in_b = '0;
  logic [2:0] wait_a = '0;
  logic [2:0] wait_b = '0;

  always_ff @(posedge clk_a) begin
    if (!xrst_a_n) seen_b_in_a <= episode_b;
    wait_a <= (seen_b_in_a != episode_b) && xrst_a_n && (wait_a != 3'd7) ? wait_a + 3'd1 : '0;
  end

  always_ff @(posedge clk_b) begin
    if (!xrst_b_n) seen_a_in_b <= episode_a;
    wait_b <= (seen_a_in_b != episode_a) && xrst_b_n && (wait_b != 3'd7) ? wait_b + 3'd1 : '0;
  end

  // Check each half is held while its own domain is in reset
  logic own_a;
  logic own_b;

  assign own_a = rst_a_n || !xrst_a_n;
  assign own_b = rst_b_n || !xrst_b_n;

  // Number the requests of each side and note the latest one that the other
  // side saw while its half was held. The numbers cross in plain flops beside
  // the unit's synchronizer, so they are sampled at the same edges.
  logic       request_a;
  logic       request_b;
  logic       request_a_last = 1'b0;
  logic       request_b_last = 1'b0;
  logic [1:0] number_a = '0;
  logic [1:0] number_b = '0;
  logic [1:0] shown_a;
  logic [1:0] shown_b;
  logic [1:0] number_a_meta = '0;
  logic [1:0] number_b_meta = '0;
  logic [1:0] number_a_at_b = '0;
  logic [1:0] number_b_at_a = '0;
  logic [1:0] taken_by_b = '0;
  logic [1:0] taken_by_a = '0;

  assign request_a = u_dut.state_a == 2'b11;
  assign request_b = u_dut.state_b == 2'b11;
  assign shown_a = number_a + 2'(request_a && !request_a_last);
  assign shown_b = number_b + 2'(request_b && !request_b_last);

  always_ff @(posedge clk_a) begin
    request_a_last <= request_a;
    number_a <= shown_a;
    number_b_meta <= shown_b;
    number_b_at_a <= number_b_meta;
    if (u_dut.state_b_seen_a[0] && !xrst_a_n) taken_by_a <= number_b_at_a;
  end

  always_ff @(posedge clk_b) begin
    request_b_last <= request_b;
    number_b <= shown_b;
    number_a_meta <= shown_a;
    number_a_at_b <= number_a_meta;
    if (u_dut.state_a_seen_b[0] && !xrst_b_n) taken_by_b <= number_a_at_b;
  end

  // Check a request is withdrawn only after the other side saw that request
  // with its half held, so no request takes the acknowledge of an earlier one
  logic drop_a;
  logic drop_b;

  assign drop_a = request_a_last && !request_a;
  assign drop_b = request_b_last && !request_b;

  // Count the edges since the last reset edge of either domain, on one clock
  logic [4:0] since = '0;
  logic       lone_a = 1'b0;
  logic       lone_b = 1'b0;
  logic       last_a = 1'b0;
  logic       last_b = 1'b0;
  logic       quiet;

  assign quiet = rst_a_n && rst_b_n;

  always_ff @(posedge clk_a) begin
    if (!quiet) since <= '0;
    else if (since != '1) since <= since + 5'd1;
  end

  // Note which domain alone was in reset in the last reset cycle
  always_ff @(posedge clk_a) begin
    if (!quiet) begin
      last_a <= rst_b_n;
      last_b <= rst_a_n;
    end
  end

  // Mark a reset of one domain that starts while both halves run, until a
  // reset of the other domain
  always_ff @(posedge clk_a) begin
    if (!rst_b_n) lone_a <= 1'b0;
    else if (!rst_a_n && raw_a_last) lone_a <= !held_a && !held_b;
    if (!rst_a_n) lone_b <= 1'b0;
    else if (!rst_b_n && raw_b_last) lone_b <= !held_a && !held_b;
  end

  // Prove each group of checks in a task of its own, which the solver closes
  // faster than all together
  always_comb begin
    if (started && CHECK == CHECK_HANDSHAKE) begin
      assert (!stale_a && !stale_b && own_a && own_b);
      assert (!drop_a || taken_by_b == number_a);
      assert (!drop_b || taken_by_a == number_b);
    end
    if (started && CHECK == CHECK_SEEN) assert (wait_a <= 3'(SEEN_BOUND_A) && wait_b <= 3'(SEEN_BOUND_B));
    if (started && quiet && CHECK == CHECK_TIME) begin
      assert (!(lone_a && since >= 5'(LONE_A_SELF)) || xrst_a_n);
      assert (!(lone_a && since >= 5'(LONE_A_PEER)) || xrst_b_n);
      assert (!(lone_b && since >= 5'(LONE_B_SELF)) || xrst_b_n);
      assert (!(lone_b && since >= 5'(LONE_B_PEER)) || xrst_a_n);
      assert (!(since >= 5'(REPEAT_SELF)) || xrst_a_n && xrst_b_n);
      assert (!(last_a && since >= 5'(REPEAT_PEER)) || xrst_b_n);
      assert (!(last_b && since >= 5'(REPEAT_PEER)) || xrst_a_n);
    end
  end

  // Show each check can fire, and both halves run again after repeated episodes
  always_comb begin
    if (CHECK != CHECK_TIME) begin
      cover (started && release_a && episode_b == 2'd2 && episode_a == 2'd1);
      cover (started && release_b && episode_a == 2'd2 && episode_b == 2'd1);
      cover (started && release_a && release_b && episode_a == 2'd3);
      cover (started && wait_a == 3'(SEEN_BOUND_A));
      cover (started && wait_b == 3'(SEEN_BOUND_B));
      cover (started && drop_a && u_dut.u_half_a.phase == 3'b100);
      cover (started && drop_b && u_dut.u_half_b.phase == 3'b100);
    end else begin
      cover (started && quiet && lone_a && since == 5'(LONE_A_SELF - 1) && !xrst_a_n);
      cover (started && quiet && lone_a && since == 5'(LONE_A_PEER - 1) && !xrst_b_n);
      cover (started && quiet && lone_b && since == 5'(LONE_B_SELF - 1) && !xrst_b_n);
      cover (started && quiet && lone_b && since == 5'(LONE_B_PEER - 1) && !xrst_a_n);
      cover (started && quiet && last_a && since == 5'(REPEAT_SELF - 1) && !xrst_a_n);
      cover (started && quiet && last_b && since == 5'(REPEAT_SELF - 1) && !xrst_b_n);
      cover (started && quiet && last_a && since == 5'(REPEAT_PEER - 1) && !xrst_b_n);
      cover (started && quiet && last_b && since == 5'(REPEAT_PEER - 1) && !xrst_a_n);
    end
  end

endmodule

// Reset handshake checker

module aoh_rst_xing_chk (
    input logic       clk_a,
    input logic       rst_a_n,
    input logic       clk_b,
    input logic       rst_b_n,
    input logic       xrst_a_n,
    input logic       xrst_b_n,
    input logic [1:0] state_a,
    input logic [1:0] state_b,
    input logic [1:0] state_b_seen_a,
    input logic [1:0] state_a_seen_b
);

  localparam int REQUEST = 0;
  localparam int LONE_SELF = 16;
  localparam int LONE_PEER = 18;
  localparam int REPEAT = 28;

  // Check each crossing half is held from the first edge of its own reset
  assert property (@(posedge clk_a) !rst_a_n |-> !xrst_a_n)
  else $error("aoh_rst_xing: half a released during its own reset");

  assert property (@(posedge clk_b) !rst_b_n |-> !xrst_b_n)
  else $error("aoh_rst_xing: half b released during its own reset");

  // Check a reset of the other domain, one cycle included, reaches this half
  assert property (@(posedge clk_a) disable iff (!rst_a_n) $fell(rst_b_n) |-> ##[0:8] !xrst_a_n)
  else $error("aoh_rst_xing: reset of domain b not seen in domain a");

  // Count the reset episodes of each domain once both resets have been seen
  bit seen_a = 1'b0;
  bit seen_b = 1'b0;
  bit raw_a_last = 1'b1;
  bit raw_b_last = 1'b1;
  bit [1:0] events_a = '0;
  bit [1:0] events_b = '0;
  logic [1:0] events_a_next;
  logic [1:0] events_b_next;
  logic started;

  assign started = seen_a && seen_b;
  assign events_a_next = events_a + 2'(!rst_a_n && raw_a_last);
  assign events_b_next = events_b + 2'(!rst_b_n && raw_b_last);

  always_ff @(posedge clk_a) begin
    raw_a_last <= rst_a_n;
    if (!rst_a_n) seen_a <= 1'b1;
    events_a <= events_a_next;
  end

  always_ff @(posedge clk_b) begin
    raw_b_last <= rst_b_n;
    if (!rst_b_n) seen_b <= 1'b1;
    events_b <= events_b_next;
  end

  // Note the episodes at each edge at which a half is at rest, that is held in
  // reset or still in the state its last reset gave it
  bit held_a = 1'b1;
  bit held_b = 1'b1;
  bit [3:0] rest_a = '0;
  bit [3:0] rest_b = '0;

  always_ff @(posedge clk_a) begin
    held_a <= !xrst_a_n;
    if (held_a || !xrst_a_n) rest_a <= {events_a_next, events_b};
  end

  always_ff @(posedge clk_b) begin
    held_b <= !xrst_b_n;
    if (held_b || !xrst_b_n) rest_b <= {events_a, events_b_next};
  end

  // Check a half starts to run only when the other half has been at rest since
  // the start of the latest episode of either domain
  assert property (@(posedge clk_a) disable iff (!started)
      held_a && xrst_a_n |-> rest_b == {events_a, events_b})
  else $error("aoh_rst_xing: half a released before half b was reset after the last episode");

  assert property (@(posedge clk_b) disable iff (!started)
      held_b && xrst_b_n |-> rest_a == {events_a, events_b})
  else $error("aoh_rst_xing: half b released before half a was reset after the last episode");

  // Check a running half enters reset within 3 of its own edges after an episode of the other domain
  bit [1:0] seen_b_in_a = '0;
  bit [1:0] seen_a_in_b = '0;
  bit [2:0] wait_a = '0;
  bit [2:0] wait_b = '0;

  always_ff @(posedge clk_a) begin
    if (!xrst_a_n) seen_b_in_a <= events_b;
    wait_a <= (seen_b_in_a != events_b) && xrst_a_n && (wait_a != 3'd7) ? wait_a + 3'd1 : '0;
  end

  always_ff @(posedge clk_b) begin
    if (!xrst_b_n) seen_a_in_b <= events_a;
    wait_b <= (seen_a_in_b != events_a) && xrst_b_n && (wait_b != 3'd7) ? wait_b + 3'd1 : '0;
  end

  assert property (@(posedge clk_a) disable iff (!started) wait_a <= 3'd3)
  else $error("aoh_rst_xing: reset of domain b not taken by half a in time");

  assert property (@(posedge clk_b) disable iff (!started) wait_b <= 3'd3)
  else $error("aoh_rst_xing: reset of domain a not taken by half b in time");

  // Number the requests of each side, and note the latest one that the other
  // side saw while its half was held
  bit       request_a_last = 1'b0;
  bit       request_b_last = 1'b0;
  bit [1:0] number_a = '0;
  bit [1:0] number_b = '0;
  bit [1:0] number_a_meta = '0;
  bit [1:0] number_b_meta = '0;
  bit [1:0] number_a_at_b = '0;
  bit [1:0] number_b_at_a = '0;
  bit [1:0] taken_by_a = '0;
  bit [1:0] taken_by_b = '0;
  logic       request_a;
  logic       request_b;
  logic [1:0] shown_a;
  logic [1:0] shown_b;

  assign request_a = state_a == 2'b11;
  assign request_b = state_b == 2'b11;
  assign shown_a = number_a + 2'(request_a && !request_a_last);
  assign shown_b = number_b + 2'(request_b && !request_b_last);

  always_ff @(posedge clk_a) begin
    request_a_last <= request_a;
    number_a <= shown_a;
    number_b_meta <= shown_b;
    number_b_at_a <= number_b_meta;
    if (state_b_seen_a[REQUEST] && !xrst_a_n) taken_by_a <= number_b_at_a;
  end

  always_ff @(posedge clk_b) begin
    request_b_last <= request_b;
    number_b <= shown_b;
    number_a_meta <= shown_a;
    number_a_at_b <= number_a_meta;
    if (state_a_seen_b[REQUEST] && !xrst_b_n) taken_by_b <= number_a_at_b;
  end

  // Check a request is withdrawn only after the other side saw it with its half held
  assert property (@(posedge clk_a) disable iff (!started)
      request_a_last && !request_a |-> taken_by_b == number_a)
  else $error("aoh_rst_xing: request of side a taken without its own acknowledge");

  assert property (@(posedge clk_b) disable iff (!started)
      request_b_last && !request_b |-> taken_by_a == number_b)
  else $error("aoh_rst_xing: request of side b taken without its own acknowledge");

  // Count the edges of each clock since the last reset edge of either domain.
  // A reset edge of the other domain is seen as a change of its count.
  bit   [1:0] resets_a = '0;
  bit   [1:0] resets_b = '0;
  bit   [1:0] resets_a_at_b = '0;
  bit   [1:0] resets_b_at_a = '0;
  int         since_a = 0;
  int         since_b = 0;
  bit         lone_a = 1'b0;
  bit         lone_b = 1'b0;
  logic       other_a;
  logic       other_b;
  int         since;

  assign other_a = !rst_b_n || resets_b != resets_b_at_a;
  assign other_b = !rst_a_n || resets_a != resets_a_at_b;
  assign since = since_a < since_b ? since_a : since_b;

  always_ff @(posedge clk_a) begin
    if (!rst_a_n) resets_a <= resets_a + 2'd1;
    resets_b_at_a <= resets_b;
    since_a <= !rst_a_n || other_a ? 0 : since_a + 1;
    if (other_a) lone_a <= 1'b0;
    else if (!rst_a_n && raw_a_last) lone_a <= !held_a && !held_b;
  end

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) resets_b <= resets_b + 2'd1;
    resets_a_at_b <= resets_a;
    since_b <= !rst_b_n || other_b ? 0 : since_b + 1;
    if (other_b) lone_b <= 1'b0;
    else if (!rst_b_n && raw_b_last) lone_b <= !held_a && !held_b;
  end

  // Check each half runs within the release times once both clocks have had
  // that many edges since the last reset edge
  assert property (@(posedge clk_a) disable iff (!started)
      rst_a_n && rst_b_n && (since >= REPEAT || lone_a && since >= LONE_SELF || lone_b && since >= LONE_PEER) |-> xrst_a_n)
  else $error("aoh_rst_xing: half a not released in time");

  assert property (@(posedge clk_b) disable iff (!started)
      rst_a_n && rst_b_n && (since >= REPEAT || lone_b && since >= LONE_SELF || lone_a && since >= LONE_PEER) |-> xrst_b_n)
  else $error("aoh_rst_xing: half b not released in time");

endmodule

bind aoh_rst_xing aoh_rst_xing_chk u_rst_xing_chk (
    .clk_a   (clk_a),
    .rst_a_n (rst_a_n),
    .clk_b   (clk_b),
    .rst_b_n (rst_b_n),
    .xrst_a_n      (xrst_a_n),
    .xrst_b_n      (xrst_b_n),
    .state_a       (state_a),
    .state_b       (state_b),
    .state_b_seen_a(state_b_seen_a),
    .state_a_seen_b(state_a_seen_b)
);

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

  // Handshake phases, with the busy and request bits sent as they are
  typedef enum logic [2:0] {
    IDLE      = 3'b000,
    OPEN      = 3'b100,
    REQ       = 3'b110,
    DROP      = 3'b101,
    REQ_AGAIN = 3'b111
  } phase_t;

  localparam int BUSY = 1;
  localparam int REQUEST = 0;
  localparam int ACK = 1;
  localparam int FRESH = 0;
  localparam int FILL_W = 3;

  phase_t              phase_a;
  phase_t              phase_b;
  logic   [       1:0] state_b_seen_a;
  logic   [       1:0] state_a_seen_b;
  logic   [FILL_W-1:0] fill_a;
  logic   [FILL_W-1:0] fill_b;
  logic                ack_a;
  logic                ack_b;
  logic                fresh_a;
  logic                fresh_b;
  logic   [       1:0] ack_b_seen_a;
  logic   [       1:0] ack_a_seen_b;
  logic                ack_high_a;
  logic                ack_low_a;
  logic                ack_high_b;
  logic                ack_low_b;
  logic                hold_a_n;
  logic                hold_b_n;

  // Carry each side's busy and request bits across. The two bits change one
  // at a time, so they cross as a gray pair.
  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b10)
  ) u_state_b_to_a (
      .clk  (clk_a),
      .rst_n(rst_a_n),
      .d    (phase_b[2:1]),
      .q    (state_b_seen_a)
  );

  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b10)
  ) u_state_a_to_b (
      .clk  (clk_b),
      .rst_n(rst_b_n),
      .d    (phase_a[2:1]),
      .q    (state_a_seen_b)
  );

  // Count the edges since the own reset, until the synchronizer above holds
  // only samples taken after it
  always_ff @(posedge clk_a) begin
    if (!rst_a_n) begin
      fill_a <= '0;
    end else begin
      fill_a <= {fill_a[FILL_W-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) begin
      fill_b <= '0;
    end else begin
      fill_b <= {fill_b[FILL_W-2:0], 1'b1};
    end
  end

  // Echo the other side's request once the own half is held, and mark the
  // echo fresh one edge after its first sample. A reset clears the mark first
  // and the echo on the next edge, so the pair changes one bit at a time and
  // the other side never reads a low echo that no sample gave.
  always_ff @(posedge clk_a) begin
    if (!rst_a_n) begin
      ack_a   <= ack_a && fresh_a;
      fresh_a <= 1'b0;
    end else begin
      if (fill_a[1]) ack_a <= state_b_seen_a[REQUEST] && !xrst_a_n;
      fresh_a <= fill_a[FILL_W-1];
    end
  end

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) begin
      ack_b   <= ack_b && fresh_b;
      fresh_b <= 1'b0;
    end else begin
      if (fill_b[1]) ack_b <= state_a_seen_b[REQUEST] && !xrst_b_n;
      fresh_b <= fill_b[FILL_W-1];
    end
  end

  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_ack_b_to_a (
      .clk  (clk_a),
      .rst_n(rst_a_n),
      .d    ({ack_b, fresh_b}),
      .q    (ack_b_seen_a)
  );

  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_ack_a_to_b (
      .clk  (clk_b),
      .rst_n(rst_b_n),
      .d    ({ack_a, fresh_a}),
      .q    (ack_a_seen_b)
  );

  assign ack_high_a = ack_b_seen_a[ACK] && ack_b_seen_a[FRESH];
  assign ack_low_a  = !ack_b_seen_a[ACK] && ack_b_seen_a[FRESH];
  assign ack_high_b = ack_a_seen_b[ACK] && ack_a_seen_b[FRESH];
  assign ack_low_b  = !ack_a_seen_b[ACK] && ack_a_seen_b[FRESH];

  // Run each episode as a four-phase handshake on the fresh echo. A request is
  // raised only once the echo is low and is kept up until the echo is high,
  // a reset in between included, because a request that was withdrawn early
  // could still be echoed later and be taken for the next one. A reset while
  // the request is up opens a new handshake once that echo has come.
  always_ff @(posedge clk_a) begin
    if (!rst_a_n) begin
      if (phase_a == REQ || phase_a == REQ_AGAIN) phase_a <= REQ_AGAIN;
      else phase_a <= OPEN;
    end else begin
      case (phase_a)
        IDLE: phase_a <= IDLE;
        OPEN: if (ack_low_a) phase_a <= REQ;
        REQ: if (ack_high_a) phase_a <= DROP;
        DROP: if (ack_low_a) phase_a <= IDLE;
        REQ_AGAIN: if (ack_high_a) phase_a <= OPEN;
        default: phase_a <= OPEN;
      endcase
    end
  end

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) begin
      if (phase_b == REQ || phase_b == REQ_AGAIN) phase_b <= REQ_AGAIN;
      else phase_b <= OPEN;
    end else begin
      case (phase_b)
        IDLE: phase_b <= IDLE;
        OPEN: if (ack_low_b) phase_b <= REQ;
        REQ: if (ack_high_b) phase_b <= DROP;
        DROP: if (ack_low_b) phase_b <= IDLE;
        REQ_AGAIN: if (ack_high_b) phase_b <= OPEN;
        default: phase_b <= OPEN;
      endcase
    end
  end

  // Hold each half until its own episode is closed and the other side is not busy
  always_ff @(posedge clk_a) begin
    if (!rst_a_n) begin
      hold_a_n <= 1'b0;
    end else begin
      hold_a_n <= (phase_a == IDLE) && !state_b_seen_a[BUSY];
    end
  end

  always_ff @(posedge clk_b) begin
    if (!rst_b_n) begin
      hold_b_n <= 1'b0;
    end else begin
      hold_b_n <= (phase_b == IDLE) && !state_a_seen_b[BUSY];
    end
  end

  // Gate each half with its own reset as well, so that the half is reset on the
  // first edge of a reset and the other half never sees the state of that edge.
  // Half a also takes the busy flag of domain b at once, so that it stops in the
  // cycle in which the reset read pointers of b reach it. Half b waits one cycle
  // more, because peer_a_busy_b must rise one cycle before xrst_b_n falls.
  assign xrst_a_n = hold_a_n && rst_a_n && !state_b_seen_a[BUSY];
  assign xrst_b_n = hold_b_n && rst_b_n;

  assign peer_a_busy_b = state_a_seen_b[BUSY];

endmodule

// One half of the reset-state handshake

module aoh_rst_xing_half #(
    parameter bit STOP_ON_PEER_BUSY = 1'b0
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic [1:0] peer_state,
    input  logic [1:0] peer_echo,
    output logic [1:0] state,
    output logic [1:0] echo,
    output logic [1:0] peer_state_seen,
    output logic       xrst_n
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

  phase_t              phase;
  logic   [FILL_W-1:0] fill;
  logic                ack;
  logic                fresh;
  logic   [       1:0] peer_echo_seen;
  logic                ack_high;
  logic                ack_low;
  logic                hold_n;

  // Take in the other side's busy and request bits. The two bits change one
  // at a time, so they cross as a gray pair.
  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b10)
  ) u_state_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peer_state),
      .q    (peer_state_seen)
  );

  // Count the edges since reset, until the synchronizer above holds only
  // samples taken after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
    end else begin
      fill <= {fill[FILL_W-2:0], 1'b1};
    end
  end

  // Echo the other side's request once this half is held, and mark the echo
  // fresh one edge after its first sample. A reset clears the mark first and
  // the echo on the next edge, so the pair changes one bit at a time and the
  // other side never reads a low echo that no sample gave.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack   <= ack && fresh;
      fresh <= 1'b0;
    end else begin
      if (fill[1]) ack <= peer_state_seen[REQUEST] && !xrst_n;
      fresh <= fill[FILL_W-1];
    end
  end

  assign echo = {ack, fresh};

  // Take in the other side's echo
  aoh_sync #(
      .WIDTH(2),
      .RESET_VALUE(2'b00)
  ) u_echo_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (peer_echo),
      .q    (peer_echo_seen)
  );

  assign ack_high = peer_echo_seen[ACK] && peer_echo_seen[FRESH];
  assign ack_low  = !peer_echo_seen[ACK] && peer_echo_seen[FRESH];

  // Run each episode as a four-phase handshake on the fresh echo. A request is
  // raised only once the echo is low and is kept up until the echo is high,
  // a reset in between included, because a request that was withdrawn early
  // could still be echoed later and be taken for the next one. A reset while
  // the request is up opens a new handshake once that echo has come.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      if (phase == REQ || phase == REQ_AGAIN) phase <= REQ_AGAIN;
      else phase <= OPEN;
    end else begin
      case (phase)
        IDLE: phase <= IDLE;
        OPEN: if (ack_low) phase <= REQ;
        REQ: if (ack_high) phase <= DROP;
        DROP: if (ack_low) phase <= IDLE;
        REQ_AGAIN: if (ack_high) phase <= OPEN;
        default: phase <= OPEN;
      endcase
    end
  end

  assign state = phase[2:1];

  // Hold this half until its episode is closed and the other side is not busy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_n <= 1'b0;
    end else begin
      hold_n <= (phase == IDLE) && !peer_state_seen[BUSY];
    end
  end

  // Gate the half with its reset as well, so that it is reset on the first
  // edge of a reset and the other half never sees the state of that edge.
  // With STOP_ON_PEER_BUSY the half also stops in the cycle in which the busy
  // flag arrives, one cycle before the registered hold would take it.
  assign xrst_n = hold_n && rst_n && !(STOP_ON_PEER_BUSY && peer_state_seen[BUSY]);

endmodule

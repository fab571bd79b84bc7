// Pointer interpreter checker

module aoh_hoptr_chk
  import aoh_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input qtime_t   [QUARTERS-1:0] qt_out,
    input logic     [QUARTERS-1:0] hold_out,
    input logic     [   LANES-1:0] spe_out,
    input logic     [   LANES-1:0] j1_out,
    input logic     [   LANES-1:0] poh_out,
    input logic     [   LANES-1:0] evt_valid,
    input round_t   [   LANES-1:0] evt_round,
    input ptr_evt_t [   LANES-1:0] evt_record,
    input logic                    clearing,
    input logic                    req,
    input logic                    reg_pending,
    input logic                    reg_done,
    input logic                    reg_ack,
    input logic                    reg_err
);

  localparam int TURN_CYCLES = ROUNDS;
  localparam int WAIT_W = $clog2(2 * TURN_CYCLES + 1);

  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // Evaluate every lane's condition into one vector, so each property is checked once per cycle
  logic [LANES-1:0] h2_column;
  logic [LANES-1:0] h3_column;
  logic [LANES-1:0] spe_column;
  logic [LANES-1:0] round_ok;
  logic [LANES-1:0] both_adjustments;
  logic [LANES-1:0] both_defects;
  logic [LANES-1:0] adjusted;
  logic [LANES-1:0] in_norm;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    localparam int Q = l / LANES_PER_QUARTER;

    assign h2_column[l] = (qt_out[Q].row == 4'd3) && (qt_out[Q].col == 7'd1);
    assign h3_column[l] = (qt_out[Q].row == 4'd3) && (qt_out[Q].col == 7'd2);
    assign spe_column[l] = (qt_out[Q].col >= 7'd3);
    assign round_ok[l] = (evt_round[l] == qt_out[Q].round);
    assign both_adjustments[l] = evt_record[l].inc && evt_record[l].dec;
    assign both_defects[l] = evt_record[l].ais && evt_record[l].lop;
    assign adjusted[l] = evt_record[l].inc || evt_record[l].dec || evt_record[l].ndf;
    assign in_norm[l] = !evt_record[l].ais && !evt_record[l].lop && !hold_out[Q];
  end

  // Records come exactly in the H2 column
  record_in_h2 :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> (evt_valid == h2_column))
  else $error("lanes %b record outside the H2 column", evt_valid ^ h2_column);

  record_round :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_valid & ~round_ok) == '0)
  else $error("lanes %b record for the wrong round", evt_valid & ~round_ok);

  // Records are consistent
  one_adjustment :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_valid & both_adjustments) == '0)
  else $error("lanes %b increment and decrement together", evt_valid & both_adjustments);

  one_defect :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_valid & both_defects) == '0)
  else $error("lanes %b AIS and LOP together", evt_valid & both_defects);

  adjust_in_norm :
  assert property (@(posedge clk) disable iff (!rst_n) (evt_valid & adjusted & ~in_norm) == '0)
  else
    $error("lanes %b adjustment outside NORM or in a held frame", evt_valid & adjusted & ~in_norm);

  // Marks stay inside the SPE
  spe_place :
  assert property (@(posedge clk) disable iff (!rst_n) (spe_out & ~(spe_column | h3_column)) == '0)
  else $error("lanes %b SPE mark in the transport overhead", spe_out & ~(spe_column | h3_column));

  j1_in_spe :
  assert property (@(posedge clk) disable iff (!rst_n) (j1_out & ~spe_out) == '0)
  else $error("lanes %b J1 mark outside the SPE", j1_out & ~spe_out);

  poh_in_spe :
  assert property (@(posedge clk) disable iff (!rst_n) (poh_out & ~spe_out) == '0)
  else $error("lanes %b POH mark outside the SPE", poh_out & ~spe_out);

  j1_is_poh_of_head :
  assert property (@(posedge clk) disable iff (!rst_n) (poh_out & j1_out & ~spe_out) == '0)
  else $error("lanes %b J1 mark of a head outside the SPE", poh_out & j1_out & ~spe_out);

  // One access at a time, taken only after the sweep and answered at the slot's turn
  logic [WAIT_W-1:0] waited;

  always_ff @(posedge clk) begin
    if (!rst_n || !reg_pending || clearing || reg_done) begin
      waited <= '0;
    end else begin
      waited <= waited + 1'b1;
    end
  end

  // Note a jump of the frame position while an access waits. A turn that the
  // jump skips makes the access wait one round more.
  round_t [QUARTERS-1:0] last_round;
  logic   [QUARTERS-1:0] round_break;
  logic                  jumped;

  for (genvar q = 0; q < QUARTERS; q++) begin : g_quarter
    assign round_break[q] = (qt_out[q].round != ((last_round[q] == round_t'(ROUNDS - 1)) ? '0 : last_round[q] + 1'b1));
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUARTERS; q++) last_round[q] <= qt_out[q].round;
    if (!rst_n || !reg_pending || clearing || reg_done) begin
      jumped <= 1'b0;
    end else if (settled && round_break != '0) begin
      jumped <= 1'b1;
    end
  end

  reg_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) req |-> !reg_pending)
  else $error("register access while another is open");

  reg_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) clearing |-> !reg_done)
  else $error("register access taken during the clearing sweep");

  reg_turn_bound :
  assert property (@(posedge clk) disable iff (!rst_n) waited < (jumped ? WAIT_W'(2 * TURN_CYCLES) : WAIT_W'(TURN_CYCLES)))
  else $error("register access not answered within %0d cycles of the sweep's end, %0d after a jump", TURN_CYCLES,
              2 * TURN_CYCLES);

  reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) reg_done |=> reg_ack)
  else $error("register access not acknowledged");

  reg_no_spurious_ack :
  assert property (@(posedge clk) disable iff (!rst_n) settled && reg_ack |-> $past(reg_done))
  else $error("acknowledge without an access");

  reg_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> !reg_err)
  else $error("register error response");

endmodule

bind aoh_hoptr aoh_hoptr_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .qt_out     (qt_out),
    .hold_out   (hold_out),
    .spe_out    (spe_out),
    .j1_out     (j1_out),
    .poh_out    (poh_out),
    .evt_valid  (evt_valid),
    .evt_round  (evt_round),
    .evt_record (evt_record),
    .clearing   (clearing),
    .req        (regs.req),
    .reg_pending(reg_pending),
    .reg_done   (reg_done),
    .reg_ack    (regs.ack),
    .reg_err    (regs.err)
);

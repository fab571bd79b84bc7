// Low-order receive byte positions

module aoh_lo_rx_pos
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The mapping arrives in sel, so the port configuration is not read here
           aoh_cfg_if.snk                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_sel_t                        sel,
    input  logic                             restart,
           aoh_rx_stream_if.snk              in,
           aoh_h4_if.snk                     h4,
    output rx_pos_t                          ahead,
    output rx_pos_t                          now,
    output byte_t                            now_data,
    output slot_mf_t            [ROUNDS-1:0] slot_mf
);

  localparam spe_col_t LAST_COL = spe_col_t'(SPE_COLS - 1);
  localparam spe_row_t LAST_ROW = spe_row_t'(ROWS - 1);
  localparam int HEADS_SDH = STS3_PER_LANE;
  localparam col_t FIRST_SPE_COL = 7'd3;
  localparam row_t STUFF_ROW = 4'd3;

  typedef struct packed {
    logic      valid;
    logic      framed;
    round_t    round;
    vt_t       vt;
    vt_pos_t   pos;
    spe_row_t  row;
    mf_frame_t frame;
    logic      lom;
    logic      held;
  } predict_t;

  // Latest H4 record and SPE position of each round
  logic      [ROUNDS-1:0] placed;
  logic      [ROUNDS-1:0] rec_seen;
  mf_frame_t [ROUNDS-1:0] rec_phase;
  logic      [ROUNDS-1:0] rec_lom;
  spe_row_t  [ROUNDS-1:0] next_row;
  spe_col_t  [ROUNDS-1:0] next_col;

  logic      [       1:0] quarter;
  round_t                 round_in;
  round_t                 round_predict;
  logic      [       6:0] round_sum;
  predict_t               predict;
  predict_t               stage         [LOOKAHEAD+1];
  predict_t               last;
  logic                   spe_in;
  logic                   j1_in;
  logic                   hold_in;
  logic                   marks_lost;
  logic      [ROUNDS-1:0] gap;
  logic      [ROUNDS-1:0] spe_held;
  logic                   h4_valid;
  round_t                 h4_round;

  assign quarter = sel.lane[3:2];
  assign round_in = in.qt[quarter].round;
  assign spe_in = in.spe[sel.lane];
  assign j1_in = in.j1[sel.lane];
  assign hold_in = in.hold[quarter];

  // Find a byte of the SPE columns that lost its mark, other than the stuff byte of an increment
  assign marks_lost = !spe_in && (in.qt[quarter].col >= FIRST_SPE_COL) &&
      !((in.qt[quarter].row == STUFF_ROW) && (in.qt[quarter].col == FIRST_SPE_COL));
  assign h4_valid = h4.valid[sel.lane] && (h4.round[sel.lane] < round_t'(ROUNDS));
  assign h4_round = h4.round[sel.lane];

  // Predict the round one cycle ahead of the lookahead register
  assign round_sum = {1'b0, round_in} + 7'(LOOKAHEAD + 1);
  assign round_predict = (round_sum >= 7'(ROUNDS)) ? round_t'(round_sum - 7'(ROUNDS)) :
      round_t'(round_sum);

  // Look up the next SPE byte of the predicted round
  always_comb begin
    logic [VT_POS_W-1:0] entry;
    spe_col_t col;
    col = next_col[round_predict];
    if (col > LAST_COL) begin
      col = '0;
    end
    entry = (sel.mapping == MAP_TU12) ? aoh_lo_vt_map::TU12_MAP[col] : aoh_lo_vt_map::VT15_MAP[col];
    predict.round = round_predict;
    predict.pos = vt_pos_t'(entry);
    predict.row = next_row[round_predict];
    predict.frame = slot_mf[round_predict].frame;
    predict.lom = slot_mf[round_predict].lom;
    predict.held = spe_held[round_predict];
    predict.valid = sel.active && placed[round_predict] && (predict.pos.kind == VB_VT);
    predict.framed = slot_mf[round_predict].valid;
    if (sel.mapping == MAP_TU12) begin
      predict.vt = vt_t'({round_predict, 4'b0000}) + vt_t'({round_predict, 2'b00}) +
          vt_t'(round_predict) + vt_t'(predict.pos.index);
    end else begin
      predict.vt = vt_t'({round_predict, 5'b00000}) - vt_t'({round_predict, 2'b00}) +
          vt_t'(predict.pos.index);
    end
  end

  // Delay the prediction to the byte
  always_ff @(posedge clk) begin
    stage[0] <= predict;
    stage[0].valid <= rst_n && !restart && predict.valid;
    for (int s = 1; s <= LOOKAHEAD; s++) begin
      stage[s] <= stage[s-1];
      stage[s].valid <= rst_n && !restart && stage[s-1].valid;
    end
  end

  assign last = stage[LOOKAHEAD];

  always_comb begin
    ahead.valid = stage[0].valid;
    ahead.framed = stage[0].framed;
    ahead.round = stage[0].round;
    ahead.vt = stage[0].vt;
    ahead.pos = stage[0].pos;
    ahead.row = stage[0].row;
    ahead.frame = stage[0].frame;
    ahead.lom = stage[0].lom;
    ahead.hold = stage[0].held;
  end

  // Confirm the prediction with the marks of the byte
  always_comb begin
    now.valid = last.valid && sel.active && spe_in && !j1_in && (last.round == round_in);
    now.framed = last.framed;
    now.round = last.round;
    now.vt = last.vt;
    now.pos = last.pos;
    now.row = last.row;
    now.frame = last.frame;
    now.lom = last.lom;
    now.hold = hold_in || last.held;
  end

  assign now_data = in.data[sel.lane];

  // Count the SPE bytes of the slot from its J1 byte
  // A slot is placed from its first J1 byte, so its VT bytes carry the AIS-V marks of their
  // actions before its multiframe is valid.
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      next_row <= '0;
      next_col <= '0;
      placed   <= '0;
    end else if (round_in < round_t'(ROUNDS) && marks_lost) begin
      placed[round_in] <= 1'b0;
    end else if (spe_in && round_in < round_t'(ROUNDS)) begin
      if (j1_in) begin
        placed[round_in]   <= 1'b1;
        next_row[round_in] <= '0;
        next_col[round_in] <= spe_col_t'(1);
      end else if (next_col[round_in] >= LAST_COL) begin
        next_col[round_in] <= '0;
        next_row[round_in] <= (next_row[round_in] >= LAST_ROW) ? '0 : next_row[round_in] + 1'b1;
      end else begin
        next_col[round_in] <= next_col[round_in] + 1'b1;
      end
    end
  end

  // Keep the latest H4 record of each head, shared by the slots of a VC-4
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      rec_seen  <= '0;
      rec_phase <= '0;
      rec_lom   <= '0;
    end else if (h4_valid) begin
      rec_seen[h4_round]  <= 1'b1;
      rec_phase[h4_round] <= h4.phase[sel.lane];
      rec_lom[h4_round]   <= h4.lom[sel.lane];
      if (sel.mapping == MAP_TU12 && h4_round < round_t'(HEADS_SDH)) begin
        for (int k = 1; k < ROUNDS / HEADS_SDH; k++) begin
          rec_seen[h4_round+round_t'(HEADS_SDH*k)]  <= 1'b1;
          rec_phase[h4_round+round_t'(HEADS_SDH*k)] <= h4.phase[sel.lane];
          rec_lom[h4_round+round_t'(HEADS_SDH*k)]   <= h4.lom[sel.lane];
        end
      end
    end
  end

  // Take the frame of each SPE at its J1 byte, and hold the first SPE after lost marks
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      slot_mf  <= '0;
      gap      <= '0;
      spe_held <= '0;
    end else if (sel.active && round_in < round_t'(ROUNDS)) begin
      if (spe_in && j1_in) begin
        slot_mf[round_in].valid <= rec_seen[round_in];
        slot_mf[round_in].frame <= rec_phase[round_in];
        slot_mf[round_in].lom   <= rec_lom[round_in];
        spe_held[round_in]      <= gap[round_in];
        gap[round_in]           <= 1'b0;
      end else if (marks_lost) begin
        slot_mf[round_in].valid <= 1'b0;
        gap[round_in]           <= 1'b1;
      end
    end
  end

endmodule

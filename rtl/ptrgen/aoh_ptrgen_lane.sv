// Pointer generation of one lane

module aoh_ptrgen_lane
  import aoh_pkg::*;
  import aoh_ptrgen_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Settings
    input fill_t       inc_level,
    input fill_t       dec_level,
    input logic  [3:0] spacing,

    // Stage 0: position of the next word
    input row_t   row0,
    input col_t   col0,
    input round_t round0,
    input logic   ais0,

    // Stage 1: store commands
    output logic       cmd_read,
    output logic       cmd_poll,
    output logic       cmd_quiet,
    output logic       cmd_center,
    output logic       cmd_adjust,
    output logic [3:0] cmd_delta,

    // Stage 2: store answers and head decisions
    input round_t  round2,
    input offset_t offset2,
    input logic    offset2_valid,
    input byte_t   es_data,
    input logic    es_j1,
    input fill_t   es_fill,
    input logic    es_slip,
    input logic    head2,
    input logic    ais2,
    output logic   member_slip2,

    // Recentering requests
    input logic   restart,
    input logic   request_zero,
    input logic   request_own,
    input round_t request_round,

    // Spacing restart after an NDF of an output head fed by the slot
    input logic   hold,
    input round_t hold_round,

    // Stage 3: output bytes
    input row_t      row3,
    input col_t      col3,
    input round_t    round3,
    input logic      head3,
    input decision_t head_decision3,
    input logic      ais3,

    // Decisions that members copy: of the head round in this lane, and of round 0
    input  round_t    decision_round,
    output decision_t own_decision,
    output decision_t zero_decision,

    // Justification counts of the slot at stage 2
    input  logic        pjc_take,
    output logic [31:0] pjc_value,

    // Output, stage 4
    output byte_t out_data,
    output logic  out_spe,
    output logic  out_j1,
    output logic  out_ais,
    output logic  out_mark
);

  localparam offset_t LAST_OFFSET = offset_t'(OFFSET_MAX);
  localparam byte_t CONCAT_H1 = 8'h9B;
  localparam logic [3:0] NDF_ON = 4'b1001;
  localparam logic [3:0] NDF_OFF = 4'b0110;
  localparam logic [1:0] SS_BITS = 2'b10;
  localparam offset_t I_BITS = 10'b10_1010_1010;
  localparam offset_t D_BITS = 10'b01_0101_0101;
  localparam int REALIGN_MAX = 4;
  localparam int HALF_FRAME = OFFSETS / 2;
  localparam logic [15:0] PJC_MAX = 16'hFFFF;

  typedef logic signed [OFFSET_W+1:0] distance_t;

  // Per-slot state
  group_mode_e        mode               [ROUNDS];
  logic               ais_frame          [ROUNDS];
  logic               inc                [ROUNDS];
  logic               dec                [ROUNDS];
  logic               ndf                [ROUNDS];
  logic               center             [ROUNDS];
  offset_t            ptr                [ROUNDS];
  logic        [ 3:0] spacing_count      [ROUNDS];
  logic               adjust_en          [ROUNDS];
  logic        [ 3:0] delta              [ROUNDS];
  logic               mark_seen          [ROUNDS];
  offset_t            mark_offset        [ROUNDS];
  logic               last_seen          [ROUNDS];
  offset_t            last_offset        [ROUNDS];
  logic               recenter_request   [ROUNDS];
  logic               slip_pending       [ROUNDS];
  fill_t              head_fill          [ROUNDS];
  logic        [15:0] pjc_inc            [ROUNDS];
  logic        [15:0] pjc_dec            [ROUNDS];

  // Pipeline
  logic               read1;
  logic               read2;
  logic               read3;
  logic               poll2;
  logic               poll3;
  byte_t              data3;
  logic               j1_read3;

  // Stage 0 positions
  logic               h1_0;
  logic               h2_0;
  logic               h3_0;
  logic               stuff_0;
  logic               read0;

  // Stage 2 decision
  logic               evaluate2;
  offset_t            expected;
  logic               recenter_now;
  logic               spacing_ok;
  group_mode_e        next_mode;
  logic               next_ais;
  logic               next_inc;
  logic               next_dec;
  logic               next_ndf;
  logic               next_center;
  offset_t            next_ptr;
  logic        [ 3:0] next_spacing_count;

  // Stage 3 member copy
  logic               copy3;
  distance_t          distance;
  logic               realign;
  byte_t              byte3;
  logic               spe3;
  logic               force3;
  logic               just_mark3;
  logic        [ 3:0] center_delta;
  logic        [ 1:0] sent_h1;
  byte_t              sent_h2;

  // Gather the decision of one round. The tables are passed as arguments, because the synthesis
  // lint refuses a function that reads module signals.
  function automatic decision_t decision_at(
      input round_t round, input logic ais_frames[ROUNDS], input logic incs[ROUNDS],
      input logic decs[ROUNDS], input logic ndfs[ROUNDS], input logic centers[ROUNDS],
      input offset_t ptrs[ROUNDS], input logic seen[ROUNDS], input offset_t offsets[ROUNDS],
      input fill_t fills[ROUNDS]);
    decision_at.ais_frame = ais_frames[round];
    decision_at.inc = incs[round];
    decision_at.dec = decs[round];
    decision_at.ndf = ndfs[round];
    decision_at.center = centers[round];
    decision_at.ptr = ptrs[round];
    decision_at.last_seen = seen[round];
    decision_at.last_offset = offsets[round];
    decision_at.fill = fills[round];
  endfunction

  assign own_decision = decision_at(
      decision_round, ais_frame, inc, dec, ndf, center, ptr, last_seen, last_offset, head_fill
  );
  assign zero_decision = decision_at(
      '0, ais_frame, inc, dec, ndf, center, ptr, last_seen, last_offset, head_fill
  );

  // Classify the next position
  assign h1_0 = (row0 == 4'd3) && (col0 == 7'd0);
  assign h2_0 = (row0 == 4'd3) && (col0 == 7'd1);
  assign h3_0 = (row0 == 4'd3) && (col0 == 7'd2);
  assign stuff_0 = (row0 == 4'd3) && (col0 == 7'd3);
  assign read0 = ((col0 >= 7'(TOH_COLS)) && !(stuff_0 && inc[round0])) || (h3_0 && dec[round0]);

  // Issue store commands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_read   <= 1'b0;
      cmd_poll   <= 1'b0;
      cmd_quiet  <= 1'b0;
      cmd_center <= 1'b0;
      cmd_adjust <= 1'b0;
      cmd_delta  <= '0;
      read1      <= 1'b0;
      read2      <= 1'b0;
      read3      <= 1'b0;
      poll2      <= 1'b0;
      poll3      <= 1'b0;
    end else begin
      cmd_read   <= read0;
      cmd_poll   <= h1_0;
      cmd_quiet  <= ais_frame[round0] || ais0;
      cmd_center <= h2_0 && center[round0];
      cmd_adjust <= h2_0 && !center[round0] && adjust_en[round0];
      cmd_delta  <= delta[round0];
      read1      <= read0;
      read2      <= read1;
      read3      <= read2;
      poll2      <= cmd_poll;
      poll3      <= poll2;
    end
  end

  // Decide at the head's H1
  assign evaluate2 = poll2 && head2;
  assign recenter_now = recenter_request[round2] || es_slip;
  assign spacing_ok = spacing_count[round2] >= spacing;
  assign member_slip2 = poll2 && !head2 && slip_pending[round2] && mark_seen[round2];

  always_comb begin
    expected = ptr[round2];
    if (inc[round2]) begin
      expected = (ptr[round2] == LAST_OFFSET) ? '0 : ptr[round2] + offset_t'(1);
    end else if (dec[round2]) begin
      expected = (ptr[round2] == '0) ? LAST_OFFSET : ptr[round2] - offset_t'(1);
    end
  end

  always_comb begin
    next_mode   = mode[round2];
    next_ais    = ais_frame[round2];
    next_inc    = 1'b0;
    next_dec    = 1'b0;
    next_ndf    = 1'b0;
    next_center = 1'b0;
    next_ptr    = expected;
    next_spacing_count   = (spacing_count[round2] == 4'hF) ? 4'hF : spacing_count[round2] + 4'd1;
    if (ais2) begin
      next_mode = GM_AIS;
      next_ais = 1'b1;
      next_spacing_count = '0;
    end else if ((mode[round2] == GM_AIS) || recenter_now) begin
      next_mode = GM_SETTLE;
      next_center = 1'b1;
      next_spacing_count = '0;
    end else if (mode[round2] == GM_SETTLE) begin
      next_spacing_count = '0;
      if (mark_seen[round2]) begin
        next_mode = GM_NORMAL;
        next_ais  = 1'b0;
        next_ndf  = 1'b1;
        next_ptr  = mark_offset[round2];
      end
    end else if (mark_seen[round2] && (mark_offset[round2] != expected)) begin
      next_ndf = 1'b1;
      next_ptr = mark_offset[round2];
      next_spacing_count = '0;
    end else if (spacing_ok && (es_fill >= dec_level)) begin
      next_dec = 1'b1;
      next_spacing_count = '0;
    end else if (spacing_ok && (es_fill <= inc_level)) begin
      next_inc = 1'b1;
      next_spacing_count = '0;
    end
  end

  // Compare a member's mark with its head's
  assign copy3 = poll3 && !head3;

  // Fold the distance into -391 to 391, so marks on both sides of offset 0 compare as near.
  always_comb begin
    distance = distance_t'(last_offset[round3]) - distance_t'(head_decision3.last_offset);
    if (distance > distance_t'(HALF_FRAME)) begin
      distance = distance - distance_t'(OFFSETS);
    end else if (distance < -distance_t'(HALF_FRAME)) begin
      distance = distance + distance_t'(OFFSETS);
    end
  end

  assign realign = last_seen[round3] && head_decision3.last_seen && !head_decision3.center &&
      (distance != 0) && (distance <= distance_t'(REALIGN_MAX)) &&
      (distance >= -distance_t'(REALIGN_MAX));

  // Offset a lone recentering by the head's fill
  // A fill of 0 would need +8, one more than the delta carries, so it takes +7.
  always_comb begin
    if (head_decision3.fill == '0) begin
      center_delta = 4'sd7;
    end else begin
      center_delta = 4'(fill_t'(ES_DEPTH / 2) - head_decision3.fill);
    end
  end

  // Update the slot state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ROUNDS; r++) begin
        mode[r]             <= GM_AIS;
        ais_frame[r]        <= 1'b1;
        inc[r]              <= 1'b0;
        dec[r]              <= 1'b0;
        ndf[r]              <= 1'b0;
        center[r]           <= 1'b0;
        ptr[r]              <= '0;
        spacing_count[r]    <= '0;
        adjust_en[r]        <= 1'b0;
        delta[r]            <= '0;
        mark_seen[r]        <= 1'b0;
        last_seen[r]        <= 1'b0;
        recenter_request[r] <= 1'b1;
        slip_pending[r]     <= 1'b0;
        head_fill[r]        <= fill_t'(ES_DEPTH / 2);
      end
    end else begin
      // Record the mark of the pointer frame
      if (read2 && es_j1 && offset2_valid) begin
        mark_seen[round2]   <= 1'b1;
        mark_offset[round2] <= offset2;
      end

      // Close the pointer frame at H1
      if (poll2) begin
        mark_seen[round2]   <= 1'b0;
        last_seen[round2]   <= mark_seen[round2];
        last_offset[round2] <= mark_offset[round2];
      end

      // Hold a marked member's slip for one frame and recenter an unmarked member alone
      if (poll2 && !head2) begin
        slip_pending[round2] <= es_slip && mark_seen[round2] && last_seen[round2];
        if (es_slip && !(mark_seen[round2] && last_seen[round2])) begin
          recenter_request[round2] <= 1'b1;
        end
      end

      if (evaluate2) begin
        mode[round2]             <= next_mode;
        ais_frame[round2]        <= next_ais;
        inc[round2]              <= next_inc;
        dec[round2]              <= next_dec;
        ndf[round2]              <= next_ndf;
        center[round2]           <= next_center;
        ptr[round2]              <= next_ptr;
        spacing_count[round2]    <= next_spacing_count;
        adjust_en[round2]        <= 1'b0;
        recenter_request[round2] <= 1'b0;
        head_fill[round2]        <= es_fill;
        delta[round2]            <= '0;
      end

      // Follow the head
      if (copy3) begin
        ais_frame[round3]        <= head_decision3.ais_frame;
        inc[round3]              <= head_decision3.inc;
        dec[round3]              <= head_decision3.dec;
        ndf[round3]              <= 1'b0;
        center[round3]           <= head_decision3.center || recenter_request[round3];
        adjust_en[round3]        <= realign && !recenter_request[round3];
        delta[round3]            <= distance[3:0];
        recenter_request[round3] <= 1'b0;
        if (head_decision3.center) begin
          delta[round3] <= '0;
        end else if (recenter_request[round3]) begin
          delta[round3] <= center_delta;
        end
      end

      // Restart the spacing after a repaired NDF
      // It comes after the decision write and overrides it in the same round.
      if (hold) begin
        spacing_count[hold_round] <= '0;
      end

      // Take recentering requests
      if (restart) begin
        for (int r = 0; r < ROUNDS; r++) begin
          recenter_request[r] <= 1'b1;
        end
      end
      if (request_zero) begin
        recenter_request[0] <= 1'b1;
      end
      if (request_own) begin
        recenter_request[request_round] <= 1'b1;
      end
    end
  end

  // Count justifications
  assign pjc_value = {pjc_dec[round2], pjc_inc[round2]};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < ROUNDS; r++) begin
        pjc_inc[r] <= '0;
        pjc_dec[r] <= '0;
      end
    end else begin
      if (pjc_take) begin
        pjc_inc[round2] <= '0;
        pjc_dec[round2] <= '0;
      end
      if (evaluate2 && next_inc) begin
        pjc_inc[round2] <= pjc_take ? 16'd1 : pjc_inc[round2] + 16'(pjc_inc[round2] != PJC_MAX);
      end
      if (evaluate2 && next_dec) begin
        pjc_dec[round2] <= pjc_take ? 16'd1 : pjc_dec[round2] + 16'(pjc_dec[round2] != PJC_MAX);
      end
    end
  end

  // Hold the store byte for stage 3
  always_ff @(posedge clk) begin
    data3 <= es_data;
    j1_read3 <= es_j1 && read2;
  end

  // Invert the I or D bits of a justification
  assign sent_h1 = head_decision3.ptr[9:8] ^ (head_decision3.inc ? I_BITS[9:8] : '0) ^
      (head_decision3.dec ? D_BITS[9:8] : '0);
  assign sent_h2 = ptr[round3][7:0] ^ (inc[round3] ? I_BITS[7:0] : '0) ^
      (dec[round3] ? D_BITS[7:0] : '0);

  // Build the output byte
  always_comb begin
    byte3 = '0;
    spe3 = read3;
    force3 = 1'b0;
    just_mark3 = 1'b0;
    if (read3) begin
      byte3  = data3;
      force3 = ais3 || ais_frame[round3];
    end else if ((row3 == 4'd3) && (col3 == 7'd0)) begin
      if (head_decision3.ais_frame) begin
        force3 = 1'b1;
      end else if (head3) begin
        byte3 = {head_decision3.ndf ? NDF_ON : NDF_OFF, SS_BITS, sent_h1};
        just_mark3 = head_decision3.inc;
      end else begin
        byte3 = CONCAT_H1;
      end
    end else if ((row3 == 4'd3) && (col3 == 7'd1)) begin
      if (ais_frame[round3]) begin
        force3 = 1'b1;
      end else if (head3) begin
        byte3 = sent_h2;
        just_mark3 = dec[round3];
      end else begin
        byte3 = 8'hFF;
      end
    end else if ((row3 == 4'd3) && ((col3 == 7'd2) || (col3 == 7'd3))) begin
      force3 = ais3 || ais_frame[round3];
    end
  end

  // Register the output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_spe  <= 1'b0;
      out_j1   <= 1'b0;
      out_ais  <= 1'b0;
      out_mark <= 1'b0;
    end else begin
      out_spe  <= spe3;
      out_j1   <= j1_read3 && read3;
      out_ais  <= force3;
      out_mark <= just_mark3 && !force3;
    end
  end

  always_ff @(posedge clk) begin
    out_data <= force3 ? 8'hFF : byte3;
  end

endmodule

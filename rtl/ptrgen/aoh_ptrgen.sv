// Pointer generation

module aoh_ptrgen
  import aoh_pkg::*;
  import aoh_ptrgen_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          aoh_cfg_if.snk       cfg,
          aoh_reg_if.slave     regs,
          aoh_es_rd_if.gen     es,
          aoh_tx_ca_if.ais_snk ca,
          aoh_ndf_if.snk       hold,
          aoh_tx_stream_if.src out
);

  localparam fill_t INC_LEVEL_RESET = 5'd5;
  localparam fill_t DEC_LEVEL_RESET = 5'd11;
  localparam logic [3:0] SPACING_RESET = 4'd3;
  localparam logic [3:0] SPACING_MIN = 4'd3;
  localparam logic [3:0] TABLE_PJC = 4'h1;
  localparam int SPE_COL0 = TOH_COLS;

  // Frame positions of the pipeline stages
  qtime_t                           pos0;
  qtime_t                           pos1;
  qtime_t                           pos2;
  qtime_t                           pos3;
  offset_t                          offset2;
  logic                             offset2_valid;
  offset_t                          row_base;

  // Per-lane group geometry
  logic      [     LANES-1:0]       head2;
  logic      [     LANES-1:0]       head3;
  logic      [     LANES-1:0]       ais0;
  logic      [     LANES-1:0]       ais2;
  logic      [     LANES-1:0]       ais3;
  logic      [     LANES-1:0]       restart_lane;
  decision_t [     LANES-1:0]       head_decision3;
  round_t    [     LANES-1:0]       decision_round;
  decision_t [     LANES-1:0]       own_decision;
  decision_t [     LANES-1:0]       zero_decision;
  logic      [     LANES-1:0]       member_slip2;
  logic      [     LANES-1:0]       request_zero;
  logic      [     LANES-1:0]       request_own;
  round_t    [     LANES-1:0]       request_round;
  logic      [     LANES-1:0]       hold_slot;
  round_t                           hold_round;

  // Registers
  fill_t                            inc_level;
  fill_t                            dec_level;
  logic      [           3:0]       min_spacing;
  logic      [           3:0]       spacing;
  logic                             pending;
  logic                             pending_we;
  logic      [REG_ADDR_W-1:0]       pending_addr;
  logic      [           4:0]       pending_wdata;
  lane_t                            slot_lane;
  round_t                           slot_round;
  logic                             pjc_read;
  logic                             pjc_ready;
  logic      [     LANES-1:0]       pjc_take;
  logic      [     LANES-1:0][31:0] pjc_value;

  // Run the transmit frame counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos0 <= '{fs: 1'b1, row: '0, col: '0, round: '0};
    end else begin
      pos0.fs <= 1'b0;
      if (pos0.round == round_t'(ROUNDS - 1)) begin
        pos0.round <= '0;
        if (pos0.col == col_t'(COLS - 1)) begin
          pos0.col <= '0;
          if (pos0.row == row_t'(ROWS - 1)) begin
            pos0.row <= '0;
            pos0.fs  <= 1'b1;
          end else begin
            pos0.row <= pos0.row + row_t'(1);
          end
        end else begin
          pos0.col <= pos0.col + col_t'(1);
        end
      end else begin
        pos0.round <= pos0.round + round_t'(1);
      end
    end
  end

  // Delay the position with the pipeline
  // The stages start at the positions before row 0, column 0, so out.tt runs on without a step.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos1 <= '{
          fs: 1'b0,
          row: row_t'(ROWS - 1),
          col: col_t'(COLS - 1),
          round: round_t'(ROUNDS - 1)
      };
      pos2 <= '{
          fs: 1'b0,
          row: row_t'(ROWS - 1),
          col: col_t'(COLS - 1),
          round: round_t'(ROUNDS - 2)
      };
      pos3 <= '{
          fs: 1'b0,
          row: row_t'(ROWS - 1),
          col: col_t'(COLS - 1),
          round: round_t'(ROUNDS - 3)
      };
      out.tt <= '{
          fs: 1'b0,
          row: row_t'(ROWS - 1),
          col: col_t'(COLS - 1),
          round: round_t'(ROUNDS - 4)
      };
    end else begin
      pos1   <= pos0;
      pos2   <= pos1;
      pos3   <= pos2;
      out.tt <= pos3;
    end
  end

  assign es.round = pos1.round;

  assign out.src_change = '0;

  // Find the pointer offset of stage 2
  always_comb begin
    unique case (pos2.row)
      4'd3:    row_base = 10'd0;
      4'd4:    row_base = 10'd87;
      4'd5:    row_base = 10'd174;
      4'd6:    row_base = 10'd261;
      4'd7:    row_base = 10'd348;
      4'd8:    row_base = 10'd435;
      4'd0:    row_base = 10'd522;
      4'd1:    row_base = 10'd609;
      default: row_base = 10'd696;
    endcase
  end

  // H3 takes offset 782, because a decrement from pointer 0 puts the mark there.
  always_comb begin
    offset2_valid = 1'b1;
    offset2       = row_base + offset_t'(pos2.col) - offset_t'(SPE_COL0);
    if (pos2.col < col_t'(SPE_COL0)) begin
      offset2       = offset_t'(OFFSET_MAX);
      offset2_valid = (pos2.row == 4'd3) && (pos2.col == 7'd2);
    end
  end

  // Locate each lane's head and its AIS request
  for (genvar l = 0; l < LANES; l++) begin : g_geometry
    ctype_e ctype2;
    ctype_e ctype3;
    lane_t  head_lane2;
    round_t head_round2;
    lane_t  head_lane3;
    round_t head_round3;
    port_t  port;

    assign port = lane_port(lane_t'(l), cfg.mode);
    assign ctype2 = cfg.ctype[l][pos2.round[3:0]];
    assign ctype3 = cfg.ctype[l][pos3.round[3:0]];
    assign head_lane2 = head_lane(ctype2, lane_t'(l), cfg.mode);
    assign head_round2 = head_round(ctype2, pos2.round);
    assign head_lane3 = head_lane(ctype3, lane_t'(l), cfg.mode);
    assign head_round3 = head_round(ctype3, pos3.round);
    assign head2[l] = (head_lane2 == lane_t'(l)) && (head_round2 == pos2.round);
    assign head3[l] = (head_lane3 == lane_t'(l)) && (head_round3 == pos3.round);
    assign ais0[l] = ca.ca[l][pos0.round].ais || ca.rx_lost[port];
    assign ais2[l] = ca.ca[l][pos2.round].ais || ca.rx_lost[port];
    assign ais3[l] = ca.ca[l][pos3.round].ais || ca.rx_lost[port];
    assign restart_lane[l] = cfg.restart[port];

    // Heads of STS-192c and STS-768c groups sit at round 0 of another lane
    assign decision_round[l] = head_round3;
    assign head_decision3[l] = (ctype3 == CT_STS192C || ctype3 == CT_STS768C) ?
        zero_decision[head_lane3] : own_decision[l];

    assign request_own[l] = member_slip2[l] && (ctype2 != CT_STS192C) && (ctype2 != CT_STS768C);
    assign request_round[l] = head_round2;
  end

  // Route member slips to round 0 of the head lane
  always_comb begin
    request_zero = '0;
    for (int l = 0; l < LANES; l++) begin
      ctype_e ctype;
      ctype = cfg.ctype[l][pos2.round[3:0]];
      if (member_slip2[l] && (ctype == CT_STS192C || ctype == CT_STS768C)) begin
        request_zero[head_lane(ctype, lane_t'(l), cfg.mode)] = 1'b1;
      end
    end
  end

  // Register the spacing restarts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_slot <= '0;
    end else begin
      hold_slot <= hold.slot;
    end
  end

  always_ff @(posedge clk) begin
    hold_round <= hold.round;
  end

  // Lanes
  assign spacing = (min_spacing < SPACING_MIN) ? SPACING_MIN : min_spacing;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aoh_ptrgen_lane u_lane (
        .clk           (clk),
        .rst_n         (rst_n),
        .inc_level     (inc_level),
        .dec_level     (dec_level),
        .spacing       (spacing),
        .row0          (pos0.row),
        .col0          (pos0.col),
        .round0        (pos0.round),
        .ais0          (ais0[l]),
        .cmd_read      (es.read[l]),
        .cmd_poll      (es.poll[l]),
        .cmd_quiet     (es.quiet[l]),
        .cmd_center    (es.center[l]),
        .cmd_adjust    (es.adjust[l]),
        .cmd_delta     (es.delta[l]),
        .round2        (pos2.round),
        .offset2       (offset2),
        .offset2_valid (offset2_valid),
        .es_data       (es.data[l]),
        .es_j1         (es.j1[l]),
        .es_fill       (es.fill[l]),
        .es_slip       (es.slip[l]),
        .head2         (head2[l]),
        .ais2          (ais2[l]),
        .member_slip2  (member_slip2[l]),
        .restart       (restart_lane[l]),
        .request_zero  (request_zero[l]),
        .request_own   (request_own[l]),
        .request_round (request_round[l]),
        .hold          (hold_slot[l]),
        .hold_round    (hold_round),
        .row3          (pos3.row),
        .col3          (pos3.col),
        .round3        (pos3.round),
        .head3         (head3[l]),
        .head_decision3(head_decision3[l]),
        .ais3          (ais3[l]),
        .decision_round(decision_round[l]),
        .own_decision  (own_decision[l]),
        .zero_decision (zero_decision[l]),
        .pjc_take      (pjc_take[l]),
        .pjc_value     (pjc_value[l]),
        .out_data      (out.data[l]),
        .out_spe       (out.spe[l]),
        .out_j1        (out.j1[l]),
        .out_ais       (out.ais[l]),
        .out_mark      (out.mark[l])
    );

    assign pjc_take[l] = pjc_ready && (slot_lane == lane_t'(l));
  end

  // Decode the open access
  assign slot_lane = pending_addr[5:2];
  assign slot_round = round_t'(pending_addr[11:6]);
  assign pjc_read   = pending && !pending_we && (pending_addr[15:12] == TABLE_PJC) &&
      (pending_addr[11:6] < 6'(ROUNDS));
  assign pjc_ready = pjc_read && (pos2.round == slot_round);

  // Accept, answer and apply register accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending       <= 1'b0;
      pending_we    <= 1'b0;
      pending_addr  <= '0;
      pending_wdata <= '0;
      inc_level     <= INC_LEVEL_RESET;
      dec_level     <= DEC_LEVEL_RESET;
      min_spacing   <= SPACING_RESET;
      regs.ack      <= 1'b0;
      regs.err      <= 1'b0;
      regs.rdata    <= '0;
    end else begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;

      if (regs.req && !pending) begin
        pending       <= 1'b1;
        pending_we    <= regs.we;
        pending_addr  <= regs.addr;
        pending_wdata <= regs.wdata[4:0];
      end

      if (pending && !(pjc_read && !pjc_ready)) begin
        pending    <= 1'b0;
        regs.ack   <= 1'b1;
        regs.rdata <= '0;
        unique case (pending_addr)
          16'h0000: begin
            regs.rdata <= {27'd0, inc_level};
            if (pending_we) begin
              inc_level <= pending_wdata[4:0];
            end
          end
          16'h0004: begin
            regs.rdata <= {27'd0, dec_level};
            if (pending_we) begin
              dec_level <= pending_wdata[4:0];
            end
          end
          16'h0008: begin
            regs.rdata <= {28'd0, min_spacing};
            if (pending_we) begin
              min_spacing <= pending_wdata[3:0];
            end
          end
          default: begin
            if (pjc_read) begin
              regs.rdata <= pjc_value[slot_lane];
            end
          end
        endcase
        if (pending_we) begin
          regs.rdata <= '0;
        end
      end
    end
  end

endmodule

// STS-1 cross-connect

module aoh_xc
  import aoh_pkg::*;
  import aoh_xc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          aoh_cfg_if.snk       cfg,
          aoh_reg_if.slave     regs,
          aoh_tx_ca_if.sel_snk ca,
          aoh_tx_stream_if.snk in,
          aoh_tx_stream_if.src out,
          aoh_ndf_if.snk       ndf,
          aoh_ndf_if.src       hold
);

  // Stage 0 works on the word that entered 42 cycles earlier, the output on the one of 48
  localparam int STAGE0_BACK = ROUNDS - 6;
  localparam int WARM_W = 7;
  localparam logic [WARM_W-1:0] SWEEP_END = WARM_W'(ROUNDS);
  localparam logic [WARM_W-1:0] TABLES_READY = WARM_W'(ROUNDS + 4);
  localparam logic [WARM_W-1:0] LIVE = WARM_W'(2 * ROUNDS);
  localparam round_t LAST_ROUND = round_t'(ROUNDS - 1);
  localparam round_t HOLD_ROUND_46 = round_t'(ROUNDS - 2);
  localparam logic [3:0] TABLE_STANDBY = 4'h1;
  localparam logic [3:0] TABLE_ACTIVE = 4'h2;
  localparam logic [3:0] TABLE_SELECT = 4'h3;
  localparam logic [3:0] TABLE_SWITCHES = 4'h4;
  localparam logic [31:0] COUNT_MAX = '1;

  // Stage positions, of which each stage takes the fields it needs
  /* verilator lint_off UNUSEDSIGNAL */
  qtime_t                                 pos0;
  qtime_t                                 pos1;
  qtime_t                                 pos2;
  qtime_t                                 pos3;
  qtime_t                                 pos4;
  qtime_t                                 pos5;
  /* verilator lint_on UNUSEDSIGNAL */
  round_t                                 round0;
  logic                                   fs1;
  round_t                                 round1;
  logic                                   row_start2;
  logic                                   pointer_row2;
  round_t                                 round2;
  logic                                   pointer3;
  round_t                                 round3;
  logic                                   bank4;
  logic                                   bank5;
  logic                                   first5;

  // Reset sequence
  logic      [    WARM_W-1:0]             warm;
  logic                                   sweep;
  logic                                   ready;
  logic                                   live;

  // Input capture
  xc_cell_t  [     LANES-1:0]             in_cells;
  xc_cell_t  [     LANES-1:0]             hold46;
  xc_cell_t  [     LANES-1:0]             hold47;
  logic      [    ROUNDS-1:0][ LANES-1:0] sf_snapshot;
  logic      [    ROUNDS-1:0][ LANES-1:0] sd_snapshot;

  // Banks and swaps
  logic                                   active;
  logic                                   active1;
  logic                                   swap_pending;
  logic                                   swap_column;
  logic      [          31:0]             swap_count;
  logic                                   swap_done;
  logic                                   copy_pending;
  logic                                   copy_run;
  logic                                   copy_start;
  logic                                   copy1;
  logic                                   copy_busy;

  // Selector tables
  logic      [     LANES-1:0][ROUNDS-1:0] selected;
  logic      [     LANES-1:0][ROUNDS-1:0] changed;
  logic                                   update2;
  logic      [     LANES-1:0]             clear2;
  logic      [     LANES-1:0]             select2;
  logic      [     LANES-1:0]             change2;
  xc_entry_t [     LANES-1:0]             active_entry2;
  xc_entry_t [     LANES-1:0]             standby_entry2;
  xc_state_t [     LANES-1:0]             state2;
  logic      [     LANES-1:0]             sf_working2;
  logic      [     LANES-1:0]             sf_protect2;
  logic      [     LANES-1:0]             sd_working2;
  logic      [     LANES-1:0]             sd_protect2;
  xc_entry_t [     LANES-1:0]             active_entry3;

  // Source of each lane
  slot_t     [     LANES-1:0]             source4;
  slot_t     [     LANES-1:0]             source5;
  logic      [     LANES-1:0]             change4;
  logic      [     LANES-1:0]             change5;
  xc_cell_t  [     LANES-1:0]             cell5;

  // Repaired NDF of output heads and their sources
  logic      [     LANES-1:0]             ndf_slot;
  round_t                                 ndf_round;
  logic      [     LANES-1:0][ROUNDS-1:0] ndf_pending;
  lane_t                                  scan_lane;
  logic                                   scan_take2;
  logic                                   scan_hit3;
  slot_t                                  scan_source3;

  // Registers
  logic                                   revertive;
  logic      [   TIMER_W-1:0]             hold_off;
  logic      [   TIMER_W-1:0]             wtr;
  rows_t                                  hold_off_rows;
  rows_t                                  wtr_rows;
  logic                                   open;
  logic                                   open_we;
  logic      [REG_ADDR_W-1:0]             open_addr;
  // Reserved bits of a written word are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [          31:0]             open_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [           3:0]             open_table;
  lane_t                                  open_lane;
  round_t                                 open_round;
  logic                                   open_slot;
  logic                                   visit_read;
  logic                                   hold_write;
  logic                                   serve;
  logic                                   map_we;
  logic                                   map_ok;
  xc_entry_t                              map_entry;
  logic      [          31:0]             slot_rdata;

  // Place stage 0 behind the input position and carry it down the stages
  // The later stages settle within 5 cycles of reset, before anything they drive is used.
  assign pos0 = position_back(in.tt, STAGE0_BACK);

  always_ff @(posedge clk) begin
    pos1 <= pos0;
    pos2 <= pos1;
    pos3 <= pos2;
    pos4 <= pos3;
    pos5 <= pos4;
  end

  assign round0 = pos0.round;
  assign fs1 = pos1.fs;
  assign round1 = pos1.round;
  assign row_start2 = pos2.col == '0;
  assign pointer_row2 = pos2.row == row_t'(3);
  assign round2 = pos2.round;
  assign pointer3 = (pos3.row == row_t'(3)) && (pos3.col <= col_t'(1));
  assign round3 = pos3.round;
  assign bank4 = pos4.col[0];
  assign bank5 = pos5.col[0];
  assign first5 = pos5.round == '0;

  // Count through the table clear and the buffer fill
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warm <= '0;
    end else if (warm != LIVE) begin
      warm <= warm + WARM_W'(1);
    end
  end

  assign sweep = warm < SWEEP_END;
  assign ready = warm >= TABLES_READY;
  assign live  = warm == LIVE;

  // Capture the input word and the last two rounds of each column
  for (genvar l = 0; l < LANES; l++) begin : g_cells
    assign in_cells[l] = '{
            ais: in.ais[l],
            j1: in.j1[l],
            spe: in.spe[l],
            mark: in.mark[l],
            data: in.data[l]
        };
  end

  always_ff @(posedge clk) begin
    if (in.tt.round == HOLD_ROUND_46) begin
      hold46 <= in_cells;
    end
    if (in.tt.round == LAST_ROUND) begin
      hold47 <= in_cells;
    end
  end

  // Take the alarm unit's snapshot, latched at the input row start
  for (genvar l = 0; l < LANES; l++) begin : g_sel
    for (genvar r = 0; r < ROUNDS; r++) begin : g_round
      assign sf_snapshot[r][l] = ca.sel_sf[l][r];
      assign sd_snapshot[r][l] = ca.sel_sd[l][r];
    end
  end

  // Swap the banks at the stage 1 frame start
  assign swap_done = swap_column && (round1 == LAST_ROUND);
  assign active1   = (fs1 && swap_pending) ? !active : active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active      <= 1'b0;
      swap_column <= 1'b0;
    end else if (fs1 && swap_pending) begin
      active      <= !active;
      swap_column <= 1'b1;
    end else if (swap_done) begin
      swap_column <= 1'b0;
    end
  end

  // Copy the active bank one column of rounds at a time from stage 1 round 0
  assign copy_start = copy_pending && ready && (round1 == '0);
  assign copy1 = copy_run || copy_start;
  assign copy_busy = copy_pending || copy_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_run <= 1'b0;
    end else if (copy_start) begin
      copy_run <= 1'b1;
    end else if (round1 == LAST_ROUND) begin
      copy_run <= 1'b0;
    end
  end

  // Keep the map and selector of each output lane
  assign update2 = ready && row_start2;

  for (genvar l = 0; l < LANES; l++) begin : g_map
    aoh_xc_map #(
        .LANE(l)
    ) u_map (
        .clk           (clk),
        .sweep         (sweep),
        .sweep_round   (round_t'(warm)),
        .map_we        (map_we && (open_lane == lane_t'(l))),
        .map_bank      (!active),
        .map_round     (open_round),
        .map_entry     (map_entry),
        .copy1         (copy1),
        .round0        (round0),
        .active1       (active1),
        .round1        (round1),
        .sf_snapshot   (sf_snapshot),
        .sd_snapshot   (sd_snapshot),
        .round2        (round2),
        .update2       (update2),
        .pointer_row2  (pointer_row2),
        .clear2        (clear2[l]),
        .revertive     (revertive),
        .hold_off_rows (hold_off_rows),
        .wtr_rows      (wtr_rows),
        .selected2     (selected[l][round2]),
        .active_entry2 (active_entry2[l]),
        .standby_entry2(standby_entry2[l]),
        .state2        (state2[l]),
        .sf_working2   (sf_working2[l]),
        .sf_protect2   (sf_protect2[l]),
        .sd_working2   (sd_working2[l]),
        .sd_protect2   (sd_protect2[l]),
        .select2       (select2[l]),
        .change2       (change2[l]),
        .active_entry3 (active_entry3[l])
    );
  end

  // Record each slot's choice and source change for its members
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= '0;
      changed  <= '0;
    end else if (update2) begin
      for (int l = 0; l < LANES; l++) begin
        selected[l][round2] <= select2[l];
        changed[l][round2]  <= change2[l];
      end
    end
  end

  // Follow the head's choice and pick the source slot
  for (genvar l = 0; l < LANES; l++) begin : g_source
    ctype_e ctype3;
    lane_t  head_lane3;
    round_t head_round3;
    logic   choice3;
    logic   change3;

    assign ctype3 = cfg.ctype[l][round3[3:0]];
    assign head_lane3 = head_lane(ctype3, lane_t'(l), cfg.mode);
    assign head_round3 = head_round(ctype3, round3);

    // Heads of STS-192c and STS-768c groups sit at round 0 of another lane
    assign choice3 = (ctype3 == CT_STS192C || ctype3 == CT_STS768C) ?
        selected[head_lane3][0] : selected[l][head_round3];
    assign change3 = (ctype3 == CT_STS192C || ctype3 == CT_STS768C) ?
        changed[head_lane3][0] : changed[l][head_round3];

    always_ff @(posedge clk) begin
      source4[l] <= choice3 ? active_entry3[l].protect : active_entry3[l].working;
      change4[l] <= change3 && pointer3;
      source5[l] <= source4[l];
      change5[l] <= change4[l];
    end
  end

  // Read the column buffers of each output lane
  for (genvar l = 0; l < LANES; l++) begin : g_buf
    aoh_xc_buf u_buf (
        .clk        (clk),
        .write_en   (in.tt.round < round_t'(BUFFER_ROUNDS)),
        .write_bank (in.tt.col[0]),
        .write_round(in.tt.round),
        .in_cells   (in_cells),
        .read_bank4 (bank4),
        .read_round4(source4[l][9:4]),
        .read_bank5 (bank5),
        .source5    (source5[l]),
        .first5     (first5),
        .hold46     (hold46),
        .hold47     (hold47),
        .cell5      (cell5[l])
    );
  end

  // Send the output word
  always_ff @(posedge clk) begin
    out.tt <= position_back(in.tt, ROUNDS - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.spe        <= '0;
      out.j1         <= '0;
      out.ais        <= '0;
      out.mark       <= '0;
      out.src_change <= '0;
    end else begin
      for (int l = 0; l < LANES; l++) begin
        out.spe[l]        <= live && cell5[l].spe;
        out.j1[l]         <= live && cell5[l].j1;
        out.ais[l]        <= live && cell5[l].ais;
        out.mark[l]       <= live && cell5[l].mark;
        out.src_change[l] <= live && change5[l];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      out.data[l] <= (rst_n && live) ? cell5[l].data : '0;
    end
  end

  // Register the repaired NDF of the transmit overhead unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndf_slot <= '0;
    end else begin
      ndf_slot <= ndf.slot;
    end
  end

  always_ff @(posedge clk) begin
    ndf_round <= ndf.round;
  end

  // Note each repaired NDF until the scan visits its slot
  // A report that arrives in the cycle of the visit is kept for the next visit.
  assign scan_take2 = ready && ndf_pending[scan_lane][round2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ndf_pending <= '0;
    end else begin
      if (ready) begin
        ndf_pending[scan_lane][round2] <= 1'b0;
      end
      for (int l = 0; l < LANES; l++) begin
        if (ready && ndf_slot[l]) begin
          ndf_pending[l][ndf_round] <= 1'b1;
        end
      end
    end
  end

  // Scan one output lane a column against the row 3 sources of the selector state
  // The state at stage 2 still holds the source of the reported frame, because every report
  // arrives after the row 3 update of its frame and is taken within 768 cycles.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scan_lane <= '0;
      scan_hit3 <= 1'b0;
    end else begin
      if (round2 == LAST_ROUND) begin
        scan_lane <= scan_lane + lane_t'(1);
      end
      scan_hit3 <= scan_take2;
    end
  end

  always_ff @(posedge clk) begin
    scan_source3 <= state2[scan_lane].row3_source;
  end

  // Restart the spacing of the source in the pointer generator
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold.slot <= '0;
    end else begin
      hold.slot <= '0;
      if (scan_hit3) begin
        hold.slot[scan_source3[3:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    hold.round <= scan_source3[9:4];
  end

  // Decode the open access
  assign open_table = open_addr[15:12];
  assign open_lane = open_addr[5:2];
  assign open_round = open_addr[11:6];
  assign open_slot = (open_table >= TABLE_STANDBY) && (open_table <= TABLE_SWITCHES) &&
      (open_round < round_t'(ROUNDS));
  assign visit_read = open && !open_we && open_slot;
  assign hold_write = open_we && open_slot && (open_table == TABLE_STANDBY) && !ready;

  // Tables read during the clear give their reset values at once
  assign serve = open && !hold_write && (!visit_read || !ready || (round2 == open_round));

  assign map_entry = '{
          mode: xc_mode_e'(open_wdata[29:28]),
          protect: open_wdata[25:16],
          working: open_wdata[9:0]
      };
  assign map_ok = !swap_pending && !copy_busy && (open_wdata[29:28] != 2'd3) &&
      (open_wdata[9:0] < slot_t'(SLOTS)) && (open_wdata[25:16] < slot_t'(SLOTS));
  assign map_we = serve && ready && open_we && open_slot && (open_table == TABLE_STANDBY) && map_ok;

  for (genvar l = 0; l < LANES; l++) begin : g_clear
    assign clear2[l] = serve && ready && visit_read && (open_table == TABLE_SWITCHES) &&
        (open_lane == lane_t'(l));
  end

  // Read the slot tables at the visit
  always_comb begin
    slot_rdata = '0;
    unique case (open_table)
      TABLE_STANDBY: begin
        slot_rdata[29:28] = standby_entry2[open_lane].mode;
        slot_rdata[25:16] = standby_entry2[open_lane].protect;
        slot_rdata[9:0]   = standby_entry2[open_lane].working;
      end
      TABLE_ACTIVE: begin
        slot_rdata[29:28] = active_entry2[open_lane].mode;
        slot_rdata[25:16] = active_entry2[open_lane].protect;
        slot_rdata[9:0]   = active_entry2[open_lane].working;
      end
      TABLE_SELECT: begin
        slot_rdata[0] = selected[open_lane][open_round];
        slot_rdata[1] = sf_working2[open_lane];
        slot_rdata[2] = sf_protect2[open_lane];
        slot_rdata[3] = sd_working2[open_lane];
        slot_rdata[4] = sd_protect2[open_lane];
      end
      default: begin
        slot_rdata[SWITCH_COUNT_W-1:0] = state2[open_lane].switches;
      end
    endcase

    if (!ready) begin
      slot_rdata = '0;
      if (open_table == TABLE_STANDBY || open_table == TABLE_ACTIVE) begin
        slot_rdata[25:16] = open_addr[11:2];
        slot_rdata[9:0]   = open_addr[11:2];
      end
    end
  end

  // Accept, answer and apply register accesses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open          <= 1'b0;
      open_we       <= 1'b0;
      open_addr     <= '0;
      open_wdata    <= '0;
      revertive     <= 1'b0;
      hold_off      <= '0;
      wtr           <= '0;
      hold_off_rows <= '0;
      wtr_rows      <= '0;
      swap_pending  <= 1'b0;
      copy_pending  <= 1'b0;
      swap_count    <= '0;
      regs.ack      <= 1'b0;
      regs.err      <= 1'b0;
      regs.rdata    <= '0;
    end else begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;

      if (swap_done) begin
        swap_pending <= 1'b0;
        if (swap_count != COUNT_MAX) begin
          swap_count <= swap_count + 32'd1;
        end
      end

      if (copy_start) begin
        copy_pending <= 1'b0;
      end

      if (regs.req && !open) begin
        open       <= 1'b1;
        open_we    <= regs.we;
        open_addr  <= regs.addr;
        open_wdata <= regs.wdata;
      end

      if (serve) begin
        open       <= 1'b0;
        regs.ack   <= 1'b1;
        regs.rdata <= '0;
        unique case (open_addr)
          16'h0000: begin
            regs.rdata <= {31'd0, revertive};
            if (open_we) begin
              revertive <= open_wdata[0];
            end
          end
          16'h0004: begin
            regs.rdata <= {8'd0, hold_off};
            if (open_we) begin
              hold_off      <= open_wdata[TIMER_W-1:0];
              hold_off_rows <= frames_to_rows(open_wdata[TIMER_W-1:0]);
            end
          end
          16'h0008: begin
            regs.rdata <= {8'd0, wtr};
            if (open_we) begin
              wtr      <= open_wdata[TIMER_W-1:0];
              wtr_rows <= frames_to_rows(open_wdata[TIMER_W-1:0]);
            end
          end
          16'h000C: begin
            regs.rdata <= {23'd0, active, 7'd0, swap_pending};
            if (open_we && open_wdata[0] && copy_busy) begin
              regs.err <= 1'b1;
            end else if (open_we && open_wdata[0] && !swap_pending) begin
              swap_pending <= 1'b1;
            end
          end
          16'h0010: begin
            regs.rdata <= swap_count;
            if (!open_we) begin
              swap_count <= swap_done ? 32'd1 : 32'd0;
            end
          end
          16'h0014: begin
            regs.rdata <= {31'd0, copy_busy};
            if (open_we && open_wdata[0] && (copy_busy || swap_pending)) begin
              regs.err <= 1'b1;
            end else if (open_we && open_wdata[0]) begin
              copy_pending <= 1'b1;
            end
          end
          default: begin
            if (visit_read) begin
              regs.rdata <= slot_rdata;
            end
            if (open_we && open_slot && (open_table == TABLE_STANDBY) && !map_ok) begin
              regs.err <= 1'b1;
            end
          end
        endcase
        if (open_we) begin
          regs.rdata <= '0;
        end
      end
    end
  end

endmodule

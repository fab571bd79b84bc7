// Cross-connect bank and selection proofs

module aoh_xc_formal
  import aoh_pkg::*;
  import aoh_xc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  reg_req,
    input logic                  reg_we,
    input logic [REG_ADDR_W-1:0] reg_addr,
    input logic [          31:0] reg_wdata,

    input line_mode_e                                mode,
    input ctype_e     [LANES-1:0][STS3_PER_LANE-1:0] ctype,

    input logic   [LANES-1:0][ROUNDS-1:0] sel_sf,
    input logic   [LANES-1:0][ROUNDS-1:0] sel_sd,
    input byte_t  [LANES-1:0]             in_data,
    input logic   [LANES-1:0]             in_mark,
    input logic   [LANES-1:0]             in_spe,
    input logic   [LANES-1:0]             in_j1,
    input logic   [LANES-1:0]             in_ais,
    input logic   [LANES-1:0]             ndf_slot,
    input round_t                         ndf_round,
    input lane_t                          head_lane_pick,
    input round_t                         head_round_pick
);

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_tx_ca_if ca ();
  aoh_tx_stream_if in_stream ();
  aoh_tx_stream_if out_stream ();
  aoh_ndf_if ndf ();
  aoh_ndf_if hold ();

  aoh_xc u_xc (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .regs (regs),
      .ca   (ca),
      .in   (in_stream),
      .out  (out_stream),
      .ndf  (ndf),
      .hold (hold)
  );

  // Start in reset
  logic started = 1'b0;
  int   cycles = 0;
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (cycles < 8) cycles <= cycles + 1;
  end
  always_comb if (!started) assume (!rst_n);

  // Drive the configuration, the snapshot and the register port
  assign cfg.mode = mode;
  assign cfg.ctype = ctype;
  assign ca.sel_sf = sel_sf;
  assign ca.sel_sd = sel_sd;
  assign regs.req = reg_req;
  assign regs.we = reg_we;
  assign regs.addr = reg_addr;
  assign regs.wdata = reg_wdata;
  assign ndf.slot = ndf_slot;
  assign ndf.round = ndf_round;
  always_comb assume (ndf_round < round_t'(ROUNDS));

  // Issue a register access only while none is open, as the register bridge does
  always_comb if (u_xc.open) assume (!reg_req);

  // Keep the map to the group types, with STS-768c only in 1 x STS-768 mode
  for (genvar l = 0; l < LANES; l++) begin : g_type
    for (genvar i = 0; i < STS3_PER_LANE; i++) begin : g_entry
      always_comb begin
        assume (ctype[l][i] <= CT_STS768C);
        if (mode == LINE_4X192) assume (ctype[l][i] != CT_STS768C);
      end
    end
  end

  // Advance the frame position by one word every cycle from any start
  qtime_t tt;

  always_ff @(posedge clk) begin
    if (tt.round != round_t'(ROUNDS - 1)) begin
      tt.round <= tt.round + round_t'(1);
    end else begin
      tt.round <= '0;
      if (tt.col != col_t'(COLS - 1)) begin
        tt.col <= tt.col + col_t'(1);
      end else begin
        tt.col <= '0;
        tt.row <= (tt.row != row_t'(ROWS - 1)) ? tt.row + row_t'(1) : '0;
      end
    end
  end

  always_comb begin
    assume (tt.round < round_t'(ROUNDS));
    assume (tt.col < col_t'(COLS));
    assume (tt.row < row_t'(ROWS));
  end

  assign in_stream.tt = '{
          fs: (tt.row == '0) && (tt.col == '0) && (tt.round == '0),
          row: tt.row,
          col: tt.col,
          round: tt.round
      };
  assign in_stream.data = in_data;
  assign in_stream.mark = in_mark;
  assign in_stream.spe = in_spe;
  assign in_stream.j1 = in_j1;
  assign in_stream.ais = in_ais;
  assign in_stream.src_change = '0;

  // Count the words from the input frame and row start
  // Stage 1 reaches the frame start 43 words after the input, and the output 48 words after.
  int word_index;
  int row_word;
  assign row_word = int'(tt.col) * ROUNDS + int'(tt.round);
  assign word_index = int'(tt.row) * CYCLES_PER_ROW + row_word;

  // Swap the banks at the stage 1 frame start only
  logic active_before;
  logic swap_allowed;

  always_ff @(posedge clk) begin
    active_before <= u_xc.active;
    swap_allowed  <= !rst_n || word_index == 43;
  end

  swap_at_frame_start :
  assert property (@(posedge clk) !started || swap_allowed || u_xc.active == active_before);

  // Carry the bank that stage 1 reads for each word down to the output
  // A reset clears the active bank at once, and the output is held at zero until the
  // buffers are live again, so only live output is checked.
  logic [4:0] bank_pipe;
  logic       out_bank_before;
  logic       out_live;

  always_ff @(posedge clk) begin
    bank_pipe       <= {bank_pipe[3:0], u_xc.active1};
    out_bank_before <= bank_pipe[4];
    out_live        <= u_xc.live;
  end

  frame_from_one_bank :
  assert property (@(posedge clk) cycles < 7 || !out_live || word_index == ROUNDS ||
                   bank_pipe[4] == out_bank_before);

  // Refuse map writes, swaps and copies while a copy is busy
  logic standby_write;
  logic refuse_due;
  logic pending_before;
  logic copy_pending_before;
  logic busy_before;

  assign standby_write = u_xc.serve && u_xc.open_we && u_xc.open_slot && (u_xc.open_table == 4'h1);

  always_ff @(posedge clk) begin
    refuse_due          <= rst_n && standby_write && u_xc.copy_busy;
    pending_before      <= u_xc.swap_pending;
    copy_pending_before <= u_xc.copy_pending;
    busy_before         <= u_xc.copy_busy;
  end

  no_map_write_in_copy :
  assert property (@(posedge clk) !rst_n || !(u_xc.map_we && u_xc.copy_busy));

  map_write_refused :
  assert property (@(posedge clk) !started || !refuse_due || regs.err);

  no_swap_request_in_copy :
  assert property (@(posedge clk) !started || !busy_before || pending_before || !u_xc.swap_pending);

  no_copy_request_in_copy :
  assert property (@(posedge clk) !started || !busy_before || copy_pending_before ||
                   !u_xc.copy_pending);

  copy_without_swap :
  assert property (@(posedge clk) !rst_n || !(u_xc.copy_busy && u_xc.swap_pending));

  // Record the selection of one head slot at its row boundary update
  lane_t  head_lane;
  round_t head_round;
  always_ff @(posedge clk) begin
    head_lane  <= head_lane;
    head_round <= head_round;
  end
  always_comb assume (head_round < round_t'(ROUNDS));

  logic boundary_column;
  logic head_select;
  logic head_select_before;
  logic change_allowed;

  // Stage 2 is 44 words behind the input, so it is in the first column of a row while the
  // input is 44 to 91 words past the row start.
  assign boundary_column = row_word >= 44 && row_word < 44 + ROUNDS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_select <= 1'b0;
    end else if (u_xc.update2 && u_xc.round2 == head_round) begin
      head_select <= u_xc.select2[head_lane];
    end
    head_select_before <= head_select;
    change_allowed     <= !rst_n || boundary_column;
  end

  head_table :
  assert property (@(posedge clk) !started || u_xc.selected[head_lane][head_round] == head_select);

  selection_at_boundary :
  assert property (@(posedge clk) !started || change_allowed || head_select == head_select_before);

  // Find the head of every lane at stage 3 from the group rules and check the member's source
  // Stage 3 is 45 words behind the input, which is 3 rounds ahead within a column. The stage
  // positions of the unit have no reset and settle in the first 5 cycles, so the check
  // starts after them.
  round_t stage3_round;
  assign stage3_round = (tt.round >= round_t'(ROUNDS - 3)) ? tt.round - round_t'(ROUNDS - 3) :
      tt.round + round_t'(3);

  logic  [LANES-1:0] member_due;
  slot_t [LANES-1:0] member_source;
  logic  [LANES-1:0] member_differs;

  for (genvar l = 0; l < LANES; l++) begin : g_member
    ctype_e group_type;
    lane_t group_lane;
    round_t group_round;
    xc_entry_t entry;

    assign group_type = ctype[l][stage3_round[3:0]];
    assign entry = u_xc.active_entry3[l];

    always_comb begin
      unique case (group_type)
        CT_STS1:   group_round = stage3_round;
        CT_STS3C:  group_round = stage3_round % 16;
        CT_STS12C: group_round = stage3_round % 4;
        default:   group_round = '0;
      endcase
      if (group_type == CT_STS768C) begin
        group_lane = '0;
      end else if (group_type == CT_STS192C) begin
        group_lane = (mode == LINE_1X768) ? lane_t'(l % 4) : lane_t'(l - l % 4);
      end else begin
        group_lane = lane_t'(l);
      end
    end

    always_ff @(posedge clk) begin
      member_due[l] <= rst_n && group_lane == head_lane && group_round == head_round;
      member_source[l] <= head_select ? entry.protect : entry.working;
      member_differs[l] <= entry.protect != entry.working && (l != head_lane ||
                                                              stage3_round != head_round);
    end

    member_follows_head :
    assert property (@(posedge clk) cycles < 6 || !member_due[l] || u_xc.source4[l] == member_source[l]);
  end

  // Keep every repaired NDF until the scan takes it, and send one source slot at a time
  lane_t  ndf_lane_pick;
  round_t ndf_round_pick;
  logic   entry_before;
  logic   entry_taken;
  logic   entry_reset;
  logic   take_before;
  logic   take_two_before;

  always_ff @(posedge clk) begin
    ndf_lane_pick  <= ndf_lane_pick;
    ndf_round_pick <= ndf_round_pick;
  end
  always_comb assume (ndf_round_pick < round_t'(ROUNDS));

  always_ff @(posedge clk) begin
    entry_before    <= u_xc.ndf_pending[ndf_lane_pick][ndf_round_pick];
    entry_taken     <= u_xc.scan_take2 && u_xc.scan_lane == ndf_lane_pick &&
        u_xc.round2 == ndf_round_pick;
    entry_reset     <= !rst_n;
    take_before     <= rst_n && u_xc.scan_take2;
    take_two_before <= take_before;
  end

  ndf_kept_until_scanned :
  assert property (@(posedge clk) !started || !entry_before || entry_reset || entry_taken ||
                   u_xc.ndf_pending[ndf_lane_pick][ndf_round_pick]);

  hold_one_slot :
  assert property (@(posedge clk) !started || (hold.slot & (hold.slot - 1'b1)) == '0);

  hold_from_scan :
  assert property (@(posedge clk) cycles < 3 || !rst_n || hold.slot == '0 || take_two_before);

  // Show that each property can be reached, from the second cycle after reset on
  logic settled;
  assign settled = cycles >= 2;

  cover_swap :
  cover property (@(posedge clk) settled && u_xc.active != active_before);

  cover_bank_change_at_output :
  cover property (@(posedge clk) settled && out_live && bank_pipe[4] != out_bank_before);

  cover_map_write_refused :
  cover property (@(posedge clk) settled && refuse_due && regs.err);

  cover_swap_request_refused :
  cover property (@(posedge clk) settled && u_xc.serve && u_xc.open_addr == 16'h000C &&
                  u_xc.open_we && u_xc.open_wdata[0] && u_xc.copy_busy);

  cover_copy :
  cover property (@(posedge clk) settled && rst_n && u_xc.copy1);

  cover_head_switch :
  cover property (@(posedge clk) settled && head_select != head_select_before);

  cover_member_protect :
  cover property (@(posedge clk) settled && (member_due & member_differs) != '0 && head_select);

  cover_hold :
  cover property (@(posedge clk) settled && hold.slot != '0);

endmodule

// Cross-connect checker

module aoh_xc_chk
  import aoh_pkg::*;
  import aoh_xc_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input qtime_t                                    in_tt,
    input qtime_t                                    out_tt,
    input logic       [LANES-1:0]                    out_spe,
    input logic       [LANES-1:0]                    out_j1,
    input logic       [LANES-1:0]                    out_ais,
    input logic       [LANES-1:0]                    out_mark,
    input logic       [LANES-1:0]                    src_change,
    input logic                                      live,
    input logic                                      ready,
    input logic                                      write_bank,
    input logic                                      read_bank,
    input logic                                      active,
    input logic                                      fs1,
    input logic                                      swap_pending,
    input logic                                      swap_done,
    input logic                                      map_we,
    input logic                                      copy1,
    input logic                                      copy_busy,
    input round_t                                    round1,
    input logic                                      reg_req,
    input logic                                      reg_ack,
    input logic                                      reg_open,
    input logic                                      reg_err,
    input logic                                      active1,
    input logic                                      copy_pending,
    input logic                                      standby_write,
    input line_mode_e                                mode,
    input ctype_e     [LANES-1:0][STS3_PER_LANE-1:0] ctype,
    input logic       [LANES-1:0][       ROUNDS-1:0] selected,
    input xc_entry_t  [LANES-1:0]                    active_entry3,
    input slot_t      [LANES-1:0]                    source4,
    input logic       [LANES-1:0]                    ndf_slot,
    input round_t                                    ndf_round,
    input logic       [LANES-1:0]                    hold_slot,
    input logic                                      scan_take,
    input logic                                      source_update
);

  // Output timing
  /* verilator lint_off TICKCOUNT */
  assert property (@(posedge clk) disable iff (!rst_n) live |-> out_tt == $past(in_tt, 48))
  else $error("xc: out.tt is not in.tt of 48 cycles earlier");
  /* verilator lint_on TICKCOUNT */

  assert property (@(posedge clk) disable iff (!rst_n)
      !live |=> (out_spe | out_j1 | out_ais | out_mark | src_change) == '0)
  else $error("xc: output flag set before the buffers are filled");

  assert property (@(posedge clk) disable iff (!rst_n)
      src_change != '0 |-> out_tt.row == 4'd3 && out_tt.col <= 7'd1)
  else $error("xc: source change flag away from H1 and H2");

  // Buffer banks
  assert property (@(posedge clk) disable iff (!rst_n)
      live && in_tt.round < 6'(ROUNDS - 2) |-> write_bank != read_bank)
  else $error("xc: buffer bank written and read in one cycle");

  // Map banks and swaps
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      active
  ) |-> $past(
      fs1 && swap_pending
  ))
  else $error("xc: banks swapped away from the frame start");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $fell(
      swap_pending
  ) |-> $past(
      swap_done
  ))
  else $error("xc: swap request dropped before the swap");

  assert property (@(posedge clk) disable iff (!rst_n)
      map_we |-> ready && !swap_pending && !copy_busy)
  else $error("xc: map written while a swap or copy is pending or during the table clear");

  // Bank copy: never with a swap, one whole column of rounds from round 0
  assert property (@(posedge clk) disable iff (!rst_n) copy_busy |-> !swap_pending)
  else $error("xc: copy and swap pending together");

  assert property (@(posedge clk) disable iff (!rst_n) copy1 && !$past(copy1) |-> round1 == '0)
  else $error("xc: copy started away from round 0");

  assert property (@(posedge clk) disable iff (!rst_n) copy1 && round1 != 6'(ROUNDS - 1) |=> copy1)
  else $error("xc: copy stopped before round 47");

  aoh_window_chk #(
      .FIRST(0),
      .LAST (97),
      .WHAT ("xc: copy busy for more than 97 cycles")
  ) u_copy_end (
      .clk   (clk),
      .enable(rst_n),
      .start (copy_busy),
      .done  (!copy_busy)
  );

  // Every output frame from one bank: the bank of stage 1 reaches the output 5 cycles later
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      live
  ) && $past(
      active1, 5
  ) != $past(
      active1, 6
  ) |-> out_tt.fs)
  else $error("xc: output bank changed inside a frame");

  // Refusals while a copy is busy
  assert property (@(posedge clk) disable iff (!rst_n) standby_write && copy_busy |=> reg_err)
  else $error("xc: map write during a copy not refused");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      swap_pending
  ) |-> !$past(
      copy_busy
  ))
  else $error("xc: swap accepted during a copy");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      copy_pending
  ) |-> !$past(
      copy_busy || swap_pending
  ))
  else $error("xc: copy accepted during a copy or a pending swap");

  // Selections change in the first column of a row at stage 2, 44 words behind the input
  int   row_word;
  logic boundary_column;

  assign row_word = int'(in_tt.col) * ROUNDS + int'(in_tt.round);
  assign boundary_column = row_word >= 44 && row_word < 44 + ROUNDS;

  // Compare with registered copies, not $past, because Verilator reported false failures
  // with $past of the checker's own combinational signals.
  logic [LANES-1:0][ROUNDS-1:0] selected_before;
  logic                         boundary_before;
  logic                         reset_before;

  always_ff @(posedge clk) begin
    selected_before <= selected;
    boundary_before <= boundary_column;
    reset_before    <= !rst_n;
  end

  assert property (@(posedge clk) disable iff (!rst_n) selected != selected_before |->
                   reset_before || boundary_before)
  else $error("xc: selection changed away from a row boundary");

  // Group members take the selection of their head, found from the group rules, once the
  // stage positions and tables have settled after reset
  // Stage 3 is 45 words behind the input, which is 3 rounds ahead within a column.
  round_t stage3_round;
  assign stage3_round = (in_tt.round >= round_t'(ROUNDS - 3)) ? in_tt.round - round_t'(ROUNDS - 3) :
      in_tt.round + round_t'(3);

  for (genvar l = 0; l < LANES; l++) begin : g_member
    ctype_e group_type;
    lane_t  group_lane;
    round_t group_round;
    slot_t  expected;

    assign group_type = ctype[l][stage3_round[3:0]];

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
      expected = selected[group_lane][group_round] ? active_entry3[l].protect :
          active_entry3[l].working;
    end

    logic  due;
    slot_t expected_before;

    always_ff @(posedge clk) begin
      due             <= rst_n && live;
      expected_before <= expected;
    end

    assert property (@(posedge clk) disable iff (!rst_n) due |-> source4[l] == expected_before)
    else $error("xc: lane %0d does not follow the selection of its head", l);
  end

  // NDF reports and spacing restarts
  assert property (@(posedge clk) disable iff (!rst_n) ndf_slot != '0 |-> $past(
      out_tt.row == 4'd3 && out_tt.col == 7'd1
  ) && ndf_round == $past(
      out_tt.round
  ))
  else $error("xc: NDF report away from the H2 of its output slot");

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_slot))
  else $error("xc: more than one spacing restart in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) hold_slot != '0 |-> $past(scan_take, 2))
  else $error("xc: spacing restart without a scanned report");

  assert property (@(posedge clk) disable iff (!rst_n) !(scan_take && source_update))
  else $error("xc: report scanned while its row 3 source is rewritten");

  // Register handshake
  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |-> $past(reg_open))
  else $error("xc: register answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) reg_ack |=> !reg_ack)
  else $error("xc: register answer longer than one cycle");

  aoh_window_chk #(
      .WHAT("xc: register access not answered within 64 cycles")
  ) u_reg_answer (
      .clk   (clk),
      .enable(rst_n),
      .start (reg_req && !reg_open),
      .done  (reg_ack)
  );

endmodule

bind aoh_xc aoh_xc_chk u_xc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_tt        (in.tt),
    .out_tt       (out.tt),
    .out_spe      (out.spe),
    .out_j1       (out.j1),
    .out_ais      (out.ais),
    .out_mark     (out.mark),
    .src_change   (out.src_change),
    .live         (live),
    .ready        (ready),
    .write_bank   (in.tt.col[0]),
    .read_bank    (bank4),
    .active       (active),
    .fs1          (fs1),
    .swap_pending (swap_pending),
    .swap_done    (swap_done),
    .map_we       (map_we),
    .copy1        (copy1),
    .copy_busy    (copy_busy),
    .round1       (round1),
    .reg_req      (regs.req),
    .reg_ack      (regs.ack),
    .reg_open     (open),
    .reg_err      (regs.err),
    .active1      (active1),
    .copy_pending (copy_pending),
    .standby_write(serve && open_we && open_slot && (open_table == TABLE_STANDBY)),
    .mode         (cfg.mode),
    .ctype        (cfg.ctype),
    .selected     (selected),
    .active_entry3(active_entry3),
    .source4      (source4),
    .ndf_slot     (ndf.slot),
    .ndf_round    (ndf.round),
    .hold_slot    (hold.slot),
    .scan_take    (scan_take2),
    .source_update(update2 && pointer_row2)
);

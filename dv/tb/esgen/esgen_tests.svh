// Elastic store and pointer generator tests

// Count errors from here on, starting each slot afresh
task automatic checks_on();
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      mon_prev_ok[l][r] = 1'b0;
      mon_length[l][r]  = -1;
      mon_held[l][r]    = 0;
    end
  end
  seq_breaks     = 0;
  length_errors  = 0;
  mark_count_errors = 0;
  skew_errors    = 0;
  ptr_errors     = 0;
  spacing_errors = 0;
  check_on       = 1'b1;
endtask

task automatic read_clear_counters();
  logic [31:0] value;
  reg_access(1'b0, 1'b0, 'h0000, '0, value);
  reg_access(1'b0, 1'b0, 'h0004, '0, value);
endtask

// Steady traffic with the clocks offset
task automatic test_traffic();
  logic [31:0] value;
  int          sign;
  start(3);
  read_clear_counters();
  checks_on();
  $display("%0t: running %0d frames, levels %0d and %0d, spacing %0d", $time, run_frames,
           inc_level, dec_level, spacing);
  for (int f = 0; f < run_frames; f += 8) begin
    wait_frames((run_frames - f < 8) ? run_frames - f : 8);
    $display("%0t: frame %0d, %0d sequence breaks, %0d pointer errors", $time, tx_frame,
             seq_breaks, ptr_errors);
  end
  check_clean("traffic");
  sign = (ppm > 0) ? 1 : (ppm < 0) ? -1 : 0;
  check_justifications(sign);

  // Justification counts of two heads, cleared by the read
  for (int pick = 0; pick < 2; pick++) begin
    int lane;
    int round;
    lane  = pick ? 3 : 2;
    round = pick ? 17 : 0;
    reg_access(1'b1, 1'b0, 'h1000 + 4 * slot_of(lane, round), '0, value);
    $display("%0t: PJC of slot %0d: 0x%08h (monitor %0d up, %0d down)", $time, slot_of(lane, round
             ), value, mon_inc[lane][round], mon_dec[lane][round]);
    if (value[15:0] !== 16'(mon_inc[lane][round]) || value[31:16] !== 16'(mon_dec[lane][round])) begin
      $error("PJC of slot %0d does not match the justifications sent", slot_of(lane, round));
      errors++;
    end
    expect_reg(1'b1, 'h1000 + 4 * slot_of(lane, round), '0, "PJC after read");
  end
endtask

// A member one byte early, a head one byte early, and an STS-192c member
task automatic test_member_skew();
  logic [31:0] value;
  int          seen;
  start(3);

  // Put the STS-3c group's transmit pointer at 0, so its members' marks fall on both sides of the wrap
  rx_move[0][0] = wrap(rx_ptr[0][0] - mon_ptr[0][0]);
  $display("%0t: receive pointer of slot 0 to %0d for a transmit pointer of 0", $time,
           rx_move[0][0]);
  wait_frames(3);
  if (mon_ptr[0][0] != 0) begin
    $error("transmit pointer of slot 0 is %0d, not 0", mon_ptr[0][0]);
    errors++;
  end
  read_clear_counters();
  checks_on();
  wait_frames(1);
  check_clean("before the skew");

  $display(
      "%0t: dropping one byte of slots 256 (STS-3c member), 5 (STS-192c member), 17 (STS-12c head)",
      $time);
  rx_drop[0][16] = 1;
  rx_drop[5][0]  = 1;
  rx_drop[1][1]  = 1;
  wait_frames(4);
  seen = skew_errors;
  $display("%0t: %0d skewed bytes while realigning", $time, seen);
  if (seen == 0) begin
    $error("the skew was not seen by the monitor");
    errors++;
  end

  checks_on();
  wait_frames(4);
  check_clean("after the realignment");
  expect_reg(1'b0, 'h0004, 32'd13, "REALIGN_COUNT");
  expect_reg(1'b0, 'h2000 + 4 * slot_of(0, 16), 32'h2, "SLOT_STATUS of the STS-3c member");
  expect_reg(1'b0, 'h2000 + 4 * slot_of(5, 0), 32'h2, "SLOT_STATUS of the STS-192c member");
  expect_reg(1'b0, 'h2000 + 4 * slot_of(1, 5), 32'h2, "SLOT_STATUS of an STS-12c member");
  expect_reg(1'b0, 'h2000 + 4 * slot_of(1, 1), 32'h0, "SLOT_STATUS of the STS-12c head");
  reg_access(1'b0, 1'b1, 'h2000 + 4 * slot_of(0, 16), 32'h2, value);
  expect_reg(1'b0, 'h2000 + 4 * slot_of(0, 16), 32'h0, "SLOT_STATUS after write 1 to clear");
endtask

// Slip of one member, then a map restart of one port
task automatic test_recenter();
  logic [31:0] value;
  int          ndf_before;
  start(3);
  read_clear_counters();
  checks_on();
  wait_frames(1);

  $display("%0t: starving slot %0d (STS-3c member) of 12 bytes", $time, slot_of(12, 16));
  ndf_before = mon_ndf[12][0];
  rx_drop[12][16] = 12;
  wait_frames(5);
  reg_access(1'b0, 1'b0, 'h0000, '0, value);
  $display("%0t: SLIP_COUNT %0d, head NDFs %0d", $time, value, mon_ndf[12][0] - ndf_before);
  if (value == 0) begin
    $error("no slip counted");
    errors++;
  end
  if (mon_ndf[12][0] == ndf_before) begin
    $error("the group head sent no NDF after recentering");
    errors++;
  end
  expect_reg(1'b0, 'h2000 + 4 * slot_of(12, 16), 32'h1, "SLOT_STATUS of the starved member");
  expect_reg(1'b0, 'h2000 + 4 * slot_of(12, 32), 32'h0, "SLOT_STATUS of the other member");
  checks_on();
  wait_frames(4);
  check_clean("after the slip");

  $display("%0t: starving slot %0d (STS-192c member in another lane than its head)", $time,
           slot_of(6, 20));
  ndf_before = mon_ndf[4][0];
  rx_drop[6][20] = 12;
  wait_frames(5);
  reg_access(1'b0, 1'b0, 'h0000, '0, value);
  $display("%0t: SLIP_COUNT %0d, head NDFs %0d", $time, value, mon_ndf[4][0] - ndf_before);
  if (value == 0 || mon_ndf[4][0] == ndf_before) begin
    $error("the STS-192c group was not recentered after its member slipped");
    errors++;
  end
  expect_reg(1'b0, 'h2000 + 4 * slot_of(6, 20), 32'h1,
             "SLOT_STATUS of the starved STS-192c member");
  checks_on();
  wait_frames(4);
  check_clean("after the STS-192c slip");

  $display("%0t: receive decrements in every frame on slot %0d", $time, slot_of(3, 9));
  for (int f = 0; f < 12; f++) begin
    rx_just[3][9] = -1;
    wait_frames(1);
  end
  reg_access(1'b0, 1'b0, 'h0000, '0, value);
  $display("%0t: SLIP_COUNT %0d", $time, value);
  if (value == 0) begin
    $error("no slip counted for the overflowing store");
    errors++;
  end
  expect_reg(1'b0, 'h2000 + 4 * slot_of(3, 9), 32'h1, "SLOT_STATUS of the overflowing slot");
  checks_on();
  wait_frames(4);
  check_clean("after the overflow");

  $display("%0t: restart of port 1", $time);
  ndf_before = mon_ndf[4][0];
  wait_position(0, 0, 0);
  cfg_tx.restart[1] <= 1'b1;
  @(posedge tx_clk);
  cfg_tx.restart[1] <= 1'b0;
  wait_frames(3);
  if (mon_ndf[4][0] == ndf_before) begin
    $error("the STS-192c head sent no NDF after the restart");
    errors++;
  end
  checks_on();
  wait_frames(3);
  check_clean("after the restart");
endtask

// Forced bytes and pointers from the status channel
task automatic test_ais();
  int lanes [3];
  int rounds[3];
  int delay;
  lanes  = '{0, 0, 0};
  rounds = '{2, 18, 34};
  start(3);
  checks_on();
  for (int trial = 0; trial < 6; trial++) begin
    int head_seen;
    int forced_late;
    int all_ones_h1;
    // Raise AIS-P at a random point of the last 400 cycles before the head's H1
    delay = $urandom_range(399, 0);
    wait_position(2, 82, 0);
    repeat (400 - delay + 2) @(posedge tx_clk);
    $display("%0t: trial %0d, AIS-P on slots 2, 290, 546, %0d cycles before H1", $time, trial,
             delay);
    for (int m = 0; m < 3; m++) begin
      ca.ca[lanes[m]][rounds[m]].ais <= 1'b1;
    end
    @(posedge tx_clk);

    // Every byte from two cycles on is forced
    forced_late = 0;
    all_ones_h1 = 0;
    for (int c = 0; c < 3 * CYCLES_PER_FRAME; c++) begin
      @(posedge tx_clk);
      for (int m = 0; m < 3; m++) begin
        if (int'(tx.tt.round) == rounds[m] && c >= 2 && tx.spe[lanes[m]] && !tx.ais[lanes[m]]) begin
          forced_late++;
        end
      end
      if (tx.tt.row == 4'd3 && tx.tt.col == 7'd0 && int'(tx.tt.round) == rounds[0]) begin
        if (tx.data[0] == 8'hFF) all_ones_h1++;
      end
    end
    if (forced_late != 0) begin
      $error("%0d bytes not forced after the AIS-P record", forced_late);
      errors++;
    end
    if (all_ones_h1 < 2) begin
      $error("H1 not all ones from the next frame (%0d of 3)", all_ones_h1);
      errors++;
    end

    // Release and expect one more AIS frame, then NDF
    head_seen = mon_ndf[0][2];
    for (int m = 0; m < 3; m++) begin
      ca.ca[lanes[m]][rounds[m]].ais <= 1'b0;
    end
    wait_frames(3);
    if (mon_ndf[0][2] != head_seen + 1) begin
      $error("no single NDF after AIS-P ended");
      errors++;
    end
  end
  checks_on();
  wait_frames(2);
  check_clean("after AIS-P");

  $display("%0t: port 3 lost and silent", $time);
  ca.rx_lost[3] <= 1'b1;
  rx_silent[3] = 1'b1;
  wait_frames(2);
  rx_silent[3] = 1'b0;
  if (!mon_ais[13][0] || !mon_ais[12][0]) begin
    $error("port 3 heads not in AIS-P");
    errors++;
  end
  ca.rx_lost[3] <= 1'b0;
  wait_frames(3);
  checks_on();
  wait_frames(2);
  check_clean("after the port loss");
endtask

// Port 0 lost and silent, which sends AIS-P on the head of lane 0 round 0, then one NDF
task automatic test_port_lost();
  int ndf_before;
  start(3);
  checks_on();
  wait_frames(1);
  ndf_before = mon_ndf[0][0];
  $display("%0t: port 0 lost and silent", $time);
  ca.rx_lost[0] <= 1'b1;
  for (int q = 0; q < QUARTERS; q++) if (map_768 || q == 0) rx_silent[q] = 1'b1;
  wait_frames(2);
  rx_silent = '{default: 1'b0};
  if (!mon_ais[0][0]) begin
    $error("head of lane 0 round 0 not in AIS-P");
    errors++;
  end
  ca.rx_lost[0] <= 1'b0;
  wait_frames(3);
  $display("%0t: %0d NDF after the loss", $time, mon_ndf[0][0] - ndf_before);
  if (mon_ndf[0][0] != ndf_before + 1) begin
    $error("no single NDF after AIS-P ended");
    errors++;
  end
  checks_on();
  wait_frames(2);
  check_clean("after the port loss");
endtask

// Wait until the output is the given number of cycles before row 3, column 0, round 0
task automatic wait_before_h1(input int cycles);
  int target;
  int index;
  target = (3 * CYCLES_PER_ROW - cycles + CYCLES_PER_FRAME) % CYCLES_PER_FRAME;
  do begin
    @(posedge tx_clk);
    index = int'(tx.tt.row) * CYCLES_PER_ROW + int'(tx.tt.col) * ROUNDS + int'(tx.tt.round);
  end while (index != target);
endtask

// AIS-P on every slot of an STS-192c group, raised at a random point before the head's H1
task automatic test_ais_192c();
  localparam int TRIALS = 4;
  int head_l;
  int head_r;
  int group_slots;
  int forced_late;
  int members_wrong;
  int all_ones_h1;
  int ndf_before;
  bit head_ones;
  start(3);

  // Find the first STS-192c head of the map
  head_l = -1;
  head_r = -1;
  for (int l = LANES - 1; l >= 0; l--) begin
    for (int r = ROUNDS - 1; r >= 0; r--) begin
      if (is_head(l, r) && slot_type(l, r) == CT_STS192C) begin
        head_l = l;
        head_r = r;
      end
    end
  end
  if (head_l < 0 || head_r != 0) begin
    $error("no STS-192c head at round 0 in the map");
    errors++;
    return;
  end
  group_slots = 0;
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      if (head_lane_of(l, r) == head_l && head_round_of(l, r) == head_r) group_slots++;
    end
  end
  $display("%0t: STS-192c head at slot %0d with %0d slots", $time, slot_of(head_l, head_r),
           group_slots);
  checks_on();

  for (int trial = 0; trial < TRIALS; trial++) begin
    int lead;
    lead = $urandom_range(400, 1);
    wait_before_h1(lead);

    // Write the flags between edges, because a loop of non-blocking writes can be lost in Verilator
    @(negedge tx_clk);
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        if (head_lane_of(l, r) == head_l && head_round_of(l, r) == head_r) ca.ca[l][r].ais = 1'b1;
      end
    end
    $display("%0t: trial %0d, AIS-P on the group about %0d cycles before the head's H1", $time,
             trial, lead);

    // Check the group's bytes for three frames
    forced_late = 0;
    members_wrong = 0;
    all_ones_h1 = 0;
    head_ones = 1'b0;
    for (int c = 0; c < 3 * CYCLES_PER_FRAME; c++) begin
      int round;
      @(posedge tx_clk);
      round = int'(tx.tt.round);
      for (int lane = 0; lane < LANES; lane++) begin
        bit member;
        int value;
        if (head_lane_of(lane, round) != head_l || head_round_of(lane, round) != head_r) continue;
        member = !(lane == head_l && round == head_r);
        value  = int'(tx.data[lane]);
        if (c >= 2 && tx.spe[lane] && !tx.ais[lane]) forced_late++;
        if (tx.tt.row == 4'd3 && tx.tt.col == 7'd0 && !member) begin
          head_ones = (value == 8'hFF);
          if (head_ones) all_ones_h1++;
        end
        if (tx.tt.row == 4'd3 && tx.tt.col <= 7'd1 && member && head_ones && value != 8'hFF) begin
          members_wrong++;
        end
      end
    end
    $display("%0t: %0d bytes not forced, %0d all-ones head H1 of 3, %0d member H1H2 not all ones",
             $time, forced_late, all_ones_h1, members_wrong);
    if (forced_late != 0) begin
      $error("%0d group bytes not forced after the AIS-P record", forced_late);
      errors++;
    end
    if (all_ones_h1 < 2) begin
      $error("head H1 not all ones from the next frame (%0d of 3)", all_ones_h1);
      errors++;
    end
    if (members_wrong != 0) begin
      $error("%0d member H1H2 bytes not all ones in an AIS frame", members_wrong);
      errors++;
    end
    if (!mon_ais[head_l][head_r]) begin
      $error("head not in AIS-P at the end of the trial");
      errors++;
    end

    // Release and expect one more AIS frame, then a single NDF
    ndf_before = mon_ndf[head_l][head_r];
    @(negedge tx_clk);
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) ca.ca[l][r].ais = 1'b0;
    end
    wait_frames(3);
    $display("%0t: %0d NDF after AIS-P ended", $time, mon_ndf[head_l][head_r] - ndf_before);
    if (mon_ndf[head_l][head_r] != ndf_before + 1) begin
      $error("no single NDF after AIS-P ended");
      errors++;
    end
  end
  checks_on();
  wait_frames(2);
  check_clean("after AIS-P on the STS-192c");
endtask

// AIS-P raised at every offset of the last 400 cycles before the transmit H1
task automatic test_ais_sweep();
  localparam int FIRST_LANE = 8;
  localparam int SWEEP_LANES = 4;
  localparam int PERIOD = 2 * TX_HALF;
  int      early;
  int      late;
  int      h1_wrong;
  int      second_wrong;
  int      ndf_missing;
  int      ndf_before   [SWEEP_LANES][ROUNDS];
  int      h1_seen      [SWEEP_LANES][ROUNDS];
  realtime raised;
  start(3);
  checks_on();
  early = 0;
  late = 0;
  h1_wrong = 0;
  second_wrong = 0;
  ndf_missing = 0;
  for (int step = 0; step < 9; step++) begin
    int lead;
    lead = 48 * step + 1;
    for (int l = 0; l < SWEEP_LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        ndf_before[l][r] = mon_ndf[FIRST_LANE+l][r];
        h1_seen[l][r] = 0;
      end
    end

    // Raise AIS-P on every other STS-1 slot of quarter 2, lead to lead + 47 cycles before its H1.
    // Unroll the loops, because Verilator loses these non-blocking writes in a loop.
    wait_before_h1(lead);
    /* verilator unroll_full */
    for (int l = 0; l < SWEEP_LANES; l++) begin
      /* verilator unroll_full */
      for (int r = 0; r < ROUNDS; r++) begin
        if (r % 2 == step % 2) ca.ca[FIRST_LANE+l][r].ais <= 1'b1;
      end
    end
    raised = $realtime;
    $display("%0t: step %0d, AIS-P raised %0d to %0d cycles before H1", $time, step, lead,
             lead + 47);

    // Check each byte against the time it left the unit
    for (int c = 0; c < 2 * CYCLES_PER_FRAME + 100; c++) begin
      realtime since;
      @(posedge tx_clk);
      since = $realtime - raised;
      for (int l = 0; l < SWEEP_LANES; l++) begin
        int lane;
        int round;
        lane  = FIRST_LANE + l;
        round = int'(tx.tt.round);
        if (round % 2 != step % 2) begin
          if (tx.ais[lane]) early++;
        end else begin
          if (tx.spe[lane] && since >= 2 * PERIOD && !(tx.ais[lane] && tx.data[lane] == 8'hFF)) begin
            late++;
          end
          if (tx.spe[lane] && since <= PERIOD && tx.ais[lane]) early++;
          if (tx.tt.row == 4'd3 && tx.tt.col == 7'd0) begin
            if (h1_seen[l][round] == 0 && (tx.data[lane] == 8'hFF) != (since >= 3 * PERIOD)) begin
              h1_wrong++;
            end
            if (h1_seen[l][round] == 1 && tx.data[lane] != 8'hFF) second_wrong++;
            h1_seen[l][round]++;
          end
        end
      end
    end

    // Release and expect exactly one NDF per slot that was in AIS-P
    /* verilator unroll_full */
    for (int l = 0; l < SWEEP_LANES; l++) begin
      /* verilator unroll_full */
      for (int r = 0; r < ROUNDS; r++) begin
        ca.ca[FIRST_LANE+l][r].ais <= 1'b0;
      end
    end
    wait_frames(3);
    for (int l = 0; l < SWEEP_LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        if (mon_ndf[FIRST_LANE+l][r] != ndf_before[l][r] + ((r % 2 == step % 2) ? 1 : 0)) begin
          ndf_missing++;
        end
      end
    end
  end
  $display(
      "%0t: %0d bytes forced late, %0d early or on the wrong slot, %0d first H1 wrong, %0d second H1 not all ones, %0d NDF missing",
      $time, late, early, h1_wrong, second_wrong, ndf_missing);
  if (late != 0 || early != 0 || h1_wrong != 0 || second_wrong != 0 || ndf_missing != 0) begin
    $error("AIS-P timing differs from the specification");
    errors++;
  end
  checks_on();
  wait_frames(2);
  check_clean("after the sweep");
endtask

// New pointers on the receive side reach the line one frame later
task automatic test_rx_ndf();
  int ndf_before[2];
  int expected  [2];
  start(3);
  checks_on();
  wait_frames(1);
  ndf_before[0] = mon_ndf[3][7];
  ndf_before[1] = mon_ndf[2][0];

  // The transmit pointer moves by as many bytes as the receive one
  expected[0]   = wrap(mon_ptr[3][7] + 700 - rx_ptr[3][7]);
  expected[1]   = wrap(mon_ptr[2][0] + 17 - rx_ptr[2][0]);
  $display("%0t: new receive pointers on slot 115 (STS-1) and slot 2 (STS-48c head)", $time);
  rx_move[3][7] = 700;
  rx_move[2][0] = 17;
  wait_frames(4);
  $display("%0t: %0d pointer errors, NDFs %0d and %0d", $time, ptr_errors,
           mon_ndf[3][7] - ndf_before[0], mon_ndf[2][0] - ndf_before[1]);
  if (ptr_errors != 2) begin
    $error("expected one mark away from the pointer per moved head, saw %0d", ptr_errors);
    errors++;
  end
  if (mon_ndf[3][7] != ndf_before[0] + 1 || mon_ndf[2][0] != ndf_before[1] + 1) begin
    $error("expected one NDF per moved head");
    errors++;
  end
  if (mon_ptr[3][7] != expected[0] || mon_ptr[2][0] != expected[1]) begin
    $error("new pointers %0d and %0d, expected %0d and %0d", mon_ptr[3][7], mon_ptr[2][0],
           expected[0], expected[1]);
    errors++;
  end
  ptr_errors = 0;
  wait_frames(2);
  check_clean("after the new pointers");
endtask

// Receive justifications pass into the stores
task automatic test_rx_just();
  start(3);
  checks_on();
  $display("%0t: receive increments on slot 0, decrements on slot 4, both on slot 83", $time);
  for (int f = 0; f < 6; f++) begin
    rx_just[3][5] = (f % 2) ? -1 : 1;
    rx_just[0][0] = 1;
    rx_just[4][0] = -1;
    wait_frames(4);
  end
  wait_frames(6);
  check_clean("receive justifications");
  $display(
      "%0t: transmit justifications: slot 0 %0d up, slot 4 %0d down, slot 83 %0d up and %0d down",
      $time, mon_inc[0][0], mon_dec[4][0], mon_inc[3][5], mon_dec[3][5]);
  if (mon_inc[0][0] == 0 || mon_dec[0][0] != 0 || mon_dec[4][0] == 0 || mon_inc[4][0] != 0) begin
    $error("the transmit side did not follow the receive justifications");
    errors++;
  end
  if (mon_inc[3][5] != 0 || mon_dec[3][5] != 0) begin
    $error("alternating receive justifications moved the transmit pointer");
    errors++;
  end
endtask

function automatic int reset_cycles();
  int cycles;
  if (!$value$plusargs("reset_cycles=%d", cycles)) cycles = $urandom_range(30, 1);
  $display("%0t: reset held for %0d cycles", $time, cycles);
  return cycles;
endfunction

// Receive reset alone in mid-traffic
task automatic test_rx_reset();
  logic [31:0] value;
  start(3);
  checks_on();
  wait_frames(1);
  $display("%0t: receive reset", $time);
  check_on = 1'b0;
  ca.rx_lost <= '1;
  repeat (5) @(posedge rx_clk);
  rx_rst_n = 1'b0;
  repeat (reset_cycles()) @(posedge rx_clk);
  rx_rst_n = 1'b1;
  reg_access(1'b0, 1'b0, 'h1000 + 4 * slot_of(3, 3), '0, value);
  $display("%0t: first access after the reset: SLOT_FILL 0x%08h", $time, value);
  wait_frames(2);
  if (!mon_ais[3][3]) begin
    $error("no AIS-P while the receive side was lost");
    errors++;
  end
  ca.rx_lost <= '0;
  wait_frames(3);
  checks_on();
  wait_frames(3);
  check_clean("after the receive reset");
endtask

// Transmit reset alone in mid-traffic
task automatic test_tx_reset();
  logic [31:0] value;
  start(3);
  checks_on();
  wait_frames(1);
  $display("%0t: transmit reset", $time);
  check_on = 1'b0;
  @(posedge tx_clk);
  tx_rst_n = 1'b0;
  repeat (reset_cycles()) @(posedge tx_clk);
  tx_rst_n = 1'b1;
  monitor_reset();
  tx_frame = 0;
  reg_access(1'b1, 1'b0, 'h0004, '0, value);
  $display("%0t: first access after the reset: DEC_LEVEL %0d", $time, value);
  if (value != 11) begin
    $error("DEC_LEVEL not at its reset value");
    errors++;
  end
  wait_frames(4);
  checks_on();
  wait_frames(3);
  check_clean("after the transmit reset");
endtask

// Register defaults, fields and reserved offsets
task automatic test_regs();
  logic [31:0] value;
  start(3);
  expect_reg(1'b1, 'h0000, 32'd5, "INC_LEVEL");
  expect_reg(1'b1, 'h0004, 32'd11, "DEC_LEVEL");
  expect_reg(1'b1, 'h0008, 32'd3, "MIN_SPACING");
  expect_reg(1'b1, 'h000C, 32'd0, "ptrgen reserved offset");
  expect_reg(1'b1, 'h1000 + 4 * 800, 32'd0, "PJC above slot 767");
  expect_reg(1'b0, 'h0008, 32'd0, "es reserved offset");
  expect_reg(1'b0, 'h3000, 32'd0, "es reserved table");
  expect_reg(1'b0, 'h1000 + 4 * 780, 32'd0, "SLOT_FILL above slot 767");
  reg_access(1'b1, 1'b1, 'h0000, 32'd4, value);
  expect_reg(1'b1, 'h0000, 32'd4, "INC_LEVEL after write");
  reg_access(1'b1, 1'b1, 'h0008, 32'hFFFF_FFF1, value);
  expect_reg(1'b1, 'h0008, 32'd1, "MIN_SPACING after write");
  for (int s = 0; s < 768; s += 97) begin
    int fill;
    int low;
    int high;
    reg_access(1'b0, 1'b0, 'h1000 + 4 * s, '0, value);
    fill = int'(value[4:0]);
    low  = int'(value[12:8]);
    high = int'(value[20:16]);
    if (value[31:21] != 0 || value[15:13] != 0 || value[7:5] != 0 || low > fill || fill > high ||
        fill < 4 || fill > 12) begin
      $error("SLOT_FILL of slot %0d: 0x%08h", s, value);
      errors++;
    end
  end
  expect_reg(1'b0, 'h0000, 32'd0, "SLIP_COUNT");
endtask

// Transmit justifications across the wrap of the pointer
task automatic test_tx_wrap();
  int heads;
  start(3);

  // Put every head's transmit pointer up to 2 offsets short of the wrap
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      if (is_head(l, r)) begin
        int target;
        target = (ppm >= 0) ? (l + r) % 3 : OFFSET_MAX - (l + r) % 3;
        rx_move[l][r] = wrap(rx_ptr[l][r] - mon_ptr[l][r] + target);
      end
    end
  end
  $display("%0t: transmit pointers moved %s the wrap", $time, (ppm >= 0) ? "above" : "below");
  wait_frames(3);
  read_clear_counters();
  checks_on();

  // Expect most heads to justify across the wrap
  wrap_count = 0;
  for (int f = 0; f < run_frames; f += 8) begin
    wait_frames((run_frames - f < 8) ? run_frames - f : 8);
    $display("%0t: frame %0d, %0d wraps, %0d SPE length errors, %0d mark count errors",
             $time, tx_frame, wrap_count, length_errors, mark_count_errors);
  end
  heads = 0;
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      if (is_head(l, r)) begin
        heads++;
      end
    end
  end
  $display("%0t: %0d of %0d heads justified across the wrap", $time, wrap_count, heads);
  if (wrap_count * 2 < heads) begin
    $error("too few heads justified across the wrap");
    errors++;
  end
  check_clean("across the wrap");
endtask

// An STS-192c member whose bytes and marks stop without AIS
task automatic test_member_silent();
  localparam int LANE = 6;
  localparam int ROUND = 20;
  logic [31:0] value;
  int          ndf_before;
  int          others;
  start(3);
  read_clear_counters();
  checks_on();
  wait_frames(1);
  check_clean("before the silence");

  $display("%0t: slot %0d (STS-192c member) sends no bytes and no marks for 6 frames", $time,
           slot_of(LANE, ROUND));
  ndf_before = mon_ndf[4][0];
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      mon_breaks[l][r] = 0;
    end
  end
  checks_on();
  rx_mute[LANE][ROUND] = 1'b1;
  wait_frames(6);
  rx_mute[LANE][ROUND] = 1'b0;

  // Expect the member to slip alone
  others = 0;
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      if (!(l == LANE && r == ROUND)) begin
        others += mon_breaks[l][r];
      end
    end
  end
  reg_access(1'b0, 1'b0, 'h0000, '0, value);
  $display("%0t: SLIP_COUNT %0d, head NDFs %0d, breaks %0d on the silent member, %0d elsewhere",
           $time, value, mon_ndf[4][0] - ndf_before, mon_breaks[LANE][ROUND], others);
  if (value == 0) begin
    $error("the silent member counted no slip");
    errors++;
  end
  if (mon_ndf[4][0] != ndf_before) begin
    $error("the silent member recentered its group");
    errors++;
  end
  if (others != 0) begin
    $error("%0d sequence breaks on slots other than the silent member", others);
    errors++;
  end
  expect_reg(1'b0, 'h2000 + 4 * slot_of(LANE, ROUND), 32'h1, "SLOT_STATUS of the silent member");

  // Let the member come back into line with its head
  ndf_before = mon_ndf[4][0];
  wait_frames(3);
  if (mon_ndf[4][0] != ndf_before) begin
    $error("the returning member recentered its group");
    errors++;
  end
  read_clear_counters();
  checks_on();
  wait_frames(4);
  check_clean("after the member returned");
endtask

// Receive reset before the alarm unit reports the port lost
// Receive reset with rx_lost and the LOP start driven at the earliest moments the alarm unit
// allows: rx_lost with rx_busy_tx, low again two sweeps after the reset, and every slot in
// LOP-P until two receive frames after the reset
task automatic test_rx_reset_late();
  localparam int SWEEP_RX = 104;
  int unforced;
  int ones_before;
  int cycles;
  start(3);
  checks_on();
  wait_frames(1);
  $display("%0t: receive reset with the alarm unit's rx_lost and LOP start", $time);
  check_on = 1'b0;
  unforced = 0;
  ones_before = ais_h1h2;
  cycles = reset_cycles();
  fork
    begin
      wait (rx_busy_tx);
      ca.rx_lost = '1;
      $display("%0t: rx_lost with rx_busy_tx", $time);
      wait (!rx_busy_tx);
      wait (rx_rst_n);
      repeat (2 * SWEEP_RX) @(posedge rx_clk);
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < ROUNDS; r++) ca.ca[l][r].ais = 1'b1;
      end
      ca.rx_lost = '0;
      $display("%0t: rx_lost low, every slot in LOP-P", $time);
      repeat (2 * CYCLES_PER_FRAME - 2 * SWEEP_RX) @(posedge rx_clk);
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < ROUNDS; r++) ca.ca[l][r].ais = 1'b0;
      end
      $display("%0t: pointers valid again", $time);
    end
  join_none
  @(posedge rx_clk);
  rx_rst_n = 1'b0;
  repeat (cycles) @(posedge rx_clk);
  rx_rst_n = 1'b1;

  // Expect every payload byte forced for a frame, from the crossing latency on
  repeat (10) @(posedge tx_clk);
  for (int c = 0; c < CYCLES_PER_FRAME; c++) begin
    @(posedge tx_clk);
    for (int l = 0; l < LANES; l++) begin
      if (tx.spe[l] && !tx.ais[l]) unforced++;
    end
  end
  wait_frames(2);
  $display("%0t: %0d unforced bytes in the frame after the reset, %0d all-ones H1 bytes", $time,
           unforced, ais_h1h2 - ones_before);
  if (unforced != 0) begin
    $error("payload left unforced after the receive reset");
    errors++;
  end
  if (ais_h1h2 - ones_before < SLOTS) begin
    $error("not every slot sent all-ones H1H2 after the receive reset");
    errors++;
  end
  wait_frames(3);
  checks_on();
  wait_frames(3);
  check_clean("after the receive reset");
endtask

// Centering and adjustment in the cycle of a write into the same slot
// The pointer generator sends neither command at a chosen cycle, so the test forces them on the
// store's lane ports. A write meets its slot's command only at some phases of the two clocks,
// which a clock offset brings round within 13 frames at 100 ppm.
task automatic test_move_write();
  localparam int LANE = 8;
  localparam int SEARCH_FRAMES = 14;
  typedef enum int {
    CENTER_FULL,
    CENTER_TWELVE,
    ADJUST_AT_TWELVE,
    POLL_FULL,
    POLL_TWELVE,
    DONE
  } step_e;
  step_e       step;
  bit          known       [ROUNDS];
  int          fill        [ROUNDS];
  bit          slip        [ROUNDS];
  int          full_round;
  int          twelve_round;
  bit          answer_due;
  int          answer_round;
  int          expect_fill;
  bit          slip_due;
  bit          expect_slip;
  int          reported;
  int          overflows;
  int          adjust_fails;
  int          answers;
  int          mismatches;
  int          cycles;

  start(2);
  read_clear_counters();
  step = CENTER_FULL;
  known = '{default: 1'b0};
  fill = '{default: 0};
  slip = '{default: 1'b0};
  full_round = -1;
  twelve_round = -1;
  answer_due = 1'b0;
  slip_due = 1'b0;
  reported = 0;
  overflows = 0;
  adjust_fails = 0;
  answers = 0;
  mismatches = 0;
  cycles = 0;

  // Wait for a write that meets the visit of its slot
  $display("%0t: waiting for a write in the cycle of its slot's command", $time);
  do begin
    @(negedge tx_clk);
    cycles++;
  end while (cycles < SEARCH_FRAMES * CYCLES_PER_FRAME &&
             !(u_es.g_lane[LANE].u_lane.wr_en && u_es.g_lane[LANE].u_lane.wr_round == es_rd.round));
  $display("%0t: found after %0d cycles", $time, cycles);

  while ((step != DONE || answer_due || slip_due) && cycles < SEARCH_FRAMES * CYCLES_PER_FRAME) begin
    int   round;
    bit   following;
    bit   write;
    bit   free;
    bit   idle;
    bit   center;
    bit   adjust;
    bit   read;
    bit   poll;
    bit   quiet;
    bit   written;
    int   delta;
    int   base;
    logic [3:0] force_delta;

    // Release the previous cycle's commands
    release u_es.g_lane[LANE].u_lane.cmd_read;
    release u_es.g_lane[LANE].u_lane.cmd_center;
    release u_es.g_lane[LANE].u_lane.cmd_adjust;
    release u_es.g_lane[LANE].u_lane.cmd_poll;
    release u_es.g_lane[LANE].u_lane.cmd_quiet;
    release u_es.g_lane[LANE].u_lane.cmd_delta;

    // Check the answer to the previous command of a followed slot
    if (answer_due) begin
      answers++;
      if (int'(es_rd.fill[LANE]) != expect_fill) begin
        mismatches++;
        $display("%0t: slot %0d answered fill %0d, model %0d", $time, slot_of(LANE, answer_round),
                 es_rd.fill[LANE], expect_fill);
      end
    end
    if (slip_due) begin
      answers++;
    end
    if (slip_due && es_rd.slip[LANE] != expect_slip) begin
      mismatches++;
      $display("%0t: slot %0d answered slip %0b, model %0b", $time, slot_of(LANE, answer_round),
               es_rd.slip[LANE], expect_slip);
    end
    answer_due = 1'b0;
    slip_due = 1'b0;

    // Take the pointer generator's command unless the test replaces it
    round = int'(es_rd.round);
    write = u_es.g_lane[LANE].u_lane.wr_en && int'(u_es.g_lane[LANE].u_lane.wr_round) == round;
    center = es_rd.center[LANE];
    adjust = es_rd.adjust[LANE];
    read = es_rd.read[LANE];
    poll = es_rd.poll[LANE];
    quiet = es_rd.quiet[LANE];
    force_delta = es_rd.delta[LANE];
    idle = !center && !adjust && !poll;
    free = write && idle;

    // Replace a read or an idle cycle that meets a write into the slot
    if (free && step == CENTER_FULL) begin
      $display("%0t: centering slot %0d with delta -8 in the cycle of a write", $time,
               slot_of(LANE, round));
      full_round = round;
      force_delta = 4'b1000;
      center = 1'b1;
      step = CENTER_TWELVE;
    end else if (free && step == CENTER_TWELVE && round != full_round) begin
      $display("%0t: centering slot %0d with delta -4 in the cycle of a write", $time,
               slot_of(LANE, round));
      twelve_round = round;
      force_delta = 4'b1100;
      center = 1'b1;
      step = ADJUST_AT_TWELVE;
    end else if (free && step == ADJUST_AT_TWELVE && round == twelve_round && fill[round] == 12) begin
      $display("%0t: adjusting slot %0d by -4 from a fill of 12 in the cycle of a write", $time,
               slot_of(LANE, round));
      force_delta = 4'b1100;
      adjust = 1'b1;
      step = POLL_FULL;
    end else if (idle && step == POLL_FULL && round == full_round) begin
      poll = 1'b1;
      quiet = 1'b0;
      step = POLL_TWELVE;
    end else if (idle && step == POLL_TWELVE && round == twelve_round) begin
      poll = 1'b1;
      quiet = 1'b0;
      step = DONE;
    end
    if (center && !es_rd.center[LANE]) begin
      read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_center = 1'b1;
      if (force_delta == 4'b1000) begin
        force u_es.g_lane[LANE].u_lane.cmd_delta = 4'b1000;
      end else begin
        force u_es.g_lane[LANE].u_lane.cmd_delta = 4'b1100;
      end
    end
    if (poll && !es_rd.poll[LANE]) begin
      read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_poll = 1'b1;
      force u_es.g_lane[LANE].u_lane.cmd_quiet = 1'b0;
    end
    if (adjust && !es_rd.adjust[LANE]) begin
      read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_read = 1'b0;
      force u_es.g_lane[LANE].u_lane.cmd_adjust = 1'b1;
      force u_es.g_lane[LANE].u_lane.cmd_delta = 4'b1100;
    end

    // Start following a slot at the test's centering, which sets its fill whatever it was
    following = known[round];
    if (center && !known[round]) begin
      known[round] = 1'b1;
      fill[round]  = 0;
      slip[round]  = 1'b0;
    end

    // Step the model of a followed slot, a write before a centering or adjustment
    if (known[round]) begin
      delta = int'($signed(force_delta));
      answer_due = following;
      answer_round = round;
      expect_fill = fill[round];
      if (poll) begin
        slip_due = 1'b1;
        expect_slip = !quiet && slip[round];
        $display("%0t: poll of slot %0d%s, slip flag %0b by the model", $time,
                 slot_of(LANE, round), quiet ? " (quiet)" : "", slip[round]);
        if (expect_slip) reported++;
        slip[round] = 1'b0;
      end

      written = write && fill[round] < ES_DEPTH;
      if (write && !written) begin
        overflows++;
        slip[round] = 1'b1;
      end
      base = fill[round] + int'(written);
      if (adjust && (base - delta < 0 || base - delta > ES_DEPTH)) begin
        adjust_fails++;
        slip[round] = 1'b1;
        center = 1'b1;
      end
      if (center) begin
        fill[round] = CENTER - delta;
      end else if (adjust) begin
        fill[round] = base - delta;
      end else if (read && fill[round] == 0) begin
        slip[round] = 1'b1;
        fill[round] = base;
      end else if (read) begin
        fill[round] = base - 1;
      end else begin
        fill[round] = base;
      end
    end

    // Count writes into the other followed slots
    for (int r = 0; r < ROUNDS; r++) begin
      if (known[r] && r != round && u_es.g_lane[LANE].u_lane.wr_en &&
          int'(u_es.g_lane[LANE].u_lane.wr_round) == r) begin
        if (fill[r] < ES_DEPTH) begin
          fill[r]++;
        end else begin
          overflows++;
          slip[r] = 1'b1;
        end
      end
    end

    @(negedge tx_clk);
    cycles++;
  end
  release u_es.g_lane[LANE].u_lane.cmd_read;
  release u_es.g_lane[LANE].u_lane.cmd_center;
  release u_es.g_lane[LANE].u_lane.cmd_adjust;
  release u_es.g_lane[LANE].u_lane.cmd_poll;
  release u_es.g_lane[LANE].u_lane.cmd_quiet;
  release u_es.g_lane[LANE].u_lane.cmd_delta;

  // Compare the counts with the model
  $display(
      "%0t: %0d of %0d fill and slip answers differ from the model, %0d overflows, %0d failed adjustments, %0d slips reported",
      $time, mismatches, answers, overflows, adjust_fails, reported);
  if (step != DONE) begin
    $error("the test stopped at step %s after %0d cycles", step.name(), cycles);
    errors++;
  end
  if (mismatches != 0) begin
    $error("answers of the moved slots differ from the model");
    errors++;
  end
  if (overflows == 0 || adjust_fails == 0 || reported < 2) begin
    $error("the moves reached no overflow, no failed adjustment or too few reported slips");
    errors++;
  end
  expect_reg(1'b0, 'h0000, reported, "SLIP_COUNT");
  if (step == DONE) begin
    expect_reg(1'b0, 'h2000 + 4 * slot_of(LANE, full_round), 32'h1,
               "SLOT_STATUS of the slot centered to 16");
    expect_reg(1'b0, 'h2000 + 4 * slot_of(LANE, twelve_round), 32'h1,
               "SLOT_STATUS of the slot adjusted from 12");
  end
endtask

// Swap in a map that exchanges lanes of equal groups, with far-end increments after the swap
function automatic int partner_lane(input int lane);
  case (lane)
    0: return 12;
    12: return 0;
    1: return 14;
    14: return 1;
    2: return 15;
    15: return 2;
    3: return 8;
    8: return 3;
    9: return 10;
    10: return 9;
    11: return 13;
    13: return 11;
    default: return lane;
  endcase
endfunction

task automatic test_swap_spacing();
  logic [31:0] value;
  int          swap_frame;
  int          moved_heads;
  start(3);
  checks_on();

  // Write the standby bank
  $display("%0t: writing the standby map", $time);
  moved_heads = 0;
  for (int slot = 0; slot < SLOTS; slot++) begin
    int source;
    source = 16 * (slot / 16) + partner_lane(slot % 16);
    xc_access(1'b1, 'h1000 + 4 * slot, {6'd0, 10'(source), 6'd0, 10'(source)}, value);
    if (source != slot && is_head(slot % 16, slot / 16)) moved_heads++;
  end

  // Request the swap in the middle of a frame, so it takes effect at the next frame start
  wait_frames(2);
  wait_position(5, 0, 0);
  xc_access(1'b1, 'h000C, 32'd1, value);
  swap_frame = out_frame + 1;
  out_monitor_reset();
  $display("%0t: swap requested, %0d output heads change source in output frame %0d", $time,
           moved_heads, swap_frame);

  // Lower every source's fill once the output heads have sent the NDF
  while (out_frame < swap_frame) @(posedge tx_clk);
  wait_position(5, 0, 0);
  for (int l = 0; l < LANES; l++) begin
    for (int r = 0; r < ROUNDS; r++) begin
      if (is_head(l, r)) rx_just[l][r] = 1;
    end
  end
  $display("%0t: far-end increments on every head", $time);
  wait_frames(8);
  check_clean("swap");
  $display("%0t: %0d output NDFs, %0d output justifications, %0d of them from %0d frames after the NDF on",
           $time, out_ndfs, out_justs, out_late_justs, spacing + 1);
  if (out_ndfs < moved_heads) begin
    $error("only %0d NDFs for %0d moved heads", out_ndfs, moved_heads);
    errors++;
  end
  if (out_late_justs == 0) begin
    $error("no output head justified after its NDF");
    errors++;
  end
endtask

task automatic run_test(input string name);
  case (name)
    "smoke", "ppm", "map768": test_traffic();
    "member_skew": test_member_skew();
    "recenter": test_recenter();
    "ais": test_ais();
    "port_lost": test_port_lost();
    "ais_sweep": test_ais_sweep();
    "ais_192c": test_ais_192c();
    "rx_ndf": test_rx_ndf();
    "rx_just": test_rx_just();
    "rx_reset": test_rx_reset();
    "tx_reset": test_tx_reset();
    "regs": test_regs();
    "tx_wrap": test_tx_wrap();
    "member_silent": test_member_silent();
    "rx_reset_late": test_rx_reset_late();
    "move_write": test_move_write();
    "swap_spacing": test_swap_spacing();
    default: begin
      $error("unknown test %s", name);
      errors++;
    end
  endcase
endtask

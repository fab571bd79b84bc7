// Pointer interpreter test scenarios

bit random_actions;
longint read_inc[SLOTS];
longint read_dec[SLOTS];
int error_from;
int adjust_rate;
bit sent_ais[SLOTS];
longint errored_words;

// Slots of the directed tests
localparam int ALT_SLOT = 16 * 3 + 1;
localparam int ALT_SDH_SLOT = 16 * 4 + 9;
localparam int RUNS_SLOT = 16 * 6 + 2;
localparam int ALT_GROUP = 16 * 0 + 12;
localparam int JUST_A = 16 * 5 + 0;
localparam int JUST_B = 16 * 7 + 1;
localparam int JUST_SDH = 16 * 9 + 5;
localparam int AIS_EXIT = 16 * 30 + 6;
localparam int EDGE_SLOTS[6] = '{
    16 * 3 + 2,
    16 * 4 + 3,
    16 * 20 + 0,
    16 * 21 + 1,
    16 * 22 + 2,
    16 * 23 + 3
};
localparam int EDGE_POINTERS[6] = '{782, 0, 86, 87, 521, 522};
localparam int GROUP_HEAD = 16 * 0 + 4;
localparam int BAD_MEMBER = 16 * 17 + 6;
localparam int VOTE_SONET = 16 * 10 + 0;
localparam int VOTE_SDH = 16 * 10 + 8;
localparam int SPACE_A = 16 * 12 + 3;
localparam int SPACE_B = 16 * 13 + 3;
localparam int C12_HEAD = 16 * 1 + 2;
localparam int C12_LOP = 16 * 5 + 2;
localparam int C12_AIS = 16 * 9 + 2;
localparam int C12_AIS_HEAD = 16 * 2 + 2;
localparam int C768_MEMBER = 16 * 33 + 9;
localparam int HOT_SLOT = 16 * 7 + 3;
localparam int C12_BAD_CI = 16 * 13 + 2;
localparam int JUMP_SDH = 16 * 14 + 9;
localparam int SPLIT_ROUND = 20;
localparam int SPLIT_RESET_END = 3 * CYCLES_PER_ROW + SPLIT_ROUND;
int hot_pointer = 300;

// Slots of the defect_edges test, one head pair of each vote rule and two members of each size
localparam int RULE_HEADS[2] = '{16 * 8 + 1, 16 * 8 + 9};
localparam int NDF_HEADS[2] = '{16 * 9 + 2, 16 * 9 + 10};
localparam int BAD_OFFSET = 1000;
int ais_member[CT_STS768C+1];
int lop_member[CT_STS768C+1];
int ndf_from[2] = '{-1, -1};
int rule_pointer[2];
int rule_invalid[2];

// Pick the first two members of each group size in the map
function automatic void pick_members();
  for (int t = 0; t <= CT_STS768C; t++) begin
    ais_member[t] = -1;
    lop_member[t] = -1;
  end
  for (int s = 0; s < SLOTS; s++) begin
    int t = int'(cfg.ctype[s%16][(s/16)%16]);
    if (!is_member[s]) continue;
    if (ais_member[t] < 0) ais_member[t] = s;
    else if (lop_member[t] < 0) lop_member[t] = s;
  end
endfunction

// Pick an offset out of range that votes neither way against the active offset. An offset out
// of range is still an increment or decrement when the I/D vote holds, so 1000 alone would be
// an increment against a pointer of 266.
function automatic int invalid_offset(input int active);
  for (int k = 0; k < CI_OFFSET - MAX_OFFSET - 1; k++) begin
    int offset;
    bit votes;
    offset = MAX_OFFSET + 1 + (BAD_OFFSET - MAX_OFFSET - 1 + k) % (CI_OFFSET - MAX_OFFSET - 1);
    votes  = 0;
    for (int rule = 0; rule < 2; rule++) begin
      votes |= pointer_vote(offset, active, rule, 1) || pointer_vote(offset, active, rule, 0);
    end
    if (!votes) return offset;
  end
  return -1;
endfunction

// Transmitter of a head
function automatic logic [15:0] head_word(input int s);
  int p = tx_pointer[s];
  int pick;
  bit spaced;
  sent_ais[s] = 0;
  tx_since_adjust[s]++;
  if (tx_ais_left[s] > 0) begin
    tx_ais_left[s]--;
    sent_ais[s] = 1;
    return 16'hffff;
  end
  if (!random_actions) return normal_word(s, p);
  pick   = $urandom_range(0, 999);
  spaced = (tx_since_adjust[s] >= 4) || ($urandom_range(0, 9) == 0);
  if (pick < adjust_rate && spaced) begin
    tx_pointer[s] = (p == MAX_OFFSET) ? 0 : p + 1;
    tx_since_adjust[s] = 0;
    return inc_word(s, p);
  end
  if (pick >= 100 && pick < 100 + adjust_rate && spaced) begin
    tx_pointer[s] = (p == 0) ? MAX_OFFSET : p - 1;
    tx_since_adjust[s] = 0;
    return dec_word(s, p);
  end
  if (pick >= 200 && pick < 215) begin
    tx_pointer[s] = $urandom_range(0, MAX_OFFSET);
    tx_since_adjust[s] = 0;
    return ndf_word(s, tx_pointer[s]);
  end
  if (pick >= 215 && pick < 222) begin
    tx_pointer[s] = $urandom_range(0, MAX_OFFSET);
    return normal_word(s, tx_pointer[s]);
  end
  if (pick >= 222 && pick < 230) begin
    tx_ais_left[s] = $urandom_range(0, 5);
    sent_ais[s] = 1;
    return 16'hffff;
  end
  if (pick >= 230 && pick < 238) return 16'($urandom);
  return normal_word(s, p);
endfunction

// Transmitter of a member
function automatic logic [15:0] member_word(input int s);
  if (sent_ais[head_of[s]]) return 16'hffff;
  if (random_actions && $urandom_range(0, 999) < 5) return 16'($urandom);
  return ci_word(s);
endfunction

function automatic logic [15:0] garbage_word(input int s);
  return {4'b0110, ss_bits(s), 10'($urandom)};
endfunction

// Test settings before reset
function automatic void configure_test();
  random_actions = 0;
  error_from = 0;
  adjust_rate = 30;
  void'($value$plusargs("ber=%f", ber));
  case (test_name)
    "alt_ais_norm": begin
      frames = 16;
      sdh_port[2] = 1;
      for (int p = 0; p < 16; p += 4) cfg.ctype[12][p] = CT_STS12C;
    end
    "ndf_after_just": begin
      frames = 20;
      sdh_port[1] = 1;
      for (int i = 0; i < 6; i++) tx_pointer[EDGE_SLOTS[i]] = EDGE_POINTERS[i];
    end
    "ci_corrupt_192c": begin
      frames = 26;
      for (int l = 4; l < 8; l++) begin
        for (int p = 0; p < 16; p++) cfg.ctype[l][p] = CT_STS192C;
      end
    end
    "vote_boundary": begin
      frames = 28;
      sdh_port[2] = 1;
      sdh_port[3] = 1;
      tx_pointer[VOTE_SONET] = 100;
      tx_pointer[VOTE_SDH] = 200;
    end
    "spacing": frames = 22;
    "silent_jump": begin
      frames = 16;
      sdh_port[2] = 1;
      tx_pointer[JUMP_SDH] = 394;
    end
    "lopc_aisc": begin
      frames = 20;
      for (int p = 0; p < 16; p++) cfg.ctype[2][p] = CT_STS12C;
    end
    "sts768c": begin
      frames   = 24;
      cfg.mode = LINE_1X768;
      set_all(CT_STS768C);
    end
    "defect_edges": begin
      frames = 34;
      if ($test$plusargs("mode768")) begin
        cfg.mode = LINE_1X768;
        set_all(CT_STS768C);
      end else begin
        sdh_port[2] = 1;
        sdh_port[3] = 1;
        for (int p = 0; p < 16; p++) begin
          for (int l = 4; l < 8; l++) cfg.ctype[l][p] = CT_STS192C;
          cfg.ctype[12][p] = CT_STS48C;
          cfg.ctype[13][p] = CT_STS12C;
          cfg.ctype[14][p] = CT_STS3C;
        end
      end
      map_groups();
      pick_members();
      foreach (RULE_HEADS[i]) rule_pointer[i] = tx_pointer[RULE_HEADS[i]];
    end
    "random": begin
      frames = 40;
      random_actions = 1;
      error_from = 4;
      if (ber == 0.0) ber = 1.0e-3;
      cfg.mode = ($urandom_range(0, 2) == 0) ? LINE_1X768 : LINE_4X192;
      random_map();
      for (int p = 0; p < PORTS; p++) sdh_port[p] = $urandom_range(0, 1);
    end
    "ber": begin
      frames = 96;
      error_from = 4;
      if (ber == 0.0) ber = 1.0e-3;
      random_map();
      for (int p = 0; p < PORTS; p++) sdh_port[p] = (p >= 2);
    end
    "ber_782": begin
      frames = 96;
      error_from = 4;
      if (ber == 0.0) ber = 1.0e-3;
      for (int p = 0; p < PORTS; p++) sdh_port[p] = (p >= 2);
      for (int s = 0; s < SLOTS; s++) tx_pointer[s] = MAX_OFFSET;
    end
    "reset_mid": begin
      frames = 14;
      random_actions = 1;
      random_map();
      sdh_port[3] = 1;
    end
    "hold": frames = 16;
    "meet": frames = 17;
    "h1_in_sweep": begin
      // Hold reset until round 20 of the H1 column, so that the sweep ends between the H1 and
      // H2 bytes of rounds 20 to 47
      frames = 17;
      reset_end = SPLIT_RESET_END;
      check_from = reset_end + 20;
    end
    "sweep_reset": begin
      frames = 6;
      random_actions = 1;
      random_map();
    end
    "reset_values": begin
      frames = 7;
      random_actions = 1;
      adjust_rate = 90;
      random_map();
    end
    "regs": begin
      frames = 14;
      random_actions = 1;
      adjust_rate = 90;
      random_map();
      cfg.ctype[HOT_SLOT%16][(HOT_SLOT/16)%16] = CT_STS1;
    end
    default: begin
      $error("unknown test %s", test_name);
      $display("TEST %s FAIL", test_name);
      $finish;
    end
  endcase
  if (test_name == "ber") begin
    // Keep half of the groups in AIS for the whole run
    map_groups();
    for (int s = 0; s < SLOTS; s++) begin
      if (!is_member[s] && $urandom_range(0, 1) == 0) tx_ais_left[s] = 1_000_000;
    end
  end
  $display("[%0t] %s: %0d frames, mode %s, bit error rate %g", $time, test_name, frames,
           cfg.mode.name(), ber);
endfunction

// Pointer words of one frame
function automatic void choose_words(input int f);
  logic [9:0] flip;
  for (int s = 0; s < SLOTS; s++) if (!is_member[s]) words[s] = head_word(s);
  for (int s = 0; s < SLOTS; s++) if (is_member[s]) words[s] = member_word(s);

  case (test_name)
    "alt_ais_norm": begin
      if (f >= 4) begin
        words[ALT_SLOT] = (f % 2 == 0) ? 16'hffff : normal_word(ALT_SLOT, tx_pointer[ALT_SLOT]);
        words[ALT_SDH_SLOT] = (f % 2 == 0) ? 16'hffff :
            normal_word(ALT_SDH_SLOT, tx_pointer[ALT_SDH_SLOT]);
        if ((f - 4) % 6 < 3) words[RUNS_SLOT] = 16'hffff;
        for (int s = 0; s < SLOTS; s++) begin
          if (head_of[s] == ALT_GROUP && f % 2 == 0) words[s] = 16'hffff;
        end
      end
    end
    "ndf_after_just": begin
      foreach (EDGE_SLOTS[i]) begin
        int s = EDGE_SLOTS[i];
        if (f == 6) begin
          words[s] = (i % 2 == 0) ? inc_word(s, tx_pointer[s]) : dec_word(s, tx_pointer[s]);
          tx_pointer[s] = (i % 2 == 0) ? (tx_pointer[s] + 1) % (MAX_OFFSET + 1) :
              (tx_pointer[s] + MAX_OFFSET) % (MAX_OFFSET + 1);
        end
      end
      foreach (EDGE_SLOTS[i]) begin
        int s = EDGE_SLOTS[i];
        if (f == 11) begin
          words[s] = (i % 2 == 0) ? dec_word(s, tx_pointer[s]) : inc_word(s, tx_pointer[s]);
          tx_pointer[s] = EDGE_POINTERS[i];
        end
      end
      if (f == 6) begin
        words[JUST_A]   = inc_word(JUST_A, tx_pointer[JUST_A]);
        words[JUST_B]   = dec_word(JUST_B, tx_pointer[JUST_B]);
        words[JUST_SDH] = inc_word(JUST_SDH, tx_pointer[JUST_SDH]);
      end
      if (f == 7 || f == 14) begin
        tx_pointer[JUST_A] = (f == 7) ? 0 : 782;
        tx_pointer[JUST_B] = (f == 7) ? 300 : 87;
        tx_pointer[JUST_SDH] = (f == 7) ? 522 : 86;
        words[JUST_A] = ndf_word(JUST_A, tx_pointer[JUST_A]);
        words[JUST_B] = ndf_word(JUST_B, tx_pointer[JUST_B]);
        words[JUST_SDH] = ndf_word(JUST_SDH, tx_pointer[JUST_SDH]);
      end
      if (f >= 4 && f <= 11) words[AIS_EXIT] = 16'hffff;
      if (f == 9) words[AIS_EXIT] = 16'hffff ^ 16'h4200;
      if (f == 12) begin
        tx_pointer[AIS_EXIT] = 767;
        words[AIS_EXIT] = ndf_word(AIS_EXIT, 767);
      end
      if (f == 13) begin
        words[JUST_A]   = dec_word(JUST_A, tx_pointer[JUST_A]);
        words[JUST_B]   = inc_word(JUST_B, tx_pointer[JUST_B]);
        words[JUST_SDH] = dec_word(JUST_SDH, tx_pointer[JUST_SDH]);
      end
    end
    "ci_corrupt_192c": begin
      if (f == 5 || f == 6) words[BAD_MEMBER] = ci_word(BAD_MEMBER) ^ 16'h6000;
      if (f >= 12 && f <= 21) words[BAD_MEMBER] = garbage_word(BAD_MEMBER);
      if (f == 8) begin
        words[GROUP_HEAD] = inc_word(GROUP_HEAD, tx_pointer[GROUP_HEAD]);
        tx_pointer[GROUP_HEAD] = (tx_pointer[GROUP_HEAD] + 1) % (MAX_OFFSET + 1);
      end
      if (f == 14) begin
        words[GROUP_HEAD] = dec_word(GROUP_HEAD, tx_pointer[GROUP_HEAD]);
        tx_pointer[GROUP_HEAD] = (tx_pointer[GROUP_HEAD] + MAX_OFFSET) % (MAX_OFFSET + 1);
      end
    end
    "vote_boundary": begin
      // SONET: at most 2 of 10 bits may disagree
      if (f == 6) flip = I_MASK ^ 10'b1000000000 ^ 10'b0000000001;
      if (f == 10) flip = I_MASK ^ 10'b1010000000 ^ 10'b0000000001;
      if (f == 15) flip = D_MASK ^ 10'b0100000000 ^ 10'b0000000010;
      if (f == 20) flip = D_MASK ^ 10'b0101000000 ^ 10'b0000000010;
      if (f == 24) flip = 10'b1010100000;
      if (f == 6 || f == 10 || f == 15 || f == 20 || f == 24) begin
        words[VOTE_SONET] = {4'b0110, ss_bits(VOTE_SONET), 10'(tx_pointer[VOTE_SONET]) ^ flip};
        if (f == 6) tx_pointer[VOTE_SONET]++;
        if (f == 15) tx_pointer[VOTE_SONET]--;
        if (f == 24) tx_pointer[VOTE_SONET]++;
      end
      // SDH: majority of the I or D bits
      if (f == 6) flip = 10'b1010100000 ^ 10'b0000000101;
      if (f == 10) flip = 10'b1010000000;
      if (f == 15) flip = 10'b0101010000 ^ 10'b0000001010;
      if (f == 20) flip = 10'b0101000000;
      if (f == 24) flip = 10'b1010100000 ^ 10'b0101010000;
      if (f == 6 || f == 10 || f == 15 || f == 20 || f == 24) begin
        words[VOTE_SDH] = {4'b0110, ss_bits(VOTE_SDH), 10'(tx_pointer[VOTE_SDH]) ^ flip};
        if (f == 6) tx_pointer[VOTE_SDH]++;
        if (f == 15) tx_pointer[VOTE_SDH]--;
      end
    end
    "spacing": begin
      // Send two indications inside the spacing, fewer than three equal new pointers
      if (f >= 6 && f <= 10 && f != 9) begin
        words[SPACE_A] = inc_word(SPACE_A, tx_pointer[SPACE_A]);
        if (f == 6 || f == 10) tx_pointer[SPACE_A] = (tx_pointer[SPACE_A] + 1) % (MAX_OFFSET + 1);
      end
      if (f == 14) begin
        tx_pointer[SPACE_A] = 400;
        words[SPACE_A] = ndf_word(SPACE_A, 400);
      end
      if (f >= 15 && f <= 18 && f != 17) begin
        words[SPACE_A] = dec_word(SPACE_A, tx_pointer[SPACE_A]);
        if (f == 18) tx_pointer[SPACE_A]--;
      end
      if (f == 6) begin
        words[SPACE_B] = inc_word(SPACE_B, tx_pointer[SPACE_B]);
        tx_pointer[SPACE_B] = (tx_pointer[SPACE_B] + 1) % (MAX_OFFSET + 1);
      end
      if (f == 7) begin
        tx_pointer[SPACE_B] = 5;
        words[SPACE_B] = ndf_word(SPACE_B, 5);
      end
      if (f == 8) words[SPACE_B] = dec_word(SPACE_B, 5);
      if (f == 11) begin
        words[SPACE_B] = dec_word(SPACE_B, 5);
        tx_pointer[SPACE_B] = 4;
      end
    end
    "silent_jump": begin
      // Offset 7 votes as a decrement against 394 and as an increment against 393
      if (f >= 6) words[JUMP_SDH] = normal_word(JUMP_SDH, 7);
    end
    "lopc_aisc": begin
      if (f >= 5 && f <= 13) words[C12_LOP] = garbage_word(C12_LOP);
      if (f >= 5 && f <= 13) words[C12_BAD_CI] = {4'b1001, ss_bits(C12_BAD_CI), 10'h3fe};
      if (f >= 5 && f <= 11) words[C12_AIS] = 16'hffff;
      if (f >= 5) begin
        for (int s = 0; s < SLOTS; s++) if (head_of[s] == C12_AIS_HEAD) words[s] = 16'hffff;
      end
    end
    "sts768c": begin
      if (f == 5) words[0] = inc_word(0, tx_pointer[0]);
      if (f == 6 || f == 17) begin
        words[0] = inc_word(0, tx_pointer[0]);
        tx_pointer[0] = (tx_pointer[0] + 1) % (MAX_OFFSET + 1);
      end
      if (f == 10 || f == 14) begin
        words[0] = dec_word(0, tx_pointer[0]);
        if (f == 10) tx_pointer[0] = (tx_pointer[0] + MAX_OFFSET) % (MAX_OFFSET + 1);
      end
      if (f == 13) begin
        tx_pointer[0] = MAX_OFFSET;
        words[0] = ndf_word(0, MAX_OFFSET);
      end
      if (f == 6 || f == 7) words[C768_MEMBER] = garbage_word(C768_MEMBER);
    end
    "defect_edges": begin
      // Members: 3 AIS indications from frame 5, and 8 invalid words from frame 5
      for (int t = CT_STS3C; t <= CT_STS768C; t++) begin
        if (ais_member[t] >= 0 && f >= 5 && f <= 7) words[ais_member[t]] = 16'hffff;
        if (lop_member[t] >= 0 && f >= 5 && f <= 12) words[lop_member[t]] = garbage_word(lop_member[t]);
      end
      if (cfg.mode == LINE_4X192) begin
        // Heads: AIS left by NDF, an increment, a decrement, and LOP from 8 invalid pointers
        foreach (RULE_HEADS[i]) begin
          int s = RULE_HEADS[i];
          if (f >= 9) words[s] = normal_word(s, rule_pointer[i]);
          if (f >= 5 && f <= 7) words[s] = 16'hffff;
          if (f == 8) words[s] = ndf_word(s, rule_pointer[i]);
          if (f == 12) begin
            words[s] = inc_word(s, rule_pointer[i]);
            rule_pointer[i] = (rule_pointer[i] + 1) % (MAX_OFFSET + 1);
          end
          if (f == 16) begin
            words[s] = dec_word(s, rule_pointer[i]);
            rule_pointer[i] = (rule_pointer[i] + MAX_OFFSET) % (MAX_OFFSET + 1);
          end
          if (f == 20) begin
            rule_invalid[i] = invalid_offset(rule_pointer[i]);
            $display("[%0t] %s: slot %0d offset %0d, invalid offset %0d", $time, test_name, s,
                     rule_pointer[i], rule_invalid[i]);
          end
          if (f >= 20 && f <= 27) words[s] = {4'b0110, ss_bits(s), 10'(rule_invalid[i])};
        end

        // Start 8 NDF enables in the frame after the LOP window restarts, so that the window
        // and the NDF rule both end in the eighth
        foreach (NDF_HEADS[i]) begin
          int s = NDF_HEADS[i];
          if (ndf_from[i] < 0 && f >= 6 && model[s].state == M_NORM && model[s].window == 0) begin
            ndf_from[i] = f;
          end
          if (ndf_from[i] >= 0 && f < ndf_from[i] + 8) words[s] = ndf_word(s, tx_pointer[s]);
        end
      end
    end
    "regs": begin
      words[HOT_SLOT] = normal_word(HOT_SLOT, hot_pointer);
      if (f == 6) begin
        words[HOT_SLOT] = inc_word(HOT_SLOT, hot_pointer);
        hot_pointer++;
      end
      if (f == 10) begin
        words[HOT_SLOT] = dec_word(HOT_SLOT, hot_pointer);
        hot_pointer--;
      end
    end
    "meet": begin
      words[HOT_SLOT] = normal_word(HOT_SLOT, hot_pointer);
      if (f == 6) begin
        words[HOT_SLOT] = inc_word(HOT_SLOT, hot_pointer);
        hot_pointer++;
      end
      if (f == 10 || f == 14) begin
        words[HOT_SLOT] = dec_word(HOT_SLOT, hot_pointer);
        hot_pointer--;
      end
    end
    "reset_values": begin
      for (int q = 0; q < QUARTERS; q++) held[q] = (f >= 4);
    end
    "h1_in_sweep": begin
      // Break the runs of 3 with single invalid words, so that the LOP window expires once in LOP
      // and once in NORM. The sweep frame gives the same record whether held or evaluated, and
      // only the window shows it, because a frame evaluated there would delay LOP past frame 16.
      if (f == 3 || f == 5 || f == 11 || f == 14) begin
        for (int s = 0; s < SLOTS; s++) words[s] = {4'b0000, ss_bits(s), 10'(tx_pointer[s])};
      end
    end
    "hold": begin
      for (int q = 0; q < QUARTERS; q++) held[q] = (q == 2) && (f >= 6) && (f <= 8);
      if (f >= 5 && f <= 9) begin
        for (int s = 0; s < SLOTS; s++) begin
          if (s % 16 >= 4 && s % 16 < 12) words[s] = 16'hffff;
        end
      end
    end
    default: ;
  endcase

  if (ber > 0.0 && f >= error_from) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [15:0] sent = words[s];
      words[s] = flip_bits(words[s], ber);
      if (words[s] != sent) errored_words++;
    end
  end
endfunction

// Resets of the sweep tests: the second reset of the first pair comes in the sweep
localparam int RESET_A = 2 * FRAME_CYCLES + 5 * CYCLES_PER_ROW + 17;
localparam int RESET_A_END = RESET_A + 5;
localparam int RESET_AGAIN = RESET_A_END + 20;
localparam int RESET_AGAIN_END = RESET_AGAIN + 4;
localparam int RESET_B = 4 * FRAME_CYCLES + 5 * CYCLES_PER_ROW + 17;
localparam int RESET_B_END = RESET_B + 3;
localparam int RESET_C = 3 * FRAME_CYCLES + 5 * CYCLES_PER_ROW + 17;
localparam int RESET_C_END = RESET_C + 4;
localparam int SWEEP_CYCLES = ROUNDS;

function automatic void reset_at(input int at_cycle, input int start, input int stop);
  if (at_cycle == start) begin
    $display("[%0t] %s: reset at cycle %0d", $time, test_name, at_cycle);
    rst_n = 1'b0;
    sweep_end = stop + SWEEP_CYCLES;
    reset_model(-1, 1);
    for (int s = 0; s < SLOTS; s++) begin
      read_inc[s] = 0;
      read_dec[s] = 0;
    end
    check_from = stop + 20;
  end
  if (at_cycle == stop) rst_n = 1'b1;
endfunction

// Resets and restarts in the middle of a frame
function automatic void mid_frame_actions(input int at_cycle);
  int in_frame;
  if (test_name == "sweep_reset") begin
    reset_at(at_cycle, RESET_A, RESET_A_END);
    reset_at(at_cycle, RESET_AGAIN, RESET_AGAIN_END);
    reset_at(at_cycle, RESET_B, RESET_B_END);
  end
  if (test_name == "reset_values") reset_at(at_cycle, RESET_C, RESET_C_END);
  if (test_name != "reset_mid" || at_cycle < 0) return;
  in_frame = at_cycle % FRAME_CYCLES;
  if (at_cycle / FRAME_CYCLES == 4 && in_frame == 5 * CYCLES_PER_ROW + 17) begin
    $display("[%0t] %s: reset in frame 4", $time, test_name);
    rst_n = 1'b0;
    reset_model(-1, 1);
    check_from = at_cycle + 20;
  end
  if (at_cycle / FRAME_CYCLES == 4 && in_frame == 5 * CYCLES_PER_ROW + 26) rst_n = 1'b1;
  if (at_cycle / FRAME_CYCLES == 8 && in_frame == 5 * CYCLES_PER_ROW + 3) begin
    $display("[%0t] %s: restart of port 1 in frame 8", $time, test_name);
    cfg.restart[1] = 1'b1;
    reset_model(1, 0);
    check_from = at_cycle + 10;
  end
  if (at_cycle / FRAME_CYCLES == 8 && in_frame == 5 * CYCLES_PER_ROW + 4) cfg.restart[1] = 1'b0;
  if (at_cycle / FRAME_CYCLES == 10 && in_frame == 6 * CYCLES_PER_ROW + 40) begin
    $display("[%0t] %s: restart of port 3 in frame 10", $time, test_name);
    cfg.restart[3] = 1'b1;
    reset_model(3, 0);
    check_from = at_cycle + 15;
  end
  if (at_cycle / FRAME_CYCLES == 10 && in_frame == 6 * CYCLES_PER_ROW + 45) cfg.restart[3] = 1'b0;
endfunction

// Register accesses beside the stream
localparam int RESERVED_OFFSETS[5] = '{'h0000, 'h0ffc, 'h1c00, 'h4000, 'hfffc};

// Read one table entry and compare it with the model as the read sees it
task automatic check_entry(input int table_base, input int slot, input string why);
  logic [31:0] value;
  logic [31:0] want;
  reg_read(table_base + 4 * slot, value);
  case (table_base)
    'h1000: want = status_of(model_seen(slot, ack_cycle), slot);
    'h2000: begin
      want = 32'(model_seen(slot, ack_cycle).pje_inc - read_inc[slot]);
      read_inc[slot] += value;
    end
    default: begin
      want = 32'(model_seen(slot, ack_cycle).pje_dec - read_dec[slot]);
      read_dec[slot] += value;
    end
  endcase
  if (value !== want) begin
    fail($sformatf("%s: 0x%04x of slot %0d reads 0x%08x, expected 0x%08x", why, table_base, slot,
                   value, want));
  end
endtask

// Read an entry from a given cycle on and check the cycle of the answer
task automatic check_entry_at(input int req_cycle, input int first_answer, input int table_base,
                              input int slot, input string why);
  int want_cycle = turn_cycle(first_answer, slot);
  wait (cycle >= req_cycle);
  check_entry(table_base, slot, why);
  if (ack_cycle != want_cycle) begin
    fail($sformatf("%s: answer in cycle %0d, expected %0d", why, ack_cycle, want_cycle));
  end
  $display("[%0t] %s: %s, request in cycle %0d, answer in cycle %0d", $time, test_name, why,
           req_cycle, ack_cycle);
endtask

// Reads and clears that meet the update of the same slot
task automatic meet_actions();
  int rec;

  // A clear in the cycle of an increment keeps the increment
  rec = record_cycle(6, HOT_SLOT);
  check_entry_at(rec - 2, rec, 'h2000, HOT_SLOT, "PJE_INC read with the increment");
  wait (cycle >= record_cycle(7, HOT_SLOT));
  check_entry('h2000, HOT_SLOT, "PJE_INC after the increment");

  // A status read in the cycle of a decrement sees the state before it
  rec = record_cycle(10, HOT_SLOT);
  check_entry_at(rec - 2, rec, 'h1000, HOT_SLOT, "STATUS read with the decrement");
  check_entry('h1000, HOT_SLOT, "STATUS after the decrement");

  // A clear in the cycle of a decrement keeps the decrement
  rec = record_cycle(14, HOT_SLOT);
  check_entry_at(rec - 2, rec, 'h3000, HOT_SLOT, "PJE_DEC read with the decrement");
  check_entry('h3000, HOT_SLOT, "PJE_DEC after the decrement");
  check_entry('h2000, HOT_SLOT, "PJE_INC at the end");

  if (model[HOT_SLOT].pje_inc != 1 || model[HOT_SLOT].pje_dec != 2) begin
    fail("the busy slot did not adjust as planned");
  end
  if (read_inc[HOT_SLOT] != 1 || read_dec[HOT_SLOT] != 2) begin
    fail($sformatf("reads of the busy slot add up to +%0d -%0d", read_inc[HOT_SLOT],
                   read_dec[HOT_SLOT]));
  end
endtask

// Accesses at the end of the sweep and during it
task automatic sweep_actions();
  int slot;
  int first;

  // Take an access in the first cycle after the sweep, for the slot whose turn comes first
  first = RESET_AGAIN_END + SWEEP_CYCLES;
  slot  = slot_of(5, int'(position(first + 2 - LATENCY).round));
  check_entry_at(first, first + 2, 'h1000, slot, "STATUS in the first cycle after the sweep");
  for (int t = 'h1000; t <= 'h3000; t += 'h1000) begin
    for (int s = 0; s < SLOTS; s += 97) check_entry(t, s, "after two resets");
  end

  // Hold an access made during the sweep until its end
  first = RESET_B_END + SWEEP_CYCLES;
  slot  = slot_of(9, 7);
  check_entry_at(RESET_B_END + 9, first + 1, 'h2000, slot, "PJE_INC made during the sweep");
endtask

// Every register after reset
task automatic reset_value_actions();
  logic [31:0] value;
  wait (cycle >= RESET_C_END + SWEEP_CYCLES);
  $display("[%0t] %s: reading every register after reset", $time, test_name);
  for (int t = 'h1000; t <= 'h3000; t += 'h1000) begin
    for (int s = 0; s < SLOTS; s++) check_entry(t, s, "reset value");
  end
  foreach (RESERVED_OFFSETS[i]) begin
    reg_read(RESERVED_OFFSETS[i], value);
    if (value !== 0)
      fail($sformatf("reserved offset 0x%04x reads 0x%08x", RESERVED_OFFSETS[i], value));
  end
  $display("[%0t] %s: register checks done", $time, test_name);
endtask

// Pointer state of slots on both sides of the split round
task automatic split_actions();
  wait (cycle >= 9 * FRAME_CYCLES);
  for (int l = 0; l < LANES; l++) check_entry('h1000, slot_of(l, 3 * l), "NORM after the sweep");
  wait (cycle >= 16 * FRAME_CYCLES + 4 * CYCLES_PER_ROW);
  for (int l = 0; l < LANES; l++) check_entry('h1000, slot_of(l, 3 * l), "LOP from the window");
endtask

task automatic register_actions();
  logic [31:0] value;
  if (test_name == "meet") meet_actions();
  if (test_name == "h1_in_sweep") split_actions();
  if (test_name == "sweep_reset") sweep_actions();
  if (test_name == "reset_values") reset_value_actions();
  if (test_name != "regs") return;

  // Fresh slots after reset
  wait (cycle >= 100);
  for (int s = 0; s < 48; s++) begin
    reg_read('h1000 + 4 * s, value);
    if (value !== {27'd0, is_member[s], 4'd2}) begin
      fail($sformatf("fresh STATUS of slot %0d is 0x%08x", s, value));
    end
  end

  // Read the counters of one slot near its update, clearing in the cycle of the adjustment
  for (int f = 3; f <= 10; f++) begin
    int h2_cycle = f * FRAME_CYCLES + 3 * CYCLES_PER_ROW + ROUNDS + HOT_SLOT / 16;
    int offset = (f == 6 || f == 10) ? 1 : f - 7;
    wait (cycle >= h2_cycle + offset);
    if (f == 10) begin
      reg_read('h3000 + 4 * HOT_SLOT, value);
      read_dec[HOT_SLOT] += value;
    end else begin
      reg_read('h2000 + 4 * HOT_SLOT, value);
      read_inc[HOT_SLOT] += value;
    end
  end
  if (model[HOT_SLOT].pje_inc != 1 || model[HOT_SLOT].pje_dec != 1) begin
    fail("the busy slot did not adjust as planned");
  end

  // Compare every entry with the model
  wait (cycle >= 10 * FRAME_CYCLES + 5 * CYCLES_PER_ROW);
  $display("[%0t] %s: reading all status entries and counters", $time, test_name);
  for (int s = 0; s < SLOTS; s++) begin
    logic [31:0] want;
    reg_read('h1000 + 4 * s, value);
    want = status_of(model_seen(s, ack_cycle), s);
    if (value !== want)
      fail($sformatf("STATUS of slot %0d is 0x%08x, expected 0x%08x", s, value, want));
    reg_read('h2000 + 4 * s, value);
    read_inc[s] += value;
    if (read_inc[s] != model_seen(s, ack_cycle).pje_inc) begin
      fail($sformatf(
           "PJE_INC of slot %0d read %0d in all, expected %0d",
           s,
           read_inc[s],
           model_seen(s, ack_cycle).pje_inc
           ));
    end
    reg_read('h3000 + 4 * s, value);
    read_dec[s] += value;
    if (read_dec[s] != model_seen(s, ack_cycle).pje_dec) begin
      fail($sformatf(
           "PJE_DEC of slot %0d read %0d in all, expected %0d",
           s,
           read_dec[s],
           model_seen(s, ack_cycle).pje_dec
           ));
    end
  end
  for (int s = 0; s < SLOTS; s += 37) begin
    reg_read('h2000 + 4 * s, value);
    read_inc[s] += value;
    if (read_inc[s] != model_seen(s, ack_cycle).pje_inc) begin
      fail($sformatf("PJE_INC of slot %0d not cleared by the read", s));
    end
  end

  // Reserved offsets and writes
  reg_write('h1000 + 4 * 5, 32'hffff_ffff);
  reg_read('h1000 + 4 * 5, value);
  if (value !== status_of(model_seen(5, ack_cycle), 5)) fail("a write changed STATUS");
  foreach (RESERVED_OFFSETS[i]) begin
    reg_read(RESERVED_OFFSETS[i], value);
    if (value !== 0)
      fail($sformatf("reserved offset 0x%04x reads 0x%08x", RESERVED_OFFSETS[i], value));
  end
  $display("[%0t] %s: register checks done", $time, test_name);
endtask

// Expectations written by hand from the interface document
function automatic void final_checks();
  case (test_name)
    "alt_ais_norm": begin
      for (int f = 3; f < 10; f++) begin
        expect_record(f, ALT_SLOT, (f >= 4 && f % 2 == 0) ? rec(0, 0, 1, 0, 0, 0) : QUIET,
                      "alternating before LOP");
        expect_record(f, ALT_SDH_SLOT, (f >= 4 && f % 2 == 0) ? rec(0, 0, 1, 0, 0, 0) : QUIET,
                      "alternating before LOP on SDH");
      end
      expect_record(10, ALT_SLOT, rec(0, 1, 1, 0, 0, 0), "alternating AIS and normal");
      expect_record(10, ALT_SDH_SLOT, rec(0, 1, 1, 0, 0, 0), "alternating AIS and normal on SDH");
      for (int f = 11; f < frames; f++) begin
        expect_record(f, ALT_SLOT, rec(0, 1, f % 2 == 0, 0, 0, 0), "LOP stays");
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (head_of[s] == ALT_GROUP) begin
          expect_record(10, s, rec(0, 1, 1, 0, 0, 0), "alternating AIS and concatenation");
        end
      end
      expect_record(6, RUNS_SLOT, rec(1, 0, 1, 0, 0, 0), "runs of 3 AIS");
      expect_record(9, RUNS_SLOT, NDF, "runs of 3 normal");
      expect_record(12, RUNS_SLOT, rec(1, 0, 1, 0, 0, 0), "runs of 3 AIS again");
      expect_record(15, RUNS_SLOT, NDF, "runs of 3 normal again");
    end
    "ndf_after_just": begin
      expect_record(6, JUST_A, INC, "increment");
      expect_record(7, JUST_A, NDF, "NDF after an increment");
      expect_record(6, JUST_B, DEC, "decrement");
      expect_record(7, JUST_B, NDF, "NDF after a decrement");
      expect_record(6, JUST_SDH, INC, "SDH increment");
      expect_record(7, JUST_SDH, NDF, "SDH NDF after an increment");
      expect_record(13, JUST_A, DEC, "decrement");
      expect_record(14, JUST_A, NDF, "NDF after a decrement");
      expect_record(8, AIS_EXIT, rec(1, 0, 1, 0, 0, 0), "AIS-P");
      expect_record(9, AIS_EXIT, rec(1, 0, 0, 0, 0, 0), "all ones with two errors in AIS-P");
      expect_record(12, AIS_EXIT, NDF, "NDF enable leaves AIS-P");
      expect_record(13, AIS_EXIT, QUIET, "NORM after AIS-P");
      foreach (EDGE_SLOTS[i]) begin
        expect_record(6, EDGE_SLOTS[i], (i % 2 == 0) ? INC : DEC, "adjustment at a row edge");
        expect_record(11, EDGE_SLOTS[i], (i % 2 == 0) ? DEC : INC, "adjustment back");
        expect_record(7, EDGE_SLOTS[i], QUIET, "quiet after an adjustment");
      end
    end
    "ci_corrupt_192c": begin
      for (int s = 0; s < SLOTS; s++) begin
        if (head_of[s] != GROUP_HEAD || s == BAD_MEMBER) continue;
        for (int f = 3; f < frames; f++) begin
          record_t want = QUIET;
          if (s == GROUP_HEAD && f == 8) want = INC;
          if (s == GROUP_HEAD && f == 14) want = DEC;
          expect_record(f, s, want, "group member beside a corrupted indicator");
        end
      end
      for (int f = 3; f < frames; f++) begin
        expect_record(f, BAD_MEMBER, (f >= 17 && f <= 23) ? LOP : QUIET, "corrupted member");
      end
    end
    "vote_boundary": begin
      expect_record(6, VOTE_SONET, INC, "8 of 10 increment");
      expect_record(10, VOTE_SONET, QUIET, "7 of 10 increment");
      expect_record(15, VOTE_SONET, DEC, "8 of 10 decrement");
      expect_record(20, VOTE_SONET, QUIET, "7 of 10 decrement");
      expect_record(24, VOTE_SONET, INC, "3 I bits are 8 of 10");
      expect_record(6, VOTE_SDH, INC, "3 of 5 increment");
      expect_record(10, VOTE_SDH, QUIET, "2 of 5 increment");
      expect_record(15, VOTE_SDH, DEC, "3 of 5 decrement");
      expect_record(20, VOTE_SDH, QUIET, "2 of 5 decrement");
      expect_record(24, VOTE_SDH, QUIET, "3 of 5 on both I and D");
    end
    "spacing": begin
      expect_record(6, SPACE_A, INC, "first increment");
      for (int f = 7; f <= 9; f++) expect_record(f, SPACE_A, QUIET, "increment inside 3 frames");
      expect_record(10, SPACE_A, INC, "increment in the fourth frame");
      expect_record(14, SPACE_A, NDF, "new pointer");
      for (int f = 15; f <= 17; f++) expect_record(f, SPACE_A, QUIET, "decrement after NDF");
      expect_record(18, SPACE_A, DEC, "decrement in the fourth frame");
      expect_record(6, SPACE_B, INC, "increment");
      expect_record(7, SPACE_B, NDF, "NDF right after an increment");
      expect_record(8, SPACE_B, QUIET, "decrement after NDF");
      expect_record(11, SPACE_B, DEC, "decrement in the fourth frame");
    end
    "silent_jump": begin
      expect_record(6, JUMP_SDH, DEC, "jump voted as a decrement");
      for (int f = 7; f <= 8; f++) expect_record(f, JUMP_SDH, QUIET, "new pointer inside 3 frames");
      expect_record(9, JUMP_SDH, NDF, "third equal new pointer inside the spacing");
      for (int f = 10; f < frames; f++) expect_record(f, JUMP_SDH, QUIET, "new offset held");
    end
    "lopc_aisc": begin
      for (int f = 3; f < frames; f++) begin
        expect_record(f, C12_LOP, (f >= 10 && f <= 15) ? LOP : QUIET, "LOP-C");
        expect_record(f, C12_BAD_CI, (f >= 12 && f <= 15) ? LOP : QUIET,
                      "LOP-C after 8 wrong offsets");
        expect_record(f, C12_HEAD, QUIET, "head beside LOP-C and AIS-C");
        expect_record(f, C12_AIS, rec(f >= 7 && f <= 13, 0, f >= 5 && f <= 11, 0, 0, 0), "AIS-C");
        expect_record(f, C12_AIS_HEAD, rec(f >= 7, 0, f >= 5, 0, 0, 0), "AIS-P");
        expect_record(f, C12_AIS_HEAD + 16 * 8, rec(f >= 7, 0, f >= 5, 0, 0, 0), "AIS-C");
      end
    end
    "sts768c": begin
      expect_record(5, 0, QUIET, "STS-768c increment in the third frame after acquisition");
      expect_record(6, 0, INC, "STS-768c increment");
      expect_record(10, 0, DEC, "STS-768c decrement");
      expect_record(13, 0, NDF, "STS-768c new pointer");
      expect_record(14, 0, QUIET, "STS-768c decrement inside 3 frames");
      expect_record(17, 0, INC, "STS-768c increment");
      for (int s = 1; s < SLOTS; s++) expect_record(20, s, QUIET, "STS-768c member");
    end
    "defect_edges": begin
      for (int t = CT_STS3C; t <= CT_STS768C; t++) begin
        if (ais_member[t] >= 0) begin
          expect_record(7, ais_member[t], AIS, "AIS-C after 3 indications");
          expect_record(10, ais_member[t], QUIET, "CONC after 3 indicators");
        end
        if (lop_member[t] >= 0) begin
          if (!seen_record(12, lop_member[t]).lop) fail($sformatf("no LOP-C on slot %0d", lop_member[t]));
          expect_record(15, lop_member[t], QUIET, "CONC after LOP-C");
        end
      end
      if (cfg.mode == LINE_4X192) begin
        foreach (RULE_HEADS[i]) begin
          expect_record(7, RULE_HEADS[i], AIS, "AIS-P after 3 indications");
          expect_record(8, RULE_HEADS[i], NDF, "NDF enable leaves AIS-P");
          expect_record(12, RULE_HEADS[i], INC, "increment");
          expect_record(16, RULE_HEADS[i], DEC, "decrement");
          if (rule_invalid[i] < 0) fail($sformatf("no invalid offset for slot %0d", RULE_HEADS[i]));
          for (int f = 20; f <= 26; f++) expect_record(f, RULE_HEADS[i], QUIET, "invalid pointer");
          expect_record(27, RULE_HEADS[i], LOP, "LOP-P after 8 invalid pointers");
          expect_record(30, RULE_HEADS[i], NDF, "third equal new pointer leaves LOP-P");
        end
        foreach (NDF_HEADS[i]) begin
          if (ndf_from[i] < 0) begin
            fail($sformatf("no run of NDF enables on slot %0d", NDF_HEADS[i]));
            continue;
          end
          for (int f = ndf_from[i]; f < ndf_from[i] + 7; f++) begin
            expect_record(f, NDF_HEADS[i], NDF, "NDF enable accepted");
          end
          expect_record(ndf_from[i] + 7, NDF_HEADS[i], LOP, "LOP-P after 8 NDF enables");
          expect_record(ndf_from[i] + 10, NDF_HEADS[i], NDF, "third equal new pointer");
        end
      end
    end
    "ber", "ber_782": begin
      for (int s = 0; s < SLOTS; s++) begin
        record_t first = seen_record(8, s);
        bit in_ais = sent_ais[head_of[s]];
        if (first.lop || first.ais != in_ais) begin
          fail($sformatf("slot %0d not settled in frame 8: %06b", s, first));
        end
        for (int f = 9; f < frames; f++) begin
          record_t r = seen_record(f, s);
          if (r.ais != first.ais || r.lop || r.inc || r.dec || r.ndf) begin
            fail($sformatf("false event on slot %0d in frame %0d: %06b", s, f, r));
          end
        end
      end
      $display("[%0t] %s: %0d of %0d pointer words had bit errors", $time, test_name,
               errored_words, SLOTS * (frames - error_from));
    end
    "reset_mid": begin
      for (int s = 0; s < SLOTS; s++) begin
        if (!seen_record(5, s).lop) fail($sformatf("slot %0d not in LOP after reset", s));
        if (s % 16 >= 4 && s % 16 < 8 && !seen_record(9, s).lop) begin
          fail($sformatf("slot %0d not in LOP after restart", s));
        end
      end
    end
    "h1_in_sweep": begin
      for (int s = 0; s < SLOTS; s++) begin
        for (int f = 0; f < 8; f++) expect_record(f, s, LOP, "before the third new pointer");
        expect_record(8, s, NDF, "third new pointer after the sweep");
        for (int f = 9; f < 16; f++) expect_record(f, s, QUIET, "NORM with single invalid words");
        expect_record(16, s, LOP, "LOP window expires in NORM");
      end
    end
    "hold": begin
      for (int s = 0; s < SLOTS; s++) begin
        int lane = s % 16;
        if (lane >= 4 && lane < 8) begin
          expect_record(7, s, rec(1, 0, 1, 0, 0, 0), "AIS-P on a quarter not held");
          expect_record(12, s, NDF, "recovery on a quarter not held");
        end
        if (lane >= 8 && lane < 12) begin
          for (int f = 5; f <= 9; f++) expect_record(f, s, rec(0, 0, 1, 0, 0, 0), "held quarter");
          expect_record(10, s, QUIET, "held quarter after the hold");
        end
      end
    end
    default: ;
  endcase
endfunction

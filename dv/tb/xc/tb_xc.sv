// Cross-connect unit testbench

module tb_xc;
  import aoh_pkg::*;

  localparam int NSLOT = 768;
  localparam int FRAME = 38880;
  localparam int ROW = FRAME / 9;
  localparam longint LATENCY = 48;
  localparam longint WARM = 97;
  localparam int RING = 128;
  localparam longint SWAP_LEAD = 5;
  localparam longint PENDING_TAIL = 42;
  localparam int ACK_LIMIT = 64;
  localparam int SWITCHES_MAX = 65535;
  localparam longint LATE_WINDOW = 400;
  // Selector latency of the alarm unit, 220 rx_clk and 8 tx_clk cycles
  localparam longint SELECT_LATENCY = 228;
  localparam real CYCLE_NS = 1000.0 / 311.04;

  // Register offsets
  localparam int R_CTRL = 'h0000;
  localparam int R_HOLD_OFF = 'h0004;
  localparam int R_WTR = 'h0008;
  localparam int R_SWAP = 'h000C;
  localparam int R_SWAP_COUNT = 'h0010;
  localparam int R_COPY = 'h0014;
  localparam longint COPY_LIMIT = 100;
  localparam longint RESTART_LIMIT = 830;
  localparam int R_STANDBY = 'h1000;
  localparam int R_ACTIVE = 'h2000;
  localparam int R_SELECT = 'h3000;
  localparam int R_SWITCHES = 'h4000;

  // Map modes
  localparam int M_WORKING = 0;
  localparam int M_PROTECT = 1;
  localparam int M_SNCP = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_tx_ca_if ca ();
  aoh_tx_stream_if in ();
  aoh_tx_stream_if out ();
  aoh_ndf_if ndf ();
  aoh_ndf_if hold ();

  aoh_xc dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .regs (regs),
      .ca   (ca),
      .in   (in),
      .out  (out),
      .ndf  (ndf),
      .hold (hold)
  );

  always #1 clk = ~clk;

  // Run state
  string test_name;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  int r5_checks = 0;
  int change_marks = 0;
  int switches_seen = 0;
  longint cycle = 0;
  longint release_cycle = 0;
  longint watchdog_limit = 0;
  int reset_left = 8;
  bit in_reset = 1'b1;
  bit stop_events = 1'b0;

  // Stream driver and history
  qtime_t tt_drv;
  int unsigned col_key;
  qtime_t ring_tt[RING];
  logic [11:0] ring_cell[RING][LANES];
  int unsigned ring_key[RING];

  // Configuration
  bit line768 = 1'b0;
  int ct[LANES][STS3_PER_LANE];
  int head_of_slot[NSLOT];
  int member_index[NSLOT];
  int members[NSLOT][$];

  // Map and selector model
  int bank_w[2][NSLOT];
  int bank_p[2][NSLOT];
  int bank_m[2][NSLOT];
  int act_bank = 0;
  bit pend = 1'b0;
  bit pend_swapped = 1'b0;
  longint pend_since = 0;
  longint pend_until = 0;
  int swaps_done = 0;
  bit sel[NSLOT];
  int timer[NSLOT];
  bit restore_kind[NSLOT];
  int switches[NSLOT];
  bit revertive = 1'b0;
  int hold_off = 0;
  int wtr = 0;

  // Signal fail and degrade as driven, as latched by the alarm unit and as sampled
  bit sf_drv[NSLOT];
  bit sd_drv[NSLOT];
  bit lost_drv[PORTS];
  bit snap_in[NSLOT];
  bit snap_sd_in[NSLOT];
  bit snap_in_valid = 1'b0;
  bit snap_load = 1'b0;
  bit snap[NSLOT];
  bit snap_sd[NSLOT];
  longint in_row_cycle = 0;

  // Expected sources of the current output row, and each head's source in row 3
  int src_now[NSLOT];
  bit chg_now[NSLOT];
  int row3_src[NSLOT];
  int row_src[NSLOT];
  bit row_whole = 1'b0;

  // Switches and source change marks as the tests look at them
  int row_count = 0;
  int run_first[NSLOT];
  longint switch_cycle[NSLOT];
  int switch_run[NSLOT];
  int switch_rows[9];
  int frame_marks = 0;
  longint late_worst = 0;
  int late_switches = 0;

  int error_kinds[string];

  task automatic fail(string msg);
    string kind;
    errors++;
    kind = msg.substr(0, 9);
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] <= 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  function automatic qtime_t next_tt(qtime_t t);
    qtime_t n;
    n = t;
    if (t.round == 6'(ROUNDS - 1)) begin
      n.round = '0;
      if (t.col == 7'(COLS - 1)) begin
        n.col = '0;
        n.row = (t.row == 4'(ROWS - 1)) ? '0 : t.row + 4'd1;
      end else begin
        n.col = t.col + 7'd1;
      end
    end else begin
      n.round = t.round + 6'd1;
    end
    n.fs = (n.row == 0) && (n.col == 0) && (n.round == 0);
    return n;
  endfunction

  function automatic int ring_at(longint c);
    return int'(c % longint'(RING));
  endfunction

  // Slot geometry
  function automatic int port_of(int slot);
    return line768 ? 0 : (slot % 16) / 4;
  endfunction

  function automatic int head_of(int slot);
    int lane;
    int rnd;
    lane = slot % 16;
    rnd  = slot / 16;
    case (ct[lane][rnd%16])
      0: return slot;
      1: return 16 * (rnd % 16) + lane;
      2: return 16 * (rnd % 4) + lane;
      3: return lane;
      4: return line768 ? (lane % 4) : (lane / 4) * 4;
      default: return 0;
    endcase
  endfunction

  function automatic void build_groups();
    for (int s = 0; s < NSLOT; s++) members[s].delete();
    for (int s = 0; s < NSLOT; s++) begin
      head_of_slot[s] = head_of(s);
      member_index[s] = members[head_of_slot[s]].size();
      members[head_of_slot[s]].push_back(s);
    end
  endfunction

  function automatic int type_of(int slot);
    return ct[slot%16][(slot/16)%16];
  endfunction

  // Concatenation map: want >= 0 gives one type everywhere, else a random valid mix
  task automatic choose_ctype(int want);
    for (int l = 0; l < LANES; l++) for (int r = 0; r < STS3_PER_LANE; r++) ct[l][r] = 0;
    if (want >= 0) begin
      for (int l = 0; l < LANES; l++) for (int r = 0; r < STS3_PER_LANE; r++) ct[l][r] = want;
    end else if (line768 && $urandom_range(3) == 0) begin
      for (int l = 0; l < LANES; l++) for (int r = 0; r < STS3_PER_LANE; r++) ct[l][r] = 5;
    end else begin
      for (int g = 0; g < 4; g++) begin
        int lanes[4];
        for (int i = 0; i < 4; i++) lanes[i] = line768 ? g + 4 * i : 4 * g + i;
        if ($urandom_range(3) == 0) begin
          for (int i = 0; i < 4; i++) for (int r = 0; r < STS3_PER_LANE; r++) ct[lanes[i]][r] = 4;
        end else begin
          for (int i = 0; i < 4; i++) begin
            if ($urandom_range(3) == 0) begin
              for (int r = 0; r < STS3_PER_LANE; r++) ct[lanes[i]][r] = 3;
            end else begin
              for (int c = 0; c < 4; c++) begin
                if ($urandom_range(2) == 0) begin
                  for (int k = 0; k < 4; k++) ct[lanes[i]][c+4*k] = 2;
                end else begin
                  for (int k = 0; k < 4; k++) ct[lanes[i]][c+4*k] = $urandom_range(1);
                end
              end
            end
          end
        end
      end
    end
    for (int l = 0; l < LANES; l++)
      for (int r = 0; r < STS3_PER_LANE; r++) cfg.ctype[l][r] = ctype_e'(ct[l][r]);
    build_groups();
  endtask

  function automatic int random_head_like(int head);
    int pick;
    int size;
    size = members[head].size();
    forever begin
      pick = $urandom_range(NSLOT - 1);
      if (head_of_slot[pick] == pick && members[pick].size() == size && type_of(
              pick
          ) == type_of(
              head
          ))
        return pick;
    end
  endfunction

  // Register access with its answer time checked
  task automatic reg_access(input bit we, input int addr, input int wdata, output int rdata,
                            output bit err, output longint ack_cycle);
    int waited;
    @(negedge clk);
    regs.req   = 1'b1;
    regs.we    = we;
    regs.addr  = 16'(addr);
    regs.wdata = wdata;
    @(negedge clk);
    regs.req = 1'b0;
    waited   = 1;
    while (!regs.ack) begin
      @(negedge clk);
      waited++;
      if (waited > ACK_LIMIT) begin
        fail($sformatf("register %04x not answered within %0d cycles", addr, ACK_LIMIT));
        rdata = 0;
        err = 1'b1;
        ack_cycle = cycle;
        return;
      end
    end
    rdata = regs.rdata;
    err = regs.err;
    ack_cycle = cycle;
  endtask

  task automatic reg_write(int addr, int wdata, bit exp_err = 1'b0);
    int rdata;
    bit err;
    longint at;
    reg_access(1'b1, addr, wdata, rdata, err, at);
    if (err !== exp_err)
      fail($sformatf("write %04x = %08x: err %0d expected %0d", addr, wdata, err, exp_err));
  endtask

  task automatic reg_read(int addr, output int rdata);
    bit err;
    longint at;
    reg_access(1'b0, addr, 0, rdata, err, at);
    if (err !== 1'b0) fail($sformatf("read %04x answered with err", addr));
  endtask

  task automatic reg_expect(int addr, int exp, string what);
    int rdata;
    reg_read(addr, rdata);
    checks++;
    if (rdata !== exp)
      fail($sformatf("%s (%04x): read %08x expected %08x", what, addr, rdata, exp));
  endtask

  function automatic int map_word(int w, int p, int m);
    return w | (p << 16) | (m << 28);
  endfunction

  // Model of a pending swap seen by an access processed in cycle at
  function automatic bit pending_at(longint at);
    if (!pend && !pend_swapped) return 1'b0;
    if (at < pend_since) return 1'b0;
    if (pend_swapped && at > pend_until) return 1'b0;
    return 1'b1;
  endfunction

  // Write one standby entry, refused while a swap is pending
  task automatic write_entry(int slot, int w, int p, int m);
    int rdata;
    bit err;
    longint at;
    bit exp_err;
    reg_access(1'b1, R_STANDBY + 4 * slot, map_word(w, p, m), rdata, err, at);
    exp_err = pending_at(at - 1) || w >= NSLOT || p >= NSLOT || m == 3;
    checks++;
    if (err !== exp_err)
      fail($sformatf("map write slot %0d: err %0d expected %0d", slot, err, exp_err));
    if (!err) begin
      bank_w[1-act_bank][slot] = w;
      bank_p[1-act_bank][slot] = p;
      bank_m[1-act_bank][slot] = m;
    end
  endtask

  task automatic request_swap();
    int rdata;
    bit err;
    longint at;
    reg_access(1'b1, R_SWAP, 1, rdata, err, at);
    if (err) fail("swap request answered with err");
    if (!pending_at(at - 1)) begin
      pend = 1'b1;
      pend_swapped = 1'b0;
      pend_since = at;
    end
  endtask

  task automatic wait_swap_done();
    int rdata;
    int polls = 0;
    do begin
      reg_read(R_SWAP, rdata);
      polls++;
      if (polls > 2 * FRAME / 4) begin
        fail("swap still pending after two frames");
        return;
      end
    end while (rdata[0]);
    if (pend && !pend_swapped) fail("swap finished in the unit before the model");
    checks++;
    if (rdata[8] !== act_bank[0])
      fail($sformatf("active bank %0d expected %0d", rdata[8], act_bank));
  endtask

  // Write a map whose groups take the members of source groups in order
  // mode_sel: a mode, -1 any mode, -2 working or protect
  task automatic write_group_map(int mode_sel, bit random_member_mode);
    for (int h = 0; h < NSLOT; h++) begin
      int w;
      int p;
      int m;
      int shift;
      int size;
      if (head_of_slot[h] != h) continue;
      size = members[h].size();
      w = random_head_like(h);
      p = w;
      for (int tries = 0; tries < 64 && p == w; tries++) p = random_head_like(h);
      shift = (p == w) ? 16 * $urandom_range(ROUNDS - 1, 1) : 0;
      if (mode_sel >= 0) m = mode_sel;
      else if (mode_sel == -1) m = $urandom_range(M_SNCP);
      else m = $urandom_range(M_PROTECT);
      for (int i = 0; i < size; i++) begin
        int mm;
        int ps;
        mm = (i != 0 && random_member_mode) ? $urandom_range(M_SNCP) : m;
        ps = (p == w) ? (members[p][i] + shift) % NSLOT : members[p][i];
        write_entry(members[h][i], members[w][i], ps, mm);
      end
    end
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_out_frames(int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      while (!(out.tt.fs && !in_reset)) @(negedge clk);
    end
  endtask

  // Wait for a position of the input or the output frame
  task automatic wait_in_position(int row, int col);
    @(negedge clk);
    while (!(in.tt.row == 4'(row) && in.tt.col == 7'(col) && in.tt.round == 0)) @(negedge clk);
  endtask

  task automatic wait_out_position(int row, int col);
    @(negedge clk);
    while (!(out.tt.row == 4'(row) && out.tt.col == 7'(col) && out.tt.round == 0)) @(negedge clk);
  endtask

  // Wait until the row snapshot has been taken
  task automatic wait_in_row_start();
    longint last;
    last = in_row_cycle;
    @(negedge clk);
    while (in_row_cycle == last) @(negedge clk);
  endtask

  // Wait for a quiet point of the output frame, away from the boundary column
  task automatic wait_mid_frame();
    @(negedge clk);
    while (!(out.tt.row == 4'd4 && out.tt.col == 7'd10 && out.tt.round == 0)) @(negedge clk);
  endtask

  // Test plan cover points: switch causes, a swap at the switch and the latest declaration
  typedef enum int {
    SW_SF_TO_OK,
    SW_SF_TO_SD,
    SW_SD_TO_OK,
    SW_WTR,
    SW_OTHER
  } switch_cause_e;

  typedef enum int {
    AT_HOLD_OFF,
    AT_SWAP,
    AT_LATE_DECLARATION
  } switch_case_e;

  covergroup cover_sncp with function sample (switch_cause_e cause);
    switch_cause: coverpoint cause {
      bins sf_to_ok = {SW_SF_TO_OK};
      bins sf_to_sd = {SW_SF_TO_SD};
      bins sd_to_ok = {SW_SD_TO_OK};
      bins wtr = {SW_WTR};
    }
  endgroup

  covergroup cover_switch_case with function sample (switch_case_e switch_case);
    switch_case: coverpoint switch_case {
      bins hold_off = {AT_HOLD_OFF};
      bins swap = {AT_SWAP};
      bins late_declaration = {AT_LATE_DECLARATION};
    }
  endgroup

  cover_sncp cover_causes = new;
  cover_switch_case cover_cases = new;
  longint change_cycle[NSLOT];

  // Note a condition change for the switch time cover point
  function automatic void note_change(int s);
    change_cycle[s] = cycle;
  endfunction

  function automatic void sample_switch(int h, int failed, int other, bit restore, bit swapped,
                                        longint o);
    longint declared;
    int w;
    int p;
    w = bank_w[act_bank][h];
    p = bank_p[act_bank][h];
    if (restore) cover_causes.sample(SW_WTR);
    else if (failed == 2 && other == 0) cover_causes.sample(SW_SF_TO_OK);
    else if (failed == 2 && other == 1) cover_causes.sample(SW_SF_TO_SD);
    else if (failed == 1 && other == 0) cover_causes.sample(SW_SD_TO_OK);
    if (!restore && hold_off > 0) cover_cases.sample(AT_HOLD_OFF);
    if (swapped) cover_cases.sample(AT_SWAP);

    // A change just after the snapshot waits for the next one, a whole row later
    declared = change_cycle[w] > change_cycle[p] ? change_cycle[w] : change_cycle[p];
    if (!restore && hold_off == 0 && declared > 0 && o - declared > ROW + LATENCY - LATE_WINDOW &&
        o - declared <= ROW + LATENCY)
      cover_cases.sample(AT_LATE_DECLARATION);
  endfunction

  // Flip signal fail or degrade of the working or protect source of a random output head
  bit with_sd = 1'b0;

  task automatic toggle_random_source();
    int h;
    int s;
    do h = $urandom_range(NSLOT - 1); while (head_of_slot[h] != h);
    s = ($urandom_range(1) != 0) ? bank_p[act_bank][h] : bank_w[act_bank][h];
    if (with_sd && $urandom_range(1) != 0) sd_drv[s] = !sd_drv[s];
    else sf_drv[s] = !sf_drv[s];
    note_change(s);
  endtask

  function automatic int condition(bit sf, bit sd);
    return sf ? 2 : sd ? 1 : 0;
  endfunction

  // Model reset
  task automatic model_reset();
    for (int s = 0; s < NSLOT; s++) begin
      for (int b = 0; b < 2; b++) begin
        bank_w[b][s] = s;
        bank_p[b][s] = s;
        bank_m[b][s] = M_WORKING;
      end
      sel[s] = 1'b0;
      timer[s] = 0;
      restore_kind[s] = 1'b0;
      switches[s] = 0;
      src_now[s] = s;
      chg_now[s] = 1'b0;
      row3_src[s] = s;
      row_src[s] = -1;
      run_first[s] = 0;
      switch_cycle[s] = 0;
      switch_run[s] = 0;
    end
    act_bank = 0;
    pend = 1'b0;
    pend_swapped = 1'b0;
    swaps_done = 0;
    revertive = 1'b0;
    hold_off = 0;
    wtr = 0;
    row_whole = 1'b0;
    snap_in_valid = 1'b0;
    snap_load = 1'b0;
  endtask

  // Check that every output group took all its working or all its protect sources in a row
  task automatic check_r5();
    for (int h = 0; h < NSLOT; h++) begin
      bit all_working;
      bit all_protect;
      if (head_of_slot[h] != h) continue;
      all_working = 1'b1;
      all_protect = 1'b1;
      for (int i = 0; i < members[h].size(); i++) begin
        int s;
        s = members[h][i];
        if (row_src[s] != bank_w[act_bank][s]) all_working = 1'b0;
        if (row_src[s] != bank_p[act_bank][s]) all_protect = 1'b0;
      end
      r5_checks++;
      if (!all_working && !all_protect)
        fail($sformatf("R5: group of head %0d mixed sources in one row", h));
    end
  endtask

  // Selector at an output row start, and the map at a frame start
  task automatic model_row(longint o, int row);
    int new_src[NSLOT];
    bit swapped;
    swapped = 1'b0;
    row_count++;
    if (row == 0 && pend && !pend_swapped && pend_since <= o - SWAP_LEAD) begin
      swapped = 1'b1;
      act_bank = 1 - act_bank;
      pend_swapped = 1'b1;
      pend_until = o + PENDING_TAIL;
      swaps_done++;
    end
    if (snap_in_valid) begin
      snap = snap_in;
      snap_sd = snap_sd_in;
    end
    for (int h = 0; h < NSLOT; h++) begin
      int m;
      int cw;
      int cp;
      int failed;
      int other;
      bit want_switch;
      bit want_restore;
      int run;
      if (head_of_slot[h] != h) continue;
      m = bank_m[act_bank][h];
      cw = condition(snap[bank_w[act_bank][h]], snap_sd[bank_w[act_bank][h]]);
      cp = condition(snap[bank_p[act_bank][h]], snap_sd[bank_p[act_bank][h]]);
      failed = sel[h] ? cp : cw;
      other = sel[h] ? cw : cp;
      want_switch = other < failed;
      want_restore = revertive && sel[h] && cw == 0 && cp == 0;
      run = (restore_kind[h] == want_restore) ? timer[h] : 0;
      restore_kind[h] = want_restore;
      if (run == 0) run_first[h] = row_count;
      if (m != M_SNCP) begin
        sel[h]   = (m == M_PROTECT);
        timer[h] = 0;
      end else if (want_switch || want_restore) begin
        if (run >= 9 * (want_switch ? hold_off : wtr)) begin
          sample_switch(h, failed, other, !want_switch, swapped, o);
          sel[h]   = !sel[h];
          timer[h] = 0;
          if (switches[h] < SWITCHES_MAX) switches[h]++;
          switches_seen++;
          switch_cycle[h] = o;
          switch_run[h] = row_count - run_first[h] + 1;
          switch_rows[row]++;
        end else begin
          timer[h] = run + 1;
        end
      end else begin
        timer[h] = 0;
      end
    end
    for (int s = 0; s < NSLOT; s++) begin
      int h;
      h = head_of_slot[s];
      new_src[s] = sel[h] ? bank_p[act_bank][s] : bank_w[act_bank][s];
    end
    if (row == 3) begin
      for (int s = 0; s < NSLOT; s++) begin
        if (head_of_slot[s] == s) chg_now[s] = new_src[s] != row3_src[s];
        row3_src[s] = new_src[s];
      end
    end
    for (int s = 0; s < NSLOT; s++) src_now[s] = new_src[s];
  endtask

  // Check one output word
  task automatic check_word();
    int k;
    int r;
    k = ring_at(cycle - LATENCY);
    checks++;
    if (out.tt !== ring_tt[k]) fail($sformatf("out.tt %p expected %p", out.tt, ring_tt[k]));
    r = int'(out.tt.round);
    for (int l = 0; l < LANES; l++) begin
      int slot;
      int src;
      int at;
      logic [11:0] got;
      logic [11:0] exp;
      bit exp_change;
      int actual;
      slot = 16 * r + l;
      src  = src_now[slot];
      at   = ring_at(cycle - LATENCY - longint'(r) + longint'(src) / 16);
      exp  = ring_cell[at][src%16];
      got  = {out.ais[l], out.j1[l], out.spe[l], out.mark[l], out.data[l]};
      checks++;
      if (got !== exp)
        fail($sformatf(
             "slot %0d row %0d col %0d: got %03x expected %03x from slot %0d",
             slot,
             out.tt.row,
             out.tt.col,
             got,
             exp,
             src
             ));
      exp_change = chg_now[head_of_slot[slot]] && out.tt.row == 3 && out.tt.col <= 1;
      if (out.src_change[l] !== exp_change)
        fail($sformatf(
             "src_change of slot %0d row %0d col %0d: %0d expected %0d",
             slot,
             out.tt.row,
             out.tt.col,
             out.src_change[l],
             exp_change
             ));
      if (exp_change) begin
        change_marks++;
        frame_marks++;
      end
      actual = int'(got[9:0]) ^ int'(ring_key[k][9:0]);
      if (row_src[slot] < 0) row_src[slot] = actual;
      else if (row_src[slot] != actual)
        fail($sformatf(
             "R5: slot %0d changed source in mid-row (%0d to %0d)", slot, row_src[slot], actual));
    end
  endtask

  task automatic check_quiet();
    checks++;
    if ((out.spe | out.j1 | out.ais | out.mark | out.src_change) !== '0)
      fail("output flags set during the fill after reset");
    for (int l = 0; l < LANES; l++)
      if (out.data[l] !== 8'h00) fail("output byte not zero during the fill");
  endtask

  // Drive the stream and check the output, once per cycle
  always @(posedge clk) cycle <= cycle + 1;

  always @(negedge clk) begin
    // Reset sequencing
    if (reset_left > 0) begin
      if (!in_reset) model_reset();
      reset_left--;
      rst_n = 1'b0;
      in_reset = 1'b1;
    end else if (in_reset) begin
      rst_n = 1'b1;
      in_reset = 1'b0;
      release_cycle = cycle;
    end

    // Output side
    if (!in_reset) begin
      if (out.tt.col == 0 && out.tt.round == 0) begin
        if (row_whole) check_r5();
        if (out.tt.fs) frame_marks = 0;
        model_row(cycle, int'(out.tt.row));
        row_whole = cycle >= release_cycle + WARM;
        for (int s = 0; s < NSLOT; s++) row_src[s] = -1;
      end
      if (cycle >= release_cycle + WARM) check_word();
      else check_quiet();
    end

    // Selector snapshot, latched by the alarm unit at the input row start
    if (snap_load) begin
      for (int s = 0; s < NSLOT; s++) begin
        ca.sel_sf[s%16][s/16] = snap_in[s];
        ca.sel_sd[s%16][s/16] = snap_sd_in[s];
      end
      snap_load = 1'b0;
    end

    // Input side, held like the pointer generator during reset
    if (in_reset) tt_drv = '{fs: 1'b0, row: 4'd8, col: 7'd89, round: 6'd44};
    else tt_drv = next_tt(tt_drv);
    if (tt_drv.round == 0) col_key = $urandom;
    in.tt = tt_drv;
    for (int l = 0; l < LANES; l++) begin
      logic [11:0] value;
      int slot;
      slot = 16 * tt_drv.round + l;
      value[9:0] = 10'(slot) ^ col_key[9:0];
      value[11:10] = 2'($urandom);
      {in.ais[l], in.j1[l], in.spe[l], in.mark[l], in.data[l]} = value;
      ring_cell[ring_at(cycle)][l] = value;
    end
    ring_tt[ring_at(cycle)]  = tt_drv;
    ring_key[ring_at(cycle)] = col_key;
    if (tt_drv.col == 0 && tt_drv.round == 0 && !in_reset) begin
      for (int s = 0; s < NSLOT; s++) begin
        snap_in[s] = sf_drv[s] || lost_drv[port_of(s)];
        snap_sd_in[s] = sd_drv[s];
      end
      snap_in_valid = 1'b1;
      snap_load = 1'b1;
      in_row_cycle = cycle;
    end
  end

  // NDF reports of the transmit overhead unit, one cycle after the H2 of the output head, and
  // the spacing restarts that each report must give for the head's row 3 source
  bit ndf_on = 1'b0;
  int ndf_share = 4;
  logic [LANES-1:0] ndf_next = '0;
  round_t ndf_next_round = '0;
  longint restart_wait[NSLOT][$];
  int ndf_reports = 0;
  int restarts_seen = 0;
  longint restart_worst = 0;

  always @(negedge clk) begin
    ndf.slot = ndf_next;
    ndf.round = ndf_next_round;
    ndf_next = '0;
    ndf_next_round = out.tt.round;
    if (in_reset) begin
      foreach (restart_wait[s]) restart_wait[s].delete();
    end else begin
      // Report a share of the heads at their H2
      if (ndf_on && out.tt.row == 4'd3 && out.tt.col == 7'd1) begin
        for (int l = 0; l < LANES; l++) begin
          int s;
          s = 16 * int'(out.tt.round) + l;
          if (head_of_slot[s] == s && $urandom_range(ndf_share - 1) == 0) begin
            ndf_next[l] = 1'b1;
            restart_wait[row3_src[s]].push_back(cycle);
            ndf_reports++;
          end
        end
      end

      // Match every restart with a report of its source
      for (int l = 0; l < LANES; l++) begin
        if (hold.slot[l]) begin
          int source;
          longint latency;
          source = 16 * int'(hold.round) + l;
          checks++;
          restarts_seen++;
          if (restart_wait[source].size() == 0) begin
            fail($sformatf("spacing restart of slot %0d without a report", source));
          end else begin
            latency = cycle - restart_wait[source].pop_front();
            if (latency > restart_worst) restart_worst = latency;
            if (latency > RESTART_LIMIT)
              fail($sformatf("spacing restart of slot %0d %0d cycles after its report", source,
                             latency));
          end
        end
      end
    end
  end

  task automatic check_restarts_done();
    int left;
    left = 0;
    foreach (restart_wait[s]) left += restart_wait[s].size();
    checks++;
    $display("ndf_scan: %0d reports, %0d restarts, %0d without a restart, worst %0d cycles",
             ndf_reports, restarts_seen, left, restart_worst);
    if (left != 0) fail($sformatf("%0d reports gave no spacing restart", left));
  endtask

  // Reset in mid-traffic
  task automatic pulse_reset(int n);
    @(negedge clk);
    reset_left = n;
    @(negedge clk);
    while (in_reset) @(negedge clk);
  endtask

  function automatic bit any_lost();
    for (int p = 0; p < PORTS; p++) if (lost_drv[p]) return 1'b1;
    return 1'b0;
  endfunction

  // Random signal fail events on source slots and ports
  task automatic sf_events(int min_gap, int max_gap);
    while (!stop_events) begin
      wait_cycles($urandom_range(max_gap, min_gap));
      if (stop_events) break;
      if (any_lost()) begin
        for (int p = 0; p < PORTS; p++) lost_drv[p] = 1'b0;
      end else if ($urandom_range(9) == 0) begin
        lost_drv[line768?0 : $urandom_range(PORTS-1)] = 1'b1;
      end else begin
        toggle_random_source();
      end
    end
  endtask

  task automatic check_selectors(int count);
    wait_mid_frame();
    for (int i = 0; i < count; i++) begin
      int h;
      int rdata;
      do h = $urandom_range(NSLOT - 1); while (head_of_slot[h] != h);
      reg_read(R_SELECT + 4 * h, rdata);
      checks++;
      if (rdata[0] !== sel[h])
        fail($sformatf("SEL_STATE of head %0d: protect %0d expected %0d", h, rdata[0], sel[h]));
      if (rdata[1] !== snap[bank_w[act_bank][h]] || rdata[2] !== snap[bank_p[act_bank][h]])
        fail($sformatf("SEL_STATE of head %0d: SF bits %0d%0d", h, rdata[2], rdata[1]));
      if (rdata[3] !== snap_sd[bank_w[act_bank][h]] || rdata[4] !== snap_sd[bank_p[act_bank][h]])
        fail($sformatf("SEL_STATE of head %0d: SD bits %0d%0d", h, rdata[4], rdata[3]));
      reg_expect(R_SWITCHES + 4 * h, switches[h], $sformatf("SWITCH_COUNT of head %0d", h));
      switches[h] = 0;
      reg_expect(R_SWITCHES + 4 * h, 0, $sformatf("SWITCH_COUNT of head %0d after read", h));
    end
  endtask

  // Tests
  task automatic test_regs();
    int reserved[9] = '{'h0018, 'h0100, 'h0C00, 'h1C00, 'h2FFC, 'h4C00, 'h5000, 'h8000, 'hFFFC};
    $display("regs: reset values");
    reg_expect(R_CTRL, 0, "CTRL");
    reg_expect(R_HOLD_OFF, 0, "HOLD_OFF");
    reg_expect(R_WTR, 0, "WTR");
    reg_expect(R_SWAP, 0, "SWAP");
    reg_expect(R_SWAP_COUNT, 0, "SWAP_COUNT");
    reg_expect(R_COPY, 0, "COPY");
    for (int i = 0; i < 40; i++) begin
      int s;
      s = (i == 0) ? 0 : (i == 1) ? NSLOT - 1 : $urandom_range(NSLOT - 1);
      reg_expect(R_STANDBY + 4 * s, map_word(s, s, 0), "MAP_STANDBY reset");
      reg_expect(R_ACTIVE + 4 * s, map_word(s, s, 0), "MAP_ACTIVE reset");
      reg_expect(R_SELECT + 4 * s, 0, "SEL_STATE reset");
      reg_expect(R_SWITCHES + 4 * s, 0, "SWITCH_COUNT reset");
    end

    $display("regs: settings");
    reg_write(R_CTRL, 32'hFFFF_FFFF);
    reg_expect(R_CTRL, 1, "CTRL");
    reg_write(R_HOLD_OFF, 32'hFFFF_FFFF);
    reg_expect(R_HOLD_OFF, 32'h00FF_FFFF, "HOLD_OFF");
    reg_write(R_WTR, 32'h1234_5678);
    reg_expect(R_WTR, 32'h0034_5678, "WTR");
    reg_write(R_CTRL, 0);
    reg_write(R_HOLD_OFF, 0);
    reg_write(R_WTR, 0);

    $display("regs: reserved offsets");
    foreach (reserved[i]) begin
      reg_write(reserved[i], 32'hFFFF_FFFF);
      reg_expect(reserved[i], 0, "reserved");
    end

    $display("regs: map writes");
    write_entry(5, 768, 3, 0);
    write_entry(5, 3, 1023, 0);
    write_entry(5, 3, 4, 3);
    reg_expect(R_STANDBY + 4 * 5, map_word(5, 5, 0), "MAP_STANDBY after refused writes");
    write_entry(5, 767, 0, 2);
    reg_expect(R_STANDBY + 4 * 5, map_word(767, 0, 2), "MAP_STANDBY after write");
    reg_expect(R_ACTIVE + 4 * 5, map_word(5, 5, 0), "MAP_ACTIVE after standby write");
    reg_write(R_ACTIVE + 4 * 6, map_word(1, 2, 1));
    reg_expect(R_ACTIVE + 4 * 6, map_word(6, 6, 0), "MAP_ACTIVE after write");
    reg_write(R_SWITCHES + 4 * 6, 32'hFFFF);
    reg_expect(R_SWITCHES + 4 * 6, 0, "SWITCH_COUNT after write");
    reg_write(R_STANDBY + 4 * 5, map_word(5, 5, 0));
    bank_w[1][5] = 5;
    bank_p[1][5] = 5;
    bank_m[1][5] = 0;
    wait_out_frames(1);
  endtask

  task automatic test_identity();
    $display("identity: reset map for three frames");
    wait_out_frames(3);
  endtask

  task automatic test_map();
    for (int round_trip = 0; round_trip < 2; round_trip++) begin
      $display("map: random group map %0d with fixed modes and multicast", round_trip);
      write_group_map(-2, 1'b0);
      request_swap();
      wait_swap_done();
      wait_out_frames(2);
    end
    reg_expect(R_SWAP_COUNT, 2, "SWAP_COUNT");
  endtask

  // Sources in the rounds that bypass the buffer RAMs, for the outputs read first and last
  task automatic test_corners();
    int corner_rounds[6] = '{0, 1, 2, 45, 46, 47};
    $display("corners: outputs of the first and last rounds from sources at the column ends");
    for (int pass = 0; pass < 2; pass++) begin
      for (int s = 0; s < NSLOT; s++) begin
        int w;
        int p;
        int r;
        r = s / 16;
        w = 16 * corner_rounds[$urandom_range(5)] + $urandom_range(LANES - 1);
        p = 16 * corner_rounds[$urandom_range(5)] + $urandom_range(LANES - 1);
        if (r > 2 && r < 45 && $urandom_range(1) != 0) w = $urandom_range(NSLOT - 1);
        write_entry(s, w, p, pass);
      end
      request_swap();
      wait_swap_done();
      wait_out_frames(2);
    end
  endtask

  task automatic test_swap();
    fork
      sf_events(3000, 20000);
    join_none
    for (int n = 0; n < 4; n++) begin
      $display("swap: swap %0d at a random point of the frame", n);
      write_group_map(-1, 1'b1);
      wait_cycles($urandom_range(FRAME - 1));
      request_swap();
      wait_swap_done();
      wait_out_frames(1);
    end
    for (int n = 0; n < 2; n++) begin
      $display("swap: acknowledge %0d cycles before the output frame start", 5 - n);
      write_group_map(-1, 1'b1);
      @(negedge clk);
      while (!(out.tt.row == 4'd8 && out.tt.col == 7'd89 && out.tt.round == 6'(40 + n)))
      @(negedge clk);
      request_swap();
      wait_swap_done();
      wait_out_frames(1);
    end
    stop_events = 1'b1;
    wait_out_frames(1);
    reg_expect(R_SWAP_COUNT, 6, "SWAP_COUNT");
    if (change_marks == 0) fail("no source change was marked");
  endtask

  task automatic test_pending();
    int rdata;
    bit err;
    longint at;
    $display("pending: writes and requests while a swap waits");
    write_entry(10, 20, 30, M_WORKING);
    write_entry(20, 10, 10, M_PROTECT);
    wait_mid_frame();
    request_swap();
    write_entry(11, 21, 31, M_WORKING);
    reg_expect(R_STANDBY + 4 * 11, map_word(11, 11, 0), "refused entry unchanged");
    reg_access(1'b0, R_SWAP, 0, rdata, err, at);
    checks++;
    if (rdata[0] !== 1'b1) fail("PENDING not set after the request");
    request_swap();
    for (int i = 0; i < 5; i++) write_entry($urandom_range(NSLOT - 1), 1, 2, M_SNCP);

    $display("pending: poll until the swap is done");
    do begin
      reg_access(1'b0, R_SWAP, 0, rdata, err, at);
      checks++;
      if (rdata[0] !== pending_at(at - 1))
        fail($sformatf(
             "PENDING read %0d in cycle %0d, model %0d", rdata[0], at - 1, pending_at(at - 1)));
      if (!pend_swapped && rdata[0] == 1'b0) fail("PENDING cleared before the swap");
      write_entry(12, 22, 32, M_WORKING);
    end while (rdata[0]);
    reg_expect(R_ACTIVE + 4 * 10, map_word(20, 30, 0), "MAP_ACTIVE after swap");
    reg_expect(R_STANDBY + 4 * 10, map_word(10, 10, 0), "MAP_STANDBY after swap");
    reg_expect(R_STANDBY + 4 * 12, map_word(22, 32, 0), "entry written after the swap");
    reg_expect(R_SWAP_COUNT, 1, "SWAP_COUNT");
    reg_expect(R_SWAP_COUNT, 0, "SWAP_COUNT after read");
    wait_out_frames(2);
  endtask

  task automatic test_sncp(int want);
    $display("sncp: selector on groups of type %0d", want);
    write_group_map(M_SNCP, 1'b1);
    request_swap();
    wait_swap_done();
    wait_cycles($urandom_range(FRAME - 1));
    for (int h = 0; h < NSLOT; h++) if (head_of_slot[h] == h) sf_drv[bank_w[act_bank][h]] = 1'b1;
    fork
      sf_events(2000, 12000);
    join_none
    wait_out_frames(6);
    stop_events = 1'b1;
    wait_out_frames(1);
    check_selectors(12);
    if (switches_seen == 0) fail("no selector switched");
  endtask

  task automatic test_holdoff();
    $display("holdoff: revertive selector with hold-off 2 and wait-to-restore 3");
    reg_write(R_HOLD_OFF, 2);
    reg_write(R_WTR, 3);
    reg_write(R_CTRL, 1);
    hold_off = 2;
    wtr = 3;
    revertive = 1'b1;
    write_group_map(M_SNCP, 1'b0);
    request_swap();
    wait_swap_done();
    for (int f = 0; f < 14; f++) begin
      wait_cycles($urandom_range(FRAME / 2));
      for (int i = 0; i < 40; i++) toggle_random_source();
      wait_out_frames(1);
    end
    check_selectors(12);
    if (switches_seen == 0) fail("no selector switched");
  endtask

  task automatic test_reset();
    int length;
    $display("reset: traffic with a map, selectors and a pending swap");
    write_group_map(-1, 1'b1);
    request_swap();
    wait_swap_done();
    reg_write(R_HOLD_OFF, 7);
    hold_off = 7;
    fork
      sf_events(2000, 8000);
    join_none
    wait_out_frames(1);
    write_group_map(-1, 1'b1);
    request_swap();
    wait_cycles($urandom_range(FRAME / 2));
    stop_events = 1'b1;
    for (int s = 0; s < NSLOT; s++) sf_drv[s] = 1'b0;
    for (int s = 0; s < NSLOT; s++) sd_drv[s] = 1'b0;
    for (int p = 0; p < PORTS; p++) lost_drv[p] = 1'b0;

    $display("reset: pulse in mid-traffic");
    if (!$value$plusargs("reset_cycles=%d", length)) length = $urandom_range(30, 1);
    $display("reset: %0d cycles", length);
    pulse_reset(length);
    reg_expect(R_HOLD_OFF, 0, "HOLD_OFF after reset");
    reg_expect(R_SWAP, 0, "SWAP after reset");
    reg_expect(R_SWAP_COUNT, 0, "SWAP_COUNT after reset");
    for (int i = 0; i < 8; i++) begin
      int s;
      s = $urandom_range(NSLOT - 1);
      reg_expect(R_ACTIVE + 4 * s, map_word(s, s, 0), "MAP_ACTIVE after reset");
      reg_expect(R_STANDBY + 4 * s, map_word(s, s, 0), "MAP_STANDBY after reset");
    end
    wait_out_frames(1);
    $display("reset: a map after the reset");
    write_group_map(-1, 1'b1);
    request_swap();
    wait_swap_done();
    wait_out_frames(2);
  endtask

  // Selector on SF and SD, with random degrade as well as fail
  task automatic test_degrade(int want);
    $display("degrade: selector on SF and SD of groups of type %0d", want);
    with_sd = 1'b1;
    write_group_map(M_SNCP, 1'b1);
    request_swap();
    wait_swap_done();
    wait_cycles($urandom_range(FRAME - 1));
    for (int h = 0; h < NSLOT; h++) begin
      if (head_of_slot[h] == h) begin
        if ($urandom_range(1) != 0) sd_drv[bank_w[act_bank][h]] = 1'b1;
        else sf_drv[bank_w[act_bank][h]] = 1'b1;
      end
    end
    fork
      sf_events(2000, 12000);
    join_none
    wait_out_frames(6);
    stop_events = 1'b1;
    wait_out_frames(1);
    check_selectors(12);
    if (switches_seen == 0) fail("no selector switched");
  endtask

  // Outputs of rounds 0 to 23 select between the slot and the slot 24 rounds on
  function automatic bit worse_head(int h);
    return head_of_slot[h] == h && h / 16 < ROUNDS / 2;
  endfunction

  // Count the selecting heads on protect as the unit reports them
  task automatic count_protect(output int on_protect, output int heads);
    on_protect = 0;
    heads = 0;
    for (int h = 0; h < NSLOT; h++) begin
      int rdata;
      if (!worse_head(h)) continue;
      heads++;
      reg_read(R_SELECT + 4 * h, rdata);
      if (rdata[0]) on_protect++;
      checks++;
      if (rdata[0] !== sel[h]) fail($sformatf("SEL_STATE of head %0d: protect %0d", h, rdata[0]));
    end
  endtask

  // Set one condition on every working and every protect source
  task automatic set_conditions(int working, int protect);
    for (int h = 0; h < NSLOT; h++) begin
      if (!worse_head(h)) continue;
      sf_drv[h] = working == 2;
      sd_drv[h] = working == 1;
      sf_drv[h+NSLOT/2] = protect == 2;
      sd_drv[h+NSLOT/2] = protect == 1;
    end
  endtask

  // An equal or worse protect source never wins, a better one always does
  task automatic test_worse();
    int steps[8][3] = '{
        '{1, 2, 0},
        '{2, 2, 0},
        '{1, 1, 0},
        '{2, 1, 1},
        '{2, 0, 1},
        '{0, 0, 1},
        '{0, 1, 0},
        '{1, 0, 1}
    };
    int on_protect;
    int heads;
    $display("worse: conditions of working and protect on every selecting head");
    for (int s = 0; s < NSLOT; s++) begin
      if (s / 16 < ROUNDS / 2) write_entry(s, s, s + NSLOT / 2, M_SNCP);
      else write_entry(s, s, s, M_WORKING);
    end
    request_swap();
    wait_swap_done();
    foreach (steps[i]) begin
      $display("worse: working condition %0d, protect condition %0d", steps[i][0], steps[i][1]);
      set_conditions(steps[i][0], steps[i][1]);
      wait_out_frames(3);
      count_protect(on_protect, heads);
      $display("worse: %0d of %0d heads on protect", on_protect, heads);
      if (on_protect != (steps[i][2] ? heads : 0))
        fail($sformatf("worse: step %0d left %0d of %0d heads on protect", i, on_protect, heads));
    end
  endtask

  // A selector switch in the frame in which a swap takes effect
  task automatic test_swap_switch();
    $display("swap_switch: switch and swap at the same output frame start");
    hold_off = 0;
    for (int n = 0; n < 4; n++) begin
      write_group_map(M_SNCP, 1'b0);
      wait_mid_frame();
      request_swap();
      // Fail the new working sources for the selector sample before the swap boundary
      @(negedge clk);
      while (!(in.tt.row == 4'd8 && in.tt.col == 7'd89 && in.tt.round == 6'd30)) @(negedge clk);
      for (int h = 0; h < NSLOT; h++) begin
        if (head_of_slot[h] != h) continue;
        sf_drv[bank_w[1-act_bank][h]] = (n % 2 == 0);
        sf_drv[bank_p[1-act_bank][h]] = (n % 2 != 0);
      end
      wait_swap_done();
      wait_out_frames(2);
    end
    if (switches_seen == 0) fail("no selector switched");
    if (change_marks == 0) fail("no source change was marked");
  endtask

  // Conditions declared a few cycles after the row snapshot, the slowest switch
  task automatic test_late_snapshot();
    $display("late_snapshot: SF and SD declared just after the row snapshot");
    hold_off = 0;
    write_group_map(M_SNCP, 1'b0);
    request_swap();
    wait_swap_done();
    for (int n = 0; n < 3; n++) begin
      longint snapshot_cycle;
      longint declared;
      longint expected;
      int switched;
      wait_mid_frame();
      wait_in_row_start();
      repeat ((n == 0) ? 1 : $urandom_range(40, 1)) @(negedge clk);
      snapshot_cycle = in_row_cycle;
      declared = cycle;

      // SF on working, then SF on protect, then SD on working
      for (int h = 0; h < NSLOT; h++) begin
        if (head_of_slot[h] != h) continue;
        sf_drv[bank_w[act_bank][h]] = (n == 0);
        sd_drv[bank_w[act_bank][h]] = (n == 2);
        sf_drv[bank_p[act_bank][h]] = (n == 1);
        sd_drv[bank_p[act_bank][h]] = 1'b0;
        note_change(bank_w[act_bank][h]);
        note_change(bank_p[act_bank][h]);
      end
      wait_cycles(2 * ROW);

      // Every switch at the output row of the next row snapshot
      expected = snapshot_cycle + ROW + LATENCY;
      switched = 0;
      for (int h = 0; h < NSLOT; h++) begin
        if (head_of_slot[h] != h || switch_cycle[h] <= declared) continue;
        switched++;
        checks++;
        if (switch_cycle[h] != expected)
          fail($sformatf(
               "late_snapshot: head %0d switched %0d cycles after the condition, expected %0d",
               h,
               switch_cycle[h] - declared,
               expected - declared
               ));
      end
      $display("late_snapshot: pass %0d, %0d heads switched %0d cycles after the condition", n,
               switched, expected - declared);
      if (switched == 0) fail($sformatf("late_snapshot: no head switched in pass %0d", n));
      if (expected - declared > late_worst) late_worst = expected - declared;
      late_switches += switched;
      check_selectors(12);
    end

    // Add the selector latency of the alarm unit and compare with one frame
    $display("late_snapshot: %0d switches, worst %0d cycles from the condition to the new source",
             late_switches, late_worst);
    $display("late_snapshot: with the selector latency of %0d cycles, %0d cycles (%.2f us) of %0d (125 us)",
             SELECT_LATENCY, late_worst + SELECT_LATENCY,
             real'(late_worst + SELECT_LATENCY) * CYCLE_NS / 1000.0, FRAME);
    checks++;
    if (late_worst > ROW + LATENCY) fail("late_snapshot: a switch took longer than one row");
    if (late_worst + SELECT_LATENCY > FRAME) fail("late_snapshot: a switch took longer than 125 us");
  endtask

  // A hold-off of h frames switches at row 9h + 1 of an unbroken run
  task automatic test_holdoff_rows();
    int frames;
    frames = $urandom_range(3, 1);
    $display("holdoff_rows: hold-off %0d frames, switches expected at row %0d of the run", frames,
             9 * frames + 1);
    reg_write(R_HOLD_OFF, frames);
    hold_off = frames;
    write_group_map(M_SNCP, 1'b0);
    request_swap();
    wait_swap_done();
    for (int n = 0; n < 2; n++) begin
      longint declared;
      longint expected;
      int switched;
      wait_in_row_start();
      wait_cycles($urandom_range(ROW - 2, 1));
      declared = cycle;
      expected = in_row_cycle + ROW + LATENCY + longint'(9 * frames * ROW);
      for (int h = 0; h < NSLOT; h++) begin
        if (head_of_slot[h] != h) continue;
        sf_drv[bank_w[act_bank][h]] = (n == 0);
        sf_drv[bank_p[act_bank][h]] = (n != 0);
      end
      wait_cycles((9 * frames + 2) * ROW);
      switched = 0;
      for (int h = 0; h < NSLOT; h++) begin
        if (head_of_slot[h] != h || switch_cycle[h] <= declared) continue;
        switched++;
        checks++;
        if (switch_cycle[h] != expected || switch_run[h] != 9 * frames + 1)
          fail($sformatf(
               "holdoff_rows: head %0d switched at row %0d of its run, %0d cycles late",
               h,
               switch_run[h],
               switch_cycle[h] - expected
               ));
      end
      $display("holdoff_rows: pass %0d, %0d heads switched at row %0d of the run", n, switched,
               9 * frames + 1);
      if (switched == 0) fail($sformatf("holdoff_rows: no head switched in pass %0d", n));
    end
    check_selectors(12);
  endtask

  // Set the condition of every working and every protect source of the pair map
  task automatic set_pairs(bit working_sf, bit protect_sf);
    for (int s = 0; s < NSLOT / 2; s++) begin
      sf_drv[s] = working_sf;
      sf_drv[s+NSLOT/2] = protect_sf;
    end
  endtask

  task automatic expect_marks(string what, int expected);
    checks++;
    $display("src_change: %s, %0d marks", what, frame_marks);
    if (frame_marks != expected)
      fail($sformatf("src_change: %s, %0d marks, expected %0d", what, frame_marks, expected));
  endtask

  task automatic expect_switch_rows(string what, int row, int expected);
    checks++;
    if (switch_rows[row] != expected)
      fail($sformatf("src_change: %s, %0d switches at row %0d, expected %0d", what,
                     switch_rows[row], row, expected));
  endtask

  // NDF marks of switches before and after row 3, and of a switch and a switch back
  task automatic test_src_change();
    int heads;
    $display("src_change: heads of rounds 0 to 23 between slot s and slot s + 384");
    hold_off = 0;
    heads = NSLOT / 2;
    for (int s = 0; s < NSLOT; s++) begin
      if (s < NSLOT / 2) write_entry(s, s, s + NSLOT / 2, M_SNCP);
      else write_entry(s, s, s, M_WORKING);
    end
    request_swap();
    wait_swap_done();
    wait_out_frames(1);

    $display("src_change: switch at row 2, marked in the same frame");
    foreach (switch_rows[r]) switch_rows[r] = 0;
    wait_in_position(1, 10);
    set_pairs(1'b1, 1'b0);
    wait_out_position(3, 2);
    expect_switch_rows("row 2", 2, heads);
    expect_marks("frame of the switch at row 2", 2 * heads);
    wait_out_frames(1);
    wait_out_position(3, 2);
    expect_marks("frame after the switch at row 2", 0);

    $display("src_change: switch at row 5, marked in the next frame");
    foreach (switch_rows[r]) switch_rows[r] = 0;
    wait_in_position(4, 10);
    set_pairs(1'b0, 1'b1);
    wait_out_position(8, 10);
    expect_switch_rows("row 5", 5, heads);
    expect_marks("frame of the switch at row 5", 0);
    wait_out_frames(1);
    wait_out_position(3, 2);
    expect_marks("frame after the switch at row 5", 2 * heads);

    $display("src_change: switch at row 5 and back at row 7, not marked");
    foreach (switch_rows[r]) switch_rows[r] = 0;
    wait_in_position(4, 10);
    set_pairs(1'b1, 1'b0);
    wait_in_position(6, 10);
    set_pairs(1'b0, 1'b1);
    wait_out_position(8, 10);
    expect_switch_rows("switch", 5, heads);
    expect_switch_rows("switch back", 7, heads);
    wait_out_frames(1);
    wait_out_position(3, 2);
    expect_marks("frame after the switch and switch back", 0);
    check_selectors(12);
  endtask

  // NDF reports under swaps, selector switches, multicast and a reset in mid-frame
  task automatic test_ndf_scan();
    int shared;
    $display("ndf_scan: random map, reports for a quarter of the heads in every frame");
    write_group_map(-1, 1'b0);
    shared = 0;
    for (int h = 0; h < NSLOT && shared < 8; h++) begin
      if (head_of_slot[h] == h && members[h].size() == 1 && h != 0) begin
        write_entry(h, 0, bank_p[1-act_bank][h], bank_m[1-act_bank][h]);
        shared++;
      end
    end
    $display("ndf_scan: %0d heads also fed by slot 0", shared);
    request_swap();
    wait_swap_done();
    ndf_on = 1'b1;
    fork
      sf_events(2000, 12000);
    join_none
    wait_out_frames(3);

    $display("ndf_scan: swap while reports arrive");
    write_group_map(-1, 1'b0);
    wait_mid_frame();
    request_swap();
    wait_swap_done();
    wait_out_frames(2);

    $display("ndf_scan: every head reported in one frame");
    ndf_share = 1;
    wait_out_frames(1);
    ndf_share = 4;
    wait_out_frames(1);

    $display("ndf_scan: reset in row 3 with reports pending");
    wait_out_position(3, 6);
    stop_events = 1'b1;
    for (int s = 0; s < NSLOT; s++) sf_drv[s] = 1'b0;
    for (int s = 0; s < NSLOT; s++) sd_drv[s] = 1'b0;
    for (int p = 0; p < PORTS; p++) lost_drv[p] = 1'b0;
    pulse_reset($urandom_range(30, 1));
    wait_out_frames(3);
    ndf_on = 1'b0;
    wait_cycles(int'(RESTART_LIMIT));
    check_restarts_done();
    if (ndf_reports == 0 || restarts_seen == 0) fail("no reports made");
  endtask

  // Swap heads into SNCP mode on the source they already have
  task automatic test_sncp_entry();
    int heads[4] = '{0, 256, 320, 512};
    $display("sncp_entry: swap four heads from working into SNCP on the same source");
    for (int i = 0; i < 4; i++) write_entry(heads[i], heads[i], heads[i] + 4, M_SNCP);
    wait_mid_frame();
    request_swap();
    wait_swap_done();
    wait_out_frames(3);
    if (change_marks != 0) fail($sformatf("%0d source changes marked", change_marks));
  endtask

  // Copy of the active bank and the requests refused during it
  task automatic test_copy();
    int rdata;
    bit err;
    longint at;
    longint start;
    $display("copy: random map, swap, then copy the active bank");
    write_group_map(-1, 1'b1);
    request_swap();
    wait_swap_done();
    for (int n = 0; n < 3; n++) begin
      write_group_map(-1, 1'b1);
      wait_cycles($urandom_range(FRAME / 4));
      reg_access(1'b1, R_COPY, 1, rdata, err, start);
      if (err) fail("copy request answered with err");

      $display("copy: requests while the copy runs are refused");
      reg_access(1'b1, R_STANDBY + 4 * $urandom_range(NSLOT - 1), map_word(1, 2, 0), rdata, err,
                 at);
      checks++;
      if (!err) fail("MAP_STANDBY write accepted during the copy");
      reg_access(1'b1, R_SWAP, 1, rdata, err, at);
      checks++;
      if (!err) fail("swap request accepted during the copy");
      reg_access(1'b1, R_COPY, 1, rdata, err, at);
      checks++;
      if (!err) fail("copy request accepted during the copy");
      reg_access(1'b0, R_COPY, 0, rdata, err, at);
      checks++;
      if (rdata[0] !== 1'b1) fail("COPY.BUSY not set during the copy");
      reg_access(1'b0, R_SWAP, 0, rdata, err, at);
      checks++;
      if (rdata[0] !== 1'b0) fail("refused swap request left PENDING set");
      do begin
        reg_access(1'b0, R_COPY, 0, rdata, err, at);
      end while (rdata[0] && at - start < 4 * COPY_LIMIT);
      $display("copy: BUSY read 0 %0d cycles after the acknowledge", at - start);
      checks++;
      if (at - start > COPY_LIMIT + 4) fail($sformatf("copy took %0d cycles", at - start));
      for (int s = 0; s < NSLOT; s++) begin
        bank_w[1-act_bank][s] = bank_w[act_bank][s];
        bank_p[1-act_bank][s] = bank_p[act_bank][s];
        bank_m[1-act_bank][s] = bank_m[act_bank][s];
      end
      for (int i = 0; i < 48; i++) begin
        int s;
        s = $urandom_range(NSLOT - 1);
        reg_expect(R_STANDBY + 4 * s, map_word(
                   bank_w[act_bank][s], bank_p[act_bank][s], bank_m[act_bank][s]),
                   "MAP_STANDBY after copy");
      end

      $display("copy: change a few entries and swap");
      for (int i = 0; i < 8; i++) begin
        int s;
        s = $urandom_range(NSLOT - 1);
        if (head_of_slot[s] == s && members[s].size() == 1)
          write_entry(s, $urandom_range(NSLOT - 1), $urandom_range(NSLOT - 1), $urandom_range(M_SNCP
                      ));
      end
      request_swap();
      $display("copy: copy request while the swap is pending is refused");
      reg_access(1'b1, R_COPY, 1, rdata, err, at);
      checks++;
      if (!err) fail("copy request accepted while a swap is pending");
      wait_swap_done();
      wait_out_frames(2);
    end
  endtask

  // Cycle watchdog
  always @(negedge clk) begin
    if (watchdog_limit != 0 && cycle > watchdog_limit) begin
      $error("watchdog expired after %0d cycles", cycle);
      $display("TEST %s FAIL", test_name);
      $finish;
    end
  end

  // Progress
  always @(negedge clk) begin
    if (!in_reset && out.tt.fs)
      $display("[%0d] frame start, %0d checks, %0d errors", cycle, checks, errors);
  end

  initial begin
    int want;
    if (!$value$plusargs("test=%s", test_name)) test_name = "identity";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ctype=%d", want)) want = -1;
    line768 = $test$plusargs("mode768") != 0;
    void'($urandom(seed));
    $display("TEST %s seed %0d mode %s", test_name, seed, line768 ? "1x768" : "4x192");

    ndf.slot = '0;
    ndf.round = '0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    cfg.mode = line768 ? LINE_1X768 : LINE_4X192;
    cfg.std = '0;
    cfg.vote_8of10 = '0;
    cfg.restart = '0;
    ca.sel_sf = '0;
    ca.sel_sd = '0;
    for (int s = 0; s < NSLOT; s++) sf_drv[s] = 1'b0;
    for (int s = 0; s < NSLOT; s++) sd_drv[s] = 1'b0;
    for (int s = 0; s < NSLOT; s++) snap_sd[s] = 1'b0;
    for (int p = 0; p < PORTS; p++) lost_drv[p] = 1'b0;
    model_reset();
    for (int s = 0; s < NSLOT; s++) snap[s] = 1'b0;

    case (test_name)
      "sncp", "holdoff", "degrade": choose_ctype(want);
      "identity", "regs", "corners", "worse", "src_change": choose_ctype(0);
      default: choose_ctype(want);
    endcase
    watchdog_limit = 24 * FRAME;
    if (test_name == "worse" || test_name == "copy") watchdog_limit = 48 * FRAME;

    // Leave reset and let the tables clear
    while (in_reset) @(negedge clk);
    wait_cycles(int'(WARM));

    case (test_name)
      "regs": test_regs();
      "identity": test_identity();
      "map": test_map();
      "swap": test_swap();
      "corners": test_corners();
      "pending": test_pending();
      "sncp": test_sncp(want);
      "holdoff": test_holdoff();
      "reset": test_reset();
      "degrade": test_degrade(want);
      "worse": test_worse();
      "swap_switch": test_swap_switch();
      "copy": test_copy();
      "sncp_entry": test_sncp_entry();
      "late_snapshot": test_late_snapshot();
      "holdoff_rows": test_holdoff_rows();
      "src_change": test_src_change();
      "ndf_scan": test_ndf_scan();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    $display("%0d checks, %0d R5 checks, %0d source change marks, %0d selector switches", checks,
             r5_checks, change_marks, switches_seen);
    if (errors == 0 && checks > 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $error("%0d errors", errors);
      $display("TEST %s FAIL", test_name);
    end
    $finish;
  end

endmodule

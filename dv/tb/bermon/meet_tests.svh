  // Visits of one slot in consecutive cycles

  localparam int PAIR_KINDS = 4;
  localparam int READ_LANE = LANES - 1;
  localparam int READ_PROBES = 6;

  // Send a record of a slot on its lane in this cycle
  task automatic send_record(input int lane, input int round, input bit path, input int errors);
    if (path) begin
      poh_evt_t evt = '0;
      evt.b3_errors = 4'(errors);
      evt.rei = 4'(9 - errors);
      evt.rdi = (errors == 8);
      poh_evt.valid[lane] = 1'b1;
      poh_evt.round[lane] = round_t'(round);
      poh_evt.evt[lane] = evt;
      model_poh(lane, round, evt);
    end else begin
      ptr_evt_t evt = '0;
      evt.inc = errors % 2 == 1;
      evt.dec = errors % 2 == 0;
      evt.lop = (errors == 8);
      ptr_evt.valid[lane] = 1'b1;
      ptr_evt.round[lane] = round_t'(round);
      ptr_evt.evt[lane]   = evt;
      model_ptr(lane, round, evt);
    end
  endtask

  // Send two records of one slot per lane, gap cycles apart, in every order of the two kinds
  task automatic record_pairs(input int gap, input int kind_shift);
    int round_of[LANES];
    for (int l = 0; l < LANES; l++) round_of[l] = $urandom_range(0, ROUNDS - 1);
    for (int c = 0; c <= gap; c++) begin
      @(negedge clk);
      idle_inputs();
      for (int l = 0; l < LANES; l++) begin
        int kind = (l + kind_shift) % PAIR_KINDS;
        if (c == 0) send_record(l, round_of[l], kind == 0 || kind == 2, 4);
        if (c == gap) send_record(l, round_of[l], kind == 0 || kind == 3, 4);
      end
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // Read or clear a slot's entry in the visit right after or right before a record of the slot
  task automatic access_pairs(input int count);
    for (int n = 0; n < count; n++) begin
      int l = $urandom_range(0, LANES - 1);
      int r = $urandom_range(0, ROUNDS - 1);
      int s = 16 * r + l;
      int table_index = $urandom_range(0, PATH_TABLES - 1);
      bit read_first = n % 2 == 1;
      bit clear = n % 4 >= 2;
      int latency;
      logic [15:0] addr = clear ? PATH_TCA + 16'(4 * s) : 16'(((table_index + 1) << 12) + 4 * s);
      logic [31:0] expected;
      logic [31:0] value;

      // Hand the access over in the cycle after the record, or send the record in the cycle
      // after the access's own visit
      @(negedge clk);
      if (!read_first) send_record(l, r, n % 3 != 0, 4);
      if (clear) for (int t = 0; t < PATH_TABLES; t++) exp_tca[s][t] = 0;
      expected = clear ? 0 : (snap_valid_m ? 32'(snap_path[s][table_index]) : 0);
      regs.req = 1'b1;
      regs.we = clear;
      regs.addr = addr;
      regs.wdata = 32'h3F;
      latency = 0;
      do begin
        @(negedge clk);
        latency++;
        idle_inputs();
        regs.req = 1'b0;
        if (latency == 2 && read_first) send_record(l, r, n % 3 != 0, 4);
      end while (!regs.ack && latency < 60);
      value = regs.rdata;
      if (!clear && value !== expected) begin
        fail($sformatf("slot %0d table %0d read %s a record: %0d, expected %0d", s,
                       table_index + 1, read_first ? "before" : "after", value, expected));
      end
      expect_latency(latency, TABLE_LATENCY, read_first ? "access before a record" :
                                                          "access after a record");
      if (clear) reg_expect(PATH_TCA + 16'(4 * s), tca_of(s), "PATH_TCA after a clear beside a record");
    end
  endtask

  // Raise the strobe in this cycle and send same-slot pairs on both sides of the swap
  task automatic edge_pairs();
    int round_of[LANES];
    int first_of[LANES];
    for (int l = 0; l < LANES; l++) begin
      round_of[l] = $urandom_range(0, ROUNDS - 1);
      first_of[l] = STROBE_TO_SWAP - 2 + l % 4;
    end
    @(negedge clk);
    pm_strobe = 1'b1;
    for (int i = 0; i < STROBE_TO_SWAP + 6; i++) begin
      if (i > 0) @(negedge clk);
      idle_inputs();
      if (i == STROBE_TO_SWAP) model_edge();
      for (int l = 0; l < LANES; l++) begin
        if (i == first_of[l] || i == first_of[l] + 1) send_record(l, round_of[l], l % 8 < 4, 3);
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (GAP_CYCLES) @(negedge clk);
    pm_strobe = 1'b0;
    repeat (SWEEP_CYCLES + GAP_CYCLES) @(negedge clk);
    $display("[%0t] second %0d begins with same-slot pairs across the swap", $time, seconds_m);
  endtask

  // Compare SF and SD of every slot with the model
  task automatic check_sfsd(input string when);
    int previous = errors;
    int failing = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [31:0] state = path_state_of(s);
      if (state[0]) failing++;
      if (sfsd.sf[s%16][s/16] !== state[0] || sfsd.sd[s%16][s/16] !== state[1]) begin
        fail($sformatf("%s: slot %0d sf %0b sd %0b, expected %0b %0b", when, s,
                       sfsd.sf[s%16][s/16], sfsd.sd[s%16][s/16], state[0], state[1]));
      end
    end
    $display("[%0t] SF and SD of every slot checked %s, %0d with SF, %0d mismatches", $time, when,
             failing, errors - previous);
  endtask

  // Test: records, reads and clears of one slot in consecutive cycles, within a second and
  // across the swap
  task automatic test_visit_meet();
    bit done;
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    repeat (SWEEP_CYCLES + 4) @(negedge clk);

    // EXC needs both records of a pair, and a threshold crossing needs the sum
    write_settings(PATH_CFG, '{7, 2, 8, 1, 8000, 25, 8, 2, 1}, 1'b1);
    path_threshold = '{8, 10, 1, 1, 2, 2};
    write_thresholds();
    strobe_edge();
    for (int pass = 0; pass < 4; pass++) begin
      for (int gap = 1; gap <= 3; gap++) begin
        for (int shift = 0; shift < PAIR_KINDS; shift++) begin
          record_pairs(gap, shift);
          repeat (4) @(negedge clk);
        end
        check_sfsd($sformatf("after pairs %0d cycles apart", gap));
      end
      access_pairs(16);
      check_alerts();
      edge_pairs();
      done = 1'b0;
      check_snapshot(done);
      check_alerts();
    end
    strobe_edge();
    done = 1'b0;
    check_snapshot(done);
  endtask

  // Test: one record per lane placed around the bank sweep that follows a swap
  task automatic test_sweep_meet();
    bit done;
    int passes = 6;
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    repeat (SWEEP_CYCLES + 4) @(negedge clk);
    path_threshold = '{1, 1, 1, 1, 1, 1};
    write_thresholds();
    strobe_edge();
    repeat (SWEEP_CYCLES + GAP_CYCLES) @(negedge clk);
    strobe_edge();
    repeat (SWEEP_CYCLES + GAP_CYCLES) @(negedge clk);
    for (int pass = 0; pass < passes; pass++) begin
      int round_of[LANES];
      int at[LANES];
      int read_at[READ_PROBES];
      int read_round[READ_PROBES];
      int reading = -1;
      int asked_at = 0;
      int last = 0;

      // Offsets of 15 lanes cover 15 sweep positions; the passes move them on
      for (int l = 0; l < READ_LANE; l++) begin
        int offset = -2 + (l + LANES * pass) % 34;
        round_of[l] = $urandom_range(2, ROUNDS - 3);
        at[l] = STROBE_TO_SWAP + round_of[l] + offset;
        if (at[l] > last) last = at[l];
      end

      // Table reads of the last lane, whose own visits meet its sweep at moving offsets. Each
      // visit before them holds the sweep back by one cycle.
      for (int k = 0; k < READ_PROBES; k++) begin
        read_round[k] = 2 + 7 * k;
        read_at[k] = STROBE_TO_SWAP + read_round[k] + k - 2 + (READ_PROBES * pass + k) % 36;
        if (read_at[k] + TABLE_LATENCY > last) last = read_at[k] + TABLE_LATENCY;
      end
      $display("[%0t] pass %0d: one record per lane and %0d reads around the sweep", $time, pass,
               READ_PROBES);
      @(negedge clk);
      pm_strobe = 1'b1;
      for (int i = 0; i <= last; i++) begin
        if (i > 0) @(negedge clk);
        idle_inputs();
        regs.req = 1'b0;
        if (i == STROBE_TO_SWAP) model_edge();
        if (i == GAP_CYCLES) pm_strobe = 1'b0;
        for (int l = 0; l < READ_LANE; l++) begin
          if (i == at[l]) send_record(l, round_of[l], (l + pass) % 2 == 0, 1 + (l + pass) % 8);
        end

        // Check an answer, and ask so that the access is handed over in the read cycle
        if (reading >= 0 && regs.ack) begin
          int s = 16 * read_round[reading] + READ_LANE;
          int table_index = (reading + pass) % PATH_TABLES;
          logic [31:0] expected = snap_valid_m ? 32'(snap_path[s][table_index]) : 0;
          if (regs.rdata !== expected) begin
            fail($sformatf("slot %0d table %0d read beside the sweep: %0d, expected %0d", s,
                           table_index + 1, regs.rdata, expected));
          end
          expect_latency(i - asked_at, TABLE_LATENCY, "read beside the sweep");
          reading = -1;
        end
        for (int k = 0; k < READ_PROBES; k++) begin
          if (i == read_at[k] - 1) begin
            int s = 16 * read_round[k] + READ_LANE;
            regs.req = 1'b1;
            regs.we = 1'b0;
            regs.addr = 16'((((k + pass) % PATH_TABLES + 1) << 12) + 4 * s);
            reading = k;
            asked_at = i;
          end
        end
      end
      if (reading >= 0) fail("a read beside the sweep was not answered");
      @(negedge clk);
      idle_inputs();
      pm_strobe = 1'b0;
      repeat (SWEEP_CYCLES + 2 * GAP_CYCLES) @(negedge clk);
      done = 1'b0;
      check_snapshot(done);
      check_alerts();
    end
    strobe_edge();
    done = 1'b0;
    check_snapshot(done);
  endtask

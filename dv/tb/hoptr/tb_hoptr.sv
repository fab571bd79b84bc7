// Pointer interpreter testbench

module tb_hoptr;
  import aoh_pkg::*;
  import hoptr_model_pkg::*;

  localparam int FRAME_CYCLES = CYCLES_PER_FRAME;
  localparam int LATENCY = 3;
  localparam int START_CYCLE = -40;
  localparam int RESET_END = -30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_rx_stream_if stream_in ();
  aoh_rx_stream_if stream_out ();
  aoh_ptr_evt_if evt ();

  aoh_hoptr dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg),
      .regs (regs),
      .in   (stream_in),
      .out  (stream_out),
      .evt  (evt)
  );

  always #1 clk = ~clk;

  // Test settings
  string test_name;
  int seed;
  int frames;
  int errors;
  int watchdog_cycles;
  int trace_slot;
  int reset_end;
  int sweep_end;
  real ber;

  // Per-slot stimulus of the current frame
  logic [15:0] words[SLOTS];
  bit held[QUARTERS];
  int head_of[SLOTS];
  bit is_member[SLOTS];
  bit sdh_port[PORTS];

  // Transmitter view of each head
  int tx_pointer[SLOTS];
  int tx_since_adjust[SLOTS];
  int tx_ais_left[SLOTS];
  int tx_new_pointer[SLOTS];
  int tx_new_left[SLOTS];
  bit tx_garbage[SLOTS];

  // Model and the records seen
  slot_model_t model[SLOTS];
  slot_model_t model_prev[SLOTS];
  int model_frame_no;
  record_t expected[SLOTS];
  marking_t marking[SLOTS];
  marking_t marking_next[SLOTS];
  record_t seen[int];

  // Stream bookkeeping
  int cycle;
  int frame;
  int check_from;
  byte_t [LANES-1:0] data_history[LATENCY+1];
  longint checked_bytes;
  longint marked_bytes;
  longint checked_records;
  longint event_count;
  longint j1_count;
  longint poh_count;
  longint ais_records;
  longint lop_records;
  int ack_cycle;

  function automatic int slot_of(input int lane, input int round);
    return 16 * round + lane;
  endfunction

  // Stream cycle of the current negative edge
  function automatic int now_cycle();
    return int'($time / 2) + START_CYCLE - 1;
  endfunction

  // Cycle in which the record of a slot for a frame leaves the unit
  function automatic int record_cycle(input int at_frame, input int slot);
    return at_frame * FRAME_CYCLES + 3 * CYCLES_PER_ROW + ROUNDS + slot / 16 + LATENCY;
  endfunction

  // First cycle from a given one on in which the output carries the round of a slot
  function automatic int turn_cycle(input int from, input int slot);
    int c = from;
    while (int'(position(c - LATENCY).round) != slot / 16) c++;
    return c;
  endfunction

  // Cycle in which the H1 byte of a slot for a frame arrives on the input
  function automatic int h1_cycle(input int at_frame, input int slot);
    return at_frame * FRAME_CYCLES + 3 * CYCLES_PER_ROW + slot / 16;
  endfunction

  // Model state that a register read answered in a cycle sees: a read answered with the record
  // of the frame comes before the frame's update
  function automatic slot_model_t model_seen(input int slot, input int at_cycle);
    int at_frame = at_cycle / FRAME_CYCLES;
    if (model_frame_no == at_frame && at_cycle <= record_cycle(at_frame, slot)) return model_prev[slot];
    return model[slot];
  endfunction

  function automatic logic [31:0] status_of(input slot_model_t m, input int slot);
    return {
      6'd0,
      is_member[slot] ? 10'd0 : 10'(m.active),
      10'd0,
      m.ones,
      is_member[slot],
      2'd0,
      2'(int'(m.state))
    };
  endfunction

  function automatic int lane_port_of(input int lane);
    return (cfg.mode == LINE_1X768) ? 0 : lane / 4;
  endfunction

  function automatic logic [1:0] ss_bits(input int slot);
    return sdh_port[lane_port_of(slot%16)] ? 2'b10 : 2'b00;
  endfunction

  // Pointer words as a transmitter sends them
  function automatic logic [15:0] normal_word(input int slot, input int pointer);
    return {4'b0110, ss_bits(slot), 10'(pointer)};
  endfunction

  function automatic logic [15:0] ndf_word(input int slot, input int pointer);
    return {4'b1001, ss_bits(slot), 10'(pointer)};
  endfunction

  function automatic logic [15:0] inc_word(input int slot, input int pointer);
    return {4'b0110, ss_bits(slot), 10'(pointer) ^ I_MASK};
  endfunction

  function automatic logic [15:0] dec_word(input int slot, input int pointer);
    return {4'b0110, ss_bits(slot), 10'(pointer) ^ D_MASK};
  endfunction

  function automatic logic [15:0] ci_word(input int slot);
    return {4'b1001, ss_bits(slot), 10'h3ff};
  endfunction

  function automatic logic [15:0] flip_bits(input logic [15:0] word, input real rate);
    int threshold = int'(rate * 1.0e6);
    for (int i = 0; i < 16; i++) begin
      if ($urandom_range(0, 999_999) < threshold) word[i] = !word[i];
    end
    return word;
  endfunction

  // Build the head map from the concatenation configuration
  function automatic void map_groups();
    for (int s = 0; s < SLOTS; s++) begin
      int lane = s % 16;
      int round = s / 16;
      ctype_e ct = cfg.ctype[lane][round%16];
      int hr = int'(head_round(ct, round_t'(round)));
      int hl = int'(head_lane(ct, lane_t'(lane), cfg.mode));
      head_of[s]   = slot_of(hl, hr);
      is_member[s] = (head_of[s] != s);
    end
  endfunction

  function automatic void set_all(input ctype_e ct);
    for (int l = 0; l < LANES; l++) begin
      for (int p = 0; p < STS3_PER_LANE; p++) cfg.ctype[l][p] = ct;
    end
  endfunction

  // Pick a legal random concatenation map
  function automatic void random_map();
    if (cfg.mode == LINE_1X768) begin
      int pick = $urandom_range(0, 3);
      if (pick == 0) begin
        set_all(CT_STS768C);
        return;
      end
      for (int m = 0; m < 4; m++) begin
        if ($urandom_range(0, 1) == 1) begin
          for (int k = 0; k < 4; k++) begin
            for (int p = 0; p < 16; p++) cfg.ctype[m+4*k][p] = CT_STS192C;
          end
        end else begin
          for (int k = 0; k < 4; k++) random_lane(m + 4 * k);
        end
      end
      return;
    end
    for (int q = 0; q < QUARTERS; q++) begin
      if ($urandom_range(0, 3) == 0) begin
        for (int l = 4 * q; l < 4 * q + 4; l++) begin
          for (int p = 0; p < 16; p++) cfg.ctype[l][p] = CT_STS192C;
        end
      end else begin
        for (int l = 4 * q; l < 4 * q + 4; l++) random_lane(l);
      end
    end
  endfunction

  function automatic void random_lane(input int lane);
    if ($urandom_range(0, 4) == 0) begin
      for (int p = 0; p < 16; p++) cfg.ctype[lane][p] = CT_STS48C;
      return;
    end
    for (int k = 0; k < 4; k++) begin
      int pick = $urandom_range(0, 2);
      for (int j = 0; j < 4; j++) begin
        if (pick == 0) cfg.ctype[lane][k+4*j] = CT_STS12C;
        else if (pick == 1) cfg.ctype[lane][k+4*j] = CT_STS3C;
        else cfg.ctype[lane][k+4*j] = ($urandom_range(0, 1) == 1) ? CT_STS3C : CT_STS1;
      end
    end
  endfunction

  // Error reporting
  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) $error("cycle %0d frame %0d: %s", cycle, frame, what);
  endfunction

  function automatic record_t seen_record(input int at_frame, input int slot);
    int key = at_frame * 1024 + slot;
    if (!seen.exists(key)) begin
      fail($sformatf("no record for slot %0d in frame %0d", slot, at_frame));
      return '0;
    end
    return seen[key];
  endfunction

  function automatic void expect_record(input int at_frame, input int slot, input record_t want,
                                        input string why);
    record_t got = seen_record(at_frame, slot);
    if (got !== want) begin
      fail($sformatf(
           "%s: slot %0d frame %0d record %06b, expected %06b", why, slot, at_frame, got, want));
    end
  endfunction

  function automatic record_t rec(input bit ais, input bit lop, input bit ones, input bit inc,
                                  input bit dec, input bit ndf);
    record_t r;
    r.ais  = ais;
    r.lop  = lop;
    r.ones = ones;
    r.inc  = inc;
    r.dec  = dec;
    r.ndf  = ndf;
    return r;
  endfunction

  localparam record_t QUIET = '0;
  localparam record_t LOP = 6'b010000;
  localparam record_t AIS = 6'b101000;
  localparam record_t INC = 6'b000100;
  localparam record_t DEC = 6'b000010;
  localparam record_t NDF = 6'b000001;

  // Cover points, sampled on records that matched the model
  typedef enum int {
    PS_AIS_P,
    PS_LOP_P
  } pointer_state_e;

  typedef enum int {
    PE_INC,
    PE_DEC,
    PE_NDF
  } pointer_event_e;

  typedef enum int {
    MD_AIS_C,
    MD_LOP_C
  } member_defect_e;

  covergroup cover_hoptr_state with function sample (pointer_state_e state, bit raised, bit rule);
    state_cp: coverpoint state {bins ais_p = {PS_AIS_P}; bins lop_p = {PS_LOP_P};}
    edge_cp: coverpoint raised {bins exit = {0}; bins entry = {1};}
    rule_cp: coverpoint rule {bins majority = {0}; bins eight_of_ten = {1};}
    pointer_state: cross state_cp, edge_cp, rule_cp;
  endgroup

  covergroup cover_hoptr_event with function sample (pointer_event_e kind, bit rule);
    event_cp: coverpoint kind {bins inc = {PE_INC}; bins dec = {PE_DEC}; bins ndf = {PE_NDF};}
    rule_cp: coverpoint rule {bins majority = {0}; bins eight_of_ten = {1};}
    pointer_event: cross event_cp, rule_cp;
  endgroup

  covergroup cover_lop_cause with function sample (int cause);
    lop_cause: coverpoint cause {bins invalid = {LOP_INVALID}; bins ndf_run = {LOP_NDF};}
  endgroup

  covergroup cover_member with function sample (member_defect_e defect, bit raised, ctype_e group);
    defect_cp: coverpoint defect {bins ais_c = {MD_AIS_C}; bins lop_c = {MD_LOP_C};}
    edge_cp: coverpoint raised {bins exit = {0}; bins entry = {1};}
    group_cp: coverpoint group {
      bins sts3c = {CT_STS3C};
      bins sts12c = {CT_STS12C};
      bins sts48c = {CT_STS48C};
      bins sts192c = {CT_STS192C};
      bins sts768c = {CT_STS768C};
    }
    member_defect: cross defect_cp, edge_cp, group_cp;
  endgroup

  cover_hoptr_state cover_states = new;
  cover_hoptr_event cover_events = new;
  cover_lop_cause cover_causes = new;
  cover_member cover_members = new;
  record_t last_record[SLOTS];
  bit last_checked[SLOTS];

  function automatic void cover_record(input int slot, input record_t now);
    int lane = slot % 16;
    bit rule = cfg.vote_8of10[lane_port_of(lane)];
    ctype_e group = cfg.ctype[lane][(slot/16)%16];
    if (last_checked[slot] && is_member[slot]) begin
      if (now.ais != last_record[slot].ais) cover_members.sample(MD_AIS_C, now.ais, group);
      if (now.lop != last_record[slot].lop) cover_members.sample(MD_LOP_C, now.lop, group);
    end else if (last_checked[slot]) begin
      if (now.ais != last_record[slot].ais) cover_states.sample(PS_AIS_P, now.ais, rule);
      if (now.lop != last_record[slot].lop) cover_states.sample(PS_LOP_P, now.lop, rule);
      if (now.lop && !last_record[slot].lop) cover_causes.sample(model[slot].lop_cause);
    end
    if (now.inc) cover_events.sample(PE_INC, rule);
    if (now.dec) cover_events.sample(PE_DEC, rule);
    if (now.ndf) cover_events.sample(PE_NDF, rule);
    last_record[slot]  = now;
    last_checked[slot] = 1;
  endfunction

  `include "hoptr_tests.svh"
  `include "ram_tests.svh"

  // Run the model over one frame
  function automatic void model_frame();
    model_prev  = model;
    model_frame_no = frame;
    for (int s = 0; s < SLOTS; s++) begin
      int lane = s % 16;

      // An H1 byte that arrives before the end of the reset sweep is not taken, so its frame
      // counts as held as well
      bit hold_slot = held[lane/4] || h1_cycle(frame, s) < sweep_end;
      expected[s] =
          step(model[s], words[s], is_member[s], cfg.vote_8of10[lane_port_of(lane)], hold_slot);
    end
    for (int s = 0; s < SLOTS; s++) begin
      int h = head_of[s];
      marking_next[s].head = !is_member[s];
      marking_next[s].marked = (model[h].state == M_NORM) && (model[s].state == M_NORM);
      marking_next[s].offset = model[h].active;
      marking_next[s].inc = expected[h].inc;
      marking_next[s].dec = expected[h].dec;
    end
  endfunction

  function automatic void reset_model(input int port, input bit counters);
    marking_t idle = '{marked: 0, head: 0, offset: 0, inc: 0, dec: 0};
    for (int s = 0; s < SLOTS; s++) begin
      if (port < 0 || lane_port_of(s % 16) == port) begin
        model[s] = fresh_slot(model[s]);
        if (counters) begin
          model[s].pje_inc = 0;
          model[s].pje_dec = 0;
        end
        model_prev[s] = model[s];
        last_checked[s] = 0;
        marking[s] = idle;
        marking_next[s] = idle;
      end
    end
  endfunction

  // Position of a stream cycle
  function automatic qtime_t position(input int at_cycle);
    qtime_t t;
    int c = ((at_cycle + stream_shift(at_cycle)) % FRAME_CYCLES + FRAME_CYCLES) % FRAME_CYCLES;
    t.round = round_t'(c % ROUNDS);
    t.col = col_t'((c / ROUNDS) % COLS);
    t.row = row_t'(c / CYCLES_PER_ROW);
    t.fs = (c == 0);
    return t;
  endfunction

  // Drive one word of the stream
  function automatic void drive(input int at_cycle);
    qtime_t t = position(at_cycle);
    for (int q = 0; q < QUARTERS; q++) begin
      stream_in.qt[q]   = t;
      stream_in.hold[q] = held[q];
    end
    for (int l = 0; l < LANES; l++) begin
      int s = slot_of(l, int'(t.round));
      byte_t b = byte_t'($urandom);
      if (t.row == 3 && t.col == 0) b = words[s][15:8];
      if (t.row == 3 && t.col == 1) b = words[s][7:0];
      stream_in.data[l] = b;
    end
    stream_in.spe = $urandom;
    stream_in.j1  = $urandom;
    stream_in.poh = $urandom;
    stream_in.v5  = $urandom;
    for (int i = LATENCY; i > 0; i--) data_history[i] = data_history[i-1];
    data_history[0] = stream_in.data;
  endfunction

  // Compare one output word with the model
  function automatic void check_output(input int at_cycle);
    qtime_t t = position(at_cycle - LATENCY);
    for (int q = 0; q < QUARTERS; q++) begin
      if (stream_out.qt[q] !== t) fail($sformatf("quarter %0d timing is not passed through", q));
    end
    if (stream_out.data !== data_history[LATENCY-1]) fail("data is not passed through");
    if (stream_out.v5 !== '0) fail("v5 is not 0");
    for (int l = 0; l < LANES; l++) begin
      int s = slot_of(l, int'(t.round));
      logic [2:0] want;
      logic [2:0] got;
      if (t.row == 3 && t.col == 2) marking[s] = marking_next[s];
      want = expected_marks(marking[s], int'(t.row), int'(t.col));
      got  = {stream_out.spe[l], stream_out.j1[l], stream_out.poh[l]};
      checked_bytes++;
      if (want[2]) marked_bytes++;
      if (want[1]) j1_count++;
      if (want[0]) poh_count++;
      if (got !== want) begin
        fail($sformatf(
             "slot %0d row %0d col %0d marks spe/j1/poh %03b, expected %03b",
             s,
             t.row,
             t.col,
             got,
             want
             ));
      end
      if (t.row == 3 && t.col == 1) begin
        if (evt.valid[l] !== 1'b1 || evt.round[l] !== t.round) begin
          fail($sformatf("slot %0d has no record", s));
        end else begin
          seen[frame*1024+s] = evt.evt[l];
          checked_records++;
          if (evt.evt[l].inc || evt.evt[l].dec || evt.evt[l].ndf) event_count++;
          if (evt.evt[l].ais) ais_records++;
          if (evt.evt[l].lop) lop_records++;
          if (evt.evt[l] !== expected[s]) begin
            fail($sformatf("slot %0d record %06b, expected %06b", s, evt.evt[l], expected[s]));
            last_checked[s] = 0;
          end else begin
            cover_record(s, evt.evt[l]);
          end
        end
      end else if (evt.valid[l] !== 1'b0) begin
        fail($sformatf("lane %0d record outside the H2 column", l));
      end
    end
  endfunction

  // Register access
  task automatic reg_read(input int addr, output logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    regs.req  = 1'b1;
    regs.we   = 1'b0;
    regs.addr = 16'(addr);
    @(negedge clk);
    regs.req = 1'b0;
    while (regs.ack !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > 128) begin
        fail($sformatf("no acknowledge for 0x%04x", addr));
        break;
      end
    end
    ack_cycle = now_cycle();
    if (regs.err !== 1'b0) fail($sformatf("error response for 0x%04x", addr));
    data = regs.rdata;
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = 1'b1;
    regs.addr = 16'(addr);
    regs.wdata = data;
    @(negedge clk);
    regs.req = 1'b0;
    while (regs.ack !== 1'b1) begin
      @(negedge clk);
      waited++;
      if (waited > 128) begin
        fail($sformatf("no acknowledge for write 0x%04x", addr));
        break;
      end
    end
    ack_cycle = now_cycle();
  endtask

  // Stream process
  task automatic run_stream();
    for (cycle = START_CYCLE; cycle < frames * FRAME_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == reset_end) rst_n = 1'b1;
      if (cycle >= check_from) check_output(cycle);
      if (cycle >= 0 && cycle % FRAME_CYCLES == 0) begin
        frame = cycle / FRAME_CYCLES;
        if (frame % 8 == 0) begin
          $display("[%0t] %s: frame %0d, %0d bytes and %0d records checked, %0d errors", $time,
                   test_name, frame, checked_bytes, checked_records, errors);
        end
        choose_words(frame);
        table_test_words(frame);
        model_frame();
        if (trace_slot >= 0) begin
          $display("[%0t] %s: frame %0d slot %0d word %04x expected record %06b", $time, test_name,
                   frame, trace_slot, words[trace_slot], expected[trace_slot]);
        end
      end
      mid_frame_actions(cycle);
      table_test_actions(cycle);
      drive(cycle);
    end
  endtask

  // Stop a test that runs away
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 200 * FRAME_CYCLES;
    repeat (watchdog_cycles) @(posedge clk);
    $error("watchdog expired after %0d cycles", watchdog_cycles);
    $display("TEST %s FAIL", test_name);
    $finish;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_slot=%d", trace_slot)) trace_slot = -1;
    void'($urandom(seed));
    $display("[%0t] %s: seed %0d", $time, test_name, seed);

    errors = 0;
    ber = 0.0;
    frames = 24;
    check_from = 0;
    reset_end = RESET_END;
    cfg.mode = LINE_4X192;
    cfg.std = '0;
    cfg.vote_8of10 = '1;
    cfg.restart = '0;
    set_all(CT_STS1);
    for (int p = 0; p < PORTS; p++) sdh_port[p] = 0;
    for (int q = 0; q < QUARTERS; q++) held[q] = 0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    for (int s = 0; s < SLOTS; s++) begin
      words[s] = 16'hffff;
      tx_pointer[s] = $urandom_range(0, MAX_OFFSET);
      tx_since_adjust[s] = 10;
      tx_ais_left[s] = 0;
      tx_new_left[s] = 0;
      tx_garbage[s] = 0;
      model[s].pje_inc = 0;
      model[s].pje_dec = 0;
    end
    for (int i = 0; i <= LATENCY; i++) data_history[i] = '0;

    if (!configure_table_test()) configure_test();
    sweep_end = reset_end + SWEEP_CYCLES;
    for (int p = 0; p < PORTS; p++) begin
      cfg.std[p] = sdh_port[p] ? STD_SDH : STD_SONET;
      cfg.vote_8of10[p] = !sdh_port[p];
    end
    map_groups();
    model_frame_no = -1;
    reset_model(-1, 1);

    fork
      run_stream();
      register_actions();
      table_test_registers();
    join

    final_checks();
    table_final_checks();
    $display("[%0t] %s: %0d bytes (%0d SPE, %0d J1, %0d POH) checked", $time, test_name,
             checked_bytes, marked_bytes, j1_count, poh_count);
    $display("[%0t] %s: %0d records checked, %0d with AIS, %0d with LOP, %0d pointer events",
             $time, test_name, checked_records, ais_records, lop_records, event_count);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else begin
      $error("%0d mismatches", errors);
      $display("TEST %s FAIL", test_name);
    end
    $finish;
  end

endmodule

// Pointer interpreter table hazards

// Restart or reset events of the table tests
typedef struct {
  int frame;
  int column;
  int round;
  int port;
  int cycles;
} table_event_t;

table_event_t table_events[$];

// Jumps of the stream timing: from a cycle on, the position moves by a number of rounds
typedef struct {
  int frame;
  int rounds;
} timing_jump_t;

localparam int JUMP_ROW = 6;
localparam int JUMP_COLUMN = 10;
localparam int JUMP_ROUND = 20;
timing_jump_t timing_jumps[$];
int probe_done[string];
int probe_skipped;

// Cycle in which a byte of a slot's round arrives on the input in column 0 or 1 of row 3
function automatic int h_column_cycle(input int at_frame, input int column, input int round);
  return at_frame * FRAME_CYCLES + 3 * CYCLES_PER_ROW + ROUNDS * column + round;
endfunction

function automatic bit table_test();
  return test_name == "meet_all" || test_name == "restart_h2" || test_name == "reset_h2" ||
      test_name == "jump_turns";
endfunction

function automatic int jump_cycle(input timing_jump_t j);
  return j.frame * FRAME_CYCLES + JUMP_ROW * CYCLES_PER_ROW + JUMP_COLUMN * ROUNDS + JUMP_ROUND;
endfunction

// Rounds by which the stream position of a cycle is moved
function automatic int stream_shift(input int at_cycle);
  int shift = 0;
  foreach (timing_jumps[i]) if (at_cycle >= jump_cycle(timing_jumps[i])) shift += timing_jumps[i].rounds;
  return shift;
endfunction

// Cycle of the answer to a read requested in a cycle: the first turn from the cycle after it
// on, leaving out turns whose round came in one of the two cycles before
function automatic int answer_cycle(input int req_cycle, input int slot);
  for (int a = req_cycle - 1; a < req_cycle + 3 * ROUNDS; a++) begin
    if (int'(position(a).round) != slot / 16) continue;
    if (int'(position(a - 1).round) == slot / 16 || int'(position(a - 2).round) == slot / 16) begin
      continue;
    end
    return a + LATENCY;
  end
  return -1;
endfunction

// Test settings before reset
function automatic bit configure_table_test();
  if (!table_test()) return 0;
  random_actions = 0;
  error_from = 0;
  adjust_rate = 30;
  if ($test$plusargs("mode768")) cfg.mode = LINE_1X768;
  if (test_name != "jump_turns") random_map();
  sdh_port[3] = 1;
  case (test_name)
    "meet_all": frames = 24;
    "jump_turns": begin
      frames = 18;
      timing_jumps.push_back('{6, -1});
      timing_jumps.push_back('{10, -2});
      timing_jumps.push_back('{14, -3});
    end
    "restart_h2": begin
      frames = 22;
      if (cfg.mode == LINE_1X768) begin
        table_events.push_back('{8, 1, 20, 0, 1});
        table_events.push_back('{12, 0, 5, 0, 1});
        table_events.push_back('{16, 1, 47, 0, 1});
      end else begin
        table_events.push_back('{8, 1, 20, 1, 1});
        table_events.push_back('{8, 0, 30, 2, 1});
        table_events.push_back('{9, 1, 0, 0, 1});
        table_events.push_back('{9, 1, 47, 3, 1});
        table_events.push_back('{13, 1, 1, 1, 1});
        table_events.push_back('{13, 1, 1, 2, 1});
        table_events.push_back('{16, 1, 24, 0, 1});
      end
    end
    default: begin
      frames = 24;
      random_actions = 1;
      adjust_rate = 90;
      table_events.push_back('{6, 1, 2, -1, 1});
      table_events.push_back('{10, 1, 0, -1, 1});
      table_events.push_back('{14, 0, 1, -1, 1});
      table_events.push_back('{18, 1, 30, -1, 3});
    end
  endcase
  $display("[%0t] %s: %0d frames, mode %s, bit error rate %g", $time, test_name, frames,
           cfg.mode.name(), ber);
  return 1;
endfunction

// Pointer words of the table tests
function automatic void table_test_words(input int f);
  if (!table_test() || test_name == "reset_h2") return;

  // Adjust every head in step, 4 frames apart, and move some heads by NDF later
  for (int s = 0; s < SLOTS; s++) begin
    bit up = ((s / 16 + s % 16 + f / 4) % 2) == 0;
    if (is_member[s]) continue;
    if (f >= 6 && f <= 18 && f % 4 == 2) begin
      words[s] = up ? inc_word(s, tx_pointer[s]) : dec_word(s, tx_pointer[s]);
      tx_pointer[s] = up ? (tx_pointer[s] + 1) % (MAX_OFFSET + 1) :
          (tx_pointer[s] + MAX_OFFSET) % (MAX_OFFSET + 1);
    end
    if (f == 20 && s % 3 == 0) begin
      tx_pointer[s] = (tx_pointer[s] + 100) % (MAX_OFFSET + 1);
      words[s] = ndf_word(s, tx_pointer[s]);
    end
  end
endfunction

// Restart every slot of a port in this cycle, after the H2 updates of turns up to this cycle
// and before those of later turns. The turn of a byte is 2 cycles after it arrives.
function automatic void restart_slots(input int at_cycle, input int port);
  marking_t idle = '{marked: 0, head: 0, offset: 0, inc: 0, dec: 0};
  for (int s = 0; s < SLOTS; s++) begin
    int lane = s % 16;
    int turn = h_column_cycle(frame, 1, s / 16) + 2;
    if (lane_port_of(lane) != port) continue;
    if (turn <= at_cycle) begin
      model[s] = fresh_slot(model[s]);
      model_prev[s] = model[s];
    end else begin
      model[s] = fresh_slot(model_prev[s]);
      model_prev[s] = model[s];
      expected[s] = step(model[s], words[s], is_member[s], cfg.vote_8of10[port], held[lane/4]);
    end
    marking[s] = idle;
    marking_next[s] = idle;
    last_checked[s] = 0;
  end
endfunction

// Restarts and resets in the H1 and H2 columns
function automatic void table_test_actions(input int at_cycle);
  if (!table_test()) return;
  foreach (table_events[i]) begin
    table_event_t e = table_events[i];
    int at = h_column_cycle(e.frame, e.column, e.round);
    if (test_name == "restart_h2") begin
      if (at_cycle == at) begin
        $display("[%0t] %s: restart of port %0d in frame %0d, column %0d, round %0d", $time,
                 test_name, e.port, e.frame, e.column, e.round);
        cfg.restart[e.port] = 1'b1;
        restart_slots(at_cycle, e.port);
      end
      if (at_cycle == at + e.cycles) cfg.restart[e.port] = 1'b0;
    end else begin
      if (at_cycle == at) begin
        $display("[%0t] %s: reset of %0d cycles in frame %0d, column %0d, round %0d", $time,
                 test_name, e.cycles, e.frame, e.column, e.round);
        rst_n = 1'b0;
        check_from = at + e.cycles + LATENCY;
        reset_model(-1, 1);
        for (int s = 0; s < SLOTS; s++) begin
          read_inc[s] = 0;
          read_dec[s] = 0;
        end
      end
      if (at_cycle == at + e.cycles) begin
        rst_n = 1'b1;
        sweep_end = at_cycle + SWEEP_CYCLES;

        // H2 bytes from here to the end of the sweep are held
        for (int s = 0; s < SLOTS; s++) begin
          expected[s] = step(model[s], words[s], is_member[s],
                             cfg.vote_8of10[lane_port_of(s % 16)], 1'b1);
        end
      end
    end
  end
endfunction

// Read a slot from a given cycle on, or count the read as skipped when that cycle has passed
task automatic probe(input int req_cycle, input int first_answer, input int table_base,
                     input int slot, input string why);
  if (cycle > req_cycle) begin
    probe_skipped++;
    return;
  end
  check_entry_at(req_cycle, first_answer, table_base, slot, why);
  if (!probe_done.exists(why)) probe_done[why] = 0;
  probe_done[why]++;
endtask

// Reads of one frame at the H1 turn, just before the H2 turn, at it and just after it
task automatic meet_probes(input int f);
  int offsets[7] = '{-51, -50, -49, -4, -3, -2, -1};
  int plan_req[$];
  int plan_slot[$];
  int plan_offset[$];
  for (int k = 0; k < 12; k++) begin
    int round = 3 + 4 * k;
    int lane = $urandom_range(0, LANES - 1);
    int offset = offsets[(k + f) % 7];
    int s;
    int req;
    int i = 0;

    // Prefer a head, whose counters change
    for (int tries = 0; tries < LANES && is_member[slot_of(lane, round)]; tries++) begin
      lane = (lane + 1) % LANES;
    end
    s = slot_of(lane, round);
    req = record_cycle(f, s) + offset;
    while (i < plan_req.size() && plan_req[i] <= req) i++;
    plan_req.insert(i, req);
    plan_slot.insert(i, s);
    plan_offset.insert(i, offset);
  end
  foreach (plan_req[i]) begin
    int s = plan_slot[i];
    int rec = record_cycle(f, s);
    int answer = (plan_offset[i] <= -50) ? rec - ROUNDS : (plan_offset[i] == -1) ? rec + ROUNDS : rec;
    int table_base = is_member[s] || i % 5 == 4 ? 'h1000 : (i % 2 == 0 ? 'h2000 : 'h3000);
    string turn = (plan_offset[i] <= -50) ? "at the H1 turn" :
        (plan_offset[i] == -1) ? "after the H2 turn" : "at the H2 turn";
    probe(plan_req[i], answer, table_base, s, $sformatf("0x%04x %s", table_base, turn));
  end
endtask

// Read every entry, so that each counter is read out completely. Successive reads go 5 rounds
// on, so that each waits only a few cycles for its turn.
task automatic read_all(input string why);
  $display("[%0t] %s: reading every entry %s", $time, test_name, why);
  for (int t = 'h1000; t <= 'h3000; t += 'h1000) begin
    for (int j = 0; j < SLOTS; j++) check_entry(t, slot_of(j / ROUNDS, (5 * j) % ROUNDS), why);
  end
endtask

// Reads at the turns that a jump of the stream timing skips or repeats
task automatic jump_reads();
  foreach (timing_jumps[i]) begin
    int at = jump_cycle(timing_jumps[i]);
    int shift = timing_jumps[i].rounds;
    int s = slot_of(5 + i, int'(position(shift == -2 ? at + 1 : at).round));
    int table_base;
    wait (cycle >= at - 8);
    table_base = (model[s].pje_inc - read_inc[s] > 0) ? 'h2000 : 'h3000;

    // A jump of 1 round repeats the round of the cycle before at the jump, and one of 2 rounds
    // also that of two cycles before in the cycle after it. A jump of 3 rounds repeats a round
    // after its write-back.
    if (shift > -3) begin
      check_entry_at(at + 1, answer_cycle(at + 1, s), table_base, s, "read at a skipped turn");
    end else begin
      check_entry_at(at - 4, answer_cycle(at - 4, s), table_base, s,
                     "clear 3 cycles before a repeated turn");
      check_entry_at(at + 1, answer_cycle(at + 1, s), table_base, s, "read at the repeated turn");
    end
  end
endtask

// Rounds read after a restart, relative to its own
localparam int RESTART_ROUNDS[5] = '{1, 0, -1, -2, -3};

// Register accesses of the table tests
task automatic table_test_registers();
  if (!table_test()) return;
  if (test_name == "meet_all") begin
    for (int f = 4; f <= 20; f++) begin
      wait (cycle >= f * FRAME_CYCLES);
      meet_probes(f);
    end
  end
  if (test_name == "jump_turns") jump_reads();
  if (test_name == "restart_h2") begin
    foreach (table_events[i]) begin
      table_event_t e = table_events[i];
      int at = h_column_cycle(e.frame, e.column, e.round);
      wait (cycle >= at - 1);

      // Slots of the port whose H2 comes right after the restart, then two whose H2 has passed
      foreach (RESTART_ROUNDS[k]) begin
        int round = (e.round + RESTART_ROUNDS[k] + ROUNDS) % ROUNDS;
        int lane = (cfg.mode == LINE_1X768) ? $urandom_range(0, LANES - 1) :
            4 * e.port + $urandom_range(0, 3);
        check_entry(k % 2 == 0 ? 'h1000 : 'h2000, slot_of(lane, round), "beside a restart");
      end
    end
  end
  if (test_name == "reset_h2") begin
    foreach (table_events[i]) begin
      table_event_t e = table_events[i];
      int at = h_column_cycle(e.frame, e.column, e.round);
      wait (cycle >= at + e.cycles + SWEEP_CYCLES + 2);

      // Slots whose write-back was in flight when the reset came
      for (int d = -3; d <= 1; d++) begin
        for (int l = 0; l < LANES; l++) begin
          int s = slot_of(l, (e.round + d + ROUNDS) % ROUNDS);
          check_entry('h1000, s, "in flight at the reset");
          check_entry('h2000, s, "in flight at the reset");
          check_entry('h3000, s, "in flight at the reset");
        end
      end
    end
  end
  wait (cycle >= (frames - 2) * FRAME_CYCLES + 5 * CYCLES_PER_ROW);
  read_all("at the end");
endtask

// Expectations of the table tests
function automatic void table_final_checks();
  if (!table_test()) return;
  foreach (probe_done[why]) $display("[%0t] %s: %0d reads %s", $time, test_name, probe_done[why], why);
  if (test_name == "meet_all") begin
    $display("[%0t] %s: %0d planned reads skipped behind a slower one", $time, test_name,
             probe_skipped);
    if (probe_done.num() < 6) fail($sformatf("only %0d kinds of reads near a turn", probe_done.num()));
  end
  foreach (table_events[i]) begin
    table_event_t e = table_events[i];

    // Every slot concerned starts again from LOP and takes the third equal pointer
    for (int s = 0; s < SLOTS; s++) begin
      int lane = s % 16;
      if (e.port >= 0 && lane_port_of(lane) != e.port) continue;
      if (!seen_record(e.frame + 1, s).lop) begin
        fail($sformatf("slot %0d not in LOP in the frame after the event of frame %0d", s,
                       e.frame));
      end
    end
  end
endfunction

// Path overhead unit testbench

module tb_hopoh;
  import aoh_pkg::*;

  // Rows are shortened to a few columns, because the unit only sees rows through the marks
  localparam int ROW_COLS = 4;
  localparam int ROW_CYCLES = ROW_COLS * ROUNDS;
  localparam int FRAME_CYCLES = ROWS * ROW_CYCLES;
  localparam int REGION_REGS = 5;
  localparam int REGION_EXP = 6;
  localparam int REGION_ACC = 7;
  localparam int CFG_BASE = 'h1000;
  localparam int STATUS_BASE = 'h2000;
  localparam int B3_BASE = 'h3000;
  localparam int REI_BASE = 'h4000;
  localparam int STUFF_ROW = 3;
  localparam int FIRST_SPE_COL = 3;
  localparam int H3_COL = 2;

  // Figures of the specification: the clearing sweep after reset, and the answer of a
  // region 5 access after its request, counted in cycles
  localparam int SWEEP_CYCLES = 48;
  localparam int REG_LATENCY_MAX = 50;
  localparam int BUS_TIMEOUT = 128;

  typedef struct {
    round_t   round;
    poh_evt_t rec;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Free-running stream timing; traffic starts at a frame start, so it follows the same count
  int pos_row = 0;
  int pos_col = 0;
  int pos_round = 0;
  int sweep_left;
  int reg_latency_max;

  // The unit treats the stream as held while it clears its tables after reset
  always @(posedge clk) begin
    if (!rst_n) sweep_left <= SWEEP_CYCLES;
    else if (sweep_left > 0) sweep_left <= sweep_left - 1;
  end

  always @(negedge clk) begin
    for (int q = 0; q < QUARTERS; q++) begin
      stream.qt[q].fs = (pos_row == 0 && pos_col == 0 && pos_round == 0);
      stream.qt[q].row = row_t'(pos_row);
      stream.qt[q].col = col_t'(pos_col);
      stream.qt[q].round = round_t'(pos_round);
    end
    pos_round = (pos_round + 1) % ROUNDS;
    if (pos_round == 0) begin
      pos_col = (pos_col + 1) % ROW_COLS;
      if (pos_col == 0) pos_row = (pos_row + 1) % ROWS;
    end
  end

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_reg_if exp_trace ();
  aoh_reg_if acc_trace ();
  aoh_rx_stream_if stream ();
  aoh_poh_evt_if evt ();
  aoh_h4_if h4 ();

  aoh_hopoh dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .regs     (regs),
      .exp_trace(exp_trace),
      .acc_trace(acc_trace),
      .in       (stream),
      .evt      (evt),
      .h4       (h4)
  );

  // Test settings
  string test_name;
  int seed;
  int frames;
  bit random_pointers;
  bit b3_errors_on;
  bit g1_random;
  bit c2_segments;
  bit uneq_script;
  bit rdi_segments;
  bit h4_errors;
  bit trace_test;
  int trace_error_pct;
  int hold_quarter;
  int hold_start;
  int hold_frames;
  bit reset_in_traffic;
  bit reader_on;
  int restart_port;
  int restart_frame;
  int lost_slots;
  bit lost_map_forced;
  bit meet_on;
  bit restart_map;
  bit reset_check;
  bit justify_on;
  longint hold_from[$];
  longint hold_to[$];
  int frame_now;
  int error_count;
  int record_count;
  longint cycle_count;

  // Slot map and pointers
  int head_of[SLOTS];
  int poh_col[SLOTS];
  int j1_row_tx[SLOTS];
  int spe_index[SLOTS];

  // Sent B3, from every byte between two J1 positions whatever the marks
  byte_t tx_parity[SLOTS];
  byte_t tx_group[SLOTS];

  // Frames in which a slot carries no marks, from the H3 byte of the first to that of the last
  int lost_from[SLOTS];
  int lost_to[SLOTS];
  int skipped_b3;
  int compared_b3;

  // Model of the B3 definition
  byte_t parity[SLOTS];
  bit started[SLOTS];
  byte_t group_parity[SLOTS];
  bit group_ok[SLOTS];

  // Model of the POH processing
  bit seen[SLOTS];
  int b3_spe[SLOTS];
  int rei_spe[SLOTS];
  byte_t c2_cand[SLOTS];
  int c2_run[SLOTS];
  byte_t acc_c2[SLOTS];
  bit c2_valid[SLOTS];
  bit rdi[SLOTS];
  int rdi_run[SLOTS];
  int erdi_cand[SLOTS];
  int erdi_run[SLOTS];
  int erdi[SLOTS];
  int h4_phase[SLOTS];
  bit lom[SLOTS];
  int lom_run[SLOTS];
  longint b3_sum[SLOTS];
  longint rei_sum[SLOTS];

  // Counts already taken by register reads
  longint read_b3[SLOTS];
  longint read_rei[SLOTS];

  // Model of the trace engine
  bit t_known[SLOTS];
  int t_pos[SLOTS];
  bit t_cr[SLOTS];
  bit t_aligned[SLOTS];
  bit t_mismatch[SLOTS];
  bit t_differ[SLOTS];
  bit t_primed[SLOTS];
  int t_tim_run[SLOTS];
  int t_stable_run[SLOTS];
  bit t_tim[SLOTS];
  bit t_stable[SLOTS];
  byte_t exp_mem[SLOTS][64];
  byte_t acc_mem[SLOTS][64];
  bit acc_written[SLOTS][64];

  // Configuration copy
  byte_t cfg_exp[SLOTS];
  bit cfg_fmt16[SLOTS];
  bit cfg_tim_en[SLOTS];

  // Sender plans
  byte_t tx_msg[SLOTS][64];
  int tx_phase[SLOTS];
  int seg_left_c2[SLOTS];
  byte_t seg_c2[SLOTS];
  int seg_left_g1[SLOTS];
  int seg_code[SLOTS];
  int seg_left_h4[SLOTS];
  bit h4_bad[SLOTS];
  int h4_tx[SLOTS];
  int h4_last[SLOTS];

  // Pointer adjustments of heads whose POH column is the one SPE column of the short row.
  // An increment takes the stuff byte in row 3, column 3, which leaves row 3 without a POH
  // byte, and a decrement carries a POH byte in H3, which puts two in row 3. Members follow
  // the place that their head gave the byte.
  int adjust[SLOTS];
  int last_adjust[SLOTS];
  int tx_place[SLOTS];
  int place_at[SLOTS];
  int increments;
  int decrements;
  int j1_in_h3;
  int moved_by_increment[ROWS];

  // Records whose SPE began with a J1 in hold
  bit j1_held[SLOTS];
  int held_j1_records;

  expected_t expected_q[LANES][$];
  int max_queue;

  // Seen defect changes, indexed uneq, plm, pdi, vc_ais, tim, rdi, lom, erdi
  localparam int KINDS = 8;
  string kind_name[KINDS] = '{"uneq", "plm", "pdi", "vc_ais", "tim", "rdi", "lom", "erdi"};
  bit last_state[SLOTS][KINDS];
  int rises[KINDS];
  int falls[KINDS];
  int slot_rises[SLOTS][KINDS];
  int slot_falls[SLOTS][KINDS];
  int b3_records;
  int rei_records;

  // Cover points, sampled on records that matched the model
  covergroup cover_hopoh_b3 with function sample (std_e standard);
    b3_errors: coverpoint standard {bins sonet = {STD_SONET}; bins sdh = {STD_SDH};}
  endgroup

  covergroup cover_hopoh_trace with function sample (bit fmt16, bit raised);
    format_cp: coverpoint fmt16 {bins bytes_64 = {0}; bins bytes_16 = {1};}
    edge_cp: coverpoint raised {bins exit = {0}; bins entry = {1};}
    trace_tim: cross format_cp, edge_cp;
  endgroup

  cover_hopoh_b3 cover_b3 = new;
  cover_hopoh_trace cover_trace = new;
  bit cover_tim[SLOTS];
  bit cover_known[SLOTS];

  function automatic void cover_record(int slot, poh_evt_t rec);
    if (rec.b3_errors != 0) cover_b3.sample(slot_sdh(slot) ? STD_SDH : STD_SONET);
    if (head_of[slot] != slot) return;
    if (cover_known[slot] && rec.tim != cover_tim[slot]) cover_trace.sample(cfg_fmt16[slot], rec.tim);
    cover_tim[slot] = rec.tim;
    cover_known[slot] = 1;
  endfunction

  // Group head of a slot, from the concatenation rules
  // Start the POH plan of a slot
  function automatic void start_plan(int s);
    spe_index[s] = 0;
    seg_left_c2[s] = 0;
    seg_left_g1[s] = 0;
    seg_left_h4[s] = 0;
    h4_bad[s] = 1;
    h4_tx[s] = $urandom_range(0, 3);
    h4_last[s] = h4_tx[s];
    seg_c2[s] = 8'h00;
  endfunction

  function automatic int find_head(int slot);
    int lane = slot % LANES;
    int round = slot / LANES;
    int lane_of_head = lane;
    int round_of_head = round;
    unique case (cfg.ctype[lane][round%16])
      CT_STS1:   ;
      CT_STS3C:  round_of_head = round % 16;
      CT_STS12C: round_of_head = round % 4;
      CT_STS48C: round_of_head = 0;
      CT_STS192C: begin
        round_of_head = 0;
        lane_of_head  = (cfg.mode == LINE_1X768) ? lane % 4 : (lane / 4) * 4;
      end
      default: begin
        round_of_head = 0;
        lane_of_head  = 0;
      end
    endcase
    return 16 * round_of_head + lane_of_head;
  endfunction

  function automatic bit slot_sdh(int slot);
    int port = (cfg.mode == LINE_1X768) ? 0 : (slot % LANES) / 4;
    return cfg.std[port] == STD_SDH;
  endfunction

  function automatic int ones(byte_t value);
    int count = 0;
    for (int b = 0; b < 8; b++) count += value[b];
    return count;
  endfunction

  // CRC-7 of a 16-byte trace, x^7 + x^3 + 1, with the CRC field taken as zero
  function automatic logic [6:0] crc7(input byte_t msg[16]);
    logic [6:0] crc = '0;
    for (int i = 0; i < 16; i++) begin
      byte_t b = (i == 0) ? 8'h80 : msg[i];
      for (int k = 7; k >= 0; k--) begin
        logic fb = crc[6] ^ b[k];
        crc = {crc[5:0], 1'b0};
        if (fb) crc = crc ^ 7'h09;
      end
    end
    return crc;
  endfunction

  // Build a 16-byte or 64-byte message from a seed
  task automatic make_message(input int slot, input bit fmt16, input int variant,
                              output byte_t msg[64]);
    byte_t m16[16];
    for (int i = 0; i < 64; i++) msg[i] = 8'h00;
    if (fmt16) begin
      for (int i = 1; i < 16; i++) m16[i] = byte_t'(32'h41 + ((slot + 7 * variant + 3 * i) % 26));
      m16[0] = 8'h80;
      m16[0] = {1'b1, crc7(m16)};
      for (int i = 0; i < 16; i++) msg[i] = m16[i];
    end else begin
      for (int i = 0; i < 62; i++) msg[i] = byte_t'(32'h30 + ((slot * 5 + variant * 11 + i) % 43));
      msg[62] = 8'h0D;
      msg[63] = 8'h0A;
    end
  endtask

  // Register access on one region
  task automatic bus(input int region, input bit we, input int addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    int waited = 0;
    bit done = 0;
    bit in_sweep;
    @(negedge clk);
    in_sweep = (sweep_left > 1) || !rst_n;
    unique case (region)
      REGION_REGS: begin
        regs.req = 1'b1;
        regs.we = we;
        regs.addr = 16'(addr);
        regs.wdata = wdata;
      end
      REGION_EXP: begin
        exp_trace.req = 1'b1;
        exp_trace.we = we;
        exp_trace.addr = 16'(addr);
        exp_trace.wdata = wdata;
      end
      default: begin
        acc_trace.req = 1'b1;
        acc_trace.we = we;
        acc_trace.addr = 16'(addr);
        acc_trace.wdata = wdata;
      end
    endcase
    @(negedge clk);
    regs.req = 1'b0;
    exp_trace.req = 1'b0;
    acc_trace.req = 1'b0;
    while (!done) begin
      unique case (region)
        REGION_REGS: done = regs.ack;
        REGION_EXP: done = exp_trace.ack;
        default: done = acc_trace.ack;
      endcase
      if (done) begin
        unique case (region)
          REGION_REGS: rdata = regs.rdata;
          REGION_EXP: rdata = exp_trace.rdata;
          default: rdata = acc_trace.rdata;
        endcase
        if ((region == REGION_REGS && regs.err) || (region == REGION_EXP && exp_trace.err) ||
            (region == REGION_ACC && acc_trace.err)) begin
          $error("region %0d offset 0x%0h answered with err", region, addr);
          error_count++;
        end
        if (region == REGION_REGS && !in_sweep) begin
          if (waited + 1 > reg_latency_max) reg_latency_max = waited + 1;
          if (waited + 1 > REG_LATENCY_MAX) begin
            $error("region 5 offset 0x%0h answered %0d cycles after its request", addr, waited + 1);
            error_count++;
          end
        end
      end else begin
        waited++;
        if (waited > BUS_TIMEOUT) begin
          $error("region %0d offset 0x%0h not answered within %0d cycles", region, addr,
                 BUS_TIMEOUT);
          error_count++;
          done  = 1;
          rdata = '0;
        end
        @(negedge clk);
      end
    end
  endtask

  task automatic reg_write(input int region, input int addr, input logic [31:0] wdata);
    logic [31:0] unused;
    bus(region, 1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input int region, input int addr, output logic [31:0] rdata);
    bus(region, 1'b0, addr, '0, rdata);
  endtask

  // Concatenation maps
  task automatic set_map(input string name);
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < 16; r++) begin
        cfg.ctype[l][r] = CT_STS1;
      end
    end
    if (name == "sts768c") begin
      for (int l = 0; l < LANES; l++) for (int r = 0; r < 16; r++) cfg.ctype[l][r] = CT_STS768C;
    end else if (name == "sts48c_3c") begin
      for (int l = 0; l < LANES; l++) begin
        for (int r = 0; r < 16; r++) cfg.ctype[l][r] = (l % 2 == 0) ? CT_STS48C : CT_STS3C;
      end
    end else if (name == "sts192c") begin
      for (int l = 0; l < LANES; l++) for (int r = 0; r < 16; r++) cfg.ctype[l][r] = CT_STS192C;
    end else if (name == "mix4x192" || name == "mix1x768") begin
      for (int l = 0; l < LANES; l++) begin
        int kind;
        if (name == "mix4x192") begin
          kind = (l < 4) ? 5 : (l == 4) ? 0 : (l == 5) ? 1 : (l == 6) ? 2 : (l < 12) ? 3 : 4;
        end else begin
          kind = (l % 4 < 2) ? 5 : (l % 4 == 2) ? int'($urandom_range(0, 4)) : 4;
        end
        for (int k = 0; k < 4; k++) begin
          int sub = (kind == 4) ? int'($urandom_range(0, 2)) : kind;
          for (int r = k; r < 16; r += 4) begin
            unique case (sub)
              0: cfg.ctype[l][r] = CT_STS1;
              1: cfg.ctype[l][r] = CT_STS3C;
              2: cfg.ctype[l][r] = CT_STS12C;
              3: cfg.ctype[l][r] = CT_STS48C;
              default: cfg.ctype[l][r] = CT_STS192C;
            endcase
            if (kind == 4 && sub < 2) begin
              cfg.ctype[l][r] = ($urandom_range(0, 1) == 1) ? CT_STS3C : CT_STS1;
            end
          end
        end
      end
    end
  endtask

  // Clear the model after reset
  task automatic model_reset();
    for (int s = 0; s < SLOTS; s++) begin
      started[s] = 0;
      group_ok[s] = 0;
      seen[s] = 0;
      c2_valid[s] = 0;
      acc_c2[s] = 8'h00;
      rdi[s] = 0;
      erdi[s] = 0;
      lom[s] = 0;
      h4_phase[s] = 0;
      b3_sum[s] = 0;
      rei_sum[s] = 0;
      t_known[s] = 0;
      t_tim[s] = 0;
      t_stable[s] = 0;
      cover_known[s] = 0;
      cfg_exp[s] = 8'h01;
      cfg_fmt16[s] = 0;
      cfg_tim_en[s] = 0;
    end
  endtask

  // Label defects from the accepted and expected C2
  function automatic logic [3:0] labels(int slot);
    bit sdh = slot_sdh(slot);
    byte_t a = acc_c2[slot];
    byte_t e = cfg_exp[slot];
    bit uneq = c2_valid[slot] && a == 8'h00;
    bit vc_ais = c2_valid[slot] && sdh && a == 8'hFF;
    bit pdi = c2_valid[slot] && !sdh && a >= 8'hE1 && a <= 8'hFC;
    bit match = (a == e) || (e == 8'h01 && a != 8'h00) || (a == 8'h01 && e != 8'h00);
    bit plm = c2_valid[slot] && !match && !uneq && !vc_ais && !pdi;
    return {uneq, plm, pdi, vc_ais};
  endfunction

  // SLOT_STATUS of a slot in the model
  function automatic logic [31:0] status_expected(int slot);
    logic [3:0] lab = labels(slot);
    if (head_of[slot] != slot) return 32'd0;
    return {10'd0, t_stable[slot], 2'(h4_phase[slot]), lom[slot], 3'(erdi[slot]), rdi[slot],
            t_tim[slot] && cfg_tim_en[slot], lab[0], lab[1], lab[2], lab[3], c2_valid[slot],
            acc_c2[slot]};
  endfunction

  // J1 byte in the trace model
  task automatic model_trace(int slot, byte_t b);
    int p;
    bit last;
    bit aligned;
    bit line_end;
    bit complete;
    bit mismatch;
    bit differ;
    if (!t_known[slot]) begin
      t_pos[slot] = 0;
      t_cr[slot] = 0;
      t_aligned[slot] = 0;
      t_mismatch[slot] = 0;
      t_differ[slot] = 0;
      t_primed[slot] = 0;
      t_tim_run[slot] = 0;
      t_stable_run[slot] = 0;
      t_known[slot] = 1;
    end
    line_end = t_cr[slot] && b == 8'h0A;
    if (cfg_fmt16[slot]) begin
      p = b[7] ? 0 : t_pos[slot] % 16;
      aligned = b[7] || t_aligned[slot];
      last = (p == 15);
      t_pos[slot] = (p + 1) % 16;
      t_aligned[slot] = aligned;
    end else begin
      p = t_pos[slot];
      aligned = t_aligned[slot];
      last = (p == 63);
      t_pos[slot] = line_end ? 0 : (p + 1) % 64;
      t_aligned[slot] = aligned || line_end;
    end
    t_cr[slot] = !cfg_fmt16[slot] && b == 8'h0D;
    mismatch = (p != 0 && t_mismatch[slot]) || b != exp_mem[slot][p];
    differ = (p != 0 && t_differ[slot]) || !acc_written[slot][p] || b != acc_mem[slot][p];
    complete = last && aligned;
    if (complete) begin
      if (!cfg_tim_en[slot]) begin
        t_tim[slot] = 0;
        t_tim_run[slot] = 0;
      end else if (mismatch != t_tim[slot]) begin
        t_tim_run[slot]++;
        if (t_tim_run[slot] == 3) begin
          t_tim[slot] = mismatch;
          t_tim_run[slot] = 0;
        end
      end else begin
        t_tim_run[slot] = 0;
      end
      if (!t_primed[slot] || differ) t_stable_run[slot] = 0;
      else if (t_stable_run[slot] < 3) t_stable_run[slot]++;
      t_stable[slot] = t_stable_run[slot] >= 2;
      t_primed[slot] = 1;
    end
    t_mismatch[slot] = mismatch;
    t_differ[slot] = differ;
    acc_mem[slot][p] = b;
    acc_written[slot][p] = 1;
  endtask

  // One POH byte of a head in the model, numbered by its place in the SPE
  // A held byte is not processed, but its J1 still starts the counts of a new SPE.
  task automatic model_poh(int lane, int slot, int idx, byte_t b, bit is_j1, bit held);
    if (is_j1) begin
      b3_spe[slot]  = 0;
      rei_spe[slot] = 0;
      j1_held[slot] = held && seen[slot];
    end
    if (held) return;
    if (is_j1) begin
      seen[slot] = 1;
      model_trace(slot, b);
      return;
    end
    if (!seen[slot]) return;
    unique case (idx)
      1: begin
        if (!group_ok[slot] && frame_now >= 4) skipped_b3++;
        if (group_ok[slot]) compared_b3++;
        b3_spe[slot] = group_ok[slot] ? ones(group_parity[slot] ^ b) : 0;
        b3_sum[slot] += longint'(b3_spe[slot]);
      end
      2: begin
        if (b == c2_cand[slot]) begin
          if (c2_run[slot] < 5) c2_run[slot]++;
        end else begin
          c2_cand[slot] = b;
          c2_run[slot]  = 1;
        end
        if (c2_run[slot] == 5) begin
          acc_c2[slot]   = b;
          c2_valid[slot] = 1;
        end
      end
      3: begin
        int frames_rdi = slot_sdh(slot) ? 5 : 10;
        rei_spe[slot] = (b[7:4] <= 8) ? int'(b[7:4]) : 0;
        rei_sum[slot] += longint'(rei_spe[slot]);
        if (b[3] != rdi[slot]) begin
          rdi_run[slot]++;
          if (rdi_run[slot] >= frames_rdi) begin
            rdi[slot] = b[3];
            rdi_run[slot] = 0;
          end
        end else begin
          rdi_run[slot] = 0;
        end
        if (slot_sdh(slot)) begin
          erdi[slot] = 0;
          erdi_run[slot] = 0;
        end else begin
          if (int'(b[3:1]) == erdi_cand[slot]) begin
            if (erdi_run[slot] < 10) erdi_run[slot]++;
          end else begin
            erdi_cand[slot] = int'(b[3:1]);
            erdi_run[slot]  = 1;
          end
          if (erdi_run[slot] == 10) erdi[slot] = int'(b[3:1]);
        end
      end
      5: begin
        expected_t e;
        bit in_seq = (int'(b[1:0]) == (h4_phase[slot] + 1) % 4);
        logic [3:0] lab;
        h4_phase[slot] = int'(b[1:0]);
        if (lom[slot] == in_seq) begin
          lom_run[slot]++;
          if (!lom[slot] && lom_run[slot] >= 8) begin
            lom[slot] = 1;
            lom_run[slot] = 0;
          end else if (lom[slot] && lom_run[slot] >= 2) begin
            lom[slot] = 0;
            lom_run[slot] = 0;
          end
        end else begin
          lom_run[slot] = 0;
        end
        lab = labels(slot);
        e.round = round_t'(slot / LANES);
        e.rec.uneq = lab[3];
        e.rec.plm = lab[2];
        e.rec.pdi = lab[1];
        e.rec.vc_ais = lab[0];
        e.rec.tim = t_tim[slot] && cfg_tim_en[slot];
        e.rec.rdi = rdi[slot];
        e.rec.erdi = 3'(erdi[slot]);
        e.rec.lom = lom[slot];
        e.rec.b3_errors = 4'(b3_spe[slot]);
        e.rec.rei = 4'(rei_spe[slot]);
        expected_q[lane].push_back(e);
        if (j1_held[slot]) held_j1_records++;
        j1_held[slot] = 0;
        b3_spe[slot]  = 0;
        rei_spe[slot] = 0;
      end
      default: ;
    endcase
  endtask

  // Start a new POH state when a head sees its first J1
  task automatic model_first_j1(int slot);
    if (!seen[slot]) begin
      c2_cand[slot] = 8'h00;
      c2_run[slot] = 0;
      rdi_run[slot] = 0;
      erdi_cand[slot] = 0;
      erdi_run[slot] = 0;
      lom_run[slot] = 0;
    end
  endtask

  // Sender plans for each POH byte
  function automatic byte_t plan_c2(int h, int n);
    if (uneq_script) begin
      byte_t prev = seg_c2[h];
      if (n < 12) seg_c2[h] = 8'h00;
      else if (n < 40) begin
        do seg_c2[h] = byte_t'($urandom); while (seg_c2[h] == prev);
      end else if (n < 52) seg_c2[h] = 8'h00;
      else if (n < 64) seg_c2[h] = 8'h02;
      else begin
        do seg_c2[h] = byte_t'($urandom); while (seg_c2[h] == prev);
      end
      return seg_c2[h];
    end
    if (c2_segments) begin
      if (seg_left_c2[h] == 0) begin
        byte_t choices[9] = '{8'h00, 8'h01, 8'h02, 8'h05, 8'hFF, 8'hE3, 8'hFC, 8'hFD, cfg_exp[h]};
        int lengths[8] = '{1, 2, 3, 4, 5, 6, 8, 12};
        seg_c2[h] = choices[$urandom_range(0, 8)];
        seg_left_c2[h] = lengths[$urandom_range(0, 7)];
      end
      seg_left_c2[h]--;
      return seg_c2[h];
    end
    return cfg_exp[h];
  endfunction

  function automatic byte_t plan_g1(int h);
    byte_t g1;
    g1 = g1_random ? byte_t'($urandom) : 8'h00;
    if (rdi_segments) begin
      if (seg_left_g1[h] == 0) begin
        seg_code[h] = $urandom_range(0, 7);
        seg_left_g1[h] = $urandom_range(1, 14);
      end
      seg_left_g1[h]--;
      g1[3:1] = 3'(seg_code[h]);
    end
    return g1;
  endfunction

  function automatic byte_t plan_h4(int h);
    h4_tx[h] = (h4_tx[h] + 1) % 4;
    if (h4_errors) begin
      if (seg_left_h4[h] == 0) begin
        h4_bad[h] = !h4_bad[h];
        seg_left_h4[h] = h4_bad[h] ? $urandom_range(1, 12) : $urandom_range(1, 20);
      end
      seg_left_h4[h]--;
      // Skip a phase in every bad frame, so none of them is in sequence
      if (h4_bad[h]) begin
        h4_last[h] = (h4_last[h] + 2) % 4;
        return byte_t'({6'($urandom), 2'(h4_last[h])});
      end
    end
    h4_last[h] = h4_tx[h];
    return byte_t'({6'b111111, 2'(h4_tx[h])});
  endfunction

  function automatic byte_t plan_b3_mask();
    byte_t mask = '0;
    int count;
    if (!b3_errors_on || $urandom_range(0, 3) == 0) return '0;
    count = $urandom_range(1, 8);
    while (ones(mask) < count) mask[$urandom_range(0, 7)] = 1'b1;
    return mask;
  endfunction

  function automatic byte_t plan_j1(int h, int n);
    int len = cfg_fmt16[h] ? 16 : 64;
    byte_t b = tx_msg[h][(tx_phase[h]+n)%len];
    if (trace_error_pct > 0 && $urandom_range(0, 99) < trace_error_pct) begin
      b[$urandom_range(0, 6)] ^= 1'b1;
    end
    return b;
  endfunction

  // Place of the POH byte that a head sends at a position, or -1 where it sends none
  function automatic int next_place(int h, int row, int col, bit stuff);
    int place = -1;
    bit in_h3 = adjust[h] < 0 && row == STUFF_ROW && col == H3_COL;
    if (stuff) moved_by_increment[tx_place[h]]++;
    if ((col == poh_col[h] && !stuff) || in_h3) begin
      place = tx_place[h];
      tx_place[h] = (tx_place[h] + 1) % ROWS;
      if (in_h3 && place == 0) j1_in_h3++;
    end
    return place;
  endfunction

  // Choose the adjustments of a frame, at least 4 frames apart for each head
  task automatic plan_adjustments(int f, int count);
    for (int s = 0; s < SLOTS; s++) begin
      adjust[s] = 0;
      if (head_of[s] != s || f < 2 || f >= count - 2 || frame_now - last_adjust[s] < 4) continue;
      if ($urandom_range(0, 2) != 0) continue;
      adjust[s] = ($urandom_range(0, 1) == 1) ? 1 : -1;
      last_adjust[s] = frame_now;
      if (adjust[s] > 0) increments++;
      else decrements++;
    end
  endtask

  function automatic bit in_hold_window(longint at);
    foreach (hold_from[i]) begin
      if (at >= hold_from[i] && at < hold_to[i]) return 1;
    end
    return 0;
  endfunction

  // A lost slot has no marks from the H3 byte of frame lost_from to the byte before that of lost_to
  function automatic bit lost_at(int slot, int row, int col);
    int after_h3 = (row > STUFF_ROW || (row == STUFF_ROW && col >= H3_COL)) ? 1 : 0;
    int position = 2 * frame_now + after_h3;
    if (lost_from[slot] < 0) return 0;
    return position > 2 * lost_from[slot] && position <= 2 * lost_to[slot];
  endfunction

  // Register reads that meet a POH update of the same slot
  // A region 5 access is served with the first byte of its slot that is on the stream from
  // two cycles before the request on. A request 45 cycles before a byte of the slot therefore
  // meets that byte, and one 46 cycles before takes the byte of the previous turn.
  int meet_slot = -1;
  bit meet_status;
  bit meet_before;
  bit meet_waiting;
  longint meet_req_at;
  longint meet_ack_at;
  int meet_done[2][2];

  // Wider meets: every POH byte that updates a counter or the status, and SLOT_CFG writes
  localparam int MEET_KINDS = 6;
  localparam int MEET_ROWS[MEET_KINDS] = '{1, 3, 2, 3, 5, 2};
  localparam int MEET_BASE[MEET_KINDS] = '{B3_BASE, REI_BASE, STATUS_BASE, STATUS_BASE,
                                           STATUS_BASE, CFG_BASE};
  localparam string MEET_NAME[MEET_KINDS] = '{"B3_COUNT at B3", "REI_COUNT at G1",
                                              "SLOT_STATUS at C2", "SLOT_STATUS at G1",
                                              "SLOT_STATUS at H4", "SLOT_CFG write at C2"};
  bit meet_wide;
  int meet_kind;
  byte_t meet_label;
  int meet_wide_done[MEET_KINDS][2];

  // Restarts of one port while its traffic runs
  bit restart_live;
  longint live_restarts[$];

  task automatic meet_plan(int slot);
    longint target;
    if (meet_wide) begin
      byte_t labels_set[4] = '{8'h01, 8'h02, 8'h04, 8'h13};
      if (meet_slot >= 0 || frame_now >= frames - 2) return;
      meet_kind = $urandom_range(0, MEET_KINDS - 1);
      meet_status = meet_kind >= 2;
      meet_before = 1'($urandom_range(0, 1));
      meet_label = labels_set[$urandom_range(0, 3)];
      target = cycle_count + 64'(MEET_ROWS[meet_kind] * ROW_CYCLES);
      meet_req_at = target - (meet_before ? 46 : 45);
      meet_ack_at = meet_before ? target - 43 : target + 5;
      meet_slot = slot;
      return;
    end
    if (!meet_on || meet_slot >= 0 || frame_now >= frames - 2 || $urandom_range(0, 7) != 0) return;
    meet_status = 1'($urandom_range(0, 1));
    meet_before = 1'($urandom_range(0, 1));
    target = cycle_count + (meet_status ? 64'(5 * ROW_CYCLES) : 64'(ROW_CYCLES));
    meet_req_at = target - (meet_before ? 46 : 45);
    meet_ack_at = meet_before ? target - 43 : target + 5;
    meet_slot = slot;
  endtask

  task automatic meet_drive();
    regs.req = 1'b0;
    if (meet_slot < 0) return;
    if (meet_wide) begin
      wide_meet_drive();
      return;
    end
    if (cycle_count == meet_req_at) begin
      regs.req = 1'b1;
      regs.we = 1'b0;
      regs.addr = 16'((meet_status ? STATUS_BASE : B3_BASE) + 4 * meet_slot);
      regs.wdata = '0;
      meet_waiting = 1'b1;
    end else if (meet_waiting && regs.ack) begin
      logic [31:0] expected;
      if (meet_status) begin
        expected = status_expected(meet_slot);
      end else begin
        expected = 32'(b3_sum[meet_slot] - read_b3[meet_slot]);
        read_b3[meet_slot] += longint'(regs.rdata);
      end
      if (cycle_count != meet_ack_at || regs.rdata !== expected) begin
        $error("slot %0d: %s read %s its update answered 0x%08h in cycle %0d, expected 0x%08h in cycle %0d",
               meet_slot, meet_status ? "SLOT_STATUS" : "B3_COUNT", meet_before ? "before" : "meeting",
               regs.rdata, cycle_count, expected, meet_ack_at);
        error_count++;
      end
      meet_done[meet_status][meet_before]++;
      meet_waiting = 1'b0;
      meet_slot = -1;
    end
  endtask

  // Serve one of the wider meets
  task automatic wide_meet_drive();
    logic [31:0] expected;
    bit write = meet_kind == MEET_KINDS - 1;
    if (cycle_count == meet_req_at) begin
      regs.req = 1'b1;
      regs.we = write;
      regs.addr = 16'(MEET_BASE[meet_kind] + 4 * meet_slot);
      regs.wdata = {22'd0, cfg_tim_en[meet_slot], cfg_fmt16[meet_slot], meet_label};
      meet_waiting = 1'b1;
      return;
    end
    if (!meet_waiting || !regs.ack) return;
    case (meet_kind)
      0: begin
        expected = 32'(b3_sum[meet_slot] - read_b3[meet_slot]);
        read_b3[meet_slot] += longint'(regs.rdata);
      end
      1: begin
        expected = 32'(rei_sum[meet_slot] - read_rei[meet_slot]);
        read_rei[meet_slot] += longint'(regs.rdata);
      end
      MEET_KINDS - 1: begin
        cfg_exp[meet_slot] = meet_label;
        expected = regs.rdata;
      end
      default: expected = status_expected(meet_slot);
    endcase
    if (cycle_count != meet_ack_at || regs.rdata !== expected) begin
      $error("slot %0d: %s %s its update answered 0x%08h in cycle %0d, expected 0x%08h in cycle %0d",
             meet_slot, MEET_NAME[meet_kind], meet_before ? "before" : "meeting", regs.rdata,
             cycle_count, expected, meet_ack_at);
      error_count++;
    end
    meet_wide_done[meet_kind][meet_before]++;
    meet_waiting = 1'b0;
    meet_slot = -1;
  endtask

  // Restart a port without hold, with the pass starting at the byte before the pulse. A restart
  // waits while an access is served at a turn before that byte and answered after it.
  task automatic live_restart_drive();
    int port = (cfg.mode == LINE_1X768) ? 0 : 1;
    if (live_restarts.size() == 0) return;
    if (cycle_count == live_restarts[0] - 1) begin
      if (meet_slot >= 0 && meet_ack_at >= cycle_count - 1 && meet_ack_at <= cycle_count + 6) begin
        live_restarts[0]++;
        return;
      end
      model_restart(port);
    end
    if (cycle_count == live_restarts[0]) begin
      $display("[%0t] %s: restart of port %0d in traffic, frame %0d", $time, test_name, port,
               frame_now);
      cfg.restart[port] = 1'b1;
      void'(live_restarts.pop_front());
    end
  endtask

  // Drive one cycle of the stream and run the model on it
  task automatic drive_cycle(int row, int col, int round);
    for (int l = 0; l < LANES; l++) begin
      int s = 16 * round + l;
      int h = head_of[s];
      int idx = -1;
      bit j1 = 0;
      bit poh = 0;
      bit held = stream.hold[l/4] || (sweep_left > 0);
      bit lost = lost_at(s, row, col);
      bit stuff = adjust[h] > 0 && row == STUFF_ROW && col == FIRST_SPE_COL;
      bit unmarked;
      byte_t b = byte_t'($urandom);
      if (justify_on) begin
        if (s == h) place_at[h] = next_place(h, row, col, stuff);
        idx = place_at[h];
        j1  = (idx == 0);
        poh = (s == h) && idx >= 0;
      end else if (col == poh_col[h]) begin
        idx = (row - j1_row_tx[h] + ROWS) % ROWS;
        j1  = (idx == 0);
        poh = (s == h);
      end
      if (poh) begin
        unique case (idx)
          0: begin
            spe_index[h]++;
            b = plan_j1(h, spe_index[h]);
            if (rst_n && !held && !lost) meet_plan(h);
          end
          1: b = tx_group[h] ^ plan_b3_mask();
          2: b = plan_c2(h, spe_index[h]);
          3: b = plan_g1(h);
          5: b = plan_h4(h);
          default: ;
        endcase
      end

      // Keep the sent parity of every slot
      if (j1) begin
        if (s == h) tx_group[h] = tx_parity[s];
        else tx_group[h] ^= tx_parity[s];
        tx_parity[s] = b;
      end else if (!stuff) begin
        tx_parity[s] ^= b;
      end

      // Take the marks away from a lost slot
      if (lost) begin
        j1  = 0;
        poh = 0;
      end
      unmarked = lost && col >= FIRST_SPE_COL && !(row == STUFF_ROW && col == FIRST_SPE_COL);
      stream.data[l] = b;
      stream.spe[l] = !lost && !stuff;
      stream.j1[l] = j1;
      stream.poh[l] = poh;
      stream.v5[l] = 1'b0;

      // Model the byte as the unit will see it
      if (rst_n) begin
        if (j1) begin
          if (s == h) begin
            group_parity[h] = parity[s];
            group_ok[h] = started[s];
          end else begin
            group_parity[h] ^= parity[s];
            group_ok[h] &= started[s];
          end
          parity[s]  = b;
          started[s] = !held;
        end else if (held) begin
          started[s] = 0;
        end else if (!lost && !stuff) begin
          parity[s] ^= b;
        end
        if (unmarked) begin
          started[s]  = 0;
          group_ok[h] = 0;
        end
        if (poh) begin
          if (j1 && !held) model_first_j1(s);
          model_poh(l, s, idx, b, j1, held);
        end
      end
    end
  endtask

  // Compare records as they leave the unit
  // Count defect changes and nonzero counts in the records
  function automatic void note_record(int slot, poh_evt_t rec);
    bit now[KINDS];
    now = '{rec.uneq, rec.plm, rec.pdi, rec.vc_ais, rec.tim, rec.rdi, rec.lom, rec.erdi != 0};
    for (int k = 0; k < KINDS; k++) begin
      if (now[k] && !last_state[slot][k]) begin
        rises[k]++;
        slot_rises[slot][k]++;
      end
      if (!now[k] && last_state[slot][k]) begin
        falls[k]++;
        slot_falls[slot][k]++;
      end
      last_state[slot][k] = now[k];
    end
    if (rec.b3_errors != 0) b3_records++;
    if (rec.rei != 0) rei_records++;
  endfunction

  // Fail a test whose traffic did not reach what it is meant to exercise
  task automatic require(input bit condition, input string what);
    if (!condition) begin
      $error("%s: %s was not exercised", test_name, what);
      error_count++;
    end
  endtask

  task automatic check_exercised();
    for (int k = 0; k < KINDS; k++) begin
      $display("%s: %-6s raised %0d times, cleared %0d times", test_name, kind_name[k], rises[k],
               falls[k]);
    end
    $display("%s: %0d records with B3 errors, %0d with REI", test_name, b3_records, rei_records);
    if ((test_name.substr(0, 1) == "b3" && b3_errors_on) || test_name == "hold_quarter") begin
      require(b3_records > 0 && rei_records > 0, "B3 and REI counting");
    end
    if (test_name == "c2_labels") begin
      for (int k = 0; k < 4; k++) require(rises[k] > 0 && falls[k] > 0, kind_name[k]);
    end
    if (test_name == "rdi_erdi") begin
      require(rises[5] > 0 && falls[5] > 0 && rises[7] > 0 && falls[7] > 0, "RDI and ERDI changes");
    end
    if (test_name.substr(0, 6) == "b3_lost") begin
      $display("%s: %0d B3 bytes of heads not compared after frame 4", test_name, skipped_b3);
      require(skipped_b3 > 0, "a group value left out because of a lost member");
    end
    if (test_name == "h4_lom") require(rises[6] > 0 && falls[6] > 0, "LOM entry and exit");
    if (justify_on) begin
      $display("%s: %0d increments, %0d decrements, %0d with the J1 in H3", test_name, increments,
               decrements, j1_in_h3);
      $display("%s: increments that moved J1 %0d, B3 %0d, C2 %0d, G1 %0d, F2 %0d, H4 %0d times",
               test_name, moved_by_increment[0], moved_by_increment[1], moved_by_increment[2],
               moved_by_increment[3], moved_by_increment[4], moved_by_increment[5]);
      require(increments > 0 && decrements > 0 && j1_in_h3 > 0, "increments and decrements");
      for (int k = 0; k <= 5; k++) require(moved_by_increment[k] > 0, "each POH byte moved");
    end
    if (hold_from.size() > 0) begin
      $display("%s: %0d records of SPEs whose J1 was held", test_name, held_j1_records);
      require(held_j1_records > 0, "a record after a held J1");
    end
    if (test_name == "b3_groups" || test_name == "b3_clean") begin
      $display("%s: %0d B3 bytes of heads compared with their group value", test_name,
               compared_b3);
      require(compared_b3 > 0, "a B3 byte compared with its group value");
    end
    if (test_name == "b3_clean") begin
      longint total = 0;
      for (int s = 0; s < SLOTS; s++) total += b3_sum[s];
      if (b3_records != 0 || total != 0) begin
        $error("%s: %0d records with B3 errors and %0d model violations on an error-free stream",
               test_name, b3_records, total);
        error_count++;
      end
    end
    if (meet_on && !meet_wide) begin
      $display("%s: reads meeting their update: %0d B3_COUNT, %0d SLOT_STATUS; before it: %0d, %0d",
               test_name, meet_done[0][0], meet_done[1][0], meet_done[0][1], meet_done[1][1]);
      for (int k = 0; k < 2; k++) begin
        require(meet_done[0][k] > 0 && meet_done[1][k] > 0, "reads at and before an update");
      end
    end
    if (meet_wide) begin
      for (int k = 0; k < MEET_KINDS; k++) begin
        $display("%s: %s, %0d meeting its update and %0d before it", test_name, MEET_NAME[k],
                 meet_wide_done[k][0], meet_wide_done[k][1]);
        require(meet_wide_done[k][0] > 0 && meet_wide_done[k][1] > 0, MEET_NAME[k]);
      end
    end
    if (restart_live) require(live_restarts.size() == 0, "every restart in traffic");
    if (test_name != "reset_sweep" && test_name != "reset_values") begin
      $display("%s: slowest region 5 answer %0d cycles after its request", test_name,
               reg_latency_max);
    end
    if (test_name.substr(0, 4) == "trace")
      require(rises[4] > 0 && falls[4] > 0, "TIM entry and exit");
    if (test_name == "uneq_burst") begin
      // Bursts sit between the entry and the exit, so each head must change exactly twice
      for (int s = 0; s < SLOTS; s++) begin
        if (head_of[s] == s && (slot_rises[s][0] != 1 || slot_falls[s][0] != 1)) begin
          $error("slot %0d: UNEQ raised %0d and cleared %0d times around error bursts", s,
                 slot_rises[s][0], slot_falls[s][0]);
          error_count++;
        end
      end
    end
  endtask

  // Records in flight when reset arrives are lost, so the expected ones are dropped too
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < LANES; l++) expected_q[l].delete();
    end else begin
      for (int l = 0; l < LANES; l++) begin
        if (evt.valid[l]) begin
          if (expected_q[l].size() == 0) begin
            $error("lane %0d: unexpected record for round %0d", l, evt.round[l]);
            error_count++;
          end else begin
            automatic expected_t e = expected_q[l].pop_front();
            note_record(16 * int'(evt.round[l]) + l, evt.evt[l]);
            if (e.round !== evt.round[l] || e.rec !== evt.evt[l]) begin
              $error("lane %0d round %0d: record %b, expected round %0d record %b", l,
                     evt.round[l], evt.evt[l], e.round, e.rec);
              error_count++;
              cover_known[16*int'(evt.round[l])+l] = 0;
            end else begin
              cover_record(16 * int'(evt.round[l]) + l, evt.evt[l]);
            end
            record_count++;
          end
        end
      end
    end
  end

  // Deepest J1 queue seen
  for (genvar l = 0; l < LANES; l++) begin : g_depth
    always @(posedge clk) begin
      if (int'(dut.g_lane[l].u_queue.count) > max_queue)
        max_queue = int'(dut.g_lane[l].u_queue.count);
    end
  end

  // Watchdog
  initial begin
    int limit;
    if (!$value$plusargs("cycles=%d", limit)) limit = 3_000_000;
    repeat (limit) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", limit);
    $display("TEST %s FAIL", test_name);
    $finish;
  end

  // Counter reads while traffic runs
  bit traffic_on;

  task automatic background_reader();
    logic [31:0] value;
    while (traffic_on) begin
      int s = head_of[$urandom_range(0, SLOTS-1)];
      repeat ($urandom_range(20, 400)) @(negedge clk);
      if (!traffic_on) break;
      reg_read(REGION_REGS, B3_BASE + 4 * s, value);
      read_b3[s] += longint'(value);
      reg_read(REGION_REGS, REI_BASE + 4 * s, value);
      read_rei[s] += longint'(value);
      reg_read(REGION_REGS, STATUS_BASE + 4 * s, value);

      // Trace windows pause the engine; the expected trace must read back unchanged
      if (trace_test) begin
        int w = $urandom_range(0, cfg_fmt16[s] ? 3 : 15);
        reg_read(REGION_EXP, 64 * s + 4 * w, value);
        if (value !== {exp_mem[s][4*w+3], exp_mem[s][4*w+2], exp_mem[s][4*w+1], exp_mem[s][4*w]}) begin
          $error("slot %0d word %0d: expected trace read 0x%08h during traffic", s, w, value);
          error_count++;
        end
        reg_read(REGION_ACC, 64 * s + 4 * w, value);
      end
    end
  endtask

  // Clear the model state of one port, as a restart does
  task automatic model_restart(int port);
    for (int s = 0; s < SLOTS; s++) begin
      if (cfg.mode == LINE_4X192 && (s % LANES) / 4 != port) continue;
      started[s] = 0;
      group_ok[s] = 0;
      seen[s] = 0;
      c2_valid[s] = 0;
      acc_c2[s] = 8'h00;
      rdi[s] = 0;
      erdi[s] = 0;
      lom[s] = 0;
      h4_phase[s] = 0;
      t_known[s] = 0;
      t_tim[s] = 0;
      t_stable[s] = 0;
      cover_known[s] = 0;
    end
  endtask

  // Give the lanes of a port new group types, and follow them in the model
  bit pre_go;
  bit pre_done;
  bit restart_pulsed;
  bit post_done;

  task automatic change_map(int port);
    ctype_e kinds[4] = '{CT_STS3C, CT_STS1, CT_STS48C, CT_STS12C};
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 16; r++) cfg.ctype[4*port+k][r] = kinds[k];
    end
    for (int s = 0; s < SLOTS; s++) head_of[s] = find_head(s);
    for (int s = 0; s < SLOTS; s++) begin
      poh_col[s] = poh_col[head_of[s]];
      j1_row_tx[s] = j1_row_tx[head_of[s]];
    end
    $display("[%0t] %s: port %0d takes STS-3c, STS-1, STS-48c and STS-12c lanes", $time,
             test_name, port);
  endtask

  // Read configuration and counts of some slots of the port before and after its restart,
  // while the port is held so that nothing changes under the reads
  task automatic restart_reader();
    int picked[16];
    logic [31:0] value;
    longint expected;
    int kept = 0;
    wait (pre_go);
    for (int i = 0; i < 16; i++) begin
      picked[i] = 16 * $urandom_range(0, ROUNDS - 1) + 4 * restart_port + $urandom_range(0, 3);
    end
    $display("[%0t] %s: reading slots of port %0d before the restart", $time, test_name,
             restart_port);
    foreach (picked[i]) begin
      automatic int slot = picked[i];
      reg_read(REGION_REGS, CFG_BASE + 4 * slot, value);
      if (value !== {22'd0, cfg_tim_en[slot], cfg_fmt16[slot], cfg_exp[slot]}) begin
        $error("slot %0d: SLOT_CFG 0x%08h before the restart", slot, value);
        error_count++;
      end
      reg_read(REGION_REGS, REI_BASE + 4 * slot, value);
      if (64'(value) != rei_sum[slot] - read_rei[slot]) begin
        $error("slot %0d: REI_COUNT %0d before the restart, expected %0d", slot, value,
               rei_sum[slot] - read_rei[slot]);
        error_count++;
      end
      read_rei[slot] += longint'(value);
    end
    pre_done = 1;
    wait (restart_pulsed);
    $display("[%0t] %s: reading the same slots after the restart", $time, test_name);
    foreach (picked[i]) begin
      automatic int slot = picked[i];
      reg_read(REGION_REGS, CFG_BASE + 4 * slot, value);
      if (value !== {22'd0, cfg_tim_en[slot], cfg_fmt16[slot], cfg_exp[slot]}) begin
        $error("slot %0d: SLOT_CFG 0x%08h after the restart", slot, value);
        error_count++;
      end
      reg_read(REGION_REGS, B3_BASE + 4 * slot, value);
      expected = b3_sum[slot] - read_b3[slot];
      if (64'(value) != expected) begin
        $error("slot %0d: B3_COUNT %0d after the restart, expected %0d", slot, value, expected);
        error_count++;
      end
      if (value != 0) kept++;
      read_b3[slot] += longint'(value);
      reg_read(REGION_REGS, REI_BASE + 4 * slot, value);
      if (64'(value) != rei_sum[slot] - read_rei[slot]) begin
        $error("slot %0d: REI_COUNT %0d after the restart, expected %0d", slot, value,
               rei_sum[slot] - read_rei[slot]);
        error_count++;
      end
      read_rei[slot] += longint'(value);
      reg_read(REGION_REGS, STATUS_BASE + 4 * slot, value);
      if (value !== status_expected(slot)) begin
        $error("slot %0d: SLOT_STATUS 0x%08h after the restart, expected 0x%08h", slot, value,
               status_expected(slot));
        error_count++;
      end
    end
    $display("%s: %0d of 16 slots kept a B3 count through the restart", test_name, kept);
    require(kept > 0, "a B3 count kept through a restart");
    post_done = 1;
  endtask

  // Engine and queues hold nothing of the lanes of a quarter
  function automatic bit quarter_idle(int q);
    return dut.queue_ready[4*q+:4] == '0 && !dut.u_trace.e1_valid && !dut.u_trace.e2_valid &&
        !dut.u_trace.e3_valid;
  endfunction

  // Run the stream for a number of frames
  task automatic run_traffic(int count);
    int reset_at = reset_in_traffic ? $urandom_range(
        FRAME_CYCLES * 3, FRAME_CYCLES * count / 2
    ) : -1;
    int reset_len = $urandom_range(1, 20);
    longint cycle = 0;
    int restart_wait = -1;

    // Start at the next frame start of the free-running timing
    @(posedge clk);
    while (!(pos_row == 0 && pos_col == 0 && pos_round == 0)) @(posedge clk);
    for (int f = 0; f < count; f++) begin
      frame_now++;
      if (justify_on) plan_adjustments(f, count);
      if (restart_port >= 0 && f == restart_frame) begin
        $display("[%0t] %s: holding port %0d for a restart in frame %0d", $time, test_name,
                 restart_port, f);
        restart_wait = 0;
      end
      if (f % 20 == 0)
        $display(
            "[%0t] %s: frame %0d of %0d, %0d records checked",
            $time,
            test_name,
            f,
            count,
            record_count
        );
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 0; col < ROW_COLS; col++) begin
          for (int round = 0; round < ROUNDS; round++) begin
            @(negedge clk);
            if (cycle == longint'(reset_at)) begin
              $display("[%0t] %s: reset for %0d cycles in frame %0d", $time, test_name, reset_len,
                       f);
              rst_n = 1'b0;
            end
            if (reset_at >= 0 && cycle == longint'(reset_at) + longint'(reset_len)) begin
              rst_n = 1'b1;
            end
            if (!rst_n) model_reset();
            for (int q = 0; q < QUARTERS; q++) begin
              stream.hold[q] = (q == hold_quarter) &&
                  ((f >= hold_start && f < hold_start + hold_frames) || in_hold_window(cycle_count));
            end

            // Restart a held port once the unit has nothing of it in flight
            cfg.restart = '0;
            if (restart_wait >= 0) begin
              stream.hold[restart_port] = 1'b1;
              restart_wait++;
              if (restart_wait == 8 && !quarter_idle(restart_port)) restart_wait = 7;
              if (restart_wait == 8 && restart_map && !pre_done) begin
                pre_go = 1;
                restart_wait = 7;
              end
              if (restart_wait == 8) begin
                $display("[%0t] %s: restart of port %0d", $time, test_name, restart_port);
                if (restart_map) change_map(restart_port);
                cfg.restart[restart_port] = 1'b1;
                model_restart(restart_port);
                restart_pulsed = 1;
              end
              if (restart_wait == 10 && restart_map && !post_done) restart_wait = 9;
              if (restart_wait == 12) restart_wait = -1;
            end
            if (restart_live) live_restart_drive();
            if (meet_on) meet_drive();
            drive_cycle(row, col, round);
            cycle++;
            cycle_count++;
          end
        end
      end
    end
  endtask

  // Send nothing for a while so the pipelines drain
  task automatic idle(int count);
    repeat (count) begin
      @(negedge clk);
      stream.spe = '0;
      stream.j1  = '0;
      stream.poh = '0;
    end
  endtask

  // Final register and RAM checks against the model
  task automatic check_registers();
    logic [31:0] value;
    logic [31:0] expected;
    int checked = 0;
    $display("[%0t] %s: reading status and counters of every slot", $time, test_name);
    // Counts stay with a slot that was a head when it counted, through a map change
    for (int s = 0; s < SLOTS; s++) begin
      reg_read(REGION_REGS, STATUS_BASE + 4 * s, value);
      expected = status_expected(s);
      if (value !== expected) begin
        $error("slot %0d: SLOT_STATUS 0x%08h, expected 0x%08h", s, value, expected);
        error_count++;
      end
      reg_read(REGION_REGS, B3_BASE + 4 * s, value);
      if (value === 'x || 64'(value) + read_b3[s] != b3_sum[s]) begin
        $error("slot %0d: B3_COUNT %0d plus %0d read earlier, expected %0d", s, value, read_b3[s],
               b3_sum[s]);
        error_count++;
      end
      reg_read(REGION_REGS, REI_BASE + 4 * s, value);
      if (value === 'x || 64'(value) + read_rei[s] != rei_sum[s]) begin
        $error("slot %0d: REI_COUNT %0d plus %0d read earlier, expected %0d", s, value,
               read_rei[s], rei_sum[s]);
        error_count++;
      end
      reg_read(REGION_REGS, B3_BASE + 4 * s, value);
      if (value !== 0) begin
        $error("slot %0d: B3_COUNT not cleared by the read", s);
        error_count++;
      end
      if (meet_wide) begin
        reg_read(REGION_REGS, CFG_BASE + 4 * s, value);
        if (value !== {22'd0, cfg_tim_en[s], cfg_fmt16[s], cfg_exp[s]}) begin
          $error("slot %0d: SLOT_CFG 0x%08h, expected 0x%08h", s, value,
                 {22'd0, cfg_tim_en[s], cfg_fmt16[s], cfg_exp[s]});
          error_count++;
        end
      end
      checked++;
    end
    $display("[%0t] %s: %0d slots checked", $time, test_name, checked);
  endtask

  // Every region 5 register of every slot at its reset value
  task automatic check_reset_values();
    logic [31:0] value;
    int wrong = 0;
    $display("[%0t] %s: reading every region 5 register after reset", $time, test_name);
    for (int s = 0; s < SLOTS; s++) begin
      reg_read(REGION_REGS, CFG_BASE + 4 * s, value);
      if (value !== 32'h0000_0001) wrong++;
      reg_read(REGION_REGS, STATUS_BASE + 4 * s, value);
      if (value !== 32'd0) wrong++;
      reg_read(REGION_REGS, B3_BASE + 4 * s, value);
      if (value !== 32'd0) wrong++;
      reg_read(REGION_REGS, REI_BASE + 4 * s, value);
      if (value !== 32'd0) wrong++;
    end
    if (wrong != 0) begin
      $error("%0d registers differ from their reset values", wrong);
      error_count++;
    end
    $display("[%0t] %s: %0d registers read after reset", $time, test_name, 4 * SLOTS);
  endtask

  // Reset after traffic, and again in the middle of the clearing sweep. The first cycle with
  // rst_n high is cycle 0 of the sweep, which runs to cycle 47.
  task automatic reset_twice();
    int first = $urandom_range(1, 20);
    int middle = $urandom_range(4, SWEEP_CYCLES - 4);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (first) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    repeat (middle) @(negedge clk);
    $display("[%0t] %s: reset again in cycle %0d of the clearing sweep", $time, test_name, middle);
    rst_n = 1'b0;
    repeat ($urandom_range(1, 3)) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic check_sweep_access();
    logic [31:0] value;
    int slot = head_of[$urandom_range(0, SLOTS - 1)];
    int asked;

    // Ask in cycle 48, the first cycle after the sweep
    reset_twice();
    repeat (SWEEP_CYCLES - 1) @(negedge clk);
    $display("[%0t] %s: reading B3_COUNT of slot %0d in the first cycle after the sweep", $time,
             test_name, slot);
    reg_read(REGION_REGS, B3_BASE + 4 * slot, value);
    if (value !== 32'd0) begin
      $error("slot %0d: B3_COUNT 0x%08h after reset", slot, value);
      error_count++;
    end
    reg_write(REGION_REGS, CFG_BASE + 4 * slot, 32'h0000_03A5);
    reg_read(REGION_REGS, CFG_BASE + 4 * slot, value);
    if (value !== 32'h0000_03A5) begin
      $error("slot %0d: SLOT_CFG 0x%08h after a write of 0x3A5", slot, value);
      error_count++;
    end

    // Ask during the sweep; the answer waits for its end
    reset_twice();
    asked = $urandom_range(1, SWEEP_CYCLES - 10);
    repeat (asked - 1) @(negedge clk);
    fork
      reg_read(REGION_REGS, CFG_BASE + 4 * slot, value);
      begin
        int cycles = asked - 1;
        while (!regs.ack) begin
          @(negedge clk);
          cycles++;
        end
        if (cycles < SWEEP_CYCLES + 2 || cycles > SWEEP_CYCLES - 1 + REG_LATENCY_MAX) begin
          $error("request of cycle %0d answered in cycle %0d", asked, cycles);
          error_count++;
        end
        $display("[%0t] %s: request of sweep cycle %0d answered in cycle %0d", $time,
                 test_name, asked, cycles);
      end
    join
    if (value !== 32'h0000_0001) begin
      $error("slot %0d: SLOT_CFG 0x%08h read during the sweep", slot, value);
      error_count++;
    end
  endtask

  task automatic check_accepted();
    logic [31:0] value;
    int words = 0;
    $display("[%0t] %s: reading the accepted trace RAM", $time, test_name);
    for (int s = 0; s < SLOTS; s++) begin
      if (head_of[s] != s || !t_known[s]) continue;
      for (int w = 0; w < 16; w++) begin
        reg_read(REGION_ACC, 64 * s + 4 * w, value);
        for (int k = 0; k < 4; k++) begin
          if (acc_written[s][4*w+k] && value[8*k+:8] !== acc_mem[s][4*w+k]) begin
            $error("slot %0d byte %0d: accepted 0x%02h, expected 0x%02h", s, 4 * w + k,
                   value[8*k+:8], acc_mem[s][4*w+k]);
            error_count++;
          end
        end
        words++;
      end
    end
    $display("[%0t] %s: %0d accepted trace words checked", $time, test_name, words);
  endtask

  // Program the slot configuration and the expected traces
  task automatic program_slots(int tim_percent, int equal_percent);
    logic [31:0] value;
    $display("[%0t] %s: writing slot configuration and expected traces", $time, test_name);
    for (int s = 0; s < SLOTS; s++) begin
      byte_t msg[64];
      int len;
      if (head_of[s] != s) continue;
      if (c2_segments) begin
        byte_t labels_set[5] = '{8'h01, 8'h02, 8'h04, 8'h13, 8'h00};
        cfg_exp[s] = labels_set[$urandom_range(0, 4)];
      end else begin
        cfg_exp[s] = 8'h02;
      end
      cfg_fmt16[s]  = slot_sdh(s);
      cfg_tim_en[s] = ($urandom_range(0, 99) < tim_percent);
      reg_write(REGION_REGS, CFG_BASE + 4 * s, {22'd0, cfg_tim_en[s], cfg_fmt16[s], cfg_exp[s]});
      len = cfg_fmt16[s] ? 16 : 64;
      make_message(s, cfg_fmt16[s], 0, msg);
      for (int i = 0; i < 64; i++) tx_msg[s][i] = msg[i];
      tx_phase[s] = $urandom_range(0, len - 1);
      if ($urandom_range(0, 99) >= equal_percent) make_message(s, cfg_fmt16[s], 1, msg);
      for (int i = 0; i < 64; i++) exp_mem[s][i] = (i < len) ? msg[i] : 8'h00;
      for (int w = 0; w < len / 4; w++) begin
        reg_write(REGION_EXP, 64 * s + 4 * w, {
                  exp_mem[s][4*w+3], exp_mem[s][4*w+2], exp_mem[s][4*w+1], exp_mem[s][4*w]});
      end
    end
    // Read back one slot to check the windows
    reg_read(REGION_REGS, CFG_BASE + 4 * head_of[SLOTS-1], value);
    if (value[9:0] !== {cfg_tim_en[head_of[SLOTS-1]], cfg_fmt16[head_of[SLOTS-1]], cfg_exp[head_of[SLOTS-1]]}) begin
      $error("SLOT_CFG read back 0x%0h", value);
      error_count++;
    end
    reg_read(REGION_EXP, 64 * head_of[0], value);
    if (value !== {exp_mem[head_of[0]][3], exp_mem[head_of[0]][2], exp_mem[head_of[0]][1], exp_mem[head_of[0]][0]}) begin
      $error("expected trace read back 0x%0h", value);
      error_count++;
    end
  endtask

  // Change what some slots send, to move TIM in both directions
  task automatic swap_messages(int percent);
    for (int s = 0; s < SLOTS; s++) begin
      if (head_of[s] == s && $urandom_range(0, 99) < percent) begin
        for (int i = 0; i < 64; i++) tx_msg[s][i] = exp_mem[s][i];
      end
    end
  endtask

  initial begin
    string map;
    bit mode768;
    int std_mask;
    int tim_percent;
    int equal_percent;
    logic [31:0] value;

    if (!$value$plusargs("test=%s", test_name)) test_name = "b3_mix_4x192";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("TEST %s seed %0d", test_name, seed);

    // Defaults
    frames = 40;
    random_pointers = 1;
    b3_errors_on = 0;
    g1_random = 0;
    c2_segments = 0;
    uneq_script = 0;
    rdi_segments = 0;
    h4_errors = 0;
    trace_test = 0;
    trace_error_pct = 0;
    hold_quarter = -1;
    hold_start = 0;
    hold_frames = 0;
    reset_in_traffic = 0;
    reader_on = 0;
    restart_port = -1;
    restart_frame = 0;
    lost_slots = 0;
    lost_map_forced = 0;
    meet_on = 0;
    meet_wide = 0;
    restart_live = 0;
    restart_map = 0;
    reset_check = 0;
    justify_on = 0;
    frame_now = -1;
    skipped_b3 = 0;
    map = "sts1";
    mode768 = 0;
    std_mask = 'b1100;
    tim_percent = 0;
    equal_percent = 100;

    unique case (test_name)
      "b3_mix_4x192": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
      end
      "b3_mix_1x768": begin
        map = "mix1x768";
        mode768 = 1;
        std_mask = 'b0001;
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
      end
      "b3_sts768c": begin
        map = "sts768c";
        frames = 100;
        mode768 = 1;
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
      end
      "c2_labels": begin
        c2_segments = 1;
        frames = 80;
      end
      "uneq_burst": begin
        uneq_script = 1;
        frames = 100;
        std_mask = 'b0101;
      end
      "rdi_erdi": begin
        rdi_segments = 1;
        frames = 120;
      end
      "h4_lom": begin
        h4_errors = 1;
        frames = 120;
      end
      "trace16_equal": begin
        trace_test = 1;
        random_pointers = 0;
        std_mask = 'b1111;
        tim_percent = 90;
        equal_percent = 50;
        trace_error_pct = 2;
        frames = 110;
        reader_on = 1;
      end
      "trace64": begin
        trace_test = 1;
        std_mask = 'b0000;
        tim_percent = 90;
        equal_percent = 50;
        trace_error_pct = 1;
        frames = 520;
      end
      "hold_quarter": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        hold_quarter = 1;
        hold_start = 12;
        hold_frames = 5;
        frames = 40;
      end
      "restart_port": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        trace_test = 1;
        tim_percent = 50;
        equal_percent = 50;
        restart_port = 1;
        restart_frame = 20;
        frames = 60;
      end
      "b3_lost_192c": begin
        map = "sts192c";
        g1_random = 1;
        lost_map_forced = 1;
      end
      "b3_lost_mix": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
        lost_map_forced = 1;
        lost_slots = 6;
      end
      "b3_lost_1x768": begin
        map = "mix1x768";
        mode768 = 1;
        std_mask = 'b0001;
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
        lost_slots = 12;
        frames = 50;
      end
      "b3_lost_768c": begin
        map = "sts768c";
        mode768 = 1;
        b3_errors_on = 1;
        g1_random = 1;
        lost_slots = 4;
        frames = 60;
      end
      "b3_groups": begin
        map = "sts48c_3c";
        b3_errors_on = 1;
        g1_random = 1;
        reader_on = 1;
      end
      "b3_clean": begin
        map = "sts48c_3c";
        g1_random = 1;
        reader_on = 1;
        frames = 24;
      end
      "reg_meet": begin
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        h4_errors = 1;
        meet_on = 1;
        frames = 60;
      end
      "meet_all", "meet_all_1x768": begin
        map = "mix4x192";
        if (test_name == "meet_all_1x768") begin
          map = "mix1x768";
          mode768 = 1;
          std_mask = 'b0001;
        end
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        h4_errors = 1;
        meet_on = 1;
        meet_wide = 1;
        restart_live = 1;
        frames = 60;
        for (int k = 1; k <= 3; k++) begin
          live_restarts.push_back(longint'(15 * k * FRAME_CYCLES + $urandom_range(0, FRAME_CYCLES - 1)));
        end
      end
      "reset_sweep", "reset_values": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        reset_check = 1;
        frames = 8;
      end
      "restart_map": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        restart_map = 1;
        restart_port = 1;
        restart_frame = 20;
        frames = 40;
      end
      "justify_poh", "justify_poh_1x768": begin
        map = "mix4x192";
        if (test_name == "justify_poh_1x768") begin
          map = "mix1x768";
          mode768 = 1;
          std_mask = 'b0001;
        end
        b3_errors_on = 1;
        g1_random = 1;
        c2_segments = 1;
        h4_errors = 1;
        justify_on = 1;
        frames = 40;
      end
      "hold_spe": begin
        b3_errors_on = 1;
        g1_random = 1;
        hold_quarter = 1;
        frames = 30;
        for (int k = 1; k <= 4; k++) begin
          longint from = longint'(6 * k * FRAME_CYCLES + $urandom_range(0, FRAME_CYCLES - 1));
          hold_from.push_back(from);
          hold_to.push_back(from + longint'($urandom_range(ROW_CYCLES / 2, 5 * ROW_CYCLES)));
        end
      end
      "reset_mid": begin
        map = "mix4x192";
        b3_errors_on = 1;
        g1_random = 1;
        rdi_segments = 1;
        h4_errors = 1;
        reset_in_traffic = 1;
        frames = 60;
      end
      default: begin
        $error("unknown test %s", test_name);
        $display("TEST %s FAIL", test_name);
        $finish;
      end
    endcase

    // Quiet bus and stream
    regs.req = 1'b0;
    exp_trace.req = 1'b0;
    acc_trace.req = 1'b0;
    stream.spe = '0;
    stream.j1 = '0;
    stream.poh = '0;
    stream.v5 = '0;
    stream.hold = '0;
    stream.data = '0;
    cfg.mode = mode768 ? LINE_1X768 : LINE_4X192;
    for (int p = 0; p < PORTS; p++) cfg.std[p] = std_mask[p] ? STD_SDH : STD_SONET;
    cfg.vote_8of10 = '0;
    cfg.restart = '0;
    set_map(map);

    // Slot map and pointers
    for (int s = 0; s < SLOTS; s++) head_of[s] = find_head(s);
    for (int s = 0; s < SLOTS; s++) begin
      if (head_of[s] == s) begin
        poh_col[s] = random_pointers ? $urandom_range(0, ROW_COLS - 1) : 1;
        j1_row_tx[s] = random_pointers ? $urandom_range(0, ROWS - 1) : 3;
        start_plan(s);
        if (justify_on) poh_col[s] = FIRST_SPE_COL;
        tx_place[s] = (ROWS - j1_row_tx[s]) % ROWS;
      end
    end
    // Members get plans too when they can become heads in a restart
    if (restart_map) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (head_of[s] != s) begin
          start_plan(s);
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      poh_col[s] = poh_col[head_of[s]];
      j1_row_tx[s] = j1_row_tx[head_of[s]];
      tx_parity[s] = 0;
      tx_group[s] = 0;
      adjust[s] = 0;
      last_adjust[s] = -100;
      j1_held[s] = 0;
      lost_from[s] = -1;
      lost_to[s] = -1;
      read_b3[s] = 0;
      read_rei[s] = 0;
      parity[s] = 0;
      group_parity[s] = 0;
      for (int i = 0; i < 64; i++) acc_written[s][i] = 0;
    end

    // Slots that lose their marks for a few frames
    if (test_name == "b3_lost_192c") begin
      lost_from[268] = 18;
      lost_to[268]   = 26;
    end else if (lost_map_forced) begin
      automatic int forced[8] = '{1, 146, 268, 341, 489, 166, 116, 53};
      foreach (forced[i]) begin
        lost_from[forced[i]] = $urandom_range(4, frames - 10);
        lost_to[forced[i]]   = lost_from[forced[i]] + $urandom_range(1, 6);
      end
    end
    for (int i = 0; i < lost_slots; i++) begin
      automatic int s = $urandom_range(0, SLOTS - 1);
      lost_from[s] = $urandom_range(4, frames - 10);
      lost_to[s]   = lost_from[s] + $urandom_range(1, 6);
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (lost_from[s] >= 0)
        $display(
            "[%0t] %s: slot %0d (%s of slot %0d) has no marks in frames %0d to %0d",
            $time,
            test_name,
            s,
            (head_of[s] == s) ? "head" : "member",
            head_of[s],
            lost_from[s],
            lost_to[s]
        );
    end

    // Reset
    model_reset();
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (60) @(negedge clk);
    $display("[%0t] %s: out of reset, map %s, %0d frames", $time, test_name, map, frames);

    program_slots(tim_percent, equal_percent);

    // Traffic
    traffic_on = 1;
    fork
      begin
        if (trace_test) begin
          run_traffic(frames / 2);
          $display("[%0t] %s: changing the sent traces", $time, test_name);
          swap_messages(50);
          run_traffic(frames - frames / 2);
        end else begin
          run_traffic(frames);
        end

        // Take the marks off before the reader finishes, or the last byte repeats until it does
        idle(1);
        traffic_on = 0;
      end
      begin
        if (reader_on) background_reader();
        else if (restart_map) restart_reader();
      end
    join
    idle(2 * ROW_CYCLES);

    // Every expected record must have arrived
    for (int l = 0; l < LANES; l++) begin
      if (expected_q[l].size() != 0) begin
        $error("lane %0d: %0d expected records never arrived", l, expected_q[l].size());
        error_count++;
      end
    end

    if (test_name == "reset_sweep") begin
      check_sweep_access();
    end else if (test_name == "reset_values") begin
      reset_twice();
      repeat (SWEEP_CYCLES) @(negedge clk);
      check_reset_values();
    end else begin
      check_registers();
    end
    if (trace_test) check_accepted();

    // Reserved offsets read as zero
    reg_read(REGION_REGS, 'h0000, value);
    if (value !== 0) begin
      $error("reserved offset read 0x%0h", value);
      error_count++;
    end
    // Window offsets past the RAMs read as zero, and the accepted window ignores writes
    reg_read(REGION_EXP, 'hC000, value);
    if (value !== 0) begin
      $error("expected trace offset 0xC000 read 0x%0h", value);
      error_count++;
    end
    reg_write(REGION_EXP, 'hC004, 32'hFFFF_FFFF);
    reg_read(REGION_ACC, 'hFFFC, value);
    if (value !== 0) begin
      $error("accepted trace offset 0xFFFC read 0x%0h", value);
      error_count++;
    end
    begin
      logic [31:0] original;
      reg_read(REGION_ACC, 64 * head_of[0], original);
      reg_write(REGION_ACC, 64 * head_of[0], ~original);
      reg_read(REGION_ACC, 64 * head_of[0], value);
      if (value !== original) begin
        $error("a write changed the accepted trace from 0x%0h to 0x%0h", original, value);
        error_count++;
      end
    end
    reg_read(REGION_REGS, CFG_BASE + 4 * SLOTS, value);
    if (value !== 0) begin
      $error("offset past slot 767 read 0x%0h", value);
      error_count++;
    end

    check_exercised();
    $display("%s: %0d records checked, %0d cycles of traffic, deepest J1 queue %0d", test_name,
             record_count, cycle_count, max_queue);
    if (record_count == 0) begin
      $error("no record was checked");
      error_count++;
    end
    if (error_count == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL", test_name);
    $finish;
  end

endmodule

// Transmit overhead unit testbench

module tb_txoh;
  import aoh_pkg::*;

  localparam int LATENCY = 51;
  localparam int REQ_TO_LINE = 7;
  localparam int RING = 64;
  localparam int NSLOT = 768;
  localparam int FRAME = 38880;

  // Register offsets
  localparam int R_PORT_CTRL = 'h000;
  localparam int R_K1K2 = 'h004;
  localparam int R_S1Z0 = 'h008;
  localparam int R_USER = 'h00C;
  localparam int R_DCC_IDLE = 'h010;
  localparam int R_STATUS = 'h014;
  localparam int R_J0 = 'h020;
  localparam int R_SLOT_CFG = 'h1000;

  localparam int M_THROUGH = 0;
  localparam int M_ADD = 1;
  localparam int M_UNEQ = 2;
  localparam int M_AIS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_reg_if trace ();
  aoh_tx_stream_if in ();
  aoh_tx_ca_if ca ();
  aoh_lo_add_if lo ();
  aoh_ndf_if ndf ();

  // Leave the add bus to the unit
  assign lo.req_own = '0;
  assign lo.req_spe = '0;
  assign lo.req_v5 = '0;
  assign lo.own = '0;
  assign lo.data = '0;

  logic [LANES*8-1:0] line_data;
  logic [  LANES-1:0] add_req_spe;
  logic [  LANES-1:0] add_req_j1;
  logic [  LANES-1:0] add_req_v5;
  logic [QTIME_W-1:0] add_tag;
  logic [LANES*8-1:0] add_data;
  logic [PORTS*8-1:0] sdcc_data;
  logic [  PORTS-1:0] sdcc_valid;
  logic [  PORTS-1:0] sdcc_ready;
  logic [PORTS*8-1:0] ldcc_data;
  logic [  PORTS-1:0] ldcc_valid;
  logic [  PORTS-1:0] ldcc_ready;

  aoh_txoh dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .regs       (regs),
      .trace      (trace),
      .in         (in),
      .ca         (ca),
      .lo         (lo),
      .ndf        (ndf),
      .line_data  (line_data),
      .add_req_spe(add_req_spe),
      .add_req_j1 (add_req_j1),
      .add_req_v5 (add_req_v5),
      .add_tag    (add_tag),
      .add_data   (add_data),
      .sdcc_data  (sdcc_data),
      .sdcc_valid (sdcc_valid),
      .sdcc_ready (sdcc_ready),
      .ldcc_data  (ldcc_data),
      .ldcc_valid (ldcc_valid),
      .ldcc_ready (ldcc_ready)
  );

  always #1 clk = ~clk;

  // Run state

  string test_name;
  int unsigned seed;
  int errors = 0;
  int checks = 0;
  longint unsigned cycle = 0;
  longint unsigned release_cycle = 0;
  longint unsigned watchdog = 0;

  // Configuration as written
  int cfg_mode[NSLOT];
  int cfg_ptr[NSLOT];
  int cfg_c2[NSLOT];
  int cfg_fmt[NSLOT];
  byte unsigned trace_mem[NSLOT][64];
  int port_ctrl[PORTS];
  int port_k1k2[PORTS];
  int port_s1z0[PORTS];
  int port_user[PORTS];
  int port_idle[PORTS];
  byte unsigned port_j0[PORTS][16];
  int line_mode_sel = 0;
  int std_sel[PORTS];
  int ctype_sel[LANES][16];

  // Active configuration, request side and line side
  int req_mode[NSLOT];
  int req_ptr[NSLOT];
  int act_mode[NSLOT];
  int act_ptr[NSLOT];
  bit act_changed[NSLOT];
  int stable_frames[NSLOT];

  // Source stream
  int src_ptr[NSLOT];
  int src_event[NSLOT];
  int src_event_frame[NSLOT];
  bit src_change_at_h2[NSLOT];
  bit src_ndf[NSLOT];
  int src_new_ptr[NSLOT];
  int in_frame = 0;
  qtime_t in_pos;
  qtime_t pos_ring[RING];
  byte unsigned data_ring[RING][LANES];
  bit ring_valid[RING];

  // Consequent actions and REI
  int erdi_want[NSLOT];
  int rdi_code[NSLOT];
  int rdi_count[NSLOT];
  int rei_p_exp[NSLOT];
  bit rdi_l_drv[PORTS];
  bit rx_lost_drv[PORTS];
  int rdi_l_sent[PORTS];
  int rdi_l_count[PORTS];
  int rei_l_exp[PORTS];
  int rei_l_takes[PORTS];
  byte unsigned pass_drv[PORTS][3];

  // DCC model
  byte unsigned sdcc_q[PORTS][$];
  byte unsigned ldcc_q[PORTS][$];
  bit dcc_enable = 0;
  int dcc_full_seen = 0;
  int dcc_idle_seen = 0;

  // Receive model
  logic [6:0] rx_scr[PORTS];
  byte unsigned b1_acc[PORTS];
  byte unsigned b1_exp[PORTS];
  int b1_frames[PORTS];
  byte unsigned b2_acc[NSLOT];
  byte unsigned b2_exp[NSLOT];
  int b2_frames[NSLOT];
  byte unsigned b3_acc[NSLOT];
  byte unsigned b3_exp[NSLOT];
  int b3_spes[NSLOT];
  int frame_f = 0;
  int line_frames = 0;
  bit ais_l_skip[PORTS];
  bit port_quiet[PORTS];
  bit scr_synced = 0;
  int erdi_old[NSLOT];
  longint unsigned erdi_change = 0;
  int add_bytes_checked = 0;
  int poh_checked = 0;
  int ndf_seen = 0;
  bit ndf_reported[NSLOT];
  int ndf_reports = 0;
  int ndf_checked = 0;
  int j1_checked = 0;

  // Add bus
  logic [LANES-1:0] req_q[5];
  qtime_t tag_q[5];


  function automatic bit lane1x768();
    return line_mode_sel == 1;
  endfunction

  function automatic int port_of(int lane);
    return lane1x768() ? 0 : lane / 4;
  endfunction

  function automatic bit first_lane(int lane);
    return lane1x768() ? (lane == 0) : (lane % 4 == 0);
  endfunction

  // Find the head of a slot
  function automatic int head_of(int slot);
    int lane;
    int rnd;
    int ct;
    lane = slot % 16;
    rnd  = slot / 16;
    ct   = ctype_sel[lane][rnd%16];
    case (ct)
      0: return slot;
      1: return 16 * (rnd % 16) + lane;
      2: return 16 * (rnd % 4) + lane;
      3: return lane;
      4: return lane1x768() ? (lane % 4) : (lane / 4) * 4;
      default: return 0;
    endcase
  endfunction

  function automatic bit is_head(int slot);
    return head_of(slot) == slot;
  endfunction

  function automatic byte unsigned add_byte(int slot, int row, int col);
    int h;
    h = slot * 7919 + row * 104729 + col * 31 + int'(seed) * 13;
    h = h ^ (h >>> 7) ^ (h << 3);
    return byte'(h);
  endfunction

  function automatic int spe_number(int row, int col, int ptr);
    int base;
    base = 87 * ((row + 6) % 9) + col - 3;
    return (base - ptr + 783) % 783;
  endfunction

  function automatic logic [6:0] crc7(byte unsigned t[16]);
    logic [6:0] c;
    logic fb;
    byte unsigned v;
    c = 0;
    for (int b = 0; b < 16; b++) begin
      v = (b == 0) ? 8'h80 : t[b];
      for (int i = 7; i >= 0; i--) begin
        fb = c[6] ^ v[i];
        c  = {c[5:0], 1'b0};
        if (fb) c = c ^ 7'h09;
      end
    end
    return c;
  endfunction

  // Step the scrambler by one byte
  function automatic logic [14:0] scr_byte(logic [6:0] st);
    byte unsigned b;
    for (int i = 7; i >= 0; i--) begin
      b[i] = st[6];
      st   = {st[5:0], st[6] ^ st[5]};
    end
    return {st, b};
  endfunction

  function automatic qtime_t pos_step(qtime_t p);
    qtime_t n;
    n = p;
    if (p.round == 47) begin
      n.round = 0;
      if (p.col == 89) begin
        n.col = 0;
        n.row = (p.row == 8) ? 0 : p.row + 1;
      end else begin
        n.col = p.col + 1;
      end
    end else begin
      n.round = p.round + 1;
    end
    n.fs = (n.row == 0) && (n.col == 0) && (n.round == 0);
    return n;
  endfunction

  int error_kinds[string];

  task automatic fail(string msg);
    string kind;
    errors++;
    kind = msg.substr(0, 7);
    if (!error_kinds.exists(kind)) error_kinds[kind] = 0;
    error_kinds[kind]++;
    if (error_kinds[kind] <= 300) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  task automatic expect_byte(string what, int slot, byte unsigned got, byte unsigned exp);
    if (port_quiet[port_of(slot%16)] || !scr_synced) return;
    checks++;
    if (got !== exp) fail($sformatf("%s slot %0d: got %02x expected %02x", what, slot, got, exp));
  endtask

  // Drive the input stream

  always_comb begin
    cfg.mode = line_mode_e'(line_mode_sel);
    for (int p = 0; p < PORTS; p++) cfg.std[p] = std_e'(std_sel[p]);
    for (int l = 0; l < LANES; l++)
    for (int r = 0; r < 16; r++) cfg.ctype[l][r] = ctype_e'(ctype_sel[l][r]);
    cfg.vote_8of10 = '0;
    cfg.restart = '0;
  end

  task automatic drive_stream();
    qtime_t p;

    // Next input word
    p = pos_step(in_pos);
    in_pos = p;
    if (p.fs) in_frame++;
    for (int l = 0; l < LANES; l++) begin
      int s;
      byte unsigned b;
      bit mk;
      bit chg;
      s   = 16 * p.round + l;
      b   = byte'($urandom);
      mk  = 0;
      chg = 0;
      if (p.row == 3 && p.col == 0) begin
        src_ndf[s] = (src_event[s] != 0) && (src_event_frame[s] == in_frame);
        src_new_ptr[s] = src_ptr[s];
        if (is_head(s)) begin
          int raw;
          raw = src_ptr[s];
          if (src_ndf[s] && src_event[s] == 1) begin
            raw = src_ptr[s] ^ 'h2AA;
            mk = 1;
            src_new_ptr[s] = (src_ptr[s] + 1) % 783;
          end else if (src_ndf[s] && src_event[s] == 2) begin
            raw = src_ptr[s] ^ 'h155;
            src_new_ptr[s] = (src_ptr[s] + 782) % 783;
          end
          b = {4'b0110, 2'b10, 2'(raw >> 8)};
          if (src_ndf[s] && src_event[s] == 4) b = 8'hFF;
        end else begin
          b = 8'h9B;
        end
      end else if (p.row == 3 && p.col == 1) begin
        if (is_head(s)) begin
          int raw;
          raw = src_ptr[s];
          if (src_ndf[s] && src_event[s] == 1) raw = src_ptr[s] ^ 'h2AA;
          if (src_ndf[s] && src_event[s] == 2) begin
            raw = src_ptr[s] ^ 'h155;
            mk  = 1;
          end
          b = byte'(raw);
          if (src_ndf[s] && src_event[s] == 4) b = 8'hFF;
          if (src_ndf[s] && src_change_at_h2[s]) chg = 1;
        end else begin
          b = 8'hFF;
        end
      end
      if (p.row == 0 && p.col == 10 && is_head(
              s
          ) && (src_event[s] != 0) && (src_event_frame[s] == in_frame) &&
              !src_change_at_h2[s]) begin
        chg = 1;
      end
      if (p.row == 3 && p.col == 2 && is_head(s) && src_ndf[s]) begin
        src_ptr[s] = src_new_ptr[s];
      end
      in.data[l] = b;
      in.mark[l] = mk;
      in.src_change[l] = chg;
      data_ring[(cycle+1)%RING][l] = b;
    end
    in.tt = p;
    in.spe = '0;
    in.j1 = '0;
    in.ais = '0;
    pos_ring[(cycle+1)%RING] = p;
    ring_valid[(cycle+1)%RING] = rst_n;
  endtask

  // Drive the consequent actions
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < ROUNDS; r++) begin
        ca.ca[l][r].ais  = 1'b0;
        ca.ca[l][r].rdi  = 1'(erdi_want[16*r+l] >> 2);
        ca.ca[l][r].erdi = 3'(erdi_want[16*r+l]);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      ca.rdi_l[p]   = rdi_l_drv[p];
      ca.rx_lost[p] = rx_lost_drv[p];
      ca.pass[p].e1 = pass_drv[p][0];
      ca.pass[p].f1 = pass_drv[p][1];
      ca.pass[p].e2 = pass_drv[p][2];
    end
  end

  // Answer REI takes one cycle later
  logic [LANES-1:0] rei_p_pending = '0;
  int rei_p_pending_round;
  logic [PORTS-1:0] rei_l_pending = '0;

  task automatic answer_rei();
    for (int l = 0; l < LANES; l++) begin
      ca.rei_p_count[l] = '0;
      if (rei_p_pending[l]) begin
        int s;
        int v;
        s = 16 * rei_p_pending_round + l;
        v = $urandom_range(0, 8);
        ca.rei_p_count[l] = 4'(v);
        rei_p_exp[s] = v;
        if (act_mode[s] != M_ADD || !is_head(s))
          fail($sformatf("REI-P take for slot %0d that is no add head", s));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      ca.rei_l_count[p] = '0;
      if (rei_l_pending[p]) begin
        int v;
        v = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 8191) : $urandom_range(0, 300);
        ca.rei_l_count[p] = 13'(v);
        rei_l_exp[p] = v;
        rei_l_takes[p]++;
      end
    end
    rei_p_pending = rst_n ? ca.rei_p_take : '0;
    rei_p_pending_round = ca.rei_p_round;
    rei_l_pending = rst_n ? ca.rei_l_take : '0;
  endtask

  // Check add requests and answer them
  task automatic add_bus();
    qtime_t tag;
    qtime_t want_tag;
    tag = qtime_t'(add_tag);
    for (int i = 4; i > 0; i--) begin
      req_q[i] = req_q[i-1];
      tag_q[i] = tag_q[i-1];
    end
    req_q[0] = add_req_spe;
    tag_q[0] = tag;

    // Answer the request of four cycles ago
    for (int l = 0; l < LANES; l++) begin
      if (req_q[4][l])
        add_data[8*l+:8] = add_byte(16 * tag_q[4].round + l, tag_q[4].row, tag_q[4].col);
      else add_data[8*l+:8] = 8'($urandom);
    end

    // Request position and lanes
    want_tag = pos_ring[(cycle+REQ_TO_LINE-LATENCY+RING)%RING];
    if (rst_n && cycle > release_cycle + 200) begin
      checks++;
      if (tag !== want_tag) fail($sformatf("add_tag %05x expected %05x", tag, want_tag));
      for (int l = 0; l < LANES; l++) begin
        int s;
        bit exp_spe;
        bit exp_j1;
        int d;
        s = 16 * tag.round + l;
        // A member takes its head's mode and pointer, decided in the same column
        if (tag.row == 0 && tag.col == 0) begin
          req_mode[s] = (head_of(s) == s) ? cfg_mode[s] : req_mode[head_of(s)];
          req_ptr[s]  = (head_of(s) == s) ? cfg_ptr[s] : req_ptr[head_of(s)];
        end
        d = spe_number(tag.row, tag.col, req_ptr[s]);
        exp_spe = (req_mode[s] == M_ADD) && tag.col >= 3 &&
            !(is_head(s) && (d == 0 || d == 87 || d == 174 || d == 261));
        exp_j1 = (req_mode[s] == M_ADD) && tag.col >= 3 && d == 0;
        checks++;
        if (add_req_spe[l] !== exp_spe || add_req_j1[l] !== exp_j1)
          fail($sformatf(
               "add request slot %0d at %0d/%0d: spe %0b j1 %0b",
               s,
               tag.row,
               tag.col,
               add_req_spe[l],
               add_req_j1[l]
               ));
      end
    end
  endtask

  // Offer DCC bytes away from the D rows
  task automatic drive_dcc();
    for (int p = 0; p < PORTS; p++) begin
      bit s_win;
      bit l_win;
      s_win = dcc_enable && (in_pos.row == 4 || in_pos.row == 5);
      l_win = dcc_enable && (in_pos.row == 0 || in_pos.row == 1);

      // Check readiness and record the byte that moves at the next edge
      if (s_win && rst_n && cycle > release_cycle + 100) begin
        checks++;
        if (sdcc_ready[p] !== (sdcc_q[p].size() < 4))
          fail($sformatf("sdcc_ready port %0d with %0d buffered", p, sdcc_q[p].size()));
        if (sdcc_q[p].size() == 4) dcc_full_seen++;
      end
      if (l_win && rst_n && cycle > release_cycle + 100) begin
        checks++;
        if (ldcc_ready[p] !== (ldcc_q[p].size() < 4))
          fail($sformatf("ldcc_ready port %0d with %0d buffered", p, ldcc_q[p].size()));
      end

      // Offer a new byte now and then; a refused byte stays offered
      if (!(sdcc_valid[p] && !sdcc_ready[p])) begin
        sdcc_valid[p] = s_win && ($urandom_range(0, 99) < 3);
        sdcc_data[8*p+:8] = 8'($urandom);
      end
      if (!(ldcc_valid[p] && !ldcc_ready[p])) begin
        ldcc_valid[p] = l_win && ($urandom_range(0, 99) < 3);
        ldcc_data[8*p+:8] = 8'($urandom);
      end
      if (!s_win) sdcc_valid[p] = 1'b0;
      if (!l_win) ldcc_valid[p] = 1'b0;
      if (sdcc_valid[p] && sdcc_ready[p] && rst_n) sdcc_q[p].push_back(sdcc_data[8*p+:8]);
      if (ldcc_valid[p] && ldcc_ready[p] && rst_n) ldcc_q[p].push_back(ldcc_data[8*p+:8]);
    end
  endtask

  // Descramble and check the line

  task automatic receive();
    longint unsigned n;
    qtime_t p;
    bit live;
    byte unsigned raw[LANES];
    byte unsigned plain[LANES];
    n = cycle - LATENCY;
    p = pos_ring[n%RING];
    live = rst_n && ring_valid[n%RING] && (cycle > release_cycle + 120) && cycle > LATENCY;
    if (!live) scr_synced = 0;
    if (live) begin
      for (int l = 0; l < LANES; l++) raw[l] = line_data[8*l+:8];

      // Frame start
      if (p.fs) begin
        frame_f = (frame_f + 1) % 64;
        line_frames++;
        for (int q = 0; q < PORTS; q++) begin
          if (b1_frames[q] >= 0) b1_exp[q] = b1_acc[q];
          b1_acc[q] = 0;
          b1_frames[q]++;
          if (line_mode_sel == 1 && q > 0) continue;
          if (line_frames > 2 && rei_l_takes[q] != 1)
            fail($sformatf("port %0d saw %0d REI-L takes in a frame", q, rei_l_takes[q]));
          rei_l_takes[q] = 0;
        end
      end

      // Descramble per port in line order
      if (p.row == 0 && p.col == 3 && p.round == 0) begin
        for (int q = 0; q < PORTS; q++) rx_scr[q] = 7'h7F;
        scr_synced = 1;
      end
      for (int l = 0; l < LANES; l++) begin
        int q;
        byte unsigned k;
        q = port_of(l);
        {rx_scr[q], k} = scr_byte(rx_scr[q]);
        plain[l] = (p.row == 0 && p.col <= 2) ? raw[l] : raw[l] ^ k;
        b1_acc[q] ^= raw[l];
      end

      for (int l = 0; l < LANES; l++) begin
        int s;
        int q;
        bit first;
        bit section;
        int mode;
        int h;
        s = 16 * p.round + l;
        q = port_of(l);
        first = first_lane(l) && p.round == 0;
        section = p.row <= 2 && p.col <= 2;
        h = head_of(s);

        // Activate the slot configuration at its frame boundary
        if (p.row == 0 && p.col == 0) begin
          bit diff;
          int new_mode;
          int new_ptr;
          new_mode = (h == s) ? cfg_mode[s] : act_mode[h];
          new_ptr = (h == s) ? cfg_ptr[s] : act_ptr[h];
          diff = (new_mode != act_mode[s])
              || ((new_mode == M_ADD || new_mode == M_UNEQ) && new_ptr != act_ptr[s]);
          act_changed[s] = diff;
          if (diff) stable_frames[s] = 0;
          else stable_frames[s]++;
          act_mode[s] = new_mode;
          act_ptr[s]  = new_ptr;
          if (b2_frames[s] >= 0) b2_exp[s] = b2_acc[s];
          b2_acc[s] = 0;
          b2_frames[s]++;
        end
        mode = act_mode[s];

        if (ais_l_skip[q] && !section) begin
          // Line AIS: everything but the section overhead is all ones
          expect_byte("AIS-L", s, plain[l], 8'hFF);
        end else if (p.col <= 2 && p.row != 3) begin
          byte unsigned exp;
          bit check;
          check = 1;
          exp   = 0;
          case (p.row)
            0: begin
              if (p.col == 0) exp = 8'hF6;
              else if (p.col == 1) exp = 8'h28;
              else if (first) begin
                if (port_ctrl[q][0]) begin
                  exp = ((frame_f % 16) == 0) ? {1'b1, crc7(port_j0[q])} : port_j0[q][frame_f%16];
                end else begin
                  exp = port_j0[q][0];
                end
              end else exp = byte'(port_s1z0[q] >> 8);
            end
            1: begin
              if (p.col == 0) begin
                exp   = first ? b1_exp[q] : 0;
                check = !first || b1_frames[q] >= 2;
              end else if (p.col == 1) begin
                exp = first ? (port_ctrl[q][3] ? byte'(port_user[q]) : pass_drv[q][0]) : 0;
              end else begin
                exp = first ? (port_ctrl[q][4] ? byte'(port_user[q] >> 8) : pass_drv[q][1]) : 0;
              end
            end
            2: begin
              if (first) begin
                if (sdcc_q[q].size() > 0) exp = sdcc_q[q].pop_front();
                else begin
                  exp = byte'(port_idle[q]);
                  dcc_idle_seen++;
                end
              end
            end
            4: begin
              if (p.col == 0) begin
                exp   = b2_exp[s];
                check = b2_frames[s] >= 2;
              end else if (p.col == 1) exp = first ? byte'(port_k1k2[q]) : 0;
              else if (first) begin
                bit want;
                want = rdi_l_drv[q] || rx_lost_drv[q];
                if (rdi_l_sent[q] == 0 || rdi_l_count[q] == 0) begin
                  if (want != rdi_l_sent[q]) begin
                    rdi_l_sent[q]  = want;
                    rdi_l_count[q] = (want && std_sel[q] == 0) ? 19 : 0;
                  end
                end else rdi_l_count[q]--;
                exp = byte'(port_k1k2[q] >> 8);
                if (rdi_l_sent[q]) exp[2:0] = 3'b110;
              end
            end
            5, 6, 7: begin
              if (first) begin
                if (ldcc_q[q].size() > 0) exp = ldcc_q[q].pop_front();
                else exp = byte'(port_idle[q] >> 8);
              end
            end
            default: begin
              if (p.col == 0) exp = first ? byte'(port_s1z0[q]) : 0;
              else if (p.col == 1) begin
                bit m0;
                int cap;
                int v;
                m0  = lane1x768() || port_ctrl[q][1];
                cap = lane1x768() ? 6144 : 1536;
                v   = rei_l_exp[q] > cap ? cap : rei_l_exp[q];
                if (first_lane(l) && p.round == 32)
                  exp = m0 ? byte'(v) : (rei_l_exp[q] > 255 ? 8'hFF : byte'(rei_l_exp[q]));
                else if (first_lane(l) && p.round == 4 && m0) exp = byte'(v >> 8);
                else exp = 0;
              end else
                exp = first ? (port_ctrl[q][5] ? byte'(port_user[q] >> 16) : pass_drv[q][2]) : 0;
            end
          endcase
          if (check) expect_byte($sformatf("TOH r%0d c%0d", p.row, p.col), s, plain[l], exp);
        end else begin
          // Slot bytes: pointer row and SPE
          int d;
          d = spe_number(p.row, p.col, act_ptr[s]);
          case (mode)
            M_THROUGH: begin
              byte unsigned exp;
              exp = data_ring[n%RING][l];
              if (p.row == 3 && p.col <= 1 && is_head(
                      s
                  ) && (act_changed[s] || src_ndf[s]) && !(src_ndf[s] && src_event[s] == 4)) begin
                int np;
                np  = src_new_ptr[s];
                exp = (p.col == 0) ? {4'b1001, 2'b10, 2'(np >> 8)} : byte'(np);
                if (p.col == 1) begin
                  ndf_seen++;
                  ndf_checked++;
                  if (!ndf_reported[s]) fail($sformatf("slot %0d: repaired NDF not reported", s));
                end
              end else if (p.row == 3 && p.col == 1 && ndf_reported[s]) begin
                fail($sformatf("slot %0d: report without a repaired NDF", s));
              end
              expect_byte($sformatf("through r%0d c%0d", p.row, p.col), s, plain[l], exp);
            end
            M_AIS: begin
              expect_byte("AIS-P", s, plain[l], 8'hFF);
              if (p.row == 3 && p.col == 1 && ndf_reported[s])
                fail($sformatf("slot %0d: report in AIS-P mode", s));
            end
            default: begin
              byte unsigned exp;
              bit check;
              check = 1;
              if (p.col < 3) begin
                if (p.col == 0)
                  exp = is_head(
                      s
                  ) ? {act_changed[s] ? 4'b1001 : 4'b0110, 2'b10, 2'(act_ptr[s] >> 8)} : 8'h9B;
                else if (p.col == 1) exp = is_head(s) ? byte'(act_ptr[s]) : 8'hFF;
                else exp = 0;
                if (p.col == 1 && act_changed[s] && is_head(s)) ndf_seen++;
                if (p.col == 1 && ndf_reported[s])
                  fail($sformatf("slot %0d: report in add or unequipped mode", s));
              end else if (mode == M_UNEQ) begin
                exp = 0;
              end else if (is_head(s) && d == 0) begin
                int len;
                len   = cfg_fmt[s] ? 64 : 16;
                exp   = trace_mem[s][frame_f%len];
                check = 1;
                j1_checked++;
              end else if (is_head(s) && d == 87) begin
                exp   = b3_exp[s];
                check = b3_spes[s] >= 2;
                poh_checked++;
              end else if (is_head(s) && d == 174) begin
                exp = byte'(cfg_c2[s]);
                poh_checked++;
              end else if (is_head(s) && d == 261) begin
                int want;
                int nodef;
                want  = (cycle < erdi_change + 4) ? erdi_old[s] : erdi_want[s];
                nodef = std_sel[q] == 0 ? 1 : 0;
                if (rdi_code[s] == nodef || rdi_count[s] == 0) begin
                  if (want != rdi_code[s]) begin
                    rdi_code[s]  = want;
                    rdi_count[s] = (std_sel[q] == 0 && want != nodef) ? 19 : 0;
                  end
                end else rdi_count[s]--;
                exp = {4'(rei_p_exp[s]), 3'(rdi_code[s]), 1'b0};
                poh_checked++;
              end else begin
                exp = add_byte(s, p.row, p.col);
                add_bytes_checked++;
              end
              if (check)
                expect_byte($sformatf(
                            "%s r%0d c%0d d%0d", mode == M_ADD ? "add" : "uneq", p.row, p.col, d),
                            s, plain[l], exp);
            end
          endcase

          // B3 of add and unequipped groups, head first in time
          if ((mode == M_ADD || mode == M_UNEQ) && p.col >= 3) begin
            if (is_head(s) && d == 0) begin
              b3_exp[s] = b3_acc[s];
              b3_acc[s] = 0;
              if (stable_frames[s] >= 1) b3_spes[s]++;
              else b3_spes[s] = 0;
            end
            b3_acc[h] ^= plain[l];
          end
        end

        if (p.row == 3 && p.col == 1) ndf_reported[s] = 1'b0;
        if (!section) b2_acc[s] ^= plain[l];
      end
    end
  endtask

  // Note the NDF reports of each frame, which come about 50 cycles before the H2 on the line
  task automatic note_reports();
    if (!rst_n) begin
      foreach (ndf_reported[s]) ndf_reported[s] = 1'b0;
      return;
    end
    for (int l = 0; l < LANES; l++) begin
      if (ndf.slot[l]) begin
        ndf_reported[16*int'(ndf.round)+l] = 1'b1;
        ndf_reports++;
      end
    end
  endtask

  // One step per cycle, in a fixed order
  always @(negedge clk) begin
    cycle++;
    watchdog++;
    receive();
    note_reports();
    add_bus();
    answer_rei();
    drive_dcc();
    drive_stream();
  end

  // Register access

  task automatic access (input bit to_trace, input bit we, input int addr, input logic [31:0] wdata,
                         output logic [31:0] rdata, output bit err);
    int wait_cycles;
    if (to_trace) begin
      trace.req = 1;
      trace.we = we;
      trace.addr = 16'(addr);
      trace.wdata = wdata;
    end else begin
      regs.req = 1;
      regs.we = we;
      regs.addr = 16'(addr);
      regs.wdata = wdata;
    end
    @(negedge clk);
    trace.req = 0;
    regs.req = 0;
    wait_cycles = 0;
    while (!(to_trace ? trace.ack : regs.ack)) begin
      @(negedge clk);
      wait_cycles++;
      if (wait_cycles > 64) begin
        fail($sformatf("no ack for %s offset %04x", to_trace ? "trace" : "register", addr));
        break;
      end
    end
    rdata = to_trace ? trace.rdata : regs.rdata;
    err   = to_trace ? trace.err : regs.err;
  endtask

  task automatic reg_write(int addr, logic [31:0] value);
    logic [31:0] rd;
    bit err;
    access (0, 1, addr, value, rd, err);
    if (err) fail($sformatf("write %04x answered err", addr));
  endtask

  task automatic reg_read(int addr, output logic [31:0] value);
    bit err;
    access (0, 0, addr, 0, value, err);
    if (err) fail($sformatf("read %04x answered err", addr));
  endtask

  task automatic reg_expect(int addr, logic [31:0] exp);
    logic [31:0] v;
    reg_read(addr, v);
    checks++;
    if (v !== exp) fail($sformatf("register %04x reads %08x expected %08x", addr, v, exp));
  endtask

  task automatic set_slot(int s, int mode, int ptr, int c2, int fmt);
    reg_write(R_SLOT_CFG + 4 * s, (ptr << 16) | (c2 << 8) | (fmt << 2) | mode);
    cfg_mode[s] = mode;
    cfg_ptr[s]  = ptr;
    cfg_c2[s]   = c2;
    cfg_fmt[s]  = fmt;
  endtask

  task automatic write_trace(int s, int len);
    logic [31:0] rd;
    bit err;
    for (int b = 0; b < 64; b++) trace_mem[s][b] = byte'($urandom);
    if (len == 16) begin
      trace_mem[s][0] = 8'h80 | byte'(s);
    end
    for (int w = 0; w < len / 4; w++) begin
      access (1, 1, 64 * s + 4 * w, {
              trace_mem[s][4*w+3], trace_mem[s][4*w+2], trace_mem[s][4*w+1], trace_mem[s][4*w]}, rd,
              err);
    end
  endtask

  task automatic write_ports();
    for (int q = 0; q < PORTS; q++) begin
      port_k1k2[q] = $urandom & 'hFFFF;
      port_s1z0[q] = $urandom & 'hFFFF;
      port_user[q] = $urandom & 'hFFFFFF;
      port_idle[q] = $urandom & 'hFFFF;
      for (int b = 0; b < 16; b++) port_j0[q][b] = byte'($urandom);
      // Send the 16-byte J0 with its CRC-7 on ports 1 and 3
      port_ctrl[q][0] = q[0];
      reg_write(R_PORT_CTRL + 'h40 * q, port_ctrl[q]);
      reg_write(R_K1K2 + 'h40 * q, port_k1k2[q]);
      reg_write(R_S1Z0 + 'h40 * q, port_s1z0[q]);
      reg_write(R_USER + 'h40 * q, port_user[q]);
      reg_write(R_DCC_IDLE + 'h40 * q, port_idle[q]);
      for (int w = 0; w < 4; w++)
      reg_write(R_J0 + 'h40 * q + 4 * w, {
                port_j0[q][4*w+3], port_j0[q][4*w+2], port_j0[q][4*w+1], port_j0[q][4*w]});
      for (int e = 0; e < 3; e++) pass_drv[q][e] = byte'($urandom);
    end
  endtask

  // Wait for an input position
  task automatic wait_pos(int row, int col = 10);
    do @(negedge clk); while (!(in_pos.row == row && in_pos.col == col && in_pos.round == 0));
  endtask

  task automatic run_frames(int frames);
    repeat (frames) begin
      wait_pos(0, 1);
      $display("[%0d] frame %0d, %0d checks, %0d errors", cycle, in_frame, checks, errors);
      watchdog = 0;
    end
  endtask

  task automatic model_reset();
    for (int s = 0; s < NSLOT; s++) begin
      for (int b = 0; b < 64; b++) trace_mem[s][b] = 8'h00;
      cfg_mode[s] = M_THROUGH;
      cfg_ptr[s] = 522;
      cfg_c2[s] = 1;
      cfg_fmt[s] = 0;
      req_mode[s] = M_THROUGH;
      req_ptr[s] = 522;
      act_mode[s] = M_THROUGH;
      act_ptr[s] = 522;
      act_changed[s] = 0;
      stable_frames[s] = 0;
      b2_frames[s] = -1;
      b3_spes[s] = 0;
      b3_acc[s] = 0;
      b2_acc[s] = 0;
      rdi_code[s] = 0;
      rdi_count[s] = 0;
      rei_p_exp[s] = 0;
      src_ndf[s] = 0;
    end
    for (int q = 0; q < PORTS; q++) begin
      port_ctrl[q] = 0;
      port_k1k2[q] = 0;
      port_s1z0[q] = 'hCC00;
      port_user[q] = 0;
      port_idle[q] = 'h7E7E;
      for (int b = 0; b < 16; b++) port_j0[q][b] = 0;
      b1_frames[q] = -1;
      b1_acc[q] = 0;
      rdi_l_sent[q] = 0;
      rdi_l_count[q] = 0;
      rei_l_exp[q] = 0;
      rei_l_takes[q] = 0;
      sdcc_q[q].delete();
      ldcc_q[q].delete();
      ais_l_skip[q] = 0;
      port_quiet[q] = 0;
    end
    frame_f = 0;
    line_frames = 0;
  endtask

  // Reset the unit at a safe distance from a frame boundary
  task automatic do_reset(int cycles);
    wait_pos(4, 20);
    rst_n = 0;
    repeat (cycles) @(negedge clk);
    model_reset();
    rst_n = 1;
    release_cycle = cycle;
  endtask

  task automatic random_map();
    for (int l = 0; l < LANES; l++) begin
      for (int r = 0; r < 16; r++) ctype_sel[l][r] = 0;
    end
    if (lane1x768()) begin
      for (int r = 0; r < 16; r++) begin
        ctype_sel[0][r]  = 4;
        ctype_sel[4][r]  = 4;
        ctype_sel[8][r]  = 4;
        ctype_sel[12][r] = 4;
        ctype_sel[1][r]  = 3;
        ctype_sel[2][r]  = 2;
        ctype_sel[3][r]  = r % 2;
      end
    end else begin
      for (int r = 0; r < 16; r++) begin
        ctype_sel[4][r]  = 4;
        ctype_sel[5][r]  = 4;
        ctype_sel[6][r]  = 4;
        ctype_sel[7][r]  = 4;
        ctype_sel[1][r]  = 3;
        ctype_sel[2][r]  = 2;
        ctype_sel[3][r]  = 1;
        ctype_sel[9][r]  = r % 2;
        ctype_sel[14][r] = (r < 8) ? 2 : 1;
      end
    end
  endtask

  // Give a whole group one mode, pointer, C2 and format
  task automatic set_group(int head, int mode, int ptr, int c2, int fmt);
    for (int s = 0; s < NSLOT; s++) begin
      if (head_of(s) == head) set_slot(s, mode, ptr, c2, fmt);
    end
  endtask

  task automatic random_modes(int add_percent);
    int mode_of[NSLOT];
    int fmt_of [NSLOT];

    // Traces go in a frame ahead of the modes, so the J1 prefetch finds them
    for (int s = 0; s < NSLOT; s++) begin
      mode_of[s] = M_THROUGH;
      if (is_head(s)) begin
        int k;
        k = $urandom_range(0, 99);
        mode_of[s] = (k < add_percent) ? M_ADD : (k < add_percent + 10) ? M_UNEQ :
            (k < add_percent + 15) ? M_AIS : M_THROUGH;
        fmt_of[s] = $urandom_range(0, 1);
        if (mode_of[s] == M_ADD) write_trace(s, fmt_of[s] ? 64 : 16);
      end
    end
    wait_pos(0, 10);
    for (int s = 0; s < NSLOT; s++) begin
      if (is_head(s) && mode_of[s] != M_THROUGH) begin
        set_group(s, mode_of[s], $urandom_range(0, 782), $urandom_range(1, 255), fmt_of[s]);
      end
    end
  endtask

  task automatic start_common();
    for (int s = 0; s < NSLOT; s++) begin
      src_ptr[s] = $urandom_range(0, 782);
      src_event[s] = 0;
      src_event_frame[s] = 0;
      src_change_at_h2[s] = 0;
      erdi_want[s] = 0;
    end
    for (int q = 0; q < PORTS; q++) begin
      std_sel[q] = q % 2;
      rdi_l_drv[q] = 0;
      rx_lost_drv[q] = 0;
    end
    for (int s = 0; s < NSLOT; s++) erdi_want[s] = std_sel[port_of(s%16)] == 0 ? 1 : 0;
  endtask


  task automatic test_through();
    random_map();
    write_ports();
    run_frames(3);
  endtask

  task automatic test_add_mix();
    random_map();
    write_ports();
    random_modes(50);
    run_frames(4);
    if (add_bytes_checked == 0 || poh_checked == 0 || j1_checked == 0)
      fail("no add bytes were checked");
  endtask

  task automatic test_mode_change();
    int changed;
    int new_mode[NSLOT];
    random_map();
    write_ports();
    random_modes(30);
    run_frames(2);

    // Change modes and pointers mid-frame; they apply at the next boundary
    wait_pos(5);
    changed = 0;
    for (int s = 0; s < NSLOT; s++) begin
      new_mode[s] = -1;
      if (is_head(s) && $urandom_range(0, 3) == 0) begin
        new_mode[s] = $urandom_range(0, 3);
        if (new_mode[s] == M_ADD && cfg_mode[s] != M_ADD) write_trace(s, 16);
      end
    end
    wait_pos(0, 10);
    for (int s = 0; s < NSLOT; s++) begin
      if (new_mode[s] >= 0) begin
        set_group(s, new_mode[s], $urandom_range(0, 782), $urandom_range(1, 255), 0);
        changed++;
      end
    end

    // Change sources on through heads, with and without justification and to AIS
    for (int s = 0; s < NSLOT; s++) begin
      if (is_head(s) && cfg_mode[s] == M_THROUGH && $urandom_range(0, 2) == 0) begin
        src_event[s] = $urandom_range(1, 4);
        src_event_frame[s] = in_frame + 1;
        src_change_at_h2[s] = $urandom_range(0, 1);
      end
    end
    // Pointer corners: wrap at 782 and 0, carry into H1 at 255 and 256
    for (int i = 0; i < 4; i++) begin
      int s;
      s = (i < 2) ? 16 * (i + 1) : 16 * (i - 1) + 8;
      if (is_head(s) && cfg_mode[s] == M_THROUGH) begin
        src_ptr[s] = (i == 0) ? 782 : (i == 1) ? 0 : (i == 2) ? 255 : 256;
        src_event[s] = (i % 2 == 0) ? 1 : 2;
        src_event_frame[s] = in_frame + 1;
        src_change_at_h2[s] = i[0];
      end else begin
        $display("[%0d] corner slot %0d is not a through head", cycle, s);
      end
    end
    $display("[%0d] changed %0d groups", cycle, changed);
    run_frames(3);
    if (ndf_seen == 0) fail("no NDF pointer was checked");
    $display("[%0d] %0d NDF pointers checked, %0d reports, %0d repaired NDFs matched with them",
             cycle, ndf_seen, ndf_reports, ndf_checked);
    if (ndf_checked == 0) fail("no repaired NDF was matched with its report");
  endtask

  task automatic test_rei();
    random_map();
    port_ctrl[1] = 2;
    write_ports();
    random_modes(60);
    run_frames(4);
  endtask

  task automatic test_rdi();
    random_map();
    write_ports();
    random_modes(40);
    run_frames(2);

    // One-frame defects: SONET holds 20 frames, SDH follows
    wait_pos(6);
    for (int q = 0; q < PORTS; q++) rdi_l_drv[q] = 1;
    erdi_old = erdi_want;
    erdi_change = cycle;
    for (int s = 0; s < NSLOT; s++)
      erdi_want[s] = std_sel[port_of(s%16)] == 0 ? ($urandom_range(0, 1) ? 5 : 2) : 4;
    run_frames(1);
    wait_pos(6);
    for (int q = 0; q < PORTS; q++) rdi_l_drv[q] = 0;
    erdi_old = erdi_want;
    erdi_change = cycle;
    for (int s = 0; s < NSLOT; s++) erdi_want[s] = std_sel[port_of(s%16)] == 0 ? 1 : 0;
    run_frames(23);

    // Receive port lost
    wait_pos(6);
    rx_lost_drv[2] = 1;
    run_frames(2);
    wait_pos(6);
    rx_lost_drv[2] = 0;
    run_frames(2);
  endtask

  task automatic test_dcc();
    random_map();
    write_ports();
    dcc_enable = 1;
    run_frames(8);
    dcc_enable = 0;
    run_frames(2);
    $display("[%0d] DCC full seen %0d times, idle bytes %0d", cycle, dcc_full_seen, dcc_idle_seen);
    if (dcc_full_seen == 0) fail("no DCC buffer was full");
    if (dcc_idle_seen == 0) fail("no idle DCC byte was sent");
  endtask

  task automatic test_trace_all();
    random_map();
    for (int l = 0; l < LANES; l++) for (int r = 0; r < 16; r++) ctype_sel[l][r] = 0;
    write_ports();
    // The first write to each slot clears it first, so all traces go in a frame ahead
    for (int s = 0; s < NSLOT; s++) write_trace(s, (s % 2) ? 64 : 16);
    run_frames(1);
    wait_pos(0, 10);
    for (int s = 0; s < NSLOT; s++) set_slot(s, M_ADD, 522, 8'h02, s % 2);
    run_frames(4);
    $display("[%0d] %0d J1 bytes checked", cycle, j1_checked);
    if (j1_checked < 3 * NSLOT) fail("too few J1 bytes checked");
  endtask

  // Members follow the mode and pointer of their head, whatever their own entries say
  task automatic test_add_group();
    int mode_of[NSLOT];
    random_map();
    write_ports();
    for (int s = 0; s < NSLOT; s++) begin
      if (!is_head(s)) set_slot(s, $urandom_range(0, 3), $urandom_range(0, 782), 1, 0);
    end
    for (int pass = 0; pass < 3; pass++) begin
      $display("[%0d] add_group: pass %0d, modes and pointers written to heads alone", cycle, pass);
      for (int s = 0; s < NSLOT; s++) begin
        mode_of[s] = -1;
        if (is_head(s) && $urandom_range(0, 1) == 0) begin
          mode_of[s] = $urandom_range(0, 3);
          if (mode_of[s] == M_ADD && cfg_mode[s] != M_ADD) write_trace(s, 16);
        end
      end
      wait_pos(0, 10 + 30 * pass);
      for (int s = 0; s < NSLOT; s++) begin
        if (mode_of[s] >= 0)
          set_slot(s, mode_of[s], $urandom_range(0, 782), $urandom_range(1, 255), 0);
      end
      run_frames(2);
    end
    if (add_bytes_checked == 0) fail("no add byte checked");
  endtask

  // The trace RAM reads as cleared after reset and an add head never sends older bytes
  task automatic test_trace_clear();
    logic [31:0] v;
    bit err;
    longint start;
    int slots[8];
    random_map();
    write_ports();
    for (int pass = 0; pass < 2; pass++) begin
      $display("[%0d] trace_clear: pass %0d, region 13 after reset", cycle, pass);
      for (int i = 0; i < 64; i++) begin
        int addr;
        addr = 4 * $urandom_range(0, NSLOT * 16 - 1);
        access (1, 0, addr, 0, v, err);
        checks++;
        if (v !== 0) fail($sformatf("trace word %04x reads %08x after reset", addr, v));
      end
      $display("[%0d] trace_clear: add heads without a trace send J1 0", cycle);
      foreach (slots[i]) begin
        do slots[i] = $urandom_range(0, NSLOT - 1); while (!is_head(slots[i]));
        set_slot(slots[i], M_ADD, $urandom_range(0, 782), 8'h13, i % 2);
      end
      run_frames(2);
      $display("[%0d] trace_clear: first write to a slot clears its other words", cycle);
      foreach (slots[i]) begin
        int w;
        logic [31:0] value;
        w = 1 + (i % 3);
        value = $urandom;
        start = cycle;
        access (1, 1, 64 * slots[i] + 4 * w, value, v, err);
        checks++;
        if (cycle - start > 21)
          fail($sformatf("first trace write answered after %0d cycles", cycle - start));
        for (int b = 0; b < 4; b++) trace_mem[slots[i]][4*w+b] = value[8*b+:8];
        access (1, 0, 64 * slots[i], 0, v, err);
        checks++;
        if (v !== 0)
          fail($sformatf("slot %0d word 0 reads %08x after the first write", slots[i], v));
        access (1, 0, 64 * slots[i] + 4 * w, 0, v, err);
        checks++;
        if (v !== value) fail($sformatf("slot %0d word %0d reads %08x", slots[i], w, v));
      end
      run_frames(2);
      if (pass == 0) begin
        $display("[%0d] trace_clear: reset with the traces written", cycle);
        wait_pos(2, 30);
        rst_n = 0;
        repeat (5) @(negedge clk);
        model_reset();
        start_common();
        rst_n = 1;
        release_cycle = cycle;
        random_map();
        write_ports();
      end
    end
    if (j1_checked == 0) fail("no J1 byte checked");
  endtask

  task automatic test_line_ais();
    random_map();
    write_ports();
    random_modes(30);
    run_frames(2);
    wait_pos(2, 40);
    port_quiet[2] = 1;
    port_ctrl[2]  = port_ctrl[2] | 4;
    reg_write(R_PORT_CTRL + 'h40 * 2, port_ctrl[2]);
    repeat (8) @(negedge clk);
    ais_l_skip[2] = 1;
    port_quiet[2] = 0;
    run_frames(2);
    wait_pos(2, 40);
    port_quiet[2] = 1;
    port_ctrl[2]  = port_ctrl[2] & ~4;
    reg_write(R_PORT_CTRL + 'h40 * 2, port_ctrl[2]);
    repeat (8) @(negedge clk);
    ais_l_skip[2] = 0;
    port_quiet[2] = 0;
    // B3 covers the SPE as built, not the all-ones bytes sent during AIS-L
    for (int s = 0; s < NSLOT; s++) if (port_of(s % 16) == 2) b3_spes[s] = 0;
    run_frames(3);
  endtask

  task automatic test_reset_mid();
    logic [31:0] v;
    random_map();
    write_ports();
    random_modes(30);
    dcc_enable = 1;
    run_frames(2);

    // Reset in mid-frame and read a register in the first cycle after it
    wait_pos(4, 20);
    rst_n = 0;
    repeat (5) @(negedge clk);
    checks++;
    if (sdcc_ready !== '0 || ldcc_ready !== '0) fail("DCC ready during reset");
    model_reset();
    start_common();
    rst_n = 1;
    release_cycle = cycle;
    reg_expect(R_SLOT_CFG + 4 * 5, 32'h020A0100);
    reg_expect(R_S1Z0, 32'hCC00);
    random_map();
    write_ports();
    random_modes(30);
    run_frames(3);
    dcc_enable = 0;
  endtask

  task automatic test_mode_768();
    wait_pos(4, 20);
    rst_n = 0;
    repeat (4) @(negedge clk);
    line_mode_sel = 1;
    model_reset();
    start_common();
    rst_n = 1;
    release_cycle = cycle;
    random_map();
    write_ports();
    random_modes(50);
    run_frames(4);
  endtask

  task automatic test_regs();
    logic [31:0] v;
    bit err;
    // Reset values
    for (int q = 0; q < PORTS; q++) begin
      reg_expect(R_PORT_CTRL + 'h40 * q, 0);
      reg_expect(R_S1Z0 + 'h40 * q, 32'hCC00);
      reg_expect(R_DCC_IDLE + 'h40 * q, 32'h7E7E);
      reg_expect(R_STATUS + 'h40 * q, 32'h6);
    end
    reg_expect(R_SLOT_CFG, 32'h020A0100);
    reg_expect(R_SLOT_CFG + 4 * 767, 32'h020A0100);

    // Read back what was written
    for (int q = 0; q < PORTS; q++) begin
      reg_write(R_PORT_CTRL + 'h40 * q, 32'hFFFF_FFFF);
      reg_expect(R_PORT_CTRL + 'h40 * q, 32'h3F);
      reg_write(R_PORT_CTRL + 'h40 * q, 0);
      reg_write(R_K1K2 + 'h40 * q, 32'h1234_5678);
      reg_expect(R_K1K2 + 'h40 * q, 32'h5678);
      reg_write(R_USER + 'h40 * q, 32'hAABBCCDD);
      reg_expect(R_USER + 'h40 * q, 32'hBBCCDD);
      reg_write(R_J0 + 'h40 * q + 12, 32'h0102_0304);
      reg_expect(R_J0 + 'h40 * q + 12, 32'h0102_0304);
    end
    for (int i = 0; i < 64; i++) begin
      int s;
      logic [31:0] w;
      s = $urandom_range(0, 767);
      w = ($urandom_range(0, 782) << 16) | ($urandom_range(0, 255) << 8) | $urandom_range(0, 7);
      reg_write(R_SLOT_CFG + 4 * s, w);
      reg_expect(R_SLOT_CFG + 4 * s, w);
      reg_write(R_SLOT_CFG + 4 * s, 32'h020A0100);
    end

    // A pointer above 782 is refused
    access (0, 1, R_SLOT_CFG + 4 * 3, (783 << 16) | 1, v, err);
    checks++;
    if (!err) fail("pointer 783 accepted");
    reg_expect(R_SLOT_CFG + 4 * 3, 32'h020A0100);

    // Reserved offsets
    reg_write('h0030, 32'hFFFF_FFFF);
    reg_expect('h0030, 0);
    reg_expect('h0800, 0);
    reg_expect('h1C00, 0);
    reg_expect('h8000, 0);

    // Trace window
    for (int i = 0; i < 32; i++) begin
      int a;
      logic [31:0] w;
      a = 4 * $urandom_range(0, 12287);
      w = $urandom;
      access (1, 1, a, w, v, err);
      access (1, 0, a, 0, v, err);
      checks++;
      if (v !== w || err) fail($sformatf("trace %04x reads %08x expected %08x", a, v, w));
    end
    access (1, 0, 'hC000, 0, v, err);
    checks++;
    if (v !== 0 || err) fail("reserved trace offset");
    run_frames(1);
  endtask

  // Run the chosen test

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "through";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("TEST %s seed %0d", test_name, seed);

    regs.req = 0;
    regs.we = 0;
    regs.addr = 0;
    regs.wdata = 0;
    trace.req = 0;
    trace.we = 0;
    trace.addr = 0;
    trace.wdata = 0;
    sdcc_valid = 0;
    ldcc_valid = 0;
    sdcc_data = 0;
    ldcc_data = 0;
    add_data = 0;
    in_pos = '{fs: 1'b0, row: 4'd2, col: 7'd30, round: 6'd0};
    for (int i = 0; i < RING; i++) ring_valid[i] = 0;
    for (int l = 0; l < LANES; l++) for (int r = 0; r < 16; r++) ctype_sel[l][r] = 0;
    start_common();
    model_reset();

    repeat (10) @(negedge clk);
    rst_n = 1;
    release_cycle = cycle;
    repeat (60) @(negedge clk);

    case (test_name)
      "through": test_through();
      "add_mix": test_add_mix();
      "mode_change": test_mode_change();
      "rei": test_rei();
      "rdi": test_rdi();
      "dcc": test_dcc();
      "trace_all": test_trace_all();
      "line_ais": test_line_ais();
      "reset_mid": test_reset_mid();
      "mode_768": test_mode_768();
      "regs": test_regs();
      "add_group": test_add_group();
      "trace_clear": test_trace_clear();
      default: fail({"unknown test ", test_name});
    endcase

    $display("%0d checks, %0d errors", checks, errors);
    foreach (error_kinds[k]) $display("  %0d errors of kind '%s'", error_kinds[k], k);
    if (errors == 0 && checks > 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $error("test %s failed with %0d errors", test_name, errors);
      $display("TEST %s FAIL", test_name);
    end
    $finish;
  end

  // Fail after two frames without progress
  always @(negedge clk) begin
    if (watchdog > 2 * FRAME + 100000) begin
      $error("watchdog expired");
      $display("TEST %s FAIL", test_name);
      $finish;
    end
  end

endmodule

// Transmit half of the low-order testbench

  typedef struct {
    longint cycle;
    int row;
    int col;
    int round;
    int d;
    bit spe;
    bit j1;
    logic [2:0] req;
    byte_t add;
  } tx_word_t;

  bit tx_running;
  longint tx_now;
  bit tx_enable;
  int tx_ho[ROUNDS];
  tx_word_t tx_ring[8];
  int tx_words_checked;
  int tx_v5_checked;

  // Transmit configuration of every VT, as written to region 15
  int txc_pointer[VTS];
  logic [2:0] txc_label[VTS];
  bit txc_rfi[VTS];
  byte_t txc_ext[VTS];
  int txc_mode[VTS];
  byte_t txc_j2[VTS][64];
  logic [4:0] txc_ca[VTS];

  // Checker state of every VT
  int txk_phase_offset;
  bit txk_phase_known;
  int txk_frame[ROUNDS];
  bit txk_frame_ok[ROUNDS];
  bit txk_seen_v1[VTS];
  bit txk_ndf_due[VTS];
  byte_t txk_v1[VTS];
  byte_t txk_par[VTS];
  bit txk_par_ok[VTS];
  int txk_j2_index[VTS];
  longint txk_j1_frame[ROUNDS];
  longint tx_active_from;
  bit txk_built[ROUNDS];
  bit txk_vt_started[VTS];
  int tx_j2_len;
  int txk_ptr_next[VTS];
  bit txk_hold[VTS];
  bit txk_uncertain[VTS];
  bit txk_ndf_either[VTS];
  bit txk_v1_req_seen[VTS];
  bit txc_j2_written[VTS];
  bit txk_v1_ok[VTS];
  int txn_pointer[VTS];
  int txn_mode[VTS];
  bit txn_due[VTS];

  function automatic int tx_vt_idx(input int v, input int f, input int b);
    return mod(offset_of(f, b) - txc_pointer[v], geo.vc_bytes);
  endfunction

  // Expected {own, spe, v5} of a requested byte, and which of the three bits are known
  function automatic logic [2:0] tx_expected_req(input int round, input int d,
                                                 output logic [2:0] known);
    int srow = d / 87;
    int c = d % 87;
    bit head = !sdh || round < 16;
    known = 3'b111;
    if (!tx_enable || cfg_err) return 3'b000;
    if (!txk_built[round]) begin
      known = 3'b000;
      return 3'b000;
    end
    if (c == 0) begin
      if (!head) return 3'b100;
      if (srow <= 3) return 3'b000;
      return (srow == 5) ? 3'b100 : 3'b110;
    end
    if (ctab_kind[c] != 2) return 3'b100;
    if (!txk_frame_ok[round]) begin
      known = 3'b011;
      return 3'b000;
    end
    begin
      int v = round * geo.vts_per_slot + ctab_local[c];
      int b = geo.cols * srow + ctab_col[c];
      int f = txk_frame[round];
      int idx;
      // The pointer of a V1 is sent in it and places the VC bytes from its V2 on
      if (b == 0 && f == 0) begin
        txk_ptr_next[v] = txc_pointer[v];
        txk_v1_req_seen[v] = 1;
        if (!txk_vt_started[v]) begin
          txk_vt_started[v] = 1;
          txk_ndf_due[v] = 1;
          txk_ndf_either[v] = txk_uncertain[v];
          txk_par_ok[v] = 0;
          txk_hold[v] = 1;
        end
        if (txn_due[v]) begin
          if (txn_pointer[v] != txc_pointer[v] || (txc_mode[v] >= 2 && txn_mode[v] < 2)) begin
            txk_ndf_due[v] = 1;
            txk_par_ok[v] = 0;
            txk_hold[v] = 1;
            txk_j2_index[v] = -1;
          end
          txk_ptr_next[v] = txn_pointer[v];
          txc_mode[v] = txn_mode[v];
          txn_due[v] = 0;
        end
      end
      if (b == 0 && f == 1 && txk_v1_req_seen[v]) begin
        txc_pointer[v] = txk_ptr_next[v];
        txk_hold[v] = 0;
        txk_v1_req_seen[v] = 0;
      end
      if (!txk_vt_started[v]) begin
        if (txk_uncertain[v]) known = 3'b100;
        return 3'b100;
      end
      if (b == 0) return 3'b100;
      if (txk_hold[v]) begin
        known = 3'b100;
        return 3'b100;
      end
      idx = tx_vt_idx(v, f, b);
      if (txc_mode[v] != 0) return 3'b100;
      if (idx == 0) return 3'b101;
      if (idx == geo.j2_pos || idx == geo.k4_pos) return 3'b100;
      return 3'b110;
    end
  endfunction

  task automatic tx_fail(input string msg);
    fail({"transmit: ", msg});
  endtask

  // Check one byte as sent on the transmit lane
  task automatic tx_check_byte(input tx_word_t w, input byte_t sent);
    int srow = w.d / 87;
    int c = w.d % 87;
    bit head = !sdh || w.round < 16;
    if (!w.spe || !tx_enable || cfg_err || !txk_built[w.round]) return;
    tx_words_checked++;
    if (head && c == 0 && srow == 5) begin
      int next_f = int'(sent[1:0]);
      if (sent[7:2] != 6'd0) tx_fail($sformatf("H4 0x%02h of round %0d", sent, w.round));
      if (txk_phase_known && next_f != mod(txk_j1_frame[w.round] + 1 + txk_phase_offset, 4))
        tx_fail($sformatf("H4 phase %0d of round %0d out of sequence", next_f, w.round));
      if (!txk_phase_known) begin
        txk_phase_offset = mod(next_f - txk_j1_frame[w.round] - 1, 4);
        txk_phase_known = 1;
      end
      return;
    end
    if (c == 0 || ctab_kind[c] != 2) begin
      byte_t want = 8'h00;
      if (sdh && c == 1 && srow <= 2) want = (srow == 0) ? 8'h9B : (srow == 1) ? 8'hE0 : 8'h00;
      if (c == 0 && head) return;
      if (sent !== want)
        tx_fail($sformatf("stuff byte row %0d column %0d of round %0d is 0x%02h, expected 0x%02h",
                          srow, c, w.round, sent, want));
      return;
    end
    if (!txk_frame_ok[w.round]) return;
    begin
      int v = w.round * geo.vts_per_slot + ctab_local[c];
      int b = geo.cols * srow + ctab_col[c];
      int f = txk_frame[w.round];
      int idx;
      if (!txk_vt_started[v] && txk_uncertain[v]) return;
      if (!txk_vt_started[v] || txc_mode[v] >= 2) begin
        if (sent !== 8'hFF) tx_fail($sformatf("VT %0d in AIS-V sent 0x%02h", v, sent));
        return;
      end
      if (b == 0) begin
        unique case (f)
          0: begin
            txk_v1[v] = sent;
            txk_v1_ok[v] = 1;
          end
          1: if (txk_v1_ok[v]) begin
            logic [15:0] word = {txk_v1[v], sent};
            bit ndf = txk_ndf_due[v];
            logic [15:0] want = {ndf ? 4'b1001 : 4'b0110, geo.ss, 10'(txc_pointer[v])};
            if (txk_ndf_either[v]) want[15:12] = word[15:12];
            if (word !== want)
              tx_fail($sformatf("V1V2 of VT %0d is 0x%04h, expected 0x%04h", v, word, want));
            txk_seen_v1[v] = 1;
            txk_ndf_due[v] = 0;
            txk_ndf_either[v] = 0;
          end
          default:
            if (sent !== 8'h00) tx_fail($sformatf("V%0d of VT %0d is 0x%02h", f + 1, v, sent));
        endcase
        return;
      end
      if (txk_hold[v]) return;
      idx = tx_vt_idx(v, f, b);
      if (txc_mode[v] == 1) begin
        if (sent !== 8'h00) tx_fail($sformatf("unequipped VT %0d sent 0x%02h", v, sent));
        return;
      end
      if (idx == 0) begin
        logic rdi_bit = sdh ? txc_ca[v][3] : txc_ca[v][2];
        tx_v5_checked++;
        if (txk_par_ok[v] && sent[7:6] !== bip2(txk_par[v]))
          tx_fail($sformatf("V5 BIP-2 of VT %0d is %b, expected %b", v, sent[7:6],
                            bip2(txk_par[v])));
        if (sent[3:1] !== txc_label[v] || sent[0] !== rdi_bit ||
            sent[4] !== (sdh ? 1'b0 : txc_rfi[v]))
          tx_fail($sformatf("V5 of VT %0d is 0x%02h, label %b rfi %b rdi %b expected", v, sent,
                            txc_label[v], txc_rfi[v], rdi_bit));
        txk_par[v] = sent;
        txk_par_ok[v] = 1;
        return;
      end
      txk_par[v] = txk_par[v] ^ sent;
      if (idx == geo.j2_pos) begin
        int hit = -1;
        for (int i = 0; i < tx_j2_len; i++) if (txc_j2[v][i] == sent && hit < 0) hit = i;
        if (!txc_j2_written[v]) begin
          if (sent !== 8'h00) tx_fail($sformatf("J2 of VT %0d with a cleared trace is 0x%02h", v, sent));
        end else if (hit < 0 && sent == 8'h00 && txk_j2_index[v] < 0) ;
        else if (hit < 0) tx_fail($sformatf("J2 of VT %0d is 0x%02h, not in its trace", v, sent));
        else if (txk_j2_index[v] >= 0 && hit != (txk_j2_index[v] + 1) % tx_j2_len)
          tx_fail($sformatf("J2 of VT %0d is trace byte %0d after byte %0d", v, hit,
                            txk_j2_index[v]));
        txk_j2_index[v] = hit;
      end else if (idx == geo.k4_pos) begin
        logic [2:0] erdi_want = sdh ? 3'b000 : txc_ca[v][2:0];
        if (sent[6:4] !== 3'b000 || sent[0] !== 1'b0 || sent[3:1] !== erdi_want ||
            (txc_label[v] != 3'b101 && sent[7] !== 1'b0))
          tx_fail($sformatf("K4 of VT %0d is 0x%02h", v, sent));
      end else if (sent !== w.add) begin
        tx_fail($sformatf("payload byte %0d of VT %0d is 0x%02h, add bus gave 0x%02h", idx, v,
                          sent, w.add));
      end
    end
  endtask

  always @(posedge tx_clk) begin
    if (tx_running) begin
      tx_word_t w;
      int k;
      longint t;

      // Requests of the word announced in the previous cycle
      k = int'((tx_now - 1) % 8);
      if (tx_now >= 1) begin
        logic [2:0] want;
        logic [2:0] known;
        tx_ring[k].req = {add.req_own[lane], add.req_spe[lane], add.req_v5[lane]};
        for (int l = 0; l < LANES; l++)
          if (l != lane && (add.req_own[l] !== 1'b0 || add.req_v5[l] !== 1'b0))
            tx_fail($sformatf("request on lane %0d outside the transmit lane", l));
        if (tx_ring[k].spe) begin
          want = tx_expected_req(tx_ring[k].round, tx_ring[k].d, known);
          if (known[2] && tx_ring[k].req[2] !== want[2])
            tx_fail($sformatf("req_own %b at d %0d of round %0d, expected %b", tx_ring[k].req[2],
                              tx_ring[k].d, tx_ring[k].round, want[2]));
          if (known[2] && want[2] && known[1:0] == 2'b11 && tx_ring[k].req[1:0] !== want[1:0])
            tx_fail($sformatf("req_spe, req_v5 %b at d %0d of round %0d, expected %b",
                              tx_ring[k].req[1:0], tx_ring[k].d, tx_ring[k].round, want[1:0]));
        end else if (tx_ring[k].req[2] !== 1'b0) begin
          tx_fail("req_own outside the SPE");
        end
      end

      // Data of the word whose request was 4 cycles ago
      k = int'((tx_now - 1 - ADD_LATENCY) % 8);
      if (tx_now >= 1 + ADD_LATENCY) begin
        automatic byte_t sent = (add.own[lane] === 1'b1) ? add.data[lane] : tx_ring[k].add;
        if (add.own[lane] !== tx_ring[k].req[2] && tx_ring[k].spe)
          tx_fail($sformatf("own %b with req_own %b", add.own[lane], tx_ring[k].req[2]));
        tx_check_byte(tx_ring[k], sent);
      end

      // Announce the next word
      tx_now++;
      t = tx_now;
      w.cycle = t;
      w.round = int'(t % ROUNDS);
      w.col = int'((t / ROUNDS) % COLS);
      w.row = int'((t / CYCLES_PER_ROW) % ROWS);
      w.spe = w.col >= TOH_COLS;
      w.d = 0;
      w.j1 = 0;
      if (w.spe) begin
        w.d = mod(87 * ((w.row + 6) % 9) + w.col - 3 - tx_ho[w.round], SPE_BYTES);
        w.j1 = w.d == 0;
        if (w.j1) txk_j1_frame[w.round] = t / FRAME_CYCLES;
        if (w.j1 && txk_phase_known) begin
          txk_frame[w.round] = mod(t / FRAME_CYCLES + txk_phase_offset, 4);
          if (txk_frame_ok[w.round] == 0 && txk_built[w.round])
            for (int x = 0; x < geo.vts_per_slot; x++)
              txk_uncertain[w.round * geo.vts_per_slot + x] = 1;
          txk_frame_ok[w.round] = 1;
        end
        if (w.j1 && tx_enable && t > tx_active_from + 16) txk_built[w.round] = 1;
      end
      w.req = 3'b000;
      w.add = byte_t'($urandom);
      tx_ring[int'(t % 8)] = w;
      add.pre_tag <= '{fs: w.row == 0 && w.col == 0 && w.round == 0, row: 4'(w.row),
                       col: 7'(w.col), round: 6'(w.round)};
      for (int l = 0; l < LANES; l++) begin
        add.pre_spe[l] <= w.spe;
        add.pre_j1[l] <= w.j1;
      end

      // Add bytes of the data cycle that starts now
      k = int'((t - 1 - ADD_LATENCY) % 8);
      for (int l = 0; l < LANES; l++) add.add_data[l] <= (l == lane) ? tx_ring[k].add : byte_t'(l);
    end
  end

  // Answer the remote indications of every VT from a fixed table
  always @(posedge tx_clk) begin
    vt_ca.ca <= (vt_ca.req === 1'b1 && int'(vt_ca.vt) < VTS) ? slot_ca_t'(txc_ca[vt_ca.vt]) : '0;
    vt_ca.rei <= 1'b0;
  end

  task automatic tx_write(input int addr, input logic [31:0] value);
    logic [31:0] unused;
    bus(1, 1, addr, value, 8, unused);
  endtask

  // Add mode on the transmit lane with a mix of VT settings
  task automatic test_tx_add();
    int vts = vts_in_lane();
    logic [31:0] got;
    tx_j2_len = sdh ? 16 : 64;
    tx_active_from = 64'h7FFF_FFFF_FFFF;
    for (int r = 0; r < ROUNDS; r++) begin
      int hd = sdh ? r % 16 : r;
      tx_ho[r] = (r == hd) ? int'($urandom_range(0, 782)) : tx_ho[hd];
      txk_frame_ok[r] = 0;
      txk_built[r] = 0;
    end
    for (int v = 0; v < VTS; v++) begin
      txc_pointer[v] = 0;
      txc_label[v] = 3'b001;
      txc_rfi[v] = 0;
      txc_ext[v] = 8'h00;
      txc_mode[v] = 0;
      txc_ca[v] = sdh ? 5'b00000 : 5'b00001;
      txk_seen_v1[v] = 0;
      txk_vt_started[v] = 0;
      txk_ndf_due[v] = 0;
      txk_par_ok[v] = 0;
      txk_j2_index[v] = -1;
      txk_v1_ok[v] = 0;
      txn_due[v] = 0;
      txk_hold[v] = 0;
      txk_v1_req_seen[v] = 0;
      txc_j2_written[v] = 0;
      txk_uncertain[v] = 0;
      txk_ndf_either[v] = 0;
      for (int i = 0; i < 64; i++) txc_j2[v][i] = byte_t'(4 * i + v % 4);
      if (sdh) txc_j2[v][0] = 8'h80 | 8'(v % 4);
    end
    txk_phase_known = 0;
    tx_running = 1;
    bring_up();

    // Wait for the sweep after the transmit reset, then check the reset values
    repeat (1400) @(posedge tx_clk);
    bus(1, 0, R_TX_STATUS, '0, 8, got);
    if (got[2:0] !== 3'b000) fail($sformatf("TX_STATUS after the sweep read 0x%08h", got));
    bus(1, 0, R_TX_VT_CFG + 4 * 9, '0, 8, got);
    if (got !== 32'h100) fail($sformatf("TX_VT_CFG reset value read 0x%08h", got));

    // Traces and VT settings, then the lane
    for (int v = 0; v < vts; v++) begin
      if (v % 97 == 0) begin
        tx_write('h0008, v);
        txc_j2_written[v] = 1;
        for (int w = 0; w < tx_j2_len / 4; w++)
          tx_write('h4000 + 4 * w, {txc_j2[v][4*w+3], txc_j2[v][4*w+2], txc_j2[v][4*w+1],
                                   txc_j2[v][4*w]});
        bus(1, 0, 'h4000 + 4, '0, 8, got);
        if (got !== {txc_j2[v][7], txc_j2[v][6], txc_j2[v][5], txc_j2[v][4]})
          fail($sformatf("TX_J2 of VT %0d read back 0x%08h", v, got));
        txc_pointer[v] = int'($urandom_range(0, geo.max_offset));
        txc_label[v] = 3'(int'($urandom_range(1, 6)));
        txc_rfi[v] = !sdh && (v % 2 == 0);
        txc_mode[v] = (v % 5 == 1) ? 1 : (v % 5 == 2) ? 2 : 0;
        txc_ca[v] = sdh ? 5'b01100 : 5'b01110;
        txn_pointer[v] = txc_pointer[v];
        txn_mode[v] = txc_mode[v];
        tx_write(R_TX_VT_CFG + 4 * v, {10'd0, 2'(txc_mode[v]), txc_ext[v], txc_rfi[v], txc_label[v],
                                       8'(txc_pointer[v])});
      end
    end
    tx_write(R_TX_CFG, lo_cfg_value());
    tx_enable = 1;
    tx_active_from = tx_now + 1344;
    repeat (1400) @(posedge tx_clk);
    bus(1, 0, R_TX_STATUS, '0, 8, got);
    if (got[8:0] !== {sdh, 4'(lane), 4'b0010})
      fail($sformatf("TX_STATUS of the active lane read 0x%08h", got));
    wait_mfs(3);
    for (int v = 0; v < vts; v += 131) begin
      txn_pointer[v] = (txc_pointer[v] + 17) % (geo.max_offset + 1);
      txn_mode[v] = txc_mode[v];
      tx_write(R_TX_VT_CFG + 4 * v, {10'd0, 2'(txc_mode[v]), txc_ext[v], txc_rfi[v], txc_label[v],
                                     8'(txn_pointer[v])});
      txn_due[v] = 1;
    end

    // Rewrite the traces, last word first, while the lane reads them. Every
    // write reads its word pair and writes it back, so the sent J2 bytes show
    // a neighbour word that the merge lost.
    for (int v = 0; v < vts; v += 97) begin
      tx_write('h0008, v);
      for (int w = tx_j2_len / 4 - 1; w >= 0; w--)
        tx_write('h4000 + 4 * w, {txc_j2[v][4*w+3], txc_j2[v][4*w+2], txc_j2[v][4*w+1],
                                 txc_j2[v][4*w]});
      bus(1, 0, 'h4000, '0, 8, got);
      if (got !== {txc_j2[v][3], txc_j2[v][2], txc_j2[v][1], txc_j2[v][0]})
        fail($sformatf("TX_J2 of VT %0d read back 0x%08h after the rewrite", v, got));
    end
    wait_mfs(3);
    expect_seen(tx_v5_checked > vts, "transmit V5 bytes");
  endtask

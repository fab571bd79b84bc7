// Test scripts of the low-order testbench

  localparam int WARM = 12;

  int targets[$];

  // Enable the lane and restart the model
  task automatic bring_up();
    write_lo_cfg(1);
  endtask

  function automatic int mf_now();
    return tx_mf[0];
  endfunction

  task automatic wait_until_mf(input int mf);
    while (mf_now() < mf) @(posedge rx_clk);
  endtask

  // Spread n target VTs over the lane, from the seed
  task automatic pick_targets(input int n);
    int span = vts_in_lane() / n;
    targets.delete();
    for (int k = 0; k < n; k++) targets.push_back(k * span + int'($urandom_range(0, span - 1)));
  endtask

  task automatic at(input int vt, input int mf, input cmd_e cmd, input int value = 0,
                    input int adjust = 0);
    event_t e;
    int i = 0;
    e.mf = mf;
    e.cmd = cmd;
    e.value = value;
    e.adjust = adjust;
    while (i < events[vt].size() && events[vt][i].mf <= mf) i++;
    events[vt].insert(i, e);
  endtask

  // A subset of count bits of mask
  function automatic logic [9:0] pick_bits(input logic [9:0] mask, input int count);
    logic [9:0] out = '0;
    int left = count;
    while (left > 0) begin
      int b = int'($urandom_range(0, 9));
      if (mask[b] && !out[b]) begin
        out[b] = 1'b1;
        left--;
      end
    end
    return out;
  endfunction

  task automatic check_targets();
    foreach (targets[k]) check_vt_regs(targets[k]);
  endtask

  task automatic expect_seen(input bit ok, input string what);
    if (!ok) fail($sformatf("the test did not exercise %s", what));
  endtask

  //--------------------------------------------------------------------------

  task automatic test_smoke();
    bring_up();
    wait_mfs(run_mfs > 0 ? run_mfs : WARM);
    check_status_reg();
    check_slot_mf();
    for (int i = 0; i < 6; i++) check_vt_regs(i * 331 % vts_in_lane());
    expect_seen(v5_marks > vts_in_lane() * 4, "V5 marks");
  endtask

  // Reset values, read-write fields and reserved offsets of region 9
  task automatic test_regs();
    logic [31:0] cleared_ptr = 32'h0017_0000;
    int reserved[7] = '{'h0010, 'h0080, 'h0200, 'h5840, 'h9000, 'hAC40, 'hFFFC};
    wait_cycles(SWEEP_CYCLES + 40);
    wait_quiet(8);
    reg_expect(R_LO_CFG, '1, 32'h0, "LO_CFG reset");
    reg_expect(R_CA_ENABLE, '1, 32'h1, "LO_CA_ENABLE reset");
    reg_expect(R_J2_SELECT, '1, 32'h0, "J2_SELECT reset");
    reg_expect(R_LO_STATUS, 32'h7, 32'h0, "LO_STATUS before enable");
    for (int i = 0; i < 4; i++) begin
      int v = int'($urandom_range(0, VTS - 1));
      wait_quiet(12);
      reg_expect(R_VT_CFG + 4 * v, '1, 32'h1, "VT_CFG reset");
      wait_quiet(12);
      reg_expect(R_VT_STATUS + 4 * v, 32'h03FF_FFFF, 32'h2, "VT_STATUS reset");
      wait_quiet(12);
      reg_expect(R_VT_POINTER + 4 * v, '1, cleared_ptr, "VT_POINTER reset");
      wait_quiet(12);
      reg_expect(R_VT_PJE + 4 * v, '1, 32'h0, "VT_PJE reset");
      wait_quiet(12);
      reg_expect(R_SLOT_MF + 4 * (v % ROUNDS), '1, 32'h0, "SLOT_MF reset");
    end

    // Read-write fields
    wait_quiet(8);
    reg_write(R_CA_ENABLE, 32'hFFFF_FFFF);
    reg_expect(R_CA_ENABLE, '1, 32'h7, "LO_CA_ENABLE fields");
    reg_write(R_CA_ENABLE, 32'h1);
    wait_quiet(8);
    reg_write(R_J2_SELECT, 32'hFFFF_FFFF);
    reg_expect(R_J2_SELECT, '1, 32'h7FF, "J2_SELECT fields");
    wait_quiet(12);
    reg_write(R_VT_CFG + 4 * 77, 32'hFFFF_FFFF);
    reg_expect(R_VT_CFG + 4 * 77, '1, 32'h0001_FF07, "VT_CFG fields");
    wait_quiet(12);
    reg_write(R_VT_CFG + 4 * 77, 32'h1);

    // Read-only registers and reserved offsets
    wait_quiet(12);
    reg_write(R_LO_STATUS, 32'hFFFF_FFFF);
    reg_write(R_VT_STATUS + 4 * 5, 32'hFFFF_FFFF);
    wait_quiet(12);
    reg_expect(R_VT_STATUS + 4 * 5, '1, 32'h2, "VT_STATUS after a write");
    foreach (reserved[i]) begin
      int a = reserved[i];
      wait_quiet(16);
      reg_write(a, 32'hFFFF_FFFF);
      wait_quiet(16);
      reg_expect(a, '1, 32'h0, $sformatf("reserved offset 0x%04h", a));
    end

    // Trace windows beyond the last VT
    wait_quiet(16);
    reg_write(R_J2_SELECT, 1400);
    wait_quiet(16);
    reg_write(R_J2_EXP, 32'hA5A5_A5A5);
    wait_quiet(16);
    reg_expect(R_J2_EXP, '1, 32'h0, "J2_EXP beyond VT 1343");
    wait_quiet(16);
    reg_expect(R_J2_ACC, '1, 32'h0, "J2_ACC beyond VT 1343");

    // Expected trace written and read back
    wait_quiet(16);
    reg_write(R_J2_SELECT, 1343);
    for (int w = 0; w < 16; w++) begin
      wait_quiet(16);
      reg_write(R_J2_EXP + 4 * w, 32'h0101_0101 * w + 32'h0403_0201);
    end
    for (int w = 0; w < 16; w++) begin
      wait_quiet(16);
      reg_expect(R_J2_EXP + 4 * w, '1, 32'h0101_0101 * w + 32'h0403_0201, "J2_EXP read back");
      exp_mem[1343][4*w] = 8'(w + 1);
      exp_mem[1343][4*w+1] = 8'(w + 2);
      exp_mem[1343][4*w+2] = 8'(w + 3);
      exp_mem[1343][4*w+3] = 8'(w + 4);
    end

    // Enable the lane and check its status
    bring_up();
    wait_quiet(8);
    reg_expect(R_LO_CFG, '1, lo_cfg_value(), "LO_CFG");
    check_status_reg();
    wait_mfs(WARM);
    check_status_reg();
    check_slot_mf();
    for (int i = 0; i < 8; i++) check_vt_regs(int'($urandom_range(0, vts_in_lane() - 1)));
    wait_quiet(12);
    reg_expect(R_VT_POINTER + 4 * (VTS - 1), sdh ? 32'hFFFF_FFFF : 32'h0,
               sdh ? cleared_ptr : 32'h0, "VT_POINTER of a VT beyond a TU-12 lane");

    // Disable the lane
    write_lo_cfg(0);
    wait_mfs(1);
    check_status_reg();
  endtask

  // VT_CFG and TX_VT_CFG read back after both sweeps and after writes
  task automatic test_cfg_tables();
    int vts[6] = '{0, 1, 27, 28, VTS - 1, 0};
    logic [31:0] got;
    logic [31:0] lo_status;
    logic [31:0] tx_status;
    vts[5] = int'($urandom_range(2, VTS - 2));
    $display("tables of VTs %0d, %0d, %0d, %0d, %0d and %0d", vts[0], vts[1], vts[2], vts[3],
             vts[4], vts[5]);

    // Wait for both sweeps to end
    lo_status = 32'h4;
    tx_status = 32'h4;
    while (lo_status[2] !== 1'b0 || tx_status[2] !== 1'b0) begin
      wait_cycles(100);
      wait_quiet(8);
      reg_read(R_LO_STATUS, lo_status);
      bus(1, 0, R_TX_STATUS, '0, 8, tx_status);
    end
    $display("sweeps ended by cycle %0d", now);

    // Read the reset values
    foreach (vts[i]) begin
      wait_quiet(12);
      reg_expect(R_VT_CFG + 4 * vts[i], '1, 32'h001, $sformatf("VT_CFG of VT %0d after the sweep",
                                                               vts[i]));
      bus(1, 0, R_TX_VT_CFG + 4 * vts[i], '0, 8, got);
      if (got !== 32'h100)
        fail($sformatf("TX_VT_CFG of VT %0d after the sweep read 0x%08h, expected 0x00000100",
                       vts[i], got));
    end

    // Write a distinct value to every entry, then read them all back
    foreach (vts[i]) begin
      logic [31:0] rx_value = (32'h0001_2305 + 32'h0000_1101 * i) & 32'h0001_FF07;
      logic [31:0] tx_value = (32'h0012_3456 + 32'h0001_1111 * i) & 32'h003F_FFFF;
      write_vt_cfg(vts[i], rx_value[2:0], rx_value[15:8], rx_value[16]);
      bus(1, 1, R_TX_VT_CFG + 4 * vts[i], tx_value, 8, got);
    end
    foreach (vts[i]) begin
      logic [31:0] rx_value = (32'h0001_2305 + 32'h0000_1101 * i) & 32'h0001_FF07;
      logic [31:0] tx_value = (32'h0012_3456 + 32'h0001_1111 * i) & 32'h003F_FFFF;
      wait_quiet(12);
      reg_expect(R_VT_CFG + 4 * vts[i], '1, rx_value, $sformatf("VT_CFG of VT %0d after a write",
                                                                vts[i]));
      bus(1, 0, R_TX_VT_CFG + 4 * vts[i], '0, 8, got);
      if (got !== tx_value)
        fail($sformatf("TX_VT_CFG of VT %0d after a write read 0x%08h, expected 0x%08h", vts[i],
                       got, tx_value));
    end
    $display("read %0d entries of each table twice", $size(vts));
  endtask

  // Increments and decrements, with wraps, the spacing rule and a new pointer
  task automatic test_ptr_move();
    int edge_ptr[4] = '{geo.max_offset, 0, geo.per_frame - 1, geo.per_frame};
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      bit dec_first = (k == 1 || k == 3 || k == 5);
      if (k < 4) begin
        tx_ptr[v] = edge_ptr[k];
        tx_word[v] = {4'b0110, geo.ss, 10'(tx_ptr[v])};
      end
      at(v, WARM, dec_first ? E_DEC : E_INC);
      at(v, WARM + 4, dec_first ? E_INC : E_DEC);
      at(v, WARM + 5, E_WORD, -1, NONE);
      at(v, WARM + 8, dec_first ? E_DEC : E_INC);
      at(v, WARM + 12, E_NDF, (tx_ptr[v] + 40 + 7 * k) % (geo.max_offset + 1));
      at(v, WARM + 16, E_INC);
      at(v, WARM + 20, E_DEC);
    end
    bring_up();
    wait_until_mf(WARM + 2);
    foreach (targets[k]) check_pje(targets[k]);
    wait_until_mf(WARM + 10);
    check_targets();
    foreach (targets[k]) check_pje(targets[k]);
    wait_until_mf(WARM + 23);
    check_targets();
    foreach (targets[k]) check_pje(targets[k]);
    expect_seen(inc_seen >= 16 && dec_seen >= 16, "increments and decrements");
  endtask

  // NDF, three new pointers, and eight NDF in a row giving LOP-V
  task automatic test_ndf();
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      int p1 = (tx_ptr[v] + 11 + 13 * k) % (geo.max_offset + 1);
      int p2 = (p1 + 50) % (geo.max_offset + 1);
      while (vote(p2, p1, vote_8of10, 1) || vote(p2, p1, vote_8of10, 0))
        p2 = (p2 + 1) % (geo.max_offset + 1);
      at(v, WARM, E_NDF, p1);
      at(v, WARM + 4, E_NEW, p2);
      for (int m = 0; m < 8; m++) at(v, WARM + 10 + m, E_NDF, p2);
      if (k % 2 == 1) at(v, WARM + 22, E_NDF, p1);
    end
    bring_up();
    wait_until_mf(WARM + 9);
    check_targets();
    wait_until_mf(WARM + 19);
    check_targets();
    wait_until_mf(WARM + 25);
    check_targets();
    expect_seen(lop_records > vts_in_lane() * 2, "LOP-V from NDF");
  endtask

  // New offsets accepted at V2, from NDF and from three equal new pointers, with the old or the
  // new offset in the V2 frame
  task automatic test_ndf_v2();
    int pf = geo.per_frame;
    int old_ptr[8] = '{5, pf + 20, 3, pf - 1, 2 * pf + 5, 3 * pf + 10, 12, pf + 3};
    int new_ptr[8] = '{pf + 30, 10, pf - 4, 0, 3 * pf + 7, pf / 2, 2 * pf + 3, pf - 2};
    bit by_ndf[8] = '{1, 1, 1, 1, 1, 0, 0, 1};
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      int b = new_ptr[k];
      tx_ptr[v] = old_ptr[k];
      tx_word[v] = {4'b0110, geo.ss, 10'(tx_ptr[v])};
      while (!by_ndf[k] && (vote(b, old_ptr[k], vote_8of10, 1) || vote(b, old_ptr[k], vote_8of10, 0)))
        b++;
      $display("VT %0d: offset %0d to %0d by %s", v, old_ptr[k], b,
               by_ndf[k] ? "NDF" : "three new pointers");
      at(v, WARM, by_ndf[k] ? E_NDF : E_NEW, b);
      if (k == 7) at(v, WARM + 4, E_NDF, old_ptr[k]);
    end
    bring_up();
    wait_until_mf(WARM - 1);
    check_targets();
    wait_until_mf(WARM + 8);
    check_targets();
    expect_seen(records_seen > vts_in_lane() * 8, "records after the new offsets");
  endtask

  // Alternating AIS and normal V1V2, AIS-V, and invalid pointers
  task automatic test_lop_alt();
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      unique case (k % 4)
        0: for (int m = 0; m < 12; m += 2) at(v, WARM + m, E_AIS, 1);
        1: begin
          at(v, WARM, E_AIS, 6);
          at(v, WARM + 6, E_NDF, tx_ptr[v]);
        end
        2: for (int m = 0; m < 9; m++)
          at(v, WARM + m, E_WORD, {4'b0110, geo.ss, 10'(geo.max_offset + 1 + k)}, NONE);
        default: at(v, WARM, E_AIS, 2);
      endcase
    end
    bring_up();
    wait_until_mf(WARM + 9);
    check_targets();
    wait_until_mf(WARM + 18);
    check_targets();
    expect_seen(lop_records > vts_in_lane() * 2 + 4, "LOP-V");
    expect_seen(ais_records > 4, "AIS-V");
  endtask

  // I/D voting at the bit-error boundaries of the selected rule
  task automatic test_vote();
    logic [9:0] masks[8];
    if (vote_8of10) begin
      masks[0] = I_MASK ^ pick_bits(10'h3FF, 2);
      masks[1] = I_MASK ^ pick_bits(10'h3FF, 3);
      masks[2] = D_MASK ^ pick_bits(10'h3FF, 2);
      masks[3] = D_MASK ^ pick_bits(10'h3FF, 3);
      masks[4] = I_MASK ^ pick_bits(10'h3FF, 1);
      masks[5] = D_MASK;
      masks[6] = I_MASK ^ pick_bits(I_MASK, 2);
      masks[7] = D_MASK ^ pick_bits(D_MASK, 3);
    end else begin
      masks[0] = pick_bits(I_MASK, 3) | pick_bits(D_MASK, 2);
      masks[1] = pick_bits(I_MASK, 2);
      masks[2] = pick_bits(D_MASK, 3) | pick_bits(I_MASK, 2);
      masks[3] = pick_bits(D_MASK, 3) | pick_bits(I_MASK, 3);
      masks[4] = I_MASK | pick_bits(D_MASK, 2);
      masks[5] = pick_bits(I_MASK, 4) | pick_bits(D_MASK, 3);
      masks[6] = pick_bits(D_MASK, 4);
      masks[7] = pick_bits(I_MASK, 1) | pick_bits(D_MASK, 1);
    end
    // Give each mask to four VTs, each VT four masks in turn
    pick_targets(8);
    foreach (targets[k]) begin
      for (int m = 0; m < 4; m++) at(targets[k], WARM + 4 * m, E_WORD, {22'd0, masks[(m + k) % 8]}, -1);
    end
    bring_up();
    wait_until_mf(WARM + 6);
    check_targets();
    foreach (targets[k]) check_pje(targets[k]);
    wait_until_mf(WARM + 15);
    check_targets();
    foreach (targets[k]) check_pje(targets[k]);
    expect_seen(inc_seen > 0 && dec_seen > 0, "accepted votes");
  endtask

  // BIP-2 errors of exact counts and REI-V
  task automatic test_bip2();
    rei_pct = 25;
    pick_targets(16);
    foreach (targets[k]) begin
      at(targets[k], WARM, E_BIP, 3 + k);
      at(targets[k], WARM + 6, E_BIP, 1 + (k % 3));
    end
    bring_up();
    wait_until_mf(WARM + 12);
    check_targets();
    expect_seen(bip_total > 16, "BIP-2 errors");
    expect_seen(rei_total > 100, "REI-V");
  endtask

  // RDI-V, RFI-V and ERDI-V persistence
  task automatic test_rdi();
    int runs = sdh ? 5 : 10;
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      unique case (k % 4)
        0: begin
          at(v, WARM, E_RDI, 1);
          at(v, WARM + runs + 4, E_RDI, 0);
        end
        1: begin
          at(v, WARM, E_RDI, 1);
          at(v, WARM + runs - 1, E_RDI, 0);
          at(v, WARM + runs + 2, E_RFI, 1);
          at(v, WARM + runs + 11, E_RFI, 0);
          at(v, WARM + runs + 14, E_RFI, 1);
          at(v, WARM + 2 * runs + 14, E_RFI, 0);
        end
        2: begin
          at(v, WARM, E_ERDI, 3'b010);
          at(v, WARM + 11, E_ERDI, 3'b101);
          at(v, WARM + 22, E_ERDI, 3'b110);
          at(v, WARM + 31, E_ERDI, 3'b011);
          at(v, WARM + 42, E_ERDI, 3'b001);
        end
        default: begin
          at(v, WARM, E_RFI, 1);
          at(v, WARM + 12, E_ERDI, 3'b110);
          at(v, WARM + 12, E_RDI, 1);
        end
      endcase
    end
    bring_up();
    wait_until_mf(WARM + 11);
    check_targets();
    wait_until_mf(WARM + (sdh ? 16 : 58));
    check_targets();
    expect_seen(defect_records[4] > 0, "RDI-V");
    if (!sdh) expect_seen(defect_records[5] > 0 && defect_records[6] > 0, "RFI-V and ERDI-V");
  endtask

  // Signal labels: UNEQ-V, VC-AIS, PLM-V and the optional AIS-V of UNEQ-V
  task automatic test_labels();
    pick_targets(8);
    foreach (targets[k]) begin
      int v = targets[k];
      unique case (k % 4)
        0: begin
          at(v, WARM, E_LABEL, 3'b000);
          at(v, WARM + 10, E_LABEL, 3'b001);
        end
        1: begin
          at(v, WARM, E_LABEL, 3'b111);
          at(v, WARM + 10, E_LABEL, 3'b010);
        end
        2: begin
          at(v, WARM, E_LABEL, 3'b011);
          at(v, WARM + 10, E_LABEL, 3'b100);
        end
        default: at(v, WARM + 2, E_LABEL, 3'b110);
      endcase
    end
    bring_up();
    foreach (targets[k]) begin
      if (k % 4 == 2) write_vt_cfg(targets[k], 3'b100, 8'h00, 0);
      if (k % 4 == 3) write_vt_cfg(targets[k], 3'b000, 8'h00, 0);
    end
    wait_until_mf(WARM + 7);
    check_targets();
    wait_quiet(8);
    reg_write(R_CA_ENABLE, 32'h7);
    ca_enable = 3'b111;
    wait_until_mf(WARM + 9);
    check_targets();
    wait_quiet(8);
    reg_write(R_CA_ENABLE, 32'h0);
    ca_enable = 3'b000;
    wait_until_mf(WARM + 17);
    check_targets();
    expect_seen(defect_records[0] > 0 && defect_records[1] > 0, "UNEQ-V and PLM-V");
    if (sdh) expect_seen(defect_records[2] > 0, "VC-AIS");
  endtask

  // Extended signal label of K4 with its alignment
  task automatic test_k4_ext();
    pick_targets(6);
    foreach (targets[k]) begin
      int v = targets[k];
      tx_label[v] = 3'b101;
      tx_ext_on[v] = 1;
      tx_ext[v] = 8'h5A + 8'(k);
      tx_k4_pos[v] = int'($urandom_range(0, 31));
      if (k == 2) at(v, WARM + 40, E_EXT_BREAK, 2);
      if (k == 3) at(v, WARM + 90, E_EXT_BREAK, 1);
    end
    bring_up();
    foreach (targets[k]) begin
      if (k % 2 == 0) write_vt_cfg(targets[k], 3'b101, 8'h5A + 8'(k), 0);
    end
    wait_until_mf(WARM + 30);
    check_targets();
    wait_until_mf(WARM + 110);
    check_targets();
    wait_until_mf(WARM + 176);
    check_targets();
  endtask

  // J2 trace: TIM-V raised and cleared, TRACE_STABLE and the accepted trace
  task automatic test_j2();
    int len = trace_len();
    // TIM-V is declared at the third complete message, and the first starts ten multiframes in
    int raise_mf = WARM + 3 * len;
    pick_targets(4);
    foreach (targets[k]) begin
      tx_j2_pos[targets[k]] = len - 10;
      tx_j2_msg[targets[k]] = (k == 0 || k == 2) ? 5 : 9;
    end
    at(targets[0], raise_mf, E_J2, 9);
    bring_up();
    foreach (targets[k]) begin
      write_expected_trace(targets[k], 9);
      write_vt_cfg(targets[k], 3'b001, 8'h00, k != 2);
    end
    if (!sdh) begin
      wait_quiet(8);
      reg_write(R_CA_ENABLE, 32'h3);
      ca_enable = 3'b011;
    end
    wait_until_mf(WARM + len + 4);
    check_targets();
    foreach (targets[k]) check_accepted_trace(targets[k]);
    wait_until_mf(raise_mf);
    check_targets();
    foreach (targets[k]) check_accepted_trace(targets[k]);
    wait_until_mf(raise_mf + 4 * len + 4);
    check_targets();
    foreach (targets[k]) check_accepted_trace(targets[k]);
    expect_seen(defect_records[3] > 0, "TIM-V");
  endtask

  // LOM of one head: AIS-V on its VTs and records with lom
  task automatic test_lom();
    int frame_now;
    bring_up();
    wait_until_mf(WARM);
    lom_round = int'($urandom_range(0, sdh ? 15 : 47));
    frame_now = int'(now / FRAME_CYCLES);
    lom_from = frame_now + 3;
    lom_to = frame_now + 3 + 9;
    wait_until_mf(WARM + 2);
    check_slot_mf();
    for (int i = 0; i < 4; i++) check_vt_regs(lom_round * geo.vts_per_slot + i * 5);
    wait_until_mf(WARM + 9);
    check_slot_mf();
    for (int i = 0; i < 4; i++) check_vt_regs(lom_round * geo.vts_per_slot + i * 5);
    expect_seen(lom_records > 0, "LOM");
  endtask

  // Map that does not fit the mapping, then fixed
  task automatic test_cfg_err();
    bad_map = 1;
    set_port_config();
    bring_up();
    wait_mfs(2);
    check_status_reg();
    wait_quiet(8);
    bad_map = 0;
    set_port_config();
    model_restart(0);
    clear_end = now + SWEEP_CYCLES;
    wait_cycles(SWEEP_CYCLES + 64);
    check_status_reg();
    wait_mfs(WARM);
    check_status_reg();
    for (int i = 0; i < 4; i++) check_vt_regs(int'($urandom_range(0, vts_in_lane() - 1)));
    expect_seen(records_seen > vts_in_lane() * 4, "records after the fix");
  endtask

  // AIS-V on the drop bus against the bound after its declaration
  task automatic test_ais_timing();
    longint bound = sdh ? 64'd311040 : 64'd155520;
    pick_targets(12);
    foreach (targets[k]) begin
      int v = targets[k];
      if (k % 3 == 0) begin
        at(v, WARM, E_AIS, 4);
        at(v, WARM + 4, E_NDF, tx_ptr[v]);
      end else if (k % 3 == 1) begin
        at(v, WARM, E_LABEL, 3'b000);
        at(v, WARM + 8, E_LABEL, 3'b001);
      end else begin
        for (int m = 0; m < 9; m++)
          at(v, WARM + m, E_WORD, {4'b1111, geo.ss, 10'(geo.max_offset + 3)}, NONE);
      end
    end
    bring_up();
    wait_until_mf(WARM + 14);
    check_targets();
    expect_seen(ais_delay_count >= 8, "AIS-V declarations on the drop bus");
    if (ais_delay_max > bound)
      fail($sformatf("AIS-V reached the drop bus %0d cycles after its declaration, bound %0d",
                     ais_delay_max, bound));
  endtask

  // Receive reset alone in mid-traffic, with an access in its first cycle after
  task automatic test_reset_rx();
    int cycles = int'($urandom_range(1, 40));
    logic [31:0] got;
    int waited;
    pick_targets(4);
    foreach (targets[k]) at(targets[k], WARM - 2, E_INC);
    bring_up();
    wait_until_mf(WARM);
    wait_cycles(int'($urandom_range(0, MF_CYCLES)));
    $display("receive reset of %0d cycles at cycle %0d", cycles, now);
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    in_reset = 1;
    rec_q.delete();
    record_loose_until = now + RECORD_DELAY + 4;
    repeat (cycles) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    regs.req <= 1'b1;
    regs.we <= 1'b0;
    regs.addr <= 16'(R_LO_STATUS);
    in_reset = 0;
    lo_enable = 0;
    ca_enable = 3'b001;
    model_restart(1);
    clear_end = now + 1 + SWEEP_CYCLES;
    @(posedge rx_clk);
    regs.req <= 1'b0;
    waited = 0;
    while (regs.ack !== 1'b1 && waited < 16) begin
      @(posedge rx_clk);
      waited++;
    end
    if (regs.ack !== 1'b1 || waited > 2) fail("LO_STATUS not answered 2 cycles after the reset");
    else if (regs.rdata[2:0] !== 3'b100 || regs.rdata[7:4] !== 4'd0)
      fail($sformatf("LO_STATUS after the reset read 0x%08h, expected CLEARING only and lane 0",
                     regs.rdata));

    // A per-VT table access waits for the sweep
    reg_read(R_VT_STATUS + 4 * targets[0], got);
    if (got !== 32'h2) fail($sformatf("VT_STATUS after the reset read 0x%08h", got));
    if (now < clear_end - 8) fail("VT_STATUS answered during the sweep");
    check_pje(targets[1]);

    // Enable again and run
    bring_up();
    wait_mfs(WARM);
    check_status_reg();
    check_targets();
    expect_seen(records_seen > vts_in_lane() * 8, "records after the reset");
  endtask

  // Transmit reset alone in mid-traffic: the receive half runs on
  task automatic test_reset_tx();
    int cycles = int'($urandom_range(1, 40));
    logic [31:0] got;
    int waited;
    pick_targets(4);
    bring_up();
    wait_until_mf(WARM);
    wait_cycles(int'($urandom_range(0, MF_CYCLES)));
    $display("transmit reset of %0d cycles at cycle %0d", cycles, now);
    @(posedge tx_clk);
    tx_rst_n <= 1'b0;
    repeat (cycles) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    regs_tx.req <= 1'b1;
    regs_tx.we <= 1'b0;
    regs_tx.addr <= 16'(R_TX_STATUS);
    @(posedge tx_clk);
    regs_tx.req <= 1'b0;
    waited = 0;
    while (regs_tx.ack !== 1'b1 && waited < 64) begin
      @(posedge tx_clk);
      waited++;
    end
    if (regs_tx.ack !== 1'b1 || waited > 8)
      fail("TX_STATUS not answered within 8 cycles of the reset");
    else if (regs_tx.rdata[2:0] !== 3'b100)
      fail($sformatf("TX_STATUS after the reset read 0x%08h, expected CLEARING only",
                     regs_tx.rdata));

    // A per-VT access during the sweep answers SLVERR with zero
    @(posedge tx_clk);
    regs_tx.req <= 1'b1;
    regs_tx.addr <= 16'(R_TX_VT_CFG + 4 * targets[0]);
    @(posedge tx_clk);
    regs_tx.req <= 1'b0;
    waited = 0;
    while (regs_tx.ack !== 1'b1 && waited < 64) begin
      @(posedge tx_clk);
      waited++;
    end
    if (regs_tx.ack !== 1'b1 || regs_tx.err !== 1'b1 || regs_tx.rdata !== 32'h0)
      fail("TX_VT_CFG during the transmit sweep did not answer SLVERR with zero");

    // After the sweep the entry holds its reset value
    repeat (1400) @(posedge tx_clk);
    bus(1, 0, R_TX_VT_CFG + 4 * targets[0], '0, 8, got);
    if (got !== 32'h100) fail($sformatf("TX_VT_CFG after the sweep read 0x%08h", got));
    bus(1, 0, R_TX_STATUS, '0, 8, got);
    if (got[2:0] !== 3'b000) fail($sformatf("TX_STATUS after the sweep read 0x%08h", got));
    wait_mfs(4);
    check_status_reg();
    check_targets();
  endtask

  // Random events on many VTs with line errors
  task automatic test_random();
    int vts = vts_in_lane();
    int mfs = run_mfs > 0 ? run_mfs : 30;
    ber_ppm = 150;
    ber_vts = vts / 4;
    rei_pct = 10;
    for (int v = 0; v < vts; v++) begin
      int m = WARM - 4 + int'($urandom_range(0, 3));
      while (m < WARM + mfs - 4) begin
        int pick = int'($urandom_range(0, 99));
        if (pick < 20) at(v, m, E_INC);
        else if (pick < 40) at(v, m, E_DEC);
        else if (pick < 46) at(v, m, E_NDF, int'($urandom_range(0, geo.max_offset)));
        else if (pick < 50) at(v, m, E_AIS, int'($urandom_range(1, 4)));
        else if (pick < 54) at(v, m, E_LABEL, int'($urandom_range(0, 7)));
        else if (pick < 60) at(v, m, E_RDI, int'($urandom_range(0, 1)));
        else if (pick < 64) at(v, m, E_ERDI, int'($urandom_range(0, 7)));
        else if (pick < 68) at(v, m, E_BIP, int'($urandom_range(1, 5)));
        else if (pick < 70) at(v, m, E_NEW, int'($urandom_range(0, geo.max_offset)));
        m += int'($urandom_range(4, 12));
      end
    end
    bring_up();
    for (int i = 0; i < 6; i++) begin
      wait_until_mf(WARM + (i + 1) * mfs / 6);
      for (int j = 0; j < 3; j++) begin
        int v = int'($urandom_range(0, vts - 1));
        check_vt_regs(v);
        check_pje(v);
      end
    end
    expect_seen(inc_seen > 100 && dec_seen > 100 && ais_records > 10, "random events");
  endtask

  task automatic run_test();
    case (test_name)
      "smoke": test_smoke();
      "ais_restart": begin
        test_smoke();
        expect_seen(unframed_ais_marks > 0, "AIS-V marks before the multiframe is valid");
      end
      "regs": test_regs();
      "cfg_tables": test_cfg_tables();
      "ptr_move": test_ptr_move();
      "ndf": test_ndf();
      "ndf_v2": test_ndf_v2();
      "lop_alt": test_lop_alt();
      "vote": test_vote();
      "bip2": test_bip2();
      "rdi": test_rdi();
      "labels": test_labels();
      "k4_ext": test_k4_ext();
      "j2": test_j2();
      "lom": test_lom();
      "cfg_err": test_cfg_err();
      "ais_timing": test_ais_timing();
      "reset_rx": test_reset_rx();
      "reset_tx": test_reset_tx();
      "random": test_random();
      "tx_add": test_tx_add();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
  endtask

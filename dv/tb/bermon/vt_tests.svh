  // VT counters of the low-order lane

  localparam logic [15:0] VT_EBC = 16'h9000;
  localparam logic [15:0] VT_STATE = 16'hB000;
  localparam int VT_SWEEP_CYCLES = 1400;

  int vt_n_ebc[VTS];
  int vt_f_ebc[VTS];
  bit vt_n_ds[VTS];
  bit vt_f_ds[VTS];

  task automatic vt_clear_model();
    for (int v = 0; v < VTS; v++) begin
      vt_n_ebc[v] = 0;
      vt_f_ebc[v] = 0;
      vt_n_ds[v] = 0;
      vt_f_ds[v] = 0;
    end
  endtask

  // One record, counted by the rule of the lane's standard
  task automatic send_vt(input int v, input logic [2:0] bip, input logic [1:0] rei,
                         input logic [3:0] defects);
    bit sdh;
    sdh = (std_choice == "sdh");
    @(negedge clk);
    vt_evt.valid = 1'b1;
    vt_evt.vt = vt_t'(v);
    vt_evt.sdh = sdh;
    vt_evt.evt = '0;
    vt_evt.evt.bip2_errors = bip;
    vt_evt.evt.rei = rei;
    vt_evt.evt.ais = defects[0];
    vt_evt.evt.tim = defects[1];
    vt_evt.evt.rdi = defects[2];
    vt_evt.evt.erdi = defects[3] ? 3'b110 : 3'b010;
    @(negedge clk);
    vt_evt.valid = 1'b0;
    vt_n_ebc[v] += sdh ? int'(bip != 0) : int'(bip);
    vt_f_ebc[v] += sdh ? int'(rei != 0) : int'(rei);
    if (vt_n_ebc[v] > EBC_MAX) vt_n_ebc[v] = EBC_MAX;
    if (vt_f_ebc[v] > EBC_MAX) vt_f_ebc[v] = EBC_MAX;
    if (defects[1:0] != 0) vt_n_ds[v] = 1;
    if (defects[3:2] != 0) vt_f_ds[v] = 1;
  endtask

  task automatic check_vt(input int v, input string where);
    logic [31:0] value;
    reg_read(VT_EBC + 16'(4 * v), value);
    if (value != {16'(vt_f_ebc[v]), 16'(vt_n_ebc[v])}) begin
      fail($sformatf("%s: VT_EBC[%0d] %08h, expected %04h%04h", where, v, value, 16'(vt_f_ebc[v]),
                     16'(vt_n_ebc[v])));
    end
    reg_read(VT_STATE + 16'(4 * v), value);
    if (value[7:0] != {6'd0, vt_f_ds[v], vt_n_ds[v]}) begin
      fail($sformatf("%s: VT_STATE[%0d] %08h, expected %0d%0d", where, v, value, vt_f_ds[v],
                     vt_n_ds[v]));
    end
  endtask

  // Random records per second, each snapshot compared with the model
  // On SONET lanes the 22,000 errored records of one VT in second 1 saturate N_EBC and F_EBC.
  task automatic test_vt_counts(input int seconds);
    int touched[$];
    int previous[$];
    logic [31:0] value;
    $display("vt_counts: %0d seconds of VT records, %s lane", seconds, std_choice);
    do_reset(4);
    repeat (VT_SWEEP_CYCLES) @(negedge clk);
    vt_clear_model();
    send_vt(7, 3'd2, 2'd1, 4'b0011);
    reg_read(VT_EBC + 16'(4 * 7), value);
    if (value != 0) fail("vt_counts: record counted before the first edge");
    strobe_edge();
    repeat (VT_SWEEP_CYCLES) @(negedge clk);
    reg_read(VT_STATE + 16'(4 * 7), value);
    if (value != 0) fail("vt_counts: snapshot read before SNAP_VALID");
    vt_clear_model();
    for (int s = 0; s < seconds; s++) begin
      previous = touched;
      touched.delete();
      for (int i = 0; i < 400; i++) begin
        int v;
        v = $urandom_range(VTS - 1, 0);
        touched.push_back(v);
        send_vt(v, 3'($urandom_range(4, 0)), 2'($urandom_range(3, 0)), 4'($urandom_range(15, 0)));
        repeat ($urandom_range(3, 0)) @(negedge clk);
      end
      if (s == 1) begin
        $display("vt_counts: 22,000 errored records on VT %0d", touched[0]);
        for (int i = 0; i < 22000; i++) send_vt(touched[0], 3'd4, 2'd3, 4'd0);
      end
      strobe_edge();
      repeat (VT_SWEEP_CYCLES) @(negedge clk);
      foreach (touched[i]) check_vt(touched[i], $sformatf("second %0d", s));
      foreach (previous[i]) begin
        if (vt_n_ebc[previous[i]] == 0 && vt_f_ebc[previous[i]] == 0 && !vt_n_ds[previous[i]] &&
            !vt_f_ds[previous[i]]) begin
          check_vt(previous[i], $sformatf("second %0d, VT of the second before", s));
        end
      end
      check_vt(VTS - 1, $sformatf("second %0d, last VT", s));
      vt_clear_model();
    end
    reg_read(VT_EBC + 16'(4 * VTS), value);
    if (value != 0) fail($sformatf("vt_counts: VT_EBC above VT 1343 reads %08h", value));
  endtask

  localparam logic [15:0] VT_CFG_REG = 16'h00C0;
  localparam logic [15:0] TCA_VT = 16'h00E0;
  localparam logic [15:0] VT_TCA = 16'hD000;

  // EXC and DEG per VT on the BIP-2 violations of its records, SF and SD by VT_CFG
  task automatic test_vt_excdeg(input int windows);
    int v;
    int exc_sum;
    int exc_frames;
    int deg_sum;
    int deg_frames;
    bit exc;
    bit deg;
    logic [1:0] enable;
    logic [31:0] value;
    int exc_seen;
    int deg_seen;
    v = $urandom_range(VTS - 1, 0);
    $display("vt_excdeg: VT %0d over %0d EXC windows", v, windows);
    do_reset(4);
    repeat (VT_SWEEP_CYCLES) @(negedge clk);
    reg_expect(VT_CFG_REG, 32'h3, "VT_CFG reset");
    reg_expect(VT_CFG_REG + 4, 32'd8, "VT_EXC_WINDOW reset");
    reg_expect(VT_CFG_REG + 8, 32'd4, "VT_EXC_SET reset");
    reg_expect(VT_CFG_REG + 12, 32'd2, "VT_EXC_CLEAR reset");
    reg_expect(VT_CFG_REG + 16, 32'd8000, "VT_DEG_WINDOW reset");
    reg_expect(VT_CFG_REG + 20, 32'd4, "VT_DEG_SET reset");
    reg_expect(VT_CFG_REG + 24, 32'd1, "VT_DEG_CLEAR reset");
    reg_write(VT_CFG_REG + 4, 32'd4);
    reg_write(VT_CFG_REG + 8, 32'd6);
    reg_write(VT_CFG_REG + 12, 32'd2);
    reg_write(VT_CFG_REG + 16, 32'd12);
    reg_write(VT_CFG_REG + 20, 32'd9);
    reg_write(VT_CFG_REG + 24, 32'd3);
    strobe_edge();
    exc_sum = 0;
    exc_frames = 0;
    deg_sum = 0;
    deg_frames = 0;
    exc = 0;
    deg = 0;
    exc_seen = 0;
    deg_seen = 0;
    for (int w = 0; w < windows; w++) begin
      enable = 2'($urandom_range(3, 0));
      reg_write(VT_CFG_REG, {30'd0, enable});
      for (int f = 0; f < 4; f++) begin
        logic [2:0] bip;
        bip = (w % 3 == 0) ? 3'($urandom_range(4, 2)) : 3'($urandom_range(1, 0));
        send_vt(v, bip, 2'd0, 4'd0);
        exc_sum += bip;
        exc_frames++;
        deg_sum += bip;
        deg_frames++;
        if (exc_frames == 4) begin
          if (exc_sum >= 6) exc = 1;
          else if (exc_sum < 2) exc = 0;
          exc_sum = 0;
          exc_frames = 0;
        end
        if (deg_frames == 12) begin
          if (deg_sum >= 9) deg = 1;
          else if (deg_sum < 3) deg = 0;
          deg_sum = 0;
          deg_frames = 0;
        end
        repeat (4) @(negedge clk);
      end
      reg_read(VT_STATE + 16'(4 * v), value);
      if (value[11:8] != {deg && enable[1], exc && enable[0], deg, exc}) begin
        fail($sformatf("vt_excdeg: window %0d VT_STATE[11:8] %04b, expected %04b", w, value[11:8],
                       {deg && enable[1], exc && enable[0], deg, exc}));
      end
      exc_seen += int'(exc);
      deg_seen += int'(deg);
    end
    $display("vt_excdeg: EXC in %0d and DEG in %0d of %0d windows", exc_seen, deg_seen, windows);
    if (exc_seen == 0 || exc_seen == windows || deg_seen == 0) fail("vt_excdeg: EXC or DEG not exercised");
  endtask

  // Threshold crossings of the VT counters, the summary bit and clearing
  task automatic test_vt_tca();
    int v;
    logic [31:0] value;
    v = $urandom_range(VTS - 1, 0);
    $display("vt_tca: VT %0d", v);
    do_reset(4);
    repeat (VT_SWEEP_CYCLES) @(negedge clk);
    reg_write(TCA_VT + 0, 32'd10);
    reg_write(TCA_VT + 4, 32'd5);
    reg_write(TCA_VT + 8, 32'd1);
    strobe_edge();
    send_vt(v, 3'd4, 2'd1, 4'd0);
    send_vt(v, 3'd4, 2'd1, 4'd0);
    repeat (4) @(negedge clk);
    reg_expect(VT_TCA + 16'(4 * v), 32'h0, "VT_TCA below the thresholds");
    reg_read(TCA_SUMMARY, value);
    if (value[28]) fail("vt_tca: TCA_SUMMARY[28] before a crossing");
    send_vt(v, 3'd4, 2'd1, 4'b0001);
    repeat (4) @(negedge clk);
    reg_expect(VT_TCA + 16'(4 * v), (std_choice == "sdh") ? 32'h4 : 32'h5, "VT_TCA crossings");
    reg_read(TCA_SUMMARY, value);
    if (!value[28]) fail("vt_tca: TCA_SUMMARY[28] not set");
    reg_write(VT_TCA + 16'(4 * v), 32'hF);
    reg_expect(VT_TCA + 16'(4 * v), 32'h0, "VT_TCA after clearing");
    reg_read(TCA_SUMMARY, value);
    if (value[28]) fail("vt_tca: TCA_SUMMARY[28] after clearing");
    for (int i = 0; i < 3; i++) send_vt(v, 3'd4, 2'd1, 4'b0001);
    repeat (4) @(negedge clk);
    reg_expect(VT_TCA + 16'(4 * v), (std_choice == "sdh") ? 32'h2 : 32'h2, "VT_TCA in the same second");
  endtask

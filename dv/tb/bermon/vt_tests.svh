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
    if (value != {30'd0, vt_f_ds[v], vt_n_ds[v]}) begin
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

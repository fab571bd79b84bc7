  // VT side: records of the low-order processor and the answers to its transmit side

  localparam int VT_LATENCY_RX = 8925;
  localparam int VT_LATENCY_TX = 8;
  localparam int VT_CYCLE_RX = 84 * 106 + 40;
  localparam logic [31:0] VT_STATE_RESET = 32'h0017_0002;
  localparam logic [4:0] VT_SERVER = 5'b11101;

  logic [VTS-1:0][8:0] model_vt_flags;
  logic [VTS-1:0][4:0] model_vt_ca;
  longint vt_worst;

  function automatic logic [31:0] vt_state_word(input int v);
    return {11'd0, model_vt_ca[v][2:0], model_vt_ca[v][3], model_vt_ca[v][4], 7'd0, model_vt_flags[v]};
  endfunction

  task automatic send_vt(input int v, input logic [8:0] flags, input logic [4:0] action,
                         input logic [2:0] bip);
    @(posedge rx_clk);
    vt_evt.valid <= 1'b1;
    vt_evt.vt <= vt_t'(v);
    vt_evt.evt <= '{
        ais: flags[0],
        lop: flags[1],
        lom: flags[2],
        uneq: flags[3],
        plm: flags[4],
        vc_ais: flags[5],
        tim: flags[6],
        rdi: flags[7],
        erdi: flags[7] ? 3'b101 : 3'b001,
        rfi: flags[8],
        inc: 1'b0,
        dec: 1'b0,
        bip2_errors: bip,
        rei: 2'd0,
        ca: action
    };
    model_vt_flags[v] = flags;
    model_vt_ca[v] = action;
    @(posedge rx_clk);
    vt_evt.valid <= 1'b0;
  endtask

  // Ask for the action of a VT and take its REI-V, answered in the next cycle
  task automatic ask_vt(input int v, input bit take, output logic [4:0] action, output logic rei);
    @(posedge tx_clk);
    vt_ca.req  <= 1'b1;
    vt_ca.vt   <= vt_t'(v);
    vt_ca.take <= take;
    @(posedge tx_clk);
    vt_ca.req  <= 1'b0;
    vt_ca.take <= 1'b0;
    @(posedge tx_clk);
    action = vt_ca.ca;
    rei = vt_ca.rei;
  endtask

  task automatic wait_vt_cycle();
    repeat (VT_CYCLE_RX) @(posedge rx_clk);
    repeat (16) @(posedge tx_clk);
  endtask

  function automatic logic [8:0] random_vt_flags();
    logic [8:0] flags;
    flags = 9'($urandom_range(511, 0));
    if ($urandom_range(1, 0) == 0) flags = '0;
    return flags;
  endfunction

  // Random records, read back in VT_STATE and on vt_ca after one VT cycle
  task automatic test_vt_state(input int rounds);
    int picked[$];
    logic [31:0] value;
    logic [4:0] action;
    logic rei;
    $display("vt_state: %0d rounds of random VT records, each read back after one VT cycle", rounds);
    for (int v = 0; v < VTS; v++) begin
      model_vt_flags[v] = 9'h002;
      model_vt_ca[v] = VT_SERVER;
    end
    for (int i = 0; i < 6; i++) begin
      int v;
      v = $urandom_range(VTS - 1, 0);
      reg_read(16'h4000 + 16'(4 * v), value);
      if (value != VT_STATE_RESET) fail($sformatf("vt_state: VT %0d reads %08h after reset", v, value));
    end
    reg_read(16'h4000 + 16'(4 * VTS), value);
    if (value != 0) fail($sformatf("vt_state: VT_STATE above VT 1343 reads %08h", value));
    for (int round = 0; round < rounds; round++) begin
      picked.delete();
      for (int i = 0; i < 200; i++) begin
        int v;
        v = $urandom_range(VTS - 1, 0);
        picked.push_back(v);
        send_vt(v, random_vt_flags(), 5'($urandom_range(31, 0)), 3'd0);
        repeat ($urandom_range(4, 0)) @(posedge rx_clk);
      end
      wait_vt_cycle();
      foreach (picked[i]) begin
        int v;
        v = picked[i];
        reg_read(16'h4000 + 16'(4 * v), value);
        if (value != vt_state_word(v)) begin
          fail($sformatf("vt_state: VT %0d reads %08h, expected %08h", v, value, vt_state_word(v)));
        end
        ask_vt(v, 1'b0, action, rei);
        if (action != model_vt_ca[v]) begin
          fail($sformatf("vt_state: VT %0d answers %05b, expected %05b", v, action, model_vt_ca[v]));
        end
        if (rei) fail($sformatf("vt_state: VT %0d answers REI-V without a take", v));
      end
    end
    $display("vt_state: %0d records read back", rounds * 200);
  endtask

  // Time from a record to the new action on vt_ca
  task automatic test_vt_latency(input int count);
    $display("vt_latency: %0d records, bound %0d rx_clk plus %0d tx_clk cycles", count,
             VT_LATENCY_RX, VT_LATENCY_TX);
    vt_worst = 0;
    for (int i = 0; i < count; i++) begin
      int v;
      int guard;
      logic [4:0] target;
      logic [4:0] action;
      logic rei;
      longint start;
      longint elapsed;
      longint bound;
      v = $urandom_range(VTS - 1, 0);
      ask_vt(v, 1'b0, action, rei);
      target = ~action;
      repeat ($urandom_range(200, 0)) @(posedge rx_clk);
      send_vt(v, random_vt_flags(), target, 3'd0);
      start = $time;
      guard = 0;
      do begin
        ask_vt(v, 1'b0, action, rei);
        guard++;
      end while (action != target && guard < 20000);
      elapsed = $time - start;
      bound = longint'(VT_LATENCY_RX) * 2 * rx_half + longint'(VT_LATENCY_TX + 3) * 2 * tx_half;
      if (elapsed > vt_worst) vt_worst = elapsed;
      if (action != target) fail($sformatf("vt_latency: VT %0d never took its action", v));
      else if (elapsed > bound) begin
        fail($sformatf("vt_latency: VT %0d took %0d ps, bound %0d ps", v, elapsed, bound));
      end
    end
    $display("vt_latency: worst %0d ps (%0.2f us)", vt_worst, real'(vt_worst) / 1.0e6);
  endtask

  // REI-V counts per record with errors, one answer per take, excess dropped
  task automatic test_vt_rei(input int windows);
    int errored[VTS];
    int answers;
    $display("vt_rei: %0d windows of records with and without BIP-2 errors", windows);
    answers = 0;
    for (int w = 0; w < windows; w++) begin
      int picked[$];
      for (int v = 0; v < VTS; v++) errored[v] = 0;
      for (int i = 0; i < 120; i++) begin
        int v;
        logic [2:0] bip;
        v = $urandom_range(VTS - 1, 0);
        bip = ($urandom_range(2, 0) == 0) ? 3'd0 : 3'($urandom_range(4, 1));
        if (bip != 0) errored[v]++;
        picked.push_back(v);
        send_vt(v, '0, 5'b00001, bip);
        repeat ($urandom_range(6, 0)) @(posedge rx_clk);
      end
      wait_vt_cycle();
      foreach (picked[i]) begin
        int v;
        logic [4:0] action;
        logic rei;
        v = picked[i];
        ask_vt(v, 1'b1, action, rei);
        if (rei != (errored[v] > 0)) begin
          fail($sformatf("vt_rei: VT %0d answers REI-V %0d after %0d errored records", v, rei,
                         errored[v]));
        end
        if (rei) answers++;
        errored[v] = 0;
      end
    end
    $display("vt_rei: %0d takes answered with REI-V", answers);
  endtask

  // Counts of the crossing record saturate at 3, and the transmit sum too
  task automatic test_vt_rei_sat();
    int v;
    logic [4:0] action;
    logic rei;
    v = 16 * $urandom_range(VTS / 16 - 1, 0) + $urandom_range(15, 0);
    $display("vt_rei_sat: VT %0d", v);
    for (int i = 0; i < 5; i++) send_vt(v, '0, 5'b00001, 3'd2);
    wait_vt_cycle();
    if (u_dut.u_vt_tx.rei_sum[v/16][v%16] != 2'd3) begin
      fail($sformatf("vt_rei_sat: transmit sum %0d after 5 errored records",
                     u_dut.u_vt_tx.rei_sum[v/16][v%16]));
    end
    for (int i = 0; i < 2; i++) send_vt(v, '0, 5'b00001, 3'd1);
    wait_vt_cycle();
    if (u_dut.u_vt_tx.rei_sum[v/16][v%16] != 2'd3) fail("vt_rei_sat: transmit sum not saturated");
    ask_vt(v, 1'b1, action, rei);
    if (!rei) fail("vt_rei_sat: take without REI-V");
    ask_vt(v, 1'b1, action, rei);
    if (rei) fail("vt_rei_sat: excess not dropped by the take");
  endtask

  // Sticky VT events, masks, summary and the interrupt
  task automatic test_vt_events(input int rounds);
    logic [VTS-1:0][8:0] expected_event;
    logic [31:0] value;
    $display("vt_events: %0d rounds of flag changes with random masks", rounds);
    expected_event = '0;
    reg_write(16'h0000, 32'h1);
    for (int round = 0; round < rounds; round++) begin
      logic [8:0] mask;
      int picked[$];
      bit seen[int];
      logic any;
      for (int i = 0; i < 40; i++) begin
        int v;
        logic [8:0] flags;
        v = $urandom_range(VTS - 1, 0);
        if (picked.size() > 0 && $urandom_range(3, 0) == 0) v = picked[0] ^ 1;
        flags = random_vt_flags();
        if (seen.exists(v)) continue;
        seen[v] = 1'b1;
        expected_event[v] |= flags ^ model_vt_flags[v];
        picked.push_back(v);
        send_vt(v, flags, 5'b00001, 3'd0);
      end
      wait_vt_cycle();
      mask = 9'($urandom_range(511, 1));
      reg_write(16'h001C, {23'd0, mask});
      repeat (6) @(posedge tx_clk);
      any = 1'b0;
      for (int v = 0; v < VTS; v++) any |= |(expected_event[v] & mask);
      reg_read(16'h0004, value);
      if (value[4] != any) fail($sformatf("vt_events: IRQ_STATUS[4] %0d, expected %0d", value[4], any));
      if (irq != any) fail($sformatf("vt_events: irq %0d, expected %0d", irq, any));
      for (int w = 0; w < VTS / 32; w++) begin
        logic [31:0] want;
        for (int b = 0; b < 32; b++) want[b] = |(expected_event[32*w+b] & mask);
        reg_read(16'h0300 + 16'(4 * w), value);
        if (value != want) fail($sformatf("vt_events: VT_SUMMARY[%0d] %08h, expected %08h", w, value, want));
      end
      foreach (picked[i]) begin
        int v;
        logic [8:0] clear;
        v = picked[i];
        reg_read(16'h6000 + 16'(4 * v), value);
        if (value != {23'd0, expected_event[v]}) begin
          fail($sformatf("vt_events: VT_EVENT[%0d] %03h, expected %03h", v, value, expected_event[v]));
        end
        clear = 9'($urandom_range(511, 0));
        reg_write(16'h6000 + 16'(4 * v), {23'd0, clear});
        expected_event[v] &= ~clear;
        reg_read(16'h6000 + 16'(4 * v), value);
        if (value != {23'd0, expected_event[v]}) fail($sformatf("vt_events: VT_EVENT[%0d] after clear", v));
      end
    end
    for (int v = 0; v < VTS; v++) begin
      if (expected_event[v] != 0) reg_write(16'h6000 + 16'(4 * v), 32'h1FF);
    end
    repeat (6) @(posedge tx_clk);
    reg_read(16'h0004, value);
    if (value[4] || irq) fail("vt_events: summary or irq left after clearing every event");
  endtask

  // LOM gives no high-order action, and the VT records carry it with their own action
  task automatic test_lom(input int count);
    logic [31:0] value;
    $display("lom: %0d slots with LOM, and VT records with LOM", count);
    set_config(1'b0);
    for (int s = 0; s < SLOTS; s++) send_ptr(s, 3'b000);
    settle();
    for (int i = 0; i < count; i++) begin
      int s;
      s = $urandom_range(SLOTS - 1, 0);
      send_poh(s, 7'b1000000, 4'd0);
    end
    settle();
    compare_all("lom");
    for (int i = 0; i < count; i++) begin
      int v;
      logic [4:0] action;
      logic rei;
      v = $urandom_range(VTS - 1, 0);
      send_vt(v, 9'h004, VT_SERVER, 3'd0);
      wait_vt_cycle();
      reg_read(16'h4000 + 16'(4 * v), value);
      if (value != vt_state_word(v)) fail($sformatf("lom: VT %0d reads %08h", v, value));
      ask_vt(v, 1'b0, action, rei);
      if (action != VT_SERVER) fail($sformatf("lom: VT %0d answers %05b", v, action));
    end
    drop_checking = 1'b1;
    for (int i = 0; i < 200; i++) begin
      @(posedge rx_clk);
      lo_ais <= 16'($urandom());
    end
    @(posedge rx_clk);
    lo_ais <= '0;
  endtask

  // Server code while the receive side is lost, and a cleared table after a receive reset
  task automatic test_vt_reset();
    logic [4:0] action;
    logic rei;
    logic [31:0] value;
    int v;
    v = $urandom_range(VTS - 1, 0);
    $display("vt_reset: VT %0d across a receive reset", v);
    send_vt(v, 9'h000, 5'b00001, 3'd1);
    wait_vt_cycle();
    ask_vt(v, 1'b0, action, rei);
    if (action != 5'b00001) fail("vt_reset: action not taken before the reset");
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (20) @(posedge rx_clk);
    ask_vt(v, 1'b1, action, rei);
    if (action != VT_SERVER) fail($sformatf("vt_reset: VT answers %05b while lost", action));
    if (rei) fail("vt_reset: REI-V while lost");
    rx_rst_n <= 1'b1;
    wait_vt_cycle();
    reg_read(16'h4000 + 16'(4 * v), value);
    if (value != VT_STATE_RESET) fail($sformatf("vt_reset: VT reads %08h after the reset", value));
    ask_vt(v, 1'b1, action, rei);
    if (action != VT_SERVER) fail($sformatf("vt_reset: VT answers %05b after the reset", action));
    if (rei) fail("vt_reset: REI-V kept across the reset");
  endtask

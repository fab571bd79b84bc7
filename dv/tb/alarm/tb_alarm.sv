// Testbench of the consequent-action matrix, status channel and interrupts

`timescale 1ps / 1ps

module tb_alarm;
  import aoh_pkg::*;

  localparam int TX_ROW_PERIOD = 78;
  localparam int TX_FS_PERIOD = 9 * TX_ROW_PERIOD;
  localparam int TAKE_WINDOW = 480;
  localparam int SETTLE_RX = 260;
  localparam int LATENCY_RX = 110;
  localparam int LATENCY_TX = 5;
  localparam int LAST_RECORD = 52;
  localparam int SEL_LATENCY_RX = 220;
  localparam int SEL_LATENCY_TX = 8;

  // Clocks, offset in frequency and phase
  logic tx_clk = 1'b0;
  logic rx_clk = 1'b0;
  int unsigned tx_half;
  int unsigned rx_half;
  int unsigned rx_phase;

  initial begin
    tx_half = 1607;
    forever #(tx_half) tx_clk = !tx_clk;
  end

  initial begin
    #(rx_phase);
    forever #(rx_half) rx_clk = !rx_clk;
  end

  logic tx_rst_n;
  logic rx_rst_n;
  logic rx_xrst_n;
  logic tx_xrst_n;
  logic rx_busy_tx;

  aoh_rst_xing u_rst_xing (
      .clk_a        (rx_clk),
      .rst_a_n      (rx_rst_n),
      .clk_b        (tx_clk),
      .rst_b_n      (tx_rst_n),
      .xrst_a_n     (rx_xrst_n),
      .xrst_b_n     (tx_xrst_n),
      .peer_a_busy_b(rx_busy_tx)
  );

  aoh_cfg_if cfg_rx ();
  aoh_cfg_if cfg_tx ();
  aoh_reg_if regs ();
  aoh_line_status_if line_st ();
  aoh_ptr_evt_if ptr_evt ();
  aoh_poh_evt_if poh_evt ();
  aoh_rx_stream_if rx ();
  aoh_lo_drop_if lo_drop ();

  // Low-order AIS-V marks from the test, no V5 marks
  logic [LANES-1:0] lo_ais = '0;
  assign lo_drop.v5  = '0;
  assign lo_drop.ais = lo_ais;
  aoh_vt_evt_if vt_evt ();
  aoh_vt_ca_if vt_ca ();
  aoh_tx_stream_if tx_tt ();
  aoh_tx_ca_if ca ();
  aoh_sfsd_if sfsd ();

  logic [LANES*8-1:0] drop_data;
  logic [LANES-1:0] drop_spe;
  logic [LANES-1:0] drop_j1;
  logic [LANES-1:0] drop_v5;
  logic [LANES-1:0] drop_ais;
  logic [QUARTERS*QTIME_W-1:0] drop_tag;
  logic irq;

  aoh_alarm u_dut (
      .rx_clk    (rx_clk),
      .rx_rst_n  (rx_rst_n),
      .rx_xrst_n (rx_xrst_n),
      .tx_clk    (tx_clk),
      .tx_rst_n  (tx_rst_n),
      .tx_xrst_n (tx_xrst_n),
      .rx_busy_tx(rx_busy_tx),
      .cfg_rx    (cfg_rx),
      .cfg_tx    (cfg_tx),
      .regs      (regs),
      .line_st   (line_st),
      .ptr_evt   (ptr_evt),
      .poh_evt   (poh_evt),
      .sfsd      (sfsd),
      .rx        (rx),
      .lo_drop   (lo_drop),
      .vt_evt    (vt_evt),
      .vt_ca     (vt_ca),
      .tx_tt     (tx_tt),
      .ca        (ca),
      .drop_data (drop_data),
      .drop_spe  (drop_spe),
      .drop_j1   (drop_j1),
      .drop_v5   (drop_v5),
      .drop_ais  (drop_ais),
      .drop_tag  (drop_tag),
      .irq       (irq)
  );

  // Test state and reference model
  string test;
  int errors;
  int tx_cycle;
  int rx_cycle;
  logic mode768;
  std_e [PORTS-1:0] port_std;
  ctype_e [LANES-1:0][STS3_PER_LANE-1:0] ctype_map;
  logic [SLOTS-1:0][2:0] model_ptr;

  // A slot starts in LOP after a receive reset, as the pointer interpreter reports it
  localparam logic [2:0] PTR_AFTER_RESET = 3'b010;
  logic [SLOTS-1:0][6:0] model_poh;
  logic [PORTS-1:0][5:0] model_port;
  logic [SLOTS-1:0] model_sf;
  logic [SLOTS-1:0] model_sd;
  logic [PORTS-1:0] model_line_sf;
  logic [PORTS-1:0] model_line_sd;
  logic [QUARTERS-1:0] hold;
  int rei_p_pending[SLOTS];
  int rei_l_pending[PORTS];
  bit rei_checking;
  bit rei_counting;
  bit rei_l_every;
  int rei_l_takes;
  int rei_l_wide;
  int rei_p_taken[SLOTS];
  int rei_l_taken[PORTS];
  bit drop_checking;
  int rei_p_takes;
  int rei_p_nonzero;
  logic [SLOTS-1:0] group_server;
  logic [SLOTS-1:0] group_ones;
  logic [15:0] ca_enable;
  bit group_checking;
  int group_checks;
  logic sweep_end;
  longint group_worst;
  bit snapshot_checking;
  int snapshot_checks;
  logic frame_start_last;
  int drop_watch_head;
  logic drop_watch_ais;
  bit drop_switched;

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int lane_port_of(input int lane);
    return mode768 ? 0 : lane / 4;
  endfunction

  function automatic bit port_fail(input int port);
    logic [5:0] flags;
    flags = model_port[port];
    return flags[0] || flags[2] || flags[4] ||
        (flags[3] && port_std[port] == STD_SDH && ca_enable[12+port]);
  endfunction

  function automatic bit port_lost(input int port);
    return model_port[port][0] || model_port[port][2];
  endfunction

  function automatic int head_of(input int slot);
    int lane;
    int round;
    int head_lane;
    int head_round;
    lane = slot % 16;
    round = slot / 16;
    head_lane = lane;
    head_round = round;
    unique case (ctype_map[lane][round%16])
      CT_STS3C:  head_round = round % 16;
      CT_STS12C: head_round = round % 4;
      CT_STS48C: head_round = 0;
      CT_STS192C: begin
        head_round = 0;
        head_lane  = mode768 ? lane % 4 : lane - lane % 4;
      end
      CT_STS768C: begin
        head_round = 0;
        head_lane  = 0;
      end
      default:   ;
    endcase
    return 16 * head_round + head_lane;
  endfunction

  // Merge LOP-C, AIS-C and all-ones pointers of every slot into its head
  function automatic void merge_groups();
    group_server = '0;
    group_ones   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      int head;
      head = head_of(s);
      if (model_ptr[s][2] || model_ptr[s][1]) group_server[head] = 1'b1;
      if (model_ptr[s][0]) group_ones[head] = 1'b1;
    end
  endfunction

  // Action of a group, decided at its head: {ais, rdi, erdi}
  function automatic logic [4:0] group_action(input int head);
    logic ais_p;
    logic lop;
    logic ones;
    logic uneq;
    logic plm;
    logic tim;
    logic vc_ais;
    logic server;
    logic ais;
    logic rdi;
    logic [2:0] erdi;
    int port;
    port = lane_port_of(head % 16);
    {ais_p, lop, ones} = model_ptr[head];
    uneq = model_poh[head][0];
    plm = model_poh[head][1];
    tim = model_poh[head][2];
    vc_ais = model_poh[head][3];
    server = ais_p || lop || vc_ais || group_server[head] || port_fail(port);
    ones = ones || group_ones[head];
    if (port_std[port] == STD_SDH) begin
      ais  = server || ones || uneq || (tim && ca_enable[port]) || plm;
      rdi  = server || uneq || tim;
      erdi = {rdi, 2'b00};
    end else begin
      ais  = server || ones || plm || (tim && ca_enable[4+port]) || (uneq && ca_enable[8+port]);
      erdi = server ? 3'b101 : (uneq || tim) ? 3'b110 : plm ? 3'b010 : 3'b001;
      rdi  = erdi[2];
    end
    return {ais, rdi, erdi};
  endfunction

  // Server defects of a group, the part of its action that is signal fail
  function automatic logic group_server_of(input int head);
    logic ais_p;
    logic lop;
    logic ones;
    {ais_p, lop, ones} = model_ptr[head];
    return ais_p || lop || model_poh[head][3] || group_server[head] ||
        port_fail(lane_port_of(head % 16));
  endfunction

  function automatic logic [4:0] expected_ca(input int slot);
    return group_action(head_of(slot));
  endfunction

  function automatic logic [8:0] expected_flags(input int slot);
    logic [2:0] ptr;
    logic [6:0] poh;
    ptr = model_ptr[slot];
    poh = model_poh[slot];
    // AIS-P, LOP-P, UNEQ-P, PLM-P, TIM-P, VC-AIS, RDI-P, PDI-P, LOM from bit 0
    return {poh[6], poh[5], poh[4], poh[3], poh[2], poh[1], poh[0], ptr[1], ptr[2]};
  endfunction

  // Receive stream: free-running timing, quarters offset in 4 x 192 mode
  always @(posedge rx_clk) begin
    rx_cycle <= rx_cycle + 1;
    for (int q = 0; q < QUARTERS; q++) begin
      int position;
      position = (rx_cycle + 1 + (mode768 ? 0 : 11 * q)) % CYCLES_PER_FRAME;
      rx.qt[q].round <= round_t'(position % ROUNDS);
      rx.qt[q].col <= col_t'((position / ROUNDS) % COLS);
      rx.qt[q].row <= row_t'(position / CYCLES_PER_ROW);
      rx.qt[q].fs <= (position == 0);
    end
    for (int l = 0; l < LANES; l++) begin
      rx.data[l] <= byte_t'($urandom);
    end
    rx.spe  <= 16'($urandom);
    rx.j1   <= 16'($urandom);
    rx.v5   <= 16'($urandom);
    rx.poh  <= 16'($urandom);
    rx.hold <= hold;
  end

  // Transmit frame position for the snapshot, a short frame of nine rows
  always @(posedge tx_clk) begin
    int position;
    int word;
    tx_cycle <= tx_cycle + 1;
    position = tx_cycle % TX_FS_PERIOD;
    word = position % TX_ROW_PERIOD;
    tx_tt.tt.fs <= position == 0;
    tx_tt.tt.row <= row_t'(position / TX_ROW_PERIOD);
    tx_tt.tt.col <= col_t'(word / ROUNDS);
    tx_tt.tt.round <= round_t'(word % ROUNDS);
  end

  function automatic bit tx_row_start();
    return tx_tt.tt.col == '0 && tx_tt.tt.round == '0;
  endfunction

  // Drop bus check, one cycle after the stream
  logic [LANES*8-1:0] last_data;
  qtime_t [QUARTERS-1:0] last_qt;
  logic [LANES-1:0] last_spe;
  logic [LANES-1:0] last_j1;
  logic [LANES-1:0] last_v5;
  logic [QUARTERS-1:0] last_hold;
  bit last_checking;
  logic [LANES-1:0] last_lo_ais;

  always @(posedge rx_clk) begin
    if (last_checking && drop_checking) begin
      for (int l = 0; l < LANES; l++) begin
        int slot;
        int port;
        bit ais;
        bit quiet;
        slot  = 16 * int'(last_qt[l/4].round) + l;
        port  = lane_port_of(l);
        ais   = expected_ca(slot) [4] || model_ptr[slot][0] || last_lo_ais[l];
        quiet = last_hold[l/4] || port_lost(port);
        if (drop_ais[l] != ais)
          fail($sformatf("drop_ais lane %0d slot %0d is %0d", l, slot, drop_ais[l]));
        if (drop_data[8*l+:8] != (ais ? 8'hFF : last_data[8*l+:8]))
          fail($sformatf("drop_data lane %0d", l));
        if (drop_spe[l] != (last_spe[l] && !quiet) || drop_j1[l] != (last_j1[l] && !quiet) ||
            drop_v5[l] != (last_v5[l] && !quiet)) begin
          fail($sformatf("drop marks lane %0d", l));
        end
      end
      if (drop_tag != last_qt) fail("drop_tag");
    end
    last_checking <= rx_rst_n;
    last_data <= rx.data;
    last_qt <= rx.qt;
    last_spe <= rx.spe;
    last_j1 <= rx.j1;
    last_v5 <= rx.v5;
    last_hold <= rx.hold;
    last_lo_ais <= lo_ais;
  end

  // Check that a watched group switches its drop AIS once and stays there
  always @(posedge rx_clk) begin
    if (drop_watch_head >= 0 && last_checking) begin
      for (int l = 0; l < LANES; l++) begin
        int slot;
        slot = 16 * int'(last_qt[l/4].round) + l;
        if (head_of(slot) == drop_watch_head) begin
          if (drop_ais[l] == drop_watch_ais) begin
            drop_switched = 1'b1;
          end else if (drop_switched) begin
            fail($sformatf(
                 "drop split: slot %0d of head %0d went back to ais %0d",
                 slot,
                 drop_watch_head,
                 drop_ais[l]
                 ));
          end
        end
      end
    end
  end

  task automatic watch_drop(input int head, input logic ais);
    drop_switched   = 1'b0;
    drop_watch_ais  = ais;
    drop_watch_head = head;
  endtask

  // Selector snapshot expected from the model
  function automatic logic expected_sel_sf(input int slot);
    return group_server_of(head_of(slot)) || model_sf[head_of(slot)] ||
        model_line_sf[lane_port_of(slot%16)];
  endfunction

  function automatic logic expected_sel_sd(input int slot);
    return model_sd[head_of(slot)] || model_line_sd[lane_port_of(slot%16)];
  endfunction

  // SF and SD of aoh_bermon, driven on heads only as the unit does
  task automatic set_sfsd(input int head, input logic sf, input logic sd);
    @(posedge rx_clk);
    sfsd.sf[head%16][head/16] <= sf;
    sfsd.sd[head%16][head/16] <= sd;
    model_sf[head] = sf;
    model_sd[head] = sd;
  endtask

  task automatic set_line_sfsd(input int port, input logic sf, input logic sd);
    @(posedge rx_clk);
    sfsd.sf_line[port] <= sf;
    sfsd.sd_line[port] <= sd;
    model_line_sf[port] = sf;
    model_line_sd[port] = sd;
  endtask

  task automatic clear_sfsd();
    @(posedge rx_clk);
    sfsd.sf <= '0;
    sfsd.sd <= '0;
    sfsd.sf_line <= '0;
    sfsd.sd_line <= '0;
    model_sf = '0;
    model_sd = '0;
    model_line_sf = '0;
    model_line_sd = '0;
  endtask

  // Inputs of the receive tables
  task automatic send_ptr(input int slot, input logic [2:0] flags);
    @(posedge rx_clk);
    ptr_evt.valid <= '0;
    ptr_evt.valid[slot%16] <= 1'b1;
    ptr_evt.round[slot%16] <= round_t'(slot / 16);
    ptr_evt.evt[slot%16] <= '{
        ais: flags[2],
        lop: flags[1],
        ones: flags[0],
        inc: 1'b0,
        dec: 1'b0,
        ndf: 1'b0
    };
    model_ptr[slot] = flags;
    merge_groups();
    @(posedge rx_clk);
    ptr_evt.valid <= '0;
  endtask

  task automatic send_poh(input int slot, input logic [6:0] flags, input logic [3:0] b3);
    @(posedge rx_clk);
    poh_evt.valid <= '0;
    poh_evt.valid[slot%16] <= 1'b1;
    poh_evt.round[slot%16] <= round_t'(slot / 16);
    poh_evt.evt[slot%16] <= '{
        uneq: flags[0],
        plm: flags[1],
        pdi: flags[5],
        vc_ais: flags[3],
        tim: flags[2],
        rdi: flags[4],
        erdi: 3'b000,
        lom: flags[6],
        b3_errors: b3,
        rei: 4'd0
    };
    model_poh[slot] = flags;
    @(posedge rx_clk);
    poh_evt.valid <= '0;
  endtask

  task automatic set_port(input int port, input logic [5:0] flags);
    @(posedge rx_clk);
    line_st.sec[port]  <= '{los: flags[0], oof: flags[1], lof: flags[2], tim_s: flags[3]};
    line_st.line[port] <= '{ais_l: flags[4], rdi_l: flags[5]};
    model_port[port] = flags;
  endtask

  task automatic set_config(input bit randomize_map);
    drop_checking = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      port_std[p] = std_e'($urandom_range(1, 0));
    end
    ctype_map = '0;
    if (randomize_map) begin
      if (mode768 && $urandom_range(7, 0) == 0) begin
        ctype_map = {(LANES * STS3_PER_LANE) {CT_STS768C}};
      end else begin
        for (int q = 0; q < QUARTERS; q++) begin
          if ($urandom_range(4, 0) == 0) begin
            for (int i = 0; i < 4; i++) begin
              int lane;
              lane = mode768 ? q + 4 * i : 4 * q + i;
              ctype_map[lane] = {STS3_PER_LANE{CT_STS192C}};
            end
          end
        end
        for (int l = 0; l < LANES; l++) begin
          if (ctype_map[l][0] != CT_STS192C) begin
            if ($urandom_range(3, 0) == 0) begin
              ctype_map[l] = {STS3_PER_LANE{CT_STS48C}};
            end else begin
              for (int m = 0; m < 4; m++) begin
                if ($urandom_range(2, 0) == 0) begin
                  for (int k = 0; k < 4; k++) ctype_map[l][m+4*k] = CT_STS12C;
                end else begin
                  for (int k = 0; k < 4; k++) begin
                    ctype_map[l][m+4*k] = $urandom_range(1, 0) ? CT_STS3C : CT_STS1;
                  end
                end
              end
            end
          end
        end
      end
    end
    apply_config();
  endtask

  task automatic apply_config();
    merge_groups();
    @(posedge rx_clk);
    cfg_rx.std   <= port_std;
    cfg_rx.ctype <= ctype_map;
    cfg_rx.mode  <= line_mode_e'(mode768);
    @(posedge tx_clk);
    cfg_tx.std   <= port_std;
    cfg_tx.ctype <= ctype_map;
    cfg_tx.mode  <= line_mode_e'(mode768);
  endtask

  // Register access
  task automatic reg_access(input bit write, input logic [15:0] address, input logic [31:0] value,
                            output logic [31:0] result);
    int wait_cycles;
    @(posedge tx_clk);
    regs.req <= 1'b1;
    regs.we <= write;
    regs.addr <= address;
    regs.wdata <= value;
    @(posedge tx_clk);
    regs.req <= 1'b0;
    wait_cycles = 0;
    while (!regs.ack && wait_cycles < 64) begin
      @(posedge tx_clk);
      wait_cycles++;
    end
    if (!regs.ack) fail($sformatf("register %04h not answered", address));
    if (regs.err) fail($sformatf("register %04h answered an error", address));
    result = regs.rdata;
  endtask

  task automatic reg_write(input logic [15:0] address, input logic [31:0] value);
    logic [31:0] unused;
    reg_access(1'b1, address, value, unused);
  endtask

  task automatic reg_read(input logic [15:0] address, output logic [31:0] value);
    reg_access(1'b0, address, '0, value);
  endtask

  // Enable irq with the given masks, clear every slot and port event, and expect irq low
  task automatic arm_irq(input string where, input logic [31:0] slot_mask, input logic [31:0] port_mask);
    reg_write(16'h0000, 32'h1);
    reg_write(16'h0008, slot_mask);
    reg_write(16'h000C, port_mask);
    for (int s = 0; s < SLOTS; s++) reg_write(16'h2000 + 16'(4 * s), 32'h1FF);
    for (int p = 0; p < PORTS; p++) reg_write(16'h0050 + 16'(4 * p), 32'h7F);
    repeat (6) @(posedge tx_clk);
    if (irq) fail($sformatf("%s: irq with no event", where));
  endtask

  // Settling and the full comparison of the transmit tables
  task automatic settle();
    repeat (SETTLE_RX) @(posedge rx_clk);
    repeat (8) @(posedge tx_clk);
  endtask

  // Test plan cover points: the action of each defect row alone, per standard and option
  typedef enum int {
    CAUSE_PORT,
    CAUSE_TIM_S,
    CAUSE_SERVER,
    CAUSE_ONES,
    CAUSE_UNEQ,
    CAUSE_TIM_P,
    CAUSE_PLM,
    CAUSE_NO_ACTION,
    CAUSE_MIXED
  } action_cause_e;

  typedef enum int {
    OPT_NONE,
    OPT_SDH_TIM_S_OFF,
    OPT_SDH_TIM_S_ON,
    OPT_SDH_TIM_P_OFF,
    OPT_SDH_TIM_P_ON,
    OPT_SONET_TIM_P_OFF,
    OPT_SONET_TIM_P_ON,
    OPT_SONET_UNEQ_OFF,
    OPT_SONET_UNEQ_ON
  } action_option_e;

  covergroup cover_alarm with function sample (action_cause_e cause, std_e standard,
                                               action_option_e choice);
    cause_cp: coverpoint cause {
      bins port_failure = {CAUSE_PORT};
      bins tim_s = {CAUSE_TIM_S};
      bins server = {CAUSE_SERVER};
      bins all_ones = {CAUSE_ONES};
      bins uneq_p = {CAUSE_UNEQ};
      bins tim_p = {CAUSE_TIM_P};
      bins plm_p = {CAUSE_PLM};
      bins no_action = {CAUSE_NO_ACTION};
    }
    std_cp: coverpoint standard {bins sonet = {STD_SONET}; bins sdh = {STD_SDH};}
    consequent_action: cross cause_cp, std_cp;
    action_option: coverpoint choice {
      bins sdh_tim_s_off = {OPT_SDH_TIM_S_OFF};
      bins sdh_tim_s_on = {OPT_SDH_TIM_S_ON};
      bins sdh_tim_p_off = {OPT_SDH_TIM_P_OFF};
      bins sdh_tim_p_on = {OPT_SDH_TIM_P_ON};
      bins sonet_tim_p_off = {OPT_SONET_TIM_P_OFF};
      bins sonet_tim_p_on = {OPT_SONET_TIM_P_ON};
      bins sonet_uneq_off = {OPT_SONET_UNEQ_OFF};
      bins sonet_uneq_on = {OPT_SONET_UNEQ_ON};
    }
  endgroup

  cover_alarm cover_actions = new;

  // Sample the one defect row that decides a head's action, if only one applies
  function automatic void sample_action(input int head);
    int port;
    int causes;
    action_cause_e cause;
    action_option_e choice;
    bit sdh;
    logic [5:0] flags;
    port = lane_port_of(head % 16);
    flags = model_port[port];
    sdh = port_std[port] == STD_SDH;
    causes = 0;
    cause = CAUSE_NO_ACTION;
    choice = OPT_NONE;
    if (flags[0] || flags[2] || flags[4]) begin
      causes++;
      cause = CAUSE_PORT;
    end
    if (flags[3]) begin
      causes++;
      cause  = CAUSE_TIM_S;
      if (sdh) choice = ca_enable[12+port] ? OPT_SDH_TIM_S_ON : OPT_SDH_TIM_S_OFF;
    end
    if (model_ptr[head][2] || model_ptr[head][1] || model_poh[head][3] || group_server[head]) begin
      causes++;
      cause = CAUSE_SERVER;
    end
    if (model_ptr[head][0] || group_ones[head]) begin
      causes++;
      cause = CAUSE_ONES;
    end
    if (model_poh[head][0]) begin
      causes++;
      cause  = CAUSE_UNEQ;
      if (!sdh) choice = ca_enable[8+port] ? OPT_SONET_UNEQ_ON : OPT_SONET_UNEQ_OFF;
    end
    if (model_poh[head][2]) begin
      causes++;
      cause = CAUSE_TIM_P;
      if (sdh) choice = ca_enable[port] ? OPT_SDH_TIM_P_ON : OPT_SDH_TIM_P_OFF;
      else choice = ca_enable[4+port] ? OPT_SONET_TIM_P_ON : OPT_SONET_TIM_P_OFF;
    end
    if (model_poh[head][1]) begin
      causes++;
      cause = CAUSE_PLM;
    end
    if (causes > 1) cause = CAUSE_MIXED;
    if (causes == 0 && model_poh[head][6:4] == '0) return;
    if (causes > 1) choice = OPT_NONE;
    cover_actions.sample(cause, port_std[port], choice);
  endfunction

  task automatic compare_all(input string where);
    int mismatches;
    mismatches = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [4:0] expected;
      logic [4:0] actual;
      expected = expected_ca(s);
      actual   = ca.ca[s%16][s/16];
      if (actual == expected && head_of(s) == s) sample_action(s);
      if (actual != expected) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf(
               "%s: slot %0d head %0d ca %05b expected %05b", where, s, head_of(s), actual, expected
               ));
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (ca.rdi_l[p] != port_fail(p)) fail($sformatf("%s: rdi_l port %0d", where, p));
      if (ca.rx_lost[p]) fail($sformatf("%s: rx_lost port %0d", where, p));
    end
    if (mismatches > 4) fail($sformatf("%s: %0d slots differ", where, mismatches));
  endtask

  // Random defects
  task automatic random_defects(input int slots, input int port_chance);
    drop_checking = 1'b0;
    for (int i = 0; i < slots; i++) begin
      int slot;
      logic [2:0] ptr;
      logic [6:0] poh;
      slot = $urandom_range(SLOTS - 1, 0);
      ptr = '0;
      poh = '0;
      ptr[$urandom_range(2, 0)] = ($urandom_range(1, 0) == 1);
      poh[$urandom_range(6, 0)] = ($urandom_range(1, 0) == 1);
      if ($urandom_range(1, 0)) begin
        send_ptr(slot, ptr);
      end else begin
        send_poh(slot, poh, 4'd0);
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      logic [5:0] flags;
      flags = '0;
      if ($urandom_range(port_chance, 0) == 0) flags[$urandom_range(5, 0)] = 1'b1;
      set_port(p, flags);
    end
  endtask

  task automatic clear_defects();
    drop_checking = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      model_ptr[s] = '0;
      model_poh[s] = '0;
    end
    merge_groups();
    for (int r = 0; r < ROUNDS; r++) begin
      @(posedge rx_clk);
      ptr_evt.valid <= '1;
      poh_evt.valid <= '1;
      for (int l = 0; l < LANES; l++) begin
        ptr_evt.round[l] <= round_t'(r);
        poh_evt.round[l] <= round_t'(r);
        ptr_evt.evt[l]   <= '0;
        poh_evt.evt[l]   <= '0;
      end
    end
    @(posedge rx_clk);
    ptr_evt.valid <= '0;
    poh_evt.valid <= '0;
    for (int p = 0; p < PORTS; p++) set_port(p, '0);
  endtask

  // Tests
  task automatic test_matrix(input int rounds);
    for (int i = 0; i < rounds; i++) begin
      $display("matrix: round %0d of %0d", i + 1, rounds);
      set_config(1'b1);
      random_defects(120, 6);
      drop_checking = 1'b0;
      settle();
      drop_checking = 1'b1;
      compare_all("matrix");
      repeat (200) @(posedge rx_clk);
    end
  endtask

  task automatic test_heads();
    $display("heads: every group type and defect on its head");
    for (int std_index = 0; std_index < 2; std_index++) begin
      for (int kind = 0; kind < 7; kind++) begin
        set_config(1'b1);
        for (int p = 0; p < PORTS; p++) port_std[p] = std_e'(std_index);
        @(posedge rx_clk);
        cfg_rx.std <= port_std;
        @(posedge tx_clk);
        cfg_tx.std <= port_std;
        clear_defects();
        for (int l = 0; l < LANES; l++) begin
          for (int r = 0; r < 16; r++) begin
            int head;
            head = head_of(16 * r + l);
            if (kind < 3) begin
              send_ptr(head, 3'(1 << kind));
            end else begin
              send_poh(head, 7'(1 << (kind - 3)), 4'd0);
            end
          end
        end
        drop_checking = 1'b0;
        settle();
        drop_checking = 1'b1;
        compare_all($sformatf("heads std %0d defect %0d", std_index, kind));
      end
    end
  endtask

  task automatic test_latency(input int count);
    int worst;
    worst = 0;
    $display("latency: %0d declarations at random sweep phases", count);
    set_config(1'b0);
    clear_defects();
    settle();
    drop_checking = 1'b0;
    for (int i = 0; i < count; i++) begin
      int slot;
      longint start;
      longint elapsed;
      longint bound;
      bit port_case;
      slot = $urandom_range(SLOTS - 1, 0);
      port_case = ($urandom_range(3, 0) == 0);
      repeat ($urandom_range(110, 0)) @(posedge rx_clk);
      if (port_case) begin
        set_port(lane_port_of(slot % 16), 6'b010000);
      end else begin
        send_ptr(slot, 3'b100);
      end
      start = $time;
      bound = longint'(LATENCY_RX) * 2 * rx_half + longint'(LATENCY_TX) * 2 * tx_half;
      while (ca.ca[slot%16][slot/16].ais !== 1'b1 && ($time - start) < 2 * bound) begin
        @(posedge tx_clk);
      end
      elapsed = $time - start;
      if (elapsed > worst) worst = int'(elapsed);
      if (elapsed > bound)
        fail($sformatf("latency: slot %0d took %0d ps, bound %0d ps", slot, elapsed, bound));
      if (port_case) begin
        set_port(lane_port_of(slot % 16), 6'b000000);
      end else begin
        send_ptr(slot, 3'b000);
      end
      settle();
    end
    $display("latency: worst %0d ps", worst);
  endtask

  task automatic test_ones();
    $display("ones: all-ones pointer reaches the drop bus at once");
    set_config(1'b0);
    clear_defects();
    settle();
    drop_checking = 1'b0;
    for (int i = 0; i < 40; i++) begin
      int slot;
      int lane;
      int seen;
      slot = $urandom_range(SLOTS - 1, 0);
      lane = slot % 16;
      send_ptr(slot, 3'b001);
      @(posedge rx_clk);
      seen = 0;
      while (seen == 0) begin
        @(posedge rx_clk);
        if (16 * int'(last_qt[lane/4].round) + lane == slot) begin
          seen = 1;
          if (!drop_ais[lane] || drop_data[8*lane+:8] != 8'hFF) begin
            fail($sformatf("ones: slot %0d not all ones at its first byte", slot));
          end
        end
      end
      repeat ($urandom_range(60, 1)) @(posedge rx_clk);
    end
    settle();
    drop_checking = 1'b1;
    compare_all("ones");
    repeat (100) @(posedge rx_clk);
  endtask

  task automatic test_drop();
    $display("drop: hold and lost ports");
    set_config(1'b1);
    random_defects(60, 1);
    settle();
    drop_checking = 1'b1;
    for (int i = 0; i < 20; i++) begin
      hold = 4'($urandom);
      repeat ($urandom_range(200, 20)) @(posedge rx_clk);
    end
    hold = '0;
  endtask

  // REI sums: counts land well away from the takes of their slot, so each take sees a known sum
  task automatic test_rei(input int windows);
    $display("rei: %0d take windows", windows);
    set_config(1'b0);
    clear_defects();
    settle();
    rei_checking = 1'b1;
    for (int w = 0; w < windows; w++) begin
      while ((tx_cycle % TAKE_WINDOW) != 200) @(posedge tx_clk);
      for (int r = 0; r < ROUNDS; r++) begin
        @(posedge rx_clk);
        poh_evt.valid <= '0;
        for (int l = 0; l < LANES; l++) begin
          if ($urandom_range(3, 0) == 0) begin
            int count;
            count = $urandom_range(8, 0);
            poh_evt.valid[l] <= 1'b1;
            poh_evt.round[l] <= round_t'(r);
            poh_evt.evt[l]   <= '{b3_errors: 4'(count), default: '0};
            rei_p_pending[16*r+l] += count;
          end
        end
      end
      @(posedge rx_clk);
      poh_evt.valid <= '0;
      for (int p = 0; p < PORTS; p++) begin
        int count;
        count = ($urandom_range(5, 0) == 0) ? 65535 : $urandom_range(3000, 0);
        @(posedge rx_clk);
        line_st.count[p] <= '{valid: 1'b1, b2_errors: 16'(count), rei_l: 16'd0};
        rei_l_pending[p] += count;
        if (count == 65535) begin
          @(posedge rx_clk);
          line_st.count[p].b2_errors <= 16'd100;
          rei_l_pending[p] += 100;
        end
        @(posedge rx_clk);
        line_st.count[p].valid <= 1'b0;
      end
      if ((tx_cycle % TAKE_WINDOW) > 300) fail("rei: counts sent outside their window");
    end
    repeat (2 * TAKE_WINDOW) @(posedge tx_clk);
    rei_checking = 1'b0;
    $display("rei: %0d takes, %0d with a count", rei_p_takes, rei_p_nonzero);
    if (rei_p_nonzero == 0) fail("rei: no count was taken");
  endtask

  // REI-L clip values, one count a port in each window and every port taken once a window
  task automatic test_rei_l_clip();
    int values[$];
    if (mode768) begin
      values = '{336, 1144, 1537, 6143, 6144, 6145, 8191, 9000, 0};
    end else begin
      values = '{336, 1144, 255, 256, 1535, 1536, 1537, 3000, 9000, 0};
    end
    $display("rei_l_clip: %0d counts a port, clip at %0d", values.size(), mode768 ? 6144 : 1536);
    set_config(1'b0);
    clear_defects();
    settle();
    rei_l_every  = 1'b1;
    rei_l_takes  = 0;
    rei_l_wide   = 0;
    rei_checking = 1'b1;

    // Send one count a port in each window, rotated so every port sees every value
    for (int w = 0; w < values.size(); w++) begin
      while ((tx_cycle % TAKE_WINDOW) != 200) @(posedge tx_clk);
      for (int p = 0; p < PORTS; p++) begin
        int count;
        count = values[(w+p)%values.size()];
        @(posedge rx_clk);
        line_st.count[p] <= '{valid: 1'b1, b2_errors: 16'(count), rei_l: 16'd0};
        rei_l_pending[p] += count;
        @(posedge rx_clk);
        line_st.count[p].valid <= 1'b0;
      end
      $display("rei_l_clip: window %0d sent", w + 1);
      if ((tx_cycle % TAKE_WINDOW) > 300) fail("rei_l_clip: counts sent outside their window");
    end

    // Let the last window's takes land, then expect every count taken
    repeat (2 * TAKE_WINDOW) @(posedge tx_clk);
    rei_checking = 1'b0;
    rei_l_every  = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (rei_l_pending[p] != 0) begin
        fail($sformatf("rei_l_clip: port %0d has %0d not taken", p, rei_l_pending[p]));
      end
    end
    $display("rei_l_clip: %0d takes checked, %0d of them above 255", rei_l_takes, rei_l_wide);
    if (rei_l_takes < PORTS * values.size()) fail("rei_l_clip: takes missing");
  endtask

  // Takes of REI-P once per window for each slot, at random
  logic [LANES-1:0] take_p_last;
  round_t take_round_last;
  logic [PORTS-1:0] take_l_last;

  always @(posedge tx_clk) begin
    int window_cycle;
    window_cycle = tx_cycle % TAKE_WINDOW;
    ca.rei_p_round <= round_t'(window_cycle % ROUNDS);
    ca.rei_p_take  <= '0;
    ca.rei_l_take  <= '0;
    if (rei_checking && window_cycle < ROUNDS) begin
      ca.rei_p_take <= 16'($urandom);
    end
    if (rei_checking && window_cycle >= 420 && window_cycle < 420 + PORTS) begin
      ca.rei_l_take[window_cycle-420] <= rei_l_every || $urandom_range(1, 0);
    end
    if (rei_counting && window_cycle < ROUNDS) begin
      ca.rei_p_take <= '1;
    end
    if (rei_counting && window_cycle >= 420 && window_cycle < 420 + PORTS) begin
      ca.rei_l_take[window_cycle-420] <= 1'b1;
    end
  end

  always @(posedge tx_clk) begin
    logic [12:0] limit;
    limit = mode768 ? 13'd6144 : 13'd1536;
    for (int l = 0; l < LANES; l++) begin
      if (take_p_last[l] && rei_counting) begin
        rei_p_taken[16*int'(take_round_last)+l] += int'(ca.rei_p_count[l]);
      end else if (take_p_last[l]) begin
        int slot;
        int expected;
        slot = 16 * int'(take_round_last) + l;
        expected = (rei_p_pending[slot] > 8) ? 8 : rei_p_pending[slot];
        rei_p_takes++;
        if (expected != 0) rei_p_nonzero++;
        if (int'(ca.rei_p_count[l]) != expected) begin
          fail($sformatf("rei: slot %0d took %0d, expected %0d", slot, ca.rei_p_count[l], expected
               ));
        end
        rei_p_pending[slot] = 0;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      if (take_l_last[p] && rei_counting) begin
        rei_l_taken[p] += int'(ca.rei_l_count[p]);
      end else if (take_l_last[p]) begin
        int expected;
        expected = (rei_l_pending[p] > int'(limit)) ? int'(limit) : rei_l_pending[p];
        rei_l_takes++;
        if (expected > 255) rei_l_wide++;
        if (int'(ca.rei_l_count[p]) != expected) begin
          fail($sformatf("rei: port %0d took %0d, expected %0d", p, ca.rei_l_count[p], expected));
        end
        rei_l_pending[p] = 0;
      end
    end
    take_p_last <= ca.rei_p_take;
    take_round_last <= ca.rei_p_round;
    take_l_last <= ca.rei_l_take;
  end

  // REI counts at any point of the sweep and of the takes, each taken exactly once
  task automatic test_rei_offset(input int cycles);
    int gap[PORTS];
    int sent_p;
    int sent_l;
    int taken_p;
    int taken_l;
    int wrong;
    $display("rei_offset: counts at random cycles for %0d receive cycles, every slot taken",
             cycles);
    set_config(1'b0);
    clear_defects();
    settle();
    rei_counting = 1'b1;
    for (int p = 0; p < PORTS; p++) gap[p] = 0;
    for (int c = 0; c < cycles; c++) begin
      @(posedge rx_clk);
      poh_evt.valid <= '0;
      for (int l = 0; l < LANES; l++) begin
        if ($urandom_range(63, 0) == 0) begin
          int count;
          int round;
          count = $urandom_range(2, 1);
          round = $urandom_range(ROUNDS - 1, 0);
          poh_evt.valid[l] <= 1'b1;
          poh_evt.round[l] <= round_t'(round);
          poh_evt.evt[l]   <= '{b3_errors: 4'(count), default: '0};
          rei_p_pending[16*round+l] += count;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        line_st.count[p].valid <= 1'b0;
        if (gap[p] > 0) begin
          gap[p]--;
        end else if ($urandom_range(19, 0) == 0) begin
          int count;
          count = $urandom_range(40, 0);
          line_st.count[p] <= '{valid: 1'b1, b2_errors: 16'(count), rei_l: 16'd0};
          rei_l_pending[p] += count;
          gap[p] = 100;
        end
      end
      if (c % 2000 == 1999) $display("rei_offset: %0d receive cycles", c + 1);
    end
    @(posedge rx_clk);
    poh_evt.valid <= '0;
    for (int p = 0; p < PORTS; p++) line_st.count[p].valid <= 1'b0;

    // Drain the channel and the transmit sums
    repeat (3 * TAKE_WINDOW) @(posedge tx_clk);
    rei_counting = 1'b0;
    repeat (2) @(posedge tx_clk);
    sent_p  = 0;
    taken_p = 0;
    wrong   = 0;
    for (int s = 0; s < SLOTS; s++) begin
      sent_p += rei_p_pending[s];
      taken_p += rei_p_taken[s];
      if (rei_p_taken[s] != rei_p_pending[s]) begin
        wrong++;
        if (wrong <= 4) begin
          fail($sformatf(
               "rei_offset: slot %0d sent %0d, taken %0d", s, rei_p_pending[s], rei_p_taken[s]));
        end
      end
      rei_p_pending[s] = 0;
      rei_p_taken[s]   = 0;
    end
    sent_l  = 0;
    taken_l = 0;
    for (int p = 0; p < PORTS; p++) begin
      sent_l += rei_l_pending[p];
      taken_l += rei_l_taken[p];
      if (rei_l_taken[p] != rei_l_pending[p]) begin
        fail($sformatf(
             "rei_offset: port %0d sent %0d, taken %0d", p, rei_l_pending[p], rei_l_taken[p]));
      end
      rei_l_pending[p] = 0;
      rei_l_taken[p]   = 0;
    end
    $display("rei_offset: REI-P %0d sent, %0d taken, REI-L %0d sent, %0d taken", sent_p, taken_p,
             sent_l, taken_l);
    if (wrong > 4) fail($sformatf("rei_offset: %0d slots differ", wrong));
    if (sent_p == 0 || sent_l == 0) fail("rei_offset: no count was sent");
  endtask

  // Group actions from random defects at random points of the sweep, with no split
  task automatic test_group_ais(input int rounds);
    for (int i = 0; i < rounds; i++) begin
      $display("group_ais: round %0d of %0d", i + 1, rounds);
      set_config(1'b1);
      clear_defects();
      settle();
      group_checking = 1'b1;
      snapshot_checking = 1'b1;
      for (int n = 0; n < 40; n++) begin
        int kind;
        kind = $urandom_range(3, 0);
        if (kind == 0) begin
          send_poh(head_of($urandom_range(SLOTS - 1, 0)), 7'(1 << $urandom_range(3, 0)), 4'd0);
        end else if (kind == 1) begin
          set_port(mode768 ? 0 : $urandom_range(PORTS - 1, 0), $urandom_range(1, 0
                   ) ? 6'b010000 : 6'b000000);
        end else begin
          send_ptr($urandom_range(SLOTS - 1, 0), 3'(1 << $urandom_range(2, 0)));
        end
        repeat ($urandom_range(150, 0)) @(posedge rx_clk);
      end
      settle();
      drop_checking = 1'b1;
      compare_all("group_ais");
      group_checking = 1'b0;
      snapshot_checking = 1'b0;
    end
    $display("group_ais: %0d sweeps and %0d snapshots checked for splits", group_checks,
             snapshot_checks);
    if (group_checks == 0 || snapshot_checks == 0) fail("group_ais: nothing checked for splits");
  endtask

  task automatic test_events();
    logic [31:0] value;
    int slot;
    int port;
    $display("events: slot and port events, masks, summaries and irq");
    set_config(1'b0);
    clear_defects();
    settle();
    arm_irq("events", 32'h1FF, 32'h7F);

    for (int i = 0; i < 12; i++) begin
      logic [6:0] flags;
      slot  = $urandom_range(SLOTS - 1, 0);
      flags = 7'(1 << $urandom_range(6, 0));
      send_poh(slot, flags, 4'd0);
      settle();
      reg_read(16'h1000 + 16'(4 * slot), value);
      if (value[8:0] != expected_flags(slot))
        fail($sformatf("events: SLOT_STATE %0d is %03h", slot, value[8:0]));
      if (value[20:16] != {expected_ca(
              slot
          ) [2:0], expected_ca(
              slot
          ) [3], expected_ca(
              slot
          ) [4]}) begin
        fail($sformatf("events: SLOT_STATE %0d action %05b", slot, value[20:16]));
      end
      reg_read(16'h2000 + 16'(4 * slot), value);
      if (value[8:0] != expected_flags(slot))
        fail($sformatf("events: SLOT_EVENT %0d is %03h", slot, value[8:0]));
      reg_read(16'h0010, value);
      if (value[23:0] != 24'(1 << (slot / 32)))
        fail($sformatf("events: GROUP_SUMMARY %06h", value[23:0]));
      reg_read(16'h0004, value);
      if (value[3:0] != 4'(1 << lane_port_of(slot % 16)) || !value[8])
        fail($sformatf("events: IRQ_STATUS %03h", value));
      if (!irq) fail("events: no irq");

      $display("events: mask and clear slot %0d", slot);
      reg_write(16'h0008, 32'h0);
      repeat (6) @(posedge tx_clk);
      if (irq) fail("events: irq with the slot event masked");
      reg_write(16'h0008, 32'h1FF);
      reg_write(16'h2000 + 16'(4 * slot), 32'h1FF);
      repeat (6) @(posedge tx_clk);
      if (irq) fail("events: irq after clearing");
      send_poh(slot, 7'd0, 4'd0);
      settle();
      reg_write(16'h2000 + 16'(4 * slot), 32'h1FF);
    end

    for (int i = 0; i < 6; i++) begin
      logic [5:0] flags;
      port  = mode768 ? 0 : $urandom_range(PORTS - 1, 0);
      flags = 6'(1 << $urandom_range(5, 0));
      set_port(port, flags);
      settle();
      reg_read(16'h0040 + 16'(4 * port), value);
      if (value[5:0] != flags || value[16] != port_fail(port))
        fail($sformatf("events: PORT_STATE %0d is %05h", port, value));
      reg_read(16'h0050 + 16'(4 * port), value);
      if (value[6:0] != {1'b0, flags})
        fail($sformatf("events: PORT_EVENT %0d is %02h", port, value[6:0]));
      if (!irq) fail("events: no irq for a port event");
      set_port(port, '0);
      settle();
      for (int s = 0; s < SLOTS; s++) begin
        if (lane_port_of(s % 16) == port) reg_write(16'h2000 + 16'(4 * s), 32'h1FF);
      end
      reg_write(16'h0050 + 16'(4 * port), 32'h7F);
      repeat (6) @(posedge tx_clk);
      if (irq) fail("events: irq after clearing the port");
    end
  endtask

  // Check that every slot shows its head's action, and carries it in its record after a sweep
  always @(posedge tx_clk) begin
    if (group_checking) begin
      int split;
      split = 0;
      for (int s = 0; s < SLOTS; s++) begin
        int head;
        head = head_of(s);
        if (ca.ca[s%16][s/16] != ca.ca[head%16][head/16]) begin
          split++;
          if (split <= 4) begin
            fail($sformatf(
                 "group split: slot %0d ca %05b, head %0d ca %05b",
                 s,
                 ca.ca[s%16][s/16],
                 head,
                 ca.ca[head%16][head/16]
                 ));
          end
        end
        if (sweep_end && u_dut.ca_slot.ca[s%16][s/16] != u_dut.ca_slot.ca[head%16][head/16]) begin
          split++;
          if (split <= 4) fail($sformatf("record split: slot %0d, head %0d", s, head));
        end
      end
      if (sweep_end) group_checks++;
    end
    sweep_end <= u_dut.u_tx.record_valid && u_dut.u_tx.record.index == 6'(LAST_RECORD);
  end

  // Check that the snapshot latched at a frame start never splits a group

  always @(posedge tx_clk) begin
    if (snapshot_checking && frame_start_last) begin
      int split;
      split = 0;
      for (int s = 0; s < SLOTS; s++) begin
        int head;
        head = head_of(s);
        if (u_dut.u_tx.snapshot[s/16][s%16] != u_dut.u_tx.snapshot[head/16][head%16]) begin
          split++;
          if (split <= 4) fail($sformatf("snapshot split: slot %0d, head %0d", s, head));
        end
      end
      snapshot_checks++;
    end
    frame_start_last <= tx_tt.tt.fs;
  end

  // Wait until every slot of a group shows the AIS action given, and check the time taken
  task automatic wait_group(input string where, input int head, input logic ais,
                            input longint start);
    longint bound;
    longint elapsed;
    bit done;
    bound = longint'(LATENCY_RX) * 2 * rx_half + longint'(LATENCY_TX) * 2 * tx_half;
    done  = 1'b0;
    while (!done && ($time - start) < 2 * bound) begin
      @(posedge tx_clk);
      done = 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        if (head_of(s) == head && ca.ca[s%16][s/16].ais !== ais) done = 1'b0;
      end
    end
    elapsed = $time - start;
    if (elapsed > group_worst) group_worst = elapsed;
    if (!done) begin
      fail($sformatf("%s: group of head %0d never reached ais %0d", where, head, ais));
    end else if (elapsed > bound) begin
      fail($sformatf("%s: group of head %0d took %0d ps, bound %0d ps", where, head, elapsed, bound
           ));
    end
  endtask

  // LOP-C and AIS-C of a member act on its whole group
  task automatic test_member_lopc(input int count);
    ctype_e kinds[$];
    kinds = '{CT_STS3C, CT_STS12C, CT_STS48C, CT_STS192C};
    if (mode768) kinds.push_back(CT_STS768C);
    group_worst = 0;
    foreach (kinds[k]) begin
      for (int std_index = 0; std_index < 2; std_index++) begin
        $display("member_lopc: %s groups on %s ports", kinds[k].name(),
                 std_index ? "SDH" : "SONET");
        drop_checking = 1'b0;
        group_checking = 1'b0;
        ctype_map = {(LANES * STS3_PER_LANE) {kinds[k]}};
        for (int p = 0; p < PORTS; p++) port_std[p] = std_e'(std_index);
        apply_config();
        clear_defects();
        settle();
        group_checking = 1'b1;
        drop_checking  = 1'b1;
        for (int i = 0; i < count; i++) begin
          int member;
          int head;
          logic [2:0] flags;
          longint start;
          member = $urandom_range(SLOTS - 1, 0);
          while (head_of(member) == member) member = $urandom_range(SLOTS - 1, 0);
          head = head_of(member);
          flags = $urandom_range(1, 0) ? 3'b100 : 3'b010;
          drop_checking = 1'b0;
          repeat ($urandom_range(110, 0)) @(posedge rx_clk);
          watch_drop(head, 1'b1);
          send_ptr(member, flags);
          start = $time;
          wait_group("member_lopc set", head, 1'b1, start);
          settle();
          drop_watch_head = -1;
          drop_checking   = 1'b1;
          compare_all($sformatf(
                      "member_lopc: member %0d of head %0d in %s",
                      member,
                      head,
                      flags[2] ? "AIS-C" : "LOP-C"
                      ));
          drop_checking = 1'b0;
          repeat ($urandom_range(110, 0)) @(posedge rx_clk);
          watch_drop(head, 1'b0);
          send_ptr(member, 3'b000);
          start = $time;
          wait_group("member_lopc clear", head, 1'b0, start);
          settle();
          drop_watch_head = -1;
          drop_checking   = 1'b1;
          compare_all($sformatf("member_lopc: member %0d cleared", member));
        end

        // Fail and restore a port at random points of the sweep
        for (int i = 0; i < 4; i++) begin
          int port;
          int head;
          longint start;
          port = mode768 ? 0 : $urandom_range(PORTS - 1, 0);
          head = head_of(16 * $urandom_range(ROUNDS - 1, 0) + 4 * port + $urandom_range(3, 0));
          drop_checking = 1'b0;
          repeat ($urandom_range(110, 0)) @(posedge rx_clk);
          set_port(port, 6'b010000);
          start = $time;
          wait_group("member_lopc port failure", head, 1'b1, start);
          repeat ($urandom_range(110, 0)) @(posedge rx_clk);
          set_port(port, 6'b000000);
          start = $time;
          wait_group("member_lopc port restored", head, 1'b0, start);
          settle();
          drop_checking = 1'b1;
          compare_all("member_lopc: port failure");
        end
        group_checking = 1'b0;
      end
    end
    $display("member_lopc: worst group latency %0d ps, %0d sweeps checked for splits", group_worst,
             group_checks);
    if (group_checks == 0) fail("member_lopc: no sweep was checked for group splits");
  endtask

  // Declarations at every cycle of the 104-cycle sweep, on random groups
  task automatic test_latency_sweep();
    int phases;
    phases = 2 * (ROUNDS + PORTS);
    group_worst = 0;
    $display("latency_sweep: %0d declarations, one at each cycle of the sweep", phases);
    set_config(1'b1);
    clear_defects();
    settle();
    group_checking = 1'b1;
    for (int k = 0; k < phases; k++) begin
      int slot;
      int head;
      longint start;
      slot = $urandom_range(SLOTS - 1, 0);
      head = head_of(slot);
      while ((rx_cycle % phases) != k) @(posedge rx_clk);
      send_ptr(slot, $urandom_range(1, 0) ? 3'b100 : 3'b010);
      start = $time;
      wait_group("latency_sweep set", head, 1'b1, start);
      send_ptr(slot, 3'b000);
      start = $time;
      wait_group("latency_sweep clear", head, 1'b0, start);
      if (k % 26 == 25) $display("latency_sweep: %0d of %0d", k + 1, phases);
    end
    group_checking = 1'b0;
    $display("latency_sweep: worst %0d ps", group_worst);
    settle();
    drop_checking = 1'b1;
    compare_all("latency_sweep");
  endtask

  // Path defects on 96 random heads and TIM-S on random ports, whose actions depend on
  // CA_ENABLE, then every slot's action compared
  task automatic ca_enable_defects(input string where);
    for (int n = 0; n < 96; n++) begin
      int head;
      logic [6:0] flags;
      head  = head_of($urandom_range(SLOTS - 1, 0));
      flags = 7'(1 << $urandom_range(3, 0));
      if ($urandom_range(3, 0) == 0) flags = 7'b0000101;
      send_poh(head, flags, 4'd0);
    end
    for (int p = 0; p < PORTS; p++) begin
      if ($urandom_range(2, 0) == 0) set_port(p, 6'b001000);
    end
    settle();
    drop_checking = 1'b1;
    compare_all(where);
  endtask

  // Optional actions of CA_ENABLE against random path defects on heads
  task automatic test_ca_enable(input int rounds);
    logic [31:0] value;
    $display("ca_enable: reset value and reserved bits");
    reg_read(16'h0018, value);
    if (value != 32'h0000_F00F) fail($sformatf("ca_enable: reset value %08h", value));
    reg_write(16'h0018, 32'hFFFF_FFFF);
    reg_read(16'h0018, value);
    if (value != 32'h0000_FFFF) fail($sformatf("ca_enable: all ones read back as %08h", value));
    ca_enable = 16'hFFFF;
    for (int i = 0; i < rounds; i++) begin
      drop_checking = 1'b0;
      ca_enable = 16'($urandom);
      $display("ca_enable: round %0d of %0d with CA_ENABLE %04h", i + 1, rounds, ca_enable);
      reg_write(16'h0018, 32'(ca_enable));
      set_config(1'b1);
      clear_defects();
      ca_enable_defects("ca_enable");

      // Check that TIM-S gives SF exactly where it fails the port
      compare_snapshot("ca_enable");
    end
  endtask

  task automatic test_snapshot();
    logic [31:0] value;
    $display("snapshot: latched at the transmit frame start");
    set_config(1'b1);
    random_defects(200, 8);
    settle();
    drop_checking = 1'b1;
    while (!tx_tt.tt.fs) @(posedge tx_clk);
    repeat (4) @(posedge tx_clk);
    for (int w = 0; w < 24; w++) begin
      logic [31:0] expected;
      for (int b = 0; b < 32; b++) expected[b] = expected_ca(32 * w + b) [4];
      reg_read(16'h0100 + 16'(4 * w), value);
      if (value != expected)
        fail($sformatf("snapshot word %0d %08h expected %08h", w, value, expected));
    end
  endtask

  // Compare the selector snapshot after the next transmit frame start
  task automatic compare_snapshot(input string where);
    int mismatches;
    logic [31:0] value;
    mismatches = 0;
    @(posedge tx_clk);
    while (!tx_tt.tt.fs) @(posedge tx_clk);
    repeat (2) @(posedge tx_clk);
    for (int s = 0; s < SLOTS; s++) begin
      if (ca.sel_sf[s%16][s/16] !== expected_sel_sf(
              s
          ) || ca.sel_sd[s%16][s/16] !== expected_sel_sd(
              s
          )) begin
        mismatches++;
        if (mismatches <= 4) begin
          fail($sformatf(
               "%s: slot %0d head %0d sel sf %0d sd %0d expected %0d %0d",
               where,
               s,
               head_of(
                   s
               ),
               ca.sel_sf[s%16][s/16],
               ca.sel_sd[s%16][s/16],
               expected_sel_sf(
                   s
               ),
               expected_sel_sd(
                   s
               )
               ));
        end
      end
    end
    if (mismatches > 4) fail($sformatf("%s: %0d slots differ", where, mismatches));
    for (int w = 0; w < 24; w++) begin
      logic [31:0] expected_sf;
      logic [31:0] expected_sd;
      for (int b = 0; b < 32; b++) begin
        expected_sf[b] = expected_sel_sf(32 * w + b);
        expected_sd[b] = expected_sel_sd(32 * w + b);
      end
      reg_read(16'h0180 + 16'(4 * w), value);
      if (value != expected_sf)
        fail($sformatf("%s: SEL_SF[%0d] %08h expected %08h", where, w, value, expected_sf));
      reg_read(16'h0200 + 16'(4 * w), value);
      if (value != expected_sd)
        fail($sformatf("%s: SEL_SD[%0d] %08h expected %08h", where, w, value, expected_sd));
    end
  endtask

  // All-ones pointers force AIS at once but give SF only once AIS-P is declared
  task automatic test_sel_ones(input int rounds);
    logic [31:0] value;
    $display("sel_ones: all-ones pointer against declared AIS-P in the selector snapshot");
    set_config(1'b0);
    clear_defects();
    clear_sfsd();
    settle();
    for (int i = 0; i < rounds; i++) begin
      int slot;
      slot = $urandom_range(SLOTS - 1, 0);

      // Send an all-ones pointer and expect AIS without SF
      send_ptr(slot, 3'b001);
      settle();
      compare_snapshot("sel_ones all ones");
      reg_read(16'h0180 + 16'(4 * (slot / 32)), value);
      if (value[slot%32]) fail($sformatf("sel_ones: SEL_SF of slot %0d set by an all-ones pointer", slot));
      reg_read(16'h0100 + 16'(4 * (slot / 32)), value);
      if (!value[slot%32]) fail($sformatf("sel_ones: SNAPSHOT of slot %0d without AIS", slot));

      // Declare AIS-P and expect SF
      send_ptr(slot, 3'b101);
      settle();
      compare_snapshot("sel_ones AIS-P");
      reg_read(16'h0180 + 16'(4 * (slot / 32)), value);
      if (!value[slot%32]) fail($sformatf("sel_ones: SEL_SF of slot %0d clear under AIS-P", slot));

      // Clear the pointer
      send_ptr(slot, 3'b000);
      settle();
    end
    compare_snapshot("sel_ones");
  endtask

  // SF and SD of heads and ports through the status channel
  task automatic test_sfsd(input int rounds);
    logic [31:0] value;
    for (int i = 0; i < rounds; i++) begin
      $display("sfsd: round %0d of %0d", i + 1, rounds);
      set_config(1'b1);
      clear_defects();
      clear_sfsd();
      for (int n = 0; n < 60; n++) begin
        int head;
        head = head_of($urandom_range(SLOTS - 1, 0));
        set_sfsd(head, $urandom_range(2, 0) == 0, $urandom_range(2, 0) == 0);
      end
      for (int n = 0; n < 12; n++) begin
        send_ptr(head_of($urandom_range(SLOTS - 1, 0)), $urandom_range(1, 0) ? 3'b100 : 3'b010);
      end
      for (int p = 0; p < PORTS; p++) begin
        set_line_sfsd(p, $urandom_range(3, 0) == 0, $urandom_range(3, 0) == 0);
        if ($urandom_range(4, 0) == 0) set_port(p, 6'b010000);
      end
      settle();
      drop_checking = 1'b1;
      compare_all("sfsd");
      compare_snapshot("sfsd");
      for (int n = 0; n < 24; n++) begin
        int slot;
        slot = $urandom_range(SLOTS - 1, 0);
        reg_read(16'h1000 + 16'(4 * slot), value);
        if (value[22:21] != {model_sd[head_of(slot)], model_sf[head_of(slot)]})
          fail($sformatf("sfsd: SLOT_STATE[%0d] SF and SD %02b", slot, value[22:21]));
      end
      for (int p = 0; p < PORTS; p++) begin
        reg_read(16'h0040 + 16'(4 * p), value);
        if (value[18:17] != {model_line_sd[p], model_line_sf[p]})
          fail($sformatf("sfsd: PORT_STATE[%0d] SF and SD %02b", p, value[18:17]));
      end
    end
  endtask

  // Time from a declaration to the staging set, for every kind of declaration
  task automatic test_sel_latency(input int count);
    longint worst;
    longint bound;
    worst = 0;
    bound = longint'(SEL_LATENCY_RX) * 2 * rx_half + longint'(SEL_LATENCY_TX) * 2 * tx_half;
    $display("sel_latency: %0d declarations at random sweep phases, bound %0d ps", count, bound);
    set_config(1'b1);
    clear_defects();
    clear_sfsd();
    settle();
    drop_checking = 1'b0;
    for (int i = 0; i < count; i++) begin
      int slot;
      int head;
      int kind;
      longint start;
      longint elapsed;
      slot = $urandom_range(SLOTS - 1, 0);
      head = head_of(slot);
      kind = $urandom_range(4, 0);
      repeat ($urandom_range(2 * (ROUNDS + PORTS), 0)) @(posedge rx_clk);
      unique case (kind)
        0: set_sfsd(head, 1'b1, 1'b0);
        1: set_sfsd(head, 1'b0, 1'b1);
        2: set_line_sfsd(lane_port_of(slot % 16), $urandom_range(1, 0), 1'b1);
        3: send_ptr(head, 3'b010);
        default: set_port(lane_port_of(slot % 16), 6'b000100);
      endcase
      start = $time;
      while (!(u_dut.u_tx.staging_sf[slot/16][slot%16] === expected_sel_sf(
          slot
      ) && u_dut.u_tx.staging_sd[slot/16][slot%16] === expected_sel_sd(
          slot
      )) && ($time - start) < 2 * bound) begin
        @(posedge tx_clk);
      end
      elapsed = $time - start;
      if (elapsed > worst) worst = elapsed;
      if (elapsed > bound)
        fail($sformatf(
             "sel_latency: kind %0d slot %0d took %0d ps, bound %0d ps", kind, slot, elapsed, bound
             ));
      unique case (kind)
        0, 1: set_sfsd(head, 1'b0, 1'b0);
        2: set_line_sfsd(lane_port_of(slot % 16), 1'b0, 1'b0);
        3: send_ptr(head, 3'b000);
        default: set_port(lane_port_of(slot % 16), 6'b000000);
      endcase
      settle();
      repeat (2 * (ROUNDS + PORTS) + 4) @(posedge rx_clk);
      if ((i + 1) % 20 == 0) $display("sel_latency: %0d of %0d, worst %0d ps", i + 1, count, worst);
    end
    $display("sel_latency: worst %0d ps of %0d ps", worst, bound);
    compare_snapshot("sel_latency");
  endtask

  // SF latched at the next transmit row start, the AIS action of the same sweep at the frame start
  task automatic test_sel_row(input int count);
    int inside_frame;
    int worst;
    inside_frame = 0;
    worst = 0;
    $display("sel_row: %0d declarations of AIS-P against the transmit row starts", count);
    set_config(1'b0);
    clear_defects();
    clear_sfsd();
    settle();
    for (int i = 0; i < count; i++) begin
      int slot;
      int waited;
      bit at_frame;
      slot = $urandom_range(SLOTS - 1, 0);
      repeat ($urandom_range(TX_FS_PERIOD, 1)) @(posedge tx_clk);
      send_ptr(slot, 3'b100);

      // Wait for the staging set, then for the row start that takes it
      waited = 0;
      @(negedge tx_clk);
      while (u_dut.u_tx.staging_sf[slot/16][slot%16] !== 1'b1 && waited < TX_FS_PERIOD) begin
        @(negedge tx_clk);
        waited++;
      end
      if (waited >= TX_FS_PERIOD) fail($sformatf("sel_row: SF of slot %0d never staged", slot));
      waited = 0;
      while (!tx_row_start()) begin
        if (ca.sel_sf[slot%16][slot/16] !== 1'b0)
          fail($sformatf("sel_row: SF of slot %0d latched before the row start", slot));
        @(negedge tx_clk);
        waited++;
      end
      if (waited > worst) worst = waited;
      at_frame = tx_tt.tt.fs;
      @(negedge tx_clk);
      if (ca.sel_sf[slot%16][slot/16] !== 1'b1)
        fail($sformatf("sel_row: SF of slot %0d not latched at row %0d", slot, tx_tt.tt.row));

      // Keep the AIS action of the snapshot until the frame start
      if (!at_frame) begin
        inside_frame++;
        if (u_dut.u_tx.snapshot[slot/16][slot%16] !== 1'b0)
          fail($sformatf("sel_row: AIS snapshot of slot %0d latched at a row start", slot));
        while (!tx_tt.tt.fs) @(negedge tx_clk);
        @(negedge tx_clk);
      end
      if (u_dut.u_tx.snapshot[slot/16][slot%16] !== expected_ca(slot) [4])
        fail($sformatf("sel_row: AIS snapshot of slot %0d not latched at the frame start", slot));

      send_ptr(slot, 3'b000);
      settle();
      compare_snapshot("sel_row");
    end
    $display("sel_row: %0d latched inside the frame, worst %0d cycles from staging to row start",
             inside_frame, worst);
    if (inside_frame == 0) fail("sel_row: no declaration was latched inside a frame");
    if (worst >= TX_ROW_PERIOD) fail($sformatf("sel_row: waited %0d cycles for a row start", worst));
  endtask

  task automatic test_rx_reset(input int length);
    logic [31:0] value;
    int guard;
    $display("rx_reset: %0d-cycle receive reset under traffic", length);
    set_config(1'b1);
    random_defects(100, 8);
    settle();
    compare_all("before receive reset");
    drop_checking = 1'b0;
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (length) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      model_ptr[s] = PTR_AFTER_RESET;
      model_poh[s] = '0;
    end
    merge_groups();
    repeat (8) @(posedge tx_clk);
    if (!(&ca.rx_lost) || !(&ca.rdi_l)) fail("rx_reset: ports not lost");
    reg_read(16'h0014, value);
    if (!value[0]) fail("rx_reset: STATUS.RX_LOST clear");
    guard = 0;
    while (ca.rx_lost[0] && guard < 2000) begin
      @(posedge tx_clk);
      guard++;
    end
    if (ca.rx_lost[0]) fail("rx_reset: rx_lost stuck");
    @(posedge tx_clk);
    while (!tx_tt.tt.fs) @(posedge tx_clk);
    repeat (2) @(posedge tx_clk);
    if (!(&ca.sel_sf)) fail("rx_reset: selector snapshot without SF on every slot after the reset");
    drop_checking = 1'b1;
    settle();
    compare_all("after receive reset");
  endtask

  task automatic test_tx_reset(input int length);
    logic [31:0] value;
    int guard;
    $display("tx_reset: %0d-cycle transmit reset under traffic", length);
    set_config(1'b1);
    random_defects(100, 8);
    settle();
    reg_write(16'h0008, 32'h1FF);
    reg_write(16'h0000, 32'h1);
    @(posedge tx_clk);
    tx_rst_n <= 1'b0;
    regs.req <= 1'b0;
    repeat (length) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    ca_enable = 16'hF00F;
    reg_read(16'h0008, value);
    if (value != 0) fail("tx_reset: SLOT_MASK not back at 0");
    reg_read(16'h2000 + 16'(4 * $urandom_range(SLOTS - 1, 0)), value);
    if (value != 0) fail("tx_reset: slot event survived the reset");
    if (irq) fail("tx_reset: irq after reset");
    guard = 0;
    while (ca.rx_lost[0] && guard < 2000) begin
      @(posedge tx_clk);
      guard++;
    end
    settle();
    compare_all("after transmit reset");
  endtask

  // Control registers read back as written however often they are read, and keep acting
  task automatic test_ctrl_regs(input int rounds);
    logic [15:0] ctrl_addr [4];
    logic [31:0] ctrl_mask [4];
    logic [31:0] ctrl_value[4];
    logic [31:0] value;
    int slot;
    int order;
    ctrl_addr = '{16'h0000, 16'h0008, 16'h000C, 16'h0018};
    ctrl_mask = '{32'h0000_0001, 32'h0000_01FF, 32'h0000_007F, 32'h0000_FFFF};
    for (int i = 0; i < rounds; i++) begin
      $display("ctrl_regs: round %0d of %0d, repeated reads of the control registers", i + 1, rounds);
      set_config(1'b1);
      clear_defects();
      settle();
      for (int r = 0; r < 4; r++) begin
        logic [31:0] written;
        written = $urandom;
        if (r < 3) written[0] = 1'b1;
        ctrl_value[r] = written & ctrl_mask[r];
        reg_write(ctrl_addr[r], written);
      end
      ca_enable = 16'(ctrl_value[3]);

      // Each register twice in a row, then in a random order between other accesses,
      // ending on CA_ENABLE so that its actions are judged after a read
      for (int k = 0; k < 24; k++) begin
        order = (k < 8) ? k / 2 : (k == 23) ? 3 : $urandom_range(3, 0);
        reg_read(ctrl_addr[order], value);
        if (value != ctrl_value[order])
          fail($sformatf("ctrl_regs: read %0d of %04h gave %08h, written %08h", k, ctrl_addr[order], value,
                         ctrl_value[order]));
        unique case ($urandom_range(3, 0))
          0: reg_read(16'h0004, value);
          1: reg_read(16'h1000 + 16'(4 * $urandom_range(SLOTS - 1, 0)), value);
          2: reg_write(16'h2000 + 16'(4 * $urandom_range(SLOTS - 1, 0)), 32'h0);
          default: ;
        endcase
      end

      // The actions of the read CA_ENABLE against path and section defects
      ca_enable_defects("ctrl_regs");
      drop_checking = 1'b0;
    end

    // irq from one masked slot event, kept over reads of IRQ_CTRL and SLOT_MASK
    $display("ctrl_regs: irq over reads of IRQ_CTRL and SLOT_MASK");
    set_config(1'b0);
    clear_defects();
    settle();
    arm_irq("ctrl_regs", 32'h1FF, 32'h0);
    slot = $urandom_range(SLOTS - 1, 0);
    send_poh(slot, 7'b0000010, 4'd0);
    settle();
    if (!irq) fail($sformatf("ctrl_regs: no irq for the event of slot %0d", slot));
    for (int k = 0; k < 6; k++) begin
      reg_read((k % 2 == 0) ? 16'h0000 : 16'h0008, value);
      repeat (6) @(posedge tx_clk);
      if (!irq) fail($sformatf("ctrl_regs: irq low after read %0d of %s", k, (k % 2 == 0) ? "IRQ_CTRL" : "SLOT_MASK"));
    end
    reg_write(16'h0000, 32'h0);
    reg_read(16'h0000, value);
    reg_read(16'h0000, value);
    repeat (6) @(posedge tx_clk);
    if (irq || value != 0) fail("ctrl_regs: irq or IRQ_CTRL set after EN was cleared");
    send_poh(slot, 7'd0, 4'd0);
    settle();
  endtask

`include "vt_tests.svh"

  // Watchdog
  int watchdog_limit;

  always @(posedge rx_clk) begin
    if (rx_cycle > watchdog_limit) begin
      $error("watchdog: test %s did not finish in %0d cycles", test, watchdog_limit);
      $display("TEST %s FAIL", test);
      $finish;
    end
  end

  initial begin
    int seed;
    int ppm;
    if (!$value$plusargs("test=%s", test)) test = "matrix";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mode768 = $test$plusargs("mode768");
    ppm = $urandom_range(8, 0) - 4;
    rx_half = 1607 + ppm;
    rx_phase = $urandom_range(3000, 1);
    watchdog_limit = 600000;
    errors = 0;
    tx_cycle = 0;
    rx_cycle = 0;
    hold = '0;
    rei_checking = 1'b0;
    rei_l_every = 1'b0;
    rei_counting = 1'b0;
    drop_checking = 1'b0;
    last_checking = 1'b0;
    rei_p_takes = 0;
    rei_p_nonzero = 0;
    take_p_last = '0;
    take_l_last = '0;
    for (int s = 0; s < SLOTS; s++) rei_p_pending[s] = 0;
    for (int p = 0; p < PORTS; p++) rei_l_pending[p] = 0;
    for (int s = 0; s < SLOTS; s++) rei_p_taken[s] = 0;
    for (int p = 0; p < PORTS; p++) rei_l_taken[p] = 0;
    model_ptr = {SLOTS{PTR_AFTER_RESET}};
    model_poh = '0;
    model_port = '0;
    for (int v = 0; v < VTS; v++) begin
      model_vt_flags[v] = 9'h002;
      model_vt_ca[v] = VT_SERVER;
    end
    model_sf = '0;
    model_sd = '0;
    model_line_sf = '0;
    model_line_sd = '0;
    sfsd.sf = '0;
    sfsd.sd = '0;
    sfsd.sf_line = '0;
    sfsd.sd_line = '0;
    group_server = '0;
    group_ones = '0;
    ca_enable = 16'hF00F;
    group_checking = 1'b0;
    group_checks = 0;
    sweep_end = 1'b0;
    snapshot_checking = 1'b0;
    snapshot_checks = 0;
    frame_start_last = 1'b0;
    drop_watch_head = -1;
    drop_watch_ais = 1'b0;
    drop_switched = 1'b0;
    port_std = '0;
    ctype_map = '0;
    ptr_evt.valid = '0;
    poh_evt.valid = '0;
    line_st.sec = '0;
    line_st.line = '0;
    line_st.count = '0;
    line_st.b1_valid = '0;
    line_st.b1_errors = '0;
    for (int p = 0; p < PORTS; p++) line_st.pass[p] = 24'(p * 3 + 1);
    cfg_rx.mode = line_mode_e'(mode768);
    cfg_rx.std = '0;
    cfg_rx.vote_8of10 = '0;
    cfg_rx.ctype = '0;
    cfg_rx.restart = '0;
    cfg_tx.mode = line_mode_e'(mode768);
    cfg_tx.std = '0;
    cfg_tx.vote_8of10 = '0;
    cfg_tx.ctype = '0;
    cfg_tx.restart = '0;
    tx_tt.tt = '0;
    tx_tt.data = '0;
    tx_tt.mark = '0;
    tx_tt.spe = '0;
    tx_tt.j1 = '0;
    tx_tt.ais = '0;
    tx_tt.src_change = '0;
    ca.rei_p_take = '0;
    ca.rei_p_round = '0;
    ca.rei_l_take = '0;
    vt_evt.valid = 1'b0;
    vt_evt.vt = '0;
    vt_evt.evt = '0;
    vt_evt.sdh = 1'b0;
    vt_ca.req = 1'b0;
    vt_ca.vt = '0;
    vt_ca.take = 1'b0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    tx_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    $display("TEST %s seed %0d rx half period %0d ps mode %s", test, seed, rx_half,
             mode768 ? "1x768" : "4x192");
    repeat (10) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    settle();

    unique case (test)
      "matrix": test_matrix(6);
      "heads": test_heads();
      "latency": test_latency(40);
      "ones": test_ones();
      "drop": test_drop();
      "rei": test_rei(12);
      "rei_l_clip": test_rei_l_clip();
      "events": test_events();
      "snapshot": test_snapshot();
      "member_lopc": test_member_lopc(6);
      "ca_enable": test_ca_enable(8);
      "ctrl_regs": test_ctrl_regs(3);
      "group_ais": test_group_ais(6);
      "latency_sweep": test_latency_sweep();
      "sfsd": test_sfsd(6);
      "sel_ones": test_sel_ones(4);
      "sel_latency": test_sel_latency(120);
      "sel_row": test_sel_row(24);
      "rei_offset": test_rei_offset(12000);
      "rx_reset": begin
        test_rx_reset(40);
        test_rx_reset(1);
      end
      "tx_reset": begin
        test_tx_reset(40);
        test_tx_reset(1);
      end
      "vt_state": begin
        wait_vt_cycle();
        test_vt_state(3);
      end
      "vt_latency": begin
        wait_vt_cycle();
        test_vt_latency(12);
      end
      "vt_rei": begin
        wait_vt_cycle();
        test_vt_rei(3);
        test_vt_rei_sat();
      end
      "vt_events": begin
        wait_vt_cycle();
        test_vt_events(3);
      end
      "vt_reset": begin
        wait_vt_cycle();
        test_vt_reset();
      end
      "lom": test_lom(6);
      default: fail($sformatf("unknown test %s", test));
    endcase

    repeat (20) @(posedge tx_clk);
    if (errors == 0) begin
      $display("TEST %s PASS", test);
    end else begin
      $display("TEST %s FAIL (%0d errors)", test, errors);
    end
    $finish;
  end

endmodule

// Performance monitor testbench

`timescale 1ps / 1ps

module tb_bermon;
  import aoh_pkg::*;

  localparam int HALF_PERIOD = 1607;
  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int GAP_CYCLES = 12;
  localparam int PATH_TABLES = 6;
  localparam int LINE_REGS = 5;
  localparam int EBC_MAX = 65535;
  localparam int PJC_MAX = 8191;
  localparam int BLOCKS_MAX = 8191;
  localparam longint LINE_MAX = 64'hFFFF_FFFF;

  // Register offsets
  localparam logic [15:0] STATUS = 16'h0000;
  localparam logic [15:0] TCA_SUMMARY = 16'h0004;
  localparam logic [15:0] PATH_CFG = 16'h0010;
  localparam logic [15:0] LINE_CFG = 16'h0040;
  localparam logic [15:0] TCA_PATH = 16'h0080;
  localparam logic [15:0] TCA_LINE = 16'h00A0;
  localparam logic [15:0] LINE_PORTS = 16'h0200;
  localparam logic [15:0] PATH_STATE = 16'h7000;
  localparam logic [15:0] PATH_TCA = 16'h8000;

  // Settings register order within PATH_CFG and LINE_CFG blocks
  localparam int CFG = 0;
  localparam int EXC_WINDOW = 1;
  localparam int EXC_SET = 2;
  localparam int EXC_CLEAR = 3;
  localparam int DEG_WINDOW = 4;
  localparam int DEG_SET = 5;
  localparam int DEG_CLEAR = 6;
  localparam int DEGEB_BLOCKS = 7;
  localparam int DEGEB_SECONDS = 8;

  logic clk = 1'b0;
  logic rst_n;
  logic pm_strobe;

  always #(HALF_PERIOD) clk = !clk;

  aoh_cfg_if cfg ();
  aoh_reg_if regs ();
  aoh_line_status_if line_st ();
  aoh_ptr_evt_if ptr_evt ();
  aoh_poh_evt_if poh_evt ();
  aoh_sfsd_if sfsd ();
  aoh_vt_evt_if vt_evt ();

  aoh_bermon u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .regs     (regs),
      .line_st  (line_st),
      .ptr_evt  (ptr_evt),
      .poh_evt  (poh_evt),
      .pm_strobe(pm_strobe),
      .vt_evt   (vt_evt),
      .sfsd     (sfsd)
  );

  string test_name;
  int unsigned seed;
  bit mode768;
  string std_choice;
  int errors = 0;

  // Configuration model
  std_e std_port[PORTS];
  ctype_e ctype_map[LANES][STS3_PER_LANE];
  bit hold_port[PORTS];
  bit los_level[PORTS];
  bit oof_level[PORTS];
  bit lof_level[PORTS];
  bit ais_level[PORTS];
  bit rdi_level[PORTS];
  bit hold_enable;

  // Second model
  bit counting_m;
  bit snap_valid_m;
  int seconds_m;

  int cur_n_ebc[SLOTS];
  int cur_f_ebc[SLOTS];
  bit cur_nds_ptr[SLOTS];
  bit cur_nds_poh[SLOTS];
  bit cur_fds[SLOTS];
  int cur_pos[SLOTS];
  int cur_neg[SLOTS];
  int snap_path[SLOTS][PATH_TABLES];

  longint cur_line[PORTS][LINE_REGS];
  longint snap_line[PORTS][LINE_REGS];

  // Alert model
  int path_threshold[PATH_TABLES];
  longint line_threshold[LINE_REGS];
  bit exp_tca[SLOTS][PATH_TABLES];
  bit exp_line_tca[PORTS][LINE_REGS];

  // Integrator model
  typedef struct {
    int     frames;
    longint violations;
    bit     state;
  } integ_m_t;

  typedef struct {
    int blocks;
    bit seen;
    int run;
    bit state;
  } degeb_m_t;

  integ_m_t path_exc[SLOTS];
  integ_m_t path_deg[SLOTS];
  degeb_m_t path_degeb[SLOTS];
  integ_m_t line_exc[PORTS];
  integ_m_t line_deg[PORTS];
  degeb_m_t line_degeb[PORTS];
  longint path_settings[9];
  longint line_settings[9];

  int last_poh_round[LANES];

  // Cover points, sampled on outputs that matched the model
  typedef enum int {
    SF_EXC,
    SD_DEG,
    SD_DEG_EB
  } integrator_e;

  covergroup cover_bermon with function sample (integrator_e kind, bit line, bit raised, std_e standard);
    kind_cp: coverpoint kind {bins exc = {SF_EXC}; bins deg = {SD_DEG}; bins deg_eb = {SD_DEG_EB};}
    scope_cp: coverpoint line {bins path = {0}; bins line = {1};}
    edge_cp: coverpoint raised {bins exit = {0}; bins entry = {1};}
    std_cp: coverpoint standard {bins sonet = {STD_SONET}; bins sdh = {STD_SDH};}
    sf_sd: cross kind_cp, scope_cp, edge_cp, std_cp;
  endgroup

  covergroup cover_path_tca with function sample (int table_index);
    path_counter: coverpoint table_index {
      bins n_ebc = {0};
      bins f_ebc = {1};
      bins n_ds = {2};
      bins f_ds = {3};
      bins pjc_pos = {4};
      bins pjc_neg = {5};
    }
  endgroup

  covergroup cover_line_tca with function sample (int register_index);
    line_counter: coverpoint register_index {
      bins b1_ebc = {0};
      bins n_ebc = {1};
      bins f_ebc = {2};
      bins n_ds = {3};
      bins f_ds = {4};
    }
  endgroup

  cover_bermon cover_states = new;
  cover_path_tca cover_path_alerts = new;
  cover_line_tca cover_line_alerts = new;

  function automatic void cover_edge(integrator_e kind, bit line, int port, bit now, bit last);
    if (now != last) cover_states.sample(kind, line, now, std_port[port]);
  endfunction

  // Helpers
  function automatic int port_of(int lane);
    return mode768 ? 0 : lane / 4;
  endfunction

  function automatic bit is_head(int lane, int round);
    case (ctype_map[lane][round%16])
      CT_STS1:    return 1'b1;
      CT_STS3C:   return round < 16;
      CT_STS12C:  return round < 4;
      CT_STS48C:  return round == 0;
      CT_STS192C: return round == 0 && (mode768 ? lane < 4 : lane % 4 == 0);
      default:    return round == 0 && lane == 0;
    endcase
  endfunction

  function automatic int saturate(longint value, longint limit);
    return int'((value > limit) ? limit : value);
  endfunction

  function automatic longint saturate_line(longint value);
    return (value > LINE_MAX) ? LINE_MAX : value;
  endfunction

  function automatic bit crossing(longint previous, longint updated, longint threshold);
    return threshold != 0 && previous < threshold && updated >= threshold;
  endfunction

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Register access
  task automatic reg_access(input bit we, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int waited;
    @(negedge clk);
    regs.req = 1'b1;
    regs.we = we;
    regs.addr = addr;
    regs.wdata = wdata;
    @(negedge clk);
    regs.req = 1'b0;
    waited   = 1;
    while (!regs.ack) begin
      @(negedge clk);
      waited++;
      if (waited > 64) begin
        fail($sformatf("no answer to access at 0x%04h", addr));
        break;
      end
    end
    rdata = regs.rdata;
    if (regs.err) fail($sformatf("error answer at 0x%04h", addr));
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] wdata);
    logic [31:0] unused;
    reg_access(1'b1, addr, wdata, unused);
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] rdata);
    reg_access(1'b0, addr, '0, rdata);
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input string what);
    logic [31:0] value;
    reg_read(addr, value);
    if (value !== expected) begin
      fail($sformatf("%s at 0x%04h: read 0x%08h, expected 0x%08h", what, addr, value, expected));
    end
  endtask

  // Inputs at rest
  task automatic idle_inputs();
    ptr_evt.valid = '0;
    poh_evt.valid = '0;
    line_st.b1_valid = '0;
    for (int p = 0; p < PORTS; p++) line_st.count[p].valid = 1'b0;
  endtask

  task automatic apply_levels();
    for (int p = 0; p < PORTS; p++) begin
      line_st.sec[p] = '{los: los_level[p], oof: oof_level[p], lof: lof_level[p], tim_s: 1'b0};
      line_st.line[p] = '{ais_l: ais_level[p], rdi_l: rdi_level[p]};
      hold_port[p] = los_level[p] || oof_level[p] || lof_level[p];
    end
  endtask

  // Model state after reset
  function automatic void model_reset();
    counting_m = 1'b0;
    snap_valid_m = 1'b0;
    seconds_m = 0;
    for (int s = 0; s < SLOTS; s++) begin
      cur_n_ebc[s] = 0;
      cur_f_ebc[s] = 0;
      cur_nds_ptr[s] = 0;
      cur_nds_poh[s] = 0;
      cur_fds[s] = 0;
      cur_pos[s] = 0;
      cur_neg[s] = 0;
      for (int t = 0; t < PATH_TABLES; t++) begin
        snap_path[s][t] = 0;
        exp_tca[s][t]   = 0;
      end
      path_exc[s]   = '{0, 0, 0};
      path_deg[s]   = '{0, 0, 0};
      path_degeb[s] = '{0, 0, 0, 0};
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < LINE_REGS; k++) begin
        cur_line[p][k] = 0;
        snap_line[p][k] = 0;
        exp_line_tca[p][k] = 0;
      end
      line_exc[p]   = '{0, 0, 0};
      line_deg[p]   = '{0, 0, 0};
      line_degeb[p] = '{0, 0, 0, 0};
    end
    for (int t = 0; t < PATH_TABLES; t++) path_threshold[t] = 0;
    for (int k = 0; k < LINE_REGS; k++) line_threshold[k] = 0;
    path_settings = '{7, 8, 16, 6, 8000, 25, 8, 2400, 7};
    line_settings = '{7, 8, 3072, 1152, 8000, 4800, 1536, 2400, 7};
  endfunction

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    regs.req = 1'b0;
    idle_inputs();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
  endtask

  // Integrator models
  function automatic void integ_frame(ref integ_m_t m, input longint violations,
                                      input longint window, input longint set, input longint clear);
    m.violations = saturate_line(m.violations + violations);
    m.frames++;
    if (m.frames >= window) begin
      if (m.violations >= set) m.state = 1'b1;
      else if (m.violations < clear) m.state = 1'b0;
      m.frames = 0;
      m.violations = 0;
    end
  endfunction

  function automatic void degeb_close(ref degeb_m_t m, input longint threshold,
                                      input longint seconds);
    bit bad;
    if (m.seen) begin
      bad = m.blocks >= threshold;
      if (bad == m.state) m.run = 0;
      else if (m.run + 1 >= seconds) begin
        m.state = bad;
        m.run   = 0;
      end else m.run++;
    end
    m.blocks = 0;
    m.seen   = 0;
  endfunction

  // Record models
  function automatic void model_ptr(int lane, int round, ptr_evt_t evt);
    int s;
    int previous;
    bit ds_before;
    if (!counting_m || !is_head(lane, round) || hold_port[port_of(lane)]) return;
    s = 16 * round + lane;
    previous = cur_pos[s];
    cur_pos[s] = saturate(cur_pos[s] + evt.inc, PJC_MAX);
    if (crossing(previous, cur_pos[s], path_threshold[4])) exp_tca[s][4] = 1;
    previous   = cur_neg[s];
    cur_neg[s] = saturate(cur_neg[s] + evt.dec, PJC_MAX);
    if (crossing(previous, cur_neg[s], path_threshold[5])) exp_tca[s][5] = 1;
    ds_before = cur_nds_ptr[s];
    cur_nds_ptr[s] |= evt.ais || evt.lop;
    if (crossing(ds_before, cur_nds_ptr[s], path_threshold[2])) exp_tca[s][2] = 1;
  endfunction

  function automatic void model_poh(int lane, int round, poh_evt_t evt);
    int s;
    int previous;
    bit ds_before;
    bit sdh;
    if (!counting_m || !is_head(lane, round) || hold_port[port_of(lane)]) return;
    s = 16 * round + lane;
    sdh = std_port[port_of(lane)] == STD_SDH;
    previous = cur_n_ebc[s];
    cur_n_ebc[s] =
        saturate(cur_n_ebc[s] + (sdh ? int'(evt.b3_errors != 0) : int'(evt.b3_errors)), EBC_MAX);
    if (crossing(previous, cur_n_ebc[s], path_threshold[0])) exp_tca[s][0] = 1;
    previous = cur_f_ebc[s];
    cur_f_ebc[s] = saturate(cur_f_ebc[s] + (sdh ? int'(evt.rei != 0) : int'(evt.rei)), EBC_MAX);
    if (crossing(previous, cur_f_ebc[s], path_threshold[1])) exp_tca[s][1] = 1;
    ds_before = cur_nds_poh[s];
    cur_nds_poh[s] |= evt.uneq || evt.plm || evt.tim || evt.vc_ais;
    if (crossing(ds_before, cur_nds_poh[s], path_threshold[2])) exp_tca[s][2] = 1;
    previous = cur_fds[s];
    cur_fds[s] |= evt.rdi || evt.erdi == 3'b101 || evt.erdi == 3'b110;
    if (crossing(previous, cur_fds[s], path_threshold[3])) exp_tca[s][3] = 1;

    integ_frame(path_exc[s], evt.b3_errors, path_settings[EXC_WINDOW], path_settings[EXC_SET],
                path_settings[EXC_CLEAR]);
    integ_frame(path_deg[s], evt.b3_errors, path_settings[DEG_WINDOW], path_settings[DEG_SET],
                path_settings[DEG_CLEAR]);
    path_degeb[s].seen = 1;
    if (evt.b3_errors != 0 && path_degeb[s].blocks < BLOCKS_MAX) path_degeb[s].blocks++;
  endfunction

  function automatic void line_add(int port, int kind, longint increment);
    longint previous;
    previous = cur_line[port][kind];
    cur_line[port][kind] = saturate_line(cur_line[port][kind] + increment);
    if (crossing(previous, cur_line[port][kind], line_threshold[kind])) begin
      exp_line_tca[port][kind] = 1;
    end
  endfunction

  function automatic void model_b1(int port, int b1_errors);
    bit sdh;
    if (!counting_m) return;
    sdh = std_port[port] == STD_SDH;
    line_add(port, 0, sdh ? longint'(b1_errors != 0) : longint'(b1_errors));
  endfunction

  function automatic void model_frame(int port, int b2_errors, int rei_l);
    bit sdh;
    if (!counting_m) return;
    sdh = std_port[port] == STD_SDH;
    line_add(port, 1, sdh ? longint'(b2_errors != 0) : longint'(b2_errors));
    line_add(port, 2, sdh ? longint'(rei_l != 0) : longint'(rei_l));
    integ_frame(line_exc[port], b2_errors, line_settings[EXC_WINDOW], line_settings[EXC_SET],
                line_settings[EXC_CLEAR]);
    integ_frame(line_deg[port], b2_errors, line_settings[DEG_WINDOW], line_settings[DEG_SET],
                line_settings[DEG_CLEAR]);
    line_degeb[port].seen = 1;
    if (b2_errors != 0 && line_degeb[port].blocks < BLOCKS_MAX) line_degeb[port].blocks++;
  endfunction

  // Defect levels count in every cycle of a counted second
  function automatic void model_levels();
    if (!counting_m) return;
    for (int p = 0; p < PORTS; p++) begin
      if (los_level[p] || lof_level[p] || ais_level[p]) line_add(p, 3, 1 - cur_line[p][3]);
      if (rdi_level[p]) line_add(p, 4, 1 - cur_line[p][4]);
    end
  endfunction

  function automatic void model_edge();
    if (counting_m) begin
      for (int s = 0; s < SLOTS; s++) begin
        snap_path[s] = '{
            cur_n_ebc[s],
            cur_f_ebc[s],
            int'(cur_nds_ptr[s] || cur_nds_poh[s]),
            int'(cur_fds[s]),
            cur_pos[s],
            cur_neg[s]
        };
        degeb_close(path_degeb[s], path_settings[DEGEB_BLOCKS], path_settings[DEGEB_SECONDS]);
      end
      for (int p = 0; p < PORTS; p++) begin
        snap_line[p] = cur_line[p];
        degeb_close(line_degeb[p], line_settings[DEGEB_BLOCKS], line_settings[DEGEB_SECONDS]);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      cur_n_ebc[s] = 0;
      cur_f_ebc[s] = 0;
      cur_nds_ptr[s] = 0;
      cur_nds_poh[s] = 0;
      cur_fds[s] = 0;
      cur_pos[s] = 0;
      cur_neg[s] = 0;
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < LINE_REGS; k++) cur_line[p][k] = 0;
    end
    snap_valid_m = counting_m;
    counting_m   = 1'b1;
    seconds_m++;
  endfunction

  // Random records
  function automatic ptr_evt_t random_ptr();
    ptr_evt_t evt;
    evt.ais  = ($urandom_range(0, 19) == 0);
    evt.lop  = ($urandom_range(0, 19) == 0);
    evt.ones = $urandom_range(0, 1);
    evt.inc  = ($urandom_range(0, 3) == 0);
    evt.dec  = ($urandom_range(0, 3) == 0);
    evt.ndf  = $urandom_range(0, 1);
    return evt;
  endfunction

  function automatic poh_evt_t random_poh(int error_level);
    poh_evt_t evt;
    logic [2:0] codes[4] = '{3'b000, 3'b010, 3'b101, 3'b110};
    evt = '0;
    evt.uneq = ($urandom_range(0, 39) == 0);
    evt.plm = ($urandom_range(0, 39) == 0);
    evt.pdi = $urandom_range(0, 1);
    evt.vc_ais = ($urandom_range(0, 39) == 0);
    evt.tim = ($urandom_range(0, 39) == 0);
    evt.rdi = ($urandom_range(0, 29) == 0);
    evt.erdi = ($urandom_range(0, 9) == 0) ? codes[$urandom_range(0, 3)] : 3'b000;
    evt.lom = $urandom_range(0, 1);
    evt.b3_errors = ($urandom_range(0, 9) < error_level) ? 4'($urandom_range(1, 8)) : 4'd0;
    evt.rei = ($urandom_range(0, 9) < error_level) ? 4'($urandom_range(1, 8)) : 4'd0;
    return evt;
  endfunction

  // Pick no record (0), a pointer record (1) or a path record (2) for one lane and cycle
  // Both kinds are drawn on their own and one of them is kept when they meet, so a lane keeps the
  // free cycles that the bank sweep needs.
  function automatic int record_kind(int ptr_percent, int poh_percent);
    bit ptr = $urandom_range(0, 99) < ptr_percent;
    bit poh = $urandom_range(0, 99) < poh_percent;
    if (ptr && poh) return $urandom_range(1, 2);
    if (ptr) return 1;
    if (poh) return 2;
    return 0;
  endfunction

  // Drive random records for a number of cycles, or until stop is set
  task automatic drive_records(input int min_cycles, input int ptr_percent, input int poh_percent,
                               input int line_percent, input int error_level, ref bit stop,
                               input int reset_at);
    int c = 0;
    int defect_kind[PORTS];
    int defect_on  [PORTS];
    int defect_off [PORTS];
    while (c < min_cycles || !stop) begin
      @(negedge clk);
      if (c == reset_at) begin
        $display("[%0t] reset in the middle of the second", $time);
        do_reset($urandom_range(1, 20));
      end
      // Raise one defect per port for a stretch of the second
      for (int p = 0; p < PORTS; p++) begin
        if (c == 0) begin
          defect_kind[p] = $urandom_range(0, 9);
          defect_on[p]   = $urandom_range(0, min_cycles - 2);
          defect_off[p]  = $urandom_range(defect_on[p] + 1, min_cycles - 1);
          if (!hold_enable && defect_kind[p] < 3) defect_kind[p] = 9;
        end
        if (c == defect_on[p] || c == defect_off[p]) begin
          bit level = c == defect_on[p];
          case (defect_kind[p])
            0: los_level[p] = level;
            1: lof_level[p] = level;
            2: oof_level[p] = level;
            3: ais_level[p] = level;
            4: rdi_level[p] = level;
            default: ;
          endcase
        end
      end
      apply_levels();
      model_levels();
      // Send a pointer record or a path record on a lane, never both
      for (int l = 0; l < LANES; l++) begin
        int kind = record_kind(ptr_percent, poh_percent);
        if (kind == 1) begin
          int r = $urandom_range(0, ROUNDS - 1);
          ptr_evt_t evt = random_ptr();
          ptr_evt.valid[l] = 1'b1;
          ptr_evt.round[l] = round_t'(r);
          ptr_evt.evt[l]   = evt;
          model_ptr(l, r, evt);
        end else begin
          ptr_evt.valid[l] = 1'b0;
          ptr_evt.round[l] = round_t'($urandom_range(0, 63));
          ptr_evt.evt[l]   = random_ptr();
        end
        if (kind == 2) begin
          int r;
          poh_evt_t evt = random_poh(error_level);
          do r = $urandom_range(0, ROUNDS - 1); while (r == last_poh_round[l]);
          last_poh_round[l] = r;
          poh_evt.valid[l] = 1'b1;
          poh_evt.round[l] = round_t'(r);
          poh_evt.evt[l] = evt;
          model_poh(l, r, evt);
        end else begin
          last_poh_round[l] = -1;
          poh_evt.valid[l] = 1'b0;
          poh_evt.round[l] = round_t'($urandom_range(0, 63));
          poh_evt.evt[l] = random_poh(5);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        bit active_port = !mode768 || p == 0;
        if (active_port && $urandom_range(0, 99) < line_percent) begin
          int b1 = ($urandom_range(0, 9) < error_level) ? $urandom_range(1, 8) : 0;
          line_st.b1_valid[p]  = 1'b1;
          line_st.b1_errors[p] = 16'(b1);
          model_b1(p, b1);
        end else begin
          line_st.b1_valid[p]  = 1'b0;
          line_st.b1_errors[p] = 16'($urandom);
        end
        if (active_port && $urandom_range(0, 99) < line_percent) begin
          int b2 = ($urandom_range(0, 9) < error_level) ? $urandom_range(1, 1536) : 0;
          int rei = ($urandom_range(0, 9) < error_level) ? $urandom_range(1, 6144) : 0;
          line_st.count[p] = '{valid: 1'b1, b2_errors: 16'(b2), rei_l: 16'(rei)};
          model_frame(p, b2, rei);
        end else begin
          line_st.count[p] = '{valid: 1'b0, b2_errors: 16'($urandom), rei_l: 16'($urandom)};
        end
      end
      c++;
    end
    @(negedge clk);
    idle_inputs();
  endtask

  // One strobe edge, away from records and at no fixed clock phase
  task automatic strobe_edge();
    int unsigned offset;
    repeat (GAP_CYCLES) @(negedge clk);
    model_levels();
    offset = $urandom_range(1, 2 * HALF_PERIOD - 1);
    #(offset);
    pm_strobe = 1'b1;
    model_edge();
    model_levels();
    repeat (GAP_CYCLES) @(negedge clk);
    offset = $urandom_range(1, 2 * HALF_PERIOD - 1);
    #(offset);
    pm_strobe = 1'b0;
    repeat (GAP_CYCLES) @(negedge clk);
    $display("[%0t] second %0d begins", $time, seconds_m);
  endtask

  // Compare every snapshot entry
  task automatic check_snapshot(ref bit done);
    logic [31:0] value;
    int previous = errors;
    reg_expect(STATUS, {16'(seconds_m), 14'd0, snap_valid_m, counting_m}, "STATUS");
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = 0; t < PATH_TABLES; t++) begin
        int expected = snap_valid_m ? snap_path[s][t] : 0;
        reg_read(16'(((t + 1) << 12) + 4 * s), value);
        if (value !== 32'(expected)) begin
          fail($sformatf("slot %0d table %0d: read %0d, expected %0d", s, t + 1, value, expected));
        end
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int k = 0; k < LINE_REGS; k++) begin
        longint expected = snap_valid_m ? snap_line[p][k] : 0;
        reg_read(LINE_PORTS + 16'(64 * p + 4 * k), value);
        if (value !== 32'(expected)) begin
          fail($sformatf("port %0d line register %0d: read %0d, expected %0d", p, k, value, expected
               ));
        end
      end
    end
    $display("[%0t] snapshot of second %0d checked, %0d mismatches", $time, seconds_m - 1,
             errors - previous);
    done = 1'b1;
  endtask

  // Compare the alerts, then clear a random part of them
  task automatic check_alerts();
    logic [31:0] value;
    logic [31:0] summary;
    int set_bits = 0;
    summary = '0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [5:0] expected;
      for (int t = 0; t < PATH_TABLES; t++) expected[t] = exp_tca[s][t];
      reg_read(PATH_TCA + 16'(4 * s), value);
      if (value !== 32'(expected)) begin
        fail($sformatf("slot %0d alerts: read 0x%02h, expected 0x%02h", s, value, expected));
      end else begin
        for (int t = 0; t < PATH_TABLES; t++) if (expected[t]) cover_path_alerts.sample(t);
      end
      if (expected != 0) begin
        summary[s/32] = 1'b1;
        set_bits++;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      logic [4:0] expected;
      for (int k = 0; k < LINE_REGS; k++) expected[k] = exp_line_tca[p][k];
      reg_read(LINE_PORTS + 16'(64 * p + 'h18), value);
      if (value !== 32'(expected)) begin
        fail($sformatf("port %0d alerts: read 0x%02h, expected 0x%02h", p, value, expected));
      end else begin
        for (int k = 0; k < LINE_REGS; k++) if (expected[k]) cover_line_alerts.sample(k);
      end
      if (expected != 0) summary[24+p] = 1'b1;
    end
    reg_expect(TCA_SUMMARY, summary, "TCA_SUMMARY");
    $display("[%0t] alerts checked, %0d slots with crossings", $time, set_bits);

    // Clear some bits of some slots and ports
    for (int s = 0; s < SLOTS; s++) begin
      if ($urandom_range(0, 1) == 0) begin
        logic [5:0] mask = 6'($urandom);
        reg_write(PATH_TCA + 16'(4 * s), 32'(mask) | 32'hFFFF_FF00);
        for (int t = 0; t < PATH_TABLES; t++) if (mask[t]) exp_tca[s][t] = 0;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      logic [4:0] mask = 5'($urandom);
      reg_write(LINE_PORTS + 16'(64 * p + 'h18), 32'(mask));
      for (int k = 0; k < LINE_REGS; k++) if (mask[k]) exp_line_tca[p][k] = 0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      logic [5:0] expected;
      for (int t = 0; t < PATH_TABLES; t++) expected[t] = exp_tca[s][t];
      reg_expect(PATH_TCA + 16'(4 * s), 32'(expected), "alerts after clear");
    end
  endtask

  // Configuration
  task automatic setup_config(input bit random_map);
    cfg.mode = mode768 ? LINE_1X768 : LINE_4X192;
    cfg.vote_8of10 = '0;
    cfg.restart = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (std_choice == "sdh") std_port[p] = STD_SDH;
      else if (std_choice == "mixed") std_port[p] = std_e'($urandom_range(0, 1));
      else std_port[p] = STD_SONET;
      cfg.std[p] = std_port[p];
    end
    for (int l = 0; l < LANES; l++) begin
      int kind = random_map ? $urandom_range(0, 7) : 0;
      for (int r = 0; r < STS3_PER_LANE; r++) ctype_map[l][r] = CT_STS1;
      if (kind == 7) begin
        for (int r = 0; r < STS3_PER_LANE; r++) ctype_map[l][r] = CT_STS48C;
      end else if (kind > 0) begin
        for (int m = 0; m < 4; m++) begin
          int group = $urandom_range(0, 2);
          for (int r = m; r < STS3_PER_LANE; r += 4) begin
            if (group == 2) ctype_map[l][r] = CT_STS12C;
            else if (group == 1) ctype_map[l][r] = ctype_e'($urandom_range(0, 1));
          end
        end
      end
      for (int r = 0; r < STS3_PER_LANE; r++) cfg.ctype[l][r] = ctype_map[l][r];
    end
    for (int p = 0; p < PORTS; p++) begin
      los_level[p] = 0;
      oof_level[p] = 0;
      lof_level[p] = 0;
      ais_level[p] = 0;
      rdi_level[p] = 0;
    end
    apply_levels();
    for (int l = 0; l < LANES; l++) last_poh_round[l] = -1;
  endtask

  task automatic write_settings(input logic [15:0] base, input longint values[9], input bit path);
    for (int i = 0; i < 9; i++) reg_write(base + 16'(4 * i), 32'(values[i]));
    if (path) path_settings = values;
    else line_settings = values;
  endtask

  // Seconds of random traffic with the snapshot of each checked during the next
  task automatic run_seconds(input int count, input int error_level, input bit alerts,
                             input int reset_second);
    for (int n = 0; n < count; n++) begin
      bit done = 1'b0;
      bit no_wait = 1'b1;
      int reset_at = (n == reset_second) ? $urandom_range(200, 2000) : -1;
      if (reset_at >= 0) begin
        drive_records(3000, 30, 30, 20, error_level, no_wait, reset_at);
        repeat (60) @(negedge clk);
        check_after_reset();
        strobe_edge();
        continue;
      end
      fork
        check_snapshot(done);
        drive_records(500, 30, 30, 20, error_level, done, -1);
      join
      if (alerts) begin
        check_alerts();
        drive_records(300, 30, 30, 20, error_level, no_wait, -1);
        check_alerts();
      end
      strobe_edge();
    end
  endtask

  task automatic check_after_reset();
    bit done = 1'b0;
    reg_expect(STATUS, 32'd0, "STATUS after reset");
    reg_expect(PATH_CFG + 16'(4 * EXC_WINDOW), 32'd8, "PATH_EXC_WINDOW after reset");
    reg_expect(LINE_CFG + 16'(4 * EXC_SET), 32'd3072, "LINE_EXC_SET after reset");
    reg_expect(TCA_PATH, 32'd0, "TCA_PATH_N_EBC after reset");
    reg_expect(TCA_SUMMARY, 32'd0, "TCA_SUMMARY after reset");
    for (int s = 0; s < SLOTS; s += 37) begin
      reg_expect(PATH_STATE + 16'(4 * s), 32'd0, "PATH_STATE after reset");
      reg_expect(PATH_TCA + 16'(4 * s), 32'd0, "PATH_TCA after reset");
    end
    if (sfsd.sf !== '0 || sfsd.sd !== '0 || sfsd.sf_line !== '0 || sfsd.sd_line !== '0) begin
      fail("SF or SD set after reset");
    end
    check_snapshot(done);
  endtask

  // Test: exact counts per second, swaps and lazy clearing
  task automatic test_counts();
    bit no_wait = 1'b1;
    setup_config(1'b1);
    hold_enable = 1'b1;
    do_reset(4);
    drive_records(300, 30, 30, 20, 5, no_wait, -1);
    strobe_edge();
    run_seconds(4, 5, 1'b0, -1);
  endtask

  // Test: errors only in the first second, bank A active in seconds 1, 3 and 5
  task automatic test_epoch();
    bit no_wait = 1'b1;
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    repeat (60) @(negedge clk);
    strobe_edge();
    $display("[%0t] second 1 with errors", $time);
    drive_records(3000, 80, 80, 50, 10, no_wait, -1);
    strobe_edge();
    for (int n = 2; n <= 6; n++) begin
      bit done = 1'b0;
      $display("[%0t] quiet second %0d, checking second %0d", $time, n, n - 1);
      check_snapshot(done);
      strobe_edge();
    end
  endtask

  // Test: threshold-crossing alerts
  task automatic test_tca();
    bit no_wait = 1'b1;
    setup_config(1'b1);
    hold_enable = 1'b1;
    do_reset(4);
    path_threshold = '{
        $urandom_range(1, 12),
        $urandom_range(1, 12),
        1,
        1,
        $urandom_range(1, 2),
        $urandom_range(1, 2)
    };
    line_threshold = '{
        $urandom_range(1, 300),
        $urandom_range(1, 30000),
        $urandom_range(1, 30000),
        1,
        1
    };
    for (int t = 0; t < PATH_TABLES; t++) reg_write(TCA_PATH + 16'(4 * t), path_threshold[t]);
    for (int k = 0; k < LINE_REGS; k++) reg_write(TCA_LINE + 16'(4 * k), 32'(line_threshold[k]));
    drive_records(300, 30, 30, 20, 3, no_wait, -1);
    strobe_edge();
    run_seconds(3, 3, 1'b1, -1);
  endtask

  // Test: reset in the middle of a second
  task automatic test_reset();
    bit no_wait = 1'b1;
    setup_config(1'b1);
    hold_enable = 1'b0;
    do_reset(4);
    drive_records(300, 30, 30, 20, 5, no_wait, -1);
    strobe_edge();
    run_seconds(4, 5, 1'b0, 1);
  endtask

  // Test: EXC and DEG entry and exit on paths and lines
  task automatic test_excdeg();
    int slots[6];
    int lanes_used[LANES];
    int rises = 0;
    int falls = 0;
    int line_entries = 0;
    bit last_sf[6];
    bit last_sd[6];
    bit cover_sf[6];
    bit cover_sd[6];
    bit cover_line_sf[PORTS];
    bit cover_line_sd[PORTS];
    int levels[8] = '{0, 9, 2, 0, 6, 1, 10, 0};
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    write_settings(PATH_CFG, '{3, 4, 12, 4, 6, 5, 2, 2400, 7}, 1'b1);
    write_settings(LINE_CFG, '{3, 3, 500, 400, 5, 600, 100, 2400, 7}, 1'b0);
    strobe_edge();
    for (int l = 0; l < LANES; l++) lanes_used[l] = 0;
    for (int i = 0; i < 6; i++) begin
      int l;
      do l = $urandom_range(0, LANES - 1); while (lanes_used[l]);
      lanes_used[l] = 1;
      slots[i] = 16 * $urandom_range(0, ROUNDS - 1) + l;
      last_sf[i] = 0;
      last_sd[i] = 0;
      cover_sf[i] = 0;
      cover_sd[i] = 0;
    end
    cover_line_sf = '{default: 0};
    cover_line_sd = '{default: 0};
    for (int f = 0; f < 200; f++) begin
      int level = levels[(f/20)%8];
      if (f == 100) begin
        int port = port_of(slots[0] % 16);
        $display("[%0t] restart of port %0d", $time, port);
        @(negedge clk);
        cfg.restart[port] = 1'b1;
        @(negedge clk);
        cfg.restart = '0;
        for (int i = 0; i < 6; i++) begin
          if (port_of(slots[i] % 16) == port) begin
            path_exc[slots[i]].state   = 1'b0;
            path_deg[slots[i]].state   = 1'b0;
            path_degeb[slots[i]].state = 1'b0;
            cover_sf[i] = 0;
            cover_sd[i] = 0;
          end
        end
        cover_line_sf[port] = 0;
        cover_line_sd[port] = 0;
        line_exc[port].state   = 1'b0;
        line_deg[port].state   = 1'b0;
        line_degeb[port].state = 1'b0;
      end
      @(negedge clk);
      for (int i = 0; i < 6; i++) begin
        poh_evt_t evt = '0;
        int l = slots[i] % 16;
        int r = slots[i] / 16;
        evt.b3_errors = ($urandom_range(0, 9) < level) ? 4'($urandom_range(1, 8)) : 4'd0;
        poh_evt.valid[l] = 1'b1;
        poh_evt.round[l] = round_t'(r);
        poh_evt.evt[l] = evt;
        model_poh(l, r, evt);
      end
      for (int p = 0; p < PORTS; p++) begin
        int b2 = ($urandom_range(0, 9) < level) ? $urandom_range(1, 400) : 0;
        if (mode768 && p > 0) continue;
        line_st.count[p] = '{valid: 1'b1, b2_errors: 16'(b2), rei_l: 16'd0};
        model_frame(p, b2, 0);
      end
      @(negedge clk);
      idle_inputs();
      repeat (4) @(negedge clk);
      for (int i = 0; i < 6; i++) begin
        int l = slots[i] % 16;
        int r = slots[i] / 16;
        bit sf = path_exc[slots[i]].state;
        bit sd = path_deg[slots[i]].state;
        if (sfsd.sf[l][r] !== sf || sfsd.sd[l][r] !== sd) begin
          fail($sformatf(
               "frame %0d slot %0d: sf %0b sd %0b, expected %0b %0b",
               f,
               slots[i],
               sfsd.sf[l][r],
               sfsd.sd[l][r],
               sf,
               sd
               ));
        end else begin
          cover_edge(SF_EXC, 0, port_of(l), sf, cover_sf[i]);
          cover_sf[i] = sf;
          cover_edge(SD_DEG, 0, port_of(l), sd, cover_sd[i]);
          cover_sd[i] = sd;
        end
        if (sf && !last_sf[i] || sd && !last_sd[i]) rises++;
        if (!sf && last_sf[i] || !sd && last_sd[i]) falls++;
        last_sf[i] = sf;
        last_sd[i] = sd;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (sfsd.sf_line[p] !== line_exc[p].state || sfsd.sd_line[p] !== line_deg[p].state) begin
          fail($sformatf(
               "frame %0d port %0d: sf %0b sd %0b, expected %0b %0b",
               f,
               p,
               sfsd.sf_line[p],
               sfsd.sd_line[p],
               line_exc[p].state,
               line_deg[p].state
               ));
        end else begin
          cover_edge(SF_EXC, 1, p, line_exc[p].state, cover_line_sf[p]);
          if (line_exc[p].state && !cover_line_sf[p]) line_entries++;
          cover_line_sf[p] = line_exc[p].state;
          cover_edge(SD_DEG, 1, p, line_deg[p].state, cover_line_sd[p]);
          cover_line_sd[p] = line_deg[p].state;
        end
      end
      if (f % 50 == 49) begin
        $display("[%0t] frame %0d: %0d path entries and %0d exits, %0d line EXC entries so far",
                 $time, f + 1, rises, falls, line_entries);
        for (int i = 0; i < 6; i++) begin
          reg_expect(PATH_STATE + 16'(4 * slots[i]), {
                     27'd0,
                     1'b0,
                     path_deg[slots[i]].state,
                     path_exc[slots[i]].state,
                     path_deg[slots[i]].state,
                     path_exc[slots[i]].state
                     }, "PATH_STATE");
        end
      end
    end
    if (rises == 0 || falls == 0) fail("EXC/DEG never entered or never left");
  endtask

  // Test: DEG(EB) over a run of seconds
  task automatic test_degeb();
    int slots[6];
    int lanes_used[LANES];
    int changes = 0;
    int kind_next[6];
    bit cover_sd[6] = '{default: 0};
    bit cover_line_sd[PORTS] = '{default: 0};
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    write_settings(PATH_CFG, '{4, 8, 16, 6, 8000, 25, 8, 3, 2}, 1'b1);
    write_settings(LINE_CFG, '{4, 8, 3072, 1152, 8000, 4800, 1536, 2, 2}, 1'b0);
    for (int l = 0; l < LANES; l++) lanes_used[l] = 0;
    for (int i = 0; i < 6; i++) begin
      int l;
      do l = $urandom_range(0, LANES - 1); while (lanes_used[l]);
      lanes_used[l] = 1;
      slots[i] = 16 * $urandom_range(0, ROUNDS - 1) + l;
    end
    strobe_edge();
    for (int i = 0; i < 6; i++) kind_next[i] = $urandom_range(0, 4);
    for (int n = 0; n < 14; n++) begin
      int kind[6];
      int line_kind[PORTS];
      bit previous[6];
      bit around_edge[6];
      for (int i = 0; i < 6; i++) begin
        kind[i] = kind_next[i];
        kind_next[i] = $urandom_range(0, 4);
        around_edge[i] = kind[i] != 0 && kind_next[i] != 0;
        previous[i] = path_degeb[slots[i]].state;
      end
      for (int p = 0; p < PORTS; p++) line_kind[p] = $urandom_range(0, 4);
      for (int f = 0; f < 6; f++) begin
        @(negedge clk);
        for (int i = 0; i < 6; i++) begin
          poh_evt_t evt = '0;
          int l = slots[i] % 16;
          int r = slots[i] / 16;
          if (kind[i] == 0) continue;
          // Bad seconds give 3 to 6 errored blocks, good ones at most 2
          evt.b3_errors = (kind[i] >= 3 ? f < 3 + (n % 4) : f < kind[i]) ? 4'd1 : 4'd0;
          poh_evt.valid[l] = 1'b1;
          poh_evt.round[l] = round_t'(r);
          poh_evt.evt[l] = evt;
          model_poh(l, r, evt);
        end
        for (int p = 0; p < PORTS; p++) begin
          int b2;
          if (line_kind[p] == 0 || (mode768 && p > 0)) continue;
          b2 = (line_kind[p] >= 3 ? f < 2 + (n % 3) : f < line_kind[p] - 1) ? 5 : 0;
          line_st.count[p] = '{valid: 1'b1, b2_errors: 16'(b2), rei_l: 16'd0};
          model_frame(p, b2, 0);
        end
        @(negedge clk);
        idle_inputs();
        repeat (8) @(negedge clk);
      end

      // Keep records without errors going while the sweep passes, so both meet
      fork
        strobe_edge();
        for (int c = 0; c < 160; c++) begin
          @(negedge clk);
          for (int i = 0; i < 6; i++) begin
            int l = slots[i] % 16;
            int r = slots[i] / 16;
            poh_evt.valid[l] = around_edge[i] && (c % 2 == i % 2);
            poh_evt.round[l] = round_t'(r);
            poh_evt.evt[l]   = '0;
            if (poh_evt.valid[l]) model_poh(l, r, '0);
          end
        end
      join
      idle_inputs();
      repeat (200) @(negedge clk);
      for (int i = 0; i < 6; i++) begin
        int l = slots[i] % 16;
        int r = slots[i] / 16;
        if (sfsd.sd[l][r] !== path_degeb[slots[i]].state) begin
          fail($sformatf(
               "second %0d slot %0d: sd %0b, expected %0b",
               n,
               slots[i],
               sfsd.sd[l][r],
               path_degeb[slots[i]].state
               ));
        end else begin
          cover_edge(SD_DEG_EB, 0, port_of(l), path_degeb[slots[i]].state, cover_sd[i]);
          cover_sd[i] = path_degeb[slots[i]].state;
        end
        if (previous[i] != path_degeb[slots[i]].state) changes++;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (sfsd.sd_line[p] !== line_degeb[p].state) begin
          fail($sformatf(
               "second %0d port %0d: sd %0b, expected %0b",
               n,
               p,
               sfsd.sd_line[p],
               line_degeb[p].state
               ));
        end else begin
          cover_edge(SD_DEG_EB, 1, p, line_degeb[p].state, cover_line_sd[p]);
          cover_line_sd[p] = line_degeb[p].state;
        end
      end
      $display("[%0t] second %0d rated, %0d path DEG(EB) changes so far", $time, n, changes);
    end
    if (changes < 2) fail("DEG(EB) changed fewer than twice");
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
    $display("TEST %s FAIL", test_name);
    $finish;
  end

  // Declare EXC and DEG from single records while the whole lane streams
  task automatic test_excdeg_stream();
    int errors_of[2] = '{8, 2};
    int rounds_of[2] = '{0, 16};
    setup_config(1'b0);
    hold_enable = 1'b0;
    do_reset(4);
    write_settings(PATH_CFG, '{7, 1, 6, 3, 1, 1, 1, 2400, 7}, 1'b1);
    for (int f = 0; f < 14; f++) begin
      bit errored = (f < 2) || (f >= 5 && f < 10);
      bit declared = (f >= 5 && f < 10);

      // Count from the first edge only, so the errors of frames 0 and 1 are ignored
      if (f == 2) strobe_edge();

      // Send one record for every round of lane 0
      for (int r = 0; r < ROUNDS; r++) begin
        poh_evt_t evt = '0;
        @(negedge clk);
        idle_inputs();
        for (int i = 0; i < 2; i++) begin
          if (errored && r == rounds_of[i]) evt.b3_errors = 4'(errors_of[i]);
        end
        poh_evt.valid[0] = 1'b1;
        poh_evt.round[0] = round_t'(r);
        poh_evt.evt[0] = evt;
      end
      @(negedge clk);
      idle_inputs();
      repeat (4) @(negedge clk);

      // Check SF and SD of both heads
      $display("[%0t] frame %0d: sf %0b %0b, sd %0b %0b", $time, f, sfsd.sf[0][0], sfsd.sf[0][16],
               sfsd.sd[0][0], sfsd.sd[0][16]);
      if (sfsd.sf[0][0] !== declared || sfsd.sd[0][0] !== declared) begin
        fail($sformatf("frame %0d slot 0: sf %0b sd %0b, expected %0b %0b", f, sfsd.sf[0][0],
                       sfsd.sd[0][0], declared, declared));
      end
      if (sfsd.sf[0][16] !== 1'b0 || sfsd.sd[0][16] !== declared) begin
        fail($sformatf("frame %0d slot 256: sf %0b sd %0b, expected 0 %0b", f, sfsd.sf[0][16],
                       sfsd.sd[0][16], declared));
      end
    end
  endtask

`include "vt_tests.svh"
`include "ram_tests.svh"
`include "meet_tests.svh"

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "counts";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("std=%s", std_choice)) std_choice = "sonet";
    mode768 = $test$plusargs("mode768");
    void'($urandom(seed));
    $display("test %s, seed %0d, standard %s, %s mode", test_name, seed, std_choice,
             mode768 ? "1 x 768" : "4 x 192");

    rst_n = 1'b0;
    pm_strobe = 1'b0;
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    vt_evt.valid = 1'b0;
    vt_evt.vt = '0;
    vt_evt.evt = '0;
    vt_evt.sdh = 1'b0;
    idle_inputs();
    setup_config(1'b0);

    case (test_name)
      "counts": test_counts();
      "epoch":  test_epoch();
      "tca":    test_tca();
      "reset":  test_reset();
      "excdeg": test_excdeg();
      "excdeg_stream": test_excdeg_stream();
      "degeb":  test_degeb();
      "vt_counts": test_vt_counts(4);
      "vt_excdeg": test_vt_excdeg(12);
      "vt_tca": test_vt_tca();
      "burst_edge": test_burst_edge();
      "sfsd_tca": test_sfsd_tca();
      "access_meet": test_access_meet();
      "reset_sweep": test_reset_sweep();
      "reset_values": test_reset_values();
      "restart": test_restart();
      "visit_meet": test_visit_meet();
      "sweep_meet": test_sweep_meet();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase

    if (errors == 0) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $error("%0d mismatches", errors);
      $display("TEST %s FAIL", test_name);
    end
    $finish;
  end

endmodule

// Low-order processor testbench

module tb_lo;
  import aoh_pkg::*;
  import lo_model_pkg::*;

  localparam int FRAME_CYCLES = CYCLES_PER_FRAME;
  localparam int MF_CYCLES = 4 * CYCLES_PER_FRAME;
  localparam int SWEEP_CYCLES = 1348;
  localparam int TRACE_LATENCY = 4096;
  localparam int RECORD_DELAY = 4;
  localparam int H4_DELAY = 3;
  localparam int SPE_BYTES = 783;
  localparam int NONE = 0;
  localparam int INC = 1;
  localparam int DEC = 2;
  localparam int NEW = 3;

  // Region 9 and 15 offsets
  localparam int R_LO_CFG = 'h0000;
  localparam int R_LO_STATUS = 'h0004;
  localparam int R_CA_ENABLE = 'h0008;
  localparam int R_J2_SELECT = 'h000C;
  localparam int R_SLOT_MF = 'h0100;
  localparam int R_VT_CFG = 'h0400;
  localparam int R_VT_STATUS = 'h1900;
  localparam int R_VT_POINTER = 'h2E00;
  localparam int R_VT_PJE = 'h4300;
  localparam int R_J2_EXP = 'h5800;
  localparam int R_J2_ACC = 'hAC00;
  localparam int R_TX_CFG = 'h0000;
  localparam int R_TX_STATUS = 'h0004;
  localparam int R_TX_VT_CFG = 'h1000;

  // Stimulus commands of a VT, taken at its V1 byte
  typedef enum int {
    E_INC,
    E_DEC,
    E_NDF,
    E_NEW,
    E_AIS,
    E_WORD,
    E_LABEL,
    E_RDI,
    E_RFI,
    E_ERDI,
    E_EXT,
    E_EXT_BREAK,
    E_BIP,
    E_J2
  } cmd_e;

  typedef struct {
    int mf;
    cmd_e cmd;
    int value;
    int adjust;
  } event_t;

  typedef struct {
    longint due;
    int vt;
    vt_evt_t evt;
  } expected_t;

  typedef struct {
    longint due;
    int round;
    logic [1:0] phase;
    bit lom;
  } h4_rec_t;

  logic rx_clk = 1'b0;
  logic tx_clk = 1'b0;
  logic rx_rst_n = 1'b0;
  logic tx_rst_n = 1'b0;

  always #1 rx_clk = ~rx_clk;
  always #1.0001 tx_clk = ~tx_clk;

  aoh_cfg_if cfg_rx ();
  aoh_cfg_if cfg_tx ();
  aoh_reg_if regs ();
  aoh_reg_if regs_tx ();
  aoh_rx_stream_if stream ();
  aoh_h4_if h4 ();
  aoh_lo_drop_if drop ();
  aoh_vt_evt_if vt_evt ();
  aoh_lo_add_if add ();
  aoh_vt_ca_if vt_ca ();

  aoh_lo dut (
      .rx_clk  (rx_clk),
      .rx_rst_n(rx_rst_n),
      .tx_clk  (tx_clk),
      .tx_rst_n(tx_rst_n),
      .cfg_rx  (cfg_rx),
      .cfg_tx  (cfg_tx),
      .regs    (regs),
      .regs_tx (regs_tx),
      .in      (stream),
      .h4      (h4),
      .drop    (drop),
      .vt_evt  (vt_evt),
      .add     (add),
      .vt_ca   (vt_ca)
  );

  // Test settings
  string test_name;
  int seed;
  int run_mfs;
  bit sdh;
  bit mode_768;
  int sts48;
  int port;
  bit vote_8of10;
  int errors;
  int max_errors_shown;
  longint now;
  bit running;
  int progress_mf;

  // Lane and mapping
  int lane;
  geometry_t geo;
  bit lo_enable;
  bit cfg_err;
  bit bad_map;
  logic [2:0] ca_enable;
  int ho_offset[ROUNDS];
  int phase_base;
  int ctab_kind[SPE_COLS];
  int ctab_local[SPE_COLS];
  int ctab_col[SPE_COLS];
  logic [31:0] filler;

  // LOM plan of one head, in SPE numbers
  int lom_round;
  int lom_from;
  int lom_to;

  // Receive domain state of the model
  longint clear_end;
  bit in_reset;
  bit hrec_valid[ROUNDS];
  logic [1:0] hrec_phase[ROUNDS];
  bit hrec_lom[ROUNDS];
  bit mf_valid[ROUNDS];
  bit placed[ROUNDS];
  logic [1:0] mf_frame[ROUNDS];
  bit mf_lom[ROUNDS];
  longint mf_change[ROUNDS];
  h4_rec_t h4_q[$];
  expected_t rec_q[$];

  // Transmitter of every VT
  int tx_ptr[VTS];
  int tx_cnt[VTS];
  bit tx_cnt_ok[VTS];
  byte_t tx_par[VTS];
  logic [15:0] tx_word[VTS];
  int tx_adj[VTS];
  int tx_new_ptr[VTS];
  int tx_ais_left[VTS];
  bit tx_ais[VTS];
  logic [2:0] tx_label[VTS];
  bit tx_rdi[VTS];
  bit tx_rfi[VTS];
  logic [2:0] tx_erdi[VTS];
  bit tx_ext_on[VTS];
  byte_t tx_ext[VTS];
  int tx_ext_break[VTS];
  int tx_k4_pos[VTS];
  int tx_j2_pos[VTS];
  int tx_j2_msg[VTS];
  int tx_bip_left[VTS];
  int tx_mf[VTS];
  event_t events[VTS][$];
  int rei_pct;
  int ber_ppm;
  int ber_vts;

  // Receiver model of every VT
  vptr_t rp[VTS];
  byte_t rx_v1[VTS];
  bit rx_v1_ok[VTS];
  logic [1:0] rx_ss[VTS];
  bit pend[VTS];
  bit pend_norm[VTS];
  int pend_active[VTS];
  int pend_adj[VTS];
  bit place_norm[VTS];
  int place_active[VTS];
  int place_adj[VTS];
  bit vc_started[VTS];
  bit vc_missed[VTS];
  byte_t vc_par[VTS];
  logic [2:0] label_cand[VTS];
  int label_run[VTS];
  logic [2:0] acc_label[VTS];
  bit label_valid[VTS];
  bit rdi[VTS];
  int rdi_run[VTS];
  bit rfi[VTS];
  int rfi_run[VTS];
  logic [2:0] erdi_cand[VTS];
  int erdi_run[VTS];
  logic [2:0] erdi[VTS];
  logic [10:0] ext_shift[VTS];
  bit ext_aligned[VTS];
  int ext_pos[VTS];
  int ext_miss[VTS];
  byte_t ext_bits[VTS];
  byte_t ext_cand[VTS];
  int ext_run[VTS];
  bit ext_valid[VTS];
  byte_t acc_ext[VTS];
  int acc_bip[VTS];
  int acc_rei[VTS];
  logic [4:0] act[VTS];
  longint pje_inc[VTS];
  longint pje_dec[VTS];

  // Register view of every VT as of its latest record
  logic [31:0] snap_status[VTS];
  logic [31:0] snap_pointer[VTS];

  // Trace engine model
  int t_pos[VTS];
  bit t_cr[VTS];
  bit t_aligned[VTS];
  bit t_mismatch[VTS];
  bit t_differ[VTS];
  bit t_primed[VTS];
  int t_tim_run[VTS];
  int t_stable_run[VTS];
  bit t_tim[VTS];
  bit t_tim_old[VTS];
  longint t_tim_time[VTS];
  bit t_stable[VTS];
  bit t_stable_old[VTS];
  longint t_stable_time[VTS];
  longint t_last_byte[VTS];
  int t_complete[VTS];
  byte_t exp_mem[VTS][64];
  byte_t acc_mem[VTS][64];
  bit acc_written[VTS][64];

  // Receive configuration copy
  logic [2:0] cfg_exp_label[VTS];
  byte_t cfg_exp_ext[VTS];
  bit cfg_tim_en[VTS];

  // Expected marks of the word on the stream
  logic [LANES-1:0] exp_v5;
  logic [LANES-1:0] exp_ais;
  bit ais_free;
  bit drop_loose;
  int cur_vt;
  bit tx_v5_now;
  bit rx_v5_now;
  int v5_disagree;
  int fatal_errors;
  bit model_only;
  bit trace_regs;
  int trace_round;
  longint record_loose_until;

  // Statistics
  int records_seen;
  int v5_marks;
  int ais_marks;
  int unframed_ais_marks;
  int bip_total;
  int rei_total;
  int inc_seen;
  int dec_seen;
  int lop_records;
  int ais_records;
  int lom_records;
  int defect_records[8];
  longint ais_declared[VTS];
  longint ais_delay_max;
  int ais_delay_count;

  function automatic int mod(input longint a, input int m);
    longint r = a % m;
    return int'((r < 0) ? r + m : r);
  endfunction

  function automatic int vts_in_lane();
    return geo.vts_per_slot * ROUNDS;
  endfunction

  function automatic int head_of(input int round);
    return sdh ? round % 16 : round;
  endfunction

  task automatic fail(input string msg);
    errors++;
    if (errors <= max_errors_shown) $display("ERROR @%0d: %s", now, msg);
  endtask

  // Fixed tables of the SPE columns
  task automatic build_tables();
    for (int c = 0; c < SPE_COLS; c++) begin
      int i;
      int j;
      ctab_kind[c] = 0;
      ctab_local[c] = 0;
      ctab_col[c] = 0;
      if (!geo.tu12) begin
        if (c == 0) ctab_kind[c] = 0;
        else if (c == 29 || c == 58) ctab_kind[c] = 1;
        else begin
          i = c - 1 - int'(c > 29) - int'(c > 58);
          j = i / 7;
          ctab_kind[c] = 2;
          ctab_local[c] = 4 * (i % 7) + j % 4;
          ctab_col[c] = j / 4;
        end
      end else begin
        if (c < 3) ctab_kind[c] = (c == 0) ? 0 : 1;
        else begin
          i = c - 3;
          j = i / 7;
          ctab_kind[c] = 2;
          ctab_local[c] = 3 * (i % 7) + j % 3;
          ctab_col[c] = j / 3;
        end
      end
    end
  endtask

  // Messages of the J2 trace
  function automatic void make_message(input int vt, input int variant, output byte_t msg[64]);
    byte_t m16[16];
    for (int i = 0; i < 64; i++) msg[i] = 8'h00;
    if (sdh) begin
      for (int i = 1; i < 16; i++) m16[i] = byte_t'(32'h41 + ((vt + 7 * variant + 3 * i) % 26));
      m16[0] = 8'h80;
      m16[0] = {1'b1, crc7(m16)};
      for (int i = 0; i < 16; i++) msg[i] = m16[i];
    end else begin
      for (int i = 0; i < 62; i++) msg[i] = byte_t'(32'h30 + ((vt * 5 + variant * 11 + i) % 43));
      msg[62] = 8'h0D;
      msg[63] = 8'h0A;
    end
  endfunction

  function automatic byte_t message_byte(input int vt, input int variant, input int index);
    byte_t msg[64];
    make_message(vt, variant, msg);
    return msg[index];
  endfunction

  function automatic int trace_len();
    return sdh ? 16 : 64;
  endfunction

  // Reset the transmitter of every VT
  task automatic tx_init();
    for (int v = 0; v < VTS; v++) begin
      tx_ptr[v] = (v * 37 + seed * 11) % (geo.max_offset + 1);
      tx_cnt_ok[v] = 0;
      tx_par[v] = 8'h00;
      tx_adj[v] = NONE;
      tx_ais_left[v] = 0;
      tx_ais[v] = 0;
      tx_label[v] = 3'b001 + 3'(v % 2);
      if (tx_label[v] == 3'b010) tx_label[v] = 3'b100;
      tx_rdi[v] = 0;
      tx_rfi[v] = 0;
      tx_erdi[v] = 3'b001;
      tx_ext_on[v] = 0;
      tx_ext[v] = 8'h00;
      tx_ext_break[v] = 0;
      tx_k4_pos[v] = 0;
      tx_j2_pos[v] = trace_len() - 6;
      tx_j2_msg[v] = v % 3;
      tx_bip_left[v] = 0;
      tx_mf[v] = 0;
      tx_word[v] = {4'b0110, geo.ss, 10'(tx_ptr[v])};
      events[v].delete();
    end
  endtask

  // Clear the receive state of every VT, as after the sweep
  task automatic model_restart(input bit full_reset);
    for (int v = 0; v < VTS; v++) begin
      rp[v] = vptr_restart();
      rx_v1_ok[v] = 0;
      if (full_reset) rx_ss[v] = 2'b00;
      pend[v] = 0;
      place_norm[v] = 0;
      place_active[v] = 0;
      place_adj[v] = NONE;
      vc_started[v] = 0;
      vc_missed[v] = 1;
      label_run[v] = 0;
      label_cand[v] = 3'b000;
      acc_label[v] = 3'b000;
      label_valid[v] = 0;
      rdi[v] = 0;
      rdi_run[v] = 0;
      rfi[v] = 0;
      rfi_run[v] = 0;
      erdi[v] = 3'b000;
      erdi_cand[v] = 3'b000;
      erdi_run[v] = 0;
      ext_shift[v] = '0;
      ext_aligned[v] = 0;
      ext_pos[v] = 0;
      ext_miss[v] = 0;
      ext_run[v] = 0;
      ext_valid[v] = 0;
      acc_ext[v] = 8'h00;
      acc_bip[v] = 0;
      acc_rei[v] = 0;
      act[v] = action(sdh, ca_enable, 0, 1, 0, 0, 0, 0, 0);
      t_pos[v] = 0;
      t_cr[v] = 0;
      t_aligned[v] = 0;
      t_mismatch[v] = 0;
      t_differ[v] = 0;
      t_primed[v] = 0;
      t_tim_run[v] = 0;
      t_stable_run[v] = 0;
      t_tim[v] = 0;
      t_tim_old[v] = 0;
      t_tim_time[v] = now;
      t_stable[v] = 0;
      t_stable_old[v] = 0;
      t_stable_time[v] = now;
      t_complete[v] = 0;
      ais_declared[v] = -1;
      if (full_reset) begin
        pje_inc[v] = 0;
        pje_dec[v] = 0;
        cfg_exp_label[v] = 3'b001;
        cfg_exp_ext[v] = 8'h00;
        cfg_tim_en[v] = 0;
      end
      snap_status[v] = 32'h2;
      // A cleared VT shows the server code on both standards
      snap_pointer[v] = {11'd0, 3'b101, act[v][3], act[v][4], 8'd0, 8'd0};
    end
    for (int r = 0; r < ROUNDS; r++) begin
      hrec_valid[r] = 0;
      hrec_phase[r] = 2'd0;
      hrec_lom[r] = 0;
      mf_valid[r] = 0;
      placed[r] = 0;
      mf_frame[r] = 2'd0;
      mf_lom[r] = 0;
      mf_change[r] = now;
    end
    rec_q.delete();
  endtask

  // Line configuration from the test settings
  task automatic set_port_config();
    cfg_rx.mode = mode_768 ? LINE_1X768 : LINE_4X192;
    cfg_tx.mode = cfg_rx.mode;
    for (int p = 0; p < PORTS; p++) begin
      bit port_sdh = (mode_768 || p == port) ? sdh : (p % 2 == 1);
      cfg_rx.std[p] = port_sdh ? STD_SDH : STD_SONET;
      cfg_rx.vote_8of10[p] = vote_8of10;
      cfg_rx.restart[p] = 1'b0;
      cfg_tx.std[p] = cfg_rx.std[p];
      cfg_tx.vote_8of10[p] = vote_8of10;
      cfg_tx.restart[p] = 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      int lp = mode_768 ? 0 : l / 4;
      for (int r = 0; r < STS3_PER_LANE; r++) begin
        cfg_rx.ctype[l][r] = (cfg_rx.std[lp] == STD_SDH) ? CT_STS3C : CT_STS1;
        cfg_tx.ctype[l][r] = cfg_rx.ctype[l][r];
      end
    end
    if (bad_map) cfg_rx.ctype[lane][5] = sdh ? CT_STS1 : CT_STS3C;
    cfg_err = bad_map;
  endtask

  function automatic logic [31:0] lo_cfg_value();
    return {23'd0, lo_enable, 2'd0, 2'(port), 4'(sts48)};
  endfunction

  function automatic bit lane_active();
    return lo_enable && !cfg_err && !in_reset;
  endfunction

  //--------------------------------------------------------------------------
  // Register access

  int reg_latency_max;

  task automatic bus(input bit tx_region, input bit we, input int addr, input logic [31:0] wdata,
                     input int bound, output logic [31:0] rdata);
    int waited = 0;
    bit done = 0;
    rdata = '0;
    if (model_only) begin
      @(posedge rx_clk);
      return;
    end
    if (!tx_region) begin
      @(posedge rx_clk);
      regs.req <= 1'b1;
      regs.we <= we;
      regs.addr <= 16'(addr);
      regs.wdata <= wdata;
      @(posedge rx_clk);
      regs.req <= 1'b0;
      while (!done) begin
        if (regs.ack) begin
          done  = 1;
          rdata = regs.rdata;
          if (regs.err) fail($sformatf("region 9 offset 0x%04h answered with err", addr));
          if (waited > bound)
            fail($sformatf("region 9 offset 0x%04h answered after %0d cycles, bound %0d", addr,
                           waited, bound));
          if (waited > reg_latency_max) reg_latency_max = waited;
        end else begin
          waited++;
          if (waited > 3000) begin
            fail($sformatf("region 9 offset 0x%04h not answered", addr));
            done  = 1;
            rdata = '0;
          end else @(posedge rx_clk);
        end
      end
    end else begin
      @(posedge tx_clk);
      regs_tx.req <= 1'b1;
      regs_tx.we <= we;
      regs_tx.addr <= 16'(addr);
      regs_tx.wdata <= wdata;
      @(posedge tx_clk);
      regs_tx.req <= 1'b0;
      while (!done) begin
        if (regs_tx.ack) begin
          done  = 1;
          rdata = regs_tx.rdata;
          if (regs_tx.err) fail($sformatf("region 15 offset 0x%04h answered with err", addr));
          if (waited > bound)
            fail($sformatf("region 15 offset 0x%04h answered after %0d cycles", addr, waited));
        end else begin
          waited++;
          if (waited > 3000) begin
            fail($sformatf("region 15 offset 0x%04h not answered", addr));
            done  = 1;
            rdata = '0;
          end else @(posedge tx_clk);
        end
      end
    end
  endtask

  // Bound of an access: single registers, per-VT tables, trace windows
  function automatic int bound_of(input int addr);
    if (addr >= R_J2_EXP) return (now < clear_end + 16) ? 2000 : 12;
    if (addr >= R_VT_CFG) return (now < clear_end + 16) ? 2000 : 5;
    return 2;
  endfunction

  task automatic reg_write(input int addr, input logic [31:0] wdata);
    logic [31:0] unused;
    bus(0, 1, addr, wdata, bound_of(addr), unused);
  endtask

  task automatic reg_read(input int addr, output logic [31:0] rdata);
    bus(0, 0, addr, '0, bound_of(addr), rdata);
  endtask

  task automatic reg_expect(input int addr, input logic [31:0] mask, input logic [31:0] value,
                            input string what);
    logic [31:0] got;
    if (model_only) return;
    reg_read(addr, got);
    if (trace_regs) $display("read @%0d offset 0x%04h: 0x%08h, expected 0x%08h", now, addr, got, value);
    if ((got & mask) !== (value & mask))
      fail($sformatf("%s: offset 0x%04h read 0x%08h, expected 0x%08h (mask 0x%08h)", what, addr,
                     got, value, mask));
  endtask

  // Wait for the transport overhead columns, where no VT byte, record or H4 record falls
  task automatic wait_quiet(input int need);
    forever begin
      @(posedge rx_clk);
      if (((now / 48) % COLS) < 3 && ((now / 48) % COLS) * 48 + now % 48 >= 8 &&
          ((now / 48) % COLS) * 48 + now % 48 + need < 140)
        break;
    end
  endtask

  task automatic wait_mfs(input int mfs);
    repeat (mfs) repeat (MF_CYCLES) @(posedge rx_clk);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge rx_clk);
  endtask

  // Restart of the model at a quiet point, for a change of LO_CFG, a map or a standard
  task automatic write_lo_cfg(input bit enable);
    logic [31:0] value;
    wait_quiet(8);
    value = {23'd0, enable, 2'd0, 2'(port), 4'(sts48)};
    reg_write(R_LO_CFG, value);
    lo_enable = enable;
    model_restart(0);
    clear_end = now + SWEEP_CYCLES;
  endtask

  task automatic write_vt_cfg(input int vt, input logic [2:0] label, input byte_t ext,
                              input bit tim_en);
    wait_quiet(10);
    reg_write(R_VT_CFG + 4 * vt, {15'd0, tim_en, ext, 5'd0, label});
    cfg_exp_label[vt] = label;
    cfg_exp_ext[vt] = ext;
    cfg_tim_en[vt] = tim_en;
  endtask

  task automatic write_expected_trace(input int vt, input int variant);
    byte_t msg[64];
    make_message(vt, variant, msg);
    wait_quiet(16);
    reg_write(R_J2_SELECT, vt);
    for (int w = 0; w < trace_len() / 4; w++) begin
      wait_quiet(16);
      reg_write(R_J2_EXP + 4 * w, {msg[4*w+3], msg[4*w+2], msg[4*w+1], msg[4*w]});
    end
    for (int i = 0; i < 64; i++) exp_mem[vt][i] = (i < trace_len()) ? msg[i] : 8'h00;
  endtask

  // Accepted trace read back against the model, when no J2 byte of the VT is in flight
  task automatic check_accepted_trace(input int vt);
    logic [31:0] got;
    if (model_only) return;
    while (now - t_last_byte[vt] < TRACE_LATENCY + 64) @(posedge rx_clk);
    wait_quiet(16);
    reg_write(R_J2_SELECT, vt);
    for (int w = 0; w < trace_len() / 4; w++) begin
      logic [31:0] want;
      bit known = 1;
      for (int k = 0; k < 4; k++) begin
        want[8*k+:8] = acc_mem[vt][4*w+k];
        if (!acc_written[vt][4*w+k]) known = 0;
      end
      wait_quiet(16);
      reg_read(R_J2_ACC + 4 * w, got);
      if (known && got !== want)
        fail($sformatf("J2_ACC of VT %0d word %0d read 0x%08h, expected 0x%08h", vt, w, got, want));
    end
  endtask

  // Status and pointer of one VT against the model
  task automatic check_vt_regs(input int vt);
    logic [31:0] got;
    logic [31:0] want;
    logic [31:0] mask;
    int r = (vt / geo.vts_per_slot);
    if (model_only) return;
    wait_quiet(12);
    reg_read(R_VT_STATUS + 4 * vt, got);
    want = snap_status[vt];
    mask = 32'h01FF_FFBB;
    if (now - mf_change[r] > 64) begin
      mask[2] = 1'b1;
      want[2] = mf_valid[r] && mf_lom[r];
    end
    if ((got & mask) !== (want & mask))
      fail($sformatf("VT_STATUS of VT %0d read 0x%08h, expected 0x%08h (mask 0x%08h)", vt, got,
                     want, mask));
    if (got[6] !== t_tim[vt] && !(now - t_tim_time[vt] < TRACE_LATENCY && got[6] === t_tim_old[vt]))
      fail($sformatf("VT_STATUS.TIM of VT %0d read %0d, expected %0d", vt, got[6], t_tim[vt]));
    if (got[26] !== t_stable[vt] &&
        !(now - t_stable_time[vt] < TRACE_LATENCY && got[26] === t_stable_old[vt]))
      fail($sformatf("VT_STATUS.TRACE_STABLE of VT %0d read %0d, expected %0d", vt, got[26],
                     t_stable[vt]));
    wait_quiet(12);
    reg_read(R_VT_POINTER + 4 * vt, got);
    if (got !== snap_pointer[vt])
      fail($sformatf("VT_POINTER of VT %0d read 0x%08h, expected 0x%08h", vt, got,
                     snap_pointer[vt]));
  endtask

  task automatic check_pje(input int vt);
    logic [31:0] got;
    logic [31:0] want;
    if (model_only) return;
    wait_quiet(12);
    want = {16'(pje_dec[vt] > 65535 ? 65535 : pje_dec[vt]),
            16'(pje_inc[vt] > 65535 ? 65535 : pje_inc[vt])};
    reg_read(R_VT_PJE + 4 * vt, got);
    pje_inc[vt] = 0;
    pje_dec[vt] = 0;
    if (got !== want)
      fail($sformatf("VT_PJE of VT %0d read 0x%08h, expected 0x%08h", vt, got, want));
  endtask

  task automatic check_status_reg();
    logic [31:0] want;
    wait_quiet(8);
    want = {23'd0, sdh, 4'(lane), 1'b0, now < clear_end, lo_enable && !cfg_err && now >= clear_end,
            cfg_err};
    reg_expect(R_LO_STATUS, 32'h0000_01F7, want, "LO_STATUS");
  endtask

  task automatic check_slot_mf();
    for (int r = 0; r < ROUNDS; r++) begin
      logic [31:0] want;
      wait_quiet(8);
      want = {28'd0, mf_lom[r] && mf_valid[r], mf_valid[r], mf_frame[r]};
      if (!mf_valid[r]) want = 32'h0;
      reg_expect(R_SLOT_MF + 4 * r, 32'hF, want, $sformatf("SLOT_MF[%0d]", r));
    end
  endtask

  //--------------------------------------------------------------------------
  // Transmitter

  // Take the commands of a VT at its V1 byte and choose its V1V2 word
  task automatic tx_plan(input int v);
    logic [9:0] p;
    int adj = NONE;
    logic [15:0] word;
    bit custom = 0;
    tx_mf[v]++;
    if (tx_ais_left[v] > 0) tx_ais_left[v]--;
    while (events[v].size() > 0 && events[v][0].mf <= tx_mf[v]) begin
      event_t e = events[v].pop_front();
      unique case (e.cmd)
        E_INC: adj = INC;
        E_DEC: adj = DEC;
        E_NDF: begin
          adj = NEW;
          tx_new_ptr[v] = e.value;
          word = {4'b1001, geo.ss, 10'(e.value)};
          custom = 1;
        end
        E_NEW: begin
          adj = NEW;
          tx_new_ptr[v] = e.value;
        end
        E_AIS: tx_ais_left[v] = e.value;
        E_WORD: begin
          custom = 1;
          p = 10'(tx_ptr[v]);
          if (e.value == -1) begin
            word = {4'b0110, geo.ss, p ^ I_MASK};
            adj  = NONE;
          end else if (e.adjust == -1) begin
            word = {4'b0110, geo.ss, p ^ e.value[9:0]};
            adj = vote(int'(p ^ e.value[9:0]), int'(p), vote_8of10, 1) ? INC :
                  vote(int'(p ^ e.value[9:0]), int'(p), vote_8of10, 0) ? DEC : NONE;
          end else begin
            word = 16'(e.value);
            adj  = e.adjust;
          end
        end
        E_LABEL: tx_label[v] = 3'(e.value);
        E_RDI: tx_rdi[v] = e.value[0];
        E_RFI: tx_rfi[v] = e.value[0];
        E_ERDI: tx_erdi[v] = 3'(e.value);
        E_EXT: begin
          tx_ext_on[v] = e.value >= 0;
          tx_ext[v] = byte_t'(e.value);
        end
        E_EXT_BREAK: tx_ext_break[v] = e.value;
        E_BIP: tx_bip_left[v] = e.value;
        E_J2: tx_j2_msg[v] = e.value;
        default: ;
      endcase
    end
    tx_ais[v] = tx_ais_left[v] > 0;
    p = 10'(tx_ptr[v]);
    if (!custom) begin
      unique case (adj)
        INC: word = {4'b0110, geo.ss, p ^ I_MASK};
        DEC: word = {4'b0110, geo.ss, p ^ D_MASK};
        NEW: word = {4'b0110, geo.ss, 10'(tx_new_ptr[v])};
        default: word = {4'b0110, geo.ss, p};
      endcase
    end
    if (tx_ais[v]) begin
      word = 16'hFFFF;
      adj  = NONE;
    end
    tx_word[v] = word;
    tx_adj[v]  = adj;
  endtask

  function automatic int offset_of(input int f, input int b);
    int block = (f == 0) ? 3 : f - 1;
    return block * geo.per_frame + b - 1;
  endfunction

  // Next VC byte of a VT as sent, with its BIP-2 and overhead
  task automatic tx_vc_byte(input int v, input int f, input int b, output byte_t data);
    int idx;
    if (!tx_cnt_ok[v]) begin
      tx_cnt[v] = mod(offset_of(f, b) - tx_ptr[v], geo.vc_bytes);
      tx_cnt_ok[v] = 1;
    end
    idx = tx_cnt[v];
    tx_v5_now = idx == 0;
    if (idx == 0) begin
      data = {bip2(tx_par[v]), 1'b0, sdh ? 1'b0 : tx_rfi[v], tx_label[v], tx_rdi[v]};
      if (rei_pct > 0 && int'($urandom_range(0, 99)) < rei_pct) data[5] = 1'b1;
      tx_par[v] = data;
    end else begin
      if (idx == geo.j2_pos) begin
        data = message_byte(v, tx_j2_msg[v], tx_j2_pos[v]);
        tx_j2_pos[v] = (tx_j2_pos[v] + 1) % trace_len();
      end else if (idx == geo.k4_pos) begin
        bit ext_bit = 0;
        if (tx_ext_on[v]) begin
          ext_bit = ext_sequence_bit(tx_k4_pos[v], tx_ext[v]);
          if (tx_ext_break[v] > 0 && tx_k4_pos[v] == 5) begin
            ext_bit = !ext_bit;
            tx_ext_break[v]--;
          end
        end
        data = {ext_bit, 3'(filler[2:0]), sdh ? 3'b000 : tx_erdi[v], filler[3]};
        tx_k4_pos[v] = (tx_k4_pos[v] + 1) % 32;
      end else begin
        data = filler[15:8];
      end
      tx_par[v] = tx_par[v] ^ data;
    end
    tx_cnt[v] = (tx_cnt[v] + 1) % geo.vc_bytes;
  endtask

  // One byte of a VT as sent, line errors included
  task automatic tx_byte(input int v, input int f, input int b, output byte_t data,
                         output bit payload);
    payload = 0;
    if (b == 0) begin
      unique case (f)
        0: begin
          tx_plan(v);
          data = tx_word[v][15:8];
        end
        1: begin
          data = tx_word[v][7:0];
          if (tx_adj[v] == NEW) begin
            tx_ptr[v] = tx_new_ptr[v];
            tx_cnt[v] = mod(-tx_ptr[v], geo.vc_bytes);
            tx_cnt_ok[v] = 1;
          end
        end
        2: begin
          if (tx_adj[v] == DEC) begin
            tx_ptr[v] = (tx_ptr[v] == 0) ? geo.max_offset : tx_ptr[v] - 1;
            tx_vc_byte(v, f, b, data);
          end else data = 8'h00;
          if (tx_adj[v] == INC) tx_ptr[v] = (tx_ptr[v] == geo.max_offset) ? 0 : tx_ptr[v] + 1;
        end
        default: data = 8'h00;
      endcase
    end else if (f == 2 && b == 1 && tx_adj[v] == INC) begin
      data = 8'h00;
    end else begin
      int idx = tx_cnt_ok[v] ? tx_cnt[v] : -1;
      tx_vc_byte(v, f, b, data);
      payload = idx != 0 && idx != geo.j2_pos && idx != geo.k4_pos && idx != -1;
      if (payload && tx_bip_left[v] > 0 && idx == 9) begin
        unique case (tx_bip_left[v] % 3)
          0: data = data ^ 8'h80;
          1: data = data ^ 8'hC0;
          default: data = data ^ 8'h44;
        endcase
        tx_bip_left[v]--;
      end
    end
    if (tx_ais[v]) data = 8'hFF;
  endtask

  //--------------------------------------------------------------------------
  // Receiver model

  task automatic trace_byte(input int v, input byte_t b);
    int p;
    bit last;
    bit aligned;
    bit line_end;
    bit mismatch;
    bit differ;
    bit fmt16 = sdh;
    t_last_byte[v] = now;
    line_end = t_cr[v] && b == 8'h0A;
    if (fmt16) begin
      p = b[7] ? 0 : t_pos[v] % 16;
      aligned = b[7] || t_aligned[v];
      last = (p == 15);
      t_pos[v] = (p + 1) % 16;
      t_aligned[v] = aligned;
    end else begin
      p = t_pos[v];
      aligned = t_aligned[v];
      last = (p == 63);
      t_pos[v] = line_end ? 0 : (p + 1) % 64;
      t_aligned[v] = aligned || line_end;
    end
    t_cr[v] = !fmt16 && b == 8'h0D;
    mismatch = (p != 0 && t_mismatch[v]) || b != exp_mem[v][p];
    differ = (p != 0 && t_differ[v]) || !acc_written[v][p] || b != acc_mem[v][p];
    if (last && aligned) begin
      bit tim_before = t_tim[v];
      bit stable_before = t_stable[v];
      t_complete[v]++;
      if (!cfg_tim_en[v]) begin
        t_tim[v] = 0;
        t_tim_run[v] = 0;
      end else if (mismatch != t_tim[v]) begin
        t_tim_run[v]++;
        if (t_tim_run[v] == 3) begin
          t_tim[v] = mismatch;
          t_tim_run[v] = 0;
        end
      end else t_tim_run[v] = 0;
      if (!t_primed[v] || differ) t_stable_run[v] = 0;
      else if (t_stable_run[v] < 3) t_stable_run[v]++;
      t_stable[v] = t_stable_run[v] >= 2;
      t_primed[v] = 1;
      if (t_tim[v] != tim_before) begin
        t_tim_old[v]  = tim_before;
        t_tim_time[v] = now;
      end
      if (t_stable[v] != stable_before) begin
        t_stable_old[v]  = stable_before;
        t_stable_time[v] = now;
      end
    end
    t_mismatch[v] = mismatch;
    t_differ[v] = differ;
    acc_mem[v][p] = b;
    acc_written[v][p] = 1;
  endtask

  task automatic k4_byte(input int v, input byte_t b);
    if (!sdh) begin
      if (b[3:1] == erdi_cand[v]) begin
        if (erdi_run[v] < 10) erdi_run[v]++;
      end else begin
        erdi_cand[v] = b[3:1];
        erdi_run[v]  = 1;
      end
      if (erdi_run[v] >= 10) erdi[v] = erdi_cand[v];
    end
    if (label_valid[v] && acc_label[v] == 3'b101) begin
      ext_shift[v] = {ext_shift[v][9:0], b[7]};
      if (!ext_aligned[v]) begin
        if (ext_shift[v] == 11'b011_1111_1110) begin
          ext_aligned[v] = 1;
          ext_pos[v] = 10;
          ext_miss[v] = 0;
        end
      end else begin
        ext_pos[v] = (ext_pos[v] + 1) % 32;
        if (ext_pos[v] >= 11 && ext_pos[v] <= 18) ext_bits[v] = {ext_bits[v][6:0], b[7]};
        if (ext_pos[v] == 18) begin
          if (ext_run[v] > 0 && ext_bits[v] == ext_cand[v]) begin
            if (ext_run[v] < 5) ext_run[v]++;
          end else begin
            ext_cand[v] = ext_bits[v];
            ext_run[v]  = 1;
          end
          if (ext_run[v] >= 5) begin
            ext_valid[v] = 1;
            acc_ext[v] = ext_cand[v];
          end
        end
        if (ext_pos[v] == 10) begin
          if (ext_shift[v] == 11'b011_1111_1110) ext_miss[v] = 0;
          else begin
            ext_miss[v]++;
            if (ext_miss[v] >= 2) begin
              ext_aligned[v] = 0;
              ext_miss[v] = 0;
              ext_run[v] = 0;
            end
          end
        end
      end
    end
  endtask

  task automatic v5_byte(input int v, input byte_t b);
    int runs = sdh ? 5 : 10;
    if (vc_started[v] && !vc_missed[v]) begin
      logic [1:0] d = bip2(vc_par[v]) ^ b[7:6];
      acc_bip[v] += int'(d[0]) + int'(d[1]);
      bip_total += int'(d[0]) + int'(d[1]);
    end
    if (b[5]) begin
      acc_rei[v]++;
      rei_total++;
    end
    if (!sdh) begin
      if (b[4] != rfi[v]) begin
        rfi_run[v]++;
        if (rfi_run[v] >= 10) begin
          rfi[v] = b[4];
          rfi_run[v] = 0;
        end
      end else rfi_run[v] = 0;
    end
    if (b[3:1] == label_cand[v] && label_run[v] > 0) begin
      if (label_run[v] < 5) label_run[v]++;
    end else begin
      label_cand[v] = b[3:1];
      label_run[v]  = 1;
    end
    if (label_run[v] >= 5 && (!label_valid[v] || acc_label[v] != label_cand[v])) begin
      acc_label[v] = label_cand[v];
      label_valid[v] = 1;
      ext_aligned[v] = 0;
      ext_valid[v] = 0;
      ext_run[v] = 0;
      ext_miss[v] = 0;
      ext_shift[v] = '0;
    end
    if (b[0] != rdi[v]) begin
      rdi_run[v]++;
      if (rdi_run[v] >= runs) begin
        rdi[v] = b[0];
        rdi_run[v] = 0;
      end
    end else rdi_run[v] = 0;
  endtask

  // VC byte of a VT in NORM, placed by its offset from the active pointer
  task automatic vc_byte(input int v, input int offset, input byte_t b);
    int idx = mod(offset - place_active[v], geo.vc_bytes);
    if (idx == 0) begin
      v5_byte(v, b);
      vc_started[v] = 1;
      vc_missed[v] = 0;
      vc_par[v] = b;
      return;
    end
    vc_par[v] = vc_par[v] ^ b;
    if (idx == geo.j2_pos) trace_byte(v, b);
    if (idx == geo.k4_pos) k4_byte(v, b);
  endtask

  // Record of a VT for the V2 byte on the stream now
  task automatic build_record(input int v, input bit lom, input bit inc, input bit dec);
    expected_t e;
    logic [2:0] labels;
    labels = label_defects(label_valid[v], acc_label[v], cfg_exp_label[v], sdh, ext_valid[v],
                           acc_ext[v], cfg_exp_ext[v]);
    e.due = now + RECORD_DELAY;
    e.vt = v;
    e.evt = '0;
    e.evt.ais = rp[v].state == P_AIS;
    e.evt.lop = rp[v].state == P_LOP;
    e.evt.lom = lom;
    e.evt.uneq = labels[2];
    e.evt.plm = labels[1];
    e.evt.vc_ais = labels[0];
    e.evt.tim = t_tim[v];
    e.evt.rdi = rdi[v];
    e.evt.erdi = sdh ? 3'b000 : erdi[v];
    e.evt.rfi = sdh ? 1'b0 : rfi[v];
    e.evt.inc = inc;
    e.evt.dec = dec;
    e.evt.bip2_errors = lom ? 3'd0 : 3'(acc_bip[v] > 4 ? 4 : acc_bip[v]);
    e.evt.rei = lom ? 2'd0 : 2'(acc_rei[v] > 3 ? 3 : acc_rei[v]);
    acc_bip[v] = 0;
    acc_rei[v] = 0;
    rec_q.push_back(e);
  endtask

  // One byte of a VT at the receiver, with the marks expected on the drop bus
  task automatic rx_byte(input int v, input int r, input int b, input byte_t data,
                         output logic [1:0] marks);
    bit ais_mark;
    bit is_v5;
    int f = mf_frame[r];
    marks = 2'b00;
    if (!lane_active() || now < clear_end) return;
    ais_mark = placed[r] && (act[v][4] || mf_lom[r]);
    if (ais_mark && !mf_valid[r]) unframed_ais_marks++;
    marks = {1'b0, ais_mark};
    cur_vt = v;
    if (!mf_valid[r] || mf_lom[r]) begin
      vc_missed[v] = 1;
      if (b == 0 && f == 0) rx_v1_ok[v] = 0;
      if (b == 0 && f == 1 && mf_valid[r]) begin
        build_record(v, 1, 0, 0);
        rx_v1_ok[v] = 0;
      end
      return;
    end
    if (b == 0) begin
      unique case (f)
        0: begin
          rx_v1[v] = data;
          rx_v1_ok[v] = 1;
        end
        1: begin
          if (rx_v1_ok[v]) begin
            vptr_result_t res;
            res = vptr_step(rp[v], {rx_v1[v], data}, geo.max_offset, vote_8of10);
            rx_ss[v] = rx_v1[v][3:2];
            pend[v] = 1;
            pend_norm[v] = res.state == P_NORM;
            pend_active[v] = res.active;
            pend_adj[v] = res.inc ? INC : res.dec ? DEC : NONE;
            // Place a new offset from the byte after this V2, an adjustment from V3
            if (res.new_offset) begin
              place_norm[v] = 1;
              place_active[v] = res.active;
              place_adj[v] = NONE;
              vc_missed[v] = 1;
            end
            if (res.inc) pje_inc[v]++;
            if (res.dec) pje_dec[v]++;
            build_record(v, 0, res.inc, res.dec);
          end
          rx_v1_ok[v] = 0;
        end
        2: begin
          if (pend[v]) begin
            place_norm[v] = pend_norm[v];
            place_active[v] = pend_active[v];
            place_adj[v] = pend_adj[v];
            pend[v] = 0;
          end else place_adj[v] = NONE;
          if (place_norm[v] && place_adj[v] == DEC) begin
            is_v5 = place_active[v] == geo.per_frame - 1;
            rx_v5_now = is_v5;
            vc_byte(v, geo.per_frame - 1, data);
            marks = {is_v5 && !ais_mark, ais_mark};
          end else if (!place_norm[v]) vc_missed[v] = 1;
        end
        default: ;
      endcase
    end else if (f == 2 && b == 1 && place_adj[v] == INC) begin
      marks = {1'b0, ais_mark};
    end else if (!place_norm[v]) begin
      vc_missed[v] = 1;
    end else begin
      is_v5 = offset_of(f, b) == place_active[v];
      rx_v5_now = is_v5;
      vc_byte(v, offset_of(f, b), data);
      marks = {is_v5 && !ais_mark, ais_mark};
    end
  endtask

  //--------------------------------------------------------------------------
  // Stream generation

  task automatic make_word();
    int round = int'(now % ROUNDS);
    int col = int'((now / ROUNDS) % COLS);
    int row = int'((now / CYCLES_PER_ROW) % ROWS);
    longint frame = now / FRAME_CYCLES;
    qtime_t qt;
    int pos;
    int p;
    longint pf;
    longint spe_n;
    int s;
    int srow;
    int c;
    bit spe_mark;
    bit j1_mark;
    bit poh_mark;
    bit head;
    byte_t data;
    logic [1:0] marks;

    qt.fs = (row == 0 && col == 0 && round == 0);
    qt.row = 4'(row);
    qt.col = 7'(col);
    qt.round = 6'(round);
    exp_v5 = '0;
    exp_ais = '0;
    ais_free = 0;
    cur_vt = -1;
    drop_loose = (now >= clear_end - 8 && now < clear_end + 8);
    filler = filler ^ (filler << 13);
    filler = filler ^ (filler >> 17);
    filler = filler ^ (filler << 5);

    // Marks of the slot, the same in every lane
    p = ho_offset[round];
    head = !sdh || round < 16;
    spe_mark = 0;
    j1_mark = 0;
    poh_mark = 0;
    s = 0;
    spe_n = 0;
    if (col >= TOH_COLS) begin
      pos = ((row + 6) % 9) * 87 + col - 3;
      pf = (row >= 3) ? frame : frame - 1;
      spe_n = (pos >= p) ? pf : pf - 1;
      s = mod(pos - p, SPE_BYTES);
      spe_mark = 1;
      j1_mark = (s == 0);
      poh_mark = head && (s % 87 == 0);
    end
    srow = s / 87;
    c = s % 87;

    // H4 records due now
    h4.valid <= '0;
    while (h4_q.size() > 0 && h4_q[0].due <= now) begin
      h4_rec_t hr = h4_q.pop_front();
      for (int l = 0; l < LANES; l++) begin
        h4.valid[l] <= 1'b1;
        h4.round[l] <= 6'(hr.round);
        h4.phase[l] <= (l == lane) ? hr.phase : hr.phase + 2'd2;
        h4.lom[l] <= (l == lane) ? hr.lom : 1'b1;
      end
      if (hr.round == trace_round) $display("@%0d H4 record of round %0d phase %0d", now, hr.round, hr.phase);
      if (!in_reset) begin
        hrec_valid[hr.round] = 1;
        hrec_phase[hr.round] = hr.phase;
        hrec_lom[hr.round] = hr.lom;
      end
    end

    // Slot takes its multiframe at its J1 byte
    if (j1_mark && !in_reset) begin
      int hd = head_of(round);
      bit v_new = hrec_valid[hd];
      bit l_new = hrec_valid[hd] && hrec_lom[hd];
      if (v_new != mf_valid[round] || l_new != mf_lom[round] || hrec_phase[hd] != mf_frame[round])
        mf_change[round] = now;
      if (round == trace_round || hd == trace_round)
        $display("@%0d j1 of round %0d: head %0d record valid %0d phase %0d lom %0d", now, round, hd,
                 hrec_valid[hd], hrec_phase[hd], hrec_lom[hd]);
      mf_valid[round] = v_new;
      placed[round] = 1;
      mf_frame[round] = hrec_phase[hd];
      mf_lom[round] = l_new;
    end

    // Selected lane
    data = filler[31:24];
    if (col >= TOH_COLS) begin
      int f_tx = mod(spe_n + phase_base, 4);
      int kind = ctab_kind[c];
      if (kind == 2) begin
        int v = round * geo.vts_per_slot + ctab_local[c];
        int b = geo.cols * srow + ctab_col[c];
        bit payload;
        tx_v5_now = 0;
        rx_v5_now = 0;
        tx_byte(v, f_tx, b, data, payload);
        if (ber_ppm > 0 && v < ber_vts && int'($urandom_range(0, 999999)) < ber_ppm)
          data = data ^ (8'h01 << $urandom_range(0, 7));
        rx_byte(v, round, b, data, marks);
        if (lane_active() && place_norm[v] && !tx_ais[v] && !mf_lom[round] && tx_v5_now != rx_v5_now)
          v5_disagree++;
        exp_v5[lane] = marks[1];
        exp_ais[lane] = marks[0];
        // Free the AIS-V mark with a flag rather than x, which a two-state build reads as 0 or 1
        ais_free = drop_loose;
        if (marks[1]) v5_marks++;
        if (marks[0]) ais_marks++;
      end else if (head && c == 0) begin
        if (srow == 5) begin
          h4_rec_t hr;
          int next_f = mod(spe_n + 1 + phase_base, 4);
          data = {6'd0, 2'(next_f)};
          hr.due = now + H4_DELAY;
          hr.round = round;
          hr.phase = 2'(next_f);
          hr.lom = (round == lom_round || lom_round < 0) && spe_n + 1 >= lom_from &&
                   spe_n + 1 <= lom_to;
          h4_q.push_back(hr);
        end
      end else if (kind == 1) data = 8'h00;
    end

    for (int q = 0; q < QUARTERS; q++) begin
      stream.qt[q] <= qt;
      stream.hold[q] <= 1'b0;
    end
    for (int l = 0; l < LANES; l++) begin
      stream.data[l] <= (l == lane) ? data : byte_t'(filler >> (l % 4) * 8) ^ byte_t'(l);
      stream.spe[l] <= spe_mark;
      stream.j1[l] <= j1_mark;
      stream.poh[l] <= poh_mark;
      stream.v5[l] <= 1'b0;
    end
  endtask

  //--------------------------------------------------------------------------
  // Output checks

  // Test plan cover points: VT defect entries and exits and VT justifications per standard
  typedef enum int {
    VD_AIS,
    VD_LOP,
    VD_LOM,
    VD_UNEQ,
    VD_PLM,
    VD_VC_AIS,
    VD_TIM,
    VD_RDI,
    VD_RFI,
    VD_ERDI
  } vt_defect_e;

  covergroup cover_lo_defect with function sample (vt_defect_e defect, bit raised, bit on_sdh);
    defect_cp: coverpoint defect {
      bins ais_v = {VD_AIS};
      bins lop_v = {VD_LOP};
      bins lom = {VD_LOM};
      bins uneq_v = {VD_UNEQ};
      bins plm_v = {VD_PLM};
      bins vc_ais = {VD_VC_AIS};
      bins tim_v = {VD_TIM};
      bins rdi_v = {VD_RDI};
      bins rfi_v = {VD_RFI};
      bins erdi_v = {VD_ERDI};
    }
    edge_cp: coverpoint raised {bins exit = {0}; bins entry = {1};}
    std_cp: coverpoint on_sdh {bins sonet = {0}; bins sdh = {1};}
    vt_defect: cross defect_cp, edge_cp, std_cp;
  endgroup

  covergroup cover_lo_pointer with function sample (bit is_dec, bit on_sdh);
    event_cp: coverpoint is_dec {bins inc = {0}; bins dec = {1};}
    std_cp: coverpoint on_sdh {bins sonet = {0}; bins sdh = {1};}
    vt_pointer: cross event_cp, std_cp;
  endgroup

  cover_lo_defect cover_vt_defects = new;
  cover_lo_pointer cover_vt_pointers = new;
  logic [9:0] vt_defects_seen[VTS];
  bit vt_seen[VTS];

  function automatic void sample_record(input int v, input vt_evt_t record);
    logic [9:0] now;
    now = {record.erdi != 3'b001 && record.erdi != 3'b000, record.rfi, record.rdi, record.tim,
           record.vc_ais, record.plm, record.uneq, record.lom, record.lop, record.ais};
    if (vt_seen[v]) begin
      for (int d = 0; d < 10; d++) begin
        if (now[d] != vt_defects_seen[v][d]) cover_vt_defects.sample(vt_defect_e'(d), now[d], sdh);
      end
    end
    if (record.inc) cover_vt_pointers.sample(1'b0, sdh);
    if (record.dec) cover_vt_pointers.sample(1'b1, sdh);
    vt_defects_seen[v] = now;
    vt_seen[v] = 1'b1;
  endfunction

  task automatic check_record(input expected_t e, input bit model_view);
    vt_evt_t want = e.evt;
    vt_evt_t got = model_view ? e.evt : vt_evt.evt;
    int v = e.vt;
    if (got.tim !== want.tim && now - t_tim_time[v] < TRACE_LATENCY && got.tim === t_tim_old[v])
      want.tim = got.tim;
    want.ca = action(sdh, ca_enable, want.ais, want.lop, want.lom, want.uneq, want.plm,
                     want.vc_ais, want.tim);
    if (!model_view && (int'(vt_evt.vt) !== v || got !== want)) begin
      fail($sformatf("record VT %0d: got vt %0d %p, expected %p", v, vt_evt.vt, got, want));
    end else if (!model_view) begin
      sample_record(v, got);
    end
    records_seen++;
    if (want.lop) lop_records++;
    if (want.ais) ais_records++;
    if (want.lom) lom_records++;
    if (want.inc) inc_seen++;
    if (want.dec) dec_seen++;
    if (want.uneq) defect_records[0]++;
    if (want.plm) defect_records[1]++;
    if (want.vc_ais) defect_records[2]++;
    if (want.tim) defect_records[3]++;
    if (want.rdi) defect_records[4]++;
    if (want.rfi) defect_records[5]++;
    if (want.erdi != 3'b001 && want.erdi != 3'b000) defect_records[6]++;
    if (want.bip2_errors != 0) defect_records[7]++;
    if (want.ca.ais && !act[v][4]) ais_declared[v] = now;
    act[v] = want.ca;
    snap_status[v] = {5'd0, 1'b0, ext_aligned[v], ext_valid[v], acc_ext[v], label_valid[v],
                      acc_label[v], want.rfi, want.erdi, want.rdi, 1'b0, want.vc_ais, want.plm,
                      want.uneq, 1'b0, 2'(rp[v].state)};
    snap_pointer[v] = {11'd0, want.ca.erdi, want.ca.rdi, want.ca.ais, 6'd0, rx_ss[v],
                       8'(rp[v].active)};
  endtask

  task automatic check_word();
    if (model_only) begin
      while (rec_q.size() > 0 && rec_q[0].due <= now) check_record(rec_q.pop_front(), 1);
      return;
    end

    // Flops start from random values until the first reset edge
    if (now < 3) return;

    // Drop marks of the word on the stream
    for (int l = 0; l < LANES; l++) begin
      if (!(l == lane && ais_free) && drop.ais[l] !== exp_ais[l])
        fail($sformatf("drop.ais[%0d] %b, expected %b (row %0d col %0d round %0d)", l,
                       drop.ais[l], exp_ais[l], (now / CYCLES_PER_ROW) % ROWS,
                       (now / ROUNDS) % COLS, now % ROUNDS));
      if (drop.v5[l] !== exp_v5[l])
        fail($sformatf("drop.v5[%0d] %b, expected %b (row %0d col %0d round %0d)", l, drop.v5[l],
                       exp_v5[l], (now / CYCLES_PER_ROW) % ROWS, (now / ROUNDS) % COLS,
                       now % ROUNDS));
    end
    if (cur_vt >= 0 && drop.ais[lane] === 1'b1 && ais_declared[cur_vt] >= 0) begin
      longint delay = now - ais_declared[cur_vt];
      if (delay > ais_delay_max) ais_delay_max = delay;
      ais_delay_count++;
      ais_declared[cur_vt] = -1;
    end

    // Records due now
    if (vt_evt.valid === 1'b1) begin
      if ((rec_q.size() == 0 || rec_q[0].due != now) && now < record_loose_until) ;
      else if (rec_q.size() == 0 || rec_q[0].due != now)
        fail($sformatf("unexpected record for VT %0d %p", vt_evt.vt, vt_evt.evt));
      else check_record(rec_q.pop_front(), 0);
    end else if (vt_evt.valid !== 1'b0) begin
      fail($sformatf("vt_evt.valid is %b", vt_evt.valid));
    end
    while (rec_q.size() > 0 && rec_q[0].due <= now) begin
      expected_t e = rec_q.pop_front();
      fail($sformatf("missing record of VT %0d due @%0d", e.vt, e.due));
    end
  endtask

  always @(posedge rx_clk) begin
    if (running) begin
      check_word();
      if (errors > fatal_errors) begin
        $display("stopping after %0d errors", errors);
        $display("TEST %s FAIL", test_name);
        $fatal(1);
      end
      now++;
      make_word();
      if (now % MF_CYCLES == 0) begin
        progress_mf++;
        if (progress_mf % 4 == 0)
          $display("progress: %0d multiframes, %0d records, %0d errors", progress_mf,
                   records_seen, errors);
      end
    end
  end

  //--------------------------------------------------------------------------
  // Resets

  task automatic pulse_rx_reset(input int cycles);
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    in_reset = 1;
    repeat (cycles) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    in_reset = 0;
    lo_enable = 0;
    ca_enable = 3'b001;
    model_restart(1);
    clear_end = now + 1 + SWEEP_CYCLES;
  endtask

  //--------------------------------------------------------------------------
  // Test bodies

  `include "lo_tx.svh"
  `include "lo_tests.svh"

  initial begin
    longint dump_at;
    if ($value$plusargs("dump_at=%d", dump_at)) begin
      #(2 * dump_at);
      $dumpfile("build/lo_dump.vcd");
      $dumpvars(2, dut);
      #(2 * 2000);
      $dumpoff;
    end
  end

  initial begin
    int watchdog;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mfs=%d", run_mfs)) run_mfs = 0;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400;
    #(64'd2 * MF_CYCLES * watchdog);
    $display("ERROR: watchdog after %0d multiframes", watchdog);
    $display("TEST %s FAIL", test_name);
    $fatal(1);
  end

  initial begin
    string std_name;
    string mode_name;
    int vote;
    void'($urandom(seed));
    errors = 0;
    if (!$value$plusargs("show=%d", max_errors_shown)) max_errors_shown = 40;
    if (!$value$plusargs("max_errors=%d", fatal_errors)) fatal_errors = 500;
    model_only = $test$plusargs("model_only");
    trace_regs = $test$plusargs("trace_regs");
    if (!$value$plusargs("trace_round=%d", trace_round)) trace_round = -1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("std=%s", std_name)) std_name = "sonet";
    if (!$value$plusargs("mode=%s", mode_name)) mode_name = "192";
    if (!$value$plusargs("sts48=%d", sts48)) sts48 = 1;
    if (!$value$plusargs("port=%d", port)) port = 2;
    sdh = (std_name == "sdh");
    mode_768 = (mode_name == "768");
    if (!$value$plusargs("vote=%d", vote)) vote = sdh ? 0 : 1;
    vote_8of10 = vote != 0;
    if (mode_768) port = 0;
    lane = mode_768 ? (sts48 % 4) * 4 + sts48 / 4 : 4 * port + sts48;
    geo = geometry(sdh);
    build_tables();
    filler = 32'h1234_5678 ^ 32'(seed) * 32'h9E37_79B9;
    lom_round = -2;
    lom_from = 0;
    lom_to = -1;
    rei_pct = 0;
    ber_ppm = 0;
    ber_vts = 0;
    bad_map = 0;
    lo_enable = 0;
    ca_enable = 3'b001;
    phase_base = 4000 + int'($urandom_range(0, 3));
    for (int r = 0; r < ROUNDS; r++) begin
      automatic int hd = sdh ? r % 16 : r;
      if (r == hd) ho_offset[r] = int'($urandom_range(0, 782));
      else ho_offset[r] = ho_offset[hd];
    end
    $display("test %s seed %0d: %s, %s, STS-48 %0d of port %0d, lane %0d, %s vote", test_name,
             seed, sdh ? "SDH TU-12" : "SONET VT1.5", mode_768 ? "1 x STS-768" : "4 x STS-192",
             sts48, port, lane, vote_8of10 ? "8-of-10" : "majority");

    // Idle bus and reset
    regs.req = 1'b0;
    regs.we = 1'b0;
    regs.addr = '0;
    regs.wdata = '0;
    regs_tx.req = 1'b0;
    regs_tx.we = 1'b0;
    regs_tx.addr = '0;
    regs_tx.wdata = '0;
    add.pre_tag = '0;
    add.pre_spe = '0;
    add.pre_j1 = '0;
    add.add_data = '0;
    vt_ca.ca = '0;
    vt_ca.rei = 1'b0;
    h4.valid = '0;
    h4.round = '0;
    h4.phase = '0;
    h4.lom = '0;
    set_port_config();
    tx_init();
    in_reset = 1;
    now = 0;
    clear_end = 0;
    model_restart(1);
    for (int v = 0; v < VTS; v++) begin
      t_last_byte[v] = -100000;
      for (int i = 0; i < 64; i++) acc_written[v][i] = 0;
      make_message(v, 0, exp_mem[v]);
    end
    make_word();
    repeat (20) @(posedge rx_clk);
    running = 1;
    repeat (10) @(posedge rx_clk);
    tx_rst_n <= 1'b1;
    rx_rst_n <= 1'b1;
    in_reset = 0;
    clear_end = now + 1 + SWEEP_CYCLES;

    run_test();

    wait_cycles(64);
    running = 0;
    $display("records %0d (lop %0d, ais %0d, lom %0d, inc %0d, dec %0d), V5 marks %0d, AIS marks %0d",
             records_seen, lop_records, ais_records, lom_records, inc_seen, dec_seen, v5_marks,
             ais_marks);
    $display("defect records: uneq %0d plm %0d vc_ais %0d tim %0d rdi %0d rfi %0d erdi %0d bip %0d",
             defect_records[0], defect_records[1], defect_records[2], defect_records[3],
             defect_records[4], defect_records[5], defect_records[6], defect_records[7]);
    $display("V5 positions of the model and the transmitter differ %0d times", v5_disagree);
    $display("BIP-2 errors %0d, REI-V %0d, AIS-V delay max %0d cycles over %0d declarations",
             bip_total, rei_total, ais_delay_max, ais_delay_count);
    if (errors == 0) $display("TEST %s PASS", test_name);
    else begin
      $display("%0d errors", errors);
      $display("TEST %s FAIL", test_name);
      $fatal(1);
    end
    $finish;
  end

endmodule

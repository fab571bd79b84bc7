// Low-order receive registers (region 9)

module aoh_lo_regs
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
           aoh_cfg_if.snk                 cfg,
           aoh_reg_if.slave               regs,
    output lane_sel_t                     sel,
    output logic                          restart,
    output logic                          cfg_err,
    output logic             [       2:0] ca_enable,
    input  slot_mf_t         [ROUNDS-1:0] slot_mf,
    output logic                          vt_cfg_we,
    output vt_t                           vt_cfg_vt,
    output vt_cfg_t                       vt_cfg_data,
    output vt_rd_t                        ptr_rd,
    input  vt_ptr_status_t                ptr_rdata,
    output vt_rd_t                        poh_rd,
    input  vt_poh_status_t                poh_rdata,
    input  logic             [   VTS-1:0] tim,
    input  logic             [   VTS-1:0] trace_stable,
           aoh_reg_if.master              exp_win,
           aoh_reg_if.master              acc_win
);

  // The submodules write their last swept entry a cycle after this unit's count ends
  localparam int CLEAR_COUNT = CLEAR_CYCLES + 4;
  localparam int CLEAR_W = $clog2(CLEAR_COUNT + 1);
  localparam int PJE_MAX = 65535;
  localparam int STEP_W = 3;
  localparam logic [STEP_W-1:0] STEP_READ = STEP_W'(3);
  localparam logic [2:0] CA_ENABLE_RESET = LO_CA_ENABLE_RESET[2:0];

  typedef logic [PJE_TOTAL_W-1:0] pje_total_t;

  typedef enum logic [2:0] {
    AK_SINGLE = 3'd0,
    AK_VT_CFG = 3'd1,
    AK_VT_STATUS = 3'd2,
    AK_VT_POINTER = 3'd3,
    AK_VT_PJE = 3'd4,
    AK_J2_EXP = 3'd5,
    AK_J2_ACC = 3'd6
  } access_e;

  typedef struct packed {
    pje_total_t inc_total;
    pje_total_t dec_total;
  } snapshot_t;

  // Configuration registers
  logic [STS48_W-1:0] cfg_sts48;
  port_t cfg_port;
  logic cfg_enable;
  vt_t j2_select;

  // Lane selection
  lane_t lane_new;
  std_e std_new;
  logic fit_new;
  lane_t lane_q;
  mapping_e mapping_q;
  logic cfg_err_q;
  logic started;
  logic clearing;
  logic [CLEAR_W-1:0] clear_count;
  logic clear_keep;
  vt_t clear_vt;
  logic cfg_written;
  logic port_restart;

  // Access in progress
  logic busy;
  logic [STEP_W-1:0] step;
  logic acc_we;
  logic [REG_ADDR_W-1:0] acc_addr;
  logic [31:0] acc_wdata;
  access_e kind;
  vt_t vt;
  logic vt_ok;
  logic window_sent;
  logic [REG_ADDR_W-3:0] table_word;

  logic table_read;
  logic table_read_q;
  vt_cfg_t cfg_rd;
  vt_cfg_t cfg_q;
  logic cfg_we;
  vt_t cfg_waddr;
  vt_cfg_t cfg_wdata;
  snapshot_t snap_rd;
  snapshot_t snap_q;
  logic snap_we;
  vt_t snap_waddr;
  snapshot_t snap_wdata;
  round_t vt_round;
  logic [31:0] single_value;
  logic [31:0] table_value;
  pje_total_t inc_diff;
  pje_total_t dec_diff;

  // Find the lane, its mapping and whether the map fits
  assign lane_new = sts48_lane(cfg.mode, cfg_port, cfg_sts48);
  assign std_new  = cfg.std[lane_port(lane_new, cfg.mode)];

  always_comb begin
    fit_new = 1'b1;
    for (int k = 0; k < STS3_PER_LANE; k++) begin
      if (cfg.ctype[lane_new][k] != ((std_new == STD_SDH) ? CT_STS3C : CT_STS1)) begin
        fit_new = 1'b0;
      end
    end
  end

  assign port_restart = cfg.restart[lane_port(lane_q, cfg.mode)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_q <= '0;
      mapping_q <= MAP_VT15;
      cfg_err_q <= 1'b0;
      started <= 1'b0;
    end else begin
      lane_q <= lane_new;
      mapping_q <= (std_new == STD_SDH) ? MAP_TU12 : MAP_VT15;
      cfg_err_q <= !fit_new;
      started <= 1'b1;
    end
  end

  // Restart on a new lane, mapping or map fit, and on the port's restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart <= 1'b0;
    end else begin
      restart <= started && (cfg_written || port_restart || (lane_new != lane_q) ||
          (((std_new == STD_SDH) ? MAP_TU12 : MAP_VT15) != mapping_q) ||
          (!fit_new != cfg_err_q));
    end
  end

  // Hold the lane inactive while the tables are cleared
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_count <= '0;
      clear_keep <= 1'b0;
    end else if (restart) begin
      clearing <= 1'b1;
      clear_count <= '0;
      clear_keep <= clear_keep || !clearing;
    end else if (clearing) begin
      if (clear_count == CLEAR_W'(CLEAR_COUNT - 1)) begin
        clearing <= 1'b0;
      end
      clear_count <= clear_count + 1'b1;
    end
  end

  assign clear_vt = vt_t'(clear_count);
  assign cfg_err = cfg_err_q;
  assign sel.active = cfg_enable && !cfg_err_q && !clearing;
  assign sel.lane = lane_q;
  assign sel.mapping = mapping_q;

  // Take one access at a time; table accesses wait for the clearing sweep
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      step <= '0;
    end else if (regs.req) begin
      busy <= 1'b1;
      step <= '0;
    end else if (regs.ack) begin
      busy <= 1'b0;
    end else if (busy && !(clearing && kind != AK_SINGLE) && step != STEP_W'(7)) begin
      step <= step + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req) begin
      acc_we <= regs.we;
      acc_addr <= regs.addr;
      acc_wdata <= regs.wdata;
    end
  end

  // Decode the table or window of the access
  always_comb begin
    kind = AK_SINGLE;
    table_word = '0;
    if (acc_addr >= VT_CFG_BASE && acc_addr < VT_CFG_BASE + VT_TABLE_BYTES) begin
      kind = AK_VT_CFG;
      table_word = (REG_ADDR_W - 2)'((acc_addr - VT_CFG_BASE) >> 2);
    end else if (acc_addr >= VT_STATUS_BASE && acc_addr < VT_STATUS_BASE + VT_TABLE_BYTES) begin
      kind = AK_VT_STATUS;
      table_word = (REG_ADDR_W - 2)'((acc_addr - VT_STATUS_BASE) >> 2);
    end else if (acc_addr >= VT_POINTER_BASE && acc_addr < VT_POINTER_BASE + VT_TABLE_BYTES) begin
      kind = AK_VT_POINTER;
      table_word = (REG_ADDR_W - 2)'((acc_addr - VT_POINTER_BASE) >> 2);
    end else if (acc_addr >= VT_PJE_BASE && acc_addr < VT_PJE_BASE + VT_TABLE_BYTES) begin
      kind = AK_VT_PJE;
      table_word = (REG_ADDR_W - 2)'((acc_addr - VT_PJE_BASE) >> 2);
    end else if (acc_addr >= J2_EXP_BASE && acc_addr < J2_EXP_BASE + J2_WINDOW_BYTES) begin
      kind = AK_J2_EXP;
      table_word = (REG_ADDR_W - 2)'((acc_addr - J2_EXP_BASE) >> 2);
    end else if (acc_addr >= J2_ACC_BASE && acc_addr < J2_ACC_BASE + J2_WINDOW_BYTES) begin
      kind = AK_J2_ACC;
      table_word = (REG_ADDR_W - 2)'((acc_addr - J2_ACC_BASE) >> 2);
    end
  end

  assign vt = vt_t'(table_word);
  assign vt_ok = (table_word < (REG_ADDR_W - 2)'(VTS));
  assign table_read = busy && step == STEP_W'(1);

  // Write the configuration registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_sts48 <= '0;
      cfg_port <= '0;
      cfg_enable <= 1'b0;
      ca_enable <= CA_ENABLE_RESET;
      j2_select <= '0;
      cfg_written <= 1'b0;
    end else begin
      cfg_written <= 1'b0;
      if (busy && step == '0 && acc_we && kind == AK_SINGLE) begin
        unique case (acc_addr)
          LO_CFG: begin
            cfg_sts48 <= acc_wdata[3:0];
            cfg_port <= acc_wdata[5:4];
            cfg_enable <= acc_wdata[8];
            cfg_written <= (acc_wdata[3:0] != cfg_sts48) || (acc_wdata[5:4] != cfg_port) ||
                (acc_wdata[8] != cfg_enable);
          end
          LO_CA_ENABLE: ca_enable <= acc_wdata[2:0];
          LO_J2_SELECT: j2_select <= acc_wdata[VT_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Read the single registers
  always_comb begin
    single_value = '0;
    if (acc_addr >= SLOT_MF_BASE && acc_addr < SLOT_MF_BASE + REG_ADDR_W'(4 * ROUNDS)) begin
      single_value[3:0] = slot_mf[round_t'((acc_addr-SLOT_MF_BASE)>>2)];
    end else begin
      unique case (acc_addr)
        LO_CFG: begin
          single_value[3:0] = cfg_sts48;
          single_value[5:4] = cfg_port;
          single_value[8]   = cfg_enable;
        end
        LO_STATUS: begin
          single_value[0]   = cfg_err_q;
          single_value[1]   = sel.active;
          single_value[2]   = clearing;
          single_value[7:4] = lane_q;
          single_value[8]   = (mapping_q == MAP_TU12);
        end
        LO_CA_ENABLE: single_value[2:0] = ca_enable;
        LO_J2_SELECT: single_value[VT_W-1:0] = j2_select;
        default: ;
      endcase
    end
  end

  // Keep VT_CFG and send each write to the copies of the submodules
  always_comb begin
    cfg_we = busy && step == STEP_READ && acc_we && kind == AK_VT_CFG && vt_ok;
    cfg_waddr = vt;
    cfg_wdata.tim_en = acc_wdata[16];
    cfg_wdata.exp_ext_label = acc_wdata[15:8];
    cfg_wdata.exp_label = acc_wdata[2:0];
    if (clearing && !clear_keep) begin
      cfg_we = (clear_count < CLEAR_W'(VTS));
      cfg_waddr = clear_vt;
      cfg_wdata = VT_CFG_RESET;
    end
  end

  aoh_ram_1r1w #(
      .WIDTH($bits(vt_cfg_t)),
      .DEPTH(VTS)
  ) u_vt_cfg (
      .clk  (clk),
      .re   (table_read),
      .raddr(vt),
      .rdata(cfg_rd),
      .we   (cfg_we),
      .waddr(cfg_waddr),
      .wdata(cfg_wdata)
  );

  // Hold the words of the table reads, which a RAM macro gives only in the cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_read_q <= 1'b0;
    end else begin
      table_read_q <= table_read;
    end
  end

  always_ff @(posedge clk) begin
    if (table_read_q) begin
      cfg_q  <= cfg_rd;
      snap_q <= snap_rd;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vt_cfg_we <= 1'b0;
    end else begin
      vt_cfg_we <= busy && step == STEP_READ && acc_we && kind == AK_VT_CFG && vt_ok;
    end
  end

  always_ff @(posedge clk) begin
    vt_cfg_vt   <= cfg_waddr;
    vt_cfg_data <= cfg_wdata;
  end

  // Read the mirrors of the pipeline stages
  always_comb begin
    ptr_rd.req = busy && step == STEP_W'(1) && vt_ok &&
        (kind == AK_VT_STATUS || kind == AK_VT_POINTER || kind == AK_VT_PJE);
    ptr_rd.vt = vt;
    poh_rd.req = busy && step == STEP_W'(1) && vt_ok &&
        (kind == AK_VT_STATUS || kind == AK_VT_POINTER);
    poh_rd.vt = vt;
  end

  // Keep the totals of the last VT_PJE read
  always_comb begin
    snap_we = busy && step == STEP_READ && kind == AK_VT_PJE && vt_ok && !acc_we;
    snap_waddr = vt;
    snap_wdata.inc_total = ptr_rdata.inc_total;
    snap_wdata.dec_total = ptr_rdata.dec_total;
    if (clearing && !clear_keep) begin
      snap_we = (clear_count < CLEAR_W'(VTS));
      snap_waddr = clear_vt;
      snap_wdata = '0;
    end
  end

  aoh_ram_1r1w #(
      .WIDTH($bits(snapshot_t)),
      .DEPTH(VTS)
  ) u_snapshot (
      .clk  (clk),
      .re   (table_read),
      .raddr(vt),
      .rdata(snap_rd),
      .we   (snap_we),
      .waddr(snap_waddr),
      .wdata(snap_wdata)
  );

  assign inc_diff = ptr_rdata.inc_total - snap_q.inc_total;
  assign dec_diff = ptr_rdata.dec_total - snap_q.dec_total;

  // Find the round of the VT by multiplying with the reciprocal of 28 or 21
  always_comb begin
    logic [VT_W+12-1:0] product;
    if (mapping_q == MAP_TU12) begin
      product = (VT_W + 12)'(vt) * (VT_W + 12)'(3121);
    end else begin
      product = (VT_W + 12)'(vt) * (VT_W + 12)'(2341);
    end
    vt_round = round_t'(product >> 16);
    if (vt_round >= round_t'(ROUNDS)) begin
      vt_round = '0;
    end
  end

  // Read a table entry
  always_comb begin
    table_value = '0;
    if (vt_ok) begin
      unique case (kind)
        AK_VT_CFG: begin
          table_value[2:0]  = cfg_q.exp_label;
          table_value[15:8] = cfg_q.exp_ext_label;
          table_value[16]   = cfg_q.tim_en;
        end
        AK_VT_STATUS: begin
          table_value[1:0] = ptr_rdata.state;
          table_value[2] = slot_mf[vt_round].lom;
          table_value[3] = poh_rdata.uneq;
          table_value[4] = poh_rdata.plm;
          table_value[5] = poh_rdata.vc_ais;
          table_value[6] = tim[vt];
          table_value[7] = poh_rdata.rdi;
          table_value[10:8] = poh_rdata.erdi;
          table_value[11] = poh_rdata.rfi;
          table_value[14:12] = poh_rdata.acc_label;
          table_value[15] = poh_rdata.label_valid;
          table_value[23:16] = poh_rdata.acc_ext_label;
          table_value[24] = poh_rdata.ext_valid;
          table_value[25] = poh_rdata.ext_aligned;
          table_value[26] = trace_stable[vt];
        end
        AK_VT_POINTER: begin
          table_value[7:0] = ptr_rdata.pointer;
          table_value[9:8] = ptr_rdata.ss;
          table_value[16] = poh_rdata.ca.ais;
          table_value[17] = poh_rdata.ca.rdi;
          table_value[20:18] = poh_rdata.ca.erdi;
        end
        AK_VT_PJE: begin
          table_value[15:0]  = (inc_diff > pje_total_t'(PJE_MAX)) ? 16'hFFFF : inc_diff[15:0];
          table_value[31:16] = (dec_diff > pje_total_t'(PJE_MAX)) ? 16'hFFFF : dec_diff[15:0];
        end
        default: ;
      endcase
    end
  end

  // Forward the trace windows with the word number of the selected VT in addr, because a byte
  // address over 1,344 traces of 64 bytes does not fit the 16-bit offset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exp_win.req <= 1'b0;
      acc_win.req <= 1'b0;
      window_sent <= 1'b0;
    end else begin
      exp_win.req <= 1'b0;
      acc_win.req <= 1'b0;
      if (regs.req) begin
        window_sent <= 1'b0;
      end else if (busy && step == STEP_W'(1) && !window_sent &&
                   (kind == AK_J2_EXP || kind == AK_J2_ACC)) begin
        window_sent <= 1'b1;
        exp_win.req <= (kind == AK_J2_EXP);
        acc_win.req <= (kind == AK_J2_ACC);
      end
    end
  end

  always_ff @(posedge clk) begin
    exp_win.we <= acc_we;
    exp_win.addr <= REG_ADDR_W'({j2_select, table_word[3:0]});
    exp_win.wdata <= acc_wdata;
    acc_win.we <= acc_we;
    acc_win.addr <= REG_ADDR_W'({j2_select, table_word[3:0]});
    acc_win.wdata <= acc_wdata;
  end

  // Answer the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
    end else begin
      regs.ack <= 1'b0;
      if (busy && !regs.ack && !regs.req) begin
        unique case (kind)
          AK_SINGLE: regs.ack <= (step == '0);
          AK_J2_EXP: regs.ack <= exp_win.ack;
          AK_J2_ACC: regs.ack <= acc_win.ack;
          default:   regs.ack <= (step == STEP_READ);
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy && !regs.ack && !regs.req) begin
      unique case (kind)
        AK_SINGLE: regs.rdata <= acc_we ? '0 : single_value;
        AK_J2_EXP: regs.rdata <= exp_win.rdata;
        AK_J2_ACC: regs.rdata <= acc_win.rdata;
        default:   regs.rdata <= acc_we ? '0 : table_value;
      endcase
    end
  end

  assign regs.err = 1'b0;

endmodule

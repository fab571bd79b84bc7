// Low-order transmit registers (region 15)

module aoh_lo_tx_regs
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
           aoh_cfg_if.snk   cfg,
           aoh_reg_if.slave regs,
    output lane_sel_t       sel,
    output logic            restart,
    output logic            cfg_err,
    input  vt_rd_t          vt_cfg_rd,
    output vt_tx_cfg_t      vt_cfg,
    input  j2_rd_t          j2_rd,
    output byte_t           j2_data
);

  localparam int CFG_W = $bits(vt_tx_cfg_t);
  localparam int SWEEP_W = $clog2(CLEAR_CYCLES);

  typedef struct packed {
    logic               enable;
    port_t              port;
    logic [STS48_W-1:0] sts48;
  } tx_cfg_t;

  typedef enum logic [2:0] {
    R_IDLE,
    R_DECODE,
    R_J2_READ,
    R_J2_MERGE,
    R_DATA,
    R_ACK
  } reg_state_e;

  // Lane selection
  tx_cfg_t tx_cfg;
  lane_t lane;
  port_t lane_port_now;
  mapping_e mapping;
  logic err_now;
  logic err_q;
  logic cfg_changed;
  logic restart_now;

  // Clearing sweep
  logic sweep_busy;
  logic clear_rams;
  logic [SWEEP_W-1:0] sweep_vt;

  // Register access
  reg_state_e state;
  logic acc_we;
  logic [REG_ADDR_W-1:0] acc_addr;
  logic [31:0] acc_wdata;
  logic [31:0] read_value;
  logic acc_err;
  vt_t j2_sel;
  vt_t table_vt;
  logic table_hit;
  logic table_ok;
  logic j2_hit;
  logic j2_ok;
  logic [TX_J2_INDEX_W-3:0] j2_word;
  logic reg_cfg_we;
  logic reg_cfg_re;
  logic reg_j2_we;
  logic reg_j2_re;
  vt_tx_cfg_t reg_cfg_rdata;

  // Find the lane and check the map
  assign lane = sts48_lane(cfg.mode, tx_cfg.port, tx_cfg.sts48);
  assign lane_port_now = lane_port(lane, cfg.mode);
  assign mapping = (cfg.std[lane_port_now] == STD_SDH) ? MAP_TU12 : MAP_VT15;

  always_comb begin
    err_now = 1'b0;
    for (int i = 0; i < STS3_PER_LANE; i++) begin
      if (cfg.ctype[lane][i] != ((mapping == MAP_TU12) ? CT_STS3C : CT_STS1)) begin
        err_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_q <= 1'b0;
    end else begin
      err_q <= err_now;
    end
  end

  assign cfg_err = err_q;
  assign restart_now = cfg_changed || (err_now != err_q) || cfg.restart[lane_port_now];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart <= 1'b0;
    end else begin
      restart <= restart_now;
    end
  end

  assign sel.active  = tx_cfg.enable && !err_q && !sweep_busy;
  assign sel.lane    = lane;
  assign sel.mapping = mapping;

  // Sweep the VTs after reset and restart. Only the sweep after reset clears the RAMs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      clear_rams <= 1'b1;
      sweep_vt   <= '0;
    end else if (restart) begin
      sweep_busy <= 1'b1;
      sweep_vt   <= '0;
    end else if (sweep_busy) begin
      if (sweep_vt == SWEEP_W'(CLEAR_CYCLES - 1)) begin
        sweep_busy <= 1'b0;
        clear_rams <= 1'b0;
        sweep_vt   <= '0;
      end else begin
        sweep_vt <= sweep_vt + 1'b1;
      end
    end
  end

  // Decode the access
  assign table_vt = vt_t'((acc_addr - TX_VT_CFG_BASE) >> 2);
  assign table_hit = (acc_addr >= TX_VT_CFG_BASE) && (acc_addr < TX_J2_BASE);
  assign table_ok = table_hit && (table_vt < vt_t'(VTS));
  assign j2_hit = (acc_addr[REG_ADDR_W-1:TX_J2_INDEX_W] == TX_J2_BASE[REG_ADDR_W-1:TX_J2_INDEX_W]);
  assign j2_ok = j2_hit && (j2_sel < vt_t'(VTS));
  assign j2_word = acc_addr[TX_J2_INDEX_W-1:2];
  assign acc_err = clear_rams && (table_hit || j2_hit);

  assign reg_cfg_we = (state == R_DECODE) && acc_we && table_ok && !acc_err;
  assign reg_cfg_re = (state == R_DECODE) && !acc_we && table_ok && !acc_err;
  assign reg_j2_we = (state == R_J2_MERGE);
  assign reg_j2_re = (state == R_J2_READ) && !j2_rd.req;

  always_ff @(posedge clk) begin
    if (regs.req) begin
      acc_we    <= regs.we;
      acc_addr  <= regs.addr;
      acc_wdata <= regs.wdata;
    end
  end

  // Keep TX_CFG and TX_J2_SEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_cfg      <= '0;
      j2_sel      <= '0;
      cfg_changed <= 1'b0;
    end else begin
      cfg_changed <= 1'b0;
      if ((state == R_DECODE) && acc_we && (acc_addr == TX_CFG)) begin
        tx_cfg      <= {acc_wdata[8], acc_wdata[5:4], acc_wdata[3:0]};
        cfg_changed <= (tx_cfg != {acc_wdata[8], acc_wdata[5:4], acc_wdata[3:0]});
      end
      if ((state == R_DECODE) && acc_we && (acc_addr == TX_J2_SEL)) begin
        j2_sel <= acc_wdata[VT_W-1:0];
      end
    end
  end

  // Run the access. A J2 access waits for a cycle without a pipeline read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state    <= R_IDLE;
      regs.ack <= 1'b0;
    end else begin
      regs.ack <= 1'b0;
      unique case (state)
        R_IDLE: begin
          if (regs.req) begin
            state <= R_DECODE;
          end
        end
        R_DECODE: begin
          if (j2_ok && !acc_err) begin
            state <= R_J2_READ;
          end else if (reg_cfg_re) begin
            state <= R_DATA;
          end else begin
            regs.ack <= 1'b1;
            state    <= R_IDLE;
          end
        end
        R_J2_READ: begin
          if (reg_j2_re) begin
            state <= acc_we ? R_J2_MERGE : R_DATA;
          end
        end
        R_J2_MERGE: begin
          regs.ack <= 1'b1;
          state    <= R_IDLE;
        end
        R_DATA: begin
          state <= R_ACK;
        end
        R_ACK: begin
          regs.ack <= 1'b1;
          state    <= R_IDLE;
        end
        default: state <= R_IDLE;
      endcase
    end
  end

  // Build the answer
  logic [TX_J2_WORDS-1:0][31:0] j2_rdata;
  logic [31:0] read_word_q;

  always_comb begin
    read_value = '0;
    unique case (acc_addr)
      TX_CFG: read_value = {23'd0, tx_cfg.enable, 2'b00, tx_cfg.port, tx_cfg.sts48};
      TX_STATUS: begin
        read_value = {23'd0, mapping == MAP_TU12, lane, 1'b0, sweep_busy, sel.active, err_q};
      end
      TX_J2_SEL: read_value = {21'd0, j2_sel};
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.err <= 1'b0;
    end else if (state == R_DECODE) begin
      regs.err <= acc_err;
    end
  end

  always_ff @(posedge clk) begin
    if (state == R_DECODE) begin
      regs.rdata <= acc_we ? '0 : read_value;
    end else if (state == R_ACK) begin
      regs.rdata <= read_word_q;
    end
  end

  // Hold the RAM word, which a macro gives only in the cycle after its read
  always_ff @(posedge clk) begin
    if (state == R_DATA) begin
      read_word_q <= table_hit ? 32'(reg_cfg_rdata) : j2_rdata[j2_word];
    end
  end

  // Keep two copies of TX_VT_CFG, one for the pipeline and one for registers
  logic cfg_we;
  vt_t cfg_waddr;
  vt_tx_cfg_t cfg_wdata;
  vt_tx_cfg_t pipe_cfg_rdata;

  assign cfg_we    = clear_rams || reg_cfg_we;
  assign cfg_waddr = clear_rams ? vt_t'(sweep_vt) : table_vt;
  assign cfg_wdata = clear_rams ? VT_TX_CFG_RESET : vt_tx_cfg_t'(acc_wdata[CFG_W-1:0]);

  aoh_ram_1r1w #(
      .WIDTH(CFG_W),
      .DEPTH(VTS)
  ) u_cfg_pipe (
      .clk  (clk),
      .re   (vt_cfg_rd.req),
      .raddr(vt_cfg_rd.vt),
      .rdata(pipe_cfg_rdata),
      .we   (cfg_we),
      .waddr(cfg_waddr),
      .wdata(cfg_wdata)
  );

  aoh_ram_1r1w #(
      .WIDTH(CFG_W),
      .DEPTH(VTS)
  ) u_cfg_regs (
      .clk  (clk),
      .re   (reg_cfg_re),
      .raddr(table_vt),
      .rdata(reg_cfg_rdata),
      .we   (cfg_we),
      .waddr(cfg_waddr),
      .wdata(cfg_wdata)
  );

  always_ff @(posedge clk) begin
    vt_cfg <= pipe_cfg_rdata;
  end

  // Keep the J2 traces in one bank per pair of words, so the sweep clears
  // them in 1,344 cycles. The RAM has no write mask, so a register write
  // reads its pair first and writes it back with its own word replaced.
  localparam int J2_PAIRS = TX_J2_WORDS / 2;

  logic [J2_PAIRS-1:0][1:0][31:0] j2_pair_rdata;
  logic [TX_J2_INDEX_W-4:0] j2_pair;
  logic [TX_J2_INDEX_W-4:0] j2_reg_pair;
  logic [1:0][31:0] j2_merged;
  vt_t j2_raddr;
  logic j2_re;

  assign j2_rdata    = j2_pair_rdata;
  assign j2_reg_pair = j2_word[TX_J2_INDEX_W-3:1];
  assign j2_pair     = j2_rd.req ? j2_rd.index[TX_J2_INDEX_W-1:3] : j2_reg_pair;
  assign j2_raddr    = j2_rd.req ? j2_rd.vt : j2_sel;
  assign j2_re       = j2_rd.req || reg_j2_re;

  // Merge the written word into its pair as read
  always_comb begin
    j2_merged = j2_pair_rdata[j2_reg_pair];
    j2_merged[j2_word[0]] = acc_wdata;
  end

  for (genvar p = 0; p < J2_PAIRS; p++) begin : g_j2
    logic bank_we;
    assign bank_we = clear_rams || (reg_j2_we && (j2_reg_pair == p));

    aoh_ram_1r1w #(
        .WIDTH(64),
        .DEPTH(VTS)
    ) u_bank (
        .clk  (clk),
        .re   (j2_re && (j2_pair == p)),
        .raddr(j2_raddr),
        .rdata(j2_pair_rdata[p]),
        .we   (bank_we),
        .waddr(clear_rams ? vt_t'(sweep_vt) : j2_sel),
        .wdata(clear_rams ? '0 : j2_merged)
    );
  end

  // Return the pipeline's byte two cycles after its request
  logic [TX_J2_INDEX_W-1:0] j2_index_q;

  always_ff @(posedge clk) begin
    j2_index_q <= j2_rd.index;
    j2_data    <= j2_rdata[j2_index_q[TX_J2_INDEX_W-1:2]][8*j2_index_q[1:0]+:8];
  end

  // Gather the unused bits
  logic unused_bits;
  assign unused_bits = ^{acc_addr[1:0], cfg.vote_8of10};

endmodule

// AXI4-Lite slave, register bridge and region 0

module aoh_csr
  import aoh_pkg::*;
(
    input  logic                              tx_clk,
    input  logic                              tx_rst_n,
    input  logic                              rx_clk,
    input  logic                              rx_rst_n,
    input  logic                              rx_xrst_n,
    input  logic                              tx_xrst_n,
    input  logic                              rx_busy_tx,
    input  line_mode_e                        line_mode,
    input  logic             [     PORTS-1:0] rx_frame_start,
    input  logic                              tx_frame_start,
    input  logic                              pm_strobe,
    input  logic             [AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic             [           2:0] s_axi_awprot,
    input  logic                              s_axi_awvalid,
    output logic                              s_axi_awready,
    input  logic             [          31:0] s_axi_wdata,
    input  logic             [           3:0] s_axi_wstrb,
    input  logic                              s_axi_wvalid,
    output logic                              s_axi_wready,
    output logic             [           1:0] s_axi_bresp,
    output logic                              s_axi_bvalid,
    input  logic                              s_axi_bready,
    input  logic             [AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic             [           2:0] s_axi_arprot,
    input  logic                              s_axi_arvalid,
    output logic                              s_axi_arready,
    output logic             [          31:0] s_axi_rdata,
    output logic             [           1:0] s_axi_rresp,
    output logic                              s_axi_rvalid,
    input  logic                              s_axi_rready,
           aoh_cfg_if.src                     cfg_rx,
           aoh_cfg_if.src                     cfg_tx,
           aoh_reg_if.master                  reg_alarm,
           aoh_reg_if.master                  reg_rxfrm,
           aoh_reg_if.master                  reg_rxline,
           aoh_reg_if.master                  reg_hoptr,
           aoh_reg_if.master                  reg_hopoh,
           aoh_reg_if.master                  reg_hopoh_exp,
           aoh_reg_if.master                  reg_hopoh_acc,
           aoh_reg_if.master                  reg_bermon,
           aoh_reg_if.master                  reg_lo,
           aoh_reg_if.master                  reg_es,
           aoh_reg_if.master                  reg_ptrgen,
           aoh_reg_if.master                  reg_txoh,
           aoh_reg_if.master                  reg_txoh_trace,
           aoh_reg_if.master                  reg_xc,
           aoh_reg_if.master                  reg_lo_tx
);

  localparam int TAG_W = 2;
  localparam int TIMER_W = 8;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam logic [31:0] ID_VALUE = 32'h414F_4850;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  localparam logic [REG_ADDR_W-1:0] ID = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] VERSION = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] BUILD = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] SCRATCH = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] STATUS = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] EVENT = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] PM_SECONDS = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] CFG_CTRL = 16'h001C;
  localparam logic [REG_ADDR_W-1:0] PORT_CFG_BASE = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] CONCAT_BASE = 16'h0400;

  localparam logic [3:0] REGION_CSR = 4'd0;
  localparam logic [3:0] REGION_ALARM = 4'd1;
  localparam logic [3:0] REGION_LO = 4'd9;
  localparam logic [3:0] REGION_ES = 4'd10;
  localparam logic [3:0] REGION_PTRGEN = 4'd11;
  localparam logic [3:0] REGION_TXOH = 4'd12;
  localparam logic [3:0] REGION_TXOH_TRACE = 4'd13;
  localparam logic [3:0] REGION_XC = 4'd14;
  localparam logic [3:0] REGION_LO_TX = 4'd15;

`ifdef AOH_HAS_XC
  localparam logic HAS_XC = 1'b1;
`else
  localparam logic HAS_XC = 1'b0;
`endif

`ifdef AOH_HAS_LO
  localparam logic HAS_LO = 1'b1;
`else
  localparam logic HAS_LO = 1'b0;
`endif

  typedef enum logic [2:0] {
    S_IDLE,
    S_DECODE,
    S_WAIT_TX,
    S_BRIDGE,
    S_WAIT_BRIDGE,
    S_RESP
  } state_e;

  typedef enum logic [1:0] {
    BR_IDLE,
    BR_REQ,
    BR_CLOSE
  } bridge_state_e;

  state_e state;
  logic active;
  logic accept_write;
  logic accept_read;
  logic we;
  logic [AXI_ADDR_W-1:0] addr;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic [3:0] region;
  logic [REG_ADDR_W-1:0] offset;
  logic [TIMER_W-1:0] timer;
  logic timeout;
  logic rx_down;
  logic [1:0] resp;
  logic [31:0] rdata;

  logic region_decerr;
  logic region_tx;
  logic region_rx;
  logic is_cfg_offset;
  logic local_write;

  // Accept one transaction, a complete write before a read
  always_ff @(posedge tx_clk) begin
    if (!tx_rst_n) begin
      active <= 1'b0;
    end else begin
      active <= 1'b1;
    end
  end

  assign accept_write = tx_rst_n && active && (state == S_IDLE) && s_axi_awvalid && s_axi_wvalid;
  assign accept_read = tx_rst_n && active && (state == S_IDLE) && s_axi_arvalid &&
      !(s_axi_awvalid && s_axi_wvalid);

  assign s_axi_awready = accept_write;
  assign s_axi_wready = accept_write;
  assign s_axi_arready = accept_read;

  always_ff @(posedge tx_clk) begin
    if (accept_write) begin
      we    <= 1'b1;
      addr  <= s_axi_awaddr;
      wdata <= s_axi_wdata;
      wstrb <= s_axi_wstrb;
    end else if (accept_read) begin
      we    <= 1'b0;
      addr  <= s_axi_araddr;
      wdata <= '0;
      wstrb <= '0;
    end
  end

  // Decode the region
  assign region = addr[AXI_ADDR_W-1:REG_ADDR_W];
  assign offset = {addr[REG_ADDR_W-1:2], 2'b00};

  always_comb begin
    region_decerr = 1'b0;
    region_tx     = 1'b0;
    region_rx     = 1'b0;
    if (region == REGION_LO || region == REGION_LO_TX) begin
      region_decerr = !HAS_LO;
      region_tx     = HAS_LO && (region == REGION_LO_TX);
      region_rx     = HAS_LO && (region == REGION_LO);
    end else if (region == REGION_XC) begin
      region_decerr = !HAS_XC;
      region_tx     = HAS_XC;
    end else if (region == REGION_ALARM || region >= REGION_ES) begin
      region_tx = 1'b1;
    end else if (region != REGION_CSR) begin
      region_rx = 1'b1;
    end
  end

  assign is_cfg_offset = (offset == CFG_CTRL) || (offset[15:4] == PORT_CFG_BASE[15:4]) ||
      (offset[15:10] == CONCAT_BASE[15:10]);

  assign rx_down = rx_busy_tx || !tx_xrst_n;
  assign timeout = (timer == '1);

  // Run the transaction
  logic unit_req;
  logic bridge_start;
  logic bridge_done;
  logic bridge_err;
  logic [31:0] bridge_rdata;
  logic bridge_idle;
  logic sel_ack;
  logic sel_err;
  logic [31:0] sel_rdata;
  logic [31:0] local_rdata;

  assign local_write  = (state == S_DECODE) && (region == REGION_CSR) && we && (wstrb == 4'hF);
  assign bridge_start = (state == S_BRIDGE) && bridge_idle && tx_xrst_n && !rx_busy_tx && !timeout;

  always_ff @(posedge tx_clk) begin
    if (!tx_rst_n) begin
      state    <= S_IDLE;
      unit_req <= 1'b0;
      timer    <= '0;
      resp     <= RESP_OKAY;
      rdata    <= '0;
    end else begin
      unit_req <= 1'b0;
      unique case (state)
        S_IDLE: begin
          timer <= '0;
          if (accept_write || accept_read) begin
            state <= S_DECODE;
          end
        end
        S_DECODE: begin
          rdata <= '0;
          state <= S_RESP;
          if (region_decerr) begin
            resp <= RESP_DECERR;
          end else if (we && wstrb != 4'hF) begin
            resp <= RESP_SLVERR;
          end else if (region == REGION_CSR) begin
            resp  <= RESP_OKAY;
            rdata <= we ? '0 : local_rdata;
            if (we && is_cfg_offset) begin
              if (rx_busy_tx) begin
                resp <= RESP_SLVERR;
              end else begin
                state <= S_BRIDGE;
              end
            end
          end else if (region_tx) begin
            unit_req <= 1'b1;
            state    <= S_WAIT_TX;
          end else if (region_rx && rx_busy_tx) begin
            resp <= RESP_SLVERR;
          end else begin
            state <= S_BRIDGE;
          end
        end
        S_WAIT_TX: begin
          timer <= timer + 1'b1;
          if (sel_ack) begin
            resp  <= sel_err ? RESP_SLVERR : RESP_OKAY;
            rdata <= we ? '0 : sel_rdata;
            state <= S_RESP;
          end else if (timeout) begin
            resp  <= RESP_SLVERR;
            state <= S_RESP;
          end
        end
        S_BRIDGE: begin
          timer <= timer + 1'b1;
          if (rx_busy_tx || timeout) begin
            resp  <= RESP_SLVERR;
            state <= S_RESP;
          end else if (bridge_start) begin
            state <= S_WAIT_BRIDGE;
          end
        end
        S_WAIT_BRIDGE: begin
          timer <= timer + 1'b1;
          if (bridge_done) begin
            resp  <= bridge_err ? RESP_SLVERR : RESP_OKAY;
            rdata <= we ? '0 : bridge_rdata;
            state <= S_RESP;
          end else if (rx_down || timeout) begin
            resp  <= RESP_SLVERR;
            state <= S_RESP;
          end
        end
        S_RESP: begin
          if ((we && s_axi_bready) || (!we && s_axi_rready)) begin
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  assign s_axi_bvalid = tx_rst_n && (state == S_RESP) && we;
  assign s_axi_rvalid = tx_rst_n && (state == S_RESP) && !we;
  assign s_axi_bresp = resp;
  assign s_axi_rresp = resp;
  assign s_axi_rdata = rdata;

  // Drive the transmit regions
  assign reg_alarm.req = unit_req && (region == REGION_ALARM);
  assign reg_es.req = unit_req && (region == REGION_ES);
  assign reg_ptrgen.req = unit_req && (region == REGION_PTRGEN);
  assign reg_txoh.req = unit_req && (region == REGION_TXOH);
  assign reg_txoh_trace.req = unit_req && (region == REGION_TXOH_TRACE);
  assign reg_xc.req = unit_req && (region == REGION_XC);
  assign reg_lo_tx.req = unit_req && (region == REGION_LO_TX);

  assign reg_alarm.we = we;
  assign reg_es.we = we;
  assign reg_ptrgen.we = we;
  assign reg_txoh.we = we;
  assign reg_txoh_trace.we = we;
  assign reg_xc.we = we;
  assign reg_lo_tx.we = we;

  assign reg_alarm.addr = offset;
  assign reg_es.addr = offset;
  assign reg_ptrgen.addr = offset;
  assign reg_txoh.addr = offset;
  assign reg_txoh_trace.addr = offset;
  assign reg_xc.addr = offset;
  assign reg_lo_tx.addr = offset;

  assign reg_alarm.wdata = wdata;
  assign reg_es.wdata = wdata;
  assign reg_ptrgen.wdata = wdata;
  assign reg_txoh.wdata = wdata;
  assign reg_txoh_trace.wdata = wdata;
  assign reg_xc.wdata = wdata;
  assign reg_lo_tx.wdata = wdata;

  always_comb begin
    unique case (region)
      REGION_ALARM: begin
        sel_ack   = reg_alarm.ack;
        sel_err   = reg_alarm.err;
        sel_rdata = reg_alarm.rdata;
      end
      REGION_ES: begin
        sel_ack   = reg_es.ack;
        sel_err   = reg_es.err;
        sel_rdata = reg_es.rdata;
      end
      REGION_PTRGEN: begin
        sel_ack   = reg_ptrgen.ack;
        sel_err   = reg_ptrgen.err;
        sel_rdata = reg_ptrgen.rdata;
      end
      REGION_TXOH: begin
        sel_ack   = reg_txoh.ack;
        sel_err   = reg_txoh.err;
        sel_rdata = reg_txoh.rdata;
      end
      REGION_TXOH_TRACE: begin
        sel_ack   = reg_txoh_trace.ack;
        sel_err   = reg_txoh_trace.err;
        sel_rdata = reg_txoh_trace.rdata;
      end
      REGION_XC: begin
        sel_ack   = reg_xc.ack;
        sel_err   = reg_xc.err;
        sel_rdata = reg_xc.rdata;
      end
      REGION_LO_TX: begin
        sel_ack   = reg_lo_tx.ack;
        sel_err   = reg_lo_tx.err;
        sel_rdata = reg_lo_tx.rdata;
      end
      default: begin
        sel_ack   = 1'b0;
        sel_err   = 1'b0;
        sel_rdata = '0;
      end
    endcase
  end

  // Hold the region 0 registers
  logic [31:0] scratch;
  logic rx_reset_event;
  logic [31:0] pm_seconds;
  logic pm_sync;
  logic pm_last;
  logic [31:0] cfg_rdata;

  assign cfg_rdata[31:3] = '0;
  logic [PORTS-1:0] cfg_pending;
  logic [31:0] build;

  assign build = {21'd0, HAS_XC, 1'b1, HAS_LO, 7'd0, line_mode == LINE_1X768};

  always_ff @(posedge tx_clk) begin
    if (!tx_rst_n) begin
      scratch        <= '0;
      rx_reset_event <= 1'b0;
    end else begin
      if (local_write && offset == SCRATCH) begin
        scratch <= wdata;
      end
      if (rx_busy_tx) begin
        rx_reset_event <= 1'b1;
      end else if (local_write && offset == EVENT && wdata[0]) begin
        rx_reset_event <= 1'b0;
      end
    end
  end

  // Count seconds on the rising edge of the synchronized strobe
  // The synchronizer and pm_last reset high, so a strobe that is high when the reset ends is
  // not counted as an edge.
  aoh_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_pm_sync (
      .clk  (tx_clk),
      .rst_n(tx_rst_n),
      .d    (pm_strobe),
      .q    (pm_sync)
  );

  always_ff @(posedge tx_clk) begin
    if (!tx_rst_n) begin
      pm_last    <= 1'b1;
      pm_seconds <= '0;
    end else begin
      pm_last <= pm_sync;
      if (pm_sync && !pm_last) begin
        pm_seconds <= pm_seconds + 1'b1;
      end
    end
  end

  always_comb begin
    unique case (offset)
      ID:         local_rdata = ID_VALUE;
      VERSION:    local_rdata = VERSION_VALUE;
      BUILD:      local_rdata = build;
      SCRATCH:    local_rdata = scratch;
      STATUS:     local_rdata = {24'd0, cfg_pending, 2'b00, !bridge_idle, rx_busy_tx};
      EVENT:      local_rdata = {31'd0, rx_reset_event};
      PM_SECONDS: local_rdata = pm_seconds;
      default:    local_rdata = cfg_rdata;
    endcase
  end

  // Keep the transmit configuration
  aoh_csr_cfg u_cfg_tx (
      .clk        (tx_clk),
      .rst_n      (tx_rst_n),
      .line_mode  (line_mode),
      .wr_en      (local_write && is_cfg_offset),
      .wr_addr    (offset[REG_ADDR_W-1:2]),
      .wr_data    (wdata[2:0]),
      .frame_start({PORTS{tx_frame_start}}),
      .rd_addr    (offset[REG_ADDR_W-1:2]),
      .rd_data    (cfg_rdata[2:0]),
      .pending    (cfg_pending),
      .cfg        (cfg_tx)
  );

  // Run the transmit half of the bridge
  bridge_state_e bridge_state;
  logic req_flag;
  logic [TAG_W-1:0] req_tag;
  logic [3:0] req_region;
  logic req_we;
  logic [REG_ADDR_W-1:0] req_addr;
  logic [31:0] req_wdata;
  logic ack_flag;
  logic ack_seen;
  logic [TAG_W-1:0] ack_tag;
  logic ack_err;
  logic [31:0] ack_rdata;

  aoh_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (tx_clk),
      .rst_n(tx_xrst_n),
      .d    (ack_flag),
      .q    (ack_seen)
  );

  assign bridge_idle = (bridge_state == BR_IDLE) && !ack_seen;

  always_ff @(posedge tx_clk) begin
    if (!tx_xrst_n) begin
      bridge_state <= BR_IDLE;
      req_flag     <= 1'b0;
      req_tag      <= '0;
      bridge_done  <= 1'b0;
    end else begin
      bridge_done <= 1'b0;
      unique case (bridge_state)
        BR_IDLE: begin
          if (bridge_start) begin
            req_flag     <= 1'b1;
            req_tag      <= req_tag + 1'b1;
            bridge_state <= BR_REQ;
          end
        end
        BR_REQ: begin
          if (ack_seen) begin
            req_flag     <= 1'b0;
            bridge_done  <= (ack_tag == req_tag) && (state == S_WAIT_BRIDGE);
            bridge_state <= BR_CLOSE;
          end
        end
        BR_CLOSE: begin
          if (!ack_seen) begin
            bridge_state <= BR_IDLE;
          end
        end
        default: bridge_state <= BR_IDLE;
      endcase
    end
  end

  // Hold the request payload until the next request
  always_ff @(posedge tx_clk) begin
    if (bridge_start) begin
      req_region <= region;
      req_we     <= we;
      req_addr   <= offset;
      req_wdata  <= wdata;
    end
  end

  always_ff @(posedge tx_clk) begin
    if (bridge_state == BR_REQ && ack_seen) begin
      bridge_err   <= ack_err;
      bridge_rdata <= ack_rdata;
    end
  end

  aoh_csr_rx #(
      .TAG_W(TAG_W)
  ) u_rx (
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_xrst_n     (rx_xrst_n),
      .line_mode     (line_mode),
      .rx_frame_start(rx_frame_start),
      .req_flag      (req_flag),
      .req_tag       (req_tag),
      .req_region    (req_region),
      .req_we        (req_we),
      .req_addr      (req_addr),
      .req_wdata     (req_wdata),
      .ack_flag      (ack_flag),
      .ack_tag       (ack_tag),
      .ack_err       (ack_err),
      .ack_rdata     (ack_rdata),
      .cfg_rx        (cfg_rx),
      .reg_rxfrm     (reg_rxfrm),
      .reg_rxline    (reg_rxline),
      .reg_hoptr     (reg_hoptr),
      .reg_hopoh     (reg_hopoh),
      .reg_hopoh_exp (reg_hopoh_exp),
      .reg_hopoh_acc (reg_hopoh_acc),
      .reg_bermon    (reg_bermon),
      .reg_lo        (reg_lo)
  );

  // Gather the inputs that are ignored
  logic unused_inputs;
  assign unused_inputs = ^{s_axi_awprot, s_axi_arprot, addr[1:0]};

endmodule

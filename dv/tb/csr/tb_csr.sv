// Testbench of the AXI slave, register bridge and region 0

`timescale 1ps / 1ps

module tb_csr;
  import aoh_pkg::*;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;
  localparam int TX_FRAME = 400;
  localparam int RX_FRAME = 400;
  localparam logic [15:0] SILENT = 16'hFFF0;
  localparam logic [15:0] UNIT_ERROR = 16'hFFF4;
  localparam logic [15:0] SLOW = 16'hFF00;
  localparam logic [15:0] TOO_SLOW = 16'hFF04;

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

  // Resets and the reset crossing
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

  // Frame starts
  logic line_mode_bit;
  logic [PORTS-1:0] rx_frame_start;
  logic tx_frame_start;
  int tx_cycle;
  int rx_cycle;

  always @(posedge tx_clk) begin
    tx_cycle <= tx_cycle + 1;
    tx_frame_start <= ((tx_cycle % TX_FRAME) == TX_FRAME - 1);
  end

  always @(posedge rx_clk) begin
    rx_cycle <= rx_cycle + 1;
    for (int p = 0; p < PORTS; p++) begin
      rx_frame_start[p] <= ((rx_cycle + 37 * p) % RX_FRAME) == RX_FRAME - 1;
    end
  end

  logic pm_strobe;

  // AXI
  logic [AXI_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;

  aoh_cfg_if cfg_rx ();
  aoh_cfg_if cfg_tx ();
  aoh_reg_if reg_alarm ();
  aoh_reg_if reg_rxfrm ();
  aoh_reg_if reg_rxline ();
  aoh_reg_if reg_hoptr ();
  aoh_reg_if reg_hopoh ();
  aoh_reg_if reg_hopoh_exp ();
  aoh_reg_if reg_hopoh_acc ();
  aoh_reg_if reg_bermon ();
  aoh_reg_if reg_lo ();
  aoh_reg_if reg_es ();
  aoh_reg_if reg_ptrgen ();
  aoh_reg_if reg_txoh ();
  aoh_reg_if reg_txoh_trace ();
  aoh_reg_if reg_xc ();
  aoh_reg_if reg_lo_tx ();

  aoh_csr u_dut (
      .tx_clk        (tx_clk),
      .tx_rst_n      (tx_rst_n),
      .rx_clk        (rx_clk),
      .rx_rst_n      (rx_rst_n),
      .rx_xrst_n     (rx_xrst_n),
      .tx_xrst_n     (tx_xrst_n),
      .rx_busy_tx    (rx_busy_tx),
      .line_mode     (line_mode_e'(line_mode_bit)),
      .rx_frame_start(rx_frame_start),
      .tx_frame_start(tx_frame_start),
      .pm_strobe     (pm_strobe),
      .s_axi_awaddr  (awaddr),
      .s_axi_awprot  (3'b000),
      .s_axi_awvalid (awvalid),
      .s_axi_awready (awready),
      .s_axi_wdata   (wdata),
      .s_axi_wstrb   (wstrb),
      .s_axi_wvalid  (wvalid),
      .s_axi_wready  (wready),
      .s_axi_bresp   (bresp),
      .s_axi_bvalid  (bvalid),
      .s_axi_bready  (bready),
      .s_axi_araddr  (araddr),
      .s_axi_arprot  (3'b000),
      .s_axi_arvalid (arvalid),
      .s_axi_arready (arready),
      .s_axi_rdata   (rdata),
      .s_axi_rresp   (rresp),
      .s_axi_rvalid  (rvalid),
      .s_axi_rready  (rready),
      .cfg_rx        (cfg_rx),
      .cfg_tx        (cfg_tx),
      .reg_alarm     (reg_alarm),
      .reg_rxfrm     (reg_rxfrm),
      .reg_rxline    (reg_rxline),
      .reg_hoptr     (reg_hoptr),
      .reg_hopoh     (reg_hopoh),
      .reg_hopoh_exp (reg_hopoh_exp),
      .reg_hopoh_acc (reg_hopoh_acc),
      .reg_bermon    (reg_bermon),
      .reg_lo        (reg_lo),
      .reg_es        (reg_es),
      .reg_ptrgen    (reg_ptrgen),
      .reg_txoh      (reg_txoh),
      .reg_txoh_trace(reg_txoh_trace),
      .reg_xc        (reg_xc),
      .reg_lo_tx     (reg_lo_tx)
  );

  // Unit models: transmit regions on tx_clk, receive regions on rx_clk
  int unsigned unit_latency;

  tb_reg_unit #(
      .REGION(1)
  ) u_alarm (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .regs(reg_alarm),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(2)
  ) u_rxfrm (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_rxfrm),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(3)
  ) u_rxline (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_rxline),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(4)
  ) u_hoptr (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_hoptr),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(5)
  ) u_hopoh (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_hopoh),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(6)
  ) u_hopoh_exp (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_hopoh_exp),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(7)
  ) u_hopoh_acc (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_hopoh_acc),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(8)
  ) u_bermon (
      .clk(rx_clk),
      .rst_n(rx_rst_n),
      .regs(reg_bermon),
      .max_latency(unit_latency)
  );
  aoh_reg_absent u_lo (.regs(reg_lo));
  tb_reg_unit #(
      .REGION(10)
  ) u_es (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .regs(reg_es),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(11)
  ) u_ptrgen (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .regs(reg_ptrgen),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(12)
  ) u_txoh (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .regs(reg_txoh),
      .max_latency(unit_latency)
  );
  tb_reg_unit #(
      .REGION(13)
  ) u_txoh_trace (
      .clk(tx_clk),
      .rst_n(tx_rst_n),
      .regs(reg_txoh_trace),
      .max_latency(unit_latency)
  );
  aoh_reg_absent u_xc (.regs(reg_xc));
  aoh_reg_absent u_lo_tx (.regs(reg_lo_tx));

  // Reference model of the register space
  logic [31:0] model_mem[int];
  logic [31:0] model_scratch;
  logic model_hold;
  logic [PORTS-1:0][2:0] model_port_cfg;
  logic [255:0][2:0] model_concat;
  logic [PORTS-1:0][2:0] model_rx_port_cfg;
  logic [255:0][2:0] model_rx_concat;
  int pm_edges;
  int errors;
  bit backpressure;
  bit channel_delay;
  string test;

  function automatic bit region_is_rx(input int region);
    return region >= 2 && region <= 8;
  endfunction

  function automatic bit region_is_decerr(input int region);
    return region == 9 || region == 14 || region == 15;
  endfunction

  function automatic bit is_cfg_offset(input logic [15:0] offset);
    return offset == 16'h001C || offset[15:4] == 12'h010 || offset[15:10] == 6'b000001;
  endfunction

  function automatic logic [31:0] unit_default(input int region, input logic [15:0] offset);
    return {8'(region), 8'hA5, offset};
  endfunction

  function automatic logic [31:0] model_region0(input logic [15:0] offset);
    logic [31:0] value;
    value = '0;
    unique case (offset)
      16'h0000: value = 32'h414F_4850;
      16'h0004: value = 32'h0001_0000;
      16'h0008: value = {22'd0, 1'b1, 8'd0, line_mode_bit};
      16'h000C: value = model_scratch;
      16'h0018: value = 32'(pm_edges);
      16'h001C: value = {31'd0, model_hold};
      default: begin
        if (offset[15:4] == 12'h010) begin
          value = {29'd0, model_port_cfg[offset[3:2]]};
        end else if (offset[15:10] == 6'b000001) begin
          value = {29'd0, model_concat[offset[9:2]]};
        end
      end
    endcase
    return value;
  endfunction

  function automatic void model_write(input logic [19:0] address, input logic [31:0] value,
                                      input bit rx_copy);
    int region;
    logic [15:0] offset;
    region = int'(address[19:16]);
    offset = {address[15:2], 2'b00};
    if (region == 0) begin
      if (offset == 16'h000C) begin
        model_scratch = value;
      end else if (offset == 16'h001C) begin
        model_hold = value[0];
      end else if (offset[15:4] == 12'h010) begin
        model_port_cfg[offset[3:2]] = value[2:0];
        if (rx_copy) model_rx_port_cfg[offset[3:2]] = value[2:0];
      end else if (offset[15:10] == 6'b000001) begin
        model_concat[offset[9:2]] = (value[2:0] > 3'd5) ? 3'd0 : value[2:0];
        if (rx_copy) model_rx_concat[offset[9:2]] = model_concat[offset[9:2]];
      end
    end else begin
      model_mem[int'(address[19:2])] = value;
    end
  endfunction

  function automatic logic [31:0] model_read(input logic [19:0] address);
    int region;
    region = int'(address[19:16]);
    if (region == 0) begin
      return model_region0({address[15:2], 2'b00});
    end
    if (model_mem.exists(int'(address[19:2]))) begin
      return model_mem[int'(address[19:2])];
    end
    return unit_default(region, {address[15:2], 2'b00});
  endfunction

  // Forget what a reset of one domain clears
  function automatic void model_domain_reset(input bit rx_domain);
    int keys[$];
    foreach (model_mem[k]) keys.push_back(k);
    foreach (keys[i]) begin
      if (region_is_rx(keys[i] >> 14) == rx_domain) model_mem.delete(keys[i]);
    end
    if (rx_domain) begin
      model_rx_port_cfg = '0;
      model_rx_concat   = '0;
    end else begin
      model_scratch = '0;
      model_hold = 1'b0;
      model_port_cfg = '0;
      model_concat = '0;
      pm_edges = 0;
    end
  endfunction

  function automatic void fail(input string message);
    errors++;
    $error("%s", message);
  endfunction

  // AXI master
  int write_done_cycle;
  int read_accept_cycle;

  task automatic axi_write(input logic [19:0] address, input logic [31:0] value,
                           input logic [3:0] strobe, output logic [1:0] resp);
    int aw_delay;
    int w_delay;
    int b_delay;
    aw_delay = channel_delay ? $urandom_range(4, 0) : 0;
    w_delay  = channel_delay ? $urandom_range(4, 0) : 0;
    b_delay  = backpressure ? $urandom_range(12, 0) : 0;
    fork
      begin
        repeat (aw_delay) @(posedge tx_clk);
        awaddr  <= address;
        awvalid <= 1'b1;
        do @(posedge tx_clk); while (!awready);
        awvalid <= 1'b0;
      end
      begin
        repeat (w_delay) @(posedge tx_clk);
        wdata  <= value;
        wstrb  <= strobe;
        wvalid <= 1'b1;
        do @(posedge tx_clk); while (!wready);
        wvalid <= 1'b0;
      end
    join
    repeat (b_delay) @(posedge tx_clk);
    bready <= 1'b1;
    do @(posedge tx_clk); while (!bvalid);
    resp = bresp;
    write_done_cycle = tx_cycle;
    bready <= 1'b0;
  endtask

  task automatic axi_read(input logic [19:0] address, output logic [31:0] value,
                          output logic [1:0] resp);
    int ar_delay;
    int r_delay;
    ar_delay = channel_delay ? $urandom_range(4, 0) : 0;
    r_delay  = backpressure ? $urandom_range(12, 0) : 0;
    repeat (ar_delay) @(posedge tx_clk);
    araddr  <= address;
    arvalid <= 1'b1;
    do @(posedge tx_clk); while (!arready);
    read_accept_cycle = tx_cycle;
    arvalid <= 1'b0;
    repeat (r_delay) @(posedge tx_clk);
    rready <= 1'b1;
    do @(posedge tx_clk); while (!rvalid);
    value = rdata;
    resp  = rresp;
    rready <= 1'b0;
  endtask

  // Test plan cover points: access outcomes and resets around accesses
  typedef enum int {
    OUT_OKAY,
    OUT_DECERR,
    OUT_SLVERR_STROBE,
    OUT_SLVERR_UNIT,
    OUT_SLVERR_TIMEOUT,
    OUT_SLVERR_IN_RESET,
    OUT_SLVERR_IN_FLIGHT,
    OUT_OTHER
  } outcome_e;

  typedef enum int {
    RST_RX_IN_FLIGHT,
    RST_RX_FIRST_CYCLE,
    RST_TX_IN_FLIGHT,
    RST_TX_FIRST_CYCLE
  } reset_case_e;

  covergroup cover_access with function sample (outcome_e outcome, bit is_write);
    outcome_cp: coverpoint outcome {
      bins okay = {OUT_OKAY};
      bins decerr = {OUT_DECERR};
      bins slverr_strobe = {OUT_SLVERR_STROBE};
      bins slverr_unit = {OUT_SLVERR_UNIT};
      bins slverr_timeout = {OUT_SLVERR_TIMEOUT};
      bins slverr_in_reset = {OUT_SLVERR_IN_RESET};
      bins slverr_in_flight = {OUT_SLVERR_IN_FLIGHT};
    }
    kind_cp: coverpoint is_write {bins read = {0}; bins write = {1};}
    access_outcome: cross outcome_cp, kind_cp;
  endgroup

  covergroup cover_reset with function sample (reset_case_e reset_case);
    reset_access: coverpoint reset_case {
      bins rx_in_flight = {RST_RX_IN_FLIGHT};
      bins rx_first_cycle = {RST_RX_FIRST_CYCLE};
      bins tx_in_flight = {RST_TX_IN_FLIGHT};
      bins tx_first_cycle = {RST_TX_FIRST_CYCLE};
    }
  endgroup

  cover_access cover_outcomes = new;
  cover_reset cover_resets = new;

  // Open accesses as the bus monitor sees them
  logic [19:0] open_read_address;
  logic [19:0] open_write_address;
  logic [3:0] open_write_strobe;
  bit read_open;
  bit write_open;
  bit aw_taken;
  bit w_taken;
  int read_start;
  int write_start;
  bit read_rx_reset;
  bit write_rx_reset;
  bit read_reset_before;
  bit write_reset_before;
  bit rx_rst_seen;
  int since_rx_release;
  int since_tx_release;

  function automatic outcome_e outcome_of(input logic [1:0] resp, input logic [19:0] address,
                                          input bit is_write, input logic [3:0] strobe,
                                          input int cycles, input bit rx_reset,
                                          input bit reset_before);
    logic [15:0] offset;
    offset = {address[15:2], 2'b00};
    if (resp == OKAY) return OUT_OKAY;
    if (resp == DECERR) return OUT_DECERR;
    if (resp != SLVERR) return OUT_OTHER;
    if (is_write && strobe != 4'hF) return OUT_SLVERR_STROBE;
    if (region_is_rx(int'(address[19:16])) && rx_reset)
      return reset_before ? OUT_SLVERR_IN_RESET : OUT_SLVERR_IN_FLIGHT;
    if (offset == SILENT || offset == TOO_SLOW) return cycles >= 250 ? OUT_SLVERR_TIMEOUT : OUT_OTHER;
    if (offset == UNIT_ERROR) return OUT_SLVERR_UNIT;
    return OUT_OTHER;
  endfunction

  always @(posedge tx_clk) begin
    bit rx_in_reset;
    rx_in_reset = !rx_rst_n || !tx_xrst_n || rx_busy_tx;
    if (!tx_rst_n) begin
      if (read_open || write_open) cover_resets.sample(RST_TX_IN_FLIGHT);
      read_open = 1'b0;
      write_open = 1'b0;
      aw_taken = 1'b0;
      w_taken = 1'b0;
      since_tx_release = 0;
    end else begin
      since_tx_release++;
      if (since_tx_release <= 2 && (arvalid || awvalid)) cover_resets.sample(RST_TX_FIRST_CYCLE);
    end
    if (!rx_rst_n) begin
      if (!rx_rst_seen && (read_open || write_open)) cover_resets.sample(RST_RX_IN_FLIGHT);
      since_rx_release = 0;
    end else if (rx_rst_seen) begin
      since_rx_release = 1;
    end else begin
      since_rx_release++;
    end
    if (since_rx_release == 2 && (arvalid || awvalid)) cover_resets.sample(RST_RX_FIRST_CYCLE);
    rx_rst_seen = !rx_rst_n;
    if (read_open && rx_in_reset) read_rx_reset = 1'b1;
    if (write_open && rx_in_reset) write_rx_reset = 1'b1;

    // Responses of the accesses opened before this edge
    if (tx_rst_n && rvalid && rready && read_open) begin
      cover_outcomes.sample(outcome_of(rresp, open_read_address, 1'b0, 4'hF, tx_cycle - read_start,
                                       read_rx_reset, read_reset_before), 1'b0);
      read_open = 1'b0;
    end
    if (tx_rst_n && bvalid && bready && write_open) begin
      cover_outcomes.sample(outcome_of(bresp, open_write_address, 1'b1, open_write_strobe,
                                       tx_cycle - write_start, write_rx_reset, write_reset_before),
                            1'b1);
      write_open = 1'b0;
    end

    // Requests taken at this edge
    if (tx_rst_n && arvalid && arready) begin
      open_read_address = araddr;
      read_open = 1'b1;
      read_start = tx_cycle;
      read_rx_reset = rx_in_reset;
      read_reset_before = rx_in_reset;
    end
    if (tx_rst_n && awvalid && awready) begin
      open_write_address = awaddr;
      aw_taken = 1'b1;
    end
    if (tx_rst_n && wvalid && wready) begin
      open_write_strobe = wstrb;
      w_taken = 1'b1;
    end
    if (aw_taken && w_taken) begin
      write_open = 1'b1;
      write_start = tx_cycle;
      write_rx_reset = rx_in_reset;
      write_reset_before = rx_in_reset;
      aw_taken = 1'b0;
      w_taken = 1'b0;
    end
  end

  // Expected response of an access with no reset around it
  function automatic logic [1:0] expected_resp(input bit is_write, input logic [19:0] address,
                                               input logic [3:0] strobe);
    int region;
    logic [15:0] offset;
    region = int'(address[19:16]);
    offset = {address[15:2], 2'b00};
    if (region_is_decerr(region)) return DECERR;
    if (is_write && strobe != 4'hF) return SLVERR;
    if (region != 0 && (offset == UNIT_ERROR || offset == SILENT || offset == TOO_SLOW)) begin
      return SLVERR;
    end
    return OKAY;
  endfunction

  task automatic check_write(input logic [19:0] address, input logic [31:0] value,
                             input logic [3:0] strobe = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    expected = expected_resp(1'b1, address, strobe);
    axi_write(address, value, strobe, resp);
    if (resp != expected) begin
      fail($sformatf("write %05h: response %0d, expected %0d", address, resp, expected));
    end
    if (expected == OKAY) model_write(address, value, 1'b1);
  endtask

  task automatic check_read(input logic [19:0] address);
    logic [ 1:0] resp;
    logic [ 1:0] expected;
    logic [31:0] value;
    logic [31:0] expected_value;
    expected = expected_resp(1'b0, address, 4'hF);
    expected_value = (expected == OKAY) ? model_read(address) : 32'h0;
    axi_read(address, value, resp);
    if (resp != expected) begin
      fail($sformatf("read %05h: response %0d, expected %0d", address, resp, expected));
    end else if (expected == OKAY && value != expected_value) begin
      fail($sformatf("read %05h: %08h, expected %08h", address, value, expected_value));
    end
  endtask

  function automatic logic [19:0] random_address(input int region);
    return {4'(region), 4'd0, 10'($urandom), 2'b00};
  endfunction

  // Configuration monitors
  int restart_count_tx[PORTS];
  int restart_count_rx[PORTS];

  always @(posedge tx_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (tx_rst_n && cfg_tx.restart[p]) begin
        restart_count_tx[p]++;
      end
    end
  end

  always @(posedge rx_clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rx_rst_n && cfg_rx.restart[p]) begin
        restart_count_rx[p]++;
      end
    end
  end

  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) |cfg_tx.restart |-> $past(
      tx_frame_start
  ))
  else fail("transmit restart away from the frame start");

  for (genvar p = 0; p < PORTS; p++) begin : g_restart_rx
    assert property (@(posedge rx_clk) disable iff (!rx_rst_n) cfg_rx.restart[p] |-> $past(
        rx_frame_start[p]
    ))
    else fail("receive restart away from the port's frame start");
  end

  function automatic bit active_matches(input bit rx_domain);
    logic [PORTS-1:0][2:0] port_cfg;
    logic [255:0][2:0] concat;
    port_cfg = rx_domain ? model_rx_port_cfg : model_port_cfg;
    concat   = rx_domain ? model_rx_concat : model_concat;
    for (int p = 0; p < PORTS; p++) begin
      std_e standard;
      logic vote;
      standard = std_e'(port_cfg[p][0]);
      vote = (port_cfg[p][2:1] == 2'd1) ? 1'b0 : (port_cfg[p][2:1] == 2'd2) ? 1'b1 :
          (standard == STD_SONET);
      if (rx_domain) begin
        if (cfg_rx.std[p] != standard || cfg_rx.vote_8of10[p] != vote) return 1'b0;
      end else begin
        if (cfg_tx.std[p] != standard || cfg_tx.vote_8of10[p] != vote) return 1'b0;
      end
    end
    for (int e = 0; e < 256; e++) begin
      if (rx_domain) begin
        if (3'(cfg_rx.ctype[e/16][e%16]) != concat[e]) return 1'b0;
      end else begin
        if (3'(cfg_tx.ctype[e/16][e%16]) != concat[e]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_frames(input int frames);
    repeat (frames * TX_FRAME + 50) @(posedge tx_clk);
  endtask

  // Reset helpers
  task automatic reset_rx(input int cycles);
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (cycles) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    model_domain_reset(1'b1);
  endtask

  task automatic reset_tx(input int cycles);
    @(posedge tx_clk);
    tx_rst_n <= 1'b0;
    awvalid  <= 1'b0;
    wvalid   <= 1'b0;
    arvalid  <= 1'b0;
    bready   <= 1'b0;
    rready   <= 1'b0;
    repeat (cycles) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    model_domain_reset(1'b0);
  endtask

  task automatic wait_crossing();
    int guard;
    guard = 0;
    while ((rx_busy_tx || !tx_xrst_n) && guard < 200) begin
      @(posedge tx_clk);
      guard++;
    end
    if (guard >= 200) fail("crossing not released");
  endtask

  // Tests
  task automatic test_basic();
    logic [ 1:0] resp;
    logic [31:0] value;
    $display("basic: identification and region 0");
    check_read(20'h00000);
    check_read(20'h00004);
    check_read(20'h00008);
    check_read(20'h0000C);
    check_write(20'h0000C, 32'hDEAD_BEEF);
    check_read(20'h0000C);
    check_read(20'h00020);
    check_write(20'h00020, 32'h1234_5678);
    check_read(20'h00020);
    axi_read(20'h00014, value, resp);
    if (resp != OKAY || value[0] != 1'b1) fail("EVENT.RX_RESET not set after power-up");
    check_write(20'h00014, 32'h1);
    axi_read(20'h00014, value, resp);
    if (value[0] != 1'b0) fail("EVENT.RX_RESET not cleared by a write of 1");
    axi_read(20'h00010, value, resp);
    if (value[0] != 1'b0) fail("STATUS.RX_BUSY set out of reset");

    $display("basic: every region");
    for (int region = 1; region < 16; region++) begin
      for (int i = 0; i < 4; i++) begin
        logic [19:0] address;
        address = random_address(region);
        check_write(address, $urandom);
        check_read(address);
        check_read(random_address(region));
      end
    end

    $display("basic: strobes and unit errors");
    check_write(20'h0000C, 32'h0BAD_0BAD, 4'b0111);
    check_read(20'h0000C);
    check_write(20'h30010, 32'h5555_5555, 4'b0000);
    check_read(20'h30010);
    check_write(20'hA0000 | UNIT_ERROR, 32'h1);
    check_read(20'h50000 | UNIT_ERROR);
    check_read(20'h00003);
  endtask

  task automatic test_collide();
    logic [ 1:0] write_resp;
    logic [ 1:0] read_resp;
    logic [31:0] value;
    logic [19:0] addresses  [3];
    addresses = '{20'h0000C, 20'hB0040, 20'h40040};
    channel_delay = 1'b0;
    foreach (addresses[i]) begin
      logic [31:0] written;
      written = $urandom;
      $display("collide: write and read of %05h in the same cycle", addresses[i]);
      @(posedge tx_clk);
      fork
        axi_write(addresses[i], written, 4'hF, write_resp);
        axi_read(addresses[i], value, read_resp);
      join
      if (write_resp != OKAY || read_resp != OKAY) fail("collide: bad response");
      if (read_accept_cycle <= write_done_cycle)
        fail("collide: read accepted before the write ended");
      if (value != written)
        fail($sformatf("collide: read %08h, expected the written %08h", value, written));
      model_write(addresses[i], written, 1'b1);

      $display("collide: two writes then a read of %05h", addresses[i]);
      check_write(addresses[i], 32'h1111_0000 + i);
      check_write(addresses[i], 32'h2222_0000 + i);
      check_read(addresses[i]);

      $display("collide: read offered while a write is open on %05h", addresses[i]);
      written = $urandom;
      fork
        axi_write(addresses[i], written, 4'hF, write_resp);
        begin
          @(posedge tx_clk);
          @(posedge tx_clk);
          axi_read(addresses[i], value, read_resp);
        end
      join
      if (value != written) fail("collide: read during a write did not see the write");
      model_write(addresses[i], written, 1'b1);
    end
    channel_delay = backpressure;
  endtask

  task automatic test_random(input int count);
    $display("random: %0d accesses, backpressure %0d", count, backpressure);
    for (int i = 0; i < count; i++) begin
      int region;
      logic [19:0] address;
      region  = $urandom_range(15, 0);
      address = random_address(region);
      if (region == 0) begin
        address = ($urandom_range(1, 0) == 1) ? 20'h0000C : {8'h00, 2'b01, 8'($urandom), 2'b00};
      end
      if ($urandom_range(1, 0) == 1) begin
        check_write(address, $urandom, ($urandom_range(9, 0) == 0) ? 4'($urandom) : 4'hF);
      end else begin
        check_read(address);
      end
    end
  endtask

  task automatic test_rx_reset(input int length);
    logic [ 1:0] resp;
    logic [31:0] value;
    $display("rx_reset: access in flight when a %0d-cycle receive reset arrives", length);
    unit_latency = 0;
    check_write(20'h30100, 32'hCAFE_0001);
    fork
      begin
        axi_read(20'h30000 | SLOW, value, resp);
        if (resp != SLVERR) fail($sformatf("rx_reset: in-flight read answered %0d", resp));
      end
      begin
        repeat (20) @(posedge tx_clk);
        reset_rx(length);
      end
    join
    if (length > 8) begin
      $display("rx_reset: accesses while the receive domain is in reset");
    end
    axi_read(20'h30100, value, resp);
    if (resp != SLVERR && !(resp == OKAY && value == unit_default(3, 16'h0100))) begin
      fail($sformatf("rx_reset: receive access after reset answered %0d %08h", resp, value));
    end
    check_write(20'hA0010, 32'h7777_0000);
    check_read(20'hA0010);

    $display("rx_reset: access in the first cycle after the reset ends");
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    repeat (length) @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    @(posedge tx_clk);
    axi_read(20'h30100, value, resp);
    if (resp != SLVERR) fail($sformatf("rx_reset: first access after release answered %0d", resp));
    wait_crossing();
    check_read(20'h30100);
    check_write(20'h30100, 32'hCAFE_0002);
    check_read(20'h30100);
    axi_read(20'h00014, value, resp);
    if (value[0] != 1'b1) fail("rx_reset: EVENT.RX_RESET not set");
    unit_latency = 8;
  endtask

  task automatic test_tx_reset(input int length);
    logic [1:0] resp;
    logic [31:0] value;
    int accepted;
    $display("tx_reset: access in flight when a %0d-cycle transmit reset arrives", length);
    check_write(20'h0000C, 32'h5A5A_5A5A);
    araddr  <= 20'h40000 | SLOW;
    arvalid <= 1'b1;
    do @(posedge tx_clk); while (!arready);
    arvalid <= 1'b0;
    repeat (10) @(posedge tx_clk);
    if (rvalid) fail("tx_reset: slow access answered early");
    reset_tx(length);
    wait_crossing();

    $display("tx_reset: access in the first cycle after the reset ends");
    tx_rst_n <= 1'b0;
    @(posedge tx_clk);
    repeat (length) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    model_domain_reset(1'b0);
    araddr  <= 20'h0000C;
    arvalid <= 1'b1;
    accepted = 0;
    @(posedge tx_clk);
    if (arready) fail("tx_reset: arready in the first cycle after reset");
    do begin
      @(posedge tx_clk);
      accepted++;
    end while (!arready && accepted < 10);
    arvalid <= 1'b0;
    rready  <= 1'b1;
    do @(posedge tx_clk); while (!rvalid);
    rready <= 1'b0;
    if (rresp != OKAY || rdata != 32'h0) fail("tx_reset: scratch not back at 0");
    check_read(20'hC0000);
    check_write(20'h40020, 32'h4444_0000);
    check_read(20'h40020);
  endtask

  task automatic test_config();
    logic [1:0] resp;
    logic [31:0] value;
    int before_tx[PORTS];
    int before_rx[PORTS];
    int port_of_lane5;
    port_of_lane5 = line_mode_bit ? 0 : 1;

    $display("config: port standard applies at the next frame boundary");
    before_tx = restart_count_tx;
    before_rx = restart_count_rx;
    check_write(20'h00104, 32'h1);
    wait_frames(2);
    if (!active_matches(1'b0) || !active_matches(1'b1)) fail("config: standard not applied");
    if (restart_count_tx[1] != before_tx[1] + 1 || restart_count_rx[1] != before_rx[1] + 1) begin
      fail("config: expected one restart of port 1 in each domain");
    end
    if (restart_count_tx[0] != before_tx[0] || restart_count_rx[0] != before_rx[0]) begin
      fail("config: port 0 restarted");
    end
    check_write(20'h00108, 32'h5);
    check_write(20'h0010C, 32'h2);
    check_read(20'h00108);
    wait_frames(2);
    if (!active_matches(1'b0) || !active_matches(1'b1)) fail("config: voting rule not applied");

    $display("config: map written under HOLD");
    check_write(20'h0001C, 32'h1);
    before_tx = restart_count_tx;
    before_rx = restart_count_rx;
    for (int r = 0; r < 16; r++) begin
      check_write(20'h00400 + 20'(4 * (16 * 5 + r)), 32'h2);
    end
    check_write(20'h00400 + 20'(4 * 3), 32'h6);
    check_read(20'h00400 + 20'(4 * 3));
    wait_frames(2);
    if (restart_count_tx != before_tx || restart_count_rx != before_rx)
      fail("config: restart under HOLD");
    check_write(20'h0001C, 32'h0);
    wait_frames(2);
    if (!active_matches(1'b0) || !active_matches(1'b1)) fail("config: map not applied after HOLD");
    if (restart_count_tx[port_of_lane5] != before_tx[port_of_lane5] + 1 ||
        restart_count_rx[port_of_lane5] != before_rx[port_of_lane5] + 1) begin
      fail("config: expected one restart for the map");
    end

    $display("config: write while the receive domain is in reset");
    @(posedge rx_clk);
    rx_rst_n <= 1'b0;
    model_domain_reset(1'b1);
    repeat (30) @(posedge tx_clk);
    axi_write(20'h00100, 32'h1, 4'hF, resp);
    if (resp != SLVERR) fail("config: write in receive reset did not answer SLVERR");
    model_write(20'h00100, 32'h1, 1'b0);
    axi_write(20'h30100, 32'h1, 4'hF, resp);
    if (resp != SLVERR) fail("config: receive unit write in receive reset did not answer SLVERR");
    check_read(20'h00100);
    @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    wait_crossing();
    wait_frames(2);
    if (!active_matches(1'b0) || !active_matches(1'b1)) fail("config: copies after receive reset");
  endtask

  task automatic test_timeout();
    logic [1:0] resp;
    logic [31:0] value;
    int start;
    $display("timeout: silent transmit unit");
    start = tx_cycle;
    axi_read(20'hA0000 | SILENT, value, resp);
    if (resp != SLVERR) fail("timeout: silent transmit unit did not give SLVERR");
    if (tx_cycle - start < 250 || tx_cycle - start > 300)
      fail($sformatf("timeout: took %0d cycles", tx_cycle - start));
    $display("timeout: silent and slow receive units");
    check_read(20'h60000 | SILENT);
    check_write(20'h70000 | TOO_SLOW, 32'h1);
    repeat (300) @(posedge tx_clk);
    check_read(20'h70010);

    $display("timeout: write to the silent transmit unit");
    start = tx_cycle;
    axi_write(20'hA0000 | SILENT, 32'h1, 4'hF, resp);
    if (resp != SLVERR) fail("timeout: write to the silent transmit unit did not give SLVERR");
    if (tx_cycle - start < 250 || tx_cycle - start > 300)
      fail($sformatf("timeout: write took %0d cycles", tx_cycle - start));
  endtask

  task automatic test_pm();
    int edges;
    $display("pm: seconds count");
    edges = $urandom_range(12, 3);
    for (int i = 0; i < edges; i++) begin
      repeat ($urandom_range(9, 4)) @(posedge rx_clk);
      pm_strobe <= 1'b1;
      repeat ($urandom_range(9, 4)) @(posedge rx_clk);
      pm_strobe <= 1'b0;
      pm_edges++;
    end
    repeat (8) @(posedge tx_clk);
    check_read(20'h00018);
  endtask

  // A strobe that is high when a transmit reset ends is not an edge
  task automatic test_pm_reset();
    int lengths[3] = '{1, 2, 40};
    $display("pm_reset: seconds count across transmit resets with the strobe high");
    foreach (lengths[i]) begin
      $display("pm_reset: strobe high across a %0d-cycle reset", lengths[i]);
      test_pm();
      pm_strobe <= 1'b1;
      repeat (8) @(posedge tx_clk);
      reset_tx(lengths[i]);
      wait_crossing();
      repeat (20) @(posedge tx_clk);
      check_read(20'h00018);

      $display("pm_reset: strobe rising inside a %0d-cycle reset", lengths[i]);
      pm_strobe <= 1'b0;
      repeat (8) @(posedge tx_clk);
      tx_rst_n <= 1'b0;
      repeat (lengths[i]) @(posedge tx_clk);
      pm_strobe <= 1'b1;
      @(posedge tx_clk);
      tx_rst_n <= 1'b1;
      model_domain_reset(1'b0);
      wait_crossing();
      repeat (20) @(posedge tx_clk);
      check_read(20'h00018);

      $display("pm_reset: first edge after the reset");
      pm_strobe <= 1'b0;
      repeat (8) @(posedge tx_clk);
      pm_strobe <= 1'b1;
      pm_edges++;
      repeat (8) @(posedge tx_clk);
      check_read(20'h00018);
      pm_strobe <= 1'b0;
    end
  endtask

  // Watchdog
  int watchdog_limit;

  always @(posedge tx_clk) begin
    if (tx_cycle > watchdog_limit) begin
      $error("watchdog: test %s did not finish in %0d cycles", test, watchdog_limit);
      $display("TEST %s FAIL", test);
      $finish;
    end
  end

  initial begin
    int seed;
    int ppm;
    if (!$value$plusargs("test=%s", test)) test = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    line_mode_bit = $test$plusargs("mode768");
    ppm = $urandom_range(8, 0) - 4;
    rx_half = 1607 + ppm;
    rx_phase = $urandom_range(3000, 1);
    watchdog_limit = 400000;
    tx_cycle = 0;
    rx_cycle = 0;
    errors = 0;
    pm_edges = 0;
    pm_strobe = 1'b0;
    backpressure = 1'b0;
    channel_delay = 1'b0;
    unit_latency = 8;
    model_scratch = '0;
    model_hold = 1'b0;
    model_port_cfg = '0;
    model_concat = '0;
    model_rx_port_cfg = '0;
    model_rx_concat = '0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    tx_rst_n = 1'b0;
    rx_rst_n = 1'b0;
    $display("TEST %s seed %0d rx half period %0d ps", test, seed, rx_half);
    repeat (10) @(posedge tx_clk);
    tx_rst_n <= 1'b1;
    @(posedge rx_clk);
    rx_rst_n <= 1'b1;
    wait_crossing();
    repeat (5) @(posedge tx_clk);

    unique case (test)
      "basic": test_basic();
      "collide": test_collide();
      "backpressure": begin
        backpressure  = 1'b1;
        channel_delay = 1'b1;
        test_collide();
        test_random(300);
      end
      "random": test_random(500);
      "rx_reset": begin
        test_rx_reset(40);
        test_random(40);
      end
      "tx_reset": begin
        test_tx_reset(40);
        test_random(40);
      end
      "pulse": begin
        test_rx_reset(1);
        test_tx_reset(1);
        test_random(40);
      end
      "config": test_config();
      "timeout": test_timeout();
      "pm": test_pm();
      "pm_reset": test_pm_reset();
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

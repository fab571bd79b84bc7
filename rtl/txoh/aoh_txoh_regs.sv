// Transmit overhead registers

module aoh_txoh_regs
  import aoh_pkg::*;
  import aoh_txoh_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
           aoh_reg_if.slave                         regs,
    input  logic                                    sweep_busy,
    input  round_t                                  sweep_round,
    input  logic            [PORTS-1:0][       2:0] port_status,
    output port_cfg_t       [PORTS-1:0]             port_cfg,
    output slot_cfg_t       [LANES-1:0][ROUNDS-1:0] slot_cfg
);

  localparam logic [3:0] PORT_AREA = 4'h0;
  localparam logic [3:0] SLOT_AREA = 4'h1;

  logic                       pend;
  logic                       pend_we;
  logic      [REG_ADDR_W-1:2] pend_addr;
  logic      [          31:0] pend_wdata;
  logic                       serve;

  port_t                      port;
  logic      [           3:0] word;
  logic                       port_hit;
  logic      [           9:0] slot;
  lane_t                      slot_lane;
  round_t                     slot_round;
  logic                       slot_hit;
  logic                       slot_bad;
  slot_cfg_t                  slot_wdata;
  slot_cfg_t                  slot_rdata;
  logic      [          31:0] read_value;

  // Hold a request until the sweep is done
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend <= 1'b0;
    end else if (regs.req) begin
      pend <= 1'b1;
    end else if (serve) begin
      pend <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req) begin
      pend_we    <= regs.we;
      pend_addr  <= regs.addr[REG_ADDR_W-1:2];
      pend_wdata <= regs.wdata;
    end
  end

  assign serve               = pend && !sweep_busy && !regs.req;

  // Decode the offset
  assign port                = pend_addr[7:6];
  assign word                = pend_addr[5:2];
  assign port_hit            = (pend_addr[15:12] == PORT_AREA) && (pend_addr[11:8] == '0);
  assign slot                = pend_addr[11:2];
  assign slot_lane           = slot[3:0];
  assign slot_round          = slot[9:4];
  assign slot_hit            = (pend_addr[15:12] == SLOT_AREA) && (slot < 10'(SLOTS));
  assign slot_bad            = pend_we && (pend_wdata[25:16] > 10'(OFFSET_MAX));

  assign slot_wdata.pointer  = pend_wdata[25:16];
  assign slot_wdata.c2       = pend_wdata[15:8];
  assign slot_wdata.trace_64 = pend_wdata[2];
  assign slot_wdata.mode     = tx_mode_e'(pend_wdata[1:0]);

  assign slot_rdata          = slot_cfg[slot_lane][slot_round];

  // Select the read value
  always_comb begin
    read_value = '0;
    if (port_hit) begin
      unique case (word)
        4'd0: begin
          read_value[5:0] = {
            port_cfg[port].e2_reg,
            port_cfg[port].f1_reg,
            port_cfg[port].e1_reg,
            port_cfg[port].ais_l,
            port_cfg[port].m0_en,
            port_cfg[port].j0_16
          };
        end
        4'd1: read_value[15:0] = {port_cfg[port].k2, port_cfg[port].k1};
        4'd2: read_value[15:0] = {port_cfg[port].z0, port_cfg[port].s1};
        4'd3: read_value[23:0] = {port_cfg[port].e2, port_cfg[port].f1, port_cfg[port].e1};
        4'd4: read_value[15:0] = {port_cfg[port].ldcc_idle, port_cfg[port].sdcc_idle};
        4'd5: read_value[2:0] = port_status[port];
        4'd8, 4'd9, 4'd10, 4'd11: read_value = port_cfg[port].j0[4*word[1:0]+:4];
        default: read_value = '0;
      endcase
    end else if (slot_hit) begin
      read_value[25:16] = slot_rdata.pointer;
      read_value[15:8]  = slot_rdata.c2;
      read_value[2]     = slot_rdata.trace_64;
      read_value[1:0]   = slot_rdata.mode;
    end
  end

  // Answer the access
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      regs.ack <= 1'b0;
      regs.err <= 1'b0;
    end else begin
      regs.ack <= serve;
      regs.err <= serve && slot_hit && slot_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (serve) begin
      regs.rdata <= pend_we ? '0 : read_value;
    end
  end

  // Write the port registers
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic write_port;
    assign write_port = serve && pend_we && port_hit && (port == port_t'(p));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        port_cfg[p]           <= '0;
        port_cfg[p].z0        <= Z0_RESET;
        port_cfg[p].sdcc_idle <= DCC_IDLE_RESET;
        port_cfg[p].ldcc_idle <= DCC_IDLE_RESET;
      end else if (write_port) begin
        unique case (word)
          4'd0: begin
            port_cfg[p].j0_16  <= pend_wdata[0];
            port_cfg[p].m0_en  <= pend_wdata[1];
            port_cfg[p].ais_l  <= pend_wdata[2];
            port_cfg[p].e1_reg <= pend_wdata[3];
            port_cfg[p].f1_reg <= pend_wdata[4];
            port_cfg[p].e2_reg <= pend_wdata[5];
          end
          4'd1: {port_cfg[p].k2, port_cfg[p].k1} <= pend_wdata[15:0];
          4'd2: {port_cfg[p].z0, port_cfg[p].s1} <= pend_wdata[15:0];
          4'd3: {port_cfg[p].e2, port_cfg[p].f1, port_cfg[p].e1} <= pend_wdata[23:0];
          4'd4: {port_cfg[p].ldcc_idle, port_cfg[p].sdcc_idle} <= pend_wdata[15:0];
          4'd8, 4'd9, 4'd10, 4'd11: port_cfg[p].j0[4*word[1:0]+:4] <= pend_wdata;
          default: ;
        endcase
      end
    end
  end

  // Write the slot table, where the sweep resets one round of every lane
  always_ff @(posedge clk) begin
    if (sweep_busy) begin
      for (int l = 0; l < LANES; l++) begin
        slot_cfg[l][sweep_round].pointer  <= POINTER_RESET;
        slot_cfg[l][sweep_round].c2       <= C2_RESET;
        slot_cfg[l][sweep_round].trace_64 <= 1'b0;
        slot_cfg[l][sweep_round].mode     <= TXM_THROUGH;
      end
    end else if (serve && pend_we && slot_hit && !slot_bad) begin
      slot_cfg[slot_lane][slot_round] <= slot_wdata;
    end
  end

endmodule

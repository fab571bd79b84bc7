// Alarm registers and interrupt

module aoh_alarm_regs
  import aoh_pkg::*;
  import aoh_alarm_pkg::*;
(
    input  logic                                             clk,
    input  logic                                             rst_n,
           aoh_reg_if.slave                                  regs,
    output ca_enable_t                                       ca_enable,
    output slot_flags_t                                      slot_mask,
    output logic            [PORT_FLAGS_W:0]                 port_mask,
    output logic                                             slot_clear,
    output slot_t                                            slot_clear_index,
    output slot_flags_t                                      slot_clear_bits,
    output logic                                             port_clear,
    output port_t                                            port_clear_index,
    output logic            [PORT_FLAGS_W:0]                 port_clear_bits,
    output slot_t                                            read_slot,
    input  slot_flags_t                                      read_slot_flags,
    input  slot_flags_t                                      read_slot_event,
    input  slot_ca_t                                         read_slot_ca,
    input  logic            [           1:0]                 read_slot_sfsd,
    input  logic            [     PORTS-1:0][PORT_FLAGS_W:0] port_state,
    input  logic            [     PORTS-1:0][           1:0] port_sfsd,
    input  logic            [     PORTS-1:0][PORT_FLAGS_W:0] port_event,
    input  logic            [     PORTS-1:0]                 rdi_l_sent,
    input  logic            [     PORTS-1:0]                 port_summary,
    input  logic            [    ROUNDS-1:0]                 round_pending,
    input  logic            [    ROUNDS-1:0][     LANES-1:0] snapshot,
    input  logic            [    ROUNDS-1:0][     LANES-1:0] sel_sf,
    input  logic            [    ROUNDS-1:0][     LANES-1:0] sel_sd,
    input  logic                                             rx_lost,
    input  logic                                             sweep_seen,
    input  logic                                             vt_hit,
    input  logic            [          31:0]                 vt_read_value,
    input  logic                                             vt_pending,
    output logic                                             irq
);

  localparam logic [REG_ADDR_W-1:0] IRQ_CTRL = 16'h0000;
  localparam logic [REG_ADDR_W-1:0] IRQ_STATUS = 16'h0004;
  localparam logic [REG_ADDR_W-1:0] SLOT_MASK = 16'h0008;
  localparam logic [REG_ADDR_W-1:0] PORT_MASK = 16'h000C;
  localparam logic [REG_ADDR_W-1:0] GROUP_SUMMARY = 16'h0010;
  localparam logic [REG_ADDR_W-1:0] STATUS = 16'h0014;
  localparam logic [REG_ADDR_W-1:0] CA_ENABLE = 16'h0018;
  localparam logic [REG_ADDR_W-1:0] PORT_STATE_BASE = 16'h0040;
  localparam logic [REG_ADDR_W-1:0] PORT_EVENT_BASE = 16'h0050;
  localparam logic [REG_ADDR_W-1:0] SNAPSHOT_BASE = 16'h0100;
  localparam logic [REG_ADDR_W-1:0] SEL_SF_BASE = 16'h0180;
  localparam logic [REG_ADDR_W-1:0] SEL_SD_BASE = 16'h0200;
  localparam logic [REG_ADDR_W-1:0] SLOT_STATE_BASE = 16'h1000;
  localparam logic [REG_ADDR_W-1:0] SLOT_EVENT_BASE = 16'h2000;
  localparam int GROUPS = ROUNDS / 2;

  logic access;
  logic we;
  logic [REG_ADDR_W-1:2] addr;
  logic [CA_ENABLE_W-1:0] wdata;
  logic irq_enable;
  logic [31:0] read_value;
  logic in_port_state;
  logic in_port_event;
  logic in_snapshot;
  logic in_sel_sf;
  logic in_sel_sd;
  logic in_slot_state;
  logic in_slot_event;
  logic [GROUPS-1:0] group_summary;
  logic [4:0] snapshot_word;

  // Capture the request, answer in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access   <= 1'b0;
      regs.ack <= 1'b0;
    end else begin
      access   <= regs.req;
      regs.ack <= access;
    end
  end

  always_ff @(posedge clk) begin
    if (regs.req) begin
      we    <= regs.we;
      addr  <= regs.addr[REG_ADDR_W-1:2];
      wdata <= regs.wdata[CA_ENABLE_W-1:0];
    end
  end

  // Decode the tables, reserving slots 768 to 1023
  assign in_port_state = (addr[15:4] == PORT_STATE_BASE[15:4]);
  assign in_port_event = (addr[15:4] == PORT_EVENT_BASE[15:4]);
  assign in_snapshot = (addr[15:7] == SNAPSHOT_BASE[15:7]) && (addr[6:2] < 5'(GROUPS));
  assign in_sel_sf = (addr[15:7] == SEL_SF_BASE[15:7]) && (addr[6:2] < 5'(GROUPS));
  assign in_sel_sd = (addr[15:7] == SEL_SD_BASE[15:7]) && (addr[6:2] < 5'(GROUPS));
  assign in_slot_state = (addr[15:12] == SLOT_STATE_BASE[15:12]) && (addr[11:10] != 2'b11);
  assign in_slot_event = (addr[15:12] == SLOT_EVENT_BASE[15:12]) && (addr[11:10] != 2'b11);
  assign snapshot_word = addr[6:2];
  assign read_slot = addr[11:2];

  // Clear event bits
  assign slot_clear = access && we && in_slot_event;
  assign slot_clear_index = addr[11:2];
  assign slot_clear_bits = wdata[SLOT_FLAGS_W-1:0];
  assign port_clear = access && we && in_port_event;
  assign port_clear_index = addr[3:2];
  assign port_clear_bits = wdata[PORT_FLAGS_W:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable <= 1'b0;
      slot_mask  <= '0;
      port_mask  <= '0;
      ca_enable  <= CA_ENABLE_RESET;
    end else if (access && we) begin
      if (addr == IRQ_CTRL[15:2]) begin
        irq_enable <= wdata[0];
      end
      if (addr == SLOT_MASK[15:2]) begin
        slot_mask <= wdata[SLOT_FLAGS_W-1:0];
      end
      if (addr == PORT_MASK[15:2]) begin
        port_mask <= wdata[PORT_FLAGS_W:0];
      end
      if (addr == CA_ENABLE[15:2]) begin
        ca_enable <= wdata;
      end
    end
  end

  // Select the read data
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_summary[g] = round_pending[2*g] || round_pending[2*g+1];
    end
  end

  always_comb begin
    read_value = '0;
    if (addr == IRQ_CTRL[15:2]) begin
      read_value[0] = irq_enable;
    end else if (addr == IRQ_STATUS[15:2]) begin
      read_value[PORTS-1:0] = port_summary;
      read_value[4] = vt_pending;
      read_value[8] = irq;
    end else if (addr == SLOT_MASK[15:2]) begin
      read_value[SLOT_FLAGS_W-1:0] = slot_mask;
    end else if (addr == PORT_MASK[15:2]) begin
      read_value[PORT_FLAGS_W:0] = port_mask;
    end else if (addr == GROUP_SUMMARY[15:2]) begin
      read_value[GROUPS-1:0] = group_summary;
    end else if (addr == STATUS[15:2]) begin
      read_value[1:0] = {sweep_seen, rx_lost};
    end else if (addr == CA_ENABLE[15:2]) begin
      read_value[CA_ENABLE_W-1:0] = ca_enable;
    end else if (in_port_state) begin
      read_value[PORT_FLAGS_W:0] = port_state[addr[3:2]];
      read_value[16] = rdi_l_sent[addr[3:2]];
      read_value[18:17] = port_sfsd[addr[3:2]];
    end else if (in_port_event) begin
      read_value[PORT_FLAGS_W:0] = port_event[addr[3:2]];
    end else if (in_snapshot) begin
      read_value = {snapshot[{snapshot_word, 1'b1}], snapshot[{snapshot_word, 1'b0}]};
    end else if (in_sel_sf) begin
      read_value = {sel_sf[{snapshot_word, 1'b1}], sel_sf[{snapshot_word, 1'b0}]};
    end else if (in_sel_sd) begin
      read_value = {sel_sd[{snapshot_word, 1'b1}], sel_sd[{snapshot_word, 1'b0}]};
    end else if (in_slot_state) begin
      read_value[SLOT_FLAGS_W-1:0] = read_slot_flags;
      read_value[16] = read_slot_ca.ais;
      read_value[17] = read_slot_ca.rdi;
      read_value[20:18] = read_slot_ca.erdi;
      read_value[22:21] = read_slot_sfsd;
    end else if (in_slot_event) begin
      read_value[SLOT_FLAGS_W-1:0] = read_slot_event;
    end else if (vt_hit) begin
      read_value = vt_read_value;
    end
  end

  always_ff @(posedge clk) begin
    if (access) begin
      regs.rdata <= we ? '0 : read_value;
    end
  end

  assign regs.err = 1'b0;

  // Drive the interrupt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= irq_enable && ((|port_summary) || vt_pending);
    end
  end

endmodule

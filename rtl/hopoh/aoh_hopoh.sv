// High-order path overhead

module aoh_hopoh
  import aoh_pkg::*;
  import aoh_hopoh_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          aoh_cfg_if.snk       cfg,
          aoh_reg_if.slave     regs,
          aoh_reg_if.slave     exp_trace,
          aoh_reg_if.slave     acc_trace,
          aoh_rx_stream_if.snk in,
          aoh_poh_evt_if.src   evt,
          aoh_h4_if.src        h4
);

  localparam logic [3:0] TABLE_CFG = 4'h1;
  localparam logic [3:0] TABLE_STATUS = 4'h2;
  localparam logic [3:0] TABLE_B3 = 4'h3;
  localparam logic [3:0] TABLE_REI = 4'h4;
  localparam row_t STUFF_ROW = 4'd3;
  localparam col_t FIRST_SPE_COL = col_t'(TOH_COLS);

  typedef enum logic [1:0] {
    REG_IDLE,
    REG_WAIT,
    REG_ANSWER
  } reg_state_e;

  logic clearing;
  round_t clear_round;

  // Stream stage 1
  byte_t [LANES-1:0] data_s1;
  logic [LANES-1:0] spe_s1;
  logic [LANES-1:0] j1_s1;
  logic [LANES-1:0] poh_s1;
  logic [LANES-1:0] hold_s1;
  logic [LANES-1:0] unmarked_s1;
  round_t [LANES-1:0] round_s1;
  row_t [LANES-1:0] row_s1;
  col_t [LANES-1:0] col_s1;
  ctype_e [LANES-1:0] ctype_s1;

  // Stream stage 2
  byte_t [LANES-1:0] data_s2;
  logic [LANES-1:0] spe_s2;
  logic [LANES-1:0] j1_s2;
  logic [LANES-1:0] poh_s2;
  logic [LANES-1:0] hold_s2;
  logic [LANES-1:0] unmarked_s2;
  round_t [LANES-1:0] round_s2;
  ctype_e [LANES-1:0] ctype_s2;

  // Stream stage 3
  byte_t [LANES-1:0] data_s3;
  logic [LANES-1:0] unmarked_s3;
  round_t [LANES-1:0] round_s3;
  ctype_e [LANES-1:0] ctype_s3;

  logic [LANES-1:0] restart;
  logic [LANES-1:0] restart_s3;
  logic [LANES-1:0] sdh;
  logic [LANES-1:0] close_s3;
  byte_t [LANES-1:0] close_bip_s3;
  logic [LANES-1:0] close_ok_s3;
  logic [LANES-1:0][3:0] b3_count_s3;
  slot_cfg_t [LANES-1:0] cfg_s2;

  logic [LANES-1:0][ROUNDS-1:0] tim;
  logic [LANES-1:0][ROUNDS-1:0] trace_stable;
  logic [LANES-1:0] queue_push;
  logic [LANES-1:0] queue_ready;
  round_t [LANES-1:0] queue_round;
  byte_t [LANES-1:0] queue_byte;
  logic [LANES-1:0] queue_fmt16;
  logic [LANES-1:0] queue_tim_en;
  logic [LANES-1:0] queue_pop;

  reg_state_e reg_state;
  logic reg_we;
  logic [REG_ADDR_W-1:2] reg_addr;
  slot_cfg_t reg_wdata;
  logic [3:0] reg_table;
  logic reg_slot_ok;
  lane_t reg_lane;
  round_t reg_round;
  logic slot_access;
  slot_op_e op_kind;
  logic op_turn;
  logic [LANES-1:0] op_go;
  logic [LANES-1:0][31:0] op_value;

  // Per-lane port settings
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      restart[l] = cfg.restart[lane_port(lane_t'(l), cfg.mode)];
      sdh[l] = (cfg.std[lane_port(lane_t'(l), cfg.mode)] == STD_SDH);
    end
  end

  // Clear every lane table after reset
  aoh_clear_sweep #(
      .ENTRIES(ROUNDS)
  ) u_sweep (
      .clk     (clk),
      .start   (!rst_n),
      .clearing(clearing),
      .index   (clear_round)
  );

  // Register the stream marks with their timing, and hold the stream while the sweep runs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spe_s1 <= '0;
      j1_s1 <= '0;
      poh_s1 <= '0;
      spe_s2 <= '0;
      j1_s2 <= '0;
      poh_s2 <= '0;
      unmarked_s3 <= '0;
      restart_s3 <= '0;
    end else begin
      spe_s1 <= in.spe;
      j1_s1 <= in.j1;
      poh_s1 <= in.poh;
      spe_s2 <= spe_s1;
      j1_s2 <= j1_s1;
      poh_s2 <= poh_s1;
      unmarked_s3 <= unmarked_s2;
      restart_s3 <= restart;
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      data_s1[l]  <= in.data[l];
      hold_s1[l]  <= in.hold[l/LANES_PER_QUARTER] || clearing;
      round_s1[l] <= in.qt[l/LANES_PER_QUARTER].round;
      row_s1[l]   <= in.qt[l/LANES_PER_QUARTER].row;
      col_s1[l]   <= in.qt[l/LANES_PER_QUARTER].col;
      ctype_s1[l] <= cfg.ctype[l][in.qt[l/LANES_PER_QUARTER].round[3:0]];
    end
    data_s2 <= data_s1;
    hold_s2 <= hold_s1;
    unmarked_s2 <= unmarked_s1;
    round_s2 <= round_s1;
    ctype_s2 <= ctype_s1;
    data_s3 <= data_s2;
    round_s3 <= round_s2;
    ctype_s3 <= ctype_s2;
  end

  // Find SPE bytes that carry no mark
  // A marked slot has spe on every byte of columns 3 to 89 except a stuff byte in row 3, column 3,
  // so a low spe anywhere else means that the slot's group lost its marks.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      unmarked_s1[l] = !spe_s1[l] && (col_s1[l] >= FIRST_SPE_COL) &&
          !(row_s1[l] == STUFF_ROW && col_s1[l] == FIRST_SPE_COL);
    end
  end

  // B3 group parity
  aoh_hopoh_b3 u_b3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .mode        (cfg.mode),
      .restart     (restart_s3),
      .close_s3    (close_s3),
      .close_bip_s3(close_bip_s3),
      .close_ok_s3 (close_ok_s3),
      .unmarked_s3 (unmarked_s3),
      .data_s3     (data_s3),
      .round_s3    (round_s3),
      .ctype_s3    (ctype_s3),
      .b3_count_s3 (b3_count_s3)
  );

  // Slot tables, POH state and J1 queues per lane
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    aoh_hopoh_lane u_lane (
        .clk         (clk),
        .rst_n       (rst_n),
        .restart     (restart[l]),
        .sdh         (sdh[l]),
        .clearing    (clearing),
        .clear_round (clear_round),
        .round_s1    (round_s1[l]),
        .spe_s2      (spe_s2[l]),
        .j1_s2       (j1_s2[l]),
        .poh_s2      (poh_s2[l]),
        .hold_s2     (hold_s2[l]),
        .unmarked_s2 (unmarked_s2[l]),
        .round_s2    (round_s2[l]),
        .data_s2     (data_s2[l]),
        .round_s3    (round_s3[l]),
        .b3_count_s3 (b3_count_s3[l]),
        .close_s3    (close_s3[l]),
        .close_bip_s3(close_bip_s3[l]),
        .close_ok_s3 (close_ok_s3[l]),
        .tim         (tim[l]),
        .trace_stable(trace_stable[l]),
        .cfg_s2      (cfg_s2[l]),
        .evt_valid   (evt.valid[l]),
        .evt_round   (evt.round[l]),
        .evt_rec     (evt.evt[l]),
        .evt_phase   (h4.phase[l]),
        .op_go       (op_go[l]),
        .op_kind     (op_kind),
        .op_cfg      (reg_wdata),
        .op_value    (op_value[l])
    );

    assign queue_push[l] = poh_s2[l] && j1_s2[l] && !hold_s2[l];

    // Send the H4 phase with each record
    assign h4.valid[l] = evt.valid[l];
    assign h4.round[l] = evt.round[l];
    assign h4.lom[l] = evt.evt[l].lom;

    aoh_hopoh_jq u_queue (
        .clk         (clk),
        .rst_n       (rst_n),
        .push        (queue_push[l]),
        .push_round  (round_s2[l]),
        .push_byte   (data_s2[l]),
        .push_fmt16  (cfg_s2[l].trace_16),
        .push_tim_en (cfg_s2[l].tim_en),
        .pop         (queue_pop[l]),
        .ready       (queue_ready[l]),
        .first_round (queue_round[l]),
        .first_byte  (queue_byte[l]),
        .first_fmt16 (queue_fmt16[l]),
        .first_tim_en(queue_tim_en[l])
    );
  end

  // J1 trace engine and RAM windows
  aoh_hopoh_trace u_trace (
      .clk         (clk),
      .rst_n       (rst_n),
      .restart     (restart),
      .queue_ready (queue_ready),
      .queue_round (queue_round),
      .queue_byte  (queue_byte),
      .queue_fmt16 (queue_fmt16),
      .queue_tim_en(queue_tim_en),
      .queue_pop   (queue_pop),
      .tim         (tim),
      .trace_stable(trace_stable),
      .exp_trace   (exp_trace),
      .acc_trace   (acc_trace)
  );

  // Region 5 decode
  assign reg_table = reg_addr[15:12];
  assign reg_slot_ok = (reg_addr[11:10] != 2'b11);
  assign reg_lane = reg_addr[5:2];
  assign reg_round = reg_addr[11:6];

  always_comb begin
    slot_access = 1'b0;
    op_kind = SLOT_READ_CFG;
    if (reg_slot_ok) begin
      unique case (reg_table)
        TABLE_CFG: begin
          slot_access = 1'b1;
          op_kind = reg_we ? SLOT_WRITE_CFG : SLOT_READ_CFG;
        end
        TABLE_STATUS: begin
          slot_access = !reg_we;
          op_kind = SLOT_READ_STATUS;
        end
        TABLE_B3: begin
          slot_access = !reg_we;
          op_kind = SLOT_CLEAR_B3;
        end
        TABLE_REI: begin
          slot_access = !reg_we;
          op_kind = SLOT_CLEAR_REI;
        end
        default: ;
      endcase
    end
  end

  // Serve a slot when it leaves the write stage and no later byte of it is in flight
  // The rounds only repeat this early at a new alignment of the stream timing.
  assign op_turn = (round_s3[reg_lane] == reg_round) && (round_s2[reg_lane] != reg_round) &&
      (round_s1[reg_lane] != reg_round);

  always_comb begin
    op_go = '0;
    op_go[reg_lane] = (reg_state == REG_WAIT) && !clearing && slot_access && op_turn;
  end

  always_ff @(posedge clk) begin
    if (reg_state == REG_IDLE && regs.req) begin
      reg_we <= regs.we;
      reg_addr <= regs.addr[REG_ADDR_W-1:2];
      reg_wdata <= slot_cfg_t'(regs.wdata[CFG_W-1:0]);
    end
  end

  // Take no access before the sweep has ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reg_state <= REG_IDLE;
      regs.ack  <= 1'b0;
    end else begin
      regs.ack <= 1'b0;
      unique case (reg_state)
        REG_IDLE: begin
          if (regs.req) begin
            reg_state <= REG_WAIT;
          end
        end

        REG_WAIT: begin
          if (!clearing && !slot_access) begin
            regs.ack  <= 1'b1;
            reg_state <= REG_IDLE;
          end else if (!clearing && op_turn) begin
            reg_state <= REG_ANSWER;
          end
        end

        REG_ANSWER: begin
          regs.ack  <= 1'b1;
          reg_state <= REG_IDLE;
        end

        default: reg_state <= REG_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (reg_state == REG_WAIT) begin
      regs.rdata <= '0;
    end else if (reg_state == REG_ANSWER && !reg_we) begin
      regs.rdata <= op_value[reg_lane];
    end
  end

  assign regs.err = 1'b0;

endmodule

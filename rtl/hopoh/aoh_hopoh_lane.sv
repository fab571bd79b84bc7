// Path overhead state of one lane

module aoh_hopoh_lane
  import aoh_pkg::*;
  import aoh_hopoh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic restart,
    input logic sdh,

    // Clearing sweep after reset
    input logic   clearing,
    input round_t clear_round,

    // Table read stage
    input round_t round_s1,

    // Update stage
    input logic   spe_s2,
    input logic   j1_s2,
    input logic   poh_s2,
    input logic   hold_s2,
    input logic   unmarked_s2,
    input round_t round_s2,
    input byte_t  data_s2,

    // Write stage
    input round_t       round_s3,
    input logic   [3:0] b3_count_s3,

    // SPE closes for the group parity
    output logic  close_s3,
    output byte_t close_bip_s3,
    output logic  close_ok_s3,

    // Trace results and the configuration of the byte in the update stage
    input  logic      [ROUNDS-1:0] tim,
    input  logic      [ROUNDS-1:0] trace_stable,
    output slot_cfg_t              cfg_s2,

    // Records
    output logic           evt_valid,
    output round_t         evt_round,
    output poh_evt_t       evt_rec,
    output logic     [1:0] evt_phase,

    // Register access at the slot's turn
    input  logic             op_go,
    input  slot_op_e         op_kind,
    input  slot_cfg_t        op_cfg,
    output logic      [31:0] op_value
);

  localparam int RDI_FRAMES_SDH = 5;
  localparam int RDI_FRAMES_SONET = 10;
  localparam int ERDI_FRAMES = 10;
  localparam int C2_FRAMES = 5;
  localparam int LOM_ENTER_FRAMES = 8;
  localparam int LOM_EXIT_FRAMES = 2;
  localparam int PASS_W = $clog2(ROUNDS + 1);

  localparam logic [3:0] POH_B3 = 4'd1;
  localparam logic [3:0] POH_C2 = 4'd2;
  localparam logic [3:0] POH_G1 = 4'd3;
  localparam logic [3:0] POH_H4 = 4'd5;

  slot_entry_t entry_rd;
  slot_entry_t entry_cur;
  slot_entry_t entry_next;
  slot_entry_t entry_s3;
  slot_entry_t entry_wr;
  logic table_we;
  round_t table_waddr;
  slot_entry_t table_wdata;

  logic clear_s2;
  logic [PASS_W-1:0] pass_left;
  logic restarting;
  logic timing_jump;

  poh_state_t state_cur;
  poh_state_t state_next;
  path_status_t status_cur;
  path_status_t status_next;
  label_t label_next;
  logic tim_s2;
  logic poh_taken;
  logic is_j1;
  logic spe_start;
  logic active;
  logic [3:0] poh_byte;
  logic [3:0] rei_value;
  logic [2:0] erdi_code;
  logic [3:0] rdi_frames;
  logic h4_in_sequence;
  logic record;
  logic b3_byte;
  logic rei_byte;

  logic b3_byte_s3;
  logic rei_byte_s3;
  logic [3:0] rei_s3;
  logic [COUNT_W-1:0] b3_count_new;
  logic [COUNT_W-1:0] rei_count_new;
  label_t label_s3;
  logic [31:0] status_word_s3;

  // Read the slot's entry one cycle ahead of its update
  aoh_ram_1r1w #(
      .WIDTH($bits(slot_entry_t)),
      .DEPTH(ROUNDS)
  ) u_table (
      .clk  (clk),
      .re   (1'b1),
      .raddr(round_s1),
      .rdata(entry_rd),
      .we   (table_we),
      .waddr(table_waddr),
      .wdata(table_wdata)
  );

  // Keep a copy of the sweep flag in each lane, because it gates every field of the entry
  always_ff @(posedge clk) begin
    tim_s2   <= tim[round_s1];
    clear_s2 <= clearing;
  end

  // Restart pass over the lane's 48 slots
  // A new alignment of the stream timing moves the rounds, so the pass starts again from
  // the first byte that does not follow its predecessor. The stream is held around it.
  assign timing_jump = (round_s2 != next_round(round_s3));
  assign restarting  = (pass_left != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_left <= '0;
    end else if (restart) begin
      pass_left <= PASS_W'(ROUNDS);
    end else if (restarting && timing_jump) begin
      pass_left <= PASS_W'(ROUNDS - 1);
    end else if (restarting) begin
      pass_left <= pass_left - 1'b1;
    end
  end

  // Replace the fields that reset and restart clear
  always_comb begin
    entry_cur = entry_rd;
    if (clear_s2) begin
      entry_cur = ENTRY_RESET;
    end else if (restarting) begin
      entry_cur.status = '0;
      entry_cur.poh = '0;
      entry_cur.seen = 1'b0;
      entry_cur.next_place = '0;
      entry_cur.acc_ok = 1'b0;
      entry_cur.acc_bip = '0;
    end
  end

  assign cfg_s2 = entry_cur.cfg;

  // Process no POH byte in hold
  assign poh_taken = poh_s2 && !hold_s2;
  assign is_j1 = poh_taken && j1_s2;
  assign spe_start = poh_s2 && j1_s2;
  assign active = poh_taken && (is_j1 || entry_cur.seen);
  assign state_cur = entry_cur.seen ? entry_cur.poh : '0;
  assign status_cur = entry_cur.status;
  assign rdi_frames = sdh ? 4'(RDI_FRAMES_SDH) : 4'(RDI_FRAMES_SONET);
  assign rei_value = (data_s2[7:4] <= 4'd8) ? data_s2[7:4] : 4'd0;
  assign erdi_code = data_s2[3:1];
  assign h4_in_sequence = (data_s2[1:0] == status_cur.h4_phase + 2'd1);

  // Number the byte by its place in the SPE
  // The place is counted over every POH mark from the J1 on, so a justification that moves
  // POH bytes to another row changes no number. Held marks are counted as well, because the
  // marks go on at the held offset.
  assign poh_byte = entry_cur.next_place;

  // Update the slot for one POH byte
  always_comb begin
    state_next = state_cur;
    status_next = status_cur;
    record = 1'b0;
    b3_byte = 1'b0;
    rei_byte = 1'b0;

    if (!is_j1) begin
      unique case (poh_byte)
        POH_B3: b3_byte = active;

        POH_C2: begin
          if (data_s2 == state_cur.c2_cand) begin
            if (state_cur.c2_run < 3'(C2_FRAMES)) begin
              state_next.c2_run = state_cur.c2_run + 3'd1;
            end
          end else begin
            state_next.c2_cand = data_s2;
            state_next.c2_run  = 3'd1;
          end
          if (state_next.c2_run == 3'(C2_FRAMES)) begin
            status_next.acc_c2   = data_s2;
            status_next.c2_valid = 1'b1;
          end
        end

        POH_G1: begin
          state_next.rei_spe = rei_value;
          rei_byte = active;

          // RDI-P persistence
          if (data_s2[3] != status_cur.rdi) begin
            state_next.rdi_run = state_cur.rdi_run + 4'd1;
            if (state_next.rdi_run >= rdi_frames) begin
              status_next.rdi = data_s2[3];
              state_next.rdi_run = '0;
            end
          end else begin
            state_next.rdi_run = '0;
          end

          // ERDI-P code acceptance
          if (sdh) begin
            status_next.erdi = '0;
            state_next.erdi_run = '0;
          end else begin
            if (erdi_code == state_cur.erdi_cand) begin
              if (state_cur.erdi_run < 4'(ERDI_FRAMES)) begin
                state_next.erdi_run = state_cur.erdi_run + 4'd1;
              end
            end else begin
              state_next.erdi_cand = erdi_code;
              state_next.erdi_run  = 4'd1;
            end
            if (state_next.erdi_run == 4'(ERDI_FRAMES)) begin
              status_next.erdi = erdi_code;
            end
          end
        end

        POH_H4: begin
          status_next.h4_phase = data_s2[1:0];
          if (status_cur.lom == h4_in_sequence) begin
            state_next.lom_run = state_cur.lom_run + 4'd1;
            if (!status_cur.lom && state_next.lom_run >= 4'(LOM_ENTER_FRAMES)) begin
              status_next.lom = 1'b1;
              state_next.lom_run = '0;
            end else if (status_cur.lom && state_next.lom_run >= 4'(LOM_EXIT_FRAMES)) begin
              status_next.lom = 1'b0;
              state_next.lom_run = '0;
            end
          end else begin
            state_next.lom_run = '0;
          end
          record = active;
        end

        default: ;
      endcase
    end
  end

  assign label_next = label_defects(
      status_next.acc_c2, status_next.c2_valid, entry_cur.cfg.exp_c2, sdh
  );

  // Fold the byte into the slot's parity and take its POH update
  // A J1 or SPE-start mark closes the SPE even in hold, so that the group value of an SPE
  // ending in hold is never compared against an older one.
  always_comb begin
    entry_next = entry_cur;
    if (hold_s2 || unmarked_s2) begin
      entry_next.acc_ok = 1'b0;
    end else if (spe_s2 && j1_s2) begin
      entry_next.acc_ok = 1'b1;
    end
    if (spe_s2 && !hold_s2) begin
      entry_next.acc_bip = j1_s2 ? data_s2 : entry_cur.acc_bip ^ data_s2;
    end
    if (active) begin
      entry_next.seen   = 1'b1;
      entry_next.poh    = state_next;
      entry_next.status = status_next;
    end

    // Count the place of the next POH byte
    if (spe_start) begin
      entry_next.next_place = 4'd1;
    end else if (poh_s2 && entry_cur.next_place != 4'(POH_BYTES)) begin
      entry_next.next_place = entry_cur.next_place + 4'd1;
    end

    // Clear the SPE's counts once its record has sent them and at every J1, held or not,
    // so that a record never carries the counts of an earlier SPE
    if (record || spe_start) begin
      entry_next.poh.b3_spe  = '0;
      entry_next.poh.rei_spe = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      close_s3 <= 1'b0;
      b3_byte_s3 <= 1'b0;
      rei_byte_s3 <= 1'b0;
    end else begin
      close_s3 <= spe_s2 && j1_s2;
      b3_byte_s3 <= b3_byte;
      rei_byte_s3 <= rei_byte;
    end
  end

  always_ff @(posedge clk) begin
    close_bip_s3 <= entry_cur.acc_bip;
    close_ok_s3 <= entry_cur.acc_ok;
    rei_s3 <= rei_value;
    entry_s3 <= entry_next;
  end

  // Path record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_valid <= 1'b0;
    end else begin
      evt_valid <= record;
    end
  end

  always_ff @(posedge clk) begin
    if (record) begin
      evt_round <= round_s2;
      evt_rec.uneq <= label_next.uneq;
      evt_rec.plm <= label_next.plm;
      evt_rec.pdi <= label_next.pdi;
      evt_rec.vc_ais <= label_next.vc_ais;
      evt_rec.tim <= tim_s2 && entry_cur.cfg.tim_en;
      evt_rec.rdi <= status_next.rdi;
      evt_rec.erdi <= status_next.erdi;
      evt_rec.lom <= status_next.lom;
      evt_rec.b3_errors <= state_next.b3_spe;
      evt_rec.rei <= state_next.rei_spe;
      evt_phase <= status_next.h4_phase;
    end
  end

  // Count the SPE and serve a register access, then write the entry back
  assign b3_count_new = b3_byte_s3 ? add_saturate(
      entry_s3.b3_count, b3_count_s3
  ) : entry_s3.b3_count;
  assign rei_count_new = rei_byte_s3 ? add_saturate(
      entry_s3.rei_count, rei_s3
  ) : entry_s3.rei_count;

  always_comb begin
    entry_wr = entry_s3;
    entry_wr.b3_count = b3_count_new;
    entry_wr.rei_count = rei_count_new;
    if (b3_byte_s3) begin
      entry_wr.poh.b3_spe = b3_count_s3;
    end
    if (op_go) begin
      unique case (op_kind)
        SLOT_WRITE_CFG: entry_wr.cfg = op_cfg;
        SLOT_CLEAR_B3: entry_wr.b3_count = '0;
        SLOT_CLEAR_REI: entry_wr.rei_count = '0;
        default: ;
      endcase
    end
  end

  // The sweep takes the write port, and the entries it writes are read as reset values
  assign table_we = 1'b1;
  assign table_waddr = clearing ? clear_round : round_s3;
  assign table_wdata = clearing ? ENTRY_RESET : entry_wr;

  // Register value of the slot, with the update of this cycle
  assign label_s3 = label_defects(
      entry_s3.status.acc_c2, entry_s3.status.c2_valid, entry_s3.cfg.exp_c2, sdh
  );
  assign status_word_s3 = {
    10'd0,
    trace_stable[round_s3],
    entry_s3.status.h4_phase,
    entry_s3.status.lom,
    entry_s3.status.erdi,
    entry_s3.status.rdi,
    tim[round_s3] && entry_s3.cfg.tim_en,
    label_s3.vc_ais,
    label_s3.pdi,
    label_s3.plm,
    label_s3.uneq,
    entry_s3.status.c2_valid,
    entry_s3.status.acc_c2
  };

  // Keep the value for the answer in the next cycle, which leaves the counter add a cycle of its own
  always_ff @(posedge clk) begin
    if (op_go) begin
      unique case (op_kind)
        SLOT_READ_CFG:    op_value <= 32'(entry_s3.cfg);
        SLOT_READ_STATUS: op_value <= status_word_s3;
        SLOT_CLEAR_B3:    op_value <= b3_count_new;
        SLOT_CLEAR_REI:   op_value <= rei_count_new;
        default:          op_value <= '0;
      endcase
    end
  end

endmodule

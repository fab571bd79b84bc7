// Transmit slot path and add stage

module aoh_txoh_path
  import aoh_pkg::*;
  import aoh_txoh_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  line_mode_e                                line_mode,
    input  std_e       [PORTS-1:0]                    port_std,
    input  ctype_e     [LANES-1:0][STS3_PER_LANE-1:0] ctype,
    input  byte_t      [LANES-1:0]                    in_data,
    input  logic       [LANES-1:0]                    in_mark,
    input  qtime_t                                    in_tt,
    input  logic       [LANES-1:0]                    in_src_change,
    output logic       [LANES-1:0]                    ndf_heads,
    output round_t                                    ndf_round,
    input  slot_ca_t   [LANES-1:0][       ROUNDS-1:0] slot_ca,
    output logic       [LANES-1:0]                    rei_p_take,
    output round_t                                    rei_p_round,
    input  logic       [LANES-1:0][              3:0] rei_p_count,
    input  logic                                      sweep_busy,
    input  round_t                                    sweep_round,
    input  slot_cfg_t  [LANES-1:0][       ROUNDS-1:0] slot_cfg,
    output logic       [      5:0]                    frame_count,
    output logic                                      fetch_start,
    output round_t                                    j1_round,
    input  byte_t      [LANES-1:0]                    j1_byte,
    output logic       [LANES-1:0]                    add_req_spe,
    output logic       [LANES-1:0]                    add_req_j1,
    output logic       [LANES-1:0]                    pre_spe,
    output logic       [LANES-1:0]                    pre_j1,
    output qtime_t                                    pre_tag,
    output qtime_t                                    add_tag,
    input  byte_t      [LANES-1:0]                    add_data,
    output byte_t      [LANES-1:0]                    pay_data,
    output qtime_t                                    pay_tt
);

  localparam int PIPE = ADD_LATENCY + 1;
  localparam int S0 = ADD_LATENCY - 1;
  localparam int S1 = ADD_LATENCY;

  typedef struct packed {
    tx_mode_e mode;
    offset_t  pointer;
  } active_t;

  typedef struct packed {
    logic [2:0] code;
    logic [4:0] count;
  } rdi_hold_t;

  // Repair the H1H2 of a changed source, less the NDF bits that it always sends
  function automatic logic [11:0] repair_pointer(input logic increment, input logic [3:0] h1,
                                                 input logic [8:0] h2);
    offset_t raw;
    offset_t plain;
    offset_t fixed;
    raw = {h1[1:0], h2[7:0]};
    if (increment) begin
      plain = raw ^ I_BITS;
      fixed = (plain >= offset_t'(OFFSET_MAX)) ? '0 : plain + 1'b1;
    end else if (h2[8]) begin
      plain = raw ^ D_BITS;
      fixed = ((plain == '0) || (plain > offset_t'(OFFSET_MAX))) ? offset_t'(OFFSET_MAX) : plain - 1'b1;
    end else begin
      fixed = raw;
    end
    repair_pointer = {h1[3:2], fixed};
  endfunction

  active_t     [  LANES-1:0][ROUNDS-1:0] active;
  logic        [  LANES-1:0][ROUNDS-1:0] changed;

  qtime_t                                in_tt_q;
  qtime_t                                req_tt;
  logic                                  req_boundary;
  offset_t                               req_base;
  lane_class_t [  LANES-1:0]             req_class;
  logic        [  LANES-1:0]             req_spe;
  logic        [  LANES-1:0]             req_j1;

  lane_class_t [   PIPE-1:0][ LANES-1:0] class_pipe;
  qtime_t      [   PIPE-1:0]             tt_pipe;

  logic        [        5:0]             write_ptr;
  logic        [        5:0]             read_ptr;
  logic        [        5:0]             fill;
  logic                                  primed;
  logic        [LANES*8-1:0]             ram_rdata;

  byte_t       [  LANES-1:0]             data_s1;
  round_t                                round_s0;
  qtime_t                                tt_s1;
  lane_class_t [  LANES-1:0]             class_s0;
  lane_class_t [  LANES-1:0]             class_s1;
  lane_class_t [  LANES-1:0]             class_s2;
  byte_t       [  LANES-1:0]             byte_s1;

  logic                                  in_h1;
  logic                                  in_h2;

  // Step back to the request position from the input position of the cycle
  // before, one round less, so that the request decode behind lo.pre_* does
  // not start at an input port. The transmit position runs on by one round
  // every cycle, so the request position is unchanged. It can differ only in
  // the first cycles after reset, while the sweep holds the requests off.
  always_ff @(posedge clk) begin
    in_tt_q <= in_tt;
  end

  assign req_tt       = tt_back(in_tt_q, REQ_LEAD - 1);
  assign req_boundary = (req_tt.row == '0) && (req_tt.col == '0);
  assign req_base     = row_base(req_tt.row) + offset_t'(req_tt.col) - offset_t'(TOH_COLS);

  for (genvar l = 0; l < LANES; l++) begin : g_req
    ctype_e   req_ctype;
    lane_t    group_lane;
    round_t   group_round;
    tx_mode_e cfg_mode;
    offset_t  cfg_pointer;
    active_t  act_now;
    tx_mode_e mode_now;
    offset_t  pointer_now;
    logic     differs;
    offset_t  spe_byte;
    logic     head;
    logic     spe;
    logic     gen_poh;

    // Take the group head's mode and pointer. A head in an earlier round of this column has
    // already taken its new values, so a register write cannot split the group.
    assign req_ctype = ctype[l][req_tt.round[3:0]];
    assign group_lane = head_lane(req_ctype, lane_t'(l), line_mode);
    assign group_round = head_round(req_ctype, req_tt.round);
    assign cfg_mode = (group_round == req_tt.round) ? slot_cfg[group_lane][group_round].mode :
        active[group_lane][group_round].mode;
    assign cfg_pointer = (group_round == req_tt.round) ? slot_cfg[group_lane][group_round].pointer :
        active[group_lane][group_round].pointer;
    assign act_now = active[l][req_tt.round];
    assign mode_now = req_boundary ? cfg_mode : act_now.mode;
    assign pointer_now = req_boundary ? cfg_pointer : act_now.pointer;
    assign differs     = (cfg_mode != act_now.mode)
        || (((cfg_mode == TXM_ADD) || (cfg_mode == TXM_UNEQ)) && (cfg_pointer != act_now.pointer));

    // Count SPE bytes from J1
    assign spe_byte = (req_base >= pointer_now) ? req_base - pointer_now : req_base - pointer_now + SPE_BYTES;
    assign head = is_head(req_ctype, lane_t'(l), req_tt.round, line_mode);
    assign spe = req_tt.col >= col_t'(TOH_COLS);
    assign gen_poh  = head && ((spe_byte == '0) || (spe_byte == POH_B3) || (spe_byte == POH_C2)
        || (spe_byte == POH_G1));

    assign req_class[l].mode = mode_now;
    assign req_class[l].head = head;
    assign req_class[l].spe = spe;
    assign req_class[l].j1 = spe && (spe_byte == '0);
    assign req_class[l].b3 = spe && (spe_byte == POH_B3);
    assign req_class[l].c2 = spe && (spe_byte == POH_C2);
    assign req_class[l].g1 = spe && (spe_byte == POH_G1);
    assign req_class[l].ndf = req_boundary ? differs : changed[l][req_tt.round];

    assign req_spe[l] = (mode_now == TXM_ADD) && spe && !gen_poh;
    assign req_j1[l] = (mode_now == TXM_ADD) && spe && (spe_byte == '0);
    assign pre_spe[l] = !sweep_busy && (mode_now == TXM_ADD) && spe;
    assign pre_j1[l] = !sweep_busy && req_j1[l];

    // Take the new mode at the slot's frame boundary
    always_ff @(posedge clk) begin
      if (sweep_busy) begin
        active[l][sweep_round].mode    <= TXM_THROUGH;
        active[l][sweep_round].pointer <= POINTER_RESET;
        changed[l][sweep_round]        <= 1'b0;
      end else if (req_boundary) begin
        active[l][req_tt.round].mode    <= cfg_mode;
        active[l][req_tt.round].pointer <= cfg_pointer;
        changed[l][req_tt.round]        <= differs;
      end
    end
  end

  // Request add bytes
  always_ff @(posedge clk) begin
    if (!rst_n || sweep_busy) begin
      add_req_spe <= '0;
      add_req_j1  <= '0;
    end else begin
      add_req_spe <= req_spe;
      add_req_j1  <= req_j1;
    end
  end

  assign add_tag = tt_pipe[0];
  assign pre_tag = req_tt;

  // Carry the classification to the add stage. It is zero during the sweep,
  // because the tables are not valid yet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_pipe <= '0;
      tt_pipe    <= '0;
    end else begin
      class_pipe[0] <= sweep_busy ? '0 : req_class;
      tt_pipe[0]    <= req_tt;
      for (int i = 1; i < PIPE; i++) begin
        class_pipe[i] <= class_pipe[i-1];
        tt_pipe[i]    <= tt_pipe[i-1];
      end
    end
  end

  assign class_s0 = class_pipe[S0];
  assign class_s1 = class_pipe[S1];
  assign round_s0 = tt_pipe[S0].round;
  assign tt_s1    = tt_pipe[S1];

  // Delay the slot bytes by one column, so that a head's H2 is in before its
  // H1 leaves and the repaired pointer can carry into H1.
  assign read_ptr = (write_ptr == 6'(DELAY - 1)) ? '0 : write_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      fill      <= '0;
      primed    <= 1'b0;
    end else begin
      write_ptr <= read_ptr;
      fill      <= (fill == 6'(DELAY - 1)) ? fill : fill + 1'b1;
      primed    <= fill == 6'(DELAY - 1);
    end
  end

  aoh_ram_1r1w #(
      .WIDTH(LANES * 8),
      .DEPTH(DELAY)
  ) u_delay (
      .clk  (clk),
      .re   (1'b1),
      .raddr(read_ptr),
      .rdata(ram_rdata),
      .we   (1'b1),
      .waddr(write_ptr),
      .wdata(in_data)
  );

  // Register the delayed bytes. Zeros are sent until the delay has filled
  // once, so no stale RAM word reaches the line after reset.
  always_ff @(posedge clk) begin
    data_s1 <= primed ? ram_rdata : '0;
  end

  // Take REI-P ahead of G1
  for (genvar l = 0; l < LANES; l++) begin : g_rei
    assign rei_p_take[l] = (class_s0[l].mode == TXM_ADD) && class_s0[l].head && class_s0[l].g1;
  end
  assign rei_p_round = round_s0;

  // Count add stage frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
    end else if (tt_s1.fs) begin
      frame_count <= frame_count + 1'b1;
    end
  end

  // Prefetch the next frame's J1 bytes from row 8 on
  assign fetch_start = (tt_s1.row == 4'(ROWS - 1)) && (tt_s1.col == '0) && (tt_s1.round == '0);
  assign j1_round    = tt_s1.round;

  assign in_h1 = (in_tt.row == 4'd3) && (in_tt.col == 7'd0);
  assign in_h2 = (in_tt.row == 4'd3) && (in_tt.col == 7'd1);

  // Name the round of the NDF reports
  always_ff @(posedge clk) begin
    ndf_round <= in_tt.round;
  end

  // Find the B3 contribution and the group head lane of every add stage byte
  logic  [LANES-1:0] s2_contrib;
  lane_t [LANES-1:0] s2_head_lane;

  for (genvar m = 0; m < LANES; m++) begin : g_contrib
    assign s2_contrib[m] = ((class_s2[m].mode == TXM_ADD) || (class_s2[m].mode == TXM_UNEQ))
        && class_s2[m].spe;
    assign s2_head_lane[m] = head_lane(ctype[m][pay_tt.round[3:0]], lane_t'(m), line_mode);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic      [       8:0] h1_saved      [ROUNDS];
    logic      [ROUNDS-1:0] src_pending;
    logic      [ROUNDS-1:0] fix_valid;
    logic      [      11:0] fix_word      [ROUNDS];
    rdi_hold_t              rdi_hold      [ROUNDS];
    byte_t                  b3_acc        [ROUNDS];
    byte_t                  b3_hold       [ROUNDS];

    logic                   in_head;
    logic                   in_fix;
    logic      [       8:0] in_h1_word;
    logic      [      11:0] in_repaired;

    std_e                   std_s1;
    rdi_hold_t              hold_now;
    rdi_hold_t              hold_next;
    logic      [       2:0] no_defect;
    offset_t                pointer_s1;
    byte_t                  h1_gen;
    byte_t                  h2_gen;
    byte_t                  poh_byte;

    logic                   contrib;
    round_t                 s2_head_round;
    logic                   s2_restart;
    byte_t                  group_bip;
    logic                   group_any;

    // Save H1 and repair at H2
    assign in_head = is_head(ctype[l][in_tt.round[3:0]], lane_t'(l), in_tt.round, line_mode);
    assign in_h1_word = h1_saved[in_tt.round];
    assign in_repaired = repair_pointer(in_h1_word[8], in_h1_word[3:0], {in_mark[l], in_data[l]});
    assign in_fix = in_head && (active[l][in_tt.round].mode == TXM_THROUGH)
        && (changed[l][in_tt.round] || src_pending[in_tt.round] || in_src_change[l])
        && !((in_h1_word[7:0] == 8'hFF) && (in_data[l] == 8'hFF));

    always_ff @(posedge clk) begin
      if (sweep_busy) begin
        h1_saved[sweep_round]    <= '0;
        src_pending[sweep_round] <= 1'b0;
        fix_valid[sweep_round]   <= 1'b0;
      end else if (in_h1) begin
        h1_saved[in_tt.round] <= {in_mark[l], in_data[l]};
        src_pending[in_tt.round] <= src_pending[in_tt.round] || in_src_change[l];
      end else if (in_h2) begin
        src_pending[in_tt.round] <= 1'b0;
        fix_valid[in_tt.round]   <= in_fix;
      end else if (in_src_change[l]) begin
        src_pending[in_tt.round] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (in_h2) begin
        fix_word[in_tt.round] <= in_repaired;
      end
    end

    // Report a repaired through head
    always_ff @(posedge clk) begin
      if (!rst_n || sweep_busy) begin
        ndf_heads[l] <= 1'b0;
      end else begin
        ndf_heads[l] <= in_h2 && in_fix;
      end
    end

    // Hold the RDI code
    assign std_s1    = port_std[lane_port(lane_t'(l), line_mode)];
    assign no_defect = (std_s1 == STD_SONET) ? 3'b001 : 3'b000;
    assign hold_now  = rdi_hold[tt_s1.round];

    always_comb begin
      hold_next = hold_now;
      if ((hold_now.code == no_defect) || (hold_now.count == '0)) begin
        if (slot_ca[l][tt_s1.round].erdi != hold_now.code) begin
          hold_next.code = slot_ca[l][tt_s1.round].erdi;
          hold_next.count = ((std_s1 == STD_SONET) && (slot_ca[l][tt_s1.round].erdi != no_defect))
              ? HOLD_SONET : '0;
        end
      end else begin
        hold_next.count = hold_now.count - 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (sweep_busy) begin
        rdi_hold[sweep_round] <= '0;
      end else if ((class_s1[l].mode == TXM_ADD) && class_s1[l].head && class_s1[l].g1) begin
        rdi_hold[tt_s1.round] <= hold_next;
      end
    end

    // Generate pointer and POH
    assign pointer_s1 = active[l][tt_s1.round].pointer;
    assign h1_gen = class_s1[l].head ? {class_s1[l].ndf ? NDF_ON : NDF_OFF, SS_BITS, pointer_s1[9:8]} : CI_H1;
    assign h2_gen = class_s1[l].head ? pointer_s1[7:0] : CI_H2;

    always_comb begin
      poh_byte = add_data[l];
      if (class_s1[l].head && class_s1[l].j1) begin
        poh_byte = j1_byte[l];
      end else if (class_s1[l].head && class_s1[l].b3) begin
        poh_byte = b3_hold[tt_s1.round];
      end else if (class_s1[l].head && class_s1[l].c2) begin
        poh_byte = slot_cfg[l][tt_s1.round].c2;
      end else if (class_s1[l].head && class_s1[l].g1) begin
        poh_byte = {rei_p_count[l], hold_next.code, 1'b0};
      end
    end

    // Build the slot byte
    always_comb begin
      byte_s1[l] = '0;
      unique case (class_s1[l].mode)
        TXM_THROUGH: begin
          byte_s1[l] = data_s1[l];
          if ((tt_s1.row == 4'd3) && fix_valid[tt_s1.round]) begin
            if (tt_s1.col == 7'd0) begin
              byte_s1[l] = {NDF_ON, fix_word[tt_s1.round][11:8]};
            end else if (tt_s1.col == 7'd1) begin
              byte_s1[l] = fix_word[tt_s1.round][7:0];
            end
          end
        end
        TXM_ADD, TXM_UNEQ: begin
          if (class_s1[l].spe) begin
            byte_s1[l] = (class_s1[l].mode == TXM_ADD) ? poh_byte : '0;
          end else if ((tt_s1.row == 4'd3) && (tt_s1.col == 7'd0)) begin
            byte_s1[l] = h1_gen;
          end else if ((tt_s1.row == 4'd3) && (tt_s1.col == 7'd1)) begin
            byte_s1[l] = h2_gen;
          end
        end
        default: byte_s1[l] = 8'hFF;
      endcase
    end

    // Accumulate B3 of the group whose head is in this lane
    assign contrib = s2_contrib[l];
    assign s2_head_round = head_round(ctype[l][pay_tt.round[3:0]], pay_tt.round);
    assign s2_restart = contrib && class_s2[l].head && class_s2[l].j1;

    always_comb begin
      group_bip = '0;
      group_any = 1'b0;
      for (int m = 0; m < LANES; m++) begin
        if (s2_contrib[m] && (s2_head_lane[m] == lane_t'(l))) begin
          group_bip = group_bip ^ pay_data[m];
          group_any = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (sweep_busy) begin
        b3_acc[sweep_round]  <= '0;
        b3_hold[sweep_round] <= '0;
      end else if (s2_restart) begin
        b3_hold[s2_head_round] <= b3_acc[s2_head_round];
        b3_acc[s2_head_round]  <= group_bip;
      end else if (group_any) begin
        b3_acc[s2_head_round] <= b3_acc[s2_head_round] ^ group_bip;
      end
    end
  end

  // Register the add stage
  always_ff @(posedge clk) begin
    pay_data <= byte_s1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_tt   <= '0;
      class_s2 <= '0;
    end else begin
      pay_tt   <= tt_s1;
      class_s2 <= class_s1;
    end
  end

endmodule

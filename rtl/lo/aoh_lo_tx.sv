// VT add builder

module aoh_lo_tx
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
  import aoh_lo_vt_map::*;
(
    input  logic            clk,
    input  logic            rst_n,
           aoh_cfg_if.snk   cfg,
    input  lane_sel_t       sel,
    input  logic            restart,
           aoh_lo_add_if.lo add,
           aoh_vt_ca_if.lo  vt_ca,
    output vt_rd_t          vt_cfg_rd,
    input  vt_tx_cfg_t      vt_cfg,
    output j2_rd_t          j2_rd,
    input  byte_t           j2_data
);

  localparam int SWEEP_W = $clog2(CLEAR_CYCLES);
  localparam int MF_W = 8;
  localparam int HEAD_ROUNDS = 16;
  localparam logic [3:0] NDF_ON = 4'b1001;
  localparam logic [3:0] NDF_OFF = 4'b0110;
  localparam logic [1:0] SS_VT15 = 2'b11;
  localparam logic [1:0] SS_TU12 = 2'b10;
  localparam byte_t NPI_H1 = 8'h9B;
  localparam byte_t NPI_H2 = 8'hE0;
  localparam voff_t J2_INDEX_VT15 = 8'd26;
  localparam voff_t K4_INDEX_VT15 = 8'd78;
  localparam voff_t J2_INDEX_TU12 = 8'd35;
  localparam voff_t K4_INDEX_TU12 = 8'd105;
  localparam spe_col_t LAST_COL = spe_col_t'(SPE_COLS - 1);
  localparam int POH_H4_ROW = 5;
  localparam int POH_GEN_ROWS = 4;

  // Per-VT transmit state
  typedef struct packed {
    logic       fresh;
    vtx_mode_e  mode;
    voff_t      pointer;
    voff_t      next_pointer;
    logic [1:0] bip;
  } tx_state_t;

  localparam tx_state_t STATE_RESET = '{
      fresh: 1'b1,
      mode: VTX_AIS,
      pointer: '0,
      next_pointer: '0,
      bip: '0
  };

  // Position of the next SPE byte of a slot
  typedef struct packed {
    spe_col_t        col;
    spe_row_t        row;
    vt_pos_t         pos;
    vt_t             vt;
    logic [MF_W-1:0] mf;
  } slot_pos_t;

  // One byte of the lane on its way to the data cycle
  typedef struct packed {
    logic            valid;
    logic            own;
    logic            spe;
    logic            vt_byte;
    logic            v5;
    logic            v_byte;
    logic            vc_byte;
    logic            head;
    vt_byte_e        kind;
    spe_col_t        col;
    spe_row_t        row;
    logic [MF_W-1:0] mf;
    vt_t             vt;
    voff_t           index;
  } tx_byte_t;

  function automatic logic [1:0] bip_fold(input byte_t b);
    bip_fold = {b[7] ^ b[5] ^ b[3] ^ b[1], b[6] ^ b[4] ^ b[2] ^ b[0]};
  endfunction

  // Bit of the K4 extended label sequence, counted from 0
  function automatic logic k4_sequence_bit(input logic [4:0] position, input byte_t ext_label);
    if (position < 5'(K4_MFAS_LEN)) begin
      k4_sequence_bit = K4_MFAS[K4_MFAS_LEN-1-int'(position)];
    end else if (position < 5'(K4_MFAS_LEN + 8)) begin
      k4_sequence_bit = ext_label[7-(int'(position)-K4_MFAS_LEN)];
    end else begin
      k4_sequence_bit = 1'b0;
    end
  endfunction

  logic                    tu12;
  logic                    sweep_busy;
  logic      [SWEEP_W-1:0] sweep_vt;
  logic      [   MF_W-1:0] frame_count;
  logic                    run;
  logic                    state_we;
  vt_t                     state_waddr;
  tx_state_t               state_wdata;

  // Clear the per-VT state after reset and restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      sweep_vt   <= '0;
    end else if (restart) begin
      sweep_busy <= 1'b1;
      sweep_vt   <= '0;
    end else if (sweep_busy) begin
      sweep_busy <= sweep_vt != SWEEP_W'(CLEAR_CYCLES - 1);
      sweep_vt   <= (sweep_vt == SWEEP_W'(CLEAR_CYCLES - 1)) ? '0 : sweep_vt + 1'b1;
    end
  end

  assign tu12 = (sel.mapping == MAP_TU12);
  assign run  = sel.active && !sweep_busy;

  // Count transmit frames
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_count <= '0;
    end else if (add.pre_tag.fs) begin
      frame_count <= frame_count + 1'b1;
    end
  end

  // Read the VT state of each slot's next byte one cycle ahead. Rounds advance by one
  // every cycle, and a slot's next byte is known from its previous one.
  round_t                 round_ahead;
  slot_pos_t              pos_ahead;
  logic                   state_re;
  slot_pos_t [ROUNDS-1:0] slot_next;
  logic      [ROUNDS-1:0] slot_valid;
  tx_state_t              state_0;

  assign round_ahead = (add.pre_tag.round == round_t'(ROUNDS - 1)) ? '0 : add.pre_tag.round + 1'b1;
  assign pos_ahead = slot_next[round_ahead];
  assign state_re = run && slot_valid[round_ahead] && (pos_ahead.pos.kind == VB_VT);

  aoh_ram_1r1w #(
      .WIDTH($bits(tx_state_t)),
      .DEPTH(VTS)
  ) u_state (
      .clk  (clk),
      .re   (state_re),
      .raddr(pos_ahead.vt),
      .rdata(state_0),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  // Stage 0: classify the byte before its request
  logic            spe_0;
  logic            j1_0;
  round_t          round_0;
  slot_pos_t       pos_0;
  logic            valid_0;
  tx_byte_t        byte_0;
  logic      [1:0] frame_0;
  voff_t           vt_byte_0;
  voff_t           offset_0;
  voff_t           index_0;
  voff_t           vc_bytes;
  voff_t           frame_bytes;
  voff_t           j2_index;
  voff_t           k4_index;
  logic            add_mode_0;

  assign spe_0   = add.pre_spe[sel.lane];
  assign j1_0    = add.pre_j1[sel.lane];
  assign round_0 = add.pre_tag.round;
  assign valid_0 = run && spe_0 && (j1_0 || slot_valid[round_0]);

  always_comb begin
    pos_0 = slot_next[round_0];
    if (j1_0) begin
      pos_0     = '0;
      pos_0.pos = vt_pos(sel.mapping, '0);
      pos_0.mf  = frame_count;
    end
  end

  assign vc_bytes = tu12 ? voff_t'(VC_BYTES_TU12) : voff_t'(VC_BYTES_VT15);
  assign frame_bytes = tu12 ? voff_t'(VC_BYTES_PER_FRAME_TU12) : voff_t'(VC_BYTES_PER_FRAME_VT15);
  assign j2_index = tu12 ? J2_INDEX_TU12 : J2_INDEX_VT15;
  assign k4_index = tu12 ? K4_INDEX_TU12 : K4_INDEX_VT15;

  // Find the byte in its VT frame and in the VC
  assign frame_0 = pos_0.mf[1:0];
  assign vt_byte_0 = tu12 ? voff_t'({pos_0.row, 2'b00}) + voff_t'(pos_0.pos.column)
      : voff_t'({pos_0.row, 1'b0}) + voff_t'(pos_0.row) + voff_t'(pos_0.pos.column);
  assign offset_0 = voff_t'(2'(frame_0 - 2'd1)) * frame_bytes + vt_byte_0 - 1'b1;
  assign index_0 = (offset_0 >= state_0.pointer) ? offset_0 - state_0.pointer
      : offset_0 + vc_bytes - state_0.pointer;
  assign add_mode_0 = (state_0.mode == VTX_ADD);

  always_comb begin
    byte_0         = '0;
    byte_0.valid   = valid_0;
    byte_0.kind    = pos_0.pos.kind;
    byte_0.col     = pos_0.col;
    byte_0.row     = pos_0.row;
    byte_0.mf      = pos_0.mf;
    byte_0.vt      = pos_0.vt;
    byte_0.head    = !tu12 || (round_0 < round_t'(HEAD_ROUNDS));
    byte_0.vt_byte = (pos_0.pos.kind == VB_VT);
    byte_0.v_byte  = byte_0.vt_byte && (vt_byte_0 == '0);
    byte_0.vc_byte = byte_0.vt_byte && (vt_byte_0 != '0);
    byte_0.index   = index_0;
    byte_0.own     = valid_0;
    byte_0.v5      = byte_0.vc_byte && add_mode_0 && (index_0 == '0);
    unique case (pos_0.pos.kind)
      VB_POH: begin
        byte_0.own = valid_0 && !(byte_0.head && (pos_0.row < spe_row_t'(POH_GEN_ROWS)));
        byte_0.spe = byte_0.head && (pos_0.row != spe_row_t'(POH_H4_ROW));
      end
      VB_VT: begin
        byte_0.spe = byte_0.vc_byte && add_mode_0 && (index_0 != '0) && (index_0 != j2_index)
            && (index_0 != k4_index);
      end
      default: byte_0.spe = 1'b0;
    endcase
  end

  // Stage 1: the request cycle
  round_t    round_1;
  slot_pos_t pos_1;
  slot_pos_t pos_next;
  tx_byte_t  byte_1;
  tx_state_t state_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      byte_1 <= '0;
    end else begin
      byte_1 <= byte_0;
    end
  end

  always_ff @(posedge clk) begin
    round_1 <= round_0;
    pos_1   <= pos_0;
    state_1 <= state_0;
  end

  // Request the bytes of the lane. The requests leave from flops, because
  // aoh_txoh merges them into the add bus without a register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add.req_own <= '0;
      add.req_spe <= '0;
      add.req_v5  <= '0;
    end else begin
      add.req_own           <= '0;
      add.req_spe           <= '0;
      add.req_v5            <= '0;
      add.req_own[sel.lane] <= byte_0.valid && byte_0.own;
      add.req_spe[sel.lane] <= byte_0.valid && byte_0.own && byte_0.spe;
      add.req_v5[sel.lane]  <= byte_0.valid && byte_0.own && byte_0.v5;
    end
  end

  // Step the slot to its next SPE byte
  always_comb begin
    pos_next = pos_1;
    if (pos_1.col == LAST_COL) begin
      pos_next.col = '0;
      pos_next.row = pos_1.row + 1'b1;
    end else begin
      pos_next.col = pos_1.col + 1'b1;
    end
    pos_next.pos = vt_pos(sel.mapping, pos_next.col);
    pos_next.vt  = vt_number(sel.mapping, round_1, pos_next.pos.index);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !run) begin
      slot_valid <= '0;
    end else begin
      if ((add.pre_tag.col >= col_t'(TOH_COLS)) && !spe_0) begin
        slot_valid[round_0] <= 1'b0;
      end
      if (byte_1.valid) begin
        slot_valid[round_1] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (byte_1.valid) begin
      slot_next[round_1] <= pos_next;
    end
  end

  // Read the VT configuration for every VT byte
  assign vt_cfg_rd.req = byte_1.valid && byte_1.vt_byte;
  assign vt_cfg_rd.vt  = byte_1.vt;

  // Stages 2 to 5: carry the byte and its state to the data cycle
  localparam int LAST = 5;
  tx_byte_t   [LAST:2] byte_q;
  tx_state_t  [LAST:2] state_q;
  vt_tx_cfg_t          cfg_4;
  vt_tx_cfg_t          cfg_5;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      byte_q <= '0;
    end else begin
      byte_q[2] <= byte_1;
      for (int s = 3; s <= LAST; s++) begin
        byte_q[s] <= byte_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    state_q[2] <= state_1;
    for (int s = 3; s <= LAST; s++) begin
      state_q[s] <= state_q[s-1];
    end
    cfg_4 <= vt_cfg;
    cfg_5 <= cfg_4;
  end

  // Ask for the remote indications at V5 and K4 of an add VT. The request is
  // decided a stage early and sent from flops, because the alarm unit decodes
  // it before its first register.
  logic add_vc_3;
  voff_t index_3;
  tx_byte_t byte_4;
  tx_state_t state_4;
  logic add_vc_4;

  assign add_vc_3 = byte_q[3].valid && byte_q[3].vc_byte && (state_q[3].mode == VTX_ADD);
  assign index_3  = byte_q[3].index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vt_ca.req  <= 1'b0;
      vt_ca.take <= 1'b0;
    end else begin
      vt_ca.req  <= add_vc_3 && ((index_3 == '0) || (index_3 == k4_index));
      vt_ca.take <= add_vc_3 && (index_3 == '0);
    end
  end

  assign byte_4   = byte_q[4];
  assign state_4  = state_q[4];
  assign add_vc_4 = byte_4.valid && byte_4.vc_byte && (state_4.mode == VTX_ADD);
  assign vt_ca.vt = byte_4.vt;

  // Read the prefetched J2 byte of both multiframe parities
  byte_t j2_even;
  byte_t j2_odd;
  logic  j2_re;
  logic  fetch_we;
  vt_t   fetch_vt;
  logic  fetch_odd;

  assign j2_re = add_vc_4 && (byte_4.index == j2_index);

  aoh_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(VTS)
  ) u_j2_even (
      .clk  (clk),
      .re   (j2_re),
      .raddr(byte_4.vt),
      .rdata(j2_even),
      .we   (sweep_busy || (fetch_we && !fetch_odd)),
      .waddr(sweep_busy ? vt_t'(sweep_vt) : fetch_vt),
      .wdata(sweep_busy ? '0 : j2_data)
  );

  aoh_ram_1r1w #(
      .WIDTH(8),
      .DEPTH(VTS)
  ) u_j2_odd (
      .clk  (clk),
      .re   (j2_re),
      .raddr(byte_4.vt),
      .rdata(j2_odd),
      .we   (sweep_busy || (fetch_we && fetch_odd)),
      .waddr(sweep_busy ? vt_t'(sweep_vt) : fetch_vt),
      .wdata(sweep_busy ? '0 : j2_data)
  );

  // Stage 5: the data cycle
  tx_byte_t byte_5;
  tx_state_t state_5;
  tx_state_t state_next;
  vtx_mode_e mode_5;
  logic [1:0] frame_5;
  logic ndf_5;
  byte_t data_5;
  byte_t v5_byte;
  byte_t k4_byte;
  logic rdi_5;
  logic [2:0] erdi_5;

  assign byte_5  = byte_q[LAST];
  assign state_5 = state_q[LAST];
  assign frame_5 = byte_5.mf[1:0];
  assign rdi_5   = tu12 ? vt_ca.ca.rdi : vt_ca.ca.erdi[2];
  assign erdi_5  = tu12 ? 3'b000 : vt_ca.ca.erdi;

  // Take a new mode at V1
  logic v1_5;

  assign v1_5 = byte_5.v_byte && (frame_5 == 2'd0);
  assign mode_5 = !v1_5 ? state_5.mode : (cfg_5.mode[1] ? VTX_AIS : cfg_5.mode);
  assign ndf_5  = v1_5 && (mode_5 != VTX_AIS) && (state_5.fresh || (state_5.mode == VTX_AIS)
      || (cfg_5.pointer != state_5.next_pointer));

  assign v5_byte = {state_5.bip, vt_ca.rei, cfg_5.rfi, cfg_5.label, rdi_5};
  assign k4_byte = {
    (cfg_5.label == LABEL_EXTENDED) && k4_sequence_bit(byte_5.mf[6:2], cfg_5.ext_label),
    3'b000,
    erdi_5,
    1'b0
  };

  // Build the byte
  always_comb begin
    data_5 = '0;
    unique case (byte_5.kind)
      VB_POH: begin
        if (byte_5.head && (byte_5.row == spe_row_t'(POH_H4_ROW))) begin
          data_5 = {6'd0, frame_5 + 2'd1};
        end else if (byte_5.head) begin
          data_5 = add.add_data[sel.lane];
        end
      end
      VB_STUFF: begin
        if (tu12 && (byte_5.col == spe_col_t'(1)) && (byte_5.row == '0)) begin
          data_5 = NPI_H1;
        end else if (tu12 && (byte_5.col == spe_col_t'(1)) && (byte_5.row == spe_row_t'(1))) begin
          data_5 = NPI_H2;
        end
      end
      VB_VT: begin
        if (mode_5 == VTX_AIS) begin
          data_5 = 8'hFF;
        end else if (byte_5.v_byte) begin
          unique case (frame_5)
            2'd0: data_5 = {ndf_5 ? NDF_ON : NDF_OFF, tu12 ? SS_TU12 : SS_VT15, 2'b00};
            2'd1: data_5 = state_5.next_pointer;
            default: data_5 = '0;
          endcase
        end else if (mode_5 == VTX_ADD) begin
          if (byte_5.index == '0) begin
            data_5 = v5_byte;
          end else if (byte_5.index == j2_index) begin
            data_5 = byte_5.mf[2] ? j2_odd : j2_even;
          end else if (byte_5.index == k4_index) begin
            data_5 = k4_byte;
          end else begin
            data_5 = add.add_data[sel.lane];
          end
        end
      end
      default: data_5 = '0;
    endcase
  end

  // Update the VT: the pointer of V1 applies from V2, and BIP-2 runs over the VC as sent
  always_comb begin
    state_next = state_5;
    if (v1_5) begin
      state_next.fresh        = 1'b0;
      state_next.mode         = mode_5;
      state_next.next_pointer = cfg_5.pointer;
    end
    if (byte_5.v_byte && (frame_5 == 2'd1)) begin
      state_next.pointer = state_5.next_pointer;
    end
    if (mode_5 != VTX_ADD) begin
      state_next.bip = 2'b00;
    end else if (byte_5.vc_byte && (byte_5.index == '0)) begin
      state_next.bip = bip_fold(data_5);
    end else if (byte_5.vc_byte) begin
      state_next.bip = state_5.bip ^ bip_fold(data_5);
    end
  end

  always_comb begin
    add.own = '0;
    add.data = '0;
    add.own[sel.lane] = byte_5.valid && byte_5.own;
    add.data[sel.lane] = data_5;
  end

  // Write the state back a cycle later. The sweep takes the port, and a VT comes back
  // no sooner than 1,008 cycles, so nothing is bypassed.
  logic write_6;
  vt_t vt_6;
  tx_state_t state_6;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_6 <= 1'b0;
    end else begin
      write_6 <= byte_5.valid && byte_5.vt_byte;
    end
  end

  always_ff @(posedge clk) begin
    vt_6    <= byte_5.vt;
    state_6 <= state_next;
  end

  assign state_we    = sweep_busy || write_6;
  assign state_waddr = sweep_busy ? vt_t'(sweep_vt) : vt_6;
  assign state_wdata = sweep_busy ? STATE_RESET : state_6;

  // Prefetch the next multiframe's J2 bytes in the second frame of each multiframe,
  // one request every other cycle so that register reads find a free cycle.
  logic fetch_busy;
  logic fetch_phase;
  vt_t fetch_next;
  logic [MF_W-3:0] fetch_mf;
  logic [1:0] fetch_pipe;
  vt_t [1:0] fetch_vt_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_busy) begin
      fetch_busy  <= 1'b0;
      fetch_phase <= 1'b0;
      fetch_next  <= '0;
      fetch_mf    <= '0;
    end else if (!fetch_busy) begin
      if (add.pre_tag.fs && (frame_count[1:0] == 2'd0)) begin
        fetch_busy  <= 1'b1;
        fetch_phase <= 1'b0;
        fetch_next  <= '0;
        fetch_mf    <= frame_count[MF_W-1:2] + 1'b1;
      end
    end else begin
      fetch_phase <= !fetch_phase;
      if (!fetch_phase) begin
        fetch_next <= fetch_next + 1'b1;
        fetch_busy <= fetch_next != vt_t'(VTS - 1);
      end
    end
  end

  assign j2_rd.req   = fetch_busy && !fetch_phase;
  assign j2_rd.vt    = fetch_next;
  assign j2_rd.index = tu12 ? {2'b00, fetch_mf[3:0]} : fetch_mf;

  always_ff @(posedge clk) begin
    if (!rst_n || sweep_busy) begin
      fetch_pipe <= '0;
    end else begin
      fetch_pipe <= {fetch_pipe[0], j2_rd.req};
    end
    fetch_vt_pipe <= {fetch_vt_pipe[0], fetch_next};
  end

  assign fetch_we  = fetch_pipe[1] && !sweep_busy;
  assign fetch_vt  = fetch_vt_pipe[1];
  assign fetch_odd = fetch_mf[0];

  // Gather the unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.mode,
    cfg.std,
    cfg.vote_8of10,
    cfg.ctype,
    cfg.restart,
    add.pre_tag.row,
    vt_ca.ca.ais,
    byte_4,
    state_4,
    byte_5.spe,
    byte_5.v5,
    pos_ahead
  };

endmodule

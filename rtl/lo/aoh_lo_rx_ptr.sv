// VT pointer interpreter

module aoh_lo_rx_ptr
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
           aoh_cfg_if.snk     cfg,
    /* verilator lint_off UNUSEDSIGNAL */
    // The position records and the lane selection carry fields for the other stages
    input  lane_sel_t         sel,
    input  logic              restart,
    input  rx_pos_t           ahead,
    input  rx_pos_t           now,
    /* verilator lint_on UNUSEDSIGNAL */
    input  byte_t             now_data,
           aoh_lo_drop_if.src drop,
    output vc_byte_t          vc,
    input  logic              ca_we,
    input  vt_t               ca_vt,
    input  logic              ca_ais,
    input  vt_rd_t            rd,
    output vt_ptr_status_t    rdata
);

  localparam int STAGES = LOOKAHEAD;
  localparam mf_frame_t FRAME_V1 = 2'd0;
  localparam mf_frame_t FRAME_V2 = 2'd1;
  localparam mf_frame_t FRAME_V3 = 2'd2;

  typedef logic [5:0] vt_byte_t;
  typedef logic [PJE_TOTAL_W-1:0] pje_total_t;

  // Per-VT entry of the state RAM
  typedef struct packed {
    ptr_fsm_t   fsm;
    byte_t      v1;
    logic       v1_ok;
    logic [1:0] ss;
    logic       pend_inc;
    logic       pend_dec;
    voff_t      mark_offset;
    logic       mark_ok;
    logic       mark_inc;
    pje_total_t inc_total;
    pje_total_t dec_total;
  } entry_t;

  // Byte on its way from the lookahead read to the byte cycle
  typedef struct packed {
    logic      valid;
    vt_t       vt;
    mf_frame_t frame;
    vt_byte_t  number;
    logic      v_byte;
    logic      vc;
    voff_t     place;
    voff_t     base;
    voff_t     index;
    logic      v5;
    logic      ais;
    entry_t    entry;
  } flight_t;

  entry_t entry_rd;
  entry_t entry_wr;
  logic ais_rd;
  logic state_re;
  vt_t state_raddr;
  logic state_we;
  vt_t state_waddr;
  logic ais_we;
  vt_t ais_waddr;
  logic ais_wdata;

  flight_t stage[STAGES];
  flight_t at_byte;
  mapping_e mapping;
  logic vote_8of10;
  voff_t per_frame;
  voff_t vc_bytes;

  // Byte stage, one cycle after the byte
  logic n_valid;
  logic n_hold;
  logic n_lom;
  byte_t n_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The offset arithmetic of the flight is finished before the byte stage
  flight_t n_flight;
  /* verilator lint_on UNUSEDSIGNAL */

  ptr_fsm_t fsm_next;
  logic accept_inc;
  logic accept_dec;
  logic accept_offset;
  logic v1_cycle;
  logic v2_cycle;
  logic v3_cycle;
  logic update;
  logic record;
  logic write;
  entry_t entry_next;
  vt_ptr_rec_t record_ptr;
  logic counted;
  logic missed;

  // Clearing sweep
  logic sweeping;
  logic sweep_keep;
  vt_t sweep_vt;
  logic sweep_write;
  logic sweep_write_keep;
  vt_t sweep_write_vt;

  logic mirror_we;
  vt_t mirror_waddr;
  vt_ptr_status_t mirror_wdata;

  assign mapping = sel.mapping;
  assign vote_8of10 = cfg.vote_8of10[lane_port(sel.lane, cfg.mode)];
  assign per_frame = (mapping == MAP_TU12) ? voff_t'(VC_BYTES_PER_FRAME_TU12) :
      voff_t'(VC_BYTES_PER_FRAME_VT15);
  assign vc_bytes = (mapping == MAP_TU12) ? voff_t'(VC_BYTES_TU12) : voff_t'(VC_BYTES_VT15);

  // Run the clearing sweep after reset and restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b1;
      sweep_keep <= 1'b0;
      sweep_vt <= '0;
      sweep_write <= 1'b0;
    end else begin
      sweep_write <= sweeping;
      if (restart) begin
        sweeping   <= 1'b1;
        sweep_keep <= sweep_keep || !sweeping;
        sweep_vt   <= '0;
      end else if (sweeping) begin
        if (sweep_vt == vt_t'(VTS - 1)) begin
          sweeping <= 1'b0;
        end
        sweep_vt <= sweep_vt + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    sweep_write_vt   <= sweep_vt;
    sweep_write_keep <= sweep_keep;
  end

  // Read the VT state ahead of its byte
  assign state_re = sweeping || ahead.valid;
  assign state_raddr = sweeping ? sweep_vt : ahead.vt;

  aoh_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(VTS)
  ) u_state (
      .clk  (clk),
      .re   (state_re),
      .raddr(state_raddr),
      .rdata(entry_rd),
      .we   (state_we),
      .waddr(state_waddr),
      .wdata(entry_wr)
  );

  // Keep the AIS action of each VT, written by the POH stage
  always_comb begin
    ais_we = 1'b0;
    ais_waddr = ca_vt;
    ais_wdata = ca_ais;
    if (sweeping) begin
      ais_we = 1'b1;
      ais_waddr = sweep_vt;
      ais_wdata = 1'b1;
    end else if (ca_we) begin
      ais_we = 1'b1;
    end
  end

  aoh_ram_1r1w #(
      .WIDTH(1),
      .DEPTH(VTS)
  ) u_ais (
      .clk  (clk),
      .re   (ahead.valid),
      .raddr(ahead.vt),
      .rdata(ais_rd),
      .we   (ais_we),
      .waddr(ais_waddr),
      .wdata(ais_wdata)
  );

  // Place the byte in the multiframe
  always_ff @(posedge clk) begin
    vt_byte_t number;
    number = (mapping == MAP_TU12) ? vt_byte_t'({ahead.row, 2'b00}) :
        vt_byte_t'({ahead.row, 1'b0}) + vt_byte_t'(ahead.row);
    number = number + vt_byte_t'(ahead.pos.column);
    stage[0] <= '0;
    stage[0].valid <= rst_n && !restart && ahead.valid;
    stage[0].vt <= ahead.vt;
    stage[0].frame <= ahead.frame;
    stage[0].number <= number;
    stage[0].v_byte <= (number == '0);
  end

  // Find the offset position of the byte and the offset it is counted from
  always_ff @(posedge clk) begin
    flight_t f;
    mf_frame_t frame_index;
    logic v3_data;
    f = stage[0];
    frame_index = f.frame - FRAME_V2;
    v3_data = (f.frame == FRAME_V3) && f.v_byte && entry_rd.pend_dec &&
        (entry_rd.fsm.state == PTR_NORM);
    f.entry = entry_rd;
    f.ais = ais_rd;
    if (v3_data) begin
      f.vc = 1'b1;
      f.place = per_frame - 1'b1;
      f.base = voff_t'(entry_rd.fsm.active);
    end else begin
      f.vc = !f.v_byte && entry_rd.mark_ok &&
          !((f.frame == FRAME_V3) && (f.number == vt_byte_t'(1)) && entry_rd.mark_inc);
      f.place = ((mapping == MAP_TU12) ? voff_t'({frame_index, 5'b00000}) +
          voff_t'({frame_index, 1'b0}) + voff_t'(frame_index) : voff_t'({frame_index, 4'b0000}) +
          voff_t'({frame_index, 3'b000}) + voff_t'({frame_index, 1'b0})) + voff_t'(f.number) - 1'b1;
      f.base = entry_rd.mark_offset;
    end
    stage[1] <= f;
    stage[1].valid <= rst_n && !restart && stage[0].valid;
  end

  // Count the byte from the V5 byte
  always_ff @(posedge clk) begin
    flight_t f;
    f = stage[1];
    if (f.place >= f.base) begin
      f.index = f.place - f.base;
    end else begin
      f.index = f.place + vc_bytes - f.base;
    end
    stage[2] <= f;
    stage[2].valid <= rst_n && !restart && stage[1].valid;
  end

  always_ff @(posedge clk) begin
    flight_t f;
    f = stage[2];
    f.v5 = f.vc && (f.index == '0);
    stage[3] <= f;
    stage[3].valid <= rst_n && !restart && stage[2].valid;
  end

  assign at_byte = stage[STAGES-1];

  // Mark V5 and AIS-V on the drop bus with the byte
  always_comb begin
    drop.v5  = '0;
    drop.ais = '0;
    if (now.valid && at_byte.valid) begin
      drop.ais[sel.lane] = at_byte.ais || now.lom;
      drop.v5[sel.lane]  = at_byte.v5 && !at_byte.ais && !now.lom;
    end
  end

  // Take the byte
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      n_valid <= 1'b0;
    end else begin
      n_valid <= now.valid && now.framed && at_byte.valid && !sweeping;
    end
  end

  always_ff @(posedge clk) begin
    n_hold   <= now.hold;
    n_lom    <= now.lom;
    n_data   <= now_data;
    n_flight <= at_byte;
  end

  // Interpret V1V2 at V2, keep V1, and move the marks at V2 or V3
  aoh_lo_rx_ptr_fsm u_fsm (
      .current      (n_flight.entry.fsm),
      .v1           (n_flight.entry.v1),
      .v2           (n_data),
      .mapping      (mapping),
      .vote_8of10   (vote_8of10),
      .next         (fsm_next),
      .accept_inc   (accept_inc),
      .accept_dec   (accept_dec),
      .accept_offset(accept_offset)
  );

  assign update = n_valid && n_flight.v_byte && !n_hold && !n_lom;
  assign v1_cycle = n_valid && n_flight.v_byte && (n_flight.frame == FRAME_V1);
  assign v2_cycle = update && (n_flight.frame == FRAME_V2) && n_flight.entry.v1_ok;
  assign v3_cycle = update && (n_flight.frame == FRAME_V3);
  assign record = v2_cycle || (n_valid && n_flight.v_byte && (n_flight.frame == FRAME_V2) &&
      !n_hold && n_lom);
  assign write = v1_cycle || v2_cycle || v3_cycle ||
      (n_valid && n_flight.v_byte && (n_flight.frame == FRAME_V2));

  always_comb begin
    entry_next = n_flight.entry;
    if (v1_cycle) begin
      entry_next.v1 = n_data;
      entry_next.v1_ok = !n_hold && !n_lom;
    end
    if (n_flight.frame == FRAME_V2) begin
      entry_next.v1_ok = 1'b0;
    end
    if (v2_cycle) begin
      entry_next.fsm = fsm_next;
      entry_next.ss = n_flight.entry.v1[3:2];
      entry_next.pend_inc = accept_inc;
      entry_next.pend_dec = accept_dec;
      entry_next.inc_total = n_flight.entry.inc_total + pje_total_t'(accept_inc);
      entry_next.dec_total = n_flight.entry.dec_total + pje_total_t'(accept_dec);
    end

    // Place the VC at a new offset from the byte after its V2. An accepted offset always
    // leaves the VT in NORM, and the offset is taken from the word to keep the path short.
    if (v2_cycle && accept_offset) begin
      entry_next.mark_offset = voff_t'({n_flight.entry.v1[1:0], n_data});
      entry_next.mark_ok = 1'b1;
      entry_next.mark_inc = 1'b0;
    end
    if (v3_cycle) begin
      entry_next.mark_offset = voff_t'(n_flight.entry.fsm.active);
      entry_next.mark_ok = (n_flight.entry.fsm.state == PTR_NORM);
      entry_next.mark_inc = n_flight.entry.pend_inc;
      entry_next.pend_inc = 1'b0;
      entry_next.pend_dec = 1'b0;
    end
  end

  always_comb begin
    if (v2_cycle) begin
      record_ptr.ais = (fsm_next.state == PTR_AIS);
      record_ptr.lop = (fsm_next.state == PTR_LOP);
      record_ptr.lom = 1'b0;
      record_ptr.inc = accept_inc;
      record_ptr.dec = accept_dec;
      record_ptr.ndf = accept_offset;
    end else begin
      record_ptr.ais = (n_flight.entry.fsm.state == PTR_AIS);
      record_ptr.lop = (n_flight.entry.fsm.state == PTR_LOP);
      record_ptr.lom = 1'b1;
      record_ptr.inc = 1'b0;
      record_ptr.dec = 1'b0;
      record_ptr.ndf = 1'b0;
    end
  end

  // A VC byte is missed when the VT cannot take it
  assign counted = n_flight.vc && !n_hold && !n_lom;
  assign missed = (n_flight.vc && (n_hold || n_lom)) ||
      (!n_flight.v_byte && !n_flight.entry.mark_ok);

  // Write the state back and pass the byte to the POH stage
  always_comb begin
    state_we = 1'b0;
    state_waddr = n_flight.vt;
    entry_wr = entry_next;
    if (sweep_write) begin
      state_we = 1'b1;
      state_waddr = sweep_write_vt;
      entry_wr = '0;
      entry_wr.fsm = VPTR_RESTART;
      if (sweep_write_keep) begin
        entry_wr.inc_total = entry_rd.inc_total;
        entry_wr.dec_total = entry_rd.dec_total;
      end
    end else if (n_valid && write) begin
      state_we = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      vc.valid <= 1'b0;
    end else begin
      vc.valid <= n_valid;
    end
  end

  always_ff @(posedge clk) begin
    vc.vt <= n_flight.vt;
    vc.vc <= counted;
    vc.v5 <= counted && n_flight.v5;
    vc.index <= n_flight.index;
    vc.data <= n_data;
    vc.miss <= missed;
    vc.record <= record;
    vc.ptr <= record_ptr;
  end

  // Mirror the pointer state for the registers
  always_comb begin
    mirror_we = 1'b0;
    mirror_waddr = n_flight.vt;
    mirror_wdata.state = entry_next.fsm.state;
    mirror_wdata.pointer = voff_t'(entry_next.fsm.active);
    mirror_wdata.ss = entry_next.ss;
    mirror_wdata.inc_total = entry_next.inc_total;
    mirror_wdata.dec_total = entry_next.dec_total;
    if (sweep_write) begin
      mirror_we = 1'b1;
      mirror_waddr = sweep_write_vt;
      mirror_wdata = '0;
      mirror_wdata.state = PTR_LOP;
      mirror_wdata.inc_total = entry_wr.inc_total;
      mirror_wdata.dec_total = entry_wr.dec_total;
    end else if (v2_cycle) begin
      mirror_we = 1'b1;
    end
  end

  aoh_lo_status_mirror #(
      .WIDTH($bits(vt_ptr_status_t))
  ) u_mirror (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (mirror_we),
      .waddr(mirror_waddr),
      .wdata(mirror_wdata),
      .rd   (rd),
      .rdata(rdata)
  );

endmodule

// VT path overhead: V5, K4 and J2 capture

module aoh_lo_rx_poh
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The standard of the lane arrives in sel, so the port configuration is not read here
           aoh_cfg_if.snk              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the mapping of the lane and the expected labels are read here
    input  lane_sel_t                  sel,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       restart,
    input  logic             [    2:0] ca_enable,
    input  vc_byte_t                   vc,
    input  logic                       vt_cfg_we,
    input  vt_t                        vt_cfg_vt,
    /* verilator lint_off UNUSEDSIGNAL */
    input  vt_cfg_t                    vt_cfg_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [VTS-1:0] tim,
           aoh_vt_evt_if.src           evt,
    output logic                       ca_we,
    output vt_t                        ca_vt,
    output logic                       ca_ais,
    output logic                       j2_we,
    output vt_t                        j2_vt,
    output byte_t                      j2_data,
    output logic                       j2_toggle,
    input  vt_rd_t                     rd,
    output vt_poh_status_t             rdata
);

  localparam int RUN_W = 4;
  localparam int SEQ_W = 5;
  localparam logic [SEQ_W-1:0] SEQ_MFAS_LAST = SEQ_W'(K4_MFAS_LEN - 1);
  localparam logic [SEQ_W-1:0] SEQ_EXT_LAST = SEQ_W'(K4_MFAS_LEN + 7);
  localparam logic [2:0] BIP_SUM_MAX = 3'd4;

  typedef logic [RUN_W-1:0] run_t;

  // Per-VT entry of the state RAM
  typedef struct packed {
    logic [1:0]             bip;
    logic                   complete;
    voff_t                  next_index;
    logic [2:0]             bip_sum;
    logic [1:0]             rei_count;
    logic                   j2_toggle;
    logic [2:0]             label_candidate;
    run_t                   label_run;
    logic [2:0]             label;
    logic                   label_valid;
    logic                   rdi;
    run_t                   rdi_run;
    logic                   rfi;
    run_t                   rfi_run;
    logic [2:0]             erdi_candidate;
    run_t                   erdi_run;
    logic [2:0]             erdi;
    logic [K4_MFAS_LEN-1:0] k4_bits;
    logic                   aligned;
    logic [SEQ_W-1:0]       sequence_pos;
    logic [1:0]             misses;
    byte_t                  ext_candidate;
    run_t                   ext_run;
    byte_t                  ext_label;
    logic                   ext_valid;
  } entry_t;

  typedef struct packed {
    logic [2:0] exp_label;
    byte_t      exp_ext_label;
  } expect_t;

  entry_t entry_rd;
  entry_t entry_next;
  entry_t entry_wr;
  logic entry_we;
  vt_t entry_waddr;
  expect_t expect_rd;
  logic expect_we;
  vt_t expect_waddr;
  expect_t expect_wdata;

  vc_byte_t p1;
  logic p1_tim;
  logic sdh;
  voff_t vc_bytes;
  voff_t j2_index;
  voff_t k4_index;

  logic is_j2;
  logic is_k4;
  logic [1:0] bip_errors;
  logic label_match;
  logic uneq;
  logic vc_ais;
  logic plm;
  logic server;
  slot_ca_t ca;
  vt_evt_t record;

  // Clearing sweep
  logic sweeping;
  logic sweep_keep;
  vt_t sweep_vt;

  logic mirror_we;
  vt_t mirror_waddr;
  vt_poh_status_t mirror_wdata;

  assign sdh = (sel.mapping == MAP_TU12);
  assign vc_bytes = sdh ? voff_t'(VC_BYTES_TU12) : voff_t'(VC_BYTES_VT15);
  assign j2_index = sdh ? voff_t'(VC_BYTES_PER_FRAME_TU12) : voff_t'(VC_BYTES_PER_FRAME_VT15);
  assign k4_index = sdh ? voff_t'(3 * VC_BYTES_PER_FRAME_TU12) :
      voff_t'(3 * VC_BYTES_PER_FRAME_VT15);

  function automatic logic [1:0] parity(input byte_t value);
    return {value[7] ^ value[5] ^ value[3] ^ value[1], value[6] ^ value[4] ^ value[2] ^ value[0]};
  endfunction

  // Run the clearing sweep after reset and restart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping   <= 1'b1;
      sweep_keep <= 1'b0;
      sweep_vt   <= '0;
    end else if (restart) begin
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

  // Read the VT state with the byte
  aoh_ram_1r1w #(
      .WIDTH($bits(entry_t)),
      .DEPTH(VTS)
  ) u_state (
      .clk  (clk),
      .re   (vc.valid),
      .raddr(vc.vt),
      .rdata(entry_rd),
      .we   (entry_we),
      .waddr(entry_waddr),
      .wdata(entry_wr)
  );

  // Keep a copy of the expected labels
  always_comb begin
    expect_we = vt_cfg_we;
    expect_waddr = vt_cfg_vt;
    expect_wdata.exp_label = vt_cfg_data.exp_label;
    expect_wdata.exp_ext_label = vt_cfg_data.exp_ext_label;
    if (sweeping && !sweep_keep) begin
      expect_we = 1'b1;
      expect_waddr = sweep_vt;
      expect_wdata.exp_label = VT_CFG_RESET.exp_label;
      expect_wdata.exp_ext_label = VT_CFG_RESET.exp_ext_label;
    end
  end

  aoh_ram_1r1w #(
      .WIDTH($bits(expect_t)),
      .DEPTH(VTS)
  ) u_expect (
      .clk  (clk),
      .re   (vc.valid),
      .raddr(vc.vt),
      .rdata(expect_rd),
      .we   (expect_we),
      .waddr(expect_waddr),
      .wdata(expect_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      p1.valid <= 1'b0;
    end else begin
      p1.valid <= vc.valid && !sweeping;
    end
  end

  always_ff @(posedge clk) begin
    p1.vt <= vc.vt;
    p1.vc <= vc.vc;
    p1.v5 <= vc.v5;
    p1.index <= vc.index;
    p1.data <= vc.data;
    p1.miss <= vc.miss;
    p1.record <= vc.record;
    p1.ptr <= vc.ptr;
    p1_tim <= tim[vc.vt];
  end

  assign is_j2 = p1.vc && (p1.index == j2_index);
  assign is_k4 = p1.vc && (p1.index == k4_index);
  assign bip_errors = entry_rd.bip ^ p1.data[7:6];

  // Update the VT state with the byte
  always_comb begin
    entry_t e;
    logic [2:0] label_value;
    logic [2:0] erdi_value;
    logic [2:0] errors;
    logic [3:0] bip_total;
    logic ext_bit;
    e = entry_rd;
    label_value = '0;
    erdi_value = '0;
    errors = '0;
    bip_total = '0;

    // Check BIP-2 and count the V5 fields
    if (p1.v5) begin
      errors = 3'(bip_errors[1]) + 3'(bip_errors[0]);
      if (entry_rd.complete && (entry_rd.next_index == vc_bytes)) begin
        bip_total = {1'b0, entry_rd.bip_sum} + {1'b0, errors};
        e.bip_sum = (bip_total > {1'b0, BIP_SUM_MAX}) ? BIP_SUM_MAX : bip_total[2:0];
      end
      e.bip = parity(p1.data);
      e.complete = 1'b1;
      e.next_index = voff_t'(1);
      if (p1.data[5] && (entry_rd.rei_count != 2'd3)) begin
        e.rei_count = entry_rd.rei_count + 1'b1;
      end

      // Accept the signal label
      label_value = p1.data[3:1];
      if (label_value == entry_rd.label_candidate) begin
        e.label_run = (entry_rd.label_run >= run_t'(LABEL_RUN)) ? entry_rd.label_run :
            entry_rd.label_run + 1'b1;
      end else begin
        e.label_candidate = label_value;
        e.label_run = run_t'(1);
      end
      if (e.label_run == run_t'(LABEL_RUN) &&
          (!entry_rd.label_valid || entry_rd.label != e.label_candidate)) begin
        e.label = e.label_candidate;
        e.label_valid = 1'b1;
        e.aligned = 1'b0;
        e.misses = '0;
        e.ext_run = '0;
        e.ext_valid = 1'b0;
      end

      // Follow RDI-V and RFI-V
      if (p1.data[0] != entry_rd.rdi) begin
        e.rdi_run = entry_rd.rdi_run + 1'b1;
        if (e.rdi_run == (sdh ? run_t'(RDI_RUN_SDH) : run_t'(RDI_RUN_SONET))) begin
          e.rdi = p1.data[0];
          e.rdi_run = '0;
        end
      end else begin
        e.rdi_run = '0;
      end
      if (!sdh && (p1.data[4] != entry_rd.rfi)) begin
        e.rfi_run = entry_rd.rfi_run + 1'b1;
        if (e.rfi_run == run_t'(RFI_RUN)) begin
          e.rfi = p1.data[4];
          e.rfi_run = '0;
        end
      end else begin
        e.rfi_run = '0;
      end
    end else if (p1.vc) begin
      e.bip = entry_rd.bip ^ parity(p1.data);
      if (p1.index != entry_rd.next_index) begin
        e.complete = 1'b0;
      end
      e.next_index = p1.index + 1'b1;
    end

    if (p1.miss) begin
      e.complete = 1'b0;
    end

    // Flip the J2 toggle so that the trace engine sees a new byte
    if (is_j2) begin
      e.j2_toggle = !entry_rd.j2_toggle;
    end

    // Accept the ERDI-V code
    if (is_k4 && !sdh) begin
      erdi_value = p1.data[3:1];
      if (erdi_value == entry_rd.erdi_candidate) begin
        if (entry_rd.erdi_run < run_t'(ERDI_RUN)) begin
          e.erdi_run = entry_rd.erdi_run + 1'b1;
        end
      end else begin
        e.erdi_candidate = erdi_value;
        e.erdi_run = run_t'(1);
      end
      if (e.erdi_run == run_t'(ERDI_RUN)) begin
        e.erdi = e.erdi_candidate;
      end
    end

    // Align the extended label sequence on K4 bit 1
    ext_bit = p1.data[7];
    if (is_k4 && entry_rd.label_valid && (entry_rd.label == LABEL_EXTENDED)) begin
      e.k4_bits = {entry_rd.k4_bits[K4_MFAS_LEN-2:0], ext_bit};
      if (!entry_rd.aligned) begin
        if (e.k4_bits == K4_MFAS) begin
          e.aligned = 1'b1;
          e.misses = '0;
          e.sequence_pos = SEQ_MFAS_LAST + 1'b1;
        end
      end else begin
        e.sequence_pos = entry_rd.sequence_pos + 1'b1;
        if (entry_rd.sequence_pos == SEQ_MFAS_LAST) begin
          if (e.k4_bits == K4_MFAS) begin
            e.misses = '0;
          end else if (entry_rd.misses == 2'd1) begin
            e.aligned = 1'b0;
            e.misses  = '0;
            e.ext_run = '0;
          end else begin
            e.misses = entry_rd.misses + 1'b1;
          end
        end
        if (entry_rd.sequence_pos == SEQ_EXT_LAST) begin
          if (e.k4_bits[7:0] == entry_rd.ext_candidate && entry_rd.ext_run != '0) begin
            if (entry_rd.ext_run < run_t'(EXT_LABEL_RUN)) begin
              e.ext_run = entry_rd.ext_run + 1'b1;
            end
          end else begin
            e.ext_candidate = e.k4_bits[7:0];
            e.ext_run = run_t'(1);
          end
          if (e.ext_run == run_t'(EXT_LABEL_RUN)) begin
            e.ext_label = e.ext_candidate;
            e.ext_valid = 1'b1;
          end
        end
      end
    end

    // Restart the sums with each record
    if (p1.record) begin
      e.bip_sum   = '0;
      e.rei_count = '0;
    end
    entry_next = e;
  end

  // Find the label defects
  always_comb begin
    label_match = (entry_rd.label == expect_rd.exp_label) ||
        ((expect_rd.exp_label == LABEL_EQUIPPED) && (entry_rd.label != LABEL_UNEQ)) ||
        ((entry_rd.label == LABEL_EQUIPPED) && (expect_rd.exp_label != LABEL_UNEQ));
    uneq = entry_rd.label_valid && (entry_rd.label == LABEL_UNEQ);
    vc_ais = entry_rd.label_valid && sdh && (entry_rd.label == LABEL_VC_AIS);
    plm = entry_rd.label_valid && !uneq && !vc_ais && (!label_match ||
        (entry_rd.ext_valid && (entry_rd.ext_label != expect_rd.exp_ext_label)));
  end

  // Decide the consequent actions
  assign server = p1.ptr.ais || p1.ptr.lop || p1.ptr.lom || vc_ais;

  always_comb begin
    if (sdh) begin
      ca.ais  = server || uneq || (p1_tim && ca_enable[0]) || plm;
      ca.rdi  = server || uneq || p1_tim;
      ca.erdi = {ca.rdi, 2'b00};
    end else begin
      ca.ais = server || plm || (uneq && ca_enable[2]) || (p1_tim && ca_enable[1]);
      if (server) begin
        ca.erdi = ERDI_SERVER;
      end else if (uneq || p1_tim) begin
        ca.erdi = ERDI_CONNECTIVITY;
      end else if (plm) begin
        ca.erdi = ERDI_PAYLOAD;
      end else begin
        ca.erdi = ERDI_NONE;
      end
      ca.rdi = ca.erdi[2];
    end
  end

  // Build the record
  always_comb begin
    record.ais = p1.ptr.ais;
    record.lop = p1.ptr.lop;
    record.lom = p1.ptr.lom;
    record.uneq = uneq;
    record.plm = plm;
    record.vc_ais = vc_ais;
    record.tim = p1_tim;
    record.rdi = entry_rd.rdi;
    record.erdi = sdh ? 3'b000 : entry_rd.erdi;
    record.rfi = !sdh && entry_rd.rfi;
    record.inc = p1.ptr.inc;
    record.dec = p1.ptr.dec;
    record.bip2_errors = p1.ptr.lom ? '0 : entry_rd.bip_sum;
    record.rei = p1.ptr.lom ? '0 : entry_rd.rei_count;
    record.ca = ca;
  end

  // Write the state back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_we <= 1'b0;
    end else begin
      entry_we <= (p1.valid && !restart) || sweeping;
    end
  end

  always_ff @(posedge clk) begin
    if (sweeping) begin
      entry_waddr <= sweep_vt;
      entry_wr <= '0;
    end else begin
      entry_waddr <= p1.vt;
      entry_wr <= entry_next;
    end
  end

  // Send the record and the action
  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      evt.valid <= 1'b0;
      ca_we <= 1'b0;
      j2_we <= 1'b0;
    end else begin
      evt.valid <= p1.valid && p1.record;
      ca_we <= p1.valid && p1.record;
      j2_we <= p1.valid && is_j2;
    end
  end

  always_ff @(posedge clk) begin
    evt.vt <= p1.vt;
    evt.evt <= record;
    ca_vt <= p1.vt;
    ca_ais <= ca.ais;
    j2_vt <= p1.vt;
    j2_data <= p1.data;
    j2_toggle <= entry_next.j2_toggle;
  end

  // Mirror the state for the registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mirror_we <= 1'b0;
    end else begin
      mirror_we <= (p1.valid && p1.record && !restart) || sweeping;
    end
  end

  always_ff @(posedge clk) begin
    if (sweeping) begin
      mirror_waddr <= sweep_vt;
      mirror_wdata <= '0;
      // Give a cleared VT the server code of both standards, as the alarm unit does
      mirror_wdata.ca <= '{ais: 1'b1, rdi: 1'b1, erdi: ERDI_SERVER};
    end else begin
      mirror_waddr <= p1.vt;
      mirror_wdata.uneq <= uneq;
      mirror_wdata.plm <= plm;
      mirror_wdata.vc_ais <= vc_ais;
      mirror_wdata.rdi <= entry_rd.rdi;
      mirror_wdata.erdi <= sdh ? 3'b000 : entry_rd.erdi;
      mirror_wdata.rfi <= !sdh && entry_rd.rfi;
      mirror_wdata.acc_label <= entry_rd.label;
      mirror_wdata.label_valid <= entry_rd.label_valid;
      mirror_wdata.acc_ext_label <= entry_rd.ext_label;
      mirror_wdata.ext_valid <= entry_rd.ext_valid;
      mirror_wdata.ext_aligned <= entry_rd.aligned;
      mirror_wdata.ca <= ca;
    end
  end

  aoh_lo_status_mirror #(
      .WIDTH($bits(vt_poh_status_t))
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

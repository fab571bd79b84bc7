// VT performance counters

module aoh_bermon_vt
  import aoh_pkg::*;
  import aoh_bermon_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
           aoh_vt_evt_if.snk             vt_evt,
    input  logic                         counting,
    input  logic                         swap,
    input  logic                         active_bank,
    input  logic             [      1:0] bank_epoch,
    input  logic                         rd_en,
    input  vt_t                          rd_vt,
    output logic             [EBC_W-1:0] rd_n_ebc,
    output logic             [EBC_W-1:0] rd_f_ebc,
    output logic                         rd_n_ds,
    output logic                         rd_f_ds
);

  localparam logic [EBC_W:0] EBC_SAT = (1 << EBC_W) - 1;

  typedef struct packed {
    logic             epoch;
    logic             n_ds;
    logic             f_ds;
    logic [EBC_W-1:0] n_ebc;
    logic [EBC_W-1:0] f_ebc;
  } vt_count_t;

  typedef struct packed {
    logic             valid;
    logic             bank;
    vt_t              vt;
    logic             n_ds;
    logic             f_ds;
    logic [EBC_W-1:0] n_add;
    logic [EBC_W-1:0] f_add;
  } update_t;

  logic clearing;
  vt_t clear_vt;
  logic sweeping;
  vt_t sweep_vt;
  logic record;
  logic sweep_step;
  update_t update;
  logic rd_bank;

  vt_count_t [1:0] bank_rdata;
  vt_count_t entry;
  vt_count_t next;
  logic [EBC_W:0] n_sum;
  logic [EBC_W:0] f_sum;

  // Clear both banks after reset, dropping records meanwhile
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clearing <= 1'b1;
      clear_vt <= '0;
    end else if (clearing) begin
      clear_vt <= clear_vt + 1'b1;
      if (clear_vt == vt_t'(VTS - 1)) begin
        clearing <= 1'b0;
      end
    end
  end

  // Refresh every entry of the new active bank after a swap, in cycles without a record
  assign record = vt_evt.valid && counting && !clearing && (vt_evt.vt < vt_t'(VTS));
  assign sweep_step = sweeping && !record && !clearing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping <= 1'b0;
      sweep_vt <= '0;
    end else if (swap) begin
      sweeping <= 1'b1;
      sweep_vt <= '0;
    end else if (sweep_step) begin
      sweep_vt <= sweep_vt + 1'b1;
      if (sweep_vt == vt_t'(VTS - 1)) begin
        sweeping <= 1'b0;
      end
    end
  end

  // Take blocks on SDH lanes and violations and REI-V bits on SONET lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update.valid <= 1'b0;
    end else begin
      update.valid <= record || sweep_step;
    end
  end

  always_ff @(posedge clk) begin
    update.bank <= active_bank;
    update.vt   <= record ? vt_evt.vt : sweep_vt;
    if (record) begin
      update.n_ds <= vt_evt.evt.ais || vt_evt.evt.lop || vt_evt.evt.lom || vt_evt.evt.uneq ||
          vt_evt.evt.plm || vt_evt.evt.vc_ais || vt_evt.evt.tim;
      update.f_ds <= vt_evt.evt.rdi || vt_evt.evt.erdi == 3'b101 || vt_evt.evt.erdi == 3'b110;
      if (vt_evt.sdh) begin
        update.n_add <= EBC_W'(vt_evt.evt.bip2_errors != '0);
        update.f_add <= EBC_W'(vt_evt.evt.rei != '0);
      end else begin
        update.n_add <= EBC_W'(vt_evt.evt.bip2_errors);
        update.f_add <= EBC_W'(vt_evt.evt.rei);
      end
    end else begin
      update.n_ds  <= 1'b0;
      update.f_ds  <= 1'b0;
      update.n_add <= '0;
      update.f_add <= '0;
    end
  end

  // Add to the entry, taking one of an older epoch as zero
  assign rd_bank = !active_bank;

  always_comb begin
    entry = bank_rdata[update.bank];
    if (entry.epoch != bank_epoch[update.bank]) begin
      entry = '0;
    end
    n_sum = {1'b0, entry.n_ebc} + {1'b0, update.n_add};
    f_sum = {1'b0, entry.f_ebc} + {1'b0, update.f_add};
    next.epoch = bank_epoch[update.bank];
    next.n_ds = entry.n_ds || update.n_ds;
    next.f_ds = entry.f_ds || update.f_ds;
    next.n_ebc = (n_sum > EBC_SAT) ? EBC_W'(EBC_SAT) : n_sum[EBC_W-1:0];
    next.f_ebc = (f_sum > EBC_SAT) ? EBC_W'(EBC_SAT) : f_sum[EBC_W-1:0];
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    logic re;
    vt_t raddr;
    logic we;
    vt_t waddr;
    vt_count_t wdata;

    assign re = (active_bank == 1'(b)) ? (record || sweep_step) : rd_en;
    assign raddr = (active_bank == 1'(b)) ? (record ? vt_evt.vt : sweep_vt) : rd_vt;
    assign we = clearing || (update.valid && update.bank == 1'(b));
    assign waddr = clearing ? clear_vt : update.vt;
    assign wdata = clearing ? '0 : next;

    aoh_ram_1r1w #(
        .WIDTH($bits(vt_count_t)),
        .DEPTH(VTS)
    ) u_bank (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(bank_rdata[b]),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end

  // Read the snapshot bank one cycle after rd_en
  logic rd_bank_q;
  vt_count_t snapshot;

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_bank_q <= rd_bank;
    end
  end

  always_comb begin
    snapshot = bank_rdata[rd_bank_q];
    if (snapshot.epoch != bank_epoch[rd_bank_q]) begin
      snapshot = '0;
    end
  end

  assign rd_n_ebc = snapshot.n_ebc;
  assign rd_f_ebc = snapshot.f_ebc;
  assign rd_n_ds  = snapshot.n_ds;
  assign rd_f_ds  = snapshot.f_ds;

endmodule

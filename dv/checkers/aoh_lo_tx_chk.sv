// Low-order transmit assertions

module aoh_lo_tx_chk
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              sweep_busy,
    input logic              state_re,
    input vt_t               state_raddr,
    input logic              write_6,
    input vt_t               vt_6,
    input logic              fetch_req,
    input logic              fetch_we,
    input logic              ca_req,
    input logic              ca_take,
    input logic  [LANES-1:0] req_own,
    input logic  [LANES-1:0] req_spe,
    input logic  [LANES-1:0] req_v5,
    input logic  [LANES-1:0] own,
    input lane_t             lane,
    input logic              valid_1,
    input logic              own_1,
    input logic              spe_1,
    input logic              v5_1,
    input logic              vc_4,
    input voff_t             index_4,
    input voff_t             k4_index
);

  localparam int WINDOW = 7;

  vt_t  [WINDOW-1:0] read_vt;
  logic [WINDOW-1:0] read_valid;

  // Track the reads whose write-back is still to come
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
    end else begin
      read_valid <= {read_valid[WINDOW-2:0], state_re};
    end
    read_vt <= {read_vt[WINDOW-2:0], state_raddr};
  end

  // No VT is read again before its state is written back, so no bypass is needed
  for (genvar i = 0; i < WINDOW; i++) begin : g_window
    a_no_reread :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_re && read_valid[i] |-> state_raddr != read_vt[i])
    else $error("lo_tx: VT %0d read again within its read-modify-write", state_raddr);
  end

  // Every write-back belongs to the read seven cycles earlier
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_6 && !sweep_busy |-> read_valid[WINDOW-1] && (vt_6 == read_vt[WINDOW-1]))
  else $error("lo_tx: state write-back without its read");

  // The J2 prefetch leaves every other cycle to register reads and stops for the sweep
  a_fetch_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_req |=> !fetch_req)
  else $error("lo_tx: J2 prefetch requests in consecutive cycles");
  a_fetch_quiet_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> !fetch_req && !fetch_we)
  else $error("lo_tx: J2 prefetch during the sweep");

  // A take comes with a request
  a_take_with_req :
  assert property (@(posedge clk) disable iff (!rst_n) ca_take |-> ca_req)
  else $error("lo_tx: vt_ca take without a request");

  // One lane at most, and requests only where the lane is owned
  a_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_own) && $onehot0(own))
  else $error("lo_tx: more than one lane owned");
  a_req_in_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((req_spe | req_v5) & ~req_own) == '0 && (req_spe & req_v5) == '0)
  else $error("lo_tx: add request outside the owned lane");
  a_no_own_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_busy |-> req_own == '0)
  else $error("lo_tx: lane owned during the sweep");


  // The registered requests equal the decode of stage 1 and stage 4, except
  // in the cycle after the lane or the mapping changes
  logic [LANES-1:0] lane_bit;
  logic             take_1;

  assign lane_bit = LANES'(1) << lane;
  assign take_1   = valid_1 && own_1;

  a_req_decode :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      lane
  ) |-> (req_own == (lane_bit & {LANES{take_1}})) &&
      (req_spe == (lane_bit & {LANES{take_1 && spe_1}})) &&
      (req_v5 == (lane_bit & {LANES{take_1 && v5_1}})))
  else $error("lo_tx: add request differs from the decode of stage 1");
  a_ca_decode :
  assert property (@(posedge clk) disable iff (!rst_n) $stable(
      k4_index
  ) |-> (ca_req == (vc_4 && ((index_4 == '0) || (index_4 == k4_index)))) &&
      (ca_take == (vc_4 && (index_4 == '0))))
  else $error("lo_tx: vt_ca request differs from the decode of stage 4");

endmodule

bind aoh_lo_tx aoh_lo_tx_chk u_lo_tx_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sweep_busy (sweep_busy),
    .state_re   (state_re),
    .state_raddr(pos_ahead.vt),
    .write_6    (write_6),
    .vt_6       (vt_6),
    .fetch_req  (j2_rd.req),
    .fetch_we   (fetch_we),
    .ca_req     (vt_ca.req),
    .ca_take    (vt_ca.take),
    .req_own    (add.req_own),
    .req_spe    (add.req_spe),
    .req_v5     (add.req_v5),
    .own        (add.own),
    .lane       (sel.lane),
    .valid_1    (byte_1.valid),
    .own_1      (byte_1.own),
    .spe_1      (byte_1.spe),
    .v5_1       (byte_1.v5),
    .vc_4       (add_vc_4),
    .index_4    (byte_4.index),
    .k4_index   (k4_index)
);

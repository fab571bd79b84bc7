// Assertions of the AXI slave and register bridge

module aoh_csr_chk (
    input logic        tx_clk,
    input logic        tx_rst_n,
    input logic        tx_xrst_n,
    input logic        rx_clk,
    input logic        rx_xrst_n,
    input logic        s_axi_awready,
    input logic        s_axi_wready,
    input logic        s_axi_arready,
    input logic        s_axi_bvalid,
    input logic        s_axi_bready,
    input logic [ 1:0] s_axi_bresp,
    input logic        s_axi_rvalid,
    input logic        s_axi_rready,
    input logic [ 1:0] s_axi_rresp,
    input logic [31:0] s_axi_rdata,
    input logic [13:0] unit_reqs,
    input logic        req_flag,
    input logic        ack_seen,
    input logic [54:0] req_payload,
    input logic        rx_ack_flag,
    input logic        rx_req_seen
);

  // Start checking a crossing once its reset has been seen, because the crossing resets are flops
  bit tx_xing_seen = 1'b0;
  bit rx_xing_seen = 1'b0;
  always_ff @(posedge tx_clk) if (!tx_xrst_n) tx_xing_seen <= 1'b1;
  always_ff @(posedge rx_clk) if (!rx_xrst_n) rx_xing_seen <= 1'b1;

  // Responses are held until taken
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      s_axi_bresp
  ))
  else $error("bvalid dropped or bresp changed before bready");

  assert property (@(posedge tx_clk) disable iff (!tx_rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      s_axi_rresp
  ) && $stable(
      s_axi_rdata
  ))
  else $error("rvalid dropped or read response changed before rready");

  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) !(s_axi_bvalid && s_axi_rvalid))
  else $error("write and read responses at once");

  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) s_axi_awready == s_axi_wready)
  else $error("awready and wready differ");

  // Nothing is accepted or answered in reset
  assert property (@(posedge tx_clk)
      !tx_rst_n |-> !(s_axi_awready || s_axi_wready || s_axi_arready || s_axi_bvalid || s_axi_rvalid))
  else $error("AXI handshake while in transmit reset");

  // One unit request at a time, and none for region 9 in builds without the low-order processor
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) $onehot0(unit_reqs))
  else $error("several region requests at once");

`ifndef AOH_HAS_LO
  assert property (@(posedge tx_clk) disable iff (!tx_rst_n) !unit_reqs[8])
  else $error("request to an absent region");
`endif

  // Four-phase bridge handshake
  assert property (@(posedge tx_clk) disable iff (!tx_xrst_n || !tx_xing_seen) $rose(req_flag) |-> !ack_seen)
  else $error("bridge request raised before the previous answer closed");

  assert property (@(posedge tx_clk) disable iff (!tx_xrst_n || !tx_xing_seen) req_flag && $past(
      req_flag
  ) |-> $stable(
      req_payload
  ))
  else $error("bridge payload changed while the request is open");

  assert property (@(posedge rx_clk) disable iff (!rx_xrst_n || !rx_xing_seen) $rose(rx_ack_flag) |-> rx_req_seen)
  else $error("bridge answer without a request");

  assert property (@(posedge rx_clk) disable iff (!rx_xrst_n || !rx_xing_seen) $fell(rx_ack_flag) |-> !rx_req_seen)
  else $error("bridge answer dropped while the request is open");

endmodule

bind aoh_csr aoh_csr_chk u_csr_chk (
    .tx_clk(tx_clk),
    .tx_rst_n(tx_rst_n),
    .tx_xrst_n(tx_xrst_n),
    .rx_clk(rx_clk),
    .rx_xrst_n(rx_xrst_n),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_arready(s_axi_arready),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rdata(s_axi_rdata),
    .unit_reqs({
      reg_xc.req,
      reg_txoh_trace.req,
      reg_txoh.req,
      reg_ptrgen.req,
      reg_es.req,
      reg_lo.req,
      reg_bermon.req,
      reg_hopoh_acc.req,
      reg_hopoh_exp.req,
      reg_hopoh.req,
      reg_hoptr.req,
      reg_rxline.req,
      reg_rxfrm.req,
      reg_alarm.req
    }),
    .req_flag(req_flag),
    .ack_seen(ack_seen),
    .req_payload({req_tag, req_region, req_we, req_addr, req_wdata}),
    .rx_ack_flag(u_rx.ack_flag),
    .rx_req_seen(u_rx.req_seen)
);

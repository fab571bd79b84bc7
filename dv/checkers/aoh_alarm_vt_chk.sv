// Assertions of the VT crossing of the alarm unit

module aoh_alarm_vt_rx_chk
  import aoh_pkg::*;
  import aoh_alarm_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      evt_valid,
    input vt_t                       evt_vt,
    input logic                      send,
    input vt_block_t                 block
);

  // Records name a VT of the lane
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_vt < vt_t'(VTS))
  else $error("VT record for VT %0d", evt_vt);

  // Blocks go round in order, one per sweep
  assert property (@(posedge clk) disable iff (!rst_n) block < vt_block_t'(VT_BLOCKS))
  else $error("VT block %0d out of range", block);

  assert property (@(posedge clk) disable iff (!rst_n)
      send |=> block == (($past(block) == vt_block_t'(VT_BLOCKS - 1)) ? '0 : $past(block) + 1'b1))
  else $error("VT block skipped");

endmodule

module aoh_alarm_vt_tx_chk
  import aoh_pkg::*;
  import aoh_alarm_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     rx_lost,
    input logic     req,
    input vt_t      vt,
    input logic     take,
    input slot_ca_t ca,
    input logic     rei,
    input logic     regs_req,
    input logic     claim,
    input logic     held_pending,
    input logic     clearing,
    input logic     arrive
);

  // Requests name a VT of the lane
  assert property (@(posedge clk) disable iff (!rst_n) req |-> vt < vt_t'(VTS))
  else $error("VT action request for VT %0d", vt);

  // REI-V only answers a take
  assert property (@(posedge clk) disable iff (!rst_n) rei |-> $past(req && take))
  else $error("REI-V without a take");

  // Every VT sends the server code while the receive side is lost
  assert property (@(posedge clk) disable iff (!rst_n) rx_lost |-> ca == VT_CA_SERVER)
  else $error("VT action other than the server code while lost");

  // A held record is taken in the first cycle without a register read, before the next arrives
  assert property (@(posedge clk) disable iff (!rst_n) held_pending && !clearing && !claim &&
      !arrive |=> !held_pending)
  else $error("held VT record not taken");

  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> !held_pending)
  else $error("VT record arrived while another is held");

  assert property (@(posedge clk) disable iff (!rst_n) claim |-> regs_req)
  else $error("state table claimed without a register request");

endmodule

bind aoh_alarm_vt_rx aoh_alarm_vt_rx_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .evt_valid(vt_evt.valid),
    .evt_vt   (vt_evt.vt),
    .send     (send),
    .block    (block)
);

bind aoh_alarm_vt_tx aoh_alarm_vt_tx_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rx_lost     (rx_lost),
    .req         (vt_ca.req),
    .vt          (vt_ca.vt),
    .take        (vt_ca.take),
    .ca          (vt_ca.ca),
    .rei         (vt_ca.rei),
    .regs_req    (reg_req),
    .claim       (claim),
    .held_pending(held_pending),
    .clearing    (clearing),
    .arrive      (record_valid && record.index == RECORD_INDEX_W'(VT_RECORD))
);

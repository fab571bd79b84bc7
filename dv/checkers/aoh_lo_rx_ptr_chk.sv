// VT pointer interpreter checker

module aoh_lo_rx_ptr_chk
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input lane_sel_t             sel,
    input logic      [LANES-1:0] drop_v5,
    input logic      [LANES-1:0] drop_ais,
    input logic                  state_we,
    input logic                  sweep_write,
    input vt_t                   state_waddr,
    input logic                  record,
    input logic                  n_valid,
    input logic                  v2_cycle,
    input logic                  accept_offset,
    input ptr_fsm_t              fsm_next,
    input voff_t                 mark_offset
);

  // Check the state RAM updates of one VT against the byte spacing
  aoh_lo_vt_gap_chk #(
      .NAME   ("aoh_lo_rx_ptr"),
      .MIN_GAP(1008)
  ) u_gap (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (state_we && !sweep_write),
      .vt   (state_waddr)
  );

  // Check the drop marks stay on the processed lane
  marks_on_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((drop_v5 | drop_ais) & ~(LANES'(1) << sel.lane)) == '0)
  else $error("aoh_lo_rx_ptr: drop mark outside the selected lane");

  marks_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) !sel.active |-> (drop_v5 | drop_ais) == '0)
  else $error("aoh_lo_rx_ptr: drop mark while the lane is not processed");

  v5_without_ais :
  assert property (@(posedge clk) disable iff (!rst_n) (drop_v5 & drop_ais) == '0)
  else $error("aoh_lo_rx_ptr: V5 mark on an AIS-V byte");

  record_from_byte :
  assert property (@(posedge clk) disable iff (!rst_n) record |-> n_valid)
  else $error("aoh_lo_rx_ptr: pointer record without a byte");

  // Check that a new offset placed at V2 is the accepted offset of a VT in NORM
  offset_placed_in_norm :
  assert property (@(posedge clk) disable iff (!rst_n)
      v2_cycle && accept_offset |-> fsm_next.state == PTR_NORM &&
      mark_offset == voff_t'(fsm_next.active))
  else $error("aoh_lo_rx_ptr: offset placed at V2 differs from the accepted one");

endmodule

bind aoh_lo_rx_ptr aoh_lo_rx_ptr_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sel          (sel),
    .drop_v5      (drop.v5),
    .drop_ais     (drop.ais),
    .state_we     (state_we),
    .sweep_write  (sweep_write),
    .state_waddr  (state_waddr),
    .record       (record),
    .n_valid      (n_valid),
    .v2_cycle     (v2_cycle),
    .accept_offset(accept_offset),
    .fsm_next     (fsm_next),
    .mark_offset  (entry_next.mark_offset)
);

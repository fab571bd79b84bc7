// Assertions of the VT counters of the performance monitor

module aoh_bermon_vt_chk
  import aoh_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic evt_valid,
    input vt_t  evt_vt,
    input logic swap,
    input logic sweeping,
    input logic clearing
);

  // Records name a VT of the lane
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid |-> evt_vt < vt_t'(VTS))
  else $error("VT record for VT %0d", evt_vt);

  // Each sweep ends before the next swap once a VT has counted, or its old count would come
  // back two seconds later
  bit counted = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) counted <= 1'b0;
    else if (evt_valid && !clearing) counted <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) swap && counted |-> !sweeping)
  else $error("second ended before the VT sweep of the previous swap");

endmodule

bind aoh_bermon_vt aoh_bermon_vt_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .evt_valid(vt_evt.valid),
    .evt_vt   (vt_evt.vt),
    .swap     (swap),
    .sweeping (sweeping),
    .clearing (clearing)
);

// Slot n to slot n when the cross-connect is left out

module aoh_xc_bypass (
    input logic                clk,
    input logic                rst_n,
          aoh_tx_stream_if.snk in,
          aoh_tx_stream_if.src out,
          aoh_ndf_if.snk       ndf,
          aoh_ndf_if.src       hold
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out.tt         <= '0;
      out.spe        <= '0;
      out.j1         <= '0;
      out.ais        <= '0;
      out.src_change <= '0;
    end else begin
      out.tt         <= in.tt;
      out.spe        <= in.spe;
      out.j1         <= in.j1;
      out.ais        <= in.ais;
      out.src_change <= '0;
    end
  end

  always_ff @(posedge clk) begin
    out.data <= in.data;
    out.mark <= in.mark;
  end

  // Restart the spacing of the same slot, which feeds the output head
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold.slot <= '0;
    end else begin
      hold.slot <= ndf.slot;
    end
  end

  always_ff @(posedge clk) begin
    hold.round <= ndf.round;
  end

endmodule

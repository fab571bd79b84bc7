// Per-VT status mirror with its read register

module aoh_lo_status_mirror
  import aoh_pkg::*;
  import aoh_lo_pkg::*;
#(
    parameter int WIDTH = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               we,
    input  vt_t                waddr,
    input  logic   [WIDTH-1:0] wdata,
    input  vt_rd_t             rd,
    output logic   [WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] ram_rdata;
  logic read_q;

  // Keep one entry per VT
  aoh_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(VTS)
  ) u_ram (
      .clk  (clk),
      .re   (rd.req),
      .raddr(rd.vt),
      .rdata(ram_rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

  // Hold the word, which a RAM macro gives only in the cycle after the read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
    end else begin
      read_q <= rd.req;
    end
  end

  always_ff @(posedge clk) begin
    if (read_q) begin
      rdata <= ram_rdata;
    end
  end

endmodule

// One-read one-write register file macro model

module aoh_regfile_model #(
    parameter  int WORDS  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[WORDS];

  // Write the bits whose mask bit is set; an unknown enable or address spoils every word
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        mem[word] <= 'x;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read; a read of the word being written gives the old word
  always_ff @(posedge rclk) begin
    if (ren_in === 1'b1) begin
      rdata_out <= mem[raddr_in];
    end else begin
      // The macro gives no word without an enable
      rdata_out <= 'x;
    end
  end

endmodule

// One-read one-write RAM wrapper; a read of the address being written returns the old data

module aoh_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Arrays over 4,096 bits go to macros in the macro build
`ifdef AOH_MACROS
  localparam bit USE_MACRO = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef AOH_MACROS
    // Tile by depth and width from the 64-word register file. The 128-word
    // file is not used: its abstract puts most of its signal pins on or beside
    // its own M4 rails, where no wire can land without a spacing fault.
    localparam int TILE_D = 64;
    localparam int TILE_A = $clog2(TILE_D);
    localparam int TILE_W = 64;
    localparam int ROWS_T = (DEPTH + TILE_D - 1) / TILE_D;
    localparam int COLS_T = (WIDTH + TILE_W - 1) / TILE_W;

    logic [ROWS_T-1:0][COLS_T*TILE_W-1:0] tile_rdata;
    logic [COLS_T*TILE_W-1:0] wide_wdata;
    logic [ADDR_W-1:0] raddr_q;
    logic [TILE_A-1:0] tile_raddr;
    logic [TILE_A-1:0] tile_waddr;

    // Extend or cut the addresses to the macro's address width
    assign tile_raddr = TILE_A'(raddr);
    assign tile_waddr = TILE_A'(waddr);

    assign wide_wdata = (COLS_T * TILE_W)'(wdata);

    always_ff @(posedge clk) begin
      if (re) begin
        raddr_q <= raddr;
      end
    end

    for (genvar r = 0; r < ROWS_T; r++) begin : g_row
      logic rsel;
      logic wsel;
      assign rsel = (ROWS_T == 1) || (32'(raddr >> TILE_A) == r);
      assign wsel = (ROWS_T == 1) || (32'(waddr >> TILE_A) == r);
      for (genvar c = 0; c < COLS_T; c++) begin : g_col
        fakeregfile_64x64 u_rf (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re && rsel),
            .raddr_in (tile_raddr),
            .rdata_out(tile_rdata[r][c*TILE_W+:TILE_W]),
            .wen_in   (we && wsel),
            .waddr_in (tile_waddr),
            .wdata_in (wide_wdata[c*TILE_W+:TILE_W]),
            .wmask_in ({TILE_W{1'b1}})
        );
      end
    end

    assign rdata = WIDTH'(tile_rdata[32'(raddr_q>>TILE_A)]);
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule

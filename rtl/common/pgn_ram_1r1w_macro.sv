// Register file macro tile

module pgn_ram_1r1w_macro #(
    parameter  int unsigned TILE_WORDS = 128,
    parameter  int unsigned TILE_WIDTH = 64,
    localparam int unsigned AddrWidth  = $clog2(TILE_WORDS)
) (
    input  logic                  clk,
    input  logic                  ren,
    input  logic [ AddrWidth-1:0] raddr,
    output logic [TILE_WIDTH-1:0] rdata,
    input  logic                  wen,
    input  logic [ AddrWidth-1:0] waddr,
    input  logic [TILE_WIDTH-1:0] wdata
);

  // Write whole words
  localparam logic [TILE_WIDTH-1:0] FullMask = '1;

  // Map the tile shape to its macro
  if (TILE_WORDS == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk(clk),
        .ren_in(ren),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(wen),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end else if (TILE_WORDS == 64 && TILE_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk(clk),
        .ren_in(ren),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(wen),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end else if (TILE_WORDS == 32 && TILE_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk(clk),
        .ren_in(ren),
        .raddr_in(raddr),
        .rdata_out(rdata),
        .wclk(clk),
        .wen_in(wen),
        .waddr_in(waddr),
        .wdata_in(wdata),
        .wmask_in(FullMask)
    );
  end else begin : g_unsupported
    $error("pgn_ram_1r1w_macro: no macro of %0d words x %0d bits", TILE_WORDS, TILE_WIDTH);
  end

endmodule

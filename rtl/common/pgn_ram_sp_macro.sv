// Single-port macro tile

module pgn_ram_sp_macro #(
    parameter  int unsigned TILE_WORDS = 256,
    parameter  int unsigned TILE_WIDTH = 256,
    localparam int unsigned AddrWidth  = $clog2(TILE_WORDS)
) (
    input  logic                  clk,
    input  logic                  en,
    input  logic                  we,
    input  logic [ AddrWidth-1:0] addr,
    input  logic [TILE_WIDTH-1:0] wdata,
    output logic [TILE_WIDTH-1:0] rdata
);

  // Map the tile shape to its macro
  if (TILE_WORDS == 256 && TILE_WIDTH == 256) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 64 && TILE_WIDTH == 256) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 256 && TILE_WIDTH == 128) begin : g_256x128
    fakeram_256x128 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 256 && TILE_WIDTH == 64) begin : g_256x64
    fakeram_256x64 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 128 && TILE_WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 256 && TILE_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else if (TILE_WORDS == 2048 && TILE_WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk(clk),
        .ce_in(en),
        .we_in(we),
        .addr_in(addr),
        .wd_in(wdata),
        .rd_out(rdata)
    );
  end else begin : g_unsupported
    $error("pgn_ram_sp_macro: no macro of %0d words x %0d bits", TILE_WORDS, TILE_WIDTH);
  end

endmodule

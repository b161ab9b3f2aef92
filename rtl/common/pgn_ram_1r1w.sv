// One-read one-write RAM

module pgn_ram_1r1w #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit OUTPUT_REG = 1'b0,
    localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic                 clk,
    // Only the tiled form has state to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 ren,
    input  logic [AddrWidth-1:0] raddr,
    output logic [    WIDTH-1:0] rdata,
    input  logic                 wen,
    input  logic [AddrWidth-1:0] waddr,
    input  logic [    WIDTH-1:0] wdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxDepthTiles = 16;
  localparam int unsigned MaxWidthTiles = 32;
  localparam int unsigned Macros = 3;

  // Macro shapes, with the area each takes inside its placement halo (0.01 um^2)
  function automatic int unsigned macro_words(int unsigned shape);
    case (shape)
      0: return 128;
      1: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned shape);
    case (shape)
      0: return 64;
      1: return 64;
      default: return 46;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned shape);
    case (shape)
      0: return 46474;
      1: return 39552;
      default: return 20966;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned shape);
    return ((WORDS + macro_words(shape) - 1) / macro_words(shape)) *
        ((WIDTH + macro_width(shape) - 1) / macro_width(shape));
  endfunction

  // Pick the macro that covers the shape in the least area
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned shape = 1; shape < Macros; shape++) begin
      if (tiles(shape) * macro_area(shape) < tiles(best) * macro_area(best)) begin
        best = shape;
      end
    end
    return best;
  endfunction

  logic [WIDTH-1:0] read_word;

  if (WORDS * WIDTH <= FlopBits) begin : g_flops
    logic [WIDTH-1:0] memory[WORDS];

    // Write port
    always_ff @(posedge clk) begin
      if (wen) begin
        memory[waddr] <= wdata;
      end
    end

    // Read port, old data on a write to the same word
    always_ff @(posedge clk) begin
      if (ren) begin
        read_word <= memory[raddr];
      end
    end

  end else begin : g_macros
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned TileWords = macro_words(Macro);
    localparam int unsigned TileWidth = macro_width(Macro);
    localparam int unsigned DepthTiles = (WORDS + TileWords - 1) / TileWords;
    localparam int unsigned WidthTiles = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned TileAddrWidth = $clog2(TileWords);
    localparam int unsigned SelectWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
    localparam int unsigned PaddedWidth = WidthTiles * TileWidth;
    localparam int unsigned UsedBits = 100 * WORDS * WIDTH / (DepthTiles * PaddedWidth * TileWords);

    logic [  PaddedWidth-1:0] padded_wdata;
    logic [  PaddedWidth-1:0] tile_rdata   [DepthTiles];
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [TileAddrWidth-1:0] tile_waddr;
    logic [  SelectWidth-1:0] read_row;
    logic [  SelectWidth-1:0] write_row;
    logic [  SelectWidth-1:0] read_select;

    // Refuse shapes that tile badly
    if (DepthTiles > MaxDepthTiles || WidthTiles > MaxWidthTiles || UsedBits < 25) begin : g_shape
      $error("pgn_ram_1r1w: unsupported shape %0d words x %0d bits", WORDS, WIDTH);
    end

    // Split the addresses into row and tile address
    assign tile_raddr = raddr[TileAddrWidth-1:0];
    assign tile_waddr = waddr[TileAddrWidth-1:0];
    if (DepthTiles > 1) begin : g_select
      assign read_row  = raddr[TileAddrWidth+:SelectWidth];
      assign write_row = waddr[TileAddrWidth+:SelectWidth];
    end else begin : g_no_select
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    // Tile array
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        pgn_ram_1r1w_macro #(
            .TILE_WORDS(TileWords),
            .TILE_WIDTH(TileWidth)
        ) u_tile (
            .clk  (clk),
            .ren  (ren && (read_row == SelectWidth'(row))),
            .raddr(tile_raddr),
            .rdata(tile_rdata[row][column*TileWidth+:TileWidth]),
            .wen  (wen && (write_row == SelectWidth'(row))),
            .waddr(tile_waddr),
            .wdata(padded_wdata[column*TileWidth+:TileWidth])
        );
      end
    end

    // Register the row being read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_select <= '0;
      end else if (ren) begin
        read_select <= read_row;
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */
    // Padding bits of the last column are never read
    logic [PaddedWidth-1:0] selected_word;
    /* verilator lint_on UNUSEDSIGNAL */
    assign selected_word = tile_rdata[read_select];
    assign read_word = selected_word[WIDTH-1:0];
  end

  // Optional output register
  if (OUTPUT_REG) begin : g_output_reg
    always_ff @(posedge clk) begin
      rdata <= read_word;
    end
  end else begin : g_no_output_reg
    assign rdata = read_word;
  end

endmodule

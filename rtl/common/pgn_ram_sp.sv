// Single-port RAM

module pgn_ram_sp #(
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
    input  logic                 en,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned MaxDepthTiles = 16;
  localparam int unsigned MaxWidthTiles = 32;
  localparam int unsigned Macros = 7;

  // Macro shapes, with the area each takes inside its placement halo (0.01 um^2)
  function automatic int unsigned macro_words(int unsigned index);
    case (index)
      0: return 256;
      1: return 64;
      2: return 256;
      3: return 256;
      4: return 128;
      5: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned index);
    case (index)
      0: return 256;
      1: return 256;
      2: return 128;
      3: return 64;
      4: return 64;
      5: return 32;
      default: return 39;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned index);
    case (index)
      0: return 327800;
      1: return 189230;
      2: return 182336;
      3: return 95312;
      4: return 53043;
      5: return 56856;
      default: return 415070;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned index);
    return ((WORDS + macro_words(index) - 1) / macro_words(index)) *
        ((WIDTH + macro_width(index) - 1) / macro_width(index));
  endfunction

  // Pick the macro that covers the shape in the least area
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned index = 1; index < Macros; index++) begin
      if (tiles(index) * macro_area(index) < tiles(best) * macro_area(best)) begin
        best = index;
      end
    end
    return best;
  endfunction

  logic [WIDTH-1:0] read_word;

  if (WORDS * WIDTH <= FlopBits) begin : g_flops
    logic [WIDTH-1:0] memory[WORDS];

    // Write port
    always_ff @(posedge clk) begin
      if (en && we) begin
        memory[addr] <= wdata;
      end
    end

    // Read port
    always_ff @(posedge clk) begin
      if (en && !we) begin
        read_word <= memory[addr];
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
    logic [TileAddrWidth-1:0] tile_addr;
    logic [  SelectWidth-1:0] select;
    logic [  SelectWidth-1:0] read_select;

    // Refuse shapes that tile badly
    if (DepthTiles > MaxDepthTiles || WidthTiles > MaxWidthTiles || UsedBits < 25) begin : g_shape
      $error("pgn_ram_sp: unsupported shape %0d words x %0d bits", WORDS, WIDTH);
    end

    // Split the address into tile select and tile address
    assign tile_addr = addr[TileAddrWidth-1:0];
    if (DepthTiles > 1) begin : g_select
      assign select = addr[TileAddrWidth+:SelectWidth];
    end else begin : g_no_select
      assign select = '0;
    end

    always_comb begin
      padded_wdata = '0;
      padded_wdata[WIDTH-1:0] = wdata;
    end

    // Tile array
    for (genvar row = 0; row < DepthTiles; row++) begin : g_row
      for (genvar column = 0; column < WidthTiles; column++) begin : g_column
        pgn_ram_sp_macro #(
            .TILE_WORDS(TileWords),
            .TILE_WIDTH(TileWidth)
        ) u_tile (
            .clk(clk),
            .en(en && (select == SelectWidth'(row))),
            .we(we),
            .addr(tile_addr),
            .wdata(padded_wdata[column*TileWidth+:TileWidth]),
            .rdata(tile_rdata[row][column*TileWidth+:TileWidth])
        );
      end
    end

    // Register the select of the row being read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_select <= '0;
      end else if (en && !we) begin
        read_select <= select;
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

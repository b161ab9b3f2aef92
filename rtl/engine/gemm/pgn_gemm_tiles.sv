// GEMM weight tiles

module pgn_gemm_tiles
  import pgn_pkg::*;
#(
    // The parameters take the package's names and default to its values
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned NUM_TREES = pgn_pkg::NUM_TREES,
    parameter int unsigned MACS_PER_TREE = pgn_pkg::MACS_PER_TREE,
    /* verilator lint_on VARHIDDEN */
    parameter int unsigned COUNT_W = 6,
    localparam int unsigned RowWidth = MACS_PER_TREE * DATA_W
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // Pass
    input  logic                                             clear,
    input  logic                                             enable,
    input  logic               [   TILE_W-1:0]               tile_base,
    input  logic               [  COUNT_W-1:0]               tile_count,
    // Weight buffer
           pgn_wtile_if.engine                               wtile,
    // Multipliers
    input  logic                                             advance,
    output logic               [  COUNT_W-1:0]               received,
    output logic               [NUM_TREES-1:0][RowWidth-1:0] weights
);

  // Two prefetched tiles keep eight-node waves at full rate with the
  // buffer's latency, because the held tile frees its slot only when its
  // first node reaches the multipliers.
  localparam int unsigned QueueDepth = 2;

  typedef logic [NUM_TREES-1:0][RowWidth-1:0] tile_t;

  logic  [COUNT_W-1:0] requested;
  logic  [COUNT_W-1:0] consumed;
  logic  [COUNT_W-1:0] held;
  logic  [COUNT_W-1:0] queued;
  logic                req_valid;
  logic                req_ready;
  logic  [ TILE_W-1:0] req_tile;
  logic                request;
  logic                response;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [ TILE_W-1:0] response_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  tile_t               arriving;
  tile_t               head_tile;
  tile_t               next_tile;
  logic                head_load;
  logic                head_from_response;
  logic                next_load;

  // Request while a slot is free for the response
  assign held            = requested - consumed;
  assign queued          = received - consumed;
  assign req_valid       = enable && (requested != tile_count) && (held < COUNT_W'(QueueDepth));
  assign req_tile        = tile_base + TILE_W'(requested);
  assign req_ready       = wtile.req_ready;
  assign request         = req_valid && req_ready;
  assign response        = wtile.rsp_valid;
  assign response_tile   = wtile.rsp_tile;
  assign wtile.req_valid = req_valid;
  assign wtile.req_tile  = req_tile;

  // Counters
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      requested <= '0;
      received  <= '0;
      consumed  <= '0;
    end else begin
      if (request) begin
        requested <= requested + 1'b1;
      end
      if (response) begin
        received <= received + 1'b1;
      end
      if (advance) begin
        consumed <= consumed + 1'b1;
      end
    end
  end

  // Take the rows of the trees in use
  for (genvar tree = 0; tree < NUM_TREES; tree++) begin : g_row
    assign arriving[tree] = wtile.rsp_data[tree][RowWidth-1:0];
  end

  // Queue the responses and move the oldest to the multipliers
  assign head_load = advance || (response && queued == '0);
  assign head_from_response = advance ? (response && queued == COUNT_W'(1)) : 1'b1;
  assign next_load = response && (advance ? (queued == COUNT_W'(2)) : (queued == COUNT_W'(1)));

  always_ff @(posedge clk) begin
    if (advance) begin
      weights <= head_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      head_tile <= head_from_response ? arriving : next_tile;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load) begin
      next_tile <= arriving;
    end
  end

endmodule

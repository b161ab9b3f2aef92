// Weight buffer model

module tb_engine_wbuf
  import pgn_pkg::*;
  import tb_engine_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          pgn_wtile_if.buffer tile
);

  typedef struct {
    logic [TILE_W-1:0] tile;
    longint unsigned   due;
  } request_t;

  request_t requests[$];
  longint unsigned cycle = 0;
  int unsigned served = 0;
  int unsigned per_tile[int unsigned];

  initial begin
    tile.req_ready = 0;
    tile.rsp_valid = 0;
    tile.rsp_tile  = '0;
    tile.rsp_data  = '0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) requests.delete();
    if (rst_n && tile.req_valid && tile.req_ready) begin
      request_t request;
      request.tile = tile.req_tile;
      request.due  = cycle + $urandom_range(12, 3);
      requests.push_back(request);
      per_tile[tile.req_tile]++;
    end
    #1;
    tile.req_ready = rst_n && ($urandom_range(99) < 70);
    tile.rsp_valid = 0;
    if (requests.size() != 0 && requests[0].due <= cycle) begin
      request_t request;
      request = requests.pop_front();
      tile.rsp_valid = 1;
      tile.rsp_tile = request.tile;
      for (int unsigned r = 0; r < NUM_TREES; r++) begin
        tile.rsp_data[r] = tile_word(request.tile, r);
      end
      served++;
    end
  end

endmodule

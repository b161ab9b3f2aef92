// Weight image load

interface pgn_wload_if;
  import pgn_pkg::*;

  logic                        req_valid;
  logic                        req_ready;
  logic      [BEAT_ADDR_W-1:0] req_addr;
  logic      [       TILE_W:0] req_tiles;
  logic      [     TILE_W-1:0] req_base_tile;
  logic                        done_valid;
  axi_resp_e                   done_resp;

  modport command(
      output req_valid,
      input req_ready,
      output req_addr,
      output req_tiles,
      output req_base_tile,
      input done_valid,
      input done_resp
  );

  modport buffer(
      input req_valid,
      output req_ready,
      input req_addr,
      input req_tiles,
      input req_base_tile,
      output done_valid,
      output done_resp
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_addr,
      input req_tiles,
      input req_base_tile,
      input done_valid,
      input done_resp
  );
endinterface

// Weight tile port

interface pgn_wtile_if;
  import pgn_pkg::*;

  logic                             req_valid;
  logic                             req_ready;
  logic [   TILE_W-1:0]             req_tile;
  logic                             rsp_valid;
  logic [   TILE_W-1:0]             rsp_tile;
  logic [NUM_TREES-1:0][WORD_W-1:0] rsp_data;

  modport engine(
      output req_valid,
      input req_ready,
      output req_tile,
      input rsp_valid,
      input rsp_tile,
      input rsp_data
  );

  modport buffer(
      input req_valid,
      output req_ready,
      input req_tile,
      output rsp_valid,
      output rsp_tile,
      output rsp_data
  );

  // Weight buffer side without the data, which the buffer drives on one port for all
  // engines
  modport control(
      input req_valid,
      output req_ready,
      input req_tile,
      output rsp_valid,
      output rsp_tile
  );

  modport monitor(
      input req_valid,
      input req_ready,
      input req_tile,
      input rsp_valid,
      input rsp_tile,
      input rsp_data
  );
endinterface

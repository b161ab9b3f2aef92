// Layer barrier

interface pgn_barrier_if;
  import pgn_pkg::*;

  logic               req_valid;
  logic               req_prog_slot;
  logic [LAYER_W-1:0] req_layer;
  logic               grant;
  logic [ TILE_W-1:0] grant_image_tile;
  logic               grant_fault;
  logic               layer_done;
  logic               waiting;

  modport command(
      input req_valid,
      input req_prog_slot,
      input req_layer,
      output grant,
      output grant_image_tile,
      output grant_fault,
      input layer_done,
      input waiting
  );

  modport engine(
      output req_valid,
      output req_prog_slot,
      output req_layer,
      input grant,
      input grant_image_tile,
      input grant_fault,
      output layer_done,
      output waiting
  );

  modport monitor(
      input req_valid,
      input req_prog_slot,
      input req_layer,
      input grant,
      input grant_image_tile,
      input layer_done,
      input waiting
  );
endinterface

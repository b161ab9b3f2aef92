// Weight scheduler checker

module pgn_cmd_weight_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   load_valid,
    input logic                   load_ready,
    input logic [BEAT_ADDR_W-1:0] load_addr,
    input logic [       TILE_W:0] load_tiles,
    input logic [     TILE_W-1:0] load_base_tile,
    input logic                   load_done,
    input logic                   waiting
);

  a_load_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_valid && !load_ready |=> load_valid && $stable(
      load_addr
  ) && $stable(
      load_tiles
  ) && $stable(
      load_base_tile
  ));

  a_load_size :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_valid |-> (load_tiles != '0) && (load_tiles <= (TILE_W + 1)'(MAX_IMAGE_TILES)));

  // A load completes only while one is outstanding
  a_done_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) load_done |-> waiting);

endmodule

bind pgn_cmd_weight pgn_cmd_weight_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load_valid(load_valid),
    .load_ready(load_ready),
    .load_addr(load_addr),
    .load_tiles(load_tiles),
    .load_base_tile(load_base_tile),
    .load_done(load_done),
    .waiting(state == WEIGHT_WAIT)
);

// Weight tile multiplexer checker

module pgn_wtile_mux_checker
  import pgn_pkg::*;
#(
    parameter int unsigned OUTSTANDING = 8,
    parameter int unsigned COUNT_WIDTH = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   tile_req_valid,
    input logic                   tile_req_ready,
    input logic [     TILE_W-1:0] tile_req_tile,
    input logic                   tile_rsp_valid,
    input logic                   owner_valid,
    input logic                   owner_push,
    input logic [COUNT_WIDTH-1:0] owner_count
);

  // Every response answers an outstanding request
  a_response_owned :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) tile_rsp_valid |-> owner_valid);

  // The owner list never overflows
  a_owner_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      owner_push |-> (owner_count < COUNT_WIDTH'(OUTSTANDING)) || tile_rsp_valid);

  // A request not taken stays on the port unchanged
  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
      tile_req_valid && !tile_req_ready |=> tile_req_valid && $stable(
      tile_req_tile
  ));

endmodule

bind pgn_wtile_mux pgn_wtile_mux_checker #(
    .OUTSTANDING(OUTSTANDING),
    .COUNT_WIDTH(CountWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .tile_req_valid(tile.req_valid),
    .tile_req_ready(tile.req_ready),
    .tile_req_tile(tile.req_tile),
    .tile_rsp_valid(tile.rsp_valid),
    .owner_valid(owner_valid),
    .owner_push(owner_push),
    .owner_count(owner_count)
);

// GEMM weight tile checker

module pgn_gemm_tiles_checker
  import pgn_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic [ TILE_W-1:0] tile_base,
    input logic               req_valid,
    input logic               req_ready,
    input logic [ TILE_W-1:0] req_tile,
    input logic               response,
    input logic [ TILE_W-1:0] response_tile,
    input logic               advance,
    input logic [COUNT_W-1:0] requested,
    input logic [COUNT_W-1:0] received,
    input logic [COUNT_W-1:0] held,
    input logic [COUNT_W-1:0] queued
);

  // Handshake
  a_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {req_valid, response, advance}
  ));

  a_request_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) req_valid && !req_ready && !clear |=> req_valid && $stable(
      req_tile
  ));

  // Responses
  a_response_outstanding :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response |-> requested != received);

  a_response_in_order :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) response |-> response_tile == tile_base + TILE_W'(received));

  // Queue
  a_slots_in_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) held <= COUNT_W'(2));

  a_advance_needs_tile :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) advance |-> queued != '0);

endmodule

bind pgn_gemm_tiles pgn_gemm_tiles_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .tile_base    (tile_base),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_tile     (req_tile),
    .response     (response),
    .response_tile(response_tile),
    .advance      (advance),
    .requested    (requested),
    .received     (received),
    .held         (held),
    .queued       (queued)
);

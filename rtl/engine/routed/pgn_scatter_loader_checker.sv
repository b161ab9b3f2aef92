// Scatter destination loader checker

module pgn_scatter_loader_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   load_start,
    input logic [  CHUNK_IDX_W:0] chunk,
    input logic [  CHUNK_IDX_W:0] upstream_chunks,
    input logic                   flight_push,
    input logic                   flight_ready,
    input logic                   piece_push,
    input logic                   piece_ready,
    input logic                   gvec_push,
    input logic                   gvec_ready,
    input logic                   scalar_push,
    input logic                   scalar_ready,
    input logic                   piece_want,
    input logic                   piece_accept,
    input logic [FEAT_ADDR_W-1:0] piece_addr,
    input logic                   gvec_valid,
    input logic                   gvec_accept,
    input logic [FEAT_ADDR_W-1:0] gvec_addr,
    input logic [            1:0] gvec_half
);

  // A chunk starts only when the GEMM has written it
  a_upstream :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) load_start |-> upstream_chunks > chunk);

  // Places are reserved when a node is taken, so no queue ever overflows
  a_flight_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) flight_push |-> flight_ready);

  a_piece_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) piece_push |-> piece_ready);

  a_gvec_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) gvec_push |-> gvec_ready);

  a_scalar_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) scalar_push |-> scalar_ready);

  // Waiting reads hold still
  a_piece_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) piece_want && !piece_accept |=> piece_want && $stable(
      piece_addr
  ));

  a_gvec_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) gvec_valid && !gvec_accept |=> gvec_valid && $stable(
      {gvec_addr, gvec_half}
  ));

endmodule

bind pgn_scatter_loader pgn_scatter_loader_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .load_start(load_start),
    .chunk(chunk),
    .upstream_chunks(upstream_chunks),
    .flight_push(accept),
    .flight_ready(flight_ready),
    .piece_push(piece_rsp_valid),
    .piece_ready(piece_ready),
    .gvec_push(gvec_rd.rsp_valid),
    .gvec_ready(gvec_ready),
    .scalar_push(scalar_line[1]),
    .scalar_ready(scalar_ready),
    .piece_want(piece_want),
    .piece_accept(piece_accept),
    .piece_addr(piece_addr),
    .gvec_valid(gvec_rd.req_valid),
    .gvec_accept(gvec_rd.req_ready),
    .gvec_addr(gvec_rd.req_addr),
    .gvec_half(gvec_rd.req_half)
);

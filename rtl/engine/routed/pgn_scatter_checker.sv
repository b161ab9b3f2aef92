// Scatter unit checker

module pgn_scatter_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter int unsigned PENDING_W = 3
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     slot_start,
    input logic                                                     round,
    input logic [            1:0][PENDING_W-1:0]                    pending,
    input logic [   NUM_MPUS-1:0][          1:0][OUTSTANDING_W-1:0] outstanding,
    input logic                                                     pair_arrives,
    input logic                                                     piece_arrives,
    input logic                                                     load_piece_arrives,
    input logic                                                     scalar_arrives,
    input logic                                                     edge_arrives,
    input logic                                                     row_rsp_valid,
    input logic                                                     piece_rsp_valid,
    input logic                                                     edge_rsp_valid,
    input logic                                                     scalar_valid,
    input logic                                                     scalar_push,
    input logic                                                     scalar_ready,
    input logic                                                     buffer_push,
    input logic                                                     buffer_ready,
    input logic                                                     join_valid,
    input logic                                                     join_piece,
    input logic                                                     join_ready,
    input logic                                                     owner_ready,
    input logic                                                     src_read,
    input logic                                                     dst_read,
    input logic [CHUNK_IDX_W-1:0]                                   src_chunk,
    input logic [CHUNK_IDX_W-1:0]                                   dst_chunk,
    input logic                                                     piece_valid,
    input logic                                                     piece_ready,
    input logic [FEAT_ADDR_W-1:0]                                   piece_addr,
    input logic [            1:0]                                   piece_half
);

  logic round_idle;

  always_comb begin
    round_idle = (pending[round] == '0);
    for (int unit = 0; unit < NUM_MPUS; unit++) begin
      if (outstanding[unit][round] != '0) round_idle = 1'b0;
    end
  end

  // The routing tables and the feature memory answer after the same fixed latency
  if (ROUTE_LATENCY != FBUF_LATENCY) begin : g_latency
    $error("pgn_scatter expects ROUTE_LATENCY = FBUF_LATENCY");
  end

  // Round r + 2 reuses round r's edge piece register only after every MPU retired round r
  a_round_retired :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) slot_start |-> round_idle);

  // Every request's data returns when the scatter expects it, and each piece finds its pair
  a_row_returns :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pair_arrives |-> row_rsp_valid);

  a_source_returns :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    piece_arrives || load_piece_arrives |-> piece_rsp_valid);

  a_piece_has_pair :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    piece_arrives |-> join_valid && join_piece);

  a_join_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pair_arrives |-> join_ready);

  a_owner_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) piece_valid && piece_ready |-> owner_ready);

  a_one_piece :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(piece_arrives && load_piece_arrives));

  a_edge_returns :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) edge_arrives |-> edge_rsp_valid);

  a_scalar_first :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) scalar_arrives |-> scalar_valid);

  a_scalar_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) scalar_push |-> scalar_ready);

  a_buffer_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) buffer_push |-> buffer_ready);

  // The two scalar reads never meet in one chunk RAM
  a_scalar_rams :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    src_read && dst_read |-> src_chunk != dst_chunk);

  // A waiting feature memory read holds still
  a_piece_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    piece_valid && !piece_ready |=> piece_valid && $stable(
      {piece_addr, piece_half}
  ));

endmodule

bind pgn_scatter pgn_scatter_checker #(
    .PENDING_W(PendingWidth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_start(slot_start),
    .round(round),
    .pending(pending),
    .outstanding(outstanding),
    .pair_arrives(walk_arrive.valid),
    .piece_arrives(walk_piece_arrive),
    .load_piece_arrives(load_piece_arrive),
    .scalar_arrives(ssc_pop),
    .edge_arrives(edge_line[FBUF_LATENCY-1][2] && !edge_line[FBUF_LATENCY-1][1]),
    .row_rsp_valid(route.row_rsp_valid),
    .piece_rsp_valid(piece_rd.rsp_valid),
    .edge_rsp_valid(route.piece_rsp_valid),
    .scalar_valid(ssc_valid),
    .scalar_push(ssc_line[FBUF_LATENCY-1]),
    .scalar_ready(ssc_ready),
    .buffer_push(buffer_push),
    .join_valid(join_current_valid),
    .join_piece(join_current.piece),
    .join_ready(join_ready),
    .owner_ready(owner_ready),
    .buffer_ready(buffer_ready),
    .src_read(src_scalar_read),
    .dst_read(dst_scalar_read),
    .src_chunk(src_scalar_chunk),
    .dst_chunk(dst_scalar_chunk),
    .piece_valid(piece_rd.req_valid),
    .piece_ready(piece_rd.req_ready),
    .piece_addr(piece_rd.req_addr),
    .piece_half(piece_rd.req_half)
);

// Scatter unit checker

module pgn_scatter_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter int unsigned MPUS      = NUM_MPUS,
    parameter int unsigned PENDING_W = 3,
    parameter int unsigned COUNT_W   = 4,
    parameter int unsigned DEPTH     = 12
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                                                        slot_start,
    input logic [EDGE_ROUND_W-1:0]                                     round,
    input logic [ EDGE_ROUNDS-1:0][  PENDING_W-1:0]                    pending,
    input logic [        MPUS-1:0][EDGE_ROUNDS-1:0][OUTSTANDING_W-1:0] outstanding,
    input logic [     COUNT_W-1:0]                                     reserved,
    input logic                                                        pair_arrives,
    input logic                                                        edge_arrives,
    input logic                                                        row_rsp_valid,
    input logic                                                        edge_rsp_valid,
    input logic                                                        buffer_push,
    input logic                                                        buffer_ready,
    input logic                                                        half_push,
    input logic                                                        half_ready,
    input logic                                                        piece_rsp,
    input logic                                                        half_valid,
    input logic                                                        source_ready,
    input logic                                                        src_read,
    input logic                                                        dst_read,
    input logic [ CHUNK_IDX_W-1:0]                                     src_chunk,
    input logic [ CHUNK_IDX_W-1:0]                                     dst_chunk,
    input logic                                                        piece_valid,
    input logic                                                        piece_ready,
    input logic [ FEAT_ADDR_W-1:0]                                     piece_addr,
    input logic [             1:0]                                     piece_half,
    input logic                                                        dst_valid,
    input logic                                                        dst_ready,
    input logic [ FEAT_ADDR_W-1:0]                                     dst_addr,
    input logic [             1:0]                                     dst_half
);

  logic round_idle;

  always_comb begin
    round_idle = (pending[round] == '0);
    for (int unit = 0; unit < MPUS; unit++) begin
      if (outstanding[unit][round] != '0) round_idle = 1'b0;
    end
  end

  // The routing tables and the scalar table answer after the same fixed latency
  if (ROUTE_LATENCY != 2) begin : g_latency
    $error("pgn_scatter expects ROUTE_LATENCY = 2, the scalar table's latency");
  end

  // Round r + 4 reuses round r's edge piece register only after every MPU retired round r
  a_round_retired :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) slot_start |-> round_idle);

  // Places are reserved before each request, so no queue ever overflows
  a_reserved :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) reserved <= COUNT_W'(DEPTH));

  a_row_returns :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pair_arrives |-> row_rsp_valid);

  a_edge_returns :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) edge_arrives |-> edge_rsp_valid);

  a_buffer_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) buffer_push |-> buffer_ready);

  a_half_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) half_push |-> half_ready);

  // Every source piece that returns was asked for, and finds room
  a_piece_asked :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) piece_rsp |-> half_valid);

  a_piece_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) piece_rsp |-> source_ready);

  // The two scalar reads never meet in one chunk RAM
  a_scalar_rams :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) src_read && dst_read |-> src_chunk != dst_chunk);

  // Waiting feature memory reads hold still
  a_piece_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) piece_valid && !piece_ready |=> piece_valid && $stable(
      {piece_addr, piece_half}
  ));

  a_dst_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) dst_valid && !dst_ready |=> dst_valid && $stable(
      {dst_addr, dst_half}
  ));

endmodule

bind pgn_scatter pgn_scatter_checker #(
    .MPUS(MPUS),
    .PENDING_W(PendingWidth),
    .COUNT_W(CountWidth),
    .DEPTH(Depth)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_start(slot_start),
    .round(round),
    .pending(pending),
    .outstanding(outstanding),
    .reserved(reserved),
    .pair_arrives(walk_arrive.valid && !walk_arrive.marker),
    .edge_arrives(edge_line[ROUTE_LATENCY-1][EDGE_ROUND_W+1] &&
                  !edge_line[ROUTE_LATENCY-1][EDGE_ROUND_W]),
    .row_rsp_valid(route.row_rsp_valid),
    .edge_rsp_valid(route.piece_rsp_valid),
    .buffer_push(buffer_push),
    .buffer_ready(buffer_ready),
    .half_push(piece_accept),
    .half_ready(half_ready),
    .piece_rsp(piece_rsp_valid),
    .half_valid(half_valid),
    .source_ready(source_ready),
    .src_read(src_scalar_read),
    .dst_read(dst_scalar_read),
    .src_chunk(src_scalar_chunk),
    .dst_chunk(dst_scalar_chunk),
    .piece_valid(piece_rd.req_valid),
    .piece_ready(piece_rd.req_ready),
    .piece_addr(piece_rd.req_addr),
    .piece_half(piece_rd.req_half),
    .dst_valid(dst_rd.req_valid),
    .dst_ready(dst_rd.req_ready),
    .dst_addr(dst_rd.req_addr),
    .dst_half(dst_rd.req_half)
);

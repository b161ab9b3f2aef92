// Scalar table checker

module pgn_scalar_table_checker
  import pgn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   queued_valid,
    input logic                   queued_pop,
    input logic [CHUNK_IDX_W-1:0] queued_chunk,
    input logic                   init_valid,
    input logic                   src_read,
    input logic [CHUNK_IDX_W-1:0] src_chunk,
    input logic                   dst_read,
    input logic [CHUNK_IDX_W-1:0] dst_chunk
);

  // A queued write goes in whenever no initial word and no read needs its chunk's RAM
  a_write_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_valid && !init_valid && !(src_read && (src_chunk == queued_chunk)) &&
      !(dst_read && (dst_chunk == queued_chunk)) |-> queued_pop);

  // A write never takes a RAM that a read uses in the same cycle
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_pop |-> !init_valid && !(src_read && (src_chunk == queued_chunk)) &&
      !(dst_read && (dst_chunk == queued_chunk)));

endmodule

bind pgn_scalar_table pgn_scalar_table_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .queued_valid(queued_valid),
    .queued_pop(queued_pop),
    .queued_chunk(queued.chunk),
    .init_valid(init_valid),
    .src_read(src_read),
    .src_chunk(src_chunk),
    .dst_read(dst_read),
    .dst_chunk(dst_chunk)
);

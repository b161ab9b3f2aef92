// GEMM unit checker

module pgn_gemm_checker
  import pgn_pkg::*;
#(
    parameter int unsigned GROUP_COUNT_W = CHUNK_IDX_W + 1
) (
    input logic                     clk,
    input logic                     rst_n,
    // Pass control
    input logic                     start,
    input logic                     busy,
    input logic                     done,
    input logic [GROUP_COUNT_W-1:0] chunks_done,
    input logic [GROUP_COUNT_W-1:0] groups,
    // Feature reads
    input logic                     in_req_valid,
    input logic                     in_req_ready,
    input logic [  FEAT_ADDR_W-1:0] in_req_addr,
    input logic [              1:0] in_req_half,
    input logic                     loading,
    input logic                     in_rsp_valid,
    input logic                     in_rsp_expected,
    // Graph vector reads
    input logic                     gvec_req_valid,
    input logic                     gvec_req_ready,
    input logic [  FEAT_ADDR_W-1:0] gvec_req_addr,
    input logic                     gvec_rsp_valid,
    input logic                     preloading,
    // Chunk writes
    input logic                     out_req_valid,
    input logic                     out_req_ready,
    input logic                     gvec_out_req_valid,
    input logic                     gvec_out_req_ready,
    input logic [  FEAT_ADDR_W-1:0] out_req_addr,
    input logic [              1:0] out_req_half,
    input logic [       WORD_W-1:0] out_req_wdata,
    // Accumulators
    input logic                     acc_valid,
    input logic [       NODE_W-1:0] acc_index,
    input logic                     pooling,
    input logic [ NODE_COUNT_W-1:0] nodes,
    // Accumulating pass
    input logic                     acc_pass,
    input logic [              5:0] shift,
    input logic                     gvec_output,
    // Output queue
    input logic                     push,
    input logic                     push_ready
);

  // Pass control
  a_control_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown({start, busy, done}));

  a_start_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) start |-> !busy);

  a_done_single :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) done |=> !done);

  a_done_ends_pass :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) done |-> !busy && $past(busy));

  a_chunks_monotonic :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !start |=> chunks_done >= $past(
      chunks_done
  ));

  a_chunks_in_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) busy |-> chunks_done <= groups);

  a_done_all_chunks :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) done |-> chunks_done == groups);

  // Feature reads
  a_in_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {in_req_valid, in_rsp_valid}
  ));

  a_in_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) in_req_valid && !in_req_ready |=> in_req_valid && $stable(
      in_req_addr
  ));

  a_in_held_half :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) in_req_valid && !in_req_ready |=> $stable(
      in_req_half
  ));

  // An old value is read from its own half, and every other read takes the whole word
  a_in_half :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) in_req_valid |-> (loading ? $onehot(
      in_req_half
  ) : (in_req_half == 2'b11)));

  a_in_response_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_rsp_valid |-> in_rsp_expected);

  // Graph vector reads
  a_gvec_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {gvec_req_valid, gvec_rsp_valid}
  ));

  a_gvec_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) gvec_req_valid && !gvec_req_ready |=> gvec_req_valid && $stable(
      gvec_req_addr
  ));

  a_gvec_response_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) gvec_rsp_valid |-> preloading);

  // Chunk writes
  a_out_known :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !$isunknown(
      {out_req_valid, gvec_out_req_valid}
  ));

  a_out_one_port :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !(out_req_valid && gvec_out_req_valid));

  a_out_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_req_valid && !out_req_ready |=> out_req_valid && $stable(
      {out_req_addr, out_req_half, out_req_wdata}
  ));

  a_gvec_out_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) gvec_out_req_valid && !gvec_out_req_ready |=> gvec_out_req_valid && $stable(
      {out_req_addr, out_req_half, out_req_wdata}
  ));

  a_out_one_half :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) out_req_valid || gvec_out_req_valid |-> $onehot(
      out_req_half
  ));

  // Accumulator index
  a_acc_index_in_range :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) acc_valid |->
      (pooling ? (acc_index < NODE_W'(GRAPHS_PER_WAVE)) : (NODE_COUNT_W'(acc_index) < nodes)));

  // Accumulating passes fit the accumulator and write the feature memory
  a_acc_pass_legal :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) busy && acc_pass |-> (shift <= 6'(GEMM_ACC_MAX_SHIFT)) && !gvec_output);

  // Output queue never refuses, since every emitting row holds a credit
  a_push_accepted :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) push |-> push_ready);

endmodule

bind pgn_gemm pgn_gemm_checker #(
    .GROUP_COUNT_W(GroupCountW)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .start             (start),
    .busy              (busy),
    .done              (done),
    .chunks_done       (groups_written),
    .groups            (groups),
    .in_req_valid      (in_req_valid),
    .in_req_ready      (in_req_ready),
    .in_req_addr       (in_req_addr),
    .in_req_half       (in_req_half),
    .loading           (loading),
    .in_rsp_valid      (in_rsp_valid),
    .in_rsp_expected   (in_rsp_expected),
    .gvec_req_valid    (gvec_req_valid),
    .gvec_req_ready    (gvec_req_ready),
    .gvec_req_addr     (gvec_req_addr),
    .gvec_rsp_valid    (gvec_rsp_valid),
    .preloading        (preloading),
    .out_req_valid     (out_req_valid),
    .out_req_ready     (out_req_ready),
    .gvec_out_req_valid(gvec_out_req_valid),
    .gvec_out_req_ready(gvec_out_req_ready),
    .out_req_addr      (out_req_addr),
    .out_req_half      (out_req_half),
    .out_req_wdata     (out_req_wdata),
    .acc_valid         (acc_valid),
    .acc_index         (acc_index),
    .pooling           (pooling),
    .nodes             (pass_nodes),
    .acc_pass          (pass_acc),
    .shift             (pass_shift),
    .gvec_output       ((pass_pool != POOL_NONE) || pass_gvec),
    .push              (push),
    .push_ready        (push_ready)
);

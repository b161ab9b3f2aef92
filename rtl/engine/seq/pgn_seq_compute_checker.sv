// Pass sequencing checker

module pgn_seq_compute_checker
  import pgn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 req_valid,
    input logic                 grant,
    input logic [  LAYER_W-1:0] req_layer,
    input logic                 req_prog_slot,
    input logic                 waiting,
    input logic                 layer_done,
    input logic                 layer_granted,
    input logic                 gemm_start,
    input logic                 gemm_busy,
    input logic                 gemm_done,
    input logic                 gemm_run,
    input logic                 gemm_early,
    input logic                 gemm_finished,
    input logic                 gemm_ahead,
    input logic                 early_start,
    input logic                 early_finished,
    input logic [CHUNK_IDX_W:0] gemm_upstream,
    input logic                 early_route,
    input logic                 route_start,
    input logic                 route_busy,
    input logic                 route_done,
    input logic                 route_run,
    input logic                 route_finished,
    input logic [          1:0] fetching,
    input logic                 slot_fetch_start,
    input logic                 slot_fetch_done,
    input logic                 leaving
);

  // A barrier request stays up, unchanged, until its grant or the wave's withdrawal
  a_barrier_held :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) req_valid && !grant |=> leaving || (req_valid && $stable(
      req_layer
  ) && $stable(
      req_prog_slot
  )));

  a_waiting_is_request :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) waiting |-> req_valid && !grant);

  a_layer_done_granted :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) layer_done |-> layer_granted);

  a_grant_requested :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) grant |-> req_valid || leaving);

  // A unit starts only when idle and reports done only for the pass it runs
  a_gemm_start_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) gemm_start |-> !gemm_busy);

  a_route_start_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) route_start |-> !route_busy);

  a_gemm_done_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) gemm_done |-> (gemm_ahead ?
      !early_finished : ((gemm_run || gemm_early) && !gemm_finished)));

  // An early GEMM starts only once the running pass's own GEMM is done, and emits nothing
  // while the pass before still runs its route stage
  a_early_start_alone :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) early_start |-> gemm_start &&
      (!gemm_run || gemm_finished));

  a_early_emit_waits :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) gemm_ahead && route_run && !route_finished &&
      !route_done |-> (gemm_upstream < (CHUNK_IDX_W + 1)'(MAX_CHUNKS)));

  // An early GEMM whose pass has an update emits nothing before that pass's route stage
  // has started, whose start clears the staging buffer's counts
  a_early_emit_waits_route :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) early_route |->
      (gemm_upstream < (CHUNK_IDX_W + 1)'(MAX_CHUNKS)));

  a_route_done_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) route_done |-> route_run && !route_finished);

  // One slot fetch at a time, each completed once
  a_one_fetch :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) fetching != 2'b11);

  a_fetch_when_idle :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) slot_fetch_start |-> fetching == 2'b00);

  a_fetch_done_expected :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) slot_fetch_done |-> fetching != 2'b00);

endmodule

bind pgn_seq_compute pgn_seq_compute_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(barrier.req_valid),
    .grant(barrier.grant),
    .req_layer(barrier.req_layer),
    .req_prog_slot(barrier.req_prog_slot),
    .waiting(barrier.waiting),
    .layer_done(barrier.layer_done),
    .layer_granted(layer_granted),
    .gemm_start(gemm_ctrl.start),
    .gemm_busy(gemm_ctrl.busy),
    .gemm_done(gemm_ctrl.done),
    .gemm_run(gemm_run),
    .gemm_early(gemm_early),
    .gemm_finished(gemm_finished),
    .gemm_ahead(ahead == AHEAD_GEMM),
    .early_start(ahead == AHEAD_START),
    .early_finished(early_finished),
    .gemm_upstream(gemm_ctrl.upstream_chunks),
    .early_route(early_route),
    .route_start(route_ctrl.start),
    .route_busy(route_ctrl.busy),
    .route_done(route_ctrl.done),
    .route_run(route_run),
    .route_finished(route_finished),
    .fetching({slot_state[1] == SLOT_FETCH, slot_state[0] == SLOT_FETCH}),
    .slot_fetch_start(slot_fetch_start),
    .slot_fetch_done(slot_fetch_done),
    .leaving((state == COMPUTE_LEAVE) || ((state == COMPUTE_BARRIER) && dead[current]))
);

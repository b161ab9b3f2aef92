// Record writer checker

module pgn_cmd_record_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          write_valid,
    input logic                          write_ready,
    input logic [ BEAT_ADDR_W-1:0]       write_addr,
    input logic [   MEM_TAG_W-1:0]       write_tag,
    input logic                          write_done,
    input logic [ WRITE_TAG_W-1:0]       done_index,
    input logic [  WRITE_TAGS-1:0]       tag_free,
    input logic                          done_completion,
    input logic [       CTX_W-1:0]       done_ctx,
    input logic [JOB_CONTEXTS-1:0]       context_valid,
    input logic [JOB_CONTEXTS-1:0][ 5:0] context_outstanding,
    input logic [JOB_CONTEXTS-1:0][31:0] context_remaining,
    input logic                          stage_take,
    input logic [       CTX_W-1:0]       stage_ctx,
    input logic                          job_push,
    input logic                          context_available,
    input logic                          cq_push
);

  a_write_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_valid && !write_ready |=> write_valid && $stable(
      write_addr
  ) && $stable(
      write_tag
  ));

  // Every response matches a write in flight
  a_done_in_flight :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_done |-> !tag_free[done_index]);

  a_ack_outstanding :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_done && !done_completion |-> context_outstanding[done_ctx] != '0);

  // A record belongs to a job that is waiting for it
  a_record_expected :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) stage_take |-> context_valid[stage_ctx] && (context_remaining[stage_ctx] != '0));

  // The fetch pushes only into a free context
  a_push_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) job_push |-> context_available);

  a_push_pulse :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) cq_push |=> !cq_push);

endmodule

bind pgn_cmd_record pgn_cmd_record_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_addr(write_addr),
    .write_tag(write_tag),
    .write_done(write_done),
    .done_index(done_index),
    .tag_free(tag_free),
    .done_completion(done_entry.completion),
    .done_ctx(done_entry.ctx),
    .context_valid(context_valid),
    .context_outstanding(context_outstanding),
    .context_remaining(context_remaining),
    .stage_take(stage_take),
    .stage_ctx(stage_record.ctx),
    .job_push(job_push),
    .context_available(context_available),
    .cq_push(cq_push)
);

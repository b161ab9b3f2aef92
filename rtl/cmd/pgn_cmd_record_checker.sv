// Record writer checker

module pgn_cmd_record_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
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
    input logic                          cq_push,

    // Record counts and failed jobs
    input job_entry_t                                 job_entry,
    input logic        [        CTX_W-1:0]            context_tail,
    input logic                                       write_completion,
    input logic        [        CTX_W-1:0]            write_ctx,
    input logic        [             31:0]            write_graph,
    input logic        [      ENGINES-1:0]            done_valid,
    input graph_done_t [      ENGINES-1:0]            done,
    input logic        [PROGRAM_SLOTS-1:0][CTX_W-1:0] slot_context,
    input logic        [ JOB_CONTEXTS-1:0]            context_weight_failed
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

  // An engine reports WEIGHT_BUS only for a job whose image failed
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    a_weight_bus_failed :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) done_valid[engine] && done[engine].code ==
        ERR_WEIGHT_BUS |-> context_weight_failed[slot_context[done[engine].prog_slot]]);
  end

  // Status records written for each job context, and the graphs they name
  int unsigned graph_count[JOB_CONTEXTS];
  int unsigned written    [JOB_CONTEXTS];
  bit          recorded   [JOB_CONTEXTS] [int unsigned];
  logic        write_take;
  logic        record_new;
  logic        count_met;

  assign write_take = write_valid && write_ready;

  always_comb begin
    record_new = (write_graph < graph_count[write_ctx]) && !recorded[write_ctx].exists(write_graph);
    count_met = (written[write_ctx] == graph_count[write_ctx]);
  end

  // Step the counts with blocking assignments, because a context can complete and be
  // pushed again in one cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin
        graph_count[ctx] = 0;
        written[ctx]     = 0;
        recorded[ctx].delete();
      end
    end else begin
      if (write_take && !write_completion) begin
        recorded[write_ctx][write_graph] = 1'b1;
        written[write_ctx]++;
      end
      if (job_push) begin
        graph_count[context_tail] = job_entry.accepted ? job_entry.graph_count : 0;
        written[context_tail] = 0;
        recorded[context_tail].delete();
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // At most one record for each graph of a job, and the completion entry only once the
  // job has one for every graph
  a_record_once :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_take && !write_completion |-> record_new);

  a_completion_count :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_take && write_completion |-> count_met);

endmodule

bind pgn_cmd_record pgn_cmd_record_checker #(
    .ENGINES(ENGINES)
) u_checker (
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
    .cq_push(cq_push),
    .job_entry(job_entry),
    .context_tail(context_tail),
    .write_completion(tag_table[write_tag[WRITE_TAG_W-1:0]].completion),
    .write_ctx(tag_table[write_tag[WRITE_TAG_W-1:0]].ctx),
    .write_graph(tag_table[write_tag[WRITE_TAG_W-1:0]].graph_index),
    .done_valid(done_valid),
    .done(done),
    .slot_context(slot_context),
    .context_weight_failed(context_weight_failed)
);

// Dispatch to record checker

module pgn_cmd_dispatch_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_push,
    input job_entry_t                job_entry,
    input logic        [  CTX_W-1:0] context_next,
    input logic        [ENGINES-1:0] wave_valid,
    input wave_t                     wave,
    input logic                      front_valid,
    input logic                      front_ready,
    input record_t                   front_record,
    input logic        [ENGINES-1:0] done_valid,
    input logic        [ENGINES-1:0] done_ready,
    input graph_done_t [ENGINES-1:0] done,
    input logic                      cq_push
);

  typedef logic [CTX_W+31:0] key_t;

  // Graphs of each live job that were dispatched, graphs whose record was taken, and the
  // counts of dispatched graphs and of their records by context
  logic                                       dispatched     [       key_t];
  logic                                       recorded       [       key_t];
  int unsigned                                dispatch_count [JOB_CONTEXTS];
  int unsigned                                answer_count   [JOB_CONTEXTS];
  logic        [PROGRAM_SLOTS-1:0][CTX_W-1:0] slot_job;
  logic        [        CTX_W-1:0]            head;
  logic                                       dispatch_fresh;
  logic                                       record_fresh;
  logic                                       head_recorded;

  function automatic key_t key(input logic [CTX_W-1:0] ctx, input logic [31:0] index);
    return {ctx, index};
  endfunction

  // Graphs of this cycle's dispatch and records
  key_t [ENGINES-1:0][GRAPHS_PER_WAVE-1:0] wave_key;
  key_t [ENGINES-1:0]                      done_key;
  key_t                                    front_key;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_key
    for (genvar place = 0; place < GRAPHS_PER_WAVE; place++) begin : g_place
      assign wave_key[engine][place] = key(
          slot_job[wave.prog_slot], wave.graphs[place].graph_index
      );
    end
    assign done_key[engine] = key(slot_job[done[engine].prog_slot], done[engine].graph_index);
  end

  assign front_key = key(front_record.ctx, front_record.graph_index);

  // Check them against the model
  always_comb begin
    dispatch_fresh = 1'b1;
    record_fresh   = 1'b1;
    for (int engine = 0; engine < ENGINES; engine++) begin
      for (int place = 0; place < GRAPHS_PER_WAVE; place++) begin
        if (wave_valid[engine] && wave.graph_valid[place] && (dispatched.exists(
                wave_key[engine][place]
            ) || recorded.exists(
                wave_key[engine][place]
            ))) begin
          dispatch_fresh = 1'b0;
        end
      end
      if (done_valid[engine] && done_ready[engine] && (recorded.exists(
              done_key[engine]
          ) || !dispatched.exists(
              done_key[engine]
          ))) begin
        record_fresh = 1'b0;
      end
    end
    if (front_valid && front_ready && (recorded.exists(
            front_key
        ) || dispatched.exists(
            front_key
        ))) begin
      record_fresh = 1'b0;
    end
  end

  assign head_recorded = (answer_count[head] == dispatch_count[head]);

  // Step the model with blocking assignments, because a job can complete and its context
  // be taken again in one cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      dispatched.delete();
      recorded.delete();
      slot_job = '0;
      head     = '0;
      for (int ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin
        dispatch_count[ctx] = 0;
        answer_count[ctx]   = 0;
      end
    end else begin
      for (int engine = 0; engine < ENGINES; engine++) begin
        for (int place = 0; place < GRAPHS_PER_WAVE; place++) begin
          if (wave_valid[engine] && wave.graph_valid[place]) begin
            dispatched[wave_key[engine][place]] = 1'b1;
            dispatch_count[slot_job[wave.prog_slot]]++;
          end
        end
        if (done_valid[engine] && done_ready[engine]) begin
          recorded[done_key[engine]] = 1'b1;
          answer_count[slot_job[done[engine].prog_slot]]++;
        end
      end
      if (front_valid && front_ready) begin
        recorded[front_key] = 1'b1;
      end

      // Forget a completed job's graphs
      if (cq_push) begin
        foreach (dispatched[graph]) begin
          if (graph[CTX_W+31-:CTX_W] == head) begin
            dispatched.delete(graph);
          end
        end
        foreach (recorded[graph]) begin
          if (graph[CTX_W+31-:CTX_W] == head) begin
            recorded.delete(graph);
          end
        end
        dispatch_count[head] = 0;
        answer_count[head]   = 0;
        head++;
      end

      if (job_push && job_entry.accepted) begin
        slot_job[job_entry.prog_slot] = context_next;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // A graph is dispatched once and never recorded by the front end, an engine's record
  // is for a dispatched graph, no graph has two records, and a job completes only after
  // every graph it dispatched has its record
  a_dispatch_once :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) dispatch_fresh);

  a_record_once :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) record_fresh);

  a_dispatched_recorded :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) cq_push |-> head_recorded);

endmodule

bind pgn_cmd_proc pgn_cmd_dispatch_checker #(
    .ENGINES(ENGINES)
) u_dispatch_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_push(job_push),
    .job_entry(job_entry),
    .context_next(context_next),
    .wave_valid(wave_valid),
    .wave(wave),
    .front_valid(front_record_valid),
    .front_ready(front_record_ready),
    .front_record(front_record),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done(done),
    .cq_push(host.cq_push)
);

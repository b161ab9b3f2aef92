// Status record count checker

module pgn_cmd_record_proof_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter  int unsigned ENGINES   = NUM_ENGINES,
    localparam int unsigned PositionW = $clog2(BEAT_BYTES / STATUS_BYTES)
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          job_push,
    input job_entry_t                    job_entry,
    input logic                          front_valid,
    input logic                          front_ready,
    input record_t                       front_record,
    input logic        [    ENGINES-1:0] done_valid,
    input logic        [    ENGINES-1:0] done_ready,
    input graph_done_t [    ENGINES-1:0] done,
    input logic                          write_valid,
    input logic                          write_ready,
    input logic        [BEAT_ADDR_W-1:0] write_addr,
    input logic        [WRITE_TAG_W-1:0] write_tag,
    input logic                          write_completion,
    input logic        [      CTX_W-1:0] write_ctx,
    input logic                          write_done,
    input logic        [WRITE_TAG_W-1:0] write_done_tag,
    input logic                          cq_push
);

  typedef logic [BEAT_ADDR_W-1:0] addr_t;

  // Jobs by context: status base, records expected, taken, written and answered, and
  // the status addresses still to be written
  logic        [ JOB_CONTEXTS-1:0]            live;
  addr_t                                      base          [JOB_CONTEXTS];
  int unsigned                                count         [JOB_CONTEXTS];
  int unsigned                                taken         [JOB_CONTEXTS];
  int unsigned                                written       [JOB_CONTEXTS];
  int unsigned                                answered      [JOB_CONTEXTS];
  int unsigned                                expected      [JOB_CONTEXTS] [addr_t];
  logic        [        CTX_W-1:0]            tail;
  logic        [        CTX_W-1:0]            head;
  logic        [PROGRAM_SLOTS-1:0][CTX_W-1:0] slot_job;
  logic        [   WRITE_TAGS-1:0]            tag_status;
  logic        [        CTX_W-1:0]            tag_ctx       [  WRITE_TAGS];
  logic                                       write_known;
  logic                                       head_complete;
  logic                                       record_taken;
  logic        [        CTX_W-1:0]            record_ctx;
  logic        [             31:0]            record_index;
  addr_t                                      record_addr;

  // A job is complete once every record it expects is written and answered
  assign head_complete = live[head] && (taken[head] == count[head]) &&
      (written[head] == count[head]) && (answered[head] == count[head]);

  always_comb begin
    if (write_completion) begin
      write_known = head_complete && (write_ctx == head);
    end else begin
      write_known = live[write_ctx] && expected[write_ctx].exists(write_addr) &&
          (expected[write_ctx][write_addr] != 0);
    end
  end

  // Step the model with blocking assignments, because a record can be taken and written
  // for the same address in one cycle
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      live       = '0;
      tail       = '0;
      head       = '0;
      slot_job   = '0;
      tag_status = '0;
      for (int ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin
        expected[ctx].delete();
      end
    end else begin
      // Responses
      if (write_done && tag_status[write_done_tag]) begin
        answered[tag_ctx[write_done_tag]]++;
        tag_status[write_done_tag] = 1'b0;
      end

      // Writes
      if (write_valid && write_ready && !write_completion && write_known) begin
        expected[write_ctx][write_addr]--;
        written[write_ctx]++;
        tag_status[write_tag] = 1'b1;
        tag_ctx[write_tag]    = write_ctx;
      end

      // Records, from the front end and the engines
      for (int source = 0; source <= ENGINES; source++) begin
        record_taken = 1'b0;
        if (source == 0) begin
          record_taken = front_valid && front_ready;
          record_ctx   = front_record.ctx;
          record_index = front_record.graph_index;
        end else begin
          record_taken = done_valid[source-1] && done_ready[source-1];
          record_ctx   = slot_job[done[source-1].prog_slot];
          record_index = done[source-1].graph_index;
        end
        if (record_taken) begin
          record_addr = base[record_ctx] + addr_t'(record_index[31:PositionW]);
          taken[record_ctx]++;
          if (expected[record_ctx].exists(record_addr)) begin
            expected[record_ctx][record_addr]++;
          end else begin
            expected[record_ctx][record_addr] = 1;
          end
        end
      end

      // Completions, in job order
      if (cq_push) begin
        live[head] = 1'b0;
        head++;
      end

      // Jobs
      if (job_push) begin
        live[tail]     = 1'b1;
        base[tail]     = job_entry.status_base;
        count[tail]    = job_entry.accepted ? int'(job_entry.graph_count) : 0;
        taken[tail]    = 0;
        written[tail]  = 0;
        answered[tail] = 0;
        expected[tail].delete();
        if (job_entry.accepted) begin
          slot_job[job_entry.prog_slot] = tail;
        end
        tail++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Each status write is one that a taken record still expects, and the completion
  // entry is written only once every record of its job is written and answered
  a_write_expected :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) write_valid && write_ready |-> write_known);

  a_completion_last :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) cq_push |-> head_complete);

endmodule

bind pgn_cmd_record pgn_cmd_record_proof_checker #(
    .ENGINES(ENGINES)
) u_proof_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_push(job_push),
    .job_entry(job_entry),
    .front_valid(front_valid),
    .front_ready(front_ready),
    .front_record(front_record),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done(done),
    .write_valid(write_valid),
    .write_ready(write_ready),
    .write_addr(write_addr),
    .write_tag(write_tag[WRITE_TAG_W-1:0]),
    .write_completion(tag_table[write_tag[WRITE_TAG_W-1:0]].completion),
    .write_ctx(tag_table[write_tag[WRITE_TAG_W-1:0]].ctx),
    .write_done(write_done),
    .write_done_tag(write_done_tag[WRITE_TAG_W-1:0]),
    .cq_push(cq_push)
);

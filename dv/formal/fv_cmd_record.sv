// Status record properties

module fv_cmd_record
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = 2,
    // Largest graph count of a job in the proof
    parameter int unsigned MAX_GRAPHS = 3,
    // Status bases and the ring lie below 2 ** BaseW beats, and graph indices below
    // 2 ** IndexW, of which the top bit marks the followed graph
    localparam int unsigned BaseW = 8,
    localparam int unsigned IndexW = 12
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_push,
    input logic                             job_accepted,
    input logic                             job_failed,
    input logic                             job_slot,
    input logic [          1:0]             job_graphs,
    input logic [    BaseW-1:0]             job_base_low,
    input logic                             weight_fail,
    input logic                             weight_fail_slot,
    input logic                             weight_done,
    input logic                             weight_done_slot,
    input logic                             front_valid,
    input logic [    CTX_W-1:0]             front_ctx,
    input logic [   IndexW-1:0]             front_index,
    input logic                             front_failed,
    input logic [  ENGINES-1:0]             done_valid,
    input logic [  ENGINES-1:0]             done_slot_in,
    input logic [  ENGINES-1:0][IndexW-1:0] done_index,
    input logic [  ENGINES-1:0]             done_failed,
    input logic [  ENGINES-1:0]             done_weight,
    input logic                             write_ready,
    input logic                             data_ready,
    input logic                             write_done,
    input logic [MEM_TAG_W-1:0]             write_done_tag,
    input logic [          1:0]             write_done_resp,
    input logic [    BaseW-1:0]             cq_base_low,
    input logic [         10:0]             cq_size_low,
    input logic [   IndexW-3:0]             cq_prod_low,
    input logic [   IndexW-3:0]             cq_cons_low,
    input logic                             errlog_ready
);

  localparam int unsigned PositionW = $clog2(BEAT_BYTES / STATUS_BYTES);
  // Beat address bit 9 marks the status record of the followed graph, and every other
  // write lies below it
  localparam int unsigned MarkBit = BaseW + 1;

  logic                            context_available;
  logic        [        CTX_W-1:0] context_next;
  logic                            busy;
  job_entry_t                      job_entry;
  record_t                         front_record;
  graph_done_t [      ENGINES-1:0] done;
  logic                            front_ready;
  logic        [      ENGINES-1:0] done_ready;
  logic                            done_taken;
  logic                            done_slot;
  logic                            write_valid;
  logic        [  BEAT_ADDR_W-1:0] write_addr;
  logic        [    MEM_TAG_W-1:0] write_tag;
  logic                            data_valid;
  logic        [       WORD_W-1:0] data;
  logic        [       STRB_W-1:0] data_strb;
  logic                            cq_push;
  logic                            job_event;
  logic                            graph_event;
  logic                            errlog_valid;
  errlog_t                         errlog;
  // Starts low in a proof, and the first reset sets it
  logic                            started = 1'b0;

  // Failed flags of the program slots, set by an image failure and cleared by the next job
  // of the slot. An engine may report WEIGHT_BUS for a slot whose flag is set.
  logic        [PROGRAM_SLOTS-1:0] slot_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_failed <= '0;
    end else begin
      if (weight_fail) begin
        slot_failed[weight_fail_slot] <= 1'b1;
      end
      if (job_push && job_accepted) begin
        slot_failed[job_slot] <= 1'b0;
      end
    end
  end

  // Widen the inputs with zeros, so the solver sees the unused upper bits as constants
  always_comb begin
    job_entry                = '0;
    job_entry.code           = job_failed ? ERR_NODE_COUNT : ERR_NONE;
    job_entry.status_base    = BEAT_ADDR_W'(job_base_low);
    job_entry.graph_count    = 32'(job_graphs);
    job_entry.accepted       = job_accepted;
    job_entry.prog_slot      = job_slot;
    front_record             = '0;
    front_record.ctx         = front_ctx;
    front_record.graph_index = 32'(front_index);
    front_record.code        = front_failed ? ERR_NODE_COUNT : ERR_NONE;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      done[engine]             = '0;
      done[engine].prog_slot   = done_slot_in[engine];
      done[engine].graph_index = 32'(done_index[engine]);
      done[engine].code        = done_failed[engine] ? ERR_NODE_COUNT : ERR_NONE;
      if (done_weight[engine] && slot_failed[done_slot_in[engine]]) begin
        done[engine].code = ERR_WEIGHT_BUS;
      end
    end
  end

  pgn_cmd_record #(
      .ENGINES(ENGINES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .context_available(context_available),
      .context_next(context_next),
      .job_push(job_push),
      .job_entry(job_entry),
      .weight_fail(weight_fail),
      .weight_fail_slot(weight_fail_slot),
      .weight_fail_detail('0),
      .weight_done(weight_done),
      .weight_done_slot(weight_done_slot),
      .busy(busy),
      .front_valid(front_valid),
      .front_ready(front_ready),
      .front_record(front_record),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .done_taken(done_taken),
      .done_slot(done_slot),
      .write_valid(write_valid),
      .write_ready(write_ready),
      .write_addr(write_addr),
      .write_tag(write_tag),
      .data_valid(data_valid),
      .data_ready(data_ready),
      .data(data),
      .data_strb(data_strb),
      .write_done(write_done),
      .write_done_tag(write_done_tag),
      .write_done_resp(axi_resp_e'(write_done_resp)),
      .cq_base(AXI_ADDR_W'({cq_base_low, 6'b0})),
      .cq_size(17'(cq_size_low)),
      .cq_prod(16'(cq_prod_low)),
      .cq_cons(16'(cq_cons_low)),
      .cq_push(cq_push),
      .job_event(job_event),
      .graph_event(graph_event),
      .errlog_valid(errlog_valid),
      .errlog_ready(errlog_ready),
      .errlog(errlog)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Jobs in the order the fetch pushes them, each with its status base and the records
  // still to come
  logic [ JOB_CONTEXTS-1:0]                  job_live;
  logic [ JOB_CONTEXTS-1:0][BEAT_ADDR_W-1:0] job_base;
  logic [ JOB_CONTEXTS-1:0][            1:0] job_left;
  logic [        CTX_W-1:0]                  job_tail;
  logic [        CTX_W-1:0]                  job_head;
  logic [PROGRAM_SLOTS-1:0][      CTX_W-1:0] slot_job;
  logic                                      marked;

  // The fetch pushes into a free context
  m_push_room :
  assume property (@(posedge clk) !job_push || context_available);

  // A record belongs to a live job that still waits for records, and only the one
  // followed graph has the top index bit
  logic [ENGINES:0]             offered;
  logic [ENGINES:0][ CTX_W-1:0] offered_ctx;
  logic [ENGINES:0][IndexW-1:0] offered_index;
  logic [ENGINES:0]             offered_mark;

  always_comb begin
    offered[0]       = front_valid;
    offered_ctx[0]   = front_ctx;
    offered_index[0] = front_index;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      offered[engine+1]       = done_valid[engine];
      offered_ctx[engine+1]   = slot_job[done_slot_in[engine]];
      offered_index[engine+1] = done_index[engine];
    end
    for (int unsigned source = 0; source <= ENGINES; source++) begin
      offered_mark[source] = offered[source] && offered_index[source][IndexW-1];
    end
  end

  for (genvar source = 0; source <= ENGINES; source++) begin : g_offer
    m_record_expected :
    assume property (@(posedge clk) !offered[source] ||
                     (job_live[offered_ctx[source]] && (job_left[offered_ctx[source]] != '0) &&
                      !offered_index[source][IndexW-2] &&
                      (!offered_mark[source] || !marked)));
  end

  m_mark_one :
  assume property (@(posedge clk) (offered_mark & (offered_mark - 1'b1)) == '0);

  logic [ENGINES:0] taken;

  assign taken = {done_ready & done_valid, front_ready && front_valid};

  // Each write tag is answered once, after its request
  logic [(1 << MEM_TAG_W)-1:0] tag_busy;
  logic                        write_take;

  assign write_take = write_valid && write_ready;

  m_done_in_flight :
  assume property (@(posedge clk) !write_done || tag_busy[write_done_tag]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_busy <= '0;
    end else begin
      if (write_done) begin
        tag_busy[write_done_tag] <= 1'b0;
      end
      if (write_take) begin
        tag_busy[write_tag] <= 1'b1;
      end
    end
  end

  // Track jobs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live <= '0;
      job_tail <= '0;
      job_head <= '0;
      slot_job <= '0;
    end else begin
      for (int unsigned source = 0; source <= ENGINES; source++) begin
        if (taken[source]) begin
          job_left[offered_ctx[source]] <= job_left[offered_ctx[source]] - 1'b1;
        end
      end
      if (cq_push) begin
        job_live[job_head] <= 1'b0;
        job_head <= job_head + 1'b1;
      end
      if (job_push) begin
        job_live[job_tail] <= 1'b1;
        job_base[job_tail] <= BEAT_ADDR_W'(job_base_low);
        job_left[job_tail] <= job_accepted ? job_graphs : '0;
        job_tail <= job_tail + 1'b1;
        if (job_accepted) begin
          slot_job[job_slot] <= job_tail;
        end
      end
    end
  end

  // The arbiter takes one record a cycle
  a_one_taken :
  assert property (@(posedge clk) !started || !rst_n || ((taken & (taken - 1'b1)) == '0));

  // Follow the marked record to its status write and the write's response
  logic [      CTX_W-1:0] marked_ctx;
  logic [BEAT_ADDR_W-1:0] marked_addr;
  logic [            1:0] marked_writes;
  logic [  MEM_TAG_W-1:0] marked_tag;
  logic                   marked_answered;
  logic                   marked_job_done;
  logic                   marked_write;
  logic [            2:0] quiet;

  assign marked_write = write_take && write_addr[MarkBit];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
    end else begin
      for (int unsigned source = 0; source <= ENGINES; source++) begin
        if (taken[source] && offered_mark[source]) begin
          marked <= 1'b1;
          marked_ctx <= offered_ctx[source];
          marked_addr     <= job_base[offered_ctx[source]] +
              BEAT_ADDR_W'(offered_index[source][IndexW-1:PositionW]);
          marked_writes <= '0;
          marked_answered <= 1'b0;
          marked_job_done <= 1'b0;
        end
      end
      if (marked) begin
        if (marked_write && (marked_writes != 2'd3)) begin
          marked_writes <= marked_writes + 1'b1;
          marked_tag    <= write_tag;
        end
        if (write_done && (marked_writes != '0) && (write_done_tag == marked_tag)) begin
          marked_answered <= 1'b1;
        end
        if (cq_push && (job_head == marked_ctx)) begin
          marked_job_done <= 1'b1;
        end
      end
    end
  end

  // Count the cycles with no record offered or staged and no write waiting or in flight
  always_ff @(posedge clk) begin
    if (!rst_n || (offered != '0) || write_valid || data_valid || u_dut.stage_valid ||
        u_dut.queue_valid || (tag_busy != '0)) begin
      quiet <= '0;
    end else if (quiet != '1) begin
      quiet <= quiet + 1'b1;
    end
  end

  // The marked record is written once, at its graph's place in its job's status area
  a_write_place :
  assert property (@(posedge clk) !started || !rst_n || !marked_write ||
                   (marked && (write_addr == marked_addr)));

  a_write_once :
  assert property (@(posedge clk) !started || !rst_n || !marked || (marked_writes <= 2'd1));

  a_write_given :
  assert property (@(posedge clk) !started || !rst_n || !marked || (quiet != '1) ||
                   (marked_writes == 2'd1));

  // The job's completion entry follows the record's response
  a_completion_after_record :
  assert property (@(posedge clk) !started || !rst_n || !marked || marked_job_done ||
                   !cq_push || (job_head != marked_ctx) || marked_answered);

  // Lemmas. The marked record sits in exactly one place until it is written: the stage,
  // the record queue or the request register. Each place holds the address the proof
  // expects, and nothing else carries the mark.
  localparam int unsigned RecordW = STATUS_BYTES * 8;
  localparam int unsigned EntryW = BEAT_ADDR_W + RecordW + PositionW + CTX_W + 64;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WriteTagW = $clog2(WRITE_TAGS);

  logic [  QueueDepth-1:0][EntryW-1:0] queue_words;
  logic [  QueueDepth-1:0]             queue_held;
  logic [  QueueDepth-1:0]             queue_marked;
  logic [             2:0]             queue_count;
  logic [             1:0]             queue_read;
  logic                                stage_marked;
  logic                                register_marked;
  logic [             2:0]             places;
  logic [             1:0]             complete_state;
  logic [JOB_CONTEXTS-1:0][       2:0] queued;
  logic [JOB_CONTEXTS-1:0][       2:0] flying;
  logic [JOB_CONTEXTS-1:0]             head_mask;
  logic [             1:0]             completing;

  assign queue_words     = u_dut.u_record_queue.g_flops.u_fifo.u_storage.words;
  assign queue_count     = 3'(u_dut.u_record_queue.g_flops.u_fifo.count);
  assign queue_read      = 2'(u_dut.u_record_queue.g_flops.u_fifo.read_pointer);
  assign stage_marked    = u_dut.stage_valid && u_dut.stage_record.graph_index[IndexW-1];
  assign register_marked = write_valid && write_addr[MarkBit];
  assign complete_state  = 2'(u_dut.complete_state);
  assign head_mask       = (complete_state == 2'd3) ? (JOB_CONTEXTS'(1) << job_head) : '0;

  always_comb begin
    places = 3'(stage_marked) + 3'(register_marked);
    queued = '0;
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      queue_held[slot]   = 3'(2'(slot - queue_read)) < queue_count;
      queue_marked[slot] = queue_held[slot] && queue_words[slot][EntryW-BEAT_ADDR_W+MarkBit];
      places += 3'(queue_marked[slot]);
      if (queue_held[slot]) begin
        queued[queue_words[slot][64+:CTX_W]] += 3'd1;
      end
    end
    flying = '0;
    completing = '0;
    for (int unsigned tag = 0; tag < WRITE_TAGS; tag++) begin
      if (!u_dut.tag_free[tag] && !u_dut.tag_table[tag].completion) begin
        flying[u_dut.tag_table[tag].ctx] += 3'd1;
      end
      if (!u_dut.tag_free[tag] && u_dut.tag_table[tag].completion) begin
        completing += 2'd1;
      end
    end
  end

  l_queue_pointers :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((queue_count <= 3'(QueueDepth)) &&
                    (2'(u_dut.u_record_queue.g_flops.u_fifo.write_pointer) ==
                     queue_read + 2'(queue_count))));

  l_marked_place :
  assert property (@(posedge clk) !started || !rst_n ||
                   (places + (marked ? 3'(marked_writes) : 3'd0) == 3'(marked)));

  l_marked_address :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((!stage_marked || (u_dut.record_write.addr == marked_addr)) &&
                    (!register_marked ||
                     ((write_addr == marked_addr) &&
                      !u_dut.tag_table[WriteTagW'(write_tag)].completion &&
                      (u_dut.tag_table[WriteTagW'(write_tag)].ctx == marked_ctx)))));

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_queue
    l_queue_address :
    assert property (@(posedge clk) !started || !rst_n || !queue_marked[slot] ||
                     ((queue_words[slot][EntryW-1-:BEAT_ADDR_W] == marked_addr) &&
                      (queue_words[slot][64+:CTX_W] == marked_ctx)));
  end

  // The stage holds a narrow record of a live job, and the completion entry lies low
  l_stage_narrow :
  assert property (@(posedge clk) !started || !rst_n || !u_dut.stage_valid ||
                   ((u_dut.stage_record.graph_index[31:IndexW-2] == '0) ||
                    (u_dut.stage_record.graph_index[31:IndexW-2] == 2'b10)) &&
                   (u_dut.stage_status_base == job_base[u_dut.stage_record.ctx]) &&
                   job_live[u_dut.stage_record.ctx] &&
                   (!stage_marked || (u_dut.stage_record.ctx == marked_ctx)));

  l_completion_low :
  assert property (@(posedge clk) !started || !rst_n || (complete_state == 2'd0) ||
                   !u_dut.completion_write.addr[MarkBit] &&
                   (u_dut.completion_write.addr < BEAT_ADDR_W'(1 << MarkBit)));

  // The job table matches the proof's, with the design a cycle ahead at a completion
  for (genvar ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin : g_job
    l_job :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((u_dut.context_valid[ctx] == (job_live[ctx] && !head_mask[ctx])) &&
                      (job_live[ctx] || ((queued[ctx] == '0) && (flying[ctx] == '0))) &&
                      (!job_live[ctx] ||
                       ((u_dut.context_status_base[ctx] == job_base[ctx]) &&
                        (job_base[ctx] < BEAT_ADDR_W'(1 << BaseW)) &&
                        (u_dut.context_remaining[ctx] == 32'(job_left[ctx]) +
                         32'(u_dut.stage_valid && (u_dut.stage_record.ctx == CTX_W'(ctx)))) &&
                        (u_dut.context_outstanding[ctx] == 6'(queued[ctx]) + 6'(flying[ctx]))))));
  end

  l_pointers :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((u_dut.context_tail == job_tail) && (u_dut.slot_context == slot_job) &&
                    (u_dut.context_head == job_head + CTX_W'(complete_state == 2'd3)) &&
                    (cq_push == (complete_state == 2'd3))));

  // Tags in flight, with the marked write's tag held until its response
  for (genvar tag = 0; tag < (1 << MEM_TAG_W); tag++) begin : g_tag
    if (tag < WRITE_TAGS) begin : g_used
      l_tag :
      assert property (@(posedge clk) !started || !rst_n ||
                       (!u_dut.tag_free[tag] ==
                        (tag_busy[tag] || (write_valid && (write_tag == MEM_TAG_W'(tag))))));
    end else begin : g_unused
      l_tag_unused :
      assert property (@(posedge clk) !started || !rst_n || !tag_busy[tag]);
    end
  end

  // One completion entry is in flight while its completion waits, and none otherwise
  l_completion_tag :
  assert property (@(posedge clk) !started || !rst_n || (completing == 2'(complete_state == 2'd2)));

  l_write_tag :
  assert property (@(posedge clk) !started || !rst_n || !write_valid ||
                   ((write_tag < MEM_TAG_W'(WRITE_TAGS)) && !tag_busy[write_tag]));

  l_marked_tag :
  assert property (@(posedge clk) !started || !rst_n || !marked || (marked_writes != 2'd1) ||
                   marked_answered ||
                   (tag_busy[marked_tag] && (marked_tag < MEM_TAG_W'(WRITE_TAGS)) &&
                    !u_dut.tag_table[WriteTagW'(marked_tag)].completion &&
                    (u_dut.tag_table[WriteTagW'(marked_tag)].ctx == marked_ctx)));

  // A job's completion starts once every record of the job is written and answered
  l_completing :
  assert property (@(posedge clk) !started || !rst_n || (complete_state == 2'd0) ||
                   (job_live[job_head] && (job_left[job_head] == '0) &&
                    (u_dut.context_remaining[job_head] == '0) &&
                    (u_dut.context_outstanding[job_head] == '0)));

  // Once its job's completion is under way, the marked record has its response
  l_completion_waits :
  assert property (@(posedge clk) !started || !rst_n || !marked || marked_job_done ||
                   (complete_state == 2'd0) || (job_head != marked_ctx) || marked_answered);

  l_marked_live :
  assert property (@(posedge clk) !started || !rst_n || !marked || marked_job_done ||
                   job_live[marked_ctx]);

endmodule

// Storage words that the lemmas read
bind pgn_fifo_flops fv_storage #(
    .WORDS(DEPTH),
    .WIDTH(WIDTH)
) u_storage (.storage(storage));

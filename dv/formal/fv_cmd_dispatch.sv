// Status records from the dispatch

module fv_cmd_dispatch
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter  int unsigned ENGINES = 2,
    // Jobs hold up to 2 ** GRAPH_W - 1 graphs
    parameter  int unsigned GRAPH_W = 2,
    // Status bases lie below 2 ** BaseW beats, and graph indices below 2 ** IndexW, of
    // which the top bit marks the followed graph
    localparam int unsigned BaseW   = 8,
    localparam int unsigned IndexW  = 12
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 job_push,
    input logic                 job_accepted,
    input logic                 job_slot,
    input logic [  GRAPH_W-1:0] job_graphs,
    input logic [    BaseW-1:0] job_base_low,
    input logic                 job_mark,
    input logic [  GRAPH_W-1:0] job_mark_index,
    input logic                 weight_fail,
    input logic                 weight_fail_slot,
    input logic                 weight_done,
    input logic                 weight_done_slot,
    input logic                 graph_fault,
    input logic                 job_fail,
    input logic [          1:0] graph_nodes,
    input logic [          1:0] graph_edges,
    input logic [          1:0] graph_slots,
    input logic [  ENGINES-1:0] engine_ready,
    input logic [  ENGINES-1:0] engine_go,
    input logic [  ENGINES-1:0] engine_failed,
    input logic [  ENGINES-1:0] engine_weight,
    input logic                 write_ready,
    input logic                 data_ready,
    input logic                 write_done,
    input logic [MEM_TAG_W-1:0] write_done_tag,
    input logic [          1:0] write_done_resp,
    input logic [    BaseW-1:0] cq_base_low,
    input logic [         10:0] cq_size_low,
    input logic [   IndexW-3:0] cq_prod_low,
    input logic [   IndexW-3:0] cq_cons_low,
    input logic                 errlog_ready
);

  localparam int unsigned PositionW = $clog2(BEAT_BYTES / STATUS_BYTES);
  // Beat address bit 9 marks the status record of the followed graph, and every other
  // write lies below it
  localparam int unsigned MarkBit = BaseW + 1;
  localparam int unsigned MarkIndex = IndexW - 1;

  typedef enum logic [1:0] {
    FRONT_IDLE,
    FRONT_RUN,
    FRONT_FLUSH,
    FRONT_REST
  } front_e;

  logic                                             context_available;
  logic          [      CTX_W-1:0]                  context_next;
  logic                                             busy;
  job_entry_t                                       job_entry;
  logic                                             insert_valid;
  logic                                             insert_ready;
  window_graph_t                                    insert_graph;
  logic                                             input_done;
  logic                                             hold;
  logic                                             flush;
  logic                                             flush_valid;
  logic                                             flush_ready;
  logic          [           31:0]                  flush_index;
  logic                                             window_empty;
  logic          [    ENGINES-1:0]                  wave_valid;
  logic          [    ENGINES-1:0]                  wave_ready;
  wave_t                                            wave;
  logic                                             dispatched;
  logic                                             dispatched_slot;
  logic                                             dispatched_pair;
  logic                                             front_valid;
  logic                                             front_ready;
  record_t                                          front_record;
  logic          [    ENGINES-1:0]                  done_valid;
  logic          [    ENGINES-1:0]                  done_ready;
  graph_done_t   [    ENGINES-1:0]                  done;
  logic                                             done_taken;
  logic                                             done_slot;
  logic                                             write_valid;
  logic          [BEAT_ADDR_W-1:0]                  write_addr;
  logic          [  MEM_TAG_W-1:0]                  write_tag;
  logic                                             data_valid;
  logic          [     WORD_W-1:0]                  data;
  logic          [     STRB_W-1:0]                  data_strb;
  logic                                             cq_push;
  logic                                             job_event;
  logic                                             graph_event;
  logic                                             errlog_valid;
  errlog_t                                          errlog;
  // Starts low in a proof, and the first reset sets it
  logic                                             started = 1'b0;

  // Graph front end model
  front_e                                           front_state;
  logic                                             front_slot;
  logic          [      CTX_W-1:0]                  front_ctx;
  logic          [    GRAPH_W-1:0]                  front_count;
  logic          [    GRAPH_W-1:0]                  front_next;
  logic                                             front_marked_job;
  logic          [    GRAPH_W-1:0]                  front_mark_index;
  logic          [     IndexW-1:0]                  front_index;

  // Engine models, each holding one wave
  logic          [    ENGINES-1:0]                  engine_busy;
  logic          [    ENGINES-1:0]                  engine_slot;
  logic          [    ENGINES-1:0][1:0]             engine_valid;
  logic          [    ENGINES-1:0][1:0][IndexW-1:0] engine_index;

  pgn_cmd_window #(
      .ENGINES(ENGINES)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(insert_valid),
      .insert_ready(insert_ready),
      .insert_graph(insert_graph),
      .prog_slot(front_slot),
      .input_done(input_done),
      .hold(hold),
      .flush(flush),
      .flush_valid(flush_valid),
      .flush_ready(flush_ready),
      .flush_index(flush_index),
      .empty(window_empty),
      .wave_valid(wave_valid),
      .wave_ready(wave_ready),
      .wave(wave),
      .dispatched(dispatched),
      .dispatched_slot(dispatched_slot),
      .dispatched_pair(dispatched_pair)
  );

  pgn_cmd_record #(
      .ENGINES(ENGINES)
  ) u_record (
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

  // Widen the inputs with zeros, so the solver sees the unused upper bits as constants
  always_comb begin
    job_entry             = '0;
    job_entry.status_base = BEAT_ADDR_W'(job_base_low);
    job_entry.graph_count = 32'(job_graphs);
    job_entry.accepted    = job_accepted;
    job_entry.prog_slot   = job_slot;
  end

  // The fetch pushes into a free context, and hands an accepted job to an idle front end.
  // A job takes a program slot only when no graph of the slot is left to record.
  logic [PROGRAM_SLOTS-1:0][3:0] slot_graphs;
  logic                          mark_chosen;

  m_push_room :
  assume property (@(posedge clk) !job_push || (context_available && (front_state == FRONT_IDLE)));

  m_slot_free :
  assume property (@(posedge clk) !job_push || !job_accepted || (slot_graphs[job_slot] == '0));

  m_mark_once :
  assume property (@(posedge clk) !job_push || !job_mark ||
                   (!mark_chosen && job_accepted && (job_mark_index < job_graphs)));

  // The front end offers the job's graphs in index order, each to the window or, when its
  // descriptor fails, as a record of its own. A job failure holds the window, takes back
  // its graphs as records, and records the graphs not yet offered.
  assign front_index = IndexW'(front_next) |
      ((front_marked_job && (front_next == front_mark_index)) ? IndexW'(1 << MarkIndex) : '0);
  assign hold = (front_state == FRONT_FLUSH) || (front_state == FRONT_REST);
  assign flush = (front_state == FRONT_FLUSH);
  assign input_done = (front_state == FRONT_RUN) && (front_next == front_count);

  always_comb begin
    insert_graph = '0;
    insert_graph.graph_index = 32'(front_index);
    insert_graph.graph.num_nodes = NODE_COUNT_W'(graph_nodes);
    insert_graph.graph.num_edges = EDGE_COUNT_W'(graph_edges);
    insert_graph.graph.num_slots = SLOT_COUNT_W'(graph_slots);
    insert_valid = (front_state == FRONT_RUN) && (front_next != front_count) && !graph_fault;
    front_record = '0;
    front_record.ctx = front_ctx;
    front_record.code = ERR_WEIGHT_BUS;
    front_record.graph_index = 32'(front_index);
    front_valid = 1'b0;
    flush_ready = 1'b0;
    case (front_state)
      FRONT_RUN: begin
        front_valid = (front_next != front_count) && graph_fault;
        front_record.code = ERR_NODE_COUNT;
      end
      FRONT_FLUSH: begin
        front_valid = flush_valid;
        front_record.graph_index = flush_index;
        flush_ready = front_ready;
      end
      FRONT_REST: begin
        front_valid = (front_next != front_count);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      front_state <= FRONT_IDLE;
      mark_chosen <= 1'b0;
    end else begin
      case (front_state)
        FRONT_IDLE: begin
          if (job_push && job_accepted) begin
            front_state <= FRONT_RUN;
          end
        end
        FRONT_RUN: begin
          if (job_fail) begin
            front_state <= FRONT_FLUSH;
          end else if (input_done && window_empty) begin
            front_state <= FRONT_IDLE;
          end
        end
        FRONT_FLUSH: begin
          if (window_empty) begin
            front_state <= FRONT_REST;
          end
        end
        FRONT_REST: begin
          if (front_next == front_count) begin
            front_state <= FRONT_IDLE;
          end
        end
        default: front_state <= FRONT_IDLE;
      endcase
      if (((front_state == FRONT_RUN) && ((insert_valid && insert_ready) ||
                                          (front_valid && front_ready))) ||
          ((front_state == FRONT_REST) && front_valid && front_ready)) begin
        front_next <= front_next + 1'b1;
      end
      if (job_push && job_accepted) begin
        front_slot       <= job_slot;
        front_ctx        <= context_next;
        front_count      <= job_graphs;
        front_next       <= '0;
        front_marked_job <= job_mark;
        front_mark_index <= job_mark_index;
        if (job_mark) begin
          mark_chosen <= 1'b1;
        end
      end
    end
  end

  // Failed flags of the program slots, set by an image failure and cleared by the next job
  // of the slot. An engine may report WEIGHT_BUS for a slot whose flag is set.
  logic [PROGRAM_SLOTS-1:0] slot_failed;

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

  // Engines take a wave when idle and finish its graphs in order, after any delay
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign wave_ready[engine] = engine_ready[engine] && !engine_busy[engine];
    assign done_valid[engine] = engine_busy[engine] && engine_go[engine];

    always_comb begin
      done[engine] = '0;
      done[engine].prog_slot = engine_slot[engine];
      done[engine].graph_index = 32'(engine_valid[engine][0] ? engine_index[engine][0] :
                                                               engine_index[engine][1]);
      done[engine].code = engine_failed[engine] ? ERR_NODE_COUNT : ERR_NONE;
      if (engine_weight[engine] && slot_failed[engine_slot[engine]]) begin
        done[engine].code = ERR_WEIGHT_BUS;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        engine_busy[engine] <= 1'b0;
      end else if (wave_valid[engine]) begin
        engine_busy[engine]     <= 1'b1;
        engine_slot[engine]     <= wave.prog_slot;
        engine_valid[engine]    <= wave.graph_valid;
        engine_index[engine][0] <= IndexW'(wave.graphs[0].graph_index);
        engine_index[engine][1] <= IndexW'(wave.graphs[1].graph_index);
      end else if (done_valid[engine] && done_ready[engine]) begin
        if (engine_valid[engine][0] && engine_valid[engine][1]) begin
          engine_valid[engine][0] <= 1'b0;
        end else begin
          engine_busy[engine] <= 1'b0;
        end
      end
    end
  end

  // Graphs of each program slot that the front end has handed to the window and whose
  // records the record unit has not yet taken
  logic [ENGINES-1:0] engine_taken;
  logic               window_insert;
  logic               window_flushed;

  assign engine_taken   = done_valid & done_ready;
  assign window_insert  = insert_valid && insert_ready;
  assign window_flushed = flush_valid && flush_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_graphs <= '0;
    end else begin
      for (int unsigned slot = 0; slot < PROGRAM_SLOTS; slot++) begin
        logic [3:0] count;
        count = slot_graphs[slot];
        if (window_insert && (front_slot == 1'(slot))) begin
          count += 4'd1;
        end
        if (window_flushed && (front_slot == 1'(slot))) begin
          count -= 4'd1;
        end
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          if (engine_taken[engine] && (engine_slot[engine] == 1'(slot))) begin
            count -= 4'd1;
          end
        end
        slot_graphs[slot] <= count;
      end
    end
  end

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

  // Follow the marked graph from the front end through the window and the engines to
  // its status write
  logic                   marked;
  logic [BEAT_ADDR_W-1:0] marked_addr;
  logic [      CTX_W-1:0] marked_ctx;
  logic [    GRAPH_W-1:0] marked_index;
  logic [            1:0] marked_dispatches;
  logic [            1:0] marked_returns;
  logic [            1:0] marked_writes;
  logic                   marked_write;
  logic                   marked_offer;
  logic                   marked_dispatch;
  logic                   quiet;

  assign marked_write = write_take && write_addr[MarkBit];
  assign marked_offer = (front_state == FRONT_RUN || front_state == FRONT_REST) &&
      front_index[MarkIndex] && ((insert_valid && insert_ready) || (front_valid && front_ready));

  always_comb begin
    marked_dispatch = 1'b0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      for (int unsigned place = 0; place < GRAPHS_PER_WAVE; place++) begin
        if (wave_valid[engine] && wave.graph_valid[place] &&
            wave.graphs[place].graph_index[MarkIndex]) begin
          marked_dispatch = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked            <= 1'b0;
      marked_dispatches <= '0;
      marked_returns    <= '0;
      marked_writes     <= '0;
    end else begin
      if (job_push && job_mark) begin
        marked_ctx <= context_next;
        marked_index <= job_mark_index;
        marked_addr <= BEAT_ADDR_W'(job_base_low) +
            BEAT_ADDR_W'(((1 << MarkIndex) + int'(job_mark_index)) >> PositionW);
      end
      if (marked_offer) begin
        marked <= 1'b1;
      end
      if (marked_dispatch && (marked_dispatches != 2'd3)) begin
        marked_dispatches <= marked_dispatches + 1'b1;
      end
      if (((window_flushed && flush_index[MarkIndex]) ||
           ((front_state != FRONT_FLUSH) && front_valid && front_ready &&
            front_index[MarkIndex])) && (marked_returns != 2'd3)) begin
        marked_returns <= marked_returns + 1'b1;
      end
      if (marked_write && (marked_writes != 2'd3)) begin
        marked_writes <= marked_writes + 1'b1;
      end
    end
  end

  // Note a cycle with the front end, the window, the engines and the record unit idle
  always_ff @(posedge clk) begin
    quiet <= rst_n && (front_state == FRONT_IDLE) && window_empty && (engine_busy == '0) &&
        !write_valid && !data_valid && !u_record.stage_valid && !u_record.queue_valid &&
        (tag_busy == '0);
  end

  // The marked graph is dispatched once at most, and then never taken back or recorded
  // by the front end
  a_dispatch_once :
  assert property (@(posedge clk) !started || !rst_n ||
                   (32'(marked_dispatches) + 32'(marked_returns) <= 32'd1));

  a_dispatch_offered :
  assert property (@(posedge clk) !started || !rst_n || !marked_dispatch || marked);

  // Its status record is written once, at its place in its job's status area, and only
  // after it was dispatched or recorded by the front end
  a_write_place :
  assert property (@(posedge clk) !started || !rst_n || !marked_write ||
                   ((write_addr == marked_addr) &&
                    ((marked_dispatches != '0) || (marked_returns != '0))));

  a_write_once :
  assert property (@(posedge clk) !started || !rst_n || (marked_writes <= 2'd1));

  // Exactly once when everything has drained
  a_write_given :
  assert property (@(posedge clk) !started || !rst_n || !marked || !quiet ||
                   (marked_writes == 2'd1));

  // The marked graph can be dispatched and written, or taken back and written
  c_dispatched_written :
  cover property (@(posedge clk) started && rst_n && (marked_dispatches == 2'd1) &&
                  (marked_writes == 2'd1) && quiet);

  c_flushed_written :
  cover property (@(posedge clk) started && rst_n && (marked_returns == 2'd1) &&
                  (marked_writes == 2'd1) && (front_state == FRONT_IDLE) && quiet);


  // Jobs in the order the fetch pushes them, each with its status base and the records
  // still to be taken
  logic [ JOB_CONTEXTS-1:0]                  job_live;
  logic [ JOB_CONTEXTS-1:0][BEAT_ADDR_W-1:0] job_base;
  logic [ JOB_CONTEXTS-1:0][    GRAPH_W-1:0] job_left;
  logic [        CTX_W-1:0]                  job_tail;
  logic [        CTX_W-1:0]                  job_head;
  logic [PROGRAM_SLOTS-1:0][      CTX_W-1:0] slot_job;
  logic [      ENGINES-1:0][      CTX_W-1:0] engine_ctx;
  logic                                      front_taken;

  assign front_taken = front_valid && front_ready;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine_ctx
    assign engine_ctx[engine] = slot_job[engine_slot[engine]];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_live <= '0;
      job_tail <= '0;
      job_head <= '0;
      slot_job <= '0;
    end else begin
      if (front_taken) begin
        job_left[front_ctx] <= job_left[front_ctx] - 1'b1;
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (engine_taken[engine]) begin
          job_left[engine_ctx[engine]] <= job_left[engine_ctx[engine]] - 1'b1;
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

  // Lemmas. Every graph of a live job that still awaits its record is at the front end,
  // in the window, in the wave register or at an engine, and the marked graph is in
  // exactly one of those places, in the record unit, or written. The record unit's job
  // table, record queue and tags match the proof's view as in the record unit's own
  // proof.
  localparam int unsigned RecordW = STATUS_BYTES * 8;
  localparam int unsigned EntryW = BEAT_ADDR_W + RecordW + PositionW + CTX_W + 64;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned WriteTagW = $clog2(WRITE_TAGS);

  logic [WINDOW_DEPTH-1:0]       entry_valid;
  logic [WINDOW_DEPTH-1:0][31:0] entry_index;
  logic                          wave_pending;
  logic                          flush_second;
  logic [             1:0]       wave_held;
  logic [             3:0]       window_graphs;
  logic [             3:0]       front_graphs;
  logic [     ENGINES-1:0][ 1:0] engine_graphs;
  logic                          front_marked;
  logic [             2:0]       window_marks;
  logic [             2:0]       engine_marks;

  assign entry_valid  = u_window.valid;
  assign wave_pending = u_window.wave_pending;
  assign flush_second = u_window.flush_second;
  assign wave_held    = wave_pending ? (wave.graph_valid & {1'b1, !flush_second}) : '0;

  for (genvar entry = 0; entry < WINDOW_DEPTH; entry++) begin : g_entry
    assign entry_index[entry] = u_window.graph[entry].graph_index;
  end

  always_comb begin
    window_graphs = 4'($countones(entry_valid)) + 4'($countones(wave_held));
    front_graphs = (front_state == FRONT_IDLE) ? 4'd0 : 4'(front_count - front_next);
    front_marked  = (front_state != FRONT_IDLE) && front_marked_job &&
        (front_next <= front_mark_index);
    window_marks = '0;
    for (int unsigned entry = 0; entry < WINDOW_DEPTH; entry++) begin
      if (entry_valid[entry] && entry_index[entry][MarkIndex]) begin
        window_marks += 3'd1;
      end
    end
    for (int unsigned place = 0; place < GRAPHS_PER_WAVE; place++) begin
      if (wave_held[place] && wave.graphs[place].graph_index[MarkIndex]) begin
        window_marks += 3'd1;
      end
    end
    engine_marks = '0;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      engine_graphs[engine] = engine_busy[engine] ?
          (2'(engine_valid[engine][0]) + 2'(engine_valid[engine][1])) : '0;
      for (int unsigned place = 0; place < 2; place++) begin
        if (engine_busy[engine] && engine_valid[engine][place] &&
            engine_index[engine][place][MarkIndex]) begin
          engine_marks += 3'd1;
        end
      end
    end
  end

  // Graphs in the window and the wave register are narrow, distinct and of the front
  // end's job, already offered and not yet offered again
  logic window_ok;

  always_comb begin
    window_ok = (front_state != FRONT_IDLE) || ((entry_valid == '0) && !wave_pending);
    if ((front_state == FRONT_REST) && ((entry_valid != '0) || wave_pending)) begin
      window_ok = 1'b0;
    end
    if (wave_pending && (!wave.graph_valid[0] || (flush_second && !wave.graph_valid[1]) ||
                         (wave.prog_slot != front_slot))) begin
      window_ok = 1'b0;
    end
    if (flush_second && (!wave_pending || (front_state != FRONT_FLUSH))) begin
      window_ok = 1'b0;
    end
    for (int unsigned entry = 0; entry < WINDOW_DEPTH; entry++) begin
      if (entry_valid[entry] &&
          ((entry_index[entry][31:IndexW] != '0) || (entry_index[entry][MarkIndex-1:GRAPH_W] != '0) ||
           (entry_index[entry][GRAPH_W-1:0] >= front_next))) begin
        window_ok = 1'b0;
      end
      for (int unsigned other = 0; other < WINDOW_DEPTH; other++) begin
        if ((other != entry) && entry_valid[entry] && entry_valid[other] &&
            (entry_index[entry][GRAPH_W-1:0] == entry_index[other][GRAPH_W-1:0])) begin
          window_ok = 1'b0;
        end
      end
      for (int unsigned place = 0; place < GRAPHS_PER_WAVE; place++) begin
        if (entry_valid[entry] && wave_held[place] &&
            (entry_index[entry][GRAPH_W-1:0] == wave.graphs[place].graph_index[GRAPH_W-1:0])) begin
          window_ok = 1'b0;
        end
      end
    end
    for (int unsigned place = 0; place < GRAPHS_PER_WAVE; place++) begin
      if (wave_pending && wave.graph_valid[place] &&
          ((wave.graphs[place].graph_index[31:IndexW] != '0) ||
           (wave.graphs[place].graph_index[MarkIndex-1:GRAPH_W] != '0) ||
           (wave.graphs[place].graph_index[GRAPH_W-1:0] >= front_next))) begin
        window_ok = 1'b0;
      end
    end
    if (wave_pending && wave.graph_valid[1] &&
        (wave.graphs[0].graph_index[GRAPH_W-1:0] == wave.graphs[1].graph_index[GRAPH_W-1:0])) begin
      window_ok = 1'b0;
    end
    if ((front_state != FRONT_IDLE) &&
        ((front_next > front_count) || !job_live[front_ctx] || (slot_job[front_slot] != front_ctx) ||
         (front_marked_job && (front_mark_index >= front_count)))) begin
      window_ok = 1'b0;
    end
  end

  l_window :
  assert property (@(posedge clk) !started || !rst_n || window_ok);

  // Engines hold narrow graphs of live jobs, and the counts of graphs awaiting records
  // match
  logic counts_ok;

  always_comb begin
    counts_ok = 1'b1;
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      if (engine_busy[engine] &&
          (!engine_valid[engine][0] && !engine_valid[engine][1] ||
           !job_live[engine_ctx[engine]])) begin
        counts_ok = 1'b0;
      end
      for (int unsigned place = 0; place < 2; place++) begin
        if (engine_busy[engine] && engine_valid[engine][place] &&
            (engine_index[engine][place][MarkIndex-1:GRAPH_W] != '0)) begin
          counts_ok = 1'b0;
        end
      end
    end
    for (int unsigned slot = 0; slot < PROGRAM_SLOTS; slot++) begin
      logic [4:0] held;
      held = '0;
      if ((front_state != FRONT_IDLE) && (front_slot == 1'(slot))) begin
        held += 5'(window_graphs);
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (engine_slot[engine] == 1'(slot)) begin
          held += 5'(engine_graphs[engine]);
        end
      end
      if (held != 5'(slot_graphs[slot])) begin
        counts_ok = 1'b0;
      end
    end
    for (int unsigned ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin
      logic [4:0] held;
      held = '0;
      if ((front_state != FRONT_IDLE) && (front_ctx == CTX_W'(ctx))) begin
        held += 5'(window_graphs) + 5'(front_graphs);
      end
      for (int unsigned engine = 0; engine < ENGINES; engine++) begin
        if (engine_ctx[engine] == CTX_W'(ctx)) begin
          held += 5'(engine_graphs[engine]);
        end
      end
      if (job_live[ctx] ? (held != 5'(job_left[ctx])) : (held != '0)) begin
        counts_ok = 1'b0;
      end
    end
  end

  l_counts :
  assert property (@(posedge clk) !started || !rst_n || counts_ok);

  // Record unit view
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

  assign queue_words     = u_record.u_record_queue.g_flops.u_fifo.u_storage.words;
  assign queue_count     = 3'(u_record.u_record_queue.g_flops.u_fifo.count);
  assign queue_read      = 2'(u_record.u_record_queue.g_flops.u_fifo.read_pointer);
  assign stage_marked    = u_record.stage_valid && u_record.stage_record.graph_index[MarkIndex];
  assign register_marked = write_valid && write_addr[MarkBit];
  assign complete_state  = 2'(u_record.complete_state);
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
      if (!u_record.tag_free[tag] && !u_record.tag_table[tag].completion) begin
        flying[u_record.tag_table[tag].ctx] += 3'd1;
      end
      if (!u_record.tag_free[tag] && u_record.tag_table[tag].completion) begin
        completing += 2'd1;
      end
    end
  end

  l_queue_pointers :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((queue_count <= 3'(QueueDepth)) &&
                    (2'(u_record.u_record_queue.g_flops.u_fifo.write_pointer) ==
                     queue_read + 2'(queue_count))));

  // The marked graph is in one place
  logic [4:0] marked_copies;

  assign marked_copies = 5'(front_marked) + 5'(window_marks) + 5'(engine_marks) + 5'(places) +
      5'(marked_writes);

  l_marked_place :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((marked_copies == 5'(mark_chosen)) && (marked == (mark_chosen && !front_marked)) &&
                    (mark_chosen || ((marked_dispatches == '0) && (marked_returns == '0))) &&
                    ((front_marked || (window_marks != '0)) ?
                     ((marked_dispatches == '0) && (marked_returns == '0)) :
                     (engine_marks != '0) ? ((marked_dispatches == 2'd1) && (marked_returns == '0)) :
                     !mark_chosen || (32'(marked_dispatches) + 32'(marked_returns) == 32'd1))));

  l_marked_address :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((!stage_marked || (u_record.record_write.addr == marked_addr)) &&
                    (!register_marked ||
                     ((write_addr == marked_addr) &&
                      !u_record.tag_table[WriteTagW'(write_tag)].completion))));

  for (genvar slot = 0; slot < QueueDepth; slot++) begin : g_queue
    l_queue_address :
    assert property (@(posedge clk) !started || !rst_n || !queue_marked[slot] ||
                     (queue_words[slot][EntryW-1-:BEAT_ADDR_W] == marked_addr));
  end

  // The marked graph keeps its job and index, and its job stays live until its write
  logic marked_where;

  always_comb begin
    marked_where = !front_marked ||
        ((front_ctx == marked_ctx) && (front_mark_index == marked_index));
    if ((window_marks != '0) && (front_ctx != marked_ctx)) begin
      marked_where = 1'b0;
    end
    for (int unsigned entry = 0; entry < WINDOW_DEPTH; entry++) begin
      if (entry_valid[entry] && entry_index[entry][MarkIndex] &&
          (entry_index[entry][GRAPH_W-1:0] != marked_index)) begin
        marked_where = 1'b0;
      end
    end
    for (int unsigned place = 0; place < GRAPHS_PER_WAVE; place++) begin
      if (wave_held[place] && wave.graphs[place].graph_index[MarkIndex] &&
          (wave.graphs[place].graph_index[GRAPH_W-1:0] != marked_index)) begin
        marked_where = 1'b0;
      end
    end
    for (int unsigned engine = 0; engine < ENGINES; engine++) begin
      for (int unsigned place = 0; place < 2; place++) begin
        if (engine_busy[engine] && engine_valid[engine][place] &&
            engine_index[engine][place][MarkIndex] &&
            ((engine_index[engine][place][GRAPH_W-1:0] != marked_index) ||
             (engine_ctx[engine] != marked_ctx))) begin
          marked_where = 1'b0;
        end
      end
    end
    if (stage_marked && ((u_record.stage_record.ctx != marked_ctx) ||
                         (u_record.stage_record.graph_index[GRAPH_W-1:0] != marked_index))) begin
      marked_where = 1'b0;
    end
    if (mark_chosen && (marked_writes == '0) && (places == '0) &&
        (!job_live[marked_ctx] ||
         (marked_addr != job_base[marked_ctx] +
          BEAT_ADDR_W'(((1 << MarkIndex) + int'(marked_index)) >> PositionW)))) begin
      marked_where = 1'b0;
    end
    if (stage_marked && (marked_addr != job_base[marked_ctx] +
                         BEAT_ADDR_W'(((1 << MarkIndex) + int'(marked_index)) >> PositionW))) begin
      marked_where = 1'b0;
    end
  end

  l_marked_where :
  assert property (@(posedge clk) !started || !rst_n || marked_where);

  // The stage holds a narrow record of a live job, and the completion entry lies low
  l_stage_narrow :
  assert property (@(posedge clk) !started || !rst_n || !u_record.stage_valid ||
                   ((u_record.stage_record.graph_index[31:IndexW-2] == '0) ||
                    (u_record.stage_record.graph_index[31:IndexW-2] == 2'b10)) &&
                   (u_record.stage_status_base == job_base[u_record.stage_record.ctx]) &&
                   job_live[u_record.stage_record.ctx]);

  l_completion_low :
  assert property (@(posedge clk) !started || !rst_n || (complete_state == 2'd0) ||
                   !u_record.completion_write.addr[MarkBit] &&
                   (u_record.completion_write.addr < BEAT_ADDR_W'(1 << MarkBit)));

  // The job table matches the proof's, with the design a cycle ahead at a completion
  for (genvar ctx = 0; ctx < JOB_CONTEXTS; ctx++) begin : g_job
    l_job :
    assert property (@(posedge clk) !started || !rst_n ||
                     ((u_record.context_valid[ctx] == (job_live[ctx] && !head_mask[ctx])) &&
                      (job_live[ctx] || ((queued[ctx] == '0) && (flying[ctx] == '0))) &&
                      (!job_live[ctx] ||
                       ((u_record.context_status_base[ctx] == job_base[ctx]) &&
                        (job_base[ctx] < BEAT_ADDR_W'(1 << BaseW)) &&
                        (u_record.context_remaining[ctx] == 32'(job_left[ctx]) +
                         32'(u_record.stage_valid && (u_record.stage_record.ctx == CTX_W'(ctx)))) &&
                        (u_record.context_outstanding[ctx] == 6'(queued[ctx]) + 6'(flying[ctx]))))));
  end

  l_pointers :
  assert property (@(posedge clk) !started || !rst_n ||
                   ((u_record.context_tail == job_tail) && (u_record.slot_context == slot_job) &&
                    (u_record.context_head == job_head + CTX_W'(complete_state == 2'd3)) &&
                    (cq_push == (complete_state == 2'd3))));

  // Tags in flight
  for (genvar tag = 0; tag < (1 << MEM_TAG_W); tag++) begin : g_tag
    if (tag < WRITE_TAGS) begin : g_used
      l_tag :
      assert property (@(posedge clk) !started || !rst_n ||
                       (!u_record.tag_free[tag] ==
                        (tag_busy[tag] || (write_valid && (write_tag == MEM_TAG_W'(tag))))));
    end else begin : g_unused
      l_tag_unused :
      assert property (@(posedge clk) !started || !rst_n || !tag_busy[tag]);
    end
  end

  l_completion_tag :
  assert property (@(posedge clk) !started || !rst_n || (completing == 2'(complete_state == 2'd2)));

  l_write_tag :
  assert property (@(posedge clk) !started || !rst_n || !write_valid ||
                   ((write_tag < MEM_TAG_W'(WRITE_TAGS)) && !tag_busy[write_tag]));

  // A job's completion starts once every record of the job is written and answered
  l_completing :
  assert property (@(posedge clk) !started || !rst_n || (complete_state == 2'd0) ||
                   (job_live[job_head] && (job_left[job_head] == '0) &&
                    (u_record.context_remaining[job_head] == '0) &&
                    (u_record.context_outstanding[job_head] == '0)));

endmodule

// Storage words that the lemmas read
bind pgn_fifo_flops fv_storage #(
    .WORDS(DEPTH),
    .WIDTH(WIDTH)
) u_storage (.storage(storage));

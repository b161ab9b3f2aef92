// Status records from the dispatch

module fv_cmd_dispatch
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter  int unsigned ENGINES = 2,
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
    input logic [          1:0] job_graphs,
    input logic [    BaseW-1:0] job_base_low,
    input logic                 job_mark,
    input logic [          1:0] job_mark_index,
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
  logic          [            1:0]                  front_count;
  logic          [            1:0]                  front_next;
  logic                                             front_marked_job;
  logic          [            1:0]                  front_mark_index;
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
  logic [PROGRAM_SLOTS-1:0][2:0] slot_graphs;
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
        logic [2:0] count;
        count = slot_graphs[slot];
        if (window_insert && (front_slot == 1'(slot))) begin
          count += 3'd1;
        end
        if (window_flushed && (front_slot == 1'(slot))) begin
          count -= 3'd1;
        end
        for (int unsigned engine = 0; engine < ENGINES; engine++) begin
          if (engine_taken[engine] && (engine_slot[engine] == 1'(slot))) begin
            count -= 3'd1;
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

endmodule

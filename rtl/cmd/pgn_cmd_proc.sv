// Command processor

module pgn_cmd_proc
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    pgn_host_cmd_if.command host,
    pgn_mem_rd_if.client    rd,
    pgn_mem_wr_if.client    wr,
    pgn_wload_if.command    wload,
    pgn_job_if.command      job,
    pgn_dispatch_if.command dispatch[ENGINES],
    pgn_barrier_if.command  barrier [ENGINES],

    // Engines in a layer, and in a layer that routes
    output logic [ENGINES-1:0] layer_active,
    output logic [ENGINES-1:0] conv_active
);

  // Job fetch
  logic                                                            fetch_read_valid;
  logic                                                            fetch_read_ready;
  logic          [    BEAT_ADDR_W-1:0]                             fetch_read_addr;
  logic          [MEM_REQ_BEATS_W-1:0]                             fetch_read_beats;
  read_kind_e                                                      fetch_read_kind;
  logic                                                            fetch_busy;
  logic          [  PROGRAM_SLOTS-1:0]                             slot_busy;
  logic                                                            context_available;
  logic          [          CTX_W-1:0]                             context_next;
  logic                                                            job_push;
  job_entry_t                                                      job_entry;
  logic                                                            accept;
  logic                                                            accept_slot;
  logic          [          LAYER_W:0]                             accept_layers;
  logic          [     MAX_LAYERS-1:0]                             accept_conv;
  logic                                                            graph_job_valid;
  logic                                                            graph_job_ready;
  graph_job_t                                                      graph_job;
  logic                                                            weight_job_valid;
  logic                                                            weight_job_ready;
  weight_job_t                                                     weight_job;

  // Weight images
  logic          [  PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0]             resident;
  logic          [  PROGRAM_SLOTS-1:0][MAX_LAYERS-1:0][TILE_W-1:0] image_tile;
  logic          [  PROGRAM_SLOTS-1:0]                             weight_failed;
  logic          [  PROGRAM_SLOTS-1:0]                             weight_active;
  logic                                                            weight_finish;
  logic                                                            weight_finish_slot;
  logic                                                            weight_fail;
  logic                                                            weight_fail_slot;
  logic          [               31:0]                             weight_fail_detail;

  // Graph front end and window
  logic                                                            graph_read_valid;
  logic                                                            graph_read_ready;
  logic          [    BEAT_ADDR_W-1:0]                             graph_read_addr;
  logic          [MEM_REQ_BEATS_W-1:0]                             graph_read_beats;
  logic          [     DESC_REQ_W-1:0]                             graph_read_request;
  logic                                                            graph_busy;
  logic                                                            insert_valid;
  logic                                                            insert_ready;
  window_graph_t                                                   insert_graph;
  logic                                                            window_slot;
  logic                                                            input_done;
  logic                                                            window_hold;
  logic                                                            window_flush;
  logic                                                            flush_valid;
  logic                                                            flush_ready;
  logic          [               31:0]                             flush_index;
  logic                                                            window_empty;
  logic                                                            dispatched;
  logic                                                            dispatched_slot;
  logic                                                            dispatched_pair;
  logic                                                            front_record_valid;
  logic                                                            front_record_ready;
  record_t                                                         front_record;
  logic                                                            frontend_done;
  logic                                                            frontend_slot;

  // Engines, flattened
  logic          [        ENGINES-1:0]                             wave_valid;
  logic          [        ENGINES-1:0]                             wave_ready;
  wave_t                                                           wave;
  logic          [        ENGINES-1:0]                             done_valid;
  logic          [        ENGINES-1:0]                             done_ready;
  graph_done_t   [        ENGINES-1:0]                             done;
  logic                                                            done_taken;
  logic                                                            done_slot;
  logic          [        ENGINES-1:0]                             barrier_req;
  logic          [        ENGINES-1:0]                             barrier_slot;
  logic          [        ENGINES-1:0][   LAYER_W-1:0]             barrier_layer;
  logic          [        ENGINES-1:0]                             barrier_done;
  logic          [        ENGINES-1:0]                             barrier_grant;
  logic          [        ENGINES-1:0][    TILE_W-1:0]             barrier_tile;
  logic          [        ENGINES-1:0]                             barrier_fault;
  logic          [        ENGINES-1:0]                             engine_unused;

  // Read port sharing
  logic                                                            read_owner_graph;
  logic                                                            read_locked;
  logic                                                            read_select_graph;
  read_kind_e                                                      response_kind;
  logic                                                            record_busy;

  // --------------------------------------------------------------------------
  // Read port: the job fetch first, a presented request held until taken

  assign read_select_graph = read_locked ? read_owner_graph : !fetch_read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_locked      <= 1'b0;
      read_owner_graph <= 1'b0;
    end else begin
      read_locked      <= rd.req_valid && !rd.req_ready;
      read_owner_graph <= read_select_graph;
    end
  end

  // Send the failed flags to the engines from a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job.slot_failed <= '0;
    end else begin
      job.slot_failed <= weight_failed;
    end
  end

  assign rd.req_valid = read_select_graph ? graph_read_valid : fetch_read_valid;
  assign rd.req_addr = read_select_graph ? graph_read_addr : fetch_read_addr;
  assign rd.req_beats = read_select_graph ? graph_read_beats : fetch_read_beats;
  assign rd.req_tag = read_select_graph ?
      {READ_GRAPH, (MEM_TAG_W - TAG_KIND_W - DESC_REQ_W)'(0), graph_read_request} :
      {fetch_read_kind, (MEM_TAG_W - TAG_KIND_W)'(0)};
  assign rd.req_wave = '0;
  assign fetch_read_ready = rd.req_ready && !read_select_graph;
  assign graph_read_ready = rd.req_ready && read_select_graph;

  assign response_kind = read_kind_e'(rd.rsp_tag[MEM_TAG_W-1-:TAG_KIND_W]);

  // --------------------------------------------------------------------------
  // Jobs

  pgn_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .enable(host.enable),
      .ring_base(host.ring_base),
      .ring_size(host.ring_size),
      .ring_head(host.ring_head),
      .ring_tail(host.ring_tail),
      .ring_advance(host.ring_advance),
      .generation(host.generation),
      .busy(fetch_busy),
      .read_valid(fetch_read_valid),
      .read_ready(fetch_read_ready),
      .read_addr(fetch_read_addr),
      .read_beats(fetch_read_beats),
      .read_kind(fetch_read_kind),
      .response_valid(rd.rsp_valid && response_kind != READ_GRAPH),
      .response_kind(response_kind),
      .response_data(rd.rsp_data),
      .response_beat(rd.rsp_beat),
      .response_resp(rd.rsp_resp),
      .load_valid(job.load_valid),
      .load_slot(job.load_slot),
      .load_index(job.load_index),
      .load_data(job.load_data),
      .slot_epoch(job.slot_epoch),
      .epoch(job.epoch),
      .epoch_start(job.epoch_start),
      .slot_busy(slot_busy),
      .context_available(context_available),
      .context_next(context_next),
      .job_push(job_push),
      .job_entry(job_entry),
      .accept(accept),
      .accept_slot(accept_slot),
      .accept_layers(accept_layers),
      .accept_conv(accept_conv),
      .graph_job_valid(graph_job_valid),
      .graph_job_ready(graph_job_ready),
      .graph_job(graph_job),
      .weight_job_valid(weight_job_valid),
      .weight_job_ready(weight_job_ready),
      .weight_job(weight_job)
  );

  assign host.epoch = job.epoch;
  assign host.busy  = fetch_busy || record_busy;

  pgn_cmd_slots #(
      .ENGINES(ENGINES)
  ) u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .accept_slot(accept_slot),
      .frontend_done(frontend_done),
      .frontend_slot(frontend_slot),
      .weight_active(weight_active),
      .dispatched(dispatched),
      .dispatched_slot(dispatched_slot),
      .dispatched_pair(dispatched_pair),
      .done_taken(done_taken),
      .done_slot(done_slot),
      .slot_busy(slot_busy)
  );

  // --------------------------------------------------------------------------
  // Weight images and the barrier

  pgn_cmd_weight u_weight (
      .clk(clk),
      .rst_n(rst_n),
      .accept(accept),
      .accept_slot(accept_slot),
      .job_valid(weight_job_valid),
      .job_ready(weight_job_ready),
      .job(weight_job),
      .slot_busy(slot_busy),
      .load_valid(wload.req_valid),
      .load_ready(wload.req_ready),
      .load_addr(wload.req_addr),
      .load_tiles(wload.req_tiles),
      .load_base_tile(wload.req_base_tile),
      .load_done(wload.done_valid),
      .load_resp(wload.done_resp),
      .resident(resident),
      .image_tile(image_tile),
      .failed(weight_failed),
      .active(weight_active),
      .finish_pulse(weight_finish),
      .finish_slot(weight_finish_slot),
      .fail_pulse(weight_fail),
      .fail_slot(weight_fail_slot),
      .fail_detail(weight_fail_detail)
  );

  pgn_cmd_barrier #(
      .ENGINES(ENGINES)
  ) u_barrier (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(barrier_req),
      .req_prog_slot(barrier_slot),
      .req_layer(barrier_layer),
      .layer_done(barrier_done),
      .grant(barrier_grant),
      .grant_image_tile(barrier_tile),
      .grant_fault(barrier_fault),
      .resident(resident),
      .image_tile(image_tile),
      .failed(weight_failed),
      .accept(accept),
      .accept_slot(accept_slot),
      .accept_layers(accept_layers),
      .accept_conv(accept_conv),
      .accept_lead(host.barrier_lead),
      .in_layer(layer_active),
      .in_conv(conv_active)
  );

  // --------------------------------------------------------------------------
  // Graphs

  pgn_cmd_graph_fetch u_graph_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .job_valid(graph_job_valid),
      .job_ready(graph_job_ready),
      .job(graph_job),
      .failed(weight_failed),
      .read_valid(graph_read_valid),
      .read_ready(graph_read_ready),
      .read_addr(graph_read_addr),
      .read_beats(graph_read_beats),
      .read_request(graph_read_request),
      .response_valid(rd.rsp_valid && response_kind == READ_GRAPH),
      .response_request(rd.rsp_tag[DESC_REQ_W-1:0]),
      .response_data(rd.rsp_data),
      .response_beat(rd.rsp_beat),
      .response_resp(rd.rsp_resp),
      .insert_valid(insert_valid),
      .insert_ready(insert_ready),
      .insert_graph(insert_graph),
      .window_slot(window_slot),
      .input_done(input_done),
      .hold(window_hold),
      .flush(window_flush),
      .flush_valid(flush_valid),
      .flush_ready(flush_ready),
      .flush_index(flush_index),
      .window_empty(window_empty),
      .record_valid(front_record_valid),
      .record_ready(front_record_ready),
      .record(front_record),
      .frontend_done(frontend_done),
      .frontend_slot(frontend_slot),
      .busy(graph_busy)
  );

  pgn_cmd_window #(
      .ENGINES(ENGINES)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .insert_valid(insert_valid),
      .insert_ready(insert_ready),
      .insert_graph(insert_graph),
      .prog_slot(window_slot),
      .input_done(input_done),
      .hold(window_hold),
      .flush(window_flush),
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

  // --------------------------------------------------------------------------
  // Records and completions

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
      .weight_fail_detail(weight_fail_detail),
      .weight_done(weight_finish),
      .weight_done_slot(weight_finish_slot),
      .busy(record_busy),
      .front_valid(front_record_valid),
      .front_ready(front_record_ready),
      .front_record(front_record),
      .done_valid(done_valid),
      .done_ready(done_ready),
      .done(done),
      .done_taken(done_taken),
      .done_slot(done_slot),
      .write_valid(wr.req_valid),
      .write_ready(wr.req_ready),
      .write_addr(wr.req_addr),
      .write_tag(wr.req_tag),
      .data_valid(wr.data_valid),
      .data_ready(wr.data_ready),
      .data(wr.data),
      .data_strb(wr.data_strb),
      .write_done(wr.done_valid),
      .write_done_tag(wr.done_tag),
      .write_done_resp(wr.done_resp),
      .cq_base(host.cq_base),
      .cq_size(host.cq_size),
      .cq_prod(host.cq_prod),
      .cq_cons(host.cq_cons),
      .cq_push(host.cq_push),
      .job_event(host.job_event),
      .graph_event(host.graph_event),
      .errlog_valid(host.errlog_valid),
      .errlog_ready(host.errlog_ready),
      .errlog(host.errlog)
  );

  assign wr.req_beats = MEM_REQ_BEATS_W'(1);
  assign wr.req_wave  = '0;
  assign wr.data_last = 1'b1;

  // --------------------------------------------------------------------------
  // Engine ports

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    assign dispatch[engine].wave_valid = wave_valid[engine];
    assign dispatch[engine].wave = wave;
    assign dispatch[engine].done_ready = rst_n && done_ready[engine];
    assign wave_ready[engine] = dispatch[engine].wave_ready;
    assign done_valid[engine] = dispatch[engine].done_valid;
    assign done[engine] = dispatch[engine].done;

    assign barrier_req[engine] = barrier[engine].req_valid;
    assign barrier_slot[engine] = barrier[engine].req_prog_slot;
    assign barrier_layer[engine] = barrier[engine].req_layer;
    assign barrier_done[engine] = barrier[engine].layer_done;
    assign barrier[engine].grant = barrier_grant[engine];
    assign barrier[engine].grant_image_tile = barrier_tile[engine];
    assign barrier[engine].grant_fault = barrier_fault[engine];

    // Idle, MAC and barrier-idle reports go to the counters at the top
    assign engine_unused[engine] = ^{dispatch[engine].idle, dispatch[engine].mac_count,
                                     dispatch[engine].barrier_idle, barrier[engine].waiting};
  end

  // Response fields the command processor does not use
  logic unused_proc;
  assign unused_proc = ^{engine_unused, rd.rsp_wave, rd.rsp_last, wr.done_wave, graph_busy,
                         rd.rsp_tag[MEM_TAG_W-TAG_KIND_W-1:DESC_REQ_W]};

endmodule

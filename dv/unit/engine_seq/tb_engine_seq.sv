// Engine sequencer testbench

module tb_engine_seq;
  import pgn_pkg::*;
  import tb_seq_plan::*;

  localparam int unsigned Waves = 1 << WAVE_W;
  localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN);
  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned AllGraphs = GraphCount + FailGraphCount;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  // Fail a run that hangs, since the dispatch loop waits for every wave
  always @(posedge clk) begin
    if (cycle == CycleLimit + 20000) begin
      $display("ERROR: cycle watchdog at cycle %0d", cycle);
      $display("RESULT: FAIL (1 errors)");
      $fatal(1, "tb_engine_seq hung");
    end
  end

  pgn_dispatch_if dispatch ();
  pgn_barrier_if barrier ();
  pgn_job_if job ();
  pgn_pass_if gemm_ctrl ();
  pgn_pass_if route_ctrl ();
  pgn_fbuf_if feature_port[6] ();
  pgn_fbuf_if gvec_port[5] ();
  pgn_wtile_if gemm_tile ();
  pgn_wtile_if routed_tile ();
  pgn_wtile_if wtile ();
  pgn_mem_wr_if wr ();

  // Edge processor and write-back wiring
  logic load_start;
  wave_t load_wave;
  logic load_buf;
  logic [FEAT_ADDR_W-1:0] load_base;
  logic [2:0] load_wpn;
  logic [WAVE_W-1:0] load_wave_id;
  logic load_busy;
  logic load_done;
  err_code_e load_code[GRAPHS_PER_WAVE];
  logic [31:0] load_detail[GRAPHS_PER_WAVE];
  logic [GRAPHS_PER_WAVE-1:0] load_overflow;
  logic flush;
  logic [WAVE_W-1:0] flush_wave;
  logic [Waves-1:0] wave_end;
  logic slot_fetch_start;
  logic slot_fetch_buf;
  logic slot_fetch_table_buf;
  logic slot_fetch_prog_slot;
  logic [LAYER_W-1:0] slot_fetch_layer;
  logic [WAVE_W-1:0] slot_fetch_wave;
  logic slot_fetch_done;
  logic [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow;
  logic [GRAPHS_PER_WAVE-1:0] slot_fetch_error;
  err_code_e slot_fetch_code[GRAPHS_PER_WAVE];
  logic [31:0] slot_fetch_detail[GRAPHS_PER_WAVE];
  logic wb_start;
  logic [WAVE_W-1:0] wb_wave;
  logic wb_graph_out;
  logic [2:0] wb_wpn;
  logic [7:0] wb_out_width;
  logic [FEAT_ADDR_W-1:0] wb_base;
  logic wb_gvec_buf;
  logic [GRAPHS_PER_WAVE-1:0] wb_live;
  logic [GRAPHS_PER_WAVE-1:0][NODE_W-1:0] wb_node_base;
  logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] wb_nodes;
  logic [GRAPHS_PER_WAVE-1:0][BEAT_ADDR_W-1:0] wb_out_addr;
  logic wb_stop;
  logic wb_busy;
  logic wb_data_done;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_complete;
  err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_code;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] wb_offset;
  logic unit_flush;
  logic units_quiet;
  logic units_flush_q;
  logic units_rst_n;

  pgn_engine_seq #(
      .WATCHDOG_CHUNK_ITEM_CYCLES(ChunkItemCycles)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .barrier(barrier),
      .job(job),
      .gemm_ctrl(gemm_ctrl),
      .route_ctrl(route_ctrl),
      .mac_count(10'd0),
      .wdog_mem_term(WDOG_MEM_TERM_W'(WdogMemTerm)),
      .unit_flush(unit_flush),
      .units_quiet(units_quiet),
      .load_start(load_start),
      .load_wave(load_wave),
      .load_buf(load_buf),
      .load_base(load_base),
      .load_wpn(load_wpn),
      .load_wave_id(load_wave_id),
      .load_busy(load_busy),
      .load_done(load_done),
      .load_code(load_code),
      .load_detail(load_detail),
      .load_overflow(load_overflow),
      .flush(flush),
      .flush_wave(flush_wave),
      .wave_end(wave_end),
      .slot_fetch_start(slot_fetch_start),
      .slot_fetch_buf(slot_fetch_buf),
      .slot_fetch_table_buf(slot_fetch_table_buf),
      .slot_fetch_prog_slot(slot_fetch_prog_slot),
      .slot_fetch_layer(slot_fetch_layer),
      .slot_fetch_wave(slot_fetch_wave),
      .slot_fetch_done(slot_fetch_done),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .wb_start(wb_start),
      .wb_wave(wb_wave),
      .wb_graph_out(wb_graph_out),
      .wb_wpn(wb_wpn),
      .wb_out_width(wb_out_width),
      .wb_base(wb_base),
      .wb_gvec_buf(wb_gvec_buf),
      .wb_live(wb_live),
      .wb_node_base(wb_node_base),
      .wb_nodes(wb_nodes),
      .wb_out_addr(wb_out_addr),
      .wb_stop(wb_stop),
      .wb_busy(wb_busy),
      .wb_data_done(wb_data_done),
      .wb_complete(wb_complete),
      .wb_code(wb_code),
      .wb_offset(wb_offset)
  );

  pgn_feature_buf #(
      .PORTS(6)
  ) u_feature_buf (
      .clk(clk),
      .rst_n(rst_n),
      .port_flush(units_rst_n ? 6'b000000 : 6'b011110),
      .port(feature_port)
  );

  pgn_gvec_store #(
      .PORTS(5)
  ) u_gvec_store (
      .clk  (clk),
      .rst_n(rst_n),
      .port (gvec_port)
  );

  pgn_writeback u_writeback (
      .clk(clk),
      .rst_n(rst_n),
      .start(wb_start),
      .start_wave(wb_wave),
      .start_graph_out(wb_graph_out),
      .start_wpn(wb_wpn),
      .start_out_width(wb_out_width),
      .start_base(wb_base),
      .start_gvec_buf(wb_gvec_buf),
      .start_live(wb_live),
      .start_node_base(wb_node_base),
      .start_nodes(wb_nodes),
      .start_out_addr(wb_out_addr),
      .stop(wb_stop),
      .flush(flush),
      .flush_wave(flush_wave),
      .busy(wb_busy),
      .data_done(wb_data_done),
      .graph_complete(wb_complete),
      .graph_code(wb_code),
      .graph_offset(wb_offset),
      .fbuf_rd(feature_port[5]),
      .gvec_rd(gvec_port[4]),
      .wr(wr)
  );

  pgn_wtile_mux u_wtile_mux (
      .clk(clk),
      .rst_n(rst_n),
      .gemm(gemm_tile),
      .routed(routed_tile),
      .tile(wtile),
      .idle(units_quiet)
  );

  // Hold the stand-ins in reset during a flush, as the engine does
  always_ff @(posedge clk) begin
    if (!rst_n) units_flush_q <= 1'b0;
    else units_flush_q <= unit_flush;
  end

  assign units_rst_n = rst_n && !units_flush_q;

  // Stand-ins for the edge processor, the GEMM and the routed block
  tb_edge_stub u_edge (
      .clk(clk),
      .rst_n(rst_n),
      .load_start(load_start),
      .load_wave(load_wave),
      .load_buf(load_buf),
      .load_base(load_base),
      .load_wpn(load_wpn),
      .load_wave_id(load_wave_id),
      .load_busy(load_busy),
      .load_done(load_done),
      .load_code(load_code),
      .load_detail(load_detail),
      .load_overflow(load_overflow),
      .flush(flush),
      .flush_wave(flush_wave),
      .wave_end(wave_end),
      .slot_fetch_start(slot_fetch_start),
      .slot_fetch_buf(slot_fetch_buf),
      .slot_fetch_table_buf(slot_fetch_table_buf),
      .slot_fetch_prog_slot(slot_fetch_prog_slot),
      .slot_fetch_layer(slot_fetch_layer),
      .slot_fetch_done(slot_fetch_done),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .enc_wr(feature_port[0])
  );

  tb_unit_stub #(
      .ROUTED(1'b0)
  ) u_gemm (
      .clk(clk),
      .rst_n(units_rst_n),
      .ctrl(gemm_ctrl),
      .in_rd(feature_port[1]),
      .out_wr(feature_port[2]),
      .gvec_wr(gvec_port[1]),
      .wtile(gemm_tile)
  );

  tb_unit_stub #(
      .ROUTED(1'b1)
  ) u_routed (
      .clk(clk),
      .rst_n(units_rst_n),
      .ctrl(route_ctrl),
      .in_rd(feature_port[3]),
      .out_wr(feature_port[4]),
      .gvec_wr(gvec_port[3]),
      .wtile(routed_tile)
  );

  // Count the GEMM starts under a running route stage, without and after a GEMM stage
  int unsigned early_under_route = 0;
  int unsigned early_after_gemm = 0;

  always @(posedge clk) begin
    if (units_rst_n && gemm_ctrl.start && u_routed.running) begin
      if (dut.u_compute.gemm_run) early_after_gemm++;
      else early_under_route++;
    end
  end

  // Barrier hold of the failed-job case
  bit holding_barrier = 0;
  bit release_barrier = 0;

  // Each wave ends once, after every graph of it was reported
  int unsigned wave_ends = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < Waves; c++) begin
        if (wave_end[c]) begin
          wave_ends++;
          if (dut.graph_valid[c] == '0 || (dut.graph_valid[c] & ~dut.reported[c]) != '0) begin
            $display("ERROR %0t: wave end of context %0d with graphs %b, reported %b", $time, c,
                     dut.graph_valid[c], dut.reported[c]);
            errors++;
          end
        end
      end
    end
  end

  // Unused graph vector ports
  initial begin
    gvec_port[0].req_valid = 0;
    gvec_port[0].req_write = 0;
    gvec_port[0].req_addr  = '0;
    gvec_port[0].req_half  = 2'b11;
    gvec_port[0].req_wdata = '0;
    gvec_port[2].req_valid = 0;
    gvec_port[2].req_write = 0;
    gvec_port[2].req_addr  = '0;
    gvec_port[2].req_half  = 2'b11;
    gvec_port[2].req_wdata = '0;
  end

  // --------------------------------------------------------------------------
  // Graphs, waves and expected results

  typedef struct {
    int unsigned nodes;
    int unsigned edges;
    int unsigned prog;
    int unsigned wave;
    int unsigned partner;
    bit paired;
    err_code_e expected;
    bit check_overflow;
    bit expected_overflow;
    bit done;
    err_code_e code;
    bit overflow;
    logic [31:0] detail;
    int unsigned watchdog_phase;
    int unsigned writes_open;
    int unsigned beats;
    bit write_failed;
    axi_resp_e failed_resp;
    logic [BEAT_ADDR_W-1:0] failed_addr;
  } graph_t;

  graph_t graphs[AllGraphs];
  wave_t waves[$];
  wave_t fail_waves[$];

  function automatic int unsigned out_words(input int unsigned prog);
    return prog == 0 ? (WidthA + 31) / 32 : (WidthB + 31) / 32;
  endfunction

  function automatic int unsigned output_beats(input int unsigned graph);
    return graphs[graph].prog == 0 ? graphs[graph].nodes * out_words(0) : out_words(1);
  endfunction

  // Expected word w of row n (a node, or the graph vector)
  function automatic logic [WORD_W-1:0] expected_word(input int unsigned graph,
                                                      input int unsigned n, input int unsigned w);
    logic [WORD_W-1:0] word;
    word = '0;
    for (int unsigned lane = 0; lane < 32; lane++) begin
      int unsigned f;
      logic [15:0] value;
      f = 32 * w + lane;
      value = '0;
      if (graphs[graph].prog == 0) begin
        if (f < WidthA) begin
          value = encoding(graph, n, f) * 16'd3 + 16'(f + 1) + 16'd5;
          value = value * 16'd3 + 16'd9;
          value = (value + 16'(f + 1)) * 16'd3 + 16'd9;
          value = value + 16'(f + 1);
        end
      end else if (f < WidthB) begin
        for (int unsigned node = 0; node < graphs[graph].nodes; node++) begin
          value = value + encoding(graph, node, f);
        end
      end
      word[lane*16+:16] = value;
    end
    return word;
  endfunction

  task automatic plan_graphs();
    int unsigned graph;
    graph = 0;
    for (int unsigned g = 0; g < AllGraphs; g++) begin
      graphs[g].nodes = $urandom_range(MaxGraphNodes, 1);
      graphs[g].edges = $urandom_range(MaxGraphEdges, 0);
      graphs[g].prog = (g < FirstGraphB) ? 0 : 1;
      graphs[g].done = 0;
      graphs[g].writes_open = 0;
      graphs[g].beats = 0;
      graphs[g].write_failed = 0;
    end
    // A few large graphs to fill the feature memory
    graphs[5].nodes  = 64;
    graphs[31].nodes = 64;
    // Write-fault graphs whose slots hold more than 45 lines
    graphs[7].nodes  = 40;
    graphs[29].nodes = 40;
    while (graph < GraphCount) begin
      wave_t wave;
      bit pair;
      wave = '0;
      pair = (graph + 1 < GraphCount) && (graphs[graph].prog == graphs[graph+1].prog) &&
          (graphs[graph].nodes + graphs[graph+1].nodes <= 64) && ($urandom_range(3) != 0) &&
          (graph != AloneFaultGraph) && (graph + 1 != AloneFaultGraph);
      wave.prog_slot = graphs[graph].prog[0];
      for (int unsigned g = 0; g < (pair ? 2 : 1); g++) begin
        int unsigned index;
        index = graph + g;
        wave.graph_valid[g] = 1'b1;
        wave.graphs[g].graph_index = index;
        wave.graphs[g].num_nodes = NODE_COUNT_W'(graphs[index].nodes);
        wave.graphs[g].num_edges = EDGE_COUNT_W'(graphs[index].edges);
        wave.graphs[g].num_slots = SLOT_COUNT_W'(4);
        wave.graphs[g].node_base = (g == 0) ? '0 : NODE_W'(graphs[graph].nodes);
        wave.graphs[g].slot_base = (g == 0) ? '0 : SLOT_W'(4);
        wave.graphs[g].rowptr_addr = BEAT_ADDR_W'(index * 1000);
        wave.graphs[g].out_addr = out_addr(index);
        graphs[index].wave = waves.size();
        graphs[index].paired = pair;
        graphs[index].partner = pair ? graph + 1 - g : index;
      end
      waves.push_back(wave);
      graph += pair ? 2 : 1;
    end

    // Expected codes
    for (int unsigned g = 0; g < GraphCount; g++) begin
      bit wave_hang_load;
      bit wave_slow;
      bit wave_stall;
      wave_hang_load = (g == HangLoadGraph) || (graphs[g].paired && graphs[g].partner == HangLoadGraph);
      wave_slow = (g == SlowGemmGraph) || (graphs[g].paired && graphs[g].partner == SlowGemmGraph);
      // The write-back of the stalled graph's wave stops, so a partner written after it faults
      wave_stall = (g == StallWriteGraph) ||
          (graphs[g].paired && graphs[g].partner == StallWriteGraph && g > StallWriteGraph);
      graphs[g].check_overflow = 0;
      graphs[g].watchdog_phase = wave_hang_load ? 31 : (wave_slow ? 30 : 29);
      if (wave_hang_load) begin
        graphs[g].expected = ERR_WATCHDOG;
      end else if (load_fault(g)) begin
        graphs[g].expected = ERR_COL_RANGE;
      end else if (fill_fault(g)) begin
        graphs[g].expected = ERR_FILL_SLVERR;
      end else if (wave_slow || wave_stall || g == HangWriteGraph) begin
        graphs[g].expected = ERR_WATCHDOG;
      end else if (write_fault(g) || g == ReorderWriteGraph) begin
        graphs[g].expected = ERR_WRITE_SLVERR;
        graphs[g].check_overflow = 1;
      end else begin
        graphs[g].expected = ERR_NONE;
        graphs[g].check_overflow = 1;
      end
      graphs[g].expected_overflow = plan_load_overflow(g) || pass_overflow(g);
    end

    // Waves of failed jobs
    for (int unsigned g = GraphCount; g < AllGraphs; g++) begin
      graphs[g].nodes = $urandom_range(30, 1);
      graphs[g].prog = (g == OtherSlotGraph || g >= QueuedEndGraph) ? 0 : 1;
      graphs[g].check_overflow = 1;
      graphs[g].expected_overflow = 0;
      graphs[g].expected = ERR_WEIGHT_BUS;
    end
    graphs[OtherSlotGraph].expected = ERR_NONE;
    graphs[HeldComputeGraph].expected = ERR_NONE;
    graphs[OwnFaultGraph].expected = ERR_COL_RANGE;
    graphs[OwnFaultGraph].check_overflow = 0;
    fail_waves.push_back(make_wave(FailHangGraph, 1));
    fail_waves.push_back(make_wave(FailLateGraph, 2));
    fail_waves.push_back(make_wave(OtherSlotGraph, 1));
    fail_waves.push_back(make_wave(HeldComputeGraph, 1));
    fail_waves.push_back(make_wave(QueuedEndGraph, 2));
    $display("tb_engine_seq: %0d graphs in %0d waves, then %0d graphs of failed jobs in %0d waves",
             GraphCount, waves.size(), FailGraphCount, fail_waves.size());
  endtask

  function automatic wave_t make_wave(input int unsigned first, input int unsigned count);
    wave_t wave;
    wave = '0;
    wave.prog_slot = graphs[first].prog[0];
    for (int unsigned g = 0; g < count; g++) begin
      int unsigned index;
      index = first + g;
      wave.graph_valid[g] = 1'b1;
      wave.graphs[g].graph_index = index;
      wave.graphs[g].num_nodes = NODE_COUNT_W'(graphs[index].nodes);
      wave.graphs[g].num_edges = EDGE_COUNT_W'(graphs[index].edges);
      wave.graphs[g].num_slots = SLOT_COUNT_W'(4);
      wave.graphs[g].node_base = (g == 0) ? '0 : NODE_W'(graphs[first].nodes);
      wave.graphs[g].slot_base = (g == 0) ? '0 : SLOT_W'(4);
      wave.graphs[g].rowptr_addr = BEAT_ADDR_W'(index * 1000);
      wave.graphs[g].out_addr = out_addr(index);
      graphs[index].paired = count == 2;
      graphs[index].partner = (count == 2) ? first + 1 - g : index;
    end
    return wave;
  endfunction

  // --------------------------------------------------------------------------
  // Command processor model

  task automatic broadcast(input int unsigned slot, input int unsigned index,
                           input logic [WORD_W-1:0] data);
    job.load_valid = 1;
    job.load_slot  = slot[0];
    job.load_index = JOB_WORD_W'(index);
    job.load_data  = data;
    @(posedge clk);
    #1;
    job.load_valid = 0;
  endtask

  initial begin
    job.load_valid = 0;
    job.load_slot = 0;
    job.load_index = '0;
    job.load_data = '0;
    job.slot_epoch = '0;
    job.epoch = '0;
    job.epoch_start = 0;
    job.slot_failed = '0;
    dispatch.wave_valid = 0;
    dispatch.wave = '0;
    dispatch.done_ready = 0;
  end

  task automatic run_dispatch();
    broadcast(0, 0, program_header(0));
    for (int unsigned p = 0; p < PassesA; p++) broadcast(0, p + 1, program_pass(0, p));
    broadcast(1, 0, program_header(1));
    broadcast(1, 1, program_pass(1, 0));
    // Table words of the edge processor are ignored by the sequencer
    broadcast(0, 33, '1);
    foreach (waves[w]) begin
      repeat ($urandom_range(20)) @(posedge clk);
      #1;
      dispatch_wave(waves[w]);
    end
    $display("tb_engine_seq: every wave dispatched at cycle %0d", cycle);
  endtask

  task automatic dispatch_wave(input wave_t wave);
    dispatch.wave_valid = 1;
    dispatch.wave = wave;
    do @(posedge clk); while (!dispatch.wave_ready);
    #1;
    dispatch.wave_valid = 0;
    dispatch.wave = '0;
  endtask

  // Context of a graph's wave, or -1
  function automatic int context_of(input int unsigned graph);
    for (int unsigned c = 0; c < Waves; c++) begin
      if (dut.state[c] != 0 && dut.graph_valid[c][0] && dut.graph_index[c][0] == graph) begin
        return c;
      end
    end
    return -1;
  endfunction

  // Wait for a wave end of a context, at most a few cycles from now
  task automatic expect_wave_end(input int wave_context, input int unsigned limit,
                                 input string what);
    int unsigned start;
    start = cycle;
    while (cycle - start <= limit && !(wave_context >= 0 && wave_end[wave_context])) begin
      @(posedge clk);
      #1;
    end
    if (wave_context < 0 || !wave_end[wave_context]) begin
      $display("ERROR %0t: no wave end for %s within %0d cycles", $time, what, limit);
      errors++;
    end else begin
      $display("tb_engine_seq: %s ended %0d cycles after the flag or dispatch", what,
               cycle - start);
    end
  endtask

  task automatic wait_done(input int unsigned graph);
    int unsigned start;
    start = cycle;
    while (!graphs[graph].done && cycle - start < 50000) @(posedge clk);
    if (!graphs[graph].done) begin
      $display("ERROR %0t: graph %0d not done", $time, graph);
      errors++;
    end
  endtask

  // Failed jobs end their waves that have not reached compute
  task automatic run_failed_slots();
    int ended_context;
    int queued_context;
    int held_context;

    // A slot 1 load that never finishes, ended by the flag
    @(posedge clk);
    #1;
    dispatch_wave(fail_waves[0]);
    while (!u_edge.load_running) @(posedge clk);
    repeat (10) @(posedge clk);
    ended_context = context_of(FailHangGraph);
    #1;
    job.slot_failed[1] = 1'b1;
    $display("tb_engine_seq: slot 1 fails at cycle %0d with graph %0d loading in context %0d",
             cycle, FailHangGraph, ended_context);
    expect_wave_end(ended_context, 4, "the loading wave");
    wait_done(FailHangGraph);

    // A slot 1 pair dispatched under the flag, then a slot 0 wave that runs
    #1;
    dispatch_wave(fail_waves[1]);
    expect_wave_end(context_of(FailLateGraph), 6, "the wave dispatched under the flag");
    #1;
    dispatch_wave(fail_waves[2]);
    wait_done(FailLateGraph);
    wait_done(FailLateGraph + 1);
    wait_done(OtherSlotGraph);
    #1;
    job.slot_failed[1] = 1'b0;

    // A queued slot 0 pair with one faulted graph behind a slot 1 wave at the barrier
    repeat (10) @(posedge clk);
    #1;
    dispatch_wave(fail_waves[3]);
    while (!holding_barrier) @(posedge clk);
    #1;
    dispatch_wave(fail_waves[4]);
    queued_context = context_of(QueuedEndGraph);
    while (queued_context < 0 || dut.state[queued_context] != 2) begin
      @(posedge clk);
      queued_context = context_of(QueuedEndGraph);
    end
    held_context = context_of(HeldComputeGraph);
    #1;
    job.slot_failed = '1;
    $display("tb_engine_seq: both slots fail at cycle %0d, context %0d queued, %0d at the barrier",
             cycle, queued_context, held_context);
    expect_wave_end(queued_context, 4, "the queued wave");
    repeat (200) @(posedge clk);
    if (held_context < 0 || dut.state[held_context] != 3 || dut.reported[held_context] != '0) begin
      $display("ERROR %0t: the computing wave of graph %0d was ended", $time, HeldComputeGraph);
      errors++;
    end
    if (graphs[QueuedEndGraph].done) begin
      $display("ERROR %0t: graph %0d completed before its wave left the compute queue", $time,
               QueuedEndGraph);
      errors++;
    end
    #1;
    release_barrier = 1;
    wait_done(HeldComputeGraph);
    wait_done(QueuedEndGraph);
    wait_done(OwnFaultGraph);
    #1;
    job.slot_failed = '0;
    $display("tb_engine_seq: %0d loads dropped at their wave's end", u_edge.dropped);
    if (u_edge.dropped != 2) begin
      $display("ERROR: %0d loads dropped, expected 2", u_edge.dropped);
      errors++;
    end
  endtask

  // Graph completions
  int unsigned dones = 0;
  always @(posedge clk) begin
    if (rst_n && dispatch.done_valid && dispatch.done_ready) begin
      int unsigned g;
      g = dispatch.done.graph_index;
      dones++;
      if (g >= AllGraphs) begin
        $display("ERROR %0t: done for unknown graph %0d", $time, g);
        errors++;
      end else if (graphs[g].done) begin
        $display("ERROR %0t: second done for graph %0d", $time, g);
        errors++;
      end else begin
        graphs[g].done = 1;
        graphs[g].code = dispatch.done.code;
        graphs[g].overflow = dispatch.done.overflow;
        graphs[g].detail = dispatch.done.detail;
        if (dispatch.done.code != ERR_WATCHDOG && graphs[g].writes_open != 0) begin
          $display("ERROR %0t: graph %0d done with %0d writes open", $time, g,
                   graphs[g].writes_open);
          errors++;
        end
        if (dispatch.done.prog_slot != graphs[g].prog[0]) begin
          $display("ERROR %0t: graph %0d done with program slot %0d", $time, g,
                   dispatch.done.prog_slot);
          errors++;
        end
      end
    end
    #1;
    dispatch.done_ready = ($urandom_range(99) < 80);
  end

  // Layer barrier
  int unsigned grants = 0;
  int unsigned layer_dones = 0;
  int unsigned withdrawals = 0;
  bit granted = 0;
  always @(posedge clk) begin
    if (rst_n && barrier.layer_done) begin
      layer_dones++;
      if (!granted) begin
        $display("ERROR %0t: layer done without a granted layer", $time);
        errors++;
      end
      granted = 0;
    end
    if (rst_n && barrier.req_valid && !barrier.grant) begin
      int unsigned delay;
      int graph;
      bit withdrawn;
      delay = $urandom_range(30, 1);
      graph = table_graph[dut.table_buf[dut.current]][0];
      if ((graph == LongBarrierGraph || table_graph[dut.table_buf[dut.current]][1] == LongBarrierGraph)
          && barrier.req_layer == 1) begin
        delay = LongBarrierCycles;
        $display("tb_engine_seq: holding layer 1 of graph %0d at the barrier for %0d cycles",
                 LongBarrierGraph, delay);
      end
      if (granted) begin
        $display("ERROR %0t: barrier request before the last layer was done", $time);
        errors++;
      end
      if (graph == HeldComputeGraph) begin
        $display("tb_engine_seq: holding graph %0d at the barrier", graph);
        holding_barrier = 1;
        while (!release_barrier) @(posedge clk);
        holding_barrier = 0;
        delay = 1;
      end
      withdrawn = 0;
      repeat (delay) begin
        @(posedge clk);
        // A wave left without live graphs withdraws its request, which then gets no grant
        if (!barrier.req_valid) begin
          withdrawn = 1;
          break;
        end
        if (!barrier.waiting) begin
          $display("ERROR %0t: barrier request not waiting", $time);
          errors++;
        end
      end
      if (withdrawn) begin
        withdrawals++;
        $display("tb_engine_seq: barrier request of layer %0d withdrawn at cycle %0d",
                 barrier.req_layer, cycle);
      end else begin
        #1;
        barrier.grant = 1;
        barrier.grant_image_tile = TILE_W'(100 * barrier.req_layer + 7 * barrier.req_prog_slot);
        barrier.grant_fault = 0;
        granted = 1;
        grants++;
        @(posedge clk);
        #1;
        barrier.grant = 0;
      end
    end
  end

  initial begin
    barrier.grant = 0;
    barrier.grant_image_tile = '0;
    barrier.grant_fault = 0;
  end

  // --------------------------------------------------------------------------
  // Weight buffer model

  typedef struct {
    logic [TILE_W-1:0] tile;
    int unsigned due;
  } tile_t;
  tile_t tile_queue[$];

  initial begin
    wtile.req_ready = 0;
    wtile.rsp_valid = 0;
    wtile.rsp_tile  = '0;
    wtile.rsp_data  = '0;
  end

  always @(posedge clk) begin
    tile_t item;
    if (rst_n && wtile.req_valid && wtile.req_ready) begin
      item.tile = wtile.req_tile;
      item.due  = cycle + $urandom_range(10, 2);
      tile_queue.push_back(item);
    end
    #1;
    wtile.req_ready = rst_n && ($urandom_range(99) < 60);
    wtile.rsp_valid = 0;
    if (tile_queue.size() != 0 && tile_queue[0].due <= cycle) begin
      item = tile_queue.pop_front();
      wtile.rsp_valid = 1;
      wtile.rsp_tile = item.tile;
      for (int unsigned r = 0; r < NUM_TREES; r++) begin
        wtile.rsp_data[r] = {16{item.tile, 22'h15a5a}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Memory write model

  typedef struct {
    logic [BEAT_ADDR_W-1:0] addr;
    int unsigned beats;
    logic [MEM_TAG_W-1:0] tag;
    logic [WAVE_W-1:0] wave;
    int graph;
  } write_t;

  // One burst response, and the request it belongs to
  typedef struct {
    int unsigned due;
    int unsigned request;
    axi_resp_e   resp;
    int unsigned beat;
  } response_t;

  // A request whose bursts await their responses
  typedef struct {
    write_t item;
    int unsigned pending;
    axi_resp_e resp;
    int unsigned beat;
  } open_write_t;

  write_t write_queue[$];
  response_t responses[$];
  open_write_t open_writes[int unsigned];
  int unsigned next_request = 0;
  logic [WORD_W-1:0] memory[logic [BEAT_ADDR_W-1:0]];
  int unsigned beat_index = 0;
  bit withheld = 0;
  bit stalled = 0;
  int unsigned stall_left = 0;
  // Order of events of the reordered-write graph: its first error, then the completions
  // of its second and first request
  int unsigned reorder_error_cycle = 0;
  int unsigned reorder_done_cycle[2] = '{0, 0};

  // Response of the burst holding a line of a graph's slot. A write-fault graph fails at
  // lines 20 and 45, or the last line of a smaller slot. The reordered-write graph fails
  // at line 16 (SLVERR) of its first request and line 96 (DECERR, beat 32) of its second.
  function automatic axi_resp_e line_resp(input int unsigned graph, input int unsigned line);
    int unsigned lines;
    lines = output_beats(graph);
    if (graph == ReorderWriteGraph) begin
      if (line == 16) return RESP_SLVERR;
      if (line == MEM_MAX_REQ_BEATS + 32) return RESP_DECERR;
      return RESP_OKAY;
    end
    if (!write_fault(graph)) return RESP_OKAY;
    if (lines <= 20) return (line == lines - 1) ? RESP_SLVERR : RESP_OKAY;
    return (line == 20 || line == 45) ? RESP_SLVERR : RESP_OKAY;
  endfunction

  // Latency of a burst. The reordered-write graph answers the failed burst of its first
  // request at once and the other bursts of that request late, so that its second request
  // completes first, with an error that returned after the first request's error.
  function automatic int unsigned burst_latency(input write_t item, input int unsigned start);
    int unsigned line;
    if (item.graph != ReorderWriteGraph) return $urandom_range(400, 1);
    line = int'(item.addr - out_addr(item.graph)) + start;
    if (line < MEM_MAX_REQ_BEATS) return (line == 16) ? 1 : 300;
    return $urandom_range(8, 2);
  endfunction

  // Cut a request into bursts as the memory engine does, at 16 beats and at pages, each
  // answered after its own latency
  task automatic answer_request(input write_t item);
    open_write_t entry;
    int unsigned start;
    entry.item = item;
    entry.pending = 0;
    entry.resp = RESP_OKAY;
    entry.beat = 0;
    start = 0;
    while (start < item.beats) begin
      response_t   response;
      int unsigned length;
      length = 64 - int'((item.addr + BEAT_ADDR_W'(start)) % 64);
      if (length > 16) length = 16;
      if (length > item.beats - start) length = item.beats - start;
      response.due = cycle + burst_latency(item, start);
      response.request = next_request;
      response.resp = RESP_OKAY;
      response.beat = start;
      if (item.graph >= 0) begin
        int unsigned line;
        line = int'(item.addr - out_addr(item.graph)) + start;
        for (int unsigned beat = 0; beat < length; beat++) begin
          axi_resp_e resp;
          resp = line_resp(item.graph, line + beat);
          if (resp != RESP_OKAY) response.resp = resp;
        end
      end
      responses.push_back(response);
      entry.pending++;
      start += length;
    end
    open_writes[next_request] = entry;
    next_request++;
  endtask

  initial begin
    wr.req_ready   = 0;
    wr.data_ready  = 0;
    wr.done_valid  = 0;
    wr.error_valid = 0;
    wr.done_tag    = '0;
    wr.done_wave   = '0;
    wr.done_resp   = RESP_OKAY;
    wr.done_beat   = '0;
  end

  always @(posedge clk) begin
    if (rst_n && wr.req_valid && wr.req_ready) begin
      write_t item;
      longint offset;
      item.addr = wr.req_addr;
      item.beats = wr.req_beats;
      item.tag = wr.req_tag;
      item.wave = wr.req_wave;
      offset = longint'(wr.req_addr) - longint'(OutBase);
      item.graph = int'(offset / StrideBeats);
      if (offset >= 0 && item.graph < AllGraphs) begin
        offset = longint'(wr.req_addr) - longint'(out_addr(item.graph));
      end
      if (offset < 0 || item.graph >= AllGraphs) begin
        $display("ERROR %0t: write to %h outside every output slot", $time, wr.req_addr);
        errors++;
        item.graph = -1;
      end else begin
        int unsigned graph;
        graph = item.graph;
        if (offset + item.beats > output_beats(graph)) begin
          $display("ERROR %0t: write of %0d beats at %h leaves the slot of graph %0d", $time,
                   item.beats, wr.req_addr, graph);
          errors++;
        end
        if (graphs[graph].expected inside {ERR_COL_RANGE, ERR_FILL_SLVERR, ERR_WEIGHT_BUS} ||
            graphs[graph].done) begin
          $display("ERROR %0t: write for graph %0d after its fault or done", $time, graph);
          errors++;
        end
        graphs[graph].writes_open++;
      end
      write_queue.push_back(item);
    end
    if (rst_n && wr.data_valid && wr.data_ready) begin
      if (write_queue.size() == 0) begin
        $display("ERROR %0t: write data without a request", $time);
        errors++;
      end else begin
        memory[write_queue[0].addr+BEAT_ADDR_W'(beat_index)] = wr.data;
        if (wr.data_strb !== '1) begin
          $display("ERROR %0t: partial write strobe", $time);
          errors++;
        end
        if (write_queue[0].graph >= 0) graphs[write_queue[0].graph].beats++;
        beat_index++;
        if (wr.data_last !== (beat_index == write_queue[0].beats)) begin
          $display("ERROR %0t: data_last %0b at beat %0d of %0d", $time, wr.data_last, beat_index,
                   write_queue[0].beats);
          errors++;
        end
        if (beat_index == write_queue[0].beats) begin
          write_t item;
          item = write_queue.pop_front();
          beat_index = 0;
          if (item.graph == HangWriteGraph && !withheld) begin
            withheld = 1;
            $display("tb_engine_seq: withholding a write response of graph %0d", item.graph);
          end else begin
            answer_request(item);
          end
        end
      end
    end
    #1;
    wr.req_ready  = rst_n && ($urandom_range(99) < 70);
    wr.data_ready = rst_n && ($urandom_range(99) < 75);
    // Hold the write data of one graph long enough for its wave to expire
    if (!stalled && write_queue.size() != 0 && write_queue[0].graph == StallWriteGraph) begin
      stalled = 1;
      stall_left = StallWriteCycles;
      $display("tb_engine_seq: stalling the write data of graph %0d", StallWriteGraph);
    end
    if (stall_left != 0) begin
      stall_left--;
      wr.data_ready = 0;
    end

    // Take one burst response a cycle, in any order among those due. A request's first
    // error is reported as it returns, and its completion comes with its last response.
    wr.done_valid  = 0;
    wr.error_valid = 0;
    for (int i = 0; i < responses.size(); i++) begin
      if (responses[i].due <= cycle) begin
        response_t   response;
        open_write_t entry;
        response = responses[i];
        responses.delete(i);
        entry = open_writes[response.request];
        wr.done_tag = entry.item.tag;
        wr.done_wave = entry.item.wave;
        if (response.resp != RESP_OKAY && entry.resp == RESP_OKAY) begin
          entry.resp = response.resp;
          entry.beat = response.beat;
          wr.error_valid = 1;
          // The detail word names the first error returned among the graph's writes
          if (entry.item.graph >= 0 && !graphs[entry.item.graph].write_failed) begin
            graphs[entry.item.graph].write_failed = 1;
            graphs[entry.item.graph].failed_resp  = entry.resp;
            graphs[entry.item.graph].failed_addr  = entry.item.addr + BEAT_ADDR_W'(entry.beat);
            if (entry.item.graph == ReorderWriteGraph) reorder_error_cycle = cycle;
          end
        end
        wr.done_resp = entry.resp;
        wr.done_beat = (MEM_REQ_BEATS_W - 1)'(entry.beat);
        entry.pending--;
        if (entry.pending == 0) begin
          wr.done_valid = 1;
          if (entry.item.graph >= 0) graphs[entry.item.graph].writes_open--;
          if (entry.item.graph == ReorderWriteGraph) begin
            reorder_done_cycle[(entry.item.addr-out_addr(ReorderWriteGraph))/MEM_MAX_REQ_BEATS] =
                cycle;
          end
          open_writes.delete(response.request);
        end else begin
          open_writes[response.request] = entry;
        end
        break;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run and check

  task automatic check_results();
    int unsigned compared;
    int unsigned by_code[string];
    int unsigned inner_bursts_named;
    compared = 0;
    inner_bursts_named = 0;
    for (int unsigned g = 0; g < AllGraphs; g++) begin
      if (graphs[g].done) by_code[graphs[g].code.name()]++;
      if (!graphs[g].done) begin
        $display("ERROR: graph %0d never completed", g);
        errors++;
        continue;
      end
      if (graphs[g].code != graphs[g].expected) begin
        $display("ERROR: graph %0d code %s, expected %s", g, graphs[g].code.name(),
                 graphs[g].expected.name());
        errors++;
      end
      if (graphs[g].check_overflow && graphs[g].overflow != graphs[g].expected_overflow) begin
        $display("ERROR: graph %0d overflow %0b, expected %0b", g, graphs[g].overflow,
                 graphs[g].expected_overflow);
        errors++;
      end
      if (graphs[g].code == ERR_WEIGHT_BUS && graphs[g].detail != 0) begin
        $display("ERROR: graph %0d weight fault detail %h", g, graphs[g].detail);
        errors++;
      end
      if (graphs[g].code == ERR_COL_RANGE && graphs[g].detail != g) begin
        $display("ERROR: graph %0d load fault detail %0d", g, graphs[g].detail);
        errors++;
      end
      if (graphs[g].code == ERR_WATCHDOG &&
          graphs[g].detail[31:29] != 3'(1 << (graphs[g].watchdog_phase - 29))) begin
        $display("ERROR: graph %0d watchdog detail %h, expected the bit of phase %0d", g,
                 graphs[g].detail, graphs[g].watchdog_phase);
        errors++;
      end
      if (graphs[g].code == ERR_FILL_SLVERR && graphs[g].detail != fill_addr(g)) begin
        $display("ERROR: graph %0d fill fault detail %h, expected %h", g, graphs[g].detail,
                 fill_addr(g));
        errors++;
      end
      if (graphs[g].code == ERR_WRITE_SLVERR && (graphs[g].failed_addr - out_addr(
              g
          )) % MEM_MAX_REQ_BEATS != 0) begin
        inner_bursts_named++;
      end
      if (graphs[g].code inside {ERR_WRITE_SLVERR, ERR_WRITE_DECERR} &&
          graphs[g].detail != 32'(graphs[g].failed_addr)) begin
        $display("ERROR: graph %0d write fault detail %h, expected %h", g, graphs[g].detail,
                 graphs[g].failed_addr);
        errors++;
      end
      if (graphs[g].expected inside {ERR_NONE, ERR_WRITE_SLVERR}) begin
        int unsigned rows;
        int unsigned words;
        rows  = graphs[g].prog == 0 ? graphs[g].nodes : 1;
        words = out_words(graphs[g].prog);
        for (int unsigned n = 0; n < rows; n++) begin
          for (int unsigned w = 0; w < words; w++) begin
            logic [BEAT_ADDR_W-1:0] address;
            logic [WORD_W-1:0] expected;
            address  = out_addr(g) + BEAT_ADDR_W'(n * words + w);
            expected = expected_word(g, n, w);
            compared++;
            if (!memory.exists(address)) begin
              $display("ERROR: graph %0d row %0d word %0d never written", g, n, w);
              errors++;
            end else if (memory[address] !== expected) begin
              if (errors < 20) begin
                $display("ERROR: graph %0d row %0d word %0d\n  seen     %h\n  expected %h", g, n,
                         w, memory[address], expected);
              end
              errors++;
            end
          end
        end
      end else if (graphs[g].expected != ERR_WATCHDOG && graphs[g].beats != 0) begin
        $display("ERROR: faulted graph %0d wrote %0d beats", g, graphs[g].beats);
        errors++;
      end
    end
    // The reordered writes happened as planned: the first request's SLVERR returned first,
    // then the second request completed with its DECERR, and the first request last
    $display(
        "tb_engine_seq: reordered-write graph %0d, first error at cycle %0d, requests done at cycles %0d and %0d",
        ReorderWriteGraph, reorder_error_cycle, reorder_done_cycle[0], reorder_done_cycle[1]);
    if (graphs[ReorderWriteGraph].failed_addr != out_addr(
            ReorderWriteGraph
        ) + 16 || graphs[ReorderWriteGraph].failed_resp != RESP_SLVERR ||
            !(reorder_error_cycle < reorder_done_cycle[1] &&
              reorder_done_cycle[1] < reorder_done_cycle[0])) begin
      $display("ERROR: the writes of graph %0d did not return in the planned order",
               ReorderWriteGraph);
      errors++;
    end
    foreach (by_code[name]) $display("tb_engine_seq: %0d graphs with %s", by_code[name], name);
    $display("tb_engine_seq: %0d output words compared", compared);
    $display("tb_engine_seq: %0d write errors named a burst inside their request",
             inner_bursts_named);
    if (inner_bursts_named == 0) begin
      $display("ERROR: no write error named a burst after the first of its request");
      errors++;
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_engine_seq: seed %0d", seed);
    plan_graphs();
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;
    fork
      run_dispatch();
      begin
        while (dones < GraphCount && cycle < CycleLimit) begin
          repeat (1000) @(posedge clk);
          if (cycle % 20000 < 1000) begin
            $display("tb_engine_seq: cycle %0d, %0d of %0d graphs done", cycle, dones, GraphCount);
          end
        end
      end
    join
    run_failed_slots();
    repeat (2000) @(posedge clk);
    $display(
        "tb_engine_seq: %0d graphs done at cycle %0d, %0d grants, %0d layers done, %0d GEMM and %0d route passes, %0d tiles, %0d loads, %0d fetches",
        dones, cycle, grants, layer_dones, u_gemm.passes, u_routed.passes,
        u_gemm.tiles + u_routed.tiles, u_edge.loads, u_edge.fetches);
    if (!dispatch.idle) begin
      $display("ERROR: engine not idle at the end");
      errors++;
    end

    $display("tb_engine_seq: %0d GEMM starts under a route-only pass, %0d after a GEMM stage",
             early_under_route, early_after_gemm);
    if (early_under_route == 0 || early_after_gemm == 0) begin
      $display("ERROR: an early GEMM start of each kind is expected");
      errors++;
    end

    // Check that the slow GEMM pass was flushed and no context stayed behind a lost response
    $display("tb_engine_seq: %0d GEMM and %0d routed flushes, %0d barrier withdrawals",
             u_gemm.flushes, u_routed.flushes, withdrawals);
    if (u_gemm.flushes == 0) begin
      $display("ERROR: the slow GEMM pass of graph %0d was not flushed", SlowGemmGraph);
      errors++;
    end
    for (int unsigned c = 0; c < Waves; c++) begin
      if (dut.state[c] != 0) begin
        $display("ERROR: wave context %0d still in use at the end, state %0d", c, dut.state[c]);
        errors++;
      end
    end
    $display("tb_engine_seq: %0d wave ends for %0d waves", wave_ends,
             waves.size() + fail_waves.size());
    if (wave_ends != waves.size() + fail_waves.size()) begin
      $display("ERROR: %0d wave ends for %0d waves", wave_ends, waves.size() + fail_waves.size());
      errors++;
    end
    if (grants != layer_dones) begin
      $display("ERROR: %0d grants and %0d layers done", grants, layer_dones);
      errors++;
    end
    check_results();
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_engine_seq failed");
    end
    $finish;
  end

endmodule

// Engine sequencer

module pgn_engine_seq
  import pgn_pkg::*;
  import pgn_seq_pkg::*;
#(
    parameter int unsigned WATCHDOG_CHUNK_ITEM_CYCLES = WDOG_CHUNK_ITEM_CYCLES,
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN)
) (
    input logic clk,
    input logic rst_n,
    pgn_dispatch_if.engine dispatch,
    pgn_barrier_if.engine barrier,
    pgn_job_if.listener job,
    pgn_pass_if.sequencer gemm_ctrl,
    pgn_pass_if.sequencer route_ctrl,
    input logic [9:0] mac_count,
    input logic [WDOG_MEM_TERM_W-1:0] wdog_mem_term,
    // GEMM unit and routed block flush
    output logic unit_flush,
    input logic units_quiet,
    // Edge processor: graph load
    output logic load_start,
    output wave_t load_wave,
    output logic load_buf,
    output logic [FEAT_ADDR_W-1:0] load_base,
    output logic [2:0] load_wpn,
    output logic [WAVE_W-1:0] load_wave_id,
    input logic load_busy,
    input logic load_done,
    input err_code_e load_code[GRAPHS_PER_WAVE],
    input logic [31:0] load_detail[GRAPHS_PER_WAVE],
    input logic [GRAPHS_PER_WAVE-1:0] load_overflow,
    output logic flush,
    output logic [WAVE_W-1:0] flush_wave,
    output logic [Waves-1:0] wave_end,
    // Edge processor: slot fetch
    output logic slot_fetch_start,
    output logic slot_fetch_buf,
    output logic slot_fetch_table_buf,
    output logic slot_fetch_prog_slot,
    output logic [LAYER_W-1:0] slot_fetch_layer,
    output logic [WAVE_W-1:0] slot_fetch_wave,
    input logic slot_fetch_done,
    input logic [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow,
    input logic [GRAPHS_PER_WAVE-1:0] slot_fetch_error,
    input err_code_e slot_fetch_code[GRAPHS_PER_WAVE],
    input logic [31:0] slot_fetch_detail[GRAPHS_PER_WAVE],
    // Write-back
    output logic wb_start,
    output logic [WAVE_W-1:0] wb_wave,
    output logic wb_graph_out,
    output logic [2:0] wb_wpn,
    output logic [7:0] wb_out_width,
    output logic [FEAT_ADDR_W-1:0] wb_base,
    output logic wb_gvec_buf,
    output logic [GRAPHS_PER_WAVE-1:0] wb_live,
    output logic [GRAPHS_PER_WAVE-1:0][NODE_W-1:0] wb_node_base,
    output logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] wb_nodes,
    output logic [GRAPHS_PER_WAVE-1:0][BEAT_ADDR_W-1:0] wb_out_addr,
    output logic wb_stop,
    input logic wb_busy,
    input logic wb_data_done,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_complete,
    input err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_code,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] wb_offset
);

  localparam int unsigned ContextWidth = WAVE_W;
  localparam int unsigned Units = FEAT_WORDS / MAX_NODES;
  localparam int unsigned UnitWidth = $clog2(Units);
  localparam int unsigned Graphs = GRAPHS_PER_WAVE;

  // Wave contexts, indexed by wave id
  context_state_e state[Waves];
  logic [Waves-1:0] expired;
  logic [Waves-1:0] prog_slot;
  logic [Waves-1:0] table_buf;
  logic [Waves-1:0] gvec_buf;
  logic [Waves-1:0] gvec_held;
  logic [Waves-1:0][Graphs-1:0] graph_valid;
  logic [Waves-1:0][Graphs-1:0] reported;
  logic [Waves-1:0][Graphs-1:0] done_pending;
  logic [Waves-1:0][Graphs-1:0] overflow;
  logic [Waves-1:0][Graphs-1:0] live;
  logic [Waves-1:0] dead;
  logic [Waves-1:0] dead_seen;
  logic [PROGRAM_SLOTS-1:0] slot_failed;
  logic [Waves-1:0] end_now;
  logic [Waves-1:0] ended;
  logic [Waves-1:0] done_held;
  logic [Waves-1:0][Graphs-1:0] end_reported;
  logic [Waves-1:0][Graphs-1:0] done_request;
  err_code_e code[Waves][Graphs];
  logic [31:0] detail[Waves][Graphs];
  logic [31:0] graph_index[Waves][Graphs];
  logic [NODE_COUNT_W-1:0] nodes[Waves][Graphs];
  logic [NODE_W-1:0] node_base[Waves][Graphs];
  logic [BEAT_ADDR_W-1:0] out_addr[Waves][Graphs];
  logic [NODE_COUNT_W-1:0] wave_nodes[Waves];
  logic [NODE_COUNT_W-1:0] wave_split[Waves];
  logic [UnitWidth-1:0] region_unit[Waves][MAX_REGIONS];
  logic [Waves-1:0][MAX_REGIONS-1:0] region_held;
  logic [REGION_W-1:0] kept_region[Waves];

  // Events on the contexts
  logic [Waves-1:0][Graphs-1:0] overflow_now;
  logic [Waves-1:0][Graphs-1:0] overflow_seen;
  logic [Waves-1:0][Graphs-1:0] done_pick;
  logic [Waves-1:0] expire;
  logic weight_fault;
  logic [Waves-1:0] watchdog_run;
  logic [Waves-1:0] start_compute;
  logic [Waves-1:0] start_drain;
  logic [WDOG_MEM_TERM_W-1:0] mem_term;
  logic [Waves-1:0] retire_now;
  logic [Waves-1:0] taken;
  logic [Units-1:0] release_units;

  // Program store
  logic [PROGRAM_SLOTS-1:0][PASS_W-1:0] num_passes;
  logic [PROGRAM_SLOTS-1:0][REGION_W:0] num_regions;
  logic [PROGRAM_SLOTS-1:0][2:0] region_wpn;
  logic [PROGRAM_SLOTS-1:0] out_graph;
  logic [PROGRAM_SLOTS-1:0][REGION_W-1:0] out_region;
  logic [PROGRAM_SLOTS-1:0][7:0] out_width;
  logic [PROGRAM_SLOTS-1:0][LAYER_W:0] num_layers;
  logic pass_read;
  logic pass_read_ready;
  logic pass_slot;
  logic [PASS_W-1:0] pass_index;
  logic [PASS_W-1:0] pass_read_index;
  logic pass_valid;
  pass_t pass_word;

  // Region allocator
  logic alloc;
  logic [2:0] alloc_wpn;
  logic [7:0] alloc_available;
  logic [UnitWidth-1:0] alloc_first[8];
  logic compute_alloc;
  logic [2:0] compute_wpn;
  logic [REGION_W-1:0] region_index;

  // Shared buffers
  logic [1:0] table_busy;
  logic [1:0] gvec_busy;
  logic [1:0] table_release;
  logic [1:0] gvec_release;
  logic gvec_take;

  // Load
  logic wave_ready;
  logic [ContextWidth-1:0] load_context;
  logic [Waves-1:0] context_free;
  logic [ContextWidth-1:0] free_context;
  logic accept;
  logic [2:0] new_wpn;
  logic new_table_buf;
  logic load_end;
  logic flush_end;
  logic [Graphs-1:0] live_after_load;
  logic [NODE_COUNT_W-1:0] arm_nodes;
  logic [EDGE_COUNT_W-1:0] arm_edges;

  // Compute
  logic compute_queue_push;
  logic compute_queue_pop;
  logic compute_queue_valid;
  logic [ContextWidth-1:0] compute_queue_head;
  logic [ContextWidth-1:0] current;
  logic [LAYER_W-1:0] layer;
  logic allocating;
  logic counting;
  logic finish;
  logic [Graphs-1:0] pass_overflow;
  logic [ContextWidth-1:0] fetch_owner;

  // Drain
  logic drain_active;
  logic [ContextWidth-1:0] drain_context;
  logic drain_queue_pop;
  logic [ContextWidth-1:0] drain_queue_head;

  // --------------------------------------------------------------------------
  // Program store, allocator, watchdog and pass sequencing

  pgn_program_store u_program (
      .clk(clk),
      .rst_n(rst_n),
      .job(job),
      .num_passes(num_passes),
      .num_regions(num_regions),
      .region_wpn(region_wpn),
      .out_graph(out_graph),
      .out_region(out_region),
      .out_width(out_width),
      .num_layers(num_layers),
      .read_valid(pass_read),
      .read_ready(pass_read_ready),
      .read_slot(pass_slot),
      .read_pass(pass_read_index),
      .pass_valid(pass_valid),
      .pass_word(pass_word)
  );

  pgn_region_alloc u_regions (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .alloc_wpn(alloc_wpn),
      .available(alloc_available),
      .first_unit(alloc_first),
      .release_units(release_units),
      /* verilator lint_off PINCONNECTEMPTY */
      .busy_units()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Register the memory term, which a write may change at any time
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_term <= WDOG_MEM_TERM_RESET;
    end else begin
      mem_term <= wdog_mem_term;
    end
  end

  pgn_watchdog #(
      .CONTEXTS(Waves),
      .CHUNK_ITEM_CYCLES(WATCHDOG_CHUNK_ITEM_CYCLES)
  ) u_watchdog (
      .clk(clk),
      .rst_n(rst_n),
      .mem_term(mem_term),
      .arm(load_start),
      .arm_context(load_context),
      .arm_nodes(arm_nodes),
      .arm_edges(arm_edges),
      .arm_passes(num_passes[load_wave.prog_slot]),
      .arm_layers(num_layers[load_wave.prog_slot]),
      .arm_wpn(region_wpn[load_wave.prog_slot]),
      .start_compute(start_compute),
      .start_drain(start_drain),
      .run(watchdog_run),
      .disarm(retire_now | end_now | ended),
      .expire(expire)
  );

  pgn_seq_compute u_compute (
      .clk(clk),
      .rst_n(rst_n),
      .queue_valid(compute_queue_valid),
      .queue_head(compute_queue_head),
      .queue_pop(compute_queue_pop),
      .wave_taken(taken),
      .prog_slot(prog_slot),
      .table_buf(table_buf),
      .gvec_buf(gvec_buf),
      .live(live),
      .region_unit(region_unit),
      .wave_nodes(wave_nodes),
      .wave_split(wave_split),
      .num_passes(num_passes),
      .num_regions(num_regions),
      .region_wpn(region_wpn),
      .num_layers(num_layers),
      .pass_read(pass_read),
      .pass_slot(pass_slot),
      .pass_index(pass_index),
      .pass_read_index(pass_read_index),
      .pass_read_ready(pass_read_ready),
      .pass_valid(pass_valid),
      .pass_word(pass_word),
      .alloc_available(alloc_available),
      .alloc(compute_alloc),
      .alloc_wpn(compute_wpn),
      .region_index(region_index),
      .gvec_free(gvec_busy != 2'b11),
      .gvec_take(gvec_take),
      .current(current),
      .layer(layer),
      .allocating(allocating),
      .counting(counting),
      .finish(finish),
      .pass_overflow(pass_overflow),
      .weight_fault(weight_fault),
      .slot_fetch_start(slot_fetch_start),
      .slot_fetch_buf(slot_fetch_buf),
      .slot_fetch_table_buf(slot_fetch_table_buf),
      .slot_fetch_prog_slot(slot_fetch_prog_slot),
      .slot_fetch_layer(slot_fetch_layer),
      .slot_fetch_done(slot_fetch_done),
      .fetch_owner(fetch_owner),
      .slot_fetch_wave(slot_fetch_wave),
      .barrier(barrier),
      .gemm_ctrl(gemm_ctrl),
      .route_ctrl(route_ctrl),
      .unit_flush(unit_flush),
      .units_quiet(units_quiet)
  );

  // --------------------------------------------------------------------------
  // Context status

  for (genvar c = 0; c < Waves; c++) begin : g_status
    assign live[c] = graph_valid[c] & ~reported[c];
    assign dead[c] = (live[c] == '0);
    assign context_free[c] = (state[c] == CTX_FREE);
    assign taken[c] = accept && (free_context == ContextWidth'(c));
    assign wave_nodes[c] = graph_valid[c][1] ? NODE_COUNT_W'(node_base[c][1]) + nodes[c][1] :
        NODE_COUNT_W'(node_base[c][0]) + nodes[c][0];
    assign wave_split[c] = graph_valid[c][1] ? NODE_COUNT_W'(node_base[c][1]) : wave_nodes[c];
    // A region index the program does not have maps to region 0
    assign kept_region[c] = ((REGION_W + 1)'(out_region[prog_slot[c]]) <
                             num_regions[prog_slot[c]]) ? out_region[prog_slot[c]] : '0;
  end

  // --------------------------------------------------------------------------
  // Dispatch and load

  pgn_seq_load u_load (
      .clk(clk),
      .rst_n(rst_n),
      .wave_valid(dispatch.wave_valid),
      .wave(dispatch.wave),
      .wave_ready(wave_ready),
      .accept(accept),
      .free_context(free_context),
      .new_wpn(new_wpn),
      .new_table_buf(new_table_buf),
      .context_free(context_free),
      .table_busy(table_busy),
      .region_wpn(region_wpn),
      .alloc_available(alloc_available),
      .alloc_first(alloc_first),
      .allocating(allocating),
      .expired(expired),
      .dead(dead),
      .load_start(load_start),
      .load_wave(load_wave),
      .load_buf(load_buf),
      .load_base(load_base),
      .load_wpn(load_wpn),
      .load_wave_id(load_wave_id),
      .load_busy(load_busy),
      .load_done(load_done),
      .load_context(load_context),
      .load_end(load_end),
      .flush_end(flush_end),
      .arm_nodes(arm_nodes),
      .arm_edges(arm_edges)
  );

  assign dispatch.wave_ready = wave_ready;

  always_comb begin
    for (int unsigned g = 0; g < Graphs; g++) begin
      live_after_load[g] = live[load_context][g] && (load_code[g] == ERR_NONE);
    end
  end

  // Region 0 at dispatch, the others when compute starts, never in the same cycle
  assign alloc = accept || compute_alloc;
  assign alloc_wpn = accept ? new_wpn : compute_wpn;

  // --------------------------------------------------------------------------
  // Queue of waves to compute

  assign compute_queue_push = load_end && (live_after_load != '0);

  pgn_fifo #(
      .WIDTH(ContextWidth),
      .DEPTH(Waves)
  ) u_compute_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(compute_queue_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data(load_context),
      .out_valid(compute_queue_valid),
      .out_ready(compute_queue_pop),
      .out_data(compute_queue_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // --------------------------------------------------------------------------
  // Drain, one wave at a time

  pgn_seq_drain u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .finish(finish),
      .current(current),
      .dead(dead),
      .expired(expired),
      .prog_slot(prog_slot),
      .gvec_buf(gvec_buf),
      .live(live),
      .region_unit(region_unit),
      .kept_region(kept_region),
      .node_base(node_base),
      .nodes(nodes),
      .out_addr(out_addr),
      .out_graph(out_graph),
      .region_wpn(region_wpn),
      .out_width(out_width),
      .drain_queue_pop(drain_queue_pop),
      .drain_queue_head(drain_queue_head),
      .drain_active(drain_active),
      .drain_context(drain_context),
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
      .wb_data_done(wb_data_done)
  );

  // --------------------------------------------------------------------------
  // Resources released this cycle

  always_comb begin
    release_units = '0;
    table_release = '0;
    gvec_release  = '0;
    for (int unsigned c = 0; c < Waves; c++) begin
      logic [MAX_REGIONS-1:0] regions;
      regions = '0;

      // A load that leaves no live graph, or one that was flushed
      if ((load_end && (live_after_load == '0) || flush_end) &&
          (load_context == ContextWidth'(c))) begin
        regions = region_held[c];
        table_release[table_buf[c]] = 1'b1;
      end

      // The end of compute keeps only what the write-back reads
      if (finish && (current == ContextWidth'(c))) begin
        regions = region_held[c];
        if (!dead[c] && !out_graph[prog_slot[c]]) begin
          regions[kept_region[c]] = 1'b0;
        end
        table_release[table_buf[c]] = 1'b1;
        if (gvec_held[c] && (dead[c] || !out_graph[prog_slot[c]])) begin
          gvec_release[gvec_buf[c]] = 1'b1;
        end
      end

      // A drain that ends, or a wave that needs none
      if ((drain_active && wb_data_done && (drain_context == ContextWidth'(c))) ||
          (drain_queue_pop && dead[c] && (drain_queue_head == ContextWidth'(c)))) begin
        regions = region_held[c];
        if (gvec_held[c]) begin
          gvec_release[gvec_buf[c]] = 1'b1;
        end
      end

      for (int unsigned r = 0; r < MAX_REGIONS; r++) begin
        if (regions[r]) begin
          release_units = release_units |
              (((Units'(1) << region_wpn[prog_slot[c]]) - 1'b1) << region_unit[c][r]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Wave contexts and the reports of their graphs

  pgn_seq_context u_context (
      .clk(clk),
      .rst_n(rst_n),
      .wave(dispatch.wave),
      .taken(taken),
      .new_table_buf(new_table_buf),
      .new_wpn(new_wpn),
      .alloc_first(alloc_first),
      .load_context(load_context),
      .load_end(load_end),
      .flush_end(flush_end),
      .load_code(load_code),
      .load_detail(load_detail),
      .load_overflow(load_overflow),
      .live_after_load(live_after_load),
      .compute_queue_pop(compute_queue_pop),
      .compute_queue_head(compute_queue_head),
      .current(current),
      .pass_index(pass_index),
      .layer(layer),
      .counting(counting),
      .finish(finish),
      .compute_alloc(compute_alloc),
      .compute_wpn(compute_wpn),
      .region_index(region_index),
      .gvec_take(gvec_take),
      .new_gvec_buf(gvec_busy[0]),
      .weight_fault(weight_fault),
      .pass_overflow(pass_overflow),
      .slot_fetch_done(slot_fetch_done),
      .fetch_owner(fetch_owner),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .drain_queue_pop(drain_queue_pop),
      .drain_queue_head(drain_queue_head),
      .drain_context(drain_context),
      .wb_start(wb_start),
      .wb_data_done(wb_data_done),
      .wb_complete(wb_complete),
      .wb_code(wb_code),
      .wb_offset(wb_offset),
      .expire(expire),
      .slot_failed(slot_failed),
      .done_pick(done_pick),
      .out_graph(out_graph),
      .kept_region(kept_region),
      .live(live),
      .dead(dead),
      .state(state),
      .expired(expired),
      .prog_slot(prog_slot),
      .table_buf(table_buf),
      .gvec_buf(gvec_buf),
      .gvec_held(gvec_held),
      .graph_valid(graph_valid),
      .reported(reported),
      .done_pending(done_pending),
      .overflow(overflow),
      .overflow_now(overflow_now),
      .code(code),
      .detail(detail),
      .graph_index(graph_index),
      .nodes(nodes),
      .node_base(node_base),
      .out_addr(out_addr),
      .region_unit(region_unit),
      .region_held(region_held),
      .retire_now(retire_now),
      .start_compute(start_compute),
      .start_drain(start_drain),
      .watchdog_run(watchdog_run),
      .end_now(end_now),
      .ended(ended),
      .end_reported(end_reported)
  );

  // Shared buffer ownership
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_busy <= '0;
      gvec_busy  <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (accept && (new_table_buf == 1'(b))) begin
          table_busy[b] <= 1'b1;
        end else if (table_release[b]) begin
          table_busy[b] <= 1'b0;
        end
        if (gvec_take && (gvec_busy[0] == 1'(b))) begin
          gvec_busy[b] <= 1'b1;
        end else if (gvec_release[b]) begin
          gvec_busy[b] <= 1'b0;
        end
      end
    end
  end

  // Register the failed slots, which come from the command processor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_failed <= '0;
    end else begin
      slot_failed <= job.slot_failed;
    end
  end

  // Drop an expiring wave's late read data in the edge processor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush      <= 1'b0;
      flush_wave <= '0;
    end else begin
      flush <= 1'b0;
      for (int unsigned c = 0; c < Waves; c++) begin
        if (expire[c]) begin
          flush      <= 1'b1;
          flush_wave <= ContextWidth'(c);
        end
      end
    end
  end

  // Tell the edge processor of every wave whose last live graph was reported, by expiry
  // or otherwise, so that it ends the wave's slot fetch and load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead_seen <= '1;
      wave_end  <= '0;
    end else begin
      dead_seen <= dead;
      wave_end  <= dead & ~dead_seen;
    end
  end

  // --------------------------------------------------------------------------
  // Graph completions, one a cycle

  assign overflow_seen = (overflow | overflow_now) & ~end_reported;

  // Hold the completions of an ended wave until it has given back its regions and tables.
  // The last completion of a job frees its program slot, and the release reads the
  // slot's program header.
  for (genvar c = 0; c < Waves; c++) begin : g_done_held
    assign done_held[c] = ended[c] && (state[c] != CTX_RETIRE);
    assign done_request[c] = done_held[c] ? '0 : done_pending[c];
  end

  pgn_seq_done #(
      .WAVES(Waves)
  ) u_done (
      .clk(clk),
      .rst_n(rst_n),
      .pending(done_request),
      .pick(done_pick),
      .prog_slot(prog_slot),
      .graph_index(graph_index),
      .code(code),
      .overflow(overflow_seen),
      .detail(detail),
      .done_valid(dispatch.done_valid),
      .done_ready(dispatch.done_ready),
      .done(dispatch.done)
  );

  // Performance and idle
  assign dispatch.mac_count = mac_count;
  assign dispatch.barrier_idle = barrier.waiting;

  always_comb begin
    dispatch.idle = 1'b1;
    for (int unsigned c = 0; c < Waves; c++) begin
      // A wave whose every graph is reported and sent only waits for late write responses
      if ((state[c] != CTX_FREE) &&
          !((state[c] == CTX_RETIRE) && dead[c] && (done_pending[c] == '0))) begin
        dispatch.idle = 1'b0;
      end
    end
  end

endmodule

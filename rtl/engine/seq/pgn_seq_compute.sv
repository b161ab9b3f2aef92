// Pass sequencing of the computing wave

module pgn_seq_compute
  import pgn_pkg::*;
#(
    localparam int unsigned Waves = 1 << WAVE_W,
    localparam int unsigned ContextWidth = WAVE_W,
    localparam int unsigned UnitWidth = $clog2(FEAT_WORDS / MAX_NODES)
) (
    input logic clk,
    input logic rst_n,
    // Loaded waves in dispatch order
    input logic queue_valid,
    input logic [ContextWidth-1:0] queue_head,
    output logic queue_pop,
    // The waves
    input logic [Waves-1:0] wave_taken,
    input logic [Waves-1:0] prog_slot,
    input logic [Waves-1:0] table_buf,
    input logic [Waves-1:0] gvec_buf,
    input logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] live,
    input logic [UnitWidth-1:0] region_unit[Waves][MAX_REGIONS],
    input logic [NODE_COUNT_W-1:0] wave_nodes[Waves],
    input logic [NODE_COUNT_W-1:0] wave_split[Waves],
    // Program headers and pass words
    input logic [PROGRAM_SLOTS-1:0][PASS_W-1:0] num_passes,
    input logic [PROGRAM_SLOTS-1:0][REGION_W:0] num_regions,
    input logic [PROGRAM_SLOTS-1:0][2:0] region_wpn,
    input logic [PROGRAM_SLOTS-1:0][LAYER_W:0] num_layers,
    output logic pass_read,
    output logic pass_slot,
    output logic [PASS_W-1:0] pass_index,
    output logic [PASS_W-1:0] pass_read_index,
    input logic pass_read_ready,
    input logic pass_valid,
    input pass_t pass_word,
    // Regions and the graph vector buffer, taken when compute starts
    input logic [7:0] alloc_available,
    output logic alloc,
    output logic [2:0] alloc_wpn,
    output logic [REGION_W-1:0] region_index,
    input logic gvec_free,
    output logic gvec_take,
    // Progress of the computing wave
    output logic [ContextWidth-1:0] current,
    output logic [LAYER_W-1:0] layer,
    output logic allocating,
    output logic counting,
    output logic finish,
    output logic [GRAPHS_PER_WAVE-1:0] pass_overflow,
    output logic weight_fault,
    // Slot fetch
    output logic slot_fetch_start,
    output logic slot_fetch_buf,
    output logic slot_fetch_table_buf,
    output logic slot_fetch_prog_slot,
    output logic [LAYER_W-1:0] slot_fetch_layer,
    input logic slot_fetch_done,
    output logic [ContextWidth-1:0] fetch_owner,
    output logic [ContextWidth-1:0] slot_fetch_wave,
    pgn_barrier_if.engine barrier,
    pgn_pass_if.sequencer gemm_ctrl,
    pgn_pass_if.sequencer route_ctrl,
    // Flush of the GEMM unit and the routed block after an expiry
    output logic unit_flush,
    input logic units_quiet
);

  localparam int unsigned UnitShift = $clog2(MAX_NODES);
  localparam int unsigned FlushCycles = 16;
  localparam int unsigned FlushCountWidth = $clog2(FlushCycles + 1);

  typedef enum logic [3:0] {
    COMPUTE_IDLE,
    COMPUTE_ALLOC,
    COMPUTE_GVEC,
    COMPUTE_LAYER,
    COMPUTE_BARRIER,
    COMPUTE_READ,
    COMPUTE_WAIT,
    COMPUTE_SETUP,
    COMPUTE_START,
    COMPUTE_RUN,
    COMPUTE_END,
    COMPUTE_FINISH,
    COMPUTE_LEAVE,
    COMPUTE_FLUSH
  } compute_state_e;

  // Read of the next pass word while a pass runs
  typedef enum logic [2:0] {
    AHEAD_IDLE,
    AHEAD_READ,
    AHEAD_WAIT,
    AHEAD_CHECK,
    AHEAD_START,
    AHEAD_HELD,
    AHEAD_GEMM
  } ahead_state_e;

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_FETCH,
    SLOT_READY,
    SLOT_USE
  } slot_state_e;

  compute_state_e                       state;
  logic           [         REGION_W:0] next_region;
  logic           [         TILE_W-1:0] image_tile;
  logic                                 layer_slot;
  logic                                 layer_granted;
  logic                                 last_pass;
  logic                                 layer_closes;
  pass_t                                pass;
  logic                                 gemm_run;
  logic                                 route_run;
  logic                                 gemm_finished;
  logic                                 route_finished;
  logic           [                1:0] gemm_settle;
  pass_ctx_t                            context_word;
  pass_ctx_t                            gemm_context;
  ahead_state_e                         ahead;
  pass_t                                next_pass;
  logic                                 ahead_busy;
  logic                                 ahead_ready;
  logic                                 early_fit;
  logic                                 gemm_early;
  logic                                 early_finished;
  logic                                 early_route;
  logic                                 upstream_running;
  logic           [          Waves-1:0] dead;
  logic                                 slot;
  logic           [         REGION_W:0] regions;
  logic           [FlushCountWidth-1:0] flush_count;

  // Slot buffers
  slot_state_e                          slot_state      [    2];
  logic           [   ContextWidth-1:0] slot_owner      [    2];
  logic           [          LAYER_W:0] slot_layer      [    2];
  logic           [                1:0] slot_discard;
  logic           [          LAYER_W:0] layers_fetched  [Waves];
  logic                                 use_slot;
  logic                                 use_slot_found;
  logic                                 free_slot;
  logic                                 free_slot_found;
  logic                                 fetch_busy;
  logic                                 fetch_issue;
  logic           [   ContextWidth-1:0] fetch_context;
  logic                                 current_active;

  for (genvar c = 0; c < Waves; c++) begin : g_dead
    assign dead[c] = (live[c] == '0);
  end

  assign slot = prog_slot[current];
  assign regions = num_regions[slot];
  assign last_pass = (pass_index + 1'b1 == num_passes[slot]);
  assign layer_closes = pass.layer_end || dead[current] || last_pass;
  assign ahead_busy = (ahead != AHEAD_IDLE) && (ahead != AHEAD_HELD) && (ahead != AHEAD_GEMM);
  assign ahead_ready = (ahead == AHEAD_HELD) || (ahead == AHEAD_GEMM);
  assign current_active = (state != COMPUTE_IDLE) && (state != COMPUTE_FINISH);

  // Take the next loaded wave
  assign queue_pop = (state == COMPUTE_IDLE) && queue_valid;

  // Regions 1 to R - 1, one a cycle, then a graph vector buffer
  assign allocating = (state == COMPUTE_ALLOC);
  assign alloc_wpn = region_wpn[slot];
  assign alloc = allocating && (next_region != regions) && alloc_available[alloc_wpn];
  assign region_index = next_region[REGION_W-1:0];
  assign gvec_take = (state == COMPUTE_GVEC) && gvec_free;
  assign finish = (state == COMPUTE_FINISH);

  // Physical base of a logical region, region 0's for an index the program does not have
  function automatic logic [FEAT_ADDR_W-1:0] region_base(input logic [REGION_W-1:0] region);
    logic [REGION_W-1:0] index;
    index = ((REGION_W + 1)'(region) < regions) ? region : '0;
    return FEAT_ADDR_W'(region_unit[current][index]) << UnitShift;
  endfunction

  // Context of a pass of the computing wave
  function automatic pass_ctx_t pass_context(input pass_t word);
    pass_ctx_t result;
    result.pass          = word;
    result.layer         = layer;
    result.gemm_in_base  = region_base(word.gemm_in_region);
    result.gemm_out_base = region_base(word.gemm_out_region);
    result.src_base      = region_base(word.src_region);
    result.dst_base      = region_base(word.dst_region);
    result.out_base      = region_base(word.out_region);
    result.wpn           = region_wpn[slot];
    result.num_nodes     = wave_nodes[current];
    result.split         = wave_split[current];
    result.graph_live    = live[current];
    result.image_tile    = image_tile;
    result.table_buf     = table_buf[current];
    result.slot_buf      = layer_slot;
    result.gvec_buf      = gvec_buf[current];
    return result;
  endfunction

  // A pass without a routed stage that reads the output region of the running pass starts
  // its GEMM while that pass runs, and follows its written chunks. Under a route-only pass
  // it may have an update, and once the running pass's GEMM is done only a GEMM-only pass
  // starts.
  assign early_fit = next_pass.gemm_en && !next_pass.route_en &&
      ((next_pass.upd_len == '0) || !gemm_run) && (next_pass.pool == POOL_NONE) &&
      !next_pass.gemm_in_gvec && (next_pass.gemm_in_region == pass.out_region) &&
      (pass.pool == POOL_NONE) && !gemm_ctrl.busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= COMPUTE_IDLE;
      current        <= '0;
      next_region    <= '0;
      layer          <= '0;
      pass_index     <= '0;
      gemm_run       <= 1'b0;
      route_run      <= 1'b0;
      gemm_finished  <= 1'b0;
      route_finished <= 1'b0;
      gemm_settle    <= '0;
      gemm_early     <= 1'b0;
      early_finished <= 1'b0;
      early_route    <= 1'b0;
      ahead          <= AHEAD_IDLE;
      layer_granted  <= 1'b0;
      layer_slot     <= 1'b0;
      image_tile     <= '0;
      flush_count    <= '0;
    end else begin
      gemm_settle <= {gemm_settle[0], 1'b0};
      case (state)
        COMPUTE_IDLE: begin
          if (queue_valid) begin
            current     <= queue_head;
            next_region <= (REGION_W + 1)'(1);
            layer       <= '0;
            pass_index  <= '0;
            state       <= dead[queue_head] ? COMPUTE_FINISH : COMPUTE_ALLOC;
          end
        end
        COMPUTE_ALLOC: begin
          if (next_region == regions) begin
            state <= COMPUTE_GVEC;
          end else if (alloc) begin
            next_region <= next_region + 1'b1;
          end
        end
        COMPUTE_GVEC: begin
          if (gvec_free) begin
            state <= COMPUTE_LAYER;
          end
        end
        COMPUTE_LAYER: begin
          if (dead[current]) begin
            state <= COMPUTE_FINISH;
          end else if (use_slot_found) begin
            layer_slot <= use_slot;
            state      <= COMPUTE_BARRIER;
          end
        end
        COMPUTE_BARRIER: begin
          if (barrier.grant) begin
            image_tile    <= barrier.grant_image_tile;
            layer_granted <= 1'b1;
            state         <= dead[current] ? COMPUTE_END : COMPUTE_READ;
          end else if (dead[current]) begin
            state <= COMPUTE_LEAVE;
          end
        end
        // A grant given in the cycle of the withdrawal still needs its layer_done
        COMPUTE_LEAVE: begin
          if (barrier.grant) begin
            layer_granted <= 1'b1;
            state         <= COMPUTE_END;
          end else begin
            state <= COMPUTE_FINISH;
          end
        end
        COMPUTE_READ: begin
          if (pass_read_ready) begin
            state <= COMPUTE_WAIT;
          end
        end
        COMPUTE_WAIT: begin
          if (pass_valid) begin
            pass  <= pass_word;
            state <= COMPUTE_SETUP;
          end
        end
        COMPUTE_SETUP: begin
          gemm_run       <= pass.gemm_en;
          route_run      <= pass.route_en || (pass.upd_len != '0);
          route_finished <= !(pass.route_en || (pass.upd_len != '0));
          state          <= COMPUTE_START;
          gemm_finished  <= gemm_early ? early_finished : !pass.gemm_en;
        end
        COMPUTE_START: begin
          gemm_settle <= 2'b01;
          early_route <= 1'b0;
          state       <= COMPUTE_RUN;
        end
        COMPUTE_RUN: begin
          if (dead[current]) begin
            flush_count <= '0;
            state       <= COMPUTE_FLUSH;
          end
          if (route_run && route_ctrl.done) begin
            route_finished <= 1'b1;
          end
          if ((!gemm_run || gemm_finished || (gemm_ctrl.done && (ahead != AHEAD_GEMM))) &&
              (route_finished || (route_run && route_ctrl.done)) && !dead[current] &&
              !ahead_busy) begin
            state <= COMPUTE_END;
          end
        end
        // Hold the units in reset until their weight and constant reads have returned
        // and the feature memory has answered their last request
        COMPUTE_FLUSH: begin
          if (flush_count != FlushCountWidth'(FlushCycles)) begin
            flush_count <= flush_count + 1'b1;
          end else if (units_quiet) begin
            state <= COMPUTE_END;
          end
        end
        COMPUTE_END: begin
          gemm_run   <= 1'b0;
          route_run  <= 1'b0;
          pass_index <= pass_index + 1'b1;
          gemm_early <= (ahead == AHEAD_GEMM) && !dead[current];
          if (layer_closes) begin
            layer_granted <= 1'b0;
            layer         <= layer + 1'b1;
          end
          // A wave left without live graphs stops after the pass in flight
          if (dead[current] || last_pass) begin
            state <= COMPUTE_FINISH;
          end else if (pass.layer_end) begin
            state <= COMPUTE_LAYER;
          end else if (ahead_ready) begin
            pass  <= next_pass;
            state <= COMPUTE_SETUP;
          end else begin
            state <= COMPUTE_READ;
          end
        end
        COMPUTE_FINISH: state <= COMPUTE_IDLE;
        default: state <= COMPUTE_IDLE;
      endcase

      // Read the next pass word while the route stage runs alone, and start its GEMM early
      // when it reads that pass's output
      case (ahead)
        AHEAD_IDLE: begin
          if ((state == COMPUTE_RUN) && (!gemm_run || gemm_finished) && route_run &&
              !route_finished &&
              !route_ctrl.done && !pass.layer_end && !last_pass && !dead[current]) begin
            ahead <= AHEAD_READ;
          end
        end
        AHEAD_READ: begin
          if (pass_read_ready) begin
            ahead <= AHEAD_WAIT;
          end
        end
        AHEAD_WAIT: begin
          if (pass_valid) begin
            next_pass <= pass_word;
            ahead     <= AHEAD_CHECK;
          end
        end
        AHEAD_CHECK: begin
          ahead <= early_fit ? AHEAD_START : AHEAD_HELD;
        end
        AHEAD_START: begin
          gemm_early     <= 1'b1;
          early_finished <= 1'b0;
          early_route    <= next_pass.upd_len != '0;
          ahead          <= AHEAD_GEMM;
        end
        default: ;
      endcase
      if ((state == COMPUTE_END) || (state == COMPUTE_FLUSH) || (state == COMPUTE_IDLE)) begin
        ahead <= AHEAD_IDLE;
      end
      if ((state == COMPUTE_FLUSH) || (state == COMPUTE_IDLE)) begin
        gemm_early  <= 1'b0;
        early_route <= 1'b0;
      end

      // An early GEMM may finish before its pass is set up
      if (gemm_ctrl.done) begin
        if (ahead == AHEAD_GEMM) begin
          early_finished <= 1'b1;
        end else begin
          gemm_finished <= 1'b1;
        end
      end
    end
  end

  assign pass_read = (state == COMPUTE_READ) || (ahead == AHEAD_READ);
  assign pass_read_index = (ahead == AHEAD_READ) ? pass_index + 1'b1 : pass_index;
  assign pass_slot = slot;

  // Barrier
  assign barrier.req_valid = (state == COMPUTE_BARRIER) && !dead[current];
  assign barrier.req_prog_slot = slot;
  assign barrier.req_layer = layer;
  assign barrier.waiting = (state == COMPUTE_BARRIER) && !barrier.grant && !dead[current];
  assign weight_fault = (state == COMPUTE_BARRIER) && barrier.grant && barrier.grant_fault;
  assign barrier.layer_done = (state == COMPUTE_END) && layer_granted && layer_closes;

  // Pass context, fixed while the pass runs. The GEMM keeps its own, because an early
  // start takes it during the pass before.
  always_ff @(posedge clk) begin
    if (state == COMPUTE_SETUP) begin
      context_word <= pass_context(pass);
    end
  end

  always_ff @(posedge clk) begin
    if (ahead == AHEAD_CHECK) begin
      gemm_context <= pass_context(next_pass);
    end else if ((state == COMPUTE_SETUP) && !gemm_early) begin
      gemm_context <= pass_context(pass);
    end
  end

  assign unit_flush = (state == COMPUTE_FLUSH);

  assign gemm_ctrl.start = ((state == COMPUTE_START) && gemm_run && !gemm_early) ||
      (ahead == AHEAD_START);
  assign gemm_ctrl.ctx = gemm_context;

  // An early GEMM sees the route stage's written chunks, short of the last, until that
  // pass is done, since its emitting rows wait for the whole count. When its own pass has
  // an update, the count stays short of the last until that pass's route stage has
  // started, because the start clears the staging buffer's counts.
  assign upstream_running = (ahead == AHEAD_GEMM) && route_run && !route_finished &&
      !route_ctrl.done;
  always_comb begin
    if (upstream_running) begin
      gemm_ctrl.upstream_chunks = (route_ctrl.chunks_written < (CHUNK_IDX_W + 1)'(MAX_CHUNKS)) ?
          route_ctrl.chunks_written : (CHUNK_IDX_W + 1)'(MAX_CHUNKS - 1);
    end else if (early_route) begin
      gemm_ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(MAX_CHUNKS - 1);
    end else begin
      gemm_ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(MAX_CHUNKS);
    end
  end
  assign route_ctrl.start = (state == COMPUTE_START) && route_run;
  assign route_ctrl.ctx = context_word;

  // The routed block follows the GEMM chunk by chunk. The count is held at 0 until the
  // GEMM has taken the start, since before that it may still show the last pass's count,
  // and at every chunk once the GEMM is done.
  always_comb begin
    if (!gemm_run || gemm_finished) begin
      route_ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(MAX_CHUNKS);
    end else if ((state == COMPUTE_START) || (gemm_settle != '0)) begin
      route_ctrl.upstream_chunks = '0;
    end else begin
      route_ctrl.upstream_chunks = gemm_ctrl.chunks_done;
    end
  end

  // Flags of the units while the pass runs, sticky or not
  assign pass_overflow = (state == COMPUTE_RUN) ?
      (({GRAPHS_PER_WAVE{gemm_run}} & gemm_ctrl.overflow) |
       ({GRAPHS_PER_WAVE{route_run}} & route_ctrl.overflow)) : '0;

  // The watchdog pauses while the wave waits at the barrier or for an earlier wave
  assign counting = !((state == COMPUTE_BARRIER) ||
                      (allocating && !alloc && (next_region != regions)) ||
                      ((state == COMPUTE_GVEC) && !gvec_free));

  // --------------------------------------------------------------------------
  // Slot fetch, one layer ahead in the order the layers will run

  always_comb begin
    use_slot_found  = 1'b0;
    use_slot        = 1'b0;
    free_slot_found = 1'b0;
    free_slot       = 1'b0;
    for (int unsigned s = 0; s < 2; s++) begin
      if ((slot_state[s] == SLOT_READY) && (slot_owner[s] == current) &&
          (slot_layer[s] == (LAYER_W + 1)'(layer)) && !use_slot_found) begin
        use_slot_found = 1'b1;
        use_slot       = 1'(s);
      end
      if ((slot_state[s] == SLOT_FREE) && !free_slot_found) begin
        free_slot_found = 1'b1;
        free_slot       = 1'(s);
      end
    end
  end

  assign fetch_busy  = (slot_state[0] == SLOT_FETCH) || (slot_state[1] == SLOT_FETCH);
  assign fetch_owner = (slot_state[1] == SLOT_FETCH) ? slot_owner[1] : slot_owner[0];

  // The computing wave has its layers fetched first, then the next wave in line
  always_comb begin
    fetch_issue   = 1'b0;
    fetch_context = current;
    if (current_active && (layers_fetched[current] != num_layers[slot])) begin
      fetch_issue   = !dead[current];
      fetch_context = current;
    end else if (queue_valid &&
                 (layers_fetched[queue_head] != num_layers[prog_slot[queue_head]])) begin
      fetch_issue   = !dead[queue_head];
      fetch_context = queue_head;
    end
    fetch_issue = fetch_issue && !fetch_busy && free_slot_found;
  end

  assign slot_fetch_start = fetch_issue;
  assign slot_fetch_wave = fetch_context;
  assign slot_fetch_buf = free_slot;
  assign slot_fetch_table_buf = table_buf[fetch_context];
  assign slot_fetch_prog_slot = prog_slot[fetch_context];
  assign slot_fetch_layer = LAYER_W'(layers_fetched[fetch_context]);

  for (genvar c = 0; c < Waves; c++) begin : g_fetched
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        layers_fetched[c] <= '0;
      end else if (wave_taken[c]) begin
        layers_fetched[c] <= '0;
      end else if (fetch_issue && (fetch_context == ContextWidth'(c))) begin
        layers_fetched[c] <= layers_fetched[c] + 1'b1;
      end
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic owned_by_finish;
    assign owned_by_finish = finish && (slot_owner[s] == current);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        slot_state[s]   <= SLOT_FREE;
        slot_owner[s]   <= '0;
        slot_layer[s]   <= '0;
        slot_discard[s] <= 1'b0;
      end else begin
        case (slot_state[s])
          SLOT_FREE: begin
            if (fetch_issue && (free_slot == 1'(s))) begin
              slot_state[s]   <= SLOT_FETCH;
              slot_owner[s]   <= fetch_context;
              slot_layer[s]   <= layers_fetched[fetch_context];
              slot_discard[s] <= 1'b0;
            end
          end
          SLOT_FETCH: begin
            // A fetch for a wave that finished early is dropped when it completes
            if (owned_by_finish) begin
              slot_discard[s] <= 1'b1;
            end
            if (slot_fetch_done) begin
              slot_state[s] <= (slot_discard[s] || owned_by_finish) ? SLOT_FREE : SLOT_READY;
            end
          end
          SLOT_READY: begin
            // A wave ended while queued never uses its fetched layers
            if (owned_by_finish || dead[slot_owner[s]]) begin
              slot_state[s] <= SLOT_FREE;
            end else if ((state == COMPUTE_LAYER) && use_slot_found && !dead[current] &&
                         (use_slot == 1'(s))) begin
              slot_state[s] <= SLOT_USE;
            end
          end
          SLOT_USE: begin
            if ((barrier.layer_done && (layer_slot == 1'(s))) || finish) begin
              slot_state[s] <= SLOT_FREE;
            end
          end
          default: slot_state[s] <= SLOT_FREE;
        endcase
      end
    end
  end

endmodule

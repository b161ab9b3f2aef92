// Command processor testbench

module tb_cmd_proc;
  import pgn_pkg::*;
  import tb_cmd_proc_pkg::*;

  localparam int Engines = NUM_ENGINES;
  localparam int TimeoutCycles = 300000;
  localparam int LeadsTested[5] = '{1, 2, 3, 4, 15};
  localparam int Ring0Size = 8;
  localparam int Ring1Size = 4;
  localparam int CqSize = 4;
  localparam logic [31:0] NoGraph = '1;
  localparam int ClockPeriod = 10;

  // Job faults
  localparam int FaultNone = 0;
  localparam int FaultEntryBus = 1;
  localparam int FaultAlign = 2;
  localparam int FaultHeaderBus = 3;
  localparam int FaultPassBus = 4;
  localparam int FaultMagic = 5;
  localparam int FaultMarks = 6;
  localparam int FaultFootprint = 7;
  localparam int FaultOutWidth = 8;
  localparam int FaultPassWidth = 9;
  localparam int FaultNodeWidth = 10;
  localparam int FaultTileBig = 11;
  localparam int FaultTileSum = 12;
  localparam int FaultTableBus = 13;
  localparam int FaultTableConfig = 14;
  localparam int FaultEmpty = 15;

  // Last pass of the job breaking, or keeping, a rule of accumulating and in-place passes
  localparam int FaultAccNoGemm = 16;
  localparam int FaultAccPool = 17;
  localparam int FaultAccGvec = 18;
  localparam int FaultAccShift = 19;
  localparam int FaultRouteGemmOut = 20;
  localparam int FaultInPlaceAcc = 21;
  localparam int FaultInPlaceDst = 22;
  localparam int LegalPoolUpdate = 23;
  localparam int LegalAccShift = 24;
  localparam int LegalInPlace = 25;

  typedef struct {
    int          ring;
    int          graph_count;
    logic [31:0] generation;
    int          table_variant;
    int          layers;
    int          wpn;
    int          out_kind;
    int          out_width;
    int          tiles;
    int          stride_beats;
    int          job_fault;
    int          bad_percent;
    int          engine_fault_percent;
    int          desc_poison;
    int          weight_fail_layer;
    int          desc_latency;
    int          image_latency;
    bit          status_write_error;
    int          load_cycles;
    int          timed_offset;
  } job_options_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  pgn_host_cmd_if host_cmd ();
  pgn_job_if job ();
  pgn_wload_if wload ();
  pgn_mem_rd_if mem_rd[2] ();
  pgn_mem_wr_if mem_wr ();
  pgn_wtile_if wtile[Engines] ();
  logic [NUM_TREES-1:0][WORD_W-1:0] tile_data;
  pgn_dispatch_if dispatch[Engines] ();
  pgn_barrier_if barrier[Engines] ();

  // Host registers as the command processor sees them
  logic                                         reg_enable;
  logic        [           1:0][AXI_ADDR_W-1:0] reg_ring_base;
  logic        [           1:0][          16:0] reg_ring_size;
  logic        [           1:0][          15:0] reg_ring_head;
  logic        [           1:0][          15:0] reg_ring_tail;
  logic        [AXI_ADDR_W-1:0]                 reg_cq_base;
  logic        [          16:0]                 reg_cq_size;
  logic        [          15:0]                 reg_cq_prod;
  logic        [          15:0]                 reg_cq_cons;
  logic                                         errlog_ready;
  int unsigned                                  host_seed = 99991;

  assign host_cmd.enable = reg_enable;
  assign host_cmd.ring_base = reg_ring_base;
  assign host_cmd.ring_size = reg_ring_size;
  assign host_cmd.ring_head = reg_ring_head;
  assign host_cmd.ring_tail = reg_ring_tail;
  assign host_cmd.cq_base = reg_cq_base;
  assign host_cmd.cq_size = reg_cq_size;
  assign host_cmd.cq_prod = reg_cq_prod;
  assign host_cmd.cq_cons = reg_cq_cons;
  assign host_cmd.errlog_ready = errlog_ready;

  // Barrier lead, held as the host interface holds it
  logic [BARRIER_LEAD_W-1:0] reg_barrier_lead = BARRIER_LEAD_RESET;
  assign host_cmd.barrier_lead = reg_barrier_lead;

  // Tails and the producer index follow the command processor, the error log stalls at random
  always @(posedge clk) begin
    if (!rst_n) begin
      reg_ring_tail <= '0;
      reg_cq_prod   <= '0;
      errlog_ready  <= 1'b0;
    end else begin
      for (int ring = 0; ring < 2; ring++) begin
        if (host_cmd.ring_advance[ring]) begin
          reg_ring_tail[ring] <= (reg_ring_tail[ring] + 1'b1) & 16'(reg_ring_size[ring] - 1'b1);
        end
      end
      if (host_cmd.cq_push) begin
        reg_cq_prod <= (reg_cq_prod + 1'b1) & 16'(reg_cq_size - 1'b1);
      end
      errlog_ready <= (random_next(host_seed) % 100) < 75;
    end
  end

  pgn_cmd_proc #(
      .ENGINES(Engines)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .host(host_cmd),
      .rd(mem_rd[0]),
      .wr(mem_wr),
      .wload(wload),
      .job(job),
      .dispatch(dispatch),
      .barrier(barrier)
  );

  pgn_weight_buf #(
      .ENGINES(Engines)
  ) u_weight_buf (
      .clk(clk),
      .rst_n(rst_n),
      .load(wload),
      .mem(mem_rd[1]),
      .tile(wtile),
      .tile_data(tile_data)
  );

  // Hold the weight buffer's checkers off until the first reset has passed its reset
  // stage, whose flop starts unknown
  initial begin
    $assertoff(0, u_weight_buf);
    repeat (3) @(posedge clk);
    $asserton(0, u_weight_buf);
  end

  tb_cmd_proc_read_port #(
      .PORT(0)
  ) u_read_command (
      .clk(clk),
      .rst_n(rst_n),
      .rd(mem_rd[0])
  );

  tb_cmd_proc_read_port #(
      .PORT(1),
      .MIN_LATENCY(10),
      .MAX_LATENCY(60),
      .READY_PERCENT(50)
  ) u_read_weights (
      .clk(clk),
      .rst_n(rst_n),
      .rd(mem_rd[1])
  );

  tb_cmd_proc_write_port u_write (
      .clk(clk),
      .rst_n(rst_n),
      .wr(mem_wr)
  );

  logic [Engines-1:0] engine_idle;
  logic [Engines-1:0] engine_waiting;
  logic [Engines-1:0] engine_wave_valid;
  logic [Engines-1:0] engine_done_ready;
  logic [Engines-1:0] engine_grant;
  logic [Engines-1:0] engine_request;
  logic [Engines-1:0] engine_request_slot;
  logic [Engines-1:0][LAYER_W-1:0] engine_request_layer;
  logic [Engines-1:0] engine_layer_done;

  // Look a cycle ahead at the end of a failed image load, from the weight buffer's last
  // beat, so that an engine model can time a fault a cycle before the failure
  logic image_fail_ahead;
  logic [BEAT_ADDR_W-1:0] image_fail_addr;
  assign image_fail_ahead = u_weight_buf.write_valid &&
      (u_weight_buf.written_beats + 1'b1 == u_weight_buf.load_beats) &&
      (u_weight_buf.worst_resp == RESP_SLVERR || u_weight_buf.worst_resp == RESP_DECERR);
  assign image_fail_addr = u_weight_buf.load_addr;

  for (genvar engine = 0; engine < Engines; engine++) begin : g_engine
    assign engine_idle[engine] = dispatch[engine].idle;
    assign engine_waiting[engine] = dispatch[engine].barrier_idle;
    assign engine_wave_valid[engine] = dispatch[engine].wave_valid;
    assign engine_done_ready[engine] = dispatch[engine].done_ready;
    assign engine_grant[engine] = barrier[engine].grant;
    assign engine_request[engine] = barrier[engine].req_valid;
    assign engine_request_slot[engine] = barrier[engine].req_prog_slot;
    assign engine_request_layer[engine] = barrier[engine].req_layer;
    assign engine_layer_done[engine] = barrier[engine].layer_done;

    tb_cmd_proc_engine #(
        .INDEX(engine)
    ) u_engine (
        .clk(clk),
        .rst_n(rst_n),
        .dispatch(dispatch[engine]),
        .barrier(barrier[engine]),
        .job(job),
        .wtile(wtile[engine]),
        .image_fail_ahead(image_fail_ahead),
        .image_fail_addr(image_fail_addr)
    );

    assign wtile[engine].rsp_data = tile_data;
  end

  // --------------------------------------------------------------------------
  // State shared by the stimulus and the scoreboard

  int                 errors = 0;
  int unsigned        seed = 1;
  longint             cycle = 0;
  beat_t              heap;
  beat_t              ring_base                     [     2];
  int                 ring_size                     [     2];
  int                 ring_head_sw                  [     2];
  int                 posted                        [     2]          [$];
  beat_t              cq_base;
  int                 cq_consumed = 0;
  int                 cq_written = 0;
  int                 cq_responded = 0;
  int                 cq_pushes = 0;
  int                 take_queue                    [     $];
  int                 take_count = 0;
  bit                 ring0_empty_seen = 1'b0;
  int                 status_owner                  [beat_t];
  int                 desc_owner                    [beat_t];
  int                 image_owner                   [beat_t];
  int                 entry_region                  [int];
  int                 tag_graph                     [int];
  int                 tag_job                       [int];
  bit                 tag_completion                [int];
  int                 load_job = -1;
  int                 consume_delay_max = 0;
  bit                 verbose = 1'b0;
  int                 reset_cycles = 0;
  int                 quiet_checks = 0;

  // Model of the epoch and the table generation
  bit                 model_previous_valid = 1'b0;
  logic        [31:0] model_previous_generation;
  word_t              model_previous_table          [     4];
  int                 model_epoch = 0;
  int                 model_changes = 0;
  int                 epoch_pulses = 0;
  int                 observed_epoch = 0;
  logic        [31:0] last_generation = '0;

  // Coverage
  int                 cover_job_code                [int];
  int                 cover_graph_code              [int];
  int                 cover_pairs = 0;
  int                 cover_singles = 0;
  int                 cover_ring1_after_ring0 = 0;
  int                 cover_cq_full_cycles = 0;
  int                 cover_epoch_kept = 0;
  int                 cover_early_failures = 0;
  int                 cover_unread_records = 0;
  int                 cover_sweep_rejected = 0;
  int                 cover_sweep_faulted = 0;
  int                 cover_sweep_held = 0;
  int                 cover_desc_bus = 0;
  int                 cover_status_write_errors = 0;
  int                 cover_barrier_waits = 0;

  // Error log
  errlog_t            observed_errlog               [     $];
  int                 expected_errlog               [logic    [75:0]];

  // --------------------------------------------------------------------------
  // Register writes, one a cycle

  task automatic write_register(logic [15:0] addr, logic [31:0] data);
    @(posedge clk);
    case (addr)
      REG_CTRL: reg_enable <= data[0];
      REG_RING0_BASE_LO: reg_ring_base[0][31:0] <= data;
      REG_RING0_BASE_HI: reg_ring_base[0][AXI_ADDR_W-1:32] <= data[AXI_ADDR_W-33:0];
      REG_RING0_SIZE: reg_ring_size[0] <= data[16:0];
      REG_RING0_HEAD: reg_ring_head[0] <= data[15:0];
      REG_RING1_BASE_LO: reg_ring_base[1][31:0] <= data;
      REG_RING1_BASE_HI: reg_ring_base[1][AXI_ADDR_W-1:32] <= data[AXI_ADDR_W-33:0];
      REG_RING1_SIZE: reg_ring_size[1] <= data[16:0];
      REG_RING1_HEAD: reg_ring_head[1] <= data[15:0];
      REG_CQ_BASE_LO: reg_cq_base[31:0] <= data;
      REG_CQ_BASE_HI: reg_cq_base[AXI_ADDR_W-1:32] <= data[AXI_ADDR_W-33:0];
      REG_CQ_SIZE: reg_cq_size <= data[16:0];
      REG_CQ_CONS: reg_cq_cons <= data[15:0];
      REG_BARRIER_LEAD:
      reg_barrier_lead <= (data[BARRIER_LEAD_W-1:0] == '0) ? BARRIER_LEAD_W'(1) :
          data[BARRIER_LEAD_W-1:0];
      default: fail($sformatf("no register at 0x%0h in the host model", addr));
    endcase
    repeat (2) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Plans

  function automatic beat_t allocate(int beats);
    beat_t first;
    first = heap;
    heap += beat_t'(beats);
    return first;
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int part = 0; part < WORD_W / 32; part++) begin
      value[part*32+:32] = random_next(seed);
    end
    return value;
  endfunction

  function automatic job_options_t default_options(int ring, int graph_count);
    job_options_t options;
    options.ring = ring;
    options.graph_count = graph_count;
    options.generation = 32'd7;
    options.table_variant = 0;
    options.layers = 3;
    options.wpn = 2;
    options.out_kind = 0;
    options.out_width = 32;
    options.tiles = 6;
    options.stride_beats = 48;
    options.job_fault = FaultNone;
    options.bad_percent = 0;
    options.engine_fault_percent = 0;
    options.desc_poison = -1;
    options.weight_fail_layer = -1;
    options.desc_latency = 0;
    options.image_latency = 0;
    options.status_write_error = 1'b0;
    options.load_cycles = 0;
    options.timed_offset = NO_TIMED_FAULT;
    return options;
  endfunction

  // Table configuration of a variant, as four words
  function automatic void make_table(int variant, int node_width, ref word_t words[4]);
    table_cfg_t config_value;
    logic [4*WORD_W-1:0] flat;
    config_value = '0;
    config_value.node_attr_count = 8'd9;
    config_value.edge_attr_count = 8'd3;
    config_value.group_count = 8'd8;
    config_value.node_width = 8'(node_width);
    config_value.edge_row_words = 8'd4;
    for (int group = 0; group < 8; group++) begin
      config_value.groups[group].count = (group == 7) ? 3'd2 : 3'd1;
      config_value.groups[group].attrs[0] = 4'(group);
      config_value.groups[group].attrs[1] = (group == 7) ? 4'd8 : 4'd0;
    end
    for (int attr = 0; attr < NODE_ATTRS; attr++) begin
      config_value.node_tables[attr].base  = 48'h7_0000_0000 + 48'(attr) * 48'h10_0000;
      config_value.node_tables[attr].vocab = 16'(10 + attr);
    end
    for (int attr = 0; attr < EDGE_ATTRS; attr++) begin
      config_value.edge_tables[attr].base  = 48'h8_0000_0000 + 48'(attr) * 48'h10_0000;
      config_value.edge_tables[attr].vocab = 16'(5 + attr);
    end
    config_value.node_tables[0].vocab = 16'(119 + variant);
    flat = config_value;
    for (int word = 0; word < 4; word++) begin
      words[word] = flat[word*WORD_W+:WORD_W];
    end
  endfunction

  function automatic job_plan_t blank_job();
    job_plan_t plan;
    plan.ring = 0;
    plan.job_id = '0;
    plan.generation = '0;
    plan.entry_beat = 0;
    plan.program_addr = 0;
    plan.table_addr = 0;
    plan.desc_addr = 0;
    plan.output_base = 0;
    plan.status_base = 0;
    plan.weight_base = 0;
    plan.output_stride = '0;
    plan.graph_count = 0;
    plan.first_graph = 0;
    plan.header = '0;
    foreach (plan.passes[pass]) plan.passes[pass] = '0;
    foreach (plan.table_words[word]) plan.table_words[word] = '0;
    plan.expected_code = ERR_NONE;
    plan.weight_fail_layer = -1;
    plan.expected_epoch = 0;
    plan.accepted = 1'b0;
    plan.taken = 1'b0;
    plan.take_order = -1;
    plan.completed = 1'b0;
    plan.completion_code = ERR_NONE;
    plan.completion_faulted = 0;
    plan.records_written = 0;
    plan.records_done = 0;
    plan.records_faulted = 0;
    plan.any_dispatched = 1'b0;
    plan.dispatched_graphs = 0;
    plan.held_at_failure = 0;
    plan.recorded_at_failure = 0;
    plan.faulted_at_failure = 0;
    plan.failure_seen = 1'b0;
    plan.failed_early = 1'b0;
    plan.poison_entry = 1'b0;
    plan.poison_header = 1'b0;
    plan.poison_passes = 1'b0;
    plan.poison_table = 1'b0;
    plan.abandoned = 1'b0;
    plan.fail_beat = 0;
    plan.fail_time = -1;
    plan.load_cycles = 0;
    plan.timed_offset = NO_TIMED_FAULT;
    plan.timed_graph = -1;
    plan.timed_time = -1;
    plan.strict_codes = 1'b0;
    plan.weight_bus_engines = 0;
    plan.timed_engine = -1;
    return plan;
  endfunction

  function automatic graph_plan_t blank_graph();
    graph_plan_t graph;
    graph.job = 0;
    graph.index = 0;
    graph.desc = '0;
    graph.check_code = ERR_NONE;
    graph.check_detail = '0;
    graph.engine_code = ERR_NONE;
    graph.fault_at_load = 1'b0;
    graph.desc_bus = 1'b0;
    graph.read = 1'b0;
    graph.dispatched = 1'b0;
    graph.reported = 1'b0;
    graph.overflow = 1'b0;
    graph.records = 0;
    graph.record_code = ERR_NONE;
    graph.record_overflow = 1'b0;
    graph.ended = 1'b0;
    graph.done_code = ERR_NONE;
    graph.done_detail = '0;
    return graph;
  endfunction

  function automatic beat_t graph_array(int beats);
    return allocate(beats) << 6;
  endfunction

  // Build a job in memory; the ring entry is written when it is posted
  function automatic int make_job(job_options_t options);
    job_plan_t plan;
    int job_index;
    int passes;
    int pass_index;
    int layer_passes[MAX_LAYERS];
    int total_tiles;
    int offset;
    int width_limit;
    int node_width;
    word_t table_words[4];

    job_index = jobs.size();
    plan = blank_job();
    plan.ring = options.ring;
    plan.job_id = 32'h0A00_0000 + 32'(job_index);
    plan.generation = options.generation;
    plan.graph_count = (options.job_fault == FaultEmpty) ? 0 : options.graph_count;
    plan.output_stride = 32'(options.stride_beats * BEAT_BYTES);
    plan.weight_fail_layer = options.weight_fail_layer;
    plan.load_cycles = options.load_cycles;
    plan.timed_offset = options.timed_offset;
    plan.strict_codes = (options.timed_offset != NO_TIMED_FAULT);
    plan.first_graph = graphs.size();
    width_limit = 32 * options.wpn;

    // Program header and passes
    plan.header = '0;
    plan.header.magic = (options.job_fault == FaultMagic) ? 16'h4751 : PROGRAM_MAGIC;
    plan.header.version = PROGRAM_VERSION;
    plan.header.num_regions = (options.job_fault == FaultFootprint) ? 8'd7 : 8'd2;
    plan.header.region_wpn = 8'(options.wpn);
    plan.header.out_kind = 8'(options.out_kind);
    plan.header.out_region = 8'd1;
    plan.header.out_width = (options.job_fault == FaultOutWidth) ? 8'(width_limit + 1) :
        8'(options.out_width);
    plan.header.num_layers = 8'(options.layers);
    passes = 0;
    for (int layer = 0; layer < options.layers; layer++) begin
      layer_passes[layer] = 1 + random_next(seed) % 3;
      passes += layer_passes[layer];
    end
    plan.header.num_passes = 8'(passes);
    offset = random_next(seed) % 3;
    total_tiles = 0;
    for (int layer = 0; layer < options.layers; layer++) begin
      int tiles;
      tiles = (layer == 1) ? 0 : options.tiles + random_next(seed) % 3;
      if (options.job_fault == FaultTileBig && layer == 0) tiles = 513;
      if (options.job_fault == FaultTileSum) tiles = 400;
      plan.header.layers[layer].image_offset = 24'(offset);
      plan.header.layers[layer].image_tiles  = 13'(tiles);
      plan.header.layers[layer].edge_words   = 3'd1;
      offset += tiles + random_next(seed) % 2;
      total_tiles += tiles;
    end
    pass_index = 0;
    for (int layer = 0; layer < options.layers; layer++) begin
      for (int step = 0; step < layer_passes[layer]; step++) begin
        pass_t pass;
        pass = '0;
        // A routed pass writes region 0, which a GEMM stage of its own would read
        pass.gemm_en = !step[0];
        pass.route_en = step[0];
        pass.gemm_out_region = 3'd1;
        pass.src_region = 3'd1;
        pass.dst_region = 3'd1;
        pass.in_width = 8'(1 + random_next(seed) % width_limit);
        pass.out_width = 8'(1 + random_next(seed) % width_limit);
        pass.layer_end = (step == layer_passes[layer] - 1);
        pass.const_tile = NO_CONST_TILE;
        if (options.job_fault == FaultPassWidth && pass_index == passes - 1) begin
          pass.in_width = 8'd0;
        end
        if (options.job_fault == FaultMarks && pass_index == passes - 1) begin
          pass.layer_end = 1'b0;
        end
        if (pass_index == passes - 1) begin
          pass_rule_variant(options.job_fault, pass);
        end
        plan.passes[pass_index] = word_t'(pass);
        pass_index++;
      end
    end
    plan.program_addr = allocate(1 + passes);
    memory[plan.program_addr] = word_t'(plan.header);
    for (int pass = 0; pass < passes; pass++) begin
      memory[plan.program_addr+1+beat_t'(pass)] = plan.passes[pass];
    end

    // Table configuration
    node_width = (options.job_fault == FaultNodeWidth) ? width_limit + 1 : width_limit;
    make_table(options.table_variant, node_width, table_words);
    if (options.job_fault == FaultTableConfig) begin
      table_words[0][7:0] = 8'd17;
    end
    plan.table_addr = allocate(4);
    for (int word = 0; word < 4; word++) begin
      plan.table_words[word] = table_words[word];
      memory[plan.table_addr+beat_t'(word)] = table_words[word];
    end

    // Weight images, filled with random words
    plan.weight_base = allocate(16 * (offset + 1));
    for (int layer = 0; layer < options.layers; layer++) begin
      int tiles;
      beat_t first;
      tiles = int'(plan.header.layers[layer].image_tiles);
      first = plan.weight_base + beat_t'(plan.header.layers[layer].image_offset) * 16;
      if (tiles <= MAX_IMAGE_TILES && total_tiles <= WBUF_TILES) begin
        for (int beat = 0; beat < 16 * tiles; beat++) begin
          memory[first+beat_t'(beat)] = random_word();
          image_owner[first+beat_t'(beat)] = job_index;
        end
        if (layer == options.weight_fail_layer) begin
          plan.fail_beat = first;
          add_region(first + beat_t'(16 * tiles / 2), first + beat_t'(16 * tiles / 2), RESP_SLVERR,
                     1'b0, 0);
        end
        if (options.image_latency != 0) begin
          add_region(first, first + beat_t'(16 * tiles - 1), RESP_OKAY, 1'b0,
                     options.image_latency);
        end
      end
    end

    // Output and status areas
    plan.desc_addr = allocate((plan.graph_count == 0) ? 1 : plan.graph_count);
    plan.output_base =
        allocate(options.stride_beats * ((plan.graph_count == 0) ? 1 : plan.graph_count));
    plan.status_base = allocate((plan.graph_count + 3) / 4 + 1);
    for (int beat = 0; beat < (plan.graph_count + 3) / 4; beat++) begin
      status_owner[plan.status_base+beat_t'(beat)] = job_index;
    end
    if (options.status_write_error && plan.graph_count != 0) begin
      add_region(plan.status_base, plan.status_base, RESP_SLVERR, 1'b1, 0);
    end

    // Graphs
    for (int index = 0; index < plan.graph_count; index++) begin
      graph_plan_t graph;
      int kind;
      graph = blank_graph();
      graph.job = job_index;
      graph.index = index;
      graph.desc = '0;
      graph.desc.num_nodes = 16'(1 + random_next(seed) % 40);
      if (random_next(seed) % 8 == 0) graph.desc.num_nodes = 16'(40 + random_next(seed) % 25);
      graph.desc.num_edges = 16'(random_next(seed) % (3 * int'(graph.desc.num_nodes) + 1));
      if (random_next(seed) % 10 == 0) graph.desc.num_edges = 16'(500 + random_next(seed) % 525);
      graph.desc.num_slots = 8'(random_next(seed) % 17);
      if (random_next(seed) % 6 == 0) graph.desc.num_slots = 8'(16 + random_next(seed) % 17);
      graph.desc.rowptr_addr = 64'(graph_array(2));
      graph.desc.colidx_addr = 64'(graph_array(1));
      graph.desc.node_attr_addr = 64'(graph_array(1));
      graph.desc.edge_attr_addr = 64'(graph_array(1));
      graph.engine_code = ERR_NONE;
      graph.overflow = random_next(seed) % 4 == 0;
      if (int'(random_next(seed) % 100) < options.bad_percent) begin
        kind = random_next(seed) % 6;
        case (kind)
          0: graph.desc.num_nodes = (random_next(seed) % 2 == 0) ? 16'd0 : 16'd65;
          1: graph.desc.num_edges = 16'(1025 + random_next(seed) % 100);
          2: graph.desc.num_slots = 8'(33 + random_next(seed) % 20);
          3: graph.desc.colidx_addr[3:0] = 4'h8;
          4: graph.desc.num_nodes = 16'(options.stride_beats + 1);
          default: graph.desc.edge_attr_addr[5] = 1'b1;
        endcase
      end else if (int'(random_next(seed) % 100) < options.engine_fault_percent) begin
        kind = random_next(seed) % 6;
        case (kind)
          0: graph.engine_code = ERR_COL_RANGE;
          1: graph.engine_code = ERR_NODE_CODE;
          2: graph.engine_code = ERR_LOAD_DECERR;
          3: graph.engine_code = ERR_FILL_SLVERR;
          4: graph.engine_code = ERR_WRITE_SLVERR;
          default: graph.engine_code = ERR_WATCHDOG;
        endcase
        graph.fault_at_load = (kind < 4);
      end
      graph_by_rowptr[beat_t'(graph.desc.rowptr_addr>>6)] = graphs.size();
      desc_owner[plan.desc_addr+beat_t'(index)] = graphs.size();
      memory[plan.desc_addr+beat_t'(index)] = word_t'(graph.desc);
      graphs.push_back(graph);
    end
    if (options.desc_poison >= 0 && options.desc_poison < plan.graph_count) begin
      add_region(plan.desc_addr + beat_t'(options.desc_poison),
                 plan.desc_addr + beat_t'(options.desc_poison), RESP_DECERR, 1'b0, 0);
    end
    if (options.desc_latency != 0 && plan.graph_count != 0) begin
      add_region(plan.desc_addr, plan.desc_addr + beat_t'(plan.graph_count - 1), RESP_OKAY, 1'b0,
                 options.desc_latency);
    end

    // Bus errors on the program and the table
    plan.poison_entry  = (options.job_fault == FaultEntryBus);
    plan.poison_header = (options.job_fault == FaultHeaderBus);
    plan.poison_passes = (options.job_fault == FaultPassBus);
    plan.poison_table  = (options.job_fault == FaultTableBus);
    if (plan.poison_header) begin
      add_region(plan.program_addr, plan.program_addr, RESP_SLVERR, 1'b0, 0);
    end
    if (plan.poison_passes) begin
      add_region(plan.program_addr + 2, plan.program_addr + 2, RESP_DECERR, 1'b0, 0);
    end
    if (plan.poison_table) begin
      add_region(plan.table_addr + 3, plan.table_addr + 3, RESP_SLVERR, 1'b0, 0);
    end
    if (options.job_fault == FaultAlign) begin
      plan.output_stride = plan.output_stride + 32'd16;
    end

    jobs.push_back(plan);
    jobs[job_index].expected_code = model_job_code(job_index);
    for (int index = 0; index < plan.graph_count; index++) begin
      int graph_id;
      graph_id = plan.first_graph + index;
      graphs[graph_id].check_code = model_graph_code(job_index, graphs[graph_id].desc);
    end
    return job_index;
  endfunction

  // --------------------------------------------------------------------------
  // Reference rules, from the specification

  function automatic err_code_e model_job_code(int job_index);
    program_header_t header;
    table_cfg_t config_value;
    int wpn;
    int limit;
    int marks;
    int total;
    bit last_marked;
    header = jobs[job_index].header;
    config_value = table_cfg_t'({
      jobs[job_index].table_words[3],
      jobs[job_index].table_words[2],
      jobs[job_index].table_words[1],
      jobs[job_index].table_words[0]
    });
    if (jobs[job_index].poison_entry) return ERR_JOB_BUS;
    if (jobs[job_index].output_stride % 64 != 0) return ERR_JOB_ALIGN;
    if (jobs[job_index].graph_count == 0) return ERR_NONE;
    if (jobs[job_index].poison_header) return ERR_PROGRAM_BUS;
    if (header.magic != 16'h4750 || header.version != 8'd1 || header.num_passes < 1 ||
        header.num_passes > 31 || header.num_regions < 2 || header.num_regions > 8 ||
        header.region_wpn < 1 || header.region_wpn > 4 || header.num_layers < 1 ||
        header.num_layers > 8) begin
      return ERR_PROGRAM_FORMAT;
    end
    wpn   = int'(header.region_wpn);
    limit = 32 * wpn;
    if (int'(header.num_regions) + 2 > 1024 / (64 * wpn)) return ERR_FOOTPRINT;
    if (header.out_width == 0 || header.out_width > 128 || int'(header.out_width) > limit) begin
      return ERR_WIDTH;
    end
    total = 0;
    for (int layer = 0; layer < int'(header.num_layers); layer++) begin
      if (header.layers[layer].image_tiles > 512) return ERR_IMAGE_SIZE;
      total += int'(header.layers[layer].image_tiles);
    end
    if (total > 1024) return ERR_IMAGE_SIZE;
    if (jobs[job_index].poison_passes) return ERR_PROGRAM_BUS;
    marks = 0;
    last_marked = 1'b0;
    for (int pass = 0; pass < int'(header.num_passes); pass++) begin
      pass_t word;
      word = pass_t'(jobs[job_index].passes[pass]);
      marks += int'(word.layer_end);
      if (pass == int'(header.num_passes) - 1) last_marked = word.layer_end;
    end
    if (marks != int'(header.num_layers) || !last_marked) return ERR_PROGRAM_FORMAT;
    for (int pass = 0; pass < int'(header.num_passes); pass++) begin
      if (pass_rule_refused(pass_t'(jobs[job_index].passes[pass]))) return ERR_PROGRAM_FORMAT;
    end
    for (int pass = 0; pass < int'(header.num_passes); pass++) begin
      pass_t word;
      word = pass_t'(jobs[job_index].passes[pass]);
      if (word.in_width == 0 || word.in_width > 128 || int'(word.in_width) > limit ||
          word.out_width == 0 || word.out_width > 128 || int'(word.out_width) > limit) begin
        return ERR_WIDTH;
      end
    end
    if (jobs[job_index].poison_table) return ERR_TABLE_BUS;
    if (config_value.node_attr_count > 16 || config_value.edge_attr_count > 4 ||
        config_value.edge_row_words < 1 || config_value.edge_row_words > 20) begin
      return ERR_TABLE_CONFIG;
    end
    if (config_value.node_attr_count != 0) begin
      if (config_value.group_count < 1 || config_value.group_count > 8) return ERR_TABLE_CONFIG;
      for (int group = 0; group < int'(config_value.group_count); group++) begin
        if (config_value.groups[group].count < 1 || config_value.groups[group].count > 4) begin
          return ERR_TABLE_CONFIG;
        end
        for (int attr = 0; attr < int'(config_value.groups[group].count); attr++) begin
          if (config_value.groups[group].attrs[attr] >= config_value.node_attr_count) begin
            return ERR_TABLE_CONFIG;
          end
        end
      end
    end
    if (config_value.node_width == 0 || config_value.node_width > 128 ||
        int'(config_value.node_width) > limit) begin
      return ERR_WIDTH;
    end
    return ERR_NONE;
  endfunction

  // --------------------------------------------------------------------------
  // Accumulating and in-place passes

  // Reshape the last pass of a job for one of the pass rule cases
  function automatic void pass_rule_variant(int fault, ref pass_t pass);
    if (fault < FaultAccNoGemm || fault > LegalInPlace) return;
    pass.gemm_en = 1'b1;
    pass.route_en = 1'b0;
    pass.gemm_in_region = 3'd0;
    pass.gemm_out_region = 3'd1;
    pass.src_region = 3'd0;
    pass.dst_region = 3'd1;
    pass.out_region = 3'd1;
    pass.gemm_acc = 1'b1;
    pass.gemm_shift = 6'(GEMM_ACC_MAX_SHIFT);
    case (fault)
      FaultAccNoGemm: begin
        pass.gemm_en  = 1'b0;
        pass.route_en = 1'b1;
        pass.out_region = 3'd0;
        pass.src_region = 3'd1;
      end
      FaultAccPool: pass.pool = POOL_MEAN;
      FaultAccGvec: pass.gemm_in_gvec = 1'b1;
      FaultAccShift: pass.gemm_shift = 6'(GEMM_ACC_MAX_SHIFT + 1);
      FaultRouteGemmOut: begin
        pass.gemm_acc = 1'b0;
        pass.route_en = 1'b1;
        pass.dst_region = 3'd0;
      end
      FaultInPlaceAcc: pass.upd_len = 4'd1;
      FaultInPlaceDst: begin
        pass.gemm_acc = 1'b0;
        pass.upd_len = 4'd2;
        pass.dst_region = 3'd0;
      end
      LegalPoolUpdate: begin
        pass.gemm_acc = 1'b0;
        pass.upd_len = 4'd1;
        pass.pool = POOL_SUM;
      end
      LegalAccShift: pass.out_region = 3'd0;
      default: begin
        pass.gemm_acc = 1'b0;
        pass.upd_len = 4'd3;
      end
    endcase
  endfunction

  // A pass that an accumulating stage or a write of the GEMM's output region makes illegal.
  // The bypass update of a pooling or graph-vector pass writes the graph vector store.
  function automatic bit pass_rule_refused(pass_t word);
    bit route_writes;
    bit in_place;
    if (word.gemm_acc && (!word.gemm_en || word.pool != POOL_NONE || word.gemm_in_gvec ||
                          word.gemm_shift > GEMM_ACC_MAX_SHIFT)) begin
      return 1'b1;
    end
    route_writes = word.route_en ||
        (word.upd_len != 0 && word.pool == POOL_NONE && !word.gemm_in_gvec);
    in_place = word.gemm_en && !word.route_en && word.upd_len != 0 && word.pool == POOL_NONE &&
        !word.gemm_in_gvec && !word.gemm_acc && word.dst_region == word.out_region &&
        word.out_region == word.gemm_out_region;
    return word.gemm_en && route_writes && word.out_region == word.gemm_out_region && !in_place;
  endfunction

  function automatic err_code_e model_graph_code(int job_index, graph_desc_t desc);
    int out_words;
    int out_bytes;
    program_header_t header;
    header = jobs[job_index].header;
    if (desc.num_nodes == 0 || desc.num_nodes > 64) return ERR_NODE_COUNT;
    if (desc.num_edges > 1024) return ERR_EDGE_COUNT;
    if (desc.num_slots > 32) return ERR_SLOT_COUNT;
    if (desc.rowptr_addr % 64 != 0 || desc.colidx_addr % 64 != 0 ||
        desc.node_attr_addr % 64 != 0 || desc.edge_attr_addr % 64 != 0) begin
      return ERR_GRAPH_ALIGN;
    end
    out_words = (int'(header.out_width) + 31) / 32;
    out_bytes = 64 * out_words * ((header.out_kind == 8'd1) ? 1 : int'(desc.num_nodes));
    if (out_bytes > int'(jobs[job_index].output_stride)) return ERR_OUTPUT_SIZE;
    return ERR_NONE;
  endfunction

  function automatic err_source_e model_source(err_code_e code);
    if (code >= ERR_ROWPTR_START && code <= ERR_LOAD_DECERR) return SRC_EDGE;
    if (code == ERR_FILL_SLVERR || code == ERR_FILL_DECERR) return SRC_CACHE;
    if (code == ERR_WRITE_SLVERR || code == ERR_WRITE_DECERR || code == ERR_WATCHDOG) begin
      return SRC_ENGINE;
    end
    return SRC_COMMAND;
  endfunction

  function automatic logic [75:0] errlog_key(logic [31:0] job_id, logic [31:0] graph_index,
                                             err_source_e source, err_code_e code);
    return {job_id, graph_index, source, code};
  endfunction

  function automatic void expect_errlog(logic [31:0] job_id, logic [31:0] graph_index,
                                        err_source_e source, err_code_e code);
    logic [75:0] key;
    key = errlog_key(job_id, graph_index, source, code);
    if (expected_errlog.exists(key)) begin
      expected_errlog[key]++;
    end else begin
      expected_errlog[key] = 1;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Scoreboard

  function automatic void fail(string message);
    $error("%0d: %s", cycle, message);
    errors++;
  endfunction

  // A taken job: ring order, ring priority and the epoch it must run under
  function automatic void job_taken(int ring, beat_t addr);
    int job_index;
    bit change;
    if (posted[ring].size() == 0) begin
      fail($sformatf("job read from ring %0d with nothing posted", ring));
      return;
    end
    job_index = posted[ring].pop_front();
    if (jobs[job_index].entry_beat != addr) begin
      fail($sformatf(
           "ring %0d entry 0x%0h read, job %0d expected at 0x%0h",
           ring,
           addr,
           job_index,
           jobs[job_index].entry_beat
           ));
    end
    if (ring == 1 && !ring0_empty_seen) begin
      fail($sformatf("job %0d taken from ring 1 while ring 0 held a job", job_index));
    end
    if (ring == 1 && posted[0].size() == 0 && take_count > 0) begin
      cover_ring1_after_ring0++;
    end
    ring0_empty_seen = 1'b0;
    if (verbose)
      $display(
          "%0d: job %0d (0x%0h) taken from ring %0d", cycle, job_index, jobs[job_index].job_id, ring
      );
    jobs[job_index].taken = 1'b1;
    jobs[job_index].take_order = take_count++;
    take_queue.push_back(job_index);
    if (entry_region.exists(job_index)) begin
      regions.delete(entry_region[job_index]);
      foreach (entry_region[other]) begin
        if (entry_region[other] > entry_region[job_index]) entry_region[other]--;
      end
      entry_region.delete(job_index);
    end
    if (jobs[job_index].expected_code == ERR_NONE && jobs[job_index].graph_count != 0) begin
      jobs[job_index].accepted = 1'b1;
      change = !model_previous_valid || jobs[job_index].generation != model_previous_generation;
      for (int word = 0; word < 4; word++) begin
        if (model_previous_valid &&
            jobs[job_index].table_words[word] != model_previous_table[word]) begin
          change = 1'b1;
        end
      end
      if (change) begin
        model_epoch = (model_epoch + 1) % 16;
        model_changes++;
      end else begin
        cover_epoch_kept++;
      end
      jobs[job_index].expected_epoch = model_epoch;
      model_previous_valid = 1'b1;
      model_previous_generation = jobs[job_index].generation;
      model_previous_table = jobs[job_index].table_words;
      last_generation = jobs[job_index].generation;
    end
  endfunction

  function automatic void process_read(read_log_t entry);
    int kind;
    if (verbose)
      $display(
          "%0d: read port %0d addr 0x%0h beats %0d tag 0x%0h%s",
          cycle,
          entry.port,
          entry.addr,
          entry.beats,
          entry.tag,
          entry.failed ? " error" : ""
      );
    if (entry.port != 0) return;
    kind = int'(entry.tag[MEM_TAG_W-1-:2]);
    if (kind == 0) begin
      if (entry.beats != 1) fail("job descriptor read is not one beat");
      if (entry.addr >= ring_base[0] && entry.addr < ring_base[0] + beat_t'(ring_size[0])) begin
        job_taken(0, entry.addr);
      end else if (entry.addr >= ring_base[1] &&
                   entry.addr < ring_base[1] + beat_t'(ring_size[1])) begin
        job_taken(1, entry.addr);
      end else begin
        fail($sformatf("job descriptor read outside the rings at 0x%0h", entry.addr));
      end
    end else if (kind == 3) begin
      if (entry.beats > 16 || (entry.addr % 64) + beat_t'(entry.beats) > 64) begin
        fail($sformatf(
             "descriptor read of %0d beats at 0x%0h is more than one burst", entry.beats, entry.addr
             ));
      end
      for (int beat = 0; beat < entry.beats; beat++) begin
        int graph_id;
        if (!desc_owner.exists(entry.addr + beat_t'(beat))) begin
          fail($sformatf("descriptor read outside a job's array at 0x%0h", entry.addr + beat));
          continue;
        end
        graph_id = desc_owner[entry.addr+beat_t'(beat)];
        if (graphs[graph_id].read) fail($sformatf("graph %0d descriptor read twice", graph_id));
        graphs[graph_id].read = 1'b1;
        if (entry.failed) begin
          graphs[graph_id].desc_bus = 1'b1;
          cover_desc_bus++;
        end
      end
    end
  endfunction

  function automatic bit fits(int first, int second);
    return (int'(graphs[first].desc.num_nodes) + int'(graphs[second].desc.num_nodes) <= 64) &&
        (int'(graphs[first].desc.num_edges) + int'(graphs[second].desc.num_edges) <= 1024) &&
        (int'(graphs[first].desc.num_slots) + int'(graphs[second].desc.num_slots) <= 32);
  endfunction

  // The window is the first 16 graphs of the job that pass the checks and are not yet sent
  function automatic void check_pairing(int job_index, int wave_ids[$]);
    int window  [$];
    int most;
    bit matched;
    for (
        int index = 0; index < jobs[job_index].graph_count && window.size() < WINDOW_DEPTH; index++
    ) begin
      int graph_id;
      graph_id = jobs[job_index].first_graph + index;
      if (graphs[graph_id].dispatched || graphs[graph_id].check_code != ERR_NONE) continue;
      if (!graphs[graph_id].read) begin
        fail($sformatf("job %0d: wave formed before graph %0d was read", job_index, index));
        return;
      end
      if (graphs[graph_id].desc_bus) continue;
      window.push_back(graph_id);
    end
    most = 0;
    foreach (window[position]) begin
      if (int'(graphs[window[position]].desc.num_edges) > most) begin
        most = int'(graphs[window[position]].desc.num_edges);
      end
    end
    foreach (wave_ids[position]) begin
      bit present;
      present = 1'b0;
      foreach (window[slot]) if (window[slot] == wave_ids[position]) present = 1'b1;
      if (!present)
        fail($sformatf(
             "job %0d: graph %0d sent from outside the window",
             job_index,
             graphs[wave_ids[position]].index
             ));
    end
    matched = 1'b0;
    foreach (wave_ids[position]) begin
      int largest;
      int fewest;
      int fitting;
      largest = wave_ids[position];
      if (int'(graphs[largest].desc.num_edges) != most) continue;
      fewest  = 1 << 30;
      fitting = 0;
      foreach (window[slot]) begin
        if (window[slot] != largest && fits(largest, window[slot])) begin
          fitting++;
          if (int'(graphs[window[slot]].desc.num_edges) < fewest) begin
            fewest = int'(graphs[window[slot]].desc.num_edges);
          end
        end
      end
      if (wave_ids.size() == 1 && fitting == 0) matched = 1'b1;
      if (wave_ids.size() == 2) begin
        int other;
        other = wave_ids[1-position];
        if (fits(largest, other) && int'(graphs[other].desc.num_edges) == fewest) matched = 1'b1;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "job %0d: wave of %0d graphs breaks the pairing rule (window of %0d)",
           job_index,
           wave_ids.size(),
           window.size()
           ));
    end
  endfunction

  function automatic void process_wave(wave_log_t entry);
    int ids[$];
    int job_index;
    if (verbose)
      $display(
          "%0d: wave to engine %0d slot %0d graphs %0d/%0d",
          cycle,
          entry.engine,
          entry.wave.prog_slot,
          entry.wave.graphs[0].graph_index,
          entry.wave.graph_valid[1] ? int'(entry.wave.graphs[1].graph_index) : -1
      );
    job_index = -1;
    if (entry.wave.graph_valid != 2'b01 && entry.wave.graph_valid != 2'b11) begin
      fail($sformatf("wave with graph_valid %b", entry.wave.graph_valid));
      return;
    end
    for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
      wave_graph_t sent;
      int graph_id;
      beat_t out_addr;
      if (!entry.wave.graph_valid[g]) continue;
      sent = entry.wave.graphs[g];
      if (!graph_by_rowptr.exists(beat_t'(sent.rowptr_addr))) begin
        fail("wave graph with an unknown row pointer");
        return;
      end
      graph_id = graph_by_rowptr[beat_t'(sent.rowptr_addr)];
      if (job_index >= 0 && graphs[graph_id].job != job_index) begin
        fail("wave mixes graphs of two jobs");
      end
      job_index = graphs[graph_id].job;
      if (graphs[graph_id].dispatched) fail($sformatf("graph %0d sent twice", graph_id));
      if (graphs[graph_id].check_code != ERR_NONE) begin
        fail($sformatf(
             "job %0d graph %0d sent though its descriptor breaks a limit",
             job_index,
             graphs[graph_id].index
             ));
      end
      if (graphs[graph_id].desc_bus) begin
        fail($sformatf(
             "job %0d graph %0d sent though its descriptor read failed",
             job_index,
             graphs[graph_id].index
             ));
      end
      out_addr = jobs[job_index].output_base +
          beat_t'(graphs[graph_id].index) * beat_t'(jobs[job_index].output_stride / 64);
      if (sent.graph_index != 32'(graphs[graph_id].index) ||
          sent.num_nodes != NODE_COUNT_W'(graphs[graph_id].desc.num_nodes) ||
          sent.num_edges != EDGE_COUNT_W'(graphs[graph_id].desc.num_edges) ||
          sent.num_slots != SLOT_COUNT_W'(graphs[graph_id].desc.num_slots) ||
          sent.colidx_addr != BEAT_ADDR_W'(graphs[graph_id].desc.colidx_addr >> 6) ||
          sent.node_attr_addr != BEAT_ADDR_W'(graphs[graph_id].desc.node_attr_addr >> 6) ||
          sent.edge_attr_addr != BEAT_ADDR_W'(graphs[graph_id].desc.edge_attr_addr >> 6) ||
          sent.out_addr != BEAT_ADDR_W'(out_addr)) begin
        fail($sformatf("job %0d graph %0d sent with wrong fields", job_index, graphs[graph_id].index
             ));
      end
      ids.push_back(graph_id);
    end
    if (job_index < 0) return;
    if (jobs[job_index].abandoned) fail($sformatf("wave of job %0d after the reset", job_index));
    if (!jobs[job_index].accepted)
      fail($sformatf("wave of job %0d, which was not accepted", job_index));
    if (entry.wave.graphs[0].node_base != '0 || entry.wave.graphs[0].slot_base != '0) begin
      fail("first graph of a wave not based at 0");
    end
    if (ids.size() == 2) begin
      cover_pairs++;
      if (!fits(ids[0], ids[1])) fail($sformatf("job %0d: pair does not fit", job_index));
      if (entry.wave.graphs[1].node_base != NODE_W'(entry.wave.graphs[0].num_nodes) ||
          entry.wave.graphs[1].slot_base != SLOT_W'(entry.wave.graphs[0].num_slots)) begin
        fail("second graph's node or slot base is not the first graph's count");
      end
    end else begin
      cover_singles++;
    end
    if (int'(entry.slot_epoch[entry.wave.prog_slot]) != jobs[job_index].expected_epoch) begin
      fail($sformatf(
           "job %0d runs in epoch %0d, expected %0d",
           job_index,
           entry.slot_epoch[entry.wave.prog_slot],
           jobs[job_index].expected_epoch
           ));
    end
    check_pairing(job_index, ids);
    foreach (ids[position]) begin
      graphs[ids[position]].dispatched = 1'b1;
      jobs[job_index].dispatched_graphs++;
    end
    jobs[job_index].any_dispatched = 1'b1;
  endfunction

  function automatic void process_done(done_log_t entry);
    int graph_id;
    graph_id = entry.graph_id;
    if (!graphs[graph_id].dispatched || graphs[graph_id].reported) begin
      fail($sformatf("graph %0d reported by engine %0d out of turn", graph_id, entry.engine));
    end
    graphs[graph_id].reported = 1'b1;
    graphs[graph_id].done_code = entry.done.code;
    graphs[graph_id].done_detail = entry.done.detail;
    if (entry.done.code == ERR_WEIGHT_BUS) begin
      jobs[graphs[graph_id].job].weight_bus_engines |= 1 << entry.engine;
    end
    if (graph_id == jobs[graphs[graph_id].job].timed_graph) begin
      jobs[graphs[graph_id].job].timed_engine = entry.engine;
    end
  endfunction

  // Expected code of a graph of a job that ran to the end
  function automatic err_code_e plain_code(int graph_id);
    if (graphs[graph_id].desc_bus) return ERR_DESC_BUS;
    if (graphs[graph_id].check_code != ERR_NONE) return graphs[graph_id].check_code;
    return graphs[graph_id].engine_code;
  endfunction

  function automatic void process_status(write_log_t entry, int lane);
    int job_index;
    int index;
    int graph_id;
    status_record_t record;
    err_code_e expected;
    bit expected_flag;
    job_index = status_owner[entry.addr];
    index = int'(entry.addr - jobs[job_index].status_base) * 4 + lane;
    if (index >= jobs[job_index].graph_count) begin
      fail($sformatf("job %0d: record for graph %0d past the count", job_index, index));
      return;
    end
    graph_id = jobs[job_index].first_graph + index;
    if (jobs[job_index].abandoned) begin
      fail($sformatf("record for job %0d, which was abandoned by a reset", job_index));
      return;
    end
    record = status_record_t'(entry.data[lane*128+:128]);
    graphs[graph_id].records++;
    graphs[graph_id].record_code = record.code;
    tag_graph[int'(entry.tag)] = graph_id;
    tag_job[int'(entry.tag)] = job_index;
    tag_completion[int'(entry.tag)] = 1'b0;
    jobs[job_index].records_written++;
    if (record.code != ERR_NONE) jobs[job_index].records_faulted++;
    cover_graph_code[int'(record.code)]++;
    if (graphs[graph_id].records > 1) begin
      fail($sformatf("job %0d graph %0d has a second record", job_index, index));
    end
    if (!jobs[job_index].accepted)
      fail($sformatf("record for job %0d, which was not accepted", job_index));
    if (jobs[job_index].completed)
      fail($sformatf("record for job %0d after its completion", job_index));
    if (record.valid_word != STATUS_VALID || record.graph_index != 32'(index) ||
        record.job_id != jobs[job_index].job_id || record.reserved != '0) begin
      fail($sformatf("job %0d graph %0d record fields wrong", job_index, index));
    end
    if (graphs[graph_id].dispatched && !graphs[graph_id].reported) begin
      fail($sformatf("job %0d graph %0d recorded before its engine reported", job_index, index));
    end
    expected = plain_code(graph_id);
    if (jobs[job_index].weight_fail_layer >= 0) begin
      if (record.code == ERR_NONE ||
          (record.code != ERR_WEIGHT_BUS && record.code != expected)) begin
        fail($sformatf(
             "job %0d graph %0d: code 0x%0h in a job whose weights failed",
             job_index,
             index,
             record.code
             ));
      end
    end else if (record.code != expected) begin
      fail($sformatf(
           "job %0d graph %0d: code 0x%0h, expected 0x%0h", job_index, index, record.code, expected
           ));
    end
    if (jobs[job_index].strict_codes) begin
      if (graph_id == jobs[job_index].timed_graph) begin
        if (record.code != graphs[graph_id].engine_code) begin
          fail($sformatf(
               "job %0d graph %0d: code 0x%0h, its engine's fault 0x%0h",
               job_index,
               index,
               record.code,
               graphs[graph_id].engine_code
               ));
        end
      end else if (record.code != ERR_WEIGHT_BUS) begin
        fail($sformatf(
             "job %0d graph %0d: code 0x%0h, expected WEIGHT_BUS", job_index, index, record.code));
      end
    end
    if (!graphs[graph_id].read) begin
      cover_unread_records++;
      if (record.code != ERR_WEIGHT_BUS) begin
        fail($sformatf(
             "job %0d graph %0d: code 0x%0h, descriptor never read", job_index, index, record.code
             ));
      end
    end
    if (!graphs[graph_id].dispatched && record.flags != '0) begin
      fail($sformatf(
           "job %0d graph %0d: flags %0h, never dispatched", job_index, index, record.flags));
    end
    expected_flag = graphs[graph_id].ended && graphs[graph_id].overflow &&
        record.code != ERR_WEIGHT_BUS;
    if (record.code != ERR_WEIGHT_BUS && record.flags != {7'd0, expected_flag}) begin
      fail($sformatf("job %0d graph %0d: flags %0h", job_index, index, record.flags));
    end
    if (record.code != ERR_NONE) begin
      expect_errlog(jobs[job_index].job_id, 32'(index), model_source(record.code), record.code);
    end
  endfunction

  function automatic void process_completion(write_log_t entry, int lane);
    int job_index;
    completion_t value;
    err_code_e expected;
    int position;
    position = int'(entry.addr - cq_base) * 4 + lane;
    if (position != cq_written % CqSize) begin
      fail($sformatf("completion written at entry %0d, expected %0d", position, cq_written % CqSize
           ));
    end
    if (cq_written - cq_consumed > CqSize - 2) begin
      fail("completion written into a full ring");
    end
    if (cq_written >= take_queue.size()) begin
      fail("completion for a job that was never taken");
      return;
    end
    job_index = take_queue[cq_written];
    cq_written++;
    value = completion_t'(entry.data[lane*128+:128]);
    tag_job[int'(entry.tag)] = job_index;
    tag_completion[int'(entry.tag)] = 1'b1;
    expected = jobs[job_index].expected_code;
    if (jobs[job_index].accepted && jobs[job_index].weight_fail_layer >= 0) begin
      expected = ERR_WEIGHT_BUS;
    end
    cover_job_code[int'(value.code)]++;
    if (verbose)
      $display(
          "%0d: job %0d completes with 0x%0h, %0d faulted of %0d",
          cycle,
          job_index,
          value.code,
          value.graphs_faulted,
          jobs[job_index].graph_count
      );
    if (value.valid_word != COMPLETION_VALID || value.reserved != '0) begin
      fail($sformatf("job %0d completion fields wrong", job_index));
    end
    if (value.job_id != ((expected == ERR_JOB_BUS) ? 32'd0 : jobs[job_index].job_id)) begin
      fail($sformatf("job %0d completion names job 0x%0h", job_index, value.job_id));
    end
    if (value.code != expected) begin
      fail($sformatf(
           "job %0d completion code 0x%0h, expected 0x%0h", job_index, value.code, expected));
    end
    if (int'(value.graphs_faulted) != jobs[job_index].records_faulted) begin
      fail($sformatf(
           "job %0d completion counts %0d faulted, records show %0d",
           job_index,
           value.graphs_faulted,
           jobs[job_index].records_faulted
           ));
    end
    if (jobs[job_index].accepted) begin
      if (jobs[job_index].records_done != jobs[job_index].graph_count) begin
        fail($sformatf(
             "job %0d completed with %0d of %0d records acknowledged",
             job_index,
             jobs[job_index].records_done,
             jobs[job_index].graph_count
             ));
      end else if (jobs[job_index].failed_early) begin
        cover_early_failures++;
      end
    end else if (jobs[job_index].records_written != 0) begin
      fail($sformatf("job %0d failed before its graphs but wrote records", job_index));
    end
    if (expected != ERR_NONE && !jobs[job_index].accepted) begin
      expect_errlog((expected == ERR_JOB_BUS) ? 32'd0 : jobs[job_index].job_id, NoGraph,
                    SRC_COMMAND, expected);
    end
    if (jobs[job_index].accepted && jobs[job_index].weight_fail_layer >= 0) begin
      expect_errlog(jobs[job_index].job_id, NoGraph, SRC_COMMAND, ERR_WEIGHT_BUS);
    end
    jobs[job_index].completion_code = value.code;
  endfunction

  function automatic void process_write(write_log_t entry);
    int lane;
    int key;
    if (verbose)
      $display(
          "%0d: write %s addr 0x%0h tag %0d resp %0d",
          cycle,
          entry.done ? "done" : "data",
          entry.addr,
          entry.tag,
          entry.resp
      );
    if (entry.done) begin
      key = int'(entry.tag);
      if (!tag_job.exists(key)) begin
        fail("write response for an unknown tag");
        return;
      end
      if (tag_completion[key]) begin
        jobs[tag_job[key]].completed = 1'b1;
        cq_responded++;
        if (entry.resp != RESP_OKAY) begin
          expect_errlog(jobs[tag_job[key]].job_id, NoGraph, SRC_COMMAND,
                        (entry.resp == RESP_DECERR) ? ERR_WRITE_DECERR : ERR_WRITE_SLVERR);
        end
      end else begin
        jobs[tag_job[key]].records_done++;
        if (entry.resp != RESP_OKAY) begin
          cover_status_write_errors++;
          expect_errlog(jobs[tag_job[key]].job_id, 32'(graphs[tag_graph[key]].index), SRC_COMMAND,
                        (entry.resp == RESP_DECERR) ? ERR_WRITE_DECERR : ERR_WRITE_SLVERR);
        end
      end
      tag_job.delete(key);
      return;
    end
    lane = -1;
    for (int position = 0; position < 4; position++) begin
      if (entry.strb == (STRB_W'(16'hFFFF) << (16 * position))) lane = position;
    end
    if (lane < 0) begin
      fail($sformatf("write with strobes %h", entry.strb));
      return;
    end
    if (tag_job.exists(int'(entry.tag))) fail("write tag reused while in flight");
    if (status_owner.exists(entry.addr)) begin
      process_status(entry, lane);
    end else if (entry.addr == cq_base) begin
      process_completion(entry, lane);
    end else begin
      fail($sformatf("write to 0x%0h, outside status arrays and the completion ring", entry.addr));
    end
  endfunction

  // Snapshot of a job when one of its images fails to load
  function automatic void weight_failure(int job_index);
    jobs[job_index].failure_seen = 1'b1;
    jobs[job_index].fail_time = $time;
    jobs[job_index].failed_early = (jobs[job_index].records_written == 0) &&
        !jobs[job_index].any_dispatched;
    for (int index = 0; index < jobs[job_index].graph_count; index++) begin
      int graph_id;
      graph_id = jobs[job_index].first_graph + index;
      if (graphs[graph_id].records != 0 && graphs[graph_id].check_code != ERR_NONE) begin
        jobs[job_index].recorded_at_failure++;
      end
      if (graphs[graph_id].records != 0 && graphs[graph_id].engine_code != ERR_NONE) begin
        jobs[job_index].faulted_at_failure++;
      end
      if (graphs[graph_id].dispatched && graphs[graph_id].records == 0) begin
        jobs[job_index].held_at_failure++;
      end
    end
  endfunction

  always @(posedge clk) begin
    // Nothing moves while the unit is in reset
    if (!rst_n && cycle != 0) begin
      reset_cycles++;
      if (reset_cycles > 1) begin
        quiet_checks++;
        if (mem_rd[0].req_valid || mem_wr.req_valid || mem_wr.data_valid || wload.req_valid ||
            host_cmd.ring_advance != '0 || host_cmd.cq_push || host_cmd.errlog_valid ||
            job.load_valid || job.epoch_start || engine_wave_valid != '0 ||
            engine_done_ready != '0 || engine_grant != '0) begin
          fail("an output moved during reset");
        end
      end
    end else begin
      reset_cycles = 0;
    end
    if (rst_n) begin
      cycle++;
      if (host_cmd.ring_size[0] == '0 || host_cmd.ring_head[0] == host_cmd.ring_tail[0]) begin
        ring0_empty_seen = 1'b1;
      end
      while (read_log.size() != 0) process_read(read_log.pop_front());
      while (wave_log.size() != 0) process_wave(wave_log.pop_front());
      while (done_log.size() != 0) process_done(done_log.pop_front());
      while (write_log.size() != 0) process_write(write_log.pop_front());

      // Weight loads and their failures
      if (wload.req_valid && wload.req_ready) begin
        load_job = image_owner.exists(beat_t'(wload.req_addr)) ?
            image_owner[beat_t'(wload.req_addr)] : -1;
        if (load_job < 0) fail("weight load outside every image");
      end
      if (wload.done_valid && wload.done_resp != RESP_OKAY && load_job >= 0) begin
        weight_failure(load_job);
      end

      // Completion ring events
      if (host_cmd.cq_push) begin
        cq_pushes++;
        if (cq_pushes > cq_responded) fail("completion pushed before its write response");
      end
      if (cq_written - cq_consumed == CqSize - 1 && cq_written < take_count) begin
        cover_cq_full_cycles++;
      end

      // Epochs and the error log
      if (job.epoch_start) begin
        epoch_pulses++;
        observed_epoch = (observed_epoch + 1) % 16;
        if (int'(job.epoch) != observed_epoch) begin
          fail($sformatf(
               "epoch_start with epoch %0d after %0d", job.epoch, (observed_epoch + 15) % 16));
        end
      end
      if (host_cmd.errlog_valid && host_cmd.errlog_ready) begin
        observed_errlog.push_back(host_cmd.errlog);
      end
      cover_barrier_waits += $countones(engine_waiting);
    end
  end

  // --------------------------------------------------------------------------
  // Barrier lead model
  //
  // The model keeps each engine's round and layer by the rules of the layer barrier, and
  // checks every grant against the lead of the grant's job. A grant leaves the barrier two
  // cycles after the inputs it was decided on, so the model runs on the inputs of the cycle
  // before and checks each grant against the state that those inputs left.

  typedef enum int {
    LeadIdle,
    LeadWait,
    LeadHold
  } lead_state_e;

  lead_state_e                                lead_state           [      Engines];
  int                                         lead_slot            [      Engines];
  int                                         lead_layer           [      Engines];
  int                                         lead_round           [      Engines];
  int                                         lead_last_round      [      Engines] [PROGRAM_SLOTS];
  bit                                         lead_last_valid      [      Engines] [PROGRAM_SLOTS];
  int                                         lead_open_round      [PROGRAM_SLOTS];
  bit                                         lead_open_valid      [PROGRAM_SLOTS];
  int                                         lead_layers          [PROGRAM_SLOTS];
  int                                         lead_value           [PROGRAM_SLOTS];
  int                                         lead_ahead_max       [int];
  int                                         lead_grants          [int];
  logic            [Engines-1:0]              lead_request_q;
  logic            [Engines-1:0]              lead_request_slot_q;
  logic            [Engines-1:0][LAYER_W-1:0] lead_request_layer_q;
  logic            [Engines-1:0]              lead_done_q;
  logic                                       lead_load_q;
  logic                                       lead_load_slot_q;
  program_header_t                            lead_load_header_q;

  function automatic int lead_position(int engine);
    return lead_round[engine] * lead_layers[lead_slot[engine]] + lead_layer[engine];
  endfunction

  function automatic bit lead_active(int engine);
    return lead_state[engine] != LeadIdle;
  endfunction

  // Check the grants against the state before them
  function automatic void lead_check_grants(logic [Engines-1:0] granted);
    for (int engine = 0; engine < Engines; engine++) begin
      int slowest;
      bit others;
      if (!granted[engine]) continue;
      if (lead_state[engine] != LeadWait) begin
        fail($sformatf("barrier granted engine %0d, which was not waiting", engine));
        continue;
      end
      others  = 1'b0;
      slowest = lead_position(engine);
      for (int other = 0; other < Engines; other++) begin
        if (other == engine || !lead_active(other) || lead_slot[other] != lead_slot[engine]) begin
          continue;
        end
        others = 1'b1;
        if (lead_position(other) < slowest) slowest = lead_position(other);
      end
      if (!others) continue;
      if (lead_position(engine) - slowest > lead_value[lead_slot[engine]]) begin
        fail($sformatf(
             "barrier granted engine %0d at position %0d with an engine at %0d, lead %0d",
             engine,
             lead_position(
                 engine
             ),
             slowest,
             lead_value[lead_slot[engine]]
             ));
      end
      if (!lead_ahead_max.exists(lead_value[lead_slot[engine]])) begin
        lead_ahead_max[lead_value[lead_slot[engine]]] = 0;
        lead_grants[lead_value[lead_slot[engine]]] = 0;
      end
      lead_grants[lead_value[lead_slot[engine]]]++;
      if (lead_position(engine) - slowest > lead_ahead_max[lead_value[lead_slot[engine]]]) begin
        lead_ahead_max[lead_value[lead_slot[engine]]] = lead_position(engine) - slowest;
      end
    end
  endfunction

  // Step the model by one cycle of barrier inputs and grants
  function automatic void lead_step(logic [Engines-1:0] granted);
    int capture_round[Engines];
    bit open_first[PROGRAM_SLOTS];
    bit open_step[PROGRAM_SLOTS];

    // Rounds of new requests, from the rounds as they stood
    for (int engine = 0; engine < Engines; engine++) begin
      int slot;
      slot = int'(lead_request_slot_q[engine]);
      if (lead_request_layer_q[engine] != '0) begin
        capture_round[engine] = (lead_slot[engine] == slot) ? lead_round[engine] :
            lead_open_round[slot];
      end else if (!lead_open_valid[slot]) begin
        capture_round[engine] = 0;
      end else if (lead_last_valid[engine][slot] &&
                   lead_last_round[engine][slot] == lead_open_round[slot]) begin
        capture_round[engine] = lead_open_round[slot] + 1;
      end else begin
        capture_round[engine] = lead_open_round[slot];
      end
    end

    // Open rounds move with the grants of layer 0
    for (int slot = 0; slot < PROGRAM_SLOTS; slot++) begin
      open_first[slot] = 1'b0;
      open_step[slot]  = 1'b0;
    end
    for (int engine = 0; engine < Engines; engine++) begin
      if (granted[engine] && lead_layer[engine] == 0) begin
        if (!lead_open_valid[lead_slot[engine]]) begin
          open_first[lead_slot[engine]] = 1'b1;
        end else if (lead_round[engine] == lead_open_round[lead_slot[engine]] + 1) begin
          open_step[lead_slot[engine]] = 1'b1;
        end
        lead_last_round[engine][lead_slot[engine]] = lead_round[engine];
        lead_last_valid[engine][lead_slot[engine]] = 1'b1;
      end
    end
    for (int slot = 0; slot < PROGRAM_SLOTS; slot++) begin
      if (open_first[slot]) begin
        lead_open_valid[slot] = 1'b1;
        lead_open_round[slot] = 0;
      end else if (open_step[slot]) begin
        lead_open_round[slot]++;
      end
    end

    // Engine states
    for (int engine = 0; engine < Engines; engine++) begin
      case (lead_state[engine])
        LeadIdle: begin
          if (lead_request_q[engine]) begin
            lead_state[engine] = LeadWait;
            lead_slot[engine]  = int'(lead_request_slot_q[engine]);
            lead_layer[engine] = int'(lead_request_layer_q[engine]);
            lead_round[engine] = capture_round[engine];
          end
        end
        LeadWait: begin
          if (granted[engine]) begin
            lead_state[engine] = LeadHold;
          end else if (!lead_request_q[engine]) begin
            lead_state[engine] = LeadIdle;
          end
        end
        default: begin
          if (lead_done_q[engine]) lead_state[engine] = LeadIdle;
        end
      endcase
    end

    // A job that enters a slot starts its rounds afresh, at the lead the host holds
    if (lead_load_q) begin
      lead_open_valid[lead_load_slot_q] = 1'b0;
      lead_layers[lead_load_slot_q] = int'(lead_load_header_q.num_layers);
      lead_value[lead_load_slot_q] = int'(reg_barrier_lead);
      for (int engine = 0; engine < Engines; engine++) begin
        lead_last_valid[engine][lead_load_slot_q] = 1'b0;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (lead_state[engine]) begin
        lead_state[engine] = LeadIdle;
        lead_slot[engine]  = 0;
        lead_layer[engine] = 0;
        lead_round[engine] = 0;
        for (int slot = 0; slot < PROGRAM_SLOTS; slot++) lead_last_valid[engine][slot] = 1'b0;
      end
      for (int slot = 0; slot < PROGRAM_SLOTS; slot++) begin
        lead_open_valid[slot] = 1'b0;
        lead_open_round[slot] = 0;
      end
      lead_request_q = '0;
      lead_done_q    = '0;
      lead_load_q    = 1'b0;
    end else begin
      lead_check_grants(engine_grant);
      lead_step(engine_grant);
      lead_request_q       = engine_request;
      lead_request_slot_q  = engine_request_slot;
      lead_request_layer_q = engine_request_layer;
      lead_done_q          = engine_layer_done;
      lead_load_q          = job.load_valid && job.load_index == '0;
      lead_load_slot_q     = job.load_slot;
      lead_load_header_q   = program_header_t'(job.load_data);
    end
  end

  // --------------------------------------------------------------------------
  // Software

  task automatic post_job(int job_index);
    int ring;
    job_desc_t desc;
    beat_t entry;
    ring = jobs[job_index].ring;
    while (((ring_head_sw[ring] + 1) % ring_size[ring]) == int'(host_cmd.ring_tail[ring])) begin
      service_completions();
      @(posedge clk);
    end
    entry = ring_base[ring] + beat_t'(ring_head_sw[ring]);
    desc = '0;
    desc.job_id = jobs[job_index].job_id;
    desc.generation = jobs[job_index].generation;
    desc.program_addr = 64'(jobs[job_index].program_addr) << 6;
    desc.table_cfg_addr = 64'(jobs[job_index].table_addr) << 6;
    desc.graph_desc_addr = 64'(jobs[job_index].desc_addr) << 6;
    desc.graph_count = 32'(jobs[job_index].graph_count);
    desc.output_stride = jobs[job_index].output_stride;
    desc.output_base = 64'(jobs[job_index].output_base) << 6;
    desc.status_base = 64'(jobs[job_index].status_base) << 6;
    desc.weight_base = 64'(jobs[job_index].weight_base) << 6;
    memory[entry] = word_t'(desc);
    jobs[job_index].entry_beat = entry;
    if (jobs[job_index].poison_entry) begin
      entry_region[job_index] = regions.size();
      add_region(entry, entry, RESP_SLVERR, 1'b0, 0);
    end
    posted[ring].push_back(job_index);
    ring_head_sw[ring] = (ring_head_sw[ring] + 1) % ring_size[ring];
    write_register(ring == 0 ? REG_RING0_HEAD : REG_RING1_HEAD, 32'(ring_head_sw[ring]));
  endtask

  int consume_wait = 0;

  task automatic service_completions();
    if (cq_consumed < cq_pushes) begin
      if (consume_wait > 0) begin
        consume_wait--;
      end else begin
        cq_consumed++;
        write_register(REG_CQ_CONS, 32'(cq_consumed % CqSize));
        consume_wait = (consume_delay_max == 0) ? 0 : random_next(seed) % consume_delay_max;
      end
    end
  endtask

  task automatic wait_jobs(int count, int limit);
    int waited;
    waited = 0;
    while (cq_pushes < count && waited < limit) begin
      service_completions();
      @(posedge clk);
      waited++;
    end
    while (cq_consumed < cq_pushes) begin
      consume_wait = 0;
      service_completions();
    end
    if (cq_pushes < count) fail($sformatf("only %0d of %0d jobs completed", cq_pushes, count));
  endtask

  // --------------------------------------------------------------------------
  // Tests

  int first_batch[$];
  int batch[$];
  int timed_jobs[$];

  // The timed fault went out at its offset from the failure, and other engines ended
  // their loading waves of the job
  function automatic void check_timed_fault(int job_index);
    int offset;
    int others;
    int swept;
    if (jobs[job_index].timed_graph < 0) begin
      fail($sformatf("job %0d: no wave of the job took the timed fault", job_index));
      return;
    end
    if (jobs[job_index].timed_time < 0 || jobs[job_index].fail_time < 0) begin
      fail($sformatf("job %0d: timed fault or image failure not seen", job_index));
      return;
    end
    offset = int'((jobs[job_index].timed_time - jobs[job_index].fail_time) / ClockPeriod);
    others = $countones(jobs[job_index].weight_bus_engines & ~(1 << jobs[job_index].timed_engine));
    swept  = 0;
    for (int index = 0; index < jobs[job_index].graph_count; index++) begin
      if (!graphs[jobs[job_index].first_graph+index].dispatched) swept++;
    end
    $display("  job %0d: fault of graph %0d sent by engine %0d at %0d cycles from the failure,",
             job_index, graphs[jobs[job_index].timed_graph].index, jobs[job_index].timed_engine,
             offset);
    $display("    WEIGHT_BUS from %0d other engines, %0d of %0d graphs never dispatched", others,
             swept, jobs[job_index].graph_count);
    if (offset != jobs[job_index].timed_offset) begin
      fail($sformatf(
           "job %0d: timed fault sent at %0d cycles from the failure, planned %0d",
           job_index,
           offset,
           jobs[job_index].timed_offset
           ));
    end
    if (others < 2) begin
      fail($sformatf(
           "job %0d: %0d other engines ended loading waves, expected at least 2", job_index, others
           ));
    end
  endfunction

  // The detail of a WEIGHT_BUS entry names the failed image, and an engine's fault keeps
  // the detail its engine sent
  function automatic void check_errlog_detail(errlog_t entry);
    foreach (jobs[job_index]) begin
      int graph_id;
      if (jobs[job_index].job_id != entry.job_id || jobs[job_index].abandoned) continue;
      if (entry.code == ERR_WEIGHT_BUS) begin
        if (entry.detail != 32'(jobs[job_index].fail_beat)) begin
          fail($sformatf(
               "job %0d graph 0x%0h: WEIGHT_BUS detail 0x%0h, image at 0x%0h",
               job_index,
               entry.graph_index,
               entry.detail,
               32'(jobs[job_index].fail_beat)
               ));
        end
      end else if (entry.graph_index != NoGraph && entry.source != SRC_COMMAND &&
                   int'(entry.graph_index) < jobs[job_index].graph_count) begin
        graph_id = jobs[job_index].first_graph + int'(entry.graph_index);
        if (graphs[graph_id].reported && graphs[graph_id].done_code == entry.code &&
            entry.detail != graphs[graph_id].done_detail) begin
          fail($sformatf(
               "job %0d graph %0d: detail 0x%0h, its engine sent 0x%0h",
               job_index,
               entry.graph_index,
               entry.detail,
               graphs[graph_id].done_detail
               ));
        end
      end
    end
  endfunction

  initial begin
    job_options_t options;
    void'($value$plusargs("seed=%d", seed));
    verbose = $test$plusargs("verbose");
    $display("tb_cmd_proc: seed %0d", seed);
    heap          = beat_t'(64'h1_2345_0000 >> 6);

    // Reset, then the rings and the completion ring
    reg_enable    = 1'b0;
    reg_ring_base = '0;
    reg_ring_size = '0;
    reg_ring_head = '0;
    reg_cq_base   = '0;
    reg_cq_size   = '0;
    reg_cq_cons   = '0;
    host_seed     = host_seed ^ seed;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    ring_size[0] = Ring0Size;
    ring_size[1] = Ring1Size;
    ring_base[0] = allocate(Ring0Size);
    ring_base[1] = allocate(Ring1Size);
    cq_base = allocate(1);
    write_register(REG_RING0_BASE_LO, 32'(ring_base[0] << 6));
    write_register(REG_RING0_BASE_HI, 32'(ring_base[0] >> 26));
    write_register(REG_RING0_SIZE, Ring0Size);
    write_register(REG_RING1_BASE_LO, 32'(ring_base[1] << 6));
    write_register(REG_RING1_BASE_HI, 32'(ring_base[1] >> 26));
    write_register(REG_RING1_SIZE, Ring1Size);
    write_register(REG_CQ_BASE_LO, 32'(cq_base << 6));
    write_register(REG_CQ_BASE_HI, 32'(cq_base >> 26));
    write_register(REG_CQ_SIZE, CqSize);

    // Ring priority: both rings filled while disabled
    $display("phase 1: ring priority");
    for (int job_index = 0; job_index < 4; job_index++) begin
      options = default_options(job_index < 2 ? 1 : 0, 6 + job_index);
      first_batch.push_back(make_job(options));
    end
    foreach (first_batch[position]) post_job(first_batch[position]);
    write_register(REG_CTRL, 32'd1);
    wait_jobs(4, 40000);
    if (jobs[first_batch[2]].take_order != 0 || jobs[first_batch[3]].take_order != 1) begin
      fail("ring 0 jobs were not taken first");
    end

    // Mixed traffic on both rings with a slow completion consumer
    $display("phase 2: jobs with errors on both rings");
    consume_delay_max = 300;
    for (int job_index = 0; job_index < 16; job_index++) begin
      options = default_options(random_next(seed) % 2, 12 + random_next(seed) % 30);
      options.bad_percent = 12;
      options.engine_fault_percent = 10;
      options.layers = 1 + random_next(seed) % 4;
      options.wpn = 1 + random_next(seed) % 4;
      options.out_kind = random_next(seed) % 2;
      options.out_width = 1 + random_next(seed) % (32 * options.wpn);
      options.stride_beats = ((options.out_width + 31) / 32) * (40 + random_next(seed) % 30);
      options.generation = (job_index < 6) ? 32'd7 : 32'd9;
      options.table_variant = (job_index == 10) ? 1 : 0;
      if (job_index == 3) options.desc_poison = 5;
      if (job_index == 5) options.status_write_error = 1'b1;
      if (job_index == 8 || job_index == 9) begin
        options.layers = 4;
        options.tiles  = (job_index == 8) ? 330 : 300;
      end
      batch.push_back(make_job(options));
    end

    // One job for every job-level error, and an empty job
    for (int fault = FaultEntryBus; fault <= FaultEmpty; fault++) begin
      options = default_options(random_next(seed) % 2, 8);
      options.job_fault = fault;
      batch.insert(2 + fault, make_job(options));
    end
    foreach (batch[position]) begin
      post_job(batch[position]);
      repeat (random_next(
          seed
      ) % 200) begin
        service_completions();
        @(posedge clk);
      end
    end
    wait_jobs(4 + batch.size(), 150000);

    // Weights that fail with rejected, faulted and running graphs present, then before any
    $display("phase 3: weight image errors");
    consume_delay_max = 0;
    batch.delete();
    options = default_options(0, 60);
    options.layers = 4;
    options.tiles = 40;
    options.bad_percent = 15;
    options.engine_fault_percent = 25;
    options.weight_fail_layer = 3;
    options.image_latency = 400;
    batch.push_back(make_job(options));
    options = default_options(1, 40);
    options.weight_fail_layer = 0;
    options.tiles = 1;
    options.desc_latency = 2000;
    options.generation = 32'd11;
    batch.push_back(make_job(options));
    options = default_options(0, 24);
    options.generation = 32'd11;
    batch.push_back(make_job(options));
    foreach (batch[position]) post_job(batch[position]);
    wait_jobs(4 + 16 + 15 + 3, 150000);

    // An engine's own fault sent a cycle before, in and a cycle after the cycle that its
    // job's image fails, while the other engines hold loading waves of the job
    $display("phase 3b: an engine fault at the image failure");
    timed_jobs.delete();
    for (int offset = -1; offset <= 1; offset++) begin
      int done_before;
      done_before = cq_pushes;
      options = default_options(0, 40);
      options.layers = 2;
      options.tiles = 4;
      options.stride_beats = 64;
      options.weight_fail_layer = 0;
      options.image_latency = 1500;
      options.load_cycles = 30000;
      options.timed_offset = offset;
      options.generation = 32'd11;
      timed_jobs.push_back(make_job(options));
      post_job(timed_jobs[timed_jobs.size()-1]);
      wait_jobs(done_before + 1, 40000);
    end
    foreach (timed_jobs[position]) check_timed_fault(timed_jobs[position]);

    // Reset under traffic, then a doorbell that is there in the first cycle after reset
    $display("phase 4: reset under traffic");
    reset_under_traffic();

    // One job for each rule of accumulating and in-place passes, after the phases above so
    // that their jobs stay as they were
    $display("phase 4b: accumulating and in-place pass rules");
    batch.delete();
    for (int fault = FaultAccNoGemm; fault <= LegalInPlace; fault++) begin
      options = default_options(random_next(seed) % 2, 8);
      options.job_fault = fault;
      batch.push_back(make_job(options));
    end
    foreach (batch[position]) post_job(batch[position]);
    wait_jobs(1 + batch.size(), 150000);

    // Two jobs at each lead, five layers on engines that run at different speeds
    $display("phase 4c: barrier leads");
    foreach (LeadsTested[index]) begin
      int done_before;
      done_before = cq_pushes;
      write_register(REG_BARRIER_LEAD, 32'(LeadsTested[index]));
      batch.delete();
      for (int ring = 0; ring < 2; ring++) begin
        options = default_options(ring, 40);
        options.layers = 5;
        batch.push_back(make_job(options));
      end
      foreach (batch[position]) post_job(batch[position]);
      wait_jobs(done_before + batch.size(), 150000);
    end

    // Drain and read back the registers
    repeat (200) @(posedge clk);
    $display("phase 5: final checks");
    if (host_cmd.busy != 1'b0) fail("busy with no job left");
    if (int'(host_cmd.epoch) != model_epoch) begin
      fail($sformatf("epoch %0d, expected %0d", host_cmd.epoch, model_epoch));
    end
    if (host_cmd.generation != last_generation) fail("generation is not the last accepted job's");
    if (int'(reg_cq_prod) != cq_written % CqSize) fail("CQ_PROD does not follow the completions");

    final_checks();
    report();
  end

  function automatic bit abandoned_job(logic [31:0] job_id);
    foreach (jobs[job_index]) begin
      if (jobs[job_index].job_id == job_id) return jobs[job_index].abandoned;
    end
    return 1'b0;
  endfunction

  // A descriptor bus error names the descriptor's address
  function automatic void check_desc_detail(errlog_t entry);
    foreach (jobs[job_index]) begin
      if (jobs[job_index].job_id == entry.job_id &&
          entry.detail != 32'(jobs[job_index].desc_addr + beat_t'(entry.graph_index))) begin
        fail("DESC_BUS error log detail is not the descriptor address");
      end
    end
  endfunction

  task automatic reset_under_traffic();
    job_options_t options;
    int doorbell_job;
    int waited;
    job_desc_t desc;
    batch.delete();
    for (int job_index = 0; job_index < 2; job_index++) begin
      options = default_options(job_index, 40);
      options.generation = 32'd13;
      batch.push_back(make_job(options));
    end
    foreach (batch[position]) post_job(batch[position]);
    waited = 0;
    while ((jobs[batch[0]].records_written < 3 || jobs[batch[0]].dispatched_graphs < 8) &&
           waited < 20000) begin
      service_completions();
      @(posedge clk);
      waited++;
    end
    if (waited == 20000) fail("traffic for the reset did not start");

    // Forget everything in flight, as software would after a reset
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    foreach (jobs[job_index]) begin
      if (!jobs[job_index].completed) jobs[job_index].abandoned = 1'b1;
    end
    read_log.delete();
    write_log.delete();
    wave_log.delete();
    done_log.delete();
    posted[0].delete();
    posted[1].delete();
    take_queue.delete();
    tag_graph.delete();
    tag_job.delete();
    tag_completion.delete();
    cq_written = 0;
    cq_consumed = 0;
    cq_responded = 0;
    cq_pushes = 0;
    consume_wait = 0;
    model_previous_valid = 1'b0;
    model_epoch = 0;
    observed_epoch = 0;
    ring_head_sw[0] = 0;
    ring_head_sw[1] = 0;
    reg_ring_head = '0;
    reg_cq_cons = '0;

    // The doorbell is rung before the reset ends
    options = default_options(0, 12);
    options.generation = 32'd13;
    doorbell_job = make_job(options);
    desc = '0;
    desc.job_id = jobs[doorbell_job].job_id;
    desc.generation = jobs[doorbell_job].generation;
    desc.program_addr = 64'(jobs[doorbell_job].program_addr) << 6;
    desc.table_cfg_addr = 64'(jobs[doorbell_job].table_addr) << 6;
    desc.graph_desc_addr = 64'(jobs[doorbell_job].desc_addr) << 6;
    desc.graph_count = 32'(jobs[doorbell_job].graph_count);
    desc.output_stride = jobs[doorbell_job].output_stride;
    desc.output_base = 64'(jobs[doorbell_job].output_base) << 6;
    desc.status_base = 64'(jobs[doorbell_job].status_base) << 6;
    desc.weight_base = 64'(jobs[doorbell_job].weight_base) << 6;
    memory[ring_base[0]] = word_t'(desc);
    jobs[doorbell_job].entry_beat = ring_base[0];
    posted[0].push_back(doorbell_job);
    ring_head_sw[0]  = 1;
    reg_ring_head[0] = 16'd1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    if (!mem_rd[0].req_valid) fail("the doorbell was not acted on in the first cycle after reset");
    wait_jobs(1, 40000);
    if (quiet_checks == 0) fail("no cycle of reset was checked");
  endtask


  // Every graph recorded once, the error log and the coverage
  task automatic final_checks();
    int observed[logic [75:0]];
    foreach (jobs[job_index]) begin
      if (jobs[job_index].abandoned) continue;
      if (!jobs[job_index].completed) begin
        fail($sformatf("job %0d never completed", job_index));
      end
      for (int index = 0; index < jobs[job_index].graph_count; index++) begin
        int graph_id;
        graph_id = jobs[job_index].first_graph + index;
        if (jobs[job_index].accepted && graphs[graph_id].records != 1) begin
          fail($sformatf(
               "job %0d graph %0d has %0d records", job_index, index, graphs[graph_id].records));
        end
        if (graphs[graph_id].dispatched && !graphs[graph_id].reported) begin
          fail($sformatf("job %0d graph %0d never reported by its engine", job_index, index));
        end
      end
    end
    if (epoch_pulses != model_changes) begin
      fail($sformatf("%0d epoch changes, expected %0d", epoch_pulses, model_changes));
    end
    foreach (observed_errlog[position]) begin
      logic [75:0] key;
      key = errlog_key(
          observed_errlog[position].job_id,
          observed_errlog[position].graph_index,
          observed_errlog[position].source,
          observed_errlog[position].code
      );
      if (observed.exists(key)) observed[key]++;
      else observed[key] = 1;
      if (observed_errlog[position].code == ERR_DESC_BUS) begin
        check_desc_detail(observed_errlog[position]);
      end
      check_errlog_detail(observed_errlog[position]);
    end
    foreach (expected_errlog[key]) begin
      // A reset may drop the log entries of a job it abandoned
      if (abandoned_job(
              key[75:44]
          ) && (!observed.exists(
              key
          ) || observed[key] <= expected_errlog[key])) begin
        continue;
      end
      if (!observed.exists(key) || observed[key] != expected_errlog[key]) begin
        fail($sformatf(
             "error log: %0d entries of job 0x%0h graph 0x%0h code 0x%0h, expected %0d",
             observed.exists(
                 key
             ) ? observed[key] : 0,
             key[75:44],
             key[43:12],
             key[7:0],
             expected_errlog[key]
             ));
      end
    end
    // A reset can also end a job between a graph's log entry and its status record
    foreach (observed[key]) begin
      if (!expected_errlog.exists(key) && !abandoned_job(key[75:44])) begin
        fail($sformatf(
             "unexpected error log entry: job 0x%0h graph 0x%0h code 0x%0h",
             key[75:44],
             key[43:12],
             key[7:0]
             ));
      end
    end
    if (engine_idle != '1) fail($sformatf("engines %b still hold work", ~engine_idle));

    // Coverage of the cases the test is meant to reach
    for (int code = ERR_JOB_BUS; code <= ERR_TABLE_BUS; code++) begin
      if (!cover_job_code.exists(code)) fail($sformatf("no job completed with code 0x%0h", code));
    end
    foreach (cover_graph_code[code]) begin
      $display("  records with code 0x%02h: %0d", code, cover_graph_code[code]);
    end
    for (int code = ERR_NODE_COUNT; code <= ERR_DESC_BUS; code++) begin
      if (!cover_graph_code.exists(code)) fail($sformatf("no record with code 0x%0h", code));
    end
    if (!cover_job_code.exists(ERR_WEIGHT_BUS)) fail("no job failed on its weights");
    if (cover_pairs == 0 || cover_singles == 0)
      fail("waves of one and of two graphs not both seen");
    if (cover_cq_full_cycles == 0) fail("the completion ring never filled");
    if (cover_epoch_kept == 0 || model_changes < 3) fail("epoch kept and changed not both seen");
    if (cover_early_failures == 0) fail("no job failed on its weights before any graph was sent");
    if (cover_unread_records == 0) fail("no record for a graph whose descriptor was never read");
    if (cover_status_write_errors == 0) fail("no status record write failed");
    if (cover_barrier_waits == 0) fail("no engine waited at the barrier");
    $display("  waves ended by a failed slot: %0d queued, %0d loading", queued_waves_ended,
             loading_waves_ended);
    if (queued_waves_ended == 0 || loading_waves_ended == 0) begin
      fail("no queued or no loading wave ended by a failed slot");
    end
    foreach (LeadsTested[index]) begin
      int lead;
      lead = LeadsTested[index];
      if (!lead_grants.exists(lead)) begin
        fail($sformatf("no grant checked at lead %0d", lead));
      end else begin
        $display("  lead %0d: %0d grants checked, at most %0d positions ahead of the slowest",
                 lead, lead_grants[lead], lead_ahead_max[lead]);
        if (lead > 1 && lead_ahead_max[lead] < 2) begin
          fail($sformatf("no grant more than one position ahead at lead %0d", lead));
        end
      end
    end
    foreach (jobs[job_index]) begin
      if (jobs[job_index].failure_seen && jobs[job_index].any_dispatched) begin
        $display("  job %0d weights failed with %0d rejected, %0d faulted, %0d in engines",
                 job_index, jobs[job_index].recorded_at_failure,
                 jobs[job_index].faulted_at_failure, jobs[job_index].held_at_failure);
        cover_sweep_rejected += jobs[job_index].recorded_at_failure;
        cover_sweep_faulted += jobs[job_index].faulted_at_failure;
        cover_sweep_held += jobs[job_index].held_at_failure;
      end
    end
    if (cover_sweep_rejected == 0 || cover_sweep_faulted == 0 || cover_sweep_held == 0) begin
      fail("weight failure without rejected, faulted and running graphs all present");
    end
  endtask

  task automatic report();
    $display("tb_cmd_proc: %0d jobs, %0d graphs, %0d pairs, %0d single waves, %0d epoch changes",
             jobs.size(), graphs.size(), cover_pairs, cover_singles, model_changes);
    $display("tb_cmd_proc: %0d error log entries, %0d descriptor bus errors, %0d full-ring cycles",
             observed_errlog.size(), cover_desc_bus, cover_cq_full_cycles);
    errors += check_errors;
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_cmd_proc failed");
    end
  endtask

  // Progress
  always @(posedge clk) begin
    if (verbose && rst_n && cycle % 2000 == 0) begin
      $display("%0d: enable %0d heads %0d/%0d tails %0d/%0d fetch %0d front %0d busy %0d", cycle,
               host_cmd.enable, host_cmd.ring_head[0], host_cmd.ring_head[1], host_cmd.ring_tail[0],
               host_cmd.ring_tail[1], dut.u_fetch.state, dut.u_graph_fetch.state, host_cmd.busy);
    end
  end

  // A run that stops making progress fails
  initial begin
    repeat (TimeoutCycles) @(posedge clk);
    $display("tb_cmd_proc: timeout after %0d cycles, %0d of %0d jobs completed", TimeoutCycles,
             cq_pushes, jobs.size());
    $display("RESULT: FAIL (%0d errors)", errors + 1);
    $fatal(1, "tb_cmd_proc timed out");
  end

endmodule

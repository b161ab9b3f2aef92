// Graph engine testbench

module tb_engine;
  import pgn_pkg::*;
  import tb_engine_pkg::*;

  localparam int unsigned CycleLimit = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned cycle = 0;

  always #5 clk = ~clk;
  always @(posedge clk) cycle++;

  pgn_dispatch_if dispatch ();
  pgn_barrier_if barrier ();
  pgn_job_if job ();
  pgn_mem_rd_if rd ();
  pgn_mem_wr_if wr ();
  pgn_enc_if cache ();
  pgn_wtile_if wtile ();

  pgn_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .dispatch(dispatch),
      .barrier(barrier),
      .job(job),
      .rd(rd),
      .wr(wr),
      .cache(cache),
      .wtile(wtile),
      .wdog_mem_term(WDOG_MEM_TERM_RESET)
  );

  tb_engine_mem u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd),
      .wr(wr)
  );

  tb_engine_cache u_cache (
      .clk  (clk),
      .rst_n(rst_n),
      .port (cache)
  );

  tb_engine_wbuf u_wbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .tile (wtile)
  );

  // --------------------------------------------------------------------------
  // Graph arrays in memory

  task automatic place_graphs();
    for (int unsigned g = 0; g < GraphCount; g++) begin
      for (int unsigned u = 0; u <= graphs[g].nodes; u++) begin
        u_mem.put16(rowptr_addr(g) + 2 * u, graphs[g].rowptr[u]);
      end
      for (int unsigned e = 0; e < graphs[g].edges; e++) begin
        u_mem.put16(colidx_addr(g) + 2 * e, graphs[g].colidx[e]);
        u_mem.put16(edge_attr_addr(g) + 8 * e, graphs[g].edge_code[e]);
      end
      for (int unsigned v = 0; v < graphs[g].nodes; v++) begin
        u_mem.put16(node_attr_addr(g) + 32 * v, graphs[g].node_code[v][0]);
        u_mem.put16(node_attr_addr(g) + 32 * v + 2, graphs[g].node_code[v][1]);
      end
    end
  endtask

  function automatic logic [BEAT_ADDR_W-1:0] beat(input longint unsigned address);
    return BEAT_ADDR_W'(address >> 6);
  endfunction

  // Waves of two graphs
  wave_t waves[$];
  task automatic plan_waves();
    for (int unsigned first = 0; first < GraphCount; first += 2) begin
      wave_t wave;
      wave = '0;
      wave.prog_slot = (first >= FirstPooled);
      for (int unsigned g = 0; g < 2; g++) begin
        int unsigned index;
        index = first + g;
        wave.graph_valid[g] = 1'b1;
        wave.graphs[g].graph_index = index;
        wave.graphs[g].num_nodes = NODE_COUNT_W'(graphs[index].nodes);
        wave.graphs[g].num_edges = EDGE_COUNT_W'(graphs[index].edges);
        wave.graphs[g].num_slots = SLOT_COUNT_W'(DeclaredSlots);
        wave.graphs[g].node_base = (g == 0) ? '0 : NODE_W'(graphs[first].nodes);
        wave.graphs[g].slot_base = (g == 0) ? '0 : SLOT_W'(DeclaredSlots);
        wave.graphs[g].rowptr_addr = beat(rowptr_addr(index));
        wave.graphs[g].colidx_addr = beat(colidx_addr(index));
        wave.graphs[g].node_attr_addr = beat(node_attr_addr(index));
        wave.graphs[g].edge_attr_addr = beat(edge_attr_addr(index));
        wave.graphs[g].out_addr = beat(output_addr(index));
      end
      waves.push_back(wave);
    end
  endtask

  // --------------------------------------------------------------------------
  // Command processor model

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
    barrier.grant = 0;
    barrier.grant_image_tile = '0;
    barrier.grant_fault = 0;
  end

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

  task automatic run_dispatch(input int unsigned count);
    for (int unsigned index = 0; index < 3; index++) broadcast(0, index, program_word(0, index));
    for (int unsigned index = 0; index < 2; index++) broadcast(1, index, program_word(1, index));
    for (int unsigned slot = 0; slot < 2; slot++) begin
      for (int unsigned index = 0; index < 4; index++) begin
        broadcast(slot, JOB_WORD_TABLE + index, table_word(index));
      end
    end
    for (int unsigned w = 0; w < count; w++) begin
      if (w != 0) repeat ($urandom_range(10)) @(posedge clk);
      #1;
      dispatch.wave_valid = 1;
      dispatch.wave = waves[w];
      do @(posedge clk); while (!dispatch.wave_ready);
      $display("tb_engine: wave %0d dispatched at cycle %0d", w, cycle);
      #1;
      dispatch.wave_valid = 0;
      dispatch.wave = '0;
    end
  endtask

  // Graph completions
  bit done_seen[GraphCount];
  err_code_e done_code[GraphCount];
  bit done_overflow[GraphCount];
  logic [31:0] done_detail[GraphCount];
  int unsigned dones = 0;

  always @(posedge clk) begin
    if (rst_n && dispatch.done_valid && dispatch.done_ready) begin
      int unsigned g;
      g = dispatch.done.graph_index;
      if (g >= GraphCount || done_seen[g]) begin
        errors++;
        $display("ERROR %0t: unexpected done for graph %0d", $time, g);
      end else begin
        done_seen[g] = 1;
        done_code[g] = dispatch.done.code;
        done_overflow[g] = dispatch.done.overflow;
        done_detail[g] = dispatch.done.detail;
        dones++;
        $display("tb_engine: graph %0d done at cycle %0d, code %s, overflow %0b", g, cycle,
                 dispatch.done.code.name(), dispatch.done.overflow);
      end
    end
    #1;
    dispatch.done_ready = ($urandom_range(99) < 80);
  end

  // Layer barrier with the image of each layer resident at its own ring tile
  int unsigned grants = 0;
  int unsigned layer_dones = 0;
  int unsigned idle_cycles = 0;
  always @(posedge clk) begin
    if (rst_n && barrier.layer_done) layer_dones++;
    if (rst_n && dispatch.barrier_idle) idle_cycles++;
  end

  always @(posedge clk) begin
    if (rst_n && barrier.req_valid && !barrier.grant) begin
      logic [TILE_W-1:0] tile;
      bit abandoned;
      if (barrier.req_prog_slot) begin
        tile = TILE_W'(PoolTile);
      end else begin
        tile = (barrier.req_layer == 0) ? TILE_W'(Layer0Tile) : TILE_W'(Layer1Tile);
      end
      abandoned = 0;
      repeat ($urandom_range(
          20, 1
      )) begin
        @(posedge clk);
        if (!rst_n) abandoned = 1;
      end
      // A request cut by reset is never granted
      if (!abandoned && rst_n) begin
        #1;
        barrier.grant = 1;
        barrier.grant_image_tile = tile;
        barrier.grant_fault = 0;
        grants++;
        @(posedge clk);
        #1;
        barrier.grant = 0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Checks

  task automatic check_results();
    int unsigned compared;
    compared = 0;
    for (int unsigned g = 0; g < GraphCount; g++) begin
      err_code_e expected_code;
      expected_code = (g == BadGraph) ? ERR_COL_RANGE : ERR_NONE;
      if (!done_seen[g]) begin
        errors++;
        $display("ERROR: graph %0d never completed", g);
        continue;
      end
      if (done_code[g] != expected_code) begin
        errors++;
        $display("ERROR: graph %0d code %s, expected %s", g, done_code[g].name(),
                 expected_code.name());
      end
      if (g == BadGraph) begin
        for (int unsigned row = 0; row < MAX_NODES; row++) begin
          if (u_mem.written.exists(beat(output_addr(g)) + BEAT_ADDR_W'(row))) begin
            errors++;
            $display("ERROR: faulted graph %0d wrote row %0d", g, row);
          end
        end
        continue;
      end
      if (done_overflow[g] != expected_overflow[g]) begin
        errors++;
        $display("ERROR: graph %0d overflow %0b, expected %0b", g, done_overflow[g],
                 expected_overflow[g]);
      end
      for (int unsigned v = 0; v < (g >= FirstPooled ? 1 : graphs[g].nodes); v++) begin
        logic [BEAT_ADDR_W-1:0] address;
        address = beat(output_addr(g)) + BEAT_ADDR_W'(v);
        if (!u_mem.written.exists(address)) begin
          errors++;
          $display("ERROR: graph %0d node %0d never written", g, v);
          continue;
        end
        for (int unsigned f = 0; f < Features; f++) begin
          logic [15:0] seen;
          seen = u_mem.store[address][f*16+:16];
          compared++;
          if (seen !== 16'(expected[g][v][f])) begin
            errors++;
            if (errors <= 20) begin
              $display("ERROR: graph %0d node %0d feature %0d is %0d, expected %0d", g, v, f,
                       $signed(seen), expected[g][v][f]);
            end
          end
        end
      end
    end
    $display("tb_engine: %0d output features compared", compared);
  endtask

  // Staging writes of the GEMM-and-route layer
  int staged_chunks = 0;

  always @(posedge clk) begin
    if (rst_n && dut.u_routed.u_stage.write) staged_chunks++;
  end

  // Hold the checkers off until the first reset has passed the reset tree, whose flops
  // start unknown
  initial begin
    $assertoff(0, dut);
    repeat (6) @(posedge clk);
    $asserton(0, dut);
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_engine: seed %0d", seed);
    make_data();
    compute_expected();
    place_graphs();
    plan_waves();
    for (int unsigned g = 0; g < GraphCount; g++) begin
      $display("tb_engine: graph %0d has %0d nodes and %0d edges", g, graphs[g].nodes,
               graphs[g].edges);
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;

    // The engine's units leave reset one cycle after rst_n rises, behind their reset stage
    @(posedge clk);
    #1;

    // Reset in mid traffic, with the engine loading, computing and writing back
    run_dispatch(3);
    repeat (1200) @(posedge clk);
    $display("tb_engine: reset at cycle %0d with %0d graphs done", cycle, dones);
    #1;
    rst_n = 0;
    // Registers clear at the first edge after the units' reset stage, so check from the third
    @(posedge clk);
    @(posedge clk);
    repeat (3) begin
      @(posedge clk);
      if ({dispatch.wave_ready, dispatch.done_valid, barrier.req_valid, rd.req_valid,
           wr.req_valid, wr.data_valid, cache.req_valid, wtile.req_valid} != '0) begin
        errors++;
        $display(
            "ERROR %0t: outputs in reset: wave_ready %0b done_valid %0b barrier %0b read %0b write %0b data %0b cache %0b tile %0b",
            $time, dispatch.wave_ready, dispatch.done_valid, barrier.req_valid, rd.req_valid,
            wr.req_valid, wr.data_valid, cache.req_valid, wtile.req_valid);
      end
    end
    for (int unsigned g = 0; g < GraphCount; g++) done_seen[g] = 0;
    dones = 0;
    grants = 0;
    layer_dones = 0;
    u_mem.written.delete();
    #1;
    rst_n = 1;
    @(posedge clk);
    #1;

    // The program arrives in the first cycle the units are out of reset, then every wave runs
    fork
      run_dispatch(waves.size());
      begin
        while (dones < GraphCount && cycle < CycleLimit) begin
          repeat (100) @(posedge clk);
        end
      end
    join
    repeat (200) @(posedge clk);
    $display(
        "tb_engine: %0d graphs done at cycle %0d, %0d grants, %0d layers done, %0d tiles, %0d lookups, %0d barrier idle cycles",
        dones, cycle, grants, layer_dones, u_wbuf.served, u_cache.lookups, idle_cycles);
    errors += u_mem.errors + u_cache.errors;
    if (grants != layer_dones) begin
      errors++;
      $display("ERROR: %0d grants and %0d layers done", grants, layer_dones);
    end
    if (!dispatch.idle) begin
      errors++;
      $display("ERROR: engine not idle at the end");
    end
    check_results();
    $display("tb_engine: %0d chunks went through the staging buffer", staged_chunks);
    if (staged_chunks == 0) begin
      errors++;
      $display("ERROR: the GEMM-and-route pass never used the staging buffer");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_engine failed");
    end
    $finish;
  end

endmodule

// Behavioural graph engine

module tb_cmd_proc_engine
  import pgn_pkg::*;
  import tb_cmd_proc_pkg::*;
#(
    parameter int INDEX = 0
) (
    input logic                  clk,
    input logic                  rst_n,
          pgn_dispatch_if.engine dispatch,
          pgn_barrier_if.engine  barrier,
          pgn_job_if.listener    job,
          pgn_wtile_if.engine    wtile,

    // A failed image load ends in the next cycle
    input logic                   image_fail_ahead,
    input logic [BEAT_ADDR_W-1:0] image_fail_addr
);

  localparam int Capacity = 2;

  program_header_t header            [PROGRAM_SLOTS];
  wave_t           waves             [            $];
  program_header_t wave_header       [            $];
  graph_done_t     done_queue        [            $];
  int              done_ids          [            $];
  int unsigned     seed;
  longint          layers_run = 0;
  int              resets = 0;
  int              wave_resets;
  longint          tiles_checked = 0;
  bit              sent              [int];
  int              timed_id = -1;
  int              timed_step = -1;
  graph_done_t     timed_report;

  initial begin
    seed = 1 + INDEX * 7777;
    void'($value$plusargs("seed=%d", seed));
    seed = seed * 131 + INDEX;
  end

  // Program words as the broadcast writes them
  always @(posedge clk) begin
    if (job.load_valid && job.load_index == '0) begin
      header[job.load_slot] = program_header_t'(job.load_data);
    end
  end

  // A reset drops every wave, and the wave being run stops at its next step
  always @(negedge rst_n) begin
    resets++;
  end

  // Take waves, at most two held, with random pauses
  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.wave_ready <= 1'b0;
      waves.delete();
      wave_header.delete();
    end else begin
      if (dispatch.wave_valid && dispatch.wave_ready) begin
        wave_log_t entry;
        entry.engine = INDEX;
        entry.wave = dispatch.wave;
        entry.slot_epoch = job.slot_epoch;
        wave_log.push_back(entry);
        waves.push_back(dispatch.wave);
        wave_header.push_back(header[dispatch.wave.prog_slot]);
      end
      if (dispatch.wave_valid && !dispatch.wave_ready) begin
        $error("engine %0d: wave offered while not ready", INDEX);
        check_errors++;
      end
      dispatch.wave_ready <= (waves.size() < Capacity) && (random_next(seed) % 100 < 60);
    end
  end

  // Graph completions
  always @(posedge clk) begin
    if (!rst_n) begin
      dispatch.done_valid <= 1'b0;
      dispatch.done       <= '0;
      done_queue.delete();
      done_ids.delete();
      timed_id = -1;
    end else begin
      if (dispatch.done_valid && dispatch.done_ready) begin
        done_log_t entry;
        entry.engine = INDEX;
        entry.graph_id = done_ids[0];
        entry.done = dispatch.done;
        done_log.push_back(entry);
        void'(done_queue.pop_front());
        void'(done_ids.pop_front());
      end

      // Count the cycles from the last beat of the timed graph's failed image load
      if (timed_id >= 0 && timed_step >= 0) begin
        timed_step++;
      end else if (timed_id >= 0 && image_fail_ahead &&
                   beat_t'(image_fail_addr) == jobs[graphs[timed_id].job].fail_beat) begin
        timed_step = 0;
      end

      if (dispatch.done_valid && !dispatch.done_ready) begin
        dispatch.done_valid <= 1'b1;
        if (timed_id >= 0 && timed_step == jobs[graphs[timed_id].job].timed_offset + 1) begin
          $error("engine %0d: timed fault of graph %0d blocked by a waiting report", INDEX,
                 timed_id);
          check_errors++;
        end
      end else if (timed_id >= 0 && timed_step == jobs[graphs[timed_id].job].timed_offset + 1) begin
        // Send the timed fault in its own cycle, ahead of any queued report
        dispatch.done_valid <= 1'b1;
        dispatch.done       <= timed_report;
        done_queue.push_front(timed_report);
        done_ids.push_front(timed_id);
        jobs[graphs[timed_id].job].timed_time = $time;
        timed_id = -1;
      end else if (done_queue.size() != 0 && (random_next(seed) % 100 < 70)) begin
        dispatch.done_valid <= 1'b1;
        dispatch.done       <= done_queue[0];
      end else begin
        dispatch.done_valid <= 1'b0;
      end
    end
  end

  assign dispatch.idle = (waves.size() == 0) && (done_queue.size() == 0);
  assign dispatch.mac_count = '0;
  assign dispatch.barrier_idle = barrier.waiting;

  // Report every graph of a wave not yet reported with WEIGHT_BUS, as the engine ends it
  function automatic void end_wave(wave_t wave);
    graph_done_t report;
    int          graph_id;
    for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
      if (!wave.graph_valid[g]) continue;
      graph_id = graph_by_rowptr[beat_t'(wave.graphs[g].rowptr_addr)];
      if (sent.exists(graph_id)) continue;
      report = '0;
      report.prog_slot = wave.prog_slot;
      report.graph_index = wave.graphs[g].graph_index;
      report.code = ERR_WEIGHT_BUS;
      done_queue.push_back(report);
      done_ids.push_back(graph_id);
      sent[graph_id] = 1'b1;
    end
  endfunction

  // End the queued waves of a failed slot, all but the one being run
  always @(posedge clk) begin
    if (rst_n) begin
      for (int position = waves.size() - 1; position >= 1; position--) begin
        if (job.slot_failed[waves[position].prog_slot]) begin
          end_wave(waves[position]);
          waves.delete(position);
          wave_header.delete(position);
          queued_waves_ended++;
        end
      end
    end
  end

  // Read a tile through the weight buffer and compare it with the image in memory
  task automatic check_tile(int job_index, int layer, int tile_in_image, logic [TILE_W-1:0] ring);
    beat_t image_beat;
    image_beat = jobs[job_index].weight_base +
        beat_t'(jobs[job_index].header.layers[layer].image_offset) * 16;
    @(posedge clk);
    wtile.req_valid <= 1'b1;
    wtile.req_tile  <= ring;
    do @(posedge clk); while (!wtile.req_ready && resets == wave_resets);
    wtile.req_valid <= 1'b0;
    if (resets != wave_resets) return;
    do @(posedge clk); while (!wtile.rsp_valid && resets == wave_resets);
    if (resets != wave_resets) return;
    if (wtile.rsp_tile != ring) begin
      $error("engine %0d: tile %0d returned for %0d", INDEX, wtile.rsp_tile, ring);
      check_errors++;
    end
    for (int bank = 0; bank < NUM_TREES; bank++) begin
      if (wtile.rsp_data[bank] !== memory_read(
              image_beat + beat_t'(tile_in_image * 16 + bank)
          )) begin
        $error("engine %0d: job %0d layer %0d tile %0d bank %0d differs from its image", INDEX,
               job_index, layer, tile_in_image, bank);
        check_errors++;
        break;
      end
    end
    tiles_checked++;
  endtask

  task automatic run_wave();
    wave_t                                 wave;
    program_header_t                       wave_program;
    logic            [GRAPHS_PER_WAVE-1:0] live;
    int                                    graph_ids    [GRAPHS_PER_WAVE];
    int                                    job_index;
    logic            [         TILE_W-1:0] tile;
    int                                    tiles;
    int                                    load_cycles;
    graph_done_t                           report;

    wave = waves[0];
    wave_program = wave_header[0];
    wave_resets = resets;
    live = wave.graph_valid;
    job_index = -1;
    for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
      graph_ids[g] = -1;
      if (wave.graph_valid[g]) begin
        graph_ids[g] = graph_by_rowptr[beat_t'(wave.graphs[g].rowptr_addr)];
        job_index = graphs[graph_ids[g]].job;
      end
    end

    // Give the job's timed fault to the first graph of its first wave
    if (jobs[job_index].timed_offset != NO_TIMED_FAULT && jobs[job_index].timed_graph < 0) begin
      jobs[job_index].timed_graph = graph_ids[0];
      graphs[graph_ids[0]].engine_code = ERR_COL_RANGE;
      timed_report = '0;
      timed_report.prog_slot = wave.prog_slot;
      timed_report.graph_index = wave.graphs[0].graph_index;
      timed_report.code = ERR_COL_RANGE;
      timed_report.detail = 32'h00C0_0000 | wave.graphs[0].graph_index;
      timed_id = graph_ids[0];
      timed_step = -1;
      sent[graph_ids[0]] = 1'b1;
      live[0] = 1'b0;
    end

    // Load, with faults found in the graph's arrays. A failed slot ends the load at once.
    load_cycles = 5 + random_next(seed) % 60;
    if (jobs[job_index].load_cycles != 0) load_cycles = jobs[job_index].load_cycles;
    for (int step = 0; step < load_cycles; step++) begin
      @(posedge clk);
      if (resets != wave_resets) return;
      if (job.slot_failed[wave.prog_slot]) begin
        end_wave(wave);
        loading_waves_ended++;
        void'(waves.pop_front());
        void'(wave_header.pop_front());
        return;
      end
    end
    for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
      if (live[g] && graphs[graph_ids[g]].fault_at_load) begin
        report = '0;
        report.prog_slot = wave.prog_slot;
        report.graph_index = wave.graphs[g].graph_index;
        report.code = graphs[graph_ids[g]].engine_code;
        report.detail = 32'(g);
        done_queue.push_back(report);
        done_ids.push_back(graph_ids[g]);
        sent[graph_ids[g]] = 1'b1;
        live[g] = 1'b0;
      end
    end

    if (live != '0) begin
      for (int layer = 0; layer < int'(wave_program.num_layers); layer++) begin
        @(posedge clk);
        barrier.req_valid     <= 1'b1;
        barrier.req_prog_slot <= wave.prog_slot;
        barrier.req_layer     <= LAYER_W'(layer);
        barrier.waiting       <= 1'b1;
        do @(posedge clk); while (!barrier.grant && resets == wave_resets);
        tile = barrier.grant_image_tile;
        barrier.req_valid <= 1'b0;
        barrier.waiting   <= 1'b0;
        if (resets != wave_resets) return;
        layers_run++;

        // A layer whose image failed ends the wave after its layer_done
        if (barrier.grant_fault) begin
          @(posedge clk);
          barrier.layer_done <= 1'b1;
          @(posedge clk);
          barrier.layer_done <= 1'b0;
          end_wave(wave);
          void'(waves.pop_front());
          void'(wave_header.pop_front());
          return;
        end

        // The slot's program must be the one the wave was given
        if (header[wave.prog_slot] != wave_program) begin
          $error("engine %0d: program slot %0d changed under a wave", INDEX, wave.prog_slot);
          check_errors++;
        end

        // The image must be resident unless the job's weights failed at or before this layer
        tiles = int'(wave_program.layers[layer].image_tiles);
        if (tiles != 0 && (jobs[job_index].weight_fail_layer < 0 ||
                           layer < jobs[job_index].weight_fail_layer)) begin
          check_tile(job_index, layer, 0, tile);
          check_tile(job_index, layer, tiles - 1, tile + TILE_W'(tiles - 1));
        end

        repeat (10 + random_next(seed) % 80) @(posedge clk);
        if (resets != wave_resets) return;
        if (tiles != 0 && (jobs[job_index].weight_fail_layer < 0 ||
                           layer < jobs[job_index].weight_fail_layer)) begin
          check_tile(job_index, layer, tiles / 2, tile + TILE_W'(tiles / 2));
        end
        @(posedge clk);
        barrier.layer_done <= 1'b1;
        @(posedge clk);
        barrier.layer_done <= 1'b0;
      end

      // Write-back, then one report per live graph
      repeat (5 + random_next(seed) % 40) @(posedge clk);
      if (resets != wave_resets) return;
      for (int g = 0; g < GRAPHS_PER_WAVE; g++) begin
        if (live[g]) begin
          report = '0;
          report.prog_slot = wave.prog_slot;
          report.graph_index = wave.graphs[g].graph_index;
          report.code = graphs[graph_ids[g]].engine_code;
          report.overflow = graphs[graph_ids[g]].overflow;
          graphs[graph_ids[g]].ended = 1'b1;
          done_queue.push_back(report);
          done_ids.push_back(graph_ids[g]);
          sent[graph_ids[g]] = 1'b1;
        end
      end
    end
    void'(waves.pop_front());
    void'(wave_header.pop_front());
  endtask

  initial begin
    barrier.req_valid     = 1'b0;
    barrier.req_prog_slot = 1'b0;
    barrier.req_layer     = '0;
    barrier.layer_done    = 1'b0;
    barrier.waiting       = 1'b0;
    wtile.req_valid       = 1'b0;
    wtile.req_tile        = '0;
    forever begin
      @(posedge clk);
      if (rst_n && waves.size() != 0 && job.slot_failed[waves[0].prog_slot]) begin
        end_wave(waves[0]);
        queued_waves_ended++;
        void'(waves.pop_front());
        void'(wave_header.pop_front());
      end else if (rst_n && waves.size() != 0) begin
        run_wave();
        barrier.req_valid  <= 1'b0;
        barrier.waiting    <= 1'b0;
        barrier.layer_done <= 1'b0;
        wtile.req_valid    <= 1'b0;
      end
    end
  end

endmodule

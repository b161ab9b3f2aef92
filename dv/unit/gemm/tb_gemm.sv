// GEMM unit testbench

module tb_gemm;
  import pgn_pkg::*;

  localparam int unsigned GvecWords = 16;
  localparam int unsigned RandomPasses = 200;
  localparam int unsigned PassTimeout = 100000;
  localparam int unsigned LanesPerWord = WORD_FEATURES;
  localparam int unsigned InvFracBits = 14;
  localparam int unsigned NarrowWidths[3] = '{1, 40, 127};

  // Pass shape and data
  typedef struct {
    string       name;
    int unsigned nodes;
    int unsigned split;
    logic [1:0]  live;
    int unsigned in_width;
    int unsigned out_width;
    int unsigned wpn;
    int unsigned in_base;
    int unsigned out_base;
    int unsigned shift;
    pool_e       pool;
    bit          gvec;
    bit          gvec_buf;
    int unsigned image_tile;
    int unsigned weight_tile;
    // 0 small, 1 full range, 2 extremes, and only one value in the others:
    // 3 most negative, 4 minus one, 5 one, 6 most positive
    int unsigned feature_style;
    int unsigned weight_style;
    // Zero features beyond in_width, else zero the weights there
    bit          zero_tail_features;
    // Bypass update that writes the GEMM's output region, which the GEMM then leaves as
    // it was when its graphs are live
    bit          in_place;
    // Accumulating pass, the style of its old values, and a start behind a pass still
    // writing the input
    bit          acc;
    int unsigned old_style;
    bit          early;
  } pass_cfg_t;

  // Port behaviour
  typedef struct {
    int unsigned in_ready;
    int unsigned out_ready;
    int unsigned gvec_rd_ready;
    int unsigned gvec_wr_ready;
    int unsigned tile_ready;
    int unsigned tile_latency;
    int unsigned tile_extra;
  } port_cfg_t;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic            [       9:0] mac_count;
  int unsigned                  seed = 1;
  int unsigned                  errors = 0;
  int unsigned                  passes_run = 0;
  int unsigned                  staged_passes = 0;
  int unsigned                  in_place_passes = 0;
  port_cfg_t                    ports;

  // Expected results of the pass under test
  logic            [WORD_W-1:0] expected_feat     [FEAT_WORDS];
  logic            [WORD_W-1:0] initial_feat      [FEAT_WORDS];
  logic            [WORD_W-1:0] expected_gvec     [ GvecWords];
  int                           feat_group        [FEAT_WORDS] [2];
  int                           gvec_group        [ GvecWords] [2];
  int unsigned                  expected_writes;
  logic            [       1:0] expected_overflow;
  longint unsigned              expected_macs;
  int unsigned                  expected_groups;

  // Observed during the pass
  bit                           monitoring = 1'b0;
  bit                           counting = 1'b0;
  longint unsigned              pass_cycles;
  longint unsigned              pass_macs;
  longint unsigned              first_issue;
  longint unsigned              last_issue;
  longint unsigned              monitor_cycle = 0;
  int unsigned                  done_pulses;
  int unsigned                  last_chunks;
  bit                           upstream_ramp = 1'b0;
  int unsigned                  ramp_passes = 0;
  int unsigned                  acc_passes = 0;
  int unsigned                  old_reads     [FEAT_WORDS] [2];

  always #5 clk = ~clk;

  pgn_pass_if ctrl ();
  pgn_fbuf_if in_rd ();
  pgn_fbuf_if out_wr ();
  pgn_fbuf_if gvec_rd ();
  pgn_fbuf_if gvec_wr ();
  pgn_wtile_if wtile ();
  pgn_stage_if stage ();
  pass_ctx_t pass_context;

  pgn_gemm dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ctrl     (ctrl),
      .in_rd    (in_rd),
      .out_wr   (out_wr),
      .gvec_rd  (gvec_rd),
      .gvec_wr  (gvec_wr),
      .stage    (stage),
      .wtile    (wtile),
      .mac_count(mac_count)
  );

  tb_gemm_fbuf_model #(
      .WORDS(FEAT_WORDS),
      .NAME ("feature memory")
  ) feat (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd              (in_rd),
      .wr              (out_wr),
      .rd_ready_percent(ports.in_ready),
      .wr_ready_percent(ports.out_ready)
  );

  tb_gemm_fbuf_model #(
      .WORDS(GvecWords),
      .NAME ("graph vector store")
  ) gstore (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd              (gvec_rd),
      .wr              (gvec_wr),
      .rd_ready_percent(ports.gvec_rd_ready),
      .wr_ready_percent(ports.gvec_wr_ready)
  );

  tb_gemm_stage_model staging (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (ctrl.start),
      .stage        (stage),
      .ready_percent(ports.out_ready)
  );

  tb_gemm_wtile_model wbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .port         (wtile),
      .ready_percent(ports.tile_ready),
      .min_latency  (ports.tile_latency),
      .extra_latency(ports.tile_extra)
  );

  // Count an error
  task automatic error(input string text);
    errors++;
    if (errors <= 30) begin
      $display("ERROR %0t: %s", $time, text);
    end
  endtask

  // Reference arithmetic

  function automatic longint lane_value(input logic [WORD_W-1:0] word, input int unsigned lane);
    return longint'($signed(word[lane*DATA_W+:DATA_W]));
  endfunction

  // RNE(2^14 / count) by integer division and remainder
  function automatic longint model_inverse(input int unsigned count);
    longint quotient = (64'sd1 <<< InvFracBits) / count;
    longint remainder = (64'sd1 <<< InvFracBits) % count;
    if (2 * remainder > count || (2 * remainder == count && quotient[0])) begin
      quotient++;
    end
    return quotient;
  endfunction

  // Round value / 2^shift half to even from the floor and its remainder, then saturate
  function automatic int model_round(input longint value, input int unsigned shift,
                                     output bit saturated);
    longint quotient;
    longint remainder;
    longint half;
    if (shift == 0) begin
      quotient = value;
    end else if (shift >= 62) begin
      // Every value here is below 2^58 in magnitude
      quotient = 0;
    end else begin
      quotient  = value >>> shift;
      remainder = value - (quotient <<< shift);
      half      = 64'sd1 <<< (shift - 1);
      if (remainder > half || (remainder == half && quotient[0])) begin
        quotient++;
      end
    end
    saturated = 1'b0;
    if (quotient > 32767) begin
      saturated = 1'b1;
      return 32767;
    end else if (quotient < -32768) begin
      saturated = 1'b1;
      return -32768;
    end
    return int'(quotient);
  endfunction

  // Pick a value in a data style
  function automatic logic [DATA_W-1:0] styled_value(input int unsigned style);
    // Keep one copy of the body, which shortens the C++ build
    /* verilator no_inline_task */
    case (style)
      0: return DATA_W'($urandom_range(511) - 256);
      1: return DATA_W'($urandom());
      2: begin
        case ($urandom_range(
            5
        ))
          0: return 16'h8000;
          1: return 16'h7fff;
          2: return 16'hffff;
          3: return 16'h0001;
          4: return 16'h0000;
          default: return DATA_W'($urandom());
        endcase
      end
      3: return 16'h8000;
      4: return 16'hffff;
      5: return 16'h0001;
      default: return 16'h7fff;
    endcase
  endfunction

  // Stimulus

  function automatic int unsigned graph_nodes(input pass_cfg_t cfg, input int graph);
    return (graph == 0) ? cfg.split : cfg.nodes - cfg.split;
  endfunction

  function automatic bit graph_live(input pass_cfg_t cfg, input int graph);
    return cfg.live[graph] && (graph_nodes(cfg, graph) != 0);
  endfunction

  function automatic int unsigned absolute_tile(input pass_cfg_t cfg, input int unsigned tile);
    return (cfg.image_tile + cfg.weight_tile + tile) % WBUF_TILES;
  endfunction

  // Fill the memories, the graph vector store and the tiles of the pass
  task automatic fill_memories(input pass_cfg_t cfg);
    int unsigned ksteps = (cfg.in_width + 31) / 32;
    int unsigned groups = (cfg.out_width + 15) / 16;
    logic [WORD_W-1:0] word;

    // Background everywhere, so a stray write shows
    for (int unsigned address = 0; address < FEAT_WORDS; address++) begin
      for (int lane = 0; lane < LanesPerWord; lane++) begin
        word[lane*DATA_W+:DATA_W] = DATA_W'($urandom());
      end
      feat.memory[address] = word;
    end

    // Input rows, zero beyond in_width unless the weights are zero there
    for (int unsigned node = 0; node < cfg.nodes; node++) begin
      for (int unsigned kstep = 0; kstep < ksteps; kstep++) begin
        for (int lane = 0; lane < LanesPerWord; lane++) begin
          if (kstep * 32 + lane < cfg.in_width) begin
            word[lane*DATA_W+:DATA_W] = styled_value(cfg.feature_style);
          end else begin
            word[lane*DATA_W+:DATA_W] = cfg.zero_tail_features ? '0 : DATA_W'($urandom());
          end
        end
        feat.memory[cfg.in_base+node*cfg.wpn+kstep] = word;
      end
    end

    // Old values of an accumulating pass, in all lanes of every output word
    if (cfg.acc) begin
      for (int unsigned node = 0; node < cfg.nodes; node++) begin
        for (int unsigned word_index = 0; word_index < (groups + 1) / 2; word_index++) begin
          for (int lane = 0; lane < LanesPerWord; lane++) begin
            word[lane*DATA_W+:DATA_W] = styled_value(cfg.old_style);
          end
          feat.memory[cfg.out_base+node*cfg.wpn+word_index] = word;
        end
      end
    end

    // Graph vectors in every word
    for (int unsigned address = 0; address < GvecWords; address++) begin
      for (int lane = 0; lane < LanesPerWord; lane++) begin
        if ((address % 4) * 32 + lane < cfg.in_width) begin
          word[lane*DATA_W+:DATA_W] = styled_value(cfg.feature_style);
        end else begin
          word[lane*DATA_W+:DATA_W] = cfg.zero_tail_features ? '0 : DATA_W'($urandom());
        end
      end
      gstore.memory[address] = word;
    end

    // Tiles, with any value in columns beyond out_width
    for (int unsigned group = 0; group < groups; group++) begin
      for (int unsigned kstep = 0; kstep < ksteps; kstep++) begin
        int unsigned tile = absolute_tile(cfg, group * ksteps + kstep);
        for (int row = 0; row < NUM_TREES; row++) begin
          for (int lane = 0; lane < LanesPerWord; lane++) begin
            int unsigned column = group * 16 + row;
            int unsigned feature = kstep * 32 + lane;
            logic [DATA_W-1:0] weight;
            if (feature >= cfg.in_width) begin
              weight = cfg.zero_tail_features ? DATA_W'($urandom()) : '0;
            end else if (column >= cfg.out_width) begin
              weight = DATA_W'($urandom());
            end else begin
              weight = styled_value(cfg.weight_style);
            end
            wbuf.tiles[tile][row][lane*DATA_W+:DATA_W] = weight;
          end
        end
      end
    end
  endtask

  // Compute the expected writes, memories and flags of the pass
  task automatic build_expected(input pass_cfg_t cfg);
    int unsigned ksteps = (cfg.in_width + 31) / 32;
    int unsigned groups = (cfg.out_width + 15) / 16;
    int unsigned rows = cfg.gvec ? 2 : cfg.nodes;
    longint acc[64][128];
    bit row_live[64];
    int row_graph[64];

    for (int unsigned address = 0; address < FEAT_WORDS; address++) begin
      expected_feat[address] = feat.memory[address];
      initial_feat[address] = feat.memory[address];
      feat_group[address][0] = -1;
      feat_group[address][1] = -1;
      feat.write_count[address][0] = 0;
      feat.write_count[address][1] = 0;
      old_reads[address][0] = 0;
      old_reads[address][1] = 0;
    end
    for (int unsigned address = 0; address < GvecWords; address++) begin
      expected_gvec[address] = gstore.memory[address];
      gvec_group[address][0] = -1;
      gvec_group[address][1] = -1;
      gstore.write_count[address][0] = 0;
      gstore.write_count[address][1] = 0;
    end
    expected_writes   = 0;
    expected_overflow = '0;
    expected_macs     = 0;
    expected_groups   = groups;

    // Rows and their graphs
    for (int unsigned row = 0; row < rows; row++) begin
      row_graph[row] = cfg.gvec ? row : (row >= cfg.split ? 1 : 0);
      row_live[row]  = graph_live(cfg, row_graph[row]);
    end

    // Exact dot products over whole k-steps
    for (int unsigned row = 0; row < rows; row++) begin
      if (!row_live[row]) begin
        continue;
      end
      expected_macs += longint'(cfg.in_width) * cfg.out_width;
      for (int unsigned column = 0; column < groups * 16; column++) begin
        longint sum = 0;
        for (int unsigned feature = 0; feature < ksteps * 32; feature++) begin
          logic [WORD_W-1:0] input_word;
          logic [WORD_W-1:0] weight_word;
          int unsigned kstep = feature / 32;
          if (cfg.gvec) begin
            input_word = gstore.memory[{cfg.gvec_buf, row[0], kstep[1:0]}];
          end else begin
            input_word = feat.memory[cfg.in_base+row*cfg.wpn+kstep];
          end
          weight_word = wbuf.tiles[absolute_tile(cfg, (column/16)*ksteps+kstep)][column%16];
          sum += lane_value(input_word, feature % 32) * lane_value(weight_word, feature % 32);
        end

        // Start from the old value, aligned by the shift
        if (cfg.acc) begin
          logic [WORD_W-1:0] old_word;
          old_word = feat.memory[cfg.out_base+row*cfg.wpn+column/32];
          sum += lane_value(old_word, column % 32) <<< cfg.shift;
        end
        acc[row][column] = sum;
      end
    end

    if (cfg.pool == POOL_NONE) begin
      // One chunk per row and column group
      for (int unsigned row = 0; row < rows; row++) begin
        if (!row_live[row]) begin
          continue;
        end
        for (int unsigned group = 0; group < groups; group++) begin
          logic [CHUNK_W-1:0] chunk = '0;
          for (int lane = 0; lane < 16; lane++) begin
            int unsigned column = group * 16 + lane;
            bit saturated;
            int value;
            if (column < cfg.out_width) begin
              value = model_round(acc[row][column], cfg.shift, saturated);
              chunk[lane*DATA_W+:DATA_W] = DATA_W'(value);
              if (saturated) begin
                expected_overflow[row_graph[row]] = 1'b1;
              end
            end
          end
          expected_writes++;
          if (cfg.gvec) begin
            int unsigned address = {cfg.gvec_buf, row[0], group[2:1]};
            expected_gvec[address][group[0]*CHUNK_W+:CHUNK_W] = chunk;
            gvec_group[address][group[0]] = group;
          end else begin
            int unsigned address = cfg.out_base + row * cfg.wpn + group / 2;
            expected_feat[address][group[0]*CHUNK_W+:CHUNK_W] = chunk;
            feat_group[address][group[0]] = group;
          end
        end
      end
    end else begin
      // One chunk per graph and column group
      for (int graph = 0; graph < 2; graph++) begin
        if (!graph_live(cfg, graph)) begin
          continue;
        end
        for (int unsigned group = 0; group < groups; group++) begin
          logic [CHUNK_W-1:0] chunk = '0;
          int unsigned address = {cfg.gvec_buf, graph[0], group[2:1]};
          for (int lane = 0; lane < 16; lane++) begin
            int unsigned column = group * 16 + lane;
            longint pooled = 0;
            bit saturated;
            int value;
            for (int unsigned row = 0; row < rows; row++) begin
              if (row_live[row] && row_graph[row] == graph) begin
                pooled += acc[row][column];
              end
            end
            if (column < cfg.out_width) begin
              if (cfg.pool == POOL_MEAN) begin
                value = model_round(
                    pooled * model_inverse(
                        graph_nodes(cfg, graph)
                    ),
                    cfg.shift + InvFracBits,
                    saturated
                );
              end else begin
                value = model_round(pooled, cfg.shift, saturated);
              end
              chunk[lane*DATA_W+:DATA_W] = DATA_W'(value);
              if (saturated) begin
                expected_overflow[graph] = 1'b1;
              end
            end
          end
          expected_writes++;
          expected_gvec[address][group[0]*CHUNK_W+:CHUNK_W] = chunk;
          gvec_group[address][group[0]] = group;
        end
      end
    end
  endtask

  // Check that every chunk of the groups below a count is written and right
  task automatic check_groups_written(input int unsigned count);
    // An in-place pass counts groups whose last chunk is staged
    if (pass_in_place(pass_context)) begin
      if (staging.complete < int'(count)) begin
        error($sformatf("chunks_done %0d with %0d groups staged", count, staging.complete));
      end
      return;
    end
    for (int unsigned address = 0; address < FEAT_WORDS; address++) begin
      for (int half = 0; half < 2; half++) begin
        if (feat_group[address][half] >= 0 && feat_group[address][half] < int'(count)) begin
          if (feat.write_count[address][half] == 0 ||
              feat.memory[address][half*CHUNK_W+:CHUNK_W] !==
              expected_feat[address][half*CHUNK_W+:CHUNK_W]) begin
            error($sformatf(
                  "chunks_done %0d before word %0h half %0d is written", count, address, half));
          end
        end
      end
    end
    for (int unsigned address = 0; address < GvecWords; address++) begin
      for (int half = 0; half < 2; half++) begin
        if (gvec_group[address][half] >= 0 && gvec_group[address][half] < int'(count)) begin
          if (gstore.write_count[address][half] == 0 ||
              gstore.memory[address][half*CHUNK_W+:CHUNK_W] !==
              expected_gvec[address][half*CHUNK_W+:CHUNK_W]) begin
            error($sformatf(
                  "chunks_done %0d before graph vector word %0h half %0d is written",
                  count,
                  address,
                  half
                  ));
          end
        end
      end
    end
  endtask

  // Rows read only the chunks an upstream pass has written, and nothing is written
  // before that pass is over
  always @(posedge clk) begin
    if (monitoring && rst_n && !pass_context.pass.gemm_in_gvec) begin
      if (in_rd.req_valid && in_rd.req_ready && in_rd.req_half != 2'b11) begin
        check_old_read();
      end else if (in_rd.req_valid && in_rd.req_ready) begin
        int unsigned kstep;
        int unsigned needed;
        kstep  = (int'(in_rd.req_addr) - int'(pass_context.gemm_in_base)) % int'(pass_context.wpn);
        needed = 2 * kstep + 2;
        if (needed > (pass_context.pass.in_width + 15) / 16) begin
          needed = (pass_context.pass.in_width + 15) / 16;
        end
        if (ctrl.upstream_chunks < needed) begin
          error($sformatf("k-step %0d read with %0d upstream chunks written", kstep,
                          ctrl.upstream_chunks));
        end
      end
    end
    if (monitoring && rst_n && pass_context.pass.gemm_acc && out_wr.req_valid &&
        out_wr.req_ready) begin
      for (int half = 0; half < 2; half++) begin
        if (out_wr.req_half[half] && old_reads[out_wr.req_addr][half] != 1) begin
          error($sformatf(
                "word %0h half %0d written after %0d reads of its old value",
                out_wr.req_addr,
                half,
                old_reads[out_wr.req_addr][half]
                ));
        end
      end
    end
    if (monitoring && rst_n && (ctrl.upstream_chunks != MAX_CHUNKS) &&
        ((out_wr.req_valid && out_wr.req_ready) || (gvec_wr.req_valid && gvec_wr.req_ready) ||
         (stage.wr_valid && stage.wr_ready))) begin
      error($sformatf("output written with %0d upstream chunks", ctrl.upstream_chunks));
    end
  end

  // An old value is read once, in an accumulating pass, from the output region, after the
  // pass before has written its chunk
  task automatic check_old_read();
    int unsigned offset;
    int unsigned group;
    int half;
    half   = in_rd.req_half[1] ? 1 : 0;
    offset = (int'(in_rd.req_addr) - int'(pass_context.gemm_out_base) + FEAT_WORDS) % FEAT_WORDS;
    group  = 2 * (offset % int'(pass_context.wpn)) + half;
    if (!pass_context.pass.gemm_acc) begin
      error($sformatf("half read of word %0h in a pass that does not accumulate", in_rd.req_addr));
    end else if (!$onehot(in_rd.req_half)) begin
      error($sformatf("old value read with half mask %b", in_rd.req_half));
    end else if (offset >= int'(pass_context.num_nodes) * int'(pass_context.wpn) ||
                 group >= (pass_context.pass.out_width + 15) / 16) begin
      error($sformatf("old value read of word %0h outside the output", in_rd.req_addr));
    end else begin
      old_reads[in_rd.req_addr][half]++;
      if (ctrl.upstream_chunks <= group) begin
        error($sformatf(
              "old value of group %0d read with %0d upstream chunks written",
              group,
              ctrl.upstream_chunks
              ));
      end
    end
  endtask

  // Watch the pass control and count MACs
  always @(posedge clk) begin
    monitor_cycle++;
    if (monitoring && rst_n) begin
      // Count from the start edge to the done edge
      if (ctrl.start) begin
        counting = 1'b1;
      end
      if (counting) begin
        pass_cycles++;
      end
      if (ctrl.done) begin
        counting = 1'b0;
      end
      pass_macs += mac_count;
      if (mac_count != 0) begin
        if (first_issue == 0) begin
          first_issue = monitor_cycle;
        end
        last_issue = monitor_cycle;
      end
      if (ctrl.done) begin
        done_pulses++;
      end
      if (ctrl.start) begin
        // The count of the previous pass clears after this edge
        last_chunks = 0;
      end else if (ctrl.chunks_done < last_chunks) begin
        error($sformatf("chunks_done fell from %0d to %0d", last_chunks, ctrl.chunks_done));
      end else if (ctrl.chunks_done > last_chunks) begin
        check_groups_written(ctrl.chunks_done);
        last_chunks = ctrl.chunks_done;
      end
    end
  end

  // Count the hazards and stalls that the passes reach
  localparam int unsigned CoverPoints = 11;
  localparam string CoverNames[CoverPoints] = '{
      "forward from the last result",
      "forward from the result before",
      "forward from the third result",
      "feature read refused",
      "row waits for a tile",
      "row waits for a queue entry",
      "chunk write refused",
      "graph vector write refused",
      "old value read refused",
      "old value waits for the upstream pass",
      "forward from a load item"
  };
  longint unsigned cover_counts[CoverPoints];

  always @(posedge clk) begin
    if (rst_n) begin
      bit used;
      used = dut.u_pipe.u_acc.accumulate_entry.valid && !dut.u_pipe.u_acc.g_tree[0].select.fresh;
      cover_counts[0] += longint'(used && dut.u_pipe.u_acc.g_tree[0].select.result);
      cover_counts[1] += longint'(used && !dut.u_pipe.u_acc.g_tree[0].select.result &&
                                  dut.u_pipe.u_acc.g_tree[0].select.older);
      cover_counts[2] += longint'(used && !dut.u_pipe.u_acc.g_tree[0].select.result &&
                                  !dut.u_pipe.u_acc.g_tree[0].select.older &&
                                  dut.u_pipe.u_acc.g_tree[0].select.oldest);
      cover_counts[3] += longint'(in_rd.req_valid && !in_rd.req_ready);
      cover_counts[4] += longint'(dut.state == dut.STATE_RUN && !dut.tile_ready);
      cover_counts[5] += longint'(dut.state == dut.STATE_RUN && dut.tile_ready &&
                                  dut.issue_item.emit && !dut.credit_available);
      cover_counts[6] += longint'(out_wr.req_valid && !out_wr.req_ready);
      cover_counts[7] += longint'(gvec_wr.req_valid && !gvec_wr.req_ready);
      cover_counts[8] += longint'(in_rd.req_valid && !in_rd.req_ready && dut.loading);
      cover_counts[9] += longint'(dut.state == dut.STATE_RUN && dut.loading && !dut.u_issue.upstream_ready);
      cover_counts[10] += longint'(used && ((dut.u_pipe.u_acc.g_tree[0].select.result &&
                                             dut.u_pipe.u_acc.result_entry.load) ||
                                            (!dut.u_pipe.u_acc.g_tree[0].select.result &&
                                             dut.u_pipe.u_acc.g_tree[0].select.older &&
                                             dut.u_pipe.u_acc.older_entry.load)));
    end
  end

  // Report the cover points, each of which must be reached
  task automatic report_cover();
    for (int point = 0; point < CoverPoints; point++) begin
      $display("tb_gemm: cover %s: %0d cycles", CoverNames[point], cover_counts[point]);
      if (cover_counts[point] == 0) begin
        error($sformatf("cover point never reached: %s", CoverNames[point]));
      end
    end
  endtask

  // Compare the memories and flags after the pass
  task automatic check_pass(input pass_cfg_t cfg);
    int unsigned writes = 0;
    int unsigned mismatches = 0;
    logic [WORD_W-1:0] memory_expected;
    bit in_place;
    in_place = pass_in_place(pass_context);
    for (int unsigned address = 0; address < FEAT_WORDS; address++) begin
      memory_expected = in_place ? initial_feat[address] : expected_feat[address];
      for (int half = 0; half < 2; half++) begin
        writes += feat.write_count[address][half];
        if (old_reads[address][half] != ((cfg.acc && feat_group[address][half] >= 0) ? 1 : 0)) begin
          error($sformatf(
                "%s: old value of word %0h half %0d read %0d times",
                cfg.name,
                address,
                half,
                old_reads[address][half]
                ));
        end
        if (feat.write_count[address][half] !=
            ((feat_group[address][half] >= 0 && !in_place) ? 1 : 0)) begin
          error($sformatf(
                "%s: word %0h half %0d written %0d times",
                cfg.name,
                address,
                half,
                feat.write_count[address][half]
                ));
        end
      end
      if (feat.memory[address] !== memory_expected) begin
        mismatches++;
        if (mismatches <= 4) begin
          error($sformatf(
                "%s: word %0h\n  got      %h\n  expected %h",
                cfg.name,
                address,
                feat.memory[address],
                memory_expected
                ));
        end
      end
    end
    for (int unsigned address = 0; address < GvecWords; address++) begin
      for (int half = 0; half < 2; half++) begin
        writes += gstore.write_count[address][half];
        if (gstore.write_count[address][half] != ((gvec_group[address][half] >= 0) ? 1 : 0)) begin
          error($sformatf(
                "%s: graph vector word %0h half %0d written %0d times",
                cfg.name,
                address,
                half,
                gstore.write_count[address][half]
                ));
        end
      end
      if (gstore.memory[address] !== expected_gvec[address]) begin
        mismatches++;
        if (mismatches <= 4) begin
          error($sformatf(
                "%s: graph vector word %0h\n  got      %h\n  expected %h",
                cfg.name,
                address,
                gstore.memory[address],
                expected_gvec[address]
                ));
        end
      end
    end
    if (mismatches > 4) begin
      error($sformatf("%s: %0d words differ in all", cfg.name, mismatches));
    end
    if (writes != (in_place ? 0 : expected_writes)) begin
      error($sformatf("%s: %0d chunk writes, expected %0d", cfg.name, writes,
                      in_place ? 0 : expected_writes));
    end
    check_staging(cfg);
    if (ctrl.overflow !== expected_overflow) begin
      error($sformatf("%s: overflow %b, expected %b", cfg.name, ctrl.overflow, expected_overflow));
    end
    if (pass_macs != expected_macs) begin
      error($sformatf("%s: %0d MACs counted, expected %0d", cfg.name, pass_macs, expected_macs));
    end
    if (ctrl.chunks_done != expected_groups) begin
      error($sformatf(
            "%s: chunks_done %0d, expected %0d", cfg.name, ctrl.chunks_done, expected_groups));
    end
    if (done_pulses != 1) begin
      error($sformatf("%s: %0d done pulses", cfg.name, done_pulses));
    end
    if (ctrl.busy) begin
      error($sformatf("%s: busy after done", cfg.name));
    end
  endtask

  // A staged pass writes every output chunk to the staging buffer as well
  task automatic check_staging(input pass_cfg_t cfg);
    int unsigned expected;
    expected = pass_staged(pass_context) ? expected_writes : 0;
    if (pass_staged(pass_context)) staged_passes++;
    if (pass_in_place(pass_context)) in_place_passes++;
    if (staging.writes != expected) begin
      error($sformatf("%s: %0d staging writes, expected %0d", cfg.name, staging.writes, expected));
    end
    foreach (staging.staged[name]) begin
      int node;
      int group;
      int address;
      void'($sscanf(name, "%d.%d", node, group));
      address = (cfg.out_base + node * cfg.wpn + group / 2) % FEAT_WORDS;
      if (staging.staged[name] !== expected_feat[address][CHUNK_W*(group%2)+:CHUNK_W]) begin
        error($sformatf(
              "%s: staged node %0d group %0d differs from its output", cfg.name, node, group));
      end
    end
  endtask

  // Build the pass context
  function automatic pass_ctx_t make_ctx(input pass_cfg_t cfg);
    // Keep one copy of the body, which shortens the C++ build
    /* verilator no_inline_task */
    pass_ctx_t ctx;
    ctx = '0;
    ctx.pass.reserved = '1;
    ctx.pass.gemm_en = 1'b1;
    ctx.pass.route_en = 1'($urandom());
    ctx.pass.pool = cfg.pool;
    ctx.pass.gemm_in_gvec = cfg.gvec;
    ctx.pass.gemm_in_region = REGION_W'($urandom());
    ctx.pass.gemm_out_region = REGION_W'($urandom());
    ctx.pass.in_width = 8'(cfg.in_width);
    ctx.pass.weight_tile = TILE_W'(cfg.weight_tile);
    ctx.pass.gemm_shift = 6'(cfg.shift);
    ctx.pass.gemm_acc = cfg.acc;
    ctx.pass.const_tile = TILE_W'($urandom());
    ctx.pass.out_width = 8'(cfg.out_width);
    ctx.layer = LAYER_W'($urandom());
    ctx.gemm_in_base = FEAT_ADDR_W'(cfg.in_base);
    ctx.gemm_out_base = FEAT_ADDR_W'(cfg.out_base);
    ctx.src_base = ($urandom_range(2) == 0) ? FEAT_ADDR_W'(cfg.out_base) : FEAT_ADDR_W'($urandom());
    ctx.dst_base = FEAT_ADDR_W'($urandom());
    ctx.out_base = FEAT_ADDR_W'($urandom());
    if (cfg.in_place && !cfg.acc) begin
      ctx.pass.route_en = 1'b0;
      ctx.pass.upd_len = 4'($urandom_range(UPD_OPS, 1));
      ctx.pass.dst_region = ctx.pass.gemm_out_region;
      ctx.pass.out_region = ctx.pass.gemm_out_region;
      ctx.dst_base = ctx.gemm_out_base;
      ctx.out_base = ctx.gemm_out_base;
    end
    ctx.wpn = 3'(cfg.wpn);
    ctx.num_nodes = NODE_COUNT_W'(cfg.nodes);
    ctx.split = NODE_COUNT_W'(cfg.split);
    ctx.graph_live = cfg.live;
    ctx.image_tile = TILE_W'(cfg.image_tile);
    ctx.gvec_buf = cfg.gvec_buf;
    return ctx;
  endfunction

  // Start a pass at the next clock edge and wait for done
  task automatic run_pass(input pass_cfg_t cfg);
    pass_cycles = 0;
    pass_macs   = 0;
    first_issue = 0;
    last_issue  = 0;
    done_pulses = 0;
    last_chunks = 0;
    monitoring  = 1'b1;
    pass_context = make_ctx(cfg);
    ctrl.ctx    = pass_context;
    ctrl.start  = 1'b1;
    ctrl.upstream_chunks = upstream_ramp ? '0 : (CHUNK_IDX_W + 1)'(MAX_CHUNKS);
    @(negedge clk);
    ctrl.start = 1'b0;
    ctrl.ctx   = 'x;
    for (int unsigned cycle = 0; cycle < PassTimeout && !ctrl.done; cycle++) begin
      // Raise the upstream count now and then, as a route stage before this pass would
      if ((ctrl.upstream_chunks != MAX_CHUNKS) && ($urandom_range(24) == 0)) begin
        ctrl.upstream_chunks = ctrl.upstream_chunks + 1'b1;
      end
      @(negedge clk);
    end
    ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(MAX_CHUNKS);
    if (!ctrl.done) begin
      error($sformatf("%s: no done after %0d cycles", cfg.name, PassTimeout));
    end

    // Let a second done pulse show
    repeat (3) @(negedge clk);
    monitoring = 1'b0;
    check_pass(cfg);
    passes_run++;
  endtask

  // Draw a legal random pass
  function automatic pass_cfg_t random_cfg(input string name);
    // Keep one copy of the body, which shortens the C++ build
    /* verilator no_inline_task */
    pass_cfg_t   cfg;
    int unsigned region;
    int unsigned need;
    cfg.name      = name;
    cfg.nodes     = ($urandom_range(3) == 0) ? $urandom_range(8, 1) : $urandom_range(64, 1);
    cfg.in_width  = ($urandom_range(3) == 0) ? 32 * $urandom_range(4, 1) : $urandom_range(128, 1);
    cfg.out_width = ($urandom_range(3) == 0) ? 16 * $urandom_range(8, 1) : $urandom_range(128, 1);

    // One or two graphs, some of them faulted
    if (cfg.nodes == 1 || $urandom_range(2) == 0) begin
      cfg.split = cfg.nodes;
      cfg.live  = 2'b01;
    end else begin
      cfg.split = $urandom_range(cfg.nodes - 1, 1);
      cfg.live  = 2'b11;
    end
    case ($urandom_range(
        9
    ))
      0: cfg.live = 2'b10;
      1: cfg.live = 2'b01;
      2: cfg.live = 2'b00;
      default: ;
    endcase

    // Regions that never overlap
    need = (((cfg.in_width > cfg.out_width) ? cfg.in_width : cfg.out_width) + 31) / 32;
    cfg.wpn = $urandom_range(4, need);
    region = 64 * cfg.wpn;
    cfg.in_base = $urandom_range(FEAT_WORDS / 2 - region);
    cfg.out_base = FEAT_WORDS / 2 + $urandom_range(FEAT_WORDS / 2 - region);
    if ($urandom_range(1)) begin
      int unsigned swap = cfg.in_base;
      cfg.in_base  = cfg.out_base;
      cfg.out_base = swap;
    end

    case ($urandom_range(
        3
    ))
      0: cfg.shift = $urandom_range(7);
      1: cfg.shift = $urandom_range(63, 25);
      default: cfg.shift = $urandom_range(24, 8);
    endcase
    case ($urandom_range(
        5
    ))
      0: cfg.pool = POOL_SUM;
      1: cfg.pool = POOL_MEAN;
      default: cfg.pool = POOL_NONE;
    endcase
    cfg.gvec = ($urandom_range(5) == 0);
    cfg.gvec_buf = 1'($urandom());
    cfg.image_tile = $urandom_range(WBUF_TILES - 1);
    cfg.weight_tile = $urandom_range(WBUF_TILES - 1);
    cfg.feature_style = $urandom_range(2);
    cfg.weight_style = $urandom_range(2);
    cfg.zero_tail_features = 1'($urandom());

    // One pass in four that may accumulate does
    cfg.acc = (cfg.pool == POOL_NONE) && !cfg.gvec && ($urandom_range(3) == 0);
    if (cfg.acc && cfg.shift > GEMM_ACC_MAX_SHIFT) begin
      cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
    end
    cfg.old_style = $urandom_range(2);
    cfg.early = 1'b0;
    cfg.in_place = (cfg.pool == POOL_NONE) && !cfg.gvec && !cfg.acc && ($urandom_range(3) == 0);
    return cfg;
  endfunction

  // Draw random port behaviour
  function automatic port_cfg_t random_ports();
    // Keep one copy of the body, which shortens the C++ build
    /* verilator no_inline_task */
    port_cfg_t port;
    port.in_ready      = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 30);
    port.out_ready     = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 20);
    port.gvec_rd_ready = $urandom_range(100, 30);
    port.gvec_wr_ready = $urandom_range(100, 30);
    port.tile_ready    = ($urandom_range(2) == 0) ? 100 : $urandom_range(95, 30);
    port.tile_latency  = $urandom_range(12, 1);
    port.tile_extra    = ($urandom_range(1) == 0) ? 0 : $urandom_range(10);
    return port;
  endfunction

  function automatic port_cfg_t ideal_ports(input int unsigned latency);
    port_cfg_t port;
    port.in_ready      = 100;
    port.out_ready     = 100;
    port.gvec_rd_ready = 100;
    port.gvec_wr_ready = 100;
    port.tile_ready    = 100;
    port.tile_latency  = latency;
    port.tile_extra    = 0;
    return port;
  endfunction

  function automatic pass_cfg_t full_cfg(input string name, input int unsigned nodes);
    // Keep one copy of the body, which shortens the C++ build
    /* verilator no_inline_task */
    pass_cfg_t cfg;
    cfg = random_cfg(name);
    cfg.nodes = nodes;
    cfg.split = nodes / 2;
    cfg.live = 2'b11;
    cfg.in_width = 128;
    cfg.out_width = 128;
    cfg.wpn = 4;
    cfg.in_base = 0;
    cfg.out_base = 512;
    cfg.pool = POOL_NONE;
    cfg.gvec = 1'b0;
    cfg.in_place = 1'b0;
    cfg.acc = 1'b0;
    return cfg;
  endfunction

  // One entry of the test plan
  typedef enum {
    KIND_CHECK,
    KIND_UTILIZATION,
    KIND_RESET
  } kind_e;

  typedef struct {
    kind_e     kind;
    pass_cfg_t cfg;
    port_cfg_t ports;
    real       minimum;
  } plan_entry_t;

  plan_entry_t plan[$];

  // Append a checked pass to the plan
  function automatic void plan_check(input pass_cfg_t cfg, input port_cfg_t port);
    plan.push_back('{kind: KIND_CHECK, cfg: cfg, ports: port, minimum: 0.0});
  endfunction

  // Build the list of passes
  function automatic void build_plan();
    pass_cfg_t cfg;

    // Start in the first cycle after reset. The pass is staged, so the staging buffer
    // sees the output queue's head before any entry of the queue was written.
    cfg = random_cfg("after reset");
    cfg.pool = POOL_NONE;
    cfg.gvec = 1'b0;
    cfg.acc = 1'b0;
    cfg.in_place = 1'b1;
    cfg.live[0] = 1'b1;
    plan_check(cfg, random_ports());

    // Utilization at full width on ideal ports
    plan.push_back('{kind: KIND_UTILIZATION, cfg: full_cfg("utilization 64", 64),
                   ports: ideal_ports(6), minimum: 0.90});
    plan.push_back('{kind: KIND_UTILIZATION, cfg: full_cfg("utilization 8", 8),
                   ports: ideal_ports(6), minimum: 0.0});

    // An accumulating pass spends one more row slot per column group, so four k-steps
    // keep four fifths of the floor above
    cfg = full_cfg("accumulate utilization 64", 64);
    cfg.acc = 1'b1;
    cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
    plan.push_back('{kind: KIND_UTILIZATION, cfg: cfg, ports: ideal_ports(6), minimum: 0.72});

    // Largest sums, which need more than 40 bits when pooled
    cfg = full_cfg("pool sum extreme", 64);
    cfg.split = 64;
    cfg.live = 2'b01;
    cfg.pool = POOL_SUM;
    cfg.shift = 29;
    cfg.feature_style = 3;
    cfg.weight_style = 3;
    plan_check(cfg, random_ports());
    cfg.name  = "pool mean extreme";
    cfg.pool  = POOL_MEAN;
    cfg.shift = 23;
    plan_check(cfg, random_ports());
    cfg.name = "saturate";
    cfg.pool = POOL_NONE;
    cfg.shift = 20;
    cfg.feature_style = 2;
    cfg.weight_style = 2;
    plan_check(cfg, random_ports());

    // Most negative pooled sums, each half way between two results
    cfg = full_cfg("pool sum most negative", 64);
    cfg.split = 64;
    cfg.live = 2'b01;
    cfg.pool = POOL_SUM;
    cfg.shift = 29;
    cfg.feature_style = 3;
    cfg.weight_style = 6;
    plan_check(cfg, random_ports());
    cfg.name  = "pool mean most negative";
    cfg.pool  = POOL_MEAN;
    cfg.shift = 23;
    plan_check(cfg, random_ports());

    // Products of minus one, whose low halves carry through every adder
    for (int pool = 0; pool < 3; pool++) begin
      cfg = full_cfg("carry through", 64);
      cfg.split = 40;
      cfg.pool = pool_e'(pool);
      cfg.shift = 0;
      cfg.feature_style = 5;
      cfg.weight_style = 4;
      plan_check(cfg, random_ports());
    end

    // Graph vector input with each pooling
    for (int pool = 0; pool < 3; pool++) begin
      cfg = random_cfg("graph vector");
      cfg.gvec = 1'b1;
      cfg.acc = 1'b0;
      cfg.pool = pool_e'(pool);
      plan_check(cfg, random_ports());
    end

    // Small waves reuse accumulators back to back
    for (int unsigned nodes = 1; nodes <= 4; nodes++) begin
      cfg = random_cfg("small wave");
      cfg.nodes = nodes;
      cfg.split = nodes;
      cfg.live = 2'b01;
      plan_check(cfg, random_ports());
    end

    // Accumulating passes at both ends of the shift range
    cfg = full_cfg("accumulate shift 0", 64);
    cfg.acc = 1'b1;
    cfg.shift = 0;
    cfg.old_style = 1;
    plan_check(cfg, random_ports());
    cfg.name = "accumulate shift 23";
    cfg.shift = GEMM_ACC_MAX_SHIFT;
    cfg.feature_style = 2;
    cfg.weight_style = 2;
    cfg.old_style = 2;
    plan_check(cfg, random_ports());

    // Largest accumulator values of either sign, which saturate
    cfg = full_cfg("accumulate most positive", 64);
    cfg.acc = 1'b1;
    cfg.shift = GEMM_ACC_MAX_SHIFT;
    cfg.feature_style = 3;
    cfg.weight_style = 3;
    cfg.old_style = 6;
    plan_check(cfg, random_ports());
    cfg.name = "accumulate most negative";
    cfg.weight_style = 6;
    cfg.old_style = 3;
    plan_check(cfg, random_ports());

    // Old values that round half to even, and a result that cancels to zero
    cfg = full_cfg("accumulate minus one", 64);
    cfg.acc = 1'b1;
    cfg.shift = 1;
    cfg.feature_style = 5;
    cfg.weight_style = 4;
    cfg.old_style = 4;
    plan_check(cfg, random_ports());

    // Output widths that end inside a column group
    foreach (NarrowWidths[index]) begin
      cfg = full_cfg("accumulate narrow", $urandom_range(64, 2));
      cfg.split = $urandom_range(cfg.nodes - 1, 1);
      cfg.acc = 1'b1;
      cfg.in_width = $urandom_range(128, 1);
      cfg.out_width = NarrowWidths[index];
      cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
      plan_check(cfg, random_ports());
    end

    // Small waves, where a row's first k-step takes its load item's result by forwarding
    for (int unsigned nodes = 1; nodes <= 4; nodes++) begin
      cfg = random_cfg("accumulate small wave");
      cfg.acc = 1'b1;
      cfg.pool = POOL_NONE;
      cfg.gvec = 1'b0;
      cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
      cfg.nodes = nodes;
      cfg.split = nodes;
      cfg.live = 2'b01;
      plan_check(cfg, random_ports());
    end

    // Early start behind a pass that is still writing the input
    for (int unsigned pass = 0; pass < 4; pass++) begin
      cfg = random_cfg("accumulate early");
      cfg.acc = 1'b1;
      cfg.pool = POOL_NONE;
      cfg.gvec = 1'b0;
      cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
      cfg.early = 1'b1;
      plan_check(cfg, random_ports());
    end

    // In-place passes, whose chunks go to the staging buffer only
    for (int unsigned pass = 0; pass < 3; pass++) begin
      cfg = full_cfg("in place", $urandom_range(64, 1));
      cfg.split = cfg.nodes;
      cfg.live = 2'b01;
      cfg.in_place = 1'b1;
      plan_check(cfg, random_ports());
    end

    // Random shapes on random ports
    for (int unsigned pass = 0; pass < RandomPasses; pass++) begin
      plan_check(random_cfg($sformatf("random %0d", pass)), random_ports());
    end

    // Reset in mid-pass, then start in the first cycle after it
    plan.push_back('{kind: KIND_RESET, cfg: full_cfg("reset in mid-pass", 64),
                   ports: random_ports(), minimum: 0.0});
    plan_check(random_cfg("after mid-pass reset"), random_ports());
    cfg = full_cfg("reset in an accumulating pass", 64);
    cfg.acc = 1'b1;
    cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
    plan.push_back('{kind: KIND_RESET, cfg: cfg, ports: random_ports(), minimum: 0.0});
    cfg = full_cfg("accumulate after reset", 64);
    cfg.acc = 1'b1;
    cfg.shift = $urandom_range(GEMM_ACC_MAX_SHIFT);
    plan_check(cfg, random_ports());
  endfunction

  // Report the utilization of the last pass
  task automatic check_utilization(input pass_cfg_t cfg, input real minimum);
    real utilization;
    longint unsigned window;
    longint unsigned rows;
    utilization = real'(pass_macs) / (real'(pass_cycles) * NUM_TREES * MACS_PER_TREE);
    window = last_issue - first_issue + 1;
    rows = pass_macs / (NUM_TREES * MACS_PER_TREE);

    // Load items of every column group but the first fall inside the window
    if (cfg.acc) begin
      rows += longint'(cfg.nodes) * ((cfg.out_width + 15) / 16 - 1);
    end
    $display(
        "tb_gemm: %s: %0d nodes, tile latency %0d: %0d MACs in %0d cycles, utilization %.1f%%, %0d issue cycles for %0d rows",
        cfg.name, cfg.nodes, ports.tile_latency, pass_macs, pass_cycles, 100.0 * utilization,
        window, rows);
    if (utilization < minimum) begin
      error($sformatf(
            "%s: utilization %.1f%% below %.1f%%", cfg.name, 100.0 * utilization, 100.0 * minimum));
    end
    if (window != rows) begin
      error($sformatf("%s: %0d issue cycles for %0d rows", cfg.name, window, rows));
    end
  endtask

  // Start a pass, reset the unit in mid-pass and release the reset
  task automatic reset_in_pass(input pass_cfg_t cfg);
    ctrl.ctx   = make_ctx(cfg);
    ctrl.start = 1'b1;
    @(negedge clk);
    ctrl.start = 1'b0;
    repeat ($urandom_range(900, 100)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_gemm: %s: reset released", cfg.name);
  endtask

  // Tests

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ctrl.start = 1'b0;
    ctrl.ctx = '0;
    ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(MAX_CHUNKS);
    build_plan();
    $display("tb_gemm: seed %0d, %0d passes", seed, plan.size());

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    foreach (plan[index]) begin
      int unsigned errors_before;
      pass_cfg_t   cfg;
      errors_before = errors;
      cfg = plan[index].cfg;
      ports = plan[index].ports;
      fill_memories(cfg);
      if (plan[index].kind == KIND_RESET) begin
        reset_in_pass(cfg);
        continue;
      end
      build_expected(cfg);

      // Let one checked pass in four follow a pass that is still writing its input
      upstream_ramp = (plan[index].kind != KIND_UTILIZATION) && !cfg.gvec &&
          (cfg.early || ($urandom_range(
          3
      ) == 0));
      if (cfg.acc) acc_passes++;
      if (upstream_ramp) ramp_passes++;
      run_pass(cfg);
      $display(
          "tb_gemm: %s: nodes %0d split %0d live %b in %0d out %0d shift %0d pool %0d gvec %0d acc %0d: %0d cycles, %s",
          cfg.name, cfg.nodes, cfg.split, cfg.live, cfg.in_width, cfg.out_width, cfg.shift,
          cfg.pool, cfg.gvec, cfg.acc, pass_cycles, (errors == errors_before) ? "ok" : "FAIL");
      if (plan[index].kind == KIND_UTILIZATION) begin
        check_utilization(cfg, plan[index].minimum);
      end
    end

    // Verdict
    report_cover();
    errors += feat.errors + gstore.errors + staging.errors;
    $display(
        "tb_gemm: %0d passes run, %0d of them staged, %0d in place, %0d accumulating, %0d behind a rising upstream count",
        passes_run, staged_passes, in_place_passes, acc_passes, ramp_passes);
    if (in_place_passes == 0) error("no in-place pass run");
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_gemm failed");
    end
    $finish;
  end

endmodule

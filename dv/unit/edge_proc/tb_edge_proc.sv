// Edge processor testbench

module tb_edge_proc;
  import pgn_pkg::*;
  import tb_edge_pkg::*;

  localparam int unsigned LoadTimeout = 100000;
  localparam int unsigned FetchTimeout = 20000;

  // How a wave is run
  typedef enum int {
    MODE_NORMAL,
    MODE_FLUSH_SAME,
    MODE_FLUSH_OTHER,
    MODE_RESET,
    MODE_MEASURE,
    MODE_ENDED_BUFFER,
    MODE_ENDED_CONTEXT,
    MODE_WAVE_END
  } mode_e;

  // Kinds of malformed graph
  typedef enum int {
    BAD_NONE,
    BAD_ROWPTR_START,
    BAD_ROWPTR_ORDER,
    BAD_ROWPTR_END,
    BAD_COL_RANGE,
    BAD_COL_ORDER,
    BAD_NODE_CODE,
    BAD_EDGE_CODE,
    BAD_SLOTS,
    BAD_LOAD_SLVERR,
    BAD_LOAD_DECERR
  } bad_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  pgn_job_if job ();
  pgn_mem_rd_if rd ();
  pgn_enc_if cache ();
  pgn_fbuf_if enc_wr ();
  pgn_route_if route ();

  logic                            load_start = 1'b0;
  wave_t                           load_wave = '0;
  logic                            load_buf = 1'b0;
  logic      [    FEAT_ADDR_W-1:0] load_base = '0;
  logic      [                2:0] load_wpn = 3'd1;
  logic      [         WAVE_W-1:0] load_wave_id = '0;
  logic                            load_busy;
  logic                            load_done;
  err_code_e                       load_code                   [GRAPHS_PER_WAVE];
  logic      [               31:0] load_detail                 [GRAPHS_PER_WAVE];
  logic      [GRAPHS_PER_WAVE-1:0] load_overflow;
  logic                            flush = 1'b0;
  logic      [         WAVE_W-1:0] flush_wave = '0;
  logic      [    (1<<WAVE_W)-1:0] wave_end = '0;
  logic                            slot_fetch_start = 1'b0;
  logic                            slot_fetch_buf = 1'b0;
  logic                            slot_fetch_table_buf = 1'b0;
  logic                            slot_fetch_prog_slot = 1'b0;
  logic      [        LAYER_W-1:0] slot_fetch_layer = '0;
  logic      [         WAVE_W-1:0] slot_fetch_wave = '0;
  logic                            slot_fetch_done;
  logic      [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow;
  logic      [GRAPHS_PER_WAVE-1:0] slot_fetch_error;
  err_code_e                       slot_fetch_code             [GRAPHS_PER_WAVE];
  logic      [               31:0] slot_fetch_detail           [GRAPHS_PER_WAVE];

  pgn_edge_proc dut (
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
      .slot_fetch_wave(slot_fetch_wave),
      .slot_fetch_done(slot_fetch_done),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .job(job),
      .rd(rd),
      .cache(cache),
      .enc_wr(enc_wr),
      .route(route)
  );

  tb_edge_mem_model u_mem (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd)
  );

  tb_edge_cache_model u_cache (
      .clk(clk),
      .rst_n(rst_n),
      .port(cache),
      .slot_epoch(job.slot_epoch)
  );

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned loads = 0;
  int unsigned fetches = 0;
  longint unsigned next_address = 64'h0040_0000;
  int unsigned cfg_version[PROGRAM_SLOTS];

  // What each routing-table buffer must hold
  int exp_entry[2][MAX_NODES][MAX_NODES];
  bit exp_present[2][MAX_SLOTS];
  bit exp_sources[2][MAX_SLOTS][MAX_NODES];
  int unsigned exp_owner[2][MAX_SLOTS];
  int unsigned exp_combo[2][MAX_SLOTS][EDGE_ATTRS];
  int unsigned exp_prog[2];
  int unsigned exp_version[2];
  bit exp_known[2];

  // Graphs of each buffer whose fill failed in a slot fetch, which later fetches skip
  bit exp_dropped[2][GRAPHS_PER_WAVE];

  // Snapshot of a buffer as read from the design
  int got_entry[MAX_NODES][MAX_NODES];
  bit got_sources[MAX_SLOTS][MAX_NODES];
  bit got_present[MAX_SLOTS];
  logic [SCALAR_WORD_W-1:0] got_scalar[MAX_NODES];

  // Feature memory model on the encoding write port
  logic [WORD_W-1:0] feature_memory[FEAT_WORDS];
  int unsigned feature_writes[FEAT_WORDS];
  int unsigned enc_ready_percent = 70;

  always @(posedge clk) begin
    enc_wr.req_ready <= rst_n && ($urandom_range(99) < enc_ready_percent);
    if (rst_n && enc_wr.req_valid && enc_wr.req_ready) begin
      if (!enc_wr.req_write || enc_wr.req_half != 2'b11 || $isunknown(enc_wr.req_addr)) begin
        report_error($sformatf(
                     "encoding write: write %b, half %b, address %h",
                     enc_wr.req_write,
                     enc_wr.req_half,
                     enc_wr.req_addr
                     ));
      end else begin
        feature_memory[enc_wr.req_addr] <= enc_wr.req_wdata;
        feature_writes[enc_wr.req_addr]++;
      end
    end
  end

  assign enc_wr.rsp_valid = 1'b0;
  assign enc_wr.rsp_data  = '0;

  // Scalar words seen during a load
  int unsigned                     scalar_count   [MAX_NODES];
  logic        [SCALAR_WORD_W-1:0] scalar_seen    [MAX_NODES];
  logic                            scalar_buf_seen[MAX_NODES];

  always @(posedge clk) begin
    if (rst_n && route.scalar_init_valid) begin
      scalar_count[route.scalar_init_node]++;
      scalar_seen[route.scalar_init_node] <= route.scalar_init_word;
      scalar_buf_seen[route.scalar_init_node] <= route.scalar_init_buf;
    end
  end

  // Edge lookups and kills seen at the cache port, by lookup wave
  longint unsigned tb_cycle = 0;
  longint unsigned edge_lookup_cycle[1<<CACHE_WAVE_W];
  longint unsigned kill_cycle[1<<CACHE_WAVE_W];
  logic [CACHE_WAVE_W-1:0] last_edge_wave;
  longint unsigned node_lookup_cycle[1<<CACHE_WAVE_W];
  logic [CACHE_WAVE_W-1:0] last_node_wave;

  // First kill of each lookup wave after the cycle kill_mark
  longint unsigned kill_mark = 0;
  longint unsigned first_kill_cycle[1<<CACHE_WAVE_W];

  always @(posedge clk) begin
    tb_cycle++;
    if (rst_n && cache.req_valid && cache.req_ready && cache.req_kind == KIND_EDGE) begin
      edge_lookup_cycle[cache.req_wave] = tb_cycle;
      last_edge_wave = cache.req_wave;
    end
    if (rst_n && cache.req_valid && cache.req_ready && cache.req_kind == KIND_NODE) begin
      node_lookup_cycle[cache.req_wave] = tb_cycle;
      last_node_wave = cache.req_wave;
    end
    if (rst_n && cache.kill_valid) begin
      kill_cycle[cache.kill_wave] = tb_cycle;
      if (first_kill_cycle[cache.kill_wave] <= kill_mark) begin
        first_kill_cycle[cache.kill_wave] = tb_cycle;
      end
    end
  end

  // Cache model cycle of the last slot fetch done
  longint unsigned fetch_done_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && slot_fetch_done) fetch_done_cycle = u_cache.cycle;
  end

  // Load completions seen
  int unsigned done_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && load_done) done_pulses++;
  end

  task automatic report_error(input string text);
    errors++;
    if (errors <= 30) begin
      $display("ERROR %0t: %s", $time, text);
    end
  endtask

  // Configuration of a program slot, sent on the job broadcast
  task automatic configure(input int unsigned slot, input bit rich, input bit bare);
    tb_cfg_t cfg;
    int unsigned left;
    int unsigned group;
    cfg.node_attr_count = (bare || ($urandom_range(9) == 0 && !rich)) ? 0 :
        $urandom_range(1, NODE_ATTRS);
    left = cfg.node_attr_count;
    group = 0;
    while (left != 0) begin
      int unsigned size;
      int unsigned least;
      least = (left > GROUP_ATTRS * (NODE_GROUPS - group - 1)) ?
          left - GROUP_ATTRS * (NODE_GROUPS - group - 1) : 1;
      size = $urandom_range(least, (left < GROUP_ATTRS) ? left : GROUP_ATTRS);
      cfg.group_size[group] = size;
      for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
        cfg.group_attr[group][index] = (index < size) ? cfg.node_attr_count - left + index : 0;
      end
      left -= size;
      group++;
    end
    cfg.group_count = (cfg.node_attr_count == 0) ? $urandom_range(1, NODE_GROUPS) : group;
    for (int unsigned index = group; index < NODE_GROUPS; index++) begin
      cfg.group_size[index] = 1;
      for (int unsigned attr = 0; attr < GROUP_ATTRS; attr++) cfg.group_attr[index][attr] = 0;
    end
    case ($urandom_range(
        5
    ))
      0: cfg.node_width = 128;
      1: cfg.node_width = $urandom_range(1, 16);
      default: cfg.node_width = $urandom_range(1, 128);
    endcase
    for (int unsigned attr = 0; attr < NODE_ATTRS; attr++) begin
      cfg.node_vocab[attr] = ($urandom_range(3) == 0) ? $urandom_range(1, 3) :
          $urandom_range(2, 300);
    end
    cfg.edge_attr_count = $urandom_range(EDGE_ATTRS);
    if (rich && cfg.edge_attr_count == 0) cfg.edge_attr_count = 3;
    if (bare) cfg.edge_attr_count = 0;
    for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
      cfg.edge_vocab[attr] = $urandom_range(1, 12);
    end
    cfg.edge_row_words = $urandom_range(1, MAX_EDGE_WORDS);
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      int unsigned most;
      most = (cfg.edge_row_words < 4) ? cfg.edge_row_words : 4;
      cfg.window_words[layer] = $urandom_range(most);
      cfg.window_offset[layer] = $urandom_range(cfg.edge_row_words - cfg.window_words[layer]);
    end
    cfg.seed = $urandom;
    slot_cfg[slot] = cfg;
    cfg_version[slot]++;
    broadcast(slot);
  endtask

  // Send the program header and the table configuration of a slot
  task automatic broadcast(input int unsigned slot);
    program_header_t                header;
    table_cfg_t                     table_cfg;
    tb_cfg_t                        cfg;
    logic            [4*WORD_W-1:0] table_bits;
    cfg = slot_cfg[slot];
    header = '0;
    header.magic = PROGRAM_MAGIC;
    header.version = PROGRAM_VERSION;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      header.layers[layer].edge_word_offset = 5'(cfg.window_offset[layer]);
      header.layers[layer].edge_words = 3'(cfg.window_words[layer]);
      header.layers[layer].image_tiles = 13'($urandom);
    end
    table_cfg = '0;
    table_cfg.node_attr_count = 8'(cfg.node_attr_count);
    table_cfg.edge_attr_count = 8'(cfg.edge_attr_count);
    table_cfg.group_count = 8'(cfg.group_count);
    table_cfg.node_width = 8'(cfg.node_width);
    table_cfg.edge_row_words = 8'(cfg.edge_row_words);
    for (int unsigned group = 0; group < NODE_GROUPS; group++) begin
      table_cfg.groups[group].count = 3'(cfg.group_size[group]);
      for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
        table_cfg.groups[group].attrs[index] = 4'(cfg.group_attr[group][index]);
      end
    end
    for (int unsigned attr = 0; attr < NODE_ATTRS; attr++) begin
      table_cfg.node_tables[attr].vocab = 16'(cfg.node_vocab[attr]);
      table_cfg.node_tables[attr].base  = 48'($urandom) << 6;
    end
    for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
      table_cfg.edge_tables[attr].vocab = 16'(cfg.edge_vocab[attr]);
    end
    table_bits = table_cfg;
    @(negedge clk);
    job.load_valid = 1'b1;
    job.load_slot  = 1'(slot);
    job.load_index = '0;
    job.load_data  = header;
    for (int unsigned word = 0; word < 4; word++) begin
      @(negedge clk);
      job.load_index = JOB_WORD_W'(JOB_WORD_TABLE + word);
      job.load_data  = table_bits[WORD_W*word+:WORD_W];
    end
    @(negedge clk);
    job.load_valid = 1'b0;
    job.slot_epoch[slot] = job.slot_epoch[slot] + 1'b1;
  endtask

  // Random graph with a small palette of edge combinations
  function automatic tb_graph make_graph(input tb_cfg_t cfg, input int unsigned nodes,
                                         input int unsigned edge_target,
                                         input int unsigned palette_size);
    tb_graph graph;
    int unsigned palette[MAX_SLOTS][EDGE_ATTRS];
    int unsigned density;
    int unsigned count;
    graph = new();
    graph.nodes = nodes;
    density = (edge_target * 1000) / (nodes * nodes) + 1;
    count = 0;
    for (int unsigned source = 0; source < nodes; source++) begin
      graph.rowptr[source] = count;
      for (int unsigned destination = 0; destination < nodes; destination++) begin
        if (count < edge_target && count < MAX_EDGES && $urandom_range(999) < density) begin
          graph.colidx[count] = destination;
          count++;
        end
      end
    end
    graph.rowptr[nodes] = count;
    graph.edges = count;
    for (int unsigned node = 0; node < nodes; node++) begin
      for (int unsigned attr = 0; attr < NODE_ATTRS; attr++) begin
        graph.node_code[node][attr] = (attr < cfg.node_attr_count) ?
            $urandom_range(cfg.node_vocab[attr] - 1) : 16'($urandom);
      end
    end
    for (int unsigned entry = 0; entry < palette_size; entry++) begin
      for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
        palette[entry][attr] = $urandom_range(cfg.edge_vocab[attr] - 1);
      end
    end
    for (int unsigned edge_index = 0; edge_index < count; edge_index++) begin
      int unsigned pick;
      pick = $urandom_range(palette_size - 1);
      for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
        graph.edge_code[edge_index][attr] = (attr < cfg.edge_attr_count) ?
            palette[pick][attr] : 16'($urandom);
      end
    end
    graph.slots = distinct_combos(graph, cfg);
    return graph;
  endfunction

  function automatic int unsigned distinct_combos(input tb_graph graph, input tb_cfg_t cfg);
    int unsigned seen  [MAX_EDGES][EDGE_ATTRS];
    int unsigned count;
    count = 0;
    for (int unsigned edge_index = 0; edge_index < graph.edges; edge_index++) begin
      bit found;
      found = 0;
      for (int unsigned entry = 0; entry < count && !found; entry++) begin
        bit same;
        same = 1;
        for (int unsigned attr = 0; attr < cfg.edge_attr_count; attr++) begin
          if (seen[entry][attr] != graph.edge_code[edge_index][attr]) same = 0;
        end
        found = same;
      end
      if (!found) begin
        for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
          seen[count][attr] = graph.edge_code[edge_index][attr];
        end
        count++;
      end
    end
    return count;
  endfunction

  // Break a graph in one way
  function automatic void malform(input tb_graph graph, input tb_cfg_t cfg, input bad_e kind);
    case (kind)
      BAD_ROWPTR_START: graph.rowptr[0] = $urandom_range(1, 5);
      BAD_ROWPTR_ORDER: begin
        int unsigned index;
        index = $urandom_range(1, graph.nodes);
        if (graph.rowptr[index-1] == 0) graph.rowptr[index-1] = 1;
        graph.rowptr[index] = graph.rowptr[index-1] - 1;
        if (index == 1) graph.rowptr[0] = 0;
      end
      BAD_ROWPTR_END: begin
        if (graph.rowptr[graph.nodes-1] < graph.edges && $urandom_range(1)) begin
          graph.rowptr[graph.nodes] = graph.edges - 1;
        end else begin
          graph.rowptr[graph.nodes] = graph.edges + $urandom_range(1, 3);
        end
      end
      BAD_COL_RANGE: begin
        if (graph.edges != 0) begin
          graph.colidx[$urandom_range(graph.edges-1)] = graph.nodes +
              ($urandom_range(1) ? 0 : $urandom_range(1, 100));
        end
      end
      BAD_COL_ORDER: begin
        for (int unsigned tries = 0; tries < 100; tries++) begin
          int unsigned source;
          source = $urandom_range(graph.nodes - 1);
          if (graph.rowptr[source+1] - graph.rowptr[source] >= 2) begin
            int unsigned edge_index;
            edge_index = $urandom_range(graph.rowptr[source] + 1, graph.rowptr[source+1] - 1);
            graph.colidx[edge_index] = graph.colidx[edge_index-1];
            break;
          end
        end
      end
      BAD_NODE_CODE: begin
        if (cfg.node_attr_count != 0) begin
          int unsigned attr;
          attr = $urandom_range(cfg.node_attr_count - 1);
          graph.node_code[$urandom_range(graph.nodes-1)][attr] = cfg.node_vocab[attr] +
              ($urandom_range(1) ? 0 : $urandom_range(1, 50));
        end
      end
      BAD_EDGE_CODE: begin
        if (cfg.edge_attr_count != 0 && graph.edges != 0) begin
          int unsigned attr;
          attr = $urandom_range(cfg.edge_attr_count - 1);
          graph.edge_code[$urandom_range(graph.edges-1)][attr] = cfg.edge_vocab[attr] +
              ($urandom_range(1) ? 0 : $urandom_range(1, 50));
        end
      end
      BAD_SLOTS: begin
        if (graph.slots != 0) graph.slots = $urandom_range(graph.slots - 1);
      end
      BAD_LOAD_SLVERR, BAD_LOAD_DECERR: begin
        int unsigned array;
        array = $urandom_range(3);
        while (graph.beats(array) == 0) array = $urandom_range(3);
        graph.error_array = array;
        graph.error_beat  = $urandom_range(graph.beats(array) - 1);
        graph.error_resp  = (kind == BAD_LOAD_SLVERR) ? RESP_SLVERR : RESP_DECERR;
      end
      default: ;
    endcase
  endfunction

  // Write a graph's arrays into memory, some of them across 4 KiB boundaries
  task automatic place(input tb_graph graph);
    for (int unsigned array = 0; array < 4; array++) begin
      next_address += $urandom_range(0, 40);
      graph.address[array] = next_address;
      for (int unsigned beat = 0; beat < graph.beats(array); beat++) begin
        u_mem.write_beat(next_address + beat, graph.beat_data(array, beat));
      end
      if (graph.error_array == int'(array)) begin
        u_mem.set_error(next_address + graph.error_beat, graph.error_resp);
      end
      next_address += graph.beats(array);
    end
  endtask

  // Expected code of a graph
  function automatic err_code_e expected_code(input tb_result result);
    if (result.code != ERR_NONE) return result.code;
    if (result.fill_fault) return result.fill_code;
    return ERR_NONE;
  endfunction

  // Rebuild the expected tables of a buffer from the wave's graphs
  task automatic expect_tables(input int unsigned buffer, input wave_t wave,
                               input tb_graph graphs[2], input tb_result results[2],
                               input int unsigned prog);
    for (int unsigned row = 0; row < MAX_NODES; row++) begin
      for (int unsigned column = 0; column < MAX_NODES; column++)
      exp_entry[buffer][row][column] = -1;
    end
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      exp_present[buffer][slot] = 0;
      for (int unsigned node = 0; node < MAX_NODES; node++) exp_sources[buffer][slot][node] = 0;
    end
    exp_prog[buffer] = prog;
    exp_version[buffer] = cfg_version[prog];
    exp_known[buffer] = 1;
    for (int unsigned index = 0; index < GRAPHS_PER_WAVE; index++) begin
      int unsigned node_base;
      int unsigned slot_base;
      if (!wave.graph_valid[index] || expected_code(results[index]) != ERR_NONE) continue;
      node_base = wave.graphs[index].node_base;
      slot_base = wave.graphs[index].slot_base;
      for (int unsigned edge_index = 0; edge_index < graphs[index].edges; edge_index++) begin
        int unsigned source;
        int unsigned destination;
        int unsigned slot;
        source = results[index].source_of_edge[edge_index] + node_base;
        destination = graphs[index].colidx[edge_index] + node_base;
        slot = results[index].slot_of_edge[edge_index] + slot_base;
        exp_entry[buffer][source][destination] = slot;
        exp_sources[buffer][slot][source] = 1;
      end
      for (int unsigned slot = 0; slot < results[index].used; slot++) begin
        exp_present[buffer][slot_base+slot] = 1;
        exp_owner[buffer][slot_base+slot]   = index;
        for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
          exp_combo[buffer][slot_base+slot][attr] = results[index].combo[slot][attr];
        end
      end
    end
  endtask

  task automatic clear_expected(input int unsigned buffer);
    for (int unsigned row = 0; row < MAX_NODES; row++) begin
      for (int unsigned column = 0; column < MAX_NODES; column++)
      exp_entry[buffer][row][column] = -1;
    end
    for (int unsigned slot = 0; slot < MAX_SLOTS; slot++) begin
      exp_present[buffer][slot] = 0;
      for (int unsigned node = 0; node < MAX_NODES; node++) exp_sources[buffer][slot][node] = 0;
    end
    exp_version[buffer] = 0;
    exp_known[buffer]   = 1;
    exp_dropped[buffer] = '{default: 0};
  endtask

  // Read one code-matrix row, checking the latency
  task automatic read_row(input int unsigned buffer, input int unsigned row);
    @(negedge clk);
    route.row_req_valid = 1'b1;
    route.row_req_buf   = 1'(buffer);
    route.row_req_node  = NODE_W'(row);
    @(negedge clk);
    route.row_req_valid = 1'b0;
    if (route.row_rsp_valid) report_error("row response after one cycle");
    @(negedge clk);
    if (!route.row_rsp_valid) begin
      report_error($sformatf("no row response for row %0d", row));
    end
    for (int unsigned column = 0; column < node_count; column++) begin
      logic [CODE_ENTRY_W-1:0] entry;
      entry = route.row_rsp_codes[column];
      got_entry[row][column] = entry[CODE_ENTRY_W-1] ? int'(entry[SLOT_W-1:0]) : -1;
    end
  endtask

  // Read a whole buffer and compare it with what it must hold
  task automatic check_buffer(input int unsigned buffer, input string label);
    int unsigned mismatches;
    mismatches = 0;
    for (int unsigned row = 0; row < node_count; row++) begin
      read_row(buffer, row);
      for (int unsigned column = 0; column < node_count; column++) begin
        if (got_entry[row][column] != exp_entry[buffer][row][column]) begin
          mismatches++;
          if (mismatches <= 4) begin
            report_error($sformatf(
                         "%s: buffer %0d entry (%0d, %0d) is %0d, expected %0d",
                         label,
                         buffer,
                         row,
                         column,
                         got_entry[row][column],
                         exp_entry[buffer][row][column]
                         ));
          end
        end
      end
    end
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      got_present[slot] = route.slot_present[buffer][slot];
      if (got_present[slot] != exp_present[buffer][slot]) begin
        mismatches++;
        report_error($sformatf(
                     "%s: buffer %0d slot %0d present %0b, expected %0b",
                     label,
                     buffer,
                     slot,
                     got_present[slot],
                     exp_present[buffer][slot]
                     ));
      end
      for (int unsigned node = 0; node < node_count; node++) begin
        got_sources[slot][node] = route.slot_sources[buffer][slot][node];
        if (got_sources[slot][node] != exp_sources[buffer][slot][node]) begin
          mismatches++;
          if (mismatches <= 8) begin
            report_error($sformatf(
                         "%s: buffer %0d slot %0d source %0d is %0b",
                         label,
                         buffer,
                         slot,
                         node,
                         got_sources[slot][node]
                         ));
          end
        end
      end
    end
    if (mismatches > 4) report_error($sformatf("%s: %0d table mismatches", label, mismatches));
  endtask

  // Fetch the slot vectors of a layer and read every piece back. A graph whose fill
  // fails makes no further lookups, so its slots and its overflow flag are not checked.
  task automatic check_slot_fetch(input int unsigned table_buffer, input int unsigned store_buffer,
                                  input int unsigned layer);
    int unsigned prog;
    tb_cfg_t cfg;
    bit expect_overflow[GRAPHS_PER_WAVE];
    bit expect_error[GRAPHS_PER_WAVE];
    bit skip[GRAPHS_PER_WAVE];
    int unsigned words;
    int unsigned waited;
    prog = exp_prog[table_buffer];
    cfg = slot_cfg[prog];
    words = cfg.window_words[layer];
    expect_overflow = '{default: 0};
    expect_error = '{default: 0};
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (!exp_present[table_buffer][slot]) continue;
      if (exp_dropped[table_buffer][exp_owner[table_buffer][slot]]) continue;
      if (words != 0 && int'(exp_combo[table_buffer][slot][0]) == error_edge_code) begin
        expect_error[exp_owner[table_buffer][slot]] = 1;
        continue;
      end
      for (int unsigned word = 0; word < words; word++) begin
        for (int unsigned lane = 0; lane < word_lanes; lane++) begin
          bit saturated;
          void'(edge_feature(
              cfg,
              exp_combo[table_buffer][slot],
              32 * (cfg.window_offset[layer] + word) + lane,
              saturated
          ));
          if (saturated) expect_overflow[exp_owner[table_buffer][slot]] = 1;
        end
      end
    end
    @(negedge clk);
    slot_fetch_start = 1'b1;
    slot_fetch_buf = 1'(store_buffer);
    slot_fetch_table_buf = 1'(table_buffer);
    slot_fetch_prog_slot = 1'(prog);
    slot_fetch_layer = LAYER_W'(layer);
    slot_fetch_wave = load_wave_id + 1'b1;
    @(negedge clk);
    slot_fetch_start = 1'b0;
    waited = 0;
    while (!slot_fetch_done && waited < FetchTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_done) begin
      report_error("slot fetch did not finish");
      return;
    end
    fetches++;
    for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      if (!expect_error[graph] && slot_fetch_overflow[graph] != expect_overflow[graph]) begin
        report_error($sformatf(
                     "slot fetch overflow of graph %0d is %0b", graph, slot_fetch_overflow[graph]));
      end
      if (slot_fetch_error[graph] != expect_error[graph] || (expect_error[graph] &&
          slot_fetch_code[graph] != ((error_edge_status == CACHE_SLVERR) ? ERR_FILL_SLVERR :
          ERR_FILL_DECERR))) begin
        report_error($sformatf(
                     "slot fetch error of graph %0d is %0b (%s)",
                     graph,
                     slot_fetch_error[graph],
                     slot_fetch_code[graph].name()
                     ));
      end
      if (expect_error[graph] && slot_fetch_detail[graph] != 32'(edge_fill_addr(error_edge_code))) begin
        report_error($sformatf(
                     "slot fetch error of graph %0d names %h, expected %h",
                     graph,
                     slot_fetch_detail[graph],
                     32'(edge_fill_addr(error_edge_code))
                     ));
      end
      skip[graph] = expect_error[graph] || exp_dropped[table_buffer][graph];
      if (expect_error[graph]) exp_dropped[table_buffer][graph] = 1;
    end
    check_pieces(table_buffer, store_buffer, layer, skip);
  endtask

  // Read every chunk of every present slot back, but those of the skipped graphs
  task automatic check_pieces(input int unsigned table_buffer, input int unsigned store_buffer,
                              input int unsigned layer, input bit skip[GRAPHS_PER_WAVE]);
    tb_cfg_t cfg;
    int unsigned words;
    cfg   = slot_cfg[exp_prog[table_buffer]];
    words = cfg.window_words[layer];
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (!exp_present[table_buffer][slot] || skip[exp_owner[table_buffer][slot]]) continue;
      for (int unsigned chunk = 0; chunk < chunk_count; chunk++) begin
        logic [CHUNK_W-1:0] expected;
        for (int unsigned lane = 0; lane < chunk_lanes; lane++) begin
          int unsigned word;
          bit saturated;
          word = chunk / 2;
          expected[16*lane+:16] = (word < words) ? 16'(edge_feature(
              cfg,
              exp_combo[table_buffer][slot],
              32 * (cfg.window_offset[layer] + word) + 16 * (chunk % 2) + lane,
              saturated
          )) : 16'h0;
        end
        @(negedge clk);
        route.piece_req_valid = 1'b1;
        route.piece_req_buf   = 1'(store_buffer);
        route.piece_req_slot  = SLOT_W'(slot);
        route.piece_req_chunk = CHUNK_IDX_W'(chunk);
        @(negedge clk);
        route.piece_req_valid = 1'b0;
        @(negedge clk);
        if (!route.piece_rsp_valid) begin
          report_error("no piece response after two cycles");
        end else if (route.piece_rsp_data !== expected) begin
          report_error($sformatf(
                       "slot %0d chunk %0d of layer %0d: %h, expected %h",
                       slot,
                       chunk,
                       layer,
                       route.piece_rsp_data,
                       expected
                       ));
        end
      end
    end
  endtask

  // Start a load and wait for it to end
  task automatic start_load(input wave_t wave, input int unsigned buffer, input int unsigned base,
                            input int unsigned wpn, input int unsigned wave_id);
    @(negedge clk);
    load_start = 1'b1;
    load_wave = wave;
    load_buf = 1'(buffer);
    load_base = FEAT_ADDR_W'(base);
    load_wpn = 3'(wpn);
    load_wave_id = WAVE_W'(wave_id);
    exp_dropped[buffer] = '{default: 0};
    @(negedge clk);
    load_start = 1'b0;
    load_wave  = '0;
  endtask

  task automatic wait_load(output int unsigned cycles, output bit finished);
    cycles   = 1;
    finished = 0;
    while (cycles < LoadTimeout) begin
      if (load_done) begin
        finished = 1;
        break;
      end
      @(negedge clk);
      cycles++;
    end
    if (!finished) begin
      report_error("load did not finish");
      $display("  state %0d, loader %0b, checker %0b, slot map %0b, encoder %0b, tables %0b",
               dut.state, dut.loader_busy, dut.csr_busy, dut.map_busy, dut.encoder_busy,
               dut.tables_busy);
      $display("  encoder: slots %b queued %b, done %0b, out %0b, writes %0b, request %0b",
               dut.u_node_enc.slot_busy, dut.u_node_enc.slot_queued, dut.u_node_enc.done_valid,
               dut.u_node_enc.out_active, dut.u_node_enc.write_valid, dut.u_node_enc.req_valid);
      $display("  cache model: %0d lookups, %0d pending, current %0d", u_cache.lookups,
               u_cache.pending.size(), u_cache.current);
      for (int unsigned slot = 0; slot < 16; slot++) begin
        if (dut.u_node_enc.slot_busy[slot]) begin
          $display("  slot %0d: pending %b outstanding %0d", slot,
                   dut.u_node_enc.slot_pending[slot], dut.u_node_enc.slot_outstanding[slot]);
        end
      end
    end
  endtask

  // Build a wave of one or two graphs
  function automatic wave_t make_wave(input tb_graph graphs[2], input bit [1:0] valid,
                                      input int unsigned prog);
    wave_t wave;
    int unsigned node_base;
    int unsigned slot_base;
    wave = '0;
    wave.prog_slot = 1'(prog);
    wave.graph_valid = valid;
    node_base = 0;
    slot_base = 0;
    for (int unsigned index = 0; index < GRAPHS_PER_WAVE; index++) begin
      if (!valid[index]) continue;
      wave.graphs[index].graph_index = $urandom;
      wave.graphs[index].num_nodes = NODE_COUNT_W'(graphs[index].nodes);
      wave.graphs[index].num_edges = EDGE_COUNT_W'(graphs[index].edges);
      wave.graphs[index].num_slots = SLOT_COUNT_W'(graphs[index].slots);
      wave.graphs[index].node_base = NODE_W'(node_base);
      wave.graphs[index].slot_base = SLOT_W'(slot_base);
      wave.graphs[index].rowptr_addr = BEAT_ADDR_W'(graphs[index].address[ArrayRowptr]);
      wave.graphs[index].colidx_addr = BEAT_ADDR_W'(graphs[index].address[ArrayColidx]);
      wave.graphs[index].node_attr_addr = BEAT_ADDR_W'(graphs[index].address[ArrayNode]);
      wave.graphs[index].edge_attr_addr = BEAT_ADDR_W'(graphs[index].address[ArrayEdge]);
      wave.graphs[index].out_addr = BEAT_ADDR_W'($urandom);
      node_base += graphs[index].nodes;
      slot_base += graphs[index].slots;
    end
    return wave;
  endfunction

  // Check everything a finished load produced, but the tables
  task automatic check_load(input string label, input wave_t wave, input tb_graph graphs[2],
                            input tb_result results[2], input int unsigned buffer,
                            input int unsigned base, input int unsigned wpn);
    tb_cfg_t cfg;
    int unsigned degree[MAX_NODES];
    bit in_wave[MAX_NODES];
    int unsigned graph_of[MAX_NODES];
    cfg = slot_cfg[wave.prog_slot];
    degree = '{default: 0};
    in_wave = '{default: 0};

    // Codes, details and overflow flags
    for (int unsigned index = 0; index < GRAPHS_PER_WAVE; index++) begin
      err_code_e code;
      if (!wave.graph_valid[index]) begin
        if (load_code[index] != ERR_NONE) begin
          report_error($sformatf(
                       "%s: graph %0d absent but has code %s", label, index, load_code[index].name()
                       ));
        end
        continue;
      end
      code = expected_code(results[index]);
      if (load_code[index] != code) begin
        report_error($sformatf(
                     "%s: graph %0d code %s, expected %s (detail %0d, expected %0d)",
                     label,
                     index,
                     load_code[index].name(),
                     code.name(),
                     load_detail[index],
                     results[index].detail
                     ));
      end else if (results[index].code != ERR_NONE) begin
        if (load_detail[index] != results[index].detail[31:0]) begin
          report_error($sformatf(
                       "%s: graph %0d %s detail %0d, expected %0d",
                       label,
                       index,
                       code.name(),
                       load_detail[index],
                       results[index].detail
                       ));
        end
      end else if (code != ERR_NONE) begin
        if (load_detail[index] != 32'(node_fill_addr(error_node_group, error_node_code))) begin
          report_error($sformatf(
                       "%s: graph %0d fill error names %h, expected %h",
                       label,
                       index,
                       load_detail[index],
                       32'(node_fill_addr(error_node_group, error_node_code))
                       ));
        end
      end
      if (code == ERR_NONE && load_overflow[index] != results[index].overflow) begin
        report_error($sformatf(
                     "%s: graph %0d overflow %0b, expected %0b",
                     label,
                     index,
                     load_overflow[index],
                     results[index].overflow
                     ));
      end
      for (int unsigned node = 0; node < graphs[index].nodes; node++) begin
        int unsigned wave_node;
        wave_node = wave.graphs[index].node_base + node;
        in_wave[wave_node] = 1;
        graph_of[wave_node] = index;
        degree[wave_node] = (code == ERR_NONE) ? results[index].in_degree[node] : 0;
      end
    end

    // One scalar word per node of the wave
    for (int unsigned node = 0; node < node_count; node++) begin
      if (!in_wave[node]) begin
        if (scalar_count[node] != 0) begin
          report_error($sformatf("%s: scalar word for node %0d outside the wave", label, node));
        end
      end else if (scalar_count[node] != 1) begin
        report_error($sformatf("%s: %0d scalar words for node %0d", label, scalar_count[node], node
                     ));
      end else if (scalar_seen[node] !== scalar_word(
              degree[node]
          ) || scalar_buf_seen[node] !== 1'(buffer)) begin
        report_error($sformatf(
                     "%s: scalar word of node %0d (degree %0d) is %h, expected %h",
                     label,
                     node,
                     degree[node],
                     scalar_seen[node],
                     scalar_word(
                         degree[node]
                     )
                     ));
      end
      got_scalar[node] = scalar_seen[node];
    end

    // Node encodings, every word of every node of a graph that passed
    for (int unsigned address = 0; address < FEAT_WORDS; address++) begin
      int unsigned node;
      int unsigned word;
      bit in_region;
      in_region = (address >= base) && (address < base + MAX_NODES * wpn);
      node = in_region ? (address - base) / wpn : 0;
      word = in_region ? (address - base) % wpn : 0;
      if (!in_region || !in_wave[node]) begin
        if (feature_writes[address] != 0) begin
          report_error($sformatf("%s: encoding write to word %0d outside the wave", label, address
                       ));
        end
      end else if (expected_code(results[graph_of[node]]) == ERR_NONE) begin
        logic [WORD_W-1:0] expected;
        expected = node_word(graphs[graph_of[node]], cfg,
                             node - wave.graphs[graph_of[node]].node_base, word);
        if (feature_writes[address] != 1) begin
          report_error(
              $sformatf(
              "%s: node %0d word %0d written %0d times", label, node, word, feature_writes[address]
              ));
        end else if (feature_memory[address] !== expected) begin
          report_error($sformatf(
                       "%s: node %0d word %0d is %h, expected %h",
                       label,
                       node,
                       word,
                       feature_memory[address],
                       expected
                       ));
        end
      end else if (feature_writes[address] > 1) begin
        report_error($sformatf("%s: faulted node %0d word %0d written twice", label, node, word));
      end
    end
  endtask

  // Reset in the middle of the load, then start it again in the first cycle out of reset
  // with the configuration sent behind it
  task automatic reset_and_restart(input wave_t wave, input int unsigned buffer,
                                   input int unsigned base, input int unsigned wpn);
    repeat ($urandom_range(20, 400)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    if (load_busy || load_done || rd.req_valid || cache.req_valid || enc_wr.req_valid ||
        route.row_rsp_valid || route.piece_rsp_valid || route.scalar_init_valid || slot_fetch_done)
    begin
      report_error("an output is active in reset");
    end
    clear_expected(0);
    clear_expected(1);
    for (int unsigned address = 0; address < FEAT_WORDS; address++) feature_writes[address] = 0;
    for (int unsigned node = 0; node < MAX_NODES; node++) scalar_count[node] = 0;
    u_mem.min_latency = 20;
    rst_n = 1'b1;
    load_start = 1'b1;
    load_wave = wave;
    load_buf = 1'(buffer);
    load_base = FEAT_ADDR_W'(base);
    load_wpn = 3'(wpn);
    load_wave_id = 2'd2;
    fork
      begin
        @(negedge clk);
        load_start = 1'b0;
        load_wave  = '0;
      end
      for (int unsigned slot = 0; slot < PROGRAM_SLOTS; slot++) broadcast(slot);
    join
    u_mem.min_latency = 1;
  endtask

  // One wave: load into a buffer while the other buffer is read and its slots fetched
  task automatic run_wave(input string label, input tb_graph graphs[2], input bit [1:0] valid,
                          input int unsigned prog, input int unsigned buffer, input mode_e mode,
                          output tb_result results[2], output int unsigned cycles);
    wave_t wave;
    int unsigned base;
    int unsigned wpn;
    int unsigned wave_id;
    int unsigned other;
    int unsigned done_before;
    int unsigned held_before;
    bit finished;
    tb_cfg_t cfg;
    cfg = slot_cfg[prog];
    for (int unsigned index = 0; index < GRAPHS_PER_WAVE; index++) begin
      if (valid[index]) begin
        place(graphs[index]);
        results[index] = reference(graphs[index], cfg);
      end else begin
        results[index] = new();
        results[index].code = ERR_NONE;
      end
    end
    wave = make_wave(graphs, valid, prog);
    wpn = $urandom_range((cfg.node_width + 31) / 32, MAX_WPN);
    base = $urandom_range(FEAT_WORDS - MAX_NODES * wpn);
    wave_id = (mode == MODE_FLUSH_OTHER || mode == MODE_FLUSH_SAME) ? 3 : $urandom_range(3);
    other = 1 - buffer;
    for (int unsigned address = 0; address < FEAT_WORDS; address++) feature_writes[address] = 0;
    for (int unsigned node = 0; node < MAX_NODES; node++) scalar_count[node] = 0;
    $display(
        "tb_edge_proc: %s: graphs %0b, nodes %0d+%0d, edges %0d+%0d, slots %0d+%0d, buffer %0d",
        label, valid, valid[0] ? graphs[0].nodes : 0, valid[1] ? graphs[1].nodes : 0,
        valid[0] ? graphs[0].edges : 0, valid[1] ? graphs[1].edges : 0,
        valid[0] ? graphs[0].slots : 0, valid[1] ? graphs[1].slots : 0, buffer);
    done_before = done_pulses;
    held_before = u_cache.held_node;
    if (mode == MODE_WAVE_END) u_cache.hold_node = 1;
    if (mode == MODE_ENDED_BUFFER || mode == MODE_ENDED_CONTEXT) begin
      start_ended_fetch(mode == MODE_ENDED_BUFFER ? buffer : other,
                        mode == MODE_ENDED_BUFFER ? (wave_id + 1) % 4 : wave_id);
    end
    start_load(wave, buffer, base, wpn, wave_id);
    finished = 0;
    cycles   = 0;
    case (mode)
      MODE_FLUSH_SAME: begin
        int unsigned waited;
        int unsigned delay;
        delay  = $urandom_range(1) ? $urandom_range(1, 300) : $urandom_range(300, 2000);
        waited = 0;
        while (waited < delay && !load_done) begin
          @(negedge clk);
          waited++;
        end
        if (load_done) begin
          // The load ended before the flush came, so it is checked as usual
          finished = 1;
          cycles   = waited;
        end else begin
          flush = 1'b1;
          flush_wave = 2'd3;
          @(negedge clk);
          flush  = 1'b0;
          waited = 0;
          while (load_busy && waited < LoadTimeout) begin
            @(negedge clk);
            waited++;
          end
          if (load_busy) report_error("flushed load still busy");
          if (done_pulses != done_before) report_error("flushed load reported done");
          exp_known[buffer] = 0;
          $display(
              "tb_edge_proc: flushed after %0d cycles, idle %0d cycles later, %0d bursts in flight",
              delay, waited, u_mem.outstanding());
        end
      end
      MODE_WAVE_END: begin
        logic [CACHE_WAVE_W-1:0] lookup_wave;
        int unsigned waited;
        waited = 0;
        while (u_cache.held_node == held_before && !load_done && waited < LoadTimeout) begin
          @(negedge clk);
          waited++;
        end
        u_cache.hold_node = 0;
        if (u_cache.held_node == held_before) begin
          report_error("wave end load: no node lookup was held");
          wait_load(cycles, finished);
        end else begin
          repeat (100) @(negedge clk);
          if (!load_busy || done_pulses != done_before) begin
            report_error("wave end load: the load ended though a node lookup is still open");
          end

          // End the wave. The load must stop at once and its lookup wave be killed.
          lookup_wave = last_node_wave;
          kill_mark = tb_cycle;
          wave_end = '0;
          wave_end[wave_id] = 1'b1;
          @(negedge clk);
          wave_end = '0;
          waited   = 1;
          while (load_busy && waited < LoadTimeout) begin
            @(negedge clk);
            waited++;
          end
          if (load_busy) report_error("wave end load: the load stayed busy");
          if (done_pulses != done_before) report_error("wave end load: the load reported done");
          repeat (4) @(negedge clk);
          $display("tb_edge_proc: load of wave %0d dropped, idle %0d cycles after its end", wave_id,
                   waited);
          $display("tb_edge_proc: lookup wave %0d first killed %0d cycles after wave_end was driven",
                   lookup_wave, first_kill_cycle[lookup_wave] - kill_mark);
          if (first_kill_cycle[lookup_wave] != kill_mark + 1) begin
            report_error($sformatf(
                         "wave end load: lookup wave %0d was not killed in the cycle its wave ended",
                         lookup_wave));
          end
          if (kill_cycle[lookup_wave] <= node_lookup_cycle[lookup_wave]) begin
            report_error($sformatf(
                         "wave end load: lookup wave %0d was not killed after its last lookup",
                         lookup_wave));
          end
        end
        exp_known[buffer] = 0;
      end
      MODE_RESET: begin
        reset_and_restart(wave, buffer, base, wpn);
        wait_load(cycles, finished);
      end
      MODE_ENDED_BUFFER, MODE_ENDED_CONTEXT: begin
        fork
          wait_load(cycles, finished);
          check_ended_fetch();
        join
      end
      default: begin
        fork
          wait_load(cycles, finished);
          begin
            // The other buffer keeps its tables and serves slot fetches meanwhile
            if (mode != MODE_MEASURE && exp_known[other] && exp_version[other] != 0 &&
                exp_version[other] == cfg_version[exp_prog[other]]) begin
              check_slot_fetch(other, $urandom_range(1), $urandom_range(MAX_LAYERS - 1));
            end
            if (mode == MODE_FLUSH_OTHER) begin
              @(negedge clk);
              flush = 1'b1;
              flush_wave = 2'd1;
              @(negedge clk);
              flush = 1'b0;
            end
            if (exp_known[other]) check_buffer(other, {label, " (other buffer)"});
          end
        join
      end
    endcase
    loads++;
    if (finished) begin
      @(negedge clk);
      @(negedge clk);
      expect_tables(buffer, wave, graphs, results, prog);
      check_buffer(buffer, label);
      check_load(label, wave, graphs, results, buffer, base, wpn);
    end
    u_mem.clear_errors();
  endtask

  // Slot fetch of a wave that has ended, whose table buffer or context the next load takes.
  // Its lookups are answered late, so that they are still open when the load starts.
  logic [CACHE_WAVE_W-1:0] ended_wave;

  task automatic start_ended_fetch(input int unsigned table_buffer, input int unsigned wave_id);
    int unsigned edge_before;
    int unsigned waited;
    int unsigned layer;
    tb_cfg_t cfg;
    cfg   = slot_cfg[exp_prog[table_buffer]];
    layer = 0;
    for (int unsigned index = 1; index < MAX_LAYERS; index++) begin
      if (cfg.window_words[index] > cfg.window_words[layer]) layer = index;
    end
    u_cache.min_latency = 300;
    u_cache.max_latency = 600;
    u_cache.refuse_percent = 0;
    edge_before = u_cache.edge_lookups;
    @(negedge clk);
    slot_fetch_start = 1'b1;
    slot_fetch_buf = 1'($urandom_range(1));
    slot_fetch_table_buf = 1'(table_buffer);
    slot_fetch_prog_slot = 1'(exp_prog[table_buffer]);
    slot_fetch_layer = LAYER_W'(layer);
    slot_fetch_wave = WAVE_W'(wave_id);
    @(negedge clk);
    slot_fetch_start = 1'b0;
    waited = 0;
    while (u_cache.edge_lookups < edge_before + 2 && !slot_fetch_done && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    if (slot_fetch_done || u_cache.edge_lookups == edge_before) begin
      report_error("ended wave: the slot fetch made no lookup that stays open");
    end
    ended_wave = last_edge_wave;
    set_knobs(1'b0, 0);
    $display("tb_edge_proc: slot fetch of table buffer %0d, wave %0d, %0d lookups open",
             table_buffer, wave_id, u_cache.edge_lookups - edge_before);
  endtask

  // The fetch must end at once, drop its late responses (the slot fetch checker), and
  // have the cache kill its lookup wave after the last of its lookups was taken
  task automatic check_ended_fetch();
    int unsigned waited;
    waited = 0;
    while (!slot_fetch_done && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_done) begin
      report_error("ended wave: the slot fetch did not end when the load started");
      return;
    end
    repeat (4) @(negedge clk);
    if (kill_cycle[ended_wave] <= edge_lookup_cycle[ended_wave]) begin
      report_error($sformatf(
                   "ended wave: lookup wave %0d was not killed after its last lookup", ended_wave));
    end
    if (slot_fetch_overflow != '0 || slot_fetch_error != '0) begin
      report_error("ended wave: the slot fetch reported flags");
    end
    $display("tb_edge_proc: the slot fetch ended %0d cycles after the load started", waited);
  endtask

  // A slot fetch whose wave ends while one of its lookups never returns must end at once,
  // have its lookup wave killed, and leave the next wave's fetch to run in full
  task automatic check_wave_end_fetch();
    int unsigned table_buffer;
    int unsigned wave_id;
    int unsigned edge_before;
    int unsigned waited;
    int unsigned layer;
    tb_cfg_t cfg;
    $display("tb_edge_proc: slot fetch whose wave ends while a lookup never returns");
    table_buffer = 2;
    for (int unsigned buffer = 0; buffer < 2; buffer++) begin
      if (exp_known[buffer] && exp_version[buffer] != 0 &&
          exp_version[buffer] == cfg_version[exp_prog[buffer]]) begin
        table_buffer = buffer;
      end
    end
    if (table_buffer == 2) begin
      report_error("wave end: no routing-table buffer holds known tables");
      return;
    end
    cfg   = slot_cfg[exp_prog[table_buffer]];
    layer = 0;
    for (int unsigned index = 1; index < MAX_LAYERS; index++) begin
      if (cfg.window_words[index] > cfg.window_words[layer]) layer = index;
    end
    if (cfg.window_words[layer] == 0) begin
      report_error("wave end: no layer of the tables reads slot vectors");
      return;
    end

    // Fetch with the first edge lookup held for good
    set_knobs(1'b0, 0);
    u_cache.refuse_percent = 0;
    u_cache.hold_edge = 1;
    edge_before = u_cache.edge_lookups;
    wave_id = (load_wave_id + 2) % 4;
    @(negedge clk);
    slot_fetch_start = 1'b1;
    slot_fetch_buf = 1'($urandom_range(1));
    slot_fetch_table_buf = 1'(table_buffer);
    slot_fetch_prog_slot = 1'(exp_prog[table_buffer]);
    slot_fetch_layer = LAYER_W'(layer);
    slot_fetch_wave = WAVE_W'(wave_id);
    @(negedge clk);
    slot_fetch_start = 1'b0;

    // Wait until every other lookup has been answered
    waited = 0;
    while ((u_cache.held == 0 ||
            dut.u_slot_fetch.outstanding[0] + dut.u_slot_fetch.outstanding[1] != 1 ||
            dut.u_slot_fetch.pending_fetch != '0 || dut.u_slot_fetch.pending_zero != '0 ||
            dut.u_slot_fetch.req_valid) && !slot_fetch_done && waited < FetchTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (u_cache.held == 0) begin
      report_error("wave end: the slot fetch made no lookup");
      return;
    end
    ended_wave = last_edge_wave;
    repeat (200) @(negedge clk);
    if (slot_fetch_done || !dut.fetch_running) begin
      report_error("wave end: the slot fetch ended though a lookup is still open");
      return;
    end
    $display("tb_edge_proc: wave %0d fetches layer %0d, %0d lookups, one held", wave_id, layer,
             u_cache.edge_lookups - edge_before);

    // End the wave. Its lookup wave must be killed at once, as a flush kills that of an
    // expired wave, so that the held fill closes to other engines' lookups.
    kill_mark = tb_cycle;
    wave_end = '0;
    wave_end[wave_id] = 1'b1;
    @(negedge clk);
    wave_end = '0;
    waited   = 1;
    while (!slot_fetch_done && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_done) begin
      report_error("wave end: the slot fetch did not end with its wave");
      return;
    end
    if (slot_fetch_overflow != '0 || slot_fetch_error != '0) begin
      report_error("wave end: the ended slot fetch reported flags");
    end
    repeat (4) @(negedge clk);
    if (kill_cycle[ended_wave] <= edge_lookup_cycle[ended_wave]) begin
      report_error($sformatf(
                   "wave end: lookup wave %0d was not killed after its last lookup", ended_wave));
    end
    $display("tb_edge_proc: the slot fetch ended %0d cycles after its wave", waited);
    $display("tb_edge_proc: lookup wave %0d first killed %0d cycles after wave_end was driven",
             ended_wave, first_kill_cycle[ended_wave] - kill_mark);
    if (first_kill_cycle[ended_wave] != kill_mark + 1) begin
      report_error(
          $sformatf(
          "wave end: lookup wave %0d was not killed in the cycle its wave ended", ended_wave));
    end

    // The next wave fetches its own slots
    check_slot_fetch(table_buffer, $urandom_range(1), layer);
    $display("tb_edge_proc: the next slot fetch ran in full");
  endtask

  // A load whose wave ends while one of its node lookups never returns is dropped at once,
  // and the next load runs in full
  task automatic check_wave_end_load();
    tb_graph graphs[2];
    tb_result results[2];
    int unsigned cycles;
    tb_cfg_t cfg;
    cfg = slot_cfg[0];
    $display("tb_edge_proc: load whose wave ends while a node lookup never returns");
    if (cfg.node_attr_count == 0) begin
      report_error("wave end load: program slot 0 has no node attributes");
      return;
    end
    set_knobs(1'b0, 0);
    u_cache.refuse_percent = 0;
    graphs[0] = make_graph(cfg, 20, 60, 4);
    graphs[1] = make_graph(cfg, 20, 60, 4);
    run_wave("load ended by its wave", graphs, 2'b11, 0, 0, MODE_WAVE_END, results, cycles);
    graphs[0] = make_graph(cfg, 20, 60, 4);
    graphs[1] = make_graph(cfg, 20, 60, 4);
    run_wave("load after an ended load", graphs, 2'b11, 0, 0, MODE_NORMAL, results, cycles);
    set_knobs(1'b0, 0);
  endtask

  // A slot fetch in which one lookup of graph 0 fails while another of graph 0 is never
  // answered. The fault must come out while the held lookup is still open, the fetch must
  // end with the lookup wave killed, graph 1 must have its slots in full, and the next
  // fetch of the tables must make no lookup for graph 0.
  task automatic check_fill_error_held();
    tb_graph graphs[2];
    tb_result results[2];
    tb_cfg_t cfg;
    bit skip[GRAPHS_PER_WAVE];
    int unsigned buffer;
    int unsigned store_buffer;
    int unsigned layer;
    int unsigned cycles;
    int unsigned held_before;
    int unsigned edge_before;
    int unsigned partner_slots;
    int unsigned waited;
    int unsigned wave_id;
    longint unsigned fetch_begin;
    $display("tb_edge_proc: slot fetch with a failed lookup and a held one of the same graph");
    cfg   = slot_cfg[0];
    layer = 0;
    for (int unsigned index = 1; index < MAX_LAYERS; index++) begin
      if (cfg.window_words[index] > cfg.window_words[layer]) layer = index;
    end
    if (cfg.edge_attr_count == 0 || cfg.edge_vocab[0] < 2 || cfg.window_words[layer] == 0) begin
      report_error("held fill error: program slot 0 has no edge lookups to fail");
      return;
    end

    // Graph 0 takes edge code 0 and 1 in its first attribute, graph 1 only code 0
    graphs[0] = make_graph(cfg, 12, 40, 4);
    while (graphs[0].edges < 2) graphs[0] = make_graph(cfg, 12, 40, 4);
    graphs[1] = make_graph(cfg, 12, 40, 4);
    for (int unsigned edge_index = 0; edge_index < graphs[0].edges; edge_index++) begin
      graphs[0].edge_code[edge_index][0] = edge_index % 2;
    end
    for (int unsigned edge_index = 0; edge_index < graphs[1].edges; edge_index++) begin
      graphs[1].edge_code[edge_index][0] = 0;
    end
    graphs[0].slots = distinct_combos(graphs[0], cfg);
    graphs[1].slots = distinct_combos(graphs[1], cfg);
    buffer = 0;
    set_knobs(1'b0, 0);
    run_wave("held fill error", graphs, 2'b11, 0, buffer, MODE_NORMAL, results, cycles);
    partner_slots = 0;
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      if (exp_present[buffer][slot] && exp_owner[buffer][slot] == 1) partner_slots++;
    end

    // Fail code 1 and hold the first lookup that does not fail, one of graph 0's
    error_edge_code = 1;
    error_edge_status = CACHE_SLVERR;
    u_cache.refuse_percent = 0;
    u_cache.min_latency = 100;
    u_cache.max_latency = 300;
    u_cache.hold_edge = 1;
    held_before = u_cache.held;
    store_buffer = $urandom_range(1);
    wave_id = (load_wave_id + 1) % 4;
    @(negedge clk);
    slot_fetch_start = 1'b1;
    slot_fetch_buf = 1'(store_buffer);
    slot_fetch_table_buf = 1'(buffer);
    slot_fetch_prog_slot = 1'b0;
    slot_fetch_layer = LAYER_W'(layer);
    slot_fetch_wave = WAVE_W'(wave_id);
    @(negedge clk);
    slot_fetch_start = 1'b0;
    waited = 1;
    while (!slot_fetch_error[0] && !slot_fetch_done && waited < FetchTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_error[0]) begin
      report_error("held fill error: no fault of graph 0 while its held lookup is open");
      u_cache.hold_edge = 0;
      error_edge_code   = -1;
      return;
    end
    if (u_cache.held != held_before + 1) begin
      report_error("held fill error: no lookup was held when the error came out");
    end
    if (slot_fetch_error[1] || slot_fetch_code[0] != ERR_FILL_SLVERR) begin
      report_error(
          $sformatf(
          "held fill error: errors %b, code %s", slot_fetch_error, slot_fetch_code[0].name()));
    end
    $display("tb_edge_proc: graph 0 faulted %0d cycles into the fetch, one lookup held", waited);

    // The fetch ends once graph 1's lookups are answered, after the kill of its wave
    ended_wave = last_edge_wave;
    waited = 0;
    while (!slot_fetch_done && slot_fetch_error[0] && waited < FetchTimeout) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_done) begin
      report_error("held fill error: the slot fetch did not end");
      u_cache.hold_edge = 0;
      error_edge_code   = -1;
      return;
    end
    fetches++;
    if (!slot_fetch_error[0] || slot_fetch_error[1]) begin
      report_error($sformatf("held fill error: errors %b at done", slot_fetch_error));
    end
    if (kill_cycle[ended_wave] <= edge_lookup_cycle[ended_wave]) begin
      report_error($sformatf(
                   "held fill error: lookup wave %0d was not killed before done", ended_wave));
    end
    skip = '{1, 0};
    check_pieces(buffer, store_buffer, layer, skip);
    exp_dropped[buffer][0] = 1;
    $display("tb_edge_proc: the fetch ended %0d cycles later, graph 1's slots in full", waited);

    // The next fetch of the tables asks only for graph 1's slots. Graph 0's held lookup
    // is answered while it runs, with the same lookup wave, and must be dropped.
    u_cache.hold_edge = 0;
    set_knobs(1'b0, 0);
    u_cache.refuse_percent = 0;
    u_cache.min_latency = 40;
    u_cache.max_latency = 60;
    u_cache.release_number = u_cache.held;
    u_cache.release_delay = 10;
    u_cache.released_cycle = 0;
    u_cache.release_held = 1'b1;
    fetch_begin = u_cache.cycle;
    edge_before = u_cache.edge_lookups;
    check_slot_fetch(buffer, 1 - store_buffer, layer);
    $display("tb_edge_proc: graph 0's late answer came %0d cycles after its release, %0d %s",
             u_cache.released_cycle - fetch_begin, fetch_done_cycle - u_cache.released_cycle,
             "before the next fetch was done");
    if (u_cache.released_cycle <= fetch_begin + 2 || u_cache.released_cycle >= fetch_done_cycle)
    begin
      report_error("held fill error: graph 0's held lookup was not answered during the next fetch");
    end
    if (u_cache.edge_lookups - edge_before != partner_slots) begin
      report_error($sformatf(
                   "held fill error: the next fetch made %0d lookups for %0d slots",
                   u_cache.edge_lookups - edge_before,
                   partner_slots
                   ));
    end
    error_edge_code   = -1;
    error_edge_status = CACHE_DECERR;
    set_knobs(1'b0, 0);
  endtask

  // A slot fetch in which graph 0's only lookups fail while one of graph 1 is never
  // answered. Graph 0's fault must come out while the fetch still waits for graph 1, and
  // the expiry of the wave must then end the fetch without flags.
  task automatic check_fill_error_partner_held();
    tb_graph graphs[2];
    tb_result results[2];
    tb_cfg_t cfg;
    int unsigned buffer;
    int unsigned layer;
    int unsigned cycles;
    int unsigned held_before;
    int unsigned waited;
    int unsigned wave_id;
    $display("tb_edge_proc: slot fetch with a failed lookup beside a held one of the partner");
    cfg   = slot_cfg[0];
    layer = 0;
    for (int unsigned index = 1; index < MAX_LAYERS; index++) begin
      if (cfg.window_words[index] > cfg.window_words[layer]) layer = index;
    end

    // Graph 0 takes edge code 1 in its first attribute, graph 1 code 0
    graphs[0] = make_graph(cfg, 12, 40, 4);
    while (graphs[0].edges == 0) graphs[0] = make_graph(cfg, 12, 40, 4);
    graphs[1] = make_graph(cfg, 12, 40, 4);
    while (graphs[1].edges == 0) graphs[1] = make_graph(cfg, 12, 40, 4);
    for (int unsigned edge_index = 0; edge_index < graphs[0].edges; edge_index++) begin
      graphs[0].edge_code[edge_index][0] = 1;
    end
    for (int unsigned edge_index = 0; edge_index < graphs[1].edges; edge_index++) begin
      graphs[1].edge_code[edge_index][0] = 0;
    end
    graphs[0].slots = distinct_combos(graphs[0], cfg);
    graphs[1].slots = distinct_combos(graphs[1], cfg);
    buffer = 1;
    set_knobs(1'b0, 0);
    run_wave("held partner lookup", graphs, 2'b11, 0, buffer, MODE_NORMAL, results, cycles);

    // Fail code 1 and hold the first lookup that does not fail, one of graph 1's
    error_edge_code = 1;
    error_edge_status = CACHE_DECERR;
    u_cache.refuse_percent = 0;
    u_cache.min_latency = 100;
    u_cache.max_latency = 300;
    u_cache.hold_edge = 1;
    held_before = u_cache.held;
    wave_id = (load_wave_id + 3) % 4;
    @(negedge clk);
    slot_fetch_start = 1'b1;
    slot_fetch_buf = 1'($urandom_range(1));
    slot_fetch_table_buf = 1'(buffer);
    slot_fetch_prog_slot = 1'b0;
    slot_fetch_layer = LAYER_W'(layer);
    slot_fetch_wave = WAVE_W'(wave_id);
    @(negedge clk);
    slot_fetch_start = 1'b0;
    waited = 1;
    while (!slot_fetch_error[0] && !slot_fetch_done && waited < FetchTimeout) begin
      @(negedge clk);
      waited++;
    end
    u_cache.hold_edge = 0;
    error_edge_code   = -1;
    if (!slot_fetch_error[0] || slot_fetch_done) begin
      report_error("held partner: no fault of graph 0 while graph 1's lookup is open");
      return;
    end
    if (u_cache.held != held_before + 1 || slot_fetch_error[1] ||
        slot_fetch_code[0] != ERR_FILL_DECERR) begin
      report_error($sformatf(
                   "held partner: held %0d, errors %b, code %s",
                   u_cache.held - held_before,
                   slot_fetch_error,
                   slot_fetch_code[0].name()
                   ));
    end
    $display("tb_edge_proc: graph 0 faulted %0d cycles into the fetch, graph 1 held", waited);

    // The fetch keeps waiting for graph 1 until its wave expires
    repeat (500) begin
      @(negedge clk);
      if (slot_fetch_done) begin
        report_error("held partner: the slot fetch ended while graph 1's lookup is open");
        return;
      end
    end
    ended_wave = last_edge_wave;
    flush = 1'b1;
    flush_wave = WAVE_W'(wave_id);
    @(negedge clk);
    flush  = 1'b0;
    waited = 1;
    while (!slot_fetch_done && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (!slot_fetch_done) begin
      report_error("held partner: the slot fetch did not end with its wave");
      return;
    end
    fetches++;
    if (slot_fetch_error != '0 || slot_fetch_overflow != '0) begin
      report_error("held partner: the expired fetch reported flags");
    end
    repeat (4) @(negedge clk);
    if (kill_cycle[ended_wave] <= edge_lookup_cycle[ended_wave]) begin
      report_error($sformatf("held partner: lookup wave %0d was not killed", ended_wave));
    end
    exp_dropped[buffer][0] = 1;
    set_knobs(1'b0, 0);
    $display("tb_edge_proc: the expired fetch ended %0d cycles after the flush", waited);
  endtask

  // Random graph sizes
  function automatic tb_graph random_graph(input tb_cfg_t cfg, input int unsigned most_nodes,
                                           input int unsigned most_edges);
    int unsigned nodes;
    int unsigned edges;
    nodes = $urandom_range(1, most_nodes);
    edges = $urandom_range(0, (most_edges < nodes * nodes) ? most_edges : nodes * nodes);
    if ($urandom_range(5) == 0) edges = nodes * nodes;
    return make_graph(cfg, nodes, edges, $urandom_range(1, 12));
  endfunction

  // Configuration of the hit-rate workload, for the load-time measurement
  function automatic tb_cfg_t workload_cfg(input tb_cfg_t base_cfg, input bit wide);
    tb_cfg_t workload;
    workload = base_cfg;
    workload.node_attr_count = 9;
    workload.group_count = 8;
    for (int unsigned group = 0; group < NODE_GROUPS; group++) begin
      workload.group_size[group] = 1;
      workload.group_attr[group] = '{group, 0, 0, 0};
    end
    workload.group_size[7] = 2;
    workload.group_attr[7] = '{7, 8, 0, 0};
    workload.node_vocab = '{119, 5, 12, 12, 10, 6, 6, 2, 2, 1, 1, 1, 1, 1, 1, 1};
    workload.edge_attr_count = 3;
    workload.edge_vocab = '{5, 6, 2, 1};
    workload.node_width = wide ? 128 : 64;
    if (!wide) begin
      workload.node_attr_count = 3;
      workload.group_count = 1;
      workload.group_size[0] = 3;
      workload.group_attr[0] = '{0, 1, 2, 0};
    end
    return workload;
  endfunction

  // Model knobs: random, or fixed latencies for the measurement
  task automatic set_knobs(input bit fixed, input int unsigned latency);
    u_mem.min_latency = fixed ? latency : 1;
    u_mem.max_latency = fixed ? latency : 400;
    u_mem.ready_percent = fixed ? 100 : 70;
    u_mem.beat_percent = fixed ? 100 : 85;
    u_cache.min_latency = fixed ? 10 : 1;
    u_cache.max_latency = fixed ? 10 : 60;
    u_cache.ready_percent = fixed ? 100 : 75;
    u_cache.refuse_percent = fixed ? 0 : 10;
    u_cache.gap_percent = fixed ? 0 : 15;
    enc_ready_percent = fixed ? 100 : 70;
  endtask

  // The partner of an under-declaring graph, loaded alone
  int                          solo_entry  [MAX_NODES] [MAX_NODES];
  bit                          solo_sources[MAX_SLOTS] [MAX_NODES];
  bit                          solo_present[MAX_SLOTS];
  logic    [SCALAR_WORD_W-1:0] solo_scalar [MAX_NODES];
  tb_graph                     pair_graphs [        2];

  // Compare the partner's part of the pair's tables with its solo load
  task automatic compare_with_solo(input bit bad_first);
    int unsigned node_offset;
    int unsigned slot_offset;
    int unsigned good;
    good = bad_first ? 1 : 0;
    node_offset = bad_first ? pair_graphs[0].nodes : 0;
    slot_offset = bad_first ? pair_graphs[0].slots : 0;
    if (load_code[1-good] != ERR_SLOT_OVERFLOW || load_code[good] != ERR_NONE) begin
      report_error("under-declared pair: wrong codes");
    end
    for (int unsigned row = 0; row < node_count; row++) begin
      for (int unsigned column = 0; column < node_count; column++) begin
        int expected;
        expected = -1;
        if (row >= node_offset && column >= node_offset &&
            solo_entry[row-node_offset][column-node_offset] >= 0) begin
          expected = solo_entry[row-node_offset][column-node_offset] + slot_offset;
        end
        if (got_entry[row][column] != expected) begin
          report_error($sformatf("partner entry (%0d, %0d) differs from its solo load", row, column
                       ));
        end
      end
    end
    for (int unsigned slot = 0; slot < slot_count; slot++) begin
      bit expected_present;
      expected_present = (slot >= slot_offset) ? solo_present[slot-slot_offset] : 0;
      if (got_present[slot] != expected_present) begin
        report_error($sformatf("partner slot %0d differs from its solo load", slot));
      end
      for (int unsigned node = 0; node < node_count; node++) begin
        bit expected_source;
        expected_source = (slot >= slot_offset && node >= node_offset) ?
            solo_sources[slot-slot_offset][node-node_offset] : 0;
        if (got_sources[slot][node] != expected_source) begin
          report_error($sformatf(
                       "partner slot %0d source %0d differs from its solo load", slot, node));
        end
      end
    end
    for (int unsigned node = 0; node < pair_graphs[good].nodes; node++) begin
      if (got_scalar[node+node_offset] !== solo_scalar[node]) begin
        report_error($sformatf("partner node %0d scalar word differs from its solo load", node));
      end
    end
  endtask

  // Steps of the test
  localparam int unsigned StepMalformed = 15;
  localparam int unsigned StepSeveral = StepMalformed + 2 * (BAD_LOAD_DECERR - BAD_ROWPTR_START + 1);
  localparam int unsigned StepUnder = StepSeveral + 6;
  localparam int unsigned StepFill = StepUnder + 4;
  localparam int unsigned StepFlush = StepFill + 3;
  localparam int unsigned StepLate = StepFlush + 5;
  localparam int unsigned LateSteps = 240;
  localparam int unsigned StepMeasure = StepLate + LateSteps;
  localparam int unsigned StepEnded = StepMeasure + 2;
  localparam int unsigned Steps = StepEnded + 4;

  task automatic run_step(input int unsigned step);
    tb_graph graphs[2];
    tb_result results[2];
    bit [1:0] valid;
    int unsigned prog;
    int unsigned buffer;
    int unsigned cycles;
    mode_e mode;
    string label;
    tb_cfg_t cfg;
    prog = 0;
    buffer = step % 2;
    mode = MODE_NORMAL;
    valid = 2'b01;
    label = "random";
    graphs[0] = null;
    graphs[1] = new();

    // Knobs and configurations that change at this step
    if (step == StepFill) begin
      error_node_group = $urandom_range(slot_cfg[0].group_count - 1);
      error_node_code  = 0;
      error_edge_code  = 0;
    end else if (step == StepFill + 1) begin
      error_edge_status = CACHE_SLVERR;
      error_node_status = CACHE_DECERR;
    end else if (step == StepFlush) begin
      error_node_group = -1;
      error_edge_code  = -1;
    end else if (step >= StepLate && step < StepMeasure && (step - StepLate) % 40 == 0) begin
      configure(((step - StepLate) / 40) % 2, $urandom_range(1), (step - StepLate) == 80);
    end else if (step >= StepMeasure && step < StepEnded) begin
      slot_cfg[0] = workload_cfg(slot_cfg[0], step == StepMeasure);
      cfg_version[0]++;
      broadcast(0);
      set_knobs(1'b1, 200);
    end
    cfg = slot_cfg[prog];

    if (step < StepMalformed) begin
      case (step)
        0: begin
          label = "small single";
          graphs[0] = random_graph(cfg, 16, 40);
        end
        1, 2: begin
          label = "pair";
          prog  = step - 1;
          cfg   = slot_cfg[prog];
          valid = 2'b11;
        end
        3: begin
          label = "one node, no edges";
          graphs[0] = make_graph(cfg, 1, 0, 1);
        end
        4: begin
          label = "64 nodes, 1024 edges";
          graphs[0] = make_graph(cfg, 64, 1024, 12);
        end
        5: begin
          label = "dense";
          graphs[0] = make_graph(cfg, 40, 1600, 20);
        end
        6: begin
          label = "32 + 32 nodes, 512 + 512 edges";
          graphs[0] = make_graph(cfg, 32, 512, 16);
          graphs[1] = make_graph(cfg, 32, 512, 16);
          valid = 2'b11;
        end
        7: begin
          label = "partner without edges";
          graphs[0] = make_graph(cfg, 5, 20, 3);
          graphs[1] = make_graph(cfg, 1, 0, 1);
          valid = 2'b11;
        end
        8: begin
          label = "second graph alone";
          graphs[1] = make_graph(cfg, 20, 60, 4);
          valid = 2'b10;
        end
        9: begin
          label = "empty wave";
          valid = 2'b00;
        end
        default: begin
          prog  = $urandom_range(1);
          cfg   = slot_cfg[prog];
          valid = $urandom_range(1) ? 2'b11 : 2'b01;
        end
      endcase
    end else if (step < StepSeveral) begin
      bad_e bad;
      bad   = bad_e'(BAD_ROWPTR_START + (step - StepMalformed) / 2);
      label = {"malformed ", bad.name(), ((step - StepMalformed) % 2) ? " second" : " first"};
      valid = 2'b11;
    end else if (step < StepUnder) begin
      label = "several failures";
      graphs[0] = random_graph(cfg, MAX_NODES, MAX_EDGES);
      for (int unsigned fault = 0; fault < 3; fault++) begin
        malform(graphs[0], cfg, bad_e'($urandom_range(BAD_COL_RANGE, BAD_LOAD_DECERR)));
      end
    end else if (step < StepFill) begin
      bit bad_first;
      bad_first = (step - StepUnder) < 2;
      if ((step - StepUnder) % 2 == 0) begin
        int unsigned bad;
        bad = bad_first ? 0 : 1;
        pair_graphs[bad] = make_graph(cfg, $urandom_range(8, 30), $urandom_range(40, 300), 10);
        for (int unsigned tries = 0; tries < 20 && pair_graphs[bad].slots < 3; tries++) begin
          pair_graphs[bad] = make_graph(cfg, $urandom_range(8, 30), $urandom_range(40, 300), 10);
        end
        pair_graphs[1-bad] = make_graph(cfg, $urandom_range(8, 30), $urandom_range(40, 300), 8);
        malform(pair_graphs[bad], cfg, BAD_SLOTS);
        label = "partner alone";
        graphs[0] = pair_graphs[1-bad];
      end else begin
        label  = "under-declared pair";
        graphs = pair_graphs;
        valid  = 2'b11;
      end
    end else if (step < StepFlush) begin
      label = (step == StepFill + 2) ? "edge fill error" : "node fill error";
      valid = 2'b11;
    end else if (step < StepLate) begin
      case (step - StepFlush)
        0: begin
          label = "flush of the loading wave";
          mode  = MODE_FLUSH_SAME;
        end
        2: begin
          label = "flush of another wave";
          mode  = MODE_FLUSH_OTHER;
        end
        3: begin
          label = "reset in the middle of a load";
          mode  = MODE_RESET;
        end
        default: label = "after flush or reset";
      endcase
      valid = 2'b11;
    end else if (step < StepMeasure) begin
      int unsigned pick;
      pick  = $urandom_range(99);
      prog  = $urandom_range(1);
      cfg   = slot_cfg[prog];
      valid = $urandom_range(1) ? 2'b11 : 2'b01;
      if (pick < 5) begin
        label = "flush of the loading wave";
        mode  = MODE_FLUSH_SAME;
      end else if (pick < 8) begin
        label = "flush of another wave";
        mode  = MODE_FLUSH_OTHER;
      end else if (pick < 10) begin
        label = "reset in the middle of a load";
        mode  = MODE_RESET;
      end else if (pick >= 92) begin
        label = "fill errors";
        error_node_group = $urandom_range(cfg.group_count - 1);
        error_node_code = $urandom_range(2);
        error_edge_code = $urandom_range(2);
      end
    end else if (step >= StepEnded) begin
      // A load of each buffer, then a load into the table buffer of an ended wave's
      // fetch, then into its context
      case (step - StepEnded)
        2: begin
          label = "load into the tables of an ended slot fetch";
          mode  = MODE_ENDED_BUFFER;
        end
        3: begin
          label = "load into the context of an ended slot fetch";
          mode  = MODE_ENDED_CONTEXT;
        end
        default: label = "before an ended slot fetch";
      endcase
      valid = 2'b11;
      graphs[0] = make_graph(cfg, 24, 120, 12);
      graphs[1] = make_graph(cfg, 24, 120, 12);
    end else begin
      mode = MODE_MEASURE;
      label = (step == StepMeasure) ? "8 groups, width 128" : "1 group, width 64";
      graphs[0] = make_graph(cfg, 40, 90, 6);
      while (graphs[0].edges != 90) graphs[0] = make_graph(cfg, 40, 90, 6);
    end

    // Fill in random graphs where the step left them open
    if (graphs[0] == null || (valid[0] && graphs[0].nodes == 0)) begin
      if (valid == 2'b11) begin
        graphs[0] = random_graph(cfg, $urandom_range(1, 63), 1023);
      end else begin
        graphs[0] = random_graph(cfg, MAX_NODES, MAX_EDGES);
      end
    end
    if (valid[1] && graphs[1].nodes == 0) begin
      graphs[1] = random_graph(cfg, MAX_NODES - graphs[0].nodes, MAX_EDGES - graphs[0].edges);
      while (graphs[0].slots + graphs[1].slots > MAX_SLOTS) begin
        graphs[1] = make_graph(cfg, graphs[1].nodes, graphs[1].edges, 2);
      end
    end
    if (step >= StepMalformed && step < StepSeveral) begin
      malform(graphs[(step-StepMalformed)%2], cfg,
              bad_e'(BAD_ROWPTR_START + (step - StepMalformed) / 2));
    end else if (step >= StepLate && step < StepMeasure && $urandom_range(4) == 0) begin
      malform(graphs[$urandom_range(valid==2'b11)], cfg, bad_e'($urandom_range(
              BAD_ROWPTR_START, BAD_LOAD_DECERR)));
    end

    run_wave(label, graphs, valid, prog, buffer, mode, results, cycles);

    // The partner of the under-declaring graph against its solo load
    if (step >= StepUnder && step < StepFill) begin
      if ((step - StepUnder) % 2 == 0) begin
        solo_entry   = got_entry;
        solo_sources = got_sources;
        solo_present = got_present;
        solo_scalar  = got_scalar;
      end else begin
        compare_with_solo((step - StepUnder) < 2);
      end
    end
    if (step >= StepLate && step < StepMeasure) begin
      error_node_group = -1;
      error_edge_code  = -1;
    end
    if (step >= StepMeasure && step < StepEnded) begin
      $display("tb_edge_proc: load cycles, 40 nodes, 90 edges, %s, memory latency 200: %0d", label,
               cycles);
      set_knobs(1'b0, 0);
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_edge_proc: seed %0d, %0d steps", seed, Steps);
    job.load_valid = 1'b0;
    job.load_slot = 1'b0;
    job.load_index = '0;
    job.load_data = '0;
    job.slot_epoch = '0;
    job.epoch = '0;
    job.epoch_start = 1'b0;
    job.slot_failed = '0;
    route.row_req_valid = 1'b0;
    route.row_req_buf = 1'b0;
    route.row_req_node = '0;
    route.piece_req_valid = 1'b0;
    route.piece_req_buf = 1'b0;
    route.piece_req_slot = '0;
    route.piece_req_chunk = '0;
    cfg_version = '{default: 0};
    clear_expected(0);
    clear_expected(1);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned slot = 0; slot < PROGRAM_SLOTS; slot++) configure(slot, slot == 0, 1'b0);

    for (int unsigned step = 0; step < Steps; step++) run_step(step);
    check_wave_end_fetch();
    check_fill_error_held();
    check_fill_error_partner_held();
    check_wave_end_load();

    repeat (20) @(negedge clk);
    errors += u_mem.errors + u_cache.errors;
    $display("tb_edge_proc: %0d loads, %0d slot fetches, %0d lookups (%0d refused), %0d reads",
             loads, fetches, u_cache.lookups, u_cache.refusals, u_mem.requests);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_edge_proc failed");
    end
  end

endmodule

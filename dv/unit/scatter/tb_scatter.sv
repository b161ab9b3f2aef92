// Scatter unit testbench

module tb_scatter;
  import pgn_pkg::*;
  import pgn_routed_pkg::*;

  localparam int Latency = FBUF_LATENCY;
  localparam int unsigned LocalNodes = MAX_NODES / NUM_MPUS;
  localparam int Depth = MPU_QUEUE_DEPTH;
  localparam int TimeoutCycles = 200000;
  localparam logic [15:0] SrcTag = 16'h5a01;
  localparam logic [15:0] DstTag = 16'h5a02;
  localparam logic [15:0] EdgeTag = 16'he000;
  localparam logic [15:0] GvecTag = 16'h6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Design under test
  logic                             start;
  scatter_cfg_t                     cfg;
  logic         [    CHUNK_IDX_W:0] upstream_chunks;
  logic                             consts_ready;
  logic         [    CHUNK_IDX_W:0] chunks_released;
  logic                             done;
  logic                             scalar_busy;
  logic                             src_scalar_read;
  logic         [  CHUNK_IDX_W-1:0] src_scalar_chunk;
  logic         [       NODE_W-1:0] src_scalar_node;
  logic         [SCALAR_WORD_W-1:0] src_scalar_word;
  logic                             dst_scalar_read;
  logic         [  CHUNK_IDX_W-1:0] dst_scalar_chunk;
  logic         [       NODE_W-1:0] dst_scalar_node;
  logic         [SCALAR_WORD_W-1:0] dst_scalar_word;
  logic         [       DATA_W-1:0] dst_scalar_inv;
  logic                             gvec_load_valid;
  logic                             gvec_load_parity;
  logic                             gvec_load_graph;
  logic         [      CHUNK_W-1:0] gvec_load_data;
  logic                             const_load_valid;
  logic                             const_load_parity;
  logic         [  CHUNK_IDX_W-1:0] const_load_chunk;

  pgn_route_if route ();
  pgn_fbuf_if piece_rd ();
  pgn_fbuf_if dst_rd ();
  pgn_fbuf_if gvec_rd ();
  pgn_fbuf_if stage_src_rd ();
  pgn_fbuf_if stage_dst_rd ();
  logic [CHUNK_IDX_W:0] stage_complete;
  logic stage_release;
  pgn_mcast_if mcast[NUM_MPUS] ();

  pgn_scatter dut (
      .clk(clk),
      .rst_n(rst_n),
      .start(start),
      .cfg(cfg),
      .upstream_chunks(upstream_chunks),
      .consts_ready(consts_ready),
      .chunks_released(chunks_released),
      .done(done),
      .route(route),
      .piece_rd(piece_rd),
      .dst_rd(dst_rd),
      .gvec_rd(gvec_rd),
      .stage_src_rd(stage_src_rd),
      .stage_dst_rd(stage_dst_rd),
      .stage_complete(stage_complete),
      .stage_release(stage_release),
      .scalar_busy(scalar_busy),
      .src_scalar_read(src_scalar_read),
      .src_scalar_chunk(src_scalar_chunk),
      .src_scalar_node(src_scalar_node),
      .src_scalar_word(src_scalar_word),
      .dst_scalar_read(dst_scalar_read),
      .dst_scalar_chunk(dst_scalar_chunk),
      .dst_scalar_node(dst_scalar_node),
      .dst_scalar_word(dst_scalar_word),
      .dst_scalar_inv(dst_scalar_inv),
      .gvec_load_valid(gvec_load_valid),
      .gvec_load_parity(gvec_load_parity),
      .gvec_load_graph(gvec_load_graph),
      .gvec_load_data(gvec_load_data),
      .const_load_valid(const_load_valid),
      .const_load_parity(const_load_parity),
      .const_load_chunk(const_load_chunk),
      .mcast(mcast)
  );

  // Graph under test
  logic [CODE_ENTRY_W-1:0] codes[MAX_NODES][MAX_NODES];
  logic [MAX_SLOTS-1:0] present;
  logic [MAX_NODES-1:0] sources[MAX_SLOTS];
  int num_nodes;
  int split;
  int edges;
  bit table_buf;
  bit slot_buf;
  int ready_percent;
  int busy_percent;
  int speed[NUM_MPUS];
  int errors = 0;
  int messages_seen = 0;
  int multicasts_seen = 0;

  // Messages seen, by chunk, source and destination
  int seen[string];

  function automatic string message_key(input int chunk, input int u, input int v);
    return $sformatf("%0d:%0d>%0d", chunk, u, v);
  endfunction

  // Tagged contents, so that every piece tells where it came from
  function automatic logic [CHUNK_W-1:0] tag_chunk(input logic [15:0] tag, input int a,
                                                   input int b);
    logic [CHUNK_W-1:0] data;
    data = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    data[15:0] = tag;
    data[31:16] = 16'(a);
    data[47:32] = 16'(b);
    return data;
  endfunction

  function automatic logic [SCALAR_WORD_W-1:0] scalar_word(input int node, input int chunk);
    return {16'h5c00, 16'(table_buf), 16'(chunk), 16'(node)};
  endfunction

  // Feature memory holds node n, chunk c as (tag, n, c) in every region
  function automatic logic [WORD_W-1:0] feature_word(input int addr);
    int base;
    int offset;
    int node;
    logic [15:0] tag;
    tag = (addr >= int'(cfg.dst_base) && addr < int'(cfg.dst_base) + 64 * int'(cfg.wpn)) ?
        DstTag : SrcTag;
    base = (tag == DstTag) ? int'(cfg.dst_base) : int'(cfg.src_base);
    offset = addr - base;
    node = offset / int'(cfg.wpn);
    return {
      tag_chunk(tag, node, 2 * (offset % int'(cfg.wpn)) + 1),
      tag_chunk(tag, node, 2 * (offset % int'(cfg.wpn)))
    };
  endfunction

  // Memory ports with random stalls and latencies
  int extra_percent;
  int staged_chunk[2];
  logic [3:0] gaddr;
  logic [WORD_W-1:0] gvec_lookup;
  logic [WORD_W-1:0] stage_src_lookup;
  logic [WORD_W-1:0] stage_dst_lookup;
  logic [Latency-1:0] src_scalar_pipe_valid;
  logic [SCALAR_WORD_W-1:0] src_scalar_pipe[Latency];
  logic [Latency-1:0] dst_scalar_pipe_valid;
  logic [SCALAR_WORD_W-1:0] dst_scalar_pipe[Latency];

  assign gaddr = gvec_rd.req_addr[3:0];

  always_comb begin
    gvec_lookup = {
      tag_chunk(GvecTag | 16'(gaddr[3]), int'(gaddr[2]), 2 * int'(gaddr[1:0]) + 1),
      tag_chunk(GvecTag | 16'(gaddr[3]), int'(gaddr[2]), 2 * int'(gaddr[1:0]))
    };
    stage_src_lookup = {2{tag_chunk(SrcTag, int'(stage_src_rd.req_addr[NODE_W-1:0]),
                                    staged_chunk[stage_src_rd.req_addr[NODE_W]])}};
    stage_dst_lookup = {2{tag_chunk(DstTag, int'(stage_dst_rd.req_addr[NODE_W-1:0]),
                                    staged_chunk[stage_dst_rd.req_addr[NODE_W]])}};
  end

  tb_fbuf_read_model u_piece_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(feature_word(int'(piece_rd.req_addr))),
      .port(piece_rd)
  );

  tb_fbuf_read_model u_dst_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(feature_word(int'(dst_rd.req_addr))),
      .port(dst_rd)
  );

  tb_fbuf_read_model u_gvec_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(gvec_lookup),
      .port(gvec_rd)
  );

  tb_fbuf_read_model u_stage_src_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(100),
      .extra_percent(0),
      .lookup(stage_src_lookup),
      .port(stage_src_rd)
  );

  tb_fbuf_read_model u_stage_dst_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(100),
      .extra_percent(0),
      .lookup(stage_dst_lookup),
      .port(stage_dst_rd)
  );

  always @(negedge clk) begin
    scalar_busy <= ($urandom_range(99) < busy_percent);
  end

  always @(posedge clk) begin
    src_scalar_pipe_valid[0] <= src_scalar_read;
    src_scalar_pipe[0] <= scalar_word(int'(src_scalar_node), int'(src_scalar_chunk));
    dst_scalar_pipe_valid[0] <= dst_scalar_read;
    dst_scalar_pipe[0] <= scalar_word(int'(dst_scalar_node), int'(dst_scalar_chunk));
    for (int stage = 1; stage < Latency; stage++) begin
      src_scalar_pipe_valid[stage] <= src_scalar_pipe_valid[stage-1];
      src_scalar_pipe[stage] <= src_scalar_pipe[stage-1];
      dst_scalar_pipe_valid[stage] <= dst_scalar_pipe_valid[stage-1];
      dst_scalar_pipe[stage] <= dst_scalar_pipe[stage-1];
    end
    if (rst_n && (src_scalar_read || dst_scalar_read) && scalar_busy) begin
      $display("ERROR: scalar read while the table is busy");
      errors++;
    end
    if (rst_n && src_scalar_read && dst_scalar_read && src_scalar_chunk == dst_scalar_chunk) begin
      $display("ERROR: both scalar reads in chunk RAM %0d", src_scalar_chunk);
      errors++;
    end
    if (rst_n && (piece_rd.req_valid && cfg.stage_src || dst_rd.req_valid && cfg.stage_dst)) begin
      $display("ERROR: feature memory read of a staged piece");
      errors++;
    end
  end

  assign src_scalar_word = src_scalar_pipe[Latency-1];
  assign dst_scalar_word = dst_scalar_pipe[Latency-1];
  assign dst_scalar_inv  = dst_scalar_pipe[Latency-1][15:0] ^ 16'h1234;

  // Routing tables, answering two cycles after a request
  logic [1:0] row_valid_pipe;
  logic [MAX_NODES-1:0][CODE_ENTRY_W-1:0] row_pipe[2];
  logic [1:0] piece_req_pipe;
  logic [CHUNK_W-1:0] slot_piece_pipe[2];

  always @(posedge clk) begin
    logic [MAX_NODES-1:0][CODE_ENTRY_W-1:0] row;
    for (int node = 0; node < MAX_NODES; node++) row[node] = codes[route.row_req_node][node];
    row_valid_pipe <= {row_valid_pipe[0], route.row_req_valid};
    row_pipe[0] <= row;
    row_pipe[1] <= row_pipe[0];
    piece_req_pipe <= {piece_req_pipe[0], route.piece_req_valid};
    slot_piece_pipe[0] <= tag_chunk(
        EdgeTag | 16'(route.piece_req_buf), int'(route.piece_req_slot), int'(route.piece_req_chunk)
    );
    slot_piece_pipe[1] <= slot_piece_pipe[0];
    if (rst_n && route.row_req_valid && route.row_req_buf != table_buf) begin
      $display("ERROR: code row read from buffer %0d", route.row_req_buf);
      errors++;
    end
    if (rst_n && route.piece_req_valid && route.piece_req_buf != slot_buf) begin
      $display("ERROR: slot piece read from buffer %0d", route.piece_req_buf);
      errors++;
    end
  end

  assign route.row_rsp_valid = row_valid_pipe[1];
  assign route.row_rsp_codes = row_pipe[1];
  assign route.piece_rsp_valid = piece_req_pipe[1];
  assign route.piece_rsp_data = slot_piece_pipe[1];
  assign route.scalar_init_valid = 1'b0;
  assign route.scalar_init_buf = 1'b0;
  assign route.scalar_init_node = '0;
  assign route.scalar_init_word = '0;

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      route.slot_present[buffer] = (buffer == int'(table_buf)) ? present : ~present;
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        route.slot_sources[buffer][slot] = (buffer == int'(table_buf)) ? sources[slot] : '1;
      end
    end
  end

  // Operand register loads
  always @(posedge clk) begin
    if (rst_n && gvec_load_valid) begin
      if (gvec_load_data[15:0] != (GvecTag | 16'(cfg.gvec_buf)) ||
          gvec_load_data[31:16] != 16'(gvec_load_graph) || !cfg.need_gvec ||
          cfg.mode == MODE_POOL || !cfg.graph_live[gvec_load_graph]) begin
        $display("ERROR: graph vector load of graph %0d: %h", gvec_load_graph,
                 gvec_load_data[47:0]);
        errors++;
      end
    end
  end

  // MPU stand-ins: they queue, expand and retire items at their own pace and check each one
  typedef struct {
    bit marker;
    logic [LocalNodes-1:0] targets;
    logic [EDGE_ROUND_W-1:0] round;
    bit parity;
    int chunk;
    logic [CHUNK_W-1:0] src;
    logic [SCALAR_WORD_W-1:0] ssc;
  } entry_t;

  typedef struct {
    int due;
    logic [EDGE_ROUND_W-1:0] round;
    bit parity;
  } flight_t;

  int pass_cycle;

  for (genvar unit = 0; unit < NUM_MPUS; unit++) begin : g_stand_in
    entry_t queue[$];
    flight_t flights[$];
    entry_t markers[$];
    logic [LocalNodes-1:0] taken;
    logic [CHUNK_W-1:0] edge_register[EDGE_ROUNDS];
    logic [CHUNK_W-1:0] dst_register[2][LocalNodes];
    logic [SCALAR_WORD_W-1:0] dsc_register[2][LocalNodes];
    bit dst_loaded[2][LocalNodes];
    int marker_due;

    function automatic int live_items(input bit by_round, input logic [EDGE_ROUND_W-1:0] value);
      int count;
      count = 0;
      foreach (queue[index]) begin
        if (!queue[index].marker &&
            (by_round ? queue[index].round == value : queue[index].parity == value)) begin
          count++;
        end
      end
      foreach (flights[index]) begin
        if (by_round ? flights[index].round == value : flights[index].parity == value) count++;
      end
      return count;
    endfunction

    // Take what the scatter sends
    always @(posedge clk) begin
      entry_t entry;
      if (rst_n && mcast[unit].item_valid) begin
        if (queue.size() >= Depth) begin
          $display("ERROR: MPU %0d queue overflow, the scatter sent without a credit", unit);
          errors++;
        end
        entry.marker = mcast[unit].item_marker;
        entry.targets = mcast[unit].item_targets;
        entry.round = mcast[unit].item_round;
        entry.parity = mcast[unit].item_parity;
        entry.chunk = int'(mcast[unit].item_chunk);
        entry.src = mcast[unit].item_src;
        entry.ssc = mcast[unit].item_ssc;
        if (!entry.marker && entry.targets == '0) begin
          $display("ERROR: MPU %0d multicast without targets", unit);
          errors++;
        end
        if (entry.marker) begin
          for (int k = 0; k < LocalNodes; k++) begin
            bit expected_node;
            int v;
            v = k * NUM_MPUS + unit;
            expected_node = (cfg.mode == MODE_POOL) ? (k == 0 && unit < GRAPHS_PER_WAVE &&
                                                       cfg.graph_live[unit%2]) : cfg.node_live[v];
            if (entry.targets[k] != expected_node) begin
              $display("ERROR: MPU %0d marker of chunk %0d names node %0d wrongly", unit,
                       entry.chunk, v);
              errors++;
            end
          end
        end
        queue.push_back(entry);
        if (!entry.marker) multicasts_seen++;
      end

      // A register may change only when no waiting item needs it
      if (rst_n && mcast[unit].edge_valid) begin
        if (live_items(1, mcast[unit].edge_round) != 0) begin
          $display(
              "ERROR: MPU %0d edge register %0d overwritten with %0d items of its round waiting",
              unit, mcast[unit].edge_round, live_items(1, mcast[unit].edge_round));
          errors++;
        end
        edge_register[mcast[unit].edge_round] = mcast[unit].edge_data;
      end
      if (rst_n && mcast[unit].dst_valid) begin
        bit parity;
        parity = mcast[unit].dst_parity;
        if (live_items(0, parity) != 0 || markers.size() != 0 && markers[0].parity == parity) begin
          $display("ERROR: MPU %0d destination set %0d loaded while in use", unit, parity);
          errors++;
        end
        dst_register[parity][mcast[unit].dst_node] = mcast[unit].dst_data;
        dsc_register[parity][mcast[unit].dst_node] = mcast[unit].dst_scalar;
        dst_loaded[parity][mcast[unit].dst_node]   = 1;
      end
    end

    // Work through the queue at a random pace
    initial begin
      mcast[unit].credit = 1'b0;
      mcast[unit].retire = 1'b0;
      mcast[unit].chunk_done = 1'b0;
      taken = '0;
      marker_due = -1;
      forever begin
        @(negedge clk);
        mcast[unit].credit = 1'b0;
        mcast[unit].retire = 1'b0;
        mcast[unit].chunk_done = 1'b0;
        if (!rst_n) continue;

        // Expand the head entry, one target a cycle
        if (queue.size() != 0 && $urandom_range(99) < speed[unit]) begin
          if (queue[0].marker) begin
            markers.push_back(queue[0]);
            void'(queue.pop_front());
            mcast[unit].credit = 1'b1;
          end else begin
            logic [LocalNodes-1:0] remaining;
            int k;
            remaining = queue[0].targets & ~taken;
            k = 0;
            while (!remaining[k]) k++;
            check_message(queue[0], k);
            flights.push_back('{due: pass_cycle + $urandom_range(24, 1), round: queue[0].round,
                              parity: queue[0].parity});
            taken[k] = 1'b1;
            if ((remaining & ~(LocalNodes'(1) << k)) == '0) begin
              void'(queue.pop_front());
              taken = '0;
              mcast[unit].credit = 1'b1;
            end
          end
        end

        // Retire one message whose time has come
        foreach (flights[index]) begin
          if (flights[index].due <= pass_cycle) begin
            mcast[unit].retire = 1'b1;
            mcast[unit].retire_round = flights[index].round;
            flights.delete(index);
            break;
          end
        end

        // Finish a chunk after its messages
        if (markers.size() != 0 && live_items(0, markers[0].parity) == 0) begin
          if (marker_due < 0) marker_due = pass_cycle + $urandom_range(30);
          if (pass_cycle >= marker_due) begin
            mcast[unit].chunk_done = 1'b1;
            mcast[unit].chunk_done_parity = markers[0].parity;
            for (int k = 0; k < LocalNodes; k++) dst_loaded[markers[0].parity][k] = 0;
            void'(markers.pop_front());
            marker_due = -1;
          end
        end
      end
    end

    // Decode and check one message from its tagged operands
    task automatic check_message(input entry_t entry, input int k);
      int v;
      int u;
      int chunk;
      int slot;
      string count_key;
      v = k * NUM_MPUS + unit;
      chunk = entry.chunk;
      u = cfg.need_src ? int'(entry.src[31:16]) : (cfg.need_ssc ? int'(entry.ssc[15:0]) : -1);
      messages_seen++;
      if (cfg.need_src && (entry.src[15:0] != SrcTag || int'(entry.src[47:32]) != chunk)) begin
        $display("ERROR: MPU %0d message to %0d: source piece %h", unit, v, entry.src[47:0]);
        errors++;
        return;
      end
      if (u < 0) begin
        // Without a source piece or scalar the source is unknown, so count by destination
        count_key = $sformatf("%0d:?>%0d", chunk, v);
        if (!seen.exists(count_key)) seen[count_key] = 0;
        seen[count_key]++;
        return;
      end
      if (cfg.need_ssc && entry.ssc != scalar_word(u, chunk)) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d: source scalar %h", unit, u, v, chunk,
                 entry.ssc);
        errors++;
      end
      if (entry.parity != chunk[0]) begin
        $display("ERROR: MPU %0d message of chunk %0d has parity %0d", unit, chunk, entry.parity);
        errors++;
      end
      if (!codes[u][v][CODE_ENTRY_W-1] || !cfg.node_live[v]) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d has no edge", unit, u, v, chunk);
        errors++;
        return;
      end
      slot = int'(codes[u][v][SLOT_W-1:0]);
      if (int'(cfg.edge_chunk) + chunk < SLOT_PIECE_CHUNKS) begin
        if (edge_register[entry.round][15:0] != (EdgeTag | 16'(slot_buf)) ||
            int'(edge_register[entry.round][31:16]) != slot ||
            int'(edge_register[entry.round][47:32]) != int'(cfg.edge_chunk) + chunk) begin
          $display("ERROR: MPU %0d message %0d>%0d chunk %0d slot %0d: edge piece %h", unit, u, v,
                   chunk, slot, edge_register[entry.round][47:0]);
          errors++;
        end
      end else if (edge_register[entry.round] != '0) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d: edge piece past the window not zero",
                 unit, u, v, chunk);
        errors++;
      end
      if ((cfg.need_dst || cfg.need_dsc) && !dst_loaded[entry.parity][k]) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d before its destination load", unit, u,
                 v, chunk);
        errors++;
      end else if (cfg.need_dst && (dst_register[entry.parity][k][15:0] != DstTag ||
                                    int'(dst_register[entry.parity][k][31:16]) != v ||
                                    int'(dst_register[entry.parity][k][47:32]) != chunk)) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d: destination piece %h", unit, u, v,
                 chunk, dst_register[entry.parity][k][47:0]);
        errors++;
      end else if (cfg.need_dsc && dsc_register[entry.parity][k] != scalar_word(v, chunk)) begin
        $display("ERROR: MPU %0d message %0d>%0d chunk %0d: destination scalar %h", unit, u, v,
                 chunk, dsc_register[entry.parity][k]);
        errors++;
      end
      if (seen.exists(message_key(chunk, u, v))) begin
        $display("ERROR: message %0d>%0d of chunk %0d sent twice", u, v, chunk);
        errors++;
      end
      seen[message_key(chunk, u, v)] = 1;
    endtask
  end

  always @(negedge clk) pass_cycle++;

  // Graphs
  function automatic void clear_graph();
    present = '0;
    foreach (sources[slot]) sources[slot] = '0;
    foreach (codes[u, v]) codes[u][v] = '0;
    edges = 0;
  endfunction

  function automatic void add_edge(input int u, input int v, input int slot);
    if (codes[u][v][CODE_ENTRY_W-1]) return;
    codes[u][v] = {1'b1, SLOT_W'(slot)};
    present[slot] = 1'b1;
    sources[slot][u] = 1'b1;
    edges++;
  endfunction

  function automatic void random_graph(input int max_edges);
    int graphs;
    int counts [2];
    int slots  [2];
    clear_graph();
    num_nodes = $urandom_range(64, 1);
    graphs = (num_nodes > 1) ? $urandom_range(2, 1) : 1;
    counts[0] = (graphs == 2) ? $urandom_range(num_nodes - 1, 1) : num_nodes;
    counts[1] = num_nodes - counts[0];
    split = counts[0];
    slots[0] = $urandom_range(31, 1);
    slots[1] = 32 - slots[0];
    for (int graph = 0; graph < graphs; graph++) begin
      int first;
      int target;
      first  = (graph == 0) ? 0 : split;
      target = $urandom_range(max_edges / graphs);
      for (int e = 0; e < target; e++) begin
        add_edge(first + $urandom_range(counts[graph] - 1), first + $urandom_range(counts[graph] - 1
                 ), (graph == 0 ? 0 : slots[0]) + $urandom_range(slots[graph] - 1));
      end
    end
  endfunction

  // Long rounds into MPU 0 followed by one-pair rounds, so that a pair waits for a credit
  // while the walker runs ahead by two rounds
  function automatic void starved_graph();
    clear_graph();
    num_nodes = 64;
    split = 64;
    for (int u = 1; u < 30; u++) add_edge(u, 0, 0);
    for (int slot = 1; slot < 12; slot++) add_edge(30 + slot, 8 * (slot % 8), slot);
    for (int u = 1; u < 20; u++) add_edge(u, 8, 12);
    for (int slot = 13; slot < 20; slot++) add_edge(40 + slot, 8 * (slot % 8), slot);
  endfunction

  function automatic void star_graph();
    clear_graph();
    num_nodes = 64;
    split = 64;
    for (int u = 1; u < 64; u++) add_edge(u, 0, u % 3);
  endfunction

  // Run one pass and compare the messages with the graph's edges
  // Staging slots released by the scatter
  int released;

  always @(posedge clk) begin
    if (rst_n && stage_release) begin
      if (!cfg.staged || released >= upstream_staged()) begin
        $display("ERROR: staging slot released before its chunk was complete");
        errors++;
      end
      released++;
    end
  end

  function automatic int upstream_staged();
    return int'(stage_complete);
  endfunction

  task automatic run_pass(input string label, input route_mode_e mode,
                          input logic [GRAPHS_PER_WAVE-1:0] live, input int chunks);
    int count;
    int upstream;
    bit staged;
    logic [MAX_NODES-1:0] node_live;
    seen.delete();
    for (int node = 0; node < MAX_NODES; node++) begin
      node_live[node] = (node < num_nodes) && live[(node>=split)?1 : 0];
    end
    cfg = '0;
    cfg.mode = mode;
    cfg.num_chunks = (CHUNK_IDX_W + 1)'(chunks);
    cfg.node_live = node_live;
    cfg.graph_live[0] = live[0] && (split > 0);
    cfg.graph_live[1] = live[1] && (num_nodes > split);
    cfg.table_buf = table_buf;
    cfg.slot_buf = slot_buf;
    cfg.gvec_buf = 1'($urandom_range(1));
    cfg.edge_chunk = 6'($urandom_range(9));
    cfg.wpn = 3'($urandom_range(4, (chunks + 1) / 2));
    cfg.src_base = FEAT_ADDR_W'(0);
    cfg.dst_base = FEAT_ADDR_W'(512);
    cfg.need_src = ($urandom_range(3) != 0);
    cfg.need_ssc = ($urandom_range(1) == 0);
    cfg.need_dst = ($urandom_range(1) == 0);
    cfg.need_dsc = ($urandom_range(1) == 0);
    cfg.need_gvec = ($urandom_range(2) == 0);
    if (label.substr(0, 3) == "star" || label.substr(0, 3) == "starv") begin
      cfg.need_src = 1'b1;
      cfg.need_ssc = 1'b1;
    end
    staged   = ($urandom_range(1) == 0);
    upstream = staged ? 0 : MAX_CHUNKS;
    // Half of the upstream passes take their pieces from the staging buffer
    if (staged && mode != MODE_POOL && $urandom_range(1) == 0) begin
      cfg.staged = 1'b1;
      cfg.stage_src = ($urandom_range(2) != 0);
      cfg.stage_dst = !cfg.stage_src || ($urandom_range(1) == 0);
    end
    released = 0;
    $display(
        "pass %s: mode %s, %0d nodes, %0d edges, %0d chunks, live %b, src %0d ssc %0d dst %0d dsc %0d gvec %0d, staged src %0d dst %0d",
        label, mode.name(), num_nodes, edges, chunks, live, cfg.need_src, cfg.need_ssc,
        cfg.need_dst, cfg.need_dsc, cfg.need_gvec, cfg.stage_src, cfg.stage_dst);
    @(negedge clk);
    upstream_chunks = (CHUNK_IDX_W + 1)'(upstream);
    stage_complete = '0;
    consts_ready = 1'b0;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    count = 0;
    while (!done) begin
      if (count == 5) consts_ready = 1'b1;
      if (staged && upstream < chunks && $urandom_range(
              30
          ) == 0 && (!cfg.staged || upstream < released + 2)) begin
        staged_chunk[upstream%2] = upstream;
        upstream++;
        if (cfg.staged) begin
          stage_complete = (CHUNK_IDX_W + 1)'(upstream);
        end else begin
          upstream_chunks = (CHUNK_IDX_W + 1)'(upstream);
        end
      end
      if (const_load_valid && (int'(const_load_chunk) >= upstream || !consts_ready)) begin
        $display("ERROR: chunk %0d started before its GEMM chunk or the constants",
                 const_load_chunk);
        errors++;
      end
      if (++count > TimeoutCycles) begin
        $display("ERROR: pass did not finish");
        errors++;
        break;
      end
      @(negedge clk);
    end
    if (released != (cfg.staged ? chunks : 0)) begin
      $display("ERROR: %0d staging slots released, expected %0d", released,
               cfg.staged ? chunks : 0);
      errors++;
    end
    if (int'(chunks_released) != chunks) begin
      $display("ERROR: %0d chunks released, expected %0d", chunks_released, chunks);
      errors++;
    end

    // Every edge into a live node, once per chunk
    if (mode == MODE_ROUTED) begin
      for (int chunk = 0; chunk < chunks; chunk++) begin
        for (int v = 0; v < MAX_NODES; v++) begin
          int degree;
          degree = 0;
          for (int u = 0; u < MAX_NODES; u++) begin
            if (!codes[u][v][CODE_ENTRY_W-1] || !node_live[v]) continue;
            degree++;
            if ((cfg.need_src || cfg.need_ssc) && !seen.exists(message_key(chunk, u, v))) begin
              $display("ERROR: message %0d>%0d of chunk %0d never sent", u, v, chunk);
              errors++;
            end
          end
          if (!cfg.need_src && !cfg.need_ssc && degree != 0 && (!seen.exists(
                  $sformatf("%0d:?>%0d", chunk, v)
              ) || seen[$sformatf(
                  "%0d:?>%0d", chunk, v
              )] != degree)) begin
            $display("ERROR: node %0d chunk %0d received the wrong number of messages", v, chunk);
            errors++;
          end
        end
      end
    end else if (seen.size() != 0) begin
      $display("ERROR: %0d messages in a pass without routing", seen.size());
      errors++;
    end
    $display("  %0d cycles, %0d messages", count, seen.size());
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_scatter: seed %0d", seed);
    start = 1'b0;
    cfg = '0;
    consts_ready = 1'b0;
    upstream_chunks = '0;
    stage_complete = '0;
    ready_percent = 100;
    extra_percent = 0;
    busy_percent = 0;
    table_buf = 1'b0;
    slot_buf = 1'b0;
    foreach (speed[unit]) speed[unit] = 100;
    clear_graph();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // The star: every message goes to MPU 0, which is slow
    star_graph();
    speed[0] = 30;
    run_pass("star", MODE_ROUTED, 2'b01, 3);
    speed[0] = 100;
    starved_graph();
    speed[0] = 3;
    run_pass("starved", MODE_ROUTED, 2'b01, 4);
    speed[0] = 100;
    star_graph();
    ready_percent = 60;
    busy_percent  = 20;
    run_pass("star, stalls", MODE_ROUTED, 2'b01, 8);

    // Random graphs, random MPU speeds and memory stalls
    for (int index = 0; index < 90; index++) begin
      table_buf = 1'($urandom_range(1));
      slot_buf  = 1'($urandom_range(1));
      foreach (speed[unit]) speed[unit] = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 5);
      ready_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 30);
      extra_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(100);
      busy_percent  = $urandom_range(30);
      random_graph((index % 5 == 4) ? 1100 : 200);
      run_pass($sformatf("random %0d", index),
               (index % 7 == 3) ? MODE_BYPASS : ((index % 7 == 5) ? MODE_POOL : MODE_ROUTED),
               ($urandom_range(4) == 0) ? 2'($urandom_range(3)) : 2'b11, $urandom_range(8, 1));
      if (errors > 20) break;
    end

    errors += u_piece_model.errors + u_dst_model.errors + u_gvec_model.errors +
        u_stage_src_model.errors + u_stage_dst_model.errors;
    $display("tb_scatter: %0d multicasts, %0d messages checked", multicasts_seen, messages_seen);
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_scatter failed");
    end
    $finish;
  end

endmodule

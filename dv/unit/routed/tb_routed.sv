// Routed block testbench

module tb_routed;
  import pgn_pkg::*;
  import tb_routed_model_pkg::*;

  localparam int Waves = 14;
  localparam int Latency = FBUF_LATENCY;
  localparam int GvecWords = 16;
  localparam int TimeoutCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = !clk;

  // Design under test
  pgn_pass_if ctrl ();
  pgn_route_if route ();
  pgn_fbuf_if piece_rd ();
  pgn_fbuf_if dst_rd ();
  pgn_stage_if stage ();
  pgn_fbuf_if out_wr ();
  pgn_fbuf_if gvec_rd ();
  pgn_fbuf_if gvec_wr ();
  pgn_wtile_if wconst ();

  pgn_routed dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl(ctrl),
      .route(route),
      .piece_rd(piece_rd),
      .dst_rd(dst_rd),
      .stage(stage),
      .out_wr(out_wr),
      .gvec_rd(gvec_rd),
      .gvec_wr(gvec_wr),
      .wconst(wconst)
  );

  // Behavioural state
  logic [WORD_W-1:0] fmem[FEAT_WORDS];
  logic [WORD_W-1:0] gmem[GvecWords];
  logic [CODE_ENTRY_W-1:0] codes[2][MAX_NODES][MAX_NODES];
  logic [MAX_SLOTS-1:0] present[2];
  logic [MAX_NODES-1:0] sources[2][MAX_SLOTS];
  logic [CHUNK_W-1:0] slot_store[2][MAX_SLOTS][SLOT_PIECE_CHUNKS];
  scalars_t scalar_model[2][MAX_NODES][MAX_CHUNKS];

  // Wave under test
  int num_nodes;
  int split;
  int num_edges;
  int edge_src[$];
  int edge_dst[$];
  int edge_slot[$];
  int degree[MAX_NODES];
  logic [GRAPHS_PER_WAVE-1:0] live;
  bit table_buf;

  // Checking
  logic [CHUNK_W-1:0] expected_out[string];
  int expected_out_chunk[string];
  int last_written = 0;
  logic [CHUNK_W-1:0] expected_gvec[string];
  int errors = 0;
  int writes_checked = 0;
  int ready_percent;
  int init_percent;
  bit model_overflow[GRAPHS_PER_WAVE];
  int pass_count = 0;
  int last_pass_cycles;
  bit last_pass_staged;
  int in_place_passes = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic string key(input int addr, input int half);
    return $sformatf("%0d.%0d", addr, half);
  endfunction

  function automatic logic [CHUNK_W-1:0] word_chunk(input logic [WORD_W-1:0] word, input int half);
    return half ? word[WORD_W-1:CHUNK_W] : word[CHUNK_W-1:0];
  endfunction

  function automatic logic [CHUNK_W-1:0] random_chunk(input int kind);
    lanes_t value;
    case (kind % 3)
      0: random_lanes(value, -400, 400);
      1: random_lanes(value, -32768, 32767);
      default: random_lanes(value, -4000, 4000);
    endcase
    return pack_lanes(value);
  endfunction

  // Constant tile contents, a fixed function of the tile number
  function automatic logic [NUM_TREES-1:0][WORD_W-1:0] tile_data(input int tile);
    logic [NUM_TREES-1:0][WORD_W-1:0] data;
    for (int word = 0; word < NUM_TREES; word++) begin
      for (int lane = 0; lane < WORD_FEATURES; lane++) begin
        data[word][DATA_W*lane+:DATA_W] = 16'((tile * 7919 + word * 131 + lane * 17) % 5001) -
            16'd2500;
      end
    end
    return data;
  endfunction

  // Feature memory read ports with random stalls and latencies
  int extra_percent;

  tb_fbuf_read_model u_piece_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(fmem[piece_rd.req_addr]),
      .port(piece_rd)
  );

  tb_fbuf_read_model u_dst_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(fmem[dst_rd.req_addr]),
      .port(dst_rd)
  );

  tb_fbuf_read_model u_gvec_model (
      .clk(clk),
      .rst_n(rst_n),
      .ready_percent(ready_percent),
      .extra_percent(extra_percent),
      .lookup(gmem[gvec_rd.req_addr[3:0]]),
      .port(gvec_rd)
  );

  always @(negedge clk) begin
    out_wr.req_ready  <= rst_n && ($urandom_range(99) < ready_percent);
    gvec_wr.req_ready <= rst_n && ($urandom_range(99) < ready_percent);
  end

  assign out_wr.rsp_valid  = 1'b0;
  assign out_wr.rsp_data   = '0;
  assign gvec_wr.rsp_valid = 1'b0;
  assign gvec_wr.rsp_data  = '0;

  // Check every write against the model, then apply it
  task automatic check_write(input string port, input logic [FEAT_ADDR_W-1:0] addr,
                             input logic [1:0] half, input logic [WORD_W-1:0] wdata,
                             input bit graph_store);
    string name;
    int index;
    logic [CHUNK_W-1:0] chunk;
    if (half != 2'b01 && half != 2'b10) begin
      $display("ERROR: %s write to %0d with halves %b", port, addr, half);
      errors++;
      return;
    end
    index = (half == 2'b10) ? 1 : 0;
    chunk = word_chunk(wdata, index);
    name  = key(int'(addr), index);
    writes_checked++;
    if (graph_store ? !expected_gvec.exists(name) : !expected_out.exists(name)) begin
      $display("ERROR: %s unexpected write to word %0d half %0d", port, addr, index);
      errors++;
      return;
    end
    if (chunk !== (graph_store ? expected_gvec[name] : expected_out[name])) begin
      $display("ERROR: %s word %0d half %0d: %h, expected %h", port, addr, index, chunk,
               graph_store ? expected_gvec[name] : expected_out[name]);
      errors++;
    end
    if (graph_store) begin
      expected_gvec.delete(name);
      gmem[addr[3:0]][CHUNK_W*index+:CHUNK_W] = chunk;
    end else begin
      expected_out.delete(name);
      fmem[addr][CHUNK_W*index+:CHUNK_W] = chunk;
    end
  endtask

  // A chunk counts as written only once every result of it and of the chunks before it
  // has been taken
  always @(posedge clk) begin
    if (!rst_n || ctrl.start) begin
      last_written = 0;
    end else if (int'(ctrl.chunks_written) != last_written) begin
      if (int'(ctrl.chunks_written) < last_written) begin
        $display("ERROR: chunks_written fell from %0d to %0d", last_written, ctrl.chunks_written);
        errors++;
      end
      foreach (expected_out[name]) begin
        if (expected_out_chunk[name] < int'(ctrl.chunks_written)) begin
          $display("ERROR: chunks_written %0d while result %s of chunk %0d is pending",
                   ctrl.chunks_written, name, expected_out_chunk[name]);
          errors++;
        end
      end
      last_written = int'(ctrl.chunks_written);
    end
  end

  always @(posedge clk) begin
    if (rst_n && out_wr.req_valid && out_wr.req_ready) begin
      if (!out_wr.req_write) begin
        $display("ERROR: read on the result port");
        errors++;
      end else begin
        check_write("out_wr", out_wr.req_addr, out_wr.req_half, out_wr.req_wdata, 0);
      end
    end
    if (rst_n && gvec_wr.req_valid && gvec_wr.req_ready) begin
      check_write("gvec_wr", gvec_wr.req_addr, gvec_wr.req_half, gvec_wr.req_wdata, 1);
    end
  end

  // The memories expect a waiting request to hold still
  logic out_wr_waiting = 1'b0;
  logic [FEAT_ADDR_W+1:0] out_wr_held;

  always @(posedge clk) begin
    if (rst_n && out_wr_waiting &&
        (!out_wr.req_valid || {out_wr.req_addr, out_wr.req_half} != out_wr_held)) begin
      $display("ERROR: out_wr request changed while waiting");
      errors++;
    end
    out_wr_waiting <= rst_n && out_wr.req_valid && !out_wr.req_ready;
    out_wr_held <= {out_wr.req_addr, out_wr.req_half};
  end
  logic gvec_wr_waiting = 1'b0;
  logic [FEAT_ADDR_W+1:0] gvec_wr_held;

  always @(posedge clk) begin
    if (rst_n && gvec_wr_waiting &&
        (!gvec_wr.req_valid || {gvec_wr.req_addr, gvec_wr.req_half} != gvec_wr_held)) begin
      $display("ERROR: gvec_wr request changed while waiting");
      errors++;
    end
    gvec_wr_waiting <= rst_n && gvec_wr.req_valid && !gvec_wr.req_ready;
    gvec_wr_held <= {gvec_wr.req_addr, gvec_wr.req_half};
  end

  // Routing tables, answering two cycles after a request
  logic [1:0] row_valid_pipe;
  logic [MAX_NODES-1:0][CODE_ENTRY_W-1:0] row_pipe[2];
  logic [1:0] piece_valid_pipe;
  logic [CHUNK_W-1:0] piece_pipe[2];

  always @(posedge clk) begin
    logic [MAX_NODES-1:0][CODE_ENTRY_W-1:0] row;
    for (int node = 0; node < MAX_NODES; node++) begin
      row[node] = codes[route.row_req_buf][route.row_req_node][node];
    end
    row_valid_pipe <= {row_valid_pipe[0], route.row_req_valid};
    row_pipe[0] <= row;
    row_pipe[1] <= row_pipe[0];
    piece_valid_pipe <= {piece_valid_pipe[0], route.piece_req_valid};
    piece_pipe[0] <= slot_store[route.piece_req_buf][route.piece_req_slot][route.piece_req_chunk];
    piece_pipe[1] <= piece_pipe[0];
  end

  assign route.row_rsp_valid   = row_valid_pipe[1];
  assign route.row_rsp_codes   = row_pipe[1];
  assign route.piece_rsp_valid = piece_valid_pipe[1];
  assign route.piece_rsp_data  = piece_pipe[1];

  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      route.slot_present[buffer] = present[buffer];
      for (int slot = 0; slot < MAX_SLOTS; slot++) begin
        route.slot_sources[buffer][slot] = sources[buffer][slot];
      end
    end
  end

  // Scalar initialisation, and stray writes into the idle buffer during passes
  bit init_busy = 0;

  always @(negedge clk) begin
    if (!init_busy) begin
      route.scalar_init_valid <= 1'b0;
      if (rst_n && ($urandom_range(99) < init_percent)) begin
        route.scalar_init_valid <= 1'b1;
        route.scalar_init_buf   <= !table_buf;
        route.scalar_init_node  <= NODE_W'($urandom_range(63));
        route.scalar_init_word  <= {$urandom(), $urandom()};
      end
    end
  end

  task automatic init_scalars(input bit buffer);
    scalars_t word;
    longint   d;
    init_busy = 1;
    @(negedge clk);
    for (int node = 0; node < MAX_NODES; node++) begin
      d = degree[node];
      word[0] = shortint'($rtoi($floor(16384.0 / $sqrt((d < 1) ? 1.0 : real'(d)) + 0.5)));
      word[1] = inverse(int'(d));
      word[2] = shortint'($rtoi($floor(2048.0 * $ln(real'(d) + 1.0) + 0.5)));
      word[3] = shortint'(d);
      for (int chunk = 0; chunk < MAX_CHUNKS; chunk++) scalar_model[buffer][node][chunk] = word;
      route.scalar_init_valid = 1'b1;
      route.scalar_init_buf   = buffer;
      route.scalar_init_node  = NODE_W'(node);
      route.scalar_init_word  = pack_scalars(word);
      @(negedge clk);
    end
    route.scalar_init_valid = 1'b0;
    init_busy = 0;
  endtask

  // Constant tiles with a random latency
  always @(negedge clk) begin
    wconst.req_ready <= rst_n && ($urandom_range(3) != 0);
  end

  initial begin
    wconst.rsp_valid = 1'b0;
    forever begin
      @(posedge clk);
      if (rst_n && wconst.req_valid && wconst.req_ready) begin
        int tile;
        tile = int'(wconst.req_tile);
        repeat ($urandom_range(12, 1)) @(negedge clk);
        wconst.rsp_valid = 1'b1;
        wconst.rsp_tile  = TILE_W'(tile);
        wconst.rsp_data  = tile_data(tile);
        @(negedge clk);
        wconst.rsp_valid = 1'b0;
      end
    end
  end

  // Build a wave of one or two graphs in table buffer 'buffer'
  function automatic void clear_tables(input bit buffer);
    present[buffer] = '0;
    for (int slot = 0; slot < MAX_SLOTS; slot++) sources[buffer][slot] = '0;
    for (int u = 0; u < MAX_NODES; u++) begin
      for (int v = 0; v < MAX_NODES; v++) codes[buffer][u][v] = '0;
    end
    edge_src.delete();
    edge_dst.delete();
    edge_slot.delete();
    foreach (degree[node]) degree[node] = 0;
  endfunction

  function automatic void add_edge(input bit buffer, input int u, input int v, input int slot);
    if (codes[buffer][u][v][CODE_ENTRY_W-1]) return;
    codes[buffer][u][v] = {1'b1, SLOT_W'(slot)};
    present[buffer][slot] = 1'b1;
    sources[buffer][slot][u] = 1'b1;
    edge_src.push_back(u);
    edge_dst.push_back(v);
    edge_slot.push_back(slot);
    degree[v]++;
  endfunction

  function automatic void fill_slot_store(input bit buffer);
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      for (int chunk = 0; chunk < SLOT_PIECE_CHUNKS; chunk++) begin
        slot_store[buffer][slot][chunk] = random_chunk(slot + chunk);
      end
    end
  endfunction

  // Random graphs: one or two, with their own slot ranges
  function automatic void random_wave(input bit buffer, input int max_nodes, input int max_edges);
    int counts[2];
    int slots[2];
    int base[2];
    int graphs;
    int first;
    int target;
    clear_tables(buffer);
    graphs = $urandom_range(1, 2);
    num_nodes = $urandom_range(max_nodes, 1);
    if (num_nodes < 2) graphs = 1;
    counts[0] = (graphs == 2) ? $urandom_range(num_nodes - 1, 1) : num_nodes;
    counts[1] = num_nodes - counts[0];
    split = counts[0];
    slots[0] = $urandom_range(32, 1);
    slots[1] = (graphs == 2) ? $urandom_range(32 - slots[0], 0) : 0;
    if (graphs == 2 && slots[1] == 0) begin
      slots[0] = slots[0] - (slots[0] > 1 ? 1 : 0);
      slots[1] = 1;
    end
    base[0] = 0;
    base[1] = slots[0];
    for (int graph = 0; graph < graphs; graph++) begin
      first  = graph == 0 ? 0 : split;
      target = $urandom_range(max_edges / graphs);
      if ($urandom_range(4) == 0) target = $urandom_range(counts[graph] * 3);
      for (int e = 0; e < target; e++) begin
        int u;
        int v;
        u = first + $urandom_range(counts[graph] - 1);
        v = first + $urandom_range(counts[graph] - 1);
        add_edge(buffer, u, v, base[graph] + $urandom_range(slots[graph] - 1));
      end
    end
    num_edges = edge_src.size();
    live = (graphs == 2) ? 2'b11 : 2'b01;
    if ($urandom_range(5) == 0) live = 2'($urandom_range(3));
    if (graphs == 1) live[1] = 1'b0;
  endfunction

  // One node receives every edge from 63 sources in 3 slots
  function automatic void star_wave(input bit buffer);
    clear_tables(buffer);
    num_nodes = 64;
    split = 64;
    for (int u = 1; u < 64; u++) add_edge(buffer, u, 0, u % 3);
    num_edges = edge_src.size();
    live = 2'b01;
  endfunction

  // A molecule-like graph of 40 atoms: chains and rings, bonds of 3 kinds both ways
  function automatic void molecule_wave(input bit buffer);
    int kind;
    clear_tables(buffer);
    num_nodes = 40;
    split = 40;
    for (int atom = 1; atom < 40; atom++) begin
      int other;
      other = (atom % 6 == 0) ? atom - 5 : atom - 1;
      kind  = (atom % 7 == 0) ? 1 : ((atom % 5 == 0) ? 2 : 0);
      add_edge(buffer, atom, other, kind);
      add_edge(buffer, other, atom, kind);
    end
    for (int atom = 3; atom < 40; atom += 9) begin
      add_edge(buffer, atom, atom - 3, 2);
      add_edge(buffer, atom - 3, atom, 2);
    end
    num_edges = edge_src.size();
    live = 2'b01;
  endfunction

  // Pass description
  typedef struct {
    pass_t pass;
    logic [FEAT_ADDR_W-1:0] src_base;
    logic [FEAT_ADDR_W-1:0] dst_base;
    logic [FEAT_ADDR_W-1:0] out_base;
    logic [2:0] wpn;
    bit slot_buf;
    bit gvec_buf;
    logic [TILE_W-1:0] image_tile;
    int stage_mode;
  } pass_plan_t;

  function automatic op_t make_op(input opcode_e opcode, input int dst, input operand_e a,
                                  input operand_e b, input int imm);
    op_t op;
    op.opcode = opcode;
    op.dst = 2'(dst);
    op.src_a = a;
    op.src_b = b;
    op.imm = 6'(imm);
    return op;
  endfunction

  function automatic op_t random_op();
    op_t op;
    op.opcode = opcode_e'($urandom_range(15));
    op.dst = 2'($urandom_range(3));
    op.src_a = operand_e'($urandom_range(15));
    op.src_b = operand_e'($urandom_range(15));
    op.imm = 6'($urandom_range(63));
    if ((op.opcode == OP_MUL || op.opcode == OP_LRELU || op.opcode == OP_SHR) && $urandom_range(
            2
        ) != 0) begin
      op.imm = 6'($urandom_range(16));
    end
    if (op.opcode == OP_SHL && $urandom_range(2) != 0) op.imm = 6'($urandom_range(4));
    return op;
  endfunction

  // Ops on scalars and temporaries, so that table ops often see lane-uniform operands
  function automatic op_t uniform_op();
    op_t op;
    operand_e picks[6];
    picks = '{OPD_T0, OPD_T1, OPD_SSC, OPD_DSC, OPD_SRC, OPD_DST};
    op = random_op();
    op.src_a = picks[$urandom_range(5)];
    op.src_b = picks[$urandom_range(5)];
    if ($urandom_range(2) == 0) op.opcode = opcode_e'($urandom_range(14, 11));
    if ($urandom_range(5) == 0) op.opcode = OP_BCAST;
    op.dst = 2'($urandom_range(1));
    return op;
  endfunction

  // Regions of 64 nodes of wpn words, chosen so that the result region differs
  function automatic void random_regions(inout pass_plan_t plan);
    int size;
    int regions[$];
    plan.wpn = 3'($urandom_range(4, 1));
    size = 64 * int'(plan.wpn);
    for (int region = 0; region + size <= FEAT_WORDS; region += size) regions.push_back(region);
    regions.shuffle();
    plan.src_base = FEAT_ADDR_W'(regions[0]);
    plan.dst_base = FEAT_ADDR_W'(($urandom_range(2) == 0) ? regions[0] : regions[1]);
    plan.out_base = FEAT_ADDR_W'(regions[2]);
    plan.pass.out_width = 8'($urandom_range(32 * int'(plan.wpn), 1));
  endfunction

  function automatic void random_plan(output pass_plan_t plan, input int style);
    plan.pass = '0;
    plan.stage_mode = StageRandom;
    random_regions(plan);
    plan.slot_buf = table_buf;
    plan.gvec_buf = 1'($urandom_range(1));
    plan.image_tile = TILE_W'($urandom_range(1023));
    plan.pass.const_tile = ($urandom_range(3) == 0) ? NO_CONST_TILE : TILE_W'($urandom_range(1022));
    plan.pass.edge_chunk = 6'($urandom_range(9));
    plan.pass.aggregator = agg_e'($urandom_range(4));
    plan.pass.agg_shift = 6'($urandom_range(20));
    plan.pass.gemm_en = 1'($urandom_range(1));
    case (style)
      // Random sequences, routed
      0: begin
        plan.pass.route_en = 1'b1;
        plan.pass.msg_len  = 4'($urandom_range(MSG_OPS));
        plan.pass.upd_len  = 4'($urandom_range(UPD_OPS));
        for (int index = 0; index < MSG_OPS; index++) plan.pass.msg_ops[index] = random_op();
        for (int index = 0; index < UPD_OPS; index++) plan.pass.upd_ops[index] = random_op();
        // End most update sequences on the aggregate, so that the messages reach the result
        if (plan.pass.upd_len != 0 && $urandom_range(3) != 0) begin
          plan.pass.upd_ops[plan.pass.upd_len-1] = make_op(OP_ADD, 0, OPD_AGG, OPD_T0, 0);
        end
        if (plan.pass.msg_len != 0 && $urandom_range(1) == 0) begin
          plan.pass.msg_ops[plan.pass.msg_len-1].dst = 2'd0;
        end
      end
      // GCN: ReLU(src + edge) / sqrt(d_u d_v), summed, plus the root term over d_v
      1: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_SUM;
        plan.pass.msg_len = 4'd4;
        plan.pass.msg_ops[0] = make_op(OP_ADD, 0, OPD_SRC, OPD_EDGE, 0);
        plan.pass.msg_ops[1] = make_op(OP_RELU, 0, OPD_T0, OPD_ZERO, 0);
        plan.pass.msg_ops[2] = make_op(OP_MUL, 0, OPD_T0, OPD_SSC, 12);
        plan.pass.msg_ops[3] = make_op(OP_MUL, 0, OPD_T0, OPD_DSC, 16);
        plan.pass.upd_len = 4'd4;
        plan.pass.upd_ops[0] = make_op(OP_ADD, 1, OPD_DST, OPD_C0, 0);
        plan.pass.upd_ops[1] = make_op(OP_RELU, 1, OPD_T1, OPD_ZERO, 0);
        plan.pass.upd_ops[2] = make_op(OP_MUL, 1, OPD_T1, OPD_DSC, 13);
        plan.pass.upd_ops[3] = make_op(OP_ADD, 0, OPD_AGG, OPD_T1, 0);
      end
      // GAT, maximum pass: score, then the maximum kept in scalar 2
      2: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_MAX;
        plan.pass.msg_len = 4'd3;
        plan.pass.msg_ops[0] = make_op(OP_ADD, 1, OPD_SSC, OPD_ZERO, 0);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T1, OPD_DSC, 1);
        plan.pass.msg_ops[2] = make_op(OP_LRELU, 0, OPD_T0, OPD_C0, 10);
        plan.pass.upd_len = 4'd1;
        plan.pass.upd_ops[0] = make_op(OP_SCW, 0, OPD_AGG, OPD_ZERO, 2);
      end
      // GAT, exponential sum: exp(score - max), summed, reciprocal kept in scalar 3
      3: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_SUM;
        plan.pass.msg_len = 4'd6;
        plan.pass.msg_ops[0] = make_op(OP_ADD, 1, OPD_SSC, OPD_ZERO, 0);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T1, OPD_DSC, 1);
        plan.pass.msg_ops[2] = make_op(OP_LRELU, 0, OPD_T0, OPD_C0, 10);
        plan.pass.msg_ops[3] = make_op(OP_SUB, 0, OPD_T0, OPD_DSC, 2);
        plan.pass.msg_ops[4] = make_op(OP_SHR, 0, OPD_T0, OPD_ZERO, 2);
        plan.pass.msg_ops[5] = make_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
        plan.pass.upd_len = 4'd4;
        plan.pass.upd_ops[0] = make_op(OP_BCAST, 1, OPD_AGG, OPD_ZERO, 0);
        plan.pass.upd_ops[1] = make_op(OP_SHR, 1, OPD_T1, OPD_ZERO, 6);
        plan.pass.upd_ops[2] = make_op(OP_RECIP, 0, OPD_T1, OPD_ZERO, 0);
        plan.pass.upd_ops[3] = make_op(OP_SCW, 0, OPD_T0, OPD_ZERO, 3);
      end
      // GAT, weighted messages: exp(score - max) x 1/sum x source
      4: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_SUM;
        plan.pass.msg_len = 4'd8;
        plan.pass.msg_ops[0] = make_op(OP_ADD, 1, OPD_SSC, OPD_ZERO, 0);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T1, OPD_DSC, 1);
        plan.pass.msg_ops[2] = make_op(OP_LRELU, 0, OPD_T0, OPD_C0, 10);
        plan.pass.msg_ops[3] = make_op(OP_SUB, 0, OPD_T0, OPD_DSC, 2);
        plan.pass.msg_ops[4] = make_op(OP_SHR, 0, OPD_T0, OPD_ZERO, 2);
        plan.pass.msg_ops[5] = make_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
        plan.pass.msg_ops[6] = make_op(OP_MUL, 0, OPD_T0, OPD_DSC, 15);
        plan.pass.msg_ops[7] = make_op(OP_MUL, 0, OPD_T0, OPD_SRC, 14);
        plan.pass.upd_len = 4'd1;
        plan.pass.upd_ops[0] = make_op(OP_RELU, 0, OPD_AGG, OPD_ZERO, 0);
      end
      // Bypass with random update sequences
      5: begin
        plan.pass.route_en = 1'b0;
        plan.pass.upd_len  = 4'($urandom_range(UPD_OPS));
        for (int index = 0; index < UPD_OPS; index++) plan.pass.upd_ops[index] = random_op();
      end
      // Pooling update on the graph vector store
      6: begin
        plan.pass.route_en = 1'b0;
        plan.pass.gemm_en = 1'b1;
        plan.pass.pool = pool_e'($urandom_range(2, 1));
        plan.pass.upd_len = 4'($urandom_range(UPD_OPS));
        for (int index = 0; index < UPD_OPS; index++) plan.pass.upd_ops[index] = random_op();
        plan.pass.out_width = 8'($urandom_range(128, 1));
      end
      // Table ops on lane-uniform and mixed operands
      8: begin
        plan.pass.route_en = 1'($urandom_range(3) != 0);
        plan.pass.msg_len  = 4'($urandom_range(MSG_OPS, 2));
        plan.pass.upd_len  = 4'($urandom_range(UPD_OPS, 1));
        for (int index = 0; index < MSG_OPS; index++) plan.pass.msg_ops[index] = uniform_op();
        for (int index = 0; index < UPD_OPS; index++) plan.pass.upd_ops[index] = uniform_op();
      end
      // Full sequences with table ops on 16-lane operands in several positions
      9: begin
        operand_e lanes [5];
        opcode_e  tables[4];
        lanes = '{OPD_T0, OPD_T1, OPD_SRC, OPD_DST, OPD_EDGE};
        tables = '{OP_EXP, OP_LOG, OP_SQRT, OP_RECIP};
        plan.pass.route_en = 1'b1;
        plan.pass.msg_len = 4'(MSG_OPS);
        plan.pass.upd_len = 4'(UPD_OPS);
        for (int index = 0; index < MSG_OPS; index++) plan.pass.msg_ops[index] = random_op();
        for (int index = 0; index < UPD_OPS; index++) plan.pass.upd_ops[index] = random_op();
        for (int index = 0; index < UPD_OPS; index++) begin
          if ($urandom_range(2) == 0) begin
            if (index < MSG_OPS) begin
              plan.pass.msg_ops[index] = make_op(
                  tables[$urandom_range(
                      3
                  )],
                  $urandom_range(
                      3
                  ),
                  lanes[$urandom_range(
                      4
                  )],
                  OPD_ZERO,
                  0
              );
            end
            plan.pass.upd_ops[index] = make_op(tables[$urandom_range(3)], $urandom_range(3),
                                               lanes[$urandom_range(3)], OPD_ZERO, 0);
          end
        end
        plan.pass.msg_ops[0] = make_op(OP_EXP, 0, OPD_SRC, OPD_ZERO, 0);
        plan.pass.msg_ops[MSG_OPS-1].dst = 2'd0;
        plan.pass.upd_ops[UPD_OPS-1] = make_op(OP_ADD, 0, OPD_AGG, OPD_T0, 0);
      end
      // GAT, mean pass: exp(score - max) averaged, 1 / sum kept in scalar 2. Style 10 takes
      // the leaky ReLU's slope from a scalar word, which makes the exponential's operand
      // lane-uniform, and style 11 from constant vector 0, which is not.
      10, 11: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_MEAN;
        plan.pass.msg_len = 4'd5;
        plan.pass.msg_ops[0] = make_op(OP_BCAST, 0, OPD_DST, OPD_ZERO, 1);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_SSC, 0);
        plan.pass.msg_ops[2] = make_op(OP_LRELU, 0, OPD_T0, (style == 10) ? OPD_DSC : OPD_C0, 14);
        plan.pass.msg_ops[3] = make_op(OP_SUB, 0, OPD_T0, OPD_DSC, 3);
        plan.pass.msg_ops[4] = make_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
        plan.pass.upd_len = 4'd5;
        plan.pass.upd_ops[0] = make_op(OP_MAX, 1, OPD_AGG, OPD_DSC, 1);
        plan.pass.upd_ops[1] = make_op(OP_RECIP, 1, OPD_T1, OPD_ZERO, 0);
        plan.pass.upd_ops[2] = make_op(OP_ADD, 2, OPD_DSC, OPD_ZERO, 1);
        plan.pass.upd_ops[3] = make_op(OP_MUL, 1, OPD_T1, OPD_T2, 8);
        plan.pass.upd_ops[4] = make_op(OP_SCW, 0, OPD_T1, OPD_ZERO, 2);
      end
      // GAT, weighted messages: exp(score - max) x 1/sum x source, slope as in styles 10
      // and 11
      12, 13: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = AGG_SUM;
        plan.pass.msg_len = 4'd7;
        plan.pass.msg_ops[0] = make_op(OP_BCAST, 0, OPD_DST, OPD_ZERO, 1);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_SSC, 0);
        plan.pass.msg_ops[2] = make_op(OP_LRELU, 0, OPD_T0, (style == 12) ? OPD_DSC : OPD_C0, 14);
        plan.pass.msg_ops[3] = make_op(OP_SUB, 0, OPD_T0, OPD_DSC, 3);
        plan.pass.msg_ops[4] = make_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
        plan.pass.msg_ops[5] = make_op(OP_MUL, 0, OPD_T0, OPD_DSC, 14);
        plan.pass.msg_ops[6] = make_op(OP_MUL, 0, OPD_SRC, OPD_T0, 14);
        plan.pass.upd_len = 4'd1;
        plan.pass.upd_ops[0] = make_op(OP_RELU, 0, OPD_AGG, OPD_ZERO, 0);
      end
      // GAT as its program writes the two passes, with the slope broadcast from lane 0 of
      // constant vector 0
      14, 15: begin
        plan.pass.route_en = 1'b1;
        plan.pass.msg_ops[0] = make_op(OP_BCAST, 0, OPD_DST, OPD_ZERO, 1);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_SSC, 0);
        plan.pass.msg_ops[2] = make_op(OP_BCAST, 1, OPD_C0, OPD_ZERO, 0);
        plan.pass.msg_ops[3] = make_op(OP_LRELU, 0, OPD_T0, OPD_T1, 14);
        plan.pass.msg_ops[4] = make_op(OP_SUB, 0, OPD_T0, OPD_DSC, 3);
        plan.pass.msg_ops[5] = make_op(OP_EXP, 0, OPD_T0, OPD_ZERO, 0);
        if (style == 14) begin
          plan.pass.aggregator = AGG_MEAN;
          plan.pass.msg_len = 4'd6;
          plan.pass.upd_len = 4'd5;
          plan.pass.upd_ops[0] = make_op(OP_MAX, 1, OPD_AGG, OPD_DSC, 1);
          plan.pass.upd_ops[1] = make_op(OP_RECIP, 1, OPD_T1, OPD_ZERO, 0);
          plan.pass.upd_ops[2] = make_op(OP_ADD, 2, OPD_DSC, OPD_ZERO, 1);
          plan.pass.upd_ops[3] = make_op(OP_MUL, 1, OPD_T1, OPD_T2, 8);
          plan.pass.upd_ops[4] = make_op(OP_SCW, 0, OPD_T1, OPD_ZERO, 2);
        end else begin
          plan.pass.aggregator = AGG_SUM;
          plan.pass.msg_len = 4'd8;
          plan.pass.msg_ops[6] = make_op(OP_MUL, 0, OPD_T0, OPD_DSC, 14);
          plan.pass.msg_ops[7] = make_op(OP_MUL, 0, OPD_SRC, OPD_T0, 14);
          plan.pass.upd_len = 4'd1;
          plan.pass.upd_ops[0] = make_op(OP_RELU, 0, OPD_AGG, OPD_ZERO, 0);
        end
      end
      // PNA-like: mean, standard deviation, minimum and maximum, scaled by log degree
      default: begin
        plan.pass.route_en = 1'b1;
        plan.pass.aggregator = agg_e'($urandom_range(4, 1));
        plan.pass.msg_len = 4'd2;
        plan.pass.msg_ops[0] = make_op(OP_ADD, 0, OPD_SRC, OPD_DST, 0);
        plan.pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_EDGE, 0);
        plan.pass.upd_len = 4'd2;
        plan.pass.upd_ops[0] = make_op(OP_MUL, 1, OPD_AGG, OPD_DSC, 10);
        plan.pass.upd_ops[1] = make_op(OP_MUL, 0, OPD_T1, OPD_C1, 11);
      end
    endcase
  endfunction

  // Expected results of a pass, from the specification
  function automatic void model_pass(input pass_plan_t plan);
    int chunks;
    bit routed;
    bit pooling;
    int msg_len;
    int upd_len;
    op_t msg_ops[$];
    op_t upd_ops[$];
    lanes_t consts[MAX_CHUNKS][CONST_VECTORS];
    logic [NUM_TREES-1:0][WORD_W-1:0] tile;
    bit node_live[MAX_NODES];
    expected_out.delete();
    expected_gvec.delete();
    foreach (model_overflow[graph]) model_overflow[graph] = 0;
    if (!plan.pass.route_en && plan.pass.upd_len == 0) return;
    chunks  = (int'(plan.pass.out_width) + 15) / 16;
    routed  = plan.pass.route_en;
    pooling = !routed && (plan.pass.pool != POOL_NONE);
    msg_len = (plan.pass.msg_len > MSG_OPS) ? MSG_OPS : plan.pass.msg_len;
    upd_len = (plan.pass.upd_len > UPD_OPS) ? UPD_OPS : plan.pass.upd_len;
    for (int index = 0; index < MSG_OPS; index++) msg_ops.push_back(plan.pass.msg_ops[index]);
    for (int index = 0; index < UPD_OPS; index++) upd_ops.push_back(plan.pass.upd_ops[index]);
    tile = tile_data(int'(TILE_W'(plan.image_tile + plan.pass.const_tile)));
    for (int chunk = 0; chunk < MAX_CHUNKS; chunk++) begin
      for (int vector = 0; vector < CONST_VECTORS; vector++) begin
        if (plan.pass.const_tile == NO_CONST_TILE) begin
          lanes_zero(consts[chunk][vector]);
        end else begin
          unpack_lanes(word_chunk(tile[4*vector+chunk/2], chunk % 2), consts[chunk][vector]);
        end
      end
    end
    for (int node = 0; node < MAX_NODES; node++) begin
      node_live[node] = (node < num_nodes) && live[(node>=split)?1 : 0];
    end

    for (int chunk = 0; chunk < chunks; chunk++) begin
      lanes_t messages[MAX_NODES][$];
      lanes_t gvec[GRAPHS_PER_WAVE];
      for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
        unpack_lanes(word_chunk(gmem[{plan.gvec_buf, graph[0], 2'(chunk/2)}], chunk % 2),
                     gvec[graph]);
      end

      // Messages of every edge into a live node
      if (routed) begin
        foreach (edge_src[e]) begin
          operands_t operands;
          sequence_result_t result;
          int u;
          int v;
          int graph;
          u = edge_src[e];
          v = edge_dst[e];
          if (!node_live[v]) continue;
          graph = (v >= split) ? 1 : 0;
          unpack_lanes(word_chunk(fmem[int'(plan.src_base)+u*int'(plan.wpn)+chunk/2], chunk % 2),
                       operands.src);
          unpack_lanes(word_chunk(fmem[int'(plan.dst_base)+v*int'(plan.wpn)+chunk/2], chunk % 2),
                       operands.dst);
          if (int'(plan.pass.edge_chunk) + chunk < SLOT_PIECE_CHUNKS) begin
            unpack_lanes(slot_store[plan.slot_buf][edge_slot[e]][int'(plan.pass.edge_chunk)+chunk],
                         operands.edge_piece);
          end else begin
            lanes_zero(operands.edge_piece);
          end
          lanes_zero(operands.agg);
          operands.gvec = gvec[graph];
          operands.consts = consts[chunk];
          operands.ssc = scalar_model[table_buf][u][chunk];
          operands.dsc = scalar_model[table_buf][v][chunk];
          run_sequence(msg_ops, msg_len, operands, 0, result);
          messages[v].push_back(result.t0);
          if (result.overflow) model_overflow[graph] = 1;
        end
      end

      // Updates of every live node, or of every live graph in pooling
      for (int node = 0; node < (pooling ? GRAPHS_PER_WAVE : MAX_NODES); node++) begin
        operands_t operands;
        sequence_result_t result;
        lanes_t agg;
        lanes_t out;
        bit agg_overflow;
        int graph;
        int addr;
        if (pooling) begin
          graph = node;
          if (!live[graph] || (graph == 0 && split == 0) || (graph == 1 && num_nodes <= split))
            continue;
          operands.dst = gvec[graph];
          foreach (operands.dsc[index]) operands.dsc[index] = 0;
        end else begin
          if (!node_live[node]) continue;
          graph = (node >= split) ? 1 : 0;
          addr  = int'(plan.dst_base) + node * int'(plan.wpn) + chunk / 2;
          unpack_lanes(word_chunk(fmem[addr], chunk % 2), operands.dst);
          operands.dsc = scalar_model[table_buf][node][chunk];
        end
        if (routed) begin
          aggregate(plan.pass.aggregator, messages[node], int'(plan.pass.agg_shift), agg,
                    agg_overflow);
        end else begin
          lanes_zero(agg);
          agg_overflow = 0;
        end
        operands.src = operands.dst;
        lanes_zero(operands.edge_piece);
        operands.agg = agg;
        operands.gvec = pooling ? operands.dst : gvec[graph];
        operands.consts = consts[chunk];
        operands.ssc = operands.dsc;
        run_sequence(upd_ops, upd_len, operands, !pooling, result);
        out = (upd_len == 0) ? agg : result.t0;
        foreach (out[lane])
        if (chunk * NUM_LANES + lane >= int'(plan.pass.out_width)) out[lane] = 0;
        if (result.overflow || agg_overflow) model_overflow[graph] = 1;
        if (pooling) begin
          expected_gvec[key({plan.gvec_buf, graph[0], 2'(chunk/2)}, chunk%2)] = pack_lanes(out);
        end else begin
          addr = (int'(plan.out_base) + node * int'(plan.wpn) + chunk / 2) % FEAT_WORDS;
          expected_out[key(addr, chunk%2)] = pack_lanes(out);
          expected_out_chunk[key(addr, chunk%2)] = chunk;
          if (result.scw) scalar_model[table_buf][node][chunk] = result.scalar;
        end
      end
    end
  endfunction

  // A table op may take the one-lane path only when its operand is lane-uniform
  task automatic check_uniform(input pass_plan_t plan);
    op_t ops[$];
    logic [UPD_OPS-1:0] flags;
    while (!dut.u_config.ready && !ctrl.done) @(negedge clk);
    if (ctrl.done) return;
    for (int index = 0; index < MSG_OPS; index++) ops.push_back(plan.pass.msg_ops[index]);
    find_uniform(ops, (plan.pass.msg_len > MSG_OPS) ? MSG_OPS : int'(plan.pass.msg_len), flags);
    if ((dut.mpu_cfg.msg_uniform & ~flags[MSG_OPS-1:0]) != '0) begin
      $display("ERROR: pass %0d: message ops %b taken as lane-uniform, expected at most %b",
               pass_count, dut.mpu_cfg.msg_uniform, flags[MSG_OPS-1:0]);
      errors++;
    end
    ops.delete();
    for (int index = 0; index < UPD_OPS; index++) ops.push_back(plan.pass.upd_ops[index]);
    find_uniform(ops, (plan.pass.upd_len > UPD_OPS) ? UPD_OPS : int'(plan.pass.upd_len), flags);
    if ((dut.mpu_cfg.upd_uniform & ~flags) != '0) begin
      $display("ERROR: pass %0d: update ops %b taken as lane-uniform, expected at most %b",
               pass_count, dut.mpu_cfg.upd_uniform, flags);
      errors++;
    end
  endtask

  // GEMM stand-in for staged passes: it writes the output region's chunks, which the
  // feature memory model already holds, into the staging buffer one column group at a time
  localparam int StageRandom = 0;
  localparam int StageSource = 1;
  localparam int StageNone = 2;
  localparam int StageInPlace = 3;
  int stage_stall_percent = 0;
  bit writer_stop = 0;
  bit writer_busy = 0;

  initial begin
    stage.wr_valid = 1'b0;
    stage.wr_node  = '0;
    stage.wr_chunk = '0;
    stage.wr_last  = 1'b0;
    stage.wr_data  = '0;
  end

  task automatic gemm_writer(input int chunks, input logic [FEAT_ADDR_W-1:0] base, input int wpn);
    int first;
    int last;
    bit live0;
    bit live1;
    live0 = live[0] && (split != 0);
    live1 = live[1] && (num_nodes > split);
    first = live0 ? 0 : split;
    last = live1 ? num_nodes - 1 : split - 1;
    writer_busy = 1;
    for (int group = 0; group < chunks && !writer_stop; group++) begin
      for (int node = first; node <= last && !writer_stop; node++) begin
        while ($urandom_range(99) < stage_stall_percent) @(negedge clk);
        stage.wr_valid = 1'b1;
        stage.wr_node  = NODE_W'(node);
        stage.wr_chunk = CHUNK_IDX_W'(group);
        stage.wr_last  = (node == last);
        stage.wr_data  = word_chunk(fmem[int'(base)+node*wpn+group/2], group % 2);
        @(posedge clk);
        while (!stage.wr_ready && !writer_stop) @(posedge clk);
        @(negedge clk);
        stage.wr_valid = 1'b0;
      end
    end
    writer_busy = 0;
  endtask

  // Run one pass and compare everything it wrote
  // With abort_after, the block is reset that many cycles into the pass and the task
  // returns with the reset still applied. With now, the pass starts without waiting for
  // the next falling edge, which lets a caller start it as the reset ends.
  task automatic run_pass(input pass_plan_t plan, input string label, input int abort_after = 0,
                          input bit now = 0);
    pass_ctx_t ctx;
    longint start_cycle;
    int chunks;
    int upstream;
    int out_results;
    bit staged;
    ctx = '0;
    ctx.pass = plan.pass;
    ctx.src_base = plan.src_base;
    ctx.dst_base = plan.dst_base;
    ctx.out_base = plan.out_base;
    ctx.wpn = plan.wpn;
    ctx.num_nodes = NODE_COUNT_W'(num_nodes);
    ctx.split = NODE_COUNT_W'(split);
    ctx.graph_live = live;
    ctx.image_tile = plan.image_tile;
    ctx.table_buf = table_buf;
    ctx.slot_buf = plan.slot_buf;
    ctx.gvec_buf = plan.gvec_buf;
    ctx.gemm_out_base = plan.out_base;
    if (plan.stage_mode == StageInPlace) begin
      ctx.gemm_out_base = plan.dst_base;
    end else if (plan.pass.gemm_en && (plan.stage_mode == StageSource ||
                              (plan.stage_mode == StageRandom && $urandom_range(
            1
        ) == 0))) begin
      ctx.gemm_out_base = (plan.stage_mode == StageSource || $urandom_range(1) == 0) ?
          plan.src_base : plan.dst_base;
    end
    model_pass(plan);
    out_results = expected_out.size();
    chunks = (int'(plan.pass.out_width) + 15) / 16;
    staged = plan.pass.gemm_en && !pass_staged(ctx) && ($urandom_range(1) == 0);
    upstream = staged ? 0 : MAX_CHUNKS;
    last_pass_staged = pass_staged(ctx);
    if (pass_in_place(ctx)) in_place_passes++;
    $display(
        "pass %0d (%s): route_en %0d pool %0d aggregator %s msg_len %0d upd_len %0d width %0d, staged %0d, %0d results expected",
        pass_count, label, plan.pass.route_en, plan.pass.pool, plan.pass.aggregator.name(),
        plan.pass.msg_len, plan.pass.upd_len, plan.pass.out_width, last_pass_staged,
        expected_out.size() + expected_gvec.size());
    if (!now) @(negedge clk);
    ctrl.ctx = ctx;
    ctrl.start = 1'b1;
    ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(upstream);
    start_cycle = cycle;
    @(negedge clk);
    ctrl.start  = 1'b0;
    writer_stop = 0;
    if (last_pass_staged) begin
      fork
        gemm_writer(chunks, ctx.gemm_out_base, int'(plan.wpn));
      join_none
    end
    check_uniform(plan);
    while (!ctrl.done) begin
      if (staged && upstream < chunks && $urandom_range(40) == 0) begin
        upstream++;
        ctrl.upstream_chunks = (CHUNK_IDX_W + 1)'(upstream);
      end
      if (abort_after != 0 && cycle - start_cycle >= abort_after) begin
        $display("  reset %0d cycles into pass %0d", abort_after, pass_count);
        rst_n = 1'b0;
        writer_stop = 1;
        repeat (4) @(negedge clk);
        while (writer_busy) @(negedge clk);
        expected_out.delete();
        expected_gvec.delete();
        pass_count++;
        return;
      end
      if (cycle - start_cycle > TimeoutCycles) begin
        $display("ERROR: pass %0d did not finish", pass_count);
        errors++;
        break;
      end
      @(negedge clk);
    end
    writer_stop = 1;
    while (writer_busy) @(negedge clk);
    last_pass_cycles = int'(cycle - start_cycle);
    repeat (2) @(negedge clk);
    if (out_results != 0 && int'(ctrl.chunks_written) != chunks) begin
      $display("ERROR: pass %0d: chunks_written %0d at the end, expected %0d", pass_count,
               ctrl.chunks_written, chunks);
      errors++;
    end
    if (expected_out.size() != 0 || expected_gvec.size() != 0) begin
      $display("ERROR: pass %0d: %0d results never written", pass_count,
               expected_out.size() + expected_gvec.size());
      errors++;
    end
    for (int graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
      if (ctrl.overflow[graph] !== model_overflow[graph]) begin
        $display("ERROR: pass %0d: graph %0d overflow %0d, expected %0d", pass_count, graph,
                 ctrl.overflow[graph], model_overflow[graph]);
        errors++;
      end
    end
    pass_count++;
  endtask

  task automatic fill_memories();
    for (int word = 0; word < FEAT_WORDS; word++) begin
      fmem[word] = {random_chunk(word), random_chunk(word + 1)};
    end
    for (int word = 0; word < GvecWords; word++) begin
      gmem[word] = {random_chunk(word), random_chunk(word + 2)};
    end
  endtask

  task automatic start_wave(input string label);
    table_buf = !table_buf;
    $display("wave: %s, %0d nodes (split %0d), %0d edges, live %b, table buffer %0d", label,
             num_nodes, split, num_edges, live, table_buf);
    fill_slot_store(table_buf);
    init_scalars(table_buf);
  endtask

  initial begin
    int seed;
    pass_plan_t plan;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_routed: seed %0d", seed);
    ctrl.start = 1'b0;
    ctrl.ctx = '0;
    ctrl.upstream_chunks = '0;
    route.scalar_init_valid = 1'b0;
    ready_percent = 100;
    extra_percent = 0;
    init_percent = 0;
    table_buf = 1'b1;
    clear_tables(0);
    clear_tables(1);
    fill_memories();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    // Throughput on a molecule-like graph, without stalls
    molecule_wave(!table_buf);
    start_wave("molecule");
    random_plan(plan, 1);
    plan.pass.gemm_en = 1'b0;
    plan.wpn = 3'd4;
    plan.src_base = 10'd0;
    plan.dst_base = 10'd256;
    plan.out_base = 10'd512;
    plan.pass.out_width = 8'd128;
    plan.pass.msg_len = 4'd2;
    plan.pass.upd_len = 4'd2;
    plan.pass.upd_ops[0] = make_op(OP_ADD, 0, OPD_AGG, OPD_DST, 0);
    plan.pass.upd_ops[1] = make_op(OP_RELU, 0, OPD_T0, OPD_ZERO, 0);
    run_pass(plan, "molecule, GIN-like");
    $display("molecule: %0d (slot, source) pairs per chunk, %0d cycles per chunk", count_pairs(),
             last_pass_cycles / 8);
    plan.pass.upd_ops[0] = make_op(OP_ADD, 0, OPD_AGG, OPD_C0, 0);
    run_pass(plan, "molecule, no destination reads");
    $display("molecule without destination reads: %0d cycles per chunk", last_pass_cycles / 8);
    molecule_gat(plan, 11, "GAT mean pass, slope in constant vector 0");
    molecule_gat(plan, 10, "GAT mean pass, slope in a scalar word");
    molecule_gat(plan, 13, "GAT weighted pass, slope in constant vector 0");
    molecule_gat(plan, 12, "GAT weighted pass, slope in a scalar word");
    molecule_gat(plan, 14, "GAT mean pass, slope broadcast from constant vector 0");
    molecule_gat(plan, 15, "GAT weighted pass, slope broadcast from constant vector 0");

    // Cycles per chunk against the cost terms
    cost_graphs();

    // The star: one node receives every edge
    star_wave(!table_buf);
    start_wave("star");
    for (int style = 0; style < 5; style++) begin
      random_plan(plan, style == 4 ? 7 : style);
      run_pass(plan, "star");
    end

    // The star with 16-lane table ops in the messages, which fills the side queue
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      random_plan(plan, 9);
      run_pass(plan, "star, table ops in full sequences");
    end

    // A lane-uniform exponential in the messages and a 16-lane reciprocal in the updates
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      mixed_pass(10, "star, lane-uniform exponential and 16-lane reciprocal");
    end

    // Every aggregator on a graph of 48 to 64 nodes
    do random_wave(!table_buf, 64, 300); while (num_nodes < 48 || live == '0);
    start_wave("aggregators");
    mixed_pass(10, "aggregators, lane-uniform exponential and 16-lane reciprocal");
    for (int aggregator = 0; aggregator < 5; aggregator++) begin
      random_plan(plan, 7);
      plan.pass.aggregator = agg_e'(aggregator);
      run_pass(plan, $sformatf("aggregator %s", plan.pass.aggregator.name()));
      random_plan(plan, 9);
      plan.pass.aggregator = agg_e'(aggregator);
      run_pass(plan, $sformatf("aggregator %s, table ops", plan.pass.aggregator.name()));
    end

    // A dense graph near the edge limit
    clear_tables(!table_buf);
    for (int e = 0; e < 1100 && edge_src.size() < MAX_EDGES; e++) begin
      add_edge(!table_buf, $urandom_range(63), $urandom_range(63), $urandom_range(31));
    end
    num_nodes = 64;
    split = 64;
    live = 2'b01;
    num_edges = edge_src.size();
    start_wave("dense");
    for (int style = 1; style < 4; style += 2) begin
      random_plan(plan, style);
      run_pass(plan, "dense");
    end

    // Reset in the middle of a pass, then a pass that starts as the reset ends
    ready_percent = 80;
    random_wave(!table_buf, 64, 400);
    start_wave("reset");
    random_plan(plan, 1);
    run_pass(plan, "reset", $urandom_range(400, 60));
    random_plan(plan, 5);
    plan.pass.upd_len = 4'd2;
    plan.pass.upd_ops[0] = make_op(OP_ADD, 0, OPD_DST, OPD_C0, 0);
    plan.pass.upd_ops[1] = make_op(OP_RELU, 0, OPD_T0, OPD_ZERO, 0);
    rst_n = 1'b1;
    run_pass(plan, "first cycle after reset", 0, 1);
    random_wave(!table_buf, 64, 400);
    start_wave("after reset");
    random_plan(plan, 0);
    run_pass(plan, "after reset");

    // Random waves with stalls, every pass kind
    for (int wave = 0; wave < Waves; wave++) begin
      ready_percent = ($urandom_range(2) == 0) ? 100 : $urandom_range(90, 40);
      extra_percent = ($urandom_range(2) == 0) ? 0 : $urandom_range(100);
      stage_stall_percent = ($urandom_range(1) == 0) ? 0 : $urandom_range(60);
      init_percent = $urandom_range(20);
      random_wave(!table_buf, (wave < 3) ? 12 : 64,
                  (wave < 3) ? 40 : ((wave % 4 == 0) ? 1024 : 300));
      start_wave($sformatf("random %0d", wave));
      for (int index = 0; index < 5; index++) begin
        random_plan(plan, $urandom_range(9));
        run_pass(plan, "random");
        if (errors > 20) break;
      end

      // An in-place pass, whose update writes the region that it reads from the staging
      // buffer
      random_plan(plan, 5);
      plan.pass.gemm_en = 1'b1;
      plan.pass.upd_len = 4'($urandom_range(UPD_OPS, 1));
      plan.out_base = plan.dst_base;
      plan.stage_mode = StageInPlace;
      run_pass(plan, "in place");
      if (errors > 20) break;
    end

    errors += u_piece_model.errors + u_dst_model.errors + u_gvec_model.errors;
    $display("tb_routed: %0d passes, %0d of them in place, %0d writes checked", pass_count,
             in_place_passes, writes_checked);
    if (in_place_passes == 0) begin
      $display("ERROR: no in-place pass ran");
      errors++;
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_routed failed");
    end
    $finish;
  end

  `include "tb_routed_cost.svh"

  // Function stage evaluations and side queue entries of every MPU
  int stage_runs = 0;
  int side_pushes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unit = 0; unit < NUM_MPUS; unit++) begin
        stage_runs += int'(stage_execute[unit]);
        side_pushes += int'(side_push[unit]);
      end
    end
  end

  logic [NUM_MPUS-1:0] stage_execute;
  logic [NUM_MPUS-1:0] side_push;

  for (genvar unit = 0; unit < NUM_MPUS; unit++) begin : g_probe
    assign stage_execute[unit] = dut.g_mpu[unit].u_mpu.u_stage.execute;
    assign side_push[unit] = dut.g_mpu[unit].u_mpu.u_func.push;
  end

  // Run a GAT pass on the molecule without stalls and report its cycles per chunk
  task automatic molecule_gat(inout pass_plan_t plan, input int style, input string label);
    pass_plan_t gat;
    int exp_op;
    bit uniform;
    random_plan(gat, style);
    gat.pass.gemm_en = 1'b0;
    gat.wpn = plan.wpn;
    gat.src_base = plan.src_base;
    gat.dst_base = plan.dst_base;
    gat.out_base = plan.out_base;
    gat.pass.out_width = 8'd128;
    exp_op = (style >= 14) ? 5 : 4;
    uniform = (style == 10) || (style == 12) || (style >= 14);
    mixed_pass_run(gat, $sformatf("molecule, %s", label), (style == 10) || (style == 14));
    if (uniform != dut.mpu_cfg.msg_uniform[exp_op]) begin
      $display("ERROR: pass %0d: message op %0d taken as %s", pass_count - 1, exp_op,
               dut.mpu_cfg.msg_uniform[exp_op] ? "lane-uniform" : "16-lane");
      errors++;
    end
    $display("molecule, %s: message op %0d %s, %.1f cycles per chunk", label, exp_op,
             dut.mpu_cfg.msg_uniform[exp_op] ? "lane-uniform" : "16-lane",
             real'(last_pass_cycles) / 8.0);
  endtask

  // Run a pass and report which function units its items used
  task automatic mixed_pass_run(input pass_plan_t plan, input string label, input bit both);
    int runs_before;
    int pushes_before;
    runs_before   = stage_runs;
    pushes_before = side_pushes;
    run_pass(plan, label);
    $display("  %0d function stage evaluations, %0d side queue entries", stage_runs - runs_before,
             side_pushes - pushes_before);
    if (both && (stage_runs == runs_before || side_pushes == pushes_before)) begin
      $display("ERROR: pass %0d did not use both function units", pass_count - 1);
      errors++;
    end
  endtask

  task automatic mixed_pass(input int style, input string label);
    pass_plan_t plan;
    random_plan(plan, style);
    mixed_pass_run(plan, label, 1'b1);
  endtask

  function automatic int count_pairs();
    int pairs;
    pairs = 0;
    for (int slot = 0; slot < MAX_SLOTS; slot++) begin
      for (int node = 0; node < MAX_NODES; node++) pairs += sources[table_buf][slot][node];
    end
    return pairs;
  endfunction

endmodule

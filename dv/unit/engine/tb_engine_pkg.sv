// Engine testbench data and reference model

package tb_engine_pkg;
  import pgn_pkg::*;

  localparam int unsigned GraphCount = 16;
  localparam int unsigned FirstPooled = 12;
  localparam int unsigned PoolWidth = 16;
  localparam int unsigned PoolShift = 9;
  localparam int unsigned PoolTile = 500;
  localparam int unsigned BadGraph = 3;
  localparam int unsigned Features = 32;
  localparam int unsigned OutWidth = 24;
  localparam int unsigned NodeVocab0 = 12;
  localparam int unsigned NodeVocab1 = 5;
  localparam int unsigned EdgeVocab = 3;
  localparam int unsigned DeclaredSlots = 3;
  localparam int unsigned GemmShift = 6;
  localparam int unsigned Layer0Tile = 100;
  localparam int unsigned Layer1Tile = 300;

  // Memory layout, byte addresses
  localparam longint unsigned GraphBase = 64'h0010_0000;
  localparam longint unsigned GraphStride = 64'h0001_0000;
  localparam longint unsigned OutputBase = 64'h0080_0000;
  localparam longint unsigned OutputStride = 64'h0000_1000;
  localparam longint unsigned NodeTableBase[2] = '{64'h0040_0000, 64'h0041_0000};
  localparam longint unsigned EdgeTableBase = 64'h0042_0000;

  typedef struct {
    int unsigned nodes;
    int unsigned edges;
    int unsigned rowptr[MAX_NODES+1];
    int unsigned colidx[$];
    int unsigned node_code[MAX_NODES][2];
    int unsigned edge_code[$];
  } graph_t;

  graph_t graphs[GraphCount];
  int node_table[2][NodeVocab0][Features];
  int edge_table[EdgeVocab][Features];
  int weight[OutWidth][Features];
  int pool_weight[PoolWidth][Features];
  int constant[CONST_VECTORS][MAX_FEATURES];

  // Expected result of each graph
  int expected[GraphCount][MAX_NODES][Features];
  bit expected_overflow[GraphCount];

  // Byte addresses of a graph's arrays
  function automatic longint unsigned rowptr_addr(input int unsigned g);
    return GraphBase + g * GraphStride;
  endfunction
  function automatic longint unsigned colidx_addr(input int unsigned g);
    return GraphBase + g * GraphStride + 64'h1000;
  endfunction
  function automatic longint unsigned node_attr_addr(input int unsigned g);
    return GraphBase + g * GraphStride + 64'h4000;
  endfunction
  function automatic longint unsigned edge_attr_addr(input int unsigned g);
    return GraphBase + g * GraphStride + 64'h8000;
  endfunction
  function automatic longint unsigned output_addr(input int unsigned g);
    return OutputBase + g * OutputStride;
  endfunction

  // Random graphs, tables and weights
  function automatic void make_data();
    for (int unsigned g = 0; g < GraphCount; g++) begin
      int unsigned n;
      n = (g == 1) ? 1 : $urandom_range(30, 3);
      graphs[g].nodes = n;
      graphs[g].colidx.delete();
      graphs[g].edge_code.delete();
      graphs[g].rowptr[0] = 0;
      for (int unsigned u = 0; u < n; u++) begin
        for (int unsigned v = 0; v < n; v++) begin
          // Graph 2 has one node that receives every edge
          bit take;
          take = (g == 2) ? (v == 0 && u != 0) : ($urandom_range(99) < 20);
          if (take) begin
            graphs[g].colidx.push_back(v);
            graphs[g].edge_code.push_back($urandom_range(EdgeVocab - 1));
          end
        end
        graphs[g].rowptr[u+1] = graphs[g].colidx.size();
      end
      graphs[g].edges = graphs[g].colidx.size();
      for (int unsigned u = 0; u < n; u++) begin
        graphs[g].node_code[u][0] = $urandom_range(NodeVocab0 - 1);
        graphs[g].node_code[u][1] = $urandom_range(NodeVocab1 - 1);
      end
    end
    // A column index past the node count
    if (graphs[BadGraph].edges != 0) begin
      graphs[BadGraph].colidx[graphs[BadGraph].edges-1] = graphs[BadGraph].nodes + 2;
    end else begin
      graphs[BadGraph].colidx.push_back(graphs[BadGraph].nodes + 2);
      graphs[BadGraph].edge_code.push_back(0);
      graphs[BadGraph].edges = 1;
      graphs[BadGraph].rowptr[graphs[BadGraph].nodes] = 1;
    end

    for (int unsigned a = 0; a < 2; a++) begin
      for (int unsigned r = 0; r < NodeVocab0; r++) begin
        for (int unsigned f = 0; f < Features; f++) begin
          node_table[a][r][f] = $urandom_range(600) - 300;
        end
      end
    end
    // A row that saturates the encoding
    node_table[0][NodeVocab0-1][5] = 32000;
    node_table[1][NodeVocab1-1][5] = 32000;
    for (int unsigned r = 0; r < EdgeVocab; r++) begin
      for (int unsigned f = 0; f < Features; f++) begin
        edge_table[r][f] = $urandom_range(400) - 200;
      end
    end
    for (int unsigned j = 0; j < OutWidth; j++) begin
      for (int unsigned k = 0; k < Features; k++) begin
        weight[j][k] = $urandom_range(80) - 40;
      end
    end
    for (int unsigned c = 0; c < CONST_VECTORS; c++) begin
      for (int unsigned f = 0; f < MAX_FEATURES; f++) begin
        constant[c][f] = $urandom_range(600) - 300;
      end
    end
    for (int unsigned j = 0; j < PoolWidth; j++) begin
      for (int unsigned k = 0; k < Features; k++) begin
        pool_weight[j][k] = $urandom_range(60) - 30;
      end
    end
  endfunction

  // Round half to even of value / 2^shift, saturated to INT16
  function automatic int round_shift(input longint value, input int unsigned shift, ref bit over);
    longint quotient;
    longint remainder;
    longint half;
    if (shift == 0) begin
      quotient = value;
    end else begin
      quotient  = value >>> shift;
      remainder = value - (quotient <<< shift);
      half      = 64'sd1 <<< (shift - 1);
      if (remainder > half || (remainder == half && quotient[0])) begin
        quotient++;
      end
    end
    return saturate(quotient, over);
  endfunction

  function automatic int saturate(input longint value, ref bit over);
    if (value > 32767) begin
      over = 1;
      return 32767;
    end else if (value < -32768) begin
      over = 1;
      return -32768;
    end
    return int'(value);
  endfunction

  // 2^14 / sqrt(max(d, 1)), rounded to nearest (no ties occur for d <= 1024)
  function automatic int inv_sqrt(input int unsigned degree);
    real value;
    value = 16384.0 / $sqrt(real'(degree == 0 ? 1 : degree));
    return int'($floor(value + 0.5));
  endfunction

  // The program: a GEMM and routed pass, then a bypass pass with constants
  function automatic void compute_expected();
    for (int unsigned g = 0; g < GraphCount; g++) begin
      int encoding[MAX_NODES][Features];
      int projected[MAX_NODES][Features];
      int hidden[MAX_NODES][Features];
      int unsigned degree[MAX_NODES];
      bit over;
      int unsigned n;
      over = 0;
      n = graphs[g].nodes;
      for (int unsigned v = 0; v < n; v++) degree[v] = 0;
      for (int unsigned e = 0; e < graphs[g].edges; e++) begin
        if (graphs[g].colidx[e] < n) degree[graphs[g].colidx[e]]++;
      end

      // Node encoding
      for (int unsigned v = 0; v < n; v++) begin
        for (int unsigned f = 0; f < Features; f++) begin
          encoding[v][f] = saturate(
              longint'(node_table[0][graphs[g].node_code[v][0]][f]) +
                                    node_table[1][graphs[g].node_code[v][1]][f],
              over
          );
        end
      end

      // GEMM stage of pass 0
      for (int unsigned v = 0; v < n; v++) begin
        for (int unsigned j = 0; j < Features; j++) begin
          longint acc;
          acc = 0;
          if (j < OutWidth) begin
            for (int unsigned k = 0; k < Features; k++)
            acc += longint'(encoding[v][k]) * weight[j][k];
            projected[v][j] = round_shift(acc, GemmShift, over);
          end else begin
            projected[v][j] = 0;
          end
        end
      end

      // A pooled graph's result is its graph vector, in row 0
      if (g >= FirstPooled) begin
        for (int unsigned j = 0; j < Features; j++) begin
          longint acc;
          acc = 0;
          for (int unsigned v = 0; v < n; v++) begin
            for (int unsigned k = 0; k < Features; k++) begin
              acc += longint'(encoding[v][k]) * pool_weight[j%PoolWidth][k];
            end
          end
          expected[g][0][j] = (j < PoolWidth) ? round_shift(acc, PoolShift, over) : 0;
        end
        expected_overflow[g] = over;
        continue;
      end

      // Route stage of pass 0
      for (int unsigned v = 0; v < n; v++) begin
        for (int unsigned f = 0; f < Features; f++) begin
          longint sum;
          int aggregate;
          int value;
          sum = 0;
          if (f >= OutWidth) begin
            hidden[v][f] = 0;
            continue;
          end
          for (int unsigned u = 0; u < n; u++) begin
            for (int unsigned e = graphs[g].rowptr[u]; e < graphs[g].rowptr[u+1]; e++) begin
              if (graphs[g].colidx[e] == v) begin
                int message;
                message = round_shift(longint'(projected[u][f]) * inv_sqrt(degree[u]), 16, over);
                message = saturate(longint'(message) + edge_table[graphs[g].edge_code[e]][f], over);
                sum += message;
              end
            end
          end
          aggregate = saturate(sum, over);
          value = round_shift(longint'(aggregate) * inv_sqrt(degree[v]), 12, over);
          value = saturate(longint'(value) + projected[v][f], over);
          hidden[v][f] = (value < 0) ? 0 : value;
        end
      end

      // Bypass pass 1
      for (int unsigned v = 0; v < n; v++) begin
        for (int unsigned f = 0; f < Features; f++) begin
          int value;
          if (f >= OutWidth) begin
            expected[g][v][f] = 0;
          end else begin
            value = round_shift(longint'(hidden[v][f]) * constant[0][f], 8, over);
            expected[g][v][f] = saturate(longint'(value) + constant[1][f], over);
          end
        end
      end
      expected_overflow[g] = over;
    end
  endfunction

  function automatic op_t make_op(input opcode_e opcode, input int unsigned dst, input operand_e a,
                                  input operand_e b, input int unsigned imm);
    op_t op;
    op.opcode = opcode;
    op.dst = 2'(dst);
    op.src_a = a;
    op.src_b = b;
    op.imm = 6'(imm);
    return op;
  endfunction

  function automatic logic [WORD_W-1:0] program_word(input int unsigned slot,
                                                     input int unsigned index);
    program_header_t header;
    pass_t pass;
    header = '0;
    pass = '0;
    pass.const_tile = NO_CONST_TILE;
    if (slot == 1) begin
      // One pooling GEMM pass with a graph-level output
      if (index == 0) begin
        header.magic = PROGRAM_MAGIC;
        header.version = PROGRAM_VERSION;
        header.num_passes = 8'd1;
        header.num_regions = 8'd2;
        header.region_wpn = 8'd1;
        header.out_kind = OUT_GRAPH;
        header.out_region = 8'd1;
        header.out_width = 8'(PoolWidth);
        header.num_layers = 8'd1;
        header.layers[0].image_tiles = 13'd1;
        return WORD_W'(header);
      end
      pass.gemm_en = 1'b1;
      pass.pool = POOL_SUM;
      pass.layer_end = 1'b1;
      pass.gemm_in_region = 3'd0;
      pass.gemm_out_region = 3'd1;
      pass.in_width = 8'(Features);
      pass.gemm_shift = 6'(PoolShift);
      pass.out_width = 8'(PoolWidth);
      return WORD_W'(pass);
    end
    case (index)
      0: begin
        header.magic = PROGRAM_MAGIC;
        header.version = PROGRAM_VERSION;
        header.num_passes = 8'd2;
        header.num_regions = 8'd3;
        header.region_wpn = 8'd1;
        header.out_kind = OUT_NODE;
        header.out_region = 8'd1;
        header.out_width = 8'(OutWidth);
        header.num_layers = 8'd2;
        header.layers[0].image_offset = 24'd0;
        header.layers[0].image_tiles = 13'd2;
        header.layers[0].edge_word_offset = 5'd0;
        header.layers[0].edge_words = 3'd1;
        header.layers[1].image_offset = 24'd2;
        header.layers[1].image_tiles = 13'd1;
        header.layers[1].edge_words = 3'd0;
        return WORD_W'(header);
      end
      1: begin
        pass.gemm_en = 1'b1;
        pass.route_en = 1'b1;
        pass.layer_end = 1'b1;
        pass.gemm_in_region = 3'd0;
        pass.gemm_out_region = 3'd1;
        pass.in_width = 8'(Features);
        pass.weight_tile = 10'd0;
        pass.gemm_shift = 6'(GemmShift);
        pass.out_width = 8'(OutWidth);
        pass.src_region = 3'd1;
        pass.dst_region = 3'd1;
        pass.out_region = 3'd2;
        pass.edge_chunk = 6'd0;
        pass.aggregator = AGG_SUM;
        pass.msg_len = 4'd2;
        pass.msg_ops[0] = make_op(OP_MUL, 0, OPD_SRC, OPD_SSC, 16);
        pass.msg_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_EDGE, 0);
        pass.upd_len = 4'd3;
        pass.upd_ops[0] = make_op(OP_MUL, 0, OPD_AGG, OPD_DSC, 12);
        pass.upd_ops[1] = make_op(OP_ADD, 0, OPD_T0, OPD_DST, 0);
        pass.upd_ops[2] = make_op(OP_RELU, 0, OPD_T0, OPD_ZERO, 0);
        return WORD_W'(pass);
      end
      default: begin
        pass.layer_end = 1'b1;
        pass.out_width = 8'(OutWidth);
        pass.src_region = 3'd2;
        pass.dst_region = 3'd2;
        pass.out_region = 3'd1;
        pass.const_tile = 10'd0;
        pass.upd_len = 4'd2;
        pass.upd_ops[0] = make_op(OP_MUL, 1, OPD_DST, OPD_C0, 8);
        pass.upd_ops[1] = make_op(OP_ADD, 0, OPD_T1, OPD_C1, 0);
        return WORD_W'(pass);
      end
    endcase
  endfunction

  // Table configuration words 0 to 3
  function automatic logic [WORD_W-1:0] table_word(input int unsigned index);
    table_cfg_t cfg;
    logic [4*WORD_W-1:0] flat;
    cfg = '0;
    cfg.node_attr_count = 8'd2;
    cfg.edge_attr_count = 8'd1;
    cfg.group_count = 8'd2;
    cfg.node_width = 8'(Features);
    cfg.edge_row_words = 8'd1;
    cfg.groups[0].count = 3'd1;
    cfg.groups[0].attrs[0] = 4'd0;
    cfg.groups[1].count = 3'd1;
    cfg.groups[1].attrs[0] = 4'd1;
    cfg.node_tables[0].base = NodeTableBase[0][47:0];
    cfg.node_tables[0].vocab = 16'(NodeVocab0);
    cfg.node_tables[1].base = NodeTableBase[1][47:0];
    cfg.node_tables[1].vocab = 16'(NodeVocab1);
    cfg.edge_tables[0].base = EdgeTableBase[47:0];
    cfg.edge_tables[0].vocab = 16'(EdgeVocab);
    flat = cfg;
    return flat[index*WORD_W+:WORD_W];
  endfunction

  // Weight ring tile words
  function automatic logic [WORD_W-1:0] tile_word(input int unsigned tile, input int unsigned row);
    logic [WORD_W-1:0] word;
    word = '0;
    if (tile == Layer0Tile || tile == Layer0Tile + 1) begin
      int unsigned j;
      j = 16 * (tile - Layer0Tile) + row;
      for (int unsigned k = 0; k < Features; k++) begin
        word[k*16+:16] = (j < OutWidth) ? 16'(weight[j][k]) : 16'd0;
      end
    end else if (tile == PoolTile) begin
      for (int unsigned k = 0; k < Features; k++) begin
        word[k*16+:16] = 16'(pool_weight[row][k]);
      end
    end else if (tile == Layer1Tile) begin
      for (int unsigned k = 0; k < 32; k++) begin
        word[k*16+:16] = 16'(constant[row/4][32*(row%4)+k]);
      end
    end
    return word;
  endfunction

endpackage

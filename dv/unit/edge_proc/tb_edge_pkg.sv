// Edge processor testbench types and reference model

package tb_edge_pkg;
  import pgn_pkg::*;

  localparam int unsigned ArrayRowptr = 0;
  localparam int unsigned ArrayColidx = 1;
  localparam int unsigned ArrayNode = 2;
  localparam int unsigned ArrayEdge = 3;

  // Table configuration of one program slot
  typedef struct {
    int unsigned node_attr_count;
    int unsigned edge_attr_count;
    int unsigned group_count;
    int unsigned node_width;
    int unsigned edge_row_words;
    int unsigned group_size[NODE_GROUPS];
    int unsigned group_attr[NODE_GROUPS][GROUP_ATTRS];
    int unsigned node_vocab[NODE_ATTRS];
    int unsigned edge_vocab[EDGE_ATTRS];
    int unsigned window_offset[MAX_LAYERS];
    int unsigned window_words[MAX_LAYERS];
    int unsigned seed;
  } tb_cfg_t;

  // Configurations of both program slots, shared with the cache model
  tb_cfg_t slot_cfg[PROGRAM_SLOTS];

  // Fill errors the cache model injects: node lookups of a group whose first code matches,
  // and edge lookups whose first code matches (-1 disables)
  int error_node_group = -1;
  int error_node_code = -1;
  cache_status_e error_node_status = CACHE_SLVERR;
  int error_edge_code = -1;
  cache_status_e error_edge_status = CACHE_DECERR;

  // Beat address of the table read that a fill error names. Bits above [37:6] are set,
  // so that a detail word taking them would differ.
  function automatic logic [BEAT_ADDR_W-1:0] node_fill_addr(int group, int code);
    return BEAT_ADDR_W'(42'h2A5_4000_0000) + BEAT_ADDR_W'(group * 4096 + code);
  endfunction

  function automatic logic [BEAT_ADDR_W-1:0] edge_fill_addr(int code);
    return BEAT_ADDR_W'(42'h15A_7000_0000) + BEAT_ADDR_W'(code * 3);
  endfunction

  // Loop bounds held in variables, so that simulators compile the loops rather than unroll them
  int unsigned word_lanes = WORD_W / 16;
  int unsigned slot_count = MAX_SLOTS;
  int unsigned node_count = MAX_NODES;
  int unsigned chunk_count = MAX_CHUNKS;
  int unsigned chunk_lanes = NUM_LANES;

  // Integer hash
  function automatic int unsigned mix(input int unsigned value);
    int unsigned x;
    x = value;
    x = x ^ (x >> 16);
    x = x * 32'h7feb_352d;
    x = x ^ (x >> 15);
    x = x * 32'h846c_a68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  // Embedding table entry: mostly small values, one in sixteen large enough to saturate sums
  function automatic int embed(input int unsigned seed, input int unsigned kind,
                               input int unsigned attr, input int unsigned row,
                               input int unsigned feature);
    int unsigned hash;
    int          magnitude;
    hash = mix(
        seed ^ mix(
            kind * 32'h9e37_79b9 + attr * 32'h85eb_ca6b + row * 32'hc2b2_ae35 +
                          feature * 32'h27d4_eb2f + 32'h1656_67b1)
    );
    if ((hash & 32'hf) == 0) begin
      magnitude = 12000 + int'((hash >> 8) % 20000);
    end else begin
      magnitude = int'((hash >> 8) % 1500);
    end
    return ((hash >> 4) & 1) != 0 ? -magnitude : magnitude;
  endfunction

  function automatic int sat16(input longint value);
    if (value > 32767) begin
      return 32767;
    end else if (value < -32768) begin
      return -32768;
    end
    return int'(value);
  endfunction

  // Exact partial sum of a node group, one feature
  function automatic int group_sum(input tb_cfg_t cfg, input int unsigned group,
                                   input int unsigned codes[GROUP_ATTRS],
                                   input int unsigned feature);
    int sum;
    sum = 0;
    for (int unsigned index = 0; index < cfg.group_size[group]; index++) begin
      sum += embed(cfg.seed, 0, cfg.group_attr[group][index], codes[index], feature);
    end
    return sum;
  endfunction

  // Edge entry feature, saturated
  function automatic int edge_feature(input tb_cfg_t cfg, input int unsigned codes[EDGE_ATTRS],
                                      input int unsigned feature, output bit saturated);
    longint sum;
    sum = 0;
    for (int unsigned attr = 0; attr < cfg.edge_attr_count; attr++) begin
      sum += embed(cfg.seed, 1, attr, codes[attr], feature);
    end
    saturated = (sum > 32767) || (sum < -32768);
    return sat16(sum);
  endfunction

  // One graph as the host wrote it
  class tb_graph;
    int unsigned nodes;
    int unsigned edges;
    int unsigned slots;
    int unsigned rowptr[MAX_NODES+1];
    int unsigned colidx[MAX_EDGES];
    int unsigned node_code[MAX_NODES][NODE_ATTRS];
    int unsigned edge_code[MAX_EDGES][EDGE_ATTRS];
    longint unsigned address[4];
    // Beats answered with an error: array, beat, response
    int error_array = -1;
    int error_beat = -1;
    axi_resp_e error_resp = RESP_SLVERR;

    function int unsigned beats(input int unsigned array);
      case (array)
        ArrayRowptr: return (nodes + 32) / 32;
        ArrayColidx: return (edges + 31) / 32;
        ArrayNode: return (nodes + 1) / 2;
        default: return (edges + 7) / 8;
      endcase
    endfunction

    // Beat of an array, padded with noise past its end
    function logic [WORD_W-1:0] beat_data(input int unsigned array, input int unsigned beat);
      logic [WORD_W-1:0] data;
      for (int unsigned half = 0; half < word_lanes; half++) begin
        data[16*half+:16] = 16'($urandom);
      end
      for (int unsigned lane = 0; lane < word_lanes; lane++) begin
        int unsigned element;
        case (array)
          ArrayRowptr: begin
            element = beat * 32 + lane;
            if (element <= nodes) data[16*lane+:16] = 16'(rowptr[element]);
          end
          ArrayColidx: begin
            element = beat * 32 + lane;
            if (element < edges) data[16*lane+:16] = 16'(colidx[element]);
          end
          ArrayNode: begin
            element = beat * 2 + lane / 16;
            if (element < nodes) data[16*lane+:16] = 16'(node_code[element][lane%16]);
          end
          default: begin
            element = beat * 8 + lane / 4;
            if (element < edges) data[16*lane+:16] = 16'(edge_code[element][lane%4]);
          end
        endcase
      end
      return data;
    endfunction
  endclass

  // What the edge processor must make of one graph
  class tb_result;
    err_code_e       code;
    longint unsigned detail;
    // Fill errors when no check fails: nodes that may be reported
    bit              fill_node     [MAX_NODES];
    bit              fill_fault;
    err_code_e       fill_code;
    // Tables of a graph that passes, in graph numbering
    int              slot_of_edge  [MAX_EDGES];
    int unsigned     source_of_edge[MAX_EDGES];
    int unsigned     combo         [MAX_SLOTS] [EDGE_ATTRS];
    int unsigned     used;
    int unsigned     in_degree     [MAX_NODES];
    bit              overflow;
  endclass

  // Run the checks in stream order and build the tables
  function automatic tb_result reference(input tb_graph graph, input tb_cfg_t cfg);
    tb_result result;
    int unsigned row_of[MAX_EDGES];
    bit failed;
    result = new();
    result.code = ERR_NONE;
    result.detail = 0;
    result.used = 0;
    result.fill_fault = 0;
    for (int unsigned node = 0; node < MAX_NODES; node++) begin
      result.in_degree[node] = 0;
      result.fill_node[node] = 0;
    end
    failed = 0;

    // Row pointer
    for (int unsigned beat = 0; beat < graph.beats(ArrayRowptr) && !failed; beat++) begin
      if (graph.error_array == ArrayRowptr && graph.error_beat == int'(beat)) begin
        result.code = (graph.error_resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
        result.detail = (graph.address[ArrayRowptr] + beat) & 32'hffff_ffff;
        failed = 1;
        break;
      end
      for (
          int unsigned index = beat * 32; index < beat * 32 + 32 && index <= graph.nodes; index++
      ) begin
        if (index == 0 && graph.rowptr[0] != 0) begin
          result.code = ERR_ROWPTR_START;
        end else if (index != 0 && graph.rowptr[index] < graph.rowptr[index-1]) begin
          result.code = ERR_ROWPTR_ORDER;
        end else if (index == graph.nodes && graph.rowptr[index] != graph.edges) begin
          result.code = ERR_ROWPTR_END;
        end
        if (result.code != ERR_NONE) begin
          result.detail = index;
          failed = 1;
          break;
        end
      end
    end

    // Rows of the edges
    if (!failed) begin
      for (int unsigned source = 0; source < graph.nodes; source++) begin
        for (
            int unsigned edge_index = graph.rowptr[source];
            edge_index < graph.rowptr[source+1];
            edge_index++
        ) begin
          row_of[edge_index] = source;
        end
      end
    end

    // Column indices
    for (int unsigned beat = 0; beat < graph.beats(ArrayColidx) && !failed; beat++) begin
      if (graph.error_array == ArrayColidx && graph.error_beat == int'(beat)) begin
        result.code = (graph.error_resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
        result.detail = (graph.address[ArrayColidx] + beat) & 32'hffff_ffff;
        failed = 1;
        break;
      end
      for (
          int unsigned edge_index = beat * 32;
          edge_index < beat * 32 + 32 && edge_index < graph.edges;
          edge_index++
      ) begin
        bit first;
        first = (edge_index == graph.rowptr[row_of[edge_index]]);
        if (graph.colidx[edge_index] >= graph.nodes) begin
          result.code = ERR_COL_RANGE;
        end else if (!first && graph.colidx[edge_index] <= graph.colidx[edge_index-1]) begin
          result.code = ERR_COL_ORDER;
        end
        if (result.code != ERR_NONE) begin
          result.detail = edge_index;
          failed = 1;
          break;
        end
      end
    end

    // Node attribute codes
    for (int unsigned beat = 0; beat < graph.beats(ArrayNode) && !failed; beat++) begin
      if (graph.error_array == ArrayNode && graph.error_beat == int'(beat)) begin
        result.code = (graph.error_resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
        result.detail = (graph.address[ArrayNode] + beat) & 32'hffff_ffff;
        failed = 1;
        break;
      end
      for (int unsigned node = beat * 2; node < beat * 2 + 2 && node < graph.nodes; node++) begin
        for (int unsigned attr = 0; attr < cfg.node_attr_count; attr++) begin
          if (graph.node_code[node][attr] >= cfg.node_vocab[attr]) begin
            result.code = ERR_NODE_CODE;
          end
        end
        if (result.code != ERR_NONE) begin
          result.detail = node;
          failed = 1;
          break;
        end
      end
    end

    // Edge attribute codes and slots
    for (int unsigned beat = 0; beat < graph.beats(ArrayEdge) && !failed; beat++) begin
      if (graph.error_array == ArrayEdge && graph.error_beat == int'(beat)) begin
        result.code = (graph.error_resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
        result.detail = (graph.address[ArrayEdge] + beat) & 32'hffff_ffff;
        failed = 1;
        break;
      end
      for (
          int unsigned edge_index = beat * 8;
          edge_index < beat * 8 + 8 && edge_index < graph.edges;
          edge_index++
      ) begin
        int found;
        for (int unsigned attr = 0; attr < cfg.edge_attr_count; attr++) begin
          if (graph.edge_code[edge_index][attr] >= cfg.edge_vocab[attr]) begin
            result.code = ERR_EDGE_CODE;
          end
        end
        if (result.code == ERR_NONE) begin
          found = -1;
          for (int unsigned slot = 0; slot < result.used; slot++) begin
            bit same;
            same = 1;
            for (int unsigned attr = 0; attr < cfg.edge_attr_count; attr++) begin
              if (result.combo[slot][attr] != graph.edge_code[edge_index][attr]) same = 0;
            end
            if (same) found = slot;
          end
          if (found < 0) begin
            if (result.used == graph.slots) begin
              result.code = ERR_SLOT_OVERFLOW;
            end else begin
              for (int unsigned attr = 0; attr < EDGE_ATTRS; attr++) begin
                result.combo[result.used][attr] =
                    (attr < cfg.edge_attr_count) ? graph.edge_code[edge_index][attr] : 0;
              end
              found = result.used;
              result.used++;
            end
          end
          result.slot_of_edge[edge_index]   = found;
          result.source_of_edge[edge_index] = row_of[edge_index];
        end
        if (result.code != ERR_NONE) begin
          result.detail = edge_index;
          failed = 1;
          break;
        end
        result.in_degree[graph.colidx[edge_index]]++;
      end
    end

    // Fill errors count only when every check passes, and then every node was looked up
    if (!failed && cfg.node_attr_count != 0 && error_node_group >= 0 &&
        error_node_group < int'(cfg.group_count)) begin
      for (int unsigned node = 0; node < graph.nodes; node++) begin
        if (int'(graph.node_code[node][cfg.group_attr[error_node_group][0]]) == error_node_code)
        begin
          result.fill_node[node] = 1;
          result.fill_fault = 1;
          result.fill_code = (error_node_status == CACHE_SLVERR) ? ERR_FILL_SLVERR : ERR_FILL_DECERR;
        end
      end
    end

    // Node encodings saturate
    result.overflow = 0;
    if (!failed) begin
      for (int unsigned node = 0; node < graph.nodes; node++) begin
        for (int unsigned feature = 0; feature < cfg.node_width; feature++) begin
          longint total;
          total = 0;
          for (
              int unsigned group = 0; group < cfg.group_count && cfg.node_attr_count != 0; group++
          ) begin
            int unsigned codes[GROUP_ATTRS];
            for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
              codes[index] = (index < cfg.group_size[group]) ?
                  graph.node_code[node][cfg.group_attr[group][index]] : 0;
            end
            total += group_sum(cfg, group, codes, feature);
          end
          if (total > 32767 || total < -32768) result.overflow = 1;
        end
      end
    end
    return result;
  endfunction

  // Node encoding word of a valid graph's node, INT16 features 32w..32w+31
  function automatic logic [WORD_W-1:0] node_word(input tb_graph graph, input tb_cfg_t cfg,
                                                  input int unsigned node, input int unsigned word);
    logic [WORD_W-1:0] data;
    data = '0;
    for (int unsigned lane = 0; lane < word_lanes; lane++) begin
      int unsigned feature;
      longint total;
      feature = 32 * word + lane;
      total   = 0;
      if (feature < cfg.node_width && cfg.node_attr_count != 0) begin
        for (int unsigned group = 0; group < cfg.group_count; group++) begin
          int unsigned codes[GROUP_ATTRS];
          for (int unsigned index = 0; index < GROUP_ATTRS; index++) begin
            codes[index] = (index < cfg.group_size[group]) ?
                graph.node_code[node][cfg.group_attr[group][index]] : 0;
          end
          total += group_sum(cfg, group, codes, feature);
        end
      end
      data[16*lane+:16] = 16'(sat16(total));
    end
    return data;
  endfunction

  // Degree scalars, computed in floating point
  function automatic int round_even(input real value);
    real floor_value;
    real fraction;
    floor_value = $floor(value);
    fraction = value - floor_value;
    if (fraction > 0.5) return int'(floor_value) + 1;
    if (fraction < 0.5) return int'(floor_value);
    return (int'(floor_value) % 2 == 0) ? int'(floor_value) : int'(floor_value) + 1;
  endfunction

  function automatic logic [SCALAR_WORD_W-1:0] scalar_word(input int unsigned degree);
    int unsigned clamped;
    int inv_sqrt;
    int inv;
    int log1p;
    clamped = (degree == 0) ? 1 : degree;
    inv_sqrt = round_even(16384.0 / $sqrt(real'(clamped)));
    inv = round_even(16384.0 / real'(clamped));
    log1p = round_even(2048.0 * $ln(real'(degree) + 1.0));
    return {16'(degree), 16'(log1p), 16'(inv), 16'(inv_sqrt)};
  endfunction

endpackage

// Program and table checks

module pgn_cmd_program_check
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Program header
    input  program_header_t                     header,
    input  logic                                header_capture,
    output logic                                header_format_bad,
    output logic                                header_footprint_bad,
    output logic                                header_width_bad,
    output logic                                header_image_bad,
    output logic            [TOTAL_TILES_W-1:0] total_tiles,

    // Pass and table words as they arrive
    input logic                            pass_clear,
    input logic                            pass_valid,
    input logic                            table_clear,
    input logic                            table_valid,
    input logic      [         WORD_W-1:0] response_data,
    input logic      [MEM_REQ_BEATS_W-2:0] response_beat,
    input axi_resp_e                       response_resp,
    input logic                            commit,

    // Results
    output logic [    PASS_W-1:0] passes_received,
    output logic [    PASS_W-1:0] marks_seen,
    output logic                  marks_bad,
    output logic                  pass_width_bad,
    output logic                  pass_bus_bad,
    output logic                  table_last,
    output logic                  table_differs,
    output logic                  table_bus_bad,
    output logic                  table_config_bad,
    output logic                  node_width_bad,
    output logic [           7:0] node_width,
    output logic [MAX_LAYERS-1:0] conv_layers
);

  localparam int unsigned TableWords = JOB_WORDS - JOB_WORD_TABLE;
  localparam int unsigned TableIndexW = $clog2(TableWords);
  localparam int unsigned CompareChunks = 16;
  localparam int unsigned ChunkW = WORD_W / CompareChunks;

  // Header
  logic                                         header_tile_big;
  logic       [     MAX_LAYERS-1:0][      12:0] layer_tiles;
  logic       [                7:0]             width_limit;

  // Passes
  logic                                         pass_valid_a;
  logic       [                7:0]             pass_in_width_a;
  logic       [                7:0]             pass_out_width_a;
  logic                                         pass_layer_end_a;
  pass_t                                        pass_word;
  logic       [MEM_REQ_BEATS_W-2:0]             pass_beat_a;
  logic                                         pass_error_a;
  logic       [     MAX_PASSES-1:0]             routed_passes;
  logic       [     MAX_PASSES-1:0]             marked_passes;
  logic       [     MAX_PASSES-1:0][PASS_W-1:0] marks_before;
  logic                                         pass_valid_b;
  logic                                         pass_width_bad_b;
  logic                                         pass_mark_b;
  logic                                         pass_last_b;
  logic                                         pass_error_b;
  logic                                         pass_format_a;
  logic                                         pass_acc_bad_a;
  logic                                         pass_in_place_bad_a;
  logic                                         pass_format_b;
  logic                                         pass_format_bad;
  logic                                         last_marked;

  // Table words and the previous job's
  logic                                         table_valid_a;
  logic       [         WORD_W-1:0]             table_a;
  logic       [    TableIndexW-1:0]             table_beat_a;
  logic                                         table_error_a;
  logic                                         table_valid_b;
  logic       [  CompareChunks-1:0]             table_diff_b;
  logic       [    TableIndexW-1:0]             table_received;
  logic       [     TableWords-1:0][WORD_W-1:0] previous_table;
  logic       [     TableWords-1:0][WORD_W-1:0] candidate_table;
  logic       [         WORD_W-1:0]             table_word0;
  table_cfg_t                                   table_cfg;
  logic                                         table_config_found;
  logic                                         node_width_found;

  function automatic logic response_ok(input axi_resp_e resp);
    return (resp == RESP_OKAY) || (resp == RESP_EXOKAY);
  endfunction

  // Largest width of a region
  assign width_limit = {header.region_wpn[2:0], 5'd0};

  // Header fields that make the program unreadable
  always_comb begin
    header_format_bad = (header.magic != PROGRAM_MAGIC) ||
        (header.version != PROGRAM_VERSION) ||
        (header.num_passes == '0) || (header.num_passes > 8'(MAX_PASSES)) ||
        (header.num_regions < 8'd2) || (header.num_regions > 8'(MAX_REGIONS)) ||
        (header.region_wpn == '0) || (header.region_wpn > 8'(MAX_WPN)) ||
        (header.num_layers == '0) || (header.num_layers > 8'(MAX_LAYERS)) ||
        (header.out_kind > OUT_GRAPH) || (header.out_region >= header.num_regions);
  end

  // Regions plus the load and drain regions within the feature memory
  always_comb begin
    case (header.region_wpn)
      8'd1: header_footprint_bad = header.num_regions > 8'd14;
      8'd2: header_footprint_bad = header.num_regions > 8'd6;
      8'd3: header_footprint_bad = header.num_regions > 8'd3;
      default: header_footprint_bad = header.num_regions > 8'd2;
    endcase
  end

  assign header_width_bad = (header.out_width == '0) || (header.out_width > 8'(MAX_FEATURES)) ||
      (header.out_width > width_limit);

  // Image sizes of the layers in use
  always_comb begin
    header_tile_big = 1'b0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      if (8'(layer) < header.num_layers &&
          header.layers[layer].image_tiles > 13'(MAX_IMAGE_TILES)) begin
        header_tile_big = 1'b1;
      end
    end
  end

  // Table word 0 fields
  assign table_cfg = table_cfg_t'({{(TableWords - 1) * WORD_W{1'b0}}, table_word0});

  always_comb begin
    table_config_found = (table_cfg.node_attr_count > 8'(NODE_ATTRS)) ||
        (table_cfg.edge_attr_count > 8'(EDGE_ATTRS)) || (table_cfg.edge_row_words == '0) ||
        (table_cfg.edge_row_words > 8'(MAX_EDGE_WORDS));
    if (table_cfg.node_attr_count != '0) begin
      if ((table_cfg.group_count == '0) || (table_cfg.group_count > 8'(NODE_GROUPS))) begin
        table_config_found = 1'b1;
      end
      for (int unsigned group = 0; group < NODE_GROUPS; group++) begin
        if (8'(group) < table_cfg.group_count) begin
          if ((table_cfg.groups[group].count == '0) ||
              (table_cfg.groups[group].count > 3'(GROUP_ATTRS))) begin
            table_config_found = 1'b1;
          end
          for (int unsigned attr = 0; attr < GROUP_ATTRS; attr++) begin
            if (3'(attr) < table_cfg.groups[group].count &&
                8'(table_cfg.groups[group].attrs[attr]) >= table_cfg.node_attr_count) begin
              table_config_found = 1'b1;
            end
          end
        end
      end
    end
  end

  assign node_width_found = (table_cfg.node_width == '0) ||
      (table_cfg.node_width > 8'(MAX_FEATURES)) || (table_cfg.node_width > width_limit);

  assign header_image_bad = header_tile_big || (total_tiles > TOTAL_TILES_W'(WBUF_TILES));
  // A field out of range counts with the layer marks as a format error
  assign marks_bad = (marks_seen != PASS_W'(header.num_layers)) || !last_marked || pass_format_bad;
  assign table_last = table_valid_a && (table_received == TableIndexW'(TableWords - 1));
  assign node_width = table_cfg.node_width;

  // Sum the image sizes of the layers in use
  always_ff @(posedge clk) begin
    if (header_capture) begin
      for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
        layer_tiles[layer] <= (8'(layer) < header.num_layers) ?
            header.layers[layer].image_tiles : '0;
      end
    end
  end

  always_comb begin
    total_tiles = '0;
    for (int unsigned layer = 0; layer < MAX_LAYERS; layer++) begin
      total_tiles = total_tiles + TOTAL_TILES_W'(layer_tiles[layer]);
    end
  end

  // Routed passes and layer marks by pass index, then the layers that route
  always_ff @(posedge clk) begin
    if (!rst_n || pass_clear) begin
      routed_passes <= '0;
      marked_passes <= '0;
    end else if (pass_valid && response_beat < (MEM_REQ_BEATS_W - 1)'(MAX_PASSES)) begin
      routed_passes[response_beat[PASS_W-1:0]] <= pass_word.route_en;
      marked_passes[response_beat[PASS_W-1:0]] <= pass_word.layer_end;
    end
  end

  // Count the marks ahead of each pass in a stage of its own, because the count
  // and the decode together miss the clock. The layers settle two cycles after the
  // last pass word, long before the job is handed on.
  always_ff @(posedge clk) begin
    for (int unsigned pass = 0; pass < MAX_PASSES; pass++) begin
      marks_before[pass] <= PASS_W'($countones(marked_passes & MAX_PASSES'((64'(1) << pass) - 1)));
    end
  end

  always_ff @(posedge clk) begin
    conv_layers <= '0;
    for (int unsigned pass = 0; pass < MAX_PASSES; pass++) begin
      if (routed_passes[pass] && marks_before[pass] < PASS_W'(MAX_LAYERS)) begin
        conv_layers[marks_before[pass][LAYER_W-1:0]] <= 1'b1;
      end
    end
  end

  // Pass checks, one pass word a cycle in any order
  assign pass_word = pass_t'(response_data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_a <= 1'b0;
      pass_valid_b <= 1'b0;
    end else begin
      pass_valid_a <= pass_valid;
      pass_valid_b <= pass_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    pass_in_width_a <= pass_word.in_width;
    pass_out_width_a <= pass_word.out_width;
    pass_layer_end_a <= pass_word.layer_end;
    pass_beat_a <= response_beat;
    pass_error_a <= !response_ok(response_resp);
    pass_format_a <= (pass_word.msg_len > 4'(MSG_OPS)) || (pass_word.upd_len > 4'(UPD_OPS)) ||
        (pass_word.aggregator > AGG_STD) || (pass_word.pool == 2'd3) ||
        (8'(pass_word.gemm_in_region) >= header.num_regions) ||
        (8'(pass_word.gemm_out_region) >= header.num_regions) ||
        (8'(pass_word.src_region) >= header.num_regions) ||
        (8'(pass_word.dst_region) >= header.num_regions) ||
        (8'(pass_word.out_region) >= header.num_regions) ||
        (pass_word.gemm_en && !pass_word.gemm_in_gvec && pass_word.pool == POOL_NONE &&
         pass_word.gemm_in_region == pass_word.gemm_out_region) ||
        (pass_word.route_en && (pass_word.out_region == pass_word.src_region ||
                                pass_word.out_region == pass_word.dst_region)) ||
        (pass_word.gemm_en && !pass_word.gemm_in_gvec && pass_word.pool == POOL_NONE &&
         (pass_word.route_en || pass_word.upd_len != '0) &&
         pass_word.out_region == pass_word.gemm_in_region);

    // Check accumulating and in-place passes. Only a pass with a GEMM stage has an output
    // region, so a route-only pass may name any region in gemm_out_region. The bypass
    // update of a pooling or graph-vector pass writes the graph vector store.
    pass_acc_bad_a <= pass_word.gemm_acc && (!pass_word.gemm_en ||
        (pass_word.pool != POOL_NONE) || pass_word.gemm_in_gvec ||
        (pass_word.gemm_shift > 6'(GEMM_ACC_MAX_SHIFT)));
    pass_in_place_bad_a <= pass_word.gemm_en &&
        (pass_word.out_region == pass_word.gemm_out_region) && (pass_word.route_en ||
        ((pass_word.upd_len != '0) && (pass_word.pool == POOL_NONE) && !pass_word.gemm_in_gvec &&
         (pass_word.gemm_acc || (pass_word.dst_region != pass_word.out_region))));

    pass_width_bad_b <= (pass_in_width_a == '0) || (pass_in_width_a > 8'(MAX_FEATURES)) ||
        (pass_in_width_a > width_limit) || (pass_out_width_a == '0) ||
        (pass_out_width_a > 8'(MAX_FEATURES)) || (pass_out_width_a > width_limit);
    pass_mark_b <= pass_layer_end_a;
    pass_last_b <= (8'(pass_beat_a) == header.num_passes - 1'b1);
    pass_error_b <= pass_error_a;
    pass_format_b <= pass_format_a || pass_in_place_bad_a || pass_acc_bad_a;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passes_received <= '0;
      marks_seen      <= '0;
      last_marked     <= 1'b0;
      pass_width_bad  <= 1'b0;
      pass_bus_bad    <= 1'b0;
      pass_format_bad <= 1'b0;
    end else if (pass_clear) begin
      passes_received <= '0;
      marks_seen      <= '0;
      last_marked     <= 1'b0;
      pass_width_bad  <= 1'b0;
      pass_bus_bad    <= 1'b0;
      pass_format_bad <= 1'b0;
    end else begin
      if (pass_valid) begin
        passes_received <= passes_received + 1'b1;
      end
      if (pass_valid_b) begin
        marks_seen      <= marks_seen + PASS_W'(pass_mark_b);
        last_marked     <= last_marked || (pass_last_b && pass_mark_b);
        pass_width_bad  <= pass_width_bad || pass_width_bad_b;
        pass_bus_bad    <= pass_bus_bad || pass_error_b;
        pass_format_bad <= pass_format_bad || pass_format_b;
      end
    end
  end

  // Table words against the previous job's, chunk by chunk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_valid_a <= 1'b0;
      table_valid_b <= 1'b0;
    end else begin
      table_valid_a <= table_valid;
      table_valid_b <= table_valid_a;
    end
  end

  always_ff @(posedge clk) begin
    table_a       <= response_data;
    table_beat_a  <= TableIndexW'(response_beat);
    table_error_a <= !response_ok(response_resp);
    if (table_valid_a) begin
      for (int unsigned chunk = 0; chunk < CompareChunks; chunk++) begin
        table_diff_b[chunk] <= table_a[chunk*ChunkW+:ChunkW] !=
            previous_table[table_beat_a][chunk*ChunkW+:ChunkW];
      end
      candidate_table[table_beat_a] <= table_a;
      if (table_beat_a == '0) begin
        table_word0 <= table_a;
      end
    end

    // The previous job's words change only when a job is accepted
    if (commit) begin
      previous_table <= candidate_table;
    end
    table_config_bad <= table_config_found;
    node_width_bad   <= node_width_found;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_received <= '0;
      table_differs  <= 1'b0;
      table_bus_bad  <= 1'b0;
    end else if (table_clear) begin
      table_received <= '0;
      table_differs  <= 1'b0;
      table_bus_bad  <= 1'b0;
    end else begin
      if (table_valid_a) begin
        table_received <= table_received + 1'b1;
        table_bus_bad  <= table_bus_bad || table_error_a;
      end
      if (table_valid_b) begin
        table_differs <= table_differs || (table_diff_b != '0);
      end
    end
  end

  // Fields the checks do not use
  logic unused_check;
  assign unused_check = ^{table_cfg.reserved_e, table_cfg.edge_tables, table_cfg.node_tables,
                          table_cfg.reserved, table_cfg.reserved_b, pass_word.reserved,
                          pass_word.upd_ops, pass_word.msg_ops, pass_word.agg_shift,
                          pass_word.edge_chunk, pass_word.const_tile,
                          pass_word.weight_tile, header.reserved,
                          header.reserved_b, header.reserved_c};

endmodule

// Graph array checker

module pgn_edge_csr
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               start,
    input  logic                               cancel,
    input  load_graph_t  [GRAPHS_PER_WAVE-1:0] graphs,
    // The checks use the node attribute fields of the configuration only
    /* verilator lint_off UNUSEDSIGNAL */
    input  edge_cfg_t                          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [GRAPHS_PER_WAVE-1:0] stream_faulted,
    input  logic                               beat_valid,
    output logic                               beat_ready,
    input  stream_beat_t                       beat,
    output logic                               node_valid,
    input  logic                               node_ready,
    output node_item_t                         node,
    output logic                               edge_valid,
    output edge_item_t                         edge_item,
    output fault_t                             fault,
    output logic                               busy
);

  localparam int unsigned LaneW = $clog2(COLIDX_PER_BEAT);
  localparam int unsigned RowIndexW = NODE_W + 1;
  localparam int unsigned PairCountW = 2;

  typedef enum logic [1:0] {
    CSR_RUN      = 2'd0,
    CSR_ROW_PREP = 2'd1,
    CSR_ROW_INIT = 2'd2,
    CSR_END      = 2'd3
  } csr_state_e;

  csr_state_e                                         state;
  logic                                               end_graph;
  logic        [             LaneW-1:0]               lane;
  logic                                               graph;
  // The slot fields of the graph are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  load_graph_t                                        current;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                               faulted;
  logic                                               error_beat;
  logic                                               pop;
  logic                                               graph_pop;

  // Row pointer
  logic        [    ROWPTR_ENTRIES-1:0][ROWPTR_W-1:0] rowptr;
  logic        [                  15:0]               rowptr_last;
  logic                                               rowptr_fail;
  err_code_e                                          rowptr_code;
  logic        [              NODE_W:0]               rowptr_index;
  logic        [         MAX_NODES-1:0]               nonempty;
  logic        [      NODE_COUNT_W-1:0]               rowptr_nodes;

  // Column indices and the row walk
  logic        [            NODE_W-1:0]               row;
  logic        [          ROWPTR_W-1:0]               row_end;
  logic                                               first_in_row;
  logic        [                  15:0]               previous_destination;
  logic        [            EDGE_W-1:0]               column_edge;
  logic        [                  15:0]               destination;
  logic                                               range_fail;
  logic                                               order_fail;
  logic                                               column_fail;
  logic                                               column_last;
  logic                                               row_done;
  logic        [            NODE_W-1:0]               next_row;
  logic                                               column_step;

  // Node attributes
  logic        [            NODE_W-1:0]               node_index;
  logic        [        NODE_ATTRS-1:0][  CODE_W-1:0] node_codes;
  logic                                               node_fail;
  logic                                               node_last;

  // Edge attributes and the endpoint buffer
  logic        [            EDGE_W-1:0]               attr_edge;
  logic                                               attr_last;
  logic                                               edge_step;
  logic        [    EDGES_PER_BEAT-1:0][  PAIR_W-1:0] pair_collect;
  logic                                               pair_write;
  logic        [$clog2(PAIR_WORDS)-1:0]               pair_write_address;
  logic        [       PAIR_WORD_W-1:0]               pair_write_data;
  logic                                               pair_fetch_on;
  logic        [  $clog2(PAIR_WORDS):0]               pair_fetch_index;
  logic        [  $clog2(PAIR_WORDS):0]               pair_fetch_beats;
  logic                                               pair_read;
  logic                                               pair_returning;
  logic        [       PAIR_WORD_W-1:0]               pair_rdata;
  logic        [       PAIR_WORD_W-1:0]               pair_queue           [2];
  logic                                               pair_head;
  logic        [        PairCountW-1:0]               pair_count;
  logic                                               pair_pop;
  logic                                               graph_begin;

  assign graph = beat.graph;
  assign current = graphs[graph];
  assign faulted = stream_faulted[graph];
  assign error_beat = (beat.resp == RESP_SLVERR) || (beat.resp == RESP_DECERR);
  assign graph_begin = beat_valid && (state == CSR_RUN) && (beat.array == ARRAY_ROWPTR) &&
      (beat.index == '0);

  // Row pointer checks of a whole beat
  always_comb begin
    rowptr_fail  = 1'b0;
    rowptr_code  = ERR_NONE;
    rowptr_index = '0;
    for (int signed entry = ROWPTR_PER_BEAT - 1; entry >= 0; entry--) begin
      logic [15:0] value;
      logic [15:0] previous;
      logic [31:0] index;
      logic        start_fail;
      logic        order_fail_entry;
      logic        end_fail;
      value            = beat.data[16*entry+:16];
      previous         = (entry == 0) ? rowptr_last : beat.data[16*(entry-1)+:16];
      index            = 32'(beat.index) * ROWPTR_PER_BEAT + entry;
      start_fail       = (index == 0) && (value != '0);
      order_fail_entry = (index != 0) && (value < previous);
      end_fail         = (index == 32'(current.num_nodes)) && (value != 16'(current.num_edges));
      if ((index <= 32'(current.num_nodes)) && (start_fail || order_fail_entry || end_fail)) begin
        rowptr_fail = 1'b1;
        rowptr_index = (NODE_W + 1)'(index);
        rowptr_code  = start_fail ? ERR_ROWPTR_START :
            (order_fail_entry ? ERR_ROWPTR_ORDER : ERR_ROWPTR_END);
      end
    end
  end

  // Column index checks, one edge a cycle
  assign column_edge = EDGE_W'({beat.index, lane});
  assign destination = beat.data[16*lane+:16];
  assign range_fail  = destination >= 16'(current.num_nodes);
  assign order_fail  = !first_in_row && (destination <= previous_destination);
  assign column_fail = range_fail || order_fail;
  assign column_last = (EDGE_COUNT_W'(column_edge) + 1'b1 == current.num_edges);
  assign row_done    = (ROWPTR_W'(column_edge) + 1'b1 == row_end);

  // Next row with edges after the current one
  always_comb begin
    logic [MAX_NODES-1:0] above;
    above    = ~((64'd2 << row) - 64'd1);
    next_row = '0;
    for (int signed candidate = MAX_NODES - 1; candidate >= 0; candidate--) begin
      if (nonempty[candidate] && above[candidate]) begin
        next_row = NODE_W'(candidate);
      end
    end
  end

  // Node attribute checks
  assign node_index = NODE_W'({beat.index, lane[0]});
  assign node_codes = beat.data[NODE_ATTRS*CODE_W*lane[0]+:NODE_ATTRS*CODE_W];
  assign node_last  = lane[0] || (NODE_COUNT_W'(node_index) + 1'b1 == current.num_nodes);

  always_comb begin
    node_fail = 1'b0;
    for (int unsigned attr = 0; attr < NODE_ATTRS; attr++) begin
      if ((ATTR_COUNT_W'(attr) < cfg.node_attr_count) && (node_codes[attr] >= cfg.node_vocab[attr]))
      begin
        node_fail = 1'b1;
      end
    end
  end

  // Edge attributes
  assign attr_edge = {beat.index, lane[2:0]};
  assign attr_last = (lane[2:0] == 3'd7) || (EDGE_COUNT_W'(attr_edge) + 1'b1 == current.num_edges);

  // Decide what the head beat does this cycle
  always_comb begin
    pop             = 1'b0;
    column_step     = 1'b0;
    edge_step       = 1'b0;
    node_valid      = 1'b0;
    edge_valid      = 1'b0;
    fault           = '0;
    fault.graph     = graph;
    edge_item       = '0;
    edge_item.graph = graph;
    if (state == CSR_END) begin
      edge_valid      = 1'b1;
      edge_item.kind  = ITEM_END;
      edge_item.graph = end_graph;
    end else if (state == CSR_RUN && beat_valid) begin
      if (faulted) begin
        pop = 1'b1;
      end else if (error_beat) begin
        pop = 1'b1;
        if (beat.array == ARRAY_EDGE) begin
          edge_valid       = 1'b1;
          edge_item.kind   = ITEM_ERROR;
          edge_item.code   = (beat.resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
          edge_item.detail = beat.address;
        end else begin
          fault.valid  = 1'b1;
          fault.code   = (beat.resp == RESP_SLVERR) ? ERR_LOAD_SLVERR : ERR_LOAD_DECERR;
          fault.detail = beat.address;
        end
      end else begin
        case (beat.array)
          ARRAY_ROWPTR: begin
            pop          = 1'b1;
            fault.valid  = rowptr_fail;
            fault.code   = rowptr_code;
            fault.detail = 32'(rowptr_index);
          end
          ARRAY_COLIDX: begin
            column_step  = !column_fail;
            pop          = column_fail || column_last || (lane == '1);
            fault.valid  = column_fail;
            fault.code   = range_fail ? ERR_COL_RANGE : ERR_COL_ORDER;
            fault.detail = 32'(column_edge);
          end
          ARRAY_NODE: begin
            node_valid   = !node_fail;
            pop          = node_fail || (node_ready && node_last);
            fault.valid  = node_fail;
            fault.code   = ERR_NODE_CODE;
            fault.detail = 32'(node_index);
          end
          default: begin
            edge_step             = (pair_count != '0);
            edge_valid            = edge_step;
            edge_item.kind        = ITEM_EDGE;
            edge_item.edge_index  = attr_edge;
            edge_item.source      = pair_queue[pair_head][PAIR_W*lane[2:0]+NODE_W+:NODE_W];
            edge_item.destination = pair_queue[pair_head][PAIR_W*lane[2:0]+:NODE_W];
            edge_item.codes       = beat.data[EDGE_ATTRS*CODE_W*lane[2:0]+:EDGE_ATTRS*CODE_W];
            pop                   = edge_step && attr_last;
          end
        endcase
      end
    end
  end

  assign beat_ready     = pop;
  assign graph_pop      = pop && beat.graph_last;
  assign pair_pop       = pop && (beat.array == ARRAY_EDGE) && !faulted && !error_beat;

  // Node handed to the encoder
  assign node.graph     = graph;
  assign node.wave_node = current.node_base + node_index;
  assign node.codes     = node_codes;

  // State and lanes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= CSR_RUN;
      lane      <= '0;
      end_graph <= 1'b0;
    end else if (start || cancel) begin
      state <= CSR_RUN;
      lane  <= '0;
    end else begin
      case (state)
        CSR_RUN: begin
          if (pop) begin
            lane <= '0;
          end else if (column_step || edge_step || (node_valid && node_ready)) begin
            lane <= lane + 1'b1;
          end
          if (graph_pop) begin
            state     <= CSR_END;
            end_graph <= graph;
          end else if (pop && !faulted && !error_beat && (beat.array == ARRAY_ROWPTR) &&
                       beat.array_last && !rowptr_fail && (current.num_edges != '0)) begin
            state <= CSR_ROW_PREP;
          end
        end
        CSR_ROW_PREP: state <= CSR_ROW_INIT;
        CSR_ROW_INIT: state <= CSR_RUN;
        default: state <= CSR_RUN;
      endcase
    end
  end

  // Keep the row pointer for the row walk
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rowptr       <= '0;
      rowptr_last  <= '0;
      rowptr_nodes <= '0;
    end else if (state == CSR_RUN && beat_valid && !faulted && !error_beat &&
                 (beat.array == ARRAY_ROWPTR)) begin
      for (int unsigned entry = 0; entry < ROWPTR_ENTRIES; entry++) begin
        if (32'(beat.index) == entry / ROWPTR_PER_BEAT) begin
          rowptr[entry] <= beat.data[16*(entry%ROWPTR_PER_BEAT)+:ROWPTR_W];
        end
      end
      rowptr_last  <= beat.data[WORD_W-16+:16];
      rowptr_nodes <= current.num_nodes;
    end
  end

  // Rows with edges, then the first of them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty             <= '0;
      row                  <= '0;
      row_end              <= '0;
      first_in_row         <= 1'b0;
      previous_destination <= '0;
    end else if (state == CSR_ROW_PREP) begin
      for (int unsigned source = 0; source < MAX_NODES; source++) begin
        nonempty[source] <= (NODE_COUNT_W'(source) < rowptr_nodes) &&
            (rowptr[source+1] != rowptr[source]);
      end
    end else if (state == CSR_ROW_INIT) begin
      logic [NODE_W-1:0] first;
      first = '0;
      for (int signed candidate = MAX_NODES - 1; candidate >= 0; candidate--) begin
        if (nonempty[candidate]) begin
          first = NODE_W'(candidate);
        end
      end
      row          <= first;
      row_end      <= rowptr[RowIndexW'(first)+1'b1];
      first_in_row <= 1'b1;
    end else if (column_step) begin
      previous_destination <= destination;
      first_in_row         <= row_done;
      if (row_done) begin
        row     <= next_row;
        row_end <= rowptr[RowIndexW'(next_row)+1'b1];
      end
    end
  end

  // Collect endpoints, eight edges to a buffer word
  assign pair_write = column_step && (lane[2:0] == 3'd7 || column_last);
  assign pair_write_address = column_edge[EDGE_W-1:3];

  always_comb begin
    logic [EDGES_PER_BEAT-1:0][PAIR_W-1:0] word;
    word = pair_collect;
    word[lane[2:0]] = {row, destination[NODE_W-1:0]};
    pair_write_data = word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_collect <= '0;
    end else if (column_step) begin
      pair_collect[lane[2:0]] <= {row, destination[NODE_W-1:0]};
    end
  end

  // Read the endpoints back ahead of the edge attribute beats
  assign pair_read = pair_fetch_on && (pair_fetch_index < pair_fetch_beats) &&
      ((PairCountW'(pair_returning) + pair_count) < PairCountW'(2));

  pgn_ram_sp #(
      .WORDS(PAIR_WORDS),
      .WIDTH(PAIR_WORD_W)
  ) u_pairs (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pair_write || pair_read),
      .we   (pair_write),
      .addr (pair_write ? pair_write_address : pair_fetch_index[$clog2(PAIR_WORDS)-1:0]),
      .wdata(pair_write_data),
      .rdata(pair_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_fetch_on    <= 1'b0;
      pair_fetch_index <= '0;
      pair_fetch_beats <= '0;
      pair_returning   <= 1'b0;
      pair_head        <= 1'b0;
      pair_count       <= '0;
    end else if (start || cancel || graph_begin) begin
      pair_fetch_on    <= 1'b0;
      pair_fetch_index <= '0;
      pair_returning   <= 1'b0;
      pair_head        <= 1'b0;
      pair_count       <= '0;
    end else begin
      if (pair_write && column_last) begin
        pair_fetch_on    <= 1'b1;
        pair_fetch_beats <= ($clog2(PAIR_WORDS) + 1)'((current.num_edges + 11'd7) >> 3);
      end
      pair_returning <= pair_read;
      if (pair_read) begin
        pair_fetch_index <= pair_fetch_index + 1'b1;
      end
      if (pair_returning && !pair_pop) begin
        pair_count <= pair_count + 1'b1;
      end else if (pair_pop && !pair_returning) begin
        pair_count <= pair_count - 1'b1;
      end
      if (pair_pop) begin
        pair_head <= !pair_head;
      end
    end
  end

  // Returning words go behind the head
  always_ff @(posedge clk) begin
    if (pair_returning) begin
      pair_queue[pair_head^(pair_count!='0)] <= pair_rdata;
    end
  end

  assign busy = (state != CSR_RUN) || beat_valid;

endmodule

// Graph window, wave forming and dispatch

module pgn_cmd_window
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES
) (
    input logic clk,
    input logic rst_n,

    // Graphs of the current job, in index order
    input  logic          insert_valid,
    output logic          insert_ready,
    input  window_graph_t insert_graph,
    input  logic          prog_slot,
    input  logic          input_done,
    input  logic          hold,

    // Graphs taken back when the job fails
    input  logic        flush,
    output logic        flush_valid,
    input  logic        flush_ready,
    output logic [31:0] flush_index,
    output logic        empty,

    // Engines
    output logic  [ENGINES-1:0] wave_valid,
    input  logic  [ENGINES-1:0] wave_ready,
    output wave_t               wave,
    output logic                dispatched,
    output logic                dispatched_slot,
    output logic                dispatched_pair
);

  localparam int unsigned Depth = WINDOW_DEPTH;
  localparam int unsigned EngineIndexW = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  logic          [       Depth-1:0]                   valid;
  window_graph_t [       Depth-1:0]                   graph;
  logic          [   VERSION_W-1:0]                   version;
  logic          [       Depth-1:0][NODE_COUNT_W-1:0] nodes;
  logic          [       Depth-1:0][EDGE_COUNT_W-1:0] edges;
  logic          [       Depth-1:0][SLOT_COUNT_W-1:0] slots;

  logic                                               decision_valid;
  logic          [   VERSION_W-1:0]                   decision_version;
  logic          [       Depth-1:0]                   largest;
  logic          [       Depth-1:0]                   partner;
  logic                                               partner_found;

  logic                                               insert_take;
  logic          [       Depth-1:0]                   insert_select;
  logic                                               form;
  window_graph_t                                      largest_graph;
  window_graph_t                                      partner_graph;
  window_graph_t                                      first_graph;
  window_graph_t                                      second_graph;

  logic                                               wave_pending;
  logic          [     ENGINES-1:0]                   engine_grant;
  logic                                               engine_grant_valid;
  logic          [EngineIndexW-1:0]                   engine_index;
  logic                                               wave_take;

  logic                                               flush_wave;
  logic                                               flush_second;
  logic          [       Depth-1:0]                   flush_select;
  logic                                               flush_take;

  for (genvar entry = 0; entry < Depth; entry++) begin : g_fields
    assign nodes[entry] = graph[entry].graph.num_nodes;
    assign edges[entry] = graph[entry].graph.num_edges;
    assign slots[entry] = graph[entry].graph.num_slots;
  end

  // Rank and pair the window
  pgn_cmd_pair u_pair (
      .clk(clk),
      .rst_n(rst_n),
      .valid(valid),
      .nodes(nodes),
      .edges(edges),
      .slots(slots),
      .version(version),
      .decision_valid(decision_valid),
      .decision_version(decision_version),
      .largest(largest),
      .partner(partner),
      .partner_found(partner_found)
  );

  // Insert into the lowest free entry
  assign insert_select = ~valid & (valid + 1'b1);
  assign insert_ready = rst_n && !flush && (valid != '1);
  assign insert_take = insert_valid && insert_ready;

  // Form a wave from a full window, or from what is left at the end of the job
  assign form = decision_valid && (decision_version == version) && !wave_pending && !hold &&
      !flush && ((valid == '1) || input_done);

  always_comb begin
    largest_graph = '0;
    partner_graph = '0;
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (largest[entry]) begin
        largest_graph |= graph[entry];
      end
      if (partner[entry]) begin
        partner_graph |= graph[entry];
      end
    end
  end

  // The graph with fewer slots goes first, so the second graph's slot base fits its field
  always_comb begin
    if (partner_found && (partner_graph.graph.num_slots < largest_graph.graph.num_slots)) begin
      first_graph  = partner_graph;
      second_graph = largest_graph;
    end else begin
      first_graph  = largest_graph;
      second_graph = partner_graph;
    end
  end

  // Flush the pending wave first, then the entries one by one
  assign flush_select = valid & (~valid + 1'b1);
  assign flush_wave   = wave_pending;
  assign flush_valid  = flush && (wave_pending || (valid != '0));
  assign flush_take   = flush_valid && flush_ready;

  always_comb begin
    flush_index = '0;
    if (flush_wave) begin
      flush_index = flush_second ? wave.graphs[1].graph_index : wave.graphs[0].graph_index;
    end else begin
      for (int unsigned entry = 0; entry < Depth; entry++) begin
        if (flush_select[entry]) begin
          flush_index |= graph[entry].graph_index;
        end
      end
    end
  end

  assign empty = (valid == '0) && !wave_pending;

  // Occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid   <= '0;
      version <= '0;
    end else begin
      if (insert_take || form || (flush_take && !flush_wave)) begin
        version <= version + 1'b1;
      end
      if (form) begin
        valid <= (valid & ~largest & ~(partner_found ? partner : '0)) |
            (insert_take ? insert_select : '0);
      end else if (flush_take && !flush_wave) begin
        valid <= valid & ~flush_select;
      end else if (insert_take) begin
        valid <= valid | insert_select;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Depth; entry++) begin
      if (insert_take && insert_select[entry]) begin
        graph[entry] <= insert_graph;
      end
    end
  end

  // Wave register
  function automatic wave_graph_t wave_graph(input window_graph_t source,
                                             input logic [NODE_W-1:0] node_base,
                                             input logic [SLOT_W-1:0] slot_base);
    wave_graph_t result;
    result.graph_index    = source.graph_index;
    result.num_nodes      = source.graph.num_nodes;
    result.num_edges      = source.graph.num_edges;
    result.num_slots      = source.graph.num_slots;
    result.node_base      = node_base;
    result.slot_base      = slot_base;
    result.rowptr_addr    = source.graph.rowptr_addr;
    result.colidx_addr    = source.graph.colidx_addr;
    result.node_attr_addr = source.graph.node_attr_addr;
    result.edge_attr_addr = source.graph.edge_attr_addr;
    result.out_addr       = source.out_addr;
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wave_pending <= 1'b0;
      flush_second <= 1'b0;
    end else begin
      if (form) begin
        wave_pending <= 1'b1;
        flush_second <= 1'b0;
      end else if (wave_take) begin
        wave_pending <= 1'b0;
      end else if (flush_take && flush_wave) begin
        if (flush_second || !wave.graph_valid[1]) begin
          wave_pending <= 1'b0;
        end
        flush_second <= !flush_second && wave.graph_valid[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (form) begin
      wave.prog_slot <= prog_slot;
      wave.graph_valid <= {partner_found, 1'b1};
      wave.graphs[0] <= wave_graph(first_graph, '0, '0);
      wave.graphs[1] <= partner_found ? wave_graph(
          second_graph,
          first_graph.graph.num_nodes[NODE_W-1:0],
          first_graph.graph.num_slots[SLOT_W-1:0]
      ) : '0;
    end
  end

  // Hand the wave to any ready engine
  pgn_rr_arb #(
      .N(ENGINES)
  ) u_engine_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(wave_ready & {ENGINES{rst_n && wave_pending && !hold && !flush}}),
      .hold(1'b0),
      .grant(engine_grant),
      .grant_valid(engine_grant_valid),
      .grant_index(engine_index)
  );

  assign wave_valid      = engine_grant;
  assign wave_take       = engine_grant_valid;

  // Dispatch in the cycle of the handshake, so the front end sees it before a failure
  assign dispatched      = wave_take;
  assign dispatched_slot = wave.prog_slot;
  assign dispatched_pair = wave.graph_valid[1];

  // The engine index only matters to the arbiter
  logic unused_window;
  assign unused_window = ^engine_index;

endmodule

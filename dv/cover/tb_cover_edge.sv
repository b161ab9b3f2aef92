// Graph shape cover points

module tb_cover_edge
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              load_start,
    input wave_t                             load_wave,
    input logic                              load_done,
    input err_code_e                         load_code   [GRAPHS_PER_WAVE],
    input load_graph_t [GRAPHS_PER_WAVE-1:0] graphs,
    input logic                              scalar_valid,
    input logic        [         NODE_W-1:0] scalar_node,
    input logic        [  SCALAR_WORD_W-1:0] scalar_word
);

  typedef enum int {
    SHAPE_ONE_NODE,
    SHAPE_NO_EDGES,
    SHAPE_ISOLATED_NODE,
    SHAPE_ONE_NODE_RECEIVES_ALL,
    SHAPE_ROWPTR_BACKWARD,
    SHAPE_ROWPTR_END
  } shape_e;

  covergroup cg_graph_corner with function sample (shape_e shape);
    cp_shape: coverpoint shape {
      bins one_node = {SHAPE_ONE_NODE};
      bins no_edges = {SHAPE_NO_EDGES};
      bins isolated_node = {SHAPE_ISOLATED_NODE};
      bins one_node_receives_every_edge = {SHAPE_ONE_NODE_RECEIVES_ALL};
      bins row_pointer_backward = {SHAPE_ROWPTR_BACKWARD};
      bins last_row_pointer_not_edge_count = {SHAPE_ROWPTR_END};
    }
  endgroup

  cg_graph_corner                    corner_cover = new;

  // Graph of a wave node, and its in-degree (s3)
  logic                              node_graph;
  logic           [      DATA_W-1:0] degree;
  logic           [EDGE_COUNT_W-1:0] graph_edges;

  assign node_graph = graphs[1].valid && (scalar_node >= graphs[1].node_base);
  assign degree = scalar_word[3*DATA_W+:DATA_W];
  assign graph_edges = graphs[node_graph].num_edges;

  always @(posedge clk) begin
    if (rst_n) begin
      // Sample the sizes of each graph as its load starts
      if (load_start) begin
        for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
          if (load_wave.graph_valid[graph]) begin
            if (load_wave.graphs[graph].num_nodes == 1) corner_cover.sample(SHAPE_ONE_NODE);
            if (load_wave.graphs[graph].num_edges == 0) corner_cover.sample(SHAPE_NO_EDGES);
          end
        end
      end

      // Sample in-degrees as the scalar values are set
      if (scalar_valid && graph_edges != 0 && degree == 0) corner_cover.sample(SHAPE_ISOLATED_NODE);
      if (scalar_valid && graph_edges > 1 && 32'(degree) == 32'(graph_edges)) begin
        corner_cover.sample(SHAPE_ONE_NODE_RECEIVES_ALL);
      end

      // Sample row pointer faults as the load ends
      if (load_done) begin
        for (int unsigned graph = 0; graph < GRAPHS_PER_WAVE; graph++) begin
          if (load_code[graph] == ERR_ROWPTR_ORDER) corner_cover.sample(SHAPE_ROWPTR_BACKWARD);
          if (load_code[graph] == ERR_ROWPTR_END) corner_cover.sample(SHAPE_ROWPTR_END);
        end
      end
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_graph_corner.cp_shape %0.1f%% (%m)",
               corner_cover.cp_shape.get_coverage());
    end
  end
`endif

endmodule

bind pgn_edge_proc tb_cover_edge u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .load_start(load_start),
    .load_wave(load_wave),
    .load_done(load_done),
    .load_code(load_code),
    .graphs(graphs),
    .scalar_valid(route.scalar_init_valid),
    .scalar_node(route.scalar_init_node),
    .scalar_word(route.scalar_init_word)
);

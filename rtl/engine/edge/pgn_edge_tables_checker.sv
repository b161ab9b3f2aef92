// Routing tables checker

module pgn_edge_tables_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start,
    input logic                                load_buf,
    input logic                                row_write,
    input logic [   NODE_W-1:0]                row_source,
    input logic [          1:0][MAX_NODES-1:0] row_valid,
    input logic                                apply_valid,
    input logic                                apply_last,
    input logic [   NODE_W-1:0]                apply_source,
    input logic                                row_open,
    input logic [MAX_NODES-1:0][ DEGREE_W-1:0] in_degree
);

  // Each row is written once per load, so a source's edges arrive together
  a_row_once :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) row_write && !start |-> !row_valid[load_buf][row_source]);

  a_rows_ascend :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) apply_valid && !apply_last && row_open |-> apply_source >= row_source);

  // Degrees never pass the edge limit
  for (genvar node = 0; node < MAX_NODES; node++) begin : g_degree
    a_degree_bound :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) in_degree[node] <= DEGREE_W'(MAX_EDGES));
  end

endmodule

bind pgn_edge_tables pgn_edge_tables_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .load_buf(load_buf),
    .row_write(row_write),
    .row_source(row_source),
    .row_valid(row_valid),
    .apply_valid(apply_valid),
    .apply_last(apply_edge.last),
    .apply_source(apply_edge.source),
    .row_open(row_open),
    .in_degree(in_degree)
);

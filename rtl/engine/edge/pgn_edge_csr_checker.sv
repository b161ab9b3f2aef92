// Graph array checker assertions

module pgn_edge_csr_checker
  import pgn_pkg::*;
  import pgn_edge_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             cancel,
    input logic             pair_write,
    input logic             pair_read,
    input logic       [1:0] pair_count,
    input logic             pair_returning,
    input logic             pair_pop,
    input logic             node_valid,
    input logic             node_ready,
    input node_item_t       node,
    input logic             fault_valid,
    input err_code_e        fault_code
);

  // The endpoint buffer is never read and written in one cycle
  a_pair_port :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(pair_write && pair_read));

  // The endpoint queue holds at most two words
  a_pair_bound :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pair_count <= 2'd2);

  a_pair_pop :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) pair_pop |-> pair_count != '0);

  a_pair_push :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) pair_returning |-> (pair_count != 2'd2) || pair_pop);

  // A node is offered with stable contents until taken
  a_node_held :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) node_valid && !node_ready && !cancel |=> node_valid && $stable(
      node
  ));

  // Reports carry a graph error code
  a_fault_code :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) fault_valid |->
      (fault_code inside {ERR_ROWPTR_START, ERR_ROWPTR_ORDER, ERR_ROWPTR_END, ERR_COL_RANGE,
                          ERR_COL_ORDER, ERR_NODE_CODE, ERR_LOAD_SLVERR, ERR_LOAD_DECERR}));

endmodule

bind pgn_edge_csr pgn_edge_csr_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cancel(cancel),
    .pair_write(pair_write),
    .pair_read(pair_read),
    .pair_count(pair_count),
    .pair_returning(pair_returning),
    .pair_pop(pair_pop),
    .node_valid(node_valid),
    .node_ready(node_ready),
    .node(node),
    .fault_valid(fault.valid),
    .fault_code(fault.code)
);

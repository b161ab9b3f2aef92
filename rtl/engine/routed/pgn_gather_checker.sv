// Gather unit checker

module pgn_gather_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic msg_valid,
    input logic fin_valid,
    input logic rsp_valid,
    input logic serial_valid,
    input logic direct_valid
);

  // One message or one request a cycle
  a_one_input :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(msg_valid && fin_valid));

  // Aggregates of both kinds never meet, since a pass uses one aggregator
  a_one_response :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !(serial_valid && direct_valid));

  a_response_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown(rsp_valid));

endmodule

bind pgn_gather pgn_gather_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .msg_valid(agg.msg_valid),
    .fin_valid(agg.fin_valid),
    .rsp_valid(agg.rsp_valid),
    .serial_valid(serial_rsp_valid),
    .direct_valid(direct_valid)
);

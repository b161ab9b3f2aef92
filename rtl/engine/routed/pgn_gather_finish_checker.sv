// Mean and deviation finish checker

module pgn_gather_finish_checker
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic                    queue_ready,
    input logic                    mean_valid,
    input logic signed [RAW_W-1:0] mean
);

  localparam logic signed [RAW_W-1:0] MeanLimit = 65536;

  // The MPU's request limit keeps room for every aggregate
  a_queue_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_valid |-> queue_ready);

  // With inv(d) of the node's own degree the mean stays near the INT16 range, which the
  // narrow square of the mean relies on
  a_mean_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    mean_valid |-> mean < MeanLimit && mean > -MeanLimit);

endmodule

bind pgn_gather_finish pgn_gather_finish_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .queue_ready(queue_ready),
    .mean_valid(stage_valid[3]),
    .mean(mean_wide)
);

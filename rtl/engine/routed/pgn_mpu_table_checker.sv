// MPU function stage checker

module pgn_mpu_table_checker
  import pgn_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 item_valid,
    input logic                 table_op,
    input logic [NUM_LANES-1:0] lane_valid
);

  // Every lane's result arrives with the item that asked for it
  a_results_with_item :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) lane_valid == {NUM_LANES{item_valid && table_op}});

endmodule

bind pgn_mpu_table pgn_mpu_table_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .item_valid(stage_valid[Stages-1]),
    .table_op  (stage_state[Stages-1].table_op),
    .lane_valid(lane_valid)
);

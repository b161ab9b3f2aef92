// MPU function stage checker

module pgn_mpu_stage_checker
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    unit_valid,
    input logic [FUNC_LATENCY-1:0] delay_valid,
    input logic [FUNC_LATENCY-1:0] delay_execute
);

  // Each result meets the item that asked for it
  a_result_meets_item :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) unit_valid == (delay_valid[FUNC_LATENCY-1] && delay_execute[FUNC_LATENCY-1]));

endmodule

bind pgn_mpu_stage pgn_mpu_stage_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .unit_valid(unit_valid),
    .delay_valid(delay_valid),
    .delay_execute(delay_execute)
);

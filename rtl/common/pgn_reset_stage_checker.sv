// Reset tree stage checker

module pgn_reset_stage_checker (
    input logic clk,
    input logic rst_n,
    input logic rst_n_out
);

  a_one_cycle_delay :
  assert property (@(posedge clk) 1 |-> ##1 rst_n_out == $past(rst_n));

endmodule

bind pgn_reset_stage pgn_reset_stage_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rst_n_out(rst_n_out)
);

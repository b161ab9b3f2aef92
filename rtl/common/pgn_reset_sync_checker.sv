// Reset synchronizer checker

module pgn_reset_sync_checker #(
    parameter int unsigned OUTPUTS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [OUTPUTS-1:0] rst_n_sync
);

  // Every branch is low with the input and rises two cycles after it
  a_assert_at_once :
  assert property (@(posedge clk) !rst_n |-> rst_n_sync == '0);

  a_two_cycle_release :
  assert property (@(posedge clk) 1 |-> ##2 rst_n_sync == {OUTPUTS{rst_n && $past(
      rst_n, 1
  ) && $past(
      rst_n, 2
  )}});

endmodule

bind pgn_reset_sync pgn_reset_sync_checker #(
    .OUTPUTS(OUTPUTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rst_n_sync(rst_n_sync)
);

// Reset synchronizer checker

module pgn_reset_sync_checker #(
    parameter int unsigned OUTPUTS = 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic [OUTPUTS-1:0] rst_n_sync
);

  // Check every branch follows the pad two cycles late, in both directions
  a_two_cycle_delay :
  assert property (@(posedge clk) 1 |-> ##2 rst_n_sync == {OUTPUTS{$past(rst_n, 2)}});

endmodule

bind pgn_reset_sync pgn_reset_sync_checker #(
    .OUTPUTS(OUTPUTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rst_n_sync(rst_n_sync)
);

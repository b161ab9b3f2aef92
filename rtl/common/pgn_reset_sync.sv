// Reset synchronizer

module pgn_reset_sync #(
    parameter int unsigned OUTPUTS = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic [OUTPUTS-1:0] rst_n_sync
);

  // Sample the pad in one flop, so it reaches no logic
  logic first_stage;

  always_ff @(posedge clk) begin
    first_stage <= rst_n;
  end

  // Drive each branch from its own second flop
  for (genvar branch = 0; branch < OUTPUTS; branch++) begin : g_branch
    always_ff @(posedge clk) begin
      rst_n_sync[branch] <= first_stage;
    end
  end

endmodule

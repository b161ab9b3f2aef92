// Reset synchronizer

module pgn_reset_sync #(
    parameter int unsigned OUTPUTS = 1
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic [OUTPUTS-1:0] rst_n_sync
);

  // Synchronous reset keeps flops free of async pins; two stages settle an async pad reset
  logic first_stage;

  always_ff @(posedge clk) begin
    first_stage <= rst_n;
  end

  // One second stage for each fanout branch
  for (genvar branch = 0; branch < OUTPUTS; branch++) begin : g_branch
    always_ff @(posedge clk) begin
      rst_n_sync[branch] <= first_stage;
    end
  end

endmodule

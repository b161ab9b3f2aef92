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

  // Assert with the pad at once, release two cycles after it rises. The pad term keeps the
  // block in reset from the first edge, even while the stages still hold their start state.
  for (genvar branch = 0; branch < OUTPUTS; branch++) begin : g_branch
    logic second_stage;

    always_ff @(posedge clk) begin
      second_stage <= first_stage && rst_n;
    end

    assign rst_n_sync[branch] = second_stage && rst_n;
  end

endmodule

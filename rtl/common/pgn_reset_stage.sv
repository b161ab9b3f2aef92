// Reset tree stage

module pgn_reset_stage (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_out
);

  always_ff @(posedge clk) begin
    rst_n_out <= rst_n;
  end

endmodule

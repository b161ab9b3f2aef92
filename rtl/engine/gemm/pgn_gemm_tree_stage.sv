// GEMM adder tree stage

module pgn_gemm_tree_stage #(
    parameter  int unsigned INPUTS   = 64,
    parameter  int unsigned IN_WIDTH = 16,
    parameter  int unsigned FAN_IN   = 16,
    parameter  bit          SIGNED   = 1'b1,
    localparam int unsigned Outputs  = INPUTS / FAN_IN,
    localparam int unsigned OutWidth = IN_WIDTH + $clog2(FAN_IN)
) (
    input  logic                clk,
    input  logic [IN_WIDTH-1:0] terms[ INPUTS],
    output logic [OutWidth-1:0] sums [Outputs]
);

  // Refuse fan-ins that are not a power of two dividing the inputs
  if (FAN_IN == 0 || (FAN_IN & (FAN_IN - 1)) != 0 || INPUTS % FAN_IN != 0) begin : g_fan_in
    $error("pgn_gemm_tree_stage: fan-in %0d of %0d inputs", FAN_IN, INPUTS);
  end

  // Widen a term by its sign or by zeros
  function automatic logic [OutWidth-1:0] widen(input logic [IN_WIDTH-1:0] term);
    if (SIGNED) begin
      return OutWidth'($signed(term));
    end
    return OutWidth'(term);
  endfunction

  for (genvar index = 0; index < Outputs; index++) begin : g_sum
    logic [OutWidth-1:0] total;

    // Add as one sum, which synthesis builds as a carry-save tree and one carry chain
    always_comb begin
      total = '0;
      for (int term = 0; term < FAN_IN; term++) begin
        total = total + widen(terms[FAN_IN*index+term]);
      end
    end

    always_ff @(posedge clk) begin
      sums[index] <= total;
    end
  end

endmodule

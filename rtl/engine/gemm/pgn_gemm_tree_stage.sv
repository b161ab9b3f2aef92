// GEMM adder tree stage

module pgn_gemm_tree_stage #(
    parameter  int unsigned INPUTS   = 32,
    parameter  int unsigned IN_WIDTH = 32,
    parameter  int unsigned FAN_IN   = 4,
    localparam int unsigned Outputs  = INPUTS / FAN_IN,
    localparam int unsigned OutWidth = IN_WIDTH + $clog2(FAN_IN)
) (
    input  logic                       clk,
    input  logic signed [IN_WIDTH-1:0] terms[ INPUTS],
    output logic signed [OutWidth-1:0] sums [Outputs]
);

  // Refuse fan-ins other than 1, 2 and 4
  if (FAN_IN != 1 && FAN_IN != 2 && FAN_IN != 4) begin : g_fan_in
    $error("pgn_gemm_tree_stage: fan-in %0d", FAN_IN);
  end

  for (genvar index = 0; index < Outputs; index++) begin : g_sum
    logic signed [OutWidth-1:0] total;

    // Add as one sum, which synthesis builds as a carry-save tree
    if (FAN_IN == 4) begin : g_four
      assign total = OutWidth'(terms[4*index]) + OutWidth'(terms[4*index+1]) +
          OutWidth'(terms[4*index+2]) + OutWidth'(terms[4*index+3]);
    end else if (FAN_IN == 2) begin : g_two
      assign total = OutWidth'(terms[2*index]) + OutWidth'(terms[2*index+1]);
    end else begin : g_one
      assign total = terms[index];
    end

    always_ff @(posedge clk) begin
      sums[index] <= total;
    end
  end

endmodule

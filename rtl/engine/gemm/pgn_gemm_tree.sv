// GEMM reduction tree

module pgn_gemm_tree
  import pgn_pkg::*;
#(
    // The parameter takes the package's name and defaults to its value
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned MACS_PER_TREE = pgn_pkg::MACS_PER_TREE,
    /* verilator lint_on VARHIDDEN */
    localparam int unsigned SumWidth = PROD_W + $clog2(MACS_PER_TREE)
) (
    input  logic                       clk,
    // Operand stage, one cycle ahead of the multipliers
    input  logic signed [  DATA_W-1:0] features[MACS_PER_TREE],
    // Multiply stage
    input  logic signed [  DATA_W-1:0] weights [MACS_PER_TREE],
    // Four cycles after the multiply stage
    output logic signed [SumWidth-1:0] sum
);

  // Each product is taken as two partial products, one per feature byte, and
  // every partial product is split into the low and high halves of the sum.
  // Two adder stages add the halves apart, and a third joins them.
  localparam int unsigned ByteWidth = DATA_W / 2;
  localparam int unsigned PartWidth = ByteWidth + DATA_W;
  localparam int unsigned HalfWidth = PROD_W / 2;
  localparam int unsigned Terms = 2 * MACS_PER_TREE;
  localparam int unsigned FanIn1 = (Terms >= 16) ? 16 : Terms;
  localparam int unsigned Count1 = Terms / FanIn1;
  localparam int unsigned FanIn2 = Count1;
  localparam int unsigned Width1 = HalfWidth + $clog2(FanIn1);
  localparam int unsigned Width2 = Width1 + $clog2(FanIn2);
  localparam int unsigned UpperWidth = SumWidth - HalfWidth;

  // Refuse tree sizes that are not a power of two or exceed 64
  if ((MACS_PER_TREE & (MACS_PER_TREE - 1)) != 0 || MACS_PER_TREE > 64) begin : g_size
    $error("pgn_gemm_tree: %0d MACs per tree", MACS_PER_TREE);
  end

  (* keep *) logic signed [DATA_W-1:0] operands[MACS_PER_TREE];
  logic signed [PartWidth-1:0] low_parts[MACS_PER_TREE];
  logic signed [PartWidth-1:0] high_parts[MACS_PER_TREE];
  logic [HalfWidth-1:0] low_terms[Terms];
  logic [HalfWidth-1:0] high_terms[Terms];
  logic [Width1-1:0] low1[Count1];
  logic [Width1-1:0] high1[Count1];
  logic [Width2-1:0] low2[1];
  logic [Width2-1:0] high2[1];
  logic [UpperWidth-1:0] upper;

  // Register the features in every tree, and keep synthesis from merging the
  // copies. One register driving all 16 trees leaves too little of the cycle
  // for the multiply.
  always_ff @(posedge clk) begin
    operands <= features;
  end

  // Multiply the weight by each feature byte, the low byte unsigned
  always_ff @(posedge clk) begin
    for (int index = 0; index < MACS_PER_TREE; index++) begin
      low_parts[index] <= PartWidth'($signed(
          {1'b0, operands[index][ByteWidth-1:0]}
      )) * PartWidth'(weights[index]);
      high_parts[index] <= PartWidth'($signed(
          operands[index][DATA_W-1:ByteWidth]
      )) * PartWidth'(weights[index]);
    end
  end

  // Sort the partial products into the low and high halves. Adding the
  // halves apart keeps every carry chain within Width2 bits, where one chain
  // over the whole sum misses the clock.
  for (genvar index = 0; index < MACS_PER_TREE; index++) begin : g_terms
    assign low_terms[2*index]    = low_parts[index][HalfWidth-1:0];
    assign low_terms[2*index+1]  = {high_parts[index][ByteWidth-1:0], ByteWidth'(0)};
    assign high_terms[2*index]   = HalfWidth'($signed(low_parts[index][PartWidth-1:HalfWidth]));
    assign high_terms[2*index+1] = high_parts[index][PartWidth-1:ByteWidth];
  end

  // Add the halves
  pgn_gemm_tree_stage #(
      .INPUTS  (Terms),
      .IN_WIDTH(HalfWidth),
      .FAN_IN  (FanIn1),
      .SIGNED  (1'b0)
  ) u_low1 (
      .clk  (clk),
      .terms(low_terms),
      .sums (low1)
  );

  pgn_gemm_tree_stage #(
      .INPUTS  (Terms),
      .IN_WIDTH(HalfWidth),
      .FAN_IN  (FanIn1),
      .SIGNED  (1'b1)
  ) u_high1 (
      .clk  (clk),
      .terms(high_terms),
      .sums (high1)
  );

  pgn_gemm_tree_stage #(
      .INPUTS  (Count1),
      .IN_WIDTH(Width1),
      .FAN_IN  (FanIn2),
      .SIGNED  (1'b0)
  ) u_low2 (
      .clk  (clk),
      .terms(low1),
      .sums (low2)
  );

  pgn_gemm_tree_stage #(
      .INPUTS  (Count1),
      .IN_WIDTH(Width1),
      .FAN_IN  (FanIn2),
      .SIGNED  (1'b1)
  ) u_high2 (
      .clk  (clk),
      .terms(high1),
      .sums (high2)
  );

  // Join the halves. The upper bits are summed modulo 2^UpperWidth, which is
  // exact because the sum fits.
  assign upper = UpperWidth'(high2[0]) + UpperWidth'(low2[0][Width2-1:HalfWidth]);

  always_ff @(posedge clk) begin
    sum <= {upper, low2[0][HalfWidth-1:0]};
  end

endmodule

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
    input  logic signed [  DATA_W-1:0] features[MACS_PER_TREE],
    input  logic signed [  DATA_W-1:0] weights [MACS_PER_TREE],
    output logic signed [SumWidth-1:0] sum
);

  // Three adder stages of at most two adder levels each
  localparam int unsigned FanIn1 = (MACS_PER_TREE >= 4) ? 4 : MACS_PER_TREE;
  localparam int unsigned Count1 = MACS_PER_TREE / FanIn1;
  localparam int unsigned FanIn2 = (Count1 >= 4) ? 4 : Count1;
  localparam int unsigned Count2 = Count1 / FanIn2;
  localparam int unsigned FanIn3 = Count2;
  localparam int unsigned Width1 = PROD_W + $clog2(FanIn1);
  localparam int unsigned Width2 = Width1 + $clog2(FanIn2);

  // Refuse tree sizes that three stages cannot reduce
  if ((MACS_PER_TREE & (MACS_PER_TREE - 1)) != 0 || MACS_PER_TREE > 64) begin : g_size
    $error("pgn_gemm_tree: %0d MACs per tree", MACS_PER_TREE);
  end

  logic signed [  PROD_W-1:0] products[MACS_PER_TREE];
  logic signed [  Width1-1:0] level1  [       Count1];
  logic signed [  Width2-1:0] level2  [       Count2];
  logic signed [SumWidth-1:0] level3  [            1];

  // Multiply
  always_ff @(posedge clk) begin
    for (int index = 0; index < MACS_PER_TREE; index++) begin
      products[index] <= PROD_W'(features[index]) * PROD_W'(weights[index]);
    end
  end

  // Reduce
  pgn_gemm_tree_stage #(
      .INPUTS  (MACS_PER_TREE),
      .IN_WIDTH(PROD_W),
      .FAN_IN  (FanIn1)
  ) u_stage1 (
      .clk  (clk),
      .terms(products),
      .sums (level1)
  );

  pgn_gemm_tree_stage #(
      .INPUTS  (Count1),
      .IN_WIDTH(Width1),
      .FAN_IN  (FanIn2)
  ) u_stage2 (
      .clk  (clk),
      .terms(level1),
      .sums (level2)
  );

  pgn_gemm_tree_stage #(
      .INPUTS  (Count2),
      .IN_WIDTH(Width2),
      .FAN_IN  (FanIn3)
  ) u_stage3 (
      .clk  (clk),
      .terms(level2),
      .sums (level3)
  );

  assign sum = level3[0];

endmodule

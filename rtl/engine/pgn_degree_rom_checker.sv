// Degree scalar table checker

module pgn_degree_rom_checker
  import pgn_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       in_valid,
    input logic        [DEGREE_W-1:0] in_degree,
    input logic                       out_valid,
    input logic signed [  DATA_W-1:0] out_inv_sqrt,
    input logic signed [  DATA_W-1:0] out_inv,
    input logic signed [  DATA_W-1:0] out_log1p
);

  localparam logic [DEGREE_W-1:0] MaxDegree = DEGREE_W'(MAX_EDGES);

  logic [3*DATA_W-1:0] scalars;

  assign scalars = {out_inv_sqrt, out_inv, out_log1p};

  // Degrees stay within the table
  a_degree_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_valid |-> in_degree <= MaxDegree);

  a_control_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown({in_valid, out_valid}));

  a_degree_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_valid |-> !$isunknown(in_degree));

  // One result a cycle after each read
  a_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) in_valid |=> out_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !in_valid |=> !out_valid);

  a_output_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) out_valid |-> !$isunknown(scalars));

endmodule

bind pgn_degree_rom pgn_degree_rom_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .in_degree(in_degree),
    .out_valid(out_valid),
    .out_inv_sqrt(out_inv_sqrt),
    .out_inv(out_inv),
    .out_log1p(out_log1p)
);

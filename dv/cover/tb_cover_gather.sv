// Aggregator cover points

module tb_cover_gather
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input agg_e                             aggregator,
    input logic                             rsp_valid,
    input logic [NUM_LANES-1:0][DATA_W-1:0] rsp_data
);

  covergroup cg_aggregator with function sample (agg_e kind);
    cp_aggregator: coverpoint kind {
      bins sum = {AGG_SUM};
      bins min = {AGG_MIN};
      bins max = {AGG_MAX};
      bins mean = {AGG_MEAN};
      bins std = {AGG_STD};
    }
  endgroup

  // A row maximum at or above EXP_OVERFLOW_MIN is a logit that would saturate EXP
  // if the softmax did not subtract the maximum first
  covergroup cg_softmax_max with function sample (logic above);
    cp_row_max: coverpoint above {bins inside_exp_range = {1'b0}; bins would_overflow_exp = {1'b1};}
  endgroup

  cg_aggregator aggregator_cover = new;
  cg_softmax_max softmax_cover = new;

  logic above;

  always_comb begin
    above = 1'b0;
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      if ($signed(rsp_data[lane]) >= EXP_OVERFLOW_MIN) above = 1'b1;
    end
  end

  // Sample each aggregate
  always @(posedge clk) begin
    if (rst_n && rsp_valid) begin
      aggregator_cover.sample(aggregator);
      if (aggregator == AGG_MAX) softmax_cover.sample(above);
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_aggregator.cp_aggregator %0.1f%% (%m)",
               aggregator_cover.cp_aggregator.get_coverage());
      $display("cover: cg_softmax_max.cp_row_max %0.1f%% (%m)",
               softmax_cover.cp_row_max.get_coverage());
    end
  end
`endif

endmodule

bind pgn_gather tb_cover_gather u_cover (
    .clk(clk),
    .rst_n(rst_n),
    .aggregator(aggregator),
    .rsp_valid(agg.rsp_valid),
    .rsp_data(agg.rsp_data)
);

// Mean and standard deviation finish

module pgn_gather_finish
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS       = NUM_MPUS,
    localparam int unsigned LocalNodes = MAX_NODES / MPUS,
    localparam int unsigned LocalWidth = $clog2(LocalNodes),
    parameter  int unsigned DEPTH      = 2
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              deviation,
    input  logic [          5:0]              agg_shift,
    input  logic                              in_valid,
    input  logic [ LocalWidth:0]              in_entry,
    input  logic [   DATA_W-1:0]              in_inv,
    input  logic [NUM_LANES-1:0][  SUM_W-1:0] in_sum,
    input  logic [NUM_LANES-1:0][SUMSQ_W-1:0] in_sumsq,
    output logic                              out_valid,
    output logic [ LocalWidth:0]              out_entry,
    output logic [  CHUNK_W-1:0]              out_data,
    output logic                              out_overflow
);

  // Kept as one model for all instances, which shortens simulator builds
  /* verilator no_inline_module */

  localparam int unsigned Stages = 7;
  localparam int unsigned InvShift = 14;
  localparam int unsigned MeanWidth = 18;
  localparam int unsigned MsqWidth = 40;
  localparam int unsigned WideWidth = 4 * DATA_W + 4;
  localparam int unsigned Products = 5;

  typedef struct packed {
    logic [LocalWidth:0]               entry;
    logic [DATA_W-1:0]                 inv;
    logic [NUM_LANES-1:0][SUM_W-1:0]   sums;
    logic [NUM_LANES-1:0][SUMSQ_W-1:0] squares;
  } snapshot_t;

  // Waiting aggregates
  snapshot_t                                   head;
  logic                                        head_valid;
  logic                                        head_pop;
  logic        [     LANE_W-1:0]               lane;

  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                        queue_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Lane pipeline
  logic        [     Stages-1:0]               stage_valid;
  logic        [     Stages-1:0]               stage_last;
  logic        [     Stages-1:0][  LANE_W-1:0] stage_lane;
  logic        [     Stages-1:0][LocalWidth:0] stage_entry;

  logic signed [     2*DATA_W:0]               product_low;
  logic signed [   2*DATA_W-1:0]               product_high;
  logic signed [     2*DATA_W:0]               square_0;
  logic signed [     2*DATA_W:0]               square_1;
  logic        [      SUM_W-1:0]               picked_total;
  logic        [    SUMSQ_W-1:0]               picked_squared;
  logic        [   Products-1:0][  DATA_W-1:0] picked_inv;
  logic signed [     2*DATA_W:0]               square_2;

  logic signed [     2*DATA_W:0]               sum_upper;
  logic        [     DATA_W-1:0]               sum_low;
  logic signed [   2*DATA_W+1:0]               square_middle;
  logic        [     DATA_W-1:0]               square_low;
  logic signed [     2*DATA_W:0]               square_top;

  logic signed [  MeanWidth-1:0]               mean;
  logic signed [      RAW_W-1:0]               mean_wide;
  logic signed [   2*DATA_W+2:0]               square_upper;
  logic        [   2*DATA_W-1:0]               square_lower;

  logic signed [   MsqWidth-1:0]               msq;
  logic signed [2*MeanWidth-1:0]               mean_square;
  logic        [       DATA_W:0]               mean_result;

  logic signed [      RAW_W-1:0]               variance;
  logic        [       DATA_W:0]               kept_mean;
  logic        [       DATA_W:0]               lane_result;

  // Rounding masks of the deviation shift
  logic        [            5:0]               shift_clamped;
  logic        [        RAW_W:0]               shift_half;
  logic        [        RAW_W:0]               shift_below;
  logic        [        RAW_W:0]               shift_above;

  logic        [    CHUNK_W-1:0]               collected;
  logic                                        collected_overflow;

  // Round half to even of value / 2^14
  function automatic logic signed [WideWidth-1:0] divide_round(
      input logic signed [WideWidth-1:0] value);
    logic signed [WideWidth-1:0] shifted;
    logic                        increment;
    shifted   = value >>> InvShift;
    increment = value[InvShift-1] && ((|value[InvShift-2:0]) || shifted[0]);
    return shifted + WideWidth'(increment);
  endfunction

  // Round half to even and saturate as round_sat does, with the masks of the shift given
  function automatic logic [DATA_W:0] round_sat_masked(
      input logic signed [RAW_W-1:0] value, input logic [5:0] clamped, input logic [RAW_W:0] half,
      input logic [RAW_W:0] below, input logic [RAW_W:0] above);
    logic signed [RAW_W:0] extended;
    logic [DATA_W-1:0] window;
    logic sign;
    logic upper_uniform;
    logic round_bit;
    logic sticky;
    logic increment;
    logic low_full;
    logic [DATA_W-1:0] low;
    extended = (RAW_W + 1)'(value);
    sign = extended[RAW_W];

    // Low bits of the result and the rounding increment
    window = DATA_W'(extended >>> clamped);
    upper_uniform = ~|((extended ^{(RAW_W + 1) {sign}}) & above);
    round_bit = |(extended & half);
    sticky = |(extended & below);
    increment = round_bit && (sticky || window[0]);
    low_full = &window[DATA_W-2:0];
    low = window + DATA_W'(increment);

    // Saturate
    if (!sign && (!upper_uniform || window[DATA_W-1] || (low_full && increment))) begin
      return {1'b1, 16'h7fff};
    end else if (sign && (!upper_uniform || (!window[DATA_W-1] && !(low_full && increment)))) begin
      return {1'b1, 16'h8000};
    end
    return {1'b0, low};
  endfunction

  // The MPU keeps at most DEPTH requests outstanding, so the queue never refuses one
  /* verilator lint_off PINCONNECTEMPTY */
  pgn_fifo #(
      .WIDTH($bits(snapshot_t)),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(queue_ready),
      .in_data({in_entry, in_inv, in_sum, in_sumsq}),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Walk the lanes of the oldest aggregate
  assign head_pop = head_valid && (lane == LANE_W'(NUM_LANES - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane <= '0;
    end else if (head_valid) begin
      lane <= lane + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], head_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_last[0]  <= head_pop;
    stage_lane[0]  <= lane;
    stage_entry[0] <= head.entry;
    for (int stage = 1; stage < Stages; stage++) begin
      stage_last[stage]  <= stage_last[stage-1];
      stage_lane[stage]  <= stage_lane[stage-1];
      stage_entry[stage] <= stage_entry[stage-1];
    end
  end

  // Stage 1: pick the lane, so that the multiplies start at registers
  always_ff @(posedge clk) begin
    picked_total   <= head.sums[lane];
    picked_squared <= head.squares[lane];
  end

  // Give each product its own copy of the inverse degree and keep synthesis from merging
  // them. One register driving all five products leaves too little of the cycle for them.
  for (genvar product = 0; product < Products; product++) begin : g_inv
    (* keep *)
    logic [DATA_W-1:0] inv_copy;

    always_ff @(posedge clk) begin
      inv_copy <= head.inv;
    end

    assign picked_inv[product] = inv_copy;
  end

  // Stage 2: partial products with the inverse degree
  always_ff @(posedge clk) begin
    logic signed [  SUM_W-1:0] total;
    logic        [SUMSQ_W-1:0] squared;
    total   = picked_total;
    squared = picked_squared;
    product_low <= $signed({1'b0, total[DATA_W-1:0]}) * $signed(picked_inv[0]);
    product_high <= $signed(total[SUM_W-1:DATA_W]) * $signed(picked_inv[1]);
    square_0 <= $signed({1'b0, squared[DATA_W-1:0]}) * $signed(picked_inv[2]);
    square_1 <= $signed({1'b0, squared[2*DATA_W-1:DATA_W]}) * $signed(picked_inv[3]);
    square_2 <= $signed({1'b0, squared[3*DATA_W-1:2*DATA_W]}) * $signed(picked_inv[4]);
  end

  // Stage 3: first carry-propagating adds
  always_ff @(posedge clk) begin
    sum_upper <= (2 * DATA_W + 1)'(product_high) + (product_low >>> DATA_W);
    sum_low <= product_low[DATA_W-1:0];
    square_middle <= (2 * DATA_W + 2)'(square_1) + (2 * DATA_W + 2)'(square_0 >>> DATA_W);
    square_low <= square_0[DATA_W-1:0];
    square_top <= square_2;
  end

  // Stage 4: mean, and the top of the sum of squares
  always_ff @(posedge clk) begin
    logic signed [RAW_W-1:0] rounded;
    rounded = RAW_W'(divide_round(WideWidth'($signed({sum_upper, sum_low}))));
    mean <= MeanWidth'(rounded);
    mean_wide <= rounded;
    square_upper <= (2 * DATA_W + 3)'(square_top) + (2 * DATA_W + 3)'(square_middle >>> DATA_W);
    square_lower <= {square_middle[DATA_W-1:0], square_low};
  end

  // Stage 5: mean square, and both values rounded
  always_ff @(posedge clk) begin
    msq <= MsqWidth'(divide_round(WideWidth'($signed({square_upper, square_lower}))));
    mean_square <= mean * mean;
    mean_result <= saturate(mean_wide);
  end

  // Stage 6: variance, never below zero
  always_ff @(posedge clk) begin
    logic signed [MsqWidth:0] difference;
    difference = (MsqWidth + 1)'(msq) - (MsqWidth + 1)'(mean_square);
    variance  <= difference[MsqWidth] ? '0 : RAW_W'(difference);
    kept_mean <= mean_result;
  end

  // Form the masks of the shift ahead of the rounding. The shift changes only between
  // passes while the gather is empty, so the masks are settled long before stage 7.
  always_ff @(posedge clk) begin
    logic [5:0] clamped;
    clamped = (agg_shift > 6'(RAW_W)) ? 6'(RAW_W + 1) : agg_shift;
    shift_clamped <= clamped;
    shift_half <= (clamped == 0) ? '0 : (RAW_W + 1)'(1) << (clamped - 1'b1);
    shift_below <= (clamped == 0) ? '0 : ((RAW_W + 1)'(1) << (clamped - 1'b1)) - 1'b1;
    shift_above <= {(RAW_W + 1) {1'b1}} << (clamped + 7'(DATA_W));
  end

  // Stage 7: variance to the square root input format
  always_ff @(posedge clk) begin
    lane_result <= deviation ?
        round_sat_masked(variance, shift_clamped, shift_half, shift_below, shift_above) : kept_mean;
  end

  // Collect the lanes and answer after the last
  always_ff @(posedge clk) begin
    if (stage_valid[Stages-1]) begin
      collected[DATA_W*stage_lane[Stages-1]+:DATA_W] <= lane_result[DATA_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collected_overflow <= 1'b0;
    end else begin
      collected_overflow <= (collected_overflow && !out_valid) ||
          (stage_valid[Stages-1] && lane_result[DATA_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= stage_valid[Stages-1] && stage_last[Stages-1];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[Stages-1] && stage_last[Stages-1]) begin
      out_entry <= stage_entry[Stages-1];
      out_overflow <= collected_overflow || lane_result[DATA_W];
    end
  end

  assign out_data = collected;

endmodule

// GEMM output rounding

module pgn_gemm_round
  import pgn_pkg::*;
#(
    parameter  int unsigned ACC_WIDTH   = 45,
    parameter  int unsigned SCALE_WIDTH = 15,
    parameter  int unsigned MIN_SHIFT   = 14,
    localparam int unsigned ScaledWidth = ACC_WIDTH + SCALE_WIDTH,
    localparam int unsigned ShiftWidth  = $clog2(ScaledWidth)
) (
    input  logic                          clk,
    // Scale stage
    input  logic signed [  ACC_WIDTH-1:0] acc,
    input  logic        [SCALE_WIDTH-1:0] scale,
    // Shift, at least MIN_SHIFT and at most ScaledWidth - 1, held for the pass
    input  logic        [ ShiftWidth-1:0] shift,
    // Saturate stage, four cycles after the scale stage
    input  logic                          enable,
    output logic signed [     DATA_W-1:0] value,
    output logic                          overflow
);

  localparam int unsigned ShiftedWidth = ScaledWidth - MIN_SHIFT;
  localparam int unsigned LowWidth = SCALE_WIDTH / 2 + 1;
  localparam int unsigned HighWidth = SCALE_WIDTH - LowWidth;
  localparam int unsigned LowerWidth = ScaledWidth / 2;
  localparam int unsigned UpperWidth = ScaledWidth - LowerWidth;
  localparam logic signed [DATA_W-1:0] MaxValue = 16'sh7fff;
  localparam logic signed [DATA_W-1:0] MinValue = 16'sh8000;

  logic signed [ ACC_WIDTH+LowWidth-1:0] low_product;
  logic signed [ACC_WIDTH+HighWidth-1:0] high_product;
  logic signed [        ScaledWidth-1:0] low_term;
  logic signed [        ScaledWidth-1:0] high_term;
  logic        [           LowerWidth:0] lower_sum;
  logic        [         UpperWidth-1:0] upper_low;
  logic        [         UpperWidth-1:0] upper_high;
  logic signed [        ScaledWidth-1:0] scaled;
  // The shift is at least MIN_SHIFT, so the top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [        ScaledWidth-1:0] shifted_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [        ScaledWidth-1:0] halved;
  logic        [        ScaledWidth-1:0] below_mask;
  logic                                  round_bit;
  logic                                  sticky;
  logic signed [       ShiftedWidth-1:0] shifted;
  logic                                  round_up;
  logic signed [         ShiftedWidth:0] rounded;
  logic                                  too_high;
  logic                                  too_low;

  // Scale by inv(n) or by 2^MIN_SHIFT. The product is split over two stages
  // because one 45 by 15 bit multiply misses the clock.
  always_ff @(posedge clk) begin
    low_product <= (ACC_WIDTH + LowWidth)'(acc) * (ACC_WIDTH + LowWidth)'($signed(
        {1'b0, scale[LowWidth-1:0]}
    ));
    high_product <= (ACC_WIDTH + HighWidth)'(acc) * (ACC_WIDTH + HighWidth)'($signed(
        {1'b0, scale[SCALE_WIDTH-1:LowWidth]}
    ));
  end

  // Add the partial products, the lower half one cycle ahead of the upper
  // half, because the full 60-bit sum misses the clock
  assign low_term  = ScaledWidth'(low_product);
  assign high_term = ScaledWidth'(high_product) <<< LowWidth;

  always_ff @(posedge clk) begin
    lower_sum  <= (LowerWidth + 1)'(low_term[LowerWidth-1:0]) +
        (LowerWidth + 1)'(high_term[LowerWidth-1:0]);
    upper_low <= low_term[ScaledWidth-1:LowerWidth];
    upper_high <= high_term[ScaledWidth-1:LowerWidth];
  end

  always_ff @(posedge clk) begin
    scaled <= {
      upper_low + upper_high + UpperWidth'(lower_sum[LowerWidth]), lower_sum[LowerWidth-1:0]
    };
  end

  // Shift and decide the rounding
  assign halved       = scaled >>> (shift - 1'b1);
  assign shifted_full = halved >>> 1;
  assign round_bit    = halved[0];
  assign below_mask   = (ScaledWidth'(1) << (shift - 1'b1)) - 1'b1;
  assign sticky       = |(scaled & below_mask);

  always_ff @(posedge clk) begin
    shifted  <= shifted_full[ShiftedWidth-1:0];
    round_up <= round_bit && (sticky || shifted_full[0]);
  end

  // Round half to even and saturate
  assign rounded  = (ShiftedWidth + 1)'(shifted) + (ShiftedWidth + 1)'(round_up);
  assign too_high = rounded > (ShiftedWidth + 1)'(MaxValue);
  assign too_low  = rounded < (ShiftedWidth + 1)'(MinValue);

  always_ff @(posedge clk) begin
    if (!enable) begin
      value <= '0;
    end else if (too_high) begin
      value <= MaxValue;
    end else if (too_low) begin
      value <= MinValue;
    end else begin
      value <= rounded[DATA_W-1:0];
    end
    overflow <= enable && (too_high || too_low);
  end

endmodule

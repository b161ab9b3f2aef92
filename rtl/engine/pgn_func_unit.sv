// Table function unit

module pgn_func_unit
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;
#(
    parameter  int unsigned TAG_WIDTH = 8,
    localparam int unsigned LATENCY   = FUNC_LATENCY
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        advance,
    input  logic                        in_valid,
    input  func_e                       in_func,
    input  logic signed [   DATA_W-1:0] in_x,
    input  logic        [TAG_WIDTH-1:0] in_tag,
    output logic                        out_valid,
    output logic signed [   DATA_W-1:0] out_y,
    output logic                        out_overflow,
    output logic        [TAG_WIDTH-1:0] out_tag
);

  localparam int unsigned MagnitudeWidth = DATA_W;
  localparam int unsigned ZerosWidth = $clog2(MagnitudeWidth);
  localparam int unsigned MantissaWidth = MagnitudeWidth - 1;
  localparam int unsigned IntegerWidth = FUNC_PRODUCT_W - EXP_FRAC_W;
  localparam int unsigned TermWidth = FUNC_SLOPE_W + FUNC_STEP_W + 1;
  localparam int ExpIntegerFloor = int'(EXP_SHIFT) - int'(EXP_SHIFT_LIMIT);
  localparam logic signed [DATA_W-1:0] YMax = 16'sh7fff;
  localparam logic signed [DATA_W-1:0] YMin = 16'sh8000;
  localparam logic signed [FUNC_SUM_W-1:0] SumOne = 1;

  // Results decided by the input alone
  typedef enum logic [1:0] {
    SPECIAL_NONE = 2'd0,
    SPECIAL_MAX  = 2'd1,
    SPECIAL_MIN  = 2'd2,
    SPECIAL_ZERO = 2'd3
  } special_e;

  // Pipeline depth, which must match the package
  localparam int unsigned Stages = 8;

  if (Stages != LATENCY) begin : g_latency_mismatch
    $error("pgn_func_unit has %0d stages but FUNC_LATENCY is %0d", Stages, LATENCY);
  end

  // Leading zeros of a nonzero magnitude
  function automatic logic [ZerosWidth-1:0] leading_zeros(input logic [MagnitudeWidth-1:0] bits);
    logic [ZerosWidth-1:0] count;
    count = '1;
    for (int bit_index = 0; bit_index < MagnitudeWidth; bit_index++) begin
      if (bits[bit_index]) begin
        count = ZerosWidth'(MagnitudeWidth - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // Register the input
  logic                        capture_valid;
  func_e                       capture_func;
  logic signed [   DATA_W-1:0] capture_x;
  logic        [TAG_WIDTH-1:0] capture_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_valid <= 1'b0;
    end else if (advance) begin
      capture_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      capture_func <= in_func;
      capture_x    <= in_x;
      capture_tag  <= in_tag;
    end
  end

  // Scale and decode the special inputs
  logic                             scale_negate_next;
  logic signed [FUNC_PRODUCT_W-1:0] scale_next;
  special_e                         scale_special_next;
  logic                             scale_overflow_next;

  logic                             scale_valid;
  func_e                            scale_func;
  logic        [     TAG_WIDTH-1:0] scale_tag;
  logic signed [FUNC_PRODUCT_W-1:0] scale_product;
  logic                             scale_negate;
  special_e                         scale_special;
  logic                             scale_overflow;

  assign scale_negate_next = (capture_func == FUNC_RECIP) && capture_x[DATA_W-1];

  // Scale negative RECIP inputs by -1, so the normalizer sees a magnitude. The product
  // by the EXP constant is formed beside the negation and picked after it, so that the
  // input's sign does not run through the multiplier.
  always_comb begin
    logic signed [FUNC_PRODUCT_W-1:0] exp_product;
    exp_product = FUNC_PRODUCT_W'(capture_x * EXP_SCALE);
    if (capture_func == FUNC_EXP) begin
      scale_next = exp_product;
    end else if (scale_negate_next) begin
      scale_next = -FUNC_PRODUCT_W'(capture_x);
    end else begin
      scale_next = FUNC_PRODUCT_W'(capture_x);
    end
  end

  always_comb begin
    scale_special_next  = SPECIAL_NONE;
    scale_overflow_next = 1'b0;
    unique case (capture_func)
      FUNC_EXP: begin
        if (capture_x >= EXP_OVERFLOW_MIN) begin
          scale_special_next  = SPECIAL_MAX;
          scale_overflow_next = 1'b1;
        end
      end
      FUNC_LOG: begin
        if (capture_x <= 0) begin
          scale_special_next  = SPECIAL_MIN;
          scale_overflow_next = 1'b1;
        end
      end
      FUNC_SQRT: begin
        if (capture_x <= 0) begin
          scale_special_next  = SPECIAL_ZERO;
          scale_overflow_next = capture_x[DATA_W-1];
        end
      end
      FUNC_RECIP: begin
        if (capture_x >= 0 && capture_x <= RECIP_POS_OVERFLOW_MAX) begin
          scale_special_next  = SPECIAL_MAX;
          scale_overflow_next = 1'b1;
        end else if (capture_x < 0 && capture_x >= RECIP_NEG_OVERFLOW_MIN) begin
          scale_special_next  = SPECIAL_MIN;
          scale_overflow_next = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_valid <= 1'b0;
    end else if (advance) begin
      scale_valid <= capture_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && capture_valid) begin
      scale_func     <= capture_func;
      scale_tag      <= capture_tag;
      scale_product  <= scale_next;
      scale_negate   <= scale_negate_next;
      scale_special  <= scale_special_next;
      scale_overflow <= scale_overflow_next;
    end
  end

  // Normalize and select the segment
  logic signed [   IntegerWidth-1:0] exp_integer;
  logic        [ FUNC_SEGMENT_W-1:0] exp_segment;
  logic        [    FUNC_STEP_W-1:0] exp_step;
  logic        [ MagnitudeWidth-1:0] magnitude;
  logic        [     ZerosWidth-1:0] zeros;
  logic        [  MantissaWidth-1:0] mantissa;
  logic        [FUNC_EXPONENT_W-1:0] exponent;
  logic        [ FUNC_SEGMENT_W-1:0] segment_next;
  logic        [    FUNC_STEP_W-1:0] step_next;
  logic        [   FUNC_SHIFT_W-1:0] shift_next;

  logic                              normal_valid;
  logic        [      TAG_WIDTH-1:0] normal_tag;
  logic        [ FUNC_ADDRESS_W-1:0] normal_address;
  logic        [    FUNC_STEP_W-1:0] normal_step;
  logic        [   FUNC_SHIFT_W-1:0] normal_shift;
  logic        [FUNC_EXPONENT_W-1:0] normal_exponent;
  logic                              normal_log;
  logic                              normal_negate;
  special_e                          normal_special;
  logic                              normal_overflow;

  assign exp_integer = scale_product[FUNC_PRODUCT_W-1:EXP_FRAC_W];
  assign exp_segment = scale_product[EXP_FRAC_W-1-:FUNC_SEGMENT_W];
  assign exp_step    = scale_product[EXP_FRAC_W-1-FUNC_SEGMENT_W-:FUNC_STEP_W];
  assign magnitude   = scale_product[MagnitudeWidth-1:0];
  assign zeros       = leading_zeros(magnitude);
  assign mantissa    = MantissaWidth'(magnitude << zeros);
  assign exponent    = ~zeros;

  always_comb begin
    unique case (scale_func)
      FUNC_EXP: begin
        segment_next = exp_segment;
        step_next    = exp_step;
        if (exp_integer >= 0) begin
          shift_next = FUNC_SHIFT_W'(EXP_SHIFT);
        end else if (exp_integer < IntegerWidth'(ExpIntegerFloor)) begin
          shift_next = FUNC_SHIFT_W'(EXP_SHIFT_LIMIT);
        end else begin
          shift_next = FUNC_SHIFT_W'(EXP_SHIFT) - FUNC_SHIFT_W'(exp_integer);
        end
      end
      FUNC_SQRT: begin
        // Odd exponents use the upper half of the table, which covers [2, 4)
        segment_next = {exponent[0], mantissa[MantissaWidth-1-:FUNC_SEGMENT_W-1]};
        step_next    = FUNC_STEP_W'(mantissa[MantissaWidth-FUNC_SEGMENT_W:0])
            << (FUNC_STEP_W + FUNC_SEGMENT_W - MantissaWidth - 1);
        shift_next = FUNC_SHIFT_W'(SQRT_SHIFT) - FUNC_SHIFT_W'(exponent[FUNC_EXPONENT_W-1:1]);
      end
      FUNC_LOG: begin
        segment_next = mantissa[MantissaWidth-1-:FUNC_SEGMENT_W];
        step_next    = FUNC_STEP_W'(mantissa[MantissaWidth-FUNC_SEGMENT_W-1:0])
            << (FUNC_STEP_W + FUNC_SEGMENT_W - MantissaWidth);
        shift_next = FUNC_SHIFT_W'(LOG_SHIFT);
      end
      FUNC_RECIP: begin
        segment_next = mantissa[MantissaWidth-1-:FUNC_SEGMENT_W];
        step_next    = FUNC_STEP_W'(mantissa[MantissaWidth-FUNC_SEGMENT_W-1:0])
            << (FUNC_STEP_W + FUNC_SEGMENT_W - MantissaWidth);
        shift_next = FUNC_SHIFT_W'(RECIP_SHIFT) + FUNC_SHIFT_W'(exponent);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      normal_valid <= 1'b0;
    end else if (advance) begin
      normal_valid <= scale_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && scale_valid) begin
      normal_tag      <= scale_tag;
      normal_address  <= {scale_func, segment_next};
      normal_step     <= step_next;
      normal_shift    <= shift_next;
      normal_exponent <= exponent;
      normal_log      <= (scale_func == FUNC_LOG);
      normal_negate   <= scale_negate;
      normal_special  <= scale_special;
      normal_overflow <= scale_overflow;
    end
  end

  // Look up base and slope
  func_entry_t                       entry;

  logic                              lookup_valid;
  logic        [      TAG_WIDTH-1:0] lookup_tag;
  logic        [    FUNC_BASE_W-1:0] lookup_base;
  logic signed [   FUNC_SLOPE_W-1:0] lookup_slope;
  logic        [    FUNC_STEP_W-1:0] lookup_step;
  logic        [   FUNC_SHIFT_W-1:0] lookup_shift;
  logic        [FUNC_EXPONENT_W-1:0] lookup_exponent;
  logic                              lookup_log;
  logic                              lookup_negate;
  special_e                          lookup_special;
  logic                              lookup_overflow;

  assign entry = func_entry(normal_address);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= 1'b0;
    end else if (advance) begin
      lookup_valid <= normal_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && normal_valid) begin
      lookup_tag      <= normal_tag;
      lookup_base     <= entry.base;
      lookup_slope    <= entry.slope;
      lookup_step     <= normal_step;
      lookup_shift    <= normal_shift;
      lookup_exponent <= normal_exponent;
      lookup_log      <= normal_log;
      lookup_negate   <= normal_negate;
      lookup_special  <= normal_special;
      lookup_overflow <= normal_overflow;
    end
  end

  // Multiply slope by step
  logic                              product_valid;
  logic        [      TAG_WIDTH-1:0] product_tag;
  logic        [    FUNC_BASE_W-1:0] product_base;
  logic signed [      TermWidth-1:0] product_term;
  logic        [   FUNC_SHIFT_W-1:0] product_shift;
  logic        [FUNC_EXPONENT_W-1:0] product_exponent;
  logic                              product_log;
  logic                              product_negate;
  special_e                          product_special;
  logic                              product_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
    end else if (advance) begin
      product_valid <= lookup_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && lookup_valid) begin
      product_tag      <= lookup_tag;
      product_base     <= lookup_base;
      product_term     <= TermWidth'(lookup_slope * $signed({1'b0, lookup_step}));
      product_shift    <= lookup_shift;
      product_exponent <= lookup_exponent;
      product_log      <= lookup_log;
      product_negate   <= lookup_negate;
      product_special  <= lookup_special;
      product_overflow <= lookup_overflow;
    end
  end

  // Interpolate and pick the offset or rounding half
  logic signed [FUNC_VALUE_W-1:0] base_scaled;
  logic signed [FUNC_VALUE_W-1:0] value_next;
  logic signed [  FUNC_SUM_W-1:0] rounding_next;

  logic                           value_valid;
  logic        [   TAG_WIDTH-1:0] value_tag;
  logic signed [FUNC_VALUE_W-1:0] value;
  logic signed [  FUNC_SUM_W-1:0] value_rounding;
  logic        [FUNC_SHIFT_W-1:0] value_shift;
  logic                           value_negate;
  special_e                       value_special;
  logic                           value_overflow;

  assign base_scaled = FUNC_VALUE_W'({product_base, FUNC_STEP_W'(0)});
  assign value_next  = base_scaled + FUNC_VALUE_W'(product_term);

  always_comb begin
    if (product_log) begin
      rounding_next = log_offset(product_exponent);
    end else begin
      rounding_next = SumOne <<< (product_shift - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_valid <= 1'b0;
    end else if (advance) begin
      value_valid <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && product_valid) begin
      value_tag      <= product_tag;
      value          <= value_next;
      value_rounding <= rounding_next;
      value_shift    <= product_shift;
      value_negate   <= product_negate;
      value_special  <= product_special;
      value_overflow <= product_overflow;
    end
  end

  // Add the offset, negating for negative RECIP inputs
  logic                           sum_valid;
  logic        [   TAG_WIDTH-1:0] sum_tag;
  logic signed [  FUNC_SUM_W-1:0] sum;
  logic        [FUNC_SHIFT_W-1:0] sum_shift;
  special_e                       sum_special;
  logic                           sum_overflow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid <= 1'b0;
    end else if (advance) begin
      sum_valid <= value_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && value_valid) begin
      sum_tag <= value_tag;
      if (value_negate) begin
        sum <= value_rounding - FUNC_SUM_W'(value);
      end else begin
        sum <= value_rounding + FUNC_SUM_W'(value);
      end
      sum_shift    <= value_shift;
      sum_special  <= value_special;
      sum_overflow <= value_overflow;
    end
  end

  // Denormalize and apply the special results
  logic signed [DATA_W-1:0] result;
  logic signed [DATA_W-1:0] y_next;

  // Keep the low 16 bits without a clamp, because the generator proves that every result
  // that is not special fits them
  assign result = DATA_W'(sum >>> sum_shift);

  always_comb begin
    unique case (sum_special)
      SPECIAL_MAX:  y_next = YMax;
      SPECIAL_MIN:  y_next = YMin;
      SPECIAL_ZERO: y_next = '0;
      SPECIAL_NONE: y_next = result;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (advance) begin
      out_valid <= sum_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && sum_valid) begin
      out_tag      <= sum_tag;
      out_y        <= y_next;
      out_overflow <= sum_overflow;
    end
  end

endmodule

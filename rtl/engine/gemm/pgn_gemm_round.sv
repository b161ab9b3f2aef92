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
    // Scale, one cycle ahead of the multiply stage
    input  logic        [SCALE_WIDTH-1:0] scale,
    // Multiply stage, an accumulator word of three parts
    input  logic        [  ACC_WIDTH+1:0] acc,
    // Shift, at least MIN_SHIFT and at most ScaledWidth - 1, held for the pass
    input  logic        [ ShiftWidth-1:0] shift,
    // Saturate stage, five cycles after the multiply stage, from logic that
    // the caller registers
    input  logic                          enable,
    output logic signed [     DATA_W-1:0] value,
    output logic                          overflow
);

  // The accumulator word holds three parts PartWidth bits apart, the lower two
  // with a carry bit, and the top one signed
  localparam int unsigned Parts = 3;
  localparam int unsigned PartWidth = ACC_WIDTH / Parts;

  // Each part is multiplied by each scale piece, which keeps every carry
  // chain of the multiply stage short enough for the clock
  localparam int unsigned Pieces = 2;
  localparam int unsigned PieceWidth = (SCALE_WIDTH + Pieces - 1) / Pieces;
  localparam int unsigned Terms = Parts * Pieces;
  localparam int unsigned ProductWidth = PartWidth + PieceWidth + 3;

  // The terms are added in three segments, and each carry moves up one
  // segment a cycle
  localparam int unsigned Segments = 3;
  localparam int unsigned SegmentWidth = ScaledWidth / Segments;
  localparam int unsigned SegmentSumWidth = SegmentWidth + $clog2(Terms);

  localparam int unsigned ShiftedWidth = ScaledWidth - MIN_SHIFT;

  localparam logic signed [DATA_W-1:0] MaxValue = 16'sh7fff;
  localparam logic signed [DATA_W-1:0] MinValue = 16'sh8000;

  typedef logic [ScaledWidth-1:0] term_t;

  // Refuse widths that the parts and segments do not divide
  if (ACC_WIDTH % Parts != 0 || ScaledWidth % Segments != 0) begin : g_size
    $error("pgn_gemm_round: %0d-bit acc, %0d-bit scale", ACC_WIDTH, SCALE_WIDTH);
  end

  term_t terms[Terms];
  logic [SegmentSumWidth-1:0] lower_sum;
  logic [SegmentSumWidth-1:0] middle_sum;
  logic [SegmentWidth-1:0] upper_sum;
  logic [SegmentWidth-1:0] lower_bits;
  logic [SegmentSumWidth-1:0] middle_carried;
  logic [SegmentWidth-1:0] upper_held;
  logic [SegmentWidth-1:0] upper_carried;
  logic signed [ScaledWidth-1:0] scaled;
  // The shift is at least MIN_SHIFT, so the top bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [ScaledWidth-1:0] shifted_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [ScaledWidth-1:0] halved;
  logic [ScaledWidth-1:0] below_mask;
  logic round_bit;
  logic sticky;
  logic signed [ShiftedWidth-1:0] shifted;
  logic round_up;
  logic signed [ShiftedWidth:0] rounded;
  logic too_high;
  logic too_low;

  // Multiply each part by each scale piece and place the product
  for (genvar part = 0; part < Parts; part++) begin : g_part
    (* keep *) logic [SCALE_WIDTH-1:0] part_scale;
    logic [Pieces*PieceWidth-1:0] scale_bits;
    logic signed [ProductWidth-1:0] multiplicand;

    // Copy the scale for each part, and keep synthesis from merging the
    // copies. One register driving the multipliers of all lanes leaves too
    // little of the cycle.
    always_ff @(posedge clk) begin
      part_scale <= scale;
    end

    assign scale_bits = (Pieces * PieceWidth)'(part_scale);

    if (part == Parts - 1) begin : g_top
      assign multiplicand = ProductWidth'($signed(acc[ACC_WIDTH+1:part*(PartWidth+1)]));
    end else begin : g_lower
      assign multiplicand = ProductWidth'(acc[part*(PartWidth+1)+:PartWidth+1]);
    end

    for (genvar piece = 0; piece < Pieces; piece++) begin : g_piece
      localparam int unsigned Offset = part * PartWidth + piece * PieceWidth;
      logic signed [ProductWidth-1:0] multiplier;
      term_t term;

      assign multiplier = ProductWidth'(scale_bits[piece*PieceWidth+:PieceWidth]);

      always_ff @(posedge clk) begin
        term <= ScaledWidth'(multiplicand * multiplier) << Offset;
      end

      assign terms[part*Pieces+piece] = term;
    end
  end

  // Add one segment of all terms
  function automatic logic [SegmentSumWidth-1:0] segment_sum(input term_t addends[Terms],
                                                             input int unsigned segment);
    logic [SegmentSumWidth-1:0] total;
    total = '0;
    for (int index = 0; index < Terms; index++) begin
      total = total + SegmentSumWidth'(addends[index][segment*SegmentWidth+:SegmentWidth]);
    end
    return total;
  endfunction

  always_ff @(posedge clk) begin
    lower_sum  <= segment_sum(terms, 0);
    middle_sum <= segment_sum(terms, 1);
    upper_sum  <= SegmentWidth'(segment_sum(terms, 2));
  end

  // Carry the lower segment into the middle one, then the middle one into the
  // upper one, whose own carry is dropped because the product fits
  always_ff @(posedge clk) begin
    lower_bits     <= lower_sum[SegmentWidth-1:0];
    middle_carried <= middle_sum + SegmentSumWidth'(lower_sum[SegmentSumWidth-1:SegmentWidth]);
    upper_held     <= upper_sum;
  end

  assign upper_carried = upper_held + SegmentWidth'(middle_carried[SegmentSumWidth-1:SegmentWidth]);

  always_ff @(posedge clk) begin
    scaled <= {upper_carried, middle_carried[SegmentWidth-1:0], lower_bits};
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

  // Round half to even and saturate. The output queue registers the result.
  assign rounded  = (ShiftedWidth + 1)'(shifted) + (ShiftedWidth + 1)'(round_up);
  assign too_high = rounded > (ShiftedWidth + 1)'(MaxValue);
  assign too_low  = rounded < (ShiftedWidth + 1)'(MinValue);

  always_comb begin
    if (!enable) begin
      value = '0;
    end else if (too_high) begin
      value = MaxValue;
    end else if (too_low) begin
      value = MinValue;
    end else begin
      value = rounded[DATA_W-1:0];
    end
  end

  assign overflow = enable && (too_high || too_low);

endmodule

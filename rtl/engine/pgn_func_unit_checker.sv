// Table function unit checker

module pgn_func_unit_checker
  import pgn_pkg::*;
  import pgn_func_table_pkg::*;
#(
    parameter int unsigned TAG_WIDTH = 8
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        advance,
    input logic                        in_valid,
    input func_e                       in_func,
    input logic signed [   DATA_W-1:0] in_x,
    input logic        [TAG_WIDTH-1:0] in_tag,
    input logic                        out_valid,
    input logic signed [   DATA_W-1:0] out_y,
    input logic                        out_overflow,
    input logic        [TAG_WIDTH-1:0] out_tag
);

  localparam int unsigned InputWidth = $bits(func_e) + DATA_W + TAG_WIDTH;
  localparam int unsigned OutputWidth = 1 + DATA_W + TAG_WIDTH;

  logic                   take;
  logic                   hold;
  logic [ InputWidth-1:0] input_payload;
  logic [OutputWidth-1:0] output_payload;

  assign take           = advance && in_valid;
  assign hold           = !advance && out_valid;
  assign input_payload  = {in_func, in_x, in_tag};
  assign output_payload = {out_overflow, out_y, out_tag};

  // Inputs accepted in the last FUNC_LATENCY advances
  logic [FUNC_LATENCY-1:0] accepted;
  logic [   TAG_WIDTH-1:0] accepted_tag[FUNC_LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
    end else if (advance) begin
      accepted <= {accepted[FUNC_LATENCY-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      accepted_tag[0] <= in_tag;
      for (int stage = 1; stage < FUNC_LATENCY; stage++) begin
        accepted_tag[stage] <= accepted_tag[stage-1];
      end
    end
  end

  // Known controls and payloads
  a_control_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown({advance, in_valid, out_valid}));

  a_input_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) take |-> !$isunknown(input_payload));

  a_output_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) out_valid |-> !$isunknown(output_payload));

  // One result per input, FUNC_LATENCY advances later and in order
  a_latency :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) out_valid == accepted[FUNC_LATENCY-1]);

  a_tag_order :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    out_valid |-> out_tag == accepted_tag[FUNC_LATENCY-1]);

  // Outputs hold while advance is low
  a_hold_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !advance |=> $stable(out_valid));

  a_hold_result :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) hold |=> $stable(output_payload));

  // An overflow always carries a saturated or zero result
  a_overflow_value :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n))
    out_valid && out_overflow |-> out_y inside {16'sh7fff, 16'sh8000, 16'sh0000});

endmodule

bind pgn_func_unit pgn_func_unit_checker #(
    .TAG_WIDTH(TAG_WIDTH)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .advance(advance),
    .in_valid(in_valid),
    .in_func(in_func),
    .in_x(in_x),
    .in_tag(in_tag),
    .out_valid(out_valid),
    .out_y(out_y),
    .out_overflow(out_overflow),
    .out_tag(out_tag)
);

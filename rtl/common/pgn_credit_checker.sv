// Credit counter checker

module pgn_credit_checker #(
    parameter int unsigned CREDITS = 4,
    localparam int unsigned CountWidth = $clog2(CREDITS + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  take,
    input logic                  give,
    input logic                  available,
    input logic [CountWidth-1:0] count
);

  localparam logic [CountWidth-1:0] Full = CountWidth'(CREDITS);

  // Never negative
  a_take_needs_credit :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) take |-> available);

  // Never over the maximum
  a_give_needs_room :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) give && !take |-> count < Full);

  if (2 ** CountWidth - 1 > CREDITS) begin : g_count_range
    a_count_in_range :
    assert property (@(posedge clk) disable iff ($sampled(!rst_n)) count <= Full);
  end

  a_available_matches_count :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) available == (count != 0));

endmodule

bind pgn_credit pgn_credit_checker #(
    .CREDITS(CREDITS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .give(give),
    .available(available),
    .count(count)
);

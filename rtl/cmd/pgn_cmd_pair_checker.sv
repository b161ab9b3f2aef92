// Pairing checker

module pgn_cmd_pair_checker
  import pgn_pkg::*;
  import pgn_cmd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    decision_valid,
    input logic [WINDOW_DEPTH-1:0] largest,
    input logic [WINDOW_DEPTH-1:0] partner,
    input logic                    partner_found
);

  a_decision_shape :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) decision_valid |-> $onehot(
      largest
  ) && ((largest & partner) == '0) && (partner_found ? $onehot(
      partner
  ) : (partner == '0)));

endmodule

bind pgn_cmd_pair pgn_cmd_pair_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .decision_valid(decision_valid),
    .largest(largest),
    .partner(partner),
    .partner_found(partner_found)
);

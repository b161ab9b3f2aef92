// Watchdog checker

module pgn_watchdog_checker #(
    parameter int unsigned CONTEXTS = 4
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CONTEXTS-1:0] armed,
    input logic [CONTEXTS-1:0] expire,
    input logic [        31:0] bound,
    input logic                loading
);

  // Only an armed wave expires, and once
  a_expire_armed :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (expire & ~$past(armed)) == '0);

  a_expire_once :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (expire & armed) == '0);

  // A compute bound of zero would fault a healthy wave at once
  a_bound_positive :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) loading |-> bound != '0);

endmodule

bind pgn_watchdog pgn_watchdog_checker #(
    .CONTEXTS(CONTEXTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .armed(armed),
    .expire(expire),
    .bound(compute_bound),
    .loading(stage_valid[Stages-1])
);

// Round-robin arbiter checker

module pgn_rr_arb_checker #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WaitWidth = $clog2(N + 1) + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] req,
    input logic                  hold,
    input logic [         N-1:0] grant,
    input logic                  grant_valid,
    input logic [IndexWidth-1:0] grant_index
);

  logic [WaitWidth-1:0] wait_cycles[N];

  // One grant, only to a requester
  a_grant_onehot :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) $onehot0(grant));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) (grant & ~req) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) !hold && (req != '0) |-> grant_valid);

  a_grant_valid :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) grant_valid == (grant != '0));

  a_grant_index :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) grant_valid |-> grant[grant_index]);

  // A held grant stays with its requester
  a_hold_keeps_grant :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) grant_valid && !hold ##1 hold |-> grant == ($past(
      grant
  ) & req));

  // Count the cycles each requester waits while the grant is free to move
  for (genvar index = 0; index < N; index++) begin : g_fairness
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        wait_cycles[index] <= '0;
      end else if (!req[index] || grant[index]) begin
        wait_cycles[index] <= '0;
      end else if (!hold) begin
        wait_cycles[index] <= wait_cycles[index] + 1'b1;
      end
    end

    a_fair_within_n :
    assert property (@(posedge clk) disable iff ($sampled(
        !rst_n
    )) wait_cycles[index] < WaitWidth'(N));
  end

endmodule

bind pgn_rr_arb pgn_rr_arb_checker #(
    .N(N)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req(req),
    .hold(hold),
    .grant(grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);

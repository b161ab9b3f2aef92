// Round-robin arbiter

module pgn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [         N-1:0] req,
    input  logic                  hold,
    output logic [         N-1:0] grant,
    output logic                  grant_valid,
    output logic [IndexWidth-1:0] grant_index
);

  logic [N-1:0] above_last;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_pick;
  logic [N-1:0] plain_pick;
  logic [N-1:0] pick;
  logic [N-1:0] last_grant;
  logic [N-1:0] next_above_last;

  // Lowest request above the last grant, else the lowest request
  assign masked_req  = req & above_last;
  assign masked_pick = masked_req & (~masked_req + 1'b1);
  assign plain_pick  = req & (~req + 1'b1);
  assign pick        = (masked_req != '0) ? masked_pick : plain_pick;

  // A held grant stays with its requester while it keeps requesting
  assign grant       = hold ? (last_grant & req) : pick;
  assign grant_valid = (grant != '0);

  // Encode the grant
  always_comb begin
    grant_index = '0;
    for (int unsigned index = 0; index < N; index++) begin
      grant_index |= grant[index] ? IndexWidth'(index) : '0;
    end
  end

  // Requesters above the granted one
  always_comb begin
    next_above_last = '0;
    for (int unsigned index = 1; index < N; index++) begin
      next_above_last[index] = next_above_last[index-1] | grant[index-1];
    end
  end

  // Move the priority past each new grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_grant <= '0;
      above_last <= '1;
    end else if (grant_valid && !hold) begin
      last_grant <= grant;
      above_last <= next_above_last;
    end
  end

endmodule

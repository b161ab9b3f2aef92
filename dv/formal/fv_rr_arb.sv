// Round-robin arbiter properties

module fv_rr_arb #(
    parameter int unsigned N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         hold
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WaitWidth = $clog2(N + 1);

  logic [         N-1:0] grant;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;
  logic [         N-1:0] granted_before;
  // Starts low in a proof, and the first reset sets it
  logic                  started = 1'b0;

  pgn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .hold(hold),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Start from reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b1;
    end
  end
  m_reset_first :
  assume property (@(posedge clk) started || !rst_n);

  // Hold only a grant that is still requested
  m_hold_granted :
  assume property (@(posedge clk) !hold || ((granted_before & req) != '0));

  // Count the cycles each requester waits while nothing is held
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_before <= '0;
    end else if (grant_valid && !hold) begin
      granted_before <= grant;
    end
  end

  for (genvar index = 0; index < N; index++) begin : g_wait
    logic [WaitWidth-1:0] waiting;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waiting <= '0;
      end else if (req[index] && !grant[index] && !hold) begin
        waiting <= waiting + 1'b1;
      end else if (grant[index] || !req[index]) begin
        waiting <= '0;
      end
    end

    // A requester that keeps asking is granted within N - 1 other grants
    a_fair :
    assert property (@(posedge clk) !started || !rst_n || (waiting < WaitWidth'(N)));

    // The index names the grant
    a_index :
    assert property (@(posedge clk) !started || !grant[index] || (grant_index == IndexWidth'(index)));
  end

  // At most one grant, only to a requester, and one whenever a request waits
  a_one_hot :
  assert property (@(posedge clk) !started || ((grant & (grant - 1'b1)) == '0));
  a_requested :
  assert property (@(posedge clk) !started || ((grant & ~req) == '0));
  a_work_conserving :
  assert property (@(posedge clk) !started || hold || (grant_valid == (req != '0)));
  a_hold_keeps :
  assert property (@(posedge clk) !started || !rst_n || !hold || (grant == (granted_before & req)));

endmodule

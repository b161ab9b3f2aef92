// Round-robin arbiter harness

module tb_arb_harness #(
    parameter int unsigned N = 4,
    parameter string NAME = "arb"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned grants,
    output int unsigned held_cycles
);

  localparam int unsigned IndexWidth = (N > 1) ? $clog2(N) : 1;

  logic        [         N-1:0] req = '0;
  logic                         hold = 1'b0;
  logic        [         N-1:0] grant;
  logic                         grant_valid;
  logic        [IndexWidth-1:0] grant_index;

  // Reference state
  bit                           last_valid = 1'b0;
  int unsigned                  last = 0;
  int unsigned                  burst_left = 0;
  int unsigned                  request_percent = 50;
  int unsigned                  phase_left = 0;

  initial begin
    errors = 0;
    grants = 0;
    held_cycles = 0;
  end

  pgn_rr_arb #(
      .N(N)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req(req),
      .hold(hold),
      .grant(grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // Report one error
  task automatic fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t %s: %s", $time, NAME, message);
    end
  endtask

  // Round-robin search from the requester after the last grant
  function automatic logic [N-1:0] expected_grant();
    logic [N-1:0] result;
    int unsigned start;
    result = '0;
    if (hold) begin
      if (last_valid && req[last]) begin
        result[last] = 1'b1;
      end
      return result;
    end
    start = last_valid ? (last + 1) % N : 0;
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (req[(start+offset)%N]) begin
        result[(start+offset)%N] = 1'b1;
        return result;
      end
    end
    return result;
  endfunction

  // Check, model and drive, all at the clock edge
  always @(posedge clk) begin
    logic [N-1:0] expected;
    logic [N-1:0] next_req;
    int unsigned granted;

    granted = N;
    if (!rst_n) begin
      last_valid = 1'b0;
      burst_left = 0;
    end else begin
      expected = expected_grant();
      if (grant !== expected || grant_valid !== (expected != '0)) begin
        fail($sformatf("req %b hold %b grant %b, expected %b", req, hold, grant, expected));
      end
      if (grant_valid && grant[grant_index] !== 1'b1) begin
        fail($sformatf("grant %b with index %0d", grant, grant_index));
      end
      for (int unsigned index = 0; index < N; index++) begin
        if (expected[index]) begin
          granted = index;
        end
      end
      if (granted < N) begin
        grants++;
      end
      if (hold) begin
        held_cycles++;
      end
      if (!hold && granted < N) begin
        last_valid = 1'b1;
        last = granted;
        burst_left = $urandom_range(3);
      end else if (burst_left > 0) begin
        burst_left--;
      end
    end

    // Change the request load now and then
    if (phase_left == 0) begin
      request_percent = $urandom_range(100);
      phase_left = $urandom_range(300, 30);
    end
    phase_left--;

    // Requests stay up until granted, with a rare withdrawal
    next_req = req;
    for (int unsigned index = 0; index < N; index++) begin
      if (index == granted && burst_left == 0) begin
        next_req[index] = ($urandom_range(99) < request_percent / 2);
      end else if (req[index]) begin
        next_req[index] = ($urandom_range(99) != 0);
      end else begin
        next_req[index] = ($urandom_range(99) < request_percent);
      end
    end

    // A burst holds the grant, and its owner keeps requesting but for a rare drop
    if (rst_n && burst_left > 0) begin
      hold <= 1'b1;
      next_req[last] = ($urandom_range(49) != 0);
    end else begin
      hold <= 1'b0;
    end
    req <= next_req;
  end

endmodule

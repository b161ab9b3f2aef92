// Degree scalar table testbench

module tb_degree;
  import pgn_pkg::*;

  localparam int unsigned Degrees = MAX_EDGES + 1;
  localparam int unsigned Passes = 3;
  localparam int unsigned ResetAt = Degrees / 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  logic [DEGREE_W-1:0] in_degree = '0;
  logic out_valid;
  logic signed [DATA_W-1:0] out_inv_sqrt;
  logic signed [DATA_W-1:0] out_inv;
  logic signed [DATA_W-1:0] out_log1p;

  // inv_sqrt, inv and log1p of each degree
  logic [3*DATA_W-1:0] expected[Degrees];

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned order[Degrees];

  always #5 clk = ~clk;

  pgn_degree_rom dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_degree(in_degree),
      .out_valid(out_valid),
      .out_inv_sqrt(out_inv_sqrt),
      .out_inv(out_inv),
      .out_log1p(out_log1p)
  );

  // Stop at once when the reference can't be produced
  task automatic give_up(input string reason);
    $display("ERROR: %s", reason);
    $display("RESULT: FAIL (1 errors)");
    $fatal(1, "tb_degree: %s", reason);
  endtask

  // Check the outputs for the degree read in the previous cycle
  task automatic check(input bit read, input int unsigned degree);
    logic [3*DATA_W-1:0] want;
    if (out_valid !== read) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: out_valid %b, expected %b", $time, out_valid, read);
      return;
    end
    if (!read) return;
    want = expected[degree];
    checked++;
    if ({out_inv_sqrt, out_inv, out_log1p} !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR %0t: degree %0d: %0d %0d %0d, expected %0d %0d %0d", $time, degree,
                 out_inv_sqrt, out_inv, out_log1p, $signed(want[3*DATA_W-1-:DATA_W]),
                 $signed(want[2*DATA_W-1-:DATA_W]), $signed(want[DATA_W-1:0]));
      end
    end
  endtask

  // Read every degree once, in the given order, with random gaps
  task automatic read_all(input bit with_reset);
    bit          read_before = 1'b0;
    int unsigned degree_before = 0;
    for (int position = 0; position < Degrees; position++) begin
      // Gaps between reads
      while ($urandom_range(
          99
      ) < 20) begin
        @(negedge clk);
        check(read_before, degree_before);
        in_valid = 1'b0;
        in_degree = DEGREE_W'($urandom);
        read_before = 1'b0;
      end

      // Reset for two cycles, then read in the first cycle after it
      if (with_reset && position == ResetAt) begin
        @(negedge clk);
        check(read_before, degree_before);
        rst_n = 1'b0;
        in_valid = 1'b1;
        in_degree = DEGREE_W'(order[position]);
        repeat (2) begin
          @(negedge clk);
          check(1'b0, 0);
        end
        rst_n = 1'b1;
        read_before = 1'b1;
        degree_before = order[position];
        $display("tb_degree: reset before degree %0d", order[position]);
      end

      @(negedge clk);
      check(read_before, degree_before);
      in_valid = 1'b1;
      in_degree = DEGREE_W'(order[position]);
      read_before = 1'b1;
      degree_before = order[position];
    end
    @(negedge clk);
    check(read_before, degree_before);
    in_valid = 1'b0;
    @(negedge clk);
    check(1'b0, 0);
  endtask

  initial begin
    string path;
    int    status;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (!$value$plusargs("expected=%s", path)) path = "build/degree/expected.mem";
    $display("tb_degree: seed %0d, %0d degrees", seed, Degrees);

    // Scalars computed independently
    status = $system($sformatf("python3 dv/unit/degree/gen_expected.py %s", path));
    if (status != 0) give_up($sformatf("gen_expected.py exited with %0d", status));
    for (int degree = 0; degree < Degrees; degree++) expected[degree] = 'x;
    $readmemh(path, expected);
    if ($isunknown(expected[0]) || $isunknown(expected[Degrees-1])) begin
      give_up($sformatf("%s is incomplete", path));
    end

    // Leave reset from the random start state
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    for (int pass = 0; pass < Passes; pass++) begin
      // Ascending first, then shuffled
      for (int degree = 0; degree < Degrees; degree++) order[degree] = degree;
      if (pass > 0) order.shuffle();
      read_all(pass == Passes - 1);
      $display("tb_degree: pass %0d done, %0d checked, %0d errors", pass, checked, errors);
    end

    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_degree failed");
    end
  end

endmodule

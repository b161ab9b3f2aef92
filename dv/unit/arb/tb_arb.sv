// Round-robin arbiter testbench

module tb_arb;

  localparam int unsigned Cycles = 30000;
  localparam int unsigned Harnesses = 5;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors       [Harnesses];
  int unsigned grants       [Harnesses];
  int unsigned held_cycles  [Harnesses];
  string       names        [Harnesses];

  always #5 clk = ~clk;

  tb_arb_harness #(
      .N(4),
      .NAME("arb 4")
  ) u_arb4 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[0]),
      .grants(grants[0]),
      .held_cycles(held_cycles[0])
  );

  tb_arb_harness #(
      .N(16),
      .NAME("arb 16")
  ) u_arb16 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[1]),
      .grants(grants[1]),
      .held_cycles(held_cycles[1])
  );

  tb_arb_harness #(
      .N(5),
      .NAME("arb 5")
  ) u_arb5 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[2]),
      .grants(grants[2]),
      .held_cycles(held_cycles[2])
  );

  tb_arb_harness #(
      .N(2),
      .NAME("arb 2")
  ) u_arb2 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[3]),
      .grants(grants[3]),
      .held_cycles(held_cycles[3])
  );

  tb_arb_harness #(
      .N(1),
      .NAME("arb 1")
  ) u_arb1 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[4]),
      .grants(grants[4]),
      .held_cycles(held_cycles[4])
  );

  initial begin
    int unsigned total_errors;

    names = '{"arb 4", "arb 16", "arb 5", "arb 2", "arb 1"};
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_arb: seed %0d, %0d cycles", seed, Cycles);

    // Leave the random start state through reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);

      // Reset in mid-traffic, a short and a long one
      if (cycle == Cycles / 3 || cycle == 2 * Cycles / 3) begin
        $display("tb_arb: reset at cycle %0d", cycle);
        rst_n <= 1'b0;
      end else if (cycle == Cycles / 3 + 1 || cycle == 2 * Cycles / 3 + 6) begin
        rst_n <= 1'b1;
      end

      if (cycle % 10000 == 0) begin
        $display("tb_arb: cycle %0d", cycle);
      end
    end

    total_errors = 0;
    for (int unsigned index = 0; index < Harnesses; index++) begin
      $display("tb_arb: %s: %0d grants, %0d held cycles, %0d errors", names[index], grants[index],
               held_cycles[index], errors[index]);
      total_errors += errors[index];
      if (grants[index] < Cycles / 4 || held_cycles[index] < Cycles / 20) begin
        $display("ERROR: %s saw too few grants or held cycles", names[index]);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", total_errors);
      $fatal(1, "tb_arb failed");
    end
  end

endmodule

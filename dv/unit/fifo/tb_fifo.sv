// FIFO and skid buffer testbench

module tb_fifo;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned Harnesses = 8;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors       [Harnesses];
  int unsigned pops         [Harnesses];
  int unsigned full_cycles  [Harnesses];
  int unsigned empty_cycles [Harnesses];
  string       names        [Harnesses];

  always #5 clk = ~clk;

  tb_fifo_harness #(
      .WIDTH(16),
      .DEPTH(4),
      .NAME ("flops 4x16")
  ) u_small (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[0]),
      .pops(pops[0]),
      .full_cycles(full_cycles[0]),
      .empty_cycles(empty_cycles[0])
  );

  tb_fifo_harness #(
      .WIDTH(8),
      .DEPTH(1),
      .NAME ("flops 1x8")
  ) u_single (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[1]),
      .pops(pops[1]),
      .full_cycles(full_cycles[1]),
      .empty_cycles(empty_cycles[1])
  );

  tb_fifo_harness #(
      .WIDTH(12),
      .DEPTH(3),
      .PASS_THROUGH(1'b1),
      .NAME("flops 3x12 pass-through")
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[2]),
      .pops(pops[2]),
      .full_cycles(full_cycles[2]),
      .empty_cycles(empty_cycles[2])
  );

  tb_fifo_harness #(
      .WIDTH(16),
      .DEPTH(5),
      .NAME ("flops 5x16")
  ) u_odd (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[3]),
      .pops(pops[3]),
      .full_cycles(full_cycles[3]),
      .empty_cycles(empty_cycles[3])
  );

  tb_fifo_harness #(
      .WIDTH(64),
      .DEPTH(64),
      .NAME ("ram flops 64x64")
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[4]),
      .pops(pops[4]),
      .full_cycles(full_cycles[4]),
      .empty_cycles(empty_cycles[4])
  );

  tb_fifo_harness #(
      .WIDTH(128),
      .DEPTH(128),
      .NAME ("ram macros 128x128")
  ) u_macro (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[5]),
      .pops(pops[5]),
      .full_cycles(full_cycles[5]),
      .empty_cycles(empty_cycles[5])
  );

  tb_fifo_harness #(
      .WIDTH(32),
      .DEPTH(40),
      .PASS_THROUGH(1'b1),
      .NAME("ram 40x32 pass-through")
  ) u_ram_pass (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[6]),
      .pops(pops[6]),
      .full_cycles(full_cycles[6]),
      .empty_cycles(empty_cycles[6])
  );

  tb_fifo_harness #(
      .WIDTH(16),
      .SKID (1'b1),
      .NAME ("skid 16")
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[7]),
      .pops(pops[7]),
      .full_cycles(full_cycles[7]),
      .empty_cycles(empty_cycles[7])
  );

  initial begin
    int unsigned total_errors;

    names = '{
        "flops 4x16",
        "flops 1x8",
        "flops 3x12 pass-through",
        "flops 5x16",
        "ram flops 64x64",
        "ram macros 128x128",
        "ram 40x32 pass-through",
        "skid 16"
    };
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_fifo: seed %0d, %0d cycles", seed, Cycles);

    // Leave the random start state through reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);

      // Reset in mid-traffic, a short and a long one
      if (cycle == Cycles / 3 || cycle == 2 * Cycles / 3) begin
        $display("tb_fifo: reset at cycle %0d", cycle);
        rst_n <= 1'b0;
      end else if (cycle == Cycles / 3 + 1 || cycle == 2 * Cycles / 3 + 5) begin
        rst_n <= 1'b1;
      end

      if (cycle % 10000 == 0) begin
        $display("tb_fifo: cycle %0d, pops %0d %0d %0d %0d %0d %0d %0d %0d", cycle, pops[0],
                 pops[1], pops[2], pops[3], pops[4], pops[5], pops[6], pops[7]);
      end
    end

    total_errors = 0;
    for (int unsigned index = 0; index < Harnesses; index++) begin
      $display("tb_fifo: %s: %0d pops, %0d cycles full, %0d cycles empty, %0d errors",
               names[index], pops[index], full_cycles[index], empty_cycles[index], errors[index]);
      total_errors += errors[index];
      if (pops[index] < Cycles / 8 || full_cycles[index] < 100 || empty_cycles[index] < 100) begin
        $display("ERROR: %s saw too little traffic, fullness or emptiness", names[index]);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", total_errors);
      $fatal(1, "tb_fifo failed");
    end
  end

endmodule

// Credit counter testbench

module tb_credit;

  localparam int unsigned Credits = 5;
  localparam int unsigned CountWidth = $clog2(Credits + 1);
  localparam int unsigned Cycles = 20000;
  localparam int unsigned ResetCycle = Cycles / 2;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         take = 1'b0;
  logic                         give = 1'b0;
  logic                         available;
  logic        [CountWidth-1:0] count;

  int unsigned                  seed = 1;
  int unsigned                  errors = 0;
  int unsigned                  takes = 0;
  int unsigned                  gives = 0;
  int unsigned                  model_count;
  bit                           checking = 1'b0;

  always #5 clk = ~clk;

  pgn_credit #(
      .CREDITS(Credits)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .take(take),
      .give(give),
      .available(available),
      .count(count)
  );

  // Reference model
  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= Credits;
    end else begin
      model_count <= model_count - int'(take) + int'(give);
    end
  end

  // Check outputs against the model
  task automatic check_outputs();
    if (count !== CountWidth'(model_count) || available !== (model_count != 0)) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: count %0d available %0b, expected %0d", $time, count, available,
                 model_count);
      end
    end
  endtask

  // Drive legal random traffic
  task automatic drive_random(input bit first_after_reset);
    bit want_take;
    bit want_give;
    want_take = ($urandom_range(99) < 55) || first_after_reset;
    want_give = ($urandom_range(99) < 50);
    take = want_take && (model_count != 0);
    give = want_give && (model_count - int'(take) < Credits);
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_credit: seed %0d, %0d cycles", seed, Cycles);

    // Hold reset from the random start state
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (checking) begin
        check_outputs();
      end

      // Reset in mid-traffic for three cycles
      if (cycle == ResetCycle) begin
        $display("tb_credit: reset at cycle %0d", cycle);
        rst_n = 1'b0;
      end else if (cycle == ResetCycle + 3) begin
        rst_n = 1'b1;
      end

      drive_random(cycle == ResetCycle + 3);
      if (rst_n) begin
        takes += int'(take);
        gives += int'(give);
      end
      if (cycle % 5000 == 0) begin
        $display("tb_credit: cycle %0d, %0d takes, %0d gives, %0d errors", cycle, takes, gives,
                 errors);
      end
    end

    $display("tb_credit: %0d takes, %0d gives", takes, gives);
    if (takes < Cycles / 4 || gives < Cycles / 4) begin
      errors++;
      $display("ERROR: too little traffic");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_credit failed");
    end
  end

endmodule

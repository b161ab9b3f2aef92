// RAM wrapper testbench

module tb_ram;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Harnesses = 17;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors       [Harnesses];
  int unsigned checked_reads[Harnesses];
  string       names        [Harnesses];

  always #5 clk = ~clk;

  tb_ram_harness #(
      .WORDS(64),
      .WIDTH(32),
      .OUTPUT_REG(1'b1),
      .TWO_PORT(1'b0),
      .NAME("sp 64x32 reg")
  ) u_sp_flops (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[0]),
      .checked_reads(checked_reads[0])
  );

  tb_ram_harness #(
      .WORDS(100),
      .WIDTH(40),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 100x40")
  ) u_sp_flops_odd (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[1]),
      .checked_reads(checked_reads[1])
  );

  tb_ram_harness #(
      .WORDS(256),
      .WIDTH(256),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 256x256")
  ) u_sp_256x256 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[2]),
      .checked_reads(checked_reads[2])
  );

  tb_ram_harness #(
      .WORDS(1280),
      .WIDTH(512),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 1280x512")
  ) u_sp_1280x512 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[3]),
      .checked_reads(checked_reads[3])
  );

  tb_ram_harness #(
      .WORDS(1024),
      .WIDTH(512),
      .OUTPUT_REG(1'b1),
      .TWO_PORT(1'b0),
      .NAME("sp 1024x512 reg")
  ) u_sp_1024x512_reg (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[4]),
      .checked_reads(checked_reads[4])
  );

  tb_ram_harness #(
      .WORDS(64),
      .WIDTH(512),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 64x512")
  ) u_sp_64x512 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[5]),
      .checked_reads(checked_reads[5])
  );

  tb_ram_harness #(
      .WORDS(512),
      .WIDTH(64),
      .OUTPUT_REG(1'b1),
      .TWO_PORT(1'b0),
      .NAME("sp 512x64 reg")
  ) u_sp_512x64 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[6]),
      .checked_reads(checked_reads[6])
  );

  tb_ram_harness #(
      .WORDS(2048),
      .WIDTH(32),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 2048x32")
  ) u_sp_2048x32 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[7]),
      .checked_reads(checked_reads[7])
  );

  tb_ram_harness #(
      .WORDS(256),
      .WIDTH(100),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 256x100")
  ) u_sp_256x100 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[8]),
      .checked_reads(checked_reads[8])
  );

  tb_ram_harness #(
      .WORDS(128),
      .WIDTH(64),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 128x64")
  ) u_sp_128x64 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[9]),
      .checked_reads(checked_reads[9])
  );

  tb_ram_harness #(
      .WORDS(256),
      .WIDTH(32),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b0),
      .NAME("sp 256x32")
  ) u_sp_256x32 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[10]),
      .checked_reads(checked_reads[10])
  );

  tb_ram_harness #(
      .WORDS(32),
      .WIDTH(16),
      .OUTPUT_REG(1'b1),
      .TWO_PORT(1'b1),
      .NAME("1r1w 32x16 reg")
  ) u_rf_flops (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[11]),
      .checked_reads(checked_reads[11])
  );

  tb_ram_harness #(
      .WORDS(128),
      .WIDTH(128),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b1),
      .NAME("1r1w 128x128")
  ) u_rf_128x128 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[12]),
      .checked_reads(checked_reads[12])
  );

  tb_ram_harness #(
      .WORDS(64),
      .WIDTH(128),
      .OUTPUT_REG(1'b1),
      .TWO_PORT(1'b1),
      .NAME("1r1w 64x128 reg")
  ) u_rf_64x128 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[13]),
      .checked_reads(checked_reads[13])
  );

  tb_ram_harness #(
      .WORDS(96),
      .WIDTH(46),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b1),
      .NAME("1r1w 96x46")
  ) u_rf_96x46 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[14]),
      .checked_reads(checked_reads[14])
  );

  tb_ram_harness #(
      .WORDS(32),
      .WIDTH(184),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b1),
      .NAME("1r1w 32x184")
  ) u_rf_32x184 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[15]),
      .checked_reads(checked_reads[15])
  );

  tb_ram_harness #(
      .WORDS(256),
      .WIDTH(64),
      .OUTPUT_REG(1'b0),
      .TWO_PORT(1'b1),
      .NAME("1r1w 256x64")
  ) u_rf_256x64 (
      .clk(clk),
      .rst_n(rst_n),
      .errors(errors[16]),
      .checked_reads(checked_reads[16])
  );

  initial begin
    int unsigned total_errors;

    names = '{
        "sp 64x32 reg",
        "sp 100x40",
        "sp 256x256",
        "sp 1280x512",
        "sp 1024x512 reg",
        "sp 64x512",
        "sp 512x64 reg",
        "sp 2048x32",
        "sp 256x100",
        "sp 128x64",
        "sp 256x32",
        "1r1w 32x16 reg",
        "1r1w 128x128",
        "1r1w 64x128 reg",
        "1r1w 96x46",
        "1r1w 32x184",
        "1r1w 256x64"
    };
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_ram: seed %0d, %0d cycles", seed, Cycles);

    // Leave the random start state through reset
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(posedge clk);

      // Reset in mid-traffic, a short and a long one
      if (cycle == Cycles / 3 || cycle == 2 * Cycles / 3) begin
        $display("tb_ram: reset at cycle %0d", cycle);
        rst_n <= 1'b0;
      end else if (cycle == Cycles / 3 + 1 || cycle == 2 * Cycles / 3 + 4) begin
        rst_n <= 1'b1;
      end

      if (cycle % 5000 == 0) begin
        $display("tb_ram: cycle %0d", cycle);
      end
    end

    total_errors = 0;
    for (int unsigned index = 0; index < Harnesses; index++) begin
      $display("tb_ram: %s: %0d reads checked, %0d errors", names[index], checked_reads[index],
               errors[index]);
      total_errors += errors[index];
      if (checked_reads[index] < Cycles / 10) begin
        $display("ERROR: %s checked too few reads", names[index]);
        total_errors++;
      end
    end

    if (total_errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", total_errors);
      $fatal(1, "tb_ram failed");
    end
  end

endmodule

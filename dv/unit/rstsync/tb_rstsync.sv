// Reset synchronizer testbench

module tb_rstsync;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Outputs = 3;
  localparam int unsigned Delay = 3;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic        [Outputs-1:0] rst_n_sync;
  logic        [Outputs-1:0] rst_n_stage;
  logic        [  Delay-1:0] history = '0;
  logic                      top_sync;
  logic        [        4:0] top_stage;

  int unsigned               seed = 1;
  int unsigned               errors = 0;
  int unsigned               checked = 0;
  int unsigned               pulses = 0;
  int unsigned               run_left = 0;

  always #5 clk = ~clk;

  pgn_reset_sync #(
      .OUTPUTS(Outputs)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // One tree stage behind each branch
  for (genvar branch = 0; branch < Outputs; branch++) begin : g_stage
    pgn_reset_stage u_stage (
        .clk(clk),
        .rst_n(rst_n_sync[branch]),
        .rst_n_out(rst_n_stage[branch])
    );
  end

  // The top's reset tree on the same pad
  pgn_top_reset u_top_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(top_sync),
      .host_rst_n(top_stage[0]),
      .cmd_rst_n(top_stage[1]),
      .mem_rst_n(top_stage[2]),
      .cache_rst_n(top_stage[3]),
      .perf_rst_n(top_stage[4])
  );

  // Check the branches two cycles and the stages three cycles behind the pad
  always @(posedge clk) begin
    if ($time > 10 * (Delay + 1)) begin
      if (rst_n_sync !== {Outputs{history[1]}} || rst_n_stage !== {Outputs{history[2]}}) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR %0t: rst_n_sync %b rst_n_stage %b, expected %b and %b", $time,
                   rst_n_sync, rst_n_stage, {Outputs{history[1]}}, {Outputs{history[2]}});
        end
      end else begin
        checked++;
      end
      if (top_sync !== history[1] || top_stage !== {5{history[2]}}) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR %0t: top tree rst_n_sync %b stages %b, expected %b and %b", $time,
                   top_sync, top_stage, history[1], {5{history[2]}});
        end
      end
    end
    history <= {history[Delay-2:0], rst_n};
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_rstsync: seed %0d, %0d cycles", seed, Cycles);

    // Alternate runs of reset and of operation, including single-cycle pulses
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (run_left == 0) begin
        rst_n <= !rst_n;
        if (rst_n) begin
          pulses++;
        end
        run_left = ($urandom_range(3) == 0) ? 1 : $urandom_range(40, 1);
      end
      run_left--;

      if (cycle % 5000 == 0) begin
        $display("tb_rstsync: cycle %0d, %0d reset pulses", cycle, pulses);
      end
    end

    $display("tb_rstsync: %0d cycles checked, %0d reset pulses, %0d errors", checked, pulses,
             errors);
    if (pulses < 100) begin
      errors++;
      $display("ERROR: too few reset pulses");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_rstsync failed");
    end
  end

endmodule

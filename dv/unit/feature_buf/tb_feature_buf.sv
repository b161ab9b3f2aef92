// Feature memory testbench

module tb_feature_buf;
  import pgn_pkg::*;

  localparam int unsigned Ports = 6;
  localparam int unsigned GvecPorts = 5;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned ContendCycle = 12000;
  localparam int unsigned SameHalfCycle = 18000;
  localparam int unsigned ResetCycle = 25000;
  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned FlushLongest = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned seed = 1;
  int unsigned errors = 0;
  logic [Ports-1:0] flush = '0;
  bit flushing = 1'b0;

  always #5 clk = ~clk;

  pgn_fbuf_if feature_port[Ports] ();
  pgn_fbuf_if gvec_port[GvecPorts] ();

  pgn_feature_buf #(
      .PORTS(Ports)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .port_flush(flush),
      .port(feature_port)
  );

  pgn_gvec_store #(
      .PORTS(GvecPorts)
  ) dut_gvec (
      .clk  (clk),
      .rst_n(rst_n),
      .port (gvec_port)
  );

  // One harness drives and checks each memory
  tb_feature_buf_harness #(
      .PORTS(Ports),
      .WORDS_USED(FEAT_WORDS),
      .BANKS(FEAT_BANKS),
      .WAIT_LIMIT(2 * Ports * Ports)
  ) u_feature (
      .clk   (clk),
      .rst_n (rst_n),
      .served(dut.grant),
      .flush (flush),
      .port  (feature_port)
  );

  // The store answers in the cycle it accepts, so acceptance is service
  logic [GvecPorts-1:0] gvec_served;
  for (genvar p = 0; p < GvecPorts; p++) begin : g_gvec_served
    assign gvec_served[p] = gvec_port[p].req_valid && gvec_port[p].req_ready;
  end

  tb_feature_buf_harness #(
      .PORTS(GvecPorts),
      .WORDS_USED(16),
      .READY_FROM_STATE(1'b0)
  ) u_gvec (
      .clk   (clk),
      .rst_n (rst_n),
      .served(gvec_served),
      .flush ('0),
      .port  (gvec_port)
  );

  // Flush a few clients at a time for 1 to 24 cycles, while their reads wait behind
  // the other ports' requests
  initial begin
    @(posedge flushing);
    while (flushing) begin
      repeat ($urandom_range(300, 40)) @(negedge clk);
      if (!flushing || !rst_n) continue;
      flush = Ports'($urandom_range((1 << Ports) - 2, 1));
      repeat ($urandom_range(FlushLongest, 1)) @(negedge clk);
      flush = '0;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_feature_buf: seed %0d, %0d cycles", seed, Cycles);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    flushing = 1'b1;
    for (int unsigned cycle = 1; cycle <= Cycles; cycle++) begin
      @(negedge clk);
      if (cycle == ContendCycle) begin
        $display("tb_feature_buf: every port requesting at cycle %0d", cycle);
        u_feature.contend();
        u_gvec.contend();
      end
      if (cycle == SameHalfCycle) begin
        $display("tb_feature_buf: every port on one bank half at cycle %0d", cycle);
        u_feature.same_half();
        u_gvec.same_half();
      end
      if (cycle == ResetCycle) begin
        flush = '0;
        u_feature.random_traffic();
        u_gvec.random_traffic();
        $display("tb_feature_buf: reset in mid traffic at cycle %0d", cycle);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      if (cycle % 10000 == 0) begin
        $display(
            "tb_feature_buf: cycle %0d, feature memory %0d reads %0d writes, store %0d reads %0d writes",
            cycle, u_feature.reads, u_feature.writes, u_gvec.reads, u_gvec.writes);
      end
    end
    flushing = 1'b0;
    errors   = u_feature.errors + u_gvec.errors;
    $display(
        "tb_feature_buf: %0d port flushes, %0d with a request queued, %0d with a read in flight",
        u_feature.flushes, u_feature.flushed_queued, u_feature.flushed_in_flight);
    $display("tb_feature_buf: %0d first reads after a flush answered", u_feature.reads_after_flush);
    if (u_feature.flushed_queued < 100 || u_feature.reads_after_flush < 100) begin
      $display("ERROR: too few flushes of a port with a request queued");
      errors++;
    end
    $display("tb_feature_buf: worst wait %0d and %0d cycles, conflicts %0d and %0d",
             u_feature.worst_wait, u_gvec.worst_wait, u_feature.conflicts, u_gvec.conflicts);
    $display("tb_feature_buf: worst time from acceptance to service %0d, %0d contended cycles",
             u_feature.worst_service, u_feature.contended_cycles);
    if (u_feature.contended_cycles < 5000) begin
      $display("ERROR: too few cycles with several queue heads waiting");
      errors++;
    end
    if (u_feature.reads < 1000 || u_gvec.reads < 1000) begin
      $display("ERROR: too little traffic");
      errors++;
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "tb_feature_buf failed");
    end
    $finish;
  end

endmodule

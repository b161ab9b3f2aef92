// Formal property harnesses under random stimulus

module tb_props;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Streams = 4;

  logic                      clk = 1'b0;
  logic                      rst_n;
  logic        [Streams-1:0] in_valid;
  logic        [Streams-1:0] out_ready;
  logic        [Streams-1:0] mark;
  logic        [        3:0] data        [Streams];
  logic        [        3:0] req;
  logic                      hold;
  logic                      take;
  logic                      give;
  logic                      queue_clear;
  logic                      queue_valid;
  logic        [        3:0] queue_data;
  logic                      queue_pop;
  logic                      queue_mark;
  logic        [Streams-1:0] in_ready;
  int unsigned               seed;

  always #5 clk = !clk;

  // Sample each stream's ready at the clock edge
  always_ff @(posedge clk) begin
    in_ready <= {
      u_skid.in_ready, u_fifo_ram.in_ready, u_fifo_pass_through.in_ready, u_fifo_flops.in_ready
    };
  end

  // Harnesses of the formal proofs
  fv_stream #(
      .KIND(0),
      .WIDTH(4),
      .DEPTH(4),
      .PASS_THROUGH(1'b0),
      .LATENCY(0)
  ) u_fifo_flops (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[0]),
      .in_data(data[0]),
      .out_ready(out_ready[0]),
      .mark(mark[0])
  );

  fv_stream #(
      .KIND(0),
      .WIDTH(4),
      .DEPTH(3),
      .PASS_THROUGH(1'b1),
      .LATENCY(0)
  ) u_fifo_pass_through (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[1]),
      .in_data(data[1]),
      .out_ready(out_ready[1]),
      .mark(mark[1])
  );

  fv_stream #(
      .KIND(0),
      .WIDTH(2),
      .DEPTH(34),
      .PASS_THROUGH(1'b0),
      .LATENCY(3)
  ) u_fifo_ram (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[2]),
      .in_data(data[2][1:0]),
      .out_ready(out_ready[2]),
      .mark(mark[2])
  );

  fv_stream #(
      .KIND(1),
      .WIDTH(4),
      .LATENCY(1)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid[3]),
      .in_data(data[3]),
      .out_ready(out_ready[3]),
      .mark(mark[3])
  );

  fv_rr_arb #(
      .N(4)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (req),
      .hold (hold)
  );

  fv_credit #(
      .CREDITS(5)
  ) u_credit (
      .clk  (clk),
      .rst_n(rst_n),
      .take (take),
      .give (give)
  );

  fv_fbuf_queue #(
      .WIDTH(4)
  ) u_fbuf_queue (
      .clk(clk),
      .rst_n(rst_n),
      .clear(queue_clear),
      .in_valid(queue_valid),
      .in_data(queue_data),
      .pop(queue_pop),
      .mark(queue_mark)
  );

  // Drive random inputs within the proofs' assumptions
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("tb_props: seed %0d, %0d cycles", seed, Cycles);
    rst_n = 1'b0;
    in_valid = '0;
    out_ready = '0;
    mark = '0;
    req = '0;
    hold = 1'b0;
    take = 1'b0;
    give = 1'b0;
    queue_clear = 1'b0;
    queue_valid = 1'b0;
    queue_data = '0;
    queue_pop = 1'b0;
    queue_mark = 1'b0;
    for (int stream = 0; stream < Streams; stream++) begin
      data[stream] = '0;
    end
    repeat (3) @(posedge clk);
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      rst_n = (cycle % 5000) > 2;
      for (int stream = 0; stream < Streams; stream++) begin
        // Hold an offer until it is taken, as the checkers require
        if (!rst_n || !in_valid[stream] || in_ready[stream]) begin
          in_valid[stream] = ($urandom % 4) != 0;
          data[stream] = 4'($urandom);
        end
        out_ready[stream] = ($urandom % 3) != 0;
        mark[stream] = ($urandom % 8) == 0;
      end
      req = 4'($urandom);
      hold = (($urandom % 4) == 0) && ((u_arb.granted_before & req) != '0);
      take = (($urandom % 2) == 0) && u_credit.available;
      give = (($urandom % 2) == 0) && ((u_credit.outstanding != '0) || take);
      queue_clear = ($urandom % 64) == 0;
      queue_valid = ($urandom % 4) != 0;
      queue_data = 4'($urandom);
      queue_pop = ($urandom % 3) != 0;
      queue_mark = ($urandom % 8) == 0;
      if (cycle % 5000 == 4999) begin
        $display("tb_props: %0d cycles", cycle + 1);
      end
    end
    $display("RESULT: PASS");
    $finish;
  end

endmodule

// Host interface register and counter testbench

module tb_host_if;
  import pgn_pkg::*;

  localparam int unsigned AddWidth = 16;
  localparam int unsigned FastCounter = 4;
  localparam int unsigned SlowCounter = 5;
  localparam int unsigned RandomCounter = 6;
  localparam logic [AddWidth-1:0] FastAdd = '1;
  localparam logic [AddWidth-1:0] SlowAdd = AddWidth'(16'hfffe);
  localparam int unsigned Wraps = 9;
  localparam int Offsets[4] = '{0, 1, 0, -1};

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // AXI4-Lite target
  logic [AXIL_ADDR_W-1:0] araddr = '0;
  logic arvalid = 1'b0;
  logic arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready = 1'b0;
  logic [AXIL_ADDR_W-1:0] awaddr = '0;
  logic awvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic wvalid = 1'b0;
  logic awready, wready, bvalid;
  logic [1:0] bresp;
  logic irq;
  logic [WDOG_MEM_TERM_W-1:0] wdog_mem_term;

  logic [PERF_COUNTERS-1:0][AddWidth-1:0] perf_add = '0;
  logic busy = 1'b0;

  pgn_host_cmd_if cmd ();

  int unsigned seed = 1;
  int unsigned errors = 0;
  int unsigned reads = 0;
  int unsigned carry_reads = 0;
  int unsigned wraps = 0;

  always #5 clk = ~clk;

  pgn_host_if #(
      .PERF_ADD_W(AddWidth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot('0),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(1'b1),
      .s_axil_araddr(araddr),
      .s_axil_arprot('0),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
      .irq(irq),
      .cmd(cmd.host),
      .wdog_mem_term(wdog_mem_term),
      .perf_add(perf_add)
  );

  // Drive the command processor's side quietly
  assign cmd.ring_advance = '0;
  assign cmd.cq_push = 1'b0;
  assign cmd.errlog_valid = 1'b0;
  assign cmd.errlog = '0;
  assign cmd.busy = busy;
  assign cmd.generation = '0;
  assign cmd.epoch = '0;
  assign cmd.graph_event = 1'b0;
  assign cmd.job_event = 1'b0;

  // Reference counts, with the event sums registered as in the block
  logic [PERF_COUNTERS-1:0][63:0] model_count;
  logic [PERF_COUNTERS-1:0][AddWidth-1:0] model_add_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count <= '0;
      model_add_q <= '0;
    end else begin
      model_add_q <= perf_add;
      for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
        if (counter == PERF_CYCLES) begin
          model_count[counter] <= model_count[counter] + 64'd1;
        end else if (counter == PERF_BUSY) begin
          model_count[counter] <= model_count[counter] + 64'(busy);
        end else if (counter == PERF_GRAPHS || counter == PERF_JOBS) begin
          model_count[counter] <= model_count[counter];
        end else begin
          model_count[counter] <= model_count[counter] + 64'(model_add_q[counter]);
        end
      end
    end
  end

  // Change the random events at every falling edge
  always @(negedge clk) begin
    busy <= 1'(($urandom % 4) != 0);
    perf_add[RandomCounter] <= AddWidth'($urandom);
  end

  // Read one register, returning the reference count at the accepting edge
  task automatic read_register(input logic [AXIL_ADDR_W-1:0] address, input int counter,
                               output logic [31:0] data, output logic [63:0] expected);
    @(negedge clk);
    araddr  = address;
    arvalid = 1'b1;
    if (rvalid) begin
      $error("tb_host_if: read response still pending");
    end
    @(posedge clk);
    expected = model_count[counter];
    @(negedge clk);
    arvalid = 1'b0;
    rready  = 1'b1;
    if (!rvalid || rresp != RESP_OKAY) begin
      errors++;
      $display("ERROR %0t: no OKAY response to a read of 0x%04h", $time, address);
    end
    data = rdata;
    @(negedge clk);
    rready = 1'b0;
  endtask

  // Write one register, address and data together
  task automatic write_register(input logic [AXIL_ADDR_W-1:0] address, input logic [31:0] data,
                                input logic [3:0] strobes);
    @(negedge clk);
    awaddr  = address;
    wdata   = data;
    wstrb   = strobes;
    awvalid = 1'b1;
    wvalid  = 1'b1;
    do @(posedge clk); while (!awready);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    if (!bvalid || bresp != RESP_OKAY) begin
      errors++;
      $display("ERROR %0t: no OKAY response to a write of 0x%04h", $time, address);
    end
  endtask

  // Write the barrier lead and check what the register and the command side hold
  task automatic check_lead(input logic [31:0] data, input logic [3:0] strobes,
                            input logic [BARRIER_LEAD_W-1:0] want);
    logic [31:0] value;
    logic [63:0] unused;
    write_register(REG_BARRIER_LEAD, data, strobes);
    read_register(REG_BARRIER_LEAD, 0, value, unused);
    if (value !== 32'(want) || cmd.barrier_lead !== want) begin
      errors++;
      $display(
          "ERROR %0t: BARRIER_LEAD after 0x%08h under strobes %b reads 0x%08h, drives %0d, not %0d",
          $time, data, strobes, value, cmd.barrier_lead, want);
    end
  endtask

  // Read both halves of a counter and check them against the reference
  task automatic check_counter(input int counter);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected;
    logic [63:0] unused;
    logic [AXIL_ADDR_W-1:0] address;
    address = REG_PERF_BASE + AXIL_ADDR_W'(8 * counter);
    read_register(address, counter, low, expected);
    read_register(address + 16'd4, counter, high, unused);
    reads++;
    if (expected[31:0] < 32'(FastAdd) && expected[63:32] != 0) begin
      carry_reads++;
    end
    if ({high, low} !== expected) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR %0t: counter %0d read 0x%08h_%08h, expected 0x%016h", $time, counter, high,
                 low, expected);
      end
    end
  endtask

  initial begin
    longint unsigned cycles;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // Run enough cycles for the fast counter to wrap its low half at every read phase
    cycles = longint'(Wraps) * ((64'd1 << 32) / 64'(FastAdd) + 64'd1);
    $display("tb_host_if: seed %0d, %0d cycles, %0d wraps of counter %0d", seed, cycles, Wraps,
             FastCounter);

    // Hold reset from the random start state
    perf_add[FastCounter] = FastAdd;
    perf_add[SlowCounter] = SlowAdd;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Barrier lead: the reset value, every lead, a written 0 held as 1, upper bits dropped
    $display("tb_host_if: barrier lead register");
    check_lead(32'(BARRIER_LEAD_RESET), 4'h0, BARRIER_LEAD_RESET);
    for (int unsigned lead = 1; lead < (1 << BARRIER_LEAD_W); lead++) begin
      check_lead(32'(lead), 4'hF, BARRIER_LEAD_W'(lead));
    end
    check_lead(32'h0000_0000, 4'hF, BARRIER_LEAD_W'(1));
    check_lead(32'hFFFF_FFF5, 4'hF, BARRIER_LEAD_W'(5));
    check_lead(32'hFFFF_FFF0, 4'hF, BARRIER_LEAD_W'(1));
    check_lead(32'h0000_0009, 4'hF, BARRIER_LEAD_W'(9));
    check_lead(32'h0000_0003, 4'hE, BARRIER_LEAD_W'(9));
    check_lead(32'h0000_0000, 4'h0, BARRIER_LEAD_W'(9));
    check_lead(32'h0000_0000, 4'h1, BARRIER_LEAD_W'(1));

    // Read the two fast counters in turn, and aim a read of the fast counter at each of
    // the cycles around a wrap of its low half
    for (int unsigned loop = 1; model_count[PERF_CYCLES] < cycles; loop++) begin
      longint unsigned to_wrap;
      to_wrap = ((64'd1 << 32) - 64'(model_count[FastCounter][31:0]) + 64'(FastAdd) - 1) /
          64'(FastAdd);
      if (to_wrap <= 8) begin
        repeat (int'(to_wrap) - 1 + Offsets[wraps%4]) @(negedge clk);
        check_counter(FastCounter);
        wraps++;
      end
      check_counter(FastCounter);
      check_counter(SlowCounter);
      if (loop % 8192 == 0) begin
        check_counter(RandomCounter);
        check_counter(PERF_CYCLES);
        check_counter(PERF_BUSY);
        $display("tb_host_if: cycle %0d, %0d counter reads, %0d errors", model_count[PERF_CYCLES],
                 reads, errors);
      end
    end

    // Read every counter once
    for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
      check_counter(counter);
    end

    $display("tb_host_if: %0d counter reads, %0d just after a low-half wrap", reads, carry_reads);
    if (carry_reads == 0) begin
      errors++;
      $display("ERROR: no read fell just after a low-half wrap");
    end
    if (errors != 0) begin
      $error("tb_host_if: FAIL, %0d errors", errors);
      $display("RESULT: FAIL (%0d errors)", errors);
    end else begin
      $display("RESULT: PASS");
    end
    $finish;
  end

endmodule

// RAM wrapper harness

module tb_ram_harness #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned WIDTH = 32,
    parameter bit OUTPUT_REG = 1'b0,
    parameter bit TWO_PORT = 1'b0,
    parameter string NAME = "ram"
) (
    input  logic        clk,
    input  logic        rst_n,
    output int unsigned errors,
    output int unsigned checked_reads
);

  localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned Latency = OUTPUT_REG ? 2 : 1;
  localparam int unsigned HotWords = 8;

  // Port signals, driven after each clock edge
  logic                 en = 1'b0;
  logic                 we = 1'b0;
  logic [AddrWidth-1:0] addr = '0;
  logic                 ren = 1'b0;
  logic [AddrWidth-1:0] raddr = '0;
  logic                 wen = 1'b0;
  logic [AddrWidth-1:0] waddr = '0;
  logic [    WIDTH-1:0] wdata = '0;
  logic [    WIDTH-1:0] rdata;

  // Reference model
  logic [    WIDTH-1:0] model        [   WORDS];
  bit                   written      [   WORDS];
  bit                   pending_valid[ Latency];
  logic [    WIDTH-1:0] pending_data [ Latency];
  logic [AddrWidth-1:0] pending_addr [ Latency];
  logic [AddrWidth-1:0] hot          [HotWords];

  initial begin
    errors = 0;
    checked_reads = 0;
    for (int unsigned index = 0; index < WORDS; index++) begin
      written[index] = 1'b0;
    end
    for (int unsigned index = 0; index < HotWords; index++) begin
      hot[index] = AddrWidth'($urandom_range(WORDS - 1));
    end
    for (int unsigned stage = 0; stage < Latency; stage++) begin
      pending_valid[stage] = 1'b0;
    end
  end

  if (TWO_PORT) begin : g_1r1w
    pgn_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH),
        .OUTPUT_REG(OUTPUT_REG)
    ) dut (
        .clk  (clk),
        .rst_n(rst_n),
        .ren  (ren),
        .raddr(raddr),
        .rdata(rdata),
        .wen  (wen),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_sp
    pgn_ram_sp #(
        .WORDS(WORDS),
        .WIDTH(WIDTH),
        .OUTPUT_REG(OUTPUT_REG)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .en(en),
        .we(we),
        .addr(addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // Report one error
  task automatic fail(input string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR %0t %s: %s", $time, NAME, message);
    end
  endtask

  // Draw an address, often from a small hot set so that reads meet recent writes
  function automatic logic [AddrWidth-1:0] draw_addr();
    if ($urandom_range(2) == 0) begin
      return hot[$urandom_range(HotWords-1)];
    end
    return AddrWidth'($urandom_range(WORDS - 1));
  endfunction

  // Check, model and drive, all at the clock edge
  always @(posedge clk) begin
    bit                   read;
    bit                   write;
    logic [AddrWidth-1:0] read_addr;
    logic [AddrWidth-1:0] write_addr;

    // Compare the read that completes in this cycle
    if (pending_valid[Latency-1]) begin
      checked_reads++;
      if (rdata !== pending_data[Latency-1]) begin
        fail(
            $sformatf(
            "word %0d read %h, expected %h", pending_addr[Latency-1], rdata, pending_data[Latency-1]
            ));
      end
    end

    // Requests sampled at this edge
    read       = TWO_PORT ? ren : (en && !we);
    write      = TWO_PORT ? wen : (en && we);
    read_addr  = TWO_PORT ? raddr : addr;
    write_addr = TWO_PORT ? waddr : addr;

    // Shift the read pipeline, dropping reads that were in flight at reset
    for (int stage = Latency - 1; stage > 0; stage--) begin
      pending_valid[stage] = pending_valid[stage-1] && rst_n;
      pending_data[stage]  = pending_data[stage-1];
      pending_addr[stage]  = pending_addr[stage-1];
    end
    pending_valid[0] = rst_n && read && written[read_addr];
    pending_data[0]  = model[read_addr];
    pending_addr[0]  = read_addr;

    // Writes land after the read of the same cycle, in reset too, as the array has no reset
    if (write) begin
      model[write_addr]   = wdata;
      written[write_addr] = 1'b1;
    end

    // Drive the next cycle. Only reads go out in reset, so the first cycle after it reads.
    if (!rst_n) begin
      en    <= 1'b1;
      we    <= 1'b0;
      ren   <= 1'b1;
      wen   <= 1'b0;
      addr  <= hot[0];
      raddr <= hot[0];
    end else begin
      en <= ($urandom_range(9) < 7);
      we <= ($urandom_range(1) == 0);
      ren <= ($urandom_range(9) < 6);
      wen <= ($urandom_range(9) < 6);
      addr <= draw_addr();
      raddr <= draw_addr();
      waddr <= draw_addr();
      wdata <= WIDTH'({
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom(),
        $urandom()
      });
    end
  end

endmodule

// Graph vector store

module pgn_gvec_store
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 5
) (
    input logic              clk,
    input logic              rst_n,
          pgn_fbuf_if.memory port [PORTS]
);

  // Two buffers of two graphs of four words, as one bank of two halves. The store answers
  // in a fixed FBUF_LATENCY cycles, because its clients pipeline on that latency.
  localparam int unsigned Words = 2 * GRAPHS_PER_WAVE * MAX_WPN;
  localparam int unsigned Banks = 1;
  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned Halves = 2 * Banks;
  localparam int unsigned BankWords = Words / Banks;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;
  localparam int unsigned PortWidth = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam logic [PortWidth-1:0] LastPort = PortWidth'(PORTS - 1);

  // Flattened port requests
  logic [    PORTS-1:0]                    req_valid;
  logic [    PORTS-1:0]                    req_write;
  logic [    PORTS-1:0][BankAddrWidth-1:0] req_word;
  logic [    PORTS-1:0][    BankWidth-1:0] req_bank;
  logic [    PORTS-1:0][       WORD_W-1:0] req_wdata;
  logic [    PORTS-1:0][       Halves-1:0] req_need;
  logic [    PORTS-1:0]                    accept;

  // Arbitration state
  logic [PortWidth-1:0]                    rotation;
  logic [   Halves-1:0]                    taken;
  logic [    PORTS-1:0]                    order_valid;
  logic [    PORTS-1:0][       Halves-1:0] order_need;
  logic [    PORTS-1:0]                    order_accept;

  // Bank halves
  logic [   Halves-1:0][        PORTS-1:0] owner;
  logic [   Halves-1:0]                    half_en;
  logic [   Halves-1:0]                    half_we;
  logic [   Halves-1:0][BankAddrWidth-1:0] half_addr;
  logic [   Halves-1:0][    HalfWidth-1:0] half_wdata;
  logic [   Halves-1:0]                    access_en;
  logic [   Halves-1:0]                    access_we;
  logic [   Halves-1:0][BankAddrWidth-1:0] access_addr;
  logic [   Halves-1:0][    HalfWidth-1:0] access_wdata;
  logic [   Halves-1:0][    HalfWidth-1:0] half_data;

  // Read pipeline per port
  logic [    PORTS-1:0]                    read_first;
  logic [    PORTS-1:0]                    read_second;
  logic [    PORTS-1:0][    BankWidth-1:0] bank_first;
  logic [    PORTS-1:0][    BankWidth-1:0] bank_second;

  // Flatten the ports
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign req_valid[p] = port[p].req_valid;
    assign req_write[p] = port[p].req_write;
    assign req_word[p]  = port[p].req_addr[BankAddrWidth-1:0];
    assign req_wdata[p] = port[p].req_wdata;
    if (Banks > 1) begin : g_bank
      assign req_bank[p] = port[p].req_addr[BankAddrWidth+:BankWidth];
    end else begin : g_single_bank
      assign req_bank[p] = '0;
    end
    always_comb begin
      req_need[p] = '0;
      req_need[p][1:0] = port[p].req_half;
      req_need[p] = req_need[p] << (2 * req_bank[p]);
    end
    assign port[p].req_ready = accept[p];
    assign port[p].rsp_valid = read_second[p];
    always_comb begin
      port[p].rsp_data = '0;
      for (int unsigned b = 0; b < Banks; b++) begin
        if (bank_second[p] == BankWidth'(b)) begin
          port[p].rsp_data = {half_data[2*b+1], half_data[2*b]};
        end
      end
    end
  end

  // Grant in rotating order a request whose halves are all still free. The port at the
  // head of the rotation always wins, so every request waits at most PORTS - 1 cycles.
  // Turn the requests into rotation order first, so that the chain of half checks is short.
  always_comb begin
    order_valid = '0;
    order_need  = '0;
    for (int unsigned position = 0; position < PORTS; position++) begin
      for (int unsigned start = 0; start < PORTS; start++) begin
        if (rotation == PortWidth'(start)) begin
          order_valid[position] = req_valid[(start+position)%PORTS];
          order_need[position]  = req_need[(start+position)%PORTS];
        end
      end
    end
  end

  always_comb begin
    taken = '0;
    for (int unsigned position = 0; position < PORTS; position++) begin
      order_accept[position] = order_valid[position] && ((order_need[position] & taken) == '0);
      if (order_accept[position]) begin
        taken = taken | order_need[position];
      end
    end
  end

  // Return the grants to port order
  always_comb begin
    accept = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned start = 0; start < PORTS; start++) begin
        if (rotation == PortWidth'(start)) begin
          accept[p] = rst_n && order_accept[(p+PORTS-start)%PORTS];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rotation <= '0;
    end else begin
      rotation <= (rotation == LastPort) ? '0 : rotation + 1'b1;
    end
  end

  // Route each granted request to its halves
  always_comb begin
    for (int unsigned h = 0; h < Halves; h++) begin
      half_we[h]    = 1'b0;
      half_addr[h]  = '0;
      half_wdata[h] = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        owner[h][p] = accept[p] && req_need[p][h];
        if (owner[h][p]) begin
          half_we[h]    = half_we[h] | req_write[p];
          half_addr[h]  = half_addr[h] | req_word[p];
          half_wdata[h] = half_wdata[h] | req_wdata[p][(h%2)*HalfWidth+:HalfWidth];
        end
      end
      half_en[h] = (owner[h] != '0);
    end
  end

  // Register the granted access in front of the RAM, whose output register then drives the
  // ports. Every access moves by the same cycle, so reads and writes keep their order and a
  // read still answers two cycles after its grant.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_en <= '0;
    end else begin
      access_en <= half_en;
    end
  end

  always_ff @(posedge clk) begin
    access_we    <= half_we;
    access_addr  <= half_addr;
    access_wdata <= half_wdata;
  end

  // Bank half RAMs
  for (genvar h = 0; h < Halves; h++) begin : g_half
    pgn_ram_sp #(
        .WORDS(BankWords),
        .WIDTH(HalfWidth)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .en(access_en[h]),
        .we(access_we[h]),
        .addr(access_addr[h]),
        .wdata(access_wdata[h]),
        .rdata(half_data[h])
    );
  end

  // Track reads to their response cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_first  <= '0;
      read_second <= '0;
    end else begin
      read_first  <= accept & ~req_write;
      read_second <= read_first;
    end
  end

  // Bank of each read, to pick its data
  always_ff @(posedge clk) begin
    bank_first  <= req_bank;
    bank_second <= bank_first;
  end

endmodule

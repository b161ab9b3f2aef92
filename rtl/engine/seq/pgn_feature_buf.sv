// Feature memory

module pgn_feature_buf
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 6,
    parameter int unsigned WORDS = FEAT_WORDS,
    parameter int unsigned BANKS = FEAT_BANKS
) (
    input logic                    clk,
    input logic                    rst_n,
    // Ports whose client is flushed
    input logic        [PORTS-1:0] port_flush,
          pgn_fbuf_if.memory       port      [PORTS]
);

  localparam int unsigned HalfWidth = WORD_W / 2;
  localparam int unsigned Halves = 2 * BANKS;
  localparam int unsigned BankWords = WORDS / BANKS;
  localparam int unsigned BankAddrWidth = $clog2(BankWords);
  localparam int unsigned BankWidth = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PortWidth = (PORTS > 1) ? $clog2(PORTS) : 1;
  localparam logic [PortWidth-1:0] LastPort = PortWidth'(PORTS - 1);
  localparam int unsigned StampWidth = $clog2(4 * PORTS * PORTS);

  // First stamp taken before the second
  function automatic logic older(input logic [StampWidth-1:0] first,
                                 input logic [StampWidth-1:0] second);
    logic [StampWidth-1:0] distance;
    distance = second - first;
    return (distance != '0) && !distance[StampWidth-1];
  endfunction

  // Port at position k of the rotation
  function automatic logic [PortWidth-1:0] port_at(input logic [PortWidth-1:0] start,
                                                   input logic [PortWidth-1:0] position);
    logic [PortWidth:0] index;
    index = {1'b0, start} + {1'b0, position};
    if (index >= (PortWidth + 1)'(PORTS)) begin
      index = index - (PortWidth + 1)'(PORTS);
    end
    return index[PortWidth-1:0];
  endfunction

  typedef struct packed {
    logic [StampWidth-1:0]    stamp;
    logic                     write;
    logic [BankAddrWidth-1:0] word;
    logic [BankWidth-1:0]     bank;
    logic [Halves-1:0]        need;
    logic [WORD_W-1:0]        wdata;
  } request_t;

  // Port requests as they arrive
  logic     [    PORTS-1:0]                    req_valid;
  logic     [    PORTS-1:0]                    req_write;
  logic     [    PORTS-1:0][BankAddrWidth-1:0] req_word;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    PORTS-1:0][       Halves-1:0] req_need;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    PORTS-1:0][       WORD_W-1:0] req_wdata;
  logic     [    PORTS-1:0]                    req_ready;
  request_t [    PORTS-1:0]                    req_entry;

  // Queue entries, the head in place 0
  logic     [    PORTS-1:0][              1:0] queued;
  request_t [    PORTS-1:0][              1:0] entry;
  logic     [    PORTS-1:0]                    head_valid;
  request_t [    PORTS-1:0]                    head;
  logic     [    PORTS-1:0]                    older_ahead;
  logic     [    PORTS-1:0]                    eligible;
  logic     [StampWidth-1:0]                   stamp;
  logic     [    PORTS-1:0]                    head_write;
  // Read by the checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [    PORTS-1:0][       Halves-1:0] head_need;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [    PORTS-1:0]                    grant;

  // Arbitration state, in port order and in priority order
  logic     [PortWidth-1:0]                    rotation;
  logic     [    PORTS-1:0][        PORTS-1:0] conflict;
  logic     [    PORTS-1:0]                    order_valid;
  logic     [    PORTS-1:0][        PORTS-1:0] order_conflict;
  logic     [    PORTS-1:0]                    order_grant;

  // Bank halves
  logic     [   Halves-1:0][        PORTS-1:0] owner;
  logic     [   Halves-1:0]                    half_en;
  logic     [   Halves-1:0]                    half_we;
  logic     [   Halves-1:0][BankAddrWidth-1:0] half_addr;
  logic     [   Halves-1:0][    HalfWidth-1:0] half_wdata;
  logic     [   Halves-1:0][    HalfWidth-1:0] half_rdata;
  logic     [   Halves-1:0][    HalfWidth-1:0] half_data;
  logic     [   Halves-1:0]                    half_read;

  // Read pipeline per port
  logic     [    PORTS-1:0]                    read_first;
  logic     [    PORTS-1:0]                    read_second;
  logic     [    PORTS-1:0][    BankWidth-1:0] bank_first;
  logic     [    PORTS-1:0][    BankWidth-1:0] bank_second;

  // Queue each port's requests
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    assign req_valid[p] = port[p].req_valid;
    assign req_write[p] = port[p].req_write;
    assign req_word[p]  = port[p].req_addr[BankAddrWidth-1:0];
    assign req_wdata[p] = port[p].req_wdata;

    always_comb begin
      req_entry[p]       = '0;
      req_entry[p].stamp = stamp;
      req_entry[p].write = req_write[p];
      req_entry[p].word  = req_word[p];
      req_entry[p].wdata = req_wdata[p];
      if (BANKS > 1) begin
        req_entry[p].bank = port[p].req_addr[BankAddrWidth+:BankWidth];
      end
      req_entry[p].need[1:0] = port[p].req_half;
      req_entry[p].need = req_entry[p].need << (2 * req_entry[p].bank);
      req_need[p] = req_entry[p].need;
    end

    pgn_feature_buf_queue #(
        .WIDTH($bits(request_t))
    ) u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .clear(port_flush[p]),
        .in_valid(req_valid[p]),
        .in_ready(req_ready[p]),
        .in_data(req_entry[p]),
        .pop(grant[p]),
        .valid(queued[p]),
        .entry(entry[p])
    );

    assign head_valid[p] = queued[p][0];
    assign head[p] = entry[p][0];
    assign head_write[p] = head[p].write;
    assign head_need[p] = head[p].need;
    assign port[p].req_ready = req_ready[p];
    assign port[p].rsp_valid = read_second[p];
    always_comb begin
      port[p].rsp_data = '0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        if (bank_second[p] == BankWidth'(b)) begin
          port[p].rsp_data = {half_data[2*b+1], half_data[2*b]};
        end
      end
    end
  end

  // Stamp each request with its cycle of acceptance. A request waits at most one rotation
  // for each older request it follows, under 2 x PORTS x PORTS cycles and so under half
  // the stamp's range, so the difference of two stamps orders them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stamp <= '0;
    end else begin
      stamp <= stamp + 1'b1;
    end
  end

  // Hold a head while another port has an older request queued for the same word and half,
  // where either one writes. Accesses to one word then take effect in the order the ports
  // accepted them, as before the queues, and because a head only waits for older requests
  // no wait closes a loop.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      older_ahead[p] = 1'b0;
      for (int unsigned q = 0; q < PORTS; q++) begin
        for (int unsigned slot = 0; slot < 2; slot++) begin
          if ((q != p) && queued[q][slot] && (entry[q][slot].write || head[p].write) &&
              older(entry[q][slot].stamp, head[p].stamp) &&
              (entry[q][slot].word == head[p].word) &&
              ((entry[q][slot].need & head[p].need) != '0)) begin
            older_ahead[p] = 1'b1;
          end
        end
      end
      eligible[p] = head_valid[p] && !older_ahead[p];
    end
  end

  // Grant in rotating order a queue head whose halves are all still free. The port at the
  // head of the rotation wins unless it is held for an older request. The heads are
  // compared pairwise first and turned into priority order, so the chain that remains is
  // one bit wide.
  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      for (int unsigned q = 0; q < PORTS; q++) begin
        conflict[p][q] = (head[p].need & head[q].need) != '0;
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PORTS; k++) begin
      order_valid[k] = 1'b0;
      order_conflict[k] = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (port_at(rotation, PortWidth'(k)) == PortWidth'(p)) begin
          order_valid[k] = eligible[p];
          for (int unsigned j = 0; j < PORTS; j++) begin
            for (int unsigned q = 0; q < PORTS; q++) begin
              if (port_at(rotation, PortWidth'(j)) == PortWidth'(q)) begin
                order_conflict[k][j] = conflict[p][q];
              end
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < PORTS; k++) begin
      order_grant[k] = order_valid[k];
      for (int unsigned j = 0; j < k; j++) begin
        if (order_grant[j] && order_conflict[k][j]) begin
          order_grant[k] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      grant[p] = 1'b0;
      for (int unsigned k = 0; k < PORTS; k++) begin
        if (port_at(rotation, PortWidth'(k)) == PortWidth'(p)) begin
          grant[p] = order_grant[k];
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

  // Route each granted head to its halves. Heads are flops, so the grant, the address and
  // the data select reach the macro pins in the same cycle. Heads queued before a reset
  // are still granted in its first cycle, so the reset gates the enables instead, which
  // keeps it off the priority chain.
  always_comb begin
    for (int unsigned h = 0; h < Halves; h++) begin
      half_we[h]    = 1'b0;
      half_addr[h]  = '0;
      half_wdata[h] = '0;
      for (int unsigned p = 0; p < PORTS; p++) begin
        owner[h][p] = grant[p] && head[p].need[h];
        if (owner[h][p]) begin
          half_we[h]    = half_we[h] | head_write[p];
          half_addr[h]  = half_addr[h] | head[p].word;
          half_wdata[h] = half_wdata[h] | head[p].wdata[(h%2)*HalfWidth+:HalfWidth];
        end
      end
      half_en[h] = rst_n && (owner[h] != '0);
    end
  end

  // Bank half RAMs
  for (genvar h = 0; h < Halves; h++) begin : g_half
    pgn_ram_sp #(
        .WORDS(BankWords),
        .WIDTH(HalfWidth)
    ) u_ram (
        .clk(clk),
        .rst_n(rst_n),
        .en(half_en[h]),
        .we(half_we[h]),
        .addr(half_addr[h]),
        .wdata(half_wdata[h]),
        .rdata(half_rdata[h])
    );

    // Register the RAM output before the port multiplexers
    always_ff @(posedge clk) begin
      if (half_read[h]) begin
        half_data[h] <= half_rdata[h];
      end
    end
  end

  // Track granted reads to their response cycle. A flushed port's read in flight is
  // discarded, because its client starts afresh after the flush and would take the
  // word as the answer to its next read. The flush stays off the grant chain, so a head
  // queued before the flush may still be granted in its first cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_read   <= '0;
      read_first  <= '0;
      read_second <= '0;
    end else begin
      half_read   <= half_en & ~half_we;
      read_second <= read_first & ~port_flush;
      for (int unsigned p = 0; p < PORTS; p++) begin
        read_first[p] <= grant[p] && !head_write[p] && !port_flush[p];
      end
    end
  end

  // Bank of each read, to pick its data
  always_ff @(posedge clk) begin
    bank_second <= bank_first;
    for (int unsigned p = 0; p < PORTS; p++) begin
      bank_first[p] <= head[p].bank;
    end
  end

endmodule

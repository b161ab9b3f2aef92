// Host interface

module pgn_host_if
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES    = NUM_ENGINES,
    parameter int unsigned MPUS       = NUM_MPUS,
    parameter int unsigned PERF_ADD_W = 16
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite target
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic irq,

    pgn_host_cmd_if.host cmd,
    output logic [WDOG_MEM_TERM_W-1:0] wdog_mem_term,

    // Performance events, registered and then added to their counters
    input logic [PERF_COUNTERS-1:0][PERF_ADD_W-1:0] perf_add
);

  localparam int unsigned RING_INDEX_W = 16;
  localparam int unsigned RING_SIZE_W = 17;
  localparam int unsigned ERRLOG_COUNT_W = $clog2(ERRLOG_DEPTH + 1);
  localparam int unsigned PERF_INDEX_W = $clog2(PERF_COUNTERS);
  localparam logic [31:0] CONFIG_VALUE = {
    8'(NUM_LANES), 8'(MACS_PER_TREE), 8'(NUM_TREES), 4'(MPUS - 1), 4'(ENGINES - 1)
  };

  // Registers
  logic                                           enable;
  logic    [               1:0][  AXI_ADDR_W-1:0] ring_base;
  logic    [               1:0][ RING_SIZE_W-1:0] ring_size;
  logic    [               1:0][RING_INDEX_W-1:0] ring_head;
  logic    [               1:0][RING_INDEX_W-1:0] ring_tail;
  logic    [    AXI_ADDR_W-1:0]                   cq_base;
  logic    [   RING_SIZE_W-1:0]                   cq_size;
  logic    [  RING_INDEX_W-1:0]                   cq_prod;
  logic    [  RING_INDEX_W-1:0]                   cq_cons;
  logic    [               1:0]                   irq_status;
  logic    [               1:0]                   irq_mask;
  logic    [              31:0]                   irq_coal_count;
  logic    [              31:0]                   irq_coal_timer;
  logic    [              31:0]                   errlog_overflow;
  logic    [BARRIER_LEAD_W-1:0]                   barrier_lead;

  // Interrupt coalescing
  logic    [              31:0]                   coal_pending;
  logic    [              31:0]                   coal_elapsed;
  logic                                           coal_fire;
  logic    [ PERF_COUNTERS-1:0][            31:0] perf_low;
  logic    [ PERF_COUNTERS-1:0][            31:0] perf_upper;
  logic    [ PERF_COUNTERS-1:0]                   perf_carry;
  logic    [ PERF_COUNTERS-1:0][  PERF_ADD_W-1:0] perf_event;
  logic    [ PERF_COUNTERS-1:0][  PERF_ADD_W-1:0] perf_add_q;
  logic    [              31:0]                   perf_high;
  logic                                           perf_high_carry;

  // Write channel state
  logic                                           write_fire;
  logic    [   AXIL_ADDR_W-1:0]                   write_addr;
  logic    [   AXIL_DATA_W-1:0]                   write_data;
  logic    [               3:0]                   write_strb;
  logic                                           write_hit;
  logic                                           read_fire;
  logic                                           read_hit;
  logic    [   AXIL_DATA_W-1:0]                   read_value;

  // Error log
  logic                                           errlog_push;
  logic                                           errlog_pop;
  logic                                           errlog_out_valid;
  errlog_t                                        errlog_head;
  logic    [ERRLOG_COUNT_W-1:0]                   errlog_count;
  logic                                           errlog_in_ready;
  logic                                           errlog_drop;

  // Accept a write when address and data are both present and no response waits, never in reset
  assign write_fire = rst_n && s_axil_awvalid && s_axil_wvalid && !s_axil_bvalid;
  assign s_axil_awready = write_fire;
  assign s_axil_wready = write_fire;
  assign write_addr = {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
  assign write_data = s_axil_wdata;
  assign write_strb = s_axil_wstrb;

  // Accept a read when no read data waits, never in reset
  assign read_fire = rst_n && s_axil_arvalid && !s_axil_rvalid;
  assign s_axil_arready = read_fire;

  // Merge a write under its byte strobes
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [3:0] strobes);
    logic [31:0] result;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      result[byte_index*8+:8] = strobes[byte_index] ? new_value[byte_index*8+:8] :
          old_value[byte_index*8+:8];
    end
    return result;
  endfunction

  // Decide which addresses exist
  function automatic logic mapped(input logic [AXIL_ADDR_W-1:0] address, input logic is_write);
    logic [AXIL_ADDR_W-1:0] word;
    word = address & ~16'h3;
    if (word >= REG_PERF_BASE && word < REG_PERF_BASE + 16'(8 * PERF_COUNTERS)) begin
      return !is_write;
    end
    case (word)
      REG_ID, REG_VERSION, REG_CONFIG, REG_STATUS, REG_GENERATION, REG_EPOCH, REG_RING0_TAIL,
      REG_RING1_TAIL, REG_CQ_PROD, REG_ERRLOG_COUNT, REG_ERRLOG_JOB, REG_ERRLOG_GRAPH,
      REG_ERRLOG_CODE, REG_ERRLOG_DETAIL:
      return !is_write;
      REG_ERRLOG_POP, REG_PERF_CTRL: return is_write;
      REG_CTRL, REG_RING0_BASE_LO, REG_RING0_BASE_HI, REG_RING0_SIZE, REG_RING0_HEAD,
      REG_RING1_BASE_LO, REG_RING1_BASE_HI, REG_RING1_SIZE, REG_RING1_HEAD, REG_CQ_BASE_LO,
      REG_CQ_BASE_HI, REG_CQ_SIZE, REG_CQ_CONS, REG_IRQ_STATUS, REG_IRQ_MASK, REG_IRQ_COAL_COUNT,
      REG_IRQ_COAL_TIMER, REG_WDOG_MEM_TERM, REG_BARRIER_LEAD, REG_ERRLOG_OVERFLOW:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  assign write_hit = mapped(s_axil_awaddr, 1'b1);
  assign read_hit  = mapped(s_axil_araddr, 1'b0);

  // Keep a size only when it is a power of two in range
  function automatic logic [RING_SIZE_W-1:0] legal_size(input logic [31:0] value);
    if (value >= 32'd2 && value <= 32'd65536 && (value & (value - 1)) == 0) begin
      return value[RING_SIZE_W-1:0];
    end
    return '0;
  endfunction

  // Hold a written lead of 0 as 1, the smallest lead
  function automatic logic [BARRIER_LEAD_W-1:0] legal_lead(input logic [BARRIER_LEAD_W-1:0] value);
    if (value == '0) begin
      return BARRIER_LEAD_W'(1);
    end
    return value;
  endfunction

  // Wrap an index into a ring
  function automatic logic [RING_INDEX_W-1:0] wrap(input logic [RING_INDEX_W-1:0] value,
                                                   input logic [RING_SIZE_W-1:0] size);
    logic [RING_INDEX_W-1:0] mask;
    mask = RING_INDEX_W'(size - 1'b1);
    return value & mask;
  endfunction

  // Register writes and block updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
      ring_base <= '0;
      ring_size <= '0;
      ring_head <= '0;
      ring_tail <= '0;
      cq_base <= '0;
      cq_size <= '0;
      cq_prod <= '0;
      cq_cons <= '0;
      irq_status <= '0;
      irq_mask <= '0;
      irq_coal_count <= '0;
      irq_coal_timer <= '0;
      wdog_mem_term <= WDOG_MEM_TERM_RESET;
      barrier_lead <= BARRIER_LEAD_RESET;
      errlog_overflow <= '0;
    end else begin
      // Advance tails and the producer index
      for (int ring = 0; ring < 2; ring++) begin
        if (cmd.ring_advance[ring]) begin
          ring_tail[ring] <= wrap(ring_tail[ring] + 1'b1, ring_size[ring]);
        end
      end
      if (cmd.cq_push) begin
        cq_prod <= wrap(cq_prod + 1'b1, cq_size);
      end

      // Count dropped error records
      if (errlog_drop && errlog_overflow != '1) begin
        errlog_overflow <= errlog_overflow + 1'b1;
      end

      // Apply the register write
      if (write_fire && write_hit) begin
        case (write_addr)
          REG_CTRL: enable <= merge(32'(enable), write_data, write_strb) [0];
          REG_RING0_BASE_LO: begin
            ring_base[0][31:0] <= merge(ring_base[0][31:0], write_data, write_strb) & ~32'h3f;
          end
          REG_RING0_BASE_HI: begin
            ring_base[0][AXI_ADDR_W-1:32] <=
                merge(32'(ring_base[0][AXI_ADDR_W-1:32]), write_data, write_strb) [AXI_ADDR_W-33:0];
          end
          REG_RING0_SIZE:
          ring_size[0] <= legal_size(merge(32'(ring_size[0]), write_data, write_strb));
          REG_RING0_HEAD:
          ring_head[0] <= wrap(
              RING_INDEX_W'(merge(32'(ring_head[0]), write_data, write_strb)), ring_size[0]
          );
          REG_RING1_BASE_LO: begin
            ring_base[1][31:0] <= merge(ring_base[1][31:0], write_data, write_strb) & ~32'h3f;
          end
          REG_RING1_BASE_HI: begin
            ring_base[1][AXI_ADDR_W-1:32] <=
                merge(32'(ring_base[1][AXI_ADDR_W-1:32]), write_data, write_strb) [AXI_ADDR_W-33:0];
          end
          REG_RING1_SIZE:
          ring_size[1] <= legal_size(merge(32'(ring_size[1]), write_data, write_strb));
          REG_RING1_HEAD:
          ring_head[1] <= wrap(
              RING_INDEX_W'(merge(32'(ring_head[1]), write_data, write_strb)), ring_size[1]
          );
          REG_CQ_BASE_LO: cq_base[31:0] <= merge(cq_base[31:0], write_data, write_strb) & ~32'h3f;
          REG_CQ_BASE_HI: begin
            cq_base[AXI_ADDR_W-1:32] <=
                merge(32'(cq_base[AXI_ADDR_W-1:32]), write_data, write_strb) [AXI_ADDR_W-33:0];
          end
          REG_CQ_SIZE: cq_size <= legal_size(merge(32'(cq_size), write_data, write_strb));
          REG_CQ_CONS:
          cq_cons <= wrap(RING_INDEX_W'(merge(32'(cq_cons), write_data, write_strb)), cq_size);
          REG_IRQ_MASK: irq_mask <= 2'(merge(32'(irq_mask), write_data, write_strb));
          REG_IRQ_COAL_COUNT: irq_coal_count <= merge(irq_coal_count, write_data, write_strb);
          REG_IRQ_COAL_TIMER: irq_coal_timer <= merge(irq_coal_timer, write_data, write_strb);
          REG_WDOG_MEM_TERM:
          wdog_mem_term <= WDOG_MEM_TERM_W'(merge(32'(wdog_mem_term), write_data, write_strb));
          REG_BARRIER_LEAD:
          barrier_lead <= legal_lead(
              BARRIER_LEAD_W'(merge(32'(barrier_lead), write_data, write_strb))
          );
          REG_ERRLOG_OVERFLOW: errlog_overflow <= '0;
          default: ;
        endcase
      end

      // Clear status bits, then let events set them again
      if (write_fire && write_hit && write_addr == REG_IRQ_STATUS) begin
        irq_status <= irq_status & ~(write_data[1:0] &{2{write_strb[0]}});
      end
      if (coal_fire) begin
        irq_status[IRQ_COMPLETION] <= 1'b1;
      end
      if (errlog_push || errlog_drop) begin
        irq_status[IRQ_ERROR] <= 1'b1;
      end
    end
  end

  // Signal a batch of completion entries once the count or the timer is reached
  assign coal_fire = (coal_pending != '0) &&
      (coal_pending >= irq_coal_count || coal_elapsed >= irq_coal_timer);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coal_pending <= '0;
      coal_elapsed <= '0;
    end else if (coal_fire) begin
      coal_pending <= 32'(cmd.cq_push);
      coal_elapsed <= '0;
    end else begin
      if (cmd.cq_push && coal_pending != '1) begin
        coal_pending <= coal_pending + 1'b1;
      end
      if (coal_pending != '0 && coal_elapsed != '1) begin
        coal_elapsed <= coal_elapsed + 1'b1;
      end
    end
  end

  // Write response
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_bvalid <= 1'b0;
      s_axil_bresp  <= RESP_OKAY;
    end else if (write_fire) begin
      s_axil_bvalid <= 1'b1;
      s_axil_bresp  <= write_hit ? RESP_OKAY : RESP_SLVERR;
    end else if (s_axil_bready) begin
      s_axil_bvalid <= 1'b0;
    end
  end

  // Error log
  assign errlog_push = cmd.errlog_valid && errlog_in_ready;
  assign errlog_drop = cmd.errlog_valid && !errlog_in_ready;
  assign cmd.errlog_ready = rst_n;
  assign errlog_pop = write_fire && write_hit && write_addr == REG_ERRLOG_POP && errlog_out_valid;

  pgn_fifo #(
      .WIDTH($bits(errlog_t)),
      .DEPTH(ERRLOG_DEPTH)
  ) u_errlog (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(errlog_push),
      .in_ready(errlog_in_ready),
      .in_data(cmd.errlog),
      .out_valid(errlog_out_valid),
      .out_ready(errlog_pop),
      .out_data(errlog_head),
      .count(errlog_count)
  );

  // Register the event sums, so that a counter's 64-bit add starts at a flop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_add_q <= '0;
    end else begin
      perf_add_q <= perf_add;
    end
  end

  // Select each counter's event
  always_comb begin
    for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
      if (counter == PERF_CYCLES) begin
        perf_event[counter] = PERF_ADD_W'(1);
      end else if (counter == PERF_BUSY) begin
        perf_event[counter] = PERF_ADD_W'(cmd.busy);
      end else if (counter == PERF_GRAPHS) begin
        perf_event[counter] = PERF_ADD_W'(cmd.graph_event);
      end else if (counter == PERF_JOBS) begin
        perf_event[counter] = PERF_ADD_W'(cmd.job_event);
      end else begin
        perf_event[counter] = perf_add_q[counter];
      end
    end
  end

  // Performance counters
  // The high half takes the low half's carry a cycle later, which keeps both adds at 32
  // bits. A counter's value is therefore {perf_upper + perf_carry, perf_low}.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_low   <= '0;
      perf_upper <= '0;
      perf_carry <= '0;
    end else if (write_fire && write_hit && write_addr == REG_PERF_CTRL && write_strb[0] &&
                 write_data[0]) begin
      perf_low   <= '0;
      perf_upper <= '0;
      perf_carry <= '0;
    end else begin
      for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
        {perf_carry[counter], perf_low[counter]} <= 33'(perf_low[counter]) +
            33'(perf_event[counter]);
        perf_upper[counter] <= perf_upper[counter] + 32'(perf_carry[counter]);
      end
    end
  end

  // Read mux
  always_comb begin
    logic [ AXIL_ADDR_W-1:0] word;
    logic [PERF_INDEX_W-1:0] counter;
    word = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
    counter = PERF_INDEX_W'((word - REG_PERF_BASE) >> 3);
    read_value = '0;
    if (word >= REG_PERF_BASE && word < REG_PERF_BASE + 16'(8 * PERF_COUNTERS)) begin
      read_value = word[2] ? perf_high + 32'(perf_high_carry) : perf_low[counter];
    end else begin
      case (word)
        REG_ID: read_value = BLOCK_ID;
        REG_VERSION: read_value = BLOCK_VERSION;
        REG_CONFIG: read_value = CONFIG_VALUE;
        REG_CTRL: read_value = 32'(enable);
        REG_STATUS: begin
          read_value = {
            29'd0, ring_head[1] != ring_tail[1], ring_head[0] != ring_tail[0], cmd.busy
          };
        end
        REG_GENERATION: read_value = cmd.generation;
        REG_EPOCH: read_value = 32'(cmd.epoch);
        REG_RING0_BASE_LO: read_value = ring_base[0][31:0];
        REG_RING0_BASE_HI: read_value = 32'(ring_base[0][AXI_ADDR_W-1:32]);
        REG_RING0_SIZE: read_value = 32'(ring_size[0]);
        REG_RING0_HEAD: read_value = 32'(ring_head[0]);
        REG_RING0_TAIL: read_value = 32'(ring_tail[0]);
        REG_RING1_BASE_LO: read_value = ring_base[1][31:0];
        REG_RING1_BASE_HI: read_value = 32'(ring_base[1][AXI_ADDR_W-1:32]);
        REG_RING1_SIZE: read_value = 32'(ring_size[1]);
        REG_RING1_HEAD: read_value = 32'(ring_head[1]);
        REG_RING1_TAIL: read_value = 32'(ring_tail[1]);
        REG_CQ_BASE_LO: read_value = cq_base[31:0];
        REG_CQ_BASE_HI: read_value = 32'(cq_base[AXI_ADDR_W-1:32]);
        REG_CQ_SIZE: read_value = 32'(cq_size);
        REG_CQ_PROD: read_value = 32'(cq_prod);
        REG_CQ_CONS: read_value = 32'(cq_cons);
        REG_IRQ_STATUS: read_value = 32'(irq_status);
        REG_IRQ_MASK: read_value = 32'(irq_mask);
        REG_IRQ_COAL_COUNT: read_value = irq_coal_count;
        REG_IRQ_COAL_TIMER: read_value = irq_coal_timer;
        REG_WDOG_MEM_TERM: read_value = 32'(wdog_mem_term);
        REG_BARRIER_LEAD: read_value = 32'(barrier_lead);
        REG_ERRLOG_COUNT: read_value = 32'(errlog_count);
        REG_ERRLOG_OVERFLOW: read_value = errlog_overflow;
        REG_ERRLOG_JOB: read_value = errlog_out_valid ? errlog_head.job_id : '0;
        REG_ERRLOG_GRAPH: read_value = errlog_out_valid ? errlog_head.graph_index : '0;
        REG_ERRLOG_CODE: begin
          read_value = errlog_out_valid ? {20'd0, errlog_head.source, errlog_head.code} : '0;
        end
        REG_ERRLOG_DETAIL: read_value = errlog_out_valid ? errlog_head.detail : '0;
        default: read_value = '0;
      endcase
    end
  end

  // Read response, capturing the high half of a counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axil_rvalid   <= 1'b0;
      s_axil_rdata    <= '0;
      s_axil_rresp    <= RESP_OKAY;
      perf_high       <= '0;
      perf_high_carry <= 1'b0;
    end else if (read_fire) begin
      s_axil_rvalid <= 1'b1;
      s_axil_rdata  <= read_hit ? read_value : '0;
      s_axil_rresp  <= read_hit ? RESP_OKAY : RESP_SLVERR;
      if (read_hit && s_axil_araddr >= REG_PERF_BASE && !s_axil_araddr[2]) begin
        perf_high       <= perf_upper[PERF_INDEX_W'((s_axil_araddr-REG_PERF_BASE)>>3)];
        perf_high_carry <= perf_carry[PERF_INDEX_W'((s_axil_araddr-REG_PERF_BASE)>>3)];
      end
    end else if (s_axil_rready) begin
      s_axil_rvalid <= 1'b0;
    end
  end

  // Interrupt
  assign irq = |(irq_status & irq_mask);

  // Protection bits carry no meaning here
  logic unused_prot;
  assign unused_prot = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Command processor view
  assign cmd.enable = enable;
  assign cmd.ring_base = ring_base;
  assign cmd.ring_size = ring_size;
  assign cmd.ring_head = ring_head;
  assign cmd.ring_tail = ring_tail;
  assign cmd.cq_base = cq_base;
  assign cmd.cq_size = cq_size;
  assign cmd.cq_prod = cq_prod;
  assign cmd.cq_cons = cq_cons;
  assign cmd.barrier_lead = barrier_lead;

endmodule

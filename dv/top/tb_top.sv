// Perugia-GNN top-level testbench

module tb_top
  import pgn_pkg::*;
  import tb_top_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES,
    parameter int unsigned MPUS    = NUM_MPUS
);

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;

  // AXI4-Lite
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic [            2:0] s_axil_awprot = '0;
  logic                   s_axil_awvalid = 1'b0;
  logic                   s_axil_awready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [            3:0] s_axil_wstrb = '0;
  logic                   s_axil_wvalid = 1'b0;
  logic                   s_axil_wready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready = 1'b0;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic [            2:0] s_axil_arprot = '0;
  logic                   s_axil_arvalid = 1'b0;
  logic                   s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready = 1'b0;

  // AXI4 manager
  logic [   AXI_ID_W-1:0] m_axi_awid;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [  AXI_LEN_W-1:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [     STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [   AXI_ID_W-1:0] m_axi_bid;
  logic [            1:0] m_axi_bresp;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [   AXI_ID_W-1:0] m_axi_arid;
  logic [ AXI_ADDR_W-1:0] m_axi_araddr;
  logic [  AXI_LEN_W-1:0] m_axi_arlen;
  logic [            2:0] m_axi_arsize;
  logic [            1:0] m_axi_arburst;
  logic [            3:0] m_axi_arcache;
  logic [            2:0] m_axi_arprot;
  logic                   m_axi_arvalid;
  logic                   m_axi_arready;
  logic [   AXI_ID_W-1:0] m_axi_rid;
  logic [ AXI_DATA_W-1:0] m_axi_rdata;
  logic [            1:0] m_axi_rresp;
  logic                   m_axi_rlast;
  logic                   m_axi_rvalid;
  logic                   m_axi_rready;
  logic                   irq;

  always #5 clk = ~clk;

  pgn_top #(
      .ENGINES(ENGINES),
      .MPUS(MPUS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .irq(irq)
  );

  tb_axi_memory axi_memory (
      .clk(clk),
      .rst_n(rst_n),
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  tb_protocol_checker protocol (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rready(m_axi_rready),
      .irq(irq)
  );

  tb_cover_ports port_cover (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // Host state
  int unsigned seed = 1;
  string case_name = "gcn_single";
  string work_dir;
  bit bus_busy = 1'b0;
  int unsigned ring_head[2];
  int unsigned cq_cons = 0;
  int unsigned consumed = 0;
  int unsigned cq_total = 0;
  bit service_enable = 1'b0;
  bit servicing = 1'b0;
  longint unsigned last_activity = 0;
  longint unsigned max_cycles = 2_000_000;
  longint unsigned idle_limit = 300_000;
  longint unsigned reset_cycle = 0;
  logic [31:0] irq_mask = 32'h3;

  // Status records and completion entries written before the last reset step, which the
  // counters no longer hold, and the edge at which that step sampled rst_n low
  longint unsigned records_at_reset = 0;
  int unsigned completions_at_reset = 0;
  longint unsigned fall_cycle = 0;
  int unsigned resets_done = 0;

  // Last progress, for the stall watchdog. Bus traffic and register polling do not count,
  // so a block that keeps busy without writing records still fails on cycles.
  longint unsigned progress_seen = 0;
  always @(posedge clk) begin
    if (progress != progress_seen || jobs_submitted == completions_written) begin
      last_activity <= cycle;
      progress_seen <= progress;
    end
  end

  // Register access, one at a time

  task automatic lock_bus();
    while (bus_busy) @(negedge clk);
    bus_busy = 1'b1;
  endtask

  task automatic unlock_bus();
    bus_busy = 1'b0;
  endtask

  // Drive one write and return its response
  task automatic axil_write_raw(input logic [15:0] addr, input logic [31:0] data,
                                input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    @(negedge clk);
    s_axil_awaddr  = addr;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = strb;
    s_axil_wvalid  = 1'b1;
    s_axil_bready  = 1'b1;
    while (!(aw_done && w_done)) begin
      #1;
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      @(negedge clk);
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    while (!s_axil_bvalid) @(negedge clk);
    resp = s_axil_bresp;
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read_raw(input logic [15:0] addr, output logic [31:0] data,
                               output logic [1:0] resp);
    bit done = 1'b0;
    @(negedge clk);
    s_axil_araddr  = addr;
    s_axil_arvalid = 1'b1;
    s_axil_rready  = 1'b1;
    while (!done) begin
      #1;
      if (s_axil_arready) done = 1'b1;
      @(negedge clk);
    end
    s_axil_arvalid = 1'b0;
    while (!s_axil_rvalid) @(negedge clk);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input logic [1:0] want = RESP_OKAY);
    logic [1:0] resp;
    lock_bus();
    axil_write_raw(addr, data, strb, resp);
    unlock_bus();
    if (resp !== want)
      error($sformatf("register write %h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input logic [1:0] want = RESP_OKAY);
    logic [1:0] resp;
    lock_bus();
    axil_read_raw(addr, data, resp);
    unlock_bus();
    if (resp !== want)
      error($sformatf("register read %h: response %0d, expected %0d", addr, resp, want));
  endtask

  task automatic reg_check(input logic [15:0] addr, input logic [31:0] want,
                           input logic [31:0] mask = 32'hFFFF_FFFF, input string name = "");
    logic [31:0] data;
    reg_read(addr, data);
    if ((data & mask) !== (want & mask)) begin
      error($sformatf(
            "register %h %s reads %h, expected %h under mask %h", addr, name, data, want, mask));
    end
  endtask

  // Poll a register until it shows a value under a mask
  task automatic poll_register(input logic [15:0] addr, input logic [31:0] want,
                               input logic [31:0] mask, input longint unsigned limit);
    logic [31:0] data;
    longint unsigned start = cycle;
    reg_read(addr, data);
    while ((data & mask) !== (want & mask)) begin
      if (cycle - start > limit) begin
        error($sformatf("register %h reads %h after %0d cycles, expected %h under mask %h", addr,
                        data, limit, want, mask));
        return;
      end
      reg_read(addr, data);
    end
  endtask

  // Ring and completion set-up

  // Running counters, read from the host interface's registers without a bus access
  function automatic longint unsigned running_counter(int index);
    return {
      dut.u_host_if.perf_upper[index] + 32'(dut.u_host_if.perf_carry[index]),
      dut.u_host_if.perf_low[index]
    };
  endfunction

  // Print the running figures every +perf_every=N cycles, so that part of a long run
  // still gives its barrier idle and utilization
  initial begin
    longint unsigned every;
    if ($value$plusargs("perf_every=%d", every) && every != 0) begin
      forever begin
        longint unsigned idle, layer, conv_mac, conv_busy;
        repeat (every) @(posedge clk);
        idle = running_counter(PERF_BARRIER_IDLE);
        layer = running_counter(PERF_LAYER_BUSY);
        conv_mac = running_counter(PERF_CONV_MAC);
        conv_busy = running_counter(PERF_CONV_BUSY);
        $display("%s [%0d]: running %0d graphs, barrier idle %0d of %0d layer cycles (%.1f%%), %0d MACs in %0d convolution cycles (%.1f%%)",
                 tb_name, cycle, running_counter(PERF_GRAPHS), idle, layer,
                 layer == 0 ? 0.0 : 100.0 * real'(idle) / real'(layer), conv_mac, conv_busy,
                 conv_busy == 0 ? 0.0 : 100.0 * real'(conv_mac) / (512.0 * real'(conv_busy)));
      end
    end
  end

  // Write the barrier lead of +barrier_lead=N before the first job
  task automatic set_barrier_lead();
    int unsigned lead;
    logic [31:0] held;
    if ($value$plusargs("barrier_lead=%d", lead)) begin
      reg_write(REG_BARRIER_LEAD, 32'(lead));
      reg_read(REG_BARRIER_LEAD, held);
      $display("%s: barrier lead %0d written, %0d held", tb_name, lead, held);
    end else begin
      $display("%s: barrier lead %0d (reset value)", tb_name, BARRIER_LEAD_RESET);
    end
  endtask

  task automatic configure_rings();
    for (int ring = 0; ring < 2; ring++) begin
      reg_write(REG_RING0_BASE_LO + 16'(32 * ring), ring_base[ring][31:0]);
      reg_write(REG_RING0_BASE_HI + 16'(32 * ring), 32'(ring_base[ring] >> 32));
      reg_write(REG_RING0_SIZE + 16'(32 * ring), ring_size[ring]);
      ring_head[ring] = 0;
    end
    reg_write(REG_CQ_BASE_LO, cq_base[31:0]);
    reg_write(REG_CQ_BASE_HI, 32'(cq_base >> 32));
    reg_write(REG_CQ_SIZE, cq_size);
    reg_write(REG_CQ_CONS, 0);
    cq_cons = 0;
    reg_write(REG_IRQ_MASK, irq_mask);
  endtask

  // Copy a staged descriptor into the ring and ring the doorbell
  task automatic submit(input int ring, input addr_t staging, input int job_index);
    logic [31:0] tail;
    int unsigned next = (ring_head[ring] + 1) % ring_size[ring];
    reg_read(REG_RING0_TAIL + 16'(32 * ring), tail);
    while (next == tail) begin
      repeat (50) @(negedge clk);
      reg_read(REG_RING0_TAIL + 16'(32 * ring), tail);
    end
    memory[(ring_base[ring]+64*ring_head[ring])>>6] = read_word(staging);
    job_submitted(job_index);
    ring_head[ring] = next;
    reg_write(REG_RING0_HEAD + 16'(32 * ring), next);
  endtask

  // Interrupt service

  task automatic service_irq();
    logic [31:0] status;
    logic [31:0] produced;
    logic [31:0] count;
    reg_read(REG_IRQ_STATUS, status);
    if ((status & irq_mask) != 0 && !irq) begin
      error($sformatf("IRQ_STATUS %h under mask %h, but irq is low", status, irq_mask));
    end
    if (status != 0) reg_write(REG_IRQ_STATUS, status);

    // Completion entries
    if (status[IRQ_COMPLETION]) begin
      reg_read(REG_CQ_PROD, produced);
      if (produced >= cq_size)
        error($sformatf("CQ_PROD %0d beyond CQ_SIZE %0d", produced, cq_size));
      while (cq_cons != produced && produced < cq_size) begin
        addr_t entry_addr = cq_base + 16 * cq_cons;
        word_t word = read_word(entry_addr);
        logic [127:0] entry = word[128*((entry_addr>>4)&3)+:128];
        cq_total++;
        if (cq_total > completions_acked) begin
          error(
              $sformatf(
              "CQ_PROD shows %0d completion entries, %0d were answered", cq_total, completions_acked
              ));
        end
        if (consumed < completion_log.size() && completion_ok[consumed] &&
            entry !== completion_log[consumed][127:0]) begin
          error($sformatf(
                "completion entry %0d in memory reads %h, %h was written",
                cq_cons,
                entry,
                completion_log[consumed][127:0]
                ));
        end
        consumed++;
        cq_cons = (cq_cons + 1) % cq_size;
      end
      reg_write(REG_CQ_CONS, cq_cons);
      $display("%s [%0d]: %0d of %0d jobs complete", tb_name, cycle, consumed, jobs.size());
    end

    // Error log
    if (status[IRQ_ERROR]) begin
      reg_read(REG_ERRLOG_COUNT, count);
      while (count != 0) begin
        LogRecord record = new;
        logic [31:0] value;
        reg_read(REG_ERRLOG_JOB, value);
        record.job_id = value;
        reg_read(REG_ERRLOG_GRAPH, value);
        record.graph = value;
        reg_read(REG_ERRLOG_CODE, value);
        record.code   = int'(value[7:0]);
        record.source = int'(value[11:8]);
        reg_read(REG_ERRLOG_DETAIL, value);
        record.detail  = value;
        record.matched = 0;
        popped.push_back(record);
        $display("%s [%0d]: error log job %0h graph %0d code %02h source %0d detail %08h", tb_name,
                 cycle, record.job_id, record.graph, record.code, record.source, record.detail);
        reg_write(REG_ERRLOG_POP, 0);
        reg_read(REG_ERRLOG_COUNT, count);
      end
      reg_read(REG_ERRLOG_OVERFLOW, count);
      log_overflow = count;
    end
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (service_enable && irq) begin
        servicing = 1'b1;
        service_irq();
        servicing = 1'b0;
      end
    end
  end

  // Watchdogs and progress

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      error(
          $sformatf(
          "cycle limit %0d reached with %0d of %0d jobs complete", max_cycles, consumed, jobs.size()
          ));
      finish_test();
    end
    if (rst_n && cycle - last_activity > idle_limit && cycle - reset_cycle > idle_limit) begin
      error($sformatf(
            "no status record or completion entry for %0d cycles with %0d of %0d jobs complete",
            idle_limit,
            consumed,
            jobs.size()
            ));
      finish_test();
    end
    if (cycle % 100_000 == 0 && cycle > 0) begin
      $display("%s [%0d]: %0d of %0d jobs complete, %0d read and %0d write bursts", tb_name, cycle,
               consumed, jobs.size(), axi_memory.read_bursts, axi_memory.write_bursts);
    end
  end

  function automatic void finish_test();
    $display(
        "%s: %0d read bursts (%0d reordered, %0d interleaved), %0d write bursts, %0d unloaded word reads",
        tb_name, axi_memory.read_bursts, axi_memory.reorders, axi_memory.interleaves,
        axi_memory.write_bursts, unloaded_reads);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "%s: %0d errors", tb_name, errors);
    end
  endfunction

  // Reset

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
  endtask

  // Wait for the first cycle in which the ports accept, three edges after rst_n rose
  task automatic wait_out_of_reset();
    repeat (3) @(negedge clk);
  endtask

  // Quiet memory port after a reset

  // Edges since rst_n was last sampled high after a low, counting that edge as 0
  int unsigned since_release = 0;
  bit port_silent = 1'b0;
  bit silent_ar_seen = 1'b0;
  bit silent_aw_seen = 1'b0;
  bit silent_w_seen = 1'b0;
  bit silent_irq_seen = 1'b0;
  int unsigned silent_bursts = 0;

  // With CTRL.ENABLE 0 and every ring size 0 nothing may leave the memory port, and the
  // valid outputs and irq are low from the third edge after the release on
  always @(posedge clk) begin
    if (!rst_n) since_release <= 0;
    else if (since_release < 1_000_000) since_release <= since_release + 1;
    if (port_silent && rst_n && since_release >= 3) begin
      if (m_axi_arvalid && !silent_ar_seen) begin
        silent_ar_seen = 1'b1;
        error($sformatf("memory port not silent after reset: read of %0d beats at %h (ID %0d) at edge %0d after rst_n rose",
                        m_axi_arlen + 1, m_axi_araddr, m_axi_arid, since_release));
      end
      if (m_axi_awvalid && !silent_aw_seen) begin
        silent_aw_seen = 1'b1;
        error($sformatf("memory port not silent after reset: write of %0d beats at %h (ID %0d) at edge %0d after rst_n rose",
                        m_axi_awlen + 1, m_axi_awaddr, m_axi_awid, since_release));
      end
      if (m_axi_wvalid && !silent_w_seen) begin
        silent_w_seen = 1'b1;
        error($sformatf("memory port not silent after reset: write beat at edge %0d after rst_n rose",
                        since_release));
      end
      if (irq !== 1'b0 && !silent_irq_seen) begin
        silent_irq_seen = 1'b1;
        error($sformatf("irq is %b at edge %0d after rst_n rose, with no job since the reset",
                        irq, since_release));
      end
      silent_bursts += int'(m_axi_arvalid && m_axi_arready) + int'(m_axi_awvalid && m_axi_awready);
    end
  end

  // Hold the port to silence for the case's silent_cycles, then read every register at
  // its reset value
  task automatic check_silent(input string when);
    port_silent = 1'b1;
    repeat (setting("silent_cycles", 0)) @(negedge clk);
    check_reset_values(when);
    port_silent = 1'b0;
    $display("%s [%0d]: %s, %0d bursts on the memory port before the rings were programmed",
             tb_name, cycle, when, silent_bursts);
  endtask

  // Wait until the job in flight has written some status records and has reads and
  // writes outstanding on the memory port
  task automatic wait_traffic(input int records_wanted);
    JobExp job = null;
    int written = 0;
    longint unsigned start = cycle;
    foreach (jobs[i]) if (jobs[i].submitted && !jobs[i].completed) job = jobs[i];
    if (job == null) begin
      error("reset step in traffic, but no job is in flight");
      return;
    end
    while (!job.completed && cycle - start < 400_000) begin
      written = 0;
      foreach (job.graphs[g]) written += job.graphs[g].records;
      if (written >= records_wanted && axi_memory.reads.size() > 0 &&
          axi_memory.aw_queue.size() > 0)
        break;
      @(negedge clk);
    end
    if (job.completed || cycle - start >= 400_000) begin
      error($sformatf("job %0h %s before %0d status records with reads and writes outstanding",
                      job.job_id, job.completed ? "completed" : "ran 400,000 cycles",
                      records_wanted));
    end
    $display("%s [%0d]: job %0h in flight with %0d of %0d status records written, %0d reads and %0d writes outstanding",
             tb_name, cycle, job.job_id, written, job.graphs.size(), axi_memory.reads.size(),
             axi_memory.aw_queue.size());
  endtask

  // Pull rst_n low for the case's reset_low edges (one unless set), then check the access
  // in the first accepting cycle, the silent port and the reset values, and program the
  // rings again
  task automatic reset_step();
    int low = setting("reset_low", 1);
    int records_wanted = setting("reset_after_records", 0);
    int unsigned reads_open;
    int unsigned writes_open;
    if (records_wanted > 0) wait_traffic(records_wanted);

    // Hold the host off the bus, because an access taken at edges 0 to 2 may go unanswered
    service_enable = 1'b0;
    while (servicing) @(negedge clk);
    lock_bus();
    @(negedge clk);
    reads_open = axi_memory.reads.size();
    writes_open = axi_memory.aw_queue.size();
    rst_n = 1'b0;
    @(negedge clk);
    fall_cycle = cycle;
    repeat (low - 1) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    resets_done++;
    $display("%s [%0d]: rst_n low for %0d edges, %0d reads and %0d writes were outstanding",
             tb_name, fall_cycle, low, reads_open, writes_open);

    // Forget the jobs in flight and the completion entries that the host will never see
    note_reset();
    abandon_jobs();
    consumed = completion_log.size();
    cq_total = completions_acked;
    port_silent = 1'b1;
    first_cycle_access_after_release(low);
    unlock_bus();
    reg_write(REG_IRQ_COAL_COUNT, 0);
    check_silent($sformatf("after reset %0d", resets_done));
    set_barrier_lead();
    configure_rings();
    service_enable = 1'b1;
  endtask

  // Case steps

  task automatic run_steps();
    foreach (steps[i]) begin
      Step step = steps[i];
      case (step.kind)
        "submit": submit(int'(step.a), step.b, int'(step.c));
        "enable": reg_write(REG_CTRL, 32'(step.a));
        "wait": begin
          while (consumed < step.a) @(negedge clk);
        end
        "delay":  repeat (step.a) @(negedge clk);
        "poke":   memory[step.a>>6] = step.data;
        "heal":   heal(step.a, step.b);
        "regw":   reg_write(16'(step.a), 32'(step.b));
        "regr":   reg_check(16'(step.a), 32'(step.b), 32'(step.c));
        "perf":   report_counters();
        "snap":   snap_counters(int'(step.a));
        "seen":   wait_seen(int'(step.a));
        "until":  poll_register(16'(step.a), 32'(step.b), 32'(step.c), step.d);
        "irq": begin
          if (irq !== step.a[0]) error($sformatf("irq is %b, expected %0d", irq, step.a));
        end
        "reset":  reset_step();
        default:  error($sformatf("unknown step %s", step.kind));
      endcase
    end
  endtask

  // Wait for the first read of a watched range
  task automatic wait_seen(input int watch);
    if (watch >= watches.size()) begin
      error($sformatf("step waits for watch %0d, which does not exist", watch));
      return;
    end
    while (watches[watch].seen_at == 0) @(negedge clk);
    $display("%s [%0d]: first read of watched range %0h taken at cycle %0d", tb_name, cycle,
             watches[watch].low, watches[watch].seen_at);
  endtask

  // Print every performance counter, low half first so that the high half is captured
  task automatic report_counters();
    logic [31:0] lo;
    logic [31:0] hi;
    for (int counter = 0; counter < PERF_COUNTERS; counter++) begin
      reg_read(REG_PERF_BASE + 16'(8 * counter), lo);
      reg_read(REG_PERF_BASE + 16'(8 * counter + 4), hi);
      $display("%s [%0d]: perf %0d %0d", tb_name, cycle, counter, {hi, lo});
    end
  endtask

  // Jobs that must complete, all but those a reset cut short
  function automatic int unsigned expected_completions();
    int unsigned count = 0;
    foreach (jobs[i]) if (!jobs[i].abandoned) count++;
    return count;
  endfunction

  task automatic drain();
    logic [31:0] count;
    while (consumed < expected_completions()) @(negedge clk);
    repeat (200) @(negedge clk);
    service_enable = 1'b0;
    lock_bus();
    unlock_bus();
    reg_read(REG_ERRLOG_COUNT, count);
    if (count != 0) begin
      service_irq();
      reg_read(REG_ERRLOG_COUNT, count);
    end
  endtask

  task automatic check_registers();
    read_config();
    reg_check(REG_STATUS, 0, 32'h7, "STATUS");
    for (int ring = 0; ring < 2; ring++) begin
      reg_check(REG_RING0_TAIL + 16'(32 * ring), ring_head[ring], 32'hFFFF_FFFF, "TAIL");
    end
    reg_check(REG_CQ_PROD, cq_cons, 32'hFFFF_FFFF, "CQ_PROD");
    reg_check(REG_ERRLOG_COUNT, 0, 32'hFFFF_FFFF, "ERRLOG_COUNT");
    foreach (finals[i]) reg_check(16'(finals[i].a), 32'(finals[i].b), 32'(finals[i].c), "final");
    check_counters();
  endtask

  // Read the block's size. The read is made once the run has drained, because a read
  // after reset would shift the host's timing against the memory model's random stream,
  // which the cases whose expiries are aimed at measured cycles depend on.
  task automatic read_config();
    logic [31:0] value;
    reg_read(REG_CONFIG, value);
    engines = int'(value[3:0]) + 1;
    mpus = int'(value[7:4]) + 1;
    $display("%s: CONFIG %h, %0d engines of %0d MPUs", tb_name, value, engines, mpus);
    if (value !== config_value()) begin
      error($sformatf("CONFIG reads %h, expected %h for %0d engines of %0d MPUs", value,
                      config_value(), ENGINES, MPUS));
    end
  endtask

  function automatic logic [31:0] config_value();
    return {8'(NUM_LANES), 8'(MACS_PER_TREE), 8'(NUM_TREES), 4'(MPUS - 1), 4'(ENGINES - 1)};
  endfunction

  // Case files from the generator

  task automatic prepare_case();
    int status;
    int count;
    string command;
    command = $sformatf("python3 -B dv/model/gen_case.py %s --seed %0d --engines %0d --mpus %0d --out %s",
                        case_name, seed, ENGINES, MPUS, work_dir);
    if ($test$plusargs("nogen")) begin
      $display("%s: using the case files already in %s", tb_name, work_dir);
    end else begin
      $display("%s: %s", tb_name, command);
      status = $system(command);
      if (status != 0) begin
        error($sformatf("case generator exited with %0d", status));
        finish_test();
      end
    end
    write_log = $fopen({work_dir, "/writes.txt"}, "w");
    count = load_memory({work_dir, "/memory.txt"});
    if (count <= 0) begin
      error("memory image missing or empty");
      finish_test();
    end
    count = load_case({work_dir, "/case.txt"});
    if (count <= 0) begin
      error("case file missing or unreadable");
      finish_test();
    end
    $display("%s: %0d memory words, %0d jobs, %0d host steps", tb_name, memory.num(), jobs.size(),
             steps.size());
    max_cycles = longint'(setting("max_cycles", 2_000_000));
    idle_limit = longint'(setting("idle_limit", 300_000));
  endtask

  `include "tb_top_regs.svh"
  `include "tb_top_perf.svh"

  // Hold the checkers off over edges 0 to 3 of the first reset. The synchronizer and the
  // tree stage start unknown, so no unit is reset before edge 3 and the ports may show
  // state from before the reset until then. Every checker is on from edge 4.
  initial begin
    $assertoff(0, dut);
    repeat (4) @(posedge clk);
    @(negedge clk);
    $asserton(0, dut);
  end

  initial begin
    string mode;
    string size;
    string tag;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("tag=%s", tag));
    void'($value$plusargs("case=%s", case_name));
    void'($urandom(seed));
    tb_name = {"tb_top ", case_name, tag};
    size = (ENGINES == NUM_ENGINES && MPUS == NUM_MPUS) ? "" : $sformatf("_%0dx%0d", ENGINES, MPUS);
`ifdef VERILATOR
    work_dir = {"build/top/vl", size, "/", case_name, tag};
`else
    work_dir = {"build/top/sim", size, "/", case_name, tag};
`endif
    void'($value$plusargs("workdir=%s", work_dir));
    $display("%s: seed %0d, cases in %s", tb_name, seed, work_dir);
    prepare_case();

    // Leave reset from the random start state, with rst_n low for power_reset_low edges
    // and then no access while the port must stay silent, where the case sets it
    if (settings.exists("power_reset_low")) begin
      repeat (setting("power_reset_low", 1)) @(negedge clk);
      rst_n = 1'b1;
      reset_cycle = cycle;
      check_silent("after a reset at power-up");
    end else begin
      apply_reset(10);
      wait_out_of_reset();
    end
    if (case_name == "regs") begin
      register_test();
    end else begin
      set_barrier_lead();
      configure_rings();
      service_enable = 1'b1;
      run_steps();
      drain();
      check_registers();
    end
    check_final();
    finish_test();
  end

endmodule

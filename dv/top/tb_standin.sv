// Stand-in for the block, for bringing up the testbench

// It answers registers and replays the expected results through the ports, so that the
// host model, memory model, checkers and scoreboard can run before the design exists.
// It computes nothing, and no test result against it says anything about the design.
module tb_standin
  import pgn_pkg::*;
  import tb_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [    STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    output logic irq
);

  logic [1:0] reset_pipe;
  logic live;
  logic [31:0] regs[logic [15:0]];
  logic [31:0] irq_status;
  logic [63:0] cycles;
  logic [63:0] busy_cycles;
  int fault = 0;
  bit started = 0;
  logic [63:0] table_addr;

  // Error log
  logic [31:0] log_job[$];
  logic [31:0] log_graph[$];
  logic [31:0] log_code[$];
  logic [31:0] log_detail[$];
  logic [31:0] overflow;

  // Read data collected by ID
  word_t read_data[int unsigned][$];
  logic [1:0] read_resp_seen[int unsigned][$];

  always @(posedge clk) begin
    if (!rst_n) reset_pipe <= '0;
    else reset_pipe <= {reset_pipe[0], 1'b1};
  end

  assign live = reset_pipe[1] && rst_n;
  logic [31:0] irq_mask;

  always @(negedge clk) irq_mask = regs.exists(REG_IRQ_MASK) ? regs[REG_IRQ_MASK] : 0;
  assign irq = live && ((irq_status & irq_mask) != 0);
  assign m_axi_awsize = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = '0;
  assign m_axi_arsize = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = '0;
  assign m_axi_rready = live;
  assign m_axi_bready = live;

  function automatic bit mapped(input logic [15:0] addr);
    if (addr <= 16'h008 || (addr >= 16'h010 && addr <= 16'h030) ||
        (addr >= 16'h040 && addr <= 16'h050) || (addr >= 16'h060 && addr <= 16'h070) ||
        (addr >= 16'h080 && addr <= 16'h08C) || (addr >= 16'h0A0 && addr <= 16'h0A8) ||
        (addr >= 16'h0B0 && addr <= 16'h0BC) || addr == 16'h0FC ||
        (addr >= 16'h100 && addr < 16'h100 + 16'(8 * PERF_COUNTERS))) begin
      return addr[1:0] == 2'b00;
    end
    return 0;
  endfunction

  function automatic bit pending(input int ring);
    logic [15:0] base = 16'(32 * ring);
    return regs[REG_RING0_SIZE+base] >= 2 && regs[REG_RING0_HEAD+base] != regs[REG_RING0_TAIL+base];
  endfunction

  function automatic logic [31:0] read_register(input logic [15:0] addr);
    case (addr)
      REG_ID: return BLOCK_ID;
      REG_VERSION: return BLOCK_VERSION;
      REG_CONFIG: return 32'h1020_1077;
      REG_IRQ_STATUS: return irq_status;
      REG_ERRLOG_COUNT: return 32'(log_job.size());
      REG_ERRLOG_OVERFLOW: return overflow;
      REG_ERRLOG_JOB: return log_job.size() > 0 ? log_job[0] : 0;
      REG_ERRLOG_GRAPH: return log_graph.size() > 0 ? log_graph[0] : 0;
      REG_ERRLOG_CODE: return log_code.size() > 0 ? log_code[0] : 0;
      REG_ERRLOG_DETAIL: return log_detail.size() > 0 ? log_detail[0] : 0;
      REG_STATUS: return {29'b0, pending(1), pending(0), regs[REG_STATUS][0]};
      REG_PERF_BASE: return cycles[31:0];
      REG_PERF_BASE + 8 * PERF_BUSY: return busy_cycles[31:0];
      default: return regs.exists(addr) ? regs[addr] : 0;
    endcase
  endfunction

  task automatic reset_registers();
    started = 0;
    regs.delete();
    foreach (regs[addr]) regs.delete(addr);
    for (int addr = 0; addr < 'h160; addr += 4) regs[16'(addr)] = 0;
    irq_status = 0;
    overflow   = 0;
    log_job.delete();
    log_graph.delete();
    log_code.delete();
    log_detail.delete();
    read_data.delete();
    read_resp_seen.delete();
  endtask

  function automatic int source_of(input JobExp job, input int unsigned graph, input int code);
    foreach (job.logs[i]) begin
      if (job.logs[i].graph == graph && job.logs[i].code == code) begin
        for (int source = 0; source < 8; source++) begin
          if ((job.logs[i].sources >> source) & 1) return source;
        end
      end
    end
    return 0;
  endfunction

  function automatic void log_error(input logic [31:0] job, input logic [31:0] graph,
                                    input logic [31:0] code, input logic [31:0] detail = 0);
    irq_status[IRQ_ERROR] = 1'b1;
    if (log_job.size() >= ERRLOG_DEPTH) begin
      overflow++;
      return;
    end
    log_job.push_back(job);
    log_graph.push_back(graph);
    log_code.push_back(code);
    log_detail.push_back(detail);
  endfunction

  function automatic logic [31:0] detail_of(input JobExp job, input int unsigned graph,
                                            input int code);
    foreach (job.logs[i]) begin
      if (job.logs[i].graph == graph && job.logs[i].code == code && job.logs[i].detail >= 0) begin
        return 32'(job.logs[i].detail);
      end
    end
    return 0;
  endfunction

  // Register port, one access of each kind at a time
  initial begin
    s_axil_bvalid = 0;
    s_axil_bresp  = 0;
    s_axil_rvalid = 0;
    s_axil_rdata  = 0;
    s_axil_rresp  = 0;
    void'($value$plusargs("standin_fault=%d", fault));
    reset_registers();
  end

  assign s_axil_arready = live && !s_axil_rvalid;
  assign s_axil_awready = live && !s_axil_bvalid && s_axil_wvalid;
  assign s_axil_wready  = live && !s_axil_bvalid && s_axil_awvalid;

  always @(posedge clk) begin
    if (!live) begin
      s_axil_bvalid <= 0;
      s_axil_rvalid <= 0;
      cycles <= 0;
      busy_cycles <= 0;
      if (!rst_n) reset_registers();
    end else begin
      cycles <= cycles + 1;
      if (regs[REG_STATUS][0]) busy_cycles <= busy_cycles + 1;
      if (s_axil_rvalid && s_axil_rready) s_axil_rvalid <= 0;
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 0;
      if (s_axil_arvalid && s_axil_arready) begin
        s_axil_rvalid <= 1;
        s_axil_rdata  <= mapped(s_axil_araddr) ? read_register(s_axil_araddr) : 0;
        s_axil_rresp  <= mapped(s_axil_araddr) ? RESP_OKAY : RESP_SLVERR;
      end
      if (s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready) begin
        automatic logic [15:0] addr = s_axil_awaddr;
        automatic logic [31:0] value = regs.exists(addr) ? regs[addr] : 0;
        for (int b = 0; b < 4; b++) if (s_axil_wstrb[b]) value[8*b+:8] = s_axil_wdata[8*b+:8];
        s_axil_bvalid <= 1;
        s_axil_bresp  <= mapped(addr) ? RESP_OKAY : RESP_SLVERR;
        case (addr)
          REG_IRQ_STATUS: irq_status &= ~s_axil_wdata;
          REG_ERRLOG_POP: begin
            if (log_job.size() > 0) begin
              void'(log_job.pop_front());
              void'(log_graph.pop_front());
              void'(log_code.pop_front());
              void'(log_detail.pop_front());
            end
          end
          REG_ERRLOG_OVERFLOW: overflow = 0;
          REG_PERF_CTRL: begin
            if (s_axil_wdata[0]) begin
              cycles <= 0;
              busy_cycles <= 0;
            end
          end
          REG_RING0_BASE_LO, REG_RING1_BASE_LO, REG_CQ_BASE_LO: regs[addr] = value & ~32'h3F;
          REG_ID, REG_VERSION, REG_CONFIG, REG_STATUS, REG_GENERATION, REG_EPOCH, REG_RING0_TAIL,
          REG_RING1_TAIL, REG_CQ_PROD, REG_ERRLOG_COUNT, REG_ERRLOG_JOB, REG_ERRLOG_GRAPH,
          REG_ERRLOG_CODE, REG_ERRLOG_DETAIL:
          ;
          default: if (mapped(addr)) regs[addr] = value;
        endcase
      end
    end
  end

  // Memory port

  initial begin
    m_axi_awvalid = 0;
    m_axi_wvalid = 0;
    m_axi_arvalid = 0;
    m_axi_awid = 0;
    m_axi_awaddr = 0;
    m_axi_awlen = 0;
    m_axi_wdata = 0;
    m_axi_wstrb = 0;
    m_axi_wlast = 0;
    m_axi_arid = 0;
    m_axi_araddr = 0;
    m_axi_arlen = 0;
  end

  always @(posedge clk) begin
    if (live && m_axi_rvalid) begin
      read_data[m_axi_rid].push_back(m_axi_rdata);
      read_resp_seen[m_axi_rid].push_back(m_axi_rresp);
    end
  end

  int unsigned b_count[int unsigned];
  int unsigned b_errors = 0;

  always @(posedge clk) begin
    if (live && m_axi_bvalid) begin
      if (!b_count.exists(m_axi_bid)) b_count[m_axi_bid] = 0;
      b_count[m_axi_bid]++;
      if (m_axi_bresp != RESP_OKAY) b_errors++;
    end
  end

  task automatic read_burst(input addr_t addr, input int beats, input int unsigned id);
    @(negedge clk);
    m_axi_arid = AXI_ID_W'(id);
    m_axi_araddr = AXI_ADDR_W'(addr);
    m_axi_arlen = AXI_LEN_W'(beats - 1);
    m_axi_arvalid = 1;
    #1;
    while (!m_axi_arready) begin
      if (!live) begin
        m_axi_arvalid = 0;
        return;
      end
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    m_axi_arvalid = 0;
  endtask

  task automatic collect(input int unsigned id, input int beats, output word_t data[$],
                         output int resp);
    resp = RESP_OKAY;
    while (!read_data.exists(
        id
    ) || read_data[id].size() < beats) begin
      if (!live) return;
      @(negedge clk);
    end
    for (int beat = 0; beat < beats; beat++) begin
      data.push_back(read_data[id].pop_front());
      if (read_resp_seen[id][0] != RESP_OKAY) resp = read_resp_seen[id][0];
      void'(read_resp_seen[id].pop_front());
    end
  endtask

  task automatic write_burst(input addr_t addr, input word_t data[$], input strb_t strb[$],
                             input int unsigned id);
    int unsigned answered = b_count.exists(id) ? b_count[id] : 0;
    @(negedge clk);
    m_axi_awid = AXI_ID_W'(id);
    m_axi_awaddr = AXI_ADDR_W'(addr);
    m_axi_awlen = AXI_LEN_W'(data.size() - 1);
    m_axi_awvalid = 1;
    #1;
    while (!m_axi_awready) begin
      if (!live) begin
        m_axi_awvalid = 0;
        return;
      end
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    m_axi_awvalid = 0;
    foreach (data[beat]) begin
      m_axi_wdata  = data[beat];
      m_axi_wstrb  = strb[beat];
      m_axi_wlast  = beat == data.size() - 1;
      m_axi_wvalid = 1;
      #1;
      while (!m_axi_wready) begin
        if (!live) begin
          m_axi_wvalid = 0;
          return;
        end
        @(negedge clk);
        #1;
      end
      @(negedge clk);
    end
    m_axi_wvalid = 0;
    while ((b_count.exists(
        id
    ) ? b_count[id] : 0) == answered) begin
      if (!live) return;
      @(negedge clk);
    end
  endtask

  // Write a 16-byte record into its lane of a word
  task automatic write_record(input addr_t addr, input logic [127:0] record);
    word_t data[$];
    strb_t strb[$];
    int lane = int'((addr >> 4) & 3);
    word_t word = '0;
    strb_t mask = '0;
    word[128*lane+:128] = record;
    mask[16*lane+:16]   = '1;
    data.push_back(word);
    strb.push_back(mask);
    write_burst(addr & ~addr_t'(63), data, strb, 1);
  endtask

  task automatic write_output(input GraphExp graph);
    addr_t addr = graph.out_low;
    while (addr < graph.out_high) begin
      word_t data[$];
      strb_t strb[$];
      addr_t start = addr;
      while (addr < graph.out_high && data.size() < 16 && (data.size() == 0 || addr[11:0] != 0)) begin
        word_t value = expected[addr>>6];
        if (fault == 1 && addr == graph.out_low) value[3] = ~value[3];
        data.push_back(value);
        strb.push_back('1);
        addr += 64;
      end
      write_burst(start, data, strb, 2);
    end
  endtask

  // Job engine
  task automatic run_job(input int ring);
    logic [15:0] base = 16'(32 * ring);
    addr_t ring_addr = {regs[REG_RING0_BASE_HI+base], regs[REG_RING0_BASE_LO+base]};
    int unsigned tail = regs[REG_RING0_TAIL+base];
    word_t data[$];
    int resp;
    job_desc_t desc;
    JobExp job = null;
    int faulted = 0;
    int unsigned errors_before;
    logic [127:0] entry;
    int unsigned prod;

    read_burst(ring_addr + 64 * tail, 1, 3);
    collect(3, 1, data, resp);
    if (!live) return;
    regs[REG_RING0_TAIL+base] = (tail + 1) % regs[REG_RING0_SIZE+base];
    desc = job_desc_t'(data[0]);
    foreach (jobs[i]) begin
      if (job == null && !jobs[i].completed && !jobs[i].abandoned &&
          (resp != RESP_OKAY ? jobs[i].code == ERR_JOB_BUS : jobs[i].job_id == desc.job_id)) begin
        job = jobs[i];
      end
    end
    if (job == null) begin
      $display("tb_standin: no expectation for job %0h", desc.job_id);
      return;
    end

    // Generation and epoch of a started job
    if (job.code != ERR_JOB_BUS) begin
      if (!started || desc.generation != regs[REG_GENERATION] ||
          desc.table_cfg_addr != table_addr) begin
        regs[REG_EPOCH] = (regs[REG_EPOCH] + 1) & 32'hF;
      end
      regs[REG_GENERATION] = desc.generation;
      table_addr = desc.table_cfg_addr;
      started = 1;
    end

    // Read the graph descriptors in bursts with distinct IDs, to exercise the read path
    if (job.records && job.graph_count > 0) begin
      int bursts = 0;
      for (int index = 0; index < job.graph_count; index += 8) begin
        int beats = job.graph_count - index < 8 ? job.graph_count - index : 8;
        read_burst(desc.graph_desc_addr + 64 * index, beats, 8 + bursts);
        bursts++;
      end
      for (int burst = 0; burst < bursts; burst++) begin
        word_t words[$];
        int beats = job.graph_count - 8 * burst < 8 ? job.graph_count - 8 * burst : 8;
        collect(8 + burst, beats, words, resp);
      end
    end

    // Results of every graph, in a shuffled order
    if (job.records) begin
      int order[$];
      for (int i = 0; i < job.graphs.size(); i++) order.push_back(i);
      order.shuffle();
      foreach (order[k]) begin
        GraphExp graph = job.graphs[order[k]];
        Outcome outcome = graph.outcomes[0];
        logic [127:0] record = '0;
        if (outcome.writes) write_output(graph);
        if (!live) return;
        record[31:0] = graph.index;
        record[63:32] = job.job_id;
        record[71:64] = 8'(outcome.code);
        record[72] = outcome.flag == 1;
        record[127:96] = STATUS_VALID;
        errors_before = b_errors;
        write_record(graph.status_addr, record);
        if (!live) return;
        if (b_errors != errors_before) log_error(job.job_id, graph.index, ERR_WRITE_SLVERR);
        if (fault == 2 && k == 0) write_record(graph.status_addr, record);
        if (outcome.code != 0) begin
          faulted++;
          log_error(job.job_id, graph.index, {
                    20'b0, 4'(source_of(job, graph.index, outcome.code)), 8'(outcome.code)},
                    detail_of(job, graph.index, outcome.code));
        end
      end
    end else begin
      log_error(job.code == ERR_JOB_BUS ? 0 : job.job_id, 32'hFFFF_FFFF, job.code);
    end
    if (job.code == ERR_WEIGHT_BUS) log_error(job.job_id, 32'hFFFF_FFFF, job.code);

    // Completion entry once the ring has room
    while ((regs[REG_CQ_PROD] + 1) % regs[REG_CQ_SIZE] == regs[REG_CQ_CONS]) @(negedge clk);
    prod = regs[REG_CQ_PROD];
    entry = '0;
    entry[31:0] = job.code == ERR_JOB_BUS ? 0 : job.job_id;
    entry[39:32] = 8'(job.code);
    entry[95:64] = faulted;
    entry[127:96] = COMPLETION_VALID;
    errors_before = b_errors;
    write_record({regs[REG_CQ_BASE_HI], regs[REG_CQ_BASE_LO]} + 16 * prod, entry);
    if (!live) return;
    if (b_errors != errors_before) log_error(job.job_id, 32'hFFFF_FFFF, ERR_WRITE_DECERR);
    regs[REG_CQ_PROD] = (prod + 1) % regs[REG_CQ_SIZE];
    irq_status[IRQ_COMPLETION] = 1'b1;
  endtask


  initial begin
    forever begin
      @(negedge clk);
      if (live && regs[REG_CTRL][0]) begin
        if (pending(0)) begin
          regs[REG_STATUS] = 1;
          run_job(0);
          regs[REG_STATUS] = 0;
        end else if (pending(1)) begin
          regs[REG_STATUS] = 1;
          run_job(1);
          regs[REG_STATUS] = 0;
        end
      end
    end
  end

endmodule

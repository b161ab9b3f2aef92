// Register test, included in tb_top

typedef struct {
  logic [15:0] addr;
  logic [31:0] value;
  string name;
} reset_value_t;

int next_job = 0;

task automatic reg_write_any(input logic [15:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  lock_bus();
  axil_write_raw(addr, data, 4'hF, resp);
  unlock_bus();
endtask

// Submit the case's next job as its submit step names it
task automatic submit_next();
  foreach (steps[i]) begin
    if (steps[i].kind == "submit" && int'(steps[i].c) == next_job) begin
      submit(int'(steps[i].a), steps[i].b, next_job);
      next_job++;
      return;
    end
  end
  error($sformatf("no submit step for job %0d", next_job));
endtask

task automatic wait_consumed(input int unsigned count, input int limit = 400_000);
  longint unsigned start = cycle;
  while (consumed < count) begin
    if (irq) service_irq();
    @(negedge clk);
    if (cycle - start > limit) begin
      error($sformatf("%0d of %0d jobs complete after %0d cycles", consumed, count, limit));
      return;
    end
  end
endtask

// Poll CQ_PROD until it reaches a value
task automatic wait_produced(input int unsigned value, input int limit = 400_000);
  logic [31:0] produced;
  longint unsigned start = cycle;
  do begin
    repeat (100) @(negedge clk);
    reg_read(REG_CQ_PROD, produced);
    if (cycle - start > limit) begin
      error($sformatf("CQ_PROD reads %0d after %0d cycles, expected %0d", produced, limit, value));
      return;
    end
  end while (produced != value);
endtask

task automatic check_reset_values(input string when);
  reset_value_t table_[$];
  table_.push_back('{REG_ID, BLOCK_ID, "ID"});
  table_.push_back('{REG_VERSION, BLOCK_VERSION, "VERSION"});
  table_.push_back('{REG_CONFIG, config_value(), "CONFIG"});
  table_.push_back('{REG_CTRL, 0, "CTRL"});
  table_.push_back('{REG_STATUS, 0, "STATUS"});
  table_.push_back('{REG_GENERATION, 0, "GENERATION"});
  table_.push_back('{REG_EPOCH, 0, "EPOCH"});
  for (int ring = 0; ring < 2; ring++) begin
    table_.push_back('{REG_RING0_BASE_LO + 16'(32 * ring), 0, "RING_BASE_LO"});
    table_.push_back('{REG_RING0_BASE_HI + 16'(32 * ring), 0, "RING_BASE_HI"});
    table_.push_back('{REG_RING0_SIZE + 16'(32 * ring), 0, "RING_SIZE"});
    table_.push_back('{REG_RING0_HEAD + 16'(32 * ring), 0, "RING_HEAD"});
    table_.push_back('{REG_RING0_TAIL + 16'(32 * ring), 0, "RING_TAIL"});
  end
  table_.push_back('{REG_CQ_BASE_LO, 0, "CQ_BASE_LO"});
  table_.push_back('{REG_CQ_BASE_HI, 0, "CQ_BASE_HI"});
  table_.push_back('{REG_CQ_SIZE, 0, "CQ_SIZE"});
  table_.push_back('{REG_CQ_PROD, 0, "CQ_PROD"});
  table_.push_back('{REG_CQ_CONS, 0, "CQ_CONS"});
  table_.push_back('{REG_IRQ_STATUS, 0, "IRQ_STATUS"});
  table_.push_back('{REG_IRQ_MASK, 0, "IRQ_MASK"});
  table_.push_back('{REG_IRQ_COAL_COUNT, 0, "IRQ_COAL_COUNT"});
  table_.push_back('{REG_IRQ_COAL_TIMER, 0, "IRQ_COAL_TIMER"});
  table_.push_back('{REG_WDOG_MEM_TERM, 32'(WDOG_MEM_TERM_RESET), "WDOG_MEM_TERM"});
  table_.push_back('{REG_BARRIER_LEAD, 32'(BARRIER_LEAD_RESET), "BARRIER_LEAD"});
  table_.push_back('{REG_ERRLOG_COUNT, 0, "ERRLOG_COUNT"});
  table_.push_back('{REG_ERRLOG_OVERFLOW, 0, "ERRLOG_OVERFLOW"});
  table_.push_back('{REG_ERRLOG_JOB, 0, "ERRLOG_JOB"});
  table_.push_back('{REG_ERRLOG_GRAPH, 0, "ERRLOG_GRAPH"});
  table_.push_back('{REG_ERRLOG_CODE, 0, "ERRLOG_CODE"});
  table_.push_back('{REG_ERRLOG_DETAIL, 0, "ERRLOG_DETAIL"});
  for (int counter = 1; counter < PERF_COUNTERS; counter++) begin
    table_.push_back('{REG_PERF_BASE + 16'(8 * counter), 0, "PERF_LO"});
    table_.push_back('{REG_PERF_BASE + 16'(8 * counter + 4), 0, "PERF_HI"});
  end
  foreach (table_[i]) begin
    logic [31:0] data;
    reg_read(table_[i].addr, data);
    if (data !== table_[i].value) begin
      error($sformatf(
            "%s: %s (%h) reads %h, reset value %h",
            when,
            table_[i].name,
            table_[i].addr,
            data,
            table_[i].value
            ));
    end
  end
  if (irq !== 1'b0) error($sformatf("%s: irq is high", when));
  $display("%s: %s, %0d reset values checked", tb_name, when, table_.size());
endtask

// Present a read and a write together and collect both responses
task automatic axil_together(input logic [15:0] read_addr, input logic [15:0] write_addr,
                             input logic [31:0] write_data, input bit check_first,
                             output logic [31:0] read_data, output logic [1:0] read_resp,
                             output logic [1:0] write_resp, output longint unsigned ar_cycle,
                             output longint unsigned aw_cycle);
  bit ar_done = 0;
  bit aw_done = 0;
  bit w_done = 0;
  bit r_done = 0;
  bit b_done = 0;
  bit first = 1;
  s_axil_araddr  = read_addr;
  s_axil_arvalid = 1'b1;
  s_axil_rready  = 1'b1;
  s_axil_awaddr  = write_addr;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = write_data;
  s_axil_wstrb   = 4'hF;
  s_axil_wvalid  = 1'b1;
  s_axil_bready  = 1'b1;
  while (!(ar_done && aw_done && w_done && r_done && b_done)) begin
    #1;
    if (first && check_first && !(s_axil_arready && s_axil_awready && s_axil_wready)) begin
      error($sformatf(
            "first cycle after reset: arready %b awready %b wready %b",
            s_axil_arready,
            s_axil_awready,
            s_axil_wready
            ));
    end
    first = 0;
    if (s_axil_arvalid && s_axil_arready) begin
      ar_done  = 1;
      ar_cycle = cycle;
    end
    if (s_axil_awvalid && s_axil_awready) begin
      aw_done  = 1;
      aw_cycle = cycle;
    end
    if (s_axil_wvalid && s_axil_wready) w_done = 1;
    if (s_axil_rvalid && s_axil_rready) begin
      r_done = 1;
      read_data = s_axil_rdata;
      read_resp = s_axil_rresp;
    end
    if (s_axil_bvalid && s_axil_bready) begin
      b_done = 1;
      write_resp = s_axil_bresp;
    end
    @(negedge clk);
    if (ar_done) s_axil_arvalid = 1'b0;
    if (aw_done) s_axil_awvalid = 1'b0;
    if (w_done) s_axil_wvalid = 1'b0;
    if (r_done) s_axil_rready = 1'b0;
    if (b_done) s_axil_bready = 1'b0;
  end
endtask

// Hold a read and a write from the cycle before the ports accept again, and check that
// they are taken in the third cycle after rst_n rises and not earlier
task automatic first_cycle_access_after_release(input int low_cycles);
  logic [31:0] data;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  longint unsigned ar_cycle;
  longint unsigned aw_cycle;

  // Count the edges after release
  @(negedge clk);
  @(negedge clk);

  // Present both accesses one cycle early
  s_axil_araddr  = REG_ID;
  s_axil_arvalid = 1'b1;
  s_axil_rready  = 1'b1;
  s_axil_awaddr  = REG_IRQ_COAL_COUNT;
  s_axil_awvalid = 1'b1;
  s_axil_wdata   = 32'h600D_CAFE;
  s_axil_wstrb   = 4'hF;
  s_axil_wvalid  = 1'b1;
  s_axil_bready  = 1'b1;
  #1;
  if (s_axil_arready || s_axil_awready || s_axil_wready) begin
    error($sformatf("second cycle after release: arready %b awready %b wready %b",
                    s_axil_arready, s_axil_awready, s_axil_wready));
  end
  @(negedge clk);

  // Require acceptance in the first accepting cycle
  axil_together(REG_ID, REG_IRQ_COAL_COUNT, 32'h600D_CAFE, 1, data, read_resp, write_resp, ar_cycle,
                aw_cycle);
  if (data !== BLOCK_ID || read_resp !== RESP_OKAY) begin
    error($sformatf("first-cycle read of ID returned %h response %0d", data, read_resp));
  end
  if (write_resp !== RESP_OKAY) error("first-cycle write answered with an error");
  reg_check_locked(REG_IRQ_COAL_COUNT, 32'h600D_CAFE, "IRQ_COAL_COUNT");
  $display("%s: access in the first accepting cycle after a reset of %0d cycles checked",
           tb_name, low_cycles);
endtask

task automatic reg_check_locked(input logic [15:0] addr, input logic [31:0] want,
                                input string name);
  logic [31:0] data;
  logic [1:0] resp;
  axil_read_raw(addr, data, resp);
  if (resp !== RESP_OKAY || data !== want) begin
    error($sformatf("register %h %s reads %h response %0d, expected %h", addr, name, data, resp,
                    want));
  end
endtask

// Pull rst_n low for low_cycles edges (at least eight) with a read offered from edge 2 on,
// and check that only the read at edge 2 is taken
task automatic reset_with_edges(input int low_cycles);
  bit taken[8];

  // Wait for an idle read channel
  while (s_axil_rvalid) @(negedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  s_axil_arvalid = 1'b0;
  s_axil_rready = 1'b1;

  // Offer a read at edges 2 and 3 after rst_n falls, edge 0 being the first that samples it
  for (int edge_index = 0; edge_index < 8; edge_index++) begin
    s_axil_araddr  = REG_ID;
    s_axil_arvalid = (edge_index >= 2) && (edge_index < low_cycles);
    #1;
    taken[edge_index] = s_axil_arvalid && s_axil_arready;
    @(negedge clk);
    if (edge_index + 1 == low_cycles) rst_n = 1'b1;
  end
  s_axil_arvalid = 1'b0;
  s_axil_rready  = 1'b0;
  if (!taken[2]) error("no read accepted at the second edge after rst_n fell");
  for (int edge_index = 3; edge_index < 8; edge_index++) begin
    if (taken[edge_index]) begin
      error($sformatf("read accepted at edge %0d after rst_n fell", edge_index));
    end
  end
  $display("%s: ports stop accepting at the third edge after rst_n falls", tb_name);
endtask

// Read and write presented in the first cycle after the block leaves reset
task automatic first_cycle_access(input int low_cycles);

  // Leave state behind that the reset must clear
  reg_write(REG_IRQ_COAL_TIMER, 32'h0BAD_0BAD);
  reg_write(REG_RING1_SIZE, 32);
  reg_write(REG_IRQ_MASK, 3);
  lock_bus();
  @(negedge clk);
  rst_n = 1'b0;
  repeat (low_cycles) @(negedge clk);
  rst_n = 1'b1;
  reset_cycle = cycle;
  first_cycle_access_after_release(low_cycles);
  unlock_bus();
  reg_write(REG_IRQ_COAL_COUNT, 0);
  reg_check(REG_IRQ_COAL_TIMER, 0, 32'hFFFF_FFFF, "IRQ_COAL_TIMER after the reset");
  reg_check(REG_RING1_SIZE, 0, 32'hFFFF_FFFF, "RING1_SIZE after the reset");
  reg_check(REG_IRQ_MASK, 0, 32'hFFFF_FFFF, "IRQ_MASK after the reset");
endtask

task automatic access_types();
  logic [15:0] read_only[$] = '{
      REG_ID,
      REG_VERSION,
      REG_CONFIG,
      REG_STATUS,
      REG_GENERATION,
      REG_EPOCH,
      REG_RING0_TAIL,
      REG_RING1_TAIL,
      REG_CQ_PROD,
      REG_ERRLOG_COUNT,
      REG_ERRLOG_JOB,
      REG_ERRLOG_GRAPH,
      REG_ERRLOG_CODE,
      REG_ERRLOG_DETAIL
  };
  logic [31:0] previous;

  // Whole-word read-write registers and byte strobes
  for (int i = 0; i < 2; i++) begin
    logic [15:0] addr = i == 0 ? REG_IRQ_COAL_COUNT : REG_IRQ_COAL_TIMER;
    reg_write(addr, 32'hA5A5_5A5A);
    reg_check(addr, 32'hA5A5_5A5A, 32'hFFFF_FFFF, "coalescing");
    reg_write(addr, 32'hFFFF_FFFF, 4'b0101);
    reg_check(addr, 32'hA5FF_5AFF, 32'hFFFF_FFFF, "coalescing with strobes");
    reg_write(addr, 32'h0000_0000, 4'b1000);
    reg_check(addr, 32'h00FF_5AFF, 32'hFFFF_FFFF, "coalescing with strobes");
    reg_write(addr, 0);
  end

  // Address registers drop their low bits
  for (int ring = 0; ring < 2; ring++) begin
    logic [15:0] base = 16'(32 * ring);
    reg_write(REG_RING0_BASE_LO + base, 32'hFFFF_FFFF);
    reg_check(REG_RING0_BASE_LO + base, 32'hFFFF_FFC0, 32'hFFFF_FFFF, "RING_BASE_LO");
    reg_write(REG_RING0_BASE_HI + base, 32'h0000_BEEF);
    reg_check(REG_RING0_BASE_HI + base, 32'h0000_BEEF, 32'h0000_FFFF, "RING_BASE_HI");
    reg_write(REG_RING0_SIZE + base, 16);
    reg_check(REG_RING0_SIZE + base, 16, 32'hFFFF_FFFF, "RING_SIZE");
    reg_write(REG_RING0_BASE_LO + base, 0);
    reg_write(REG_RING0_BASE_HI + base, 0);
  end
  reg_write(REG_CQ_BASE_LO, 32'h1234_5678);
  reg_check(REG_CQ_BASE_LO, 32'h1234_5640, 32'hFFFF_FFFF, "CQ_BASE_LO");
  reg_write(REG_CQ_BASE_HI, 32'h0000_00AB);
  reg_check(REG_CQ_BASE_HI, 32'h0000_00AB, 32'h0000_FFFF, "CQ_BASE_HI");
  reg_write(REG_CQ_SIZE, 64);
  reg_check(REG_CQ_SIZE, 64, 32'hFFFF_FFFF, "CQ_SIZE");
  reg_write(REG_CQ_CONS, 5);
  reg_check(REG_CQ_CONS, 5, 32'hFFFF_FFFF, "CQ_CONS");
  reg_write(REG_IRQ_MASK, 3);
  reg_check(REG_IRQ_MASK, 3, 32'h3, "IRQ_MASK");
  reg_write(REG_CTRL, 1);
  reg_check(REG_CTRL, 1, 32'h1, "CTRL");
  reg_write(REG_CTRL, 0);

  // Barrier lead, a written 0 held as 1 and the bits above the field dropped
  reg_write(REG_BARRIER_LEAD, 0);
  reg_check(REG_BARRIER_LEAD, 1, 32'hFFFF_FFFF, "BARRIER_LEAD after writing 0");
  reg_write(REG_BARRIER_LEAD, 32'hFFFF_FFF7);
  reg_check(REG_BARRIER_LEAD, 7, 32'hFFFF_FFFF, "BARRIER_LEAD after writing FFFFFFF7");
  reg_write(REG_BARRIER_LEAD, 32'h0000_0010);
  reg_check(REG_BARRIER_LEAD, 1, 32'hFFFF_FFFF, "BARRIER_LEAD after writing 10");
  reg_write(REG_BARRIER_LEAD, 32'hFFFF_FFFF);
  reg_check(REG_BARRIER_LEAD, 15, 32'hFFFF_FFFF, "BARRIER_LEAD after writing FFFFFFFF");
  reg_write(REG_BARRIER_LEAD, 32'h0000_0003, 4'b1110);
  reg_check(REG_BARRIER_LEAD, 15, 32'hFFFF_FFFF, "BARRIER_LEAD after a write without byte 0");
  reg_write(REG_BARRIER_LEAD, 32'hFFFF_FF05, 4'b0001);
  reg_check(REG_BARRIER_LEAD, 5, 32'hFFFF_FFFF, "BARRIER_LEAD after a write of byte 0");
  reg_write(REG_BARRIER_LEAD, 32'h0000_00F0, 4'b0001);
  reg_check(REG_BARRIER_LEAD, 1, 32'hFFFF_FFFF, "BARRIER_LEAD after writing F0 to byte 0");

  // Leave a lead other than the reset value, which the reset in traffic must restore
  reg_write(REG_BARRIER_LEAD, 32'(BARRIER_LEAD_RESET) % 15 + 1);

  // A doorbell on a ring that is disabled leaves the ring pending
  reg_write(REG_RING0_HEAD, 3);
  reg_check(REG_RING0_HEAD, 3, 32'hFFFF_FFFF, "RING0_HEAD");
  reg_check(REG_STATUS, 32'h2, 32'h7, "STATUS with ring 0 pending");
  reg_write(REG_RING0_HEAD, 0);
  reg_check(REG_STATUS, 32'h0, 32'h7, "STATUS with ring 0 empty");

  // Read-only registers ignore writes
  foreach (read_only[i]) begin
    reg_read(read_only[i], previous);
    reg_write_any(read_only[i], ~previous);
    reg_check(read_only[i], previous, 32'hFFFF_FFFF, "read-only after a write");
  end
  reg_write(REG_CQ_SIZE, 0);
  reg_write(REG_CQ_CONS, 0);
  reg_write(REG_CQ_BASE_LO, 0);
  reg_write(REG_CQ_BASE_HI, 0);
  reg_write(REG_RING0_SIZE, 0);
  reg_write(REG_RING1_SIZE, 0);
  reg_write(REG_IRQ_MASK, 0);
  $display("%s: access types checked", tb_name);
endtask

task automatic unmapped_addresses();
  logic [15:0] holes[$] = '{
      16'h000C,
      16'h0034,
      16'h003C,
      16'h0054,
      16'h0074,
      16'h007C,
      16'h0098,
      16'h009C,
      16'h00AC,
      16'h00C0,
      16'h00F8,
      REG_PERF_BASE + 16'(8 * PERF_COUNTERS),
      16'h0800,
      16'hFFFC
  };
  foreach (holes[i]) begin
    logic [31:0] data;
    reg_read(holes[i], data, RESP_SLVERR);
    if (data !== 0) error($sformatf("unmapped read of %h returned %h", holes[i], data));
    reg_write(holes[i], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
  end
  $display("%s: %0d unmapped addresses checked", tb_name, holes.size());
endtask

// A read and a write of one register presented together
task automatic same_cycle_access();
  longint unsigned ar_cycle = 0;
  longint unsigned aw_cycle = 0;
  logic [31:0] data;
  logic [1:0] read_resp;
  logic [1:0] write_resp;
  reg_write(REG_IRQ_COAL_TIMER, 32'h1111_1111);
  lock_bus();
  @(negedge clk);
  axil_together(REG_IRQ_COAL_TIMER, REG_IRQ_COAL_TIMER, 32'h2222_2222, 0, data, read_resp,
                write_resp, ar_cycle, aw_cycle);
  unlock_bus();
  if (ar_cycle <= aw_cycle && data !== 32'h1111_1111) begin
    error($sformatf("read accepted with or before a write returned %h, expected the old value", data
          ));
  end
  reg_check(REG_IRQ_COAL_TIMER, 32'h2222_2222, 32'hFFFF_FFFF, "after the write");
  reg_write(REG_IRQ_COAL_TIMER, 0);
  $display("%s: read and write of one register together: accepted in cycles %0d and %0d", tb_name,
           ar_cycle, aw_cycle);
endtask

task automatic interrupt_and_jobs();
  logic [31:0] data;
  logic [31:0] lo;
  logic [31:0] hi;
  logic [31:0] epoch;
  int unsigned order_start;

  // First job, then the completion bit's W1C behaviour
  irq_mask = 32'h3;
  configure_rings();
  reg_write(REG_CTRL, 1);
  submit_next();
  wait_produced(1);
  reg_check(REG_IRQ_STATUS, 32'h1, 32'h3, "IRQ_STATUS after a completion");
  repeat (2) @(negedge clk);
  if (irq !== 1'b1) error("irq low with COMPLETION set and enabled");
  reg_write(REG_IRQ_MASK, 0);
  repeat (2) @(negedge clk);
  if (irq !== 1'b0) error("irq high with every status bit masked");
  reg_write(REG_IRQ_MASK, 3);
  reg_write(REG_IRQ_STATUS, 0);
  reg_check(REG_IRQ_STATUS, 32'h1, 32'h3, "IRQ_STATUS after writing 0");
  service_irq();
  reg_check(REG_IRQ_STATUS, 32'h0, 32'h3, "IRQ_STATUS after writing 1");
  repeat (2) @(negedge clk);
  if (irq !== 1'b0) error("irq high after IRQ_STATUS was cleared");
  reg_check(REG_GENERATION, 1, 32'hFFFF_FFFF, "GENERATION");
  reg_read(REG_EPOCH, epoch);
  if (epoch != 1) error($sformatf("EPOCH reads %0d after the first job after reset", epoch));
  reg_read(REG_PERF_BASE + 8 * PERF_BUSY, data);
  if (data == 0) error("PERF BUSY counted no cycle over a job");
  $display("%s: first job and interrupt checked", tb_name);

  // Ring 0 takes priority over ring 1
  reg_write(REG_CTRL, 0);
  order_start = completion_log.size();
  for (int i = 0; i < 4; i++) submit_next();
  reg_check(REG_STATUS, 32'h6, 32'h7, "STATUS with both rings pending");
  reg_write(REG_CTRL, 1);
  wait_consumed(5);
  for (int i = 0; i < 4; i++) begin
    int unsigned job_id = completion_log[order_start+i][31:0];
    if (job_id != jobs[1+i].job_id) begin
      error($sformatf(
            "completion %0d is job %0h, expected %0h (ring 0 before ring 1)",
            i,
            job_id,
            jobs[1+i].job_id
            ));
    end
  end
  reg_check(REG_EPOCH, epoch, 32'hF, "EPOCH after jobs of the same generation");
  $display("%s: ring priority checked", tb_name);

  // Error log overflow, with the interrupt masked
  reg_write(REG_IRQ_MASK, 0);
  submit_next();
  wait_produced(6 % cq_size);
  reg_check(REG_ERRLOG_COUNT, 16, 32'hFFFF_FFFF, "ERRLOG_COUNT when full");
  reg_check(REG_ERRLOG_OVERFLOW, 4, 32'hFFFF_FFFF, "ERRLOG_OVERFLOW");
  reg_check(REG_IRQ_STATUS, 32'h3, 32'h3, "IRQ_STATUS with both events");
  if (irq !== 1'b0) error("irq high with every status bit masked");
  reg_check(REG_ERRLOG_JOB, jobs[5].job_id, 32'hFFFF_FFFF, "ERRLOG_JOB");
  reg_check(REG_ERRLOG_CODE, 32'(ERR_NODE_COUNT), 32'hFFF, "ERRLOG_CODE");
  reg_check(REG_GENERATION, 3, 32'hFFFF_FFFF, "GENERATION after a new generation");
  reg_check(REG_EPOCH, (epoch + 1) & 32'hF, 32'hF, "EPOCH after a new generation");
  irq_mask = 32'h3;
  reg_write(REG_IRQ_MASK, irq_mask);
  service_irq();
  reg_check(REG_ERRLOG_COUNT, 0, 32'hFFFF_FFFF, "ERRLOG_COUNT after popping");
  reg_write(REG_ERRLOG_POP, 0);
  reg_check(REG_ERRLOG_COUNT, 0, 32'hFFFF_FFFF, "ERRLOG_COUNT after popping an empty log");
  reg_write(REG_ERRLOG_OVERFLOW, 32'h1234);
  reg_check(REG_ERRLOG_OVERFLOW, 0, 32'hFFFF_FFFF, "ERRLOG_OVERFLOW after a write");
  if (popped.size() != 16)
    error($sformatf("%0d error-log records popped, expected 16", popped.size()));
  $display("%s: error log checked", tb_name);

  // Counters
  reg_read(REG_PERF_BASE, lo);
  reg_read(REG_PERF_BASE + 4, hi);
  reg_write(REG_PERF_CTRL, 1);
  reg_read(REG_PERF_BASE, data);
  if (data >= lo) error($sformatf("CYCLES reads %0d after a clear, %0d before", data, lo));
  reg_read(REG_PERF_BASE + 8 * PERF_BUSY, data);
  if (data != 0) error($sformatf("BUSY reads %0d after a clear", data));
endtask

// Reset while a long job runs, then a job after it
task automatic reset_in_traffic();
  longint unsigned start = cycle;
  int written = 0;
  submit_next();
  while (cycle - start < 200_000) begin
    written = 0;
    foreach (jobs[6].graphs[g]) written += jobs[6].graphs[g].records;
    if (written >= 3) break;
    @(negedge clk);
  end
  $display("%s: reset with %0d status records of the long job written", tb_name, written);
  lock_bus();
  reset_with_edges(8);
  reset_cycle = cycle;
  abandon_jobs();
  consumed = completion_log.size();
  first_cycle_access_after_release(8);
  unlock_bus();
  reg_write(REG_IRQ_COAL_COUNT, 0);
  check_reset_values("after a reset in traffic");
  irq_mask = 32'h3;
  configure_rings();
  reg_write(REG_CTRL, 1);
  submit_next();
  wait_consumed(consumed + 1);
  reg_check(REG_GENERATION, 2, 32'hFFFF_FFFF, "GENERATION after the reset");
  reg_check(REG_EPOCH, 1, 32'hF, "EPOCH after the first job after the reset");
endtask

// The block waits while the completion ring is full
task automatic completion_ring_full();
  logic [31:0] produced;
  int unsigned base_count = consumed;
  irq_mask = 0;
  reg_write(REG_IRQ_MASK, 0);
  for (int i = 0; i < 4; i++) submit_next();
  wait_produced((cq_cons + 3) % cq_size);
  repeat (3000) @(negedge clk);
  reg_check(REG_CQ_PROD, (cq_cons + 3) % cq_size, 32'hFFFF_FFFF, "CQ_PROD with the ring full");
  irq_mask = 32'h3;
  reg_write(REG_IRQ_MASK, irq_mask);
  wait_consumed(base_count + 4);
  $display("%s: full completion ring checked", tb_name);
endtask

task automatic register_test();
  check_reset_values("after the first reset");
  first_cycle_access(6);

  // One edge with rst_n low is a whole reset
  first_cycle_access(1);
  access_types();
  unmapped_addresses();
  same_cycle_access();
  interrupt_and_jobs();
  reset_in_traffic();
  completion_ring_full();
endtask

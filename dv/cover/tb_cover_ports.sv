// Port cover points

module tb_cover_ports
  import pgn_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // AXI4-Lite
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    // AXI4 manager
    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [ AXI_DATA_W-1:0] m_axi_wdata,
    input logic [     STRB_W-1:0] m_axi_wstrb,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic                   m_axi_rlast,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready
);

  localparam int unsigned RecordLanes = WORD_W / (8 * STATUS_BYTES);

  typedef enum int {
    RESET_IDLE,
    RESET_MID_TRAFFIC
  } reset_e;

  typedef enum int {
    ACCESS_READ,
    ACCESS_WRITE
  } access_e;

  covergroup cg_status_record with function sample (err_code_e code, logic overflow);
    cp_code: coverpoint code {
      bins success = {ERR_NONE};
      bins node_count = {ERR_NODE_COUNT};
      bins edge_count = {ERR_EDGE_COUNT};
      bins slot_count = {ERR_SLOT_COUNT};
      bins graph_align = {ERR_GRAPH_ALIGN};
      bins output_size = {ERR_OUTPUT_SIZE};
      bins desc_bus = {ERR_DESC_BUS};
      bins rowptr_start = {ERR_ROWPTR_START};
      bins rowptr_order = {ERR_ROWPTR_ORDER};
      bins rowptr_end = {ERR_ROWPTR_END};
      bins col_range = {ERR_COL_RANGE};
      bins col_order = {ERR_COL_ORDER};
      bins node_code = {ERR_NODE_CODE};
      bins edge_code = {ERR_EDGE_CODE};
      bins slot_overflow = {ERR_SLOT_OVERFLOW};
      bins load_slverr = {ERR_LOAD_SLVERR};
      bins load_decerr = {ERR_LOAD_DECERR};
      bins write_slverr = {ERR_WRITE_SLVERR};
      bins write_decerr = {ERR_WRITE_DECERR};
      bins fill_slverr = {ERR_FILL_SLVERR};
      bins fill_decerr = {ERR_FILL_DECERR};
      bins weight_bus = {ERR_WEIGHT_BUS};
      bins watchdog = {ERR_WATCHDOG};
    }
    cp_overflow: coverpoint overflow {bins clear = {1'b0}; bins set = {1'b1};}
  endgroup

  covergroup cg_completion with function sample (err_code_e code, logic faulted);
    cp_code: coverpoint code {
      bins success = {ERR_NONE};
      bins weight_bus = {ERR_WEIGHT_BUS};
      bins job_bus = {ERR_JOB_BUS};
      bins program_bus = {ERR_PROGRAM_BUS};
      bins program_format = {ERR_PROGRAM_FORMAT};
      bins footprint = {ERR_FOOTPRINT};
      bins width = {ERR_WIDTH};
      bins job_align = {ERR_JOB_ALIGN};
      bins table_config = {ERR_TABLE_CONFIG};
      bins image_size = {ERR_IMAGE_SIZE};
      bins table_bus = {ERR_TABLE_BUS};
    }
    cp_graphs_faulted: coverpoint faulted {bins none = {1'b0}; bins some = {1'b1};}
  endgroup

  covergroup cg_register_write with function sample (logic [AXIL_ADDR_W-1:0] address);
    cp_register: coverpoint address {
      bins ctrl = {REG_CTRL};
      bins generation = {REG_GENERATION};
      bins ring0_base = {REG_RING0_BASE_LO, REG_RING0_BASE_HI};
      bins ring0_size = {REG_RING0_SIZE};
      bins ring0_head = {REG_RING0_HEAD};
      bins ring1_base = {REG_RING1_BASE_LO, REG_RING1_BASE_HI};
      bins ring1_size = {REG_RING1_SIZE};
      bins ring1_head = {REG_RING1_HEAD};
      bins cq_base = {REG_CQ_BASE_LO, REG_CQ_BASE_HI};
      bins cq_size = {REG_CQ_SIZE};
      bins cq_cons = {REG_CQ_CONS};
      bins irq_status = {REG_IRQ_STATUS};
      bins irq_mask = {REG_IRQ_MASK};
      bins irq_coal_count = {REG_IRQ_COAL_COUNT};
      bins irq_coal_timer = {REG_IRQ_COAL_TIMER};
      bins wdog_mem_term = {REG_WDOG_MEM_TERM};
      bins barrier_lead = {REG_BARRIER_LEAD};
      bins errlog_pop = {REG_ERRLOG_POP};
      bins perf_ctrl = {REG_PERF_CTRL};
    }
  endgroup

  covergroup cg_reset with function sample (reset_e kind, logic one_cycle);
    cp_traffic: coverpoint kind {bins idle = {RESET_IDLE}; bins mid_traffic = {RESET_MID_TRAFFIC};}
    cp_length: coverpoint one_cycle {bins several_cycles = {1'b0}; bins one_cycle = {1'b1};}
  endgroup

  covergroup cg_first_access with function sample (access_e kind);
    cp_access: coverpoint kind {bins read = {ACCESS_READ}; bins write = {ACCESS_WRITE};}
  endgroup

  cg_status_record  status_cover = new;
  cg_completion     completion_cover = new;
  cg_register_write register_cover = new;
  cg_reset          reset_cover = new;
  cg_first_access   first_access_cover = new;

  // Traffic in flight, counted from the handshakes
  int unsigned      reads_open = 0;
  int unsigned      writes_open = 0;
  int unsigned      lite_open = 0;
  logic             traffic_at_fall = 1'b0;
  logic             was_high = 1'b0;
  logic             ever_high = 1'b0;
  int unsigned      low_cycles = 0;
  int unsigned      high_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      // Sample the traffic at the first edge of a reset
      if (was_high) begin
        traffic_at_fall <= (reads_open != 0) || (writes_open != 0) || (lite_open != 0) ||
            m_axi_arvalid || m_axi_awvalid || m_axi_wvalid;
        low_cycles <= 1;
      end else begin
        low_cycles <= low_cycles + 1;
      end
      reads_open  <= 0;
      writes_open <= 0;
      lite_open   <= 0;
      high_edges  <= 0;
      was_high    <= 1'b0;
    end else begin
      // Sample the reset that ends here, after the first one
      if (!was_high && ever_high) begin
        reset_cover.sample(traffic_at_fall ? RESET_MID_TRAFFIC : RESET_IDLE, low_cycles == 1);
      end
      ever_high  <= 1'b1;
      was_high   <= 1'b1;
      high_edges <= was_high ? high_edges + 1 : 1;

      // Sample accesses taken at edge 3 after the rise, the first that accepts
      if (was_high && high_edges == 3) begin
        if (s_axil_arvalid && s_axil_arready) first_access_cover.sample(ACCESS_READ);
        if (s_axil_awvalid && s_axil_awready) first_access_cover.sample(ACCESS_WRITE);
      end

      // Count bursts and accesses in flight
      reads_open <= reads_open + 32'(m_axi_arvalid && m_axi_arready) -
          32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + 32'(m_axi_awvalid && m_axi_awready) -
          32'(m_axi_bvalid && m_axi_bready);
      lite_open <= lite_open + 32'(s_axil_arvalid && s_axil_arready) +
          32'(s_axil_awvalid && s_axil_awready) - 32'(s_axil_rvalid && s_axil_rready) -
          32'(s_axil_bvalid && s_axil_bready);

      // Sample register writes
      if (s_axil_awvalid && s_axil_awready) register_cover.sample(s_axil_awaddr);

      // Sample status records and completion entries by their valid words. The block
      // writes each of them alone in its beat, under 16 strobes.
      if (m_axi_wvalid && m_axi_wready && $countones(m_axi_wstrb) == STATUS_BYTES) begin
        for (int unsigned lane = 0; lane < RecordLanes; lane++) begin
          if (m_axi_wstrb[STATUS_BYTES*lane+:STATUS_BYTES] == '1) begin
            automatic status_record_t status = m_axi_wdata[128*lane+:128];
            automatic completion_t completion = m_axi_wdata[128*lane+:128];
            if (status.valid_word == STATUS_VALID) begin
              status_cover.sample(status.code, status.flags[STATUS_FLAG_OVERFLOW]);
            end
            if (completion.valid_word == COMPLETION_VALID) begin
              completion_cover.sample(completion.code, completion.graphs_faulted != 0);
            end
          end
        end
      end
    end
  end

`ifndef VERILATOR
  // Print each point's share of bins hit at the end of a simulator run that asks for
  // it (+cover_report), because the simulator writes no coverage file
  final begin
    if ($test$plusargs("cover_report")) begin
      $display("cover: cg_status_record.cp_code %0.1f%% (%m)", status_cover.cp_code.get_coverage());
      $display("cover: cg_status_record.cp_overflow %0.1f%% (%m)",
               status_cover.cp_overflow.get_coverage());
      $display("cover: cg_completion.cp_code %0.1f%% (%m)",
               completion_cover.cp_code.get_coverage());
      $display("cover: cg_completion.cp_graphs_faulted %0.1f%% (%m)",
               completion_cover.cp_graphs_faulted.get_coverage());
      $display("cover: cg_register_write.cp_register %0.1f%% (%m)",
               register_cover.cp_register.get_coverage());
      $display("cover: cg_reset.cp_traffic %0.1f%% (%m)", reset_cover.cp_traffic.get_coverage());
      $display("cover: cg_reset.cp_length %0.1f%% (%m)", reset_cover.cp_length.get_coverage());
      $display("cover: cg_first_access.cp_access %0.1f%% (%m)",
               first_access_cover.cp_access.get_coverage());
    end
  end
`endif

endmodule

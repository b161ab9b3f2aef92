// Perugia-GNN top level

module pgn_top
  import pgn_pkg::*;
#(
    parameter int unsigned ENGINES = NUM_ENGINES,
    parameter int unsigned MPUS    = NUM_MPUS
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

    // AXI4 manager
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

  localparam int unsigned PERF_ADD_W = 16;
  localparam int unsigned MacW = 10;

  // Refuse sizes that the node placement and the engine fields cannot take
  if (ENGINES < MIN_ENGINES || ENGINES > NUM_ENGINES) begin : g_bad_engines
    $error("pgn_top: ENGINES is %0d, outside %0d to %0d", ENGINES, MIN_ENGINES, NUM_ENGINES);
  end

  if (MPUS < MIN_MPUS || MPUS > NUM_MPUS || (MPUS & (MPUS - 1)) != 0) begin : g_bad_mpus
    $error("pgn_top: MPUS is %0d, not a power of two from %0d to %0d", MPUS, MIN_MPUS, NUM_MPUS);
  end

  logic                                       rst_n_sync;
  logic                                       host_rst_n;
  logic                                       cmd_rst_n;
  logic                                       mem_rst_n;
  logic                                       cache_rst_n;
  logic                                       perf_rst_n;
  logic [  PERF_COUNTERS-1:0][PERF_ADD_W-1:0] perf_add;
  logic [WDOG_MEM_TERM_W-1:0]                 wdog_mem_term;
  logic                                       read_beat;
  logic                                       write_beat;
  logic                                       cache_lookup;
  logic                                       cache_hit;
  logic                                       cache_miss;
  logic                                       cache_merge;
  logic [        ENGINES-1:0]                 layer_active;
  logic [        ENGINES-1:0]                 conv_active;
  logic [      NUM_TREES-1:0][    WORD_W-1:0] tile_data;

  // Unit connections
  pgn_host_cmd_if host_cmd ();
  pgn_job_if job ();
  pgn_wload_if wload ();
  pgn_mem_rd_if mem_rd[RD_CLIENT_ENGINE0+ENGINES] ();
  pgn_mem_wr_if mem_wr[WR_CLIENT_ENGINE0+ENGINES] ();
  pgn_wtile_if wtile[ENGINES] ();
  pgn_enc_if enc[ENGINES] ();
  pgn_dispatch_if dispatch[ENGINES] ();
  pgn_barrier_if barrier[ENGINES] ();

  // Reset tree
  pgn_top_reset u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync),
      .host_rst_n(host_rst_n),
      .cmd_rst_n(cmd_rst_n),
      .mem_rst_n(mem_rst_n),
      .cache_rst_n(cache_rst_n),
      .perf_rst_n(perf_rst_n)
  );

  // Host interface
  pgn_host_if #(
      .ENGINES(ENGINES),
      .MPUS(MPUS),
      .PERF_ADD_W(PERF_ADD_W)
  ) u_host_if (
      .clk(clk),
      .rst_n(host_rst_n),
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
      .irq(irq),
      .cmd(host_cmd),
      .wdog_mem_term(wdog_mem_term),
      .perf_add(perf_add)
  );

  // Command processor
  pgn_cmd_proc #(
      .ENGINES(ENGINES)
  ) u_cmd_proc (
      .clk(clk),
      .rst_n(cmd_rst_n),
      .host(host_cmd),
      .rd(mem_rd[RD_CLIENT_CMD]),
      .wr(mem_wr[WR_CLIENT_CMD]),
      .wload(wload),
      .job(job),
      .dispatch(dispatch),
      .barrier(barrier),
      .layer_active(layer_active),
      .conv_active(conv_active)
  );

  // Memory engine
  pgn_mem_engine #(
      .ENGINES(ENGINES)
  ) u_mem_engine (
      .clk(clk),
      .rst_n(mem_rst_n),
      .rd(mem_rd),
      .wr(mem_wr),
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
      .read_beat(read_beat),
      .write_beat(write_beat)
  );

  // Weight buffer
  pgn_weight_buf #(
      .ENGINES(ENGINES)
  ) u_weight_buf (
      .clk(clk),
      .rst_n(rst_n_sync),
      .load(wload),
      .mem(mem_rd[RD_CLIENT_WBUF]),
      .tile(wtile),
      .tile_data(tile_data)
  );

  // Encoding cache
  pgn_enc_cache #(
      .PORTS(ENGINES)
  ) u_enc_cache (
      .clk(clk),
      .rst_n(cache_rst_n),
      .port(enc),
      .mem(mem_rd[RD_CLIENT_CACHE]),
      .job(job),
      .lookup_event(cache_lookup),
      .hit_event(cache_hit),
      .miss_event(cache_miss),
      .merge_event(cache_merge)
  );

  // Graph engines
  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_engine
    pgn_engine #(
        .MPUS(MPUS)
    ) u_engine (
        .clk(clk),
        .rst_n(rst_n_sync),
        .dispatch(dispatch[engine]),
        .barrier(barrier[engine]),
        .job(job),
        .rd(mem_rd[RD_CLIENT_ENGINE0+engine]),
        .wr(mem_wr[WR_CLIENT_ENGINE0+engine]),
        .cache(enc[engine]),
        .wtile(wtile[engine]),
        .wdog_mem_term(wdog_mem_term)
    );

    assign wtile[engine].rsp_data = tile_data;
  end

  // Performance events
  logic [ENGINES-1:0][MacW-1:0] mac_count;
  logic [ENGINES-1:0]           barrier_idle;

  for (genvar engine = 0; engine < ENGINES; engine++) begin : g_perf
    assign mac_count[engine]    = dispatch[engine].mac_count;
    assign barrier_idle[engine] = dispatch[engine].barrier_idle;
  end

  pgn_perf_events #(
      .ENGINES(ENGINES),
      .MAC_W(MacW),
      .PERF_ADD_W(PERF_ADD_W)
  ) u_perf (
      .clk(clk),
      .rst_n(perf_rst_n),
      .mac_count(mac_count),
      .barrier_idle(barrier_idle),
      .layer_active(layer_active),
      .conv_active(conv_active),
      .cache_lookup(cache_lookup),
      .cache_hit(cache_hit),
      .cache_miss(cache_miss),
      .cache_merge(cache_merge),
      .read_beat(read_beat),
      .write_beat(write_beat),
      .perf_add(perf_add)
  );

endmodule

// Memory engine

module pgn_mem_engine
  import pgn_pkg::*;
#(
    parameter  int unsigned ENGINES   = NUM_ENGINES,
    localparam int unsigned RdClients = RD_CLIENT_ENGINE0 + ENGINES,
    localparam int unsigned WrClients = WR_CLIENT_ENGINE0 + ENGINES
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Clients
           pgn_mem_rd_if.server                  rd           [RdClients],
           pgn_mem_wr_if.server                  wr           [WrClients],
    // AXI write address
    output logic                [  AXI_ID_W-1:0] m_axi_awid,
    output logic                [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic                [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic                [           2:0] m_axi_awsize,
    output logic                [           1:0] m_axi_awburst,
    output logic                [           3:0] m_axi_awcache,
    output logic                [           2:0] m_axi_awprot,
    output logic                                 m_axi_awvalid,
    input  logic                                 m_axi_awready,
    // AXI write data
    output logic                [AXI_DATA_W-1:0] m_axi_wdata,
    output logic                [    STRB_W-1:0] m_axi_wstrb,
    output logic                                 m_axi_wlast,
    output logic                                 m_axi_wvalid,
    input  logic                                 m_axi_wready,
    // AXI write response
    input  logic                [  AXI_ID_W-1:0] m_axi_bid,
    input  logic                [           1:0] m_axi_bresp,
    input  logic                                 m_axi_bvalid,
    output logic                                 m_axi_bready,
    // AXI read address
    output logic                [  AXI_ID_W-1:0] m_axi_arid,
    output logic                [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic                [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                [           2:0] m_axi_arsize,
    output logic                [           1:0] m_axi_arburst,
    output logic                [           3:0] m_axi_arcache,
    output logic                [           2:0] m_axi_arprot,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    // AXI read data
    input  logic                [  AXI_ID_W-1:0] m_axi_rid,
    input  logic                [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic                [           1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready,
    // Performance
    output logic                                 read_beat,
    output logic                                 write_beat
);

  localparam int unsigned BeatWidth = MEM_REQ_BEATS_W - 1;

  // Read clients, flattened
  logic      [      RdClients-1:0] rd_req_valid;
  logic      [      RdClients-1:0] rd_req_ready;
  logic      [    BEAT_ADDR_W-1:0] rd_req_addr    [RdClients];
  logic      [MEM_REQ_BEATS_W-1:0] rd_req_beats   [RdClients];
  logic      [      MEM_TAG_W-1:0] rd_req_tag     [RdClients];
  logic      [         WAVE_W-1:0] rd_req_wave    [RdClients];
  logic      [      RdClients-1:0] rd_rsp_valid;
  logic      [         WORD_W-1:0] rd_rsp_data;
  logic      [      MEM_TAG_W-1:0] rd_rsp_tag;
  logic      [         WAVE_W-1:0] rd_rsp_wave;
  logic      [      BeatWidth-1:0] rd_rsp_beat;
  logic                            rd_rsp_last;
  axi_resp_e                       rd_rsp_resp;

  // Write clients, flattened
  logic      [      WrClients-1:0] wr_req_valid;
  logic      [      WrClients-1:0] wr_req_ready;
  logic      [    BEAT_ADDR_W-1:0] wr_req_addr    [WrClients];
  logic      [MEM_REQ_BEATS_W-1:0] wr_req_beats   [WrClients];
  logic      [      MEM_TAG_W-1:0] wr_req_tag     [WrClients];
  logic      [         WAVE_W-1:0] wr_req_wave    [WrClients];
  logic      [      WrClients-1:0] wr_data_valid;
  logic      [      WrClients-1:0] wr_data_ready;
  logic      [         WORD_W-1:0] wr_data        [WrClients];
  logic      [         STRB_W-1:0] wr_data_strb   [WrClients];
  logic      [      WrClients-1:0] wr_data_last;
  logic      [      WrClients-1:0] wr_done_valid;
  logic      [      WrClients-1:0] wr_error_valid;
  logic      [      MEM_TAG_W-1:0] wr_done_tag;
  logic      [         WAVE_W-1:0] wr_done_wave;
  axi_resp_e                       wr_done_resp;
  logic      [MEM_REQ_BEATS_W-2:0] wr_done_beat;

  // Connect the read ports
  for (genvar client = 0; client < RdClients; client++) begin : g_rd
    assign rd_req_valid[client] = rd[client].req_valid;
    assign rd_req_addr[client]  = rd[client].req_addr;
    assign rd_req_beats[client] = rd[client].req_beats;
    assign rd_req_tag[client]   = rd[client].req_tag;
    assign rd_req_wave[client]  = rd[client].req_wave;
    assign rd[client].req_ready = rst_n && rd_req_ready[client];
    assign rd[client].rsp_valid = rd_rsp_valid[client];
    assign rd[client].rsp_data  = rd_rsp_data;
    assign rd[client].rsp_tag   = rd_rsp_tag;
    assign rd[client].rsp_wave  = rd_rsp_wave;
    assign rd[client].rsp_beat  = rd_rsp_beat;
    assign rd[client].rsp_last  = rd_rsp_last;
    assign rd[client].rsp_resp  = rd_rsp_resp;
  end

  // Connect the write ports
  for (genvar client = 0; client < WrClients; client++) begin : g_wr
    assign wr_req_valid[client]   = wr[client].req_valid;
    assign wr_req_addr[client]    = wr[client].req_addr;
    assign wr_req_beats[client]   = wr[client].req_beats;
    assign wr_req_tag[client]     = wr[client].req_tag;
    assign wr_req_wave[client]    = wr[client].req_wave;
    assign wr_data_valid[client]  = wr[client].data_valid;
    assign wr_data[client]        = wr[client].data;
    assign wr_data_strb[client]   = wr[client].data_strb;
    assign wr_data_last[client]   = wr[client].data_last;
    assign wr[client].req_ready   = rst_n && wr_req_ready[client];
    assign wr[client].data_ready  = rst_n && wr_data_ready[client];
    assign wr[client].done_valid  = wr_done_valid[client];
    assign wr[client].error_valid = wr_error_valid[client];
    assign wr[client].done_tag    = wr_done_tag;
    assign wr[client].done_wave   = wr_done_wave;
    assign wr[client].done_resp   = wr_done_resp;
    assign wr[client].done_beat   = wr_done_beat;
  end

  pgn_mem_read #(
      .CLIENTS(RdClients)
  ) u_read (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_addr(rd_req_addr),
      .req_beats(rd_req_beats),
      .req_tag(rd_req_tag),
      .req_wave(rd_req_wave),
      .rsp_valid(rd_rsp_valid),
      .rsp_data(rd_rsp_data),
      .rsp_tag(rd_rsp_tag),
      .rsp_wave(rd_rsp_wave),
      .rsp_beat(rd_rsp_beat),
      .rsp_last(rd_rsp_last),
      .rsp_resp(rd_rsp_resp),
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
      .read_beat(read_beat)
  );

  pgn_mem_write #(
      .CLIENTS(WrClients)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_addr(wr_req_addr),
      .req_beats(wr_req_beats),
      .req_tag(wr_req_tag),
      .req_wave(wr_req_wave),
      .data_valid(wr_data_valid),
      .data_ready(wr_data_ready),
      .data(wr_data),
      .data_strb(wr_data_strb),
      .data_last(wr_data_last),
      .done_valid(wr_done_valid),
      .error_valid(wr_error_valid),
      .done_tag(wr_done_tag),
      .done_wave(wr_done_wave),
      .done_resp(wr_done_resp),
      .done_beat(wr_done_beat),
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
      .write_beat(write_beat)
  );

endmodule

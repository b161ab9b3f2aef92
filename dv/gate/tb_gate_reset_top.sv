// Reduced top netlist reset from X

`timescale 1ns / 1ps

module tb_gate_reset_top;

  import pgn_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 64;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // AXI4-Lite outputs
  logic s_axil_awready;
  logic s_axil_wready;
  logic [1:0] s_axil_bresp;
  logic s_axil_bvalid;
  logic s_axil_arready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;
  logic s_axil_rvalid;

  // AXI4 manager outputs
  logic [AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic [AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_arvalid;
  logic m_axi_rready;
  logic irq;

  pgn_top #(
      .ENGINES(2),
      .MPUS(2)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr('0),
      .s_axil_awprot('0),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata('0),
      .s_axil_wstrb('0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_araddr('0),
      .s_axil_arprot('0),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .irq(irq)
  );

  always #1.25 clk = ~clk;

  // Gather the control outputs, which must be known after reset
  function automatic logic [18:0] controls();
    return {
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_bresp,
      s_axil_arready,
      s_axil_rvalid,
      s_axil_rresp,
      m_axi_awvalid,
      m_axi_wvalid,
      m_axi_bready,
      m_axi_arvalid,
      m_axi_rready,
      irq
    };
  endfunction

  // Name each unknown control output
  function automatic void name_unknown(input longint unsigned cycle);
    string names[$];
    if ($isunknown(s_axil_awready)) names.push_back("s_axil_awready");
    if ($isunknown(s_axil_wready)) names.push_back("s_axil_wready");
    if ($isunknown(s_axil_bvalid)) names.push_back("s_axil_bvalid");
    if ($isunknown(s_axil_bresp)) names.push_back("s_axil_bresp");
    if ($isunknown(s_axil_arready)) names.push_back("s_axil_arready");
    if ($isunknown(s_axil_rvalid)) names.push_back("s_axil_rvalid");
    if ($isunknown(s_axil_rresp)) names.push_back("s_axil_rresp");
    if ($isunknown(m_axi_awvalid)) names.push_back("m_axi_awvalid");
    if ($isunknown(m_axi_wvalid)) names.push_back("m_axi_wvalid");
    if ($isunknown(m_axi_bready)) names.push_back("m_axi_bready");
    if ($isunknown(m_axi_arvalid)) names.push_back("m_axi_arvalid");
    if ($isunknown(m_axi_rready)) names.push_back("m_axi_rready");
    if ($isunknown(irq)) names.push_back("irq");
    foreach (names[i]) begin
      $display("gate-reset-small: cycle %0d after reset, %s unknown", cycle, names[i]);
    end
  endfunction

  initial begin
    automatic int unsigned errors = 0;
    automatic int known_from = -1;

    // Hold reset with the clock running, and note when the controls settle
    $display("gate-reset-small: reset for %0d cycles from X", ResetCycles);
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(negedge clk);
      if (!$isunknown(controls())) begin
        if (known_from < 0) known_from = cycle;
      end else begin
        known_from = -1;
      end
    end
    if (known_from < 0) begin
      $display("gate-reset-small: control outputs still unknown at the end of reset");
    end else begin
      $display("gate-reset-small: control outputs known from reset cycle %0d", known_from);
    end
    @(posedge clk);
    #0.2 rst_n = 1'b1;

    // Check the outputs after each edge
    for (longint unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(controls())) begin
        name_unknown(cycle);
        errors++;
      end
    end

    // Report the data outputs, which may stay unknown while their valid is low
    if ($isunknown({s_axil_rdata, m_axi_awaddr, m_axi_araddr, m_axi_wdata})) begin
      $display("gate-reset-small: some address or data outputs are unknown, as their valid is low");
    end
    if (errors != 0) begin
      $error("gate-reset-small: FAIL, unknown control outputs in %0d of %0d cycles", errors,
             CheckCycles);
    end else begin
      $display("gate-reset-small: PASS, every control output known for %0d cycles after reset",
               CheckCycles);
    end
    $finish;
  end

endmodule

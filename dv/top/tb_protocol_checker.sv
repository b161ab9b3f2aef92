// Protocol checks on the block's ports

module tb_protocol_checker
  import pgn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,

    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic [           3:0] m_axi_awcache,
    input logic [           2:0] m_axi_awprot,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [    STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [ AXI_LEN_W-1:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic [           3:0] m_axi_arcache,
    input logic [           2:0] m_axi_arprot,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rready,

    input logic irq
);

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] Size64 = 3'd6;
  localparam logic [3:0] CacheBits = 4'b0011;

  // rst_n as sampled at the last four edges, newest in bit 0
  logic [3:0] history = '0;
  logic [2:0] started = '0;
  logic ready_quiet;
  logic valid_quiet;
  logic in_reset;
  int axil_reads = 0;
  int axil_aws = 0;
  int axil_ws = 0;

  always @(posedge clk) begin
    history <= {history[2:0], rst_n};
    if (started != 3'd7) started <= started + 3'd1;
  end

  // The pad passes two synchronizer flops and one tree stage before the port logic, so the
  // readies follow rst_n three edges late and the valid outputs and irq four edges late.
  // The handshake rules hold again from edge 4 after rst_n rises, when m_axi_rready and
  // m_axi_bready must be high.
  assign ready_quiet = !history[2];
  assign valid_quiet = !history[3];
  assign in_reset = !rst_n || (history != '1);

  // One AXI4-Lite read and one write outstanding at a time
  always @(posedge clk) begin
    if (ready_quiet) begin
      axil_reads <= 0;
      axil_aws   <= 0;
      axil_ws    <= 0;
    end else begin
      axil_reads <= axil_reads + int'(s_axil_arvalid && s_axil_arready) -
          int'(s_axil_rvalid && s_axil_rready);
      axil_aws   <= axil_aws + int'(s_axil_awvalid && s_axil_awready) -
          int'(s_axil_bvalid && s_axil_bready);
      axil_ws    <= axil_ws + int'(s_axil_wvalid && s_axil_wready) -
          int'(s_axil_bvalid && s_axil_bready);
    end
  end

  // Quiet ports in reset, once the first reset has reached them. The disable condition
  // is sampled like the property, or the edge that first counts as started would check
  // outputs from before the reset reached them.
  reset_quiet_ready :
  assert property (@(posedge clk) disable iff ($sampled(started) < 3'd4) ready_quiet |-> !(
      s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready || m_axi_rready))
  else $error("a ready output is high in reset");

  reset_quiet_valid :
  assert property (@(posedge clk) disable iff ($sampled(started) < 3'd4) valid_quiet |-> !(
      s_axil_bvalid || s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || irq))
  else $error("a valid output or irq is high in reset");

  // R and B never backpressured once the reset has settled
  ready_held :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_rready && m_axi_bready)
  else $error("m_axi_rready or m_axi_bready is low after reset");

  // Manager handshakes hold until accepted
  aw_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache,
       m_axi_awprot}
  ))
  else $error("AW changed before it was accepted");

  w_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W changed before it was accepted");

  ar_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache,
       m_axi_arprot}
  ))
  else $error("AR changed before it was accepted");

  // Burst attributes
  aw_attributes :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_awvalid |-> m_axi_awburst == BurstIncr && m_axi_awsize == Size64 &&
      m_axi_awcache == CacheBits && m_axi_awprot == '0 && m_axi_awlen < 16 &&
      m_axi_awaddr[5:0] == '0 && {1'b0, m_axi_awaddr[11:6]} + {3'b0, m_axi_awlen} < 7'd64)
  else $error("AW burst %h len %0d breaks the burst rules", m_axi_awaddr, m_axi_awlen);

  ar_attributes :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) m_axi_arvalid |-> m_axi_arburst == BurstIncr && m_axi_arsize == Size64 &&
      m_axi_arcache == CacheBits && m_axi_arprot == '0 && m_axi_arlen < 16 &&
      m_axi_araddr[5:0] == '0 && {1'b0, m_axi_araddr[11:6]} + {3'b0, m_axi_arlen} < 7'd64)
  else $error("AR burst %h len %0d breaks the burst rules", m_axi_araddr, m_axi_arlen);

  // Target responses hold until taken
  b_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("AXI4-Lite B changed before it was taken");

  r_stable :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rdata, s_axil_rresp}
  ))
  else $error("AXI4-Lite R changed before it was taken");

  // One access of each kind at a time, answered after it was accepted
  axil_one_read :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) axil_reads >= 0 && axil_reads <= 1 &&
      !(axil_reads == 1 && s_axil_arready && s_axil_arvalid && !(s_axil_rvalid && s_axil_rready)))
  else $error("AXI4-Lite read accepted while another is outstanding, or answered unasked");

  axil_one_write :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) axil_aws >= 0 && axil_aws <= 1 && axil_ws >= 0 && axil_ws <= 1)
  else $error("AXI4-Lite write accepted while another is outstanding, or answered unasked");

  axil_r_after_ar :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) s_axil_rvalid |-> axil_reads == 1)
  else $error("AXI4-Lite R before its read was accepted");

  axil_b_after_aw_w :
  assert property (@(posedge clk) disable iff ($sampled(
      in_reset
  )) s_axil_bvalid |-> axil_aws == 1 && axil_ws == 1)
  else $error("AXI4-Lite B before its address and data were accepted");

endmodule

// One-read one-write RAM checker

module pgn_ram_1r1w_checker #(
    parameter int unsigned WORDS = 64,
    localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ren,
    input logic [AddrWidth-1:0] raddr,
    input logic                 wen,
    input logic [AddrWidth-1:0] waddr
);

  a_controls_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown({ren, wen}));

  a_read_addr_in_range :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) ren |-> !$isunknown(
      raddr
  ) && (32'(raddr) < WORDS));

  a_write_addr_in_range :
  assert property (@(posedge clk) disable iff ($sampled(
      !rst_n
  )) wen |-> !$isunknown(
      waddr
  ) && (32'(waddr) < WORDS));

endmodule

bind pgn_ram_1r1w pgn_ram_1r1w_checker #(
    .WORDS(WORDS)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .ren  (ren),
    .raddr(raddr),
    .wen  (wen),
    .waddr(waddr)
);

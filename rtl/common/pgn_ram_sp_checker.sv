// Single-port RAM checker

module pgn_ram_sp_checker #(
    parameter int unsigned WORDS = 64,
    localparam int unsigned AddrWidth = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 en,
    input logic                 we,
    input logic [AddrWidth-1:0] addr
);

  a_controls_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) !$isunknown({en, we}));

  a_addr_known :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) en |-> !$isunknown(addr));

  a_addr_in_range :
  assert property (@(posedge clk) disable iff ($sampled(!rst_n)) en |-> (32'(addr) < WORDS));

endmodule

bind pgn_ram_sp pgn_ram_sp_checker #(
    .WORDS(WORDS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .en(en),
    .we(we),
    .addr(addr)
);

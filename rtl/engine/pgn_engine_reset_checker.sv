// Engine reset tree checker

module pgn_engine_reset_checker #(
    parameter int unsigned             PORTS       = 7,
    parameter logic        [PORTS-1:0] FLUSH_PORTS = 7'b1011110
) (
    input logic             clk,
    input logic             rst_n,
    input logic             seq_rst_n,
    input logic             gemm_rst_n,
    input logic             routed_rst_n,
    input logic             wb_rst_n,
    input logic [PORTS-1:0] port_flush
);

  // Check the GEMM unit and the routed block leave reset together
  a_units_together :
  assert property (@(posedge clk) 1 |=> gemm_rst_n == routed_rst_n);

  // Check the flushed ports follow the units' reset exactly
  a_ports_with_units :
  assert property (@(posedge clk) 1 |=> port_flush == (gemm_rst_n ? '0 : FLUSH_PORTS));

  // Check a reset reaches every unit at the same edge
  a_same_edge :
  assert property (@(posedge clk) 1 |=> (seq_rst_n == $past(
      rst_n
  )) && (wb_rst_n == seq_rst_n) && (seq_rst_n || !gemm_rst_n));

endmodule

bind pgn_engine_reset pgn_engine_reset_checker #(
    .PORTS(PORTS),
    .FLUSH_PORTS(FLUSH_PORTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .seq_rst_n(seq_rst_n),
    .gemm_rst_n(gemm_rst_n),
    .routed_rst_n(routed_rst_n),
    .wb_rst_n(wb_rst_n),
    .port_flush(port_flush)
);

// Graph vector store

module pgn_gvec_store
  import pgn_pkg::*;
#(
    parameter int unsigned PORTS = 5
) (
    input logic              clk,
    input logic              rst_n,
          pgn_fbuf_if.memory port [PORTS]
);

  // Two buffers of two graphs of four words, as one bank of two halves
  localparam int unsigned Words = 2 * GRAPHS_PER_WAVE * MAX_WPN;

  pgn_feature_buf #(
      .PORTS(PORTS),
      .WORDS(Words),
      .BANKS(1)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .port (port)
  );

endmodule

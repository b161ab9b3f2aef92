// Graph vector operand registers

module pgn_routed_gvec
  import pgn_pkg::*;
(
    input  logic                                                 clk,
    input  logic                                                 load_valid,
    input  logic                                                 load_parity,
    input  logic                                                 load_graph,
    input  logic [CHUNK_W-1:0]                                   load_data,
    output logic [        1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec
);

  // Load one chunk of one graph's vector
  always_ff @(posedge clk) begin
    if (load_valid) begin
      gvec[load_parity][load_graph] <= load_data;
    end
  end

endmodule

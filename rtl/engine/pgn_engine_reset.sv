// Engine reset tree

module pgn_engine_reset #(
    parameter int unsigned             PORTS       = 7,
    parameter logic        [PORTS-1:0] FLUSH_PORTS = 7'b1011110
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             unit_flush,
    output logic             seq_rst_n,
    output logic             fbuf_rst_n,
    output logic             gvec_rst_n,
    output logic             edge_rst_n,
    output logic             gemm_rst_n,
    output logic             routed_rst_n,
    output logic             wb_rst_n,
    output logic             wtile_rst_n,
    output logic [PORTS-1:0] port_flush
);

  logic units_rst_n;
  logic units_ports_rst_n;

  // One stage for each unit. rst_n comes straight from the top's synchronizer, so these
  // stages are at the depth of the top units' stages and the engine's units enter and
  // leave reset at the same edge as the units at the top.
  pgn_reset_stage u_seq_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(seq_rst_n)
  );

  pgn_reset_stage u_feature_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(fbuf_rst_n)
  );

  pgn_reset_stage u_gvec_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(gvec_rst_n)
  );

  pgn_reset_stage u_edge_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(edge_rst_n)
  );

  // A flush resets the GEMM and routed control state through their own stages. The
  // sequencer's flush counts only once the sequencer is out of reset. In the cycle of its
  // reset it still drives its state from before, which would hold these units in reset
  // one edge longer than the rest of the engine.
  assign units_rst_n = rst_n && !(unit_flush && seq_rst_n);

  pgn_reset_stage u_gemm_reset (
      .clk(clk),
      .rst_n(units_rst_n),
      .rst_n_out(gemm_rst_n)
  );

  pgn_reset_stage u_routed_reset (
      .clk(clk),
      .rst_n(units_rst_n),
      .rst_n_out(routed_rst_n)
  );

  // Drop the flushed units' feature-memory requests and responses in the cycles of their
  // reset. A read that waits in a port queue through the flush would otherwise answer the
  // unit's first read of the next wave.
  pgn_reset_stage u_feature_flush (
      .clk(clk),
      .rst_n(units_rst_n),
      .rst_n_out(units_ports_rst_n)
  );

  assign port_flush = units_ports_rst_n ? '0 : FLUSH_PORTS;

  pgn_reset_stage u_writeback_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(wb_rst_n)
  );

  pgn_reset_stage u_wtile_reset (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_out(wtile_rst_n)
  );

endmodule

// Top reset tree

module pgn_top_reset (
    input  logic clk,
    input  logic rst_n,
    output logic rst_n_sync,
    output logic host_rst_n,
    output logic cmd_rst_n,
    output logic mem_rst_n,
    output logic cache_rst_n,
    output logic perf_rst_n
);

  // Synchronize the pad. Its one second flop feeds every unit's stage, at the top, in the
  // weight buffer and in the engines, because branches taken after the first flop could resolve a metastable
  // sample differently.
  pgn_reset_sync u_reset_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_sync)
  );

  // One stage for each unit at the top
  pgn_reset_stage u_host_reset (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_n_out(host_rst_n)
  );

  pgn_reset_stage u_cmd_reset (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_n_out(cmd_rst_n)
  );

  pgn_reset_stage u_mem_reset (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_n_out(mem_rst_n)
  );

  pgn_reset_stage u_cache_reset (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_n_out(cache_rst_n)
  );

  pgn_reset_stage u_perf_reset (
      .clk(clk),
      .rst_n(rst_n_sync),
      .rst_n_out(perf_rst_n)
  );

endmodule

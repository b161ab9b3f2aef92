// Routed block

module pgn_routed
  import pgn_pkg::*;
  import pgn_routed_pkg::*;
#(
    parameter  int unsigned MPUS     = NUM_MPUS,
    localparam int unsigned MpuWidth = $clog2(MPUS)
) (
    input logic               clk,
    input logic               rst_n,
          pgn_pass_if.unit    ctrl,
          pgn_route_if.reader route,
          pgn_fbuf_if.client  piece_rd,
          pgn_fbuf_if.client  dst_rd,
          pgn_stage_if.buffer stage,
          pgn_fbuf_if.client  out_wr,
          pgn_fbuf_if.client  gvec_rd,
          pgn_fbuf_if.client  gvec_wr,
          pgn_wtile_if.engine wconst
);

  // Pass decode
  logic config_ready;
  logic skip;
  scatter_cfg_t scatter_cfg;
  mpu_cfg_t mpu_cfg;
  logic [5:0] agg_shift;
  logic const_fetch;
  logic [TILE_W-1:0] const_tile;
  logic run;

  // Operand registers shared by the MPUs
  logic consts_ready;
  logic [1:0][CONST_VECTORS-1:0][CHUNK_W-1:0] consts;
  logic [1:0][GRAPHS_PER_WAVE-1:0][CHUNK_W-1:0] gvec;
  logic const_load_valid;
  logic const_load_parity;
  logic [CHUNK_IDX_W-1:0] const_load_chunk;
  logic gvec_load_valid;
  logic gvec_load_parity;
  logic gvec_load_graph;
  logic [CHUNK_W-1:0] gvec_load_data;

  // Scalar table
  logic scalar_busy;
  logic src_scalar_read;
  logic [CHUNK_IDX_W-1:0] src_scalar_chunk;
  logic [NODE_W-1:0] src_scalar_node;
  logic [SCALAR_WORD_W-1:0] src_scalar_word;
  logic dst_scalar_read;
  logic [CHUNK_IDX_W-1:0] dst_scalar_chunk;
  logic [NODE_W-1:0] dst_scalar_node;
  logic [SCALAR_WORD_W-1:0] dst_scalar_word;
  logic [DATA_W-1:0] dst_scalar_inv;
  logic scalar_write_valid;
  logic scalar_write_ready;
  logic [CHUNK_IDX_W-1:0] scalar_write_chunk;
  logic [NODE_W-1:0] scalar_write_node;
  logic [SCALAR_WORD_W-1:0] scalar_write_word;
  logic scalar_idle;

  // Scatter and MPUs
  logic scatter_done;
  logic [CHUNK_IDX_W:0] chunks_released;
  logic [MPUS-1:0] out_valid;
  logic [MPUS-1:0] out_ready;
  out_entry_t [MPUS-1:0] out_data;
  logic [MPUS-1:0][GRAPHS_PER_WAVE-1:0] mpu_overflow;

  // Result chunks written
  logic chunk_write;
  logic [CHUNK_IDX_W-1:0] chunk_write_index;

  // Staging buffer
  logic [CHUNK_IDX_W:0] stage_complete;
  logic stage_release;

  pgn_mcast_if #(.MPUS(MPUS)) mcast[MPUS] ();
  pgn_fbuf_if stage_src_rd ();
  pgn_fbuf_if stage_dst_rd ();
  pgn_agg_if #(.MPUS(MPUS)) agg[MPUS] ();

  // Decode the pass, then fetch constants and start the scatter
  pgn_routed_config u_config (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctrl.start),
      .ctx(ctrl.ctx),
      .ready(config_ready),
      .skip(skip),
      .scatter_cfg(scatter_cfg),
      .mpu_cfg(mpu_cfg),
      .agg_shift(agg_shift),
      .const_fetch(const_fetch),
      .const_tile(const_tile)
  );

  // Busy, done, overflow and chunks written of the pass
  pgn_routed_status #(
      .MPUS(MPUS)
  ) u_status (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctrl.start),
      .config_ready(config_ready),
      .skip(skip),
      .num_chunks(scatter_cfg.num_chunks),
      .node_live(scatter_cfg.node_live),
      .graph_live(scatter_cfg.graph_live),
      .scatter_done(scatter_done),
      .scalar_idle(scalar_idle),
      .mpu_overflow(mpu_overflow),
      .chunk_write(chunk_write),
      .chunk_write_index(chunk_write_index),
      .run(run),
      .busy(ctrl.busy),
      .done(ctrl.done),
      .overflow(ctrl.overflow),
      .chunks_written(ctrl.chunks_written)
  );

  assign ctrl.chunks_done = chunks_released;

  pgn_routed_const u_const (
      .clk(clk),
      .rst_n(rst_n),
      .start(run),
      .fetch(const_fetch),
      .tile(const_tile),
      .ready(consts_ready),
      .wconst(wconst),
      .load_valid(const_load_valid),
      .load_parity(const_load_parity),
      .load_chunk(const_load_chunk),
      .consts(consts)
  );

  // Graph vector chunks for the GVEC operand
  pgn_routed_gvec u_gvec (
      .clk(clk),
      .load_valid(gvec_load_valid),
      .load_parity(gvec_load_parity),
      .load_graph(gvec_load_graph),
      .load_data(gvec_load_data),
      .gvec(gvec)
  );

  pgn_scalar_table u_scalars (
      .clk(clk),
      .rst_n(rst_n),
      .table_buf(scatter_cfg.table_buf),
      .init_valid(route.scalar_init_valid),
      .init_buf(route.scalar_init_buf),
      .init_node(route.scalar_init_node),
      .init_word(route.scalar_init_word),
      .busy(scalar_busy),
      .src_read(src_scalar_read),
      .src_chunk(src_scalar_chunk),
      .src_node(src_scalar_node),
      .src_word(src_scalar_word),
      .dst_read(dst_scalar_read),
      .dst_chunk(dst_scalar_chunk),
      .dst_node(dst_scalar_node),
      .dst_word(dst_scalar_word),
      .dst_inv(dst_scalar_inv),
      .write_valid(scalar_write_valid),
      .write_ready(scalar_write_ready),
      .write_chunk(scalar_write_chunk),
      .write_node(scalar_write_node),
      .write_word(scalar_write_word),
      .idle(scalar_idle)
  );

  // GEMM output chunks of a staged pass, two column groups at a time
  pgn_scatter_stage u_stage (
      .clk(clk),
      .rst_n(rst_n),
      .start(ctrl.start),
      .wr(stage),
      .release_slot(stage_release),
      .complete(stage_complete),
      .src_rd(stage_src_rd),
      .dst_rd(stage_dst_rd)
  );

  pgn_scatter #(
      .MPUS(MPUS)
  ) u_scatter (
      .clk(clk),
      .rst_n(rst_n),
      .start(run),
      .cfg(scatter_cfg),
      .upstream_chunks(ctrl.upstream_chunks),
      .consts_ready(consts_ready),
      .chunks_released(chunks_released),
      .done(scatter_done),
      .route(route),
      .piece_rd(piece_rd),
      .dst_rd(dst_rd),
      .gvec_rd(gvec_rd),
      .stage_src_rd(stage_src_rd),
      .stage_dst_rd(stage_dst_rd),
      .stage_complete(stage_complete),
      .stage_release(stage_release),
      .scalar_busy(scalar_busy),
      .src_scalar_read(src_scalar_read),
      .src_scalar_chunk(src_scalar_chunk),
      .src_scalar_node(src_scalar_node),
      .src_scalar_word(src_scalar_word),
      .dst_scalar_read(dst_scalar_read),
      .dst_scalar_chunk(dst_scalar_chunk),
      .dst_scalar_node(dst_scalar_node),
      .dst_scalar_word(dst_scalar_word),
      .dst_scalar_inv(dst_scalar_inv),
      .gvec_load_valid(gvec_load_valid),
      .gvec_load_parity(gvec_load_parity),
      .gvec_load_graph(gvec_load_graph),
      .gvec_load_data(gvec_load_data),
      .const_load_valid(const_load_valid),
      .const_load_parity(const_load_parity),
      .const_load_chunk(const_load_chunk),
      .mcast(mcast)
  );

  // Destination node v belongs to MPU v mod 8
  for (genvar unit = 0; unit < MPUS; unit++) begin : g_mpu
    pgn_mpu #(
        .MPUS(MPUS)
    ) u_mpu (
        .clk(clk),
        .rst_n(rst_n),
        .index(MpuWidth'(unit)),
        .cfg(mpu_cfg),
        .gvec(gvec),
        .consts(consts),
        .mcast(mcast[unit]),
        .agg(agg[unit]),
        .out_valid(out_valid[unit]),
        .out_ready(out_ready[unit]),
        .out_data(out_data[unit]),
        .overflow(mpu_overflow[unit])
    );

    pgn_gather #(
        .MPUS(MPUS)
    ) u_gather (
        .clk(clk),
        .rst_n(rst_n),
        .aggregator(mpu_cfg.aggregator),
        .agg_shift(agg_shift),
        .agg(agg[unit])
    );
  end

  pgn_routed_output #(
      .MPUS(MPUS)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_valid),
      .in_ready(out_ready),
      .in_data(out_data),
      .out_wr(out_wr),
      .gvec_wr(gvec_wr),
      .scalar_valid(scalar_write_valid),
      .scalar_ready(scalar_write_ready),
      .scalar_chunk(scalar_write_chunk),
      .scalar_node(scalar_write_node),
      .scalar_word(scalar_write_word),
      .chunk_write(chunk_write),
      .chunk_write_index(chunk_write_index)
  );

endmodule

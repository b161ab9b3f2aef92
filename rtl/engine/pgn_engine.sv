// Graph engine

module pgn_engine
  import pgn_pkg::*;
#(
    parameter int unsigned MPUS                       = NUM_MPUS,
    parameter int unsigned WATCHDOG_CHUNK_ITEM_CYCLES = WDOG_CHUNK_ITEM_CYCLES
) (
    input logic                                        clk,
    input logic                                        rst_n,
          pgn_dispatch_if.engine                       dispatch,
          pgn_barrier_if.engine                        barrier,
          pgn_job_if.listener                          job,
          pgn_mem_rd_if.client                         rd,
          pgn_mem_wr_if.client                         wr,
          pgn_enc_if.engine                            cache,
          pgn_wtile_if.engine                          wtile,
    input logic                  [WDOG_MEM_TERM_W-1:0] wdog_mem_term
);

  localparam int unsigned Waves = 1 << WAVE_W;
  localparam int unsigned OffsetWidth = $clog2(MAX_NODES * MAX_WPN);

  // Feature memory ports
  localparam int unsigned FeatureEncode = 0;
  localparam int unsigned FeatureGemmIn = 1;
  localparam int unsigned FeatureGemmOut = 2;
  localparam int unsigned FeaturePiece = 3;
  localparam int unsigned FeatureRoutedOut = 4;
  localparam int unsigned FeatureWriteback = 5;
  localparam int unsigned FeatureDest = 6;
  localparam int unsigned FeaturePorts = 7;
  localparam logic [FeaturePorts-1:0] FeatureUnitPorts = FeaturePorts'(
      (1 << FeatureGemmIn) | (1 << FeatureGemmOut) | (1 << FeaturePiece) |
      (1 << FeatureRoutedOut) | (1 << FeatureDest));

  // Graph vector store ports
  localparam int unsigned GvecGemmRead = 0;
  localparam int unsigned GvecGemmWrite = 1;
  localparam int unsigned GvecRoutedRead = 2;
  localparam int unsigned GvecRoutedWrite = 3;
  localparam int unsigned GvecWriteback = 4;
  localparam int unsigned GvecPorts = 5;

  pgn_fbuf_if feature_port[FeaturePorts] ();
  pgn_fbuf_if gvec_port[GvecPorts] ();
  pgn_pass_if gemm_ctrl ();
  pgn_pass_if route_ctrl ();
  pgn_wtile_if gemm_tile ();
  pgn_wtile_if routed_tile ();
  pgn_route_if route ();
  pgn_stage_if stage ();

  // Edge processor control
  logic load_start;
  wave_t load_wave;
  logic load_buf;
  logic [FEAT_ADDR_W-1:0] load_base;
  logic [2:0] load_wpn;
  logic [WAVE_W-1:0] load_wave_id;
  logic load_busy;
  logic load_done;
  err_code_e load_code[GRAPHS_PER_WAVE];
  logic [31:0] load_detail[GRAPHS_PER_WAVE];
  logic [GRAPHS_PER_WAVE-1:0] load_overflow;
  logic flush;
  logic [WAVE_W-1:0] flush_wave;
  logic [(1<<WAVE_W)-1:0] wave_end;
  logic slot_fetch_start;
  logic slot_fetch_buf;
  logic slot_fetch_table_buf;
  logic slot_fetch_prog_slot;
  logic [LAYER_W-1:0] slot_fetch_layer;
  logic [WAVE_W-1:0] slot_fetch_wave;
  logic slot_fetch_done;
  logic [GRAPHS_PER_WAVE-1:0] slot_fetch_overflow;
  logic [GRAPHS_PER_WAVE-1:0] slot_fetch_error;
  err_code_e slot_fetch_code[GRAPHS_PER_WAVE];
  logic [31:0] slot_fetch_detail[GRAPHS_PER_WAVE];

  // Write-back control
  logic wb_start;
  logic [WAVE_W-1:0] wb_wave;
  logic wb_graph_out;
  logic [2:0] wb_wpn;
  logic [7:0] wb_out_width;
  logic [FEAT_ADDR_W-1:0] wb_base;
  logic wb_gvec_buf;
  logic [GRAPHS_PER_WAVE-1:0] wb_live;
  logic [GRAPHS_PER_WAVE-1:0][NODE_W-1:0] wb_node_base;
  logic [GRAPHS_PER_WAVE-1:0][NODE_COUNT_W-1:0] wb_nodes;
  logic [GRAPHS_PER_WAVE-1:0][BEAT_ADDR_W-1:0] wb_out_addr;
  logic wb_stop;
  logic wb_busy;
  logic wb_data_done;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_complete;
  err_code_e [Waves-1:0][GRAPHS_PER_WAVE-1:0] wb_code;
  logic [Waves-1:0][GRAPHS_PER_WAVE-1:0][OffsetWidth-1:0] wb_offset;

  logic [9:0] mac_count;
  logic unit_flush;
  logic units_quiet;
  logic [FeaturePorts-1:0] feature_flush;

  // Local resets
  logic seq_rst_n;
  logic fbuf_rst_n;
  logic gvec_rst_n;
  logic edge_rst_n;
  logic gemm_rst_n;
  logic routed_rst_n;
  logic wb_rst_n;
  logic wtile_rst_n;

  // Reset tree and unit flush
  pgn_engine_reset #(
      .PORTS(FeaturePorts),
      .FLUSH_PORTS(FeatureUnitPorts)
  ) u_reset (
      .clk(clk),
      .rst_n(rst_n),
      .unit_flush(unit_flush),
      .seq_rst_n(seq_rst_n),
      .fbuf_rst_n(fbuf_rst_n),
      .gvec_rst_n(gvec_rst_n),
      .edge_rst_n(edge_rst_n),
      .gemm_rst_n(gemm_rst_n),
      .routed_rst_n(routed_rst_n),
      .wb_rst_n(wb_rst_n),
      .wtile_rst_n(wtile_rst_n),
      .port_flush(feature_flush)
  );

  // Sequencer
  pgn_engine_seq #(
      .WATCHDOG_CHUNK_ITEM_CYCLES(WATCHDOG_CHUNK_ITEM_CYCLES)
  ) u_seq (
      .clk(clk),
      .rst_n(seq_rst_n),
      .dispatch(dispatch),
      .barrier(barrier),
      .job(job),
      .gemm_ctrl(gemm_ctrl),
      .route_ctrl(route_ctrl),
      .mac_count(mac_count),
      .wdog_mem_term(wdog_mem_term),
      .unit_flush(unit_flush),
      .units_quiet(units_quiet),
      .load_start(load_start),
      .load_wave(load_wave),
      .load_buf(load_buf),
      .load_base(load_base),
      .load_wpn(load_wpn),
      .load_wave_id(load_wave_id),
      .load_busy(load_busy),
      .load_done(load_done),
      .load_code(load_code),
      .load_detail(load_detail),
      .load_overflow(load_overflow),
      .flush(flush),
      .flush_wave(flush_wave),
      .wave_end(wave_end),
      .slot_fetch_start(slot_fetch_start),
      .slot_fetch_buf(slot_fetch_buf),
      .slot_fetch_table_buf(slot_fetch_table_buf),
      .slot_fetch_prog_slot(slot_fetch_prog_slot),
      .slot_fetch_layer(slot_fetch_layer),
      .slot_fetch_wave(slot_fetch_wave),
      .slot_fetch_done(slot_fetch_done),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .wb_start(wb_start),
      .wb_wave(wb_wave),
      .wb_graph_out(wb_graph_out),
      .wb_wpn(wb_wpn),
      .wb_out_width(wb_out_width),
      .wb_base(wb_base),
      .wb_gvec_buf(wb_gvec_buf),
      .wb_live(wb_live),
      .wb_node_base(wb_node_base),
      .wb_nodes(wb_nodes),
      .wb_out_addr(wb_out_addr),
      .wb_stop(wb_stop),
      .wb_busy(wb_busy),
      .wb_data_done(wb_data_done),
      .wb_complete(wb_complete),
      .wb_code(wb_code),
      .wb_offset(wb_offset)
  );

  // Memories
  pgn_feature_buf #(
      .PORTS(FeaturePorts)
  ) u_feature_buf (
      .clk(clk),
      .rst_n(fbuf_rst_n),
      .port_flush(feature_flush),
      .port(feature_port)
  );

  pgn_gvec_store #(
      .PORTS(GvecPorts)
  ) u_gvec_store (
      .clk  (clk),
      .rst_n(gvec_rst_n),
      .port (gvec_port)
  );

  // Edge processor
  pgn_edge_proc u_edge (
      .clk(clk),
      .rst_n(edge_rst_n),
      .load_start(load_start),
      .load_wave(load_wave),
      .load_buf(load_buf),
      .load_base(load_base),
      .load_wpn(load_wpn),
      .load_wave_id(load_wave_id),
      .load_busy(load_busy),
      .load_done(load_done),
      .load_code(load_code),
      .load_detail(load_detail),
      .load_overflow(load_overflow),
      .flush(flush),
      .flush_wave(flush_wave),
      .wave_end(wave_end),
      .slot_fetch_start(slot_fetch_start),
      .slot_fetch_buf(slot_fetch_buf),
      .slot_fetch_table_buf(slot_fetch_table_buf),
      .slot_fetch_prog_slot(slot_fetch_prog_slot),
      .slot_fetch_layer(slot_fetch_layer),
      .slot_fetch_wave(slot_fetch_wave),
      .slot_fetch_done(slot_fetch_done),
      .slot_fetch_overflow(slot_fetch_overflow),
      .slot_fetch_error(slot_fetch_error),
      .slot_fetch_code(slot_fetch_code),
      .slot_fetch_detail(slot_fetch_detail),
      .job(job),
      .rd(rd),
      .cache(cache),
      .enc_wr(feature_port[FeatureEncode]),
      .route(route)
  );


  // GEMM unit
  pgn_gemm u_gemm (
      .clk(clk),
      .rst_n(gemm_rst_n),
      .ctrl(gemm_ctrl),
      .in_rd(feature_port[FeatureGemmIn]),
      .out_wr(feature_port[FeatureGemmOut]),
      .gvec_rd(gvec_port[GvecGemmRead]),
      .gvec_wr(gvec_port[GvecGemmWrite]),
      .stage(stage),
      .wtile(gemm_tile),
      .mac_count(mac_count)
  );

  // Routed block
  pgn_routed #(
      .MPUS(MPUS)
  ) u_routed (
      .clk(clk),
      .rst_n(routed_rst_n),
      .ctrl(route_ctrl),
      .route(route),
      .piece_rd(feature_port[FeaturePiece]),
      .dst_rd(feature_port[FeatureDest]),
      .stage(stage),
      .out_wr(feature_port[FeatureRoutedOut]),
      .gvec_rd(gvec_port[GvecRoutedRead]),
      .gvec_wr(gvec_port[GvecRoutedWrite]),
      .wconst(routed_tile)
  );

  // Write-back
  pgn_writeback u_writeback (
      .clk(clk),
      .rst_n(wb_rst_n),
      .start(wb_start),
      .start_wave(wb_wave),
      .start_graph_out(wb_graph_out),
      .start_wpn(wb_wpn),
      .start_out_width(wb_out_width),
      .start_base(wb_base),
      .start_gvec_buf(wb_gvec_buf),
      .start_live(wb_live),
      .start_node_base(wb_node_base),
      .start_nodes(wb_nodes),
      .start_out_addr(wb_out_addr),
      .stop(wb_stop),
      .flush(flush),
      .flush_wave(flush_wave),
      .busy(wb_busy),
      .data_done(wb_data_done),
      .graph_complete(wb_complete),
      .graph_code(wb_code),
      .graph_offset(wb_offset),
      .fbuf_rd(feature_port[FeatureWriteback]),
      .gvec_rd(gvec_port[GvecWriteback]),
      .wr(wr)
  );

  // One weight port for the GEMM and the routed block's constants
  pgn_wtile_mux u_wtile_mux (
      .clk(clk),
      .rst_n(wtile_rst_n),
      .gemm(gemm_tile),
      .routed(routed_tile),
      .tile(wtile),
      .idle(units_quiet)
  );

endmodule

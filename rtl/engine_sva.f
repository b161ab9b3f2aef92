rtl/engine/edge/pgn_edge_csr_checker.sv
rtl/engine/edge/pgn_edge_loader_checker.sv
rtl/engine/edge/pgn_edge_node_enc_checker.sv
rtl/engine/edge/pgn_edge_proc_checker.sv
rtl/engine/edge/pgn_edge_slot_fetch_checker.sv
rtl/engine/edge/pgn_edge_slot_map_checker.sv
rtl/engine/edge/pgn_edge_tables_checker.sv
rtl/engine/gemm/pgn_gemm_checker.sv
rtl/engine/gemm/pgn_gemm_tiles_checker.sv
rtl/engine/pgn_degree_rom_checker.sv
rtl/engine/pgn_func_unit_checker.sv
rtl/engine/routed/pgn_gather_checker.sv
rtl/engine/routed/pgn_gather_finish_checker.sv
rtl/engine/routed/pgn_mpu_checker.sv
rtl/engine/routed/pgn_mpu_func_checker.sv
rtl/engine/routed/pgn_mpu_stage_checker.sv
rtl/engine/routed/pgn_routed_checker.sv
rtl/engine/routed/pgn_scalar_table_checker.sv
rtl/engine/routed/pgn_scatter_checker.sv
rtl/engine/routed/pgn_scatter_stage_checker.sv
rtl/engine/seq/pgn_engine_seq_checker.sv
rtl/engine/seq/pgn_feature_buf_checker.sv
rtl/engine/seq/pgn_feature_buf_queue_checker.sv
rtl/engine/seq/pgn_feature_buf_order_checker.sv
rtl/engine/seq/pgn_gvec_store_checker.sv
rtl/engine/seq/pgn_program_store_checker.sv
rtl/engine/seq/pgn_region_alloc_checker.sv
rtl/engine/seq/pgn_seq_compute_checker.sv
rtl/engine/seq/pgn_watchdog_checker.sv
rtl/engine/seq/pgn_watchdog_bound_checker.sv
rtl/engine/seq/pgn_writeback_checker.sv
rtl/engine/seq/pgn_writeback_slot_checker.sv
rtl/engine/seq/pgn_wtile_mux_checker.sv
rtl/engine/routed/pgn_scatter_loader_checker.sv
rtl/engine/pgn_engine_reset_checker.sv

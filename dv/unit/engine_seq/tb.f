rtl/pkg/pgn_pkg.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_job_if.sv
rtl/if/pgn_wtile_if.sv
rtl/if/pgn_dispatch_if.sv
rtl/if/pgn_barrier_if.sv
rtl/if/pgn_pass_if.sv
rtl/if/pgn_mem_wr_if.sv
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
-f rtl/engine/seq.f
rtl/engine/seq/pgn_feature_buf_checker.sv
rtl/engine/seq/pgn_feature_buf_queue_checker.sv
rtl/engine/seq/pgn_feature_buf_order_checker.sv
rtl/engine/seq/pgn_gvec_store_checker.sv
rtl/engine/seq/pgn_region_alloc_checker.sv
rtl/engine/seq/pgn_wtile_mux_checker.sv
rtl/engine/seq/pgn_writeback_checker.sv
rtl/engine/seq/pgn_writeback_slot_checker.sv
rtl/engine/seq/pgn_watchdog_checker.sv
rtl/engine/seq/pgn_watchdog_bound_checker.sv
rtl/engine/seq/pgn_seq_compute_checker.sv
rtl/engine/seq/pgn_engine_seq_checker.sv
rtl/engine/seq/pgn_program_store_checker.sv
dv/unit/engine_seq/tb_seq_plan.sv
dv/unit/engine_seq/tb_edge_stub.sv
dv/unit/engine_seq/tb_unit_stub.sv
dv/unit/engine_seq/tb_engine_seq.sv
dv/cover/tb_cover_pass.sv

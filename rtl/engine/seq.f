rtl/engine/seq/pgn_seq_pkg.sv
rtl/engine/seq/pgn_feature_buf_queue.sv
rtl/engine/seq/pgn_feature_buf.sv
rtl/engine/seq/pgn_gvec_store.sv
rtl/engine/seq/pgn_program_store.sv
rtl/engine/seq/pgn_region_alloc.sv
rtl/engine/seq/pgn_watchdog.sv
rtl/engine/seq/pgn_wtile_mux.sv
rtl/engine/seq/pgn_writeback.sv
rtl/engine/seq/pgn_seq_compute.sv
rtl/engine/seq/pgn_seq_done.sv
rtl/engine/seq/pgn_seq_load.sv
rtl/engine/seq/pgn_seq_context.sv
rtl/engine/seq/pgn_seq_drain.sv
rtl/engine/seq/pgn_engine_seq.sv

rtl/pkg/pgn_pkg.sv
rtl/if/pgn_fbuf_if.sv
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
rtl/engine/seq/pgn_feature_buf_queue.sv
rtl/engine/seq/pgn_feature_buf.sv
rtl/engine/seq/pgn_gvec_store.sv
rtl/engine/seq/pgn_feature_buf_checker.sv
rtl/engine/seq/pgn_feature_buf_queue_checker.sv
rtl/engine/seq/pgn_feature_buf_order_checker.sv
rtl/engine/seq/pgn_gvec_store_checker.sv
dv/unit/feature_buf/tb_feature_buf_harness.sv
dv/unit/feature_buf/tb_feature_buf.sv

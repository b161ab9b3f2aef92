-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
rtl/engine/seq/pgn_feature_buf_queue.sv
rtl/engine/seq/pgn_feature_buf_queue_checker.sv
dv/formal/fv_storage.sv
dv/formal/fv_stream.sv
dv/formal/fv_rr_arb.sv
dv/formal/fv_credit.sv
dv/formal/fv_fbuf_queue.sv
dv/unit/props/tb_props.sv

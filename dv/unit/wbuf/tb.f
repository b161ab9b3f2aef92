-f rtl/macro_models.f
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/pkg.f
-f rtl/mem.f
-f rtl/mem_sva.f
rtl/wbuf/pgn_weight_buf.sv
-f rtl/wbuf_sva.f
dv/unit/wbuf/tb_wbuf.sv

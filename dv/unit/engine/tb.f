-f rtl/macro_models.f
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/pkg.f
-f rtl/engine.f
-f rtl/engine_sva.f
dv/unit/engine/tb_engine_pkg.sv
dv/unit/engine/tb_engine_mem.sv
dv/unit/engine/tb_engine_cache.sv
dv/unit/engine/tb_engine_wbuf.sv
dv/unit/engine/tb_engine.sv

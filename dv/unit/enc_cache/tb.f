-f rtl/macro_models.f
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/pkg.f
-f rtl/cache.f
-f rtl/cache_sva.f
dv/unit/enc_cache/tb_enc_cache_pkg.sv
dv/unit/enc_cache/tb_enc_cache_memory.sv
dv/unit/enc_cache/tb_enc_cache.sv
dv/cover/tb_cover_cache.sv

-f rtl/common_sva.f
-f rtl/mem_sva.f
-f rtl/cache_sva.f
-f rtl/cmd_sva.f
-f rtl/host_sva.f
-f rtl/wbuf_sva.f
-f rtl/engine_sva.f

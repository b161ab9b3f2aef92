-f rtl/common.f
-f rtl/pkg.f
-f rtl/mem.f
-f rtl/cache.f
-f rtl/cmd.f
rtl/wbuf/pgn_weight_buf.sv
rtl/host/pgn_host_if.sv
-f rtl/engine.f
rtl/top/pgn_top_reset.sv
rtl/top/pgn_perf_events.sv
rtl/top/pgn_top.sv

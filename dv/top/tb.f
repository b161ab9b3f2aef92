-f rtl/pgn_top.f
-f rtl/macro_models.f
-f rtl/pgn_top_sva.f
+incdir+dv/top
dv/top/tb_top_pkg.sv
dv/top/tb_axi_memory.sv
dv/top/tb_protocol_checker.sv
-f dv/cover/cover.f
dv/top/tb_top.sv
dv/top/tb_wdog_probe.sv

-f rtl/pkg.f
-f rtl/common.f
-f rtl/common_sva.f
rtl/host/pgn_host_if.sv
-f rtl/host_sva.f
dv/unit/host_if/tb_host_if.sv
dv/cover/tb_cover_host.sv

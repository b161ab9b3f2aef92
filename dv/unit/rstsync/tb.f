-f rtl/common.f
-f rtl/common_sva.f
dv/unit/rstsync/tb_rstsync.sv
rtl/top/pgn_top_reset.sv

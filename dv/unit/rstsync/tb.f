-f rtl/common.f
-f rtl/common_sva.f
dv/unit/rstsync/tb_rstsync.sv

-f rtl/macro_models.f
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/pkg.f
-f rtl/cmd.f
-f rtl/cmd_sva.f
rtl/wbuf/pgn_weight_buf.sv
-f rtl/wbuf_sva.f
dv/unit/cmd_proc/tb_cmd_proc_pkg.sv
dv/unit/cmd_proc/tb_cmd_proc_read_port.sv
dv/unit/cmd_proc/tb_cmd_proc_write_port.sv
dv/unit/cmd_proc/tb_cmd_proc_engine.sv
dv/unit/cmd_proc/tb_cmd_proc.sv
dv/cover/tb_cover_window.sv

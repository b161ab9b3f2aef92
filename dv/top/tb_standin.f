+define+TB_STANDIN
+incdir+dv/top
rtl/pkg/pgn_pkg.sv
dv/top/tb_top_pkg.sv
dv/top/tb_axi_memory.sv
dv/top/tb_protocol_checker.sv
dv/top/tb_standin.sv
dv/top/tb_top.sv

-f rtl/common.f
-f rtl/common_sva.f
rtl/pkg/pgn_pkg.sv
rtl/if/pgn_mem_rd_if.sv
rtl/if/pgn_mem_wr_if.sv
-f rtl/mem.f
-f rtl/mem_sva.f
dv/unit/mem_engine/tb_mem_engine_pkg.sv
dv/unit/mem_engine/tb_mem_engine_axi_memory.sv
dv/unit/mem_engine/tb_mem_engine_read_client.sv
dv/unit/mem_engine/tb_mem_engine_write_client.sv
dv/unit/mem_engine/tb_mem_engine.sv

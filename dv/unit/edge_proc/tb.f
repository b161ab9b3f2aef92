rtl/pkg/pgn_pkg.sv
rtl/if/pgn_mem_rd_if.sv
rtl/if/pgn_enc_if.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_route_if.sv
rtl/if/pgn_job_if.sv
-f rtl/common.f
-f rtl/macro_models.f
rtl/engine/pgn_degree_rom.sv
-f rtl/engine/edge.f
-f rtl/common_sva.f
rtl/engine/pgn_degree_rom_checker.sv
rtl/engine/edge/pgn_edge_proc_checker.sv
rtl/engine/edge/pgn_edge_loader_checker.sv
rtl/engine/edge/pgn_edge_csr_checker.sv
rtl/engine/edge/pgn_edge_slot_map_checker.sv
rtl/engine/edge/pgn_edge_tables_checker.sv
rtl/engine/edge/pgn_edge_node_enc_checker.sv
rtl/engine/edge/pgn_edge_slot_fetch_checker.sv
dv/unit/edge_proc/tb_edge_pkg.sv
dv/unit/edge_proc/tb_edge_mem_model.sv
dv/unit/edge_proc/tb_edge_cache_model.sv
dv/unit/edge_proc/tb_edge_proc.sv
dv/cover/tb_cover_edge.sv

rtl/engine/edge/pgn_edge_pkg.sv
rtl/engine/edge/pgn_edge_job_cfg.sv
rtl/engine/edge/pgn_edge_loader.sv
rtl/engine/edge/pgn_edge_csr.sv
rtl/engine/edge/pgn_edge_slot_map.sv
rtl/engine/edge/pgn_edge_tables.sv
rtl/engine/edge/pgn_edge_node_enc.sv
rtl/engine/edge/pgn_edge_slot_fetch.sv
rtl/engine/edge/pgn_edge_proc.sv

pgn_pkg_proof.sv
pgn_rr_arb.sv
pgn_skid.sv
pgn_mem_burst_size.sv
pgn_mem_id_pool.sv
pgn_mem_read.sv
fv_mem_read.sv

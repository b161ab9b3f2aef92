pgn_pkg_proof.sv
pgn_rr_arb.sv
pgn_skid.sv
pgn_ram_1r1w_macro.sv
pgn_ram_1r1w.sv
pgn_fifo_flops.sv
pgn_fifo.sv
pgn_mem_burst_size.sv
pgn_mem_id_pool.sv
pgn_mem_write.sv
fv_mem_write.sv

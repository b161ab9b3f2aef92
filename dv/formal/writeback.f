pgn_pkg_proof.sv
pgn_fbuf_if.sv
pgn_mem_wr_if.sv
pgn_ram_1r1w_macro.sv
pgn_ram_1r1w.sv
pgn_fifo_flops.sv
pgn_fifo.sv
pgn_writeback.sv
fv_writeback.sv

pgn_ram_1r1w_macro.sv
pgn_ram_1r1w.sv
pgn_fifo_flops.sv
pgn_fifo.sv
pgn_skid.sv
pgn_rr_arb.sv
pgn_credit.sv
fv_stream.sv
fv_rr_arb.sv
fv_credit.sv
fv_storage.sv
pgn_feature_buf_queue.sv
fv_fbuf_queue.sv

pgn_pkg_proof.sv
pgn_cmd_pkg_proof.sv
pgn_rr_arb.sv
pgn_ram_1r1w_macro.sv
pgn_ram_1r1w.sv
pgn_fifo_flops.sv
pgn_fifo.sv
pgn_cmd_errlog.sv
pgn_cmd_record.sv
pgn_cmd_pair.sv
pgn_cmd_window.sv
fv_storage.sv
fv_cmd_dispatch.sv

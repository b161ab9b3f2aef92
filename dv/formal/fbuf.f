pgn_pkg.sv
pgn_fbuf_if.sv
pgn_ram_sp_macro.sv
pgn_ram_sp.sv
pgn_feature_buf.sv
fv_feature_buf.sv

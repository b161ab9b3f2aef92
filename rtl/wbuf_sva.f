rtl/wbuf/pgn_weight_buf_checker.sv

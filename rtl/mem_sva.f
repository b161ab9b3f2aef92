rtl/mem/pgn_mem_read_checker.sv
rtl/mem/pgn_mem_write_checker.sv

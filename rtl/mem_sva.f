rtl/mem/pgn_mem_read_checker.sv
rtl/mem/pgn_mem_write_checker.sv
rtl/mem/pgn_mem_read_route_checker.sv
rtl/mem/pgn_mem_write_proof_checker.sv

rtl/mem/pgn_mem_burst_size.sv
rtl/mem/pgn_mem_id_pool.sv
rtl/mem/pgn_mem_read.sv
rtl/mem/pgn_mem_write.sv
rtl/mem/pgn_mem_engine.sv

rtl/engine/pgn_func_table_pkg.sv
rtl/engine/pgn_func_unit.sv
rtl/engine/pgn_degree_rom.sv
-f rtl/engine/gemm.f
-f rtl/engine/routed.f
-f rtl/engine/edge.f
-f rtl/engine/seq.f
rtl/engine/pgn_engine_reset.sv
rtl/engine/pgn_engine.sv

rtl/pkg/pgn_pkg.sv
rtl/engine/pgn_func_table_pkg.sv
rtl/engine/pgn_func_unit.sv
rtl/engine/pgn_func_unit_checker.sv
dv/unit/func/tb_func.sv

rtl/pkg/pgn_pkg.sv
rtl/engine/pgn_degree_rom.sv
rtl/engine/pgn_degree_rom_checker.sv
dv/unit/degree/tb_degree.sv

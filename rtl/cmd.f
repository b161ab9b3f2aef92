rtl/cmd/pgn_cmd_pkg.sv
rtl/cmd/pgn_cmd_program_check.sv
rtl/cmd/pgn_cmd_fetch.sv
rtl/cmd/pgn_cmd_weight.sv
rtl/cmd/pgn_cmd_barrier.sv
rtl/cmd/pgn_cmd_pair.sv
rtl/cmd/pgn_cmd_window.sv
rtl/cmd/pgn_cmd_graph_fetch.sv
rtl/cmd/pgn_cmd_errlog.sv
rtl/cmd/pgn_cmd_record.sv
rtl/cmd/pgn_cmd_slots.sv
rtl/cmd/pgn_cmd_proc.sv

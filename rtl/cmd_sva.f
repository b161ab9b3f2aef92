rtl/cmd/pgn_cmd_fetch_checker.sv
rtl/cmd/pgn_cmd_weight_checker.sv
rtl/cmd/pgn_cmd_barrier_checker.sv
rtl/cmd/pgn_cmd_pair_checker.sv
rtl/cmd/pgn_cmd_window_checker.sv
rtl/cmd/pgn_cmd_graph_fetch_checker.sv
rtl/cmd/pgn_cmd_record_checker.sv
rtl/cmd/pgn_cmd_slots_checker.sv
rtl/cmd/pgn_cmd_record_proof_checker.sv
rtl/cmd/pgn_cmd_dispatch_checker.sv

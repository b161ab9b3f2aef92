rtl/host/pgn_host_if_checker.sv

rtl/common/pgn_credit_checker.sv
rtl/common/pgn_fifo_checker.sv
rtl/common/pgn_ram_1r1w_checker.sv
rtl/common/pgn_ram_sp_checker.sv
rtl/common/pgn_reset_sync_checker.sv
rtl/common/pgn_rr_arb_checker.sv
rtl/common/pgn_skid_checker.sv
rtl/common/pgn_reset_stage_checker.sv

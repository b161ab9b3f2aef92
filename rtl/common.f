rtl/common/pgn_ram_sp_macro.sv
rtl/common/pgn_ram_sp.sv
rtl/common/pgn_ram_1r1w_macro.sv
rtl/common/pgn_ram_1r1w.sv
rtl/common/pgn_fifo_flops.sv
rtl/common/pgn_fifo.sv
rtl/common/pgn_skid.sv
rtl/common/pgn_rr_arb.sv
rtl/common/pgn_credit.sv
rtl/common/pgn_reset_sync.sv
rtl/common/pgn_reset_stage.sv

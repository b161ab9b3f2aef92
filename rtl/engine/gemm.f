rtl/engine/gemm/pgn_gemm_tree_stage.sv
rtl/engine/gemm/pgn_gemm_tree.sv
rtl/engine/gemm/pgn_gemm_acc.sv
rtl/engine/gemm/pgn_gemm_round.sv
rtl/engine/gemm/pgn_gemm_tiles.sv
rtl/engine/gemm/pgn_gemm.sv

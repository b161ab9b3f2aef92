rtl/engine/gemm/pgn_gemm_pkg.sv
rtl/engine/gemm/pgn_gemm_tree_stage.sv
rtl/engine/gemm/pgn_gemm_tree.sv
rtl/engine/gemm/pgn_gemm_acc.sv
rtl/engine/gemm/pgn_gemm_round.sv
rtl/engine/gemm/pgn_gemm_tiles.sv
rtl/engine/gemm/pgn_gemm_issue.sv
rtl/engine/gemm/pgn_gemm_pipe.sv
rtl/engine/gemm/pgn_gemm_output.sv
rtl/engine/gemm/pgn_gemm.sv

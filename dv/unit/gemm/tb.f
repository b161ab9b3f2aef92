rtl/pkg/pgn_pkg.sv
rtl/if/pgn_pass_if.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_wtile_if.sv
rtl/if/pgn_stage_if.sv
-f rtl/common.f
-f rtl/macro_models.f
-f rtl/engine/gemm.f
-f rtl/common_sva.f
rtl/engine/gemm/pgn_gemm_checker.sv
rtl/engine/gemm/pgn_gemm_tiles_checker.sv
dv/unit/gemm/tb_gemm_fbuf_model.sv
dv/unit/gemm/tb_gemm_wtile_model.sv
dv/unit/gemm/tb_gemm_stage_model.sv
dv/unit/gemm/tb_gemm.sv

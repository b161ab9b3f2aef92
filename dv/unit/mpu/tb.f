rtl/pkg/pgn_pkg.sv
rtl/engine/pgn_func_table_pkg.sv
rtl/if/pgn_mcast_if.sv
rtl/if/pgn_agg_if.sv
-f rtl/macro_models.f
-f rtl/common.f
-f rtl/common_sva.f
rtl/engine/pgn_func_unit.sv
rtl/engine/pgn_func_unit_checker.sv
-f rtl/engine/routed.f
rtl/engine/routed/pgn_mpu_checker.sv
rtl/engine/routed/pgn_mpu_func_checker.sv
rtl/engine/routed/pgn_mpu_stage_checker.sv
rtl/engine/routed/pgn_gather_checker.sv
rtl/engine/routed/pgn_gather_finish_checker.sv
dv/unit/routed/tb_routed_model_pkg.sv
dv/unit/mpu/tb_mpu.sv
dv/cover/tb_cover_gather.sv

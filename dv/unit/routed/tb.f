+incdir+dv/unit/routed
rtl/pkg/pgn_pkg.sv
rtl/engine/pgn_func_table_pkg.sv
rtl/if/pgn_pass_if.sv
rtl/if/pgn_route_if.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_wtile_if.sv
rtl/if/pgn_mcast_if.sv
rtl/if/pgn_stage_if.sv
rtl/if/pgn_agg_if.sv
-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
rtl/engine/pgn_func_unit.sv
rtl/engine/pgn_func_unit_checker.sv
-f rtl/engine/routed.f
rtl/engine/routed/pgn_mpu_checker.sv
rtl/engine/routed/pgn_mpu_func_checker.sv
rtl/engine/routed/pgn_mpu_stage_checker.sv
rtl/engine/routed/pgn_gather_checker.sv
rtl/engine/routed/pgn_gather_finish_checker.sv
rtl/engine/routed/pgn_scatter_checker.sv
rtl/engine/routed/pgn_scatter_loader_checker.sv
rtl/engine/routed/pgn_scatter_stage_checker.sv
rtl/engine/routed/pgn_routed_checker.sv
rtl/engine/routed/pgn_scalar_table_checker.sv
dv/unit/routed/tb_routed_model_pkg.sv
dv/unit/scatter/tb_fbuf_read_model.sv
dv/unit/routed/tb_routed.sv

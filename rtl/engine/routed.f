rtl/engine/routed/pgn_routed_pkg.sv
rtl/engine/routed/pgn_mpu_alu.sv
rtl/engine/routed/pgn_mpu_slots.sv
rtl/engine/routed/pgn_mpu_func.sv
rtl/engine/routed/pgn_mpu_stage.sv
rtl/engine/routed/pgn_mpu.sv
rtl/engine/routed/pgn_gather_finish.sv
rtl/engine/routed/pgn_gather.sv
rtl/engine/routed/pgn_scalar_table.sv
rtl/engine/routed/pgn_routed_const.sv
rtl/engine/routed/pgn_routed_config.sv
rtl/engine/routed/pgn_routed_output.sv
rtl/engine/routed/pgn_routed_status.sv
rtl/engine/routed/pgn_routed_gvec.sv
rtl/engine/routed/pgn_scatter_loader.sv
rtl/engine/routed/pgn_scatter_stage.sv
rtl/engine/routed/pgn_scatter.sv
rtl/engine/routed/pgn_routed.sv

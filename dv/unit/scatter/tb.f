rtl/pkg/pgn_pkg.sv
rtl/if/pgn_route_if.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_mcast_if.sv
rtl/if/pgn_stage_if.sv
-f rtl/common.f
-f rtl/common_sva.f
rtl/engine/routed/pgn_routed_pkg.sv
rtl/engine/routed/pgn_scatter_loader.sv
rtl/engine/routed/pgn_scatter.sv
rtl/engine/routed/pgn_scatter_checker.sv
rtl/engine/routed/pgn_scatter_loader_checker.sv
dv/unit/scatter/tb_fbuf_read_model.sv
dv/unit/scatter/tb_scatter.sv

rtl/pkg/pgn_pkg.sv
rtl/if/pgn_mem_rd_if.sv
rtl/if/pgn_mem_wr_if.sv
rtl/if/pgn_host_cmd_if.sv
rtl/if/pgn_job_if.sv
rtl/if/pgn_wload_if.sv
rtl/if/pgn_wtile_if.sv
rtl/if/pgn_enc_if.sv
rtl/if/pgn_dispatch_if.sv
rtl/if/pgn_barrier_if.sv
rtl/if/pgn_fbuf_if.sv
rtl/if/pgn_route_if.sv
rtl/if/pgn_pass_if.sv
rtl/if/pgn_mcast_if.sv
rtl/if/pgn_stage_if.sv
rtl/if/pgn_agg_if.sv

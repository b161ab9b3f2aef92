# Synthesis at full size

SYN_SDC ?= syn/pgn.sdc
SYN_DIR ?= $(BUILD)/syn

# Repeated blocks of the top are built once and placed at every instance.
# A flat engine took 7.9 GB, and 3.2 GB with its MPUs, gathers and trees kept.
SYN_TOP_KEEP ?= pgn_engine pgn_mpu pgn_gather pgn_gemm_tree

# Modules that a unit run builds once and places at every instance, for a unit
# that is too large to synthesize flat on a shared machine. None by default.
SYN_UNIT_KEEP ?=

# Parameters of a unit run, as NAME=VALUE words in SYN_PARAMS_<unit>. No unit
# sets any by default.

# Path reports of the whole top ran out of memory at 13 GB, so the top has
# only the layout estimate and its paths. Time paths per unit instead.
SYN_TOP_PATHS ?= 0

# The reduced top, two engines of two MPUs, is small enough to build flat with its
# path reports, and its flat netlist is the one that the gate-level runs take
SYN_SMALL_PARAMS ?= ENGINES=2 MPUS=2
SYN_SMALL_KEEP ?=
SYN_SMALL_PATHS ?= 1
SYN_SMALL_DIR ?= $(SYN_DIR)/small

# Sources of each unit that can be synthesized alone, after the package and
# common cells
SYN_BASE := rtl/pkg.f rtl/common.f
SYN_SOURCES_pgn_engine := rtl/engine.f
SYN_SOURCES_pgn_gemm := rtl/engine/gemm.f
SYN_SOURCES_pgn_routed := rtl/engine/pgn_func_table_pkg.sv rtl/engine/pgn_func_unit.sv \
  rtl/engine/routed.f
SYN_SOURCES_pgn_mpu := rtl/engine/pgn_func_table_pkg.sv rtl/engine/pgn_func_unit.sv \
  rtl/engine/routed.f
SYN_SOURCES_pgn_gather := $(SYN_SOURCES_pgn_mpu)
SYN_SOURCES_pgn_gemm_tree := rtl/engine/gemm.f
SYN_SOURCES_pgn_scatter := rtl/engine/routed/pgn_routed_pkg.sv \
  rtl/engine/routed/pgn_scatter_loader.sv rtl/engine/routed/pgn_scatter.sv
SYN_SOURCES_pgn_routed_status := rtl/engine/routed/pgn_routed_status.sv
SYN_SOURCES_pgn_scatter_stage := rtl/engine/routed/pgn_scatter_stage.sv
SYN_SOURCES_pgn_routed_output := rtl/engine/routed/pgn_routed_pkg.sv \
  rtl/engine/routed/pgn_routed_output.sv
SYN_SOURCES_pgn_routed_config := rtl/engine/routed/pgn_routed_pkg.sv \
  rtl/engine/routed/pgn_routed_config.sv
SYN_SOURCES_pgn_routed_gvec := rtl/engine/routed/pgn_routed_gvec.sv
SYN_SOURCES_pgn_scalar_table := rtl/engine/routed/pgn_routed_pkg.sv \
  rtl/engine/routed/pgn_scalar_table.sv
SYN_SOURCES_pgn_routed_const := rtl/engine/routed/pgn_routed_pkg.sv \
  rtl/engine/routed/pgn_routed_const.sv
SYN_SOURCES_pgn_edge_proc := rtl/engine/pgn_degree_rom.sv rtl/engine/edge.f
SYN_SOURCES_pgn_engine_seq := rtl/engine/seq.f
SYN_SOURCES_pgn_feature_buf := rtl/engine/seq/pgn_feature_buf_queue.sv rtl/engine/seq/pgn_feature_buf.sv
SYN_SOURCES_pgn_gvec_store := rtl/engine/seq/pgn_gvec_store.sv
SYN_SOURCES_pgn_writeback := rtl/engine/seq/pgn_writeback.sv
SYN_SOURCES_pgn_wtile_mux := rtl/engine/seq/pgn_wtile_mux.sv
SYN_SOURCES_pgn_engine_reset := rtl/engine/pgn_engine_reset.sv
SYN_SOURCES_pgn_enc_cache := rtl/cache.f
SYN_SOURCES_pgn_cmd_proc := rtl/cmd.f
SYN_SOURCES_pgn_mem_engine := rtl/mem.f
SYN_SOURCES_pgn_weight_buf := rtl/wbuf/pgn_weight_buf.sv
SYN_SOURCES_pgn_host_if := rtl/host/pgn_host_if.sv
SYN_SOURCES_pgn_top_reset := rtl/top/pgn_top_reset.sv
SYN_SOURCES_pgn_perf_events := rtl/top/pgn_perf_events.sv

.PHONY: synth synth-unit synth-small

synth: tools-check
	@test -f $(TOP_F) || { echo "synth: no file list $(TOP_F)"; exit 1; }
	@$(call SYN_RUN,$(TOP),$(SYN_SDC),$(SYN_DIR)/$(TOP),$(TOP_F),$(SYN_TOP_KEEP),$(SYN_TOP_PATHS))

synth-unit: tools-check
	@test -n "$(U)" || { echo "synth-unit: set U=MODULE"; exit 1; }
	@test -n "$(SYN_SOURCES_$(U))" || { echo "synth-unit: no sources listed for $(U)"; exit 1; }
	@$(call SYN_RUN,$(U),$(SYN_SDC),$(SYN_DIR)/$(U),$(SYN_BASE) $(SYN_SOURCES_$(U)) $(SYN_PARAMS_$(U)),$(SYN_UNIT_KEEP))

synth-small: tools-check
	@test -f $(TOP_F) || { echo "synth-small: no file list $(TOP_F)"; exit 1; }
	@$(call SYN_RUN,$(TOP),$(SYN_SDC),$(SYN_SMALL_DIR)/$(TOP),$(TOP_F) $(SYN_SMALL_PARAMS),$(SYN_SMALL_KEEP),$(SYN_SMALL_PATHS))

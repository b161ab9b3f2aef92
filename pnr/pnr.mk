# Layout of single blocks under the open flow

PNR_HOME := $(abspath pnr)
PNR_CONFIG := $(PNR_HOME)/config.mk
PNR_SDC ?= $(SYN_SDC)
PNR_DIR ?= $(BUILD)/pnr
# Cores of the flow, every core of the machine unless set
PNR_CORES ?= $(shell nproc)

# Blocks that make pnr lays out, the units smallest first and the engine's
# repeated blocks last
PNR_UNITS ?= pgn_top_reset pgn_engine_reset pgn_routed_status pgn_perf_events \
  pgn_scatter_stage pgn_routed_output pgn_routed_config pgn_routed_gvec pgn_writeback \
  pgn_scalar_table pgn_host_if pgn_wtile_mux pgn_engine_seq pgn_mem_engine pgn_gvec_store \
  pgn_routed_const pgn_feature_buf pgn_scatter pgn_weight_buf pgn_enc_cache pgn_cmd_proc \
  pgn_edge_proc pgn_gemm pgn_gemm_tree pgn_gather pgn_mpu

# Core utilization in percent, lower for blocks whose ports need a longer edge
PNR_UTILIZATION ?= 45
PNR_UTILIZATION_pgn_mem_engine ?= 25
# The routed block's result writer has 4,913 port bits on 2,317 cells, and its pins
# need a core edge of about 75 um.
PNR_UTILIZATION_pgn_routed_output ?= 4
# The weight buffer's core is nearly all macros. At 55% its clock tree is shorter than at
# 45% (728 to 756 ps against 866 to 899 ps at the slow corner), and the router ends sooner.
PNR_UTILIZATION_pgn_weight_buf ?= 55
# The constant block's hold buffers would fill a core at 45%.
PNR_UTILIZATION_pgn_routed_const ?= 30
# The weight tile mux passes the 8,192 bits of a tile response to both of its clients,
# so its 24,648 pins need a core edge of about 170 um, which its cells fill to 4%.
PNR_UTILIZATION_pgn_wtile_mux ?= 2

# Tracks between pins on the pin layers
PNR_PIN_TRACKS ?= 1

# Buffer limit of a second hold repair after the clock tree, in percent of the instances
# The constant block loads 8,192 bits of the weight tile straight from its port into
# registers that the clock tree reaches about 190 ps late, and the flow's repair stopped
# at its limit of 20% with hold missed by 97 ps.
PNR_HOLD_LIMIT_pgn_routed_const ?= 100

# Parameters of a block that is laid out at a reduced size of its own
# The GEMM unit's whole netlist of 482,913 cells would need about twice the memory of
# the MPU's run (8 to 10 GB), so it is laid out with four of its 16 trees.
PNR_PARAMS_pgn_gemm ?= NUM_TREES=4

# Halo of the memory macros in um
# The cache's register files have 210 pins on one edge, which a halo of 2 um let
# macro placement stand 2 um from the back of the next macro.
PNR_MACRO_HALO ?= 2 2
PNR_MACRO_HALO_pgn_enc_cache ?= 6 6

# Copy of the platform that the flow reads, made in the build folder
# The copy draws the M4 obstruction of fakeregfile_128x64 over the whole macro (see
# pnr/platform.py). Set PNR_PLATFORM_COPY=0 to run on the platform as installed.
PNR_PLATFORM_COPY ?= 1
PNR_PLATFORM_DIR ?= $(PNR_DIR)/platform/asap7
PNR_PLATFORM = $(if $(filter 1,$(PNR_PLATFORM_COPY)),PLATFORM_DIR=$(abspath $(PNR_PLATFORM_DIR)))

.PHONY: pnr pnr-units pnr-unit pnr-check pnr-platform eq eq-unit

# Lay out every block and fail on any block that misses or that the guide lists and
# the gate leaves out
pnr: pnr-units
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-unit U=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "pnr: FAIL$$failed"; exit 1; }
	@echo "pnr: PASS $(PNR_UNITS)"

# Compare the gate's blocks with the Results table of the layout guide
pnr-units:
	@python3 pnr/units.py pnr/README.rst pnr $(PNR_UNITS)

# Synthesize the unit with its stages, lay it out from scratch and check the reports
pnr-unit: $(if $(filter 1,$(PNR_PLATFORM_COPY)),pnr-platform)
	@test -n "$(U)" || { echo "pnr-unit: set U=MODULE"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr-unit: no open flow at FLOW_HOME"; exit 1; }
	@rm -rf $(PNR_DIR)/$(U)
	@mkdir -p $(PNR_DIR)/$(U)
	@$(MAKE) synth-unit U=$(U) SYN_STAGES=1 SYN_THREADS=$(PNR_CORES) SYN_DIR=$(PNR_DIR)/$(U)/syn \
	  SYN_PARAMS_$(U)='$(PNR_PARAMS_$(U))'
	@echo "pnr: $(U) (log $(PNR_DIR)/$(U)/flow.log)"
	@MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(U)) DESIGN_NAME=$(U) \
	  PNR_NETLIST=$(abspath $(PNR_DIR)/$(U)/syn/$(U)/$(U).v) PNR_SDC=$(abspath $(or $(PNR_SDC_$(U)),$(PNR_SDC))) \
	  PNR_HOME=$(PNR_HOME) NUM_CORES=$(PNR_CORES) $(PNR_PLATFORM) \
	  CORE_UTILIZATION=$(or $(PNR_UTILIZATION_$(U)),$(PNR_UTILIZATION)) \
	  MACRO_PLACE_HALO="$(or $(PNR_MACRO_HALO_$(U)),$(PNR_MACRO_HALO))" \
	  PNR_PIN_TRACKS=$(or $(PNR_PIN_TRACKS_$(U)),$(PNR_PIN_TRACKS)) \
	  PNR_HOLD_LIMIT=$(PNR_HOLD_LIMIT_$(U)) $(PNR_FLOW_VARS) \
	  > $(PNR_DIR)/$(U)/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(U)/flow.log; echo "pnr: FAIL $(U) (flow stopped)"; exit 1; }
	@$(MAKE) pnr-check U=$(U)

# Make the platform copy again when its script changes
pnr-platform: $(PNR_PLATFORM_DIR)/.copied

$(PNR_PLATFORM_DIR)/.copied: pnr/platform.py
	@test -d "$(FLOW_HOME)/platforms/asap7" || { echo "pnr-platform: no platform under FLOW_HOME"; exit 1; }
	@python3 pnr/platform.py $(FLOW_HOME)/platforms/asap7 $(PNR_PLATFORM_DIR)
	@touch $@

# Read the reports of a finished layout
pnr-check:
	@test -n "$(U)" || { echo "pnr-check: set U=MODULE"; exit 1; }
	@python3 pnr/check.py $(PNR_DIR)/$(U) $(U) --constraints $(or $(PNR_SDC_$(U)),$(PNR_SDC)) \
	  --shared $(SYN_SDC) --guide pnr/README.rst

# Prove each routed netlist equal to its RTL
eq:
	@python3 pnr/units.py pnr/README.rst eq $(PNR_UNITS)
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) eq-unit U=$$unit || failed="$$failed $$unit"; \
	done; \
	test -z "$$failed" || { echo "eq: FAIL$$failed"; exit 1; }
	@echo "eq: PASS $(PNR_UNITS)"

# A block's proof can hold a reset first (EQ_RESET_<block>=NAME=VALUE), and then holds
# only after that reset. No block sets one. EQ_UNRESET_<block>=any lets the registers
# that the reset leaves unset take any value when it ends, and EQ_X_<block>=any lets
# the netlist give any value where the RTL holds x. The layout guide says what each
# of these assumes.
# The cache reads its overflow flags and data RAM past their ends (x in the RTL) from
# states that only a power-up reaches, so its proof has no answer with that x left free.
EQ_X_pgn_enc_cache ?= any
# The same holds for the scatter's three FIFOs of 12 entries, the command processor's
# error-log write queue of 17 entries and one-row RAM, and the GEMM unit's prefetch
# FIFO of 3 entries and one-row RAMs.
EQ_X_pgn_scatter ?= any
EQ_X_pgn_cmd_proc ?= any
EQ_X_pgn_gemm ?= any

eq-unit:
	@test -n "$(U)" || { echo "eq-unit: set U=MODULE"; exit 1; }
	@$(call EQ_RUN,$(U),$(PNR_DIR)/$(U)/results/asap7/$(U)/base/6_final.v,$(PNR_DIR)/$(U)/syn/$(U)/stages,$(PNR_DIR)/$(U)/eq,$(SYN_BASE) $(SYN_SOURCES_$(U)) $(PNR_PARAMS_$(U)),$(EQ_RESET_$(U)),$(EQ_UNRESET_$(U)),$(EQ_X_$(U)))

# Reset of a routed netlist from X in the simulator
GATE_UNIT ?= pgn_host_if
GATE_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gate-reset
gate-reset:
	@netlist=$(PNR_DIR)/$(GATE_UNIT)/results/asap7/$(GATE_UNIT)/base/6_final.v; \
	test -s $$netlist || { echo "gate-reset: FAIL, no routed netlist $$netlist"; exit 1; }; \
	mkdir -p $(BUILD)/gate; \
	printf '%s\n' $(GATE_MODELS) $$netlist dv/gate/tb_gate_reset_$(GATE_UNIT:pgn_%=%).sv \
	  > $(BUILD)/gate/reset_$(GATE_UNIT).f; \
	$(call SIM_GATE_RUN,$(BUILD)/gate/reset_$(GATE_UNIT).f,tb_gate_reset_$(GATE_UNIT:pgn_%=%),$(SEED)) \
	  | tee $(BUILD)/gate/reset_$(GATE_UNIT).log; \
	grep -q '^gate-reset: PASS' $(BUILD)/gate/reset_$(GATE_UNIT).log

# Gate-level runs of the reduced top's synthesized netlist (make synth-small). The
# netlist's top is renamed, so that dv/gate/pgn_top.sv can stand in for pgn_top under
# the testbenches and take its parameters.
GATE_SMALL_NETLIST ?= $(SYN_SMALL_DIR)/$(TOP)/$(TOP).v
GATE_SMALL_DIR ?= $(BUILD)/gate/small
GATE_SMALL_CASE ?= gcn_single
GATE_SMALL_TIMEOUT ?= 14400
GATE_SMALL_PROGRESS ?= 500
GATE_SMALL_FILES = $(GATE_MODELS) rtl/pkg.f rtl/macro_models.f $(GATE_SMALL_DIR)/pgn_top_netlist.v \
  dv/gate/pgn_top.sv

.PHONY: gate-reset-small gate-run-small

$(GATE_SMALL_DIR)/pgn_top_netlist.v: $(GATE_SMALL_NETLIST)
	@mkdir -p $(@D)
	@sed 's/^module $(TOP) *(/module pgn_top_netlist (/' $< > $@.tmp
	@grep -q '^module pgn_top_netlist (' $@.tmp || { echo "gate: no module $(TOP) in $<"; exit 1; }
	@mv $@.tmp $@

$(GATE_SMALL_NETLIST):
	@echo "gate: no netlist $@, run make synth-small first"; exit 1

# Reset from X with every input known
gate-reset-small: $(GATE_SMALL_DIR)/pgn_top_netlist.v
	@printf '%s\n' $(GATE_SMALL_FILES) dv/gate/tb_gate_reset_top.sv | sed 's/^\(.*\.f\)$$/-f \1/' \
	  > $(GATE_SMALL_DIR)/reset.f
	@echo "gate-reset-small: log $(GATE_SMALL_DIR)/reset.log"
	@status=0; timeout $(GATE_SMALL_TIMEOUT) \
	  $(call SIM_GATE_RUN,$(GATE_SMALL_DIR)/reset.f,tb_gate_reset_top,$(SEED)) \
	  > $(GATE_SMALL_DIR)/reset.log 2>&1 || status=$$?; \
	  [[ $$status != 124 ]] || echo "gate-reset-small: stopped after $(GATE_SMALL_TIMEOUT) s"
	@grep '^gate-reset-small' $(GATE_SMALL_DIR)/reset.log || tail -20 $(GATE_SMALL_DIR)/reset.log
	@grep -q '^gate-reset-small: PASS' $(GATE_SMALL_DIR)/reset.log

# A short GCN case under tb_top, checked against the model as at RTL
gate-run-small: $(GATE_SMALL_DIR)/pgn_top_netlist.v
	@printf '%s\n' $(GATE_SMALL_FILES) +incdir+dv/top dv/top/tb_top_pkg.sv dv/top/tb_axi_memory.sv \
	  dv/top/tb_protocol_checker.sv dv/cover/tb_cover_ports.sv dv/top/tb_top.sv \
	  | sed 's/^\(.*\.f\)$$/-f \1/' > $(GATE_SMALL_DIR)/run.f
	@echo "gate-run-small: $(GATE_SMALL_CASE), log $(GATE_SMALL_DIR)/run.log"
	@status=0; timeout $(GATE_SMALL_TIMEOUT) $(call SIM_GATE_RUN,$(GATE_SMALL_DIR)/run.f,tb_top,$(SEED),\
	  $(call SIM_PARAMS,$(SYN_SMALL_PARAMS)) +case=$(GATE_SMALL_CASE) +seed=$(SEED) \
	  +gate_progress=$(GATE_SMALL_PROGRESS) +workdir=$(GATE_SMALL_DIR)/$(GATE_SMALL_CASE)) \
	  > $(GATE_SMALL_DIR)/run.log 2>&1 || status=$$?; \
	  [[ $$status != 124 ]] || echo "gate-run-small: stopped after $(GATE_SMALL_TIMEOUT) s"
	@tail -5 $(GATE_SMALL_DIR)/run.log
	@grep -q '^RESULT: PASS' $(GATE_SMALL_DIR)/run.log \
	  && echo "gate-run-small: PASS $(GATE_SMALL_CASE)" \
	  || { echo "gate-run-small: FAIL $(GATE_SMALL_CASE)"; exit 1; }

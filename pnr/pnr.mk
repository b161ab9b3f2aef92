# Layout of single blocks under the open flow

PNR_HOME := $(abspath pnr)
PNR_CONFIG := $(PNR_HOME)/config.mk
PNR_SDC ?= $(SYN_SDC)
PNR_DIR ?= $(BUILD)/pnr
PNR_CORES ?= 2

# Blocks that make pnr lays out, the units smallest first and the engine's
# repeated blocks last
PNR_UNITS ?= pgn_host_if pgn_engine_seq pgn_mem_engine pgn_feature_buf pgn_scatter \
  pgn_enc_cache pgn_cmd_proc pgn_gemm_tree pgn_gather pgn_mpu

# Core utilization in percent, lower for blocks whose ports need a longer edge
PNR_UTILIZATION ?= 45
PNR_UTILIZATION_pgn_mem_engine ?= 25

.PHONY: pnr pnr-unit pnr-check eq eq-unit

pnr:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr-unit U=$$unit || exit 1; \
	done
	@echo "pnr: PASS $(PNR_UNITS)"

# Synthesize the unit with its stages, lay it out from scratch and check the reports
pnr-unit:
	@test -n "$(U)" || { echo "pnr-unit: set U=MODULE"; exit 1; }
	@test -d "$(FLOW_HOME)" || { echo "pnr-unit: no open flow at FLOW_HOME"; exit 1; }
	@rm -rf $(PNR_DIR)/$(U)
	@mkdir -p $(PNR_DIR)/$(U)
	@$(MAKE) synth-unit U=$(U) SYN_STAGES=1 SYN_THREADS=$(PNR_CORES) SYN_DIR=$(PNR_DIR)/$(U)/syn
	@echo "pnr: $(U) (log $(PNR_DIR)/$(U)/flow.log)"
	@MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) \
	  WORK_HOME=$(abspath $(PNR_DIR)/$(U)) DESIGN_NAME=$(U) \
	  PNR_NETLIST=$(abspath $(PNR_DIR)/$(U)/syn/$(U)/$(U).v) PNR_SDC=$(abspath $(PNR_SDC)) \
	  PNR_HOME=$(PNR_HOME) NUM_CORES=$(PNR_CORES) \
	  CORE_UTILIZATION=$(or $(PNR_UTILIZATION_$(U)),$(PNR_UTILIZATION)) $(PNR_FLOW_VARS) \
	  > $(PNR_DIR)/$(U)/flow.log 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(U)/flow.log; echo "pnr: FAIL $(U) (flow stopped)"; exit 1; }
	@$(MAKE) pnr-check U=$(U)

# Read the reports of a finished layout
pnr-check:
	@test -n "$(U)" || { echo "pnr-check: set U=MODULE"; exit 1; }
	@python3 pnr/check.py $(PNR_DIR)/$(U) $(U)

# Prove each routed netlist equal to its RTL
eq:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) eq-unit U=$$unit || exit 1; \
	done
	@echo "eq: PASS $(PNR_UNITS)"

eq-unit:
	@test -n "$(U)" || { echo "eq-unit: set U=MODULE"; exit 1; }
	@$(call EQ_RUN,$(U),$(PNR_DIR)/$(U)/results/asap7/$(U)/base/6_final.v,$(PNR_DIR)/$(U)/syn/$(U)/stages,$(PNR_DIR)/$(U)/eq,$(SYN_BASE) $(SYN_SOURCES_$(U)))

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

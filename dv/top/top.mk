# Top-level tests
#
# Every case runs on tb_top. The case generator writes its memory image and expected
# results when the test starts, so a case is named by +case.
TOP_CASES := \
  gcn_single \
  gcn_window \
  gcn_empty \
  gcn_star \
  gcn_full \
  gcn_widths \
  gcn_order \
  gcn_tables \
  gcn_graph_errors \
  gcn_job_errors \
  gcn_watchdog \
  gcn_malformed \
  mpu_ops \
  mpu_operands \
  gcn_cache_groups \
  gcn_desc_bus \
  gcn_edge_saturate \
  gcn_wave_queue \
  gcn_random1 \
  gcn_random2 \
  irq_coal_count \
  irq_coal_timer \
  irq_coal_both \
  irq_coal_mask \
  irq_coal_service \
  gat_molecules \
  gat_hub \
  gat_large_logits \
  pna_molecules \
  pna_empty \
  pna_hub \
  pna_star_layer \
  mixed_models \
  wdog_write_response \
  wdog_late_fill \
  wdog_lost_fill \
  gin_pairs \
  gin_vn_sum \
  gin_vn_mean \
  gin_tables \
  gin_fused_bn

# Fault cases: checks, bus errors, the malformed run and the watchdog
TOP_CASES += \
  fault_graph_checks \
  fault_job_checks \
  fault_bus_load \
  fault_bus_write \
  fault_bus_fill \
  fault_bus_desc \
  fault_bus_weight \
  fault_weight_before_dispatch \
  fault_weight_after_dispatch \
  fault_bus_job \
  fault_malformed \
  fault_wdog_load \
  fault_wdog_compute \
  fault_wdog_compute_pair \
  fault_wdog_writeback

# Layer-image failures that meet a loading wave, an engine's fault record or a failed
# descriptor read
TOP_CASES += \
  fault_weight_loading \
  fault_weight_record_meet \
  fault_weight_desc_meet

# Accumulating and in-place passes, the early starts of the in-place GIN program, the
# message ops and aggregator and scalar pairs that no model program uses, and table ops
# on lane-uniform operands beside 16-lane ones
TOP_CASES += \
  program_random \
  program_cover \
  program_uniform \
  gin_early_start \
  gin_empty_pair

# Expiries in mid-pass and late fills after an expiry
TOP_CASES += \
  wdog_compute_mid_chunk \
  wdog_late_fill_same_slot \
  wdog_flush_contention \
  wdog_in_place

# The barrier lead, slot fetches that end with their wave, and a fill that never returns
TOP_CASES += \
  lead_zero \
  lead_slot_wait \
  lead_identical_gin \
  lead_identical_gat \
  lead_mid_job \
  lead_faults \
  wave_end_fetch \
  mshr_held_fill

# One-cycle resets at power-up, after jobs and in mid-traffic
RESET_CASES := reset_power_silent reset_after_jobs reset_mid_traffic
TOP_CASES += $(RESET_CASES)

# Bus-error details, the layer image's read rate at two bases, and fills that never return
TOP_CASES += \
  fault_fill_detail \
  fault_write_detail \
  weight_rate_unaligned \
  weight_rate_aligned \
  lost_fills

# The malformed run models and simulates 600 graphs
TB_TIMEOUT_fault_malformed ?= 3600

# The malformed GCN run simulates about 220,000 cycles, which a loaded machine takes
# more than the default limit to run
TB_TIMEOUT_gcn_malformed ?= 2400


TOP_TESTS += top_regs $(TOP_CASES)

# Every case at the shipped size, longest first, so that the runs that finish last are
# short. The order follows the Verilator run times of the last whole make test that ran
# every case on the shipped model.
TOP_LONGEST := \
  fault_malformed \
  lead_identical_gin \
  gcn_malformed \
  lead_mid_job \
  wdog_in_place \
  lead_identical_gat \
  gat_hub \
  mshr_held_fill \
  fault_wdog_compute_pair \
  gin_vn_sum \
  gcn_random2 \
  gin_vn_mean \
  wdog_late_fill_same_slot \
  lead_faults \
  gcn_random1 \
  wdog_flush_contention \
  wdog_compute_mid_chunk \
  lead_slot_wait \
  gcn_cache_groups \
  fault_wdog_compute \
  wdog_write_response \
  fault_wdog_writeback \
  mixed_models \
  gin_pairs \
  fault_bus_write \
  fault_bus_desc \
  gin_tables \
  gcn_window \
  top_regs \
  gcn_full \
  fault_bus_job \
  gin_fused_bn \
  program_random \
  gcn_job_errors \
  gin_empty_pair \
  fault_bus_weight \
  gat_molecules \
  gat_large_logits \
  fault_job_checks \
  irq_coal_service \
  gcn_star \
  wdog_lost_fill \
  pna_empty \
  wdog_late_fill \
  gcn_empty \
  fault_bus_fill \
  gcn_graph_errors \
  fault_wdog_load \
  gin_early_start \
  fault_graph_checks \
  pna_hub \
  pna_molecules \
  lead_zero \
  gcn_watchdog \
  gcn_wave_queue \
  gcn_order \
  gcn_widths \
  fault_bus_load \
  mpu_ops \
  pna_star_layer \
  fault_weight_after_dispatch \
  gcn_tables \
  mpu_operands \
  wave_end_fetch \
  gcn_edge_saturate \
  gcn_desc_bus \
  irq_coal_both \
  gcn_single \
  irq_coal_timer \
  irq_coal_count \
  program_cover \
  fault_weight_before_dispatch \
  irq_coal_mask

# A Verilator run of the whole top takes several times as long as a run in the
# simulator, so every top-level case has one limit of its own there, which replaces the
# simulator's TB_TIMEOUT_<test>
TOP_VL_TIMEOUT ?= 5400

# The watchdog cases wait out an expiry and run two jobs, about 60,000 cycles each
TB_TIMEOUT_wdog_write_response ?= 1800
TB_TIMEOUT_wdog_late_fill ?= 1800
TB_TIMEOUT_wdog_lost_fill ?= 1800
TB_TIMEOUT_wdog_compute_mid_chunk ?= 1800
TB_TIMEOUT_wdog_late_fill_same_slot ?= 1800
TB_TIMEOUT_wdog_flush_contention ?= 1800
TB_TIMEOUT_wdog_in_place ?= 3600

# The lead cases run GIN and GAT jobs three or four times, and the others wait out an
# expiry of about 90,000 cycles or load about 1,200 image tiles. On a machine loaded
# several times over the simulator took 1,616 s for wave_end_fetch, and lead_slot_wait
# did not finish in 1,800 s.
TB_TIMEOUT_lead_zero ?= 1800
TB_TIMEOUT_lead_identical_gin ?= 3600
TB_TIMEOUT_lead_identical_gat ?= 3600
TB_TIMEOUT_lead_mid_job ?= 3600
TB_TIMEOUT_lead_slot_wait ?= 3600
TB_TIMEOUT_lead_faults ?= 3600
TB_TIMEOUT_wave_end_fetch ?= 3600
TB_TIMEOUT_mshr_held_fill ?= 3600

# Size of pgn_top under tb_top in every top-level case, the shipped one unless you give
# TOP_ENGINES (2 to 8) and TOP_MPUS (2, 4 or 8). Another size is passed to both simulators
# as parameters of tb_top, builds its Verilator model in a folder of its own, and has the
# testbench write its case files apart.
TOP_ENGINES ?= 8
TOP_MPUS ?= 8
top_shipped = $(filter 8x8,$(1)x$(2))
top_params = $(if $(call top_shipped,$(1),$(2)),,ENGINES=$(1) MPUS=$(2))
top_vl_dir = $(BUILD)/vl/tb_top$(if $(call top_shipped,$(1),$(2)),,_$(1)x$(2))

#   $(call top_case,test,case,engines,MPUs), the size TOP_ENGINES and TOP_MPUS if not given
define top_case
TB_F_$(1) := dv/top/tb.f
TB_TOP_$(1) := tb_top
TB_ARGS_$(1) := +case=$(2)
TB_SIM_ARGS_$(1) := $(call SIM_PARAMS,$(call top_params,$(or $(3),$(TOP_ENGINES)),$(or $(4),$(TOP_MPUS))))
TB_VL_DIR_$(1) := $(call top_vl_dir,$(or $(3),$(TOP_ENGINES)),$(or $(4),$(TOP_MPUS)))
TB_VL_ARGS_$(1) := --hierarchical dv/top/tb_top.vlt $(call VL_PARAMS,$(call top_params,$(or $(3),$(TOP_ENGINES)),$(or $(4),$(TOP_MPUS))))
TB_VL_TIMEOUT_$(1) = $$(TOP_VL_TIMEOUT)
TB_VL_COVERAGE_$(1) = $(if $(call top_shipped,$(or $(3),$(TOP_ENGINES)),$(or $(4),$(TOP_MPUS))),$$(TOP_SHIPPED_VL_COVERAGE),$$(VL_COVERAGE))
endef

$(foreach case,$(TOP_CASES),$(eval $(call top_case,$(case),$(case))))
$(eval $(call top_case,top_regs,regs))

# Model checks
PY_TESTS += gcn_float gin_float gat_pna_float model_check
PY_SCRIPT_gcn_float := dv/model/test_gcn_float.py
PY_SCRIPT_gin_float := dv/model/test_gin_float.py
PY_SCRIPT_gat_pna_float := dv/model/test_gat_pna_float.py
PY_SCRIPT_model_check := dv/model/test_model.py

# Five GAT layers and the 30 passes of PNA run several times as long as a GCN case, so
# their cases get a longer limit on a loaded machine
GAT_PNA_CASES := gat_molecules gat_hub gat_large_logits pna_molecules pna_empty pna_hub \
  pna_star_layer mixed_models
$(foreach case,$(GAT_PNA_CASES),$(eval TB_TIMEOUT_$(case) ?= 2400))

# A short case again in Verilator, from another random start state than make test's seed
# gives, in a work folder of its own
START_STATE_SEED := 7
$(eval $(call top_case,gcn_single_start,gcn_single))
TB_ARGS_gcn_single_start += +workdir=build/top/vl/gcn_single_start
run/vl/gcn_single_start: VL_START = $(START_STATE_SEED)

# Sizes in make test
#
# make test runs most top-level cases on the reduced top (two engines of two MPUs), which
# ran the cases about ten times as fast as the shipped top. The case generator refuses its
# shipped-size cases at any other size, because their checks of timing hold only at the
# shipped size, so make test runs them on the shipped model. Beside them it runs a GCN,
# GAT and PNA job (mixed_models), a failed table fill (fault_bus_fill) and
# gcn_single_start there, so that the shipped top also sees every kind of job and a
# memory error. Coverage comes from the reduced model alone. The shipped model is built
# without it, which shortens its build and its runs by about a quarter, so the lines that
# only the shipped-size cases reach count as missed in make coverage. Give
# TOP_SHIPPED_VL_COVERAGE='$(VL_COVERAGE)' to measure them too.
TOP_SHIPPED_VL_COVERAGE ?=
TOP_SHIPPED_SIZE_CASES := $(shell sed -n '/^SHIPPED_SIZE_CASES = {/,/^}/s/^ *"\([a-z0-9_]*\)",*$$/\1/p' \
  dv/model/gen_case.py)
ifeq ($(strip $(TOP_SHIPPED_SIZE_CASES)),)
$(error no SHIPPED_SIZE_CASES read from dv/model/gen_case.py)
endif
TOP_SHIPPED_CHOSEN ?= mixed_models fault_bus_fill

# Each case that make test runs on the reduced model is small_<case>, made in the Makefile
# once every top-level case is known. The shipped model is built as gcn_single and the
# reduced one as small_gcn_single.
TOP_BUILD := gcn_single
TOP_SMALL_BUILD := small_gcn_single
$(eval $(call top_case,small_gcn_single,gcn_single,2,2))

# The reduced model builds beside the shipped one in make test, whose compile takes about
# 10 GB, so it is compiled with few jobs (its largest compile took 0.8 GB). The shipped
# model takes the other cores.
TOP_SMALL_BUILD_JOBS ?= 2
vl-build/$(TOP_SMALL_BUILD): VL_BUILD_JOBS = $(TOP_SMALL_BUILD_JOBS)

# The cases that make test runs on the reduced model, longest first there. The order
# follows the CPU seconds that Verilator reported for each case on the reduced model
# at seed 1.
TOP_SMALL_LONGEST := \
  lead_identical_gat \
  gat_hub \
  fault_malformed \
  lead_identical_gin \
  gcn_malformed \
  gat_molecules \
  gin_vn_sum \
  gcn_random2 \
  gin_vn_mean \
  gcn_random1 \
  fault_wdog_compute_pair \
  lead_slot_wait \
  lead_faults \
  gin_tables \
  wdog_write_response \
  gin_pairs \
  gcn_cache_groups \
  gin_fused_bn \
  pna_molecules \
  fault_wdog_writeback \
  fault_bus_desc \
  fault_wdog_load \
  fault_bus_write \
  fault_wdog_compute \
  gcn_watchdog \
  gat_large_logits \
  gcn_full \
  pna_empty \
  wdog_lost_fill \
  wdog_late_fill \
  gcn_window \
  program_uniform \
  gcn_graph_errors \
  program_random \
  gcn_wave_queue \
  gcn_star \
  fault_graph_checks \
  lead_zero \
  pna_hub \
  fault_bus_job \
  top_regs \
  gin_early_start \
  gcn_job_errors \
  fault_bus_load \
  fault_bus_weight \
  gin_empty_pair \
  gcn_empty \
  gcn_order \
  fault_job_checks \
  irq_coal_service \
  mpu_ops \
  gcn_widths \
  pna_star_layer \
  wave_end_fetch \
  gcn_tables \
  gcn_desc_bus \
  fault_weight_after_dispatch \
  gcn_edge_saturate \
  mpu_operands \
  gcn_single \
  irq_coal_both \
  fault_weight_before_dispatch \
  irq_coal_timer \
  irq_coal_count \
  irq_coal_mask

# One clean job at the shipped size in the simulator and at two engines of two MPUs in
# Verilator, each against the model, and then the bytes that the two runs wrote (outputs,
# status records and the completion entry) compared with each other
$(eval $(call top_case,size_shipped_gcn_window,gcn_window,8,8))
$(eval $(call top_case,size_small_gcn_window,gcn_window,2,2))
TB_ARGS_size_shipped_gcn_window += +workdir=$(BUILD)/top/size_shipped/gcn_window
TB_ARGS_size_small_gcn_window += +workdir=$(BUILD)/top/size_small/gcn_window
run/vl/size_small_gcn_window: vl-build/$(TOP_SMALL_BUILD)
PY_TESTS += size_compare
PY_SCRIPT_size_compare := dv/scripts/compare_sizes.py \
  --runs $(BUILD)/sim/size_shipped_gcn_window $(BUILD)/vl/size_small_gcn_window \
  --writes $(BUILD)/top/size_shipped/gcn_window/writes.txt \
  $(BUILD)/top/size_small/gcn_window/writes.txt
run/py/size_compare: run/sim/size_shipped_gcn_window run/vl/size_small_gcn_window

# Reset cases from several random start states
#
# Each <case>_start<n> runs a reset case from start state n (VL_START or SIM_START) in a
# work folder of its own, and small_<case>_start<n> does the same on the reduced top.
# make test runs every start of RESET_TEST_STARTS on the reduced top for each reset case
# of RESET_TEST_CASES, beside the plain runs of every reset case from the test's seed.
# make test-reset runs each reset case from every start of RESET_STARTS at both sizes in
# Verilator, and make test-reset-sim does the same in the simulator, where the shipped
# size is a heavy run.
RESET_STARTS ?= 1 2 3 4 5 6 7
RESET_TEST_CASES ?= reset_power_silent
RESET_TEST_STARTS ?= 2 3 4 5 6 7
reset_runs = $(foreach c,$(1),$(foreach n,$(2),$(c)_start$(n)))
RESET_RUNS := $(call reset_runs,$(RESET_CASES),$(RESET_STARTS))

#   $(call reset_start,case,start)
define reset_start
$(call top_case,$(1)_start$(2),$(1))
TB_ARGS_$(1)_start$(2) += +tag=_start$(2)
$(call top_case,small_$(1)_start$(2),$(1),2,2)
TB_ARGS_small_$(1)_start$(2) += +tag=_start$(2)
run/vl/$(1)_start$(2) run/vl/small_$(1)_start$(2): VL_START = $(2)
run/sim/$(1)_start$(2) run/sim/small_$(1)_start$(2): SIM_START = $(2)
endef
$(foreach c,$(RESET_CASES),$(foreach n,$(sort $(RESET_STARTS) $(RESET_TEST_STARTS)),\
  $(eval $(call reset_start,$(c),$(n)))))
TOP_CASES += $(call reset_runs,$(RESET_TEST_CASES),$(RESET_TEST_STARTS))
$(addprefix run/vl/small_,$(RESET_RUNS)): vl-build/$(TOP_SMALL_BUILD)
$(addprefix run/vl/,$(RESET_RUNS)): vl-build/$(TOP_BUILD)

.PHONY: test-reset test-reset-sim
test-reset: tools-check
	@echo "test-reset: $(words $(RESET_RUNS)) start states at each of two sizes, $(JOBS) jobs"
	@rm -f $(addprefix $(BUILD)/vl/,$(addsuffix /result,$(RESET_RUNS) $(RESET_RUNS:%=small_%)))
	@$(MAKE) -k -j$(JOBS) $(addprefix run/vl/,$(RESET_RUNS:%=small_%) $(RESET_RUNS)) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) \
	  $(addprefix vl/,$(RESET_RUNS:%=small_%) $(RESET_RUNS))

test-reset-sim: tools-check
	@echo "test-reset-sim: $(words $(RESET_RUNS)) start states at each of two sizes, $(JOBS) jobs"
	@rm -f $(addprefix $(BUILD)/sim/,$(addsuffix /result,$(RESET_RUNS) $(RESET_RUNS:%=small_%)))
	@$(MAKE) -k -j$(JOBS) $(addprefix run/sim/,$(RESET_RUNS:%=small_%) $(RESET_RUNS)) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) \
	  $(addprefix sim/,$(RESET_RUNS:%=small_%) $(RESET_RUNS))

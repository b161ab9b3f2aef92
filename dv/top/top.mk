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

# Accumulating and in-place passes, the early starts of the in-place GIN program, and the
# message ops and aggregator and scalar pairs that no model program uses
TOP_CASES += \
  program_random \
  program_cover \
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

# The malformed run models and simulates 600 graphs
TB_TIMEOUT_fault_malformed ?= 3600

# The malformed GCN run simulates about 220,000 cycles, which a loaded machine takes
# more than the default limit to run
TB_TIMEOUT_gcn_malformed ?= 2400


TOP_TESTS += top_regs $(TOP_CASES)

# Every case in the order in which make test starts it, longest first, so that the runs
# that finish last are short. The order follows the clock cycles that each case ran in
# the simulator at seed 1, which differ from Verilator's only by the memory model's
# latencies.
TOP_LONGEST := \
  fault_malformed \
  lead_identical_gin \
  gcn_malformed \
  lead_mid_job \
  lead_identical_gat \
  mshr_held_fill \
  gat_hub \
  wdog_in_place \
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
  wave_end_fetch \
  fault_wdog_writeback \
  gcn_cache_groups \
  fault_wdog_compute \
  wdog_write_response \
  mixed_models \
  gin_pairs \
  fault_bus_write \
  gin_tables \
  fault_bus_desc \
  gcn_full \
  top_regs \
  program_random \
  fault_bus_weight \
  gin_fused_bn \
  gat_molecules \
  gcn_star \
  wdog_lost_fill \
  wdog_late_fill \
  fault_wdog_load \
  gcn_watchdog \
  pna_molecules \
  fault_bus_fill \
  gin_early_start \
  gcn_graph_errors \
  pna_hub \
  fault_graph_checks \
  pna_empty \
  lead_zero \
  gcn_wave_queue \
  gcn_job_errors \
  gcn_window \
  fault_bus_job \
  gin_empty_pair \
  gat_large_logits \
  fault_job_checks \
  irq_coal_service \
  gcn_empty \
  fault_bus_load \
  gcn_widths \
  mpu_ops \
  gcn_order \
  pna_star_layer \
  fault_weight_after_dispatch \
  gcn_tables \
  mpu_operands \
  gcn_edge_saturate \
  gcn_desc_bus \
  irq_coal_both \
  irq_coal_timer \
  gcn_single \
  irq_coal_count \
  program_cover \
  fault_weight_before_dispatch \
  irq_coal_mask

# make test runs every top-level case in Verilator, and make test-top-sim runs them in
# the simulator
TOP_VL_TESTS = $(TOP_TESTS)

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
TOP_VL_TESTS += gcn_single_start
run/vl/gcn_single_start: VL_START = $(START_STATE_SEED)

# The reduced top, two engines of two MPUs, in Verilator: a GCN job, a GAT job and the
# malformed run, each against the model, on a model of its own that make test builds
# beside the shipped one
TOP_SMALL_VL_TESTS := small_gcn_single small_gat_large_logits small_fault_malformed
$(eval $(call top_case,small_gcn_single,gcn_single,2,2))
$(eval $(call top_case,small_gat_large_logits,gat_large_logits,2,2))
$(eval $(call top_case,small_fault_malformed,fault_malformed,2,2))
$(addprefix run/vl/,$(TOP_SMALL_VL_TESTS)): vl-build/$(firstword $(TOP_SMALL_VL_TESTS))

# The reduced model builds beside the shipped one in make test, whose compile takes about
# 10 GB, so it is compiled with few jobs (its largest compile took 0.8 GB)
TOP_SMALL_BUILD_JOBS ?= 2
vl-build/$(firstword $(TOP_SMALL_VL_TESTS)): VL_BUILD_JOBS = $(TOP_SMALL_BUILD_JOBS)

# One clean job at the shipped size in the simulator and at two engines of two MPUs in
# Verilator, each against the model, and then the bytes that the two runs wrote (outputs,
# status records and the completion entry) compared with each other
$(eval $(call top_case,size_shipped_gcn_window,gcn_window,8,8))
$(eval $(call top_case,size_small_gcn_window,gcn_window,2,2))
TB_ARGS_size_shipped_gcn_window += +workdir=$(BUILD)/top/size_shipped/gcn_window
TB_ARGS_size_small_gcn_window += +workdir=$(BUILD)/top/size_small/gcn_window
run/vl/size_small_gcn_window: vl-build/$(firstword $(TOP_SMALL_VL_TESTS))
PY_TESTS += size_compare
PY_SCRIPT_size_compare := dv/scripts/compare_sizes.py \
  --runs $(BUILD)/sim/size_shipped_gcn_window $(BUILD)/vl/size_small_gcn_window \
  --writes $(BUILD)/top/size_shipped/gcn_window/writes.txt \
  $(BUILD)/top/size_small/gcn_window/writes.txt
run/py/size_compare: run/sim/size_shipped_gcn_window run/vl/size_small_gcn_window

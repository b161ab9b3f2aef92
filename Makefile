# Perugia-GNN build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-print-directory

include tools/tools.mk

BUILD := build
JOBS ?= $(shell nproc)
SEED ?= 1
TB_TIMEOUT ?= 900

# Design top for elaboration
TOP ?= pgn_top
TOP_F ?= rtl/$(TOP).f

# Tests. A testbench folder may hold a tb.mk with its TB_* settings (below),
# and dv/top/*.mk may add names to TOP_TESTS.
UNIT_TESTS := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))
TOP_TESTS ?=
-include $(wildcard dv/unit/*/tb.mk dv/top/*.mk)
TESTS := $(UNIT_TESTS) $(TOP_TESTS)
SIMS := sim vl
KNOWN_FAILING := dv/known_failing.txt

# Common cells and the shapes that lint and elab cover.
# An entry is a module name, optionally followed by +NAME=VALUE overrides.
COMMON_SHAPES := \
  pgn_ram_sp \
  pgn_ram_sp+WORDS=256+WIDTH=256 \
  pgn_ram_sp+WORDS=1024+WIDTH=512 \
  pgn_ram_sp+WORDS=1280+WIDTH=512+OUTPUT_REG=1 \
  pgn_ram_sp+WORDS=256+WIDTH=512 \
  pgn_ram_sp+WORDS=64+WIDTH=512 \
  pgn_ram_sp+WORDS=2048+WIDTH=32 \
  pgn_ram_sp+WORDS=256+WIDTH=100 \
  pgn_ram_1r1w \
  pgn_ram_1r1w+WORDS=128+WIDTH=128+OUTPUT_REG=1 \
  pgn_ram_1r1w+WORDS=256+WIDTH=64 \
  pgn_ram_1r1w+WORDS=32+WIDTH=184 \
  pgn_fifo \
  pgn_fifo+DEPTH=1+WIDTH=8 \
  pgn_fifo+DEPTH=3+PASS_THROUGH=1 \
  pgn_fifo+WIDTH=512+DEPTH=256 \
  pgn_fifo+WIDTH=32+DEPTH=40+PASS_THROUGH=1 \
  pgn_skid \
  pgn_rr_arb \
  pgn_rr_arb+N=1 \
  pgn_rr_arb+N=16 \
  pgn_credit \
  pgn_credit+CREDITS=1 \
  pgn_reset_sync \
  pgn_reset_sync+OUTPUTS=4 \
  pgn_reset_stage

# Shipped builds, each a file list with its own top modules. Other lists under
# rtl/ are fragments that only these include.
LINT_LISTS ?= rtl/common.f $(wildcard $(TOP_F))
LINT_TOPS_common := $(COMMON_SHAPES)
LINT_EXTRA_common := rtl/common_sva.f rtl/macro_models.f
LINT_EXTRA_$(TOP) ?= rtl/macro_models.f rtl/common_sva.f

# The top at its shipped size and at the smallest it takes, two engines of two MPUs
TOP_SHAPES ?= $(TOP) $(TOP)+ENGINES=2+MPUS=2
LINT_TOPS_$(TOP) ?= $(TOP_SHAPES)
lint_tops = $(or $(LINT_TOPS_$(1)),$(1))
lint_extra = $(LINT_EXTRA_$(1))

# Elaborate the top once it exists, else each common cell
ELAB_LIST := $(if $(wildcard $(TOP_F)),$(TOP_F),rtl/common.f)
ELAB_TOPS := $(if $(wildcard $(TOP_F)),$(TOP_SHAPES),$(COMMON_SHAPES))

# RAM shapes that must stop elaboration
ELAB_REFUSED := \
  pgn_ram_sp+WORDS=8+WIDTH=4096 \
  pgn_ram_sp+WORDS=8192+WIDTH=256 \
  pgn_ram_1r1w+WORDS=4096+WIDTH=512

# Shape entry helpers
shape_top = $(word 1,$(subst +, ,$(1)))
shape_params = $(wordlist 2,99,$(subst +, ,$(1)))

# Testbench settings, each overridable per test name
tb_f = $(or $(TB_F_$(1)),$(if $(wildcard dv/unit/$(1)/tb.f),dv/unit/$(1)/tb.f,dv/top/$(1)/tb.f))
tb_top = $(or $(TB_TOP_$(1)),tb_$(1))
tb_dut = $(or $(TB_DUT_$(1)),$(call tb_top,$(1)).dut)
tb_seed = $(or $(TB_SEED_$(1)),$(SEED))
tb_args = +seed=$(call tb_seed,$(1)) $(TB_ARGS_$(1))
tb_timeout = $(or $(TB_TIMEOUT_$(1)),$(TB_TIMEOUT))
tb_vl_timeout = $(or $(TB_VL_TIMEOUT_$(1)),$(TB_TIMEOUT_$(1)),$(TB_TIMEOUT))
tb_vl_coverage = $(if $(filter undefined,$(origin TB_VL_COVERAGE_$(1))),$(VL_COVERAGE),$(TB_VL_COVERAGE_$(1)))

.PHONY: help lint elab test test-top-vl test-top-sim test-unit coverage formal tools-check clean

help:
	@echo "make lint        Verilator and slang lint of every shipped file list"
	@echo "make elab        synthesis chip-rule lint ($(TOP), or each common cell)"
	@echo "make test        unit testbenches in both simulators, top-level tests in Verilator"
	@echo "                 (most at two engines of two MPUs), and the Python tests"
	@echo "make test-top-vl top-level tests in Verilator only, every one at the shipped size"
	@echo "make test-top-sim top-level tests in the simulator (not in make test)"
	@echo "make perf-gin    the GIN batch of the performance targets in the simulator (not in make test)"
	@echo "make test-unit T=NAME   one testbench in both simulators"
	@echo "make coverage    line and branch coverage and cover points of the last make test's"
	@echo "                 Verilator runs, unit and top-level"
	@echo "make formal      formal proofs of dv/formal"
	@echo "make mutants     deliberate one-line faults against their unit tests"
	@echo "make synth       synthesis of the whole top; make synth-unit U=MODULE for one unit"
	@echo "make pnr         layout of each listed block; make pnr-unit U=MODULE for one block"
	@echo "make eq          equivalence of each routed netlist; make eq-unit U=MODULE for one"
	@echo "make gate-reset  reset of a routed netlist from unknown values in the simulator"
	@echo "tests: $(TESTS) $(PY_TESTS)"

tools-check:
	@for tool in $(SIM) $(VL) $(SLANG) $(SYN_TOOL); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Lint
lint: tools-check
	@echo "lint: $(LINT_LISTS)"
	@test -n "$(strip $(LINT_LISTS))" || { echo "lint: no file list"; exit 1; }
	@$(MAKE) -k -j$(JOBS) -Otarget $(LINT_TARGETS) || { echo "lint: FAIL"; exit 1; }
	@echo "lint: PASS"

# One lint target for each shape of each list, so that the shapes run side by side
lint_name = lint/$(basename $(notdir $(1)))/$(subst =,_,$(subst +,_,$(2)))
define lint_entry
$(call lint_name,$(1),$(2)): FORCE
	@echo "lint: $(2) ($(1))"
	@$$(call VL_LINT,$(1) $$(call lint_extra,$(basename $(notdir $(1)))),$$(call shape_top,$(2)),$$(call shape_params,$(2)))
	@$$(call SLANG_LINT,$(1) $$(call lint_extra,$(basename $(notdir $(1)))),$$(call shape_top,$(2)),$$(call shape_params,$(2)))
endef
LINT_TARGETS := $(foreach list,$(LINT_LISTS),$(foreach entry,$(call lint_tops,$(basename $(notdir $(list)))),$(call lint_name,$(list),$(entry))))
$(foreach list,$(LINT_LISTS),$(foreach entry,$(call lint_tops,$(basename $(notdir $(list)))),$(eval $(call lint_entry,$(list),$(entry)))))

# Elaboration
elab: tools-check
	$(foreach entry,$(ELAB_TOPS),\
	  @$(call SYN_LINT,$(ELAB_LIST),$(call shape_top,$(entry)),$(call shape_params,$(entry)),$(BUILD)/elab/$(subst =,_,$(subst +,_,$(entry))).log)$(\n))
	$(foreach entry,$(ELAB_REFUSED),\
	  @$(call SYN_LINT_REFUSED,rtl/common.f,$(call shape_top,$(entry)),$(call shape_params,$(entry)),$(BUILD)/elab/refused_$(subst =,_,$(subst +,_,$(entry))).log,unsupported shape)$(\n))
	@echo "elab: PASS"

# Tests
# A Python test is a script that prints RESULT: PASS or RESULT: FAIL
PY_TESTS += regs
PY_SCRIPT_regs := sw/test/check_regs.py

# Top-level tests run in Verilator in make test, each case once: the shipped-size cases
# and a few chosen ones on the shipped model (TOP_VL_TESTS), and every other case as
# small_<case> on the reduced model (TOP_SMALL_VL_TESTS, see dv/top/top.mk). Each list
# starts with its longest cases (TOP_LONGEST, TOP_SMALL_LONGEST), so that the last runs to
# finish are short ones. The runs wait for their model's build (below). Make starts every
# other run while the models build, and comes back to them once the last of those has
# started. The simulator's runs of the top-level cases (make test-top-sim) and the GIN
# batch (make perf-gin) are left out of make test.
order_by = $(foreach t,$(1),$(filter $(t),$(2))) $(filter-out $(1),$(2))
longest_first = $(call order_by,$(TOP_LONGEST),$(1))
TOP_VL_TESTS ?= $(filter $(TOP_SHIPPED_SIZE_CASES) $(TOP_SHIPPED_CHOSEN),$(TOP_TESTS)) \
  gcn_single_start
TOP_SMALL_CASES := $(filter-out $(TOP_VL_TESTS),$(TOP_TESTS))
TOP_SMALL_VL_TESTS := $(addprefix small_,$(call order_by,$(TOP_SMALL_LONGEST),$(TOP_SMALL_CASES)))
TOP_VL_RUNS := $(addprefix vl/,$(call longest_first,$(TOP_VL_TESTS)))
RUNS := $(TOP_VL_RUNS) $(TOP_SMALL_VL_TESTS:%=vl/%) \
  $(foreach t,$(UNIT_TESTS),$(foreach s,$(SIMS),$(s)/$(t))) \
  $(PY_TESTS:%=py/%)

# Make a case's run on the reduced model with the case's own arguments, but the default
# work folder, which the testbench keeps apart for each size
top_case_name = $(patsubst +case=%,%,$(filter +case=%,$(TB_ARGS_$(1))))
define small_case
$(call top_case,small_$(1),$(call top_case_name,$(1)),2,2)
TB_ARGS_small_$(1) += $(filter-out +case=% +workdir=%,$(TB_ARGS_$(1)))
endef
$(foreach t,$(TOP_SMALL_CASES),$(eval $(call small_case,$(t))))
$(addprefix run/vl/,$(TOP_SMALL_VL_TESTS)): vl-build/$(TOP_SMALL_BUILD)

# In make test the reduced runs also wait for the shipped model, so that make starts the
# shipped runs, the longest of make test, as soon as that model is built. Make visits
# its goals in order, and a reduced run that started in the moment between the two builds
# kept every slot busy until all reduced runs had started.
ifeq ($(TEST_SHIPPED_FIRST),1)
$(addprefix run/vl/,$(TOP_SMALL_VL_TESTS)): vl-build/$(TOP_BUILD)
endif

# A build's limit includes the wait for a shared build, and is kept apart
# from the run's own limit. The top's model with coverage took 51 minutes with four
# compile jobs on a machine loaded about 35 times over.
TB_BUILD_TIMEOUT ?= 5400

test: tools-check
	@echo "test: $(words $(TESTS)) testbenches, $(words $(RUNS)) runs, $(JOBS) jobs, seed $(SEED)"
	@rm -f $(RUNS:%=$(BUILD)/%/result) $(BUILD)/vl/*/coverage.dat
	@$(MAKE) -k -j$(JOBS) TEST_SHIPPED_FIRST=1 $(RUNS:%=run/%) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) $(RUNS)

test-top-vl: tools-check
	@echo "test-top-vl: $(words $(TOP_TESTS)) runs, $(JOBS) jobs, seed $(SEED)"
	@rm -f $(TOP_TESTS:%=$(BUILD)/vl/%/result)
	@$(MAKE) -k -j$(JOBS) $(addprefix run/vl/,$(call longest_first,$(TOP_TESTS))) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) $(TOP_TESTS:%=vl/%)

test-top-sim: tools-check
	@echo "test-top-sim: $(words $(TOP_TESTS)) runs, $(JOBS) jobs, seed $(SEED)"
	@rm -f $(TOP_TESTS:%=$(BUILD)/sim/%/result)
	@$(MAKE) -k -j$(JOBS) $(addprefix run/sim/,$(call longest_first,$(TOP_TESTS))) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) $(TOP_TESTS:%=sim/%)

test-unit: tools-check
	@test -n "$(T)" || { echo "test-unit: set T=NAME"; exit 1; }
	@test -f "$(call tb_f,$(T))" || { echo "test-unit: no file list $(call tb_f,$(T))"; exit 1; }
	@rm -f $(SIMS:%=$(BUILD)/%/$(T)/result)
	@$(MAKE) -k -j$(JOBS) $(SIMS:%=run/%/$(T)) || true
	@dv/scripts/summarize.sh $(BUILD) $(KNOWN_FAILING) $(SIMS:%=%/$(T))

run/sim/%: FORCE
	@dv/scripts/run_tb.sh sim $* $(BUILD)/sim/$* $(call tb_timeout,$*) \
	  '' \
	  '$(call SIM_RUN,$(call tb_f,$*),$(call tb_top,$*),$(call tb_seed,$*),$(call tb_dut,$*),$(call tb_args,$*) $(TB_SIM_ARGS_$*))'

# Tests that share a testbench may share one Verilator build (TB_VL_DIR_name),
# built under a lock by whichever run gets there first
tb_vl_dir = $(or $(TB_VL_DIR_$(1)),$(BUILD)/vl/$(1))

run/vl/%: FORCE
	@mkdir -p $(call tb_vl_dir,$*)
	@dv/scripts/run_tb.sh vl $* $(BUILD)/vl/$* $(call tb_vl_timeout,$*) \
	  'flock $(call tb_vl_dir,$*)/.lock dv/scripts/build_once.sh $(call tb_vl_dir,$*)/V$(call tb_top,$*) $(call VL_BUILD,$(call tb_f,$*),$(call tb_top,$*),$(call tb_vl_dir,$*),$(TB_VL_ARGS_$*) $(call tb_vl_coverage,$*))' \
	  '$(call VL_RUN,$(call tb_top,$*),$(call tb_vl_dir,$*),$(call tb_seed,$*),$(call tb_args,$*),$(BUILD)/vl/$*/coverage.dat)' \
	  $(TB_BUILD_TIMEOUT)

# The top-level cases build their shared model as a target of their own. A run still
# calls the build itself, which then finds it up to date or, after a failed build,
# fails with the build's log. The build leaves make's job slots to the other runs and
# compiles with its own jobs, because with a shared slot it compiled one file at a time
# while every slot ran a test, and every Verilator run of the top waited for it.
$(addprefix run/vl/,$(sort $(TOP_TESTS) $(TOP_VL_TESTS))): vl-build/$(TOP_BUILD)

# The shipped model's build starts first in make test and compiles with every job that
# the reduced model's build leaves
TOP_BUILD_JOBS ?= $(shell echo $$(( $(JOBS) > $(TOP_SMALL_BUILD_JOBS) ? $(JOBS) - $(TOP_SMALL_BUILD_JOBS) : 1 )))
vl-build/$(TOP_BUILD): VL_BUILD_JOBS = $(TOP_BUILD_JOBS)

vl-build/%: FORCE
	@mkdir -p $(call tb_vl_dir,$*) $(BUILD)/vl-build
	@echo "  build $(call tb_vl_dir,$*)/V$(call tb_top,$*)"
	@timeout $(TB_BUILD_TIMEOUT) env -u MAKEFLAGS -u MFLAGS flock $(call tb_vl_dir,$*)/.lock dv/scripts/build_once.sh $(call tb_vl_dir,$*)/V$(call tb_top,$*) $(call VL_BUILD,$(call tb_f,$*),$(call tb_top,$*),$(call tb_vl_dir,$*),$(TB_VL_ARGS_$*) $(call tb_vl_coverage,$*)) \
	  > $(BUILD)/vl-build/$*.log 2>&1 \
	  && echo "  built $(call tb_vl_dir,$*)/V$(call tb_top,$*)" || echo "  build of $(call tb_vl_dir,$*)/V$(call tb_top,$*) failed, log $(BUILD)/vl-build/$*.log"

# Formal proofs of dv/formal, each a task of its .sby file
FORMAL_TASKS ?= fifo_flops fifo_pass_through skid arb credit
# RAM form of the FIFO and the feature memory queue
FORMAL_TASKS += fifo_ram fbuf_queue
# Watchdog bounds and counting
FORMAL_TASKS += watchdog_bounds watchdog_count
# Memory engine read path
FORMAL_TASKS += mem_read
# Feature memory ports
FORMAL_TASKS += fbuf
# Layer barrier's lead and progress
FORMAL_TASKS += barrier
# Memory engine write path, its bursts and its completions
FORMAL_TASKS += mem_write mem_write_done
# Write-back's slot bound
FORMAL_TASKS += writeback
# Command processor's status records, from the record unit and from the dispatch
FORMAL_TASKS += cmd_record cmd_dispatch
# Encoding cache's generations and MSHR waiters
FORMAL_TASKS += enc_cache enc_cache_answer
FORMAL_TIMEOUT ?= 900
formal:
	@echo "formal: $(FORMAL_TASKS)"
	@rm -f $(FORMAL_TASKS:%=$(BUILD)/formal/%.result)
	@$(MAKE) -k -j$(JOBS) $(FORMAL_TASKS:%=formal/%) || true
	@failed=0; for task in $(FORMAL_TASKS); do \
	  result=$$(cat $(BUILD)/formal/$$task.result 2> /dev/null || echo "FAIL no result"); \
	  echo "  $$result  $$task"; [[ $$result == PASS* ]] || failed=1; \
	done; \
	if [[ $$failed == 0 ]]; then echo "formal: PASS"; else echo "formal: FAIL"; exit 1; fi

formal/%: FORCE
	@mkdir -p $(BUILD)/formal
	@echo "  start formal/$*"
	@cd dv/formal && timeout $(FORMAL_TIMEOUT) $(call FORMAL_RUN,common.sby,$*,$(abspath $(BUILD)/formal/$*)) \
	  > $(abspath $(BUILD)/formal/$*.log) 2>&1; status=$$?; \
	  if [[ $$status == 0 ]] && grep -q "DONE (PASS" $(abspath $(BUILD)/formal/$*.log); then \
	    echo "PASS" > $(abspath $(BUILD)/formal/$*.result); \
	  else \
	    echo "FAIL exit $$status, log $(BUILD)/formal/$*.log" > $(abspath $(BUILD)/formal/$*.result); \
	  fi

# Coverage of the Verilator runs that the last make test left: line and branch
# coverage of the RTL, and the test plan's cover points, which fail on a bin never hit
COVERAGE_TARGET ?= 90
coverage:
	@files=$$(ls $(BUILD)/vl/*/coverage.dat 2> /dev/null || true); \
	  test -n "$$files" || { echo "coverage: no coverage data, run make test first"; exit 1; }; \
	  mkdir -p $(BUILD)/coverage; \
	  echo "coverage: merging $$(echo $$files | wc -w) runs"; \
	  $(call VL_COV_MERGE,$(BUILD)/coverage/rtl.info,$$files) > $(BUILD)/coverage/merge.log 2>&1 \
	    || { echo "coverage: merge failed, log $(BUILD)/coverage/merge.log"; exit 1; }
	@files=$$(ls $(BUILD)/vl/*/coverage.dat); \
	  $(call VL_COV_MERGE_DATA,$(BUILD)/coverage/merged.dat,$$files) > $(BUILD)/coverage/merge_data.log 2>&1 \
	    || { echo "coverage: merge failed, log $(BUILD)/coverage/merge_data.log"; exit 1; }
	@dv/scripts/coverage_report.py --target $(COVERAGE_TARGET) --root . $(BUILD)/coverage/rtl.info \
	  | tee $(BUILD)/coverage/report.txt
	@echo "coverage: cover points"
	@dv/scripts/cover_points.py --root . $(BUILD)/coverage/merged.dat \
	  | tee $(BUILD)/coverage/cover_points.txt || true
	@grep -q "^RESULT: PASS" $(BUILD)/coverage/report.txt
	@if grep -q "^RESULT: PASS" $(BUILD)/coverage/cover_points.txt; then \
	  echo "coverage: cover points PASS"; \
	elif reason=$$(awk '$$1 == "coverage/cover_points" { $$1 = ""; print }' $(KNOWN_FAILING)) \
	  && [[ -n $$reason ]]; then \
	  echo "coverage: cover points FAIL, known failing:$$reason"; \
	else \
	  echo "coverage: FAIL, a cover point was never hit"; exit 1; \
	fi

run/py/%: FORCE
	@dv/scripts/run_tb.sh py $* $(BUILD)/py/$* $(TB_TIMEOUT) '' 'python3 -B $(PY_SCRIPT_$*)'

include dv/mutants/mutants.mk
include syn/synth.mk
include pnr/pnr.mk

FORCE:

clean:
	rm -rf $(BUILD)

define \n


endef

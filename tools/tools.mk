# Tool invocations
#
# Every command line that names a tool of the flow is built here, so the
# Makefile and the scripts under dv/ stay tool neutral.

# Simulator (compile and run in one step)
SIM := poppy

# Start the design in two states drawn from the seed, so no register
# silently relies on X pessimism to pass. SIM_START gives the start state a
# seed of its own, or x to run the design in four states from X.
#   $(call SIM_RUN,file list,top,seed,design scopes,plusargs)
SIM_MAX_ERRORS ?= 100
SIM_START ?=
sim_two_state = $(if $(filter x,$(SIM_START)),,$(if $(strip $(2)),--two-state=random:$(or $(SIM_START),$(1)) \
  $(foreach s,$(2),--two-state-scope $(s))))
SIM_RUN = $(SIM) sim -f $(1) --top $(2) --seed $(3) --stop-after-errors $(SIM_MAX_ERRORS) \
  $(call sim_two_state,$(3),$(4)) \
  $(5)

# The same compile without the run
#   $(call SIM_ELAB,file list,top)
SIM_ELAB = $(SIM) sim -f $(1) --top $(2) --lint-only

# Verilator for testbenches
# Testbench files are waived in $(VL_TB_CONFIG), so their warnings never
# stop a build while warnings in the RTL still do.
VL := verilator
VL_BUILD_JOBS ?= $(shell nproc)
VL_TB_CONFIG := dv/scripts/tb_waivers.vlt

#   $(call VL_BUILD,file list,top,build folder,more options)
# The C++ of the whole top is large, so it is compiled at a low optimisation level.
# At -O2 a top-level run took 5% less CPU time and the build 83% more. The start-up
# code (constructors and initial values) runs once, so it is not optimised at all.
VL_OPT ?= -O1
VL_OPT_SLOW ?= -O0
VL_COVERAGE ?= --coverage-line --coverage-user
VL_OPTIONS = --timing --assert --x-assign unique --x-initial unique $(VL_TB_CONFIG)
VL_MAKE_VARIABLES = OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT_SLOW) OPT_GLOBAL=$(VL_OPT)
VL_BUILD = $(if $(filter --hierarchical,$(4)),$(VL_BUILD_HIER),$(VL_BUILD_FLAT))
VL_BUILD_FLAT = $(VL) --binary $(VL_OPTIONS) $(4) \
  -j $(VL_BUILD_JOBS) -Mdir $(3) \
  $(foreach v,$(VL_MAKE_VARIABLES),-MAKEFLAGS $(v)) \
  -f $(1) --top-module $(2)

# A hierarchical build is verilated with one job and compiled with VL_BUILD_JOBS. With
# --binary and several jobs, Verilator 5.052's makefile verilates each block twice at
# once, and the block's library could be compiled while the second run rewrote its files.
VL_BUILD_HIER = dv/scripts/vl_build_hier.sh $(3) $(2) $(VL_BUILD_JOBS) $(VL_MAKE_VARIABLES) -- \
  $(VL) --cc --exe --main $(VL_OPTIONS) $(4) -Mdir $(3) \
  -f $(1) --top-module $(2)

# Parameter overrides of a testbench's top, NAME=VALUE each, for the simulator and Verilator
SIM_PARAMS = $(foreach p,$(1),-G$(p))
VL_PARAMS = $(foreach p,$(1),-G$(p))

# VL_START gives the random start state a seed of its own.
#   $(call VL_RUN,top,build folder,seed,plusargs,coverage file)
VL_START ?=
VL_RUN = $(2)/V$(1) +verilator+rand+reset+2 +verilator+seed+$(or $(VL_START),$(3)) $(4) \
  $(if $(5),+verilator+coverage+file+$(5))

# Line and branch coverage, merged from the runs' coverage files into one LCOV file
#   $(call VL_COV_MERGE,output file,coverage files)
VL_COV_MERGE = verilator_coverage --write-info $(1) $(2)

# The same runs merged into one coverage file, which keeps the covergroup bins
#   $(call VL_COV_MERGE_DATA,output file,coverage files)
VL_COV_MERGE_DATA = verilator_coverage --write $(1) $(2)

# Verilator lint
VL_LINT_CONFIG := rtl/lint_waivers.vlt

#   $(call VL_LINT,file lists,top,parameter overrides)
VL_LINT = $(VL) --lint-only --quiet -Wall --timing $(VL_LINT_CONFIG) \
  $(foreach f,$(1),-f $(f)) --top-module $(2) $(foreach p,$(3),-G$(p))

# slang lint
SLANG := slang

#   $(call SLANG_LINT,file lists,top,parameter overrides)
SLANG_LINT = $(SLANG) -q -Wextra -Werror --error-limit 0 \
  $(foreach f,$(1),-f $(f)) --top $(2) $(foreach p,$(3),-G $(p))

# Synthesis chip-rule lint
#   $(call SYN_LINT,file list,top,parameter overrides,log file)
SYN_LINT = tools/syn_lint.sh $(1) $(2) $(4) $(3)

# The same, passing only when synthesis refuses the design with the given text
#   $(call SYN_LINT_REFUSED,file list,top,parameter overrides,log file,text)
SYN_LINT_REFUSED = tools/syn_lint.sh --refused '$(5)' $(1) $(2) $(4) $(3)

# Synthesis
SYN_TOOL := gatesyn

# Slow-corner synthesis with the cells, barred cells and memory macros of
# the open flow's ASAP7 platform. SYN_VT lists threshold voltages to mix,
# primary first. A run that passes SYN_TIMEOUT seconds or SYN_MEMORY_GB of
# address space fails.
#   $(call SYN_RUN,top,constraints,output folder,file lists and sources,kept modules,
#     path reports 1 or 0)
SYN_PLATFORM ?= $(FLOW_HOME)/platforms/asap7
SYN_VT ?= RVT
SYN_THREADS ?= $(shell nproc)
SYN_TIMEOUT ?= 2400
SYN_MEMORY_GB ?=
SYN_STAGES ?= 0
SYN_RUN = SYN_PLATFORM='$(SYN_PLATFORM)' SYN_VT='$(SYN_VT)' SYN_THREADS=$(SYN_THREADS) SYN_STAGES=$(SYN_STAGES) \
  SYN_TIMEOUT=$(SYN_TIMEOUT) SYN_MEMORY_GB=$(SYN_MEMORY_GB) SYN_KEEP='$(5)' SYN_PATHS=$(or $(6),1) \
  tools/syn.sh $(1) $(2) $(3) $(4)

# Formal proofs
#   $(call FORMAL_RUN,proof file,task,work folder)
FORMAL_RUN = sby -f -d $(3) $(1) $(2)

# Layout
# The stock open flow runs with the router in place of its OpenROAD binary.
PNR_TOOL := laypnr
PNR_FLOW_VARS = OPENROAD_EXE=$(shell command -v $(PNR_TOOL))

# Equivalence of a routed netlist with its RTL, guided by the stages of synthesis
# With a reset (NAME=VALUE) the job holds it first, so the proof holds only after that
# reset, not from any power-up. With "any" as well, the registers that the reset leaves
# unset may hold any value when it ends (unset_registers: chosen_after_reset). With "any"
# for the reference's x, an x may be any value in the netlist (golden_x: dont_care).
#   $(call EQ_RUN,top,netlist,stages folder,output folder,file lists and sources,reset,
#     unreset registers,reference x)
EQ_TOOL := eqcheck
EQ_WALL_S ?= 1800
EQ_THREADS ?=
EQ_RUN = SYN_PLATFORM='$(SYN_PLATFORM)' SYN_VT='$(SYN_VT)' EQ_WALL_S=$(EQ_WALL_S) EQ_RESET='$(6)' \
  EQ_UNRESET='$(7)' EQ_X='$(8)' EQ_THREADS=$(EQ_THREADS) tools/eq.sh $(1) $(2) $(3) $(4) $(5)

# Gate-level run of a netlist from X, with the cell models' timing checks off
#   $(call SIM_GATE_RUN,file list,top,seed,more options and plusargs)
SIM_GATE_RUN = $(SIM) sim -f $(1) --top $(2) --seed $(3) -nospecify $(4)

# Mutation testing

MUTANT_TABLE ?= dv/mutants/table.tsv
MUTANT_ARGS ?=

.PHONY: mutants

mutants: tools-check
	@python3 dv/mutants/run.py --table $(MUTANT_TABLE) --jobs $(JOBS) $(MUTANT_ARGS)

# Compile a testbench without running it. A mutant whose test fails is only
# counted as killed when this still passes.
mutant-elab/%: FORCE
	@$(if $(value SIM_ELAB),,$(error SIM_ELAB is not defined in tools/tools.mk))
	@dv/scripts/run_tb.sh elab $* $(BUILD)/sim-elab/$* $(TB_TIMEOUT) \
	  '$(call SIM_ELAB,$(call tb_f,$*),$(call tb_top,$*))' \
	  'echo RESULT: PASS'

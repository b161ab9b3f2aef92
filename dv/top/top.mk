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
  gcn_random2

TOP_TESTS += top_regs $(TOP_CASES)

# A Verilator run of the whole top takes several times as long as a run in the
# simulator, so it has a limit of its own
TOP_VL_TIMEOUT ?= 3600

define top_case
TB_F_$(1) := dv/top/tb.f
TB_TOP_$(1) := tb_top
TB_ARGS_$(1) := +case=$(2)
TB_VL_DIR_$(1) := $(BUILD)/vl/tb_top
TB_VL_ARGS_$(1) := --hierarchical dv/top/tb_top.vlt
TB_VL_TIMEOUT_$(1) = $$(TOP_VL_TIMEOUT)
endef

$(foreach case,$(TOP_CASES),$(eval $(call top_case,$(case),$(case))))
$(eval $(call top_case,top_regs,regs))

# Model checks
PY_TESTS += gcn_float model_check
PY_SCRIPT_gcn_float := dv/model/test_gcn_float.py
PY_SCRIPT_model_check := dv/model/test_model.py

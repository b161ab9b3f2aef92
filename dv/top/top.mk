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
  gin_pairs \
  gin_vn_sum \
  gin_vn_mean \
  gin_tables \
  gin_fused_bn

TOP_TESTS += top_regs $(TOP_CASES) gcn_float gin_float model_check

define top_case
TB_F_$(1) := dv/top/tb.f
TB_TOP_$(1) := tb_top
TB_ARGS_$(1) := +case=$(2)
TB_VL_DIR_$(1) := $(BUILD)/vl/tb_top
endef

$(foreach case,$(TOP_CASES),$(eval $(call top_case,$(case),$(case))))
$(eval $(call top_case,top_regs,regs))

# Python model tests, run by a testbench that calls them
TB_F_gcn_float := dv/top/tb_model.f
TB_TOP_gcn_float := tb_model
TB_DUT_gcn_float := tb_model
TB_ARGS_gcn_float := +script=dv/model/test_gcn_float.py
TB_F_gin_float := dv/top/tb_model.f
TB_TOP_gin_float := tb_model
TB_DUT_gin_float := tb_model
TB_ARGS_gin_float := +script=dv/model/test_gin_float.py
TB_F_model_check := dv/top/tb_model.f
TB_TOP_model_check := tb_model
TB_DUT_model_check := tb_model
TB_ARGS_model_check := +script=dv/model/test_model.py

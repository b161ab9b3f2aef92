# GIN runs
#
# Five layers at width 128 take several times as long as a GCN case
TB_TIMEOUT_gin_pairs ?= 3600
TB_TIMEOUT_gin_vn_sum ?= 3600
TB_TIMEOUT_gin_vn_mean ?= 3600
TB_TIMEOUT_gin_tables ?= 3600
TB_TIMEOUT_gin_fused_bn ?= 3600
TB_TIMEOUT_gin_float ?= 1800

# The GIN batch of the utilization, barrier-idle and cache-hit targets runs far longer
# than a test should, so it stays out of TOP_TESTS and has a target of its own
$(eval $(call top_case,gin_batch,gin_batch))
TB_TIMEOUT_gin_batch ?= 43200

.PHONY: perf-gin

perf-gin: tools-check
	@echo "perf-gin: five-layer GIN on 1,024 graphs, seed $(call tb_seed,gin_batch)"
	@$(MAKE) run/sim/gin_batch
	@dv/scripts/perf_report.py --graphs 1024 $(BUILD)/sim/gin_batch

# GIN runs
#
# Five layers at width 128 take several times as long as a GCN case
TB_TIMEOUT_gin_pairs ?= 3600
TB_TIMEOUT_gin_vn_sum ?= 3600
TB_TIMEOUT_gin_vn_mean ?= 3600
TB_TIMEOUT_gin_tables ?= 3600
TB_TIMEOUT_gin_fused_bn ?= 3600
TB_TIMEOUT_gin_early_start ?= 1800
TB_TIMEOUT_gin_empty_pair ?= 1800
TB_TIMEOUT_gin_float ?= 1800

# The GIN batch of the utilization, barrier-idle and cache-hit targets runs far longer
# than a test should, so it stays out of TOP_TESTS and has a target of its own
$(eval $(call top_case,gin_batch,gin_batch))
TB_TIMEOUT_gin_batch ?= 43200

# The batch runs with the GEMM activity probe, which prints where each engine's layer
# cycles go. gin_batch_128 runs the first 128 graphs of the same workload.
$(eval $(call top_case,gin_batch_128,gin_batch_128))
TB_TIMEOUT_gin_batch_128 ?= 3600
TB_F_gin_batch := dv/top/tb_probe.f
TB_F_gin_batch_128 := dv/top/tb_probe.f
TB_ARGS_gin_batch += +gemm_probe
TB_ARGS_gin_batch_128 += +gemm_probe

# Keep the case files under the build folder, so that runs from separate build folders
# can go side by side
TB_ARGS_gin_batch += +workdir=$(BUILD)/top/sim/gin_batch
TB_ARGS_gin_batch_128 += +workdir=$(BUILD)/top/sim/gin_batch_128

# LEAD=N runs either batch at barrier lead N, written before the first job. Without it
# the register keeps its reset value.
LEAD ?=
ifneq ($(strip $(LEAD)),)
TB_ARGS_gin_batch += +barrier_lead=$(LEAD)
TB_ARGS_gin_batch_128 += +barrier_lead=$(LEAD)
endif
# PERF_EVERY=N prints the running figures every N cycles
ifneq ($(strip $(PERF_EVERY)),)
TB_ARGS_gin_batch += +perf_every=$(PERF_EVERY)
TB_ARGS_gin_batch_128 += +perf_every=$(PERF_EVERY)
endif
lead_name = $(if $(strip $(LEAD)),lead $(LEAD),lead at its reset value)

.PHONY: perf-gin perf-gin-128

perf-gin: tools-check
	@echo "perf-gin: five-layer GIN on 1,024 graphs, seed $(call tb_seed,gin_batch), $(lead_name)"
	@$(MAKE) run/sim/gin_batch
	@dv/scripts/perf_report.py --graphs 1024 $(BUILD)/sim/gin_batch

perf-gin-128: tools-check
	@echo "perf-gin-128: five-layer GIN on 128 graphs, seed $(call tb_seed,gin_batch_128), $(lead_name)"
	@$(MAKE) run/sim/gin_batch_128
	@dv/scripts/perf_report.py --graphs 128 $(BUILD)/sim/gin_batch_128

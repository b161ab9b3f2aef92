-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
dv/unit/fifo/tb_fifo_harness.sv
dv/unit/fifo/tb_fifo.sv

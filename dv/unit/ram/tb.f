-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
dv/unit/ram/tb_ram_harness.sv
dv/unit/ram/tb_ram.sv

-f rtl/common.f
-f rtl/common_sva.f
dv/unit/arb/tb_arb_harness.sv
dv/unit/arb/tb_arb.sv

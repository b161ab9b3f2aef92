-f rtl/common.f
-f rtl/common_sva.f
dv/unit/credit/tb_credit.sv

-f rtl/common.f
-f rtl/common_sva.f
-f rtl/macro_models.f
dv/formal/fv_stream.sv
dv/formal/fv_rr_arb.sv
dv/formal/fv_credit.sv
dv/unit/props/tb_props.sv

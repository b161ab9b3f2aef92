-f dv/top/tb.f
dv/top/tb_gemm_probe.sv

dv/cover/tb_cover_ports.sv
dv/cover/tb_cover_host.sv
dv/cover/tb_cover_window.sv
dv/cover/tb_cover_edge.sv
dv/cover/tb_cover_cache.sv
dv/cover/tb_cover_pass.sv
dv/cover/tb_cover_gather.sv

dv/top/tb_model.sv

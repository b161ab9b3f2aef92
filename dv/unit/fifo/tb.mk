# Instances that start from a random state in the simulator
TB_DUT_fifo := \
  $(foreach h,u_small u_single u_pass u_odd u_ram u_macro u_ram_pass,tb_fifo.$(h).g_fifo.dut) \
  tb_fifo.u_skid.g_skid.dut

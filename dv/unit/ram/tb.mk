# Instances that start from a random state in the simulator
TB_DUT_ram := \
  $(foreach h,u_sp_flops u_sp_flops_odd u_sp_256x256 u_sp_1280x512 u_sp_1024x512_reg \
    u_sp_64x512 u_sp_512x64 u_sp_2048x32 u_sp_256x100 u_sp_128x64 u_sp_256x32,tb_ram.$(h).g_sp.dut) \
  $(foreach h,u_rf_flops u_rf_128x128 u_rf_64x128 u_rf_96x46 u_rf_32x184 u_rf_256x64,tb_ram.$(h).g_1r1w.dut)

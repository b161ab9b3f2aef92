# Instances that start from a random state in the simulator
TB_DUT_rstsync := tb_rstsync.dut tb_rstsync.u_top_reset

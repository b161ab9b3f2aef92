# Instances that start from a random state in the simulator
TB_DUT_arb := $(foreach h,u_arb4 u_arb16 u_arb5 u_arb2 u_arb1,tb_arb.$(h).dut)

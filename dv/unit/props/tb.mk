# Instances that start from a random state in the simulator
TB_DUT_props := \
  $(foreach h,u_fifo_flops u_fifo_pass_through u_fifo_ram,tb_props.$(h).g_fifo.u_dut) \
  tb_props.u_skid.g_skid.u_dut tb_props.u_arb.u_dut tb_props.u_credit.u_dut \
  tb_props.u_fbuf_queue.u_dut

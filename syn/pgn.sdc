# Perugia-GNN timing constraints

# Clock
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# Every data port gets a fifth of the period outside the block, so a unit
# synthesized alone leaves room for the logic of its neighbours at the top.
set port_budget_max [expr {0.2 * $clock_period}]
set input_delay_min 50
set output_delay_min 0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_budget_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $port_budget_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

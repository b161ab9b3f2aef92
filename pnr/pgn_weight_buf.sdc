# Weight buffer layout constraints

# Clock
set clock_period 2500
create_clock -name clk -period $clock_period [get_ports clk]

# Clock of the inputs
# The inputs are timed against a virtual clock that arrives with the insertion delay of
# the block's own tree at the slow corner (852 to 1,185 ps from the clock port), because
# the registers that drive them at the top hang on the same balanced tree. Against the
# ideal clock, hold repair put a chain of buffers as deep as the tree on every input.
# The latency is a source latency, since a virtual clock's network latency is dropped
# once the clock is propagated. The same latency on the real clock stands for its tree
# until the tree is built. The outputs stay on the real clock, because the fast
# corner's tree is shorter and its registers at the top would take the outputs earlier.
set tree_latency 850
create_clock -name input_clk -period $clock_period
set_clock_latency -source $tree_latency [get_clocks input_clk]
set_clock_latency $tree_latency [get_clocks clk]

# Port budgets of syn/pgn.sdc
set port_budget_max [expr {0.2 * $clock_period}]
set input_delay_min 50
set output_delay_min 0
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_budget_max -clock input_clk $data_inputs
set_input_delay -min $input_delay_min -clock input_clk $data_inputs
set_output_delay -max $port_budget_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Port electrical environment
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# 64 MHz, one clock domain
set clk_period 15.625
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 0.25 [get_clocks clk]
set_clock_transition 0.15 [get_clocks clk]

# I/O budgets: external logic takes a third of the cycle on either side
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max [expr {$clk_period / 3.0}] $inputs
set_input_delay -clock clk -min 0.3 $inputs
set_output_delay -clock clk -max [expr {$clk_period / 3.0}] [all_outputs]
set_output_delay -clock clk -min -0.3 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $inputs
set_load 0.02 [all_outputs]

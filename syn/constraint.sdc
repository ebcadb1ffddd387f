# 600 MHz core clock, APB on the same clock
current_design lor_top

set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports clk]

# The AFE and PCS registers sit next to the block, so each side gets 30% of
# the period. Minimum delays model their hold margin.
set io_max [expr $clk_period * 0.3]
set io_min 20
set inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# rst_n is asynchronous and released through a synchronizer
set_false_path -from [get_ports rst_n]

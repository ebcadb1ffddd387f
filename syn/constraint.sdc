# 600 MHz core clock, APB on the same clock
# The top level names its clock and reset clk and rst_n, and a unit laid out
# on its own clk_i and rst_ni
set clk_port clk
set rst_port rst_n
if {[llength [get_ports -quiet $clk_port]] == 0} {
  set clk_port clk_i
  set rst_port rst_ni
}

set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports $clk_port]

# The AFE and PCS registers sit next to the block, so each side gets 30% of
# the period. Minimum delays model their hold margin.
set io_max [expr $clk_period * 0.3]
set io_min 20
set inputs [delete_from_list [all_inputs] [get_ports [list $clk_port $rst_port]]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min -clock core_clock [all_outputs]

# The reset is asynchronous and released through a synchronizer
set_false_path -from [get_ports $rst_port]

# 600 MHz core clock, APB on the same clock
# The top level names its clock and reset clk and rst_n, and a unit laid out
# on its own clk_i and rst_ni
set clk_port clk
set rst_port rst_n
set unit_level 0
if {[llength [get_ports -quiet $clk_port]] == 0} {
  set clk_port clk_i
  set rst_port rst_ni
  set unit_level 1
}

set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports $clk_port]

# The AFE and PCS registers sit next to the block, so each side gets 30% of
# the period. The minimum input delay is the sender's fastest clock to output.
set io_max [expr $clk_period * 0.3]
set io_min_in 20

# A receiving register must see no change until its hold time plus the skew
# between our clock pin and its own have passed, so the minimum output delay
# is negative. We take the hold of DFFASRHQNx1 (RVT, falling data of 20 ps
# against a clock edge of 40 ps), 26.5 ps at SS and 17.2 ps at FF, and use
# the larger at both corners. We allow 40 ps of skew between the clock pins
# of two units, because the top-level tree that feeds them is not built.
set receiver_hold 26.5
set clock_skew 40
set io_min_out [expr -($receiver_hold + $clock_skew)]

set inputs [delete_from_list [all_inputs] [get_ports $clk_port]]
set_input_delay -max $io_max -clock core_clock $inputs
set_input_delay -min $io_min_in -clock core_clock $inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
set_output_delay -min $io_min_out -clock core_clock [all_outputs]

# The top-level rst_n is asynchronous and reaches only the clears of the two
# reset synchronizers, whose second stage resolves a release anywhere in the
# cycle, so it carries no timing. A unit's rst_ni is launched by a
# synchronizer flop on the same clock and released to the cycle, so it keeps
# its input delays and is timed for recovery and removal.
if {!$unit_level} {
  set_false_path -from [get_ports $rst_port]
}

set clk_period 2500
set clk_port [get_ports clk_i]

# the units on the other side of every port are clocked from the same tree,
# so the minimum input delay includes about 250 ps of clock insertion delay
# ahead of the launching flop
set in_max 750
set in_min 300
set out_max 750
set out_min 0

create_clock -name clk -period $clk_period $clk_port
set_clock_uncertainty 50 [get_clocks clk]

set inputs [delete_from_list [all_inputs] $clk_port]
set_input_delay -max $in_max -clock clk $inputs
set_input_delay -min $in_min -clock clk $inputs
set_output_delay -max $out_max -clock clk [all_outputs]
set_output_delay -min $out_min -clock clk [all_outputs]

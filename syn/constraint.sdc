# 480 MHz core clock, ASAP7 times in ps

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Unit ports face other units, so each side gets a fifth of the cycle
set io_delay [expr {$clk_period * 0.2}]
set_input_delay $io_delay -clock core_clock [delete_from_list [all_inputs] [get_ports i_clk]]
set_output_delay $io_delay -clock core_clock [all_outputs]

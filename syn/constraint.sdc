# 480 MHz core clock, ASAP7 times in ps

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Unit ports face other units. An input comes from a register of the unit
# before, so it arrives a fifth of the cycle in at the latest and a twentieth
# at the earliest. An output feeds a fifth of the cycle of logic in the next
# unit, and that unit's register holds it no longer than our own launch.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max [expr {$clk_period * 0.20}] -clock core_clock $data_inputs
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_inputs
set_output_delay -max [expr {$clk_period * 0.20}] -clock core_clock [all_outputs]
set_output_delay -min 0 -clock core_clock [all_outputs]

# 480 MHz core clock, ASAP7 times in ps

set clk_period 2083
create_clock -name core_clock -period $clk_period [get_ports i_clk]

# Unit ports face other units, and the fractions hold together only where
# the unit before launches from a register, so the table of make pnr gives
# each unit's latest output arrival against the input budget below.
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# A register's clock latency and clock-to-output in the unit before
set_input_delay -max [expr {$clk_period * 0.20}] -clock core_clock $data_inputs

# The unit before shares the clock tree, so its earliest change trails the edge
set_input_delay -min [expr {$clk_period * 0.05}] -clock core_clock $data_inputs

# A fifth of the cycle for the wire and first gates of the unit after
set_output_delay -max [expr {$clk_period * 0.20}] -clock core_clock [all_outputs]

# The unit after takes its inputs as steady for a twentieth of the cycle
set_output_delay -min [expr {-$clk_period * 0.05}] -clock core_clock [all_outputs]

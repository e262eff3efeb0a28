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

# Before the clock tree the skew is not seen, so setup keeps 150 ps for it
# (the routed bmj_exc spread its clock latency from 178 to 328 ps) and 20 ps
# for jitter. Routed timing propagates the clocks and keeps the jitter alone.
set clk_jitter 20
set clk_skew 150
set_clock_uncertainty -setup [expr {$clk_skew + $clk_jitter}] [get_clocks core_clock]
set_clock_uncertainty -hold $clk_jitter [get_clocks core_clock]

# Every input comes from a small buffer of the unit before, and every output
# drives about four gate inputs of the unit after (0.5 fF each)
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

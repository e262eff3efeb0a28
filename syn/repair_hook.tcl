# Sourced by the layout flow before clock tree synthesis and before global
# routing (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL in syn/config.mk). Every input
# is held only 0.05 T after the ideal edge while the registers are clocked
# several hundred ps later, so a unit with many register inputs needs many
# hold buffers, and the flow's repairs after each step stopped with RSZ-0060
# at the resizer's default of 20% buffers. Each repair gets
# BMJ_MAX_BUFFER_PERCENT instead.
if {[info procs bmj_flow_repair_timing_helper] == ""} {
  rename repair_timing_helper bmj_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    bmj_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(BMJ_MAX_BUFFER_PERCENT)
  }
}

# The hold chains of a wide input bus crowd the die edge beside its pins, and
# the detailed placement after the repair found no site for 8 of them within
# its default reach of 500 sites and 100 rows (DPL-0036 on bmj_rx_parse). The
# placements of these steps may move a cell BMJ_DPL_DISPLACEMENT instead, in
# microns across and up or down.
if {[info procs bmj_flow_detailed_placement] == ""} {
  rename detailed_placement bmj_flow_detailed_placement
  proc detailed_placement {args} {
    if {[lsearch -exact $args -max_displacement] < 0} {
      lappend args -max_displacement $::env(BMJ_DPL_DISPLACEMENT)
    }
    bmj_flow_detailed_placement {*}$args
  }
}

# Sourced by the layout flow before clock tree synthesis and before global
# routing (PRE_CTS_TCL, PRE_GLOBAL_ROUTE_TCL in syn/config.mk). The flow's
# repair after each of them stops with RSZ-0060 once its buffers reach 20%
# of the instances, the resizer's default, and a unit with many register
# inputs needs more hold buffers than that: every input is held only 0.05 T
# after the ideal edge while the registers are clocked several hundred ps
# later. Each repair therefore gets BMJ_MAX_BUFFER_PERCENT.
if {[info procs bmj_flow_repair_timing_helper] == ""} {
  rename repair_timing_helper bmj_flow_repair_timing_helper
  proc repair_timing_helper {args} {
    bmj_flow_repair_timing_helper {*}$args -max_buffer_percent $::env(BMJ_MAX_BUFFER_PERCENT)
  }
}

# Routed figures of one unit at every corner, run through the flow's run target
source $::env(SCRIPTS_DIR)/load.tcl
set stage $::env(BMJ_LAYOUT_STAGE)
load_design $stage.odb $stage.sdc
set_propagated_clock [all_clocks]

# The propagated clocks carry the real skew, so setup keeps the SDC's 20 ps
# of jitter alone
set_clock_uncertainty -setup 20 [get_clocks core_clock]

# Extracted parasitics after the route, estimates on an earlier stage
if {$stage == "6_final"} {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics extracted
} elseif {$stage == "5_1_grt"} {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -global_routing
  set parasitics "global routing estimate"
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
  estimate_parasitics -placement
  set parasitics "placement estimate"
}

set out [open $::env(BMJ_LAYOUT_REPORT) w]
puts $out "parasitics $parasitics"

# Worst slack per corner, and the worst path into a register from each side
proc worst {corner delay args} {
  set path [find_timing_paths -corner $corner -path_delay $delay {*}$args]
  if {$path == ""} {
    return none
  }
  return [format "%.1f %s" [expr {[$path slack] * 1e12}] [get_full_name [$path pin]]]
}
foreach corner $::env(CORNERS) {
  puts $out "setup $corner [worst $corner max]"
  puts $out "hold $corner [worst $corner min]"
}
puts $out "input [worst WC max -from [all_inputs -no_clocks]]"
puts $out "output [worst WC max -to [all_outputs]]"

# Nets with two or more pins and no wire are unrouted
set block [ord::get_db_block]
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] == "NULL"} {
    incr unrouted
  }
}
puts $out "nets $nets"
puts $out "unrouted $unrouted"

# Cells and macros, leaving out fill, taps and end caps
set microns [[ord::get_db_tech] getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  if {[$master isFiller] || [string match CORE_WELLTAP $type] ||
      [string match ENDCAP* $type] || [string match CORE_SPACER $type]} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.0f" $area]
close $out

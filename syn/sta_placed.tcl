# Slow-corner timing of one unit after global placement and the resizer's repair
set unit $::env(BMJ_UNIT)
set work $::env(WORK_HOME)
set platform $::env(FLOW_HOME)/platforms/asap7
set results $work/results/asap7/$unit/base

foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {![string match *FAKE* $lib]} {
    read_liberty $lib
  }
}
foreach size {128x64 64x64 32x46} {
  read_liberty $platform/lib/NLDM/fakeregfile_$size.lib
}
read_db $results/3_4_place_resized.odb
read_sdc $::env(BMJ_ROOT)/syn/constraint.sdc
source $platform/setRC.tcl
estimate_parasitics -placement

set report $work/timing_placed.rpt
report_checks -path_delay max -group_path_count 50 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $report
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report

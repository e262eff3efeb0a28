# Slow-corner timing of one synthesized unit after OpenROAD repair_design
#
# The netlist is not placed, so there are no wires. repair_design only buffers
# nets against the library's slew, capacitance and fanout limits, which splits
# the RAM tile address and data nets that sta.tcl times unbuffered. The figure
# is a pre-placement estimate and says nothing about wire delay.
set unit $::env(BMJ_UNIT)
set work $::env(WORK_HOME)
set platform $::env(FLOW_HOME)/platforms/asap7
set results $work/results/asap7/$unit/base
set sizes {128x64 64x64 32x46}

read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach size $sizes {
  read_lef $platform/lef/fakeregfile_$size.lef
}
foreach lib [glob $platform/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*] {
  if {![string match *FAKE* $lib]} {
    read_liberty $lib
  }
}
foreach size $sizes {
  read_liberty $platform/lib/NLDM/fakeregfile_$size.lib
}
read_verilog $results/1_2_yosys.v
link_design $unit
read_sdc $::env(BMJ_ROOT)/syn/constraint.sdc
set_false_path -from [get_ports i_rst_n]

# Buffers are left unplaced. A core area is still needed by the resizer.
initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_max_fanout 32 [current_design]
repair_design

set report $work/timing_repair.rpt
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout} -digits 1 > $report
report_worst_slack -max -digits 1 >> $report
report_tns -digits 1 >> $report

// The testbench classes come out as over two hundred small C++ files, each
// loading a precompiled header of some 140 MB, so they compile in 8 groups
--output-groups 8
-f rtl/bmj_large.f
+incdir+dv/tb
+incdir+dv/top
+incdir+dv/cases
dv/tb/bmj_tb_if.sv
dv/tb/bmj_tb_pkg.sv
dv/tb/bmj_axi_checker.sv
dv/tb/bmj_tb_timer_check.sv
dv/coverage/bmj_cover.sv
dv/tb/bmj_tb_top.sv
dv/tb/bmj_pcap.cpp

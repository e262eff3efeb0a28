-f rtl/bmj_large.f
+incdir+dv/tb
+incdir+dv/top
+incdir+dv/cases
dv/tb/bmj_tb_if.sv
dv/tb/bmj_tb_pkg.sv
dv/tb/bmj_axi_checker.sv
dv/tb/bmj_tb_timer_check.sv
dv/tb/bmj_tb_top.sv
dv/tb/bmj_pcap.cpp

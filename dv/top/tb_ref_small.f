// The testbench classes come out as over two hundred small C++ files, each
// loading a precompiled header of some 140 MB, so they compile in 8 groups
--output-groups 8
+incdir+dv/tb
+incdir+dv/top
+incdir+dv/cases
+define+BMJ_REF_MODEL
-GDATA_W=64
-GN_CONN=1024
-GN_QP=16
-GN_RTAG=16
-GN_WBURST=32
-GN_LISTEN=16
-GN_RING=4
dv/tb/bmj_tb_if.sv
dv/tb/bmj_tb_pkg.sv
dv/tb/bmj_axi_checker.sv
dv/tb/bmj_ref_top.sv
dv/tb/bmj_tb_top.sv
dv/tb/bmj_pcap.cpp

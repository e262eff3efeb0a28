-GDATA_W=64
rtl/common/bmj_pkg.sv
rtl/host/bmj_host_pkg.sv
rtl/host/bmj_host_regs.sv
rtl/host/bmj_stats.sv
dv/unit/stats/tb_stats.sv

rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/host/bmj_stats_pkg.sv
rtl/host/bmj_stats_lane.sv
dv/unit/stats/tb_stats_lane.sv

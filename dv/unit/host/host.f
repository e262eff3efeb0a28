// The generated model takes about half the compile time at -O0 (174 against
// 325 processor seconds), and host_large still runs in about 13 seconds
--MAKEFLAGS OPT_FAST=-O0
rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_rr_arb.sv
rtl/host/bmj_host_pkg.sv
rtl/host/bmj_host_regs.sv
rtl/host/bmj_host_usclk.sv
rtl/host/bmj_host_irq.sv
rtl/host/bmj_host_fetch.sv
rtl/host/bmj_host_disp.sv
rtl/host/bmj_host_cpl.sv
rtl/host/bmj_host.sv
dv/unit/host/tb_host.sv

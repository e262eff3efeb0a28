rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/timer/bmj_timer_release.sv
rtl/timer/bmj_timer_wheel_ram.sv
rtl/timer/bmj_timer_wheel_scan.sv
rtl/timer/bmj_timer_wheel.sv
rtl/timer/bmj_timer.sv
dv/unit/timer/tb_timer.sv

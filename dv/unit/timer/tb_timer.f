// The model code at -O2 runs timer_unit in about a sixth less time than at
// -O1 (44 against 52 processor seconds)
--MAKEFLAGS OPT_FAST=-O2
rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/timer/bmj_timer_release_entry.sv
rtl/timer/bmj_timer_release_out.sv
rtl/timer/bmj_timer_release.sv
rtl/timer/bmj_timer_wheel_ram.sv
rtl/timer/bmj_timer_wheel_scan.sv
rtl/timer/bmj_timer_wheel_pkg.sv
rtl/timer/bmj_timer_wheel_decide.sv
rtl/timer/bmj_timer_wheel.sv
rtl/timer/bmj_timer_clock.sv
rtl/timer/bmj_timer.sv
dv/unit/timer/tb_timer.sv

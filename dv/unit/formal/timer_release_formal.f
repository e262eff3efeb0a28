rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/timer/bmj_timer_release_entry.sv
rtl/timer/bmj_timer_release_out.sv
rtl/timer/bmj_timer_release.sv
formal/bmj_timer_release_formal.sv
dv/unit/formal/tb_timer_release_formal.sv

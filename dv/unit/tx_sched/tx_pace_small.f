rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/tx/bmj_tx_sched_pkg.sv
rtl/tx/bmj_tx_sched_list.sv
rtl/tx/bmj_tx_sched_round.sv
rtl/tx/bmj_tx_sched_front.sv
rtl/tx/bmj_tx_sched_cal.sv
rtl/tx/bmj_tx_sched_paced.sv
rtl/tx/bmj_tx_sched_resv.sv
rtl/tx/bmj_tx_sched_apply.sv
rtl/tx/bmj_tx_sched.sv
rtl/tx/bmj_tx_gate.sv
-GDATA_W=64
dv/unit/tx_sched/tb_tx_pace.sv

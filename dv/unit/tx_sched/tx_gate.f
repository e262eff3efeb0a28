rtl/tx/bmj_tx_gate.sv
dv/unit/tx_sched/tb_tx_gate.sv

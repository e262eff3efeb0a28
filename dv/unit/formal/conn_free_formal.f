rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/ctx/bmj_conn_queue.sv
rtl/ctx/bmj_conn_free.sv
formal/bmj_conn_free_formal.sv
dv/unit/formal/tb_conn_free_formal.sv

rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_held_queue.sv
rtl/common/bmj_hash.sv
rtl/ctx/bmj_conn_queue.sv
rtl/ctx/bmj_conn_pkg.sv
rtl/ctx/bmj_conn_free.sv
rtl/ctx/bmj_conn_listen.sv
rtl/ctx/bmj_conn_release.sv
rtl/ctx/bmj_conn_syn.sv
rtl/ctx/bmj_conn_pend.sv
rtl/ctx/bmj_conn_lookup.sv
rtl/ctx/bmj_conn_cpl.sv
rtl/ctx/bmj_conn.sv
dv/unit/conn/tb_conn_syn.sv

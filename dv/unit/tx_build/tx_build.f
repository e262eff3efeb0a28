rtl/common/bmj_pkg.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_held_queue.sv
rtl/common/bmj_csum_tree.sv
rtl/tx/bmj_tx_sched_list.sv
rtl/tx/bmj_tx_sched_pkg.sv
rtl/tx/bmj_tx_build_pkg.sv
rtl/tx/bmj_tx_build_hdr.sv
rtl/tx/bmj_tx_build_piece.sv
rtl/tx/bmj_tx_build_ring_intake.sv
rtl/tx/bmj_tx_build_ring_out.sv
rtl/tx/bmj_tx_build_ring.sv
rtl/tx/bmj_tx_build_fetch.sv
rtl/tx/bmj_tx_build_seg.sv
rtl/tx/bmj_tx_build_acks.sv
rtl/tx/bmj_tx_build_lane.sv
rtl/tx/bmj_tx_gate.sv
rtl/tx/bmj_tx_build_out_pick.sv
rtl/tx/bmj_tx_build_out_patch.sv
rtl/tx/bmj_tx_build_out.sv
rtl/tx/bmj_tx_build.sv
dv/unit/tx_build/tb_tx_build.sv

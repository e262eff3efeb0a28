rtl/common/bmj_pkg.sv
rtl/common/bmj_ram_1r1w.sv
rtl/common/bmj_ram_1rw.sv
rtl/common/bmj_fifo.sv
rtl/common/bmj_held_queue.sv
rtl/common/bmj_rr_arb.sv
rtl/common/bmj_csum_tree.sv
rtl/common/bmj_ts_clock.sv
rtl/common/bmj_hash.sv
rtl/rx/bmj_rx_parse_pkg.sv
rtl/rx/bmj_rx_parse_csum.sv
rtl/rx/bmj_rx_parse_hdr.sv
rtl/rx/bmj_rx_parse_opts.sv
rtl/rx/bmj_rx_parse.sv
rtl/rx/bmj_lookup_cam.sv
rtl/rx/bmj_lookup_listen.sv
rtl/rx/bmj_lookup_engine.sv
rtl/rx/bmj_lookup.sv
rtl/rx/bmj_rx_place_pkg.sv
rtl/rx/bmj_rx_place_idq.sv
rtl/rx/bmj_rx_place_split.sv
rtl/rx/bmj_rx_place_wr.sv
rtl/rx/bmj_rx_place_bar.sv
rtl/rx/bmj_rx_place_word.sv
rtl/rx/bmj_rx_place_cpl.sv
rtl/rx/bmj_rx_place.sv
rtl/ctx/bmj_ctx_pkg.sv
rtl/ctx/bmj_ctx_fwd.sv
rtl/ctx/bmj_ctx.sv
rtl/ctx/bmj_cc_pkg.sv
rtl/ctx/bmj_cc_cbrt_table.sv
rtl/ctx/bmj_cc_cubic_k.sv
rtl/ctx/bmj_cc_cubic_target.sv
rtl/ctx/bmj_cc_dctcp.sv
rtl/ctx/bmj_cc_dctcp_cut.sv
rtl/ctx/bmj_cc_side.sv
rtl/ctx/bmj_cc.sv
rtl/ctx/bmj_rx_tcp_pkg.sv
rtl/ctx/bmj_rx_tcp_seg.sv
rtl/ctx/bmj_rx_tcp_ack.sv
rtl/ctx/bmj_rx_tcp_sack.sv
rtl/ctx/bmj_rx_tcp_wnd.sv
rtl/ctx/bmj_rx_tcp_wb.sv
rtl/ctx/bmj_rx_tcp_msg.sv
rtl/ctx/bmj_rx_tcp_state.sv
rtl/ctx/bmj_rx_tcp_event_kind.sv
rtl/ctx/bmj_rx_tcp_event.sv
rtl/ctx/bmj_rx_tcp_ecn.sv
rtl/ctx/bmj_rx_tcp.sv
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
rtl/tx/bmj_tx_compute_syn.sv
rtl/tx/bmj_tx_compute_sack.sv
rtl/tx/bmj_tx_compute_hole.sv
rtl/tx/bmj_tx_compute.sv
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
rtl/tx/bmj_tx_build_out_pick.sv
rtl/tx/bmj_tx_build_out_patch.sv
rtl/tx/bmj_tx_build_out.sv
rtl/tx/bmj_tx_build.sv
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
rtl/dma/bmj_dma_align.sv
rtl/dma/bmj_dma_rd.sv
rtl/dma/bmj_dma_wr.sv
rtl/dma/bmj_dma.sv
rtl/host/bmj_host_pkg.sv
rtl/host/bmj_host_regs.sv
rtl/host/bmj_host_usclk.sv
rtl/host/bmj_host_irq.sv
rtl/host/bmj_host_fetch.sv
rtl/host/bmj_host_disp.sv
rtl/host/bmj_host_cpl.sv
rtl/host/bmj_host.sv
rtl/host/bmj_exc.sv
rtl/host/bmj_stats.sv
rtl/host/bmj_stats_pkg.sv
rtl/host/bmj_stats_lane.sv
rtl/host/bmj_stats_conn.sv
rtl/top/bmj_top.sv

`verilator_config
// Waivers for Verilator -Wall, each with its reason. Partly unused signals are
// waived by file and name, so that no other signal of a file is covered.

// Packed message structs at a port carry every field of a message, and each
// consumer reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_side.sv" -match "Bits of signal are not used: 'i_cong'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_cpl.sv" -match "Bits of signal are not used: 'i_host_event'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_cpl.sv" -match "Bits of signal are not used: 'i_listen_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_cpl.sv" -match "Bits of signal are not used: 'i_lookup_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_cpl.sv" -match "Bits of signal are not used: 'i_report'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_lookup.sv" -match "Bits of signal are not used: 'i_delete'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_lookup.sv" -match "Bits of signal are not used: 'i_listen_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_pend.sv" -match "Bits of signal are not used: 'i_lookup_resp'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_syn.sv" -match "Bits of signal are not used: 'i_listener'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_ack.sv" -match "Bits of signal are not used: 'i_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_ack.sv" -match "Bits of signal are not used: 'i_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_ack.sv" -match "Bits of signal are not used: 'i_seg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_ack.sv" -match "Bits of signal are not used: 'i_txs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_ecn.sv" -match "Bits of signal are not used: 'i_flags'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'i_hs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'i_x_cong'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'i_x_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'i_x_tmpl'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_msg.sv" -match "Bits of signal are not used: 'i_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_msg.sv" -match "Bits of signal are not used: 'i_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_msg.sv" -match "Bits of signal are not used: 'i_tmpl'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'i_pre'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'i_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'i_seg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_state.sv" -match "Bits of signal are not used: 'i_x_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_wb.sv" -match "Bits of signal are not used: 'i_old_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_exc.sv" -match "Bits of signal are not used: 'i_rdd_meta'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_exc.sv" -match "Bits of signal are not used: 'i_wrr'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_cpl.sv" -match "Bits of signal are not used: 'i_wrr'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_fetch.sv" -match "Bits of signal are not used: 'i_rdd_meta'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats.sv" -match "Bits of signal are not used: 'i_state'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'i_ins'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'i_x_cong'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'i_x_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'i_x_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'i_x_tmpl'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_lookup_listen.sv" -match "Bits of signal are not used: 'i_cmd_key'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_lookup_listen.sv" -match "Bits of signal are not used: 'i_key'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_place_word.sv" -match "Bits of signal are not used: 'i_edge'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_place_word.sv" -match "Bits of signal are not used: 'i_post'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer_wheel_decide.sv" -match "Bits of signal are not used: 'i_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_fetch.sv" -match "Bits of signal are not used: 'i_rdd_meta'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_lane.sv" -match "Bits of signal are not used: 'i_barrier'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_out_patch.sv" -match "Bits of signal are not used: 'i_info'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_out_patch.sv" -match "Bits of signal are not used: 'i_pick'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_out_pick.sv" -match "Bits of signal are not used: 'i_info_ctrl'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_out_pick.sv" -match "Bits of signal are not used: 'i_info_data'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_ring_out.sv" -match "Bits of signal are not used: 'i_req'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute.sv" -match "Bits of signal are not used: 'i_rx2tx'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute.sv" -match "Bits of signal are not used: 'i_x_cong'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute.sv" -match "Bits of signal are not used: 'i_x_ev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute_hole.sv" -match "Bits of signal are not used: 'i_x_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute_sack.sv" -match "Bits of signal are not used: 'i_rxs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute_sack.sv" -match "Bits of signal are not used: 'i_txs'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_apply.sv" -match "Bits of signal are not used: 'i_msg'*"

// The register configuration struct reaches every unit whole, and each reads
// its own registers
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_state.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_exc.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_parse_hdr.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_lane.sv" -match "Bits of signal are not used: 'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_seg.sv" -match "Bits of signal are not used: 'i_cfg'*"

// Message structs held inside a unit, one by one

// The event's host, segment, timer and transmit parts, read for the fields of this stage
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp.sv" -match "Bits of signal are not used: 'host'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event.sv" -match "Bits of signal are not used: 'seg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'host'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'seg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'tmr'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_event_kind.sv" -match "Bits of signal are not used: 'txev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_state.sv" -match "Bits of signal are not used: 'seg'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_state.sv" -match "Bits of signal are not used: 'tmr'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_state.sv" -match "Bits of signal are not used: 'txev'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_compute.sv" -match "Bits of signal are not used: 'txev'*"
// The template in effect is read for its MSS, timestamps and receive window scale
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp.sv" -match "Bits of signal are not used: 'tmpl_src'*"
// The registered SYN, of which the ISS stage reads the tuple, options and sequence
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_syn.sv" -match "Bits of signal are not used: 'syn2_r'*"
// The DMA write issue reads a pending frame's address and lengths, and the completion its cookie, length and reason
lint_off -rule UNUSEDSIGNAL -file "*/bmj_exc.sv" -match "Bits of signal are not used: 'issue_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_exc.sv" -match "Bits of signal are not used: 'retire_entry'*"
// Completion entries are listed per queue pair, so the entry's own queue pair is not read back
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_cpl.sv" -match "Bits of signal are not used: 'req_r'*"
// An error or stale chunk goes to its release when it is taken, so the held copy's stale bit is not read
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_disp.sv" -match "Bits of signal are not used: 'chunk_r'*"
// The CONN_STATS completion takes the command's queue pair, connection, incarnation and cookie
lint_off -rule UNUSEDSIGNAL -file "*/bmj_stats_conn.sv" -match "Bits of signal are not used: 'c'*"
// The watched command of the simulation check is compared by operation, generation and deadline
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer.sv" -match "Bits of signal are not used: 'watch_cmd_r'*"
// The walk takes a whole slot list out of level 0, which holds no cancelled record, so it reads no list or state bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer_wheel.sv" -match "Bits of signal are not used: 'info_w_rd_data'*"
// The segment's slot travels in its own register and the ring entries are chosen already
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_piece.sv" -match "Bits of signal are not used: 'p1_map_r'*"
// The head entry is read for its end, queue pair and completion, not for its address or start
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_ring.sv" -match "Bits of signal are not used: 'head_entry'*"
// A queued INIT message gives the connection, incarnation and SND.NXT
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_ring_intake.sv" -match "Bits of signal are not used: 'snoop_head'*"
// The pacing step of an S1 result is taken from S1 and S1b directly
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched.sv" -match "Bits of signal are not used: 's2_in'*"
// The queued grant request is read for its grant and wire bytes
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_resv.sv" -match "Bits of signal are not used: 'head'*"

// Sums and differences of which only the carry or borrow is read, as a compare
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'beta_over'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'undo_over'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_wb.sv" -match "Bits of signal are not used: 'base_total'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_wb.sv" -match "Bits of signal are not used: 'base_over'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_wb.sv" -match "Bits of signal are not used: 'loss_over'*"
// The gap is compared with the 2^16 margin and 2^31 through its upper bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_syn.sv" -match "Bits of signal are not used: 'iss_gap'*"
// Only the time above the 2^20 ns catch-up distance is read besides the borrow
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_usclk.sv" -match "Bits of signal are not used: 'lo_diff_r'*"

// Carries that are zero wherever the sum is taken
// The RTO sum is taken only below RTO_MAX_US, so its carry is clear
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'rto_raw'*"
// The flight less the bytes acknowledged plus 10 SMSS is taken only when that is at most the flight
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'undo_capped'*"
// 179/256 of a 32-bit flight plus 3 SMSS stays below 2^40, and bits 7:0 are the division by 256
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'beta_inflated'*"
// These sums are taken only below cwnd or the growth count, so bit 32 is clear
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'est_total'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'credit_total'*"
// Bit 32 of the remainder needs the counter and one ACK's bytes (below the 2^30 window) to exceed cwnd or the growth count by 2^32
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'est_over'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'credit_left'*"
// The remainder of a restoring step is below 1,000 and fits without its top bit
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer_clock.sv" -match "Bits of signal are not used: 'div_left'*"

// Fixed-point products, normalized shifts and scaled sums, of which the kept bits are the result
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'fast_conv_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'diff_shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'cmss_shifted'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'b_squared'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'exponent_scaled'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'm_third_product'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_target.sv" -match "Bits of signal are not used: 'square'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_target.sv" -match "Bits of signal are not used: 'cube'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_target.sv" -match "Bits of signal are not used: 'bytes_sum'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_apply.sv" -match "Bits of signal are not used: 'rate_scaled'*"
// The Newton iterate stays at or below 1.0 in Q15, so the top bit of each product is clear
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'square'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'scaled'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'fourth'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'correction'*"
// The exponent's remainder after thirds is 0 to 2
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_k.sv" -match "Bits of signal are not used: 'exponent_rest'*"
// The fold XORs the low and high OUT_W bits of the CRC, which leaves its middle bits out
lint_off -rule UNUSEDSIGNAL -file "*/bmj_hash.sv" -match "Bits of signal are not used: 'crc'*"
// The rotation keeps the upper beat of the shifted pair
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_align.sv" -match "Bits of signal are not used: 'shifted'*"
// The beat count is the end lane rounded up to whole beats
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_rd.sv" -match "Bits of signal are not used: 'src_end'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_wr.sv" -match "Bits of signal are not used: 'src_end'*"

// Lengths and offsets within one segment, which fit their fields
// A received frame is at most 1,522 bytes, so its trim and placed lengths fit 11 and 16 bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'trim_front'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'len_from_nxt'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_tcp_seg.sv" -match "Bits of signal are not used: 'len_from_seq'*"
// A buffer edge is taken from these only when it lies inside the received segment
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_place_split.sv" -match "Bits of signal are not used: 'seg_off'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_place_split.sv" -match "Bits of signal are not used: 'seg_end'*"
// A piece lies within one segment of at most 9,000 bytes
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_piece.sv" -match "Bits of signal are not used: 'len'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_piece.sv" -match "Bits of signal are not used: 'off'*"

// Time inputs read at the unit's own granule or span
// TSval and the CUBIC epoch count in 1,024 us ticks
lint_off -rule UNUSEDSIGNAL -file "*/bmj_ts_clock.sv" -match "Bits of signal are not used: 'i_now_us'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc.sv" -match "Bits of signal are not used: 'i_now_us'*"
// The smoothed RTT is added in 1,024 us ticks (8,192 units of 1/8 us)
lint_off -rule UNUSEDSIGNAL -file "*/bmj_cc_cubic_target.sv" -match "Bits of signal are not used: 'i_srtt_us8'*"
// ISS takes 4 T modulo 2^32
lint_off -rule UNUSEDSIGNAL -file "*/bmj_conn_syn.sv" -match "Bits of signal are not used: 'i_now_us'*"
// Calendar slots are 16 ns wide
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_cal.sv" -match "Bits of signal are not used: 'i_walk_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_cal.sv" -match "Bits of signal are not used: 'i0_ns_r'*"
// A started frame names its booking by the low 20 bits of its start, unique across the ring
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_resv.sv" -match "Bits of signal are not used: 'i_started_ns'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_sched_resv.sv" -match "Bits of signal are not used: 'i_kind_ns'*"
// The look-ahead time is formed with a zero fraction, and only its nanoseconds are read
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_gate.sv" -match "Bits of signal are not used: 'look_r'*"

// Fields, registers and addresses with bits that carry nothing
// AXI responses are errors when bit 1 is set, and bit 0 only tells SLVERR from DECERR or OKAY from EXOKAY
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_rd.sv" -match "Bits of signal are not used: 'i_m_rresp'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_wr.sv" -match "Bits of signal are not used: 'i_m_bresp'*"
// Read IDs are tags, which fill only the low TAG_W bits in the small build
lint_off -rule UNUSEDSIGNAL -file "*/bmj_dma_rd.sv" -match "Bits of signal are not used: 'r_id_r'*"
// Register offsets are 4-byte aligned
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_regs.sv" -match "Bits of signal are not used: 'aw_addr_r'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_regs.sv" -match "Bits of signal are not used: 'rd1_addr_r'*"
// Ring bases are 32-byte (completion) and 64-byte (submission) aligned, and ring positions are 16 bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_cpl.sv" -match "Bits of signal are not used: 'base_lo'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_cpl.sv" -match "Bits of signal are not used: 'head_word'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_fetch.sv" -match "Bits of signal are not used: 'base_lo'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_fetch.sv" -match "Bits of signal are not used: 'tail_word'*"
// The merged register word is wider than the coalescing time's 24 bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_host_irq.sv" -match "Bits of signal are not used: 'word'*"
// The option parser reads the data offset and the option bytes of the TCP header
lint_off -rule UNUSEDSIGNAL -file "*/bmj_rx_parse_opts.sv" -match "Bits of signal are not used: 'i_tcp_hdr'*"
// An append takes entry 1 when entry 0 is busy, and the wheel adds none while both are (asserted in bmj_timer_wheel)
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer_release.sv" -match "Bits of signal are not used: 'next_busy'*"
// Both timer records of a connection share its barrier entry
lint_off -rule UNUSEDSIGNAL -file "*/bmj_timer_release_out.sv" -match "Bits of signal are not used: 'i_sweep_rec'*"
// The barrier's connection is below N_CONN, which the small build's scheduler IDs hold in 10 bits
lint_off -rule UNUSEDSIGNAL -file "*/bmj_tx_build_ring.sv" -match "Bits of signal are not used: 'barrier_conn'*"

// The large build's defaults in bmj_pkg are overridden by rtl/bmj_small.f, and
// the published pipeline latencies are sums that no single unit reads
lint_off -rule UNUSEDPARAM -file "*/bmj_pkg.sv" -match "*LARGE_*"
lint_off -rule UNUSEDPARAM -file "*/bmj_pkg.sv" -match "*RX_EVENT_DELAY*"

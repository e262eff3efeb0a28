// Receive part of the protocol compute
//
// Every pipeline event passes through here. In X1 the segment is measured
// against the receive space (bmj_rx_tcp_seg) and its ACK field against the
// send state (bmj_rx_tcp_ack), bmj_rx_tcp_event decides the new receive state
// and the messages, and bmj_rx_tcp_msg forms the results the transmit compute
// needs. bmj_rx_tcp_wb then forms the window, runs congestion control and the
// send limit in X2 and presents everything at W.
module bmj_rx_tcp
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_rx_tcp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
    input logic [US_HIGH_W-1:0] i_now_high,
    input logic i_x_valid,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input txs_t i_x_txs,
    input logic i_x_stale,
    input logic i_w_squash,
    output rx2tx_t o_rx2tx,
    output logic o_w_tmpl_we,
    output tmpl_t o_w_tmpl,
    output logic o_w_rxs_we,
    output rxs_t o_w_rxs,
    output logic o_w_cong_we,
    output cong_t o_w_cong,
    output logic o_place_valid,
    output place_cmd_t o_place,
    output logic o_rxbuf_valid,
    output rxbuf_post_t o_rxbuf,
    output logic o_tmr_valid,
    output tmr_cmd_t o_tmr_cmd,
    output logic o_retire_valid,
    output retire_t o_retire,
    output logic o_cpl_valid,
    output cpl_req_t o_cpl,
    output logic o_ins_valid,
    output lookup_cmd_t o_ins_cmd,
    output logic o_sched_valid,
    output sched_msg_t o_sched,
    output logic o_release_valid,
    output release_t o_release,
    output logic o_rst_valid,
    output rst_req_t o_rst,
    output logic o_ackst_valid,
    output ack_state_t o_ackst,
    output logic o_listen_valid,
    output listen_msg_t o_listen_msg,
    output logic o_x_dupack,
    output logic o_x_rto,
    output logic o_x_rto_spurious
);

  localparam int TS_TICK_SHIFT = 10;
  localparam int TS_W = TICK_W - TS_TICK_SHIFT;
  localparam int PERSIST_W = TICK_W + 16;
  localparam logic [15:0] TS_OPTION_BYTES = 16'd12;
  // Event decode
  rx_seg_t seg;
  host_event_t host;
  logic ev_rx;
  logic ev_host;
  logic ev_timer;
  logic ev_tx;
  logic live;
  logic alloc;
  inc_t new_inc;
  logic [15:0] eff_mss;
  logic [3:0] rcv_ws;
  seq_t snd_nxt;

  assign seg = i_x_ev.rx.seg;
  assign host = i_x_ev.host;
  assign ev_rx = i_x_valid && i_x_ev.kind == EV_RX;
  assign ev_host = i_x_valid && (i_x_ev.kind == EV_HOST || i_x_ev.kind == EV_CONN);
  assign ev_timer = i_x_valid && i_x_ev.kind == EV_TIMER;
  assign ev_tx = i_x_valid && i_x_ev.kind == EV_TX;
  assign alloc = ev_host && host.alloc && (host.op == OP_OFFLOAD || host.op == OP_CONNECT);
  assign live = i_x_valid && !i_x_stale && i_x_tmpl.in_use && !(ev_rx && !i_x_ev.rx.hit);
  assign new_inc = i_x_tmpl.inc + 1'b1;
  assign snd_nxt = i_x_txs.snd_nxt;

  // Connection setup
  hs_plan_t hs_plan;
  logic challenge_room;
  rxs_t event_rxs;
  logic seq_in_wnd;
  logic paws_fail;

  bmj_rx_tcp_state u_state (
      .i_cfg           (i_cfg),
      .i_x_ev          (i_x_ev),
      .i_x_tmpl        (i_x_tmpl),
      .i_x_rxs         (i_x_rxs),
      .i_ev_rx         (ev_rx),
      .i_ev_host       (ev_host),
      .i_ev_timer      (ev_timer),
      .i_ev_tx         (ev_tx),
      .i_alloc         (alloc),
      .i_live          (live),
      .i_new_inc       (new_inc),
      .i_snd_nxt       (snd_nxt),
      .i_seq_in_wnd    (seq_in_wnd),
      .i_paws_fail     (paws_fail),
      .i_challenge_room(challenge_room),
      .o_plan          (hs_plan)
  );

  assign event_rxs = hs_plan.establish ? hs_plan.rxs : i_x_rxs;

  // An event of a synchronized connection sees the stored template, because
  // only an allocation or a SYN-ACK changes it. The ACK field, the window
  // scale and the SACK scoreboard of such events take these, which keeps the
  // handshake's choice off their paths.
  logic [15:0] tmpl_mss;
  logic [3:0] tmpl_snd_ws;

  assign tmpl_mss = i_x_tmpl.ts_ok ? i_x_tmpl.mss - TS_OPTION_BYTES : i_x_tmpl.mss;
  assign tmpl_snd_ws = wscale_limit(i_x_tmpl.snd_wscale);

  always_comb begin
    tmpl_t tmpl_src;
    tmpl_src = i_x_tmpl;
    if (hs_plan.cc_init) begin
      tmpl_src = hs_plan.tmpl;
    end
    if (alloc) begin
      tmpl_src.mss = host.offload.mss;
      tmpl_src.ts_ok = host.offload.ts_ok;
      tmpl_src.rcv_wscale = host.offload.rcv_wscale;
      tmpl_src.snd_wscale = host.offload.snd_wscale;
    end
    eff_mss = tmpl_src.ts_ok ? tmpl_src.mss - TS_OPTION_BYTES : tmpl_src.mss;
    rcv_ws  = wscale_limit(tmpl_src.rcv_wscale);
  end

  // Sequence space and the out-of-order list
  seq_t data_end;
  logic acceptable;
  logic zero_wnd_ack_ok;
  logic ts_update;
  logic in_order;
  logic ooo_take;
  logic ooo_drop;
  logic hole_filled;
  seq_t place_seq;
  logic [15:0] place_len;
  logic [10:0] frame_off;
  seq_t data_rcv_nxt;
  logic fin_fits;
  logic [OOO_RANGES-1:0] ooo_valid_new;
  seq_range_t [OOO_RANGES-1:0] ooo_new;

  bmj_rx_tcp_seg u_seg (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_seg            (seg),
      .i_pre            (i_x_ev.pre),
      .i_rxs            (i_x_rxs),
      .i_ts_ok          (i_x_tmpl.ts_ok),
      .o_data_end       (data_end),
      .o_seq_in_wnd     (seq_in_wnd),
      .o_acceptable     (acceptable),
      .o_zero_wnd_ack_ok(zero_wnd_ack_ok),
      .o_paws_fail      (paws_fail),
      .o_ts_update      (ts_update),
      .o_in_order       (in_order),
      .o_ooo_take       (ooo_take),
      .o_ooo_drop       (ooo_drop),
      .o_hole_filled    (hole_filled),
      .o_place_seq      (place_seq),
      .o_place_len      (place_len),
      .o_frame_off      (frame_off),
      .o_rcv_nxt        (data_rcv_nxt),
      .o_fin_fits       (fin_fits),
      .o_ooo_valid      (ooo_valid_new),
      .o_ooo            (ooo_new)
  );

  // ACK field and SACK scoreboard
  logic [31:0] acked;
  logic ack_beyond;
  logic ack_new;
  logic ack_all;
  logic [31:0] wnd_scaled;
  logic wnd_update_ok;
  logic dup_candidate;
  logic fin_acked;
  logic recover_reached;
  logic [SACK_BLOCKS-1:0] sacked_valid_new;
  seq_range_t [SACK_BLOCKS-1:0] sacked_new;
  logic [SACK_BLOCKS-1:0] block_kept;
  logic [SACK_BLOCKS-1:0] held_kept;

  bmj_rx_tcp_ack u_ack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_seg            (seg),
      .i_pre            (i_x_ev.pre),
      .i_rxs            (i_x_rxs),
      .i_txs            (i_x_txs),
      .i_snd_ws         (tmpl_snd_ws),
      .i_sack_ok        (i_x_tmpl.sack_ok),
      .o_acked          (acked),
      .o_ack_beyond     (ack_beyond),
      .o_ack_new        (ack_new),
      .o_ack_all        (ack_all),
      .o_wnd_scaled     (wnd_scaled),
      .o_wnd_update_ok  (wnd_update_ok),
      .o_dup_candidate  (dup_candidate),
      .o_fin_acked      (fin_acked),
      .o_recover_reached(recover_reached),
      .o_sacked_valid   (sacked_valid_new),
      .o_sacked         (sacked_new),
      .o_block_kept     (block_kept),
      .o_held_kept      (held_kept)
  );

  // RTT sample from the timestamp echo, in units of 1,024 us. The clock
  // sent as TSval runs one unit ahead of the microsecond count.
  logic [ TS_W-1:0] rtt_ticks;
  logic [RTT_W-1:0] rtt_us;

  assign rtt_ticks = i_now_us[TICK_W-1:TS_TICK_SHIFT] + TS_W'(1) - seg.opts.tsecr[TS_W-1:0];
  assign rtt_us = (rtt_ticks >= TS_W'(1 << (RTT_W - TS_TICK_SHIFT))) ? '1 :
      {rtt_ticks[RTT_W-TS_TICK_SHIFT-1:0], {TS_TICK_SHIFT{1'b0}}};

  // The TSval clock, the same as the transmit compute's, so an RTO records
  // the value that frames leaving at that time carry
  logic [31:0] ts_clock;

  bmj_ts_clock #(
      .TICK_SHIFT(TS_TICK_SHIFT)
  ) u_ts_clock (
      .i_now_us  (i_now_us),
      .i_now_high(i_now_high),
      .o_ts_clock(ts_clock)
  );

  // Backed-off intervals
  logic [23:0] rto_backoff;
  logic [PERSIST_W-1:0] persist_raw;
  logic [TICK_W-1:0] persist_interval;

  assign rto_backoff = (i_x_cong.rto_us >= (i_cfg.rto_max_us >> 1)) ? i_cfg.rto_max_us :
      (i_x_cong.rto_us << 1);
  assign persist_raw = {{(PERSIST_W - 24) {1'b0}}, i_x_cong.rto_us} << i_x_rxs.persist_shift;
  assign persist_interval = (persist_raw > {{(PERSIST_W - 24) {1'b0}}, i_cfg.rto_max_us}) ?
      {8'd0, i_cfg.rto_max_us} : persist_raw[TICK_W-1:0];

  // Event decision
  tmpl_t tmpl_nxt;
  logic tmpl_we_nxt;
  rxs_t rxs_nxt;
  logic rxs_we_nxt;
  inc_t msg_inc_nxt;
  cc_req_t cc_nxt;
  logic place_valid_nxt;
  place_cmd_t place_nxt;
  logic rxbuf_valid_nxt;
  tmr_plan_t tmr_nxt;
  logic retire_valid_nxt;
  logic cpl_valid_nxt;
  cpl_req_t cpl_nxt;
  logic ins_valid_nxt;
  logic sched_valid_nxt;
  sched_op_e sched_op_nxt;
  ctrl_bits_t sched_ctrl_nxt;
  logic release_valid_nxt;
  logic rst_valid_nxt;
  rst_req_t rst_nxt;
  logic ack_now;
  logic dupack;
  logic required;
  logic rst_now;
  logic edge_update;
  logic challenge;
  logic sack_taken;
  logic lost_entry;

  // Challenge ACK limit (RFC 5961 section 7), one budget for the whole block.
  // The window is 1,024 us long, taken from bit 10 of the microsecond count.
  localparam int CHALLENGE_LIMIT = 64;
  localparam int CHALLENGE_WINDOW_BIT = 10;
  localparam int CHALLENGE_COUNT_W = $clog2(CHALLENGE_LIMIT + 1);

  logic [CHALLENGE_COUNT_W-1:0] challenge_count_r;
  logic challenge_window_r;

  assign challenge_room = int'(challenge_count_r) < CHALLENGE_LIMIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      challenge_count_r  <= '0;
      challenge_window_r <= 1'b0;
    end else begin
      challenge_window_r <= i_now_us[CHALLENGE_WINDOW_BIT];
      if (challenge_window_r != i_now_us[CHALLENGE_WINDOW_BIT]) begin
        challenge_count_r <= '0;
      end else if (challenge && challenge_room) begin
        challenge_count_r <= challenge_count_r + 1'b1;
      end
    end
  end

  bmj_rx_tcp_event u_event (
      .i_cfg(i_cfg),
      .i_now_us(i_now_us),
      .i_ts_clock(ts_clock),
      .i_x_ev(i_x_ev),
      .i_x_tmpl(i_x_tmpl),
      .i_x_rxs(event_rxs),
      .i_x_cong(i_x_cong),
      .i_ev_rx(ev_rx),
      .i_ev_host(ev_host),
      .i_ev_timer(ev_timer),
      .i_ev_tx(ev_tx),
      .i_alloc(alloc),
      .i_live(live),
      .i_new_inc(new_inc),
      .i_eff_mss(tmpl_mss),
      .i_snd_nxt(snd_nxt),
      .i_data_end(data_end),
      .i_seq_in_wnd(seq_in_wnd),
      .i_acceptable(acceptable),
      .i_zero_wnd_ack_ok(zero_wnd_ack_ok),
      .i_paws_fail(paws_fail),
      .i_ts_update(ts_update),
      .i_in_order(in_order),
      .i_ooo_take(ooo_take),
      .i_hole_filled(hole_filled),
      .i_place_seq(place_seq),
      .i_place_len(place_len),
      .i_frame_off(frame_off),
      .i_data_rcv_nxt(data_rcv_nxt),
      .i_fin_fits(fin_fits),
      .i_ooo_valid(ooo_valid_new),
      .i_ooo(ooo_new),
      .i_acked(acked),
      .i_ack_beyond(ack_beyond),
      .i_ack_new(ack_new),
      .i_ack_all(ack_all),
      .i_wnd_scaled(wnd_scaled),
      .i_wnd_update_ok(wnd_update_ok),
      .i_dup_candidate(dup_candidate),
      .i_fin_acked(fin_acked),
      .i_recover_reached(recover_reached),
      .i_sacked_valid(sacked_valid_new),
      .i_sacked(sacked_new),
      .i_rto_backoff(rto_backoff),
      .i_persist_interval(persist_interval),
      .i_challenge_room(challenge_room),
      .i_hs(hs_plan),
      .o_tmpl(tmpl_nxt),
      .o_tmpl_we(tmpl_we_nxt),
      .o_rxs(rxs_nxt),
      .o_rxs_we(rxs_we_nxt),
      .o_msg_inc(msg_inc_nxt),
      .o_cc(cc_nxt),
      .o_place_valid(place_valid_nxt),
      .o_place(place_nxt),
      .o_rxbuf_valid(rxbuf_valid_nxt),
      .o_tmr(tmr_nxt),
      .o_retire_valid(retire_valid_nxt),
      .o_cpl_valid(cpl_valid_nxt),
      .o_cpl(cpl_nxt),
      .o_ins_valid(ins_valid_nxt),
      .o_sched_valid(sched_valid_nxt),
      .o_sched_op(sched_op_nxt),
      .o_sched_ctrl(sched_ctrl_nxt),
      .o_release_valid(release_valid_nxt),
      .o_rst_valid(rst_valid_nxt),
      .o_rst(rst_nxt),
      .o_ack_now(ack_now),
      .o_dupack(dupack),
      .o_required(required),
      .o_rst_now(rst_now),
      .o_edge_update(edge_update),
      .o_challenge(challenge),
      .o_stat_dupack(o_x_dupack),
      .o_stat_rto(o_x_rto),
      .o_stat_rto_spurious(o_x_rto_spurious),
      .o_sack_taken(sack_taken),
      .o_lost_entry(lost_entry)
  );

  // Loss summary of the scoreboard this event writes
  sack_sum_t x2_sack_sum;
  logic x2_una_lost;

  bmj_rx_tcp_sack u_sack (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_blocks       (seg.opts.sack),
      .i_block_kept   (block_kept),
      .i_held         (i_x_rxs.sacked),
      .i_held_kept    (held_kept),
      .i_snd_una      (i_x_rxs.snd_una),
      .i_ack          (seg.ack),
      .i_ack_new      (ack_new),
      .i_smss         (tmpl_mss),
      .i_dupthresh    (i_cfg.dupack_threshold),
      .i_taken        (sack_taken),
      .i_written_valid(rxs_nxt.sacked_valid),
      .i_old_sum      (i_x_rxs.sack_sum),
      .o_sum          (x2_sack_sum),
      .o_una_lost     (x2_una_lost)
  );

  // ECN state of received segments
  logic ece_nxt;
  logic ecn_ack_now;
  logic ack_now_ecn;
  rxs_t rxs_ecn;

  bmj_rx_tcp_ecn u_ecn (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (ev_rx && live),
      .i_ecn_on     (i_x_tmpl.ecn_ok),
      .i_algo       (i_x_tmpl.cc_algo),
      .i_state      (i_x_rxs.state),
      .i_acceptable (acceptable),
      .i_paws_fail  (paws_fail),
      .i_ack_beyond (ack_beyond),
      .i_flags      (seg.flags),
      .i_payload_len(seg.payload_len),
      .i_ip_ecn     (seg.ip_ecn),
      .i_ece        (i_x_rxs.ece_pending),
      .o_ece        (ece_nxt),
      .o_ack_now    (ecn_ack_now)
  );

  assign ack_now_ecn = ack_now || (ecn_ack_now && !dupack);

  always_comb begin
    rxs_ecn = rxs_nxt;
    if (ev_rx && live) begin
      rxs_ecn.ece_pending = ece_nxt;
    end
    if (ecn_ack_now) begin
      rxs_ecn.ack_owed = '0;
    end
  end

  // Window, results and messages
  rxs_t rxs_out;
  rx2tx_t rx2tx_nxt;
  rx2tx_t rx2tx_out;
  rxbuf_post_t rxbuf_nxt;
  retire_t retire_nxt;
  lookup_cmd_t ins_nxt;
  sched_msg_t sched_nxt;
  release_t release_nxt;

  bmj_rx_tcp_msg u_msg (
      .i_valid      (i_x_valid),
      .i_ev         (i_x_ev),
      .i_tmpl       (i_x_tmpl),
      .i_rxs        (i_x_rxs),
      .i_rxs_nxt    (rxs_ecn),
      .i_cwnd       (i_x_cong.cwnd),
      .i_alloc      (alloc),
      .i_ring_init  (hs_plan.ring_init),
      .i_established(hs_plan.established),
      .i_options    (hs_plan.cpl.value1),
      .i_eff_mss    (eff_mss),
      .i_ack_now    (ack_now_ecn),
      .i_dupack     (dupack),
      .i_required   (required),
      .i_rst_now    (rst_now),
      .i_msg_inc    (msg_inc_nxt),
      .i_new_inc    (new_inc),
      .i_snd_nxt    (snd_nxt),
      .i_sched_op   (sched_op_nxt),
      .i_sched_ctrl (sched_ctrl_nxt),
      .o_rxs        (rxs_out),
      .o_rx2tx      (rx2tx_nxt),
      .o_rxbuf      (rxbuf_nxt),
      .o_retire     (retire_nxt),
      .o_ins        (ins_nxt),
      .o_sched      (sched_nxt),
      .o_release    (release_nxt)
  );

  // The STATE entry of an established connection leaves with the receive
  // ring message, so the ring writes it once its queue pair has room
  logic cpl_valid_out;
  logic rxbuf_valid_out;

  assign cpl_valid_out = cpl_valid_nxt && !hs_plan.established;
  assign rxbuf_valid_out = rxbuf_valid_nxt || hs_plan.established;

  // Timestamps as negotiated by this event, for the frames it sends
  always_comb begin
    rx2tx_out = rx2tx_nxt;
    rx2tx_out.ts_ok = tmpl_we_nxt ? tmpl_nxt.ts_ok : i_x_tmpl.ts_ok;
  end

  // X2 and W
  bmj_rx_tcp_wb u_wb (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_now_us       (i_now_us),
      .i_valid        (i_x_valid),
      .i_ev_rx        (ev_rx),
      .i_alloc        (alloc),
      .i_conn         (i_x_ev.conn),
      .i_msg_inc      (msg_inc_nxt),
      .i_old_rxs      (i_x_rxs),
      .i_edge_update  (edge_update),
      .i_rcv_ws       (rcv_ws),
      .i_ring_init    (hs_plan.ring_init),
      .i_rx2tx        (rx2tx_out),
      .i_tmpl_we      (tmpl_we_nxt),
      .i_tmpl         (tmpl_nxt),
      .i_rxs_we       (rxs_we_nxt),
      .i_rxs          (rxs_out),
      .i_cong         (i_x_cong),
      .i_mss          (eff_mss),
      .i_algo         (alloc ? host.offload.cc_algo : i_x_tmpl.cc_algo),
      .i_cc           (cc_nxt),
      .i_rtt_us       (rtt_us),
      .i_ack_hold     (ecn_ack_now),
      .i_place_valid  (place_valid_nxt),
      .i_place        (place_nxt),
      .i_rxbuf_valid  (rxbuf_valid_out),
      .i_rxbuf        (rxbuf_nxt),
      .i_tmr          (tmr_nxt),
      .i_retire_valid (retire_valid_nxt),
      .i_retire       (retire_nxt),
      .i_cpl_valid    (cpl_valid_out),
      .i_cpl          (cpl_nxt),
      .i_ins_valid    (ins_valid_nxt),
      .i_ins          (ins_nxt),
      .i_sched_valid  (sched_valid_nxt),
      .i_sched        (sched_nxt),
      .i_release_valid(release_valid_nxt),
      .i_release      (release_nxt),
      .i_rst_valid    (rst_valid_nxt),
      .i_rst          (rst_nxt),
      .i_w_squash     (i_w_squash),
      .i_x2_sack_sum  (x2_sack_sum),
      .i_lost_entry   (lost_entry),
      .i_x2_una_lost  (x2_una_lost),
      .o_rx2tx        (o_rx2tx),
      .o_w_tmpl_we    (o_w_tmpl_we),
      .o_w_tmpl       (o_w_tmpl),
      .o_w_rxs_we     (o_w_rxs_we),
      .o_w_rxs        (o_w_rxs),
      .o_w_cong_we    (o_w_cong_we),
      .o_w_cong       (o_w_cong),
      .o_place_valid  (o_place_valid),
      .o_place        (o_place),
      .o_rxbuf_valid  (o_rxbuf_valid),
      .o_rxbuf        (o_rxbuf),
      .o_tmr_valid    (o_tmr_valid),
      .o_tmr_cmd      (o_tmr_cmd),
      .o_retire_valid (o_retire_valid),
      .o_retire       (o_retire),
      .o_cpl_valid    (o_cpl_valid),
      .o_cpl          (o_cpl),
      .o_ins_valid    (o_ins_valid),
      .o_ins_cmd      (o_ins_cmd),
      .o_sched_valid  (o_sched_valid),
      .o_sched        (o_sched),
      .o_release_valid(o_release_valid),
      .o_release      (o_release),
      .o_rst_valid    (o_rst_valid),
      .o_rst          (o_rst),
      .o_ackst_valid  (o_ackst_valid),
      .o_ackst        (o_ackst)
  );

  // Listener messages: a SYN on a listener, the end of a TIME_WAIT connection
  // that bmj_conn asked for, or a passive connection leaving SYN_RCVD. They
  // leave at W like every other message, and a failed checksum drops them.
  logic listen_syn;
  logic listen_leave;
  logic tw_syn;
  logic tw_done;
  logic tw_seq_new;
  logic tw_ts_new;
  listen_msg_t listen_nxt;
  logic x2_listen_valid_r;
  logic w_listen_valid_r;
  listen_msg_t x2_listen_r;

  assign tw_syn = live && i_x_rxs.state == TCP_TIME_WAIT;
  assign listen_syn = ev_rx && (!live || tw_syn) && i_x_ev.rx.listen_hit && seg.flags.syn &&
      !seg.flags.ack && !seg.flags.rst;
  assign listen_leave = live && !alloc && i_x_rxs.passive && i_x_rxs.state == TCP_SYN_RCVD &&
      rxs_we_nxt && rxs_nxt.state != TCP_SYN_RCVD;
  assign tw_done = ev_host && host.op == OP_ABORT && host.reopen;

  // A new SYN by RFC 6191 section 2, with the timestamp rule only when both
  // connections use timestamps
  assign tw_seq_new = seq_lt(i_x_rxs.rcv_nxt, seg.seq);
  assign tw_ts_new = (i_x_tmpl.ts_ok && seg.opts.ts_present) ?
      (seq_lt(i_x_rxs.ts_recent, seg.opts.tsval) ||
       (seg.opts.tsval == i_x_rxs.ts_recent && tw_seq_new)) : tw_seq_new;

  always_comb begin
    listen_nxt = '0;
    listen_nxt.syn = listen_syn;
    listen_nxt.hit = i_x_ev.rx.hit;
    listen_nxt.reopen = tw_syn;
    listen_nxt.new_ts = !tw_syn || tw_ts_new;
    listen_nxt.new_seq = !tw_syn || tw_seq_new;
    listen_nxt.reopen_done = tw_done;
    listen_nxt.reopen_ended = tw_done && tw_syn;
    listen_nxt.conn = i_x_ev.conn;
    listen_nxt.inc = i_x_ev.inc;
    listen_nxt.snd_nxt = snd_nxt;
    listen_nxt.listen_idx = listen_syn ? i_x_ev.rx.listen_idx : i_x_rxs.listen_idx;
    listen_nxt.listen_gen = i_x_rxs.listen_gen;
    listen_nxt.tuple = seg.tuple;
    listen_nxt.remote_mac = seg.remote_mac;
    listen_nxt.vlan_present = seg.vlan_present;
    listen_nxt.vlan_tci = seg.vlan_tci;
    listen_nxt.seq = seg.seq;
    listen_nxt.wnd = seg.wnd;
    listen_nxt.ece = seg.flags.ece;
    listen_nxt.cwr = seg.flags.cwr;
    listen_nxt.mss_present = seg.opts.mss_present;
    listen_nxt.mss = seg.opts.mss;
    listen_nxt.ws_present = seg.opts.ws_present;
    listen_nxt.ws = seg.opts.ws;
    listen_nxt.sack_ok = seg.opts.sack_ok;
    listen_nxt.ts_present = seg.opts.ts_present;
    listen_nxt.tsval = seg.opts.tsval;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_listen_valid_r <= 1'b0;
      w_listen_valid_r  <= 1'b0;
    end else begin
      x2_listen_valid_r <= listen_syn || listen_leave || tw_done;
      w_listen_valid_r  <= x2_listen_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_listen_r  <= listen_nxt;
    o_listen_msg <= x2_listen_r;
  end

  assign o_listen_valid = w_listen_valid_r && !i_w_squash;

`ifndef SYNTHESIS
  // Every receive event yields exactly one placement command two cycles later
  a_place_per_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && i_x_ev.kind == EV_RX) |-> ##2 o_place_valid);

  // The event that takes a FIN marks its placement, whose edge is the FIN's
  // own sequence number
  a_fin_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && ev_rx && place_nxt.fin) |->
      (rxs_we_nxt && rxs_nxt.fin_rcvd && !i_x_rxs.fin_rcvd &&
       place_nxt.rcv_nxt == rxs_nxt.fin_seq && place_nxt.rcv_nxt + 32'd1 == rxs_nxt.rcv_nxt));

  a_fin_taken_placed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && ev_rx && rxs_we_nxt && rxs_nxt.fin_rcvd && !i_x_rxs.fin_rcvd) |->
      place_nxt.fin);

  a_ooo_above_rcv_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && rxs_we_nxt && rxs_nxt.ooo_valid[0]) |->
      seq_lt(
      rxs_nxt.rcv_nxt, rxs_nxt.ooo[0].left
  ));

  a_fifth_range_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ev_rx && live && ooo_drop) |->
      (place_nxt.len == '0 && rxs_nxt.ooo_valid == i_x_rxs.ooo_valid && rxs_nxt.ooo == i_x_rxs.ooo));

  // The event that establishes the connection writes exactly that STATE
  // entry, and at most an opening of the ring beside it
  a_established_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_plan.established |-> (cpl_valid_nxt && cpl_nxt == hs_plan.cpl &&
      cpl_nxt.kind == CQ_STATE && cpl_nxt.status == ST_OK && cpl_nxt.value0 == 32'd3));

  a_established_marked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && cpl_valid_nxt && cpl_nxt.kind == CQ_STATE && cpl_nxt.value0 == 32'd3) |->
      hs_plan.established);

  a_established_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_plan.established |-> !(rxbuf_valid_nxt && !rxbuf_nxt.init));

  a_established_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hs_plan.established |-> (rxbuf_nxt.conn == cpl_nxt.conn && rxbuf_nxt.inc == cpl_nxt.inc &&
      rxbuf_nxt.qp == cpl_nxt.qp && rxbuf_nxt.established &&
      rxbuf_nxt.options == cpl_nxt.value1));

  a_snd_una_not_past_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> seq_le(
      o_retire.snd_una, $past(i_x_txs.snd_nxt, 2)
  ));
`endif

endmodule

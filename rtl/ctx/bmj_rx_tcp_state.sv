// Connection setup in the receive compute (X1)
//
// We decide the events of a connection that is not yet synchronized: the
// allocation of a CONNECT or of a SYN on a listener, the SYN or SYN-ACK
// request once the insert is done, SYN retry expiries, and segments in
// SYN_SENT and SYN_RCVD (RFC 9293 section 3.10.7.3). A CLOSE taken during the
// handshake makes it end in FIN_WAIT_1. An ACK that completes a SYN_RCVD
// handshake is only marked here, and the event goes on as in ESTABLISHED, so
// data on that ACK is handled as on any later segment.
module bmj_rx_tcp_state
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_rx_tcp_pkg::*;
(
    input cfg_t i_cfg,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input logic i_ev_rx,
    input logic i_ev_host,
    input logic i_ev_timer,
    input logic i_ev_tx,
    input logic i_alloc,
    input logic i_live,
    input inc_t i_new_inc,
    input seq_t i_snd_nxt,
    input logic i_seq_in_wnd,
    input logic i_paws_fail,
    input logic i_challenge_room,
    output hs_plan_t o_plan
);

  localparam logic [15:0] MSS_DEFAULT_V4 = 16'd536;
  localparam logic [15:0] MSS_DEFAULT_V6 = 16'd1220;
  localparam logic [31:0] STATE_ESTABLISHED = 32'd3;
  localparam int BACKOFF_W = 24 + 16;

  rx_seg_t seg;
  host_event_t host;
  tmr_event_t tmr;
  tx_event_t txev;

  assign seg  = i_x_ev.rx.seg;
  assign host = i_x_ev.host;
  assign tmr  = i_x_ev.tmr;
  assign txev = i_x_ev.tx;

  // SYN retry timeout: SYN_RTO doubled per retry, limited to RTO_MAX
  logic [3:0] retries_next;
  logic [BACKOFF_W-1:0] backoff_raw;
  logic [TICK_W-1:0] retry_interval;

  assign retries_next = (i_x_rxs.retries == '1) ? i_x_rxs.retries : i_x_rxs.retries + 1'b1;
  assign backoff_raw = {16'd0, i_cfg.syn_rto_us} << retries_next;
  assign retry_interval = (backoff_raw > {16'd0, i_cfg.rto_max_us}) ? {8'd0, i_cfg.rto_max_us} :
      backoff_raw[TICK_W-1:0];

  // Options of the peer's SYN or SYN-ACK against what we offered
  logic [15:0] peer_mss;
  logic [15:0] neg_mss;
  logic neg_ws;
  logic [3:0] peer_ws;
  tmpl_t neg_tmpl;
  logic [31:0] neg_value;

  assign peer_mss = seg.opts.mss_present ? seg.opts.mss :
      (i_x_tmpl.v6 ? MSS_DEFAULT_V6 : MSS_DEFAULT_V4);
  assign neg_mss = (peer_mss < i_x_tmpl.mss) ? peer_mss : i_x_tmpl.mss;
  assign neg_ws = seg.opts.ws_present;
  assign peer_ws = wscale_limit(seg.opts.ws);

  always_comb begin
    neg_tmpl = i_x_tmpl;
    neg_tmpl.mss = neg_mss;
    neg_tmpl.snd_wscale = neg_ws ? peer_ws : 4'd0;
    neg_tmpl.rcv_wscale = neg_ws ? i_x_tmpl.rcv_wscale : 4'd0;
    neg_tmpl.ts_ok = i_x_tmpl.ts_ok && seg.opts.ts_present;
    neg_tmpl.sack_ok = i_x_tmpl.sack_ok && seg.opts.sack_ok;
    // ECN setup: ECE alone in a SYN-ACK, ECE with CWR in a SYN (RFC 3168 section 6.1.1)
    neg_tmpl.ecn_ok = i_x_tmpl.ecn_ok && seg.flags.ece && (seg.flags.ack != seg.flags.cwr);
  end

  // Negotiated options as reported in value 1 of the STATE entry
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the option fields of the template are reported
  function automatic logic [31:0] options_value(input tmpl_t t);
    logic [31:0] v;
    v = '0;
    v[2] = t.ts_ok;
    v[3] = t.sack_ok;
    v[4] = t.ecn_ok;
    v[11:8] = t.snd_wscale;
    v[15:12] = t.rcv_wscale;
    v[31:16] = t.mss;
    return v;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign neg_value = options_value(neg_tmpl);

  // Segment checks in the synchronizing states
  logic ack_ok;
  logic syn_repeat;
  tcp_state_e open_state;
  logic ptimer_syn;
  logic sync_state;

  assign ack_ok = seg.flags.ack && seg.ack == i_snd_nxt;
  assign open_state = i_x_rxs.close_requested ? TCP_FIN_WAIT_1 : TCP_ESTABLISHED;
  assign syn_repeat = i_x_ev.pre.seq_next == i_x_rxs.rcv_nxt;
  assign sync_state = i_x_rxs.state == TCP_SYN_SENT || i_x_rxs.state == TCP_SYN_RCVD;
  assign ptimer_syn = tmr.which == TMR_PROTO && i_x_rxs.ptimer_armed &&
      i_x_rxs.ptimer_kind == PT_SYN && tmr.gen == i_x_rxs.ptimer_gen &&
      tmr.deadline_us == i_x_rxs.ptimer_deadline;

  always_comb begin
    o_plan = '0;
    o_plan.tmpl = i_x_tmpl;
    o_plan.rxs = i_x_rxs;
    o_plan.cpl.kind = CQ_STATE;
    o_plan.cpl.status = ST_OK;
    o_plan.cpl.qp = i_x_tmpl.qp;
    o_plan.cpl.conn = i_x_ev.conn;
    o_plan.cpl.inc = i_x_ev.inc;
    o_plan.rst.tuple = seg.tuple;
    o_plan.rst.remote_mac = seg.remote_mac;
    o_plan.rst.vlan_present = seg.vlan_present;
    o_plan.rst.vlan_tci = seg.vlan_tci;
    o_plan.rst.seq = seg.ack;

    // CONNECT allocation: SYN_SENT with the ISS consumed by the SYN. The
    // template holds the requested options until the SYN-ACK decides them.
    // A passive open comes with the options bmj_conn negotiated from the SYN
    // and starts in SYN_RCVD, its ISS taken by the SYN-ACK.
    if (i_alloc && host.op == OP_CONNECT) begin
      o_plan.connect = 1'b1;
      o_plan.tmpl = tmpl_from_offload(host, i_new_inc);
      o_plan.rxs = '0;
      o_plan.rxs.state = TCP_SYN_SENT;
      o_plan.rxs.ack_version = i_x_rxs.ack_version;
      o_plan.rxs.snd_una = host.offload.snd_nxt;
      o_plan.rxs.snd_wl2 = host.offload.snd_nxt;
      o_plan.rxs.recover = host.offload.snd_nxt;
      o_plan.rxs.ptimer_kind = PT_NONE;
      o_plan.rxs.ptimer_gen = i_x_rxs.ptimer_gen;
      o_plan.rxs.dtimer_gen = i_x_rxs.dtimer_gen;
      if (host.passive) begin
        o_plan.rxs.state = TCP_SYN_RCVD;
        o_plan.rxs.passive = 1'b1;
        o_plan.rxs.listen_idx = host.listen_idx;
        o_plan.rxs.listen_gen = host.listen_gen;
        o_plan.rxs.rcv_nxt = host.offload.rcv_nxt;
        o_plan.rxs.rcv_edge = host.offload.rcv_nxt;
        o_plan.rxs.posted_edge = host.offload.rcv_nxt;
        o_plan.rxs.ts_recent = host.offload.ts_recent;
        o_plan.rxs.snd_wnd = host.offload.snd_wnd;
        o_plan.rxs.snd_wl1 = host.offload.rcv_nxt - 1'b1;
      end else begin
        o_plan.tmpl.snd_wscale = '0;
      end

      // Insert done: the first SYN, or the first SYN-ACK of a passive open
    end else if (i_ev_host && i_live && host.op == OP_CONNECT && !host.alloc) begin
      o_plan.take = 1'b1;
      if (i_x_rxs.state == TCP_SYN_SENT || (i_x_rxs.state == TCP_SYN_RCVD && i_x_rxs.passive)) begin
        o_plan.syn = 1'b1;
        o_plan.arm = 1'b1;
        o_plan.interval_us = {8'd0, i_cfg.syn_rto_us};
        o_plan.rxs.retries = '0;
        o_plan.rxs.syn_again = host.syn_again;
      end

      // A SYN-ACK is being built that another must follow, or one owed after
      // the handshake ended. The transmit compute leaves the request of the
      // first standing, so the marks are cleared here.
    end else if (i_ev_tx && i_live && txev.ctrl.syn &&
                 (i_x_rxs.synack_owed || i_x_rxs.syn_again)) begin
      o_plan.take = 1'b1;
      o_plan.rxs.synack_owed = 1'b0;
      o_plan.rxs.syn_again = 1'b0;

      // A POST_RECV before the receive sequence space is known is refused.
      // Its buffer already holds a ring reservation, which we drop by opening
      // the ring again, because the ring holds no buffer yet.
    end else if (i_ev_host && i_live && host.op == OP_POST_RECV && sync_state) begin
      o_plan.take = 1'b1;
      o_plan.ring_init = 1'b1;
      o_plan.cpl_valid = 1'b1;
      o_plan.cpl.kind = CQ_CMD;
      o_plan.cpl.status = ST_WRONG_STATE;
      o_plan.cpl.value1 = 32'(host.op);
      o_plan.cpl.qp = host.qp;
      o_plan.cpl.cookie = host.cookie;
      o_plan.cpl.conn = host.conn;
      o_plan.cpl.inc = host.inc;

      // SYN or SYN-ACK retry
    end else if (i_ev_timer && i_live && ptimer_syn) begin
      o_plan.take = 1'b1;
      o_plan.rxs.ptimer_armed = 1'b0;
      o_plan.rxs.ptimer_kind = PT_NONE;
      if (sync_state) begin
        if (i_x_rxs.retries >= i_cfg.syn_retries) begin
          o_plan.close = 1'b1;
          o_plan.cpl_valid = !i_x_rxs.passive;
          o_plan.cpl.status = ST_TIMEOUT;
        end else begin
          o_plan.syn = 1'b1;
          o_plan.arm = 1'b1;
          o_plan.interval_us = retry_interval;
          o_plan.rxs.retries = retries_next;
        end
      end

      // SYN_SENT (RFC 9293 section 3.10.7.3)
    end else if (i_ev_rx && i_live && i_x_rxs.state == TCP_SYN_SENT) begin
      o_plan.take = 1'b1;
      if (seg.flags.ack && !ack_ok) begin
        o_plan.rst_valid = !seg.flags.rst;
      end else if (seg.flags.rst) begin
        if (ack_ok) begin
          o_plan.close = 1'b1;
          o_plan.cpl_valid = 1'b1;
          o_plan.cpl.status = ST_RESET;
        end
      end else if (seg.flags.syn) begin
        o_plan.tmpl = neg_tmpl;
        o_plan.tmpl_we = 1'b1;
        o_plan.cc_init = 1'b1;
        o_plan.ring_init = 1'b1;
        o_plan.rxs.rcv_nxt = i_x_ev.pre.seq_next;
        o_plan.rxs.rcv_edge = i_x_ev.pre.seq_next;
        o_plan.rxs.posted_edge = i_x_ev.pre.seq_next;
        o_plan.rxs.ts_recent = neg_tmpl.ts_ok ? seg.opts.tsval : '0;
        if (ack_ok) begin
          // The SYN's window is never scaled (RFC 7323 section 2.2)
          o_plan.rxs.state = open_state;
          o_plan.rxs.snd_una = seg.ack;
          o_plan.rxs.snd_wnd = {16'd0, seg.wnd};
          o_plan.rxs.snd_wl1 = seg.seq;
          o_plan.rxs.snd_wl2 = seg.ack;
          o_plan.rxs.recover = seg.ack;
          o_plan.rxs.retries = '0;
          o_plan.ack_now = 1'b1;
          o_plan.limit = 1'b1;
          o_plan.cancel = i_x_rxs.ptimer_armed;
          o_plan.cpl_valid = 1'b1;
          o_plan.established = 1'b1;
          o_plan.cpl.value0 = STATE_ESTABLISHED;
          o_plan.cpl.value1 = neg_value;
        end else begin
          // Simultaneous open: our SYN is answered by a SYN-ACK with the same ISS.
          // The window edges sit below the final ACK, so that ACK's window is taken.
          o_plan.rxs.state = TCP_SYN_RCVD;
          o_plan.rxs.snd_wl1 = seg.seq;
          o_plan.rxs.snd_wl2 = i_x_rxs.snd_una;
          o_plan.rxs.retries = '0;
          o_plan.rxs.synack_owed = 1'b1;
          o_plan.syn = 1'b1;
        end
      end

      // SYN_RCVD: the SYN-ACK of a simultaneous open, then PAWS, the sequence
      // test, SYNs and the ACK as in RFC 9293 section 3.10.7.4. Only a PAWS
      // failure gets a bare ACK, and every other answer is the SYN-ACK,
      // because a bare ACK at the ISS would reach a peer in SYN_SENT as an ACK
      // without a SYN. A challenge (RFC 5961 sections 3.2 and 4) counts
      // against the limit and is dropped over it.
    end else if (i_ev_rx && i_live && i_x_rxs.state == TCP_SYN_RCVD) begin
      o_plan.take = 1'b1;
      if (seg.flags.rst) begin
        if (seg.seq == i_x_rxs.rcv_nxt) begin
          o_plan.close = 1'b1;
          o_plan.cpl_valid = !i_x_rxs.passive;
          o_plan.cpl.status = ST_RESET;
        end else if (i_seq_in_wnd) begin
          o_plan.syn = i_challenge_room;
          o_plan.challenge = 1'b1;
        end
      end else if (seg.flags.syn && ack_ok && syn_repeat) begin
        o_plan.rxs.state = open_state;
        o_plan.rxs.snd_una = seg.ack;
        o_plan.rxs.snd_wnd = {16'd0, seg.wnd};
        o_plan.rxs.snd_wl1 = seg.seq;
        o_plan.rxs.snd_wl2 = seg.ack;
        o_plan.rxs.recover = seg.ack;
        o_plan.rxs.retries = '0;
        o_plan.limit = 1'b1;
        o_plan.cancel = i_x_rxs.ptimer_armed;
        o_plan.cpl_valid = 1'b1;
        o_plan.established = 1'b1;
        o_plan.cpl.value0 = STATE_ESTABLISHED;
        o_plan.cpl.value1 = options_value(i_x_tmpl);
      end else if (seg.flags.syn) begin
        o_plan.syn = syn_repeat || i_challenge_room;
        o_plan.challenge = !syn_repeat;
      end else if (i_paws_fail) begin
        // An old timestamp does not complete the handshake (RFC 7323 section 5.3)
        o_plan.dupack   = 1'b1;
        o_plan.required = 1'b1;
      end else if (seg.seq != i_x_rxs.rcv_nxt && !i_seq_in_wnd) begin
        // Outside the window, which stays closed in SYN_RCVD but for RCV.NXT.
        // This comes ahead of the ACK check, so an old segment whose ACK we
        // never sent gets no RST.
        o_plan.syn = 1'b1;
      end else if (seg.flags.ack && !ack_ok) begin
        o_plan.rst_valid = 1'b1;
      end else if (ack_ok && seg.seq == i_x_rxs.rcv_nxt) begin
        // The protocol timer is relabelled so that the ACK's own handling cancels it
        o_plan.take = 1'b0;
        o_plan.establish = 1'b1;
        o_plan.rxs.state = open_state;
        o_plan.rxs.retries = '0;
        o_plan.rxs.syn_again = 1'b0;
        o_plan.rxs.ptimer_kind = i_x_rxs.ptimer_armed ? PT_RTX : PT_NONE;
        o_plan.cpl_valid = 1'b1;
        o_plan.established = 1'b1;
        o_plan.cpl.value0 = STATE_ESTABLISHED;
        o_plan.cpl.value1 = options_value(i_x_tmpl);
      end
    end
  end

endmodule

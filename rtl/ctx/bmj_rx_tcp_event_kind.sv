// Event decision of the receive compute by event kind (X1)
//
// We decide a segment of a synchronized connection, a transmit event, a timer
// expiry or a host command, starting from the default messages that
// bmj_rx_tcp_event passes in. Segments are checked and acted on in the order
// of RFC 9293 section 3.10.7.4. bmj_rx_tcp_event takes these results for every
// event that is no allocation, no connection setup and no segment for a
// missing connection.
module bmj_rx_tcp_event_kind
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_rx_tcp_pkg::*;
(
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
    input logic [31:0] i_ts_clock,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input logic i_ev_rx,
    input logic i_ev_host,
    input logic i_ev_timer,
    input logic i_ev_tx,
    input logic i_live,
    input logic [15:0] i_eff_mss,
    input seq_t i_snd_nxt,
    input seq_t i_data_end,
    input logic i_seq_in_wnd,
    input logic i_acceptable,
    input logic i_zero_wnd_ack_ok,
    input logic i_paws_fail,
    input logic i_ts_update,
    input logic i_in_order,
    input logic i_ooo_take,
    input logic i_hole_filled,
    input seq_t i_place_seq,
    input logic [15:0] i_place_len,
    input logic [10:0] i_frame_off,
    input seq_t i_data_rcv_nxt,
    input logic i_fin_fits,
    input logic [OOO_RANGES-1:0] i_ooo_valid,
    input seq_range_t [OOO_RANGES-1:0] i_ooo,
    input logic i_ack_beyond,
    input logic i_ack_new,
    input logic i_ack_all,
    input logic [31:0] i_wnd_scaled,
    input logic i_wnd_update_ok,
    input logic i_dup_candidate,
    input logic i_fin_acked,
    input logic i_recover_reached,
    input logic [SACK_BLOCKS-1:0] i_sacked_valid,
    input seq_range_t [SACK_BLOCKS-1:0] i_sacked,
    input hs_plan_t i_hs,
    input cc_req_t i_cc,
    input place_cmd_t i_place,
    input cpl_req_t i_cpl,
    output rxs_t o_rxs,
    output logic o_rxs_we,
    output cc_req_t o_cc,
    output place_cmd_t o_place,
    output logic o_rxbuf_valid,
    output logic o_retire_valid,
    output logic o_cpl_valid,
    output cpl_req_t o_cpl,
    output logic o_sched_valid,
    output sched_op_e o_sched_op,
    output ctrl_bits_t o_sched_ctrl,
    output logic o_ack_now,
    output logic o_dupack,
    output logic o_required,
    output logic o_rst_now,
    output logic o_edge_update,
    output logic o_challenge,
    output logic o_stat_dupack,
    output logic o_stat_rto,
    output logic o_stat_rto_spurious,
    output logic o_sack_taken,
    output logic o_lost_entry,
    output logic o_go_closed,
    output logic o_go_time_wait,
    output logic o_arm_rtx,
    output logic o_rearm_rto,
    output logic o_arm_persist,
    output logic o_arm_keepalive,
    output logic [TICK_W-1:0] o_keepalive_interval,
    output logic o_cancel_proto,
    output logic o_delack_wanted,
    output logic o_new_epoch,
    output logic [1:0] o_ack_owed,
    output logic [3:0] o_retries
);

  localparam logic [31:0] CQ_VALUE_CLOSED = 32'd2;

  // Event fields
  rx_seg_t seg;
  host_event_t host;
  tmr_event_t tmr;
  tx_event_t txev;
  seq_t snd_una;

  assign seg = i_x_ev.rx.seg;
  assign host = i_x_ev.host;
  assign tmr = i_x_ev.tmr;
  assign txev = i_x_ev.tx;
  assign snd_una = i_x_rxs.snd_una;

  // A SYN in TIME_WAIT that a listener would take (RFC 6191 section 2), with
  // the timestamp rule when both connections use timestamps
  logic tw_seq_new;
  logic tw_syn_new;

  assign tw_seq_new = seq_lt(i_x_rxs.rcv_nxt, seg.seq);
  assign tw_syn_new = (i_x_tmpl.ts_ok && seg.opts.ts_present) ?
      (seq_lt(i_x_rxs.ts_recent, seg.opts.tsval) ||
       (seg.opts.tsval == i_x_rxs.ts_recent && tw_seq_new)) : tw_seq_new;

  // Window field before and after a posted buffer
  // An update whose field equals the one already advertised is a duplicate ACK
  // to the peer, so a small buffer that leaves the field as it was sends nothing.
  seq_t post_free_before;
  seq_t post_free_after;
  logic post_field_moves;

  assign post_free_before = i_x_rxs.posted_edge - i_x_rxs.rcv_nxt;
  assign post_free_after = post_free_before + host.len;
  assign post_field_moves = host.len != '0 && (post_free_before == '0 ||
      ((post_free_after >> i_x_tmpl.rcv_wscale) > 32'd1 &&
       (post_free_after >> i_x_tmpl.rcv_wscale) != (post_free_before >> i_x_tmpl.rcv_wscale)));

  // Timer expiry match
  logic ptimer_match;
  logic dtimer_match;

  assign ptimer_match = tmr.which == TMR_PROTO && i_x_rxs.ptimer_armed &&
      tmr.gen == i_x_rxs.ptimer_gen && tmr.deadline_us == i_x_rxs.ptimer_deadline;
  assign dtimer_match = tmr.which == TMR_DELACK && i_x_rxs.dtimer_armed &&
      tmr.gen == i_x_rxs.dtimer_gen && tmr.deadline_us == i_x_rxs.dtimer_deadline;

  // Keepalive: the idle time left since the last segment received, in one
  // three-operand add
  logic keepalive_on;
  logic [TICK_W-1:0] keepalive_left;
  logic keepalive_recent;

  assign keepalive_on = i_x_tmpl.keepalive && i_cfg.keepalive_us != '0;
  assign keepalive_left = i_cfg.keepalive_us + i_x_rxs.last_rx_us - i_now_us;
  assign keepalive_recent = !keepalive_left[TICK_W-1] && keepalive_left != '0;

  function automatic logic keepalive_state(input tcp_state_e state);
    return state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT};
  endfunction

  // Eifel detection (RFC 3522): the echo of a transmission sent before the
  // recorded RTO, on an ACK without ECE
  logic rto_spurious;

  assign rto_spurious = i_x_rxs.rto_undo_armed && i_x_tmpl.ts_ok && seg.opts.ts_present &&
      seg.opts.tsecr != '0 && seq_lt(seg.opts.tsecr, i_x_rxs.rto_tsval) &&
      !(seg.flags.ece && i_x_tmpl.ecn_ok);

  // SND.UNA at SND.NXT and a zero send window after this ACK, from the ACK's
  // own compares rather than from the new state. The scaled window is zero
  // exactly when the field is.
  logic una_at_nxt;
  logic peer_wnd_zero;

  assign una_at_nxt = i_ack_new ? i_ack_all : i_x_rxs.snd_una == i_snd_nxt;
  assign peer_wnd_zero = i_wnd_update_ok ? seg.wnd == '0 : i_x_rxs.snd_wnd == '0;

  always_comb begin
    logic proceed;
    logic data_taken;
    logic fin_take;
    logic full_size;
    seq_t data_edge;

    o_rxs = i_x_rxs;
    o_rxs_we = 1'b0;
    o_cc = i_cc;
    o_place = i_place;
    o_rxbuf_valid = 1'b0;
    o_retire_valid = 1'b0;
    o_cpl_valid = 1'b0;
    o_cpl = i_cpl;
    o_sched_valid = 1'b0;
    o_sched_op = SM_LIMIT;
    o_sched_ctrl = '0;

    o_ack_now = 1'b0;
    o_dupack = 1'b0;
    o_required = 1'b0;
    o_challenge = 1'b0;
    o_rst_now = 1'b0;
    o_edge_update = 1'b0;
    o_stat_dupack = 1'b0;
    o_stat_rto = 1'b0;
    o_stat_rto_spurious = 1'b0;
    o_sack_taken = 1'b0;
    o_lost_entry = 1'b0;

    proceed = 1'b0;
    o_delack_wanted = 1'b0;
    o_go_closed = 1'b0;
    o_go_time_wait = 1'b0;
    o_arm_rtx = 1'b0;
    o_rearm_rto = 1'b0;
    o_arm_persist = 1'b0;
    o_arm_keepalive = 1'b0;
    o_keepalive_interval = i_cfg.keepalive_us;
    o_cancel_proto = 1'b0;
    data_taken = 1'b0;
    fin_take = 1'b0;
    data_edge = i_x_rxs.rcv_nxt;
    o_new_epoch = 1'b0;
    full_size = seg.payload_len >= i_eff_mss;
    o_ack_owed = OWED_SMALL;
    o_retries = i_x_rxs.retries;

    if (i_ev_rx && is_synchronized(i_x_rxs.state)) begin
      o_rxs_we = 1'b1;
      o_edge_update = 1'b1;

      // RST (RFC 5961 section 3.2), ignored in TIME_WAIT (RFC 1337)
      if (seg.flags.rst) begin
        if (i_x_rxs.state == TCP_TIME_WAIT) begin
        end else if (seg.seq == i_x_rxs.rcv_nxt) begin
          o_go_closed  = 1'b1;
          o_cpl_valid  = 1'b1;
          o_cpl.status = ST_RESET;
        end else if (i_seq_in_wnd) begin
          o_dupack    = 1'b1;
          o_required  = 1'b1;
          o_challenge = 1'b1;
        end
      end else if (i_x_rxs.state == TCP_TIME_WAIT && seg.flags.syn && !seg.flags.ack) begin
        // SYN in TIME_WAIT (RFC 6191): a listener's goes to bmj_conn, and
        // without one only a new SYN is acknowledged
        o_dupack = !i_x_ev.rx.listen_hit && tw_seq_new;
        o_required = o_dupack;
        o_rxs.reopen_asked = i_x_rxs.reopen_asked || (i_x_ev.rx.listen_hit && tw_syn_new);
      end else if (i_x_rxs.state == TCP_TIME_WAIT && i_x_rxs.reopen_asked) begin
        // The reopen event of bmj_conn is still on its way, and what the peer
        // sent before its new SYN gets no answer from this connection.
      end else if (i_x_rxs.state == TCP_TIME_WAIT && seg.flags.fin && !seg.flags.syn &&
                   !i_paws_fail && i_data_end == i_x_rxs.fin_seq) begin
        // Retransmitted FIN: acknowledge it and restart the 2 MSL wait (RFC 9293 section 3.10.7.4)
        o_dupack = 1'b1;
        o_required = 1'b1;
        o_go_time_wait = 1'b1;
      end else if (i_paws_fail || !(i_acceptable || i_zero_wnd_ack_ok)) begin
        o_dupack   = 1'b1;
        o_required = 1'b1;
      end else if (seg.flags.syn) begin
        // SYN in a synchronized state gets a challenge ACK (RFC 5961 section 4.2)
        o_dupack    = 1'b1;
        o_required  = 1'b1;
        o_challenge = 1'b1;
      end else if (!seg.flags.ack) begin
        proceed = 1'b0;
      end else if (i_ack_beyond) begin
        o_dupack    = 1'b1;
        o_required  = 1'b1;
        o_challenge = 1'b1;
      end else begin
        proceed = 1'b1;
      end

      if (proceed) begin
        if (i_ts_update) begin
          o_rxs.ts_recent = seg.opts.tsval;
        end
        o_rxs.last_rx_us = i_now_us;
        o_rxs.keepalive_sent = '0;
        o_rxs.sacked_valid = i_sacked_valid;
        o_rxs.sacked = i_sacked;
        o_sack_taken = 1'b1;

        // New data acknowledged
        if (i_ack_new) begin
          o_rxs.snd_una = seg.ack;
          o_rxs.dupacks = '0;
          o_retries = '0;
          o_retire_valid = 1'b1;
          o_sched_valid = 1'b1;
          // The ACK that ends SYN_RCVD covers only our SYN, which is no data,
          // so it leaves the initial window as it is
          o_cc.ack_new = !i_x_rxs.in_recovery && !i_hs.establish;
          o_cc.rtt_valid = i_x_tmpl.ts_ok && seg.opts.ts_present && seg.opts.tsecr != '0;
          o_rxs.rto_undo_armed = 1'b0;
          if (i_x_rxs.in_recovery) begin
            if (i_recover_reached) begin
              o_cc.full_ack = 1'b1;
              o_rxs.in_recovery = 1'b0;
            end else if (i_x_tmpl.sack_ok) begin
              // A SACK recovery keeps its frontier and cwnd, and pipe has shrunk
              o_sched_op = SM_RTX;
            end else begin
              o_cc.partial_ack = 1'b1;
              o_new_epoch = 1'b1;
            end
          end
          if (rto_spurious) begin
            // Spurious RTO (RFC 4015): nothing more of the old flight is resent
            o_cc.rto_undo = 1'b1;
            o_stat_rto_spurious = 1'b1;
            o_rxs.recover_valid = 1'b0;
            o_rxs.recover = i_snd_nxt;
          end else if (i_x_rxs.recover_valid && i_recover_reached) begin
            o_rxs.recover_valid = 1'b0;
          end else if (i_x_rxs.recover_valid && !i_x_rxs.in_recovery) begin
            // After an RTO the data below the recovery point is resent as
            // cwnd opens, and the scheduler sees no new data to send for it
            o_sched_op = SM_RTX;
          end
          if (i_ack_all) begin
            o_cancel_proto = i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_RTX;
          end else begin
            o_arm_rtx = 1'b1;
          end

          // Duplicate ACK
        end else if (i_dup_candidate) begin
          o_stat_dupack = 1'b1;
          o_rxs.dupacks = (i_x_rxs.dupacks == '1) ? i_x_rxs.dupacks : i_x_rxs.dupacks + 1'b1;
          if (i_x_rxs.in_recovery) begin
            o_cc.dup_inflate = !i_x_tmpl.sack_ok;
            o_sched_valid = 1'b1;
            if (i_x_tmpl.sack_ok) o_sched_op = SM_RTX;
          end else if (!i_x_rxs.recover_valid && i_x_rxs.dupacks < 4'd2) begin
            // Limited transmit: the send limit grows by one SMSS
            o_sched_valid = 1'b1;
          end
          if (!i_x_rxs.in_recovery && !i_x_rxs.recover_valid &&
              i_x_rxs.dupacks + 1'b1 != i_cfg.dupack_threshold && i_x_tmpl.sack_ok) begin
            // SND.UNA lost by this ACK's scoreboard (RFC 6675 section 5) is
            // only known in X2, where bmj_rx_tcp_wb starts the recovery
            o_lost_entry = 1'b1;
          end
          if (!i_x_rxs.in_recovery && !i_x_rxs.recover_valid &&
              i_x_rxs.dupacks + 1'b1 == i_cfg.dupack_threshold) begin
            // Fast retransmit (RFC 6582 section 3.2)
            o_cc.recovery_enter = 1'b1;
            o_cc.sack_recovery = i_x_tmpl.sack_ok;
            o_rxs.in_recovery = 1'b1;
            o_rxs.recover_valid = 1'b1;
            o_rxs.recover = i_snd_nxt;
            o_new_epoch = 1'b1;
            o_arm_rtx = 1'b1;
          end
        end

        if (i_wnd_update_ok) begin
          o_rxs.snd_wnd = i_wnd_scaled;
          o_rxs.snd_wl1 = seg.seq;
          o_rxs.snd_wl2 = seg.ack;
          if (!i_x_ev.pre.wnd_same) begin
            o_sched_valid = 1'b1;
          end
        end

        // Zero window with nothing in flight: persist; an open window ends it
        if (peer_wnd_zero) begin
          if (is_sending(
                  i_x_rxs.state
              ) && una_at_nxt && !(i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_PERSIST)) begin
            o_arm_persist = 1'b1;
          end
        end else begin
          o_rxs.persist_shift = '0;
          if (i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_PERSIST) begin
            o_cancel_proto = 1'b1;
          end
        end

        // Our FIN acknowledged
        if (i_fin_acked) begin
          unique case (i_x_rxs.state)
            TCP_FIN_WAIT_1: o_rxs.state = TCP_FIN_WAIT_2;
            TCP_CLOSING: o_go_time_wait = 1'b1;
            TCP_LAST_ACK: begin
              o_go_closed  = 1'b1;
              o_cpl_valid  = 1'b1;
              o_cpl.value0 = CQ_VALUE_CLOSED;
            end
            default: ;
          endcase
        end

        // Data, in order or held out of order inside the posted space
        if (is_receiving(i_x_rxs.state)) begin
          data_taken = i_in_order;
          fin_take = seg.flags.fin && !i_x_rxs.fin_rcvd && i_fin_fits;
          o_place.seq = i_place_seq;
          o_place.len = i_place_len;
          o_place.frame_off = i_frame_off;
          if (i_in_order || i_ooo_take) begin
            o_rxs.ooo_valid = i_ooo_valid;
            o_rxs.ooo = i_ooo;
          end
          if (data_taken) begin
            data_edge = i_data_rcv_nxt;
          end
          if (fin_take) begin
            o_rxs.rcv_nxt = i_x_ev.pre.fin_next;
            o_rxs.fin_rcvd = 1'b1;
            o_rxs.fin_seq = i_data_end;
            o_rxs.ooo_valid = '0;
            unique case (i_x_rxs.state)
              TCP_ESTABLISHED: o_rxs.state = TCP_CLOSE_WAIT;
              TCP_FIN_WAIT_1: begin
                if (i_fin_acked) o_go_time_wait = 1'b1;
                else o_rxs.state = TCP_CLOSING;
              end
              default: o_go_time_wait = 1'b1;
            endcase
          end else if (data_taken) begin
            o_rxs.rcv_nxt = i_data_rcv_nxt;
          end
        end

        // ACK decision: a second full-size segment, a filled hole or a FIN goes at once
        o_ack_owed = (full_size || i_x_rxs.ack_owed == OWED_FULL) ? OWED_FULL : OWED_SMALL;
        if (fin_take) begin
          o_ack_now = 1'b1;
        end else if (data_taken) begin
          if (!i_x_tmpl.delack_en || i_hole_filled ||
              (full_size && i_x_rxs.ack_owed == OWED_FULL)) begin
            o_ack_now = 1'b1;
          end else begin
            o_delack_wanted = 1'b1;
          end
        end else if (seg.payload_len != '0) begin
          // Data into a closed window is a window probe, whose reply is required
          o_dupack   = 1'b1;
          o_required = !i_acceptable;
        end
      end

      // The placement reports the data up to the FIN's own sequence number,
      // and then the FIN itself with STATE 1 once that RECV entry is written
      o_place.rcv_nxt = data_edge;
      o_place.fin = fin_take;

      // Handshake completed by this ACK
      if (i_hs.establish) begin
        o_cpl_valid = 1'b1;
        o_cpl = i_hs.cpl;
      end

      // An idle connection with no other protocol timer runs the keepalive
      if (proceed && keepalive_on && keepalive_state(
              o_rxs.state
          ) && una_at_nxt && !o_arm_rtx && !o_arm_persist &&
              (o_cancel_proto || !i_x_rxs.ptimer_armed)) begin
        o_arm_keepalive = 1'b1;
        o_cancel_proto  = 1'b0;
      end

      // Transmit event: data into an empty flight starts the retransmission
      // timer, and queued data held by a zero window starts the persist timer
    end else if (i_ev_tx && i_live) begin
      o_rxs_we = 1'b1;
      o_edge_update = 1'b1;
      if (is_sending(
              i_x_rxs.state
          ) && snd_una == i_snd_nxt && seq_lt(
              i_snd_nxt, txev.queued_end
          )) begin
        if (i_x_rxs.snd_wnd == '0) begin
          o_arm_persist = !i_x_rxs.ptimer_armed || i_x_rxs.ptimer_kind == PT_KEEPALIVE;
        end else if (txev.kind != GRANT_CTRL && i_x_cong.cwnd != '0) begin
          o_arm_rtx = 1'b1;
        end
      end

      // Timer expiries
    end else if (i_ev_timer && i_live) begin
      if (ptimer_match) begin
        o_rxs_we = 1'b1;
        o_rxs.ptimer_armed = 1'b0;
        o_rxs.ptimer_kind = PT_NONE;
        unique case (i_x_rxs.ptimer_kind)
          PT_RTX: begin
            if (snd_una != i_snd_nxt) begin
              o_retries = i_x_rxs.retries + 1'b1;
              if (i_x_rxs.retries >= i_cfg.rtx_retries) begin
                o_go_closed  = 1'b1;
                o_cpl_valid  = 1'b1;
                o_cpl.status = ST_TIMEOUT;
              end else begin
                // Go back to SND.UNA in a new epoch and forget the scoreboard
                // (RFC 5681 section 3.1, RFC 6582 section 3.2, RFC 2018 section 8)
                o_cc.timeout = 1'b1;
                o_stat_rto = 1'b1;
                o_new_epoch = 1'b1;
                o_rearm_rto = 1'b1;
                o_rxs.in_recovery = 1'b0;
                o_rxs.recover_valid = 1'b1;
                o_rxs.recover = i_snd_nxt;
                o_rxs.dupacks = '0;
                o_rxs.sacked_valid = '0;
                if (i_x_tmpl.ts_ok && !i_x_rxs.rto_undo_armed) begin
                  o_cc.rto_record = 1'b1;
                  o_rxs.rto_undo_armed = 1'b1;
                  o_rxs.rto_tsval = i_ts_clock;
                end
              end
            end
          end
          PT_PERSIST: begin
            // The probe's own transmit event rearms the timer
            if (is_sending(i_x_rxs.state) && i_x_rxs.snd_wnd == '0) begin
              o_sched_valid = 1'b1;
              o_sched_op = SM_CTRL;
              o_sched_ctrl.probe = 1'b1;
              o_rxs.persist_shift = (i_x_rxs.persist_shift == '1) ? i_x_rxs.persist_shift :
                  i_x_rxs.persist_shift + 1'b1;
            end
          end
          PT_KEEPALIVE: begin
            // A segment since the idle time began restarts it; otherwise
            // probe, and close once the probes are used up
            if (keepalive_on && keepalive_state(i_x_rxs.state) && snd_una == i_snd_nxt) begin
              if (keepalive_recent && i_x_rxs.keepalive_sent == '0) begin
                o_arm_keepalive = 1'b1;
                o_keepalive_interval = keepalive_left;
              end else if (i_x_rxs.keepalive_sent >= i_cfg.keepalive_probes) begin
                o_go_closed = 1'b1;
                o_cpl_valid = 1'b1;
                o_cpl.status = ST_TIMEOUT;
                o_rst_now = 1'b1;
              end else begin
                o_sched_valid = 1'b1;
                o_sched_op = SM_CTRL;
                o_sched_ctrl.probe = 1'b1;
                o_rxs.keepalive_sent = i_x_rxs.keepalive_sent + 1'b1;
                o_arm_keepalive = 1'b1;
                o_keepalive_interval = i_cfg.keepalive_intvl_us;
              end
            end
          end
          PT_TIME_WAIT: begin
            o_go_closed  = 1'b1;
            o_cpl_valid  = 1'b1;
            o_cpl.value0 = CQ_VALUE_CLOSED;
          end
          default: ;
        endcase
      end else if (dtimer_match) begin
        o_rxs_we = 1'b1;
        o_rxs.dtimer_armed = 1'b0;
        o_rxs.ack_owed = OWED_NONE;
        if (i_x_rxs.ack_owed != OWED_NONE && is_synchronized(i_x_rxs.state)) begin
          o_sched_valid = 1'b1;
          o_sched_op = SM_CTRL;
          o_sched_ctrl.ack = 1'b1;
        end
      end

      // Host commands
    end else if (i_ev_host) begin
      o_cpl.kind = CQ_CMD;
      o_cpl.value1 = 32'(host.op);
      o_cpl.qp = host.qp;
      o_cpl.cookie = host.cookie;
      o_cpl.conn = host.conn;
      o_cpl.inc = host.inc;
      unique case (host.op)
        OP_POST_RECV: begin
          o_cpl_valid = 1'b1;
          if (!i_live) begin
            o_cpl.status = ST_UNKNOWN_CONN;
          end else if (!is_synchronized(i_x_rxs.state)) begin
            o_cpl.status = ST_WRONG_STATE;
          end else begin
            o_rxs_we = 1'b1;
            o_edge_update = 1'b1;
            o_rxbuf_valid = 1'b1;
            o_rxs.posted_edge = i_x_rxs.posted_edge + host.len;
            if (i_x_rxs.posted_edge - i_x_rxs.rcv_nxt < {16'd0, i_eff_mss} && post_field_moves &&
                is_receiving(
                    i_x_rxs.state
                )) begin
              o_sched_valid = 1'b1;
              o_sched_op = SM_CTRL;
              o_sched_ctrl.wnd_update = 1'b1;
            end
          end
        end
        OP_CLOSE: begin
          o_cpl_valid = 1'b1;
          if (!i_live) begin
            o_cpl.status = ST_UNKNOWN_CONN;
          end else if (i_x_rxs.state == TCP_ESTABLISHED) begin
            o_rxs_we = 1'b1;
            o_rxs.state = TCP_FIN_WAIT_1;
            o_rxs.close_requested = 1'b1;
          end else if (i_x_rxs.state == TCP_CLOSE_WAIT) begin
            o_rxs_we = 1'b1;
            o_rxs.state = TCP_LAST_ACK;
            o_rxs.close_requested = 1'b1;
          end else if (i_x_rxs.state == TCP_SYN_SENT || i_x_rxs.state == TCP_SYN_RCVD) begin
            // The FIN mark waits for the handshake, which then ends in FIN_WAIT_1
            o_rxs_we = 1'b1;
            o_rxs.close_requested = 1'b1;
          end else begin
            o_cpl.status = ST_WRONG_STATE;
          end
        end
        OP_ABORT: begin
          o_cpl_valid = !host.silent;
          if (host.reopen) begin
            // A listener took a new SYN of this tuple, and TIME_WAIT ends as at its expiry
            if (i_live && i_x_rxs.state == TCP_TIME_WAIT) begin
              o_rxs_we = 1'b1;
              o_go_closed = 1'b1;
              o_cpl_valid = 1'b1;
              o_cpl.kind = CQ_STATE;
              o_cpl.value0 = CQ_VALUE_CLOSED;
              o_cpl.value1 = '0;
              o_cpl.qp = i_x_tmpl.qp;
              o_cpl.cookie = '0;
            end
          end else if (!i_live) begin
            o_cpl.status = ST_UNKNOWN_CONN;
          end else begin
            o_rxs_we = 1'b1;
            o_go_closed = 1'b1;
            o_rxs.abort_requested = 1'b1;
            // CLOSING, LAST_ACK and TIME_WAIT close silently (RFC 9293 section 3.10.5)
            o_rst_now = !host.silent &&
                (i_x_rxs.state inside {TCP_SYN_RCVD, TCP_ESTABLISHED, TCP_FIN_WAIT_1,
                                       TCP_FIN_WAIT_2, TCP_CLOSE_WAIT});
          end
        end
        default: o_cpl_valid = 1'b0;
      endcase
    end
  end

endmodule

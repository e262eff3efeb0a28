// Receive part of the protocol compute
//
// Every pipeline event passes through here. In X1 we classify it against the
// connection state (acceptance, PAWS, RST and SYN checks, ACK processing,
// in-order data, FIN, timers and host commands) and register the new receive
// state and the results the transmit compute needs. In X2 bmj_cc updates the
// congestion bank and we form the send limit, and every bank write and message
// is registered for W, two cycles after X1.
module bmj_rx_tcp
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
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
    output rst_req_t o_rst
);

  localparam int RTT_W = 20;
  localparam int TS_TICK_SHIFT = 10;
  localparam int TS_W = TICK_W - TS_TICK_SHIFT;
  localparam logic [3:0] MAX_WSCALE = 4'd14;
  localparam logic [15:0] TS_OPTION_BYTES = 16'd12;
  localparam logic [31:0] MAX_WND_UNITS = 32'h0000_FFFF;
  localparam logic [31:0] CQ_VALUE_PEER_FIN = 32'd1;
  localparam logic [31:0] CQ_VALUE_CLOSED = 32'd2;

  function automatic logic is_synchronized(input tcp_state_e state);
    return state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2, TCP_CLOSE_WAIT,
                         TCP_CLOSING, TCP_LAST_ACK, TCP_TIME_WAIT};
  endfunction

  function automatic logic is_receiving(input tcp_state_e state);
    return state inside {TCP_ESTABLISHED, TCP_FIN_WAIT_1, TCP_FIN_WAIT_2};
  endfunction

  function automatic logic is_sending(input tcp_state_e state);
    return state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT, TCP_FIN_WAIT_1, TCP_CLOSING,
                         TCP_LAST_ACK};
  endfunction

  function automatic seq_t seq_min(input seq_t a, input seq_t b);
    return seq_lt(a, b) ? a : b;
  endfunction

  // ---------------------------------------------------------------------------
  // X1 decode

  rx_seg_t seg;
  host_event_t host;
  tmr_event_t tmr;
  tx_event_t txev;
  logic ev_rx;
  logic ev_host;
  logic ev_timer;
  logic ev_tx;
  logic live;
  logic alloc;
  inc_t new_inc;
  logic [15:0] eff_mss;
  logic [3:0] rcv_ws;
  logic [3:0] snd_ws;

  assign seg = i_x_ev.rx.seg;
  assign host = i_x_ev.host;
  assign tmr = i_x_ev.tmr;
  assign txev = i_x_ev.tx;
  assign ev_rx = i_x_valid && i_x_ev.kind == EV_RX;
  assign ev_host = i_x_valid && (i_x_ev.kind == EV_HOST || i_x_ev.kind == EV_CONN);
  assign ev_timer = i_x_valid && i_x_ev.kind == EV_TIMER;
  assign ev_tx = i_x_valid && i_x_ev.kind == EV_TX;
  assign alloc = ev_host && host.alloc && host.op == OP_OFFLOAD;
  assign live = i_x_valid && !i_x_stale && i_x_tmpl.in_use && !(ev_rx && !i_x_ev.rx.hit);
  assign new_inc = i_x_tmpl.inc + 1'b1;

  always_comb begin
    tmpl_t tmpl_src;
    tmpl_src = i_x_tmpl;
    if (alloc) begin
      tmpl_src.mss = host.offload.mss;
      tmpl_src.ts_ok = host.offload.ts_ok;
      tmpl_src.rcv_wscale = host.offload.rcv_wscale;
      tmpl_src.snd_wscale = host.offload.snd_wscale;
    end
    eff_mss = tmpl_src.ts_ok ? tmpl_src.mss - TS_OPTION_BYTES : tmpl_src.mss;
    rcv_ws  = (tmpl_src.rcv_wscale > MAX_WSCALE) ? MAX_WSCALE : tmpl_src.rcv_wscale;
    snd_ws  = (tmpl_src.snd_wscale > MAX_WSCALE) ? MAX_WSCALE : tmpl_src.snd_wscale;
  end

  // Segment arithmetic
  seq_t seg_len;
  seq_t data_end;
  seq_t seg_last;
  logic wnd_zero;
  logic seq_in_wnd;
  logic last_in_wnd;
  logic acceptable;
  logic zero_wnd_ack_ok;
  logic paws_fail;
  logic ts_update;

  assign seg_len = {16'd0, seg.payload_len} + {31'd0, seg.flags.syn} + {31'd0, seg.flags.fin};
  assign data_end = seg.seq + {16'd0, seg.payload_len};
  assign seg_last = seg.seq + seg_len - 1'b1;
  assign wnd_zero = seq_le(i_x_rxs.rcv_edge, i_x_rxs.rcv_nxt);
  assign seq_in_wnd = seq_le(i_x_rxs.rcv_nxt, seg.seq) && seq_lt(seg.seq, i_x_rxs.rcv_edge);
  assign last_in_wnd = seq_le(i_x_rxs.rcv_nxt, seg_last) && seq_lt(seg_last, i_x_rxs.rcv_edge);

  // Acceptance test of RFC 9293 section 3.10.7.4
  always_comb begin
    if (seg_len == '0) begin
      acceptable = wnd_zero ? (seg.seq == i_x_rxs.rcv_nxt) : seq_in_wnd;
    end else begin
      acceptable = !wnd_zero && (seq_in_wnd || last_in_wnd);
    end
  end

  // A closed window still takes the ACK of a segment at RCV.NXT
  assign zero_wnd_ack_ok = wnd_zero && seg.seq == i_x_rxs.rcv_nxt;

  // PAWS and TS.Recent (RFC 7323 sections 4.3 and 5.3)
  assign paws_fail = i_x_tmpl.ts_ok && seg.opts.ts_present && !seg.flags.rst && seq_lt(
      seg.opts.tsval, i_x_rxs.ts_recent
  );
  assign ts_update = i_x_tmpl.ts_ok && seg.opts.ts_present && !seq_lt(
      seg.opts.tsval, i_x_rxs.ts_recent
  ) && seq_le(
      seg.seq, i_x_txs.last_ack_sent
  );

  // ACK field
  seq_t snd_una;
  seq_t snd_nxt;
  seq_t acked;
  logic ack_beyond;
  logic ack_new;
  logic ack_all;
  logic [31:0] wnd_scaled;
  logic wnd_update_ok;
  logic dup_candidate;
  logic fin_acked;
  logic recover_reached;

  assign snd_una = i_x_rxs.snd_una;
  assign snd_nxt = i_x_txs.snd_nxt;
  assign acked = seg.ack - snd_una;
  assign ack_beyond = seq_lt(snd_nxt, seg.ack);
  assign ack_new = seq_lt(snd_una, seg.ack);
  assign ack_all = seg.ack == snd_nxt;
  assign wnd_scaled = {16'd0, seg.wnd} << snd_ws;
  assign wnd_update_ok = seq_le(
      snd_una, seg.ack
  ) && (seq_lt(
      i_x_rxs.snd_wl1, seg.seq
  ) || (i_x_rxs.snd_wl1 == seg.seq && seq_le(
      i_x_rxs.snd_wl2, seg.ack
  )));
  assign dup_candidate = seg.ack == snd_una && seg.payload_len == '0 && !seg.flags.fin &&
      wnd_scaled == i_x_rxs.snd_wnd && snd_una != snd_nxt;
  assign fin_acked = i_x_txs.fin_sent && seq_lt(i_x_txs.fin_seq, seg.ack);
  assign recover_reached = !seq_lt(seg.ack, i_x_rxs.recover);

  // In-order data and trimming
  logic data_in_order;
  seq_t place_end;
  seq_t place_len;
  seq_t trim_front;
  logic fin_fits;

  assign data_in_order = seq_le(seg.seq, i_x_rxs.rcv_nxt) && seq_lt(i_x_rxs.rcv_nxt, data_end);
  assign place_end = seq_min(data_end, i_x_rxs.posted_edge);
  assign place_len = (data_in_order && seq_lt(
      i_x_rxs.rcv_nxt, place_end
  )) ? place_end - i_x_rxs.rcv_nxt : '0;
  assign trim_front = i_x_rxs.rcv_nxt - seg.seq;
  assign fin_fits = seq_le(
      seg.seq, i_x_rxs.rcv_nxt
  ) && seq_le(
      i_x_rxs.rcv_nxt, data_end
  ) && seq_le(
      data_end, i_x_rxs.posted_edge
  );

  // RTT sample from the timestamp echo, in units of 1,024 us
  logic [ TS_W-1:0] rtt_ticks;
  logic [RTT_W-1:0] rtt_us;

  assign rtt_ticks = i_now_us[TICK_W-1:TS_TICK_SHIFT] - seg.opts.tsecr[TS_W-1:0];
  assign rtt_us = (rtt_ticks >= TS_W'(1 << (RTT_W - TS_TICK_SHIFT))) ? '1 :
      {rtt_ticks[RTT_W-TS_TICK_SHIFT-1:0], {TS_TICK_SHIFT{1'b0}}};

  // Timer expiry match
  logic ptimer_match;
  logic dtimer_match;

  assign ptimer_match = tmr.which == TMR_PROTO && i_x_rxs.ptimer_armed &&
      tmr.gen == i_x_rxs.ptimer_gen && tmr.deadline_us == i_x_rxs.ptimer_deadline;
  assign dtimer_match = tmr.which == TMR_DELACK && i_x_rxs.dtimer_armed &&
      tmr.gen == i_x_rxs.dtimer_gen && tmr.deadline_us == i_x_rxs.dtimer_deadline;

  // Retransmission timeout after backoff
  logic [23:0] rto_backoff;

  assign rto_backoff = (i_x_cong.rto_us >= (i_cfg.rto_max_us >> 1)) ? i_cfg.rto_max_us :
      (i_x_cong.rto_us << 1);

  // ---------------------------------------------------------------------------
  // X1 event processing

  tmpl_t tmpl_nxt;
  logic tmpl_we_nxt;
  rxs_t rxs_nxt;
  logic rxs_we_nxt;
  inc_t msg_inc_nxt;

  logic cc_init_nxt;
  logic cc_ack_new_nxt;
  logic cc_dup_inflate_nxt;
  logic cc_recovery_enter_nxt;
  logic cc_partial_nxt;
  logic cc_full_nxt;
  logic cc_timeout_nxt;
  logic cc_rtt_valid_nxt;

  logic place_valid_nxt;
  place_cmd_t place_nxt;
  logic rxbuf_valid_nxt;
  logic tmr_valid_nxt;
  tmr_cmd_t tmr_nxt;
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
  logic rst_now;
  logic edge_update;

  always_comb begin
    logic proceed;
    logic dup_ack;
    logic delack_wanted;
    logic ptimer_cmd;
    logic go_closed;
    logic go_time_wait;
    logic arm_rtx;
    logic cancel_rtx;
    logic data_taken;
    logic fin_take;
    logic new_epoch;
    logic [3:0] retries_nxt;

    tmpl_nxt = i_x_tmpl;
    tmpl_we_nxt = 1'b0;
    rxs_nxt = i_x_rxs;
    rxs_we_nxt = 1'b0;
    msg_inc_nxt = i_x_ev.inc;

    cc_init_nxt = 1'b0;
    cc_ack_new_nxt = 1'b0;
    cc_dup_inflate_nxt = 1'b0;
    cc_recovery_enter_nxt = 1'b0;
    cc_partial_nxt = 1'b0;
    cc_full_nxt = 1'b0;
    cc_timeout_nxt = 1'b0;
    cc_rtt_valid_nxt = 1'b0;

    place_valid_nxt = ev_rx;
    place_nxt = '0;
    place_nxt.conn = i_x_ev.conn;
    place_nxt.inc = i_x_ev.inc;
    place_nxt.slot = seg.slot;
    place_nxt.frame_off = seg.payload_off;
    place_nxt.seq = i_x_rxs.rcv_nxt;
    place_nxt.rcv_nxt = i_x_rxs.rcv_nxt;
    place_nxt.qp = i_x_tmpl.qp;

    rxbuf_valid_nxt = 1'b0;
    tmr_valid_nxt = 1'b0;
    tmr_nxt = '0;
    tmr_nxt.conn = i_x_ev.conn;
    tmr_nxt.inc = i_x_ev.inc;
    retire_valid_nxt = 1'b0;
    cpl_valid_nxt = 1'b0;
    cpl_nxt = '0;
    cpl_nxt.kind = CQ_STATE;
    cpl_nxt.status = ST_OK;
    cpl_nxt.qp = i_x_tmpl.qp;
    cpl_nxt.conn = i_x_ev.conn;
    cpl_nxt.inc = i_x_ev.inc;
    ins_valid_nxt = 1'b0;
    sched_valid_nxt = 1'b0;
    sched_op_nxt = SM_LIMIT;
    sched_ctrl_nxt = '0;
    release_valid_nxt = 1'b0;
    rst_valid_nxt = 1'b0;
    rst_nxt = '0;

    ack_now = 1'b0;
    dupack = 1'b0;
    rst_now = 1'b0;
    edge_update = 1'b0;

    proceed = 1'b0;
    dup_ack = 1'b0;
    delack_wanted = 1'b0;
    ptimer_cmd = 1'b0;
    go_closed = 1'b0;
    go_time_wait = 1'b0;
    arm_rtx = 1'b0;
    cancel_rtx = 1'b0;
    data_taken = 1'b0;
    fin_take = 1'b0;
    new_epoch = 1'b0;
    retries_nxt = i_x_rxs.retries;

    // Allocation of a host-established connection
    if (alloc) begin
      tmpl_we_nxt = 1'b1;
      rxs_we_nxt = 1'b1;
      cc_init_nxt = 1'b1;
      ins_valid_nxt = 1'b1;
      msg_inc_nxt = new_inc;

      tmpl_nxt = '0;
      tmpl_nxt.inc = new_inc;
      tmpl_nxt.in_use = 1'b1;
      tmpl_nxt.v6 = host.offload.tuple.v6;
      tmpl_nxt.remote_mac = host.offload.remote_mac;
      tmpl_nxt.vlan_present = host.offload.vlan_present;
      tmpl_nxt.vlan_tci = host.offload.vlan_tci;
      tmpl_nxt.local_ip = host.offload.tuple.local_ip;
      tmpl_nxt.remote_ip = host.offload.tuple.remote_ip;
      tmpl_nxt.local_port = host.offload.tuple.local_port;
      tmpl_nxt.remote_port = host.offload.tuple.remote_port;
      tmpl_nxt.ttl = host.offload.ttl;
      tmpl_nxt.tclass = host.offload.tclass;
      tmpl_nxt.flow_label = host.offload.flow_label;
      tmpl_nxt.mss = host.offload.mss;
      tmpl_nxt.snd_wscale = host.offload.snd_wscale;
      tmpl_nxt.rcv_wscale = host.offload.rcv_wscale;
      tmpl_nxt.ts_ok = host.offload.ts_ok;
      tmpl_nxt.sack_ok = host.offload.sack_ok;
      tmpl_nxt.ecn_ok = host.offload.ecn_ok;
      tmpl_nxt.delack_en = host.offload.delack_en;
      tmpl_nxt.cc_algo = host.offload.cc_algo;
      tmpl_nxt.qp = host.qp;
      tmpl_nxt.pace_en = host.offload.pace_en;
      tmpl_nxt.pace_ps_per_byte = host.offload.pace_ps_per_byte;

      // Timer generations carry over so an expiry of the old incarnation never matches
      rxs_nxt = '0;
      rxs_nxt.state = TCP_ESTABLISHED;
      rxs_nxt.rcv_nxt = host.offload.rcv_nxt;
      rxs_nxt.ts_recent = host.offload.ts_recent;
      rxs_nxt.rcv_edge = host.offload.rcv_nxt;
      rxs_nxt.posted_edge = host.offload.rcv_nxt;
      rxs_nxt.snd_una = host.offload.snd_nxt;
      rxs_nxt.snd_wnd = host.offload.snd_wnd;
      rxs_nxt.snd_wl1 = host.offload.rcv_nxt;
      rxs_nxt.snd_wl2 = host.offload.snd_nxt;
      rxs_nxt.recover = host.offload.snd_nxt;
      rxs_nxt.ptimer_kind = PT_NONE;
      rxs_nxt.ptimer_gen = i_x_rxs.ptimer_gen;
      rxs_nxt.dtimer_gen = i_x_rxs.dtimer_gen;

      // Segment for no connection: stateless RST (RFC 9293 section 3.10.7.1)
    end else if (ev_rx && !live) begin
      if (!seg.flags.rst && !(i_x_ev.rx.listen_hit && seg.flags.syn && !seg.flags.ack)) begin
        rst_valid_nxt = 1'b1;
      end
      rst_nxt.tuple = seg.tuple;
      rst_nxt.remote_mac = seg.remote_mac;
      rst_nxt.vlan_present = seg.vlan_present;
      rst_nxt.vlan_tci = seg.vlan_tci;
      rst_nxt.ack_flag = !seg.flags.ack;
      rst_nxt.seq = seg.flags.ack ? seg.ack : '0;
      rst_nxt.ack = seg.seq + seg_len;

    end else if (ev_rx && is_synchronized(i_x_rxs.state)) begin
      rxs_we_nxt  = 1'b1;
      edge_update = 1'b1;

      // RST (RFC 5961 section 3.2)
      if (seg.flags.rst) begin
        if (seg.seq == i_x_rxs.rcv_nxt) begin
          go_closed = 1'b1;
          cpl_valid_nxt = 1'b1;
          cpl_nxt.status = ST_RESET;
        end else if (seq_in_wnd) begin
          dupack = 1'b1;
        end
      end else if (paws_fail || !(acceptable || zero_wnd_ack_ok)) begin
        dupack = 1'b1;
      end else if (seg.flags.syn) begin
        // SYN in a synchronized state gets a challenge ACK (RFC 5961 section 4.2)
        dupack = 1'b1;
      end else if (!seg.flags.ack) begin
        proceed = 1'b0;
      end else if (ack_beyond) begin
        dupack = 1'b1;
      end else begin
        proceed = 1'b1;
      end

      if (proceed) begin
        if (ts_update) begin
          rxs_nxt.ts_recent = seg.opts.tsval;
        end

        // ACK processing
        dup_ack = dup_candidate;
        if (ack_new) begin
          rxs_nxt.snd_una = seg.ack;
          rxs_nxt.dupacks = '0;
          retries_nxt = '0;
          retire_valid_nxt = 1'b1;
          sched_valid_nxt = 1'b1;
          cc_ack_new_nxt = !i_x_rxs.in_recovery;
          cc_rtt_valid_nxt = i_x_tmpl.ts_ok && seg.opts.ts_present && seg.opts.tsecr != '0;
          if (i_x_rxs.in_recovery) begin
            if (recover_reached) begin
              cc_full_nxt = 1'b1;
              rxs_nxt.in_recovery = 1'b0;
            end else begin
              cc_partial_nxt = 1'b1;
              new_epoch = 1'b1;
            end
          end
          if (i_x_rxs.recover_valid && recover_reached) begin
            rxs_nxt.recover_valid = 1'b0;
          end
          if (ack_all) begin
            cancel_rtx = i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_RTX;
          end else begin
            arm_rtx = 1'b1;
          end
        end else if (dup_ack) begin
          rxs_nxt.dupacks = (i_x_rxs.dupacks == '1) ? i_x_rxs.dupacks : i_x_rxs.dupacks + 1'b1;
          if (i_x_rxs.in_recovery) begin
            cc_dup_inflate_nxt = 1'b1;
            sched_valid_nxt = 1'b1;
          end else if (!i_x_rxs.recover_valid &&
                       i_x_rxs.dupacks + 1'b1 == i_cfg.dupack_threshold) begin
            // Fast retransmit (RFC 6582 section 3.2)
            cc_recovery_enter_nxt = 1'b1;
            rxs_nxt.in_recovery = 1'b1;
            rxs_nxt.recover_valid = 1'b1;
            rxs_nxt.recover = snd_nxt;
            new_epoch = 1'b1;
            arm_rtx = 1'b1;
          end
        end

        if (wnd_update_ok) begin
          rxs_nxt.snd_wnd = wnd_scaled;
          rxs_nxt.snd_wl1 = seg.seq;
          rxs_nxt.snd_wl2 = seg.ack;
          if (wnd_scaled != i_x_rxs.snd_wnd) begin
            sched_valid_nxt = 1'b1;
          end
        end

        // Our FIN acknowledged
        if (fin_acked) begin
          unique case (i_x_rxs.state)
            TCP_FIN_WAIT_1: rxs_nxt.state = TCP_FIN_WAIT_2;
            TCP_CLOSING: go_time_wait = 1'b1;
            TCP_LAST_ACK: begin
              go_closed = 1'b1;
              cpl_valid_nxt = 1'b1;
              cpl_nxt.value0 = CQ_VALUE_CLOSED;
            end
            default: ;
          endcase
        end

        // In-order data, trimmed to [RCV.NXT, posted edge)
        if (is_receiving(i_x_rxs.state)) begin
          data_taken = place_len != '0;
          fin_take = seg.flags.fin && !i_x_rxs.fin_rcvd && fin_fits;
          place_nxt.len = place_len[15:0];
          place_nxt.frame_off = seg.payload_off + trim_front[10:0];
          if (fin_take) begin
            rxs_nxt.rcv_nxt = data_end + 1'b1;
            rxs_nxt.fin_rcvd = 1'b1;
            rxs_nxt.fin_seq = data_end;
            cpl_valid_nxt = 1'b1;
            cpl_nxt.value0 = CQ_VALUE_PEER_FIN;
            unique case (i_x_rxs.state)
              TCP_ESTABLISHED: rxs_nxt.state = TCP_CLOSE_WAIT;
              TCP_FIN_WAIT_1: begin
                if (fin_acked) go_time_wait = 1'b1;
                else rxs_nxt.state = TCP_CLOSING;
              end
              default: go_time_wait = 1'b1;
            endcase
          end else if (data_taken) begin
            rxs_nxt.rcv_nxt = place_end;
          end
        end

        // ACK decision
        if (fin_take) begin
          ack_now = 1'b1;
        end else if (data_taken) begin
          if (!i_x_tmpl.delack_en || i_x_rxs.ack_owed != '0) begin
            ack_now = 1'b1;
          end else begin
            delack_wanted = 1'b1;
          end
        end else if (seg.payload_len != '0) begin
          dupack = 1'b1;
        end
      end

      place_nxt.seq = i_x_rxs.rcv_nxt;
      place_nxt.rcv_nxt = rxs_nxt.rcv_nxt;

      // Transmit event: data sent into an empty flight starts the retransmission timer
    end else if (ev_tx && live) begin
      rxs_we_nxt  = 1'b1;
      edge_update = 1'b1;
      if (is_sending(
              i_x_rxs.state
          ) && txev.kind != GRANT_CTRL && snd_una == snd_nxt && seq_lt(
              snd_nxt, txev.queued_end
          ) && i_x_cong.cwnd != '0 && i_x_rxs.snd_wnd != '0) begin
        arm_rtx = 1'b1;
      end

      // Timer expiries
    end else if (ev_timer && live) begin
      if (ptimer_match) begin
        rxs_we_nxt = 1'b1;
        rxs_nxt.ptimer_armed = 1'b0;
        rxs_nxt.ptimer_kind = PT_NONE;
        unique case (i_x_rxs.ptimer_kind)
          PT_RTX: begin
            if (snd_una != snd_nxt) begin
              retries_nxt = i_x_rxs.retries + 1'b1;
              if (i_x_rxs.retries >= i_cfg.rtx_retries) begin
                go_closed = 1'b1;
                cpl_valid_nxt = 1'b1;
                cpl_nxt.status = ST_TIMEOUT;
              end else begin
                // RTO: go back to SND.UNA in a new epoch (RFC 5681 section 3.1, RFC 6582 section 3.2)
                cc_timeout_nxt = 1'b1;
                new_epoch = 1'b1;
                rxs_nxt.in_recovery = 1'b0;
                rxs_nxt.recover_valid = 1'b1;
                rxs_nxt.recover = snd_nxt;
                rxs_nxt.dupacks = '0;
                tmr_valid_nxt = 1'b1;
                tmr_nxt.op = TMR_ARM;
                tmr_nxt.which = TMR_PROTO;
                tmr_nxt.gen = i_x_rxs.ptimer_gen + 1'b1;
                tmr_nxt.deadline_us = i_now_us + {8'd0, rto_backoff};
                rxs_nxt.ptimer_armed = 1'b1;
                rxs_nxt.ptimer_kind = PT_RTX;
                rxs_nxt.ptimer_gen = tmr_nxt.gen;
                rxs_nxt.ptimer_deadline = tmr_nxt.deadline_us;
              end
            end
          end
          PT_TIME_WAIT: begin
            go_closed = 1'b1;
            cpl_valid_nxt = 1'b1;
            cpl_nxt.value0 = CQ_VALUE_CLOSED;
          end
          default: ;
        endcase
      end else if (dtimer_match) begin
        rxs_we_nxt = 1'b1;
        rxs_nxt.dtimer_armed = 1'b0;
        rxs_nxt.ack_owed = '0;
        if (i_x_rxs.ack_owed != '0 && is_synchronized(i_x_rxs.state)) begin
          sched_valid_nxt = 1'b1;
          sched_op_nxt = SM_CTRL;
          sched_ctrl_nxt.ack = 1'b1;
        end
      end

      // Host commands
    end else if (ev_host) begin
      cpl_nxt.kind = CQ_CMD;
      cpl_nxt.qp = host.qp;
      cpl_nxt.cookie = host.cookie;
      cpl_nxt.conn = host.conn;
      cpl_nxt.inc = host.inc;
      unique case (host.op)
        OP_POST_RECV: begin
          cpl_valid_nxt = 1'b1;
          if (!live) begin
            cpl_nxt.status = ST_UNKNOWN_CONN;
          end else if (!is_synchronized(i_x_rxs.state)) begin
            cpl_nxt.status = ST_WRONG_STATE;
          end else begin
            rxs_we_nxt = 1'b1;
            edge_update = 1'b1;
            rxbuf_valid_nxt = 1'b1;
            rxs_nxt.posted_edge = i_x_rxs.posted_edge + host.len;
            if (i_x_rxs.posted_edge - i_x_rxs.rcv_nxt < {16'd0, eff_mss} &&
                host.len != '0 && is_receiving(
                    i_x_rxs.state
                )) begin
              sched_valid_nxt = 1'b1;
              sched_op_nxt = SM_CTRL;
              sched_ctrl_nxt.wnd_update = 1'b1;
            end
          end
        end
        OP_CLOSE: begin
          cpl_valid_nxt = 1'b1;
          if (!live) begin
            cpl_nxt.status = ST_UNKNOWN_CONN;
          end else if (i_x_rxs.state == TCP_ESTABLISHED) begin
            rxs_we_nxt = 1'b1;
            rxs_nxt.state = TCP_FIN_WAIT_1;
            rxs_nxt.close_requested = 1'b1;
          end else if (i_x_rxs.state == TCP_CLOSE_WAIT) begin
            rxs_we_nxt = 1'b1;
            rxs_nxt.state = TCP_LAST_ACK;
            rxs_nxt.close_requested = 1'b1;
          end else begin
            cpl_nxt.status = ST_WRONG_STATE;
          end
        end
        OP_ABORT: begin
          cpl_valid_nxt = !host.silent;
          if (!live) begin
            cpl_nxt.status = ST_UNKNOWN_CONN;
          end else begin
            rxs_we_nxt = 1'b1;
            go_closed = 1'b1;
            rxs_nxt.abort_requested = 1'b1;
            rst_now = !host.silent && is_synchronized(i_x_rxs.state);
          end
        end
        default: cpl_valid_nxt = 1'b0;
      endcase
    end

    // Recovery epochs and the scheduler
    if (new_epoch) begin
      rxs_nxt.epoch = i_x_rxs.epoch + 1'b1;
      sched_valid_nxt = 1'b1;
      sched_op_nxt = SM_RTX;
    end
    rxs_nxt.retries = retries_nxt;

    if (go_time_wait) begin
      rxs_nxt.state = TCP_TIME_WAIT;
    end

    if (go_closed) begin
      rxs_nxt.state = TCP_CLOSED;
      rxs_nxt.ptimer_armed = 1'b0;
      rxs_nxt.dtimer_armed = 1'b0;
      tmpl_we_nxt = 1'b1;
      tmpl_nxt.in_use = 1'b0;
      release_valid_nxt = 1'b1;
      retire_valid_nxt = 1'b0;
      sched_valid_nxt = 1'b0;
      ack_now = 1'b0;
      dupack = 1'b0;
      delack_wanted = 1'b0;
      arm_rtx = 1'b0;
      cancel_rtx = 1'b0;
    end

    // Timer command, one per event: protocol arm, then delayed-ACK arm, then cancel
    if (go_time_wait) begin
      ptimer_cmd = 1'b1;
      tmr_valid_nxt = 1'b1;
      tmr_nxt.op = TMR_ARM;
      tmr_nxt.which = TMR_PROTO;
      tmr_nxt.gen = i_x_rxs.ptimer_gen + 1'b1;
      tmr_nxt.deadline_us = i_now_us + i_cfg.time_wait_us;
      rxs_nxt.ptimer_armed = 1'b1;
      rxs_nxt.ptimer_kind = PT_TIME_WAIT;
      rxs_nxt.ptimer_gen = tmr_nxt.gen;
      rxs_nxt.ptimer_deadline = tmr_nxt.deadline_us;
    end else if (arm_rtx) begin
      ptimer_cmd = 1'b1;
      tmr_valid_nxt = 1'b1;
      tmr_nxt.op = TMR_ARM;
      tmr_nxt.which = TMR_PROTO;
      tmr_nxt.gen = i_x_rxs.ptimer_gen + 1'b1;
      tmr_nxt.deadline_us = i_now_us + {8'd0, i_x_cong.rto_us};
      rxs_nxt.ptimer_armed = 1'b1;
      rxs_nxt.ptimer_kind = PT_RTX;
      rxs_nxt.ptimer_gen = tmr_nxt.gen;
      rxs_nxt.ptimer_deadline = tmr_nxt.deadline_us;
    end

    if (delack_wanted) begin
      if (ptimer_cmd) begin
        ack_now = 1'b1;
      end else begin
        rxs_nxt.ack_owed = 2'd1;
        if (!i_x_rxs.dtimer_armed) begin
          tmr_valid_nxt = 1'b1;
          tmr_nxt.op = TMR_ARM;
          tmr_nxt.which = TMR_DELACK;
          tmr_nxt.gen = i_x_rxs.dtimer_gen + 1'b1;
          tmr_nxt.deadline_us = i_now_us + {8'd0, i_cfg.delack_us};
          rxs_nxt.dtimer_armed = 1'b1;
          rxs_nxt.dtimer_gen = tmr_nxt.gen;
          rxs_nxt.dtimer_deadline = tmr_nxt.deadline_us;
        end
      end
    end else if (cancel_rtx) begin
      rxs_nxt.ptimer_armed = 1'b0;
      rxs_nxt.ptimer_kind = PT_NONE;
      tmr_valid_nxt = 1'b1;
      tmr_nxt.op = TMR_CANCEL;
      tmr_nxt.which = TMR_PROTO;
      tmr_nxt.gen = i_x_rxs.ptimer_gen;
      tmr_nxt.deadline_us = i_x_rxs.ptimer_deadline;
    end

    if (ack_now || dupack) begin
      rxs_nxt.ack_owed = '0;
      rxs_nxt.dtimer_armed = i_x_rxs.dtimer_armed && delack_wanted;
    end
  end

  // Advertised window: free posted space, at least one unit when any is free,
  // and never left of the edge already offered (rounded up to a whole unit)
  logic [31:0] wnd_avail;
  logic [31:0] wnd_gap;
  logic [31:0] wnd_units_floor;
  logic [31:0] wnd_units_ceil;
  logic [31:0] wnd_units;
  logic [15:0] wnd_field;
  seq_t rcv_edge_nxt;

  always_comb begin
    logic [31:0] unit_mask;
    unit_mask = ~(32'hFFFF_FFFF << rcv_ws);
    wnd_avail = seq_lt(rxs_nxt.rcv_nxt, rxs_nxt.posted_edge) ?
        rxs_nxt.posted_edge - rxs_nxt.rcv_nxt : '0;
    wnd_gap = seq_lt(rxs_nxt.rcv_nxt, rxs_nxt.rcv_edge) ? rxs_nxt.rcv_edge - rxs_nxt.rcv_nxt : '0;
    wnd_units_floor = wnd_avail >> rcv_ws;
    if (wnd_units_floor == '0 && wnd_avail != '0) begin
      wnd_units_floor = 32'd1;
    end
    wnd_units_ceil = (wnd_gap + unit_mask) >> rcv_ws;
    wnd_units = (wnd_units_ceil > wnd_units_floor) ? wnd_units_ceil : wnd_units_floor;
    if (wnd_units > MAX_WND_UNITS) begin
      wnd_units = MAX_WND_UNITS;
    end
    wnd_field = wnd_units[15:0];
    rcv_edge_nxt = rxs_nxt.rcv_nxt + (wnd_units << rcv_ws);
  end

  // ---------------------------------------------------------------------------
  // X1 to X2 registers

  logic x2_valid_r;
  logic x2_ev_rx_r;
  conn_id_t x2_conn_r;
  inc_t x2_inc_r;
  tmpl_t x2_tmpl_r;
  logic x2_tmpl_we_r;
  rxs_t x2_rxs_r;
  logic x2_rxs_we_r;
  cong_t x2_cong_r;
  logic [15:0] x2_mss_r;
  cc_algo_e x2_algo_r;
  logic x2_cc_init_r;
  logic x2_cc_ack_new_r;
  logic [31:0] x2_acked_r;
  logic x2_cc_dup_inflate_r;
  logic x2_cc_recovery_enter_r;
  logic x2_cc_partial_r;
  logic x2_cc_full_r;
  logic x2_cc_timeout_r;
  logic [31:0] x2_flight_r;
  logic x2_cc_rtt_valid_r;
  logic [RTT_W-1:0] x2_rtt_us_r;
  logic x2_place_valid_r;
  place_cmd_t x2_place_r;
  logic x2_rxbuf_valid_r;
  rxbuf_post_t x2_rxbuf_r;
  logic x2_tmr_valid_r;
  tmr_cmd_t x2_tmr_r;
  logic x2_retire_valid_r;
  logic x2_cpl_valid_r;
  cpl_req_t x2_cpl_r;
  logic x2_ins_valid_r;
  lookup_cmd_t x2_ins_r;
  logic x2_sched_valid_r;
  sched_msg_t x2_sched_r;
  logic x2_release_valid_r;
  release_t x2_release_r;
  logic x2_rst_valid_r;
  rst_req_t x2_rst_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
      x2_ev_rx_r <= 1'b0;
      x2_tmpl_we_r <= 1'b0;
      x2_rxs_we_r <= 1'b0;
      x2_cc_init_r <= 1'b0;
      x2_cc_ack_new_r <= 1'b0;
      x2_cc_dup_inflate_r <= 1'b0;
      x2_cc_recovery_enter_r <= 1'b0;
      x2_cc_partial_r <= 1'b0;
      x2_cc_full_r <= 1'b0;
      x2_cc_timeout_r <= 1'b0;
      x2_cc_rtt_valid_r <= 1'b0;
      x2_place_valid_r <= 1'b0;
      x2_rxbuf_valid_r <= 1'b0;
      x2_tmr_valid_r <= 1'b0;
      x2_retire_valid_r <= 1'b0;
      x2_cpl_valid_r <= 1'b0;
      x2_ins_valid_r <= 1'b0;
      x2_sched_valid_r <= 1'b0;
      x2_release_valid_r <= 1'b0;
      x2_rst_valid_r <= 1'b0;
      o_rx2tx <= '0;
    end else begin
      x2_valid_r <= i_x_valid;
      x2_ev_rx_r <= ev_rx;
      x2_tmpl_we_r <= tmpl_we_nxt;
      x2_rxs_we_r <= rxs_we_nxt;
      x2_cc_init_r <= cc_init_nxt;
      x2_cc_ack_new_r <= cc_ack_new_nxt;
      x2_cc_dup_inflate_r <= cc_dup_inflate_nxt;
      x2_cc_recovery_enter_r <= cc_recovery_enter_nxt;
      x2_cc_partial_r <= cc_partial_nxt;
      x2_cc_full_r <= cc_full_nxt;
      x2_cc_timeout_r <= cc_timeout_nxt;
      x2_cc_rtt_valid_r <= cc_rtt_valid_nxt;
      x2_place_valid_r <= place_valid_nxt;
      x2_rxbuf_valid_r <= rxbuf_valid_nxt;
      x2_tmr_valid_r <= tmr_valid_nxt;
      x2_retire_valid_r <= retire_valid_nxt;
      x2_cpl_valid_r <= cpl_valid_nxt;
      x2_ins_valid_r <= ins_valid_nxt;
      x2_sched_valid_r <= sched_valid_nxt;
      x2_release_valid_r <= release_valid_nxt;
      x2_rst_valid_r <= rst_valid_nxt;

      o_rx2tx.ack_now <= i_x_valid && ack_now;
      o_rx2tx.dupack <= i_x_valid && dupack;
      o_rx2tx.rst_now <= i_x_valid && rst_now;
      o_rx2tx.rcv_nxt <= rxs_nxt.rcv_nxt;
      o_rx2tx.wnd <= wnd_field;
      o_rx2tx.snd_una <= rxs_nxt.snd_una;
      o_rx2tx.snd_wnd <= rxs_nxt.snd_wnd;
      o_rx2tx.cwnd <= alloc ? {16'd0, eff_mss} * 10 : i_x_cong.cwnd;
      o_rx2tx.epoch <= rxs_nxt.epoch;
      o_rx2tx.ece <= 1'b0;
      o_rx2tx.tsecr <= rxs_nxt.ts_recent;
      o_rx2tx.sack_count <= '0;
      o_rx2tx.sack <= '0;
      o_rx2tx.state <= rxs_nxt.state;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_conn_r <= i_x_ev.conn;
    x2_inc_r  <= msg_inc_nxt;
    x2_tmpl_r <= tmpl_nxt;
    x2_rxs_r  <= rxs_nxt;
    if (edge_update) begin
      x2_rxs_r.rcv_edge <= rcv_edge_nxt;
    end
    x2_cong_r <= i_x_cong;
    x2_mss_r <= eff_mss;
    x2_algo_r <= alloc ? host.offload.cc_algo : i_x_tmpl.cc_algo;
    x2_acked_r <= acked;
    x2_flight_r <= snd_nxt - snd_una;
    x2_rtt_us_r <= rtt_us;
    x2_place_r <= place_nxt;

    x2_rxbuf_r.conn <= i_x_ev.conn;
    x2_rxbuf_r.inc <= i_x_ev.inc;
    x2_rxbuf_r.qp <= i_x_tmpl.qp;
    x2_rxbuf_r.addr <= host.addr;
    x2_rxbuf_r.len <= host.len;
    x2_rxbuf_r.seq_start <= i_x_rxs.posted_edge;

    x2_tmr_r <= tmr_nxt;
    x2_tmr_r.inc <= msg_inc_nxt;
    x2_cpl_r <= cpl_nxt;

    x2_ins_r.op <= LK_INSERT;
    x2_ins_r.tuple <= host.offload.tuple;
    x2_ins_r.conn <= i_x_ev.conn;
    x2_ins_r.inc <= new_inc;
    x2_ins_r.listen_idx <= '0;

    x2_sched_r <= '0;
    x2_sched_r.op <= sched_op_nxt;
    x2_sched_r.conn <= i_x_ev.conn;
    x2_sched_r.inc <= msg_inc_nxt;
    x2_sched_r.snd_nxt <= snd_nxt;
    x2_sched_r.epoch <= rxs_nxt.epoch;
    x2_sched_r.ctrl <= sched_ctrl_nxt;
    x2_sched_r.pace_en <= i_x_tmpl.pace_en;
    x2_sched_r.pace_ps_per_byte <= i_x_tmpl.pace_ps_per_byte;

    x2_release_r.conn <= i_x_ev.conn;
    x2_release_r.inc <= i_x_ev.inc;
    x2_release_r.tuple <= '{
        v6: i_x_tmpl.v6,
        remote_ip: i_x_tmpl.remote_ip,
        local_ip: i_x_tmpl.local_ip,
        remote_port: i_x_tmpl.remote_port,
        local_port: i_x_tmpl.local_port
    };
    x2_release_r.qp <= i_x_tmpl.qp;
    x2_rst_r <= rst_nxt;
  end

  // ---------------------------------------------------------------------------
  // X2: congestion control and the send limit

  cong_t cong_nxt;
  logic cong_changed;
  logic [31:0] send_window;
  seq_t send_limit;

  bmj_cc u_cc (
      .i_cfg           (i_cfg),
      .i_cong          (x2_cong_r),
      .i_mss           (x2_mss_r),
      .i_algo          (x2_algo_r),
      .i_init          (x2_cc_init_r),
      .i_ack_new       (x2_cc_ack_new_r),
      .i_acked         (x2_acked_r),
      .i_dup_inflate   (x2_cc_dup_inflate_r),
      .i_recovery_enter(x2_cc_recovery_enter_r),
      .i_partial_ack   (x2_cc_partial_r),
      .i_full_ack      (x2_cc_full_r),
      .i_timeout       (x2_cc_timeout_r),
      .i_flight        (x2_flight_r),
      .i_rtt_valid     (x2_cc_rtt_valid_r),
      .i_rtt_us        (x2_rtt_us_r),
      .o_cong          (cong_nxt),
      .o_changed       (cong_changed)
  );

  assign send_window = (cong_nxt.cwnd < x2_rxs_r.snd_wnd) ? cong_nxt.cwnd : x2_rxs_r.snd_wnd;
  assign send_limit  = x2_rxs_r.snd_una + send_window;

  // ---------------------------------------------------------------------------
  // X2 to W registers

  logic w_ev_rx_r;
  logic w_tmpl_we_r;
  logic w_rxs_we_r;
  logic w_cong_we_r;
  logic w_place_valid_r;
  logic w_rxbuf_valid_r;
  logic w_tmr_valid_r;
  logic w_retire_valid_r;
  logic w_cpl_valid_r;
  logic w_ins_valid_r;
  logic w_sched_valid_r;
  logic w_release_valid_r;
  logic w_rst_valid_r;
  place_cmd_t w_place_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ev_rx_r <= 1'b0;
      w_tmpl_we_r <= 1'b0;
      w_rxs_we_r <= 1'b0;
      w_cong_we_r <= 1'b0;
      w_place_valid_r <= 1'b0;
      w_rxbuf_valid_r <= 1'b0;
      w_tmr_valid_r <= 1'b0;
      w_retire_valid_r <= 1'b0;
      w_cpl_valid_r <= 1'b0;
      w_ins_valid_r <= 1'b0;
      w_sched_valid_r <= 1'b0;
      w_release_valid_r <= 1'b0;
      w_rst_valid_r <= 1'b0;
    end else begin
      w_ev_rx_r <= x2_valid_r && x2_ev_rx_r;
      w_tmpl_we_r <= x2_tmpl_we_r;
      w_rxs_we_r <= x2_rxs_we_r;
      w_cong_we_r <= x2_valid_r && cong_changed;
      w_place_valid_r <= x2_place_valid_r;
      w_rxbuf_valid_r <= x2_rxbuf_valid_r;
      w_tmr_valid_r <= x2_tmr_valid_r;
      w_retire_valid_r <= x2_retire_valid_r;
      w_cpl_valid_r <= x2_cpl_valid_r;
      w_ins_valid_r <= x2_ins_valid_r;
      w_sched_valid_r <= x2_sched_valid_r;
      w_release_valid_r <= x2_release_valid_r;
      w_rst_valid_r <= x2_rst_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_w_tmpl <= x2_tmpl_r;
    o_w_rxs <= x2_rxs_r;
    o_w_cong <= cong_nxt;
    w_place_r <= x2_place_r;
    o_rxbuf <= x2_rxbuf_r;
    o_tmr_cmd <= x2_tmr_r;
    o_retire.conn <= x2_conn_r;
    o_retire.inc <= x2_inc_r;
    o_retire.snd_una <= x2_rxs_r.snd_una;
    o_cpl <= x2_cpl_r;
    o_ins_cmd <= x2_ins_r;
    o_sched <= x2_sched_r;
    o_sched.snd_limit <= send_limit;
    o_release <= x2_release_r;
    o_rst <= x2_rst_r;
  end

  // W outputs; a squashed receive event keeps only its zero-length placement
  logic w_keep;

  assign w_keep = !(w_ev_rx_r && i_w_squash);
  assign o_w_tmpl_we = w_tmpl_we_r && w_keep;
  assign o_w_rxs_we = w_rxs_we_r && w_keep;
  assign o_w_cong_we = w_cong_we_r && w_keep;
  assign o_place_valid = w_place_valid_r;
  always_comb begin
    o_place = w_place_r;
    if (!w_keep) begin
      o_place.len = '0;
    end
  end
  assign o_rxbuf_valid = w_rxbuf_valid_r && w_keep;
  assign o_tmr_valid = w_tmr_valid_r && w_keep;
  assign o_retire_valid = w_retire_valid_r && w_keep;
  assign o_cpl_valid = w_cpl_valid_r && w_keep;
  assign o_ins_valid = w_ins_valid_r && w_keep;
  assign o_sched_valid = w_sched_valid_r && w_keep;
  assign o_release_valid = w_release_valid_r && w_keep;
  assign o_rst_valid = w_rst_valid_r && w_keep;

  // ---------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // Every receive event yields exactly one placement command two cycles later
  a_place_per_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && i_x_ev.kind == EV_RX) |-> ##2 o_place_valid);

  a_place_only_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_place_valid |-> w_ev_rx_r);

  a_no_write_when_squashed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_ev_rx_r && i_w_squash) |-> !(o_w_rxs_we || o_w_tmpl_we || o_w_cong_we));

  a_place_within_posted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_place_valid && o_place.len != '0) |->
      seq_le(
      o_place.seq + {16'd0, o_place.len}, o_w_rxs.posted_edge
  ));

  a_rcv_edge_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x2_valid_r && x2_rxs_we_r && !x2_tmpl_we_r && x2_rxs_r.state != TCP_CLOSED) |->
      seq_le(
      $past(i_x_rxs.rcv_edge), x2_rxs_r.rcv_edge
  ));

  a_snd_una_not_past_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> seq_le(
      o_retire.snd_una, $past(i_x_txs.snd_nxt, 2)
  ));
`endif

endmodule

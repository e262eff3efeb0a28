// Receive part of the protocol compute
//
// Every pipeline event passes through here. In X1 we classify it against the
// connection state (acceptance, out-of-order list, ACK and SACK processing,
// FIN, timers and host commands) and decide the new receive state, the
// messages and the results the transmit compute needs. bmj_rx_tcp_wb then runs
// congestion control and the send limit in X2 and presents everything at W.
module bmj_rx_tcp
  import bmj_pkg::*;
  import bmj_rx_tcp_pkg::*;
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
    output rst_req_t o_rst,
    output logic o_ackst_valid,
    output ack_state_t o_ackst,
    output logic o_x_dupack,
    output logic o_x_rto
);

  localparam int TS_TICK_SHIFT = 10;
  localparam int TS_W = TICK_W - TS_TICK_SHIFT;
  localparam int PERSIST_W = TICK_W + 16;
  localparam logic [3:0] MAX_WSCALE = 4'd14;
  localparam logic [15:0] TS_OPTION_BYTES = 16'd12;
  localparam logic [31:0] CQ_VALUE_PEER_FIN = 32'd1;
  localparam logic [31:0] CQ_VALUE_CLOSED = 32'd2;
  localparam logic [1:0] OWED_NONE = 2'd0;
  localparam logic [1:0] OWED_SMALL = 2'd1;
  localparam logic [1:0] OWED_FULL = 2'd2;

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

  // Event decode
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
  seq_t snd_una;
  seq_t snd_nxt;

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
  assign snd_una = i_x_rxs.snd_una;
  assign snd_nxt = i_x_txs.snd_nxt;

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

  // Sequence space and the out-of-order list
  seq_t seg_len;
  seq_t data_end;
  logic seq_in_wnd;
  logic acceptable;
  logic zero_wnd_ack_ok;
  logic paws_fail;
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
      .i_rxs            (i_x_rxs),
      .i_ts_ok          (i_x_tmpl.ts_ok),
      .i_last_ack_sent  (i_x_txs.last_ack_sent),
      .o_seg_len        (seg_len),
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

  bmj_rx_tcp_ack u_ack (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_seg            (seg),
      .i_rxs            (i_x_rxs),
      .i_txs            (i_x_txs),
      .i_snd_ws         (snd_ws),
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
      .o_sacked         (sacked_new)
  );

  // RTT sample from the timestamp echo, in units of 1,024 us. The clock
  // sent as TSval runs one unit ahead of the microsecond count.
  logic [ TS_W-1:0] rtt_ticks;
  logic [RTT_W-1:0] rtt_us;

  assign rtt_ticks = i_now_us[TICK_W-1:TS_TICK_SHIFT] + TS_W'(1) - seg.opts.tsecr[TS_W-1:0];
  assign rtt_us = (rtt_ticks >= TS_W'(1 << (RTT_W - TS_TICK_SHIFT))) ? '1 :
      {rtt_ticks[RTT_W-TS_TICK_SHIFT-1:0], {TS_TICK_SHIFT{1'b0}}};

  // Timer expiry match
  logic ptimer_match;
  logic dtimer_match;

  assign ptimer_match = tmr.which == TMR_PROTO && i_x_rxs.ptimer_armed &&
      tmr.gen == i_x_rxs.ptimer_gen && tmr.deadline_us == i_x_rxs.ptimer_deadline;
  assign dtimer_match = tmr.which == TMR_DELACK && i_x_rxs.dtimer_armed &&
      tmr.gen == i_x_rxs.dtimer_gen && tmr.deadline_us == i_x_rxs.dtimer_deadline;

  // Backed-off intervals
  logic [23:0] rto_backoff;
  logic [PERSIST_W-1:0] persist_raw;
  logic [TICK_W-1:0] persist_interval;

  assign rto_backoff = (i_x_cong.rto_us >= (i_cfg.rto_max_us >> 1)) ? i_cfg.rto_max_us :
      (i_x_cong.rto_us << 1);
  assign persist_raw = {{(PERSIST_W - 24) {1'b0}}, i_x_cong.rto_us} << i_x_rxs.persist_shift;
  assign persist_interval = (persist_raw > {{(PERSIST_W - 24) {1'b0}}, i_cfg.rto_max_us}) ?
      {8'd0, i_cfg.rto_max_us} : persist_raw[TICK_W-1:0];

  // Event processing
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
  logic stat_dupack;
  logic stat_rto;

  // Challenge ACK limit (RFC 5961 section 7), one budget for the whole block.
  // The window is 1,024 us long, taken from bit 10 of the microsecond count.
  localparam int CHALLENGE_LIMIT = 64;
  localparam int CHALLENGE_WINDOW_BIT = 10;
  localparam int CHALLENGE_COUNT_W = $clog2(CHALLENGE_LIMIT + 1);

  logic [CHALLENGE_COUNT_W-1:0] challenge_count_r;
  logic challenge_window_r;
  logic challenge_room;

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

  always_comb begin
    logic proceed;
    logic delack_wanted;
    logic go_closed;
    logic go_time_wait;
    logic arm_rtx;
    logic rearm_rto;
    logic arm_persist;
    logic cancel_proto;
    logic data_taken;
    logic fin_take;
    logic new_epoch;
    logic full_size;
    logic [1:0] owed_nxt;
    logic [3:0] retries_nxt;

    tmpl_nxt = i_x_tmpl;
    tmpl_we_nxt = 1'b0;
    rxs_nxt = i_x_rxs;
    rxs_we_nxt = 1'b0;
    msg_inc_nxt = i_x_ev.inc;

    cc_nxt = '0;
    cc_nxt.acked = acked;
    cc_nxt.flight = snd_nxt - snd_una;
    cc_nxt.rtt_us = rtt_us;
    cc_nxt.ece = seg.flags.ece;
    cc_nxt.result_valid = live && i_x_ev.kind == EV_CC;
    cc_nxt.result = i_x_ev.cc;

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
    tmr_nxt = '0;
    tmr_nxt.cmd.conn = i_x_ev.conn;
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
    required = 1'b0;
    challenge = 1'b0;
    rst_now = 1'b0;
    edge_update = 1'b0;
    stat_dupack = 1'b0;
    stat_rto = 1'b0;

    proceed = 1'b0;
    delack_wanted = 1'b0;
    go_closed = 1'b0;
    go_time_wait = 1'b0;
    arm_rtx = 1'b0;
    rearm_rto = 1'b0;
    arm_persist = 1'b0;
    cancel_proto = 1'b0;
    data_taken = 1'b0;
    fin_take = 1'b0;
    new_epoch = 1'b0;
    full_size = seg.payload_len >= eff_mss;
    owed_nxt = OWED_SMALL;
    retries_nxt = i_x_rxs.retries;

    // Allocation of a host-established connection
    if (alloc) begin
      tmpl_we_nxt = 1'b1;
      rxs_we_nxt = 1'b1;
      cc_nxt.init = 1'b1;
      ins_valid_nxt = 1'b1;
      rxbuf_valid_nxt = 1'b1;
      msg_inc_nxt = new_inc;

      tmpl_nxt = tmpl_from_offload(host, new_inc);

      // Timer generations carry over so an expiry of the old incarnation never matches
      rxs_nxt = '0;
      rxs_nxt.state = TCP_ESTABLISHED;
      rxs_nxt.rcv_nxt = host.offload.rcv_nxt;
      rxs_nxt.ts_recent = host.offload.ts_recent;
      rxs_nxt.rcv_edge = host.offload.rcv_nxt;
      rxs_nxt.posted_edge = host.offload.rcv_nxt;
      rxs_nxt.ack_version = i_x_rxs.ack_version;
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
          dupack    = 1'b1;
          required  = 1'b1;
          challenge = 1'b1;
        end
      end else if (i_x_rxs.state == TCP_TIME_WAIT && seg.flags.fin && !seg.flags.syn &&
                   !paws_fail && data_end == i_x_rxs.fin_seq) begin
        // Retransmitted FIN: acknowledge it and restart the 2 MSL wait (RFC 9293 section 3.10.7.4)
        dupack = 1'b1;
        required = 1'b1;
        go_time_wait = 1'b1;
      end else if (paws_fail || !(acceptable || zero_wnd_ack_ok)) begin
        dupack   = 1'b1;
        required = 1'b1;
      end else if (seg.flags.syn) begin
        // SYN in a synchronized state gets a challenge ACK (RFC 5961 section 4.2)
        dupack    = 1'b1;
        required  = 1'b1;
        challenge = 1'b1;
      end else if (!seg.flags.ack) begin
        proceed = 1'b0;
      end else if (ack_beyond) begin
        dupack    = 1'b1;
        required  = 1'b1;
        challenge = 1'b1;
      end else begin
        proceed = 1'b1;
      end

      if (proceed) begin
        if (ts_update) begin
          rxs_nxt.ts_recent = seg.opts.tsval;
        end
        rxs_nxt.sacked_valid = sacked_valid_new;
        rxs_nxt.sacked = sacked_new;

        // New data acknowledged
        if (ack_new) begin
          rxs_nxt.snd_una = seg.ack;
          rxs_nxt.dupacks = '0;
          retries_nxt = '0;
          retire_valid_nxt = 1'b1;
          sched_valid_nxt = 1'b1;
          cc_nxt.ack_new = !i_x_rxs.in_recovery;
          cc_nxt.rtt_valid = i_x_tmpl.ts_ok && seg.opts.ts_present && seg.opts.tsecr != '0;
          if (i_x_rxs.in_recovery) begin
            if (recover_reached) begin
              cc_nxt.full_ack = 1'b1;
              rxs_nxt.in_recovery = 1'b0;
            end else begin
              // With a scoreboard the frontier carries on, so only NewReno starts over
              cc_nxt.partial_ack = 1'b1;
              new_epoch = sacked_valid_new == '0;
            end
          end
          if (i_x_rxs.recover_valid && recover_reached) begin
            rxs_nxt.recover_valid = 1'b0;
          end
          if (ack_all) begin
            cancel_proto = i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_RTX;
          end else begin
            arm_rtx = 1'b1;
          end

          // Duplicate ACK
        end else if (dup_candidate) begin
          stat_dupack = 1'b1;
          rxs_nxt.dupacks = (i_x_rxs.dupacks == '1) ? i_x_rxs.dupacks : i_x_rxs.dupacks + 1'b1;
          if (i_x_rxs.in_recovery) begin
            cc_nxt.dup_inflate = 1'b1;
            sched_valid_nxt = 1'b1;
          end else if (!i_x_rxs.recover_valid &&
                       i_x_rxs.dupacks + 1'b1 == i_cfg.dupack_threshold) begin
            // Fast retransmit (RFC 6582 section 3.2)
            cc_nxt.recovery_enter = 1'b1;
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

        // Zero window with nothing in flight: persist; an open window ends it
        if (rxs_nxt.snd_wnd == '0) begin
          if (is_sending(
                  i_x_rxs.state
              ) && rxs_nxt.snd_una == snd_nxt &&
                  !(i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_PERSIST)) begin
            arm_persist = 1'b1;
          end
        end else begin
          rxs_nxt.persist_shift = '0;
          if (i_x_rxs.ptimer_armed && i_x_rxs.ptimer_kind == PT_PERSIST) begin
            cancel_proto = 1'b1;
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

        // Data, in order or held out of order inside the posted space
        if (is_receiving(i_x_rxs.state)) begin
          data_taken = in_order;
          fin_take = seg.flags.fin && !i_x_rxs.fin_rcvd && fin_fits;
          place_nxt.seq = place_seq;
          place_nxt.len = place_len;
          place_nxt.frame_off = frame_off;
          if (in_order || ooo_take) begin
            rxs_nxt.ooo_valid = ooo_valid_new;
            rxs_nxt.ooo = ooo_new;
          end
          if (fin_take) begin
            rxs_nxt.rcv_nxt = data_end + 1'b1;
            rxs_nxt.fin_rcvd = 1'b1;
            rxs_nxt.fin_seq = data_end;
            rxs_nxt.ooo_valid = '0;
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
            rxs_nxt.rcv_nxt = data_rcv_nxt;
          end
        end

        // ACK decision: a second full-size segment, a filled hole or a FIN goes at once
        owed_nxt = (full_size || i_x_rxs.ack_owed == OWED_FULL) ? OWED_FULL : OWED_SMALL;
        if (fin_take) begin
          ack_now = 1'b1;
        end else if (data_taken) begin
          if (!i_x_tmpl.delack_en || hole_filled ||
              (full_size && i_x_rxs.ack_owed == OWED_FULL)) begin
            ack_now = 1'b1;
          end else begin
            delack_wanted = 1'b1;
          end
        end else if (seg.payload_len != '0) begin
          // Data into a closed window is a window probe, whose reply is required
          dupack   = 1'b1;
          required = !acceptable;
        end
      end

      place_nxt.rcv_nxt = rxs_nxt.rcv_nxt;

      // Transmit event: data into an empty flight starts the retransmission
      // timer, and queued data held by a zero window starts the persist timer
    end else if (ev_tx && live) begin
      rxs_we_nxt  = 1'b1;
      edge_update = 1'b1;
      if (is_sending(i_x_rxs.state) && snd_una == snd_nxt && seq_lt(snd_nxt, txev.queued_end)) begin
        if (i_x_rxs.snd_wnd == '0) begin
          arm_persist = !i_x_rxs.ptimer_armed;
        end else if (txev.kind != GRANT_CTRL && i_x_cong.cwnd != '0) begin
          arm_rtx = 1'b1;
        end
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
                // Go back to SND.UNA in a new epoch and forget the scoreboard
                // (RFC 5681 section 3.1, RFC 6582 section 3.2, RFC 2018 section 8)
                cc_nxt.timeout = 1'b1;
                stat_rto = 1'b1;
                new_epoch = 1'b1;
                rearm_rto = 1'b1;
                rxs_nxt.in_recovery = 1'b0;
                rxs_nxt.recover_valid = 1'b1;
                rxs_nxt.recover = snd_nxt;
                rxs_nxt.dupacks = '0;
                rxs_nxt.sacked_valid = '0;
              end
            end
          end
          PT_PERSIST: begin
            // The probe's own transmit event rearms the timer
            if (is_sending(i_x_rxs.state) && i_x_rxs.snd_wnd == '0) begin
              sched_valid_nxt = 1'b1;
              sched_op_nxt = SM_CTRL;
              sched_ctrl_nxt.probe = 1'b1;
              rxs_nxt.persist_shift = (i_x_rxs.persist_shift == '1) ? i_x_rxs.persist_shift :
                  i_x_rxs.persist_shift + 1'b1;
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
        rxs_nxt.ack_owed = OWED_NONE;
        if (i_x_rxs.ack_owed != OWED_NONE && is_synchronized(i_x_rxs.state)) begin
          sched_valid_nxt = 1'b1;
          sched_op_nxt = SM_CTRL;
          sched_ctrl_nxt.ack = 1'b1;
        end
      end

      // Host commands
    end else if (ev_host) begin
      cpl_nxt.kind = CQ_CMD;
      cpl_nxt.value1 = 32'(host.op);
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
            if (i_x_rxs.posted_edge - i_x_rxs.rcv_nxt < {16'd0, eff_mss} && host.len != '0 &&
                is_receiving(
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

    // Over the limit the challenge ACK is not sent, and the segment is still dropped
    if (challenge && !challenge_room) begin
      dupack   = 1'b0;
      required = 1'b0;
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
      required = 1'b0;
      delack_wanted = 1'b0;
      arm_rtx = 1'b0;
      arm_persist = 1'b0;
      cancel_proto = 1'b0;
    end

    // One timer command per event: a protocol arm, then a delayed-ACK arm, then a cancel
    tmr_nxt.cmd.op = TMR_ARM;
    tmr_nxt.cmd.which = TMR_PROTO;
    tmr_nxt.cmd.gen = i_x_rxs.ptimer_gen + 1'b1;
    if (go_time_wait || rearm_rto || arm_rtx || arm_persist) begin
      tmr_nxt.valid = 1'b1;
      rxs_nxt.ptimer_armed = 1'b1;
      rxs_nxt.ptimer_gen = tmr_nxt.cmd.gen;
      if (go_time_wait) begin
        rxs_nxt.ptimer_kind = PT_TIME_WAIT;
        tmr_nxt.interval_us = i_cfg.time_wait_us;
      end else if (rearm_rto) begin
        rxs_nxt.ptimer_kind = PT_RTX;
        tmr_nxt.interval_us = {8'd0, rto_backoff};
      end else if (arm_rtx) begin
        rxs_nxt.ptimer_kind = PT_RTX;
        tmr_nxt.interval_us = {8'd0, i_x_cong.rto_us};
      end else begin
        rxs_nxt.ptimer_kind = PT_PERSIST;
        tmr_nxt.interval_us = persist_interval;
      end
    end

    if (delack_wanted) begin
      if (tmr_nxt.valid) begin
        ack_now = 1'b1;
      end else begin
        rxs_nxt.ack_owed = owed_nxt;
        if (!i_x_rxs.dtimer_armed) begin
          tmr_nxt.valid = 1'b1;
          tmr_nxt.cmd.which = TMR_DELACK;
          tmr_nxt.cmd.gen = i_x_rxs.dtimer_gen + 1'b1;
          tmr_nxt.interval_us = {8'd0, i_cfg.delack_us};
          rxs_nxt.dtimer_armed = 1'b1;
          rxs_nxt.dtimer_gen = tmr_nxt.cmd.gen;
        end
      end
    end else if (cancel_proto && !tmr_nxt.valid) begin
      rxs_nxt.ptimer_armed = 1'b0;
      rxs_nxt.ptimer_kind = PT_NONE;
      tmr_nxt.valid = 1'b1;
      tmr_nxt.cmd.op = TMR_CANCEL;
      tmr_nxt.cmd.gen = i_x_rxs.ptimer_gen;
      tmr_nxt.cmd.deadline_us = i_x_rxs.ptimer_deadline;
    end

    if (ack_now || dupack) begin
      rxs_nxt.ack_owed = OWED_NONE;
      rxs_nxt.dtimer_armed = i_x_rxs.dtimer_armed && delack_wanted;
    end

    tmr_nxt.cmd.inc = msg_inc_nxt;
  end

  // Counter events at X1, aligned to W by bmj_stats_conn
  assign o_x_dupack = stat_dupack;
  assign o_x_rto = stat_rto;

  // Window, results and messages
  rxs_t rxs_out;
  rx2tx_t rx2tx_nxt;
  rxbuf_post_t rxbuf_nxt;
  retire_t retire_nxt;
  lookup_cmd_t ins_nxt;
  sched_msg_t sched_nxt;
  release_t release_nxt;

  bmj_rx_tcp_msg u_msg (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (i_x_valid),
      .i_ev         (i_x_ev),
      .i_tmpl       (i_x_tmpl),
      .i_rxs        (i_x_rxs),
      .i_rxs_nxt    (rxs_nxt),
      .i_cwnd       (i_x_cong.cwnd),
      .i_alloc      (alloc),
      .i_edge_update(edge_update),
      .i_eff_mss    (eff_mss),
      .i_rcv_ws     (rcv_ws),
      .i_ack_now    (ack_now),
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
      .i_rx2tx        (rx2tx_nxt),
      .i_tmpl_we      (tmpl_we_nxt),
      .i_tmpl         (tmpl_nxt),
      .i_rxs_we       (rxs_we_nxt),
      .i_rxs          (rxs_out),
      .i_cong         (i_x_cong),
      .i_mss          (eff_mss),
      .i_algo         (alloc ? host.offload.cc_algo : i_x_tmpl.cc_algo),
      .i_cc           (cc_nxt),
      .i_place_valid  (place_valid_nxt),
      .i_place        (place_nxt),
      .i_rxbuf_valid  (rxbuf_valid_nxt),
      .i_rxbuf        (rxbuf_nxt),
      .i_tmr          (tmr_nxt),
      .i_retire_valid (retire_valid_nxt),
      .i_retire       (retire_nxt),
      .i_cpl_valid    (cpl_valid_nxt),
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

`ifndef SYNTHESIS
  // Every receive event yields exactly one placement command two cycles later
  a_place_per_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_x_valid && i_x_ev.kind == EV_RX) |-> ##2 o_place_valid);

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

  a_snd_una_not_past_nxt :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_valid |-> seq_le(
      o_retire.snd_una, $past(i_x_txs.snd_nxt, 2)
  ));
`endif

endmodule

// Event decision of the receive compute (X1)
//
// We take one pipeline event with the connection's banks and the segment and
// ACK classification, and decide the new receive state, the congestion
// request, the timer command and every message of the event. Allocation,
// connection setup and segments for no connection are decided here, and
// bmj_rx_tcp_event_kind decides the other events by their kind. The timer
// command is chosen once at the end, so one event issues one.
module bmj_rx_tcp_event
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
    input logic i_alloc,
    input logic i_live,
    input inc_t i_new_inc,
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
    input logic [31:0] i_acked,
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
    input logic [23:0] i_rto_backoff,
    input logic [TICK_W-1:0] i_persist_interval,
    input logic i_challenge_room,
    input hs_plan_t i_hs,
    output tmpl_t o_tmpl,
    output logic o_tmpl_we,
    output rxs_t o_rxs,
    output logic o_rxs_we,
    output inc_t o_msg_inc,
    output cc_req_t o_cc,
    output logic o_place_valid,
    output place_cmd_t o_place,
    output logic o_rxbuf_valid,
    output tmr_plan_t o_tmr,
    output logic o_retire_valid,
    output logic o_cpl_valid,
    output cpl_req_t o_cpl,
    output logic o_ins_valid,
    output logic o_sched_valid,
    output sched_op_e o_sched_op,
    output ctrl_bits_t o_sched_ctrl,
    output logic o_release_valid,
    output logic o_rst_valid,
    output rst_req_t o_rst,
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
    output logic o_lost_entry
);

  // Event fields
  rx_seg_t seg;
  host_event_t host;
  seq_t snd_una;

  assign seg = i_x_ev.rx.seg;
  assign host = i_x_ev.host;
  assign snd_una = i_x_rxs.snd_una;

  // Default messages of the event
  cc_req_t cc_base;
  place_cmd_t place_base;
  cpl_req_t cpl_base;

  always_comb begin
    cc_base = '0;
    cc_base.acked = i_acked;
    cc_base.flight = i_snd_nxt - snd_una;
    cc_base.ece = seg.flags.ece && i_x_tmpl.ecn_ok;
    cc_base.result_valid = i_live && i_x_ev.kind == EV_CC;
    cc_base.result = i_x_ev.cc;

    place_base = '0;
    place_base.conn = i_x_ev.conn;
    place_base.inc = i_x_ev.inc;
    place_base.slot = seg.slot;
    place_base.frame_off = seg.payload_off;
    place_base.seq = i_x_rxs.rcv_nxt;
    place_base.rcv_nxt = i_x_rxs.rcv_nxt;
    place_base.qp = i_x_tmpl.qp;

    cpl_base = '0;
    cpl_base.kind = CQ_STATE;
    cpl_base.status = ST_OK;
    cpl_base.qp = i_x_tmpl.qp;
    cpl_base.conn = i_x_ev.conn;
    cpl_base.inc = i_x_ev.inc;
  end

  // Segment, transmit event, timer expiry or host command of a connection
  rxs_t kind_rxs;
  logic kind_rxs_we;
  cc_req_t kind_cc;
  place_cmd_t kind_place;
  logic kind_rxbuf_valid;
  logic kind_retire_valid;
  logic kind_cpl_valid;
  cpl_req_t kind_cpl;
  logic kind_sched_valid;
  sched_op_e kind_sched_op;
  ctrl_bits_t kind_sched_ctrl;
  logic kind_ack_now;
  logic kind_dupack;
  logic kind_required;
  logic kind_rst_now;
  logic kind_edge_update;
  logic kind_challenge;
  logic kind_stat_dupack;
  logic kind_stat_rto;
  logic kind_stat_rto_spurious;
  logic kind_sack_taken;
  logic kind_lost_entry;
  logic kind_go_closed;
  logic kind_go_time_wait;
  logic kind_arm_rtx;
  logic kind_rearm_rto;
  logic kind_arm_persist;
  logic kind_arm_keepalive;
  logic [TICK_W-1:0] kind_keepalive_interval;
  logic kind_cancel_proto;
  logic kind_delack_wanted;
  logic kind_new_epoch;
  logic [1:0] kind_ack_owed;
  logic [3:0] kind_retries;

  bmj_rx_tcp_event_kind u_kind (
      .i_cfg               (i_cfg),
      .i_now_us            (i_now_us),
      .i_ts_clock          (i_ts_clock),
      .i_x_ev              (i_x_ev),
      .i_x_tmpl            (i_x_tmpl),
      .i_x_rxs             (i_x_rxs),
      .i_x_cong            (i_x_cong),
      .i_ev_rx             (i_ev_rx),
      .i_ev_host           (i_ev_host),
      .i_ev_timer          (i_ev_timer),
      .i_ev_tx             (i_ev_tx),
      .i_live              (i_live),
      .i_eff_mss           (i_eff_mss),
      .i_snd_nxt           (i_snd_nxt),
      .i_data_end          (i_data_end),
      .i_seq_in_wnd        (i_seq_in_wnd),
      .i_acceptable        (i_acceptable),
      .i_zero_wnd_ack_ok   (i_zero_wnd_ack_ok),
      .i_paws_fail         (i_paws_fail),
      .i_ts_update         (i_ts_update),
      .i_in_order          (i_in_order),
      .i_ooo_take          (i_ooo_take),
      .i_hole_filled       (i_hole_filled),
      .i_place_seq         (i_place_seq),
      .i_place_len         (i_place_len),
      .i_frame_off         (i_frame_off),
      .i_data_rcv_nxt      (i_data_rcv_nxt),
      .i_fin_fits          (i_fin_fits),
      .i_ooo_valid         (i_ooo_valid),
      .i_ooo               (i_ooo),
      .i_ack_beyond        (i_ack_beyond),
      .i_ack_new           (i_ack_new),
      .i_ack_all           (i_ack_all),
      .i_wnd_scaled        (i_wnd_scaled),
      .i_wnd_update_ok     (i_wnd_update_ok),
      .i_dup_candidate     (i_dup_candidate),
      .i_fin_acked         (i_fin_acked),
      .i_recover_reached   (i_recover_reached),
      .i_sacked_valid      (i_sacked_valid),
      .i_sacked            (i_sacked),
      .i_hs                (i_hs),
      .i_cc                (cc_base),
      .i_place             (place_base),
      .i_cpl               (cpl_base),
      .o_rxs               (kind_rxs),
      .o_rxs_we            (kind_rxs_we),
      .o_cc                (kind_cc),
      .o_place             (kind_place),
      .o_rxbuf_valid       (kind_rxbuf_valid),
      .o_retire_valid      (kind_retire_valid),
      .o_cpl_valid         (kind_cpl_valid),
      .o_cpl               (kind_cpl),
      .o_sched_valid       (kind_sched_valid),
      .o_sched_op          (kind_sched_op),
      .o_sched_ctrl        (kind_sched_ctrl),
      .o_ack_now           (kind_ack_now),
      .o_dupack            (kind_dupack),
      .o_required          (kind_required),
      .o_rst_now           (kind_rst_now),
      .o_edge_update       (kind_edge_update),
      .o_challenge         (kind_challenge),
      .o_stat_dupack       (kind_stat_dupack),
      .o_stat_rto          (kind_stat_rto),
      .o_stat_rto_spurious (kind_stat_rto_spurious),
      .o_sack_taken        (kind_sack_taken),
      .o_lost_entry        (kind_lost_entry),
      .o_go_closed         (kind_go_closed),
      .o_go_time_wait      (kind_go_time_wait),
      .o_arm_rtx           (kind_arm_rtx),
      .o_rearm_rto         (kind_rearm_rto),
      .o_arm_persist       (kind_arm_persist),
      .o_arm_keepalive     (kind_arm_keepalive),
      .o_keepalive_interval(kind_keepalive_interval),
      .o_cancel_proto      (kind_cancel_proto),
      .o_delack_wanted     (kind_delack_wanted),
      .o_new_epoch         (kind_new_epoch),
      .o_ack_owed          (kind_ack_owed),
      .o_retries           (kind_retries)
  );

  always_comb begin
    logic arm_keepalive;
    logic [TICK_W-1:0] keepalive_interval;
    logic delack_wanted;
    logic go_closed;
    logic go_time_wait;
    logic arm_rtx;
    logic rearm_rto;
    logic arm_persist;
    logic arm_syn;
    logic cancel_proto;
    logic new_epoch;
    logic [1:0] owed_nxt;
    logic [3:0] retries_nxt;

    o_tmpl = i_x_tmpl;
    o_tmpl_we = 1'b0;
    o_rxs = i_x_rxs;
    o_rxs_we = 1'b0;
    o_msg_inc = i_x_ev.inc;

    o_cc = cc_base;

    o_place_valid = i_ev_rx;
    o_place = place_base;

    o_rxbuf_valid = 1'b0;
    o_tmr = '0;
    o_tmr.cmd.conn = i_x_ev.conn;
    o_retire_valid = 1'b0;
    o_cpl_valid = 1'b0;
    o_cpl = cpl_base;
    o_ins_valid = 1'b0;
    o_sched_valid = 1'b0;
    o_sched_op = SM_LIMIT;
    o_sched_ctrl = '0;
    o_release_valid = 1'b0;
    o_rst_valid = 1'b0;
    o_rst = '0;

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

    delack_wanted = 1'b0;
    go_closed = 1'b0;
    go_time_wait = 1'b0;
    arm_rtx = 1'b0;
    rearm_rto = 1'b0;
    arm_persist = 1'b0;
    arm_syn = 1'b0;
    arm_keepalive = 1'b0;
    keepalive_interval = i_cfg.keepalive_us;
    cancel_proto = 1'b0;
    new_epoch = 1'b0;
    owed_nxt = OWED_SMALL;
    retries_nxt = i_x_rxs.retries;

    // Allocation of a host-established connection
    if (i_alloc) begin
      o_tmpl_we = 1'b1;
      o_rxs_we = 1'b1;
      o_cc.init = 1'b1;
      o_ins_valid = 1'b1;
      o_rxbuf_valid = 1'b1;
      o_msg_inc = i_new_inc;

      o_tmpl = tmpl_from_offload(host, i_new_inc);

      // Timer generations carry over so an expiry of the old incarnation never matches
      o_rxs = '0;
      retries_nxt = '0;
      o_rxs.state = TCP_ESTABLISHED;
      o_rxs.rcv_nxt = host.offload.rcv_nxt;
      o_rxs.ts_recent = host.offload.ts_recent;
      o_rxs.rcv_edge = host.offload.rcv_nxt;
      o_rxs.posted_edge = host.offload.rcv_nxt;
      o_rxs.ack_version = i_x_rxs.ack_version;
      o_rxs.snd_una = host.offload.snd_nxt;
      o_rxs.snd_wnd = host.offload.snd_wnd;
      o_rxs.snd_wl1 = host.offload.rcv_nxt;
      o_rxs.snd_wl2 = host.offload.snd_nxt;
      o_rxs.recover = host.offload.snd_nxt;
      o_rxs.ptimer_kind = PT_NONE;
      o_rxs.ptimer_gen = i_x_rxs.ptimer_gen;
      o_rxs.dtimer_gen = i_x_rxs.dtimer_gen;
      o_rxs.last_rx_us = i_now_us;
      arm_keepalive = host.offload.keepalive && i_cfg.keepalive_us != '0 && !i_hs.connect;
      if (i_hs.connect) begin
        o_tmpl = i_hs.tmpl;
        o_rxs  = i_hs.rxs;
      end

      // Connection setup
    end else if (i_hs.take) begin
      o_tmpl = i_hs.tmpl;
      o_tmpl_we = i_hs.tmpl_we;
      o_rxs = i_hs.rxs;
      o_rxs_we = 1'b1;
      o_edge_update = i_hs.ring_init;
      o_rxbuf_valid = i_hs.ring_init;
      o_cc.init = i_hs.cc_init;
      o_cpl_valid = i_hs.cpl_valid;
      o_cpl = i_hs.cpl;
      o_rst_valid = i_hs.rst_valid;
      o_rst = i_hs.rst;
      o_ack_now = i_hs.ack_now;
      o_dupack = i_hs.dupack;
      o_required = i_hs.required;
      o_challenge = i_hs.challenge;
      o_sched_valid = i_hs.syn || i_hs.limit;
      o_sched_op = i_hs.syn ? SM_CTRL : SM_LIMIT;
      o_sched_ctrl.syn = i_hs.syn;
      go_closed = i_hs.close;
      arm_syn = i_hs.arm;
      cancel_proto = i_hs.cancel;
      retries_nxt = i_hs.rxs.retries;

      // Segment for no connection: stateless RST (RFC 9293 section 3.10.7.1)
    end else if (i_ev_rx && !i_live) begin
      if (!seg.flags.rst && !(i_x_ev.rx.listen_hit && seg.flags.syn && !seg.flags.ack)) begin
        o_rst_valid = 1'b1;
      end
      o_rst.tuple = seg.tuple;
      o_rst.remote_mac = seg.remote_mac;
      o_rst.vlan_present = seg.vlan_present;
      o_rst.vlan_tci = seg.vlan_tci;
      o_rst.ack_flag = !seg.flags.ack;
      o_rst.seq = seg.flags.ack ? seg.ack : '0;
      o_rst.ack = i_x_ev.pre.rst_ack;

      // A connection's own event
    end else begin
      o_rxs = kind_rxs;
      o_rxs_we = kind_rxs_we;
      o_cc = kind_cc;
      o_place = kind_place;
      o_rxbuf_valid = kind_rxbuf_valid;
      o_retire_valid = kind_retire_valid;
      o_cpl_valid = kind_cpl_valid;
      o_cpl = kind_cpl;
      o_sched_valid = kind_sched_valid;
      o_sched_op = kind_sched_op;
      o_sched_ctrl = kind_sched_ctrl;
      o_ack_now = kind_ack_now;
      o_dupack = kind_dupack;
      o_required = kind_required;
      o_rst_now = kind_rst_now;
      o_edge_update = kind_edge_update;
      o_challenge = kind_challenge;
      o_stat_dupack = kind_stat_dupack;
      o_stat_rto = kind_stat_rto;
      o_stat_rto_spurious = kind_stat_rto_spurious;
      o_sack_taken = kind_sack_taken;
      o_lost_entry = kind_lost_entry;
      go_closed = kind_go_closed;
      go_time_wait = kind_go_time_wait;
      arm_rtx = kind_arm_rtx;
      rearm_rto = kind_rearm_rto;
      arm_persist = kind_arm_persist;
      arm_keepalive = kind_arm_keepalive;
      keepalive_interval = kind_keepalive_interval;
      cancel_proto = kind_cancel_proto;
      delack_wanted = kind_delack_wanted;
      new_epoch = kind_new_epoch;
      owed_nxt = kind_ack_owed;
      retries_nxt = kind_retries;
    end

    // Recovery epochs and the scheduler
    if (new_epoch) begin
      o_rxs.epoch = i_x_rxs.epoch + 1'b1;
      o_sched_valid = 1'b1;
      o_sched_op = SM_RTX;
    end
    o_rxs.retries = retries_nxt;

    if (go_time_wait) begin
      o_rxs.state = TCP_TIME_WAIT;
    end

    // Over the limit the challenge ACK is not sent, and the segment is still dropped
    if (o_challenge && !i_challenge_room) begin
      o_dupack   = 1'b0;
      o_required = 1'b0;
    end

    if (go_closed) begin
      o_rxs.state = TCP_CLOSED;
      o_rxs.ptimer_armed = 1'b0;
      o_rxs.dtimer_armed = 1'b0;
      o_tmpl_we = 1'b1;
      o_tmpl.in_use = 1'b0;
      o_release_valid = 1'b1;
      o_retire_valid = 1'b0;
      o_sched_valid = 1'b0;
      o_ack_now = 1'b0;
      o_dupack = 1'b0;
      o_required = 1'b0;
      delack_wanted = 1'b0;
      arm_rtx = 1'b0;
      arm_persist = 1'b0;
      arm_keepalive = 1'b0;
      cancel_proto = 1'b0;
    end

    // One timer command per event: a protocol arm, then a delayed-ACK arm, then a cancel
    o_tmr.cmd.op = TMR_ARM;
    o_tmr.cmd.which = TMR_PROTO;
    o_tmr.cmd.gen = i_x_rxs.ptimer_gen + 1'b1;
    if (go_time_wait || rearm_rto || arm_rtx || arm_persist || arm_syn || arm_keepalive) begin
      o_tmr.valid = 1'b1;
      o_rxs.ptimer_armed = 1'b1;
      o_rxs.ptimer_gen = o_tmr.cmd.gen;
      if (go_time_wait) begin
        o_rxs.ptimer_kind = PT_TIME_WAIT;
        o_tmr.interval_us = i_cfg.time_wait_us;
      end else if (arm_syn) begin
        o_rxs.ptimer_kind = PT_SYN;
        o_tmr.interval_us = i_hs.interval_us;
      end else if (rearm_rto) begin
        o_rxs.ptimer_kind = PT_RTX;
        o_tmr.interval_us = {8'd0, i_rto_backoff};
      end else if (arm_rtx) begin
        o_rxs.ptimer_kind = PT_RTX;
        o_tmr.interval_us = {8'd0, i_x_cong.rto_us};
      end else if (arm_persist) begin
        o_rxs.ptimer_kind = PT_PERSIST;
        o_tmr.interval_us = i_persist_interval;
      end else begin
        o_rxs.ptimer_kind = PT_KEEPALIVE;
        o_tmr.interval_us = keepalive_interval;
      end
    end

    if (delack_wanted) begin
      if (o_tmr.valid) begin
        o_ack_now = 1'b1;
      end else begin
        o_rxs.ack_owed = owed_nxt;
        if (!i_x_rxs.dtimer_armed) begin
          o_tmr.valid = 1'b1;
          o_tmr.cmd.which = TMR_DELACK;
          o_tmr.cmd.gen = i_x_rxs.dtimer_gen + 1'b1;
          o_tmr.interval_us = {8'd0, i_cfg.delack_us};
          o_rxs.dtimer_armed = 1'b1;
          o_rxs.dtimer_gen = o_tmr.cmd.gen;
        end
      end
    end else if (cancel_proto && !o_tmr.valid) begin
      o_rxs.ptimer_armed = 1'b0;
      o_rxs.ptimer_kind = PT_NONE;
      o_tmr.valid = 1'b1;
      o_tmr.cmd.op = TMR_CANCEL;
      o_tmr.cmd.gen = i_x_rxs.ptimer_gen;
      o_tmr.cmd.deadline_us = i_x_rxs.ptimer_deadline;
    end

    // A recovery started in X2 arms the retransmission timer with this
    // command. A duplicate ACK has no other timer to arm or cancel.
    if (go_closed) begin
      o_lost_entry = 1'b0;
    end
    if (o_lost_entry && !o_tmr.valid) begin
      o_tmr.interval_us = {8'd0, i_x_cong.rto_us};
    end

    if (o_ack_now || o_dupack) begin
      o_rxs.ack_owed = OWED_NONE;
      o_rxs.dtimer_armed = i_x_rxs.dtimer_armed && delack_wanted;
    end

    o_tmr.cmd.inc = o_msg_inc;
  end

endmodule

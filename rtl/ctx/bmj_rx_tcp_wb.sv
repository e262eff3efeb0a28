// X2 and W stages of the receive compute
//
// We register the X1 results, form the advertised window, run congestion
// control, form the send limit and add timer deadlines to the clock during
// X2, then register every bank write and message for W. A squashed receive
// event keeps only its placement command, cut to zero length so the frame
// slot is still freed. The ACK state (ACK number, window, TSecr, ECE) gets a
// new version whenever it changes, and the change goes to the transmit
// builder from W. A duplicate ACK whose own scoreboard makes SND.UNA lost
// starts its SACK recovery here in X2, because the loss summary of that
// scoreboard is only known in this stage.
module bmj_rx_tcp_wb
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_rx_tcp_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic [TICK_W-1:0] i_now_us,
    input logic i_valid,
    input logic i_ev_rx,
    input logic i_alloc,
    input conn_id_t i_conn,
    input inc_t i_msg_inc,
    input rxs_t i_old_rxs,
    input logic i_edge_update,
    input logic [3:0] i_rcv_ws,
    input logic i_ring_init,
    input rx2tx_t i_rx2tx,
    input logic i_tmpl_we,
    input tmpl_t i_tmpl,
    input logic i_rxs_we,
    input rxs_t i_rxs,
    input cong_t i_cong,
    input logic [15:0] i_mss,
    input cc_algo_e i_algo,
    input cc_req_t i_cc,
    input logic [RTT_W-1:0] i_rtt_us,
    input logic i_ack_hold,
    input logic i_place_valid,
    input place_cmd_t i_place,
    input logic i_rxbuf_valid,
    input rxbuf_post_t i_rxbuf,
    input tmr_plan_t i_tmr,
    input logic i_retire_valid,
    input retire_t i_retire,
    input logic i_cpl_valid,
    input cpl_req_t i_cpl,
    input logic i_ins_valid,
    input lookup_cmd_t i_ins,
    input logic i_sched_valid,
    input sched_msg_t i_sched,
    input logic i_release_valid,
    input release_t i_release,
    input logic i_rst_valid,
    input rst_req_t i_rst,
    input logic i_w_squash,
    input sack_sum_t i_x2_sack_sum,
    input logic i_lost_entry,
    input logic i_x2_una_lost,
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
    output ack_state_t o_ackst
);

  // X1 to X2 registers
  logic x2_valid_r;
  logic x2_ev_rx_r;
  logic x2_tmpl_we_r;
  logic x2_rxs_we_r;
  logic x2_place_valid_r;
  logic x2_rxbuf_valid_r;
  logic x2_tmr_valid_r;
  logic x2_retire_valid_r;
  logic x2_cpl_valid_r;
  logic x2_ins_valid_r;
  logic x2_sched_valid_r;
  logic x2_release_valid_r;
  logic x2_rst_valid_r;
  cc_req_t x2_cc_r;
  tmpl_t x2_tmpl_r;
  rxs_t x2_rxs_r;
  cong_t x2_cong_r;
  logic [15:0] x2_mss_r;
  cc_algo_e x2_algo_r;
  place_cmd_t x2_place_r;
  rxbuf_post_t x2_rxbuf_r;
  tmr_cmd_t x2_tmr_r;
  logic [TICK_W-1:0] x2_interval_r;
  retire_t x2_retire_r;
  cpl_req_t x2_cpl_r;
  lookup_cmd_t x2_ins_r;
  sched_msg_t x2_sched_r;
  release_t x2_release_r;
  rst_req_t x2_rst_r;
  rx2tx_t x2_rx2tx_r;
  logic x2_alloc_r;
  logic x2_lost_entry_r;
  conn_id_t x2_conn_r;
  inc_t x2_inc_r;
  seq_t x2_old_ack_r;
  seq_t x2_old_edge_r;
  logic [31:0] x2_old_tsecr_r;
  logic x2_old_ece_r;
  logic x2_ack_hold_r;
  logic [ACK_VER_W-1:0] x2_old_version_r;
  logic [31:0] dctcp_window;
  logic [31:0] x2_dctcp_window_r;
  logic x2_edge_update_r;
  logic [3:0] x2_rcv_ws_r;
  logic x2_ring_init_r;
  bmj_cc_pkg::rtt_est_t rtt_est;
  bmj_cc_pkg::rtt_est_t x2_rtt_est_r;

  // DCTCP cut of this event's cwnd, formed in X1 for X2
  bmj_cc_dctcp_cut u_dctcp_cut (
      .i_cwnd  (i_cong.cwnd),
      .i_alpha (i_cong.dctcp_alpha),
      .o_window(dctcp_window)
  );

  // RTT estimator on this event's sample, formed in X1 so that X2 forms only the RTO
  assign rtt_est = bmj_cc_pkg::rtt_estimate(
      i_cong.srtt_us8, i_cong.rttvar_us4, i_cong.rtt_valid, i_rtt_us
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_valid_r <= 1'b0;
      x2_ev_rx_r <= 1'b0;
      x2_tmpl_we_r <= 1'b0;
      x2_rxs_we_r <= 1'b0;
      x2_place_valid_r <= 1'b0;
      x2_rxbuf_valid_r <= 1'b0;
      x2_tmr_valid_r <= 1'b0;
      x2_retire_valid_r <= 1'b0;
      x2_cpl_valid_r <= 1'b0;
      x2_ins_valid_r <= 1'b0;
      x2_sched_valid_r <= 1'b0;
      x2_release_valid_r <= 1'b0;
      x2_rst_valid_r <= 1'b0;
      x2_cc_r <= '0;
      x2_rx2tx_r <= '0;
      x2_alloc_r <= 1'b0;
      x2_lost_entry_r <= 1'b0;
    end else begin
      x2_valid_r <= i_valid;
      x2_ev_rx_r <= i_ev_rx;
      x2_tmpl_we_r <= i_tmpl_we;
      x2_rxs_we_r <= i_rxs_we;
      x2_place_valid_r <= i_place_valid;
      x2_rxbuf_valid_r <= i_rxbuf_valid;
      x2_tmr_valid_r <= i_tmr.valid;
      x2_retire_valid_r <= i_retire_valid;
      x2_cpl_valid_r <= i_cpl_valid;
      x2_ins_valid_r <= i_ins_valid;
      x2_sched_valid_r <= i_sched_valid;
      x2_release_valid_r <= i_release_valid;
      x2_rst_valid_r <= i_rst_valid;
      x2_cc_r <= i_cc;
      x2_rx2tx_r <= i_rx2tx;
      x2_alloc_r <= i_valid && i_alloc;
      x2_lost_entry_r <= i_valid && i_lost_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_tmpl_r <= i_tmpl;
    x2_rxs_r <= i_rxs;
    x2_cong_r <= i_cong;
    x2_mss_r <= i_mss;
    x2_algo_r <= i_algo;
    x2_place_r <= i_place;
    x2_rxbuf_r <= i_rxbuf;
    x2_tmr_r <= i_tmr.cmd;
    x2_interval_r <= i_tmr.interval_us;
    x2_retire_r <= i_retire;
    x2_cpl_r <= i_cpl;
    x2_ins_r <= i_ins;
    x2_sched_r <= i_sched;
    x2_release_r <= i_release;
    x2_rst_r <= i_rst;
    x2_conn_r <= i_conn;
    x2_inc_r <= i_msg_inc;
    x2_old_ack_r <= i_old_rxs.rcv_nxt;
    x2_old_edge_r <= i_old_rxs.rcv_edge;
    x2_old_tsecr_r <= i_old_rxs.ts_recent;
    x2_old_ece_r <= i_old_rxs.ece_pending;
    x2_ack_hold_r <= i_ack_hold;
    x2_old_version_r <= i_old_rxs.ack_version;
    x2_dctcp_window_r <= dctcp_window;
    x2_rtt_est_r <= rtt_est;
    x2_edge_update_r <= i_edge_update;
    x2_rcv_ws_r <= i_rcv_ws;
    x2_ring_init_r <= i_ring_init;
  end

  // Window field and right edge of the state this event writes
  logic [15:0] wnd_field;
  seq_t wnd_edge;
  seq_t rcv_edge;

  bmj_rx_tcp_wnd u_wnd (
      .i_rcv_nxt    (x2_rxs_r.rcv_nxt),
      .i_posted_edge(x2_rxs_r.posted_edge),
      .i_rcv_ws     (x2_rcv_ws_r),
      .o_field      (wnd_field),
      .o_edge       (wnd_edge)
  );

  assign rcv_edge = x2_edge_update_r ? wnd_edge : x2_rxs_r.rcv_edge;

  // ACK state version. The right edge stands for the window field, which is
  // a function of it and RCV.NXT. An allocation always starts a new version.
  logic ackst_changed;
  logic [ACK_VER_W-1:0] ack_version;

  assign ackst_changed = x2_valid_r && x2_rxs_we_r && (x2_alloc_r ||
      x2_rxs_r.rcv_nxt != x2_old_ack_r || rcv_edge != x2_old_edge_r ||
      x2_rxs_r.ts_recent != x2_old_tsecr_r || x2_rxs_r.ece_pending != x2_old_ece_r);
  assign ack_version = ackst_changed ? x2_old_version_r + 1'b1 : x2_old_version_r;

  // SACK recovery started by this ACK's scoreboard (RFC 6675 section 5)
  logic lost_enter;
  logic [EPOCH_W-1:0] epoch_next;

  assign lost_enter = x2_lost_entry_r && i_x2_una_lost && !x2_tmr_valid_r;
  assign epoch_next = x2_rxs_r.epoch + 1'b1;

  always_comb begin
    o_rx2tx = x2_rx2tx_r;
    o_rx2tx.wnd = wnd_field;
    o_rx2tx.version = ack_version;
    if (lost_enter) begin
      o_rx2tx.epoch = epoch_next;
    end
  end

  // Congestion control
  cong_t cong_nxt;
  logic cong_changed;
  logic [31:0] base_cwnd;
  logic [31:0] loss_ssthresh;

  bmj_cc u_cc (
      .i_cfg           (i_cfg),
      .i_cong          (x2_cong_r),
      .i_mss           (x2_mss_r),
      .i_algo          (x2_algo_r),
      .i_init          (x2_cc_r.init),
      .i_ack_new       (x2_cc_r.ack_new),
      .i_acked         (x2_cc_r.acked),
      .i_dup_inflate   (x2_cc_r.dup_inflate),
      .i_recovery_enter(x2_cc_r.recovery_enter),
      .i_sack_recovery (x2_cc_r.sack_recovery),
      .i_partial_ack   (x2_cc_r.partial_ack),
      .i_full_ack      (x2_cc_r.full_ack),
      .i_timeout       (x2_cc_r.timeout),
      .i_rto_record    (x2_cc_r.rto_record),
      .i_rto_undo      (x2_cc_r.rto_undo),
      .i_flight        (x2_cc_r.flight),
      .i_rtt_valid     (x2_cc_r.rtt_valid),
      .i_rtt_est       (x2_rtt_est_r),
      .i_now_us        (i_now_us),
      .i_ece           (x2_cc_r.ece),
      .i_dctcp_window  (x2_dctcp_window_r),
      .i_result_valid  (x2_cc_r.result_valid),
      .i_result        (x2_cc_r.result),
      .i_late_enter    (lost_enter),
      .o_cong          (cong_nxt),
      .o_changed       (cong_changed),
      .o_base_cwnd     (base_cwnd),
      .o_loss_ssthresh (loss_ssthresh)
  );

  // Send limit, with one SMSS past cwnd for each of the first two duplicate
  // ACKs outside a recovery (limited transmit, RFC 3042). Both ends of the
  // smaller window and the compare are sums from cwnd, side by side, and a
  // recovery that starts in X2 has its own limit, so the late start picks.
  // The ends are picked with masks, because synthesis folds a mux of two sums
  // with a shared operand into one sum behind the select.
  logic [31:0] limited_extra;
  logic [32:0] base_total;
  logic [33:0] base_over;
  logic base_below;
  seq_t base_limit;
  seq_t base_cwnd_limit;
  logic [32:0] loss_over;
  seq_t loss_cwnd_limit;
  seq_t loss_limit;
  seq_t wnd_limit;
  seq_t send_limit;

  assign limited_extra = (x2_rxs_r.in_recovery || x2_rxs_r.recover_valid) ? '0 :
      (x2_rxs_r.dupacks == 4'd1) ? {16'd0, x2_mss_r} :
      (x2_rxs_r.dupacks >= 4'd2) ? {15'd0, x2_mss_r, 1'b0} : '0;
  assign wnd_limit = x2_rxs_r.snd_una + x2_rxs_r.snd_wnd;

  // cwnd plus the extra wraps at 32 bits before it meets the window
  assign base_total = {1'b0, base_cwnd} + {1'b0, limited_extra};
  assign base_over = {2'b0, base_cwnd} + {2'b0, limited_extra} - {2'b0, x2_rxs_r.snd_wnd};
  assign base_below = base_total[32] ? (base_over[33:32] == 2'b00) : base_over[33];
  assign base_cwnd_limit = x2_rxs_r.snd_una + base_cwnd + limited_extra;
  assign base_limit = (base_cwnd_limit & {32{base_below}}) | (wnd_limit & {32{!base_below}});

  assign loss_over = {1'b0, loss_ssthresh} - {1'b0, x2_rxs_r.snd_wnd};
  assign loss_cwnd_limit = x2_rxs_r.snd_una + loss_ssthresh;
  assign loss_limit = (loss_cwnd_limit & {32{loss_over[32]}}) | (wnd_limit & {32{!loss_over[32]}});

  assign send_limit = lost_enter ? loss_limit : base_limit;

  // Timer deadlines
  logic [TICK_W-1:0] deadline;
  tmr_cmd_t tmr_x2;
  rxs_t rxs_x2;

  assign deadline = i_now_us + x2_interval_r;

  always_comb begin
    tmr_x2 = x2_tmr_r;
    rxs_x2 = x2_rxs_r;
    rxs_x2.rcv_edge = rcv_edge;
    rxs_x2.ack_version = ack_version;
    rxs_x2.sack_sum = i_x2_sack_sum;
    if (lost_enter) begin
      rxs_x2.in_recovery = 1'b1;
      rxs_x2.recover_valid = 1'b1;
      rxs_x2.recover = x2_sched_r.snd_nxt;
      rxs_x2.epoch = epoch_next;
      rxs_x2.ptimer_armed = 1'b1;
      rxs_x2.ptimer_kind = PT_RTX;
      rxs_x2.ptimer_gen = x2_tmr_r.gen;
    end
    if (x2_tmr_r.op == TMR_ARM) begin
      tmr_x2.deadline_us = deadline;
      if ((x2_tmr_valid_r || lost_enter) && x2_tmr_r.which == TMR_PROTO) begin
        rxs_x2.ptimer_deadline = deadline;
      end
      if (x2_tmr_valid_r && x2_tmr_r.which == TMR_DELACK) begin
        rxs_x2.dtimer_deadline = deadline;
      end
    end
  end

  // X2 to W registers
  logic w_ev_rx_r;
  logic w_tmpl_we_r;
  logic w_rxs_we_r;
  logic w_cong_we_r;
  logic w_rxbuf_valid_r;
  logic w_tmr_valid_r;
  logic w_retire_valid_r;
  logic w_cpl_valid_r;
  logic w_ins_valid_r;
  logic w_sched_valid_r;
  logic w_release_valid_r;
  logic w_rst_valid_r;
  logic w_ackst_valid_r;
  place_cmd_t w_place_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ev_rx_r <= 1'b0;
      w_tmpl_we_r <= 1'b0;
      w_rxs_we_r <= 1'b0;
      w_cong_we_r <= 1'b0;
      o_place_valid <= 1'b0;
      w_rxbuf_valid_r <= 1'b0;
      w_tmr_valid_r <= 1'b0;
      w_retire_valid_r <= 1'b0;
      w_cpl_valid_r <= 1'b0;
      w_ins_valid_r <= 1'b0;
      w_sched_valid_r <= 1'b0;
      w_release_valid_r <= 1'b0;
      w_rst_valid_r <= 1'b0;
      w_ackst_valid_r <= 1'b0;
    end else begin
      w_ev_rx_r <= x2_valid_r && x2_ev_rx_r;
      w_tmpl_we_r <= x2_tmpl_we_r;
      w_rxs_we_r <= x2_rxs_we_r;
      w_cong_we_r <= x2_valid_r && cong_changed;
      o_place_valid <= x2_place_valid_r;
      w_rxbuf_valid_r <= x2_rxbuf_valid_r;
      w_tmr_valid_r <= x2_tmr_valid_r || lost_enter;
      w_retire_valid_r <= x2_retire_valid_r;
      w_cpl_valid_r <= x2_cpl_valid_r;
      w_ins_valid_r <= x2_ins_valid_r;
      w_sched_valid_r <= x2_sched_valid_r || lost_enter;
      w_release_valid_r <= x2_release_valid_r;
      w_rst_valid_r <= x2_rst_valid_r;
      w_ackst_valid_r <= ackst_changed;
    end
  end

  always_ff @(posedge i_clk) begin
    o_w_tmpl <= x2_tmpl_r;
    o_w_rxs <= rxs_x2;
    o_w_cong <= cong_nxt;
    w_place_r <= x2_place_r;
    o_rxbuf <= x2_rxbuf_r;
    o_tmr_cmd <= tmr_x2;
    o_retire <= x2_retire_r;
    o_cpl <= x2_cpl_r;
    o_ins_cmd <= x2_ins_r;
    o_sched <= x2_sched_r;
    o_sched.snd_limit <= send_limit;
    if (lost_enter) begin
      o_sched.op <= SM_RTX;
      o_sched.epoch <= epoch_next;
    end
    o_release <= x2_release_r;
    o_rst <= x2_rst_r;
    o_ackst.conn <= x2_conn_r;
    o_ackst.inc <= x2_inc_r;
    o_ackst.version <= ack_version;
    o_ackst.ack <= x2_rxs_r.rcv_nxt;
    o_ackst.wnd <= wnd_field;
    o_ackst.tsecr <= x2_rxs_r.ts_recent;
    o_ackst.ece <= x2_rxs_r.ece_pending;
    o_ackst.hold <= x2_ack_hold_r;
  end

  // W outputs
  logic w_keep;

  assign w_keep = !(w_ev_rx_r && i_w_squash);
  assign o_w_tmpl_we = w_tmpl_we_r && w_keep;
  assign o_w_rxs_we = w_rxs_we_r && w_keep;
  assign o_w_cong_we = w_cong_we_r && w_keep;
  assign o_rxbuf_valid = w_rxbuf_valid_r && w_keep;
  assign o_tmr_valid = w_tmr_valid_r && w_keep;
  assign o_retire_valid = w_retire_valid_r && w_keep;
  assign o_cpl_valid = w_cpl_valid_r && w_keep;
  assign o_ins_valid = w_ins_valid_r && w_keep;
  assign o_sched_valid = w_sched_valid_r && w_keep;
  assign o_release_valid = w_release_valid_r && w_keep;
  assign o_rst_valid = w_rst_valid_r && w_keep;
  assign o_ackst_valid = w_ackst_valid_r && w_keep;

  always_comb begin
    o_place = w_place_r;
    if (!w_keep) begin
      o_place.len = '0;
      o_place.fin = 1'b0;
    end
  end

`ifndef SYNTHESIS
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

  a_ackst_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ackst_valid |-> (o_w_rxs_we && o_w_rxs.ack_version == o_ackst.version &&
      o_w_rxs.rcv_nxt == o_ackst.ack));

  // A FIN takes a sequence number but no buffer, so a FIN taken at the posted
  // edge leaves RCV.NXT and a zero window's right edge one past that edge
  seq_t space_top;

  assign space_top = x2_rxs_r.posted_edge +
      {31'd0, x2_rxs_r.fin_rcvd && x2_rxs_r.fin_seq == x2_rxs_r.posted_edge};

  // The right edge falls back by less than one unit, and passes the top of
  // the receive space only by the one-unit minimum
  a_rcv_edge_within_unit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x2_valid_r && x2_edge_update_r && !x2_alloc_r && !x2_ring_init_r &&
       x2_rxs_r.state != TCP_CLOSED && wnd_field != 16'hFFFF) |->
      (seq_lt(
      x2_old_edge_r, rcv_edge + (32'd1 << x2_rcv_ws_r)
  ) && seq_lt(
      rcv_edge, space_top + (32'd1 << x2_rcv_ws_r)
  )));

  // The late recovery start is the only congestion request of its event
  a_lost_entry_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x2_lost_entry_r |-> !(x2_cc_r.init || x2_cc_r.ack_new || x2_cc_r.dup_inflate ||
      x2_cc_r.recovery_enter || x2_cc_r.partial_ack || x2_cc_r.full_ack || x2_cc_r.timeout ||
      x2_cc_r.rto_record || x2_cc_r.rto_undo || x2_cc_r.rtt_valid || x2_cc_r.result_valid));

  // The late recovery start has the protocol timer to itself
  a_lost_entry_timer_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x2_lost_entry_r |-> (!x2_tmr_valid_r && x2_tmr_r.op == TMR_ARM &&
      x2_tmr_r.which == TMR_PROTO && !x2_rxs_r.in_recovery && !x2_rxs_r.recover_valid));

  a_timer_deadline_recorded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tmr_valid && o_tmr_cmd.op == TMR_ARM && o_tmr_cmd.which == TMR_PROTO) |->
      (o_w_rxs.ptimer_deadline == o_tmr_cmd.deadline_us && o_w_rxs.ptimer_armed));
`endif

endmodule

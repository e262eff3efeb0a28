// Transmit part of the protocol compute
//
// In X1 we size what a TX event may send from the banks as read: the next
// retransmission hole at or above the frontier first, else new data from
// SND.NXT under SND.UNA + min(cwnd, SND.WND), else a pure control segment.
// Holes skip the ranges on the SACK scoreboard (RFC 6675), and without one a
// recovery epoch resends one segment at SND.UNA (RFC 6582). In X2 the receive
// compute's results complete the headers, and every message and the
// transmit-state write are registered for W.
module bmj_tx_compute
  import bmj_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Configuration is not used until keepalive is built
    input cfg_t i_cfg,
    // Pacing departures are computed by tx_sched
    input logic [63:0] i_time_ns,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TICK_W-1:0] i_now_us,
    input logic i_x_valid,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input txs_t i_x_txs,
    input logic i_x_stale,
    input logic i_w_squash,
    input rx2tx_t i_rx2tx,
    output logic o_w_txs_we,
    output txs_t o_w_txs,
    output logic o_seg_valid,
    output seg_cmd_t o_seg,
    output logic o_ack_valid,
    output ack_req_t o_ack,
    output logic o_sched_valid,
    output sched_msg_t o_sched
);

  localparam int TS_TICK_SHIFT = 10;
  localparam logic [15:0] TS_OPTION_BYTES = 16'd12;

  function automatic logic is_sending(input tcp_state_e state);
    return state inside {TCP_ESTABLISHED, TCP_CLOSE_WAIT, TCP_FIN_WAIT_1, TCP_CLOSING,
                         TCP_LAST_ACK};
  endfunction

  function automatic seq_t seq_min(input seq_t a, input seq_t b);
    return seq_lt(a, b) ? a : b;
  endfunction

  function automatic logic [31:0] len_min(input logic [31:0] a, input logic [31:0] b);
    return (a < b) ? a : b;
  endfunction

  // Timestamp clock: TSval counts 1,024 us units in 32 bits, so we extend the
  // 32-bit microsecond count by counting its wraps
  localparam int TS_HIGH_W = TS_TICK_SHIFT;

  logic [TS_HIGH_W-1:0] ts_high_r;
  logic now_top_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ts_high_r <= '0;
      now_top_r <= 1'b0;
    end else begin
      now_top_r <= i_now_us[TICK_W-1];
      if (now_top_r && !i_now_us[TICK_W-1]) begin
        ts_high_r <= ts_high_r + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // X1 decode

  tx_event_t txev;
  logic ev_rx;
  logic ev_tx;
  logic ev_host;
  logic alloc;
  logic live;
  logic [31:0] eff_mss;

  assign txev = i_x_ev.tx;
  assign ev_rx = i_x_valid && i_x_ev.kind == EV_RX;
  assign ev_tx = i_x_valid && i_x_ev.kind == EV_TX;
  assign ev_host = i_x_valid && (i_x_ev.kind == EV_HOST || i_x_ev.kind == EV_CONN);
  assign alloc = ev_host && i_x_ev.host.alloc && i_x_ev.host.op == OP_OFFLOAD;
  assign live = i_x_valid && !i_x_stale && i_x_tmpl.in_use;
  assign eff_mss = {16'd0, i_x_tmpl.ts_ok ? i_x_tmpl.mss - TS_OPTION_BYTES : i_x_tmpl.mss};

  // Send limit
  seq_t snd_una;
  seq_t snd_nxt;
  logic [31:0] send_window;
  seq_t send_limit;
  logic [31:0] room;

  assign snd_una = i_x_rxs.snd_una;
  assign snd_nxt = i_x_txs.snd_nxt;
  assign send_window = len_min(i_x_cong.cwnd, i_x_rxs.snd_wnd);
  assign send_limit = snd_una + send_window;
  assign room = seq_lt(snd_nxt, send_limit) ? send_limit - snd_nxt : '0;

  // Retransmission frontier of the current epoch
  logic new_epoch;
  seq_t frontier;
  logic sack_mode;
  logic newreno_recovery;

  assign new_epoch = i_x_rxs.epoch != i_x_txs.rtx_epoch;
  assign frontier = (new_epoch || seq_lt(i_x_txs.rtx_next, snd_una)) ? snd_una : i_x_txs.rtx_next;
  assign sack_mode = i_x_tmpl.sack_ok && i_x_rxs.sacked_valid != '0;
  assign newreno_recovery = i_x_rxs.in_recovery && !sack_mode;

  // Scoreboard ranges against the frontier; every compare works on the bank
  // values so the hole bounds need no chained compares
  logic [SACK_BLOCKS-1:0] holds_frontier;
  logic [SACK_BLOCKS-1:0] above_frontier;
  logic [SACK_BLOCKS-1:0] nearest;
  logic [SACK_BLOCKS-1:0] highest;

  always_comb begin
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      holds_frontier[i] = i_x_rxs.sacked_valid[i] && seq_le(i_x_rxs.sacked[i].left, frontier) &&
          seq_lt(frontier, i_x_rxs.sacked[i].right);
      above_frontier[i] = i_x_rxs.sacked_valid[i] && seq_lt(frontier, i_x_rxs.sacked[i].left);
    end
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      nearest[i] = above_frontier[i];
      highest[i] = i_x_rxs.sacked_valid[i];
      for (int j = 0; j < SACK_BLOCKS; j++) begin
        if (j < i) begin
          if (above_frontier[j] && seq_le(i_x_rxs.sacked[j].left, i_x_rxs.sacked[i].left)) begin
            nearest[i] = 1'b0;
          end
          if (i_x_rxs.sacked_valid[j] && seq_le(
                  i_x_rxs.sacked[i].right, i_x_rxs.sacked[j].right
              )) begin
            highest[i] = 1'b0;
          end
        end else if (j > i) begin
          if (above_frontier[j] && seq_lt(i_x_rxs.sacked[j].left, i_x_rxs.sacked[i].left)) begin
            nearest[i] = 1'b0;
          end
          if (i_x_rxs.sacked_valid[j] && seq_lt(
                  i_x_rxs.sacked[i].right, i_x_rxs.sacked[j].right
              )) begin
            highest[i] = 1'b0;
          end
        end
      end
    end
  end

  // Hole bounds: past a SACKed range that holds the frontier, up to the next
  // SACKed range, and in SACK recovery not past the highest SACKed byte
  seq_t rtx_start;
  seq_t rtx_end;
  logic rtx_work;
  logic [31:0] rtx_cap;
  logic [31:0] rtx_fin_dist;
  logic rtx_fin_in_range;
  logic [31:0] rtx_len;
  logic rtx_fin;

  always_comb begin
    seq_t bound;
    logic bounded;
    rtx_start = frontier;
    bound = i_x_rxs.recover;
    bounded = 1'b0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (sack_mode && holds_frontier[i]) begin
        rtx_start = i_x_rxs.sacked[i].right;
      end
      if (sack_mode && nearest[i]) begin
        bound   = i_x_rxs.sacked[i].left;
        bounded = 1'b1;
      end
    end
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (sack_mode && !bounded && i_x_rxs.in_recovery && highest[i]) begin
        bound = i_x_rxs.sacked[i].right;
      end
    end
    if (newreno_recovery) begin
      rtx_end = seq_min(snd_una + eff_mss, i_x_rxs.recover);
    end else begin
      rtx_end = seq_min(bound, i_x_rxs.recover);
    end
  end

  assign rtx_work = i_x_rxs.recover_valid && seq_lt(
      rtx_start, rtx_end
  ) && seq_le(
      rtx_end, snd_nxt
  ) && (newreno_recovery || seq_lt(
      rtx_start, send_limit
  ));

  always_comb begin
    rtx_cap = len_min(eff_mss, rtx_end - rtx_start);
    if (!newreno_recovery) begin
      rtx_cap = len_min(rtx_cap, send_limit - rtx_start);
    end
  end

  assign rtx_fin_dist = i_x_txs.fin_seq - rtx_start;
  assign rtx_fin_in_range = i_x_txs.fin_sent && seq_le(
      rtx_start, i_x_txs.fin_seq
  ) && seq_lt(
      i_x_txs.fin_seq, rtx_end
  );
  assign rtx_len = rtx_fin_in_range ? len_min(rtx_cap, rtx_fin_dist) : rtx_cap;
  assign rtx_fin = rtx_fin_in_range && rtx_fin_dist < rtx_cap;

  // New data from SND.NXT, with the FIN when it reaches the close mark
  seq_t data_end;
  logic [31:0] avail;
  logic [31:0] new_len;
  logic new_fin;
  logic new_work;

  assign data_end = txev.fin_marked ? txev.queued_end - 1'b1 : txev.queued_end;
  assign avail = seq_lt(snd_nxt, data_end) ? data_end - snd_nxt : '0;
  assign new_len = len_min(len_min(eff_mss, avail), room);
  assign new_fin = txev.fin_marked && !i_x_txs.fin_sent && new_len == avail && room > new_len;
  assign new_work = new_len != '0 || new_fin;

  // ---------------------------------------------------------------------------
  // X1 decisions

  logic send_nxt;
  logic send_rtx_nxt;
  logic send_ctrl_nxt;
  logic ineligible_nxt;
  logic init_nxt;
  logic abort_rst_nxt;
  ctrl_bits_t built_nxt;
  seq_t seg_seq_nxt;
  logic [15:0] seg_len_nxt;
  tcp_flags_t seg_flags_nxt;
  txs_t txs_nxt;
  logic txs_we_nxt;

  always_comb begin
    logic data_grant;
    logic ctrl_any;

    data_grant = txev.kind != GRANT_CTRL;
    ctrl_any = txev.ctrl.ack || txev.ctrl.wnd_update || txev.ctrl.probe || txev.ctrl.rst ||
        txev.ctrl.dupacks != '0;

    send_nxt = 1'b0;
    send_rtx_nxt = 1'b0;
    send_ctrl_nxt = 1'b0;
    ineligible_nxt = 1'b0;
    init_nxt = 1'b0;
    abort_rst_nxt = 1'b0;
    built_nxt = '0;
    seg_seq_nxt = snd_nxt;
    seg_len_nxt = '0;
    seg_flags_nxt = '0;
    seg_flags_nxt.ack = 1'b1;
    txs_nxt = i_x_txs;
    txs_we_nxt = 1'b0;

    if (alloc) begin
      init_nxt = 1'b1;
      txs_we_nxt = 1'b1;
      txs_nxt = '0;
      txs_nxt.snd_nxt = i_x_ev.host.offload.snd_nxt;
      txs_nxt.rtx_next = i_x_ev.host.offload.snd_nxt;
      txs_nxt.last_ack_sent = i_x_ev.host.offload.rcv_nxt;

    end else if (ev_tx && live) begin
      txs_we_nxt = 1'b1;
      if (new_epoch) begin
        txs_nxt.rtx_epoch = i_x_rxs.epoch;
        txs_nxt.rtx_next  = snd_una;
      end

      // Any data segment carries the ACK and window, and makes a probe needless
      built_nxt.ack = txev.ctrl.ack;
      built_nxt.wnd_update = txev.ctrl.wnd_update;
      built_nxt.probe = txev.ctrl.probe;
      if (data_grant && is_sending(i_x_rxs.state) && rtx_work) begin
        send_nxt = 1'b1;
        send_rtx_nxt = 1'b1;
        seg_seq_nxt = rtx_start;
        seg_len_nxt = rtx_len[15:0];
        seg_flags_nxt.fin = rtx_fin;
        txs_nxt.rtx_next = rtx_start + rtx_len + {31'd0, rtx_fin};
      end else if (data_grant && is_sending(i_x_rxs.state) && new_work) begin
        send_nxt = 1'b1;
        seg_len_nxt = new_len[15:0];
        seg_flags_nxt.fin = new_fin;
        seg_flags_nxt.psh = new_len == avail && new_len != '0;
        txs_nxt.snd_nxt = snd_nxt + new_len + {31'd0, new_fin};
        if (new_fin) begin
          txs_nxt.fin_sent = 1'b1;
          txs_nxt.fin_seq  = data_end;
        end
      end else begin
        ineligible_nxt = data_grant;
        if (ctrl_any || !data_grant) begin
          send_ctrl_nxt = 1'b1;
          built_nxt.dupacks = (txev.ctrl.dupacks != '0) ? 3'd1 : 3'd0;
          built_nxt.syn = txev.ctrl.syn;
          if (txev.ctrl.rst) begin
            seg_flags_nxt.rst = 1'b1;
            built_nxt.rst = 1'b1;
            built_nxt.probe = 1'b0;
          end else if (txev.ctrl.probe) begin
            // Zero-window probe below SND.UNA, so SND.NXT is never moved
            seg_seq_nxt = snd_una - 1'b1;
          end
        end else begin
          built_nxt = '0;
        end
      end

    end else if (ev_host && live && i_x_ev.host.op == OP_ABORT) begin
      abort_rst_nxt = 1'b1;
      seg_flags_nxt.rst = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // X1 to X2 registers

  logic x2_ev_rx_r;
  logic x2_send_r;
  logic x2_send_ctrl_r;
  logic x2_ineligible_r;
  logic x2_init_r;
  logic x2_abort_rst_r;
  logic x2_reply_r;
  ctrl_bits_t x2_built_r;
  logic x2_txs_we_r;
  txs_t x2_txs_r;
  conn_id_t x2_conn_r;
  inc_t x2_inc_r;
  tmpl_t x2_tmpl_r;
  stamp_t x2_stamp_r;
  seq_t x2_seq_r;
  logic [15:0] x2_len_r;
  tcp_flags_t x2_flags_r;
  seq_t x2_limit_r;
  seq_t x2_queued_end_r;
  logic [EPOCH_W-1:0] x2_epoch_r;
  logic x2_paced_r;
  logic [39:0] x2_depart_r;
  logic [31:0] x2_tsval_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_ev_rx_r <= 1'b0;
      x2_send_r <= 1'b0;
      x2_send_ctrl_r <= 1'b0;
      x2_ineligible_r <= 1'b0;
      x2_init_r <= 1'b0;
      x2_abort_rst_r <= 1'b0;
      x2_reply_r <= 1'b0;
      x2_txs_we_r <= 1'b0;
    end else begin
      x2_ev_rx_r <= ev_rx && live;
      x2_send_r <= send_nxt;
      x2_send_ctrl_r <= send_ctrl_nxt;
      x2_ineligible_r <= ineligible_nxt;
      x2_init_r <= init_nxt;
      x2_abort_rst_r <= abort_rst_nxt;
      x2_reply_r <= ev_tx && live;
      x2_txs_we_r <= txs_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_txs_r  <= txs_nxt;
    x2_conn_r <= i_x_ev.conn;
    x2_inc_r  <= alloc ? i_x_tmpl.inc + 1'b1 : i_x_ev.inc;
    x2_tmpl_r <= i_x_tmpl;
    if (alloc) begin
      x2_tmpl_r.pace_en <= i_x_ev.host.offload.pace_en;
      x2_tmpl_r.pace_ps_per_byte <= i_x_ev.host.offload.pace_ps_per_byte;
    end
    x2_stamp_r <= i_x_ev.rx.seg.stamp;
    x2_seq_r <= seg_seq_nxt;
    x2_len_r <= seg_len_nxt;
    x2_flags_r <= seg_flags_nxt;
    x2_limit_r <= send_limit;
    x2_queued_end_r <= alloc ? i_x_ev.host.offload.snd_nxt : txev.queued_end;
    x2_epoch_r <= alloc ? '0 : i_x_rxs.epoch;
    x2_paced_r <= txev.kind == GRANT_PACED;
    x2_depart_r <= txev.depart_ns;
    x2_built_r <= built_nxt;
    x2_tsval_r <= {ts_high_r, i_now_us[TICK_W-1:TS_TICK_SHIFT]};
  end

  // ---------------------------------------------------------------------------
  // X2: headers from the receive compute's results

  logic ack_nxt;
  logic seg_out_nxt;
  txs_t w_txs_nxt;
  logic [31:0] init_window;
  seq_t init_limit;

  assign ack_nxt = x2_ev_rx_r && (i_rx2tx.ack_now || i_rx2tx.dupack);
  assign seg_out_nxt = x2_send_r || x2_send_ctrl_r || (x2_abort_rst_r && i_rx2tx.rst_now);
  assign init_window = len_min(i_rx2tx.cwnd, i_rx2tx.snd_wnd);
  assign init_limit = i_rx2tx.snd_una + init_window;

  always_comb begin
    w_txs_nxt = x2_txs_r;
    if (ack_nxt || seg_out_nxt) begin
      w_txs_nxt.ip_id = x2_txs_r.ip_id + 1'b1;
      w_txs_nxt.last_ack_sent = i_rx2tx.rcv_nxt;
      w_txs_nxt.last_wnd_sent = i_rx2tx.wnd;
    end
  end

  // ---------------------------------------------------------------------------
  // X2 to W registers

  logic w_ev_rx_r;
  logic w_txs_we_r;
  logic w_seg_valid_r;
  logic w_ack_valid_r;
  logic w_sched_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_ev_rx_r <= 1'b0;
      w_txs_we_r <= 1'b0;
      w_seg_valid_r <= 1'b0;
      w_ack_valid_r <= 1'b0;
      w_sched_valid_r <= 1'b0;
    end else begin
      w_ev_rx_r <= x2_ev_rx_r;
      w_txs_we_r <= x2_txs_we_r || ack_nxt || seg_out_nxt;
      w_seg_valid_r <= seg_out_nxt;
      w_ack_valid_r <= ack_nxt;
      w_sched_valid_r <= x2_init_r || x2_reply_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_w_txs <= w_txs_nxt;

    o_seg.conn <= x2_conn_r;
    o_seg.inc <= x2_inc_r;
    o_seg.tmpl <= x2_tmpl_r;
    o_seg.seq <= x2_seq_r;
    o_seg.ack <= i_rx2tx.rcv_nxt;
    o_seg.wnd <= i_rx2tx.wnd;
    o_seg.flags <= x2_flags_r;
    o_seg.len <= x2_len_r;
    o_seg.ip_id <= x2_txs_r.ip_id;
    o_seg.ts_present <= x2_tmpl_r.ts_ok && !x2_flags_r.rst;
    o_seg.tsval <= x2_tsval_r;
    o_seg.tsecr <= i_rx2tx.tsecr;
    o_seg.sack_count <= i_rx2tx.sack_count;
    o_seg.sack <= i_rx2tx.sack;
    o_seg.paced <= x2_paced_r && x2_send_r;
    o_seg.depart_ns <= x2_depart_r;
    o_seg.version <= i_rx2tx.version;

    o_ack.conn <= x2_conn_r;
    o_ack.stamp <= x2_stamp_r;
    o_ack.tmpl <= x2_tmpl_r;
    o_ack.seq <= x2_txs_r.snd_nxt;
    o_ack.ack <= i_rx2tx.rcv_nxt;
    o_ack.wnd <= i_rx2tx.wnd;
    o_ack.flags <= '{ack: 1'b1, ece: i_rx2tx.ece, default: 1'b0};
    o_ack.ip_id <= x2_txs_r.ip_id;
    o_ack.ts_present <= x2_tmpl_r.ts_ok;
    o_ack.tsval <= x2_tsval_r;
    o_ack.tsecr <= i_rx2tx.tsecr;
    o_ack.sack_count <= i_rx2tx.sack_count;
    o_ack.sack <= i_rx2tx.sack;
    o_ack.dupack <= i_rx2tx.dupack;
    o_ack.required <= i_rx2tx.required;
    o_ack.version <= i_rx2tx.version;

    o_sched.conn <= x2_conn_r;
    o_sched.inc <= x2_inc_r;
    o_sched.op <= x2_init_r ? SM_INIT : (x2_ineligible_r ? SM_INELIGIBLE : SM_LIMIT);
    o_sched.snd_limit <= x2_init_r ? init_limit : x2_limit_r;
    o_sched.snd_nxt <= x2_txs_r.snd_nxt;
    o_sched.queued_end <= x2_queued_end_r;
    o_sched.epoch <= x2_epoch_r;
    o_sched.ctrl <= x2_init_r ? '0 : x2_built_r;
    o_sched.pace_en <= x2_tmpl_r.pace_en;
    o_sched.pace_ps_per_byte <= x2_tmpl_r.pace_ps_per_byte;
  end

  // W outputs; a squashed receive event sends nothing
  logic w_keep;

  assign w_keep = !(w_ev_rx_r && i_w_squash);
  assign o_w_txs_we = w_txs_we_r && w_keep;
  assign o_seg_valid = w_seg_valid_r && w_keep;
  assign o_ack_valid = w_ack_valid_r && w_keep;
  assign o_sched_valid = w_sched_valid_r && w_keep;

  // ---------------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  // New data never passes the send limit it was sized against
  a_send_within_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ev_tx && live && send_nxt && !send_rtx_nxt) |->
      seq_le(
      txs_nxt.snd_nxt, send_limit
  ));

  a_snd_nxt_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ev_tx && live) |-> seq_le(
      snd_nxt, txs_nxt.snd_nxt
  ));

  a_segment_fits_mss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      send_nxt |-> {16'd0, seg_len_nxt} <= eff_mss);

  a_one_kind_of_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {send_nxt, send_ctrl_nxt, abort_rst_nxt}
  ));

  a_ack_only_for_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_valid |-> !o_seg_valid);
`endif

endmodule

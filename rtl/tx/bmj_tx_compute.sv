// Transmit part of the protocol compute
//
// A TX event sends the next retransmission hole at or above the frontier
// first, else new data from SND.NXT under SND.UNA + min(cwnd, SND.WND), else a
// pure control segment. Holes skip the ranges on the SACK scoreboard (RFC
// 6675), and without one a recovery epoch resends one segment at SND.UNA (RFC
// 6582). X1 finds the hole bounds, the send limit and the data available
// from the banks as read, and X2 sizes the segment, completes the headers
// from the receive compute's results and registers every message and the
// transmit-state write for W. X2 compares the bounds against each other in
// parallel and picks the next SND.NXT or frontier among sums made beside the
// compares, so a length never waits to be added.
module bmj_tx_compute
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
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
    input logic [US_HIGH_W-1:0] i_now_high,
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
    output sched_msg_t o_sched,
    output logic [31:0] o_tsval
);

  localparam logic [15:0] TS_OPTION_BYTES = 16'd12;
  localparam int SACK_BLOCKS_WITH_TS = 3;

  // Timestamp clock, the same as the receive compute's
  logic [31:0] ts_clock;

  bmj_ts_clock u_ts_clock (
      .i_now_us  (i_now_us),
      .i_now_high(i_now_high),
      .o_ts_clock(ts_clock)
  );

  // ---------------------------------------------------------------------------
  // X1 decode

  tx_event_t txev;
  logic ev_rx;
  logic ev_tx;
  logic ev_host;
  logic alloc;
  logic live;
  logic [15:0] mss;
  logic [31:0] eff_mss;

  assign txev = i_x_ev.tx;
  assign ev_rx = i_x_valid && i_x_ev.kind == EV_RX;
  assign ev_tx = i_x_valid && i_x_ev.kind == EV_TX;
  assign ev_host = i_x_valid && (i_x_ev.kind == EV_HOST || i_x_ev.kind == EV_CONN);
  assign alloc = ev_host && i_x_ev.host.alloc &&
      (i_x_ev.host.op == OP_OFFLOAD || i_x_ev.host.op == OP_CONNECT);
  assign live = i_x_valid && !i_x_stale && i_x_tmpl.in_use;

  // SMSS is the template MSS less the timestamp option, taken modulo 2^16 as
  // the MSS field wraps. It is formed once, and every sum takes it as one
  // 16-bit operand, because the MSS bits would otherwise fan out to every sum.
  assign mss = i_x_tmpl.mss;
  assign eff_mss = {16'd0, mss - (i_x_tmpl.ts_ok ? TS_OPTION_BYTES : 16'd0)};

  // Wire bytes of a data segment beyond its payload and options (Ethernet,
  // VLAN tag, IP, TCP, FCS, preamble and gap), and the payload of a full one,
  // for the scheduler's bookings. An allocation takes them from the offload
  // parameters, because the template still holds the old connection.
  logic [7:0] hdr_wire;
  logic [13:0] offload_payload;
  logic frame_vlan;
  logic frame_v6;

  assign frame_vlan = alloc ? i_x_ev.host.offload.vlan_present : i_x_tmpl.vlan_present;
  assign frame_v6 = alloc ? i_x_ev.host.offload.tuple.v6 : i_x_tmpl.v6;
  assign hdr_wire = 8'(14 + 20 + 20 + 24) + (frame_vlan ? 8'd4 : 8'd0) + (frame_v6 ? 8'd20 : 8'd0);
  assign offload_payload = i_x_ev.host.offload.mss[13:0] -
      (i_x_ev.host.offload.ts_ok ? 14'(TS_OPTION_BYTES) : 14'd0);

  // A segment carries the SACK blocks of the receive side, as the receive
  // compute lays them out, and its payload gives up their room (RFC 6691
  // section 2) so that the frame still fits its slot
  logic [ 2:0] sack_blocks;
  logic [ 5:0] sack_room;
  logic [31:0] seg_mss;

  always_comb begin
    int unsigned limit;
    limit = i_x_tmpl.ts_ok ? SACK_BLOCKS_WITH_TS : SACK_BLOCKS;
    sack_blocks = '0;
    for (int i = 0; i < SACK_BLOCKS; i++) begin
      if (i_x_tmpl.sack_ok && i_x_rxs.ooo_valid[i] && i < int'(limit)) begin
        sack_blocks = 3'(i + 1);
      end
    end
  end

  assign sack_room = (sack_blocks == '0) ? '0 : 6'd4 + {sack_blocks, 3'd0};
  assign seg_mss = eff_mss - {26'd0, sack_room};

  // Send limit
  seq_t snd_una;
  seq_t snd_nxt;
  seq_t cwnd_limit;
  seq_t wnd_limit;

  assign snd_una = i_x_rxs.snd_una;
  assign snd_nxt = i_x_txs.snd_nxt;
  logic cwnd_smaller;
  logic [1:0] extra_segments;
  logic [16:0] extra_mss;

  // Limited transmit (RFC 3042): the first two duplicate ACKs outside a
  // recovery each let one SMSS go past cwnd
  assign extra_segments = (i_x_rxs.in_recovery || i_x_rxs.recover_valid) ? 2'd0 :
      (i_x_rxs.dupacks == 4'd1) ? 2'd1 : (i_x_rxs.dupacks >= 4'd2) ? 2'd2 : 2'd0;
  assign extra_mss = (extra_segments == 2'd0) ? '0 :
      (extra_segments == 2'd1) ? 17'(eff_mss) : {eff_mss[15:0], 1'b0};

  // The window compare works on cwnd + extra wrapped to 32 bits, so it is
  // taken from the 34-bit difference and the carry out of bit 31
  logic [33:0] extra_wide;
  logic window_wraps;
  logic [1:0] window_diff_top;

  assign extra_wide = {17'd0, extra_mss};
  assign window_wraps = 1'(({2'd0, i_x_cong.cwnd} + extra_wide) >> 32);
  assign window_diff_top = 2'(({2'd0, i_x_cong.cwnd} + extra_wide - {2'd0, i_x_rxs.snd_wnd}) >> 32);
  assign cwnd_smaller = window_wraps ? !window_diff_top[0] : window_diff_top[1];

  // Both limits are summed and registered with the compare, and X2 picks
  // one. The compare ends late in X1, and its pick fans out to every bit.
  function automatic logic [31:0] pick(input logic first, input logic [31:0] a,
                                       input logic [31:0] b);
    return ({32{first}} & a) | ({32{!first}} & b);
  endfunction

  assign cwnd_limit = snd_una + i_x_cong.cwnd + 32'(extra_mss);
  assign wnd_limit = snd_una + i_x_rxs.snd_wnd;

  // Retransmission frontier of the current epoch
  logic new_epoch;
  logic reset_frontier;
  logic sack_mode;
  logic newreno_recovery;

  logic sack_recovery;

  assign new_epoch = i_x_rxs.epoch != i_x_txs.rtx_epoch;
  assign reset_frontier = new_epoch || seq_lt(i_x_txs.rtx_next, snd_una);
  assign sack_mode = i_x_tmpl.sack_ok && i_x_rxs.sacked_valid != '0;
  assign sack_recovery = i_x_tmpl.sack_ok && i_x_rxs.in_recovery;
  assign newreno_recovery = i_x_rxs.in_recovery && !i_x_tmpl.sack_ok;

  // NextSeg and pipe of a SACK recovery
  seq_t sack_start;
  seq_t sack_end;
  logic sack_entry;
  logic sack_hole_valid;
  logic sack_hole_lost;
  logic sack_rescue_ok;
  logic sack_room_ok;

  bmj_tx_compute_sack u_sack (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_active     (sack_recovery && ev_tx && live),
      .i_new_epoch  (new_epoch),
      .i_rxs        (i_x_rxs),
      .i_txs        (i_x_txs),
      .i_cwnd       (i_x_cong.cwnd),
      .i_smss       (eff_mss),
      .o_x1_start   (sack_start),
      .o_x1_end     (sack_end),
      .o_entry      (sack_entry),
      .o_hole_valid (sack_hole_valid),
      .o_hole_lost  (sack_hole_lost),
      .o_rescue_ok  (sack_rescue_ok),
      .o_room_ok    (sack_room_ok)
  );

  // Hole bounds
  seq_t rtx_start;
  seq_t rtx_end;

  bmj_tx_compute_hole u_hole (
      .i_x_rxs           (i_x_rxs),
      .i_stored          (i_x_txs.rtx_next),
      .i_reset_frontier  (reset_frontier),
      .i_sack_mode       (sack_mode),
      .i_sack_recovery   (sack_recovery),
      .i_newreno_recovery(newreno_recovery),
      .i_sack_start      (sack_start),
      .i_sack_end        (sack_end),
      .i_snd_una         (snd_una),
      .i_smss            (eff_mss),
      .o_rtx_start       (rtx_start),
      .o_rtx_end         (rtx_end)
  );

  // New data from SND.NXT, with the FIN when it reaches the close mark
  seq_t data_end;
  logic [31:0] avail_raw;
  logic avail_positive;
  logic [31:0] avail;

  assign data_end = txev.queued_end - {31'd0, txev.fin_marked};
  assign avail_raw = txev.queued_end - {31'd0, txev.fin_marked} - snd_nxt;
  assign avail_positive = 1'((snd_nxt - txev.queued_end + {31'd0, txev.fin_marked}) >> 31);
  assign avail = avail_positive ? avail_raw : '0;

  // SYN and SYN-ACK; a CONNECT's SYN takes the ISS, so SND.NXT starts one above it
  logic syn_now;
  tcp_flags_t syn_flags;
  seq_t syn_seq;
  logic syn_keep;
  seq_t alloc_snd_nxt;

  bmj_tx_compute_syn u_syn (
      .i_request(txev.ctrl.syn),
      .i_state  (i_x_rxs.state),
      .i_owed   (i_x_rxs.synack_owed),
      .i_again  (i_x_rxs.syn_again),
      .i_ecn_ok (i_x_tmpl.ecn_ok),
      .i_snd_una(snd_una),
      .o_syn    (syn_now),
      .o_flags  (syn_flags),
      .o_seq    (syn_seq),
      .o_keep   (syn_keep)
  );

  assign alloc_snd_nxt = i_x_ev.host.offload.snd_nxt + {31'd0, i_x_ev.host.op == OP_CONNECT};

  // CWR is owed for every reduction for ECE not yet echoed (RFC 3168 section 6.1.2)
  logic cwr_due;

  assign cwr_due = i_x_tmpl.ecn_ok && i_x_cong.ece_cuts != i_x_txs.cwr_cuts;

  // ---------------------------------------------------------------------------
  // X1 to X2 registers

  typedef struct packed {
    logic data_grant;
    logic sending;
    logic new_epoch;
    logic newreno;
    logic sack;
    logic recover_valid;
    logic fin_marked;
    logic avail_positive;
    logic seg_zero;
    logic seg_large;
    logic cwnd_smaller;
    ctrl_bits_t ctrl;
    logic [EPOCH_W-1:0] epoch;
    seq_t snd_una;
    seq_t recover;
    seq_t cwnd_limit;
    seq_t wnd_limit;
    seq_t rtx_start;
    seq_t rtx_end;
    seq_t data_end;
    seq_t queued_end;
    seq_t snd_nxt_next;
    seq_t fin_next;
    logic [31:0] eff_mss;
    logic [31:0] seg_mss;
    logic [31:0] avail;
    seq_t offload_snd_nxt;
    seq_t offload_rcv_nxt;
  } sizing_t;

  sizing_t x2_size_r;
  logic [7:0] x2_hdr_wire_r;
  logic x2_frame_ts_r;
  logic [13:0] x2_frame_payload_r;
  txs_t x2_txs_in_r;
  logic x2_ev_rx_r;
  logic x2_init_r;
  logic x2_abort_rst_r;
  logic x2_reply_r;
  logic x2_syn_r;
  tcp_flags_t x2_syn_flags_r;
  seq_t x2_syn_seq_r;
  logic x2_syn_keep_r;
  conn_id_t x2_conn_r;
  inc_t x2_inc_r;
  tmpl_t x2_tmpl_r;
  stamp_t x2_stamp_r;
  seq_t x2_queued_end_r;
  logic [EPOCH_W-1:0] x2_epoch_r;
  logic x2_paced_r;
  logic [39:0] x2_depart_r;
  logic [31:0] x2_tsval_r;
  logic x2_cwr_due_r;
  logic [ECE_CUT_W-1:0] x2_ece_cuts_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_ev_rx_r <= 1'b0;
      x2_init_r <= 1'b0;
      x2_abort_rst_r <= 1'b0;
      x2_reply_r <= 1'b0;
      x2_syn_r <= 1'b0;
    end else begin
      x2_ev_rx_r <= ev_rx && live;
      x2_init_r <= alloc;
      x2_abort_rst_r <= (!alloc && ev_host && live && i_x_ev.host.op == OP_ABORT) ||
          (i_x_valid && live && i_x_ev.kind == EV_TIMER);
      x2_reply_r <= ev_tx && live;
      x2_syn_r <= syn_now;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_size_r.data_grant <= txev.kind != GRANT_CTRL;
    x2_size_r.sending <= is_sending(i_x_rxs.state);
    x2_size_r.new_epoch <= new_epoch;
    x2_size_r.newreno <= newreno_recovery;
    x2_size_r.sack <= sack_recovery;
    x2_size_r.recover <= i_x_rxs.recover;
    x2_size_r.recover_valid <= i_x_rxs.recover_valid;
    x2_size_r.fin_marked <= txev.fin_marked;
    x2_size_r.ctrl <= txev.ctrl;
    x2_size_r.epoch <= i_x_rxs.epoch;
    x2_size_r.snd_una <= snd_una;
    x2_size_r.cwnd_smaller <= cwnd_smaller;
    x2_size_r.cwnd_limit <= cwnd_limit;
    x2_size_r.wnd_limit <= wnd_limit;
    x2_size_r.rtx_start <= rtx_start;
    x2_size_r.rtx_end <= rtx_end;
    x2_size_r.data_end <= data_end;
    x2_size_r.queued_end <= txev.queued_end;
    x2_size_r.snd_nxt_next <= snd_nxt + 1'b1;
    x2_size_r.fin_next <= i_x_txs.fin_seq + 1'b1;
    x2_size_r.avail_positive <= avail_positive;
    x2_size_r.seg_zero <= seg_mss == '0;
    x2_size_r.seg_large <= seg_mss[31];
    x2_size_r.eff_mss <= eff_mss;
    x2_size_r.seg_mss <= seg_mss;
    x2_size_r.avail <= avail;
    x2_size_r.offload_snd_nxt <= alloc_snd_nxt;
    x2_syn_flags_r <= syn_flags;
    x2_syn_seq_r <= syn_seq;
    x2_syn_keep_r <= syn_keep;
    x2_size_r.offload_rcv_nxt <= i_x_ev.host.offload.rcv_nxt;
    x2_txs_in_r <= i_x_txs;

    x2_conn_r <= i_x_ev.conn;
    x2_inc_r  <= alloc ? i_x_tmpl.inc + 1'b1 : i_x_ev.inc;
    x2_tmpl_r <= i_x_tmpl;
    x2_hdr_wire_r <= hdr_wire;
    x2_frame_ts_r <= alloc ? i_x_ev.host.offload.ts_ok : i_x_tmpl.ts_ok;
    x2_frame_payload_r <= alloc ? offload_payload : eff_mss[13:0];
    if (alloc) begin
      x2_tmpl_r.pace_en <= i_x_ev.host.offload.pace_en;
      x2_tmpl_r.pace_ps_per_byte <= i_x_ev.host.offload.pace_ps_per_byte;
    end
    x2_stamp_r <= i_x_ev.rx.seg.stamp;
    x2_queued_end_r <= alloc ? alloc_snd_nxt : txev.queued_end;
    x2_epoch_r <= alloc ? '0 : i_x_rxs.epoch;
    x2_paced_r <= txev.kind == GRANT_PACED;
    x2_depart_r <= txev.depart_ns;
    x2_tsval_r <= ts_clock;
    x2_cwr_due_r <= cwr_due;
    x2_ece_cuts_r <= i_x_cong.ece_cuts;
    o_tsval <= ts_clock;
  end

  // ---------------------------------------------------------------------------
  // X2 segment sizing

  sizing_t size;
  seq_t send_limit;
  seq_t snd_nxt_x2;
  seq_t fin_seq;

  assign size = x2_size_r;
  assign send_limit = pick(size.cwnd_smaller, size.cwnd_limit, size.wnd_limit);
  assign snd_nxt_x2 = x2_txs_in_r.snd_nxt;
  assign fin_seq = x2_txs_in_r.fin_seq;

  // A length below the segment size: the length is a sequence difference
  // in 0 to 2^31 wherever it counts, so the sign of the bound less the start
  // less the size decides, except for a size of zero or one past 2^31
  function automatic logic below_seg(input seq_t bound, input seq_t start, input logic [31:0] seg,
                                     input logic zero, input logic huge);
    return !zero && (huge || seq_lt(bound - seg, start));
  endfunction

  // A retransmission from the hole start runs to the first of the hole end,
  // the send limit (outside a recovery), the FIN and one segment. Where the
  // differences from the start count, each lies in 0 to 2^31, so the bounds
  // are compared with each other directly rather than through the differences.
  logic rtx_range_ok;
  logic rtx_work;
  logic rtx_fin_in_range;
  logic span_below_seg;
  logic room_below_seg;
  logic fin_below_seg;
  logic room_below_span;
  logic fin_below_room;
  logic room_least;
  logic rtx_fin;
  logic [15:0] rtx_len;
  seq_t rtx_next;

  assign rtx_range_ok = seq_lt(size.rtx_start, size.rtx_end) && seq_le(size.rtx_end, snd_nxt_x2);
  assign rtx_fin_in_range = x2_txs_in_r.fin_sent && seq_le(size.rtx_start, fin_seq) &&
      seq_lt(fin_seq, size.rtx_end);

  assign span_below_seg = below_seg(size.rtx_end, size.rtx_start, size.seg_mss, size.seg_zero,
                                    size.seg_large);
  assign room_below_seg = below_seg(send_limit, size.rtx_start, size.seg_mss, size.seg_zero,
                                    size.seg_large);
  assign fin_below_seg = below_seg(fin_seq, size.rtx_start, size.seg_mss, size.seg_zero,
                                   size.seg_large);
  assign room_below_span = seq_lt(send_limit, size.rtx_end);
  assign fin_below_room = seq_lt(fin_seq, send_limit);

  assign room_least = !size.newreno && !size.sack && room_below_seg && room_below_span;
  assign rtx_fin = rtx_fin_in_range && fin_below_seg &&
      (size.newreno || size.sack || fin_below_room);

  always_comb begin
    if (rtx_fin) begin
      rtx_len  = 16'(fin_seq - size.rtx_start);
      rtx_next = size.fin_next;
    end else if (room_least) begin
      rtx_len  = 16'(send_limit - size.rtx_start);
      rtx_next = send_limit;
    end else if (span_below_seg) begin
      rtx_len  = 16'(size.rtx_end - size.rtx_start);
      rtx_next = size.rtx_end;
    end else begin
      rtx_len  = size.seg_mss[15:0];
      rtx_next = size.rtx_start + size.seg_mss;
    end
  end

  // New data runs to the least of the room, the data queued and one
  // segment, so it is empty exactly when one of them is. SND.NXT plus the
  // room is the send limit and SND.NXT plus the data is its end, so only the
  // segment size is added here.
  logic room_positive;
  logic [15:0] room_low;
  logic limit_below_end;
  logic end_below_limit;
  logic new_room_below_seg;
  logic room_below_avail;
  logic avail_below_room;
  logic avail_below_seg;
  logic avail_above_seg;
  logic room_first;
  logic len_is_avail;
  logic new_len_nonzero;
  logic [15:0] new_len;
  logic new_fin;
  logic new_work;
  seq_t new_snd_nxt;

  // The room is formed here from the send limit and the registered SND.NXT,
  // because SND.NXT comes late into X1 from the transmit bank. It counts in 1
  // to 2^31 like the data, so the limit is compared with the data end
  // directly, and an empty room compares as zero. An empty room sends
  // nothing, so its length is left unmasked.
  assign room_positive = seq_lt(snd_nxt_x2, send_limit);
  assign room_low = 16'(send_limit - snd_nxt_x2);
  assign limit_below_end = seq_lt(send_limit, size.data_end);
  assign end_below_limit = seq_lt(size.data_end, send_limit);
  assign new_room_below_seg = room_positive ? below_seg(send_limit, snd_nxt_x2, size.seg_mss,
      size.seg_zero, size.seg_large) : !size.seg_zero;
  assign room_below_avail = size.avail_positive && (!room_positive || limit_below_end);
  assign avail_below_room = room_positive && (!size.avail_positive || end_below_limit);

  assign avail_below_seg = size.avail < size.seg_mss;
  assign avail_above_seg = size.seg_mss < size.avail;
  assign room_first = new_room_below_seg && room_below_avail;
  assign len_is_avail = !avail_above_seg && !room_below_avail;
  assign new_len_nonzero = room_positive && size.avail_positive && !size.seg_zero;
  assign new_len = room_first ? room_low :
      (avail_below_seg ? size.avail[15:0] : size.seg_mss[15:0]);

  // The FIN goes when the data ends the segment and the room reaches past it
  assign new_fin = size.fin_marked && !x2_txs_in_r.fin_sent && !avail_above_seg &&
      avail_below_room;
  assign new_work = new_len_nonzero || new_fin;

  always_comb begin
    if (new_fin) begin
      new_snd_nxt = size.avail_positive ? size.queued_end : size.snd_nxt_next;
    end else if (room_first) begin
      new_snd_nxt = room_positive ? send_limit : snd_nxt_x2;
    end else if (avail_below_seg) begin
      new_snd_nxt = size.avail_positive ? size.data_end : snd_nxt_x2;
    end else begin
      new_snd_nxt = snd_nxt_x2 + size.seg_mss;
    end
  end

  // A SACK recovery sends its first segment, then a lost hole, new data, any
  // hole and the rescue in that order, each only while cwnd - pipe allows
  logic sack_rtx;
  logic sack_rescue;

  assign sack_rtx = size.sack && rtx_range_ok && (sack_entry || (sack_room_ok && sack_hole_valid &&
      (sack_hole_lost || !new_work)));
  assign sack_rescue = size.sack && rtx_range_ok && !sack_entry && !sack_hole_valid &&
      sack_room_ok && sack_rescue_ok && !new_work;
  assign rtx_work = size.sack ? (sack_rtx || sack_rescue) : size.recover_valid && rtx_range_ok &&
      (size.newreno || seq_lt(size.rtx_start, send_limit));

  // ---------------------------------------------------------------------------
  // X2 decisions

  logic x2_send;
  logic x2_send_rtx;
  logic x2_send_ctrl;
  logic x2_ineligible;
  ctrl_bits_t x2_built;
  seq_t x2_seq;
  logic [15:0] x2_len;
  tcp_flags_t x2_flags;
  txs_t x2_txs;
  logic x2_txs_we;

  always_comb begin
    logic data_grant;
    logic ctrl_any;

    data_grant = size.data_grant;
    ctrl_any = size.ctrl.ack || size.ctrl.wnd_update || size.ctrl.probe || size.ctrl.rst ||
        size.ctrl.syn || size.ctrl.dupacks != '0;

    x2_send = 1'b0;
    x2_send_rtx = 1'b0;
    x2_send_ctrl = 1'b0;
    x2_ineligible = 1'b0;
    x2_built = '0;
    x2_seq = snd_nxt_x2;
    x2_len = '0;
    x2_flags = '0;
    x2_flags.ack = 1'b1;
    x2_txs = x2_txs_in_r;
    x2_txs_we = 1'b0;

    if (x2_init_r) begin
      x2_txs_we = 1'b1;
      x2_txs = '0;
      x2_txs.snd_nxt = size.offload_snd_nxt;
      x2_txs.rtx_next = size.offload_snd_nxt;
      x2_txs.last_ack_sent = size.offload_rcv_nxt;

    end else if (x2_reply_r) begin
      x2_txs_we = 1'b1;
      if (size.new_epoch) begin
        x2_txs.rtx_epoch = size.epoch;
        x2_txs.rtx_next = size.snd_una;
        x2_txs.sack_entry = size.sack;
        x2_txs.rescue_rxt = size.snd_una;
      end

      // Any data segment carries the ACK and window, and makes a probe needless
      x2_built.ack = size.ctrl.ack;
      x2_built.wnd_update = size.ctrl.wnd_update;
      x2_built.probe = size.ctrl.probe;
      if (data_grant && size.sending && rtx_work) begin
        x2_send = 1'b1;
        x2_send_rtx = 1'b1;
        x2_seq = size.rtx_start;
        x2_len = rtx_len;
        x2_flags.fin = rtx_fin;
        if (sack_rescue) begin
          x2_txs.rescue_rxt = size.recover;
        end else begin
          x2_txs.rtx_next = rtx_next;
        end
        if (size.sack && sack_entry) begin
          x2_txs.sack_entry = 1'b0;
          x2_txs.rescue_rxt = rtx_next;
        end
      end else if (data_grant && size.sending && new_work && (!size.sack || sack_room_ok)) begin
        x2_send = 1'b1;
        x2_len = new_len;
        x2_flags.fin = new_fin;
        x2_flags.psh = len_is_avail && new_len_nonzero;
        x2_txs.snd_nxt = new_snd_nxt;
        if (x2_cwr_due_r && new_len_nonzero) begin
          x2_flags.cwr = 1'b1;
          x2_txs.cwr_cuts = x2_ece_cuts_r;
        end
        if (new_fin) begin
          x2_txs.fin_sent = 1'b1;
          x2_txs.fin_seq  = size.data_end;
        end
      end else begin
        x2_ineligible = data_grant;
        if (ctrl_any || !data_grant) begin
          x2_send_ctrl = 1'b1;
          x2_built.dupacks[0] = size.ctrl.dupacks != '0;
          x2_built.syn = size.ctrl.syn && !x2_syn_keep_r;
          if (size.ctrl.rst) begin
            x2_flags.rst = 1'b1;
            x2_built.rst = 1'b1;
            x2_built.probe = 1'b0;
          end else if (x2_syn_r) begin
            x2_flags = x2_syn_flags_r;
            x2_seq = x2_syn_seq_r;
            x2_built.probe = 1'b0;
          end else if (size.ctrl.probe) begin
            // Zero-window probe below SND.UNA, so SND.NXT is never moved
            x2_seq = size.snd_una - 1'b1;
          end
        end else begin
          x2_built = '0;
        end
      end

    end else if (x2_abort_rst_r) begin
      x2_flags.rst = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // X2: headers from the receive compute's results

  logic ack_nxt;
  logic seg_out_nxt;
  txs_t w_txs_nxt;
  logic init_cwnd_smaller;
  seq_t init_limit;

  assign ack_nxt = x2_ev_rx_r && (i_rx2tx.ack_now || i_rx2tx.dupack);
  assign seg_out_nxt = x2_send || x2_send_ctrl || (x2_abort_rst_r && i_rx2tx.rst_now);
  assign init_cwnd_smaller = i_rx2tx.cwnd < i_rx2tx.snd_wnd;
  assign init_limit = pick(init_cwnd_smaller, i_rx2tx.snd_una + i_rx2tx.cwnd,
                           i_rx2tx.snd_una + i_rx2tx.snd_wnd);

  always_comb begin
    w_txs_nxt = x2_txs;
    if (ack_nxt || seg_out_nxt) begin
      w_txs_nxt.ip_id = x2_txs.ip_id + 1'b1;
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
      w_txs_we_r <= x2_txs_we || ack_nxt || seg_out_nxt;
      w_seg_valid_r <= seg_out_nxt;
      w_ack_valid_r <= ack_nxt;
      w_sched_valid_r <= x2_init_r || x2_reply_r;
    end
  end

  // Options of the segment built, as the builder lays them out
  logic [2:0] seg_sack;
  logic [7:0] seg_opt_bytes;
  logic seg_ts;

  assign seg_ts = i_rx2tx.ts_ok && !x2_flags.rst;

  always_comb begin
    seg_sack = i_rx2tx.sack_count;
    if (seg_ts && seg_sack > 3'd3) begin
      seg_sack = 3'd3;
    end
    if (seg_sack > 3'(SACK_BLOCKS)) begin
      seg_sack = 3'(SACK_BLOCKS);
    end
    seg_opt_bytes = (seg_ts ? 8'(TS_OPTION_BYTES) : 8'd0) +
        ((seg_sack != '0) ? 8'd4 + {2'd0, seg_sack, 3'd0} : 8'd0);
  end

  always_ff @(posedge i_clk) begin
    o_w_txs <= w_txs_nxt;

    o_seg.conn <= x2_conn_r;
    o_seg.inc <= x2_inc_r;
    o_seg.tmpl <= x2_tmpl_r;
    o_seg.seq <= x2_seq;
    o_seg.ack <= i_rx2tx.rcv_nxt;
    o_seg.wnd <= i_rx2tx.wnd;
    o_seg.flags <= x2_flags;
    // ECE state on every segment but the SYN and SYN-ACK, selected by a
    // register so that the flag does not wait for the segment decision
    o_seg.flags.ece <= x2_syn_r ? x2_syn_flags_r.ece : i_rx2tx.ece;
    o_seg.len <= x2_len;
    o_seg.ip_id <= x2_txs.ip_id;
    o_seg.ts_present <= i_rx2tx.ts_ok && !x2_flags.rst;
    o_seg.tsval <= x2_tsval_r;
    o_seg.tsecr <= i_rx2tx.tsecr;
    o_seg.sack_count <= i_rx2tx.sack_count;
    o_seg.sack <= i_rx2tx.sack;
    o_seg.paced <= x2_paced_r && x2_send;
    o_seg.booked <= x2_reply_r;
    o_seg.grant_kind <= !size.data_grant ? GRANT_CTRL : (x2_paced_r ? GRANT_PACED : GRANT_DATA);
    o_seg.depart_ns <= x2_depart_r;
    o_seg.version <= i_rx2tx.version;
    o_seg.new_data <= x2_send && !x2_send_rtx;
    o_seg.at_edge <= x2_send_ctrl && !size.ctrl.rst && !size.ctrl.probe && !x2_syn_r;

    o_ack.conn <= x2_conn_r;
    o_ack.stamp <= x2_stamp_r;
    o_ack.tmpl <= x2_tmpl_r;
    o_ack.seq <= x2_txs.snd_nxt;
    o_ack.ack <= i_rx2tx.rcv_nxt;
    o_ack.wnd <= i_rx2tx.wnd;
    o_ack.flags <= '{ack: 1'b1, ece: i_rx2tx.ece, default: 1'b0};
    o_ack.ip_id <= x2_txs.ip_id;
    o_ack.ts_present <= i_rx2tx.ts_ok;
    o_ack.tsval <= x2_tsval_r;
    o_ack.tsecr <= i_rx2tx.tsecr;
    o_ack.sack_count <= i_rx2tx.sack_count;
    o_ack.sack <= i_rx2tx.sack;
    o_ack.dupack <= i_rx2tx.dupack;
    o_ack.required <= i_rx2tx.required;
    o_ack.version <= i_rx2tx.version;

    o_sched.conn <= x2_conn_r;
    o_sched.inc <= x2_inc_r;
    o_sched.op <= x2_init_r ? SM_INIT : (x2_ineligible ? SM_INELIGIBLE : SM_LIMIT);
    o_sched.snd_limit <= x2_init_r ? init_limit : send_limit;
    o_sched.snd_nxt <= x2_txs.snd_nxt;
    o_sched.queued_end <= x2_queued_end_r;
    o_sched.epoch <= x2_epoch_r;
    o_sched.ctrl <= x2_init_r ? '0 : x2_built;
    o_sched.pace_en <= x2_tmpl_r.pace_en;
    o_sched.pace_ps_per_byte <= x2_tmpl_r.pace_ps_per_byte;
    o_sched.frame_extra <= x2_hdr_wire_r + (x2_frame_ts_r ? 8'(TS_OPTION_BYTES) : 8'd0);
    o_sched.frame_payload <= x2_frame_payload_r;
    o_sched.seg_extra <= x2_hdr_wire_r + seg_opt_bytes;
    o_sched.seg_len <= x2_len;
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
      (x2_reply_r && x2_send && !x2_send_rtx) |-> seq_le(
      x2_txs.snd_nxt, send_limit
  ));

  a_snd_nxt_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) x2_reply_r |-> seq_le(
      snd_nxt_x2, x2_txs.snd_nxt
  ));

  a_segment_fits_mss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      x2_send |-> {16'd0, x2_len} <= size.eff_mss);

  // The SACK blocks the segment takes leave room for its payload
  a_sack_room_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x2_send && i_rx2tx.sack_count != '0) |->
      {16'd0, x2_len} + 32'd4 + {26'd0, i_rx2tx.sack_count, 3'd0} <= size.eff_mss);

  a_one_kind_of_segment :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {x2_send, x2_send_ctrl, x2_abort_rst_r}
  ));

  a_ack_only_for_rx :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ack_valid |-> !o_seg_valid);
`endif

endmodule

// Context banks and the records of the context pipeline
package bmj_ctx_pkg;
  import bmj_pkg::*;

  localparam int OOO_RANGES = 4;
  localparam int ECE_CUT_W = 2;

  // TCP connection states (RFC 9293 section 3.3.2)
  typedef enum logic [3:0] {
    TCP_CLOSED = 4'd0,
    TCP_LISTEN = 4'd1,
    TCP_SYN_SENT = 4'd2,
    TCP_SYN_RCVD = 4'd3,
    TCP_ESTABLISHED = 4'd4,
    TCP_FIN_WAIT_1 = 4'd5,
    TCP_FIN_WAIT_2 = 4'd6,
    TCP_CLOSE_WAIT = 4'd7,
    TCP_CLOSING = 4'd8,
    TCP_LAST_ACK = 4'd9,
    TCP_TIME_WAIT = 4'd10
  } tcp_state_e;

  // State classes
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

  // Template bank: written only by the receive compute (connection part)
  typedef struct packed {
    inc_t inc;
    logic in_use;
    logic v6;
    mac_addr_t remote_mac;
    logic vlan_present;
    logic [15:0] vlan_tci;
    ip_addr_t local_ip;
    ip_addr_t remote_ip;
    logic [15:0] local_port;
    logic [15:0] remote_port;
    logic [7:0] ttl;
    logic [7:0] tclass;
    logic [19:0] flow_label;
    logic [15:0] mss;
    logic [3:0] snd_wscale;
    logic [3:0] rcv_wscale;
    logic ts_ok;
    logic sack_ok;
    logic ecn_ok;
    logic delack_en;
    cc_algo_e cc_algo;
    qp_id_t qp;
    logic pace_en;
    logic keepalive;
    logic [23:0] pace_ps_per_byte;
  } tmpl_t;

  // Loss summary of the SACK scoreboard, as the last receive event left it.
  // Every hole below lost_edge is lost (RFC 6675 IsLost).
  typedef struct packed {
    logic lost_valid;
    seq_t lost_edge;
    logic [31:0] lost_bytes;
    logic [31:0] sacked_bytes;
  } sack_sum_t;

  // Receive-state bank: written only by the receive compute
  typedef struct packed {
    tcp_state_e state;
    seq_t rcv_nxt;
    seq_t ts_recent;
    logic [OOO_RANGES-1:0] ooo_valid;
    seq_range_t [OOO_RANGES-1:0] ooo;
    seq_t rcv_edge;
    seq_t posted_edge;
    logic [ACK_VER_W-1:0] ack_version;
    logic fin_rcvd;
    seq_t fin_seq;
    seq_t snd_una;
    logic [31:0] snd_wnd;
    seq_t snd_wl1;
    seq_t snd_wl2;
    logic [3:0] dupacks;
    logic [SACK_BLOCKS-1:0] sacked_valid;
    seq_range_t [SACK_BLOCKS-1:0] sacked;
    sack_sum_t sack_sum;
    logic in_recovery;
    logic recover_valid;
    seq_t recover;
    logic [EPOCH_W-1:0] epoch;
    logic [2:0] ptimer_kind;
    logic ptimer_armed;
    logic [TICK_W-1:0] ptimer_deadline;
    logic [GEN_W-1:0] ptimer_gen;
    logic dtimer_armed;
    logic [TICK_W-1:0] dtimer_deadline;
    logic [GEN_W-1:0] dtimer_gen;
    logic [1:0] ack_owed;
    logic ece_pending;
    logic [3:0] retries;
    logic close_requested;
    logic abort_requested;
    logic [3:0] persist_shift;
    logic passive;
    logic [LISTEN_W-1:0] listen_idx;
    logic [LISTEN_GEN_W-1:0] listen_gen;
    logic synack_owed;
    logic syn_again;
    logic reopen_asked;
    logic fin_report_owed;
    logic [3:0] keepalive_sent;
    logic [TICK_W-1:0] last_rx_us;
    // TSval clock at the first RTO since the last ACK of new data (RFC 3522)
    logic rto_undo_armed;
    logic [31:0] rto_tsval;
  } rxs_t;

  // Congestion bank: written only by the receive compute (congestion part)
  typedef struct packed {
    logic [31:0] cwnd;
    logic [31:0] ssthresh;
    logic [31:0] bytes_acked;
    logic [23:0] srtt_us8;
    logic [23:0] rttvar_us4;
    logic [23:0] rto_us;
    logic rtt_valid;
    logic [15:0] cc_mss;
    // Side requests, each raised for exactly one bank write
    logic cubic_req_k;
    logic cubic_req_target;
    logic dctcp_req_alpha;
    // CUBIC
    logic [3:0] cubic_gen;
    logic cubic_fast_conv;
    logic [31:0] cubic_wmax;
    logic cubic_k_valid;
    logic [15:0] cubic_k;
    logic cubic_epoch_valid;
    logic [31:0] cubic_epoch;
    logic [15:0] cubic_req_tick;
    logic cubic_cnt_valid;
    logic [31:0] cubic_cnt;
    logic [31:0] cubic_wnow;
    logic [31:0] cubic_west;
    logic [31:0] cubic_est_bytes;
    // DCTCP
    logic [15:0] dctcp_alpha;
    logic [31:0] dctcp_ce_bytes;
    logic [31:0] dctcp_total_bytes;
    seq_t dctcp_window_end;
    logic dctcp_reduced;
    // Reductions for ECE, which CWR echoes through txs.cwr_cuts
    logic [ECE_CUT_W-1:0] ece_cuts;
    // ssthresh to restore when that RTO proves spurious (RFC 4015)
    logic [31:0] rto_pipe_prev;
  } cong_t;

  // Transmit-state bank: written only by the transmit compute
  typedef struct packed {
    seq_t snd_nxt;
    seq_t rtx_next;
    logic [EPOCH_W-1:0] rtx_epoch;
    logic sack_entry;
    seq_t rescue_rxt;
    logic [15:0] ip_id;
    seq_t last_ack_sent;
    logic [15:0] last_wnd_sent;
    logic fin_sent;
    seq_t fin_seq;
    logic [ECE_CUT_W-1:0] cwr_cuts;
    logic [39:0] pace_ideal_ns;
    logic [15:0] pace_frac;
  } txs_t;

  localparam int TMPL_W = $bits(tmpl_t);
  localparam int RXS_W = $bits(rxs_t);
  localparam int CONG_W = $bits(cong_t);
  localparam int TXS_W = $bits(txs_t);

  // Pipeline event kinds
  typedef enum logic [2:0] {
    EV_RX = 3'd0,
    EV_TIMER = 3'd1,
    EV_TX = 3'd2,
    EV_HOST = 3'd3,
    EV_CONN = 3'd4,
    EV_CC = 3'd5
  } ev_kind_e;

  // Side-engine result of congestion control, returned as an event of its connection
  typedef struct packed {
    logic [3:0] gen;
    logic k_valid;
    logic [31:0] wmax;
    logic [15:0] k;
    logic target_valid;
    logic [31:0] wnow;
    logic [31:0] cnt;
    logic alpha_valid;
    logic [15:0] alpha;
  } cc_result_t;

  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    cc_result_t result;
  } cc_event_t;

  // Sums and compares of a segment's own fields. bmj_ctx forms them while the
  // banks are read, so the receive compute starts X1 from registers.
  typedef struct packed {
    seq_t seg_len;
    seq_t data_end;
    seq_t seg_last;
    seq_t seq_next;
    seq_t fin_next;
    seq_t rst_ack;
    logic [SACK_BLOCKS-1:0] block_ordered;
    logic [SACK_BLOCKS-1:0][SACK_BLOCKS-1:0] block_overlap;
    logic edge_ack_ok;
    logic edge_data_ok;
    logic ack_new;
    logic ack_beyond;
    logic recover_reached;
    logic wnd_same;
    logic wnd_update_ok;
    logic fin_acked;
    logic wnd_zero;
    logic seq_in_wnd;
    logic last_in_wnd;
    logic seq_to_nxt;
    logic tsval_old;
    logic seq_to_acked;
    logic end_below_posted;
    logic nxt_below_end;
  } rx_pre_t;

  // Only the sequence, length, flag and SACK fields of the segment are used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rx_pre_t rx_pre_of(input rx_seg_t seg);
    rx_pre_t pre;
    pre.seg_len = {16'd0, seg.payload_len} + {31'd0, seg.flags.syn} + {31'd0, seg.flags.fin};
    pre.data_end = seg.seq + {16'd0, seg.payload_len};
    pre.seg_last = seg.seq + {16'd0, seg.payload_len} + {31'd0, seg.flags.syn} +
        {31'd0, seg.flags.fin} - 1'b1;
    pre.seq_next = seg.seq + 1'b1;
    pre.fin_next = seg.seq + {16'd0, seg.payload_len} + 1'b1;
    pre.rst_ack = seg.seq + {16'd0, seg.payload_len} + {31'd0, seg.flags.syn} +
        {31'd0, seg.flags.fin};
    pre.edge_ack_ok = 1'b0;
    pre.edge_data_ok = 1'b0;
    pre.ack_new = 1'b0;
    pre.ack_beyond = 1'b0;
    pre.recover_reached = 1'b0;
    pre.wnd_same = 1'b0;
    pre.wnd_update_ok = 1'b0;
    pre.fin_acked = 1'b0;
    pre.wnd_zero = 1'b0;
    pre.seq_in_wnd = 1'b0;
    pre.last_in_wnd = 1'b0;
    pre.seq_to_nxt = 1'b0;
    pre.tsval_old = 1'b0;
    pre.seq_to_acked = 1'b0;
    pre.end_below_posted = 1'b0;
    pre.nxt_below_end = 1'b0;
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      pre.block_ordered[k] = k < int'(seg.opts.sack_count) &&
          seq_lt(seg.opts.sack[k].left, seg.opts.sack[k].right);
      for (int m = 0; m < SACK_BLOCKS; m++) begin
        pre.block_overlap[k][m] = seq_lt(seg.opts.sack[k].left, seg.opts.sack[m].right) &&
            seq_lt(seg.opts.sack[m].left, seg.opts.sack[k].right);
      end
    end
    return pre;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compares of the segment with the connection's banks, formed in F from the
  // forwarded banks, so that the receive compute starts X1 from their
  // registers. The rounded-down window field can pull the right edge back by
  // less than one scale unit, below what the peer may already have sent, so a
  // start less than one unit past the edge still counts as inside the window.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic rx_pre_t rx_pre_bank(input rx_pre_t pre, input rx_seg_t seg, input tmpl_t tmpl,
                                          input rxs_t rxs, input txs_t txs);
    rx_pre_t out;
    logic [3:0] scale;
    logic [31:0] unit_mask;
    seq_t offset;
    logic nxt_below_data;
    logic nxt_below_posted;
    scale = wscale_limit(tmpl.rcv_wscale);
    unit_mask = (32'd1 << scale) - 1'b1;
    offset = seg.seq - rxs.rcv_edge;
    out = pre;
    out.edge_ack_ok = (offset & ~unit_mask) == '0;
    out.edge_data_ok = out.edge_ack_ok && (offset & unit_mask) != unit_mask &&
        seq_lt(seg.seq, rxs.posted_edge);

    // ACK field
    out.ack_new = seq_lt(rxs.snd_una, seg.ack);
    out.ack_beyond = seq_lt(txs.snd_nxt, seg.ack);
    out.recover_reached = !seq_lt(seg.ack, rxs.recover);
    out.wnd_same = ({16'd0, seg.wnd} << wscale_limit(tmpl.snd_wscale)) == rxs.snd_wnd;
    out.fin_acked = txs.fin_sent && seq_lt(txs.fin_seq, seg.ack);

    // Window update rule of RFC 9293 section 3.10.7.4
    out.wnd_update_ok = seq_le(rxs.snd_una, seg.ack) &&
        (seq_lt(rxs.snd_wl1, seg.seq) || (rxs.snd_wl1 == seg.seq && seq_le(rxs.snd_wl2, seg.ack)));

    // Receive window and TS.Recent
    out.wnd_zero = seq_le(rxs.rcv_edge, rxs.rcv_nxt);
    out.seq_in_wnd = seq_le(rxs.rcv_nxt, seg.seq) && seq_lt(seg.seq, rxs.rcv_edge);
    out.last_in_wnd = seq_le(rxs.rcv_nxt, pre.seg_last) && seq_lt(pre.seg_last, rxs.rcv_edge);
    out.seq_to_nxt = seq_le(seg.seq, rxs.rcv_nxt);
    out.tsval_old = seq_lt(seg.opts.tsval, rxs.ts_recent);
    out.seq_to_acked = seq_le(seg.seq, txs.last_ack_sent);

    // Placement end, the smaller of the data end and the posted edge
    nxt_below_data = seq_lt(rxs.rcv_nxt, pre.data_end);
    nxt_below_posted = seq_lt(rxs.rcv_nxt, rxs.posted_edge);
    out.end_below_posted = seq_lt(pre.data_end, rxs.posted_edge);
    out.nxt_below_end = out.end_below_posted ? nxt_below_data : nxt_below_posted;
    return out;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One pipeline event; kind selects which member is meaningful, and pre is
  // formed from rx on the way to X1
  typedef struct packed {
    ev_kind_e kind;
    conn_id_t conn;
    inc_t inc;
    rx_event_t rx;
    tmr_event_t tmr;
    tx_event_t tx;
    host_event_t host;
    cc_result_t cc;
    rx_pre_t pre;
  } pipe_ev_t;

  // Receive-compute results that the transmit compute uses in the same event
  typedef struct packed {
    logic ack_now;
    logic dupack;
    logic rst_now;
    seq_t rcv_nxt;
    logic [15:0] wnd;
    seq_t snd_una;
    logic [31:0] snd_wnd;
    logic [31:0] cwnd;
    logic [EPOCH_W-1:0] epoch;
    logic ece;
    seq_t tsecr;
    logic [2:0] sack_count;
    seq_range_t [SACK_BLOCKS-1:0] sack;
    tcp_state_e state;
    logic required;
    logic [ACK_VER_W-1:0] version;
    logic ts_ok;
  } rx2tx_t;

  // Pure ACK request to the ACK lane, built in the receive event
  typedef struct packed {
    conn_id_t conn;
    stamp_t stamp;
    tmpl_t tmpl;
    seq_t seq;
    seq_t ack;
    logic [15:0] wnd;
    tcp_flags_t flags;
    logic [15:0] ip_id;
    logic ts_present;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [2:0] sack_count;
    seq_range_t [SACK_BLOCKS-1:0] sack;
    logic dupack;
    logic required;
    logic [ACK_VER_W-1:0] version;
  } ack_req_t;

  // Segment to fetch and build, from the transmit compute at W. new_data marks
  // new data or a new FIN from SND.NXT, at_edge a dataless segment whose
  // sequence number moves to the send edge on the wire when it leaves.
  // booked marks a segment of a grant, whose booking starts at depart_ns and
  // was made for the grant's kind.
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    tmpl_t tmpl;
    seq_t seq;
    seq_t ack;
    logic [15:0] wnd;
    tcp_flags_t flags;
    logic [15:0] len;
    logic [15:0] ip_id;
    logic ts_present;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [2:0] sack_count;
    seq_range_t [SACK_BLOCKS-1:0] sack;
    logic paced;
    logic booked;
    grant_kind_e grant_kind;
    logic [39:0] depart_ns;
    logic [ACK_VER_W-1:0] version;
    logic new_data;
    logic at_edge;
  } seg_cmd_t;

endpackage

// Reference TCP peer: holds the far end of every connection and checks the block's segments

`include "bmj_tb_peer_cc.svh"
`include "bmj_tb_peer_open.svh"

class bmj_peer;
  bmj_env env;
  bmj_conn conns[$];
  bmj_conn by_key[int];
  byte unsigned local_mac[6];
  int rr;
  int queue_depth = 2;
  int persist_cycles = 4000;
  int unsigned ts_base;
  bit expect_no_rtx;
  bit check_cwnd = 1;
  bit allow_rst;
  int init_cwnd_mss = 10;
  int scan_limit = 64;
  int confirm_margin = 200;
  bit keep_frames;
  bit trace = $test$plusargs("trace_frames");
  bmj_cc_check cc = new();
  bmj_opener opener;
  longint dropped_bad_csum;
  longint latency_samples[$];
  longint latency_seg_cycle[$];
  longint latency_ack_cycle[$];
  bmj_conn latency_conn[$];
  longint pending_end[$];
  longint pending_cycle[$];
  bmj_conn pending_conn[$];
  bit rtx_seen;
  longint total_data_segs;
  longint total_pure_acks;
  longint total_probes;
  longint total_rtx_segs;

  // A SACK block at or below the frame's own ACK number reads as a D-SACK (RFC 2883), which the block never sends,
  // so every block must start above the ACK. Off unless a test or +check_sack_above turns it on.
  bit check_sack_above = $test$plusargs("check_sack_above");

  // TSval of the block's frames against the time input, off unless a test turns it on
  bit check_tsval;
  longint tsval_lag_ns = 5000;
  longint tsval_checked;

  // Replies to frames for no connection: stateless RSTs and SYN-ACKs of a listener
  bit strays_expected;
  longint stray_rsts;
  longint stray_synacks;
  int unsigned stray_rst_seq[$];

  // One connection's RSTs, and its segments other than SYN before its handshake, that a test takes aside and
  // delivers to the peer itself; with take_all set, every frame of that connection
  bmj_conn taker;
  bmj_frame taken[$];
  bit take_all;

  function void add(bmj_conn c);
    conns.push_back(c);
    by_key[c.key()] = c;
  endfunction

  function void remove(bmj_conn c);
    foreach (conns[i])
      if (conns[i] == c) begin
        conns.delete(i);
        break;
      end
    if (by_key.exists(c.key()) && by_key[c.key()] == c) by_key.delete(c.key());
  endfunction

  // TSval by the specification: units of 1,024 us of the time input, plus one
  function int unsigned spec_tsval(longint ns);
    return 32'(longint'(longint'(ns) / 64'd1024000) + 1);
  endfunction

  // A frame carries the clock of the time input from at most tsval_lag_ns before its first beat. A test that moves
  // the time base leaves no frame in flight across the step.
  function void check_block_tsval(string who, bmj_frame f, int unsigned tsval);
    int unsigned lo = spec_tsval(f.first_ns - tsval_lag_ns);
    int unsigned hi = spec_tsval(f.first_ns);
    if (!check_tsval) return;
    tsval_checked++;
    if (int'(tsval - lo) < 0 || int'(hi - tsval) < 0)
      tb_fail($sformatf("%s: TSval %0d in a frame starting at time input %0d ns, the specification gives %0d to %0d", who,
                        tsval, f.first_ns, lo, hi));
  endfunction

  function int unsigned tsclock();
    return ts_base + int'(cycle / 480);
  endfunction

  // Segment from the peer to the block
  function bmj_seg make_seg(bmj_conn c);
    bmj_seg s = new();
    longint right;
    longint ack_off = c.p_rcv.front;
    int unsigned w;
    s.ipv6 = c.ipv6;
    s.dst_mac = local_mac;
    s.src_mac = c.peer_mac;
    s.src_ip = c.peer_ip;
    s.dst_ip = c.local_ip;
    s.ttl = 64;
    s.sport = c.peer_port;
    s.dport = c.local_port;
    s.ip_id = 16'($urandom);
    if (c.p_fin_received) ack_off++;
    s.ack = off_to_seq(c.blk_isn, ack_off);
    s.flags = TCP_ACK;
    right = c.p_zero_window ? c.p_adv_right : c.p_rcv.front + c.p_rcv_wnd;
    if (right < c.p_adv_right) right = c.p_adv_right;
    w = right > c.p_rcv.front ? int'((right - c.p_rcv.front) >> c.snd_wscale) : 0;
    if (w > 65535) w = 65535;
    s.wnd = 16'(w);
    if (c.p_rcv.front + (longint'(w) << c.snd_wscale) > c.p_adv_right)
      c.p_adv_right = c.p_rcv.front + (longint'(w) << c.snd_wscale);
    if (c.ts) begin
      s.has_ts = 1;
      c.p_tsval = tsclock();
      s.tsval = c.p_tsval;
      s.tsecr = c.p_ts_recent;
    end
    if (c.sack && c.p_rcv.lo.size() > 0) begin
      int n = c.p_rcv.lo.size();
      int limit = c.ts ? 3 : 4;
      if (n > limit) n = limit;
      s.nsack = n;
      for (int k = 0; k < n; k++) begin
        s.sack_left[k] = off_to_seq(c.blk_isn, c.p_rcv.lo[k]);
        s.sack_right[k] = off_to_seq(c.blk_isn, c.p_rcv.hi[k]);
      end
    end
    c.p_ack_pending = 0;
    return s;
  endfunction

  // A RST reaching the peer of a synchronized connection (RFC 5961 section 3.2): 2 when it resets the
  // connection, 1 when it draws a challenge ACK, 0 when it is dropped
  function int rst_rule(bmj_conn c, int unsigned seq);
    longint front = c.p_rcv.front + (c.p_fin_received ? 1 : 0);
    longint wnd = c.p_adv_right - c.p_rcv.front > c.p_rcv_wnd ? c.p_adv_right - c.p_rcv.front : c.p_rcv_wnd;
    int unsigned ahead = seq - off_to_seq(c.blk_isn, front);
    if (ahead == 0) return 2;
    if (longint'(ahead) < wnd) return 1;
    return 0;
  endfunction

  function void send_seg(bmj_conn c, bmj_seg s);
    bmj_frame f = new();
    f.seg = s;
    f.conn = c;
    f.data = s.build();
    env.link_in.push(f);
  endfunction

  // Sends up to len bytes, fewer if the options leave no room; returns the count
  function int send_data(bmj_conn c, longint off, int len);
    // A retransmission can land wholly below the block's RCV.NXT, where it is dropped with its ACK field (RFC 9293
    // section 3.10.7.4), so an ACK it carries for the block's data is still owed and follows as a pure ACK
    bit owed = c.p_ack_pending && off < c.p_max;
    bmj_seg s = make_seg(c);
    int room = 1500 - (c.ipv6 ? 40 : 20) - 20 - s.opt_len();
    if (len > room) len = room;
    s.seq = off_to_seq(c.peer_isn, off);
    for (int i = 0; i < len; i++) s.payload.push_back(stream_byte(c.rx_salt, off + i));
    if (len > 0) s.flags |= TCP_PSH;
    send_seg(c, s);
    if (owed) c.p_ack_pending = 1;
    if (c.p_rto_due < 0) c.p_rto_due = cycle + c.p_rto_cycles;
    return len;
  endfunction

  // First frame of a connection, kept off the impaired link so captures start at the right sequence number
  function void hello(bmj_conn c);
    bmj_frame f = new();
    bmj_seg s = make_seg(c);
    s.seq = off_to_seq(c.peer_isn, c.p_nxt);
    f.seg = s;
    f.conn = c;
    f.data = s.build();
    f.due = cycle;
    env.link_in.insert(f);
  endfunction

  function bit current(bmj_conn c);
    return c != null && by_key.exists(c.key()) && by_key[c.key()] == c;
  endfunction

  function void send_ack(bmj_conn c);
    bmj_seg s = make_seg(c);
    s.seq = off_to_seq(c.peer_isn, c.p_nxt);
    send_seg(c, s);
  endfunction

  function int seg_room(bmj_conn c);
    int hdr = (c.ipv6 ? 40 : 20) + 20 + (c.ts ? 12 : 0);
    return 1500 - hdr;
  endfunction

  // Offers one segment for one connection; returns 1 if something was sent
  function bit serve(bmj_conn c);
    longint limit;
    int len;
    if (!c.live || c.p_hold) return 0;
    if (c.p_rto_due >= 0 && cycle >= c.p_rto_due) begin
      if (c.p_una < c.p_nxt) begin
        c.p_nxt = c.p_una;
        if (c.p_fin_sent && c.p_una <= c.p_target) c.p_fin_sent = 0;
        c.p_rto_due = cycle + c.p_rto_cycles;
      end else c.p_rto_due = -1;
    end
    if (c.p_overshoot) limit = (c.p_nxt == c.p_una) ? c.p_target : c.p_nxt;
    else limit = c.blk_right < c.p_target ? c.blk_right : c.p_target;
    if (c.p_nxt < limit) begin
      len = rand_range(c.p_seg_min, c.p_seg_max);
      if (len > seg_room(c)) len = seg_room(c);
      if (len > limit - c.p_nxt) len = int'(limit - c.p_nxt);
      len = send_data(c, c.p_nxt, len);
      c.p_nxt += len;
      if (c.p_nxt > c.p_max) c.p_max = c.p_nxt;
      return 1;
    end
    if (c.p_want_fin && !c.p_fin_sent && c.p_nxt == c.p_target) begin
      bmj_seg s = make_seg(c);
      s.seq = off_to_seq(c.peer_isn, c.p_nxt);
      s.flags |= TCP_FIN;
      send_seg(c, s);
      c.p_fin_sent = 1;
      c.p_nxt = c.p_target + 1;
      if (c.p_nxt > c.p_max) c.p_max = c.p_nxt;
      if (c.p_rto_due < 0) c.p_rto_due = cycle + c.p_rto_cycles;
      return 1;
    end
    // Our own window probe: one byte past the window, which the block trims or takes
    if (c.p_nxt < c.p_target && c.p_una == c.p_nxt && c.blk_right <= c.p_nxt && cycle >= c.p_probe_at) begin
      bmj_seg s = make_seg(c);
      s.seq = off_to_seq(c.peer_isn, c.p_una);
      s.payload.push_back(stream_byte(c.rx_salt, c.p_una));
      send_seg(c, s);
      if (c.p_una + 1 > c.p_max) c.p_max = c.p_una + 1;
      c.p_probe_at = cycle + persist_cycles;
      return 1;
    end
    if (c.p_ack_pending) begin
      send_ack(c);
      return 1;
    end
    return 0;
  endfunction

  // Round robin, looking at no more than scan_limit connections a cycle
  function void tick();
    int n = conns.size();
    if (env.link_in.pending() >= queue_depth || n == 0) return;
    for (int i = 0; i < n && i < scan_limit; i++) begin
      rr = (rr + 1) % n;
      if (serve(conns[rr])) return;
    end
  endfunction

  // Upper bound of the block's posted edge: buffers accepted and submitted before the frame started
  function longint posted_edge_before(bmj_conn c, longint at);
    for (int i = c.posts_all.size() - 1; i >= 0; i--)
      if (c.posts_all[i].issued < at) return c.posts_all[i].off_hi;
    return 0;
  endfunction

  // A duplicate ACK must answer a received segment that could not move the ACK number it carries
  function bit explained(bmj_conn c, longint a);
    while (c.excuse_hi.size() > 0 && c.excuse_hi[0] < a) begin
      void'(c.excuse_lo.pop_front());
      void'(c.excuse_hi.pop_front());
    end
    if (c.excuse_lo.size() == 0 || c.excuse_lo[0] > a) return 0;
    void'(c.excuse_lo.pop_front());
    void'(c.excuse_hi.pop_front());
    return 1;
  endfunction

  // A TCP frame that names no connection: a stateless RST (RFC 9293 section 3.10.7.1) or a listener's SYN-ACK
  function bit stray_reply(bmj_frame f);
    bmj_seg s = new();
    int unsigned seq;
    if (!s.parse(f.data)) begin
      int at = (f.data.size() > 17 && {f.data[12], f.data[13]} == 16'h8100) ? 18 : 14;
      int ip = at;
      int tcp;
      if (f.data.size() < at + 40) return 0;
      if (f.data[at-2] == 8'h86 && f.data[at-1] == 8'hDD) tcp = ip + 40;
      else if (f.data[at-2] == 8'h08 && f.data[at-1] == 8'h00) tcp = ip + 4 * (f.data[ip] & 8'h0F);
      else return 0;
      if (f.data.size() < tcp + 20 || !(f.data[tcp+13] & TCP_RST)) return 0;
      stray_rsts++;
      return 1;
    end
    if (by_key.exists({s.ipv6, 15'(0), s.sport} ^ (int'(s.dport) << 15))) return 0;
    if (!s.tcp_csum_ok) tb_fail($sformatf("block sent a bad TCP checksum: %s", s.describe()));
    if (s.flags & TCP_RST) begin
      bit found = 0;
      if (s.ttl != 64 || s.tos != 0 || (s.ipv6 && s.flow != 0))
        tb_fail($sformatf("stateless RST with TTL %0d, traffic class 0x%02x, flow 0x%0h: %s", s.ttl, s.tos, s.flow, s.describe()));
      seq = s.seq;
      foreach (stray_rst_seq[i])
        if (stray_rst_seq[i] == seq) begin
          stray_rst_seq.delete(i);
          found = 1;
          break;
        end
      if (!found) tb_fail($sformatf("stateless RST with a sequence number that answers no segment sent: %s", s.describe()));
      stray_rsts++;
      return 1;
    end
    if ((s.flags & (TCP_SYN | TCP_ACK)) == (TCP_SYN | TCP_ACK)) begin
      stray_synacks++;
      return 1;
    end
    return 0;
  endfunction

  // Checks one segment the block sent, at the MAC, before the link touches it
  function void observe(bmj_frame f);
    bmj_seg s = new();
    bmj_conn c;
    longint off, a, right;
    int len;
    bit fin, probe;
    longint sent_before;
    if (strays_expected && stray_reply(f)) return;
    if (!s.parse(f.data)) tb_fail($sformatf("block sent a malformed frame: %s", s.err));
    f.seg = s;
    if (!s.tcp_csum_ok) tb_fail($sformatf("block sent a bad TCP checksum: %s", s.describe()));
    if (s.src_mac != local_mac) tb_fail("block frame with the wrong source MAC");
    c = by_key.exists({s.ipv6, 15'(0), s.sport} ^ (int'(s.dport) << 15)) ?
        by_key[{s.ipv6, 15'(0), s.sport} ^ (int'(s.dport) << 15)] : null;
    if (c == null) tb_fail($sformatf("block sent a segment for no connection: %s", s.describe()));
    f.conn = c;
    if (s.dst_mac != c.peer_mac) tb_fail($sformatf("%s: wrong destination MAC", c.name));
    for (int i = 0; i < (c.ipv6 ? 16 : 4); i++)
      if (s.src_ip[i] != c.local_ip[i] || s.dst_ip[i] != c.peer_ip[i])
        tb_fail($sformatf("%s: wrong IP addresses", c.name));
    if (c == taker && (take_all || (s.flags & TCP_RST) ||
                       !(s.flags & TCP_SYN) && opener != null && opener.rec(c) != null && !opener.rec(c).converted)) begin
      taken.push_back(f);
      return;
    end
    if (opener != null && opener.observe(f, s, c)) return;
    // A RST for a segment that arrived after the abort is stateless and has no template
    if (s.flags & TCP_RST) begin
      bit templ = s.ttl == c.ttl && s.tos == c.tos && (!c.ipv6 || s.flow == c.flow);
      bit stateless = s.ttl == 64 && s.tos == 0 && (!c.ipv6 || s.flow == 0);
      if (!(templ || stateless))
        tb_fail($sformatf("%s: RST with TTL %0d and traffic class 0x%02x, neither the template's nor a stateless RST's",
                          c.name, s.ttl, s.tos));
      // Once the peer holds the block's FIN, the block may release the connection before the host reaps its
      // closing entry, and a late segment of the peer then draws a stateless RST at that segment's ACK
      if (!(c.aborting || c.closed || allow_rst || (stateless && c.b_fin_sent && c.p_fin_received)))
        tb_fail($sformatf("%s: unexpected RST: %s", c.name, s.describe()));
      return;
    end
    if (s.ttl != c.ttl) tb_fail($sformatf("%s: TTL %0d, expected %0d", c.name, s.ttl, c.ttl));
    if (s.tos != c.tos && !(c.ecn && s.tos[7:2] == c.tos[7:2]))
      tb_fail($sformatf("%s: traffic class 0x%02x, expected 0x%02x", c.name, s.tos, c.tos));
    if (c.ipv6 && s.flow != c.flow) tb_fail($sformatf("%s: flow label 0x%0h, expected 0x%0h", c.name, s.flow, c.flow));
    // An opened connection is installed once its handshake is over, which the host may learn after the ACK leaves
    if (!c.live && !c.aborting && !c.closing && !(opener != null && opener.rec(c) != null && opener.rec(c).converted))
      tb_fail($sformatf("%s: segment on a connection not installed: %s", c.name, s.describe()));
    if (s.flags & (TCP_SYN | 8'h20)) tb_fail($sformatf("%s: SYN or URG set: %s", c.name, s.describe()));
    if (!(s.flags & TCP_ACK)) tb_fail($sformatf("%s: ACK flag clear: %s", c.name, s.describe()));
    if ((s.flags & 8'hC0) && !c.ecn) tb_fail($sformatf("%s: ECN flags with ECN off", c.name));
    if (s.has_syn_option) tb_fail($sformatf("%s: MSS, window scale or SACK-permitted option after the handshake", c.name));
    if (c.ts && !s.has_ts) tb_fail($sformatf("%s: timestamps negotiated but the segment has none: %s", c.name, s.describe()));
    if (!c.ts && s.has_ts) tb_fail($sformatf("%s: timestamp option on a connection without timestamps", c.name));
    if (!c.sack && s.nsack > 0) tb_fail($sformatf("%s: SACK option without SACK permitted", c.name));

    len = s.payload_len();
    fin = (s.flags & TCP_FIN) != 0;
    off = seq_to_off(c.b_nxt_max, c.blk_isn, s.seq);
    probe = 0;
    sent_before = c.b_nxt_max;

    // payload and send limits
    if (len > int'(c.seg_limit()))
      tb_fail($sformatf("%s: segment of %0d bytes exceeds the limit of %0d", c.name, len, c.seg_limit()));
    if (len > 0) begin
      if (off + len > c.tx_submitted)
        tb_fail($sformatf("%s: data up to offset %0d sent, host submitted only %0d", c.name, off + len, c.tx_submitted));
      if (off < 0) tb_fail($sformatf("%s: data before the offload sequence number", c.name));
      for (int i = 0; i < len; i++)
        if (s.payload[i] != stream_byte(c.tx_salt, off + i))
          tb_fail($sformatf("%s: byte at offset %0d sent as 0x%02x, host wrote 0x%02x", c.name, off + i, s.payload[i],
                            stream_byte(c.tx_salt, off + i)));
      if (off + len > c.b_nxt_max) begin
        longint cwnd_bound = longint'(init_cwnd_mss) * c.mss + c.d_ack_max + (c.d_dupacks + 3) * longint'(c.mss);
        if (off + len > c.d_right_max)
          tb_fail($sformatf("%s: new data up to offset %0d beyond the peer's window edge %0d", c.name, off + len, c.d_right_max));
        if (check_cwnd && off + len - c.d_ack_max > cwnd_bound)
          tb_fail($sformatf("%s: %0d bytes in flight exceed the largest congestion window possible, %0d", c.name,
                            off + len - c.d_ack_max, cwnd_bound));
      end
      if (off < c.b_nxt_max) begin
        if (off == c.d_ack_max && (c.b_rtx_segs == 0 || c.b_last_rtx_off >= off)) c.b_rto_starts++;
        c.b_last_rtx_off = off;
        c.b_rtx_segs++;
        total_rtx_segs++;
        rtx_seen = 1;
        if (expect_no_rtx) tb_fail($sformatf("%s: retransmission at offset %0d on a clean link", c.name, off));
      end
      if (off + len > c.b_nxt_max) c.b_nxt_max = off + len;
      c.b_data_segs++;
      total_data_segs++;
    end else if (!fin) begin
      if (off == c.d_ack_max - 1 && c.d_ack_max > 0 || off == -1 && c.d_ack_max == 0) begin
        probe = 1;
        if (c.b_last_probe >= 0 && env.probe_min_gap > 0 &&
            env.time_in_cycles(f.first_cycle) - env.time_in_cycles(c.b_last_probe) < env.probe_min_gap)
          tb_fail($sformatf("%s: window probes %0d cycles of time apart, the minimum RTO is %0d cycles", c.name,
                            env.time_in_cycles(f.first_cycle) - env.time_in_cycles(c.b_last_probe), env.probe_min_gap));
        if (c.d_zero_since >= 0 && c.b_last_probe < 0 && env.probe_min_gap > 0 &&
            env.time_in_cycles(f.first_cycle) - env.time_in_cycles(c.d_zero_since) < env.probe_min_gap)
          tb_fail($sformatf("%s: first window probe %0d cycles of time after the window closed", c.name,
                            env.time_in_cycles(f.first_cycle) - env.time_in_cycles(c.d_zero_since)));
        c.b_last_probe = f.first_cycle;
        c.b_probes++;
        total_probes++;
      end else if (off < c.d_ack_max || off > c.p_adv_right ||
                   off > c.tx_submitted + (c.closing ? 1 : 0)) begin
        // A pure ACK carries the block's SND.NXT, which may be ahead of the wire by
        // segments still waiting to leave, but never past the window or the host's stream
        tb_fail($sformatf("%s: zero-length segment at offset %0d, neither SND.UNA-1 (%0d) nor within [SND.UNA, %0d]",
                          c.name, off, c.d_ack_max - 1, c.p_adv_right < c.tx_submitted ? c.p_adv_right : c.tx_submitted));
      end
    end
    if (fin) begin
      if (!c.closing) tb_fail($sformatf("%s: FIN without CLOSE", c.name));
      if (off + len != c.tx_submitted)
        tb_fail($sformatf("%s: FIN at offset %0d, the host's stream ends at %0d", c.name, off + len, c.tx_submitted));
      if (off > sent_before)
        tb_fail($sformatf("%s: FIN at offset %0d left before the bytes from %0d were ever sent", c.name, off + len, sent_before));
      if (c.b_fin_sent && expect_no_rtx) tb_fail($sformatf("%s: FIN sent again on a clean link", c.name));
      // a dataless FIN sent again counts as a retransmitted segment, as one with data already has above
      if (c.b_fin_sent && len == 0) begin
        c.b_rtx_segs++;
        total_rtx_segs++;
        rtx_seen = 1;
      end
      if (!c.b_fin_sent) c.b_fin_cycle = f.first_cycle;
      c.b_fins++;
      c.b_fin_sent = 1;
      c.b_fin_off = off + len;
      if (off + len + 1 > c.b_nxt_max) c.b_nxt_max = off + len + 1;
    end

    // acknowledgement and window
    a = seq_to_off(c.b_ack_last, c.peer_isn, s.ack);
    if (c.b_seen && a < c.b_ack_last)
      tb_fail($sformatf("%s: ACK moved back from %0d to %0d", c.name, c.b_ack_last, a));
    if (a > c.d_data.front + (c.d_fin ? 1 : 0))
      tb_fail($sformatf("%s: ACK %0d covers bytes not delivered intact and in order (edge %0d)", c.name, a, c.d_data.front));
    if (a > c.posted_end + (c.d_fin ? 1 : 0))
      tb_fail($sformatf("%s: ACK %0d beyond the posted space %0d", c.name, a, c.posted_end));
    if (!c.d_fin) begin
      longint unit = longint'(1) << c.rcv_wscale;
      longint posted_top = posted_edge_before(c, f.first_cycle);
      longint limit_w = posted_top <= a ? 0 : ((posted_top - a) >> c.rcv_wscale) > 0 ? (posted_top - a) >> c.rcv_wscale : 1;
      longint free_ok;
      while (c.confirm_off.size() > 0 && c.confirm_at[0] + confirm_margin <= f.first_cycle) begin
        if (c.confirm_off[0] > c.confirmed_old_end) c.confirmed_old_end = c.confirm_off[0];
        void'(c.confirm_off.pop_front());
        void'(c.confirm_at.pop_front());
      end
      free_ok = c.confirmed_old_end - a;
      right = a + (longint'(s.wnd) << c.rcv_wscale);
      if (trace)
        tb_note($sformatf("%s: frame at offset %0d, %0d bytes, ACK %0d, window %0d, right edge %0d, posted edge %0d", c.name,
                          off, len, a, s.wnd, right, posted_top));
      if (c.b_seen && c.b_right_max - right >= unit)
        tb_fail($sformatf("%s: window right edge moved left by a scale unit or more, from %0d to %0d (scale %0d)", c.name,
                          c.b_right_max, right, c.rcv_wscale));
      if (right - posted_top >= unit)
        tb_fail($sformatf("%s: window right edge %0d passes the posted edge %0d by a scale unit or more (scale %0d)", c.name,
                          right, posted_top, c.rcv_wscale));
      if (s.wnd > limit_w)
        tb_fail($sformatf("%s: window %0d (scale %0d) with ACK %0d and the posted edge at %0d, at most %0d", c.name, s.wnd,
                          c.rcv_wscale, a, posted_top, limit_w));
      if (s.wnd == 0 && free_ok > 0)
        tb_fail($sformatf("%s: zero window with %0d posted bytes free", c.name, free_ok));
      if (right > c.b_right_max) c.b_right_max = right;
      c.b_right_last = right;
    end
    if (c.ts) begin
      if (c.b_seen && int'(s.tsval - c.b_tsval_last) < 0)
        tb_fail($sformatf("%s: TSval went back from %0d to %0d", c.name, c.b_tsval_last, s.tsval));
      if (int'(s.tsecr - c.ts_recent_init) < 0 || int'(s.tsecr - c.d_tsval_max) > 0)
        tb_fail($sformatf("%s: TSecr %0d was never sent by the peer", c.name, s.tsecr));
      check_block_tsval(c.name, f, s.tsval);
      if (c.b_seen && s.tsval < c.b_tsval_last) c.b_tsval_wrapped = 1;
      c.b_tsval_last = s.tsval;
      if (c.b_ts_first_ns < 0) c.b_ts_first_ns = f.first_ns;
      c.b_ts_last_ns = f.first_ns;
    end
    for (int k = 0; k < s.nsack; k++) begin
      longint l = seq_to_off(a, c.peer_isn, s.sack_left[k]);
      longint r = seq_to_off(a, c.peer_isn, s.sack_right[k]);
      if (r <= l || l <= a && r > a) tb_fail($sformatf("%s: malformed SACK block %0d..%0d with ACK %0d", c.name, l, r, a));
      if (check_sack_above && l <= a)
        tb_fail($sformatf("%s: SACK block %0d %0d..%0d at or below the frame's ACK %0d, %0d bytes of payload: %s", c.name, k,
                          l, r, a, len, s.describe()));
      if (l > a && !c.d_data.covers(l, r))
        tb_fail($sformatf("%s: SACK block %0d..%0d covers data not delivered", c.name, l, r));
    end
    c.b_ack_last = a;
    c.b_seen = 1;
    c.b_segs++;
    c.b_bytes += len;
    f.probe = probe;
    if (keep_frames) c.b_frames.push_back(f);
    cc.observe(f);

    // latency of the ACK for an in-order segment
    if (len == 0 && !fin && !probe) begin
      c.b_pure_acks++;
      total_pure_acks++;
      c.b_pure_ack_cycles.push_back(f.first_cycle);
      c.b_pure_ack_offs.push_back(a);
      for (int i = 0; i < pending_end.size(); i++)
        if (pending_conn[i] == c && pending_end[i] <= a) begin
          if (pending_end[i] == a) begin
            latency_samples.push_back(f.first_cycle - pending_cycle[i]);
            latency_seg_cycle.push_back(pending_cycle[i]);
            latency_ack_cycle.push_back(f.first_cycle);
            latency_conn.push_back(c);
          end
          pending_end.delete(i);
          pending_cycle.delete(i);
          pending_conn.delete(i);
          i--;
        end
    end
  endfunction

  // The block's segment, after the link, arrives at the peer
  function void receive(bmj_frame f);
    bmj_seg s = f.seg;
    bmj_conn c = f.conn;
    longint a, off;
    int len;
    if (f.corrupt) begin
      bmj_seg chk = new();
      void'(chk.parse(f.data));
      if (chk.tcp_csum_ok) tb_fail("link corruption left a valid checksum");
      dropped_bad_csum++;
      return;
    end
    if (opener != null && opener.receive(f)) return;
    if (c == null || !c.live) return;
    if (s.flags & TCP_RST) return;
    a = seq_to_off(c.p_una, c.peer_isn, s.ack);
    if (a > c.p_una) begin
      c.p_una = a;
      c.p_dupacks = 0;
      c.p_false_dups = 0;
      if (c.p_nxt < a) c.p_nxt = a;
      c.p_rto_due = c.p_una < c.p_nxt ? cycle + c.p_rto_cycles : -1;
    end else if (a == c.p_una && s.payload_len() == 0 && !(s.flags & (TCP_FIN | TCP_SYN)) && c.p_una < c.p_nxt &&
                 s.wnd == c.p_last_wnd && !f.probe) begin
      // Duplicate ACK as RFC 5681 defines it
      c.p_dupacks++;
      if (!f.link_copy && !explained(c, a)) begin
        c.p_false_dups++;
        if (c.p_false_dups >= 3)
          tb_fail($sformatf("%s: %0d duplicate ACKs at %0d that no received segment explains (spurious fast retransmit)",
                            c.name, c.p_false_dups, a));
      end
      if (c.p_dupacks == 3 && !c.p_overshoot) c.p_rto_due = cycle;
    end
    if (a >= c.p_una) c.p_last_wnd = s.wnd;
    if (a + (longint'(s.wnd) << c.rcv_wscale) > c.blk_right) c.blk_right = a + (longint'(s.wnd) << c.rcv_wscale);
    c.blk_ack_seen = a;

    len = s.payload_len();
    off = seq_to_off(c.p_rcv.front, c.blk_isn, s.seq);
    if (len > 0 || (s.flags & TCP_FIN)) begin
      longint fresh;
      if (off <= c.p_rcv.front && s.has_ts) c.p_ts_recent = s.tsval;
      fresh = c.p_rcv.add(off, off + len);
      c.p_dup_bytes += len - fresh;
      if (s.flags & TCP_FIN) c.p_fin_off = off + len;
      if (c.p_fin_off >= 0 && c.p_rcv.front == c.p_fin_off) begin
        c.p_fin_received = 1;
        c.p_want_fin = 1;
      end
      c.p_ack_pending = 1;
    end else if (off < c.p_rcv.front) begin
      c.p_ack_pending = 1;
    end else if (s.has_ts && c.p_ts_recent == 0) begin
      c.p_ts_recent = s.tsval;
    end
  endfunction

  // Keeps the range of ACK numbers a duplicate ACK for this segment can carry, unless the segment certainly
  // advanced RCV.NXT (in order, inside posted space confirmed to the host) or was certainly acceptable
  function void note_excuse(bmj_conn c, bmj_seg s, longint off, int len, longint front_before);
    longint low = c.d_rcv_low;
    longint high = front_before < c.posted_end ? front_before : c.posted_end;
    longint confirmed = c.posted_confirmed_end;
    bit other = (s.flags & (TCP_FIN | TCP_SYN | TCP_RST)) != 0;
    if (c.b_seen && !c.d_fin && c.b_ack_last > low) low = c.b_ack_last;
    if (!other && len > 0 && off <= low && off + len > high && high < confirmed) begin
      c.d_rcv_low = off + len < confirmed ? off + len : confirmed;
      return;
    end
    if (!other && len == 0 && off >= high && off < confirmed - (longint'(1) << c.rcv_wscale)) return;
    // A required reply carries the newest ACK state when it leaves, which can cover anything sent so far
    c.excuse_lo.push_back(low);
    c.excuse_hi.push_back((c.p_max > c.d_data.front ? c.p_max : c.d_data.front) + 1);
  endfunction

  // Bookkeeping for a frame the block accepted
  function void delivered(bmj_frame f);
    bmj_seg s = f.seg;
    bmj_conn c = f.conn;
    longint a, off, front_before;
    int len;
    if (f.mac_error || f.corrupt || c == null || s == null) return;
    if (opener != null && opener.delivered(f)) return;
    a = seq_to_off(c.d_ack_max, c.blk_isn, s.ack);
    len = s.payload_len();
    off = seq_to_off(c.d_data.front, c.peer_isn, s.seq);
    c.d_segs++;
    c.d_bytes += len;
    // RFC 5681 duplicate ACK, and slow start with byte counting (L = 2) while no loss is seen
    if (a == c.d_ack_max && len == 0 && c.b_nxt_max > a && !(s.flags & (TCP_SYN | TCP_FIN | TCP_RST)) && c.d_wnd_seen &&
        s.wnd == c.d_wnd_last)
      c.d_dups_strict++;
    if (a > c.d_ack_max && a <= c.b_nxt_max)
      c.d_cwnd += (a - c.d_ack_max) < 2 * longint'(c.ts ? c.mss - 12 : c.mss) ? (a - c.d_ack_max) :
          2 * longint'(c.ts ? c.mss - 12 : c.mss);
    if (a >= c.d_ack_max) begin
      c.d_wnd_last = s.wnd;
      c.d_wnd_seen = 1;
    end
    if (a == c.d_ack_max && len == 0 && c.b_nxt_max > a) c.d_dupacks++;
    if (a > c.d_ack_max && a <= c.b_nxt_max) begin
      if (keep_frames) c.d_ack_steps.push_back(a - c.d_ack_max);
      c.d_ack_max = a;
    end
    if (a + (longint'(s.wnd) << c.snd_wscale) > c.d_right_max) begin
      c.d_right_max = a + (longint'(s.wnd) << c.snd_wscale);
    end
    if (c.d_right_max <= c.b_nxt_max && c.tx_submitted > c.b_nxt_max) begin
      if (c.d_zero_since < 0) c.d_zero_since = f.last_cycle;
    end else c.d_zero_since = -1;
    if (s.has_ts && int'(s.tsval - c.d_tsval_max) > 0) c.d_tsval_max = s.tsval;
    front_before = c.d_data.front;
    if (len > 0) c.d_last_data = f.last_cycle;
    if (len > 0) begin
      bit in_order = off <= c.d_data.front && off + len > c.d_data.front;
      void'(c.d_data.add(off, off + len));
      if (in_order && off + len <= c.posted_end) begin
        pending_end.push_back(off + len);
        pending_cycle.push_back(f.last_cycle);
        pending_conn.push_back(c);
      end
    end
    if ((s.flags & TCP_FIN) && c.d_data.front >= off + len) c.d_fin = 1;
    note_excuse(c, s, off, len, front_before);
    cc.delivered(f);
  endfunction
endclass

// Handshake and closing in the reference peer: SYN, SYN-ACK, the states around them and their reports

typedef class bmj_env;
typedef class bmj_frame;
typedef class bmj_cmd;

// One connection's handshake: what each side offered and what the peer has seen of the block
class bmj_open;
  bmj_conn conn;
  bit passive;
  int accept_qp;

  // the block's offer, as the host asked for it
  bit want_ts;
  bit want_sack;
  bit want_ecn;
  int want_wscale;
  int unsigned listen_mss;
  int unsigned cmd_mss;
  int unsigned cmd_iss;

  // the peer's own offer
  bit peer_ts = 1;
  bit peer_sack = 1;
  bit peer_ecn = 1;
  int peer_wscale = 7;
  int unsigned peer_mss = 1460;
  int unsigned peer_iss;
  shortint unsigned peer_wnd = 65535;
  int unsigned peer_syn_tsval;

  // how the peer answers
  int ignore_syns;
  bit answer_rst;
  bit simultaneous;
  bit hold_ack;
  bit fin_on_ack;
  int bad_ack;
  int rsts;
  int acks_before_open;

  // the block's SYN or SYN-ACK
  bit have_syn;
  int unsigned blk_iss;
  int unsigned blk_mss;
  int blk_wscale = -1;
  bit blk_sack;
  bit blk_ts;
  bit blk_ecn;
  int unsigned blk_syn_tsval;
  shortint unsigned blk_syn_wnd;
  byte unsigned blk_ttl;
  byte unsigned blk_tos;
  int unsigned blk_flow;
  int syns;
  longint syn_cycles[$];
  int syns_answered;

  // progress
  bit converted;
  bit ecn;
  bit peer_syn_sent;
  bit ack_delivered;
  longint ack_delivered_cycle = -1;
  longint synack_delivered_cycle = -1;
  longint established_cycle = -1;
  longint closed_cycle = -1;
  int closed_status = -1;
  longint peer_fin_cycle = -1;
  longint peer_closed_cycle = -1;
  int established_reports;
  int unsigned established_value;
  bit established_value_seen;

  // A peer_mss of 0 sends no MSS option, which stands for 536 over IPv4 and 1,220 over IPv6
  function int unsigned peer_mss_used();
    if (peer_mss != 0) return peer_mss;
    return conn.ipv6 ? 1220 : 536;
  endfunction
endclass

// Options of a SYN or SYN-ACK as the block sent them
class bmj_syn_opts;
  int mss = -1;
  int wscale = -1;
  bit sack_ok;
  bit ts;
  int unsigned tsval;
  int unsigned tsecr;
  string err;

  function bit same(bmj_syn_opts o);
    return mss == o.mss && wscale == o.wscale && sack_ok == o.sack_ok && ts == o.ts;
  endfunction

  function string describe();
    return $sformatf("MSS %0d, window scale %0d, SACK permitted %0d, timestamps %0d", mss, wscale, sack_ok, ts);
  endfunction
endclass

class bmj_opener;
  bmj_env env;
  bmj_open by_index[int];
  bmj_conn accept_fifo[int][$];
  longint syns_sent;
  longint synacks_seen;
  longint unexpected_states;
  // Passive opens whose established reports may come in another order than their ACKs, matched by value 1
  bit match_by_value;

  function new(bmj_env env);
    this.env = env;
  endfunction

  function bmj_open rec(bmj_conn c);
    if (c == null || !by_index.exists(c.index)) return null;
    return by_index[c.index];
  endfunction

  function bmj_open track(bmj_conn c, bit passive);
    bmj_open o = new();
    o.conn = c;
    o.passive = passive;
    o.want_ts = c.ts;
    o.want_sack = c.sack;
    o.want_wscale = c.rcv_wscale;
    o.peer_iss = $urandom;
    o.peer_mss = c.ipv6 ? 1440 : 1460;
    o.cmd_mss = c.ipv6 ? 1440 : 1460;
    by_index[c.index] = o;
    return o;
  endfunction

  // Host commands

  function bmj_cmd connect(bmj_conn c, bit ecn);
    bmj_open o = rec(c);
    bmj_cmd k = env.host.new_cmd(c, OP_CONNECT);
    bytes_t e1 = env.host.entry(OP_CONNECT, 0, k.cookie);
    bytes_t e2 = env.host.entry(OP_SECOND, 0, k.cookie);
    if (o == null) o = track(c, 0);
    o.want_ecn = ecn;
    e1[16] = {1'b0, 1'b0, c.delack, ecn, c.sack, c.ts, 1'b0, c.ipv6};
    e1[17] = {4'(c.rcv_wscale), 4'(0)};
    e1[18] = 8'(c.cc_algo);
    e1[19] = c.ttl;
    o.cmd_iss = c.blk_isn;
    env.host.put_le(e1, 22, o.cmd_mss, 2);
    for (int i = 0; i < 6; i++) e1[24+i] = c.peer_mac[i];
    env.host.put_le(e1, 30, c.local_port, 2);
    env.host.put_le(e1, 32, c.peer_port, 2);
    e1[34] = c.tos;
    env.host.put_le(e1, 36, c.flow & 32'hFFFFF, 4);
    // Bytes 44 to 55 are ignored by CONNECT, so they carry noise
    env.host.put_le(e1, 40, o.cmd_iss, 4);
    env.host.put_le(e1, 44, $urandom, 4);
    env.host.put_le(e1, 48, $urandom, 4);
    env.host.put_le(e1, 52, $urandom, 4);
    for (int i = 0; i < 16; i++) begin
      e2[16+i] = (c.ipv6 || i < 4) ? c.local_ip[i] : 8'h00;
      e2[32+i] = (c.ipv6 || i < 4) ? c.peer_ip[i] : 8'h00;
    end
    foreach (e2[i]) e1.push_back(e2[i]);
    env.host.submit(c.qp, e1);
    return k;
  endfunction

  function bmj_cmd listen(int qp, bit ipv6, int port, int backlog, bit ts, bit sack, bit ecn, int wscale, int mss,
                          bit any_address, int exp_status = ST_OK);
    bmj_cmd k = env.host.new_cmd(null, OP_LISTEN, qp);
    bytes_t e = env.host.entry(OP_LISTEN, 0, k.cookie);
    e[16] = {3'(0), 1'b0, ecn, sack, ts, 1'b0, ipv6};
    e[17] = 8'(backlog);
    env.host.put_le(e, 18, port, 2);
    e[20] = 8'(wscale);
    e[21] = 0;
    env.host.put_le(e, 22, mss, 2);
    if (!any_address)
      for (int i = 0; i < 16; i++) e[32+i] = ipv6 ? env.local_ip6[i] : (i < 4 ? env.local_ip4[i] : 8'h00);
    k.exp_status = exp_status;
    env.host.submit(qp, e);
    return k;
  endfunction

  function bmj_cmd unlisten(int qp, bit ipv6, int port, bit any_address, int exp_status = ST_OK);
    bmj_cmd k = env.host.new_cmd(null, OP_UNLISTEN, qp);
    bytes_t e = env.host.entry(OP_UNLISTEN, 0, k.cookie);
    e[16] = {7'(0), ipv6};
    env.host.put_le(e, 18, port, 2);
    if (!any_address)
      for (int i = 0; i < 16; i++) e[32+i] = ipv6 ? env.local_ip6[i] : (i < 4 ? env.local_ip4[i] : 8'h00);
    k.exp_status = exp_status;
    env.host.submit(qp, e);
    return k;
  endfunction

  // A client that opens again from the same port (RFC 6191): the new connection takes the old one's tuple, and
  // from here on the peer files every frame of that tuple under the new one
  function void take_tuple(bmj_conn old, bmj_conn c);
    env.peer.remove(old);
    env.peer.remove(c);
    c.peer_mac = old.peer_mac;
    c.peer_ip = old.peer_ip;
    c.local_ip = old.local_ip;
    c.local_port = old.local_port;
    c.peer_port = old.peer_port;
    env.peer.add(c);
  endfunction

  // A SYN on an old connection's tuple with a chosen sequence number and TSval, for a connection the peer does
  // not open (one the block must drop or answer from TIME_WAIT)
  function void send_syn_on(bmj_conn old, int unsigned seq, bit ts, int unsigned tsval);
    bmj_open o = new();
    bmj_frame f;
    o.conn = old;
    o.peer_iss = seq;
    o.peer_ts = ts;
    o.peer_syn_tsval = tsval;
    o.peer_ecn = 0;
    f = syn_frame(o, TCP_SYN, 0, 0);
    env.link_in.push(f);
    syns_sent++;
  endfunction

  // A passive connection the peer opens on a listener with these settings
  function bmj_open expect_passive(bmj_conn c, int accept_qp, bit ts, bit sack, bit ecn, int wscale, int mss);
    bmj_open o = track(c, 1);
    o.accept_qp = accept_qp;
    o.want_ts = ts;
    o.want_sack = sack;
    o.want_ecn = ecn;
    o.want_wscale = wscale;
    o.listen_mss = mss;
    return o;
  endfunction

  // Completions

  function void connect_done(bmj_conn c, int unsigned handle, int status);
    if (status != ST_OK) return;
    if (handle & ~32'h00FF1FFF) tb_fail($sformatf("%s: CONNECT handle 0x%0h has reserved bits set", c.name, handle));
    if ((handle & 32'h1FFF) >= env.n_conn) tb_fail($sformatf("%s: CONNECT handle 0x%0h names no context", c.name, handle));
    if (env.host.conn_of_handle(handle) != null)
      tb_fail($sformatf("%s: CONNECT handle 0x%0h given out while another connection holds it", c.name, handle));
    c.handle = handle;
    c.have_handle = 1;
    env.host.opened++;
  endfunction

  // STATE value 3 for a handle no connection holds: the oldest passive open completed on that queue pair, or
  // with match_by_value the oldest whose negotiated options give value 1
  function bmj_conn accepted(int qp, int unsigned handle, int unsigned value = 0);
    bmj_conn c;
    int pick = 0;
    if (!accept_fifo.exists(qp) || accept_fifo[qp].size() == 0) return null;
    if (match_by_value)
      foreach (accept_fifo[qp][i])
        if (established_value(rec(accept_fifo[qp][i])) == value) begin
          pick = i;
          break;
        end
    c = accept_fifo[qp][pick];
    accept_fifo[qp].delete(pick);
    if (handle & ~32'h00FF1FFF) tb_fail($sformatf("%s: passive handle 0x%0h has reserved bits set", c.name, handle));
    if ((handle & 32'h1FFF) >= env.n_conn) tb_fail($sformatf("%s: passive handle 0x%0h names no context", c.name, handle));
    c.handle = handle;
    c.have_handle = 1;
    env.host.opened++;
    return c;
  endfunction

  // Every STATE entry, before the host's own checks
  // Value 1 of the established report: [2] timestamps, [3] SACK, [4] ECN, [11:8] and [15:12] the send and
  // receive scales, [31:16] the send MSS
  function int unsigned established_value(bmj_open o);
    bmj_conn c = o.conn;
    return {16'(c.mss), 4'(c.rcv_wscale), 4'(c.snd_wscale), 3'b000, o.ecn, c.sack, c.ts, 2'b00};
  endfunction

  function void check_established_value(bmj_open o);
    int unsigned expected = established_value(o);
    if (o.established_value != expected)
      tb_fail($sformatf("%s: established report value 1 is 0x%08x, the negotiation gives 0x%08x", o.conn.name,
                        o.established_value, expected));
  endfunction

  function void state_seen(bmj_conn c, int status, int unsigned v0, int unsigned v1);
    bmj_open o = rec(c);
    if (o == null) begin
      if (v0 == STATE_ESTABLISHED) tb_fail($sformatf("%s: established reported for an offloaded connection", c.name));
      return;
    end
    if (v0 == STATE_ESTABLISHED) begin
      o.established_reports++;
      if (o.established_reports > 1) tb_fail($sformatf("%s: established reported twice", c.name));
      if (status != ST_OK) tb_fail($sformatf("%s: established reported with status 0x%02x", c.name, status));
      if (!o.converted && !o.simultaneous)
        tb_fail($sformatf("%s: established reported before the peer finished its handshake", c.name));
      if (o.passive && !o.ack_delivered)
        tb_fail($sformatf("%s: passive connection reported established before the peer's ACK arrived", c.name));
      if (!o.passive && !o.simultaneous && o.synack_delivered_cycle < 0)
        tb_fail($sformatf("%s: established reported before the peer's SYN-ACK arrived", c.name));
      o.established_cycle = cycle;
      o.established_value = v1;
      o.established_value_seen = 1;
      if (o.converted) check_established_value(o);
      c.live = 1;
      c.p_probe_at = cycle + 4000;
      env.host.poke(c);
    end else if (v0 == STATE_PEER_CLOSED) begin
      o.peer_closed_cycle = cycle;
    end else if (v0 == STATE_CLOSED) begin
      o.closed_cycle = cycle;
      o.closed_status = status;
    end
  endfunction

  // Frames

  // The TCP options of a SYN or SYN-ACK the block sent
  function bmj_syn_opts syn_options(bmj_frame f);
    bmj_syn_opts r = new();
    int tcp = f.seg.ipv6 ? 54 : 34;
    int p = tcp + 20;
    int stop = f.seg.hdr_len;
    bit seen[int];
    while (p < stop) begin
      int kind = f.data[p];
      int len;
      if (kind == 0) break;
      if (kind == 1) begin
        p++;
        continue;
      end
      len = f.data[p+1];
      if (seen.exists(kind)) r.err = $sformatf("option %0d twice", kind);
      seen[kind] = 1;
      case (kind)
        2: begin
          if (len != 4) r.err = "MSS option length";
          r.mss = {f.data[p+2], f.data[p+3]};
        end
        3: begin
          if (len != 3) r.err = "window scale option length";
          r.wscale = f.data[p+2];
        end
        4: begin
          if (len != 2) r.err = "SACK-permitted option length";
          r.sack_ok = 1;
        end
        8: begin
          r.ts = 1;
          r.tsval = f.seg.tsval;
          r.tsecr = f.seg.tsecr;
        end
        default: r.err = $sformatf("option kind %0d in a SYN", kind);
      endcase
      p += len;
    end
    return r;
  endfunction

  // A SYN or SYN-ACK from the peer, with the options it offers
  function bmj_frame syn_frame(bmj_open o, byte unsigned flags, int unsigned ack, int unsigned tsecr);
    bmj_conn c = o.conn;
    bmj_seg s = new();
    bmj_frame f = new();
    bytes_t d, opts;
    int tcp = c.ipv6 ? 54 : 34;
    int tcp_len;
    shortint unsigned sum;
    // A SYN-ACK carries only the options the SYN had (RFC 2018 section 2, RFC 7323 sections 2.2 and 3.2)
    bit reply = (flags & TCP_ACK) != 0;
    bit sack_ok = o.peer_sack && (!reply || o.blk_sack);
    bit ts = o.peer_ts && (!reply || o.blk_ts);
    bit ws = o.peer_wscale >= 0 && (!reply || o.blk_wscale >= 0);
    s.ipv6 = c.ipv6;
    s.dst_mac = env.peer.local_mac;
    s.src_mac = c.peer_mac;
    s.src_ip = c.peer_ip;
    s.dst_ip = c.local_ip;
    s.ttl = 64;
    s.sport = c.peer_port;
    s.dport = c.local_port;
    s.ip_id = 16'($urandom);
    s.seq = o.peer_iss;
    s.ack = ack;
    s.flags = flags;
    s.wnd = o.peer_wnd;
    d = s.build(0);
    if (o.peer_mss != 0) begin
      opts.push_back(2);
      opts.push_back(4);
      opts.push_back(8'(o.peer_mss >> 8));
      opts.push_back(8'(o.peer_mss));
    end
    if (sack_ok) begin
      opts.push_back(1);
      opts.push_back(1);
      opts.push_back(4);
      opts.push_back(2);
    end
    if (ts) begin
      if (o.peer_syn_tsval == 0) o.peer_syn_tsval = env.peer.tsclock();
      opts.push_back(1);
      opts.push_back(1);
      opts.push_back(8);
      opts.push_back(10);
      for (int i = 3; i >= 0; i--) opts.push_back(o.peer_syn_tsval[8*i+:8]);
      for (int i = 3; i >= 0; i--) opts.push_back(tsecr[8*i+:8]);
    end
    if (ws) begin
      opts.push_back(1);
      opts.push_back(3);
      opts.push_back(3);
      opts.push_back(8'(o.peer_wscale));
    end
    foreach (opts[i]) d.insert(tcp + 20 + i, opts[i]);
    tcp_len = 20 + opts.size();
    d[tcp+12] = 8'(tcp_len / 4 << 4);
    if (c.ipv6) begin
      d[18] = 8'(tcp_len >> 8);
      d[19] = 8'(tcp_len);
    end else begin
      d[16] = 8'((20 + tcp_len) >> 8);
      d[17] = 8'(20 + tcp_len);
      d[24] = 0;
      d[25] = 0;
      sum = csum_fold(csum_add(0, d, 14, 34));
      d[24] = sum[15:8];
      d[25] = sum[7:0];
    end
    d[tcp+16] = 0;
    d[tcp+17] = 0;
    sum = csum_fold(csum_add(s.pseudo_sum(tcp_len), d, tcp, d.size()));
    d[tcp+16] = sum[15:8];
    d[tcp+17] = sum[7:0];
    while (d.size() < 60) d.push_back(0);
    f.data = d;
    f.seg = new();
    if (!f.seg.parse(f.data)) tb_fail($sformatf("peer built a bad SYN: %s", f.seg.err));
    f.conn = c;
    return f;
  endfunction

  // The peer's SYN, for a passive open on the block or a simultaneous open
  function void send_syn(bmj_open o);
    env.link_in.push(syn_frame(o, TCP_SYN | (o.peer_ecn ? 8'hC0 : 8'h00), 0, 0));
    o.peer_syn_sent = 1;
    syns_sent++;
  endfunction

  // The peer's SYN-ACK to the block's SYN; ECE only when the block asked for ECN (RFC 3168 section 6.1.1)
  function void send_synack(bmj_open o);
    byte unsigned ece = (o.peer_ecn && o.blk_ecn) ? 8'h40 : 8'h00;
    env.link_in.push(syn_frame(o, TCP_SYN | TCP_ACK | ece, o.blk_iss + 1, o.blk_ts ? o.blk_syn_tsval : 0));
    o.syns_answered++;
  endfunction

  // A RST from the peer at its next sequence number
  function void send_rst(bmj_open o, bit with_ack);
    bmj_conn c = o.conn;
    bmj_seg s = new();
    bmj_frame f = new();
    s.ipv6 = c.ipv6;
    s.dst_mac = env.peer.local_mac;
    s.src_mac = c.peer_mac;
    s.src_ip = c.peer_ip;
    s.dst_ip = c.local_ip;
    s.sport = c.peer_port;
    s.dport = c.local_port;
    s.seq = o.converted ? off_to_seq(c.peer_isn, c.p_nxt) : (with_ack ? 0 : o.peer_iss + 1);
    s.ack = with_ack ? o.blk_iss + 1 : 0;
    s.flags = TCP_RST | (with_ack ? TCP_ACK : 8'h00);
    s.wnd = 0;
    f.seg = s;
    f.conn = c;
    f.data = s.build();
    env.link_in.push(f);
  endfunction

  // The ACK of a passive open with the peer's FIN on it, when the peer has nothing to send
  function void send_fin_ack(bmj_open o);
    bmj_conn c = o.conn;
    bmj_seg s = env.peer.make_seg(c);
    s.seq = off_to_seq(c.peer_isn, c.p_nxt);
    s.flags |= TCP_FIN;
    env.peer.send_seg(c, s);
    c.p_want_fin = 1;
    c.p_fin_sent = 1;
    c.p_nxt = c.p_target + 1;
    if (c.p_nxt > c.p_max) c.p_max = c.p_nxt;
    if (c.p_rto_due < 0) c.p_rto_due = cycle + c.p_rto_cycles;
  endfunction

  // From the block's SYN or SYN-ACK on, the peer keeps the connection as an offloaded one. The host's own
  // flags survive the restart, because a CLOSE or ABORT can come before the handshake ends.
  function void convert(bmj_open o);
    bmj_conn c = o.conn;
    int unsigned handle = c.handle;
    bit have = c.have_handle;
    bit live = c.live;
    bit closing = c.closing;
    bit aborting = c.aborting;
    int close_status = c.expect_close_status;
    int unsigned peer_echo = o.blk_syn_tsval;
    c.blk_isn = o.blk_iss + 1;
    c.peer_isn = o.peer_iss + 1;
    c.ts = o.blk_ts && o.peer_ts;
    c.sack = o.blk_sack && o.peer_sack;
    if (o.blk_wscale >= 0 && o.peer_wscale >= 0) begin
      c.snd_wscale = o.peer_wscale > 14 ? 14 : o.peer_wscale;
      c.rcv_wscale = o.blk_wscale > 14 ? 14 : o.blk_wscale;
    end else begin
      c.snd_wscale = 0;
      c.rcv_wscale = 0;
    end
    begin
      int unsigned own = o.passive ? o.listen_mss : o.cmd_mss;
      c.mss = o.peer_mss_used() < own ? o.peer_mss_used() : own;
    end
    if (o.blk_mss > 0 && c.p_seg_max > int'(o.blk_mss) - (c.ts ? 12 : 0)) c.p_seg_max = int'(o.blk_mss) - (c.ts ? 12 : 0);
    if (c.p_seg_min > c.p_seg_max) c.p_seg_min = c.p_seg_max;
    c.peer_wnd_init = o.peer_wnd;
    c.ts_recent_init = o.peer_syn_tsval;
    if (o.passive) begin
      c.ttl = o.blk_ttl;
      c.tos = o.blk_tos;
      c.flow = o.blk_flow;
    end
    c.restart();
    c.handle = handle;
    c.have_handle = have;
    c.live = live;
    c.closing = closing;
    c.aborting = aborting;
    c.expect_close_status = close_status;
    c.p_ts_recent = peer_echo;
    o.ecn = o.blk_ecn && o.peer_ecn;
    o.converted = 1;
    if (o.established_value_seen) check_established_value(o);
  endfunction

  // The SYN of CONNECT: MSS, then SACK permitted and timestamps padded with NOP at the front, then NOP and window
  // scale. Timestamp values are not compared here.
  function void syn_layout(bmj_open o, bmj_frame f);
    bytes_t want;
    int tcp = f.seg.ipv6 ? 54 : 34;
    want.push_back(2);
    want.push_back(4);
    want.push_back(8'(o.cmd_mss >> 8));
    want.push_back(8'(o.cmd_mss));
    if (o.want_ts) begin
      if (o.want_sack) begin
        want.push_back(4);
        want.push_back(2);
      end else begin
        want.push_back(1);
        want.push_back(1);
      end
      want.push_back(8);
      want.push_back(10);
      for (int i = 0; i < 8; i++) want.push_back(f.data[tcp + 20 + want.size()]);
    end else if (o.want_sack) begin
      want.push_back(1);
      want.push_back(1);
      want.push_back(4);
      want.push_back(2);
    end
    want.push_back(1);
    want.push_back(3);
    want.push_back(3);
    want.push_back(8'(o.want_wscale));
    if (f.seg.hdr_len - tcp - 20 != want.size())
      tb_fail($sformatf("%s: SYN options take %0d bytes, the layout gives %0d", o.conn.name, f.seg.hdr_len - tcp - 20,
                        want.size()));
    foreach (want[i])
      if (f.data[tcp+20+i] != want[i])
        tb_fail($sformatf("%s: SYN option byte %0d is 0x%02x, the layout gives 0x%02x", o.conn.name, i, f.data[tcp+20+i],
                          want[i]));
  endfunction

  // Checks a SYN or SYN-ACK of the block; every copy must be the same segment
  function void check_syn(bmj_open o, bmj_frame f, bmj_seg s);
    bmj_conn c = o.conn;
    bmj_syn_opts opt = syn_options(f);
    byte unsigned base = s.flags & 8'h3F;
    byte unsigned ecn_bits = s.flags & 8'hC0;
    bit synack = (s.flags & TCP_ACK) != 0;
    o.syns++;
    o.syn_cycles.push_back(f.first_cycle);
    if (synack) synacks_seen++;
    if (opt.err != "") tb_fail($sformatf("%s: SYN options: %s", c.name, opt.err));
    if (s.payload_len() != 0) tb_fail($sformatf("%s: SYN with %0d bytes of data", c.name, s.payload_len()));
    if (o.passive || o.simultaneous && o.peer_syn_sent) begin
      if (base != (TCP_SYN | TCP_ACK)) tb_fail($sformatf("%s: flags 0x%02x where a SYN-ACK is due: %s", c.name, s.flags, s.describe()));
      if (s.ack != o.peer_iss + 1) tb_fail($sformatf("%s: SYN-ACK acknowledges %0d, the peer's ISS is %0d", c.name, s.ack, o.peer_iss));
    end else begin
      if (base != TCP_SYN) tb_fail($sformatf("%s: flags 0x%02x where a SYN is due: %s", c.name, s.flags, s.describe()));
    end

    // ECN setup (RFC 3168 section 6.1.1): ECE and CWR on a SYN, ECE alone on a SYN-ACK, and not ECT
    if (synack) begin
      bit due = o.want_ecn && o.peer_ecn && (o.passive || o.blk_ecn);
      if (ecn_bits != (due ? 8'h40 : 8'h00))
        tb_fail($sformatf("%s: SYN-ACK ECN flags 0x%02x, expected 0x%02x (block asked %0d, peer asked %0d)", c.name, ecn_bits,
                          due ? 8'h40 : 8'h00, o.want_ecn, o.peer_ecn));
    end else if (ecn_bits != (o.want_ecn ? 8'hC0 : 8'h00)) begin
      tb_fail($sformatf("%s: SYN ECN flags 0x%02x with ECN %0s", c.name, ecn_bits, o.want_ecn ? "asked" : "off"));
    end
    if (s.tos[1:0] != 0) tb_fail($sformatf("%s: SYN or SYN-ACK sent with ECN codepoint %0d", c.name, s.tos[1:0]));

    // addresses and header fields
    if (o.passive) begin
      if (o.have_syn && (s.ttl != o.blk_ttl || s.tos != o.blk_tos || c.ipv6 && s.flow != o.blk_flow))
        tb_fail($sformatf("%s: SYN-ACK copies differ in TTL, traffic class or flow label", c.name));
    end else begin
      if (s.ttl != c.ttl) tb_fail($sformatf("%s: SYN with TTL %0d, expected %0d", c.name, s.ttl, c.ttl));
      if (s.tos != c.tos) tb_fail($sformatf("%s: SYN with traffic class 0x%02x, expected 0x%02x", c.name, s.tos, c.tos));
      if (c.ipv6 && s.flow != c.flow) tb_fail($sformatf("%s: SYN with flow label 0x%0h, expected 0x%0h", c.name, s.flow, c.flow));
    end

    // options against the offers (RFC 9293 section 3.7.1, RFC 7323 sections 2.2 and 3.2, RFC 2018 section 2)
    if (s.wnd != 0) tb_fail($sformatf("%s: SYN or SYN-ACK with window %0d, 0 expected before any buffer", c.name, s.wnd));
    if (opt.mss < 0) tb_fail($sformatf("%s: SYN without an MSS option", c.name));
    if (o.passive && opt.mss != int'(o.listen_mss < o.peer_mss_used() ? o.listen_mss : o.peer_mss_used()))
      tb_fail($sformatf("%s: SYN-ACK MSS %0d, the listener's is %0d and the SYN's %0d", c.name, opt.mss, o.listen_mss,
                        o.peer_mss_used()));
    if (!o.passive && opt.mss != int'(o.cmd_mss))
      tb_fail($sformatf("%s: SYN MSS %0d, the command's is %0d", c.name, opt.mss, o.cmd_mss));
    if (!o.passive && s.seq != o.cmd_iss)
      tb_fail($sformatf("%s: SYN with ISS %0d, the command's is %0d", c.name, s.seq, o.cmd_iss));
    if (!o.passive && !synack) syn_layout(o, f);
    if (o.passive) begin
      if ((opt.wscale >= 0) != (o.peer_wscale >= 0))
        tb_fail($sformatf("%s: SYN-ACK window scale option %0s, the peer's SYN %0s one", c.name,
                          opt.wscale >= 0 ? "present" : "absent", o.peer_wscale >= 0 ? "had" : "had no"));
      if (opt.sack_ok != (o.want_sack && o.peer_sack))
        tb_fail($sformatf("%s: SYN-ACK SACK-permitted %0d (listener %0d, peer %0d)", c.name, opt.sack_ok, o.want_sack, o.peer_sack));
      if (opt.ts != (o.want_ts && o.peer_ts))
        tb_fail($sformatf("%s: SYN-ACK timestamps %0d (listener %0d, peer %0d)", c.name, opt.ts, o.want_ts, o.peer_ts));
      if (opt.ts && opt.tsecr != o.peer_syn_tsval)
        tb_fail($sformatf("%s: SYN-ACK TSecr %0d, the peer's SYN had TSval %0d", c.name, opt.tsecr, o.peer_syn_tsval));
    end else begin
      if (opt.sack_ok != o.want_sack) tb_fail($sformatf("%s: SYN SACK-permitted %0d, asked %0d", c.name, opt.sack_ok, o.want_sack));
      if (opt.ts != o.want_ts) tb_fail($sformatf("%s: SYN timestamps %0d, asked %0d", c.name, opt.ts, o.want_ts));
      if (o.simultaneous && o.peer_syn_sent && synack) begin
        if (opt.ts && opt.tsecr != o.peer_syn_tsval)
          tb_fail($sformatf("%s: SYN-ACK TSecr %0d, the peer's SYN had TSval %0d", c.name, opt.tsecr, o.peer_syn_tsval));
      end
    end
    if (opt.wscale >= 0 && opt.wscale != o.want_wscale)
      tb_fail($sformatf("%s: window scale option %0d, the command asked %0d", c.name, opt.wscale, o.want_wscale));
    if (!o.passive && opt.wscale < 0) tb_fail($sformatf("%s: SYN without a window scale option", c.name));
    // TSval is 0 only in the last unit before the clock wraps
    if (opt.ts && opt.tsval == 0 && env.peer.spec_tsval(f.first_ns) != 0 &&
        env.peer.spec_tsval(f.first_ns - env.peer.tsval_lag_ns) != 0)
      tb_fail($sformatf("%s: SYN TSval 0", c.name));
    if (opt.ts) env.peer.check_block_tsval(c.name, f, opt.tsval);

    // copies of one SYN: same sequence number and options (a simultaneous open's SYN-ACK keeps the SYN's ISS)
    if (o.have_syn) begin
      if (s.seq != o.blk_iss) tb_fail($sformatf("%s: SYN sent again with ISS %0d, first was %0d", c.name, s.seq, o.blk_iss));
      if (opt.mss != int'(o.blk_mss) || opt.wscale != o.blk_wscale || opt.sack_ok != o.blk_sack || opt.ts != o.blk_ts)
        tb_fail($sformatf("%s: SYN sent again with other options: %s", c.name, opt.describe()));
    end else begin
      o.have_syn = 1;
      o.blk_iss = s.seq;
      o.blk_mss = opt.mss;
      o.blk_wscale = opt.wscale;
      o.blk_sack = opt.sack_ok;
      o.blk_ts = opt.ts;
      o.blk_ecn = synack ? ecn_bits == 8'h40 : ecn_bits == 8'hC0;
      o.blk_ttl = s.ttl;
      o.blk_tos = s.tos;
      o.blk_flow = s.flow;
      o.blk_syn_wnd = s.wnd;
    end
    if (opt.ts) o.blk_syn_tsval = opt.tsval;
  endfunction

  // Checks a frame of a tracked connection at the MAC; 1 when nothing else is to be checked
  function bit observe(bmj_frame f, bmj_seg s, bmj_conn c);
    bmj_open o = rec(c);
    if (o == null) return 0;
    if (s.flags & TCP_SYN) begin
      if (s.flags & TCP_RST) tb_fail($sformatf("%s: SYN and RST together", c.name));
      if (o.converted && o.passive) begin
        // a repeated SYN-ACK after the peer's ACK was lost; its ISS and options are checked as a copy
        check_syn(o, f, s);
        return 1;
      end
      check_syn(o, f, s);
      return 1;
    end
    // the answer to a SYN-ACK with a wrong ACK: a RST at that ACK (RFC 9293 section 3.10.7.3). The peer sends the
    // right SYN-ACK behind the wrong one and converts at once, so the RST arrives after the conversion.
    if (o.bad_ack != 0 && s.flags == TCP_RST && s.seq == o.blk_iss + 1 + o.bad_ack && s.payload_len() == 0) begin
      o.rsts++;
      return 1;
    end
    // a pure ACK before the host has the connection: the one answering the SYN-ACK, which can leave before the
    // ESTABLISHED report reaches the host, or one answering a segment in a passive SYN_RCVD. The ACK of a FIN on
    // the peer's last handshake ACK is due at once and can also beat the report, and it is checked as any later ACK.
    if (o.converted && !c.live && !c.closing && !c.aborting && s.flags == TCP_ACK && s.payload_len() == 0 &&
        !(o.fin_on_ack && s.ack == o.peer_iss + 2)) begin
      if (s.seq != o.blk_iss + 1 || s.ack != o.peer_iss + 1)
        tb_fail($sformatf("%s: ACK before the open with sequence %0d and ACK %0d, expected %0d and %0d", c.name, s.seq,
                          s.ack, o.blk_iss + 1, o.peer_iss + 1));
      o.acks_before_open++;
      env.peer.total_pure_acks++;
      return 1;
    end
    if (!o.converted) begin
      if ((s.flags & TCP_RST) && c.aborting) return 1;
      tb_fail($sformatf("%s: segment other than SYN before the handshake: %s", c.name, s.describe()));
    end
    // ECT(0) on new data and Not-ECT on everything else, which the template check below then covers
    if (o.ecn && s.payload_len() > 0 && seq_to_off(c.b_nxt_max, c.blk_isn, s.seq) >= c.b_nxt_max) begin
      if (s.tos != (c.tos | 8'h02))
        tb_fail($sformatf("%s: new data on an ECN connection with ECN codepoint %0d, ECT(0) expected", c.name, s.tos[1:0]));
      f.seg.tos = c.tos;
    end
    return 0;
  endfunction

  // The block's frame reaches the peer; 1 when the handshake took it
  function bit receive(bmj_frame f);
    bmj_conn c = f.conn;
    bmj_open o = rec(c);
    bmj_seg s = f.seg;
    if (o == null || s == null) return 0;
    if (s.flags & TCP_RST) return !o.converted;
    if (!(s.flags & TCP_SYN)) return !o.converted;
    if (o.ignore_syns > 0) begin
      o.ignore_syns--;
      return 1;
    end
    if (s.flags & TCP_ACK) begin
      // SYN-ACK: the peer's SYN is acknowledged, so its side is established
      if (!o.converted) convert(o);
      if (o.simultaneous) begin
        // RFC 9293 section 3.5, figure 8: our SYN-ACK crosses theirs
        return 1;
      end
      if (o.fin_on_ack) send_fin_ack(o);
      else if (!o.hold_ack) env.peer.send_ack(c);
      return 1;
    end
    // SYN from the block
    if (o.answer_rst) begin
      send_rst(o, 1);
      return 1;
    end
    if (o.simultaneous) begin
      if (!o.peer_syn_sent) send_syn(o);
      // With hold_ack the peer keeps its SYN-ACK back, so the block stays in SYN_RCVD
      if (o.hold_ack) return 1;
      env.link_in.push(syn_frame(o, TCP_SYN | TCP_ACK | ((o.peer_ecn && o.blk_ecn) ? 8'h40 : 8'h00), o.blk_iss + 1,
                                 o.blk_ts ? o.blk_syn_tsval : 0));
      o.syns_answered++;
      return 1;
    end
    if (o.bad_ack != 0 && o.syns_answered == 0)
      env.link_in.push(syn_frame(o, TCP_SYN | TCP_ACK, o.blk_iss + 1 + o.bad_ack, o.blk_ts ? o.blk_syn_tsval : 0));
    send_synack(o);
    if (!o.converted) convert(o);
    return 1;
  endfunction

  // A peer frame the block accepted; 1 when the peer's bookkeeping must not see it
  function bit delivered(bmj_frame f);
    bmj_conn c = f.conn;
    bmj_open o = rec(c);
    bmj_seg s = f.seg;
    if (o == null || s == null) return 0;
    if (s.flags & TCP_SYN) begin
      if (s.flags & TCP_ACK) o.synack_delivered_cycle = f.last_cycle;
      return 1;
    end
    if (!o.converted) return 1;
    if (s.flags & TCP_RST) return 1;
    if (o.passive && !o.ack_delivered && (s.flags & TCP_ACK)) begin
      o.ack_delivered = 1;
      o.ack_delivered_cycle = f.last_cycle;
      accept_fifo[o.accept_qp].push_back(c);
    end
    if (s.flags & TCP_FIN) o.peer_fin_cycle = f.last_cycle;
    return 0;
  endfunction
endclass

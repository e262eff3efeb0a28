// Frame builder and reference classifier for the receive parser tests
//
// The builder writes frames field by field from the protocol definitions
// (Ethernet II with an optional 802.1Q tag, IPv4 per RFC 791, IPv6 per RFC 8200,
// TCP per RFC 9293 with options from RFC 9293, RFC 7323 and RFC 2018) and
// computes both checksums per RFC 1071. The reference classifier walks the bytes
// one at a time, as software would, and applies the classification order of the
// interface specification.
package rx_frame_pkg;
  import bmj_pkg::*;

  typedef byte unsigned bytes_t[$];

  typedef enum int {
    OUT_SEG,
    OUT_EXC,
    OUT_DROP_ERR
  } outcome_e;

  typedef struct {
    outcome_e outcome;
    exc_reason_e reason;
    rx_seg_t seg;
    bit csum_ok;
  } ref_out_t;

  // Local addresses used by every test
  localparam mac_addr_t LOCAL_MAC = 48'h02_11_22_33_44_55;
  localparam logic [31:0] LOCAL_IPV4 = 32'hC0A8_0A01;
  localparam ip_addr_t LOCAL_IPV6 = 128'h2001_0db8_0000_0000_0000_0000_0000_0001;

  function automatic void put8(ref bytes_t b, input int value);
    b.push_back(8'(value));
  endfunction

  function automatic void put16(ref bytes_t b, input int value);
    b.push_back(8'(value >> 8));
    b.push_back(8'(value));
  endfunction

  function automatic void put32(ref bytes_t b, input logic [31:0] value);
    for (int i = 3; i >= 0; i--) b.push_back(value[8*i+:8]);
  endfunction

  function automatic void put_mac(ref bytes_t b, input logic [47:0] value);
    for (int i = 5; i >= 0; i--) b.push_back(value[8*i+:8]);
  endfunction

  function automatic void put128(ref bytes_t b, input logic [127:0] value);
    for (int i = 15; i >= 0; i--) b.push_back(value[8*i+:8]);
  endfunction

  // Sum of big-endian 16-bit words, an odd tail padded with zero
  function automatic longint unsigned word_sum(const ref bytes_t b, input int from, input int to);
    longint unsigned sum = 0;
    for (int i = from; i < to; i += 2) begin
      sum += (longint'(b[i]) << 8) | ((i + 1 < to) ? longint'(b[i+1]) : 0);
    end
    return sum;
  endfunction

  function automatic logic [15:0] fold(input longint unsigned sum);
    while (sum >> 16 != 0) sum = (sum & 16'hFFFF) + (sum >> 16);
    return 16'(sum);
  endfunction

  // Option helpers
  function automatic bytes_t opt_mss(input int mss);
    bytes_t b;
    put8(b, 2);
    put8(b, 4);
    put16(b, mss);
    return b;
  endfunction

  function automatic bytes_t opt_ws(input int shift);
    bytes_t b;
    put8(b, 3);
    put8(b, 3);
    put8(b, shift);
    return b;
  endfunction

  function automatic bytes_t opt_sack_ok();
    bytes_t b;
    put8(b, 4);
    put8(b, 2);
    return b;
  endfunction

  function automatic bytes_t opt_ts(input logic [31:0] tsval, input logic [31:0] tsecr);
    bytes_t b;
    put8(b, 8);
    put8(b, 10);
    put32(b, tsval);
    put32(b, tsecr);
    return b;
  endfunction

  function automatic bytes_t opt_sack(input logic [31:0] edges[], input int blocks);
    bytes_t b;
    put8(b, 5);
    put8(b, 2 + 8 * blocks);
    for (int i = 0; i < 2 * blocks; i++) put32(b, edges[i]);
    return b;
  endfunction

  function automatic bytes_t opt_nops(input int count);
    bytes_t b;
    repeat (count) put8(b, 1);
    return b;
  endfunction

  function automatic bytes_t opt_unknown(input int kind, input int len);
    bytes_t b;
    put8(b, kind);
    put8(b, len);
    for (int i = 2; i < len; i++) put8(b, $urandom_range(0, 255));
    return b;
  endfunction

  class rx_frame;
    // Ethernet
    logic [47:0] dst_mac = LOCAL_MAC;
    logic [47:0] src_mac = 48'h00_1b_21_aa_bb_cc;
    bit vlan = 0;
    logic [15:0] tci = 16'h0064;
    logic [15:0] ethertype = 16'h0800;
    bit second_tag = 0;

    // IP
    bit v6 = 0;
    logic [7:0] proto = 8'd6;
    logic [7:0] ttl = 8'd64;
    logic [7:0] tos = 8'h00;
    logic [19:0] flow = 20'h12345;
    logic [31:0] src4 = 32'h0A00_0002;
    logic [31:0] dst4 = LOCAL_IPV4;
    logic [127:0] src6 = 128'hfd00_0000_0000_0000_0000_0000_0000_0002;
    logic [127:0] dst6 = LOCAL_IPV6;
    logic [15:0] ip_id = 16'h1234;
    bit df = 1;
    bit mf = 0;
    logic [12:0] frag_off = '0;
    bytes_t ip_opts;
    int version = -1;
    int ihl_override = -1;
    int ip_len_delta = 0;
    bit bad_ip_csum = 0;

    // TCP
    logic [15:0] sport = 16'd40000;
    logic [15:0] dport = 16'd4420;
    logic [31:0] seq = 32'h1000_0000;
    logic [31:0] ack = 32'h2000_0000;
    logic [7:0] flags = 8'h10;
    logic [15:0] wnd = 16'hFFFF;
    logic [15:0] urg = 16'h0000;
    bytes_t tcp_opts;
    int doff_override = -1;
    bit bad_tcp_csum = 0;

    // Body and framing
    bytes_t payload;
    int trailer = 0;
    int cut_to = -1;

    function bytes_t build();
      bytes_t frame;
      bytes_t ip;
      bytes_t l4;
      int ihl;
      longint unsigned sum;
      logic [15:0] csum;

      // Transport
      if (proto == 8'd6) begin
        int doff = 5 + (tcp_opts.size() + 3) / 4;
        while (tcp_opts.size() % 4 != 0) tcp_opts.push_back(8'd0);
        if (doff_override >= 0) doff = doff_override;
        put16(l4, sport);
        put16(l4, dport);
        put32(l4, seq);
        put32(l4, ack);
        put8(l4, doff << 4);
        put8(l4, flags);
        put16(l4, wnd);
        put16(l4, 0);
        put16(l4, urg);
        foreach (tcp_opts[i]) l4.push_back(tcp_opts[i]);
        foreach (payload[i]) l4.push_back(payload[i]);

        // Pseudo-header: addresses, zero, protocol, TCP length
        sum = 0;
        if (v6) begin
          bytes_t addr;
          put128(addr, src6);
          put128(addr, dst6);
          sum += word_sum(addr, 0, 32);
        end else begin
          bytes_t addr;
          put32(addr, src4);
          put32(addr, dst4);
          sum += word_sum(addr, 0, 8);
        end
        sum += 6 + l4.size();
        sum += word_sum(l4, 0, l4.size());
        csum = ~fold(sum);
        if (bad_tcp_csum) csum ^= 16'h0100;
        l4[16] = csum[15:8];
        l4[17] = csum[7:0];
      end else begin
        foreach (payload[i]) l4.push_back(payload[i]);
      end

      // Network
      if (v6) begin
        put8(ip, ((version < 0 ? 6 : version) << 4) | (tos >> 4));
        put8(ip, ((tos & 15) << 4) | (flow >> 16));
        put16(ip, flow & 16'hFFFF);
        put16(ip, l4.size() + ip_len_delta);
        put8(ip, proto);
        put8(ip, ttl);
        put128(ip, src6);
        put128(ip, dst6);
      end else begin
        while (ip_opts.size() % 4 != 0) ip_opts.push_back(8'd0);
        ihl = 5 + ip_opts.size() / 4;
        if (ihl_override >= 0) ihl = ihl_override;
        put8(ip, ((version < 0 ? 4 : version) << 4) | ihl);
        put8(ip, tos);
        put16(ip, 20 + ip_opts.size() + l4.size() + ip_len_delta);
        put16(ip, ip_id);
        put16(ip, (df << 14) | (mf << 13) | frag_off);
        put8(ip, ttl);
        put8(ip, proto);
        put16(ip, 0);
        put32(ip, src4);
        put32(ip, dst4);
        foreach (ip_opts[i]) ip.push_back(ip_opts[i]);
        csum = ~fold(word_sum(ip, 0, ip.size()));
        if (bad_ip_csum) csum ^= 16'h0001;
        ip[10] = csum[15:8];
        ip[11] = csum[7:0];
      end

      // Link
      put_mac(frame, dst_mac);
      put_mac(frame, src_mac);
      if (vlan) begin
        put16(frame, 16'h8100);
        put16(frame, tci);
        if (second_tag) begin
          put16(frame, 16'h8100);
          put16(frame, 16'h0005);
        end
      end
      put16(frame, ethertype);
      if (ethertype == 16'h0800 || ethertype == 16'h86DD) begin
        foreach (ip[i]) frame.push_back(ip[i]);
        foreach (l4[i]) frame.push_back(l4[i]);
      end else begin
        foreach (payload[i]) frame.push_back(payload[i]);
      end
      while (frame.size() < 60) frame.push_back(8'd0);
      repeat (trailer) frame.push_back(8'($urandom_range(0, 255)));
      if (cut_to >= 0) begin
        while (frame.size() > cut_to) void'(frame.pop_back());
      end
      return frame;
    endfunction
  endclass

  function automatic int be16_at(const ref bytes_t f, input int i);
    return (i + 1 < f.size()) ? ((int'(f[i]) << 8) | int'(f[i+1])) : 0;
  endfunction

  function automatic logic [31:0] be32_at(const ref bytes_t f, input int i);
    return {8'(f[i]), 8'(f[i+1]), 8'(f[i+2]), 8'(f[i+3])};
  endfunction

  function automatic int at(const ref bytes_t f, input int i);
    return (i < f.size()) ? int'(f[i]) : 0;
  endfunction

  function automatic bit is_v6_ext(input int next_header);
    return next_header inside {0, 43, 44, 50, 51, 60, 135, 139, 140, 253, 254};
  endfunction

  // Reference classification, one byte at a time
  function automatic ref_out_t classify(const ref bytes_t f, input bit mac_err);
    ref_out_t r;
    int n = f.size();
    int l2;
    int etype;
    bit vlan;
    bit runt = 0;
    bit bad_eth, is_arp, is_v4, is_v6, mac_local;
    bit bad_ip = 0, ip_local = 0, fragment = 0, v6_ext = 0, icmp = 0;
    bit ip_csum_ok = 1;
    int ver, ihl, iphl = 0, ip_end = 0, ip_payload = 0, proto = 0;
    bit tcp_case;
    int ts, doff, optlen, p;
    bit malformed = 0, bad_tcp = 0, too_long = 0;
    logic [47:0] dst, src;
    longint unsigned sum;

    r.outcome = OUT_EXC;
    r.reason = EXC_NONE;
    r.seg = '0;
    r.csum_ok = 0;

    // Ethernet
    if (n < 14) runt = 1;
    vlan = (be16_at(f, 12) == 16'h8100);
    l2   = vlan ? 18 : 14;
    if (n < l2) runt = 1;
    etype = vlan ? be16_at(f, 16) : be16_at(f, 12);
    for (int i = 0; i < 6; i++) begin
      dst[47-8*i-:8] = 8'(at(f, i));
      src[47-8*i-:8] = 8'(at(f, 6 + i));
    end
    bad_eth = src[40] || (vlan && (etype == 16'h8100 || etype == 16'h88A8));
    is_arp = (etype == 16'h0806);
    is_v4 = (etype == 16'h0800);
    is_v6 = (etype == 16'h86DD);
    mac_local = (dst == LOCAL_MAC);
    if (is_arp && n < l2 + 28) runt = 1;

    // IP
    if (is_v4) begin
      ver  = at(f, l2) >> 4;
      ihl  = at(f, l2) & 15;
      iphl = ihl * 4;
      if (n < l2 + ((ihl < 5) ? 20 : iphl)) runt = 1;
      ip_end = l2 + be16_at(f, l2 + 2);
      ip_payload = be16_at(f, l2 + 2) - iphl;
      bad_ip = (ver != 4) || (ihl < 5) || (be16_at(f, l2 + 2) < iphl) || (ip_end > n);
      if (!runt && !bad_ip) ip_csum_ok = (fold(word_sum(f, l2, l2 + iphl)) == 16'hFFFF);
      proto = at(f, l2 + 9);
      fragment = ((at(f, l2 + 6) & 8'h20) != 0) || ((be16_at(f, l2 + 6) & 16'h1FFF) != 0);
      ip_local = (be32_at(f, l2 + 16) == LOCAL_IPV4);
      icmp = (proto == 1);
    end else if (is_v6) begin
      logic [127:0] d6;
      ver  = at(f, l2) >> 4;
      iphl = 40;
      if (n < l2 + 40) runt = 1;
      ip_payload = be16_at(f, l2 + 4);
      ip_end = l2 + 40 + ip_payload;
      bad_ip = (ver != 6) || (ip_end > n);
      proto = at(f, l2 + 6);
      v6_ext = is_v6_ext(proto);
      for (int i = 0; i < 16; i++) d6[127-8*i-:8] = 8'(at(f, l2 + 24 + i));
      ip_local = (d6 == LOCAL_IPV6);
      icmp = (proto == 58);
    end

    // TCP fixed header
    tcp_case = (is_v4 || is_v6) && !bad_ip && (proto == 6) && !fragment && !v6_ext;
    ts = l2 + iphl;
    doff = at(f, ts + 12) >> 4;
    if (tcp_case && n < ts + ((doff < 5) ? 20 : doff * 4)) runt = 1;
    bad_tcp  = (doff < 5) || (doff * 4 > ip_payload);
    too_long = (ts + doff * 4 > 128);

    if (mac_err || n > 1522 || runt) begin
      r.outcome = OUT_DROP_ERR;
      return r;
    end

    // Options, walked in order
    optlen = (doff > 5) ? doff * 4 - 20 : 0;
    p = 0;
    if (tcp_case && !too_long) begin
      bit seen_mss = 0, seen_ws = 0, seen_ts = 0, seen_sack = 0;
      while (p < optlen) begin
        int kind = at(f, ts + 20 + p);
        int len;
        if (kind == 0) break;
        if (kind == 1) begin
          p++;
          continue;
        end
        if (p + 1 >= optlen) begin
          malformed = 1;
          break;
        end
        len = at(f, ts + 20 + p + 1);
        if (len < 2 || p + len > optlen) begin
          malformed = 1;
          break;
        end
        case (kind)
          2:
          if (len == 4) begin
            r.seg.opts.mss_present = 1;
            if (!seen_mss) r.seg.opts.mss = 16'(be16_at(f, ts + 22 + p));
            seen_mss = 1;
          end
          3:
          if (len == 3) begin
            int shift = at(f, ts + 22 + p);
            r.seg.opts.ws_present = 1;
            if (!seen_ws) r.seg.opts.ws = (shift > 14) ? 4'd14 : 4'(shift);
            seen_ws = 1;
          end
          4: if (len == 2) r.seg.opts.sack_ok = 1;
          8:
          if (len == 10) begin
            r.seg.opts.ts_present = 1;
            if (!seen_ts) begin
              r.seg.opts.tsval = be32_at(f, ts + 22 + p);
              r.seg.opts.tsecr = be32_at(f, ts + 26 + p);
            end
            seen_ts = 1;
          end
          5:
          if (len == 10 || len == 18 || len == 26 || len == 34) begin
            if (!seen_sack) begin
              r.seg.opts.sack_count = 3'((len - 2) / 8);
              for (int b = 0; b < (len - 2) / 8; b++) begin
                r.seg.opts.sack[b].left  = be32_at(f, ts + 22 + p + 8 * b);
                r.seg.opts.sack[b].right = be32_at(f, ts + 26 + p + 8 * b);
              end
            end
            seen_sack = 1;
          end
          default: ;
        endcase
        p += len;
      end
    end

    // Classification order of the specification
    if (bad_eth) r.reason = EXC_BAD_ETH;
    else if (is_arp) r.reason = EXC_ARP;
    else if (!mac_local) r.reason = EXC_NOT_LOCAL;
    else if (!is_v4 && !is_v6) r.reason = EXC_OTHER_ETHERTYPE;
    else if (bad_ip) r.reason = EXC_BAD_IP;
    else if (is_v4 && !ip_csum_ok) r.reason = EXC_BAD_IP_CSUM;
    else if (!ip_local) r.reason = EXC_NOT_LOCAL;
    else if (fragment) r.reason = EXC_IP_FRAGMENT;
    else if (v6_ext) r.reason = EXC_IPV6_EXT;
    else if (icmp) r.reason = EXC_ICMP;
    else if (proto != 6) r.reason = EXC_NON_TCP;
    else if (too_long) r.reason = EXC_BAD_IP;
    else if (bad_tcp || malformed) r.reason = EXC_BAD_TCP;
    else r.outcome = OUT_SEG;
    if (r.outcome != OUT_SEG) return r;

    // Segment fields, seen from the block
    r.seg.tuple.v6 = is_v6;
    if (is_v6) begin
      for (int i = 0; i < 16; i++) begin
        r.seg.tuple.remote_ip[127-8*i-:8] = 8'(at(f, l2 + 8 + i));
        r.seg.tuple.local_ip[127-8*i-:8]  = 8'(at(f, l2 + 24 + i));
      end
      r.seg.ip_ttl = 8'(at(f, l2 + 7));
      r.seg.ip_ecn = 2'(at(f, l2 + 1) >> 4);
    end else begin
      r.seg.tuple.remote_ip = {96'd0, be32_at(f, l2 + 12)};
      r.seg.tuple.local_ip = {96'd0, be32_at(f, l2 + 16)};
      r.seg.ip_ttl = 8'(at(f, l2 + 8));
      r.seg.ip_ecn = 2'(at(f, l2 + 1));
    end
    r.seg.tuple.remote_port = 16'(be16_at(f, ts));
    r.seg.tuple.local_port = 16'(be16_at(f, ts + 2));
    r.seg.remote_mac = src;
    r.seg.vlan_present = vlan;
    r.seg.vlan_tci = vlan ? 16'(be16_at(f, 14)) : 16'd0;
    r.seg.seq = be32_at(f, ts + 4);
    r.seg.ack = be32_at(f, ts + 8);
    r.seg.flags = 8'(at(f, ts + 13));
    r.seg.wnd = 16'(be16_at(f, ts + 14));
    r.seg.payload_off = 11'(ts + doff * 4);
    r.seg.payload_len = 16'(ip_payload - doff * 4);

    // TCP checksum with the pseudo-header
    sum = 0;
    if (is_v6) begin
      sum += word_sum(f, l2 + 8, l2 + 40);
    end else begin
      sum += word_sum(f, l2 + 12, l2 + 20);
    end
    sum += 6 + ip_payload;
    sum += word_sum(f, ts, ip_end);
    r.csum_ok = (fold(sum) == 16'hFFFF);
    return r;
  endfunction

endpackage

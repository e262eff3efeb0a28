// TCP segment in an Ethernet frame: build and parse

localparam byte unsigned TCP_FIN = 8'h01;
localparam byte unsigned TCP_SYN = 8'h02;
localparam byte unsigned TCP_RST = 8'h04;
localparam byte unsigned TCP_PSH = 8'h08;
localparam byte unsigned TCP_ACK = 8'h10;

class bmj_seg;
  bit ipv6;
  byte unsigned dst_mac[6];
  byte unsigned src_mac[6];
  byte unsigned src_ip[16];
  byte unsigned dst_ip[16];
  byte unsigned ttl = 64;
  byte unsigned tos;
  int unsigned flow;
  shortint unsigned ip_id;
  shortint unsigned sport;
  shortint unsigned dport;
  int unsigned seq;
  int unsigned ack;
  byte unsigned flags = TCP_ACK;
  shortint unsigned wnd;
  bit has_ts;
  int unsigned tsval;
  int unsigned tsecr;
  int nsack;
  int unsigned sack_left[4];
  int unsigned sack_right[4];
  bit has_syn_option;
  bytes_t payload;

  // parse results
  string err;
  bit tcp_csum_ok;
  int frame_len;
  int hdr_len;

  function int payload_len();
    return payload.size();
  endfunction

  function int opt_len();
    int n = 0;
    if (has_ts) n += 12;
    if (nsack > 0) n += 4 + 8 * nsack;
    return n;
  endfunction

  function bytes_t build(bit pad = 1);
    bytes_t f;
    int ip_start, tcp_start, tcp_len, ip_len;
    int unsigned sum;
    shortint unsigned c;
    for (int i = 0; i < 6; i++) f.push_back(dst_mac[i]);
    for (int i = 0; i < 6; i++) f.push_back(src_mac[i]);
    f.push_back(ipv6 ? 8'h86 : 8'h08);
    f.push_back(ipv6 ? 8'hDD : 8'h00);
    ip_start = f.size();
    tcp_len = 20 + opt_len() + payload.size();
    if (!ipv6) begin
      ip_len = 20 + tcp_len;
      f.push_back(8'h45);
      f.push_back(tos);
      f.push_back(ip_len[15:8]);
      f.push_back(ip_len[7:0]);
      f.push_back(ip_id[15:8]);
      f.push_back(ip_id[7:0]);
      f.push_back(8'h40);
      f.push_back(8'h00);
      f.push_back(ttl);
      f.push_back(8'd6);
      f.push_back(0);
      f.push_back(0);
      for (int i = 0; i < 4; i++) f.push_back(src_ip[i]);
      for (int i = 0; i < 4; i++) f.push_back(dst_ip[i]);
      c = csum_fold(csum_add(0, f, ip_start, ip_start + 20));
      f[ip_start+10] = c[15:8];
      f[ip_start+11] = c[7:0];
    end else begin
      f.push_back({4'h6, tos[7:4]});
      f.push_back({tos[3:0], flow[19:16]});
      f.push_back(flow[15:8]);
      f.push_back(flow[7:0]);
      f.push_back(tcp_len[15:8]);
      f.push_back(tcp_len[7:0]);
      f.push_back(8'd6);
      f.push_back(ttl);
      for (int i = 0; i < 16; i++) f.push_back(src_ip[i]);
      for (int i = 0; i < 16; i++) f.push_back(dst_ip[i]);
    end
    tcp_start = f.size();
    f.push_back(sport[15:8]);
    f.push_back(sport[7:0]);
    f.push_back(dport[15:8]);
    f.push_back(dport[7:0]);
    for (int i = 3; i >= 0; i--) f.push_back(seq[8*i+:8]);
    for (int i = 3; i >= 0; i--) f.push_back(ack[8*i+:8]);
    f.push_back(8'((5 + opt_len() / 4) << 4));
    f.push_back(flags);
    f.push_back(wnd[15:8]);
    f.push_back(wnd[7:0]);
    f.push_back(0);
    f.push_back(0);
    f.push_back(0);
    f.push_back(0);
    if (has_ts) begin
      f.push_back(1);
      f.push_back(1);
      f.push_back(8);
      f.push_back(10);
      for (int i = 3; i >= 0; i--) f.push_back(tsval[8*i+:8]);
      for (int i = 3; i >= 0; i--) f.push_back(tsecr[8*i+:8]);
    end
    if (nsack > 0) begin
      f.push_back(1);
      f.push_back(1);
      f.push_back(5);
      f.push_back(8'(2 + 8 * nsack));
      for (int k = 0; k < nsack; k++) begin
        for (int i = 3; i >= 0; i--) f.push_back(sack_left[k][8*i+:8]);
        for (int i = 3; i >= 0; i--) f.push_back(sack_right[k][8*i+:8]);
      end
    end
    foreach (payload[i]) f.push_back(payload[i]);
    sum = pseudo_sum(tcp_len);
    c = csum_fold(csum_add(sum, f, tcp_start, f.size()));
    f[tcp_start+16] = c[15:8];
    f[tcp_start+17] = c[7:0];
    if (pad) while (f.size() < 60) f.push_back(0);
    frame_len = f.size();
    return f;
  endfunction

  function int unsigned pseudo_sum(int tcp_len);
    int unsigned sum = 0;
    int n = ipv6 ? 16 : 4;
    for (int i = 0; i < n; i += 2) begin
      sum += {src_ip[i], src_ip[i+1]};
      sum += {dst_ip[i], dst_ip[i+1]};
    end
    sum += 6;
    sum += tcp_len;
    return sum;
  endfunction

  // Returns 1 when the frame is a well-formed TCP segment; err says why not
  function bit parse(const ref bytes_t f);
    int p, ip_len, tcp_len, doff, opt_end, end_ip;
    shortint unsigned ethertype;
    frame_len = f.size();
    err = "";
    if (f.size() < 54) begin
      err = $sformatf("frame of %0d bytes is too short for TCP", f.size());
      return 0;
    end
    for (int i = 0; i < 6; i++) begin
      dst_mac[i] = f[i];
      src_mac[i] = f[6+i];
    end
    ethertype = {f[12], f[13]};
    p = 14;
    if (ethertype == 16'h0800) begin
      ipv6 = 0;
      if (f[p] != 8'h45) begin
        err = $sformatf("IPv4 version/IHL byte 0x%02x", f[p]);
        return 0;
      end
      tos = f[p+1];
      ip_len = {f[p+2], f[p+3]};
      ip_id = {f[p+4], f[p+5]};
      if ((f[p+6] & 8'h3F) != 0 || f[p+7] != 0) begin
        err = "IPv4 fragment";
        return 0;
      end
      ttl = f[p+8];
      if (f[p+9] != 6) begin
        err = $sformatf("IP protocol %0d", f[p+9]);
        return 0;
      end
      if (csum_fold(csum_add(0, f, p, p + 20)) != 0) begin
        err = "bad IPv4 header checksum";
        return 0;
      end
      for (int i = 0; i < 4; i++) begin
        src_ip[i] = f[p+12+i];
        dst_ip[i] = f[p+16+i];
      end
      for (int i = 4; i < 16; i++) begin
        src_ip[i] = 0;
        dst_ip[i] = 0;
      end
      tcp_len = ip_len - 20;
      end_ip = p + ip_len;
      p += 20;
    end else if (ethertype == 16'h86DD) begin
      ipv6 = 1;
      if (f.size() < 74) begin
        err = "IPv6 frame too short";
        return 0;
      end
      if (f[p][7:4] != 6) begin
        err = "IPv6 version";
        return 0;
      end
      tos = {f[p][3:0], f[p+1][7:4]};
      flow = {f[p+1][3:0], f[p+2], f[p+3]};
      tcp_len = {f[p+4], f[p+5]};
      if (f[p+6] != 6) begin
        err = $sformatf("IPv6 next header %0d", f[p+6]);
        return 0;
      end
      ttl = f[p+7];
      for (int i = 0; i < 16; i++) begin
        src_ip[i] = f[p+8+i];
        dst_ip[i] = f[p+24+i];
      end
      end_ip = p + 40 + tcp_len;
      p += 40;
    end else begin
      err = $sformatf("ethertype 0x%04x", ethertype);
      return 0;
    end
    if (end_ip > f.size() || tcp_len < 20) begin
      err = $sformatf("IP length %0d does not fit a frame of %0d bytes", end_ip - 14, f.size());
      return 0;
    end
    if (end_ip != f.size() && !(f.size() == 60 && end_ip < 60)) begin
      err = $sformatf("frame of %0d bytes carries %0d bytes of IP", f.size(), end_ip - 14);
      return 0;
    end
    for (int i = end_ip; i < f.size(); i++)
      if (f[i] != 0) begin
        err = "non-zero padding";
        return 0;
      end
    tcp_csum_ok = csum_fold(csum_add(pseudo_sum(tcp_len), f, p, end_ip)) == 0;
    sport = {f[p], f[p+1]};
    dport = {f[p+2], f[p+3]};
    seq = {f[p+4], f[p+5], f[p+6], f[p+7]};
    ack = {f[p+8], f[p+9], f[p+10], f[p+11]};
    doff = f[p+12][7:4] * 4;
    flags = f[p+13];
    wnd = {f[p+14], f[p+15]};
    if (doff < 20 || doff > tcp_len) begin
      err = $sformatf("TCP data offset %0d", doff);
      return 0;
    end
    hdr_len = p + doff;
    has_ts = 0;
    nsack = 0;
    has_syn_option = 0;
    opt_end = p + doff;
    p += 20;
    while (p < opt_end) begin
      byte unsigned kind, len;
      kind = f[p];
      if (kind == 0) break;
      if (kind == 1) begin
        p++;
        continue;
      end
      if (p + 1 >= opt_end) begin
        err = "truncated TCP option";
        return 0;
      end
      len = f[p+1];
      if (len < 2 || p + len > opt_end) begin
        err = $sformatf("TCP option %0d with length %0d", kind, len);
        return 0;
      end
      case (kind)
        8: begin
          if (len != 10) begin
            err = "timestamp option length";
            return 0;
          end
          has_ts = 1;
          tsval = {f[p+2], f[p+3], f[p+4], f[p+5]};
          tsecr = {f[p+6], f[p+7], f[p+8], f[p+9]};
        end
        5: begin
          if ((len - 2) % 8 != 0 || len > 34) begin
            err = "SACK option length";
            return 0;
          end
          nsack = (len - 2) / 8;
          for (int k = 0; k < nsack; k++) begin
            sack_left[k] = {f[p+2+8*k], f[p+3+8*k], f[p+4+8*k], f[p+5+8*k]};
            sack_right[k] = {f[p+6+8*k], f[p+7+8*k], f[p+8+8*k], f[p+9+8*k]};
          end
        end
        2, 3, 4: has_syn_option = 1;
        default: ;
      endcase
      p += len;
    end
    payload.delete();
    for (int i = opt_end; i < end_ip; i++) payload.push_back(f[i]);
    return 1;
  endfunction

  function string describe();
    return $sformatf("%0d>%0d seq=%0d ack=%0d flags=0x%02x wnd=%0d len=%0d%s%s", sport, dport, seq, ack,
                     flags, wnd, payload.size(), has_ts ? $sformatf(" ts=%0d/%0d", tsval, tsecr) : "",
                     nsack > 0 ? $sformatf(" sack=%0d", nsack) : "");
  endfunction
endclass

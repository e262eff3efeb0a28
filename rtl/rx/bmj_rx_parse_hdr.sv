// Header stages of the receive parser: Ethernet, IP and the fixed TCP header
//
// The captured header is realigned twice, first to the IP header and then to
// the TCP header, so that every field is read at a fixed offset. Each stage
// takes one cycle, and the two checksum trees over the IPv4 header and the
// pseudo-header addresses start from the IP-aligned copy.
module bmj_rx_parse_hdr
  import bmj_pkg::*;
  import bmj_rx_parse_pkg::*;
#(
    localparam int IP_SUM_W = 16 + $clog2(IP_CSUM_BYTES / 2) + 1,
    localparam int PSEUDO_SUM_W = 16 + $clog2(PSEUDO_BYTES / 2) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_valid,
    input frame_info_t i_frame,
    input logic [HDR_CAPTURE_BYTES*8-1:0] i_hdr,
    output logic [TCP_HDR_BYTES*8-1:0] o_tcp_hdr,
    output logic o_valid,
    output tcp_stage_t o_stage,
    output logic [IP_SUM_W-1:0] o_ip_sum,
    output logic [PSEUDO_SUM_W-1:0] o_pseudo_sum
);

  // Room for the largest TCP offset (60) plus a full TCP header
  localparam int IP_PAD_BYTES = 60 + TCP_HDR_BYTES;

  function automatic logic [7:0] hdr_byte(input int index);
    return i_hdr[8*index+:8];
  endfunction

  // Ethernet stage
  eth_stage_t eth_nxt;
  eth_stage_t eth_r;
  logic eth_valid_r;
  mac_addr_t dst_mac;
  logic [15:0] outer_type;
  logic [15:0] eth_type;
  logic [6:0] eth_l2_len;

  always_comb begin
    for (int b = 0; b < 6; b++) begin
      dst_mac[47-8*b-:8] = hdr_byte(b);
      eth_nxt.l2.src_mac[47-8*b-:8] = hdr_byte(6 + b);
    end
    outer_type = {hdr_byte(12), hdr_byte(13)};
    eth_nxt.l2.frame = i_frame;
    eth_nxt.l2.vlan = (outer_type == ETYPE_VLAN);
    eth_nxt.l2.tci = eth_nxt.l2.vlan ? {hdr_byte(14), hdr_byte(15)} : 16'd0;
    eth_type = eth_nxt.l2.vlan ? {hdr_byte(16), hdr_byte(17)} : outer_type;
    eth_l2_len = eth_nxt.l2.vlan ? 7'(ETH_BYTES + VLAN_BYTES) : 7'(ETH_BYTES);

    // A group source address or a second tag is not a valid Ethernet header
    eth_nxt.l2.bad_eth = eth_nxt.l2.src_mac[40] ||
        (eth_nxt.l2.vlan && (eth_type == ETYPE_VLAN || eth_type == ETYPE_QINQ));
    eth_nxt.l2.mac_local = (dst_mac == i_cfg.local_mac);
    eth_nxt.l2.is_arp = (eth_type == ETYPE_ARP);
    eth_nxt.l2.is_ipv4 = (eth_type == ETYPE_IPV4);
    eth_nxt.l2.is_ipv6 = (eth_type == ETYPE_IPV6);
    eth_nxt.l2.runt = (i_frame.len < FRAME_LEN_W'(ETH_BYTES)) ||
        (i_frame.len < FRAME_LEN_W'(eth_l2_len)) ||
        (eth_nxt.l2.is_arp && (i_frame.len < FRAME_LEN_W'(eth_l2_len) + FRAME_LEN_W'(28)));

    if (eth_nxt.l2.vlan) begin
      eth_nxt.ip = {32'd0, i_hdr[8*(ETH_BYTES+VLAN_BYTES)+:8*(IP_BYTES-VLAN_BYTES)]};
    end else begin
      eth_nxt.ip = i_hdr[8*ETH_BYTES+:8*IP_BYTES];
    end
  end

  always_ff @(posedge i_clk) begin
    eth_r <= eth_nxt;
  end

  // IP stage
  ip_stage_t ip_nxt;
  ip_stage_t ip_r;
  logic ip_valid_r;
  logic [IP_PAD_BYTES*8-1:0] ip_pad;
  logic [6:0] l2_len;
  logic [3:0] ihl;
  logic [6:0] v4_hdr_len;
  logic [15:0] total_len;
  logic [15:0] v6_payload_len;
  logic [7:0] proto;
  logic [FRAME_LEN_W-1:0] v4_claim;
  logic [FRAME_LEN_W-1:0] v4_end;
  logic [FRAME_LEN_W-1:0] v6_end;
  logic v4_bad;
  logic v6_bad;
  logic v4_runt;
  logic v6_runt;
  logic [3:0] tcp_word_off;

  function automatic logic [7:0] ip_byte(input int index);
    return eth_r.ip[8*index+:8];
  endfunction

  // IPv6 extension headers (RFC 8200 section 4 and the IANA list)
  function automatic logic is_v6_ext(input logic [7:0] next_header);
    case (next_header)
      8'd0, 8'd43, 8'd44, 8'd50, 8'd51, 8'd60, 8'd135, 8'd139, 8'd140, 8'd253, 8'd254: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    ip_pad = {{(IP_PAD_BYTES - IP_BYTES) * 8{1'b0}}, eth_r.ip};
    l2_len = eth_r.l2.vlan ? 7'(ETH_BYTES + VLAN_BYTES) : 7'(ETH_BYTES);
    ihl = ip_byte(0) [3:0];
    v4_hdr_len = {1'b0, ihl, 2'b00};
    total_len = {ip_byte(2), ip_byte(3)};
    v6_payload_len = {ip_byte(4), ip_byte(5)};
    proto = eth_r.l2.is_ipv4 ? ip_byte(9) : ip_byte(6);

    // Length checks against what the frame delivered
    v4_claim = FRAME_LEN_W'(l2_len) + ((ihl < 4'd5) ? FRAME_LEN_W'(20) : FRAME_LEN_W'(v4_hdr_len));
    v4_end = FRAME_LEN_W'(l2_len) + total_len;
    v6_end = FRAME_LEN_W'(l2_len) + FRAME_LEN_W'(40) + v6_payload_len;
    v4_runt = (eth_r.l2.frame.len < v4_claim);
    v6_runt = (eth_r.l2.frame.len < FRAME_LEN_W'(l2_len) + FRAME_LEN_W'(40));
    v4_bad = (ip_byte(0) [7:4] != 4'd4) || (ihl < 4'd5) || (total_len < 16'(v4_hdr_len)) ||
        (v4_end > eth_r.l2.frame.len) || (v4_end < total_len);
    v6_bad = (ip_byte(0) [7:4] != 4'd6) || (v6_end > eth_r.l2.frame.len) ||
        (v6_end < v6_payload_len);

    ip_nxt.l2 = eth_r.l2;
    ip_nxt.l2.runt = eth_r.l2.runt || (eth_r.l2.is_ipv4 && v4_runt) ||
        (eth_r.l2.is_ipv6 && v6_runt);
    ip_nxt.l3.bad_ip = (eth_r.l2.is_ipv4 && v4_bad) || (eth_r.l2.is_ipv6 && v6_bad);
    ip_nxt.l3.fragment = eth_r.l2.is_ipv4 &&
        (ip_byte(6) [5] || ({ip_byte(6) [4:0], ip_byte(7)} != '0));
    ip_nxt.l3.v6_ext = eth_r.l2.is_ipv6 && is_v6_ext(proto);
    ip_nxt.l3.icmp = eth_r.l2.is_ipv4 ? (proto == PROTO_ICMP) : (proto == PROTO_ICMPV6);
    ip_nxt.l3.tcp = (proto == PROTO_TCP);

    if (eth_r.l2.is_ipv4) begin
      ip_nxt.l3.ttl = ip_byte(8);
      ip_nxt.l3.ecn = ip_byte(1) [1:0];
      ip_nxt.l3.hdr_len = v4_hdr_len;
      ip_nxt.l3.payload_len = total_len - 16'(v4_hdr_len);
      tcp_word_off = ihl;
    end else begin
      ip_nxt.l3.ttl = ip_byte(7);
      ip_nxt.l3.ecn = ip_byte(1) [5:4];
      ip_nxt.l3.hdr_len = 7'd40;
      ip_nxt.l3.payload_len = v6_payload_len;
      tcp_word_off = 4'd10;
    end

    // Addresses are stored in network byte order, first byte in the top bits
    ip_nxt.l3.src_ip = '0;
    ip_nxt.l3.dst_ip = '0;
    for (int b = 0; b < 16; b++) begin
      if (eth_r.l2.is_ipv4) begin
        if (b < 4) begin
          ip_nxt.l3.src_ip[8*b+:8] = ip_byte(15 - b);
          ip_nxt.l3.dst_ip[8*b+:8] = ip_byte(19 - b);
        end
      end else begin
        ip_nxt.l3.src_ip[8*b+:8] = ip_byte(23 - b);
        ip_nxt.l3.dst_ip[8*b+:8] = ip_byte(39 - b);
      end
    end
    ip_nxt.l3.ip_local = eth_r.l2.is_ipv4 ? (ip_nxt.l3.dst_ip[31:0] == i_cfg.local_ipv4) :
        (ip_nxt.l3.dst_ip == i_cfg.local_ipv6);

    // TCP header realignment, 4-byte steps from 20 to 60
    ip_nxt.tcp = '0;
    for (int w = 5; w < 16; w++) begin
      if (int'(tcp_word_off) == w) begin
        ip_nxt.tcp = ip_pad[32*w+:8*TCP_HDR_BYTES];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ip_r <= ip_nxt;
  end

  // IPv4 header and pseudo-header address sums
  logic [IP_CSUM_BYTES-1:0] ip_csum_keep;
  logic [PSEUDO_BYTES*8-1:0] pseudo_addr;
  logic ip_sum_valid;
  logic pseudo_sum_valid;

  always_comb begin
    for (int b = 0; b < IP_CSUM_BYTES; b++) begin
      ip_csum_keep[b] = (b < int'(v4_hdr_len));
    end
    if (eth_r.l2.is_ipv4) begin
      pseudo_addr = {{(PSEUDO_BYTES - 8) * 8{1'b0}}, eth_r.ip[8*12+:64]};
    end else begin
      pseudo_addr = eth_r.ip[8*8+:8*PSEUDO_BYTES];
    end
  end

  bmj_csum_tree #(
      .DATA_W(IP_CSUM_BYTES * 8)
  ) u_ip_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(eth_valid_r),
      .i_data (eth_r.ip[0+:IP_CSUM_BYTES*8]),
      .i_keep (ip_csum_keep),
      .o_valid(ip_sum_valid),
      .o_sum  (o_ip_sum)
  );

  bmj_csum_tree #(
      .DATA_W(PSEUDO_BYTES * 8)
  ) u_pseudo_sum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(eth_valid_r),
      .i_data (pseudo_addr),
      .i_keep ('1),
      .o_valid(pseudo_sum_valid),
      .o_sum  (o_pseudo_sum)
  );

  // TCP stage
  tcp_stage_t tcp_nxt;
  tcp_stage_t tcp_r;
  logic tcp_valid_r;
  logic [7:0] l2_len_tcp;
  logic [3:0] doff;
  logic [6:0] doff_bytes;
  logic [7:0] hdr_end;
  logic tcp_case;
  logic [FRAME_LEN_W-1:0] tcp_claim;

  function automatic logic [7:0] tcp_byte(input int index);
    return ip_r.tcp[8*index+:8];
  endfunction

  assign o_tcp_hdr = ip_r.tcp;

  always_comb begin
    l2_len_tcp = ip_r.l2.vlan ? 8'(ETH_BYTES + VLAN_BYTES) : 8'(ETH_BYTES);
    doff = tcp_byte(12) [7:4];
    doff_bytes = {1'b0, doff, 2'b00};
    hdr_end = l2_len_tcp + 8'(ip_r.l3.hdr_len) + 8'(doff_bytes);
    tcp_case = (ip_r.l2.is_ipv4 || ip_r.l2.is_ipv6) && !ip_r.l3.bad_ip && ip_r.l3.tcp &&
        !ip_r.l3.fragment && !ip_r.l3.v6_ext;
    tcp_claim = FRAME_LEN_W'(l2_len_tcp) + FRAME_LEN_W'(ip_r.l3.hdr_len) +
        ((doff < 4'd5) ? FRAME_LEN_W'(20) : FRAME_LEN_W'(doff_bytes));

    tcp_nxt.l2 = ip_r.l2;
    tcp_nxt.l2.runt = ip_r.l2.runt || (tcp_case && (ip_r.l2.frame.len < tcp_claim));
    tcp_nxt.l3 = ip_r.l3;
    tcp_nxt.l4.src_port = {tcp_byte(0), tcp_byte(1)};
    tcp_nxt.l4.dst_port = {tcp_byte(2), tcp_byte(3)};
    tcp_nxt.l4.seq = {tcp_byte(4), tcp_byte(5), tcp_byte(6), tcp_byte(7)};
    tcp_nxt.l4.ack = {tcp_byte(8), tcp_byte(9), tcp_byte(10), tcp_byte(11)};
    tcp_nxt.l4.flags = tcp_byte(13);
    tcp_nxt.l4.wnd = {tcp_byte(14), tcp_byte(15)};
    tcp_nxt.l4.bad_tcp = (doff < 4'd5) || (16'(doff_bytes) > ip_r.l3.payload_len);
    tcp_nxt.l4.too_long = (hdr_end > 8'(HDR_CAPTURE_BYTES));
    tcp_nxt.l4.payload_off = 11'(hdr_end);
    tcp_nxt.l4.payload_len = ip_r.l3.payload_len - 16'(doff_bytes);
  end

  always_ff @(posedge i_clk) begin
    tcp_r <= tcp_nxt;
  end

  // Stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eth_valid_r <= 1'b0;
      ip_valid_r  <= 1'b0;
      tcp_valid_r <= 1'b0;
    end else begin
      eth_valid_r <= i_valid;
      ip_valid_r  <= eth_valid_r;
      tcp_valid_r <= ip_valid_r;
    end
  end

  assign o_valid = tcp_valid_r;
  assign o_stage = tcp_r;

  // Checks
`ifndef SYNTHESIS
  a_sums_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ip_sum_valid == tcp_valid_r);
  a_pseudo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pseudo_sum_valid == tcp_valid_r);
`endif

endmodule

// Header builder for transmitted TCP segments
//
// Builds the Ethernet, optional VLAN, IPv4 or IPv6 and TCP headers of one
// segment from per-segment fields in four stages, one request per cycle. The
// IPv4 header checksum is filled in. The TCP checksum field is left zero and
// the ones'-complement sum of the pseudo-header and TCP header is returned so
// the caller can add the payload sum and complement it. Beside it we return
// the lowest left edge of the SACK blocks and the checksum change that turns
// the SACK option into NOP options, for a departure that finds a block at or
// below its new ACK number.
module bmj_tx_build_hdr
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int TAG_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input mac_addr_t i_local_mac,
    input logic i_valid,
    input hdr_req_t i_req,
    input logic [TAG_W-1:0] i_tag,
    output logic o_valid,
    output logic [HDR_BYTES*8-1:0] o_hdr,
    output logic [HDR_LEN_W-1:0] o_hdr_len,
    output logic [HDR_LEN_W-1:0] o_tcp_off,
    output logic [15:0] o_tcp_sum,
    output seq_t o_sack_low,
    output logic [15:0] o_sack_strip,
    output logic [TAG_W-1:0] o_tag
);

  localparam int L2_BYTES = 18;
  localparam int L3_BYTES = 40;
  localparam int L4_BYTES = 60;
  localparam int OPT_BYTES = 40;
  localparam int TCP_WORDS = L4_BYTES / 2;
  localparam int PSEUDO_WORDS = 20;
  localparam int SUM_WORDS = TCP_WORDS + PSEUDO_WORDS;
  localparam int GROUP = 4;
  localparam int GROUPS = (SUM_WORDS + GROUP - 1) / GROUP;
  localparam int IP4_WORDS = 10;
  localparam int PART_W = 18;
  localparam int TOTAL_W = 24;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETHERTYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETHERTYPE_VLAN = 16'h8100;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] OPT_NOP = 8'd1;
  localparam logic [7:0] OPT_SACK = 8'd5;
  localparam logic [7:0] OPT_TS = 8'd8;
  localparam logic [7:0] OPT_TS_LEN = 8'd10;
  localparam logic [15:0] NOP_PAIR = {OPT_NOP, OPT_NOP};

  function automatic logic [15:0] word_at(input logic [L4_BYTES*8-1:0] bytes, input int index);
    return {bytes[16*index+:8], bytes[16*index+8+:8]};
  endfunction

  // Complemented in 16 bits, before any widening
  function automatic logic [15:0] word_not(input logic [15:0] word);
    return ~word;
  endfunction

  function automatic logic [15:0] fold24(input logic [TOTAL_W-1:0] sum);
    logic [16:0] once;
    once = {1'b0, sum[15:0]} + {9'd0, sum[TOTAL_W-1:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

  // S1: field layout
  logic s1_valid_r;
  logic [TAG_W-1:0] s1_tag_r;
  logic [L2_BYTES*8-1:0] s1_l2_r;
  logic [L3_BYTES*8-1:0] s1_l3_r;
  logic [L4_BYTES*8-1:0] s1_l4_r;
  logic [PSEUDO_WORDS-1:0][15:0] s1_pseudo_r;
  logic s1_vlan_r;
  logic s1_v6_r;
  logic [HDR_LEN_W-1:0] s1_l4_len_r;

  logic [L2_BYTES*8-1:0] l2_nxt;
  logic [L3_BYTES*8-1:0] l3_nxt;
  logic [L4_BYTES*8-1:0] l4_nxt;
  logic [OPT_BYTES*8-1:0] opt_nxt;
  logic [PSEUDO_WORDS-1:0][15:0] pseudo_nxt;
  int opt_len;
  logic [2:0] sack_blocks;
  logic [15:0] tcp_len;
  logic [15:0] ip_total;

  always_comb begin
    // Options: timestamps first, then SACK, each behind two NOPs
    opt_nxt = '0;
    opt_len = 0;
    sack_blocks = i_req.sack_count;
    if (i_req.ts_present && sack_blocks > 3'd3) begin
      sack_blocks = 3'd3;
    end
    if (sack_blocks > 3'(SACK_BLOCKS)) begin
      sack_blocks = 3'(SACK_BLOCKS);
    end
    if (i_req.ts_present) begin
      opt_nxt[0+:8]  = OPT_NOP;
      opt_nxt[8+:8]  = OPT_NOP;
      opt_nxt[16+:8] = OPT_TS;
      opt_nxt[24+:8] = OPT_TS_LEN;
      for (int b = 0; b < 4; b++) begin
        opt_nxt[8*(4+b)+:8] = i_req.tsval[8*(3-b)+:8];
        opt_nxt[8*(8+b)+:8] = i_req.tsecr[8*(3-b)+:8];
      end
      opt_len = 12;
    end
    // SACK behind the timestamps or first, at one of two fixed offsets
    if (sack_blocks != '0) begin
      for (int at = 0; at <= 12; at += 12) begin
        if ((at == 12) == i_req.ts_present) begin
          opt_nxt[8*at+:8] = OPT_NOP;
          opt_nxt[8*(at+1)+:8] = OPT_NOP;
          opt_nxt[8*(at+2)+:8] = OPT_SACK;
          opt_nxt[8*(at+3)+:8] = 8'd2 + 8'd8 * 8'(sack_blocks);
          for (int k = 0; k < SACK_BLOCKS; k++) begin
            if (k < int'(sack_blocks) && at + 12 + 8 * k <= OPT_BYTES) begin
              for (int b = 0; b < 4; b++) begin
                opt_nxt[8*(at+4+8*k+b)+:8] = i_req.sack[k].left[8*(3-b)+:8];
                opt_nxt[8*(at+8+8*k+b)+:8] = i_req.sack[k].right[8*(3-b)+:8];
              end
            end
          end
        end
      end
      opt_len = opt_len + 4 + 8 * int'(sack_blocks);
    end
    if (i_req.flags.syn) begin
      opt_nxt = '0;
      opt_nxt[0+:SYN_OPT_BYTES*8] = syn_opt_bytes(i_req.syn, i_req.ts_present, i_req.tsval,
                                                  i_req.tsecr);
      opt_len = syn_opt_len(i_req.syn.sack_ok, i_req.syn.ws_present, i_req.ts_present);
    end

    // TCP header with the checksum field zero
    l4_nxt = '0;
    l4_nxt[0+:8] = i_req.local_port[15:8];
    l4_nxt[8+:8] = i_req.local_port[7:0];
    l4_nxt[16+:8] = i_req.remote_port[15:8];
    l4_nxt[24+:8] = i_req.remote_port[7:0];
    for (int b = 0; b < 4; b++) begin
      l4_nxt[8*(4+b)+:8] = i_req.seq[8*(3-b)+:8];
      l4_nxt[8*(8+b)+:8] = i_req.ack[8*(3-b)+:8];
    end
    l4_nxt[8*12+:8] = {4'(5 + opt_len / 4), 4'd0};
    l4_nxt[8*13+:8] = i_req.flags;
    l4_nxt[8*14+:8] = i_req.wnd[15:8];
    l4_nxt[8*15+:8] = i_req.wnd[7:0];
    l4_nxt[8*20+:OPT_BYTES*8] = opt_nxt;

    tcp_len = 16'(20 + opt_len) + i_req.payload_len;
    ip_total = tcp_len + 16'd20;

    // Network header, IPv4 checksum added after the sums
    l3_nxt = '0;
    pseudo_nxt = '0;
    if (i_req.v6) begin
      l3_nxt[0+:8]  = {4'd6, i_req.tclass[7:4]};
      l3_nxt[8+:8]  = {i_req.tclass[3:0], i_req.flow_label[19:16]};
      l3_nxt[16+:8] = i_req.flow_label[15:8];
      l3_nxt[24+:8] = i_req.flow_label[7:0];
      l3_nxt[32+:8] = tcp_len[15:8];
      l3_nxt[40+:8] = tcp_len[7:0];
      l3_nxt[48+:8] = PROTO_TCP;
      l3_nxt[56+:8] = i_req.ttl;
      for (int b = 0; b < 16; b++) begin
        l3_nxt[8*(8+b)+:8]  = i_req.local_ip[8*(15-b)+:8];
        l3_nxt[8*(24+b)+:8] = i_req.remote_ip[8*(15-b)+:8];
      end
      for (int w = 0; w < 8; w++) begin
        pseudo_nxt[w]   = i_req.local_ip[16*(7-w)+:16];
        pseudo_nxt[8+w] = i_req.remote_ip[16*(7-w)+:16];
      end
    end else begin
      l3_nxt[0+:8]  = 8'h45;
      l3_nxt[8+:8]  = i_req.tclass;
      l3_nxt[16+:8] = ip_total[15:8];
      l3_nxt[24+:8] = ip_total[7:0];
      l3_nxt[32+:8] = i_req.ip_id[15:8];
      l3_nxt[40+:8] = i_req.ip_id[7:0];
      l3_nxt[48+:8] = 8'h40;
      l3_nxt[64+:8] = i_req.ttl;
      l3_nxt[72+:8] = PROTO_TCP;
      for (int b = 0; b < 4; b++) begin
        l3_nxt[8*(12+b)+:8] = i_req.local_ip[8*(3-b)+:8];
        l3_nxt[8*(16+b)+:8] = i_req.remote_ip[8*(3-b)+:8];
      end
      pseudo_nxt[0] = i_req.local_ip[31:16];
      pseudo_nxt[1] = i_req.local_ip[15:0];
      pseudo_nxt[2] = i_req.remote_ip[31:16];
      pseudo_nxt[3] = i_req.remote_ip[15:0];
    end
    pseudo_nxt[16] = tcp_len;
    pseudo_nxt[17] = {8'd0, PROTO_TCP};

    // Ethernet and VLAN
    l2_nxt = '0;
    for (int b = 0; b < 6; b++) begin
      l2_nxt[8*b+:8] = i_req.remote_mac[8*(5-b)+:8];
      l2_nxt[8*(6+b)+:8] = i_local_mac[8*(5-b)+:8];
    end
    if (i_req.vlan_present) begin
      l2_nxt[8*12+:8] = ETHERTYPE_VLAN[15:8];
      l2_nxt[8*13+:8] = ETHERTYPE_VLAN[7:0];
      l2_nxt[8*14+:8] = i_req.vlan_tci[15:8];
      l2_nxt[8*15+:8] = i_req.vlan_tci[7:0];
      l2_nxt[8*16+:8] = i_req.v6 ? ETHERTYPE_IPV6[15:8] : ETHERTYPE_IPV4[15:8];
      l2_nxt[8*17+:8] = i_req.v6 ? ETHERTYPE_IPV6[7:0] : ETHERTYPE_IPV4[7:0];
    end else begin
      l2_nxt[8*12+:8] = i_req.v6 ? ETHERTYPE_IPV6[15:8] : ETHERTYPE_IPV4[15:8];
      l2_nxt[8*13+:8] = i_req.v6 ? ETHERTYPE_IPV6[7:0] : ETHERTYPE_IPV4[7:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  // SACK blocks as laid out, none on a SYN
  seq_range_t [SACK_BLOCKS-1:0] s1_sack_r;
  logic [2:0] s1_sack_n_r;

  always_ff @(posedge i_clk) begin
    s1_sack_r   <= i_req.sack;
    s1_sack_n_r <= i_req.flags.syn ? 3'd0 : sack_blocks;
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r <= i_tag;
    s1_l2_r <= l2_nxt;
    s1_l3_r <= l3_nxt;
    s1_l4_r <= l4_nxt;
    s1_pseudo_r <= pseudo_nxt;
    s1_vlan_r <= i_req.vlan_present;
    s1_v6_r <= i_req.v6;
    s1_l4_len_r <= HDR_LEN_W'(20 + opt_len);
  end

  // S2: partial sums in groups of four words
  logic s2_valid_r;
  logic [TAG_W-1:0] s2_tag_r;
  logic [L2_BYTES*8-1:0] s2_l2_r;
  logic [L3_BYTES*8-1:0] s2_l3_r;
  logic [L4_BYTES*8-1:0] s2_l4_r;
  logic s2_vlan_r;
  logic s2_v6_r;
  logic [HDR_LEN_W-1:0] s2_l4_len_r;
  logic [GROUPS-1:0][PART_W-1:0] s2_part_r;
  logic [PART_W+1:0] s2_ip_part_r[3];
  logic [SUM_WORDS-1:0][15:0] sum_words;
  logic [GROUPS-1:0][PART_W-1:0] part_nxt;
  logic [PART_W+1:0] ip_part_nxt[3];

  always_comb begin
    for (int w = 0; w < TCP_WORDS; w++) begin
      sum_words[w] = word_at(s1_l4_r, w);
    end
    for (int w = 0; w < PSEUDO_WORDS; w++) begin
      sum_words[TCP_WORDS+w] = s1_pseudo_r[w];
    end
    for (int g = 0; g < GROUPS; g++) begin
      part_nxt[g] = '0;
      for (int w = 0; w < GROUP; w++) begin
        if (g * GROUP + w < SUM_WORDS) begin
          part_nxt[g] = part_nxt[g] + PART_W'(sum_words[g*GROUP+w]);
        end
      end
    end
    for (int g = 0; g < 3; g++) begin
      ip_part_nxt[g] = '0;
      for (int w = 0; w < 4; w++) begin
        if (g * 4 + w < IP4_WORDS) begin
          ip_part_nxt[g] = ip_part_nxt[g] +
              (PART_W + 2)'({s1_l3_r[16*(g*4+w)+:8], s1_l3_r[16*(g*4+w)+8+:8]});
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_tag_r <= s1_tag_r;
    s2_l2_r <= s1_l2_r;
    s2_l3_r <= s1_l3_r;
    s2_l4_r <= s1_l4_r;
    s2_vlan_r <= s1_vlan_r;
    s2_v6_r <= s1_v6_r;
    s2_l4_len_r <= s1_l4_len_r;
    s2_part_r <= part_nxt;
    s2_ip_part_r <= ip_part_nxt;
  end

  // S2 of the SACK option: a sum of the complemented words per block, and the
  // lower left edge of each pair
  logic [SACK_BLOCKS-1:0][17:0] s2_block_sum_r;
  seq_t [1:0] s2_low_r;
  logic [2:0] s2_sack_n_r;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      s2_block_sum_r[k] <= '0;
      if (k < int'(s1_sack_n_r)) begin
        s2_block_sum_r[k] <= 18'(word_not(s1_sack_r[k].left[31:16])) +
            18'(word_not(s1_sack_r[k].left[15:0])) + 18'(word_not(s1_sack_r[k].right[31:16])) +
            18'(word_not(s1_sack_r[k].right[15:0]));
      end
    end
    for (int p = 0; p < 2; p++) begin
      s2_low_r[p] <= s1_sack_r[2*p].left;
      if (2 * p + 1 < int'(s1_sack_n_r) && seq_lt(s1_sack_r[2*p+1].left, s1_sack_r[2*p].left)) begin
        s2_low_r[p] <= s1_sack_r[2*p+1].left;
      end
    end
    s2_sack_n_r <= s1_sack_n_r;
  end

  // S3: totals
  logic s3_valid_r;
  logic [TAG_W-1:0] s3_tag_r;
  logic [L2_BYTES*8-1:0] s3_l2_r;
  logic [L3_BYTES*8-1:0] s3_l3_r;
  logic [L4_BYTES*8-1:0] s3_l4_r;
  logic s3_vlan_r;
  logic s3_v6_r;
  logic [HDR_LEN_W-1:0] s3_l4_len_r;
  logic [TOTAL_W-1:0] s3_tcp_total_r;
  logic [TOTAL_W-1:0] s3_ip_total_r;
  logic [TOTAL_W-1:0] tcp_total_nxt;

  always_comb begin
    tcp_total_nxt = '0;
    for (int g = 0; g < GROUPS; g++) begin
      tcp_total_nxt = tcp_total_nxt + TOTAL_W'(s2_part_r[g]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_tag_r <= s2_tag_r;
    s3_l2_r <= s2_l2_r;
    s3_l3_r <= s2_l3_r;
    s3_l4_r <= s2_l4_r;
    s3_vlan_r <= s2_vlan_r;
    s3_v6_r <= s2_v6_r;
    s3_l4_len_r <= s2_l4_len_r;
    s3_tcp_total_r <= tcp_total_nxt;
    s3_ip_total_r <= TOTAL_W'(s2_ip_part_r[0]) + TOTAL_W'(s2_ip_part_r[1]) +
        TOTAL_W'(s2_ip_part_r[2]);
  end

  // S3 of the SACK option: the checksum change of writing it as NOPs, which
  // is the sum of its 2 + 4 n words as NOPs and of its words complemented,
  // and the lowest left edge of the blocks
  logic [TOTAL_W-1:0] s3_sack_strip_r;
  seq_t s3_sack_low_r;
  logic [15:0] sack_head;
  logic [15:0] sack_nops;
  logic [15:0] sack_fixed;

  assign sack_head  = {OPT_SACK, 8'd2 + 8'd8 * 8'(s2_sack_n_r)};
  assign sack_nops  = NOP_PAIR * (16'd2 + 16'd4 * 16'(s2_sack_n_r));
  assign sack_fixed = csum_add(csum_add(word_not(NOP_PAIR), word_not(sack_head)), sack_nops);

  always_ff @(posedge i_clk) begin
    s3_sack_strip_r <= TOTAL_W'(s2_block_sum_r[0]) + TOTAL_W'(s2_block_sum_r[1]) +
        TOTAL_W'(s2_block_sum_r[2]) + TOTAL_W'(s2_block_sum_r[3]) + TOTAL_W'(sack_fixed);
    s3_sack_low_r <= s2_low_r[0];
    if (s2_sack_n_r > 3'd2 && seq_lt(s2_low_r[1], s2_low_r[0])) begin
      s3_sack_low_r <= s2_low_r[1];
    end
  end

  // S4: fold, insert the IPv4 checksum and place the headers
  localparam int LAYOUTS = 4;

  logic [L3_BYTES*8-1:0] l3_final;
  logic [LAYOUTS-1:0][HDR_BYTES*8-1:0] layout_hdr;
  logic [HDR_BYTES*8-1:0] hdr_nxt;
  logic [HDR_LEN_W-1:0] l4_off;
  logic [15:0] ip_csum;

  assign ip_csum = ~fold24(s3_ip_total_r);

  always_comb begin
    l3_final = s3_l3_r;
    if (!s3_v6_r) begin
      l3_final[80+:8] = ip_csum[15:8];
      l3_final[88+:8] = ip_csum[7:0];
    end
  end

  // The VLAN tag and the IP version give four fixed layouts. Each is wired
  // at constant offsets and one is picked, which keeps the placement a 4:1
  // mux per header bit instead of a shifter.
  for (genvar layout = 0; layout < LAYOUTS; layout++) begin : g_layout
    localparam bit VLAN = layout >= 2;
    localparam bit V6 = (layout & 1) != 0;
    localparam int L3_OFF = VLAN ? 18 : 14;
    localparam int L3_LEN = V6 ? 40 : 20;
    localparam int L4_OFF = L3_OFF + L3_LEN;

    always_comb begin
      layout_hdr[layout] = '0;
      layout_hdr[layout][0+:L2_BYTES*8] = s3_l2_r;
      layout_hdr[layout][8*L3_OFF+:8*L3_LEN] = l3_final[0+:8*L3_LEN];
      layout_hdr[layout][8*L4_OFF+:8*L4_BYTES] = s3_l4_r;
    end
  end

  assign hdr_nxt = layout_hdr[{s3_vlan_r, s3_v6_r}];
  assign l4_off  = HDR_LEN_W'((s3_vlan_r ? 18 : 14) + (s3_v6_r ? 40 : 20));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_tag <= s3_tag_r;
    o_hdr <= hdr_nxt;
    o_tcp_off <= l4_off;
    o_hdr_len <= l4_off + s3_l4_len_r;
    o_tcp_sum <= fold24(s3_tcp_total_r);
    o_sack_low <= s3_sack_low_r;
    o_sack_strip <= fold24(s3_sack_strip_r);
  end

endmodule

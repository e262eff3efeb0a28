// Stage records of the receive parser
package bmj_rx_parse_pkg;
  import bmj_pkg::*;

  localparam int HDR_CAPTURE_BYTES = 128;
  localparam int ETH_BYTES = 14;
  localparam int VLAN_BYTES = 4;
  localparam int IP_BYTES = HDR_CAPTURE_BYTES - ETH_BYTES;
  localparam int TCP_HDR_BYTES = 60;
  localparam int OPT_BYTES = 40;
  localparam int PSEUDO_BYTES = 32;
  localparam int IP_CSUM_BYTES = 64;
  localparam int FRAME_LEN_W = 16;
  localparam int STREAM_SUM_W = 32;

  // The TCP header never starts before Ethernet plus a minimal IPv4 header
  localparam int MIN_TCP_START = ETH_BYTES + 20;

  localparam logic [15:0] ETYPE_IPV4 = 16'h0800;
  localparam logic [15:0] ETYPE_IPV6 = 16'h86DD;
  localparam logic [15:0] ETYPE_ARP = 16'h0806;
  localparam logic [15:0] ETYPE_VLAN = 16'h8100;
  localparam logic [15:0] ETYPE_QINQ = 16'h88A8;

  localparam logic [7:0] PROTO_ICMP = 8'd1;
  localparam logic [7:0] PROTO_TCP = 8'd6;
  localparam logic [7:0] PROTO_ICMPV6 = 8'd58;

  // Per-frame facts known at the last beat
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    stamp_t stamp;
    logic [FRAME_LEN_W-1:0] len;
    logic mac_err;
    logic oversize;
  } frame_info_t;

  // Layer-2 facts and classification flags carried to the decision
  typedef struct packed {
    frame_info_t frame;
    mac_addr_t src_mac;
    logic vlan;
    logic [15:0] tci;
    logic mac_local;
    logic bad_eth;
    logic is_arp;
    logic is_ipv4;
    logic is_ipv6;
    logic runt;
  } l2_info_t;

  // Ethernet stage output: the header realigned to the IP header
  typedef struct packed {
    l2_info_t l2;
    logic [IP_BYTES*8-1:0] ip;
  } eth_stage_t;

  typedef struct packed {
    logic bad_ip;
    logic ip_local;
    logic fragment;
    logic v6_ext;
    logic icmp;
    logic tcp;
    logic [7:0] ttl;
    logic [1:0] ecn;
    ip_addr_t src_ip;
    ip_addr_t dst_ip;
    logic [6:0] hdr_len;
    logic [15:0] payload_len;
  } l3_info_t;

  // IP stage output: the header realigned to the TCP header
  typedef struct packed {
    l2_info_t l2;
    l3_info_t l3;
    logic [TCP_HDR_BYTES*8-1:0] tcp;
  } ip_stage_t;

  typedef struct packed {
    logic bad_tcp;
    logic too_long;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    seq_t seq;
    seq_t ack;
    tcp_flags_t flags;
    logic [15:0] wnd;
    logic [15:0] payload_len;
    logic [10:0] payload_off;
  } l4_info_t;

  // TCP stage output
  typedef struct packed {
    l2_info_t l2;
    l3_info_t l3;
    l4_info_t l4;
  } tcp_stage_t;

endpackage

// Types shared by the bmj_tx_build submodules
package bmj_tx_build_pkg;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  localparam int RING_IDX_W = 3;
  localparam int N_SEG_SLOT = 16;
  // A store slot holds the longest frame, 78 header bytes (VLAN, IPv6, TCP)
  // and the 9,000-byte MSS that CONNECT allows. It is 288 beats of 256 bits,
  // so the slot base is a sum of two shifts.
  localparam int SEG_SLOT_BYTES = 9216;
  localparam int FRAME_LEN_W = 14;
  localparam int HDR_BYTES = 128;
  localparam int HDR_LEN_W = 8;
  localparam int SEG_SLOT_W = $clog2(N_SEG_SLOT);
  localparam int RING_W = RING_IDX_W;
  localparam int PIECE_DEPTH = 4;

  // ACK state table: one entry per connection with a frame waiting. Up to
  // 16 commands queued, 16 store slots, 8 lane entries and the lane's input
  // register can wait, so 41 connections at most.
  localparam int ACKS_DEPTH = 48;
  localparam int ACKS_W = $clog2(ACKS_DEPTH);
  localparam int ACKS_COUNT_W = 6;

  // ACK fields that a departing frame takes
  typedef struct packed {
    logic [ACK_VER_W-1:0] version;
    seq_t ack;
    logic [15:0] wnd;
    logic [31:0] tsecr;
    logic ece;
  } ack_fields_t;

  // Frame leaving or dropped at the transmit mux, with the state it carried
  typedef struct packed {
    logic [ACKS_W-1:0] entry;
    logic sent;
    logic own;
    logic [ACK_VER_W-1:0] version;
    seq_t ack;
    logic [15:0] wnd;
    logic new_data;
    seq_t seq_end;
  } ack_done_t;

  // Options of a SYN or SYN-ACK, from the template
  localparam int SYN_OPT_BYTES = 20;

  typedef struct packed {
    logic [15:0] mss;
    logic sack_ok;
    logic ws_present;
    logic [3:0] wscale;
  } syn_opts_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the option fields of the template and the ACK flag matter here
  function automatic syn_opts_t syn_opts_of(input tmpl_t tmpl, input tcp_flags_t flags);
    syn_opts_t o;
    o.mss = tmpl.mss;
    o.sack_ok = tmpl.sack_ok;
    o.ws_present = !flags.ack || tmpl.rcv_wscale != '0 || tmpl.snd_wscale != '0;
    o.wscale = tmpl.rcv_wscale;
    return o;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // MSS, then SACK permitted and timestamps padded to a word, then window scale
  function automatic int syn_opt_len(input logic sack_ok, input logic ws_present,
                                     input logic ts_present);
    return 4 + (ts_present ? 12 : (sack_ok ? 4 : 0)) + (ws_present ? 4 : 0);
  endfunction

  function automatic logic [SYN_OPT_BYTES*8-1:0] syn_opt_bytes(
      input syn_opts_t o, input logic ts_present, input logic [31:0] tsval,
      input logic [31:0] tsecr);
    logic [SYN_OPT_BYTES*8-1:0] b;
    logic [31:0] ws;
    b = '0;
    b[0+:8] = 8'd2;
    b[8+:8] = 8'd4;
    b[16+:8] = o.mss[15:8];
    b[24+:8] = o.mss[7:0];
    ws = {4'd0, o.wscale, 8'd3, 8'd3, 8'd1};
    // Window scale at a fixed byte behind whatever precedes it
    if (ts_present) begin
      b[32+:8] = o.sack_ok ? 8'd4 : 8'd1;
      b[40+:8] = o.sack_ok ? 8'd2 : 8'd1;
      b[48+:8] = 8'd8;
      b[56+:8] = 8'd10;
      for (int k = 0; k < 4; k++) begin
        b[8*(8+k)+:8]  = tsval[8*(3-k)+:8];
        b[8*(12+k)+:8] = tsecr[8*(3-k)+:8];
      end
      if (o.ws_present) begin
        b[8*16+:32] = ws;
      end
    end else if (o.sack_ok) begin
      b[32+:32] = {8'd2, 8'd4, 8'd1, 8'd1};
      if (o.ws_present) begin
        b[8*8+:32] = ws;
      end
    end else if (o.ws_present) begin
      b[8*4+:32] = ws;
    end
    return b;
  endfunction

  // ECN field of the IP header (RFC 3168 section 5)
  localparam logic [1:0] IP_ECN_NOT_ECT = 2'b00;
  localparam logic [1:0] IP_ECN_ECT0 = 2'b10;

  // Everything the header builder needs for one frame
  typedef struct packed {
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
    seq_t seq;
    seq_t ack;
    tcp_flags_t flags;
    logic [15:0] wnd;
    logic [15:0] ip_id;
    logic ts_present;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [2:0] sack_count;
    seq_range_t [SACK_BLOCKS-1:0] sack;
    logic [15:0] payload_len;
    syn_opts_t syn;
  } hdr_req_t;

  // One queued host send
  typedef struct packed {
    host_addr_t addr;
    logic [31:0] len;
    seq_t start;
    seq_t end_seq;
    logic [63:0] cookie;
    qp_id_t qp;
  } ring_entry_t;

  // Segment mapping request to the send ring
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    seq_t seq;
    seq_t seq_end;
    logic [HDR_LEN_W-1:0] hdr_len;
    logic [SEG_SLOT_W-1:0] slot;
  } map_req_t;

  // Payload read finished for one send-ring entry
  typedef struct packed {
    conn_id_t conn;
    logic [RING_W-1:0] idx;
    logic err;
  } fetch_done_t;

  // Send-ring request kinds
  typedef enum logic [2:0] {
    RING_OP_NONE = 3'd0,
    RING_OP_INIT = 3'd1,
    RING_OP_SEND = 3'd2,
    RING_OP_GRANT = 3'd3,
    RING_OP_MAP = 3'd4,
    RING_OP_DONE = 3'd5,
    RING_OP_RETIRE = 3'd6,
    RING_OP_BARRIER = 3'd7
  } ring_op_e;

  // Request fields carried down the send-ring pipeline. The sequence number is
  // SND.NXT for an init and SND.UNA for a retire.
  typedef struct packed {
    logic walk;
    inc_t inc;
    seq_t seq;
    send_req_t send;
    grant_t grant;
    map_req_t map;
    fetch_done_t done;
  } ring_req_t;

  // Send-ring pieces that one segment reads, in sequence order
  typedef struct packed {
    logic valid;
    logic [RING_W-1:0] idx;
    host_addr_t addr;
    logic [15:0] len;
    logic [FRAME_LEN_W-1:0] dst_off;
  } piece_t;

  // What the output needs to know about a segment in the store
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    logic has_payload;
    logic paced;
    logic [39:0] depart_ns;
    logic drop;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [31:0] wire_q16;
    logic [HDR_LEN_W-1:0] hdr_len;
    logic [HDR_LEN_W-1:0] tcp_off;
    logic [15:0] hdr_sum;
    logic [15:0] pay_sum;
    logic ts_present;
    logic [2:0] sack_count;
    seq_t sack_low;
    logic [15:0] sack_strip;
    seq_t ack;
    logic [15:0] wnd;
    logic [31:0] tsecr;
    tcp_flags_t flags;
    logic [ACK_VER_W-1:0] version;
    logic has_entry;
    logic [ACKS_W-1:0] entry;
    logic patchable;
    logic patch;
    ack_fields_t fresh;
    seq_t seq;
    seq_t seq_end;
    logic [31:0] tsval;
    logic new_data;
    logic at_edge;
    logic move_seq;
    seq_t seq_now;
    logic move_tsval;
    logic [31:0] tsval_now;
    logic move_wnd;
    logic [15:0] wnd_now;
  } slot_info_t;

endpackage

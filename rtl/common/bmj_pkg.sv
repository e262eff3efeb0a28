// Shared types, sizes and message formats of Bemidji-TOE
package bmj_pkg;

  // Field widths sized for the large build; the small build leaves upper bits zero
  localparam int CONN_W = 13;
  localparam int INC_W = 8;
  localparam int QP_W = 6;
  localparam int SLOT_W = 5;
  localparam int LISTEN_W = 6;
  // Each LISTEN at an index bumps its generation, which passive connections carry
  localparam int LISTEN_GEN_W = 4;
  localparam int STAMP_W = 16;
  localparam int GEN_W = 4;
  localparam int EPOCH_W = 4;
  localparam int TICK_W = 32;
  // Microsecond count bits above TICK_W, which the 32-bit TSval clock needs
  localparam int US_HIGH_W = 10;
  localparam int IRQ_VEC_W = 11;
  localparam int LITE_ADDR_W = 16;
  localparam int HOST_ADDR_W = 64;
  localparam int AXI_ID_W = 6;
  localparam int ACK_VER_W = 8;

  // Build defaults (large); rtl/bmj_small.f overrides them at bmj_top
  localparam int LARGE_DATA_W = 256;
  localparam int LARGE_N_CONN = 8192;
  localparam int LARGE_N_QP = 64;
  localparam int LARGE_N_RTAG = 64;
  localparam int LARGE_N_WBURST = 128;
  localparam int LARGE_N_LISTEN = 64;
  localparam int LARGE_N_RING = 8;

  // Fixed sizes shared by both builds
  localparam int N_RX_SLOT = 32;
  localparam int RX_SLOT_BYTES = 2048;
  localparam int CAM_DEPTH = 32;
  localparam int CUCKOO_WAYS = 4;
  localparam int SACK_BLOCKS = 4;
  localparam int TIMER_SLOTS = 2048;
  localparam int RELEASE_BINS = 64;
  localparam int MAX_FRAME_BYTES = 1522;

  // Fixed latencies, in cycles, that the specification publishes
  localparam int PARSE_LATENCY = 6;
  localparam int LOOKUP_LATENCY = 6;
  localparam int RX_EVENT_DELAY = PARSE_LATENCY + LOOKUP_LATENCY;
  localparam int CSUM_VERDICT_DELAY = 6;
  localparam int ACK_LATENCY = 40;
  localparam int CTX_STAGES = 7;

  function automatic int width_of(input int count);
    return (count <= 1) ? 1 : $clog2(count);
  endfunction

  typedef logic [CONN_W-1:0] conn_id_t;
  typedef logic [INC_W-1:0] inc_t;
  typedef logic [QP_W-1:0] qp_id_t;
  typedef logic [31:0] seq_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [127:0] ip_addr_t;
  typedef logic [47:0] mac_addr_t;
  typedef logic [HOST_ADDR_W-1:0] host_addr_t;

  // TCP header flag bits, in header order
  typedef struct packed {
    logic cwr;
    logic ece;
    logic urg;
    logic ack;
    logic psh;
    logic rst;
    logic syn;
    logic fin;
  } tcp_flags_t;

  typedef enum logic [1:0] {
    CC_NEWRENO = 2'd0,
    CC_CUBIC = 2'd1,
    CC_DCTCP = 2'd2
  } cc_algo_e;

  // Connection 4-tuple, seen from the block; IPv4 addresses sit in bits 31:0
  typedef struct packed {
    logic v6;
    ip_addr_t remote_ip;
    ip_addr_t local_ip;
    logic [15:0] remote_port;
    logic [15:0] local_port;
  } tuple_t;

  typedef struct packed {
    logic [31:0] left;
    logic [31:0] right;
  } seq_range_t;

  // Parsed TCP options
  typedef struct packed {
    logic mss_present;
    logic [15:0] mss;
    logic ws_present;
    logic [3:0] ws;
    logic sack_ok;
    logic ts_present;
    logic [31:0] tsval;
    logic [31:0] tsecr;
    logic [2:0] sack_count;
    seq_range_t [SACK_BLOCKS-1:0] sack;
  } tcp_opts_t;

  // Exception reason codes
  typedef enum logic [3:0] {
    EXC_NONE = 4'd0,
    EXC_ARP = 4'd1,
    EXC_ICMP = 4'd2,
    EXC_NON_TCP = 4'd3,
    EXC_NOT_LOCAL = 4'd4,
    EXC_IP_FRAGMENT = 4'd5,
    EXC_IPV6_EXT = 4'd6,
    EXC_BAD_ETH = 4'd7,
    EXC_BAD_IP = 4'd8,
    EXC_BAD_IP_CSUM = 4'd9,
    EXC_BAD_TCP = 4'd10,
    EXC_OTHER_ETHERTYPE = 4'd11
  } exc_reason_e;

  // Segment as parsed by bmj_rx_parse, passed to bmj_lookup with its key
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    stamp_t stamp;
    tuple_t tuple;
    mac_addr_t remote_mac;
    logic vlan_present;
    logic [15:0] vlan_tci;
    logic [1:0] ip_ecn;
    logic [7:0] ip_ttl;
    seq_t seq;
    seq_t ack;
    tcp_flags_t flags;
    logic [15:0] wnd;
    logic [15:0] payload_len;
    logic [10:0] payload_off;
    tcp_opts_t opts;
  } rx_seg_t;

  // Receive event: the parsed segment with its lookup result
  typedef struct packed {
    logic hit;
    conn_id_t conn;
    inc_t inc;
    logic listen_hit;
    logic [LISTEN_W-1:0] listen_idx;
    rx_seg_t seg;
  } rx_event_t;

  // Exception frame notice from bmj_rx_parse to bmj_exc
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [10:0] len;
    exc_reason_e reason;
  } exc_notice_t;

  // Lookup table maintenance, issued from the pipeline's W stage
  typedef enum logic [1:0] {
    LK_INSERT = 2'd0,
    LK_DELETE = 2'd1,
    LK_LISTEN_ADD = 2'd2,
    LK_LISTEN_DEL = 2'd3
  } lookup_op_e;

  typedef struct packed {
    lookup_op_e op;
    tuple_t tuple;
    conn_id_t conn;
    inc_t inc;
    logic [LISTEN_W-1:0] listen_idx;
  } lookup_cmd_t;

  // Answer of the listen table to LISTEN and UNLISTEN
  typedef enum logic [1:0] {
    LS_OK = 2'd0,
    LS_FULL = 2'd1,
    LS_IN_USE = 2'd2,
    LS_NOT_LISTENING = 2'd3
  } listen_status_e;

  typedef struct packed {
    lookup_op_e op;
    logic ok;
    conn_id_t conn;
    inc_t inc;
    listen_status_e listen_status;
    logic [LISTEN_W-1:0] listen_idx;
    logic full;
  } lookup_resp_t;

  // Timer records
  typedef enum logic [0:0] {
    TMR_PROTO = 1'b0,
    TMR_DELACK = 1'b1
  } tmr_which_e;

  typedef enum logic [0:0] {
    TMR_ARM = 1'b0,
    TMR_CANCEL = 1'b1
  } tmr_op_e;

  // Arm, rearm or cancel, from the receive compute at W
  typedef struct packed {
    tmr_op_e op;
    tmr_which_e which;
    conn_id_t conn;
    inc_t inc;
    logic [GEN_W-1:0] gen;
    logic [TICK_W-1:0] deadline_us;
    logic [15:0] deadline_frac_ns;
  } tmr_cmd_t;

  // Expiry, into the pipeline
  typedef struct packed {
    tmr_which_e which;
    conn_id_t conn;
    inc_t inc;
    logic [GEN_W-1:0] gen;
    logic [TICK_W-1:0] deadline_us;
  } tmr_event_t;

  // Control requests carried by a TX event
  typedef struct packed {
    logic ack;
    logic wnd_update;
    logic probe;
    logic rst;
    logic syn;
    logic [6:0] dupacks;
  } ctrl_bits_t;

  typedef enum logic [1:0] {
    GRANT_DATA = 2'd0,
    GRANT_CTRL = 2'd1,
    GRANT_PACED = 2'd2
  } grant_kind_e;

  // TX event: a tx_sched grant after tx_build has read the send ring
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    grant_kind_e kind;
    ctrl_bits_t ctrl;
    seq_t queued_end;
    logic fin_marked;
    logic [39:0] depart_ns;
  } tx_event_t;

  // Host command opcodes (submission entry byte 0)
  typedef enum logic [7:0] {
    OP_NOP = 8'h00,
    OP_LISTEN = 8'h01,
    OP_CONNECT = 8'h02,
    OP_OFFLOAD = 8'h03,
    OP_SEND = 8'h04,
    OP_POST_RECV = 8'h05,
    OP_CLOSE = 8'h06,
    OP_ABORT = 8'h07,
    OP_RAW_SEND = 8'h08,
    OP_RAW_POST_RECV = 8'h09,
    OP_UNLISTEN = 8'h0A,
    OP_CONN_STATS = 8'h0B
  } opcode_e;

  // Completion status codes
  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_UNKNOWN_CONN = 8'h01,
    ST_WRONG_STATE = 8'h02,
    ST_RING_FULL = 8'h03,
    ST_NO_CONTEXT = 8'h04,
    ST_TUPLE_IN_USE = 8'h05,
    ST_LISTEN_FULL = 8'h06,
    ST_ABORTED = 8'h07,
    ST_BAD_OPCODE = 8'h08,
    ST_DMA_ERROR = 8'h09,
    ST_RESET = 8'h0A,
    ST_TIMEOUT = 8'h0B,
    ST_BAD_PARAM = 8'h0C,
    ST_ADDR_IN_USE = 8'h0D,
    ST_NOT_LISTENING = 8'h0E,
    ST_LOOKUP_FULL = 8'h0F
  } status_e;

  // Completion entry kinds (completion entry byte 0)
  typedef enum logic [7:0] {
    CQ_CMD = 8'h01,
    CQ_SEND = 8'h02,
    CQ_RECV = 8'h03,
    CQ_STATE = 8'h04,
    CQ_RAW_SEND = 8'h05,
    CQ_RAW_RECV = 8'h06
  } cq_kind_e;

  // Offload parameters, from the two-entry offload command
  typedef struct packed {
    tuple_t tuple;
    mac_addr_t remote_mac;
    logic vlan_present;
    logic [15:0] vlan_tci;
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
    logic pace_en;
    logic keepalive;
    logic [23:0] pace_ps_per_byte;
    seq_t snd_nxt;
    seq_t rcv_nxt;
    logic [31:0] snd_wnd;
    seq_t ts_recent;
  } offload_t;

  // Host and connection events into the pipeline
  typedef struct packed {
    opcode_e op;
    qp_id_t qp;
    conn_id_t conn;
    inc_t inc;
    logic alloc;
    logic silent;
    logic passive;
    logic syn_again;
    logic reopen;
    logic [LISTEN_W-1:0] listen_idx;
    logic [LISTEN_GEN_W-1:0] listen_gen;
    logic [63:0] cookie;
    host_addr_t addr;
    logic [31:0] len;
    offload_t offload;
  } host_event_t;

  // Placement command from W: len zero only frees the frame slot. rcv_nxt is
  // the in-order edge of the data, and fin marks a FIN taken at that edge.
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    logic [SLOT_W-1:0] slot;
    logic [10:0] frame_off;
    seq_t seq;
    logic [15:0] len;
    seq_t rcv_nxt;
    qp_id_t qp;
    logic fin;
  } place_cmd_t;

  // Posted receive buffer, appended to the connection's receive ring at W.
  // init comes from an allocating event and opens the ring at seq_start.
  // established hands the ring the connection's STATE entry with value 0 = 3
  // and its negotiated options, which the ring writes ahead of its other entries.
  typedef struct packed {
    logic init;
    logic established;
    conn_id_t conn;
    inc_t inc;
    qp_id_t qp;
    host_addr_t addr;
    logic [31:0] len;
    seq_t seq_start;
    logic [31:0] options;
  } rxbuf_post_t;

  // Connection's ACK state, sent from the receive compute's W whenever it changes.
  // hold marks the state of an ACK that must leave with its own fields (CE change)
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    logic [ACK_VER_W-1:0] version;
    seq_t ack;
    logic [15:0] wnd;
    logic [31:0] tsecr;
    logic ece;
    logic hold;
  } ack_state_t;

  // Scheduler messages from W
  typedef enum logic [2:0] {
    SM_LIMIT = 3'd0,
    SM_QUEUED = 3'd1,
    SM_CTRL = 3'd2,
    SM_INELIGIBLE = 3'd3,
    SM_RTX = 3'd4,
    SM_RELEASE = 3'd5,
    SM_INIT = 3'd6
  } sched_op_e;

  typedef struct packed {
    sched_op_e op;
    conn_id_t conn;
    inc_t inc;
    seq_t snd_limit;
    seq_t snd_nxt;
    seq_t queued_end;
    logic [EPOCH_W-1:0] epoch;
    ctrl_bits_t ctrl;
    logic pace_en;
    logic [23:0] pace_ps_per_byte;
    // Wire bytes beyond the payload (header, FCS, preamble and gap) and the
    // payload of a full data segment, and of the segment transmit feedback
    // reports
    logic [7:0] frame_extra;
    logic [13:0] frame_payload;
    logic [7:0] seg_extra;
    logic [15:0] seg_len;
  } sched_msg_t;

  // Send-ring retire notice: latest snd_una per connection
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    seq_t snd_una;
  } retire_t;

  // Completion request to bmj_host
  typedef struct packed {
    cq_kind_e kind;
    status_e status;
    qp_id_t qp;
    conn_id_t conn;
    inc_t inc;
    logic [63:0] cookie;
    logic [31:0] value0;
    logic [31:0] value1;
  } cpl_req_t;

  // Close barrier acknowledgements, one bit per unit
  typedef struct packed {
    logic timer;
    logic tx_sched;
    logic tx_build;
    logic rx_place;
  } barrier_t;

  // Block configuration from registers, held stable while traffic runs
  typedef struct packed {
    logic enable;
    mac_addr_t local_mac;
    logic [31:0] local_ipv4;
    ip_addr_t local_ipv6;
    logic [23:0] rto_min_us;
    logic [23:0] rto_max_us;
    logic [23:0] delack_us;
    logic [15:0] pace_lead_ns;
    logic [31:0] time_wait_us;
    logic [31:0] keepalive_us;
    logic [31:0] keepalive_intvl_us;
    logic [3:0] rtx_retries;
    logic [3:0] syn_retries;
    logic [3:0] keepalive_probes;
    logic [3:0] dupack_threshold;
    qp_id_t raw_qp;
    logic [23:0] syn_rto_us;
    logic [31:0] isn_key;
  } cfg_t;

  // Host send appended to the send ring; fin marks a close at the end of queued data
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    qp_id_t qp;
    host_addr_t addr;
    logic [31:0] len;
    logic [63:0] cookie;
    logic fin;
  } send_req_t;

  // Scheduler grant to tx_build
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    grant_kind_e kind;
    ctrl_bits_t ctrl;
    logic [39:0] depart_ns;
  } grant_t;

  // DMA read request: len bytes from addr land at byte dst_off of the client buffer
  typedef struct packed {
    host_addr_t addr;
    logic [15:0] len;
    logic [10:0] dst_off;
    logic [7:0] user;
  } dma_rd_req_t;

  // DMA write request: source is the frame buffer or one inline 32-byte entry
  typedef struct packed {
    host_addr_t addr;
    logic [15:0] len;
    logic src_inline;
    logic [SLOT_W-1:0] fb_slot;
    logic [10:0] fb_off;
    logic [255:0] inline_data;
    logic [7:0] user;
  } dma_wr_req_t;

  // Read data returned to a client, in its issue order
  typedef struct packed {
    logic last;
    logic err;
    logic [7:0] user;
  } dma_rd_meta_t;

  typedef struct packed {
    logic err;
    logic [7:0] user;
  } dma_wr_resp_t;

  // Context release request from the receive compute to bmj_conn
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    tuple_t tuple;
    qp_id_t qp;
  } release_t;

  // Stateless RST for a segment that matches no connection
  typedef struct packed {
    tuple_t tuple;
    mac_addr_t remote_mac;
    logic vlan_present;
    logic [15:0] vlan_tci;
    seq_t seq;
    seq_t ack;
    logic ack_flag;
  } rst_req_t;

  // From the receive compute's W to bmj_conn: a SYN that hit a listener
  // (syn set), the end of a TIME_WAIT connection that such a SYN asked for
  // (reopen_done set), or a passive connection that left SYN_RCVD. A SYN with
  // hit set found a closed connection or, with reopen, one in TIME_WAIT named
  // by conn and inc, whose SND.NXT is snd_nxt. new_ts and new_seq say whether
  // the SYN is new (RFC 6191) for a listener with and without timestamps.
  typedef struct packed {
    logic syn;
    logic hit;
    logic reopen;
    logic new_ts;
    logic new_seq;
    logic reopen_done;
    logic reopen_ended;
    conn_id_t conn;
    inc_t inc;
    seq_t snd_nxt;
    logic [LISTEN_W-1:0] listen_idx;
    logic [LISTEN_GEN_W-1:0] listen_gen;
    tuple_t tuple;
    mac_addr_t remote_mac;
    logic vlan_present;
    logic [15:0] vlan_tci;
    seq_t seq;
    logic [15:0] wnd;
    logic ece;
    logic cwr;
    logic mss_present;
    logic [15:0] mss;
    logic ws_present;
    logic [3:0] ws;
    logic sack_ok;
    logic ts_present;
    logic [31:0] tsval;
  } listen_msg_t;

  // Raw queue requests from the host
  typedef struct packed {
    host_addr_t addr;
    logic [15:0] len;
    logic [63:0] cookie;
  } raw_req_t;

  // Close barrier request, broadcast to the units that hold per-connection state
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
  } barrier_req_t;

  // Closing report that bmj_rx_place takes over at the end of a barrier whose
  // connection still owes receive reports or ABORTED send entries. Without
  // report it only frees the ID. With sends it also waits for the notice of
  // bmj_tx_build that the connection's last ABORTED send entry has left.
  typedef struct packed {
    logic report;
    logic sends;
    status_e status;
  } close_report_t;

  // Receive buffer offered by dispatch before its POST_RECV event; rx_place
  // reserves a ring entry for it or refuses it
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
  } rxbuf_offer_t;

  // Global statistics counter indices. Exception class r is counted at STAT_EXC_BASE + r.
  localparam int STAT_INDEX_W = 6;
  localparam int STAT_EXC_BASE = 32;

  typedef enum logic [STAT_INDEX_W-1:0] {
    STAT_RX_FRAMES = 6'd0,
    STAT_RX_DROP_NO_SLOT = 6'd1,
    STAT_RX_DROP_ERR = 6'd2,
    STAT_RX_DROP_INIT = 6'd3,
    STAT_RX_CSUM_FAIL = 6'd4,
    STAT_RX_EXC = 6'd5,
    STAT_RX_EXC_DROP = 6'd6,
    STAT_RX_RST_SENT = 6'd7,
    STAT_TX_FRAMES = 6'd8,
    STAT_TX_DATA_SEGS = 6'd9,
    STAT_TX_PURE_ACKS = 6'd10,
    STAT_TX_RTX_SEGS = 6'd11,
    STAT_TX_RAW = 6'd12,
    STAT_RX_BYTES = 6'd13,
    STAT_TX_BYTES = 6'd14,
    STAT_RX_DROP_BACKLOG = 6'd15,
    STAT_TX_DROP_RST = 6'd16,
    STAT_CONN_OPENED = 6'd17,
    STAT_CONN_CLOSED = 6'd18,
    STAT_CONN_RESET = 6'd19,
    STAT_CONN_TIMEOUT = 6'd20,
    STAT_RTO = 6'd21,
    STAT_RTO_SPURIOUS = 6'd22,
    STAT_TIME_WAIT_REUSE = 6'd23,
    STAT_RX_DROP_NO_CONTEXT = 6'd24,
    STAT_PACE_STARVE = 6'd25,
    STAT_EXC_ARP = 6'd33,
    STAT_EXC_ICMP = 6'd34,
    STAT_EXC_NON_TCP = 6'd35,
    STAT_EXC_NOT_LOCAL = 6'd36,
    STAT_EXC_IP_FRAGMENT = 6'd37,
    STAT_EXC_IPV6_EXT = 6'd38,
    STAT_EXC_BAD_ETH = 6'd39,
    STAT_EXC_BAD_IP = 6'd40,
    STAT_EXC_BAD_IP_CSUM = 6'd41,
    STAT_EXC_BAD_TCP = 6'd42,
    STAT_EXC_OTHER_ETHERTYPE = 6'd43
  } stat_e;

  localparam int N_STATS = 48;

  // 32-bit serial number comparison (RFC 1982)
  function automatic logic seq_lt(input seq_t a, input seq_t b);
    return 1'((a - b) >> 31);
  endfunction

  // Largest window scale shift (RFC 7323 section 2.3)
  localparam logic [3:0] MAX_WSCALE = 4'd14;

  function automatic logic [3:0] wscale_limit(input logic [3:0] ws);
    return (ws > MAX_WSCALE) ? MAX_WSCALE : ws;
  endfunction

  function automatic logic seq_le(input seq_t a, input seq_t b);
    return !seq_lt(b, a);
  endfunction

  // Ones'-complement 16-bit add with end-around carry
  function automatic logic [15:0] csum_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

endpackage

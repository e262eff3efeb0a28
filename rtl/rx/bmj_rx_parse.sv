// Receive parser and frame buffer
//
// Every frame takes a frame slot at its first beat and is written into the
// frame buffer while its first 128 bytes are captured into a header register.
// From the last beat, a fixed pipeline parses the header (bmj_rx_parse_hdr and
// bmj_rx_parse_opts) while the streaming checksum finishes, and the frame leaves
// PARSE_LATENCY cycles later as a segment with its checksum verdict, as an
// exception notice, or as a drop whose slot we free ourselves.
module bmj_rx_parse
  import bmj_pkg::*;
  import bmj_rx_parse_pkg::*;
#(
    parameter int DATA_W = 256,
    localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / (DATA_W / 8)),
    localparam int SLOT_COUNT_W = $clog2(N_RX_SLOT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_init_done,
    input stamp_t i_cycle,
    input logic [DATA_W-1:0] i_rx_tdata,
    input logic [DATA_W/8-1:0] i_rx_tkeep,
    input logic i_rx_tlast,
    input logic i_rx_tuser,
    input logic i_rx_tvalid,
    output logic o_rx_tready,
    output logic o_seg_valid,
    output rx_seg_t o_seg,
    output logic o_verdict_valid,
    output logic [SLOT_W-1:0] o_verdict_slot,
    output logic o_verdict_ok,
    output logic o_exc_valid,
    output exc_notice_t o_exc,
    input logic i_place_free_valid,
    input logic [SLOT_W-1:0] i_place_free_slot,
    input logic i_exc_free_valid,
    input logic [SLOT_W-1:0] i_exc_free_slot,
    input logic i_fb_rd_en,
    input logic [FB_ADDR_W-1:0] i_fb_rd_addr,
    output logic [DATA_W-1:0] o_fb_rd_data,
    output logic [N_STATS-1:0] o_stat_inc,
    output logic [SLOT_COUNT_W-1:0] o_slots_used
);

  localparam int BYTES = DATA_W / 8;
  localparam int LANE_W = $clog2(BYTES);
  localparam int SLOT_BEATS = RX_SLOT_BYTES / BYTES;
  localparam int BEAT_W = FB_ADDR_W - SLOT_W;
  // One bit above the slot size, so an oversize frame's count saturates past the limit
  localparam int BEAT_CNT_W = BEAT_W + 1;
  localparam int HDR_BEATS = HDR_CAPTURE_BYTES / BYTES;
  localparam int HEAD_BYTES = 32;
  localparam int IP_SUM_W = 16 + $clog2(IP_CSUM_BYTES / 2) + 1;
  localparam int PSEUDO_SUM_W = 16 + $clog2(PSEUDO_BYTES / 2) + 1;

  // The stream is never back-pressured outside reset
  logic beat;
  logic first;

  assign o_rx_tready = i_rst_n;
  assign beat = i_rx_tvalid && o_rx_tready;

  // Frame state
  logic in_frame_r;
  logic [BEAT_CNT_W-1:0] beat_cnt_r;
  logic held_r;
  logic [SLOT_W-1:0] slot_r;
  logic [BEAT_CNT_W-1:0] beat_idx;
  logic held;
  logic [SLOT_W-1:0] slot;

  // Slot allocation at the first beat
  logic [N_RX_SLOT-1:0] free_r;
  logic [N_RX_SLOT-1:0] free_set;
  logic [N_RX_SLOT-1:0] free_clr;
  logic [SLOT_W-1:0] alloc_slot;
  logic any_free;
  logic admit;
  logic self_free_valid_r;
  logic [SLOT_W-1:0] self_free_slot_r;

  always_comb begin
    alloc_slot = '0;
    for (int s = N_RX_SLOT - 1; s >= 0; s--) begin
      if (free_r[s]) begin
        alloc_slot = SLOT_W'(s);
      end
    end
  end

  assign any_free = |free_r;
  assign admit = i_init_done && i_cfg.enable;
  assign first = !in_frame_r;
  assign beat_idx = first ? '0 : beat_cnt_r;
  assign held = first ? (admit && any_free) : held_r;
  assign slot = first ? alloc_slot : slot_r;

  always_comb begin
    free_clr = '0;
    free_set = '0;
    if (beat && first && held) begin
      free_clr[alloc_slot] = 1'b1;
    end
    if (i_place_free_valid) begin
      free_set[i_place_free_slot] = 1'b1;
    end
    if (i_exc_free_valid) begin
      free_set[i_exc_free_slot] = 1'b1;
    end
    if (self_free_valid_r) begin
      free_set[self_free_slot_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r <= 1'b0;
      beat_cnt_r <= '0;
      held_r <= 1'b0;
      slot_r <= '0;
      free_r <= '1;
    end else begin
      free_r <= (free_r & ~free_clr) | free_set;
      if (beat) begin
        in_frame_r <= !i_rx_tlast;
        beat_cnt_r <= (&beat_idx) ? beat_idx : beat_idx + 1'b1;
        held_r <= held;
        slot_r <= slot;
      end
    end
  end

  // Slots in use
  logic [SLOT_COUNT_W-1:0] slots_used_r;
  logic [1:0] slots_freed;

  assign slots_freed = 2'(i_place_free_valid) + 2'(i_exc_free_valid) + 2'(self_free_valid_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slots_used_r <= '0;
    end else begin
      slots_used_r <= slots_used_r + SLOT_COUNT_W'(beat && first && held) - SLOT_COUNT_W'(slots_freed);
    end
  end

  assign o_slots_used = slots_used_r;

  // Header capture
  logic [HDR_BEATS-1:0][DATA_W-1:0] hdr_r;
  logic [HDR_CAPTURE_BYTES*8-1:0] hdr;

  assign hdr = hdr_r;

  always_ff @(posedge i_clk) begin
    for (int h = 0; h < HDR_BEATS; h++) begin
      if (beat && (beat_idx == BEAT_CNT_W'(h))) begin
        hdr_r[h] <= i_rx_tdata;
      end
    end
  end

  // Frame length and end-of-frame record
  logic [LANE_W:0] last_bytes;
  logic [FRAME_LEN_W-1:0] frame_len;
  logic frame_end;
  logic ev_valid_r;
  frame_info_t ev_frame_r;

  always_comb begin
    last_bytes = '0;
    for (int lane = 0; lane < BYTES; lane++) begin
      last_bytes = last_bytes + (LANE_W + 1)'(i_rx_tkeep[lane]);
    end
  end

  assign frame_len = FRAME_LEN_W'({beat_idx, LANE_W'(0)}) + FRAME_LEN_W'(last_bytes);
  assign frame_end = beat && i_rx_tlast;

  always_ff @(posedge i_clk) begin
    ev_frame_r.slot <= slot;
    ev_frame_r.stamp <= i_cycle;
    ev_frame_r.len <= frame_len;
    ev_frame_r.mac_err <= i_rx_tuser;
    ev_frame_r.oversize <= (frame_len > FRAME_LEN_W'(MAX_FRAME_BYTES));
  end

  // Beat register in front of the frame buffer and the checksum
  logic s1_valid_r;
  logic s1_first_r;
  logic s1_last_r;
  logic s1_write_r;
  logic [BEAT_CNT_W-1:0] s1_idx_r;
  logic [SLOT_W-1:0] s1_slot_r;
  logic [DATA_W-1:0] s1_data_r;
  logic [BYTES-1:0] s1_keep_r;

  always_ff @(posedge i_clk) begin
    s1_first_r <= first;
    s1_last_r  <= i_rx_tlast;
    s1_idx_r   <= beat_idx;
    s1_slot_r  <= slot;
    s1_data_r  <= i_rx_tdata;
    s1_keep_r  <= i_rx_tkeep;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_write_r <= 1'b0;
      ev_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= beat;
      s1_write_r <= beat && held && (int'(beat_idx) < SLOT_BEATS);
      ev_valid_r <= frame_end && held;
    end
  end

  // Frame buffer
  bmj_ram_1r1w #(
      .WIDTH  (DATA_W),
      .DEPTH  (N_RX_SLOT * SLOT_BEATS),
      .OUT_REG(1)
  ) u_frame_buf (
      .i_clk    (i_clk),
      .i_wr_en  (s1_write_r),
      .i_wr_addr({s1_slot_r, s1_idx_r[BEAT_W-1:0]}),
      .i_wr_data(s1_data_r),
      .i_rd_en  (i_fb_rd_en),
      .i_rd_addr(i_fb_rd_addr),
      .o_rd_data(o_fb_rd_data)
  );

  // Streaming checksum
  logic [STREAM_SUM_W-1:0] stream_total;

  bmj_rx_parse_csum #(
      .DATA_W    (DATA_W),
      .BEAT_CNT_W(BEAT_CNT_W)
  ) u_csum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_head      (hdr[HEAD_BYTES*8-1:0]),
      .i_beat_valid(s1_valid_r),
      .i_beat_first(s1_first_r),
      .i_beat_last (s1_last_r),
      .i_beat_idx  (s1_idx_r),
      .i_data      (s1_data_r),
      .i_keep      (s1_keep_r),
      .o_total     (stream_total)
  );

  // Header stages
  logic [TCP_HDR_BYTES*8-1:0] tcp_hdr;
  logic tcp_valid;
  tcp_stage_t tcp_stage;
  logic [IP_SUM_W-1:0] ip_sum;
  logic [PSEUDO_SUM_W-1:0] pseudo_sum;

  bmj_rx_parse_hdr u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_cfg),
      .i_valid     (ev_valid_r),
      .i_frame     (ev_frame_r),
      .i_hdr       (hdr),
      .o_tcp_hdr   (tcp_hdr),
      .o_valid     (tcp_valid),
      .o_stage     (tcp_stage),
      .o_ip_sum    (ip_sum),
      .o_pseudo_sum(pseudo_sum)
  );

  // TCP options
  tcp_opts_t opts;
  logic opts_malformed;

  bmj_rx_parse_opts u_opts (
      .i_clk      (i_clk),
      .i_tcp_hdr  (tcp_hdr),
      .o_opts     (opts),
      .o_malformed(opts_malformed)
  );

  // Checksum sums: the IPv4 header folds here, the TCP sum folds next cycle
  logic [16:0] ip_fold;
  logic [STREAM_SUM_W-1:0] tcp_sum_nxt;
  logic sum_valid_r;
  tcp_stage_t sum_stage_r;
  logic ip_csum_ok_r;
  logic [STREAM_SUM_W-1:0] tcp_sum_r;

  assign ip_fold = 17'(ip_sum[15:0]) + 17'(ip_sum[IP_SUM_W-1:16]);
  assign tcp_sum_nxt = stream_total + STREAM_SUM_W'(pseudo_sum) +
      STREAM_SUM_W'(tcp_stage.l3.payload_len) + STREAM_SUM_W'(PROTO_TCP);

  always_ff @(posedge i_clk) begin
    sum_stage_r  <= tcp_stage;
    ip_csum_ok_r <= (ip_fold == 17'h0FFFF) || (ip_fold == 17'h1FFFE);
    tcp_sum_r    <= tcp_sum_nxt;
  end

  // Decision
  logic [16:0] tcp_fold;
  logic tcp_csum_ok;
  logic drop;
  logic issue;
  exc_reason_e reason;
  tcp_stage_t st;

  assign st = sum_stage_r;
  assign tcp_fold = 17'(tcp_sum_r[15:0]) + 17'(tcp_sum_r[STREAM_SUM_W-1:16]);
  assign tcp_csum_ok = (tcp_fold == 17'h0FFFF) || (tcp_fold == 17'h1FFFE);

  always_comb begin
    drop   = st.l2.frame.mac_err || st.l2.frame.oversize || st.l2.runt;
    issue  = 1'b0;
    reason = EXC_NONE;
    if (st.l2.bad_eth) begin
      reason = EXC_BAD_ETH;
    end else if (st.l2.is_arp) begin
      reason = EXC_ARP;
    end else if (!st.l2.mac_local) begin
      reason = EXC_NOT_LOCAL;
    end else if (!st.l2.is_ipv4 && !st.l2.is_ipv6) begin
      reason = EXC_OTHER_ETHERTYPE;
    end else if (st.l3.bad_ip) begin
      reason = EXC_BAD_IP;
    end else if (st.l2.is_ipv4 && !ip_csum_ok_r) begin
      reason = EXC_BAD_IP_CSUM;
    end else if (!st.l3.ip_local) begin
      reason = EXC_NOT_LOCAL;
    end else if (st.l3.fragment) begin
      reason = EXC_IP_FRAGMENT;
    end else if (st.l3.v6_ext) begin
      reason = EXC_IPV6_EXT;
    end else if (st.l3.icmp) begin
      reason = EXC_ICMP;
    end else if (!st.l3.tcp) begin
      reason = EXC_NON_TCP;
    end else if (st.l4.too_long) begin
      // Only IPv4 options can push the TCP header past the capture
      reason = EXC_BAD_IP;
    end else if (st.l4.bad_tcp || opts_malformed) begin
      reason = EXC_BAD_TCP;
    end else begin
      issue = 1'b1;
    end
  end

  // Outputs, PARSE_LATENCY cycles after the last beat
  logic out_valid;
  rx_seg_t seg_nxt;
  exc_notice_t exc_nxt;

  assign out_valid = sum_valid_r;

  always_comb begin
    seg_nxt.slot = st.l2.frame.slot;
    seg_nxt.stamp = st.l2.frame.stamp;
    seg_nxt.tuple.v6 = st.l2.is_ipv6;
    seg_nxt.tuple.remote_ip = st.l3.src_ip;
    seg_nxt.tuple.local_ip = st.l3.dst_ip;
    seg_nxt.tuple.remote_port = st.l4.src_port;
    seg_nxt.tuple.local_port = st.l4.dst_port;
    seg_nxt.remote_mac = st.l2.src_mac;
    seg_nxt.vlan_present = st.l2.vlan;
    seg_nxt.vlan_tci = st.l2.tci;
    seg_nxt.ip_ecn = st.l3.ecn;
    seg_nxt.ip_ttl = st.l3.ttl;
    seg_nxt.seq = st.l4.seq;
    seg_nxt.ack = st.l4.ack;
    seg_nxt.flags = st.l4.flags;
    seg_nxt.wnd = st.l4.wnd;
    seg_nxt.payload_len = st.l4.payload_len;
    seg_nxt.payload_off = st.l4.payload_off;
    seg_nxt.opts = opts;

    exc_nxt.slot = st.l2.frame.slot;
    exc_nxt.len = st.l2.frame.len[10:0];
    exc_nxt.reason = reason;
  end

  always_ff @(posedge i_clk) begin
    o_seg <= seg_nxt;
    o_exc <= exc_nxt;
    o_verdict_slot <= st.l2.frame.slot;
    o_verdict_ok <= tcp_csum_ok;
    self_free_slot_r <= st.l2.frame.slot;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
      o_seg_valid <= 1'b0;
      o_verdict_valid <= 1'b0;
      o_exc_valid <= 1'b0;
      self_free_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= tcp_valid;
      o_seg_valid <= out_valid && !drop && issue;
      o_verdict_valid <= out_valid && !drop && issue;
      o_exc_valid <= out_valid && !drop && !issue;
      self_free_valid_r <= out_valid && drop;
    end
  end

  // Statistics
  logic [N_STATS-1:0] stat_nxt;
  logic [N_STATS-1:0] stat_r;

  always_comb begin
    stat_nxt = '0;
    stat_nxt[int'(STAT_RX_FRAMES)] = frame_end;
    stat_nxt[int'(STAT_RX_DROP_INIT)] = beat && first && !admit;
    stat_nxt[int'(STAT_RX_DROP_NO_SLOT)] = beat && first && admit && !any_free;
    stat_nxt[int'(STAT_RX_DROP_ERR)] = out_valid && drop;
    stat_nxt[int'(STAT_RX_CSUM_FAIL)] = out_valid && !drop && issue && !tcp_csum_ok;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_r <= '0;
    end else begin
      stat_r <= stat_nxt;
    end
  end

  assign o_stat_inc = stat_r;

  // Checks
`ifndef SYNTHESIS
  // Slot owners, tracked beside the design for the checks below
  typedef enum logic [2:0] {
    OWN_FREE,
    OWN_FILL,
    OWN_PARSE,
    OWN_PLACE,
    OWN_EXC
  } owner_e;

  owner_e owner_r[N_RX_SLOT];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < N_RX_SLOT; s++) begin
        owner_r[s] <= OWN_FREE;
      end
    end else begin
      if (frame_end && held) begin
        owner_r[slot] <= OWN_PARSE;
      end else if (beat && first && held) begin
        owner_r[alloc_slot] <= OWN_FILL;
      end
      if (o_seg_valid) begin
        owner_r[o_seg.slot] <= OWN_PLACE;
      end
      if (o_exc_valid) begin
        owner_r[o_exc.slot] <= OWN_EXC;
      end
      if (self_free_valid_r) begin
        owner_r[self_free_slot_r] <= OWN_FREE;
      end
      if (i_place_free_valid) begin
        owner_r[i_place_free_slot] <= OWN_FREE;
      end
      if (i_exc_free_valid) begin
        owner_r[i_exc_free_slot] <= OWN_FREE;
      end
    end
  end

  a_ready_after_reset :
  assert property (@(posedge i_clk) i_rst_n |-> o_rx_tready);
  a_keep_full_mid_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (beat && !i_rx_tlast) |-> (&i_rx_tkeep));
  a_keep_packed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat |-> ((i_rx_tkeep & (i_rx_tkeep + 1'b1)) == '0) && i_rx_tkeep[0]);
  a_place_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_place_free_valid |-> (owner_r[i_place_free_slot] == OWN_PLACE));
  a_exc_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exc_free_valid |-> (owner_r[i_exc_free_slot] == OWN_EXC));
  a_slots_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(slots_used_r) + int'(beat && first && held) >= int'(slots_freed)) &&
      (int'(slots_used_r) + int'(beat && first && held) - int'(slots_freed) <= N_RX_SLOT));
  a_slots_used_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(slots_used_r) == N_RX_SLOT - $countones(free_r));
  a_free_not_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((free_set & free_r) == '0) && ((free_set & free_clr) == '0));
  a_free_pair_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_place_free_valid && i_exc_free_valid) |-> (i_place_free_slot != i_exc_free_slot));
  a_self_free_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      self_free_valid_r |-> (owner_r[self_free_slot_r] == OWN_PARSE));
  a_free_matches_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      free_r[alloc_slot] |-> (owner_r[alloc_slot] == OWN_FREE));
  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_seg_valid, o_exc_valid, self_free_valid_r}
  ));
  a_outcome_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (frame_end && held) |-> ##PARSE_LATENCY (o_seg_valid || o_exc_valid || self_free_valid_r));
  a_seg_stamp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seg_valid |-> (o_seg.stamp == stamp_t'(i_cycle - stamp_t'(PARSE_LATENCY))));
  a_verdict_with_seg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_verdict_valid == o_seg_valid && (!o_verdict_valid || o_verdict_slot == o_seg.slot));
  a_verdict_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (CSUM_VERDICT_DELAY == PARSE_LATENCY));
  a_seg_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_seg_valid |=> !o_seg_valid);
`endif

endmodule

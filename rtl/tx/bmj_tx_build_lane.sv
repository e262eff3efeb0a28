// Pure ACK lane and stateless RST queue of bmj_tx_build
//
// Pure ACKs and RSTs are built by their own header builder, checksummed and
// written whole into a small lane RAM in arrival order. The head ACK asks the
// output to start exactly OUT_LEAD cycles before stamp + ACK_LATENCY, and an RST
// asks as soon as it is built. A full lane turns the ACK into a control
// request to the scheduler, counted there when it is a required reply, and a
// full RST queue drops the RST. An ACK keeps its own fields and is dropped at
// the head once a frame that already left carried its state, except a
// required reply, which the mux patches instead.
// A duplicate ACK keeps its ACK number and SACK blocks but takes the window
// of a newer frame that already left, so the right edge never moves back.
module bmj_tx_build_lane
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter  int DATA_W   = 256,
    parameter  int OUT_LEAD = 3,
    parameter  int N_LANE   = 8,
    localparam int LANE_W   = $clog2(N_LANE)
) (
    input logic   i_clk,
    input logic   i_rst_n,
    input cfg_t   i_cfg,
    input stamp_t i_cycle,

    input logic i_ack_valid,
    input ack_req_t i_ack,
    input logic i_ack_has_entry,
    input logic [ACKS_W-1:0] i_ack_entry,
    input logic i_rst_valid,
    input rst_req_t i_rst,

    output logic o_ctrl_valid,
    output sched_msg_t o_ctrl,
    output logic o_release_valid,
    output logic [ACKS_W-1:0] o_release_entry,

    input logic [ACKS_DEPTH-1:0] i_sent_valid,
    input logic [ACKS_DEPTH-1:0][ACK_VER_W-1:0] i_sent_version,
    input seq_t [ACKS_DEPTH-1:0] i_sent_ack,
    input logic [ACKS_DEPTH-1:0][15:0] i_sent_wnd,

    output logic o_head_due,
    output logic o_head_drop,
    output logic o_head_rst,
    output logic [HDR_LEN_W-1:0] o_head_len,
    output logic [LANE_W-1:0] o_head_idx,
    output slot_info_t o_head_info,
    input logic i_take,
    input logic i_rd_en,
    input logic [LANE_W-1:0] i_rd_idx,
    output logic [HDR_BYTES*8-1:0] o_rd_data,

    input logic i_barrier_valid,
    input barrier_req_t i_barrier,

    output logic o_stat_rst_drop
);

  localparam int RST_DEPTH = 4;
  localparam int RST_COUNT_W = $clog2(RST_DEPTH + 1);
  localparam int COUNT_W = $clog2(N_LANE + 1);
  localparam logic [7:0] RST_TTL = 8'd64;

  function automatic logic ver_lt(input logic [ACK_VER_W-1:0] a, input logic [ACK_VER_W-1:0] b);
    logic [ACK_VER_W-1:0] diff;
    diff = a - b;
    return diff[ACK_VER_W-1];
  endfunction

  // ACK registered with its table entry
  logic ack_valid_r;
  ack_req_t ack_r;
  logic ack_has_entry_r;
  logic [ACKS_W-1:0] ack_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_valid_r <= 1'b0;
    end else begin
      ack_valid_r <= i_ack_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ack_r <= i_ack;
    ack_has_entry_r <= i_ack_has_entry;
    ack_entry_r <= i_ack_entry;
  end

  // Entries
  logic [N_LANE-1:0] used_r;
  logic [N_LANE-1:0] built_r;
  logic [N_LANE-1:0] timed_r;
  logic [N_LANE-1:0] rst_r;
  logic [N_LANE-1:0] drop_r;
  stamp_t [N_LANE-1:0] due_r;
  conn_id_t [N_LANE-1:0] conn_r;
  logic [N_LANE-1:0][HDR_LEN_W-1:0] len_r;
  logic [N_LANE-1:0][31:0] wire_r;
  logic [N_LANE-1:0][HDR_LEN_W-1:0] tcp_off_r;
  logic [N_LANE-1:0][15:0] sum_r;
  logic [N_LANE-1:0] has_entry_r;
  logic [N_LANE-1:0][ACKS_W-1:0] entry_r;
  logic [N_LANE-1:0] required_r;
  logic [N_LANE-1:0] dupack_r;
  logic [N_LANE-1:0][ACK_VER_W-1:0] version_r;
  seq_t [N_LANE-1:0] ack_field_r;
  logic [N_LANE-1:0][15:0] wnd_r;
  logic [N_LANE-1:0][31:0] tsecr_r;
  tcp_flags_t [N_LANE-1:0] flags_r;
  seq_t [N_LANE-1:0] seq_r;
  logic [N_LANE-1:0][31:0] tsval_r;
  logic [N_LANE-1:0] ts_present_r;
  logic [N_LANE-1:0][2:0] sack_count_r;
  seq_t [N_LANE-1:0] sack_low_r;
  logic [N_LANE-1:0][15:0] sack_strip_r;
  logic [LANE_W-1:0] head_r;
  logic [LANE_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic lane_room;

  assign lane_room = int'(count_r) < N_LANE;

  // RST queue
  logic rst_in_ready;
  logic rst_valid;
  logic rst_pop;
  logic [$bits(rst_req_t)-1:0] rst_bits;
  rst_req_t rst_head;
  logic [RST_COUNT_W-1:0] rst_count;

  bmj_fifo #(
      .WIDTH($bits(rst_req_t)),
      .DEPTH(RST_DEPTH)
  ) u_rst_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rst_valid && rst_in_ready),
      .o_ready(rst_in_ready),
      .i_data (i_rst),
      .o_valid(rst_valid),
      .i_ready(rst_pop),
      .o_data (rst_bits),
      .o_count(rst_count)
  );

  assign rst_head = rst_req_t'(rst_bits);
  assign o_stat_rst_drop = i_rst_valid && !rst_in_ready;

  // Builder input: the ACK goes first, an RST takes a free cycle
  logic ack_enter;
  logic ack_overflow;
  logic build_valid;
  hdr_req_t build_req;

  assign ack_enter = ack_valid_r && lane_room;
  assign ack_overflow = ack_valid_r && !lane_room;
  assign rst_pop = rst_valid && !ack_valid_r && lane_room;
  assign build_valid = ack_enter || rst_pop;

  always_comb begin
    build_req = '0;
    if (ack_valid_r) begin
      build_req.v6 = ack_r.tmpl.v6;
      build_req.remote_mac = ack_r.tmpl.remote_mac;
      build_req.vlan_present = ack_r.tmpl.vlan_present;
      build_req.vlan_tci = ack_r.tmpl.vlan_tci;
      build_req.local_ip = ack_r.tmpl.local_ip;
      build_req.remote_ip = ack_r.tmpl.remote_ip;
      build_req.local_port = ack_r.tmpl.local_port;
      build_req.remote_port = ack_r.tmpl.remote_port;
      build_req.ttl = ack_r.tmpl.ttl;
      build_req.tclass = {ack_r.tmpl.tclass[7:2], IP_ECN_NOT_ECT};
      build_req.flow_label = ack_r.tmpl.flow_label;
      build_req.seq = ack_r.seq;
      build_req.ack = ack_r.ack;
      build_req.flags = ack_r.flags;
      build_req.wnd = ack_r.wnd;
      build_req.ip_id = ack_r.ip_id;
      build_req.ts_present = ack_r.ts_present;
      build_req.tsval = ack_r.tsval;
      build_req.tsecr = ack_r.tsecr;
      build_req.sack_count = ack_r.sack_count;
      build_req.sack = ack_r.sack;
    end else begin
      // The request already holds the sequence, acknowledgment and ACK bit of
      // RFC 9293 section 3.10.7.1
      build_req.v6 = rst_head.tuple.v6;
      build_req.remote_mac = rst_head.remote_mac;
      build_req.vlan_present = rst_head.vlan_present;
      build_req.vlan_tci = rst_head.vlan_tci;
      build_req.local_ip = rst_head.tuple.local_ip;
      build_req.remote_ip = rst_head.tuple.remote_ip;
      build_req.local_port = rst_head.tuple.local_port;
      build_req.remote_port = rst_head.tuple.remote_port;
      build_req.ttl = RST_TTL;
      build_req.seq = rst_head.seq;
      build_req.ack = rst_head.ack_flag ? rst_head.ack : 32'd0;
      build_req.flags.rst = 1'b1;
      build_req.flags.ack = rst_head.ack_flag;
    end
  end

  logic built_valid;
  logic [HDR_BYTES*8-1:0] built_hdr;
  logic [HDR_LEN_W-1:0] built_len;
  logic [HDR_LEN_W-1:0] built_tcp_off;
  logic [15:0] built_sum;
  seq_t built_sack_low;
  logic [15:0] built_sack_strip;
  logic [LANE_W-1:0] built_idx;

  bmj_tx_build_hdr #(
      .TAG_W(LANE_W)
  ) u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_local_mac (i_cfg.local_mac),
      .i_valid     (build_valid),
      .i_req       (build_req),
      .i_tag       (tail_r),
      .o_valid     (built_valid),
      .o_hdr       (built_hdr),
      .o_hdr_len   (built_len),
      .o_tcp_off   (built_tcp_off),
      .o_tcp_sum   (built_sum),
      .o_sack_low  (built_sack_low),
      .o_sack_strip(built_sack_strip),
      .o_tag       (built_idx)
  );

  // Checksum insert and lane write
  logic wr_valid_r;
  logic [LANE_W-1:0] wr_idx_r;
  logic [HDR_BYTES*8-1:0] wr_hdr_r;
  logic [HDR_LEN_W-1:0] wr_len_r;
  logic [HDR_LEN_W-1:0] wr_tcp_off_r;
  logic [15:0] wr_sum_r;
  seq_t wr_sack_low_r;
  logic [15:0] wr_sack_strip_r;
  logic [HDR_BYTES*8-1:0] with_csum;
  logic [15:0] tcp_csum;

  assign tcp_csum = ~built_sum;

  always_comb begin
    with_csum = built_hdr;
    for (int b = 0; b < HDR_BYTES - 1; b++) begin
      if (b == int'(built_tcp_off) + 16) begin
        with_csum[8*b+:8] = tcp_csum[15:8];
        with_csum[8*(b+1)+:8] = tcp_csum[7:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= built_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    wr_idx_r <= built_idx;
    wr_hdr_r <= with_csum;
    wr_len_r <= built_len;
    wr_tcp_off_r <= built_tcp_off;
    wr_sum_r <= built_sum;
    wr_sack_low_r <= built_sack_low;
    wr_sack_strip_r <= built_sack_strip;
  end

  bmj_ram_1r1w #(
      .WIDTH  (HDR_BYTES * 8),
      .DEPTH  (N_LANE),
      .OUT_REG(0)
  ) u_lane_ram (
      .i_clk    (i_clk),
      .i_wr_en  (wr_valid_r),
      .i_wr_addr(wr_idx_r),
      .i_wr_data(wr_hdr_r),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_idx),
      .o_rd_data(o_rd_data)
  );

  // Bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      used_r  <= '0;
      built_r <= '0;
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (build_valid) begin
        used_r[tail_r] <= 1'b1;
        built_r[tail_r] <= 1'b0;
        tail_r <= tail_r + 1'b1;
      end
      if (wr_valid_r) begin
        built_r[wr_idx_r] <= 1'b1;
      end
      if (i_take) begin
        used_r[head_r] <= 1'b0;
        head_r <= head_r + 1'b1;
      end
      if (build_valid && !i_take) begin
        count_r <= count_r + 1'b1;
      end else if (i_take && !build_valid) begin
        count_r <= count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_valid) begin
      timed_r[tail_r] <= ack_enter;
      rst_r[tail_r]   <= !ack_enter;
      drop_r[tail_r]  <= 1'b0;
      due_r[tail_r]   <= ack_r.stamp + stamp_t'(ACK_LATENCY - OUT_LEAD);
      conn_r[tail_r]  <= ack_enter ? ack_r.conn : '0;
      has_entry_r[tail_r] <= ack_enter && ack_has_entry_r;
      entry_r[tail_r] <= ack_entry_r;
      required_r[tail_r] <= ack_enter && ack_r.required;
      dupack_r[tail_r] <= ack_r.dupack;
      version_r[tail_r] <= ack_r.version;
      ack_field_r[tail_r] <= ack_r.ack;
      wnd_r[tail_r] <= ack_r.wnd;
      tsecr_r[tail_r] <= ack_r.tsecr;
      flags_r[tail_r] <= ack_r.flags;
      seq_r[tail_r] <= ack_r.seq;
      tsval_r[tail_r] <= ack_r.tsval;
      ts_present_r[tail_r] <= ack_r.ts_present;
      sack_count_r[tail_r] <= ack_enter ? ack_r.sack_count : 3'd0;
    end
    if (wr_valid_r) begin
      len_r[wr_idx_r] <= wr_len_r;
      wire_r[wr_idx_r] <= 32'(16'(wr_len_r) + 16'(bmj_tx_sched_pkg::WIRE_EXTRA_BYTES)) *
          32'(bmj_tx_sched_pkg::wire_q16_per_byte(DATA_W));
      tcp_off_r[wr_idx_r] <= wr_tcp_off_r;
      sum_r[wr_idx_r] <= wr_sum_r;
      sack_low_r[wr_idx_r] <= wr_sack_low_r;
      sack_strip_r[wr_idx_r] <= wr_sack_strip_r;
    end
    if (i_barrier_valid) begin
      for (int i = 0; i < N_LANE; i++) begin
        if (used_r[i] && timed_r[i] && conn_r[i] == i_barrier.conn) begin
          drop_r[i] <= 1'b1;
        end
      end
    end
  end

  // Head verdict against what already left, one cycle behind the head. A
  // duplicate ACK goes stale on a higher ACK number, any other ACK on the same
  // or a newer version.
  logic stale_r;
  logic [LANE_W-1:0] stale_idx_r;
  logic head_stale;
  logic head_wnd_behind;
  logic wnd_behind_r;
  logic [15:0] wnd_sent_r;

  always_comb begin
    logic [ACKS_W-1:0] e;
    e = entry_r[head_r];
    head_stale = has_entry_r[head_r] && !required_r[head_r] && i_sent_valid[e] &&
        (dupack_r[head_r] ? seq_lt(ack_field_r[head_r], i_sent_ack[e]) :
         !ver_lt(i_sent_version[e], version_r[head_r]));
    head_wnd_behind = has_entry_r[head_r] && !required_r[head_r] && dupack_r[head_r] &&
        i_sent_valid[e] && ver_lt(version_r[head_r], i_sent_version[e]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stale_r <= 1'b0;
      stale_idx_r <= '0;
      wnd_behind_r <= 1'b0;
    end else begin
      stale_r <= head_stale;
      stale_idx_r <= head_r;
      wnd_behind_r <= head_wnd_behind;
    end
  end

  always_ff @(posedge i_clk) begin
    wnd_sent_r <= i_sent_wnd[entry_r[head_r]];
  end

  // Head release. An ACK that is already late leaves at once.
  stamp_t wait_left;
  logic verdict_ready;

  assign wait_left = due_r[head_r] - i_cycle;
  assign verdict_ready = stale_idx_r == head_r;
  assign o_head_due = used_r[head_r] && built_r[head_r] && (!timed_r[head_r] || (verdict_ready &&
      (drop_r[head_r] || stale_r || wait_left == '0 || wait_left[STAMP_W-1])));
  assign o_head_drop = drop_r[head_r] || (timed_r[head_r] && stale_r);
  assign o_head_rst = rst_r[head_r];
  assign o_head_len = len_r[head_r];
  assign o_head_idx = head_r;

  always_comb begin
    o_head_info = '0;
    o_head_info.conn = conn_r[head_r];
    o_head_info.frame_len = FRAME_LEN_W'(len_r[head_r]);
    o_head_info.wire_q16 = wire_r[head_r];
    o_head_info.hdr_len = len_r[head_r];
    o_head_info.tcp_off = tcp_off_r[head_r];
    o_head_info.hdr_sum = sum_r[head_r];
    o_head_info.ts_present = ts_present_r[head_r];
    o_head_info.sack_count = sack_count_r[head_r];
    o_head_info.sack_low = sack_low_r[head_r];
    o_head_info.sack_strip = sack_strip_r[head_r];
    o_head_info.ack = ack_field_r[head_r];
    o_head_info.wnd = wnd_r[head_r];
    o_head_info.tsecr = tsecr_r[head_r];
    o_head_info.flags = flags_r[head_r];
    o_head_info.version = version_r[head_r];
    o_head_info.has_entry = timed_r[head_r] && has_entry_r[head_r];
    o_head_info.entry = entry_r[head_r];
    o_head_info.patchable = timed_r[head_r] && has_entry_r[head_r] && required_r[head_r];
    o_head_info.seq = seq_r[head_r];
    o_head_info.tsval = tsval_r[head_r];
    o_head_info.at_edge = timed_r[head_r] && has_entry_r[head_r];
    o_head_info.move_wnd = timed_r[head_r] && wnd_behind_r;
    o_head_info.wnd_now = wnd_sent_r;
  end

  // An ACK turned into a control request gives its table reference back
  assign o_release_valid = ack_overflow && ack_has_entry_r;
  assign o_release_entry = ack_entry_r;

  // Lane full: the ACK becomes a control request. The scheduler merges
  // ordinary ACKs into one bit and counts required replies, each of which
  // must leave as a frame of its own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ctrl_valid <= 1'b0;
    end else begin
      o_ctrl_valid <= ack_overflow;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ctrl <= '0;
    o_ctrl.op <= SM_CTRL;
    o_ctrl.conn <= ack_r.conn;
    o_ctrl.inc <= ack_r.tmpl.inc;
    o_ctrl.ctrl.ack <= !ack_r.required;
    o_ctrl.ctrl.dupacks[0] <= ack_r.required;
  end

  // Checks
`ifndef SYNTHESIS
  a_take_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_head_due);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= N_LANE);
  a_rst_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rst_count) <= RST_DEPTH);
  a_built_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_valid_r |-> used_r[wr_idx_r]);
`endif

endmodule

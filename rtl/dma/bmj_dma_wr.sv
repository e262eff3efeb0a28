// DMA write engine: burst split, source fetch and in-order responses per queue
//
// One request is accepted per cycle, round robin over the queues, and goes to
// two independent walkers. The address walker issues the bursts with the
// queue index as AWID, so responses of one queue return in order. The data
// walker reads the frame buffer or the inline entry, rotates it to the host
// alignment and streams W beats through a small FIFO that absorbs wready.
// Once the last source beat of a request has been read, a source-done event
// with its user field tells the client that its frame slot may be reused.
module bmj_dma_wr
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_WBURST = 128,
    parameter int N_WRQ = 4,
    parameter int FB_ADDR_W = 11,
    localparam int KEEP_W = DATA_W / 8,
    localparam int OUTSTANDING_W = $clog2(N_WBURST + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client requests and responses
    input  logic         [N_WRQ-1:0] i_wr_valid,
    output logic         [N_WRQ-1:0] o_wr_ready,
    input  dma_wr_req_t  [N_WRQ-1:0] i_wr_req,
    output logic         [N_WRQ-1:0] o_wrr_valid,
    output dma_wr_resp_t             o_wrr,
    output logic         [N_WRQ-1:0] o_src_valid,
    output logic         [      7:0] o_src_user,

    // Frame buffer read port, two-cycle latency
    output logic                 o_fb_rd_en,
    output logic [FB_ADDR_W-1:0] o_fb_rd_addr,
    input  logic [   DATA_W-1:0] i_fb_rd_data,

    // AXI4 write channels
    output logic [AXI_ID_W-1:0] o_m_awid,
    output logic [        63:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [  DATA_W-1:0] o_m_wdata,
    output logic [  KEEP_W-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    input  logic [AXI_ID_W-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,

    // Bursts issued and not yet answered
    output logic [OUTSTANDING_W-1:0] o_bursts_used
);

  // FIFO counts and ready flags stay open where the depth covers the worst case
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int LANE_W = $clog2(KEEP_W);
  localparam int BEAT_ADDR_W = HOST_ADDR_W - LANE_W;
  localparam int BEATS_W = 18 - LANE_W;
  localparam int BURST_MAX = 256 / (DATA_W / 8);
  localparam int BURST_W = $clog2(BURST_MAX);
  localparam int PAGE_BEATS = 4096 / KEEP_W;
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int Q_W = width_of(N_WRQ);
  localparam int SLOT_BEAT_W = FB_ADDR_W - SLOT_W;
  localparam int INLINE_BEATS = 256 / DATA_W;
  localparam int INLINE_W = width_of(INLINE_BEATS);
  localparam int CMD_DEPTH = 4;
  localparam int RESP_DEPTH = N_WBURST;
  localparam int WBUF_DEPTH = 8;
  localparam int WBUF_COUNT_W = $clog2(WBUF_DEPTH + 1);
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef struct packed {
    logic [Q_W-1:0]         q;
    logic [BEAT_ADDR_W-1:0] addr;
    logic [BEATS_W-1:0]     beats;
  } awcmd_t;

  typedef struct packed {
    logic [Q_W-1:0]         q;
    logic [7:0]             user;
    logic                   src_inline;
    logic [SLOT_W-1:0]      slot;
    logic [SLOT_BEAT_W-1:0] src_beat;
    logic [BEATS_W-1:0]     src_beats;
    logic [BEATS_W-1:0]     dst_beats;
    logic                   lead;
    logic [LANE_W-1:0]      rot;
    logic [LANE_W-1:0]      first_lane;
    logic [LANE_W-1:0]      last_lane;
    logic [PAGE_W-1:0]      page_beat;
    logic [255:0]           inline_data;
  } wcmd_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic              last;
  } wbeat_t;

  logic run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  // Request intake
  logic [N_WRQ-1:0] user_ready;
  logic awcmd_ready;
  logic wcmd_ready;
  logic [N_WRQ-1:0] intake_req;
  logic intake;
  logic [N_WRQ-1:0] intake_grant;
  logic [Q_W-1:0] intake_q;
  dma_wr_req_t req;
  awcmd_t awcmd_in;
  wcmd_t wcmd_in;

  assign intake_req = i_wr_valid & user_ready & {N_WRQ{run_r && awcmd_ready && wcmd_ready}};
  assign o_wr_ready = intake_grant & {N_WRQ{intake}};
  assign req = i_wr_req[intake_q];

  bmj_rr_arb #(
      .N(N_WRQ)
  ) u_intake_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (intake_req),
      .i_advance  (intake),
      .o_valid    (intake),
      .o_grant    (intake_grant),
      .o_grant_idx(intake_q)
  );

  always_comb begin
    logic [LANE_W-1:0] src_lane;
    logic [LANE_W-1:0] dst_lane;
    logic [17:0] src_end;
    logic [17:0] dst_end;

    src_lane = req.src_inline ? '0 : req.fb_off[LANE_W-1:0];
    dst_lane = req.addr[LANE_W-1:0];
    src_end = 18'(src_lane) + 18'(req.len) + 18'(KEEP_W - 1);
    dst_end = 18'(dst_lane) + 18'(req.len) + 18'(KEEP_W - 1);

    awcmd_in.q = intake_q;
    awcmd_in.addr = req.addr[HOST_ADDR_W-1:LANE_W];
    awcmd_in.beats = dst_end[17:LANE_W];

    wcmd_in.q = intake_q;
    wcmd_in.user = req.user;
    wcmd_in.src_inline = req.src_inline;
    wcmd_in.slot = req.fb_slot;
    wcmd_in.src_beat = req.src_inline ? '0 : SLOT_BEAT_W'(req.fb_off[10:LANE_W]);
    wcmd_in.src_beats = src_end[17:LANE_W];
    wcmd_in.dst_beats = dst_end[17:LANE_W];
    wcmd_in.lead = (src_lane > dst_lane);
    wcmd_in.rot = dst_lane - src_lane;
    wcmd_in.first_lane = dst_lane;
    wcmd_in.last_lane = dst_end[LANE_W-1:0];
    wcmd_in.page_beat = req.addr[LANE_W+:PAGE_W];
    wcmd_in.inline_data = req.inline_data;
  end

  // Address walker
  logic awcmd_valid;
  logic awcmd_pop;
  awcmd_t awcmd_head;
  logic aw_active_r;
  logic [Q_W-1:0] aw_q_r;
  logic [BEAT_ADDR_W-1:0] aw_addr_r;
  logic [BEATS_W-1:0] aw_left_r;
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic aw_free;
  logic aw_issue;
  logic aw_issue_last;
  logic [PAGE_W:0] to_page;
  logic [BURST_W:0] aw_len;
  logic b_accept;
  logic b_valid_r;

  bmj_fifo #(
      .WIDTH($bits(awcmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_awcmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(intake),
      .o_ready(awcmd_ready),
      .i_data (awcmd_in),
      .o_valid(awcmd_valid),
      .i_ready(awcmd_pop),
      .o_data (awcmd_head),
      .o_count()
  );

  assign awcmd_pop = awcmd_valid && !aw_active_r;
  assign aw_free = !o_m_awvalid || i_m_awready;
  assign aw_issue = aw_active_r && aw_free && (int'(outstanding_r) < N_WBURST);
  assign to_page = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(aw_addr_r[PAGE_W-1:0]);
  assign aw_issue_last = (aw_left_r == BEATS_W'(aw_len));

  always_comb begin
    aw_len = (BURST_W + 1)'(BURST_MAX);
    if (to_page < (PAGE_W + 1)'(aw_len)) begin
      aw_len = to_page[BURST_W:0];
    end
    if (aw_left_r < BEATS_W'(aw_len)) begin
      aw_len = aw_left_r[BURST_W:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_active_r <= 1'b0;
    end else if (awcmd_pop) begin
      aw_active_r <= 1'b1;
    end else if (aw_issue && aw_issue_last) begin
      aw_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (awcmd_pop) begin
      aw_q_r <= awcmd_head.q;
      aw_addr_r <= awcmd_head.addr;
      aw_left_r <= awcmd_head.beats;
    end else if (aw_issue) begin
      aw_addr_r <= aw_addr_r + BEAT_ADDR_W'(aw_len);
      aw_left_r <= aw_left_r - BEATS_W'(aw_len);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_awvalid   <= 1'b0;
      outstanding_r <= '0;
    end else begin
      if (aw_free) begin
        o_m_awvalid <= aw_issue;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(aw_issue) - OUTSTANDING_W'(b_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_issue) begin
      o_m_awid   <= AXI_ID_W'(aw_q_r);
      o_m_awaddr <= {aw_addr_r, {LANE_W{1'b0}}};
      o_m_awlen  <= 8'(aw_len - 1'b1);
    end
  end

  assign o_bursts_used = outstanding_r;

  assign o_m_awsize  = 3'(LANE_W);
  assign o_m_awburst = BURST_INCR;

  // Responses, in order per queue because the AWID is the queue
  logic [N_WRQ-1:0] bq_valid;
  logic [N_WRQ-1:0] bq_head;
  logic [N_WRQ-1:0] bq_pop;
  logic [N_WRQ-1:0] user_valid;
  logic [N_WRQ-1:0] user_pop;
  logic [N_WRQ-1:0][7:0] user_head;
  logic [N_WRQ-1:0] err_acc_r;
  logic [Q_W-1:0] b_q_r;
  logic b_err_r;

  assign o_m_bready = run_r;
  assign b_accept   = i_m_bvalid && o_m_bready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= b_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    b_q_r   <= Q_W'(i_m_bid);
    b_err_r <= i_m_bresp[1];
  end

  for (genvar q = 0; q < N_WRQ; q++) begin : g_queue
    assign bq_pop[q]   = b_valid_r && (b_q_r == Q_W'(q));
    assign user_pop[q] = bq_pop[q] && bq_head[q];

    bmj_fifo #(
        .WIDTH(1),
        .DEPTH(N_WBURST)
    ) u_burst (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(aw_issue && (aw_q_r == Q_W'(q))),
        .o_ready(),
        .i_data (aw_issue_last),
        .o_valid(bq_valid[q]),
        .i_ready(bq_pop[q]),
        .o_data (bq_head[q]),
        .o_count()
    );

    bmj_fifo #(
        .WIDTH(8),
        .DEPTH(RESP_DEPTH)
    ) u_user (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(intake && intake_grant[q]),
        .o_ready(user_ready[q]),
        .i_data (i_wr_req[q].user),
        .o_valid(user_valid[q]),
        .i_ready(user_pop[q]),
        .o_data (user_head[q]),
        .o_count()
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_acc_r   <= '0;
      o_wrr_valid <= '0;
    end else begin
      o_wrr_valid <= user_pop;
      if (b_valid_r) begin
        err_acc_r[b_q_r] <= bq_head[b_q_r] ? 1'b0 : (err_acc_r[b_q_r] || b_err_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_wrr.err  <= err_acc_r[b_q_r] || b_err_r;
    o_wrr.user <= user_head[b_q_r];
  end

  // Data walker
  logic wcmd_valid;
  logic wcmd_pop;
  wcmd_t wcmd;
  logic [BEATS_W-1:0] reads_done_r;
  logic [BEATS_W-1:0] emits_done_r;
  logic [BURST_W-1:0] burst_beat_r;
  logic [WBUF_COUNT_W-1:0] wbuf_count;
  logic step;
  logic step_read;
  logic step_emit;
  logic step_end;
  logic step_first;
  logic step_last;
  logic step_wlast;
  logic [PAGE_W-1:0] step_page_beat;
  logic w1_valid_r;
  logic w1_emit_r;
  logic w2_valid_r;
  logic w2_emit_r;

  bmj_fifo #(
      .WIDTH($bits(wcmd_t)),
      .DEPTH(CMD_DEPTH)
  ) u_wcmd (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(intake),
      .o_ready(wcmd_ready),
      .i_data (wcmd_in),
      .o_valid(wcmd_valid),
      .i_ready(wcmd_pop),
      .o_data (wcmd),
      .o_count()
  );

  // A step may start only if its beat will find room in the W buffer after
  // the two steps already in the fetch pipeline
  assign step = wcmd_valid &&
      (int'(wbuf_count) + int'(w1_valid_r && w1_emit_r) + int'(w2_valid_r && w2_emit_r) <
       WBUF_DEPTH);
  assign step_read = (reads_done_r < wcmd.src_beats);
  assign step_emit = (!wcmd.lead || (reads_done_r != '0)) && (emits_done_r < wcmd.dst_beats);
  assign step_first = (emits_done_r == '0);
  assign step_last = (emits_done_r + 1'b1 == wcmd.dst_beats);
  assign step_end = (!step_read || (reads_done_r + 1'b1 == wcmd.src_beats)) &&
      (step_emit ? step_last : (emits_done_r == wcmd.dst_beats));
  assign step_page_beat = wcmd.page_beat + PAGE_W'(emits_done_r);
  assign step_wlast = step_last || (burst_beat_r == BURST_W'(BURST_MAX - 1)) ||
      (step_page_beat == PAGE_W'(PAGE_BEATS - 1));
  assign wcmd_pop = step && step_end;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_done_r <= '0;
      emits_done_r <= '0;
      burst_beat_r <= '0;
    end else if (step) begin
      if (step_end) begin
        reads_done_r <= '0;
        emits_done_r <= '0;
      end else begin
        reads_done_r <= reads_done_r + BEATS_W'(step_read);
        emits_done_r <= emits_done_r + BEATS_W'(step_emit);
      end
      if (step_emit) begin
        burst_beat_r <= step_wlast ? '0 : burst_beat_r + 1'b1;
      end
    end
  end

  assign o_fb_rd_en   = step && step_read && !wcmd.src_inline;
  assign o_fb_rd_addr = {wcmd.slot, wcmd.src_beat + SLOT_BEAT_W'(reads_done_r)};

  // Fetch pipeline
  logic              w1_read_r;
  logic              w1_inline_r;
  logic [DATA_W-1:0] w1_inline_beat_r;
  logic [LANE_W-1:0] w1_rot_r;
  logic [KEEP_W-1:0] w1_strb_r;
  logic              w1_wlast_r;
  logic              w1_end_r;
  logic [Q_W-1:0]    w1_q_r;
  logic [7:0]        w1_user_r;
  logic              w2_read_r;
  logic              w2_inline_r;
  logic [DATA_W-1:0] w2_inline_beat_r;
  logic [LANE_W-1:0] w2_rot_r;
  logic [KEEP_W-1:0] w2_strb_r;
  logic              w2_wlast_r;
  logic              w2_end_r;
  logic [Q_W-1:0]    w2_q_r;
  logic [7:0]        w2_user_r;
  logic [DATA_W-1:0] inline_beat;
  logic [KEEP_W-1:0] step_strb;

  if (INLINE_BEATS > 1) begin : g_inline_multi
    assign inline_beat = wcmd.inline_data[reads_done_r[INLINE_W-1:0]*DATA_W+:DATA_W];
  end else begin : g_inline_one
    assign inline_beat = wcmd.inline_data[DATA_W-1:0];
  end

  always_comb begin
    step_strb = '1;
    if (step_first) begin
      step_strb = step_strb & ({KEEP_W{1'b1}} << wcmd.first_lane);
    end
    if (step_last) begin
      step_strb = step_strb & ({KEEP_W{1'b1}} >> (LANE_W'(KEEP_W - 1) - wcmd.last_lane));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= step;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_emit_r <= step_emit;
    w1_read_r <= step_read;
    w1_inline_r <= wcmd.src_inline;
    w1_inline_beat_r <= inline_beat;
    w1_rot_r <= wcmd.rot;
    w1_strb_r <= step_strb;
    w1_wlast_r <= step_wlast;
    w1_end_r <= step_end;
    w1_q_r <= wcmd.q;
    w1_user_r <= wcmd.user;
    w2_emit_r <= w1_emit_r;
    w2_read_r <= w1_read_r;
    w2_inline_r <= w1_inline_r;
    w2_inline_beat_r <= w1_inline_beat_r;
    w2_rot_r <= w1_rot_r;
    w2_strb_r <= w1_strb_r;
    w2_wlast_r <= w1_wlast_r;
    w2_end_r <= w1_end_r;
    w2_q_r <= w1_q_r;
    w2_user_r <= w1_user_r;
  end

  logic [DATA_W-1:0] cur;
  logic [DATA_W-1:0] prev_r;
  wbeat_t wbeat_in;
  wbeat_t wbeat_out;
  logic wbuf_valid;

  assign cur = w2_inline_r ? w2_inline_beat_r : i_fb_rd_data;

  bmj_dma_align #(
      .DATA_W(DATA_W)
  ) u_align (
      .i_cur (cur),
      .i_prev(prev_r),
      .i_rot (w2_rot_r),
      .o_data(wbeat_in.data)
  );

  assign wbeat_in.strb = w2_strb_r;
  assign wbeat_in.last = w2_wlast_r;

  always_ff @(posedge i_clk) begin
    if (w2_valid_r && w2_read_r) begin
      prev_r <= cur;
    end
  end

  bmj_fifo #(
      .WIDTH($bits(wbeat_t)),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w2_valid_r && w2_emit_r),
      .o_ready(),
      .i_data (wbeat_in),
      .o_valid(wbuf_valid),
      .i_ready(i_m_wready),
      .o_data (wbeat_out),
      .o_count(wbuf_count)
  );

  // Source done, one cycle after the last frame buffer beat has arrived
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_src_valid <= '0;
    end else begin
      for (int q = 0; q < N_WRQ; q++) begin
        o_src_valid[q] <= w2_valid_r && w2_end_r && (w2_q_r == Q_W'(q));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_src_user <= w2_user_r;
  end

  assign o_m_wvalid = wbuf_valid;
  assign o_m_wdata  = wbeat_out.data;
  assign o_m_wstrb  = wbeat_out.strb;
  assign o_m_wlast  = wbeat_out.last;

  // Checks
`ifndef SYNTHESIS
  for (genvar q = 0; q < N_WRQ; q++) begin : g_req_check
    a_req_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_ready[q] |-> (i_wr_req[q].len != '0));
    a_req_inline_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (o_wr_ready[q] && i_wr_req[q].src_inline) |-> (i_wr_req[q].len <= 16'd32));
    a_b_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bq_pop[q] |-> bq_valid[q]);
    a_user_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) user_pop[q] |-> user_valid[q]);
  end

  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> (int'(i_m_bid) < N_WRQ));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(outstanding_r) <= N_WBURST);
  a_b_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) b_valid_r |-> (outstanding_r != '0));
  a_wbuf_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w2_valid_r && w2_emit_r) |-> (int'(wbuf_count) < WBUF_DEPTH));
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_awvalid && !i_m_awready) |=> (o_m_awvalid && $stable(
      o_m_awaddr
  ) && $stable(
      o_m_awid
  ) && $stable(
      o_m_awlen
  )));
  a_aw_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> (o_m_awlen < 8'(BURST_MAX)));
  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> ((13'(o_m_awaddr[11:0]) + ((13'(o_m_awlen) + 1'b1) << LANE_W)) <= 13'd4096));
  a_src_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_src_valid));
  a_w_strb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_m_wvalid |-> (o_m_wstrb != '0));
`endif

endmodule

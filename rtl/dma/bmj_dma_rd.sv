// DMA read engine: burst split, read tags and in-order return per queue
//
// Each queue owns one request being split; the queues take turns issuing one
// burst per cycle, and every burst holds a read tag (its ARID) and eight beats
// of the reorder RAM. Read data is written at {tag, beat} as it arrives in any
// order, and each queue walks its own bursts in issue order, rotating the
// bytes to the client's offset and freeing each tag when its last beat is read.
module bmj_dma_rd
  import bmj_pkg::*;
#(
    parameter  int DATA_W = 256,
    parameter  int N_RTAG = 64,
    parameter  int N_RDQ  = 3,
    localparam int KEEP_W = DATA_W / 8,
    localparam int TAG_USED_W = $clog2(N_RTAG + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Client requests and data
    input  logic         [ N_RDQ-1:0] i_rd_valid,
    output logic         [ N_RDQ-1:0] o_rd_ready,
    input  dma_rd_req_t  [ N_RDQ-1:0] i_rd_req,
    output logic         [ N_RDQ-1:0] o_rdd_valid,
    output logic         [DATA_W-1:0] o_rdd_data,
    output logic         [KEEP_W-1:0] o_rdd_keep,
    output dma_rd_meta_t              o_rdd_meta,

    // AXI4 read channels
    output logic [AXI_ID_W-1:0] o_m_arid,
    output logic [        63:0] o_m_araddr,
    output logic [         7:0] o_m_arlen,
    output logic [         2:0] o_m_arsize,
    output logic [         1:0] o_m_arburst,
    output logic                o_m_arvalid,
    input  logic                i_m_arready,
    input  logic [AXI_ID_W-1:0] i_m_rid,
    input  logic [  DATA_W-1:0] i_m_rdata,
    input  logic [         1:0] i_m_rresp,
    input  logic                i_m_rlast,
    input  logic                i_m_rvalid,
    output logic                o_m_rready,

    // Tags issued and not yet back on the free list
    output logic [TAG_USED_W-1:0] o_tags_used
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
  localparam int TAG_W = width_of(N_RTAG);
  localparam int TAG_COUNT_W = $clog2(N_RTAG + 1);
  localparam int ROB_DEPTH = N_RTAG * BURST_MAX;
  localparam int ROB_ADDR_W = TAG_W + BURST_W;
  localparam int Q_W = width_of(N_RDQ);
  localparam int RQ_DEPTH = 16;
  localparam int RQ_W = $clog2(RQ_DEPTH);
  localparam logic [1:0] BURST_INCR = 2'b01;

  // Request as the delivery side needs it
  typedef struct packed {
    logic [BEATS_W-1:0] src_beats;
    logic [BEATS_W-1:0] dst_beats;
    logic               lead;
    logic [LANE_W-1:0]  rot;
    logic [LANE_W-1:0]  first_lane;
    logic [LANE_W-1:0]  last_lane;
    logic [7:0]         user;
  } rinfo_t;

  typedef struct packed {
    logic [TAG_W-1:0]   tag;
    logic [BURST_W-1:0] len_m1;
  } burst_t;

  logic run_r;
  logic tags_ready_r;
  logic [TAG_W-1:0] tag_init_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      tags_ready_r <= 1'b0;
      tag_init_r <= '0;
    end else begin
      run_r <= 1'b1;
      if (!tags_ready_r) begin
        tag_init_r <= tag_init_r + 1'b1;
        if (int'(tag_init_r) == N_RTAG - 1) begin
          tags_ready_r <= 1'b1;
        end
      end
    end
  end

  // Free tags, filled once after reset
  logic tag_push;
  logic [TAG_W-1:0] tag_push_data;
  logic tag_avail;
  logic tag_pop;
  logic [TAG_W-1:0] tag_head;
  logic [TAG_COUNT_W-1:0] tag_free_count;
  logic release_valid;
  logic [TAG_W-1:0] release_tag;
  logic clear_valid_r;
  logic [TAG_W-1:0] clear_tag_r;

  assign tag_push = !tags_ready_r || clear_valid_r;
  assign tag_push_data = !tags_ready_r ? tag_init_r : clear_tag_r;

  bmj_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(N_RTAG)
  ) u_tag_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(tag_push),
      .o_ready(),
      .i_data (tag_push_data),
      .o_valid(tag_avail),
      .i_ready(tag_pop),
      .o_data (tag_head),
      .o_count(tag_free_count)
  );

  // Request intake
  logic [N_RDQ-1:0] split_valid_r;
  logic [N_RDQ-1:0] rinfo_ready;
  logic [N_RDQ-1:0] accept;
  rinfo_t [N_RDQ-1:0] rinfo_in;
  logic [N_RDQ-1:0][BEAT_ADDR_W-1:0] split_addr_r;
  logic [N_RDQ-1:0][BEATS_W-1:0] split_left_r;

  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      logic [LANE_W-1:0] src_lane;
      logic [LANE_W-1:0] dst_lane;
      logic [17:0] src_end;
      logic [17:0] dst_end;
      logic [LANE_W-1:0] last_lane;

      src_lane = i_rd_req[q].addr[LANE_W-1:0];
      dst_lane = i_rd_req[q].dst_off[LANE_W-1:0];
      src_end = 18'(src_lane) + 18'(i_rd_req[q].len) + 18'(KEEP_W - 1);
      dst_end = 18'(dst_lane) + 18'(i_rd_req[q].len) + 18'(KEEP_W - 1);
      last_lane = dst_end[LANE_W-1:0];

      o_rd_ready[q] = tags_ready_r && !split_valid_r[q] && rinfo_ready[q];
      accept[q] = i_rd_valid[q] && o_rd_ready[q];
      rinfo_in[q].src_beats = src_end[17:LANE_W];
      rinfo_in[q].dst_beats = dst_end[17:LANE_W];
      rinfo_in[q].lead = (src_lane > dst_lane);
      rinfo_in[q].rot = dst_lane - src_lane;
      rinfo_in[q].first_lane = dst_lane;
      rinfo_in[q].last_lane = last_lane;
      rinfo_in[q].user = i_rd_req[q].user;
    end
  end

  // Burst split
  logic [N_RDQ-1:0] split_req;
  logic split_any;
  logic [N_RDQ-1:0] split_grant;
  logic [Q_W-1:0] split_q;
  logic ar_free;
  logic issue;
  logic [BEAT_ADDR_W-1:0] issue_addr;
  logic [N_RDQ-1:0][BURST_W:0] split_len;
  logic [BURST_W:0] issue_len;

  assign ar_free = !o_m_arvalid || i_m_arready;
  assign split_req = split_valid_r & {N_RDQ{tag_avail && ar_free}};
  assign issue = split_any;
  assign tag_pop = issue;
  assign issue_addr = split_addr_r[split_q];
  assign issue_len = split_len[split_q];

  // Each queue's next burst length is formed before the grant picks a queue
  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      logic [PAGE_W:0] to_page;

      to_page = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(split_addr_r[q][PAGE_W-1:0]);
      split_len[q] = (BURST_W + 1)'(BURST_MAX);
      if (to_page < (PAGE_W + 1)'(split_len[q])) begin
        split_len[q] = to_page[BURST_W:0];
      end
      if (split_left_r[q] < BEATS_W'(split_len[q])) begin
        split_len[q] = split_left_r[q][BURST_W:0];
      end
    end
  end

  bmj_rr_arb #(
      .N(N_RDQ)
  ) u_split_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (split_req),
      .i_advance  (issue),
      .o_valid    (split_any),
      .o_grant    (split_grant),
      .o_grant_idx(split_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_valid_r <= '0;
    end else begin
      for (int q = 0; q < N_RDQ; q++) begin
        if (accept[q]) begin
          split_valid_r[q] <= 1'b1;
        end else if (split_grant[q] && (split_left_r[q] == BEATS_W'(split_len[q]))) begin
          split_valid_r[q] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < N_RDQ; q++) begin
      if (accept[q]) begin
        split_addr_r[q] <= i_rd_req[q].addr[HOST_ADDR_W-1:LANE_W];
        split_left_r[q] <= rinfo_in[q].src_beats;
      end else if (split_grant[q]) begin
        split_addr_r[q] <= split_addr_r[q] + BEAT_ADDR_W'(split_len[q]);
        split_left_r[q] <= split_left_r[q] - BEATS_W'(split_len[q]);
      end
    end
  end

  // Address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_m_arvalid <= 1'b0;
    end else if (ar_free) begin
      o_m_arvalid <= issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      o_m_arid   <= AXI_ID_W'(tag_head);
      o_m_araddr <= {issue_addr, {LANE_W{1'b0}}};
      o_m_arlen  <= 8'(issue_len - 1'b1);
    end
  end

  assign o_m_arsize  = 3'(LANE_W);
  assign o_m_arburst = BURST_INCR;

  // Per-queue request and burst order
  logic   [N_RDQ-1:0] rinfo_valid;
  logic   [N_RDQ-1:0] rinfo_pop;
  rinfo_t [N_RDQ-1:0] rinfo_head;
  logic   [N_RDQ-1:0] rinfo_after_reads;
  logic   [N_RDQ-1:0][RQ_W:0] rinfo_count;
  logic   [N_RDQ-1:0] burst_valid;
  logic   [N_RDQ-1:0] burst_pop;
  burst_t [N_RDQ-1:0] burst_head;
  burst_t [N_RDQ-1:0] burst_after;
  logic   [N_RDQ-1:0][TAG_COUNT_W-1:0] burst_count;

  function automatic logic [TAG_W-1:0] next_slot(input logic [TAG_W-1:0] slot);
    return (int'(slot) == N_RTAG - 1) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [RQ_W-1:0] next_entry(input logic [RQ_W-1:0] entry);
    return (int'(entry) == RQ_DEPTH - 1) ? '0 : entry + 1'b1;
  endfunction

  for (genvar q = 0; q < N_RDQ; q++) begin : g_queue
    burst_t burst_in;
    rinfo_t rinfo_mem_r[RQ_DEPTH];
    logic [RQ_W-1:0] rinfo_wr_ptr_r;
    logic [RQ_W-1:0] rinfo_rd_ptr_r;
    logic [RQ_W:0] rinfo_count_r;
    logic rinfo_valid_r;
    burst_t burst_mem_r[N_RTAG];
    logic [TAG_W-1:0] burst_wr_ptr_r;
    logic [TAG_W-1:0] burst_rd_ptr_r;
    logic [TAG_COUNT_W-1:0] burst_count_r;

    assign burst_in.tag = tag_head;
    assign burst_in.len_m1 = BURST_W'(split_len[q] - 1'b1);

    // Requests in order, read at the head and at the entry behind it
    always_ff @(posedge i_clk) begin
      if (accept[q]) begin
        rinfo_mem_r[rinfo_wr_ptr_r] <= rinfo_in[q];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rinfo_wr_ptr_r <= '0;
        rinfo_rd_ptr_r <= '0;
        rinfo_count_r <= '0;
        rinfo_valid_r <= 1'b0;
      end else begin
        if (accept[q]) begin
          rinfo_wr_ptr_r <= next_entry(rinfo_wr_ptr_r);
        end
        if (rinfo_pop[q]) begin
          rinfo_rd_ptr_r <= next_entry(rinfo_rd_ptr_r);
        end
        rinfo_count_r <= rinfo_count_r + (RQ_W + 1)'(accept[q]) - (RQ_W + 1)'(rinfo_pop[q]);
        rinfo_valid_r <= accept[q] || (rinfo_count_r > (RQ_W + 1)'(1)) ||
            (rinfo_valid_r && !rinfo_pop[q]);
      end
    end

    assign rinfo_ready[q] = (rinfo_count_r != (RQ_W + 1)'(RQ_DEPTH));
    assign rinfo_valid[q] = rinfo_valid_r;
    assign rinfo_head[q] = rinfo_mem_r[rinfo_rd_ptr_r];
    assign rinfo_after_reads[q] = (rinfo_mem_r[next_entry(rinfo_rd_ptr_r)].src_beats != '0);
    assign rinfo_count[q] = rinfo_count_r;

    // Burst order, read at the head and at the entry behind it. A queue never
    // holds more bursts than there are tags, so a push always finds room.
    always_ff @(posedge i_clk) begin
      if (split_grant[q]) begin
        burst_mem_r[burst_wr_ptr_r] <= burst_in;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        burst_wr_ptr_r <= '0;
        burst_rd_ptr_r <= '0;
        burst_count_r <= '0;
      end else begin
        if (split_grant[q]) begin
          burst_wr_ptr_r <= next_slot(burst_wr_ptr_r);
        end
        if (burst_pop[q]) begin
          burst_rd_ptr_r <= next_slot(burst_rd_ptr_r);
        end
        burst_count_r <= burst_count_r + TAG_COUNT_W'(split_grant[q]) - TAG_COUNT_W'(burst_pop[q]);
      end
    end

    assign burst_valid[q] = (burst_count_r != '0);
    assign burst_head[q] = burst_mem_r[burst_rd_ptr_r];
    assign burst_after[q] = burst_mem_r[next_slot(burst_rd_ptr_r)];
    assign burst_count[q] = burst_count_r;
  end

  // Read data capture
  logic                  r_valid_r;
  logic [  AXI_ID_W-1:0] r_id_r;
  logic [    DATA_W-1:0] r_data_r;
  logic                  r_err_r;
  logic [     BURST_W:0] arrived_r   [N_RTAG];
  logic [     TAG_W-1:0] r_tag;
  logic                  rob_we;
  logic [ROB_ADDR_W-1:0] rob_wr_addr;

  assign o_m_rready = run_r;
  assign r_tag = r_id_r[TAG_W-1:0];
  assign rob_we = r_valid_r;
  assign rob_wr_addr = {r_tag, arrived_r[r_tag][BURST_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_m_rvalid && o_m_rready;
    end
  end

  always_ff @(posedge i_clk) begin
    r_id_r   <= i_m_rid;
    r_data_r <= i_m_rdata;
    r_err_r  <= i_m_rresp[1];
  end

  // A tag's count is cleared when its last beat is read, and the tag is not
  // reissued until it has come back through the free list. The clear and the
  // return to the free list are registered to take them off the delivery
  // arbiter path, which only delays the tag's reuse by a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_valid_r <= 1'b0;
      for (int t = 0; t < N_RTAG; t++) begin
        arrived_r[t] <= '0;
      end
    end else begin
      clear_valid_r <= release_valid;
      if (rob_we) begin
        arrived_r[r_tag] <= arrived_r[r_tag] + 1'b1;
      end
      if (clear_valid_r) begin
        arrived_r[clear_tag_r] <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    clear_tag_r <= release_tag;
  end

  // Tags in flight
  logic [TAG_USED_W-1:0] tags_used_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tags_used_r <= '0;
    end else begin
      tags_used_r <= tags_used_r + TAG_USED_W'(tag_pop) - TAG_USED_W'(clear_valid_r);
    end
  end

  assign o_tags_used = tags_used_r;

  // Delivery step per queue
  logic [N_RDQ-1:0][BEATS_W-1:0] reads_done_r;
  logic [N_RDQ-1:0][BEATS_W-1:0] emits_done_r;
  logic [N_RDQ-1:0][BURST_W-1:0] burst_beat_r;
  logic [N_RDQ-1:0][BURST_W:0] head_arrived_r;
  logic [N_RDQ-1:0] beat_here_r;
  logic [N_RDQ-1:0] step_read_r;
  logic [N_RDQ-1:0] step_emit;
  logic [N_RDQ-1:0] step_ready;
  logic [N_RDQ-1:0] step_end;
  logic [N_RDQ-1:0] emit_first;
  logic [N_RDQ-1:0] emit_last;

  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      step_emit[q] = (!rinfo_head[q].lead || (reads_done_r[q] != '0)) &&
          (emits_done_r[q] < rinfo_head[q].dst_beats);
      step_ready[q] = rinfo_valid[q] && (!step_read_r[q] || beat_here_r[q]);
      emit_first[q] = (emits_done_r[q] == '0);
      emit_last[q] = (emits_done_r[q] + 1'b1 == rinfo_head[q].dst_beats);
      step_end[q] = (!step_read_r[q] || (reads_done_r[q] + 1'b1 == rinfo_head[q].src_beats)) &&
          (step_emit[q] ? emit_last[q] : (emits_done_r[q] == rinfo_head[q].dst_beats));
    end
  end

  logic deliver;
  logic [N_RDQ-1:0] deliver_grant;
  logic [Q_W-1:0] deliver_q;
  logic [N_RDQ-1:0] burst_last;

  bmj_rr_arb #(
      .N(N_RDQ)
  ) u_deliver_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (step_ready),
      .i_advance  (deliver),
      .o_valid    (deliver),
      .o_grant    (deliver_grant),
      .o_grant_idx(deliver_q)
  );

  assign release_valid = |burst_pop;
  assign release_tag = burst_head[deliver_q].tag;

  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      burst_last[q] = (burst_beat_r[q] == burst_head[q].len_m1);
      burst_pop[q] = deliver_grant[q] && step_read_r[q] && burst_last[q];
      rinfo_pop[q] = deliver_grant[q] && step_end[q];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reads_done_r <= '0;
      emits_done_r <= '0;
      burst_beat_r <= '0;
    end else begin
      for (int q = 0; q < N_RDQ; q++) begin
        if (deliver_grant[q]) begin
          if (step_end[q]) begin
            reads_done_r[q] <= '0;
            emits_done_r[q] <= '0;
          end else begin
            reads_done_r[q] <= reads_done_r[q] + BEATS_W'(step_read_r[q]);
            emits_done_r[q] <= emits_done_r[q] + BEATS_W'(step_emit[q]);
          end
          if (step_read_r[q]) begin
            burst_beat_r[q] <= burst_last[q] ? '0 : burst_beat_r[q] + 1'b1;
          end
        end
      end
    end
  end

  // Head beat arrival, a cycle ahead
  //
  // The arrived count of each queue's head burst, and whether its next beat is
  // in, are registered, so the step request no longer passes through the burst
  // order and the count table. A burst that becomes the head as it is pushed
  // starts at zero, because its address has not gone out and its tag was
  // cleared before it came back to the free list.
  logic [N_RDQ-1:0][BURST_W:0] head_arrived_nxt;
  logic [N_RDQ-1:0] beat_here_nxt;

  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      logic [TAG_W-1:0] after_tag;
      logic [BURST_W:0] stay;
      logic [BURST_W:0] after;
      logic [BURST_W:0] beat;

      after_tag = burst_after[q].tag;
      stay = head_arrived_r[q] + (BURST_W + 1)'(rob_we && (r_tag == burst_head[q].tag));
      after = arrived_r[after_tag] + (BURST_W + 1)'(rob_we && (r_tag == after_tag));
      beat = {1'b0, burst_beat_r[q]};
      if (burst_count[q] == '0) begin
        stay = '0;
      end
      if (burst_count[q] <= TAG_COUNT_W'(1)) begin
        after = '0;
      end

      if (burst_pop[q]) begin
        head_arrived_nxt[q] = after;
        beat_here_nxt[q] = (after != '0);
      end else if (deliver_grant[q] && step_read_r[q]) begin
        head_arrived_nxt[q] = stay;
        beat_here_nxt[q] = (stay > beat + 1'b1);
      end else begin
        head_arrived_nxt[q] = stay;
        beat_here_nxt[q] = (stay > beat);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_arrived_r <= '0;
      beat_here_r <= '0;
    end else begin
      head_arrived_r <= head_arrived_nxt;
      beat_here_r <= beat_here_nxt;
    end
  end

  // Head read flag, a cycle ahead
  //
  // A request that becomes the head has read nothing yet, so its flag is
  // whether it has a source beat at all.
  logic [N_RDQ-1:0] step_read_nxt;

  always_comb begin
    for (int q = 0; q < N_RDQ; q++) begin
      logic new_reads;

      new_reads = (rinfo_in[q].src_beats != '0);
      step_read_nxt[q] = step_read_r[q];
      if (rinfo_pop[q]) begin
        step_read_nxt[q] = (accept[q] && (rinfo_count[q] == (RQ_W + 1)'(1))) ? new_reads :
            rinfo_after_reads[q];
      end else if (deliver_grant[q]) begin
        step_read_nxt[q] = step_read_r[q] && (reads_done_r[q] + 1'b1 < rinfo_head[q].src_beats);
      end else if (accept[q] && (rinfo_count[q] == '0)) begin
        step_read_nxt[q] = new_reads;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_read_r <= '0;
    end else begin
      step_read_r <= step_read_nxt;
    end
  end

  // Reorder RAM; the top bit carries the beat's error response
  logic [ROB_ADDR_W-1:0] rob_rd_addr;
  logic [DATA_W:0] rob_rd_data;

  assign rob_rd_addr = {burst_head[deliver_q].tag, burst_beat_r[deliver_q]};

  bmj_ram_1r1w #(
      .WIDTH  (DATA_W + 1),
      .DEPTH  (ROB_DEPTH),
      .OUT_REG(0)
  ) u_rob (
      .i_clk    (i_clk),
      .i_wr_en  (rob_we),
      .i_wr_addr(rob_wr_addr),
      .i_wr_data({r_err_r, r_data_r}),
      .i_rd_en  (deliver && step_read_r[deliver_q]),
      .i_rd_addr(rob_rd_addr),
      .o_rd_data(rob_rd_data)
  );

  // Rotate stage
  logic              d_valid_r;
  logic [   Q_W-1:0] d_q_r;
  logic              d_read_r;
  logic              d_emit_r;
  logic              d_first_r;
  logic              d_last_r;
  logic [LANE_W-1:0] d_rot_r;
  logic [LANE_W-1:0] d_first_lane_r;
  logic [LANE_W-1:0] d_last_lane_r;
  logic [       7:0] d_user_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
    end else begin
      d_valid_r <= deliver;
    end
  end

  always_ff @(posedge i_clk) begin
    d_q_r <= deliver_q;
    d_read_r <= step_read_r[deliver_q];
    d_emit_r <= step_emit[deliver_q];
    d_first_r <= emit_first[deliver_q];
    d_last_r <= emit_last[deliver_q];
    d_rot_r <= rinfo_head[deliver_q].rot;
    d_first_lane_r <= rinfo_head[deliver_q].first_lane;
    d_last_lane_r <= rinfo_head[deliver_q].last_lane;
    d_user_r <= rinfo_head[deliver_q].user;
  end

  logic [N_RDQ-1:0][DATA_W-1:0] prev_r;
  logic [N_RDQ-1:0] err_acc_r;
  logic [DATA_W-1:0] rotated;
  logic beat_err;
  logic [KEEP_W-1:0] keep;

  assign beat_err = d_read_r && rob_rd_data[DATA_W];

  bmj_dma_align #(
      .DATA_W(DATA_W)
  ) u_align (
      .i_cur (rob_rd_data[DATA_W-1:0]),
      .i_prev(prev_r[d_q_r]),
      .i_rot (d_rot_r),
      .o_data(rotated)
  );

  always_comb begin
    keep = '1;
    if (d_first_r) begin
      keep = keep & ({KEEP_W{1'b1}} << d_first_lane_r);
    end
    if (d_last_r) begin
      keep = keep & ({KEEP_W{1'b1}} >> (LANE_W'(KEEP_W - 1) - d_last_lane_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r && d_read_r) begin
      prev_r[d_q_r] <= rob_rd_data[DATA_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_acc_r <= '0;
    end else if (d_valid_r) begin
      err_acc_r[d_q_r] <= (d_emit_r && d_last_r) ? 1'b0 : (err_acc_r[d_q_r] || beat_err);
    end
  end

  // Client data
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_rdd_valid <= '0;
    end else begin
      o_rdd_valid <= '0;
      if (d_valid_r && d_emit_r) begin
        o_rdd_valid[d_q_r] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_rdd_data <= rotated;
    o_rdd_keep <= keep;
    o_rdd_meta.last <= d_last_r;
    o_rdd_meta.err <= err_acc_r[d_q_r] || beat_err;
    o_rdd_meta.user <= d_user_r;
  end

  // Checks
`ifndef SYNTHESIS
  logic [N_RTAG-1:0] tag_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_busy_r <= '0;
    end else begin
      if (tag_pop) begin
        tag_busy_r[tag_head] <= 1'b1;
      end
      if (release_valid) begin
        tag_busy_r[release_tag] <= 1'b0;
      end
    end
  end

  logic [7:0] tag_arlen_r[N_RTAG];
  logic [BURST_W:0] tag_seen_r[N_RTAG];

  always_ff @(posedge i_clk) begin
    if (o_m_arvalid && i_m_arready) begin
      tag_arlen_r[o_m_arid[TAG_W-1:0]] <= o_m_arlen;
      tag_seen_r[o_m_arid[TAG_W-1:0]]  <= '0;
    end
    if (i_m_rvalid && o_m_rready) begin
      tag_seen_r[i_m_rid[TAG_W-1:0]] <= tag_seen_r[i_m_rid[TAG_W-1:0]] + 1'b1;
    end
  end

  for (genvar q = 0; q < N_RDQ; q++) begin : g_req_check
    a_req_len :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) accept[q] |-> (i_rd_req[q].len != '0));
    a_req_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (i_rd_valid[q] && !o_rd_ready[q]) |=> i_rd_valid[q]);
  end

  a_r_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid |-> (i_m_rlast == (8'(tag_seen_r[i_m_rid[TAG_W-1:0]]) ==
      tag_arlen_r[i_m_rid[TAG_W-1:0]])));
  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_m_arvalid && !i_m_arready) |=> (o_m_arvalid && $stable(
      o_m_araddr
  ) && $stable(
      o_m_arid
  ) && $stable(
      o_m_arlen
  )));
  a_ar_burst_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> (o_m_arlen < 8'(BURST_MAX)));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_arvalid |-> ((13'(o_m_araddr[11:0]) + ((13'(o_m_arlen) + 1'b1) << LANE_W)) <= 13'd4096));
  a_r_tag_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_rvalid |-> ((int'(i_m_rid) < N_RTAG) && tag_busy_r[i_m_rid[TAG_W-1:0]]));
  a_r_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rob_we |-> (arrived_r[r_tag] < (BURST_W + 1)'(BURST_MAX)));
  a_release_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rob_we && release_valid) |-> (r_tag != release_tag));
  a_issue_tag_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tag_pop |-> (tag_avail && !tag_busy_r[tag_head]));
  a_tag_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tags_ready_r |-> (int'(tag_free_count) + $countones(
      tag_busy_r
  ) + int'(clear_valid_r) == N_RTAG));
  a_tags_used_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(tags_used_r) == $countones(tag_busy_r) + int'(clear_valid_r));
  a_tags_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(tag_pop && !clear_valid_r && int'(tags_used_r) == N_RTAG) &&
      !(clear_valid_r && !tag_pop && tags_used_r == '0));
  for (genvar q = 0; q < N_RDQ; q++) begin : g_head_check
    a_burst_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        split_grant[q] |-> (int'(burst_count[q]) < N_RTAG));
    a_rinfo_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rinfo_valid[q] == (rinfo_count[q] != '0));
    a_beat_here_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) beat_here_r[q] |-> burst_valid[q]);
    a_burst_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) burst_pop[q] |-> burst_valid[q]);
    a_head_arrived :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        burst_valid[q] |-> (head_arrived_r[q] == arrived_r[burst_head[q].tag]));
    a_rinfo_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) rinfo_pop[q] |-> rinfo_valid[q]);
    a_step_read :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rinfo_valid[q] |-> (step_read_r[q] == (reads_done_r[q] < rinfo_head[q].src_beats)));
    a_beat_here :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        burst_valid[q] |-> (beat_here_r[q] == (head_arrived_r[q] > {1'b0, burst_beat_r[q]})));
  end

  a_rdd_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_rdd_valid));
`endif

endmodule

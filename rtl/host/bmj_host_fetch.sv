// Submission ring state and fetch.
// A round-robin arbiter picks a queue pair with entries waiting and reads up to
// four of them into one 256-byte chunk of the entry buffer; a chunk that wraps
// the ring end is read as two requests. A queue pair may have several chunks
// out, and the dispatcher takes chunks in fetch order, so its entries stay in
// order. When the dispatcher rewinds SQ_HEAD over an offload whose second entry
// is late, or a size write restarts the ring, the later chunks of that queue
// pair are marked stale and handed back unread. SQ_HEAD as the host reads it
// moves only when the dispatcher hands a chunk back, so the host never reuses
// an entry whose read is still out or that a rewind will read again. A queue
// pair rewound for want of completion room is not fetched again until that
// room is there.
module bmj_host_fetch
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter  int DATA_W = 256,
    parameter  int N_QP   = 64,
    localparam int QPI_W  = width_of(N_QP)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,
    input logic i_init_done,
    input logic [N_QP-1:0] i_error,
    input logic [N_QP-1:0] i_qp_full,
    input logic i_raw_full,

    input logic i_qp_wr_valid,
    input qp_wr_t i_qp_wr,
    input logic i_qp_rd_valid,
    input qp_rd_t i_qp_rd,
    output logic [31:0] o_qp_rd_data,

    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,

    output logic o_chunk_valid,
    output chunk_info_t o_chunk,
    input logic i_ent_rd_en,
    input logic [1:0] i_ent_rd_slot,
    output logic [SQE_W-1:0] o_ent,
    input logic i_release_valid,
    input chunk_release_t i_release
);

  localparam int BEATS_PER_ENTRY = SQE_W / DATA_W;
  localparam int BANK_W = width_of(BEATS_PER_ENTRY);
  localparam int BEAT_CNT_W = BANK_W + 2;
  localparam int N_SLOT = N_CHUNK * CHUNK_ENTRIES;

  typedef enum logic [2:0] {
    IS_IDLE,
    IS_SEL,
    IS_CALC,
    IS_SIZE,
    IS_REQ1,
    IS_REQ2
  } issue_state_e;

  // Per queue pair
  logic [63:6] sq_base_r[N_QP];
  ring_log2_t sq_log2_r[N_QP];
  ring_idx_t sq_mask_r[N_QP];
  ring_idx_t sq_tail_r[N_QP];
  ring_idx_t sq_head_r[N_QP];
  ring_idx_t sq_done_r[N_QP];
  logic [N_QP-1:0] need_pair_r;
  logic [N_QP-1:0] hold_own_r;
  logic [N_QP-1:0] hold_raw_r;
  logic [N_QP-1:0] work_r;

  // Issue
  issue_state_e iss_state_r;
  logic [QPI_W-1:0] iss_qp_r;
  ring_idx_t iss_head_r;
  ring_idx_t iss_tail_r;
  ring_idx_t iss_mask_r;
  logic [63:6] iss_base_r;
  ring_idx_t iss_avail_r;
  logic [RING_POS_W:0] iss_to_end_r;
  logic [32:6] iss_lo_sum_r;
  logic [2:0] iss_count_r;
  logic [2:0] iss_first_count_r;
  logic [2:0] iss_second_count_r;
  logic [63:0] iss_addr_r;
  logic [CHUNK_W-1:0] iss_chunk_r;
  logic [2:0] count_cap;
  logic [2:0] first_cap;
  logic arb_valid;
  logic [QPI_W-1:0] arb_idx;
  logic grant;
  logic req1_done;
  logic abort_issue;
  logic iss_cancel_r;
  logic iss_hit;

  // Chunks
  logic [CHUNK_W:0] alloc_ptr_r;
  logic [CHUNK_W:0] disp_ptr_r;
  logic [CHUNK_W-1:0] fill_ptr_r;
  logic [BEAT_CNT_W-1:0] beat_cnt_r;
  qp_id_t chunk_qp_r[N_CHUNK];
  logic [2:0] chunk_count_r[N_CHUNK];
  ring_idx_t chunk_first_r[N_CHUNK];
  logic [N_CHUNK-1:0] chunk_err_r;
  logic [N_CHUNK-1:0] chunk_filled_r;
  logic [N_CHUNK-1:0] chunk_live_r;
  logic [N_CHUNK-1:0] chunk_stale_r;
  logic [N_CHUNK-1:0] chunk_kill;
  logic [CHUNK_W:0] chunks_used;
  logic [CHUNK_W-1:0] disp_idx;
  logic [CHUNK_W-1:0] alloc_idx;
  logic fill_last;
  logic [QPI_W-1:0] rel_qp;
  logic rel_rewind;
  logic rel_done;
  ring_idx_t rel_done_idx;
  logic restart;
  logic [QPI_W-1:0] restart_qp;

  // Entry buffer, one bank per beat of an entry
  logic [SLOT_IDX_W-1:0] wr_slot;
  logic [BANK_W-1:0] wr_bank;
  logic [SLOT_IDX_W-1:0] rd_slot;

  assign chunks_used = alloc_ptr_r - disp_ptr_r;
  assign disp_idx = disp_ptr_r[CHUNK_W-1:0];
  assign alloc_idx = alloc_ptr_r[CHUNK_W-1:0];
  assign rel_qp = chunk_qp_r[disp_idx][QPI_W-1:0];

  // A rewind from a live chunk, or a size write, restarts the queue pair's
  // fetch: its other chunks still out are stale
  assign rel_rewind = i_release_valid && i_release.rewind && !chunk_stale_r[disp_idx];
  assign restart = rel_rewind ||
      (i_qp_wr_valid && (i_qp_wr.idx == QR_SQ_SIZE) && (int'(i_qp_wr.qp) < N_QP));
  assign restart_qp = rel_rewind ? rel_qp : i_qp_wr.qp[QPI_W-1:0];

  // A stale chunk frees nothing, because its rewind already set the head
  assign rel_done = i_release_valid && !chunk_stale_r[disp_idx];
  assign rel_done_idx = i_release.rewind ? i_release.idx :
      chunk_first_r[disp_idx] + RING_POS_W'(chunk_count_r[disp_idx]);

  // Work per queue pair
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      work_r <= '0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        ring_idx_t avail;
        avail = (sq_tail_r[q] - sq_head_r[q]) & sq_mask_r[q];
        work_r[q] <= i_enable && i_init_done && !i_error[q] && (sq_log2_r[q] != '0) &&
            !hold_own_r[q] && !hold_raw_r[q] && (avail >= (need_pair_r[q] ? 16'd2 : 16'd1));
      end
    end
  end

  // The grant index is enough here
  /* verilator lint_off PINCONNECTEMPTY */
  bmj_rr_arb #(
      .N(N_QP)
  ) u_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (work_r),
      .i_advance  (grant),
      .o_valid    (arb_valid),
      .o_grant    (),
      .o_grant_idx(arb_idx)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign grant = (iss_state_r == IS_IDLE) && arb_valid && (int'(chunks_used) < N_CHUNK);
  assign req1_done = (iss_state_r == IS_REQ1) && i_rd_ready;
  // The work flags lag the head by a cycle, so a grant may find nothing to read
  assign abort_issue = (iss_state_r == IS_SIZE) &&
      ((count_cap == '0) || (need_pair_r[iss_qp_r] && (count_cap == 3'd1)));

  // A restart of the queue pair being issued, from its head read to its
  // allocation, leaves the new chunk stale and the head as restarted
  assign iss_hit = restart && (restart_qp == iss_qp_r) && (iss_state_r != IS_IDLE) &&
      (iss_state_r != IS_REQ2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_cancel_r <= 1'b0;
    end else if (grant) begin
      iss_cancel_r <= 1'b0;
    end else if (iss_hit) begin
      iss_cancel_r <= 1'b1;
    end
  end

  // Burst size: four entries at most, never past the tail or the ring end
  assign count_cap = (iss_avail_r >= 16'd4) ? 3'd4 : 3'(iss_avail_r);
  assign first_cap = (iss_to_end_r >= 17'(count_cap)) ? count_cap : 3'(iss_to_end_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      iss_state_r <= IS_IDLE;
    end else begin
      unique case (iss_state_r)
        IS_IDLE: if (grant) iss_state_r <= IS_SEL;
        IS_SEL:  iss_state_r <= IS_CALC;
        IS_CALC: iss_state_r <= IS_SIZE;
        IS_SIZE: iss_state_r <= abort_issue ? IS_IDLE : IS_REQ1;
        IS_REQ1: begin
          if (i_rd_ready) begin
            iss_state_r <= (iss_second_count_r != '0) ? IS_REQ2 : IS_IDLE;
          end
        end
        IS_REQ2: if (i_rd_ready) iss_state_r <= IS_IDLE;
        default: iss_state_r <= IS_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    unique case (iss_state_r)
      IS_IDLE: iss_qp_r <= arb_idx;
      IS_SEL: begin
        iss_head_r <= sq_head_r[iss_qp_r];
        iss_tail_r <= sq_tail_r[iss_qp_r];
        iss_mask_r <= sq_mask_r[iss_qp_r];
        iss_base_r <= sq_base_r[iss_qp_r];
      end
      IS_CALC: begin
        iss_avail_r  <= (iss_tail_r - iss_head_r) & iss_mask_r;
        iss_to_end_r <= {1'b0, iss_mask_r} - {1'b0, iss_head_r} + 1'b1;
        iss_lo_sum_r <= {1'b0, iss_base_r[31:6]} + 27'(iss_head_r);
      end
      IS_SIZE: begin
        iss_count_r <= count_cap;
        iss_first_count_r <= first_cap;
        iss_second_count_r <= count_cap - first_cap;
        iss_addr_r <= {iss_base_r[63:32] + 32'(iss_lo_sum_r[32]), iss_lo_sum_r[31:6], 6'd0};
        iss_chunk_r <= alloc_idx;
      end
      default: ;
    endcase
  end

  // Requests; the second half of a wrapped chunk starts at the ring base
  always_comb begin
    o_rd_valid = (iss_state_r == IS_REQ1) || (iss_state_r == IS_REQ2);
    o_rd_req = '0;
    o_rd_req.user = 8'(iss_chunk_r);
    if (iss_state_r == IS_REQ2) begin
      o_rd_req.addr = {iss_base_r, 6'd0};
      o_rd_req.len = 16'(iss_second_count_r) * 16'(SQE_BYTES);
      o_rd_req.dst_off = 11'(iss_first_count_r) * 11'(SQE_BYTES);
    end else begin
      o_rd_req.addr = iss_addr_r;
      o_rd_req.len = 16'(iss_first_count_r) * 16'(SQE_BYTES);
      o_rd_req.dst_off = '0;
    end
  end

  // Per-queue-pair state: register writes, issue and chunk release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < N_QP; q++) begin
        sq_base_r[q] <= '0;
        sq_log2_r[q] <= '0;
        sq_mask_r[q] <= '0;
        sq_tail_r[q] <= '0;
        sq_head_r[q] <= '0;
        sq_done_r[q] <= '0;
      end
      need_pair_r <= '0;
      hold_own_r <= '0;
      hold_raw_r <= '0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        logic wr_here;
        logic size_wr;
        logic [31:0] base_lo;
        logic [31:0] tail_word;
        wr_here   = i_qp_wr_valid && (int'(i_qp_wr.qp) == q);
        size_wr   = wr_here && (i_qp_wr.idx == QR_SQ_SIZE);
        base_lo   = merge({sq_base_r[q][31:6], 6'd0}, i_qp_wr.data, i_qp_wr.mask);
        tail_word = merge(32'(sq_tail_r[q]), i_qp_wr.data, i_qp_wr.mask);

        if (req1_done && (int'(iss_qp_r) == q) && !iss_cancel_r) begin
          sq_head_r[q]   <= (iss_head_r + 16'(iss_count_r)) & iss_mask_r;
          need_pair_r[q] <= 1'b0;
        end
        // A hold ends once the list it waits on is below its limit
        if (!i_qp_full[q]) begin
          hold_own_r[q] <= 1'b0;
        end
        if (!i_raw_full) begin
          hold_raw_r[q] <= 1'b0;
        end
        if (rel_rewind && (int'(rel_qp) == q)) begin
          sq_head_r[q]   <= i_release.idx & sq_mask_r[q];
          need_pair_r[q] <= i_release.need_pair;
          hold_own_r[q]  <= i_release.hold_own;
          hold_raw_r[q]  <= i_release.hold_raw;
        end

        // Entries handed back are free for the host
        if (rel_done && (int'(rel_qp) == q)) begin
          sq_done_r[q] <= rel_done_idx & sq_mask_r[q];
        end

        if (wr_here) begin
          unique case (i_qp_wr.idx)
            QR_SQ_BASE_LO: sq_base_r[q][31:6] <= base_lo[31:6];
            QR_SQ_BASE_HI:
            sq_base_r[q][63:32] <= merge(sq_base_r[q][63:32], i_qp_wr.data, i_qp_wr.mask);
            QR_SQ_TAIL: sq_tail_r[q] <= tail_word[RING_POS_W-1:0] & sq_mask_r[q];
            default: ;
          endcase
        end
        // A size write restarts the ring; chunks still out are then dropped
        if (size_wr) begin
          ring_log2_t log2;
          log2 = clamp_log2(RING_LOG2_W'(merge(32'(sq_log2_r[q]), i_qp_wr.data, i_qp_wr.mask)));
          sq_log2_r[q] <= log2;
          sq_mask_r[q] <= ring_mask(log2);
          sq_head_r[q] <= '0;
          sq_done_r[q] <= '0;
          sq_tail_r[q] <= '0;
          need_pair_r[q] <= 1'b0;
          hold_own_r[q] <= 1'b0;
          hold_raw_r[q] <= 1'b0;
        end
      end
    end
  end

  // Chunk ring
  assign fill_last = i_rdd_valid &&
      (int'(beat_cnt_r) == int'(chunk_count_r[fill_ptr_r]) * BEATS_PER_ENTRY - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r <= '0;
      disp_ptr_r <= '0;
      fill_ptr_r <= '0;
      beat_cnt_r <= '0;
      chunk_filled_r <= '0;
      chunk_err_r <= '0;
      chunk_live_r <= '0;
      chunk_stale_r <= '0;
    end else begin
      chunk_stale_r <= chunk_stale_r | chunk_kill;
      if (req1_done) begin
        alloc_ptr_r <= alloc_ptr_r + 1'b1;
        chunk_err_r[iss_chunk_r] <= 1'b0;
        chunk_live_r[iss_chunk_r] <= 1'b1;
        chunk_stale_r[iss_chunk_r] <= iss_cancel_r || iss_hit;
      end
      if (i_rdd_valid) begin
        beat_cnt_r <= fill_last ? '0 : beat_cnt_r + 1'b1;
        if (i_rdd_meta.err) begin
          chunk_err_r[fill_ptr_r] <= 1'b1;
        end
        if (fill_last) begin
          chunk_filled_r[fill_ptr_r] <= 1'b1;
          fill_ptr_r <= fill_ptr_r + 1'b1;
        end
      end
      if (i_release_valid) begin
        chunk_filled_r[disp_idx] <= 1'b0;
        chunk_live_r[disp_idx] <= 1'b0;
        chunk_stale_r[disp_idx] <= 1'b0;
        disp_ptr_r <= disp_ptr_r + 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < N_CHUNK; c++) begin
      chunk_kill[c] = restart && chunk_live_r[c] && (chunk_qp_r[c][QPI_W-1:0] == restart_qp);
    end
  end

  always_ff @(posedge i_clk) begin
    if (req1_done) begin
      chunk_qp_r[iss_chunk_r] <= QP_W'(iss_qp_r);
      chunk_count_r[iss_chunk_r] <= iss_count_r;
      chunk_first_r[iss_chunk_r] <= iss_head_r;
    end
  end

  assign o_chunk_valid = chunk_filled_r[disp_idx] && (chunks_used != '0);
  assign o_chunk.qp = chunk_qp_r[disp_idx];
  assign o_chunk.count = chunk_count_r[disp_idx];
  assign o_chunk.first = chunk_first_r[disp_idx];
  assign o_chunk.err = chunk_err_r[disp_idx];
  assign o_chunk.stale = chunk_stale_r[disp_idx];

  // Entry buffer
  assign wr_bank = BANK_W'(beat_cnt_r);
  assign wr_slot = {fill_ptr_r, beat_cnt_r[BEAT_CNT_W-1-:2]};
  assign rd_slot = {disp_idx, i_ent_rd_slot};

  for (genvar b = 0; b < BEATS_PER_ENTRY; b++) begin : g_bank
    bmj_ram_1r1w #(
        .WIDTH  (DATA_W),
        .DEPTH  (N_SLOT),
        .OUT_REG(0)
    ) u_buf (
        .i_clk    (i_clk),
        .i_wr_en  (i_rdd_valid && (int'(wr_bank) == b || BEATS_PER_ENTRY == 1)),
        .i_wr_addr(wr_slot),
        .i_wr_data(i_rdd_data),
        .i_rd_en  (i_ent_rd_en),
        .i_rd_addr(rd_slot),
        .o_rd_data(o_ent[b*DATA_W+:DATA_W])
    );
  end

  // Register reads
  always_ff @(posedge i_clk) begin
    o_qp_rd_data <= '0;
    if (i_qp_rd_valid) begin
      unique case (i_qp_rd.idx)
        QR_SQ_BASE_LO: o_qp_rd_data <= {sq_base_r[i_qp_rd.qp[QPI_W-1:0]][31:6], 6'd0};
        QR_SQ_BASE_HI: o_qp_rd_data <= sq_base_r[i_qp_rd.qp[QPI_W-1:0]][63:32];
        QR_SQ_SIZE: o_qp_rd_data <= 32'(sq_log2_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_SQ_TAIL: o_qp_rd_data <= 32'(sq_tail_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_SQ_HEAD: o_qp_rd_data <= 32'(sq_done_r[i_qp_rd.qp[QPI_W-1:0]]);
        default: ;
      endcase
    end
  end

  // The reads are whole 64-byte entries, so every beat is full
  logic unused_keep;
  assign unused_keep = ^i_rdd_keep;

  // Checks
`ifndef SYNTHESIS
  a_rd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_req
  )));
  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rdd_valid |-> !chunk_filled_r[fill_ptr_r]);
  a_last_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_last |-> i_rdd_meta.last);
  a_full_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdd_valid |-> (&i_rdd_keep));
  a_chunk_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(chunks_used) <= N_CHUNK);
  a_release_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> o_chunk_valid);
  a_burst_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (iss_state_r == IS_REQ1) |-> (17'(iss_first_count_r) <= iss_to_end_r));
  a_release_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release_valid |-> chunk_live_r[disp_idx]);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req1_done |-> !chunk_live_r[iss_chunk_r]);
`endif

endmodule

// Completion store and completion ring writer.
// Completions from every source are appended, one a cycle, to a per-queue-pair
// linked list in a shared store. The writer takes the head of any queue pair
// whose ring has room and is not in error, so a full or failed ring holds only
// its own list. CQ_TAIL moves when the write response comes back OK. A source
// is never held back for one queue pair here. Instead each queue pair counts
// the entries it waits to write and the answers it is owed, and its full flag
// stops everything that would add to them. While the store as a whole runs
// tight, one such entry is enough, which keeps room for every queue pair.
module bmj_host_cpl
  import bmj_pkg::*;
  import bmj_host_pkg::*;
#(
    parameter int N_QP = 64,
    parameter int N_SRC = 5,
    parameter int QP_LIMIT = 32,
    parameter int RX_FIFO_DEPTH = 16,
    parameter int OUT_DEPTH = 32,
    parameter logic [N_SRC-1:0] OWED_SRC = '0,
    parameter logic [N_SRC-1:0] UNHELD_SRC = '0,
    parameter int FLAG_LAG = 12,
    parameter int UNHELD_MAX = 31,
    parameter int TIGHT_MIN = 128,
    localparam int QPI_W = width_of(N_QP),
    localparam int SPACE_MIN = 16,
    localparam int KEEP_FREE = 2 * SPACE_MIN,
    localparam int CPL_DEPTH = 1 << $clog2(
        N_QP * (FLAG_LAG + 1) + UNHELD_MAX + KEEP_FREE + 2 + TIGHT_MIN
    ),
    localparam int IDX_W = width_of(CPL_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_qp_wr_valid,
    input qp_wr_t i_qp_wr,
    input logic i_qp_rd_valid,
    input qp_rd_t i_qp_rd,
    output logic [31:0] o_qp_rd_data,
    input logic [N_QP-1:0] i_error,

    input logic i_admit_valid,
    input qp_id_t i_admit_qp,
    input logic i_report_valid,
    input qp_id_t i_report_qp,
    input logic i_rx_cpl_valid,
    input cpl_req_t i_rx_cpl,
    input logic [N_SRC-1:0] i_src_valid,
    output logic [N_SRC-1:0] o_src_ready,
    input cpl_req_t i_src[N_SRC],
    output logic o_space_ok,
    output logic [N_QP-1:0] o_qp_full,

    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,

    output logic   o_done_valid,
    output qp_id_t o_done_qp,
    output logic   o_err_valid,
    output qp_id_t o_err_qp
);

  // Sources with a ready stop while fewer than CPL_RESERVE entries are free, so
  // the reserve is left to rx_tcp, which has no ready. o_space_ok falls below
  // SPACE_MIN free entries, which covers the seven events in the context
  // pipeline and leaves the rest of the reserve plus the receive FIFO for state
  // completions.
  localparam int CPL_RESERVE = 24;
  localparam int CNT_W = IDX_W + 1;
  localparam int OWED_W = $clog2(QP_LIMIT + FLAG_LAG + 2) + 1;

  // The store runs tight once its entries and the answers owed reach TIGHT_AT.
  // From then on a queue pair can add at most FLAG_LAG + 1 entries past what
  // it had, the entries on their way when its flag rose, and bmj_exc at most
  // UNHELD_MAX raw receive entries, so the entries of the store and the receive
  // FIFO stay within KEEP_FREE of the depth whatever the rings do. The depth
  // is the power of two that leaves at least TIGHT_MIN entries below TIGHT_AT.
  localparam int TIGHT_AT = CPL_DEPTH - KEEP_FREE - N_QP * (FLAG_LAG + 1) - UNHELD_MAX - 2;
  localparam int RX_CNT_W = $clog2(RX_FIFO_DEPTH + 1);
  localparam int OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam int CPL_W = $bits(cpl_req_t);

  typedef enum logic [2:0] {
    W_IDLE,
    W_SEL,
    W_READ,
    W_DATA,
    W_FMT,
    W_SEND,
    W_GAP
  } wr_state_e;

  typedef struct packed {
    qp_id_t qp;
    logic   epoch;
  } out_rec_t;

  if (TIGHT_AT < 1) begin : g_depth_check
    $error("CPL_DEPTH %0d leaves no room before the store runs tight", CPL_DEPTH);
  end

  // Per queue pair ring state
  logic [63:5] cq_base_r[N_QP];
  ring_log2_t cq_log2_r[N_QP];
  ring_idx_t cq_mask_r[N_QP];
  ring_idx_t cq_head_r[N_QP];
  ring_idx_t cq_tail_r[N_QP];
  logic [N_QP-1:0] cq_phase_r;
  ring_idx_t wr_tail_r[N_QP];
  logic [N_QP-1:0] wr_phase_r;
  logic [N_QP-1:0] epoch_r;

  // Per queue pair lists
  logic [IDX_W-1:0] list_head_r[N_QP];
  logic [IDX_W-1:0] list_tail_r[N_QP];
  logic [CNT_W-1:0] list_cnt_r[N_QP];
  logic [N_QP-1:0] eligible_r;
  logic [N_QP-1:0] qp_full_r;

  // Answers owed: admitted commands and announced close reports not yet taken
  logic [OWED_W-1:0] owed_r[N_QP];
  logic [OWED_W+QPI_W-1:0] owed_sum_r;
  logic take_owed;
  qp_id_t take_qp;
  logic tight_r;

  // Intake
  logic rx_fifo_valid;
  logic rx_fifo_ready;
  cpl_req_t rx_fifo_data;
  logic [RX_CNT_W-1:0] rx_fifo_count;
  logic [CNT_W-1:0] fresh_r;
  logic fresh_avail;
  logic free_valid;
  logic [IDX_W-1:0] free_data;
  logic [CNT_W-1:0] used_r;
  logic [CNT_W-1:0] free_cnt;
  logic alloc_ok;
  logic accept_ok_r;
  logic take_rx;
  logic take_src;
  logic src_arb_valid;
  logic [N_SRC-1:0] src_grant;
  logic [width_of(N_SRC)-1:0] src_idx;
  logic app_valid_r;
  qp_id_t app_qp_r;
  logic [IDX_W-1:0] app_entry_r;
  cpl_req_t app_data_r;
  logic [IDX_W-1:0] alloc_entry;
  logic next_wr_en;
  logic [IDX_W-1:0] next_wr_addr;
  logic [QPI_W-1:0] app_qpi;

  // Writer
  wr_state_e wr_state_r;
  logic [QPI_W-1:0] pq_r;
  logic [IDX_W-1:0] ph_r;
  logic [63:5] pbase_r;
  ring_idx_t ptail_r;
  logic pphase_r;
  logic pepoch_r;
  logic [32:0] plo_sum_r;
  logic fwd_valid_r;
  logic [IDX_W-1:0] fwd_entry_r;
  cpl_req_t ram_data;
  logic [IDX_W-1:0] ram_next;
  logic [IDX_W-1:0] next_value;
  cpl_req_t req_r;
  logic [63:0] addr_r;
  logic pop;
  logic pick;
  logic pick_valid;
  // The index is used; the one-hot grant is not
  /* verilator lint_off UNUSEDSIGNAL */
  logic [N_QP-1:0] pick_grant;
  logic free_ready;
  logic [IDX_W:0] free_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QPI_W-1:0] pick_idx;
  logic send_done;
  logic out_ready;
  logic out_valid;
  out_rec_t out_rec;
  logic [OUT_CNT_W-1:0] out_count;
  logic [QPI_W-1:0] rsp_qp;
  logic rsp_live;

  // Receive completions have no ready; they wait here for a store entry
  bmj_fifo #(
      .WIDTH(CPL_W),
      .DEPTH(RX_FIFO_DEPTH)
  ) u_rx_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rx_cpl_valid),
      .o_ready(rx_fifo_ready),
      .i_data (i_rx_cpl),
      .o_valid(rx_fifo_valid),
      .i_ready(take_rx),
      .o_data (rx_fifo_data),
      .o_count(rx_fifo_count)
  );

  // Store entries: never used ones first, then the free list
  assign fresh_avail = (int'(fresh_r) < CPL_DEPTH);
  assign alloc_ok = fresh_avail || free_valid;
  assign alloc_entry = fresh_avail ? IDX_W'(fresh_r) : free_data;
  assign free_cnt = CNT_W'(CPL_DEPTH) - used_r;

  bmj_fifo #(
      .WIDTH(IDX_W),
      .DEPTH(CPL_DEPTH)
  ) u_free (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pop),
      .o_ready(free_ready),
      .i_data (ph_r),
      .o_valid(free_valid),
      .i_ready((take_rx || take_src) && !fresh_avail),
      .o_data (free_data),
      .o_count(free_count)
  );

  assign o_qp_full = qp_full_r;

  bmj_rr_arb #(
      .N(N_SRC)
  ) u_src_arb (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (i_src_valid),
      .i_advance  (take_src),
      .o_valid    (src_arb_valid),
      .o_grant    (src_grant),
      .o_grant_idx(src_idx)
  );

  assign take_rx = rx_fifo_valid && alloc_ok;
  assign take_src = !rx_fifo_valid && alloc_ok && accept_ok_r && src_arb_valid;
  assign o_src_ready = take_src ? src_grant : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      app_valid_r <= 1'b0;
      fresh_r <= '0;
      used_r <= '0;
      accept_ok_r <= 1'b0;
      o_space_ok <= 1'b0;
    end else begin
      app_valid_r <= take_rx || take_src;
      if ((take_rx || take_src) && fresh_avail) begin
        fresh_r <= fresh_r + 1'b1;
      end
      used_r <= used_r + CNT_W'(take_rx || take_src) - CNT_W'(pop);
      accept_ok_r <= int'(free_cnt) > CPL_RESERVE + 1;
      o_space_ok <= int'(free_cnt) - int'(rx_fifo_count) >= SPACE_MIN;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_rx || take_src) begin
      app_entry_r <= alloc_entry;
      app_data_r <= take_rx ? rx_fifo_data : i_src[src_idx];
      app_qp_r <= take_rx ? rx_fifo_data.qp : i_src[src_idx].qp;
    end
  end

  // Answers owed per queue pair. Every receive compute entry answers a command,
  // and of bmj_exc's entries only RAW_SEND does.
  assign take_qp = take_rx ? rx_fifo_data.qp : i_src[src_idx].qp;
  assign take_owed = take_rx || (take_src && (OWED_SRC[src_idx] ||
      (UNHELD_SRC[src_idx] && (i_src[src_idx].kind == CQ_RAW_SEND))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < N_QP; q++) begin
        owed_r[q] <= '0;
      end
      owed_sum_r <= '0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        owed_r[q] <= owed_r[q] + OWED_W'(i_admit_valid && (int'(i_admit_qp) == q)) +
            OWED_W'(i_report_valid && (int'(i_report_qp) == q)) -
            OWED_W'(take_owed && (int'(take_qp) == q));
      end
      owed_sum_r <= owed_sum_r + (OWED_W + QPI_W)'(i_admit_valid) + (OWED_W + QPI_W)'(i_report_valid) -
          (OWED_W + QPI_W)'(take_owed);
    end
  end

  // Append: link behind the list tail, or start the list
  assign app_qpi = app_qp_r[QPI_W-1:0];
  assign next_wr_en = app_valid_r && (list_cnt_r[app_qpi] != '0);
  assign next_wr_addr = list_tail_r[app_qpi];

  bmj_ram_1r1w #(
      .WIDTH  (CPL_W),
      .DEPTH  (CPL_DEPTH),
      .OUT_REG(0)
  ) u_data (
      .i_clk    (i_clk),
      .i_wr_en  (app_valid_r),
      .i_wr_addr(app_entry_r),
      .i_wr_data(app_data_r),
      .i_rd_en  (wr_state_r == W_READ),
      .i_rd_addr(ph_r),
      .o_rd_data(ram_data)
  );

  bmj_ram_1r1w #(
      .WIDTH  (IDX_W),
      .DEPTH  (CPL_DEPTH),
      .OUT_REG(0)
  ) u_next (
      .i_clk    (i_clk),
      .i_wr_en  (next_wr_en),
      .i_wr_addr(next_wr_addr),
      .i_wr_data(app_entry_r),
      .i_rd_en  (wr_state_r == W_READ),
      .i_rd_addr(ph_r),
      .o_rd_data(ram_next)
  );

  // A link written in the cycle of the read is taken from the write side
  always_ff @(posedge i_clk) begin
    if (wr_state_r == W_READ) begin
      fwd_valid_r <= next_wr_en && (next_wr_addr == ph_r);
      fwd_entry_r <= app_entry_r;
    end
  end

  assign next_value = fwd_valid_r ? fwd_entry_r : ram_next;
  assign pop = (wr_state_r == W_DATA);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < N_QP; q++) begin
        list_cnt_r[q]  <= '0;
        list_head_r[q] <= '0;
        list_tail_r[q] <= '0;
      end
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        logic app_here;
        logic pop_here;
        app_here = app_valid_r && (int'(app_qpi) == q);
        pop_here = pop && (int'(pq_r) == q);
        list_cnt_r[q] <= list_cnt_r[q] + CNT_W'(app_here) - CNT_W'(pop_here);
        if (app_here) begin
          list_tail_r[q] <= app_entry_r;
        end
        if (app_here && (list_cnt_r[q] == '0)) begin
          list_head_r[q] <= app_entry_r;
        end else if (pop_here) begin
          list_head_r[q] <= (app_here && (list_cnt_r[q] == CNT_W'(1))) ? app_entry_r : next_value;
        end
      end
    end
  end

  // Queue-pair flags for intake and the writer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eligible_r <= '0;
      qp_full_r  <= '0;
      tight_r    <= 1'b0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        ring_idx_t next_tail;
        logic [CNT_W-1:0] waiting;
        next_tail = (wr_tail_r[q] + 1'b1) & cq_mask_r[q];
        waiting = list_cnt_r[q] + CNT_W'(owed_r[q]);
        eligible_r[q] <= (list_cnt_r[q] != '0) && (next_tail != cq_head_r[q]) && !i_error[q];
        qp_full_r[q]  <= (int'(waiting) >= QP_LIMIT - 3) || (tight_r && (waiting != '0));
      end
      tight_r <= int'(used_r) + int'(owed_sum_r) >= TIGHT_AT;
    end
  end

  bmj_rr_arb #(
      .N(N_QP)
  ) u_pick_arb (
      .i_clk      (i_clk),
      .i_req      (eligible_r),
      .i_rst_n    (i_rst_n),
      .i_advance  (pick),
      .o_valid    (pick_valid),
      .o_grant    (pick_grant),
      .o_grant_idx(pick_idx)
  );

  assign pick = (wr_state_r == W_IDLE) && pick_valid && out_ready;
  assign send_done = (wr_state_r == W_SEND) && i_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= W_IDLE;
    end else begin
      unique case (wr_state_r)
        W_IDLE:  if (pick) wr_state_r <= W_SEL;
        W_SEL:   wr_state_r <= W_READ;
        W_READ:  wr_state_r <= W_DATA;
        W_DATA:  wr_state_r <= W_FMT;
        W_FMT:   wr_state_r <= W_SEND;
        W_SEND:  if (i_wr_ready) wr_state_r <= W_GAP;
        W_GAP:   wr_state_r <= W_IDLE;
        default: wr_state_r <= W_IDLE;
      endcase
    end
  end

  // Entry layout: the phase bit is bit 7 of the last byte
  always_ff @(posedge i_clk) begin
    unique case (wr_state_r)
      W_IDLE:  pq_r <= pick_idx;
      W_SEL: begin
        ph_r <= list_head_r[pq_r];
        pbase_r <= cq_base_r[pq_r];
        ptail_r <= wr_tail_r[pq_r];
        pphase_r <= wr_phase_r[pq_r];
        pepoch_r <= epoch_r[pq_r];
      end
      W_READ:  plo_sum_r <= {1'b0, pbase_r[31:5], 5'd0} + {12'd0, ptail_r, 5'd0};
      W_DATA: begin
        req_r  <= ram_data;
        addr_r <= {pbase_r[63:32] + 32'(plo_sum_r[32]), plo_sum_r[31:0]};
      end
      W_FMT: begin
        logic is_cmd;
        logic no_cookie;
        is_cmd = (req_r.kind == CQ_CMD);
        no_cookie = (req_r.kind == CQ_RECV) || (req_r.kind == CQ_STATE);
        o_wr_req <= '0;
        o_wr_req.addr <= addr_r;
        o_wr_req.len <= 16'(CQE_BYTES);
        o_wr_req.src_inline <= 1'b1;
        o_wr_req.user <= 8'(pq_r);
        o_wr_req.inline_data <= {
          pphase_r,
          7'd0,
          56'd0,
          is_cmd ? 32'd0 : req_r.value1,
          req_r.value0,
          no_cookie ? 64'd0 : req_r.cookie,
          8'd0,
          8'(req_r.inc),
          3'd0,
          13'(req_r.conn),
          8'd0,
          is_cmd ? req_r.value1[7:0] : 8'd0,
          8'(req_r.status),
          8'(req_r.kind)
        };
      end
      default: ;
    endcase
  end

  assign o_wr_valid = (wr_state_r == W_SEND);

  // Writes in flight, answered in issue order
  bmj_fifo #(
      .WIDTH($bits(out_rec_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(send_done),
      .o_ready(out_ready),
      .i_data ({QP_W'(pq_r), pepoch_r}),
      .o_valid(out_valid),
      .i_ready(i_wrr_valid),
      .o_data (out_rec),
      .o_count(out_count)
  );

  assign rsp_qp   = out_rec.qp[QPI_W-1:0];
  assign rsp_live = i_wrr_valid && (out_rec.epoch == epoch_r[rsp_qp]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
      o_err_valid  <= 1'b0;
    end else begin
      o_done_valid <= rsp_live && !i_wrr.err;
      o_err_valid  <= rsp_live && i_wrr.err;
    end
  end

  always_ff @(posedge i_clk) begin
    o_done_qp <= out_rec.qp;
    o_err_qp  <= out_rec.qp;
  end

  // Ring state: register writes, issue and responses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int q = 0; q < N_QP; q++) begin
        cq_base_r[q] <= '0;
        cq_log2_r[q] <= '0;
        cq_mask_r[q] <= '0;
        cq_head_r[q] <= '0;
        cq_tail_r[q] <= '0;
        wr_tail_r[q] <= '0;
      end
      cq_phase_r <= '1;
      wr_phase_r <= '1;
      epoch_r <= '0;
    end else begin
      for (int q = 0; q < N_QP; q++) begin
        logic wr_here;
        logic [31:0] base_lo;
        logic [31:0] head_word;
        ring_idx_t tail_inc;
        ring_idx_t wr_inc;
        wr_here = i_qp_wr_valid && (int'(i_qp_wr.qp) == q);
        base_lo = merge({cq_base_r[q][31:5], 5'd0}, i_qp_wr.data, i_qp_wr.mask);
        head_word = merge(32'(cq_head_r[q]), i_qp_wr.data, i_qp_wr.mask);
        tail_inc = (cq_tail_r[q] + 1'b1) & cq_mask_r[q];
        wr_inc = (wr_tail_r[q] + 1'b1) & cq_mask_r[q];

        if (send_done && (int'(pq_r) == q)) begin
          wr_tail_r[q] <= wr_inc;
          if (wr_inc == '0) begin
            wr_phase_r[q] <= !wr_phase_r[q];
          end
        end
        if (rsp_live && (int'(rsp_qp) == q)) begin
          if (i_wrr.err) begin
            // Writes still out for this ring are ignored and rewritten later
            epoch_r[q] <= !epoch_r[q];
            wr_tail_r[q] <= cq_tail_r[q];
            wr_phase_r[q] <= cq_phase_r[q];
          end else begin
            cq_tail_r[q] <= tail_inc;
            if (tail_inc == '0) begin
              cq_phase_r[q] <= !cq_phase_r[q];
            end
          end
        end

        if (wr_here) begin
          unique case (i_qp_wr.idx)
            QR_CQ_BASE_LO: cq_base_r[q][31:5] <= base_lo[31:5];
            QR_CQ_BASE_HI:
            cq_base_r[q][63:32] <= merge(cq_base_r[q][63:32], i_qp_wr.data, i_qp_wr.mask);
            QR_CQ_HEAD: cq_head_r[q] <= head_word[RING_POS_W-1:0] & cq_mask_r[q];
            QR_CQ_SIZE: begin
              ring_log2_t log2;
              log2 = clamp_log2(RING_LOG2_W'(merge(32'(cq_log2_r[q]), i_qp_wr.data, i_qp_wr.mask)));
              cq_log2_r[q] <= log2;
              cq_mask_r[q] <= ring_mask(log2);
              cq_head_r[q] <= '0;
              cq_tail_r[q] <= '0;
              wr_tail_r[q] <= '0;
              cq_phase_r[q] <= 1'b1;
              wr_phase_r[q] <= 1'b1;
              epoch_r[q] <= !epoch_r[q];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Register reads
  always_ff @(posedge i_clk) begin
    o_qp_rd_data <= '0;
    if (i_qp_rd_valid) begin
      unique case (i_qp_rd.idx)
        QR_CQ_BASE_LO: o_qp_rd_data <= {cq_base_r[i_qp_rd.qp[QPI_W-1:0]][31:5], 5'd0};
        QR_CQ_BASE_HI: o_qp_rd_data <= cq_base_r[i_qp_rd.qp[QPI_W-1:0]][63:32];
        QR_CQ_SIZE: o_qp_rd_data <= 32'(cq_log2_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_CQ_HEAD: o_qp_rd_data <= 32'(cq_head_r[i_qp_rd.qp[QPI_W-1:0]]);
        QR_CQ_TAIL: o_qp_rd_data <= 32'(cq_tail_r[i_qp_rd.qp[QPI_W-1:0]]);
        default: ;
      endcase
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_rx_never_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_cpl_valid |-> rx_fifo_ready);
  a_used_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(used_r) <= CPL_DEPTH);
  a_alloc_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (take_rx || take_src) |-> alloc_ok);
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> (list_cnt_r[pq_r] != '0));
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      o_wr_req
  )));
  a_rsp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wrr_valid |-> out_valid);
  a_out_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_count) <= OUT_DEPTH);
  a_qp_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) app_valid_r |-> (int'(app_qp_r) < N_QP));

  a_keep_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(used_r) + int'(rx_fifo_count) <= CPL_DEPTH - KEEP_FREE);
  a_owed_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_owed |-> (owed_r[take_qp[QPI_W-1:0]] != '0));
  a_rx_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rx_fifo_valid |-> (rx_fifo_data.kind == CQ_CMD));

  // Entries that owe nothing and arrive while their queue pair is flagged
  int lag_cnt[N_QP];
  int unheld_cnt[N_QP];

  always_ff @(posedge i_clk) begin
    for (int q = 0; q < N_QP; q++) begin
      if (!i_rst_n || !qp_full_r[q]) begin
        lag_cnt[q] <= 0;
        unheld_cnt[q] <= 0;
      end else if (take_src && !take_owed && (int'(take_qp) == q)) begin
        if (UNHELD_SRC[src_idx]) begin
          unheld_cnt[q] <= unheld_cnt[q] + 1;
        end else begin
          lag_cnt[q] <= lag_cnt[q] + 1;
        end
      end
    end
  end

  for (genvar q = 0; q < N_QP; q++) begin : g_lag
    a_lag_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) lag_cnt[q] <= FLAG_LAG);
    a_unheld_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) unheld_cnt[q] <= UNHELD_MAX);
    a_owed_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(owed_r[q]) <= QP_LIMIT + FLAG_LAG);
  end
`endif

endmodule

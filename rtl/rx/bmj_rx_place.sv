// Receive rings, direct placement and receive completions
//
// Every connection has one ring word holding its posted buffers, the last
// in-order edge and the completions it still owes. We alone decide whether a
// POST_RECV fits: dispatch offers the buffer first and we reserve an entry or
// refuse, and the buffer is filled in when its event leaves W. Offers, fills,
// edge updates, barriers and completion reads go through one read-modify-write
// pipeline with a same-connection hold and one write forwarded. Placements only
// read the word, are cut into one DMA write per buffer, and report their
// in-order edge once the response of their last write has come back. The
// STATE entry of an established connection goes out ahead of the word's other
// entries, and a FIN's STATE entry after the RECV entry of the data before it.
// A barrier that leaves reports owed hands the word the closing STATE entry as
// well, which goes out last and frees the context ID. When bmj_tx_build still
// owes the connection ABORTED send entries, that entry also waits for its
// drained notice.
module bmj_rx_place
  import bmj_pkg::*;
  import bmj_rx_place_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_RING = 8,
    parameter int N_QP = LARGE_N_QP
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input logic i_place_valid,
    input place_cmd_t i_place,
    input logic i_rxbuf_valid,
    input rxbuf_post_t i_rxbuf,
    output logic o_space_ok,
    input logic i_offer_valid,
    output logic o_offer_ready,
    input rxbuf_offer_t i_offer,
    output logic o_offer_resp_valid,
    output status_e o_offer_status,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    input logic i_src_valid,
    input logic [7:0] i_src_user,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    input logic [N_QP-1:0] i_qp_full,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack,
    output logic o_barrier_owed,
    input logic i_close_valid,
    input close_report_t i_close,
    input logic i_drained_valid,
    output logic o_drained_ready,
    input conn_id_t i_drained_conn,
    output logic o_id_free_valid,
    output logic [width_of(N_CONN)-1:0] o_id_free
);

  // FIFO counts and ready flags stay open where the depth covers the worst case
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int IDX_W = width_of(N_RING);
  localparam int CNT_W = $clog2(N_RING + 1);
  localparam int CONN_AW = width_of(N_CONN);
  localparam int POST_DEPTH = 16;
  localparam int POST_CNT_W = $clog2(POST_DEPTH + 1);
  localparam int POSTS_IN_FLIGHT = 8;
  localparam int EDGE_DEPTH = N_RX_SLOT;
  localparam int SPLIT_DEPTH = 4;
  localparam int CREDIT_W = $clog2(SPLIT_DEPTH + 1);

  typedef struct packed {
    logic live;
    inc_t inc;
    qp_id_t qp;
    logic [IDX_W-1:0] head;
    logic [CNT_W-1:0] count;
    logic [CNT_W-1:0] reserved;
    seq_t in_order;
    logic [31:0] done;
    logic pend_ok;
    logic err;
    logic pend_abort;
    logic [CNT_W-1:0] abort_count;
    rbuf_t [N_RING-1:0] ring;
    logic pend_fin;
    logic pend_established;
    options_t options;
    logic pend_close;
    logic close_report;
    logic [3:0] close_status;
    logic sends_owed;
  } ring_t;

  localparam int RING_W = $bits(ring_t);

  // Initialization sweep
  logic init_active_r;
  logic [CONN_AW-1:0] init_conn_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_conn_r   <= '0;
      o_init_done   <= 1'b0;
    end else if (init_active_r) begin
      init_conn_r <= init_conn_r + 1'b1;
      if (int'(init_conn_r) == N_CONN - 1) begin
        init_active_r <= 1'b0;
        o_init_done   <= 1'b1;
      end
    end
  end

  // Input queues
  logic place_valid;
  logic place_pop;
  place_cmd_t place_head;
  logic place_in_ready;
  logic post_valid;
  logic post_pop;
  rxbuf_post_t post_head;
  logic [POST_CNT_W-1:0] post_count;

  bmj_fifo #(
      .WIDTH   ($bits(place_cmd_t)),
      .DEPTH   (N_RX_SLOT),
      .HEAD_REG(1'b1)
  ) u_place_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_place_valid),
      .o_ready(place_in_ready),
      .i_data (i_place),
      .o_valid(place_valid),
      .i_ready(place_pop),
      .o_data (place_head),
      .o_count()
  );

  bmj_fifo #(
      .WIDTH   ($bits(rxbuf_post_t)),
      .DEPTH   (POST_DEPTH),
      .HEAD_REG(1'b1)
  ) u_post_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rxbuf_valid),
      .o_ready(),
      .i_data (i_rxbuf),
      .o_valid(post_valid),
      .i_ready(post_pop),
      .o_data (post_head),
      .o_count(post_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_space_ok <= 1'b0;
    end else begin
      o_space_ok <= !init_active_r && (int'(post_count) + POSTS_IN_FLIGHT + 1 <= POST_DEPTH);
    end
  end

  // Edge updates from the last write response of each placement
  logic  edge_push;
  edge_t edge_in;
  logic  edge_valid;
  logic  edge_pop;
  edge_t edge_head;
  logic  edge_in_ready;

  bmj_fifo #(
      .WIDTH   ($bits(edge_t)),
      .DEPTH   (EDGE_DEPTH),
      .HEAD_REG(1'b1)
  ) u_edge_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(edge_push),
      .o_ready(edge_in_ready),
      .i_data (edge_in),
      .o_valid(edge_valid),
      .i_ready(edge_pop),
      .o_data (edge_head),
      .o_count()
  );

  // Pending completion list
  logic idq_push;
  conn_id_t idq_push_conn;
  logic idq_valid;
  logic idq_pop;
  conn_id_t idq_head;

  bmj_rx_place_idq #(
      .WIDTH($bits(conn_id_t)),
      .DEPTH(N_CONN)
  ) u_idq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (idq_push),
      .i_data (idq_push_conn),
      .o_valid(idq_valid),
      .i_pop  (idq_pop),
      .o_data (idq_head)
  );

  // Offer register. The ring read is chosen from registers only, so an offer
  // waits here for one cycle and the next one is taken as this one issues.
  logic offer_valid_r;
  rxbuf_offer_t offer_r;
  logic offer_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offer_valid_r <= 1'b0;
    end else if (o_offer_ready) begin
      offer_valid_r <= i_offer_valid;
    end
    if (o_offer_ready) begin
      offer_r <= i_offer;
    end
  end

  assign o_offer_ready = !init_active_r && (!offer_valid_r || offer_take);

  // Ring pipeline, S0 picks one operation
  logic bar_op_valid;
  conn_id_t bar_conn;
  inc_t bar_inc;
  logic close_op_valid;
  conn_id_t close_conn;
  close_report_t close_report;
  logic drained_valid_r;
  conn_id_t drained_conn_r;
  logic split_pop;
  logic [CREDIT_W-1:0] split_credit_r;
  logic cpl_held;
  logic s1_valid_r;
  ring_op_e s1_op_r;
  conn_id_t s1_conn_r;
  logic s2_valid_r;
  ring_op_e s2_op_r;
  logic cpl_busy;
  ring_op_e s0_op;
  conn_id_t s0_conn;
  logic s0_issue;
  logic edge_hold;
  logic close_hold;
  logic drained_hold;
  logic bar_hold;
  logic post_hold;
  logic offer_hold;
  logic place_hold;

  assign cpl_busy = cpl_held || (s1_valid_r && (s1_op_r == RING_CPL)) ||
      (s2_valid_r && (s2_op_r == RING_CPL));

  // An operation that writes the word waits one cycle behind a write of the
  // same connection still in S1, whose result is not ready to forward yet, and
  // the next ready operation goes in its place. A placement only reads the
  // buffers, which edges, completions and offers never change where it can
  // hit, so it waits only behind a fill or a barrier. It never passes a post
  // waiting in the post queue, which also keeps the STATE entry of a FIN taken
  // by the establishing event behind that event's STATE entry with value 0 = 3.
  function automatic logic behind_write(input conn_id_t conn);
    return s1_valid_r && (s1_op_r != RING_PLACE) && (s1_conn_r == conn);
  endfunction

  assign edge_hold = behind_write(edge_head.conn);
  assign close_hold = behind_write(close_conn);
  assign drained_hold = behind_write(drained_conn_r);
  assign bar_hold = behind_write(bar_conn);
  assign post_hold = behind_write(post_head.conn);
  assign offer_hold = behind_write(offer_r.conn);
  assign place_hold = post_valid || (s1_valid_r && (s1_conn_r == place_head.conn) &&
      ((s1_op_r == RING_POST) || (s1_op_r == RING_BARRIER)));

  // The closing report goes first. Its word reads the report from the barrier
  // register in S2, so it must pass S2 before another barrier can bring the
  // next report.
  always_comb begin
    s0_op   = RING_IDLE;
    s0_conn = '0;
    if (init_active_r) begin
      s0_op = RING_IDLE;
    end else if (close_op_valid && !close_hold) begin
      s0_op   = RING_CLOSE;
      s0_conn = close_conn;
    end else if (drained_valid_r && !drained_hold) begin
      s0_op   = RING_DRAINED;
      s0_conn = drained_conn_r;
    end else if (edge_valid && !edge_hold) begin
      s0_op   = RING_EDGE;
      s0_conn = edge_head.conn;
    end else if (bar_op_valid && !bar_hold) begin
      s0_op   = RING_BARRIER;
      s0_conn = bar_conn;
    end else if (idq_valid && !cpl_busy && !behind_write(idq_head)) begin
      s0_op   = RING_CPL;
      s0_conn = idq_head;
    end else if (post_valid && !post_hold) begin
      s0_op   = RING_POST;
      s0_conn = post_head.conn;
    end else if (offer_valid_r && !offer_hold) begin
      s0_op   = RING_OFFER;
      s0_conn = offer_r.conn;
    end else if (place_valid && (split_credit_r != '0) && !place_hold) begin
      s0_op   = RING_PLACE;
      s0_conn = place_head.conn;
    end
  end

  assign s0_issue  = (s0_op != RING_IDLE);
  assign edge_pop  = s0_issue && (s0_op == RING_EDGE);
  assign idq_pop   = s0_issue && (s0_op == RING_CPL);
  assign post_pop  = s0_issue && (s0_op == RING_POST);
  assign place_pop = s0_issue && (s0_op == RING_PLACE);
  assign offer_take = s0_issue && (s0_op == RING_OFFER);

  // Drained notice of bmj_tx_build, one at a time
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drained_valid_r <= 1'b0;
    end else if (i_drained_valid) begin
      drained_valid_r <= 1'b1;
    end else if (s0_issue && (s0_op == RING_DRAINED)) begin
      drained_valid_r <= 1'b0;
    end
    if (i_drained_valid) begin
      drained_conn_r <= i_drained_conn;
    end
  end

  assign o_drained_ready = !drained_valid_r;

  logic ram_we;
  logic [CONN_AW-1:0] ram_wr_addr;
  ring_t ram_wr_data;
  ring_t ram_rd_data;
  logic s2_write;
  conn_id_t s2_conn_r;
  ring_t s2_new;

  assign ram_we = init_active_r || s2_write;
  assign ram_wr_addr = init_active_r ? init_conn_r : CONN_AW'(s2_conn_r);
  assign ram_wr_data = init_active_r ? '0 : s2_new;

  bmj_ram_1r1w #(
      .WIDTH  (RING_W),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (ram_we),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_en  (s0_issue),
      .i_rd_addr(CONN_AW'(s0_conn)),
      .o_rd_data(ram_rd_data)
  );

  // S1: ring word with the last write forwarded
  place_cmd_t s1_place_r;
  seq_t s1_end_r;
  rxbuf_post_t s1_post_r;
  inc_t s1_offer_inc_r;
  edge_t s1_edge_r;
  logic fwd_valid_r;
  conn_id_t fwd_conn_r;
  ring_t fwd_word_r;
  ring_t s1_word;
  logic [N_RING-1:0] s1_live;
  logic [N_RING-1:0] s1_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_op_r <= s0_op;
    s1_conn_r <= s0_conn;
    s1_place_r <= place_head;
    s1_end_r <= place_head.seq + seq_t'(place_head.len);
    s1_post_r <= post_head;
    s1_offer_inc_r <= offer_r.inc;
    s1_edge_r <= edge_head;
  end

  assign s1_word = (fwd_valid_r && (fwd_conn_r == s1_conn_r)) ? fwd_word_r : ram_rd_data;

  always_comb begin
    for (int i = 0; i < N_RING; i++) begin
      logic [IDX_W-1:0] pos;
      pos = IDX_W'(i) - s1_word.head;
      s1_live[i] = (CNT_W'(pos) < s1_word.count);
      s1_done[i] = s1_live[i] && seq_le(s1_word.ring[i].stop, s1_edge_r.rcv_nxt);
    end
  end

  // Placement cut
  logic split_valid;
  place_cmd_t split_cmd;
  logic [N_RING-1:0] split_mask;
  piece_t [N_RING-1:0] split_piece;

  bmj_rx_place_split #(
      .N_RING(N_RING)
  ) u_split (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s1_valid_r && (s1_op_r == RING_PLACE)),
      .i_cmd  (s1_place_r),
      .i_end  (s1_end_r),
      .i_match(s1_word.live && (s1_word.inc == s1_place_r.inc)),
      .i_live (s1_live),
      .i_buf  (s1_word.ring),
      .o_valid(split_valid),
      .o_cmd  (split_cmd),
      .o_mask (split_mask),
      .o_piece(split_piece)
  );

  // S2: new ring word
  ring_t s2_word_r;
  logic [N_RING-1:0] s2_done_r;
  inc_t s2_inc_r;
  rxbuf_post_t s2_post_r;
  edge_t s2_edge_r;
  status_e offer_status;
  logic cpl_load;
  cpl_req_t cpl_next;
  logic bar_exec_done;
  logic bar_exec_wait;
  logic cpl_entry;
  logic cpl_free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r && (s1_op_r != RING_PLACE);
    end
  end

  always_ff @(posedge i_clk) begin
    s2_op_r   <= s1_op_r;
    s2_conn_r <= s1_conn_r;
    s2_word_r <= s1_word;
    s2_done_r <= s1_done;
    s2_post_r <= s1_post_r;
    s2_edge_r <= s1_edge_r;
    case (s1_op_r)
      RING_EDGE: s2_inc_r <= s1_edge_r.inc;
      RING_POST: s2_inc_r <= s1_post_r.inc;
      RING_OFFER: s2_inc_r <= s1_offer_inc_r;
      RING_BARRIER: s2_inc_r <= bar_inc;
      default: s2_inc_r <= s1_word.inc;
    endcase
  end

  // Queue pairs whose completion store is full, a cycle late
  logic [N_QP-1:0] qp_full_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qp_full_r <= '0;
    end else begin
      qp_full_r <= i_qp_full;
    end
  end

  bmj_rx_place_word #(
      .N_RING(N_RING),
      .N_QP  (N_QP),
      .RING_T(ring_t)
  ) u_word (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (s2_valid_r),
      .i_op             (s2_op_r),
      .i_conn           (s2_conn_r),
      .i_word           (s2_word_r),
      .i_done           (s2_done_r),
      .i_inc            (s2_inc_r),
      .i_post           (s2_post_r),
      .i_edge           (s2_edge_r),
      .i_close          (close_report),
      .i_qp_full        (qp_full_r),
      .o_write          (s2_write),
      .o_word           (s2_new),
      .o_idq_push       (idq_push),
      .o_idq_conn       (idq_push_conn),
      .o_offer_status   (offer_status),
      .o_cpl_load       (cpl_load),
      .o_cpl_entry      (cpl_entry),
      .o_cpl_free       (cpl_free),
      .o_cpl            (cpl_next),
      .o_bar_exec_done  (bar_exec_done),
      .o_bar_exec_wait  (bar_exec_wait)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
    end else begin
      fwd_valid_r <= s2_write;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_conn_r <= s2_conn_r;
    fwd_word_r <= s2_new;
  end

  // Offer answer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_offer_resp_valid <= 1'b0;
    end else begin
      o_offer_resp_valid <= s2_valid_r && (s2_op_r == RING_OFFER);
    end
  end

  always_ff @(posedge i_clk) begin
    o_offer_status <= offer_status;
  end

  // Completion output, which also frees the IDs of the closing reports we took over.
  // The ID field is wider than the small build's IDs.
  /* verilator lint_off UNUSEDSIGNAL */
  conn_id_t id_free_conn;
  /* verilator lint_on UNUSEDSIGNAL */

  bmj_rx_place_cpl u_cpl (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_load      (cpl_load),
      .i_cpl       (cpl_next),
      .i_entry     (cpl_entry),
      .i_free      (cpl_free),
      .o_busy      (cpl_held),
      .o_valid     (o_cpl_valid),
      .i_ready     (i_cpl_ready),
      .o_cpl       (o_cpl),
      .o_free_valid(o_id_free_valid),
      .o_free_conn (id_free_conn)
  );

  assign o_id_free = CONN_AW'(id_free_conn);

  // Placement credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_credit_r <= CREDIT_W'(SPLIT_DEPTH);
    end else begin
      split_credit_r <= split_credit_r - CREDIT_W'(place_pop) + CREDIT_W'(split_pop);
    end
  end

  // Placement writes
  logic wr_issue;
  logic rec_push;

  bmj_rx_place_wr #(
      .N_RING     (N_RING),
      .SPLIT_DEPTH(SPLIT_DEPTH)
  ) u_wr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_split_valid(split_valid),
      .i_split_cmd  (split_cmd),
      .i_split_mask (split_mask),
      .i_split_piece(split_piece),
      .o_split_pop  (split_pop),
      .o_wr_valid   (o_wr_valid),
      .i_wr_ready   (i_wr_ready),
      .o_wr_req     (o_wr_req),
      .o_wr_issue   (wr_issue),
      .i_wrr_valid  (i_wrr_valid),
      .i_wrr        (i_wrr),
      .i_src_valid  (i_src_valid),
      .i_src_user   (i_src_user),
      .o_rec_push   (rec_push),
      .o_edge_valid (edge_push),
      .i_edge_ready (edge_in_ready),
      .o_edge       (edge_in),
      .o_free_valid (o_free_valid),
      .o_free_slot  (o_free_slot)
  );

  // Close barrier
  bmj_rx_place_bar u_bar (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_barrier_valid(i_barrier_valid),
      .i_barrier      (i_barrier),
      .o_barrier_ack  (o_barrier_ack),
      .o_barrier_owed (o_barrier_owed),
      .i_close_valid  (i_close_valid),
      .i_close        (i_close),
      .i_place_valid  (i_place_valid),
      .i_rxbuf_valid  (i_rxbuf_valid),
      .i_place_done   (split_pop),
      .i_post_done    (s2_valid_r && (s2_op_r == RING_POST)),
      .i_wr_issue     (wr_issue),
      .i_wrr_valid    (i_wrr_valid),
      .i_rec_push     (rec_push),
      .i_rec_pop      (edge_push),
      .o_op_valid     (bar_op_valid),
      .o_conn         (bar_conn),
      .o_inc          (bar_inc),
      .i_op_issue     (s0_issue && (s0_op == RING_BARRIER)),
      .i_exec_done    (bar_exec_done),
      .i_exec_wait    (bar_exec_wait),
      .o_close_op_valid(close_op_valid),
      .o_close_conn   (close_conn),
      .o_close        (close_report),
      .i_close_issue  (s0_issue && (s0_op == RING_CLOSE))
  );

  // Checks
`ifndef SYNTHESIS
  logic [N_CONN-1:0] idq_listed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idq_listed_r <= '0;
    end else begin
      if (idq_pop) begin
        idq_listed_r[CONN_AW'(idq_head)] <= 1'b0;
      end
      if (idq_push) begin
        idq_listed_r[CONN_AW'(idq_push_conn)] <= 1'b1;
      end
    end
  end

  a_drained_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_drained_valid |-> o_drained_ready);
  a_idq_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      idq_push |-> (!idq_listed_r[CONN_AW'(idq_push_conn)] ||
      (idq_pop && (idq_head == idq_push_conn))));
  a_place_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_place_valid |-> place_in_ready);
  a_post_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rxbuf_valid |-> (int'(post_count) < POST_DEPTH));
  a_offer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_offer_valid && !o_offer_ready) |=> (i_offer_valid && $stable(
      i_offer
  )));
  a_offer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (offer_valid_r && !offer_take) |=> (offer_valid_r && $stable(
      offer_r
  )));
  a_edge_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) edge_push |-> edge_in_ready);
  a_split_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(split_credit_r) <= SPLIT_DEPTH);
  a_ring_pow2 :
  assert property (@(posedge i_clk) (N_RING & (N_RING - 1)) == 0);
`endif

endmodule

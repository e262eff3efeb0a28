// New ring word of one ring operation in S2 of bmj_rx_place
module bmj_rx_place_word
  import bmj_pkg::*;
  import bmj_rx_place_pkg::*;
#(
    parameter int N_RING = 8,
    parameter int N_QP = LARGE_N_QP,
    parameter type RING_T = logic
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    input ring_op_e i_op,
    input conn_id_t i_conn,
    input RING_T i_word,
    input logic [N_RING-1:0] i_done,
    input inc_t i_inc,
    input rxbuf_post_t i_post,
    input edge_t i_edge,
    input close_report_t i_close,
    input logic [N_QP-1:0] i_qp_full,
    output logic o_write,
    output RING_T o_word,
    output logic o_idq_push,
    output conn_id_t o_idq_conn,
    output status_e o_offer_status,
    output logic o_cpl_load,
    output logic o_cpl_entry,
    output logic o_cpl_free,
    output cpl_req_t o_cpl,
    output logic o_bar_exec_done,
    output logic o_bar_exec_wait
);

  localparam int IDX_W = width_of(N_RING);
  localparam int CNT_W = $clog2(N_RING + 1);
  localparam logic [31:0] STATE_PEER_FIN = 32'd1;
  localparam logic [31:0] STATE_CLOSED = 32'd2;
  localparam logic [31:0] STATE_ESTABLISHED = 32'd3;

  logic [IDX_W-1:0] tail;
  logic [CNT_W-1:0] done_count;
  logic match;
  logic listed;
  logic full;
  logic qp_held;

  // Reports the word still owes, each of which lists the connection. A closing
  // report waiting for tx_build's drained notice does not.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic pending(input RING_T word);
    return word.pend_established || word.pend_ok || word.pend_fin || word.pend_abort ||
        (word.pend_close && !word.sends_owed);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign tail = i_word.head + IDX_W'(i_word.count);
  assign match = i_word.live && (i_word.inc == i_inc);
  assign listed = pending(i_word);
  assign qp_held = i_qp_full[i_word.qp[$clog2(N_QP)-1:0]];
  assign full = (int'(i_word.count) + int'(i_word.reserved) >= N_RING);

  always_comb begin
    done_count = '0;
    for (int i = 0; i < N_RING; i++) begin
      done_count = done_count + CNT_W'(i_done[i]);
    end
  end

  always_comb begin
    o_word = i_word;
    o_write = 1'b0;
    o_idq_push = 1'b0;
    o_idq_conn = i_conn;
    o_offer_status = ST_OK;
    o_cpl_load = 1'b0;
    o_cpl_entry = 1'b1;
    o_cpl_free = 1'b0;
    o_cpl = '0;
    o_cpl.kind = CQ_RECV;
    o_cpl.qp = i_word.qp;
    o_cpl.conn = i_conn;
    o_cpl.inc = i_word.inc;
    o_cpl.value0 = i_word.in_order;
    o_bar_exec_done = 1'b0;
    o_bar_exec_wait = 1'b0;

    if (i_valid) begin
      case (i_op)
        // In-order edge passed after its writes completed
        RING_EDGE: begin
          if (match) begin
            o_write = 1'b1;
            o_word.head = i_word.head + IDX_W'(done_count);
            o_word.count = i_word.count - done_count;
            o_word.done = i_word.done + 32'(done_count);
            o_word.in_order = i_edge.rcv_nxt;
            o_word.err = i_word.err || i_edge.err;
            if ((done_count != '0) || (i_edge.rcv_nxt != i_word.in_order) ||
                i_edge.err) begin
              o_word.pend_ok = 1'b1;
              o_idq_push = !listed;
            end
            if (i_edge.fin) begin
              o_word.pend_fin = 1'b1;
              o_idq_push = !listed;
            end
          end
        end

        // Ring opened by an allocation, the connection established, or a
        // reserved entry filled from W. An opening that lands on a word still
        // in the list does not add it a second time.
        RING_POST: begin
          if (i_post.init) begin
            o_write = 1'b1;
            o_word = '0;
            o_word.live = 1'b1;
            o_word.inc = i_post.inc;
            o_word.qp = i_post.qp;
            o_word.in_order = i_post.seq_start;
            if (i_post.established) begin
              o_word.pend_established = 1'b1;
              o_word.options = pack_options(i_post.options);
              o_idq_push = !listed;
            end
          end else if (match && i_post.established) begin
            o_write = 1'b1;
            o_word.pend_established = 1'b1;
            o_word.options = pack_options(i_post.options);
            o_idq_push = !listed;
          end else if (match && (i_word.reserved != '0)) begin
            o_write = 1'b1;
            o_word.count = i_word.count + 1'b1;
            o_word.reserved = i_word.reserved - 1'b1;
            o_word.ring[tail].addr = i_post.addr;
            o_word.ring[tail].start = i_post.seq_start;
            o_word.ring[tail].stop = i_post.seq_start + i_post.len;
          end
        end

        // Reservation for a buffer that dispatch offers
        RING_OFFER: begin
          if (!match) begin
            o_offer_status = ST_UNKNOWN_CONN;
          end else if (full) begin
            o_offer_status = ST_RING_FULL;
          end else begin
            o_write = 1'b1;
            o_word.reserved = i_word.reserved + 1'b1;
          end
        end

        // Remaining buffers are dropped and reported as aborted
        RING_BARRIER: begin
          o_bar_exec_done = 1'b1;
          if (match) begin
            o_write = 1'b1;
            o_word.live = 1'b0;
            o_word.count = '0;
            o_word.reserved = '0;
            if (i_word.count != '0) begin
              o_word.pend_abort = 1'b1;
              o_word.abort_count = i_word.count;
              o_idq_push = !listed;
            end
          end
          o_bar_exec_wait = pending(o_word);
        end

        // Closing report of a barrier that left reports owed. It goes out
        // after them, and the ID is freed once it has been taken.
        RING_CLOSE: begin
          o_write = 1'b1;
          o_word.pend_close = 1'b1;
          o_word.close_report = i_close.report;
          o_word.close_status = i_close.status[3:0];
          o_word.sends_owed = i_word.sends_owed ^ i_close.sends;
          o_idq_push = !listed && pending(o_word);
        end

        // The hand-over and tx_build's drained notice come in either order,
        // so each flips sends_owed. A notice that comes first leaves it set
        // on a word that has no closing report yet, and the hand-over clears
        // it again.
        RING_DRAINED: begin
          o_write = 1'b1;
          o_word.sends_owed = !i_word.sends_owed;
          o_idq_push = !listed && pending(o_word);
        end

        // A queue pair with a full store goes to the back of the list with its
        // pending state kept, so it never blocks the output for the others.
        // The STATE entry of the established connection goes first, then the
        // RECV entry, the FIN's STATE entry, the ABORTED entry and the closing
        // STATE entry, each on its own pass through the list.
        RING_CPL: begin
          o_write = !qp_held;
          if (qp_held) begin
            o_idq_push = 1'b1;
          end else if (i_word.pend_established) begin
            o_cpl_load = 1'b1;
            o_cpl.kind = CQ_STATE;
            o_cpl.status = ST_OK;
            o_cpl.value0 = STATE_ESTABLISHED;
            o_cpl.value1 = unpack_options(i_word.options);
            o_word.pend_established = 1'b0;
          end else if (i_word.pend_ok) begin
            o_cpl_load = 1'b1;
            o_cpl.status = i_word.err ? ST_DMA_ERROR : ST_OK;
            o_cpl.value1 = i_word.done;
            o_word.pend_ok = 1'b0;
            o_word.err = 1'b0;
          end else if (i_word.pend_fin) begin
            o_cpl_load = 1'b1;
            o_cpl.kind = CQ_STATE;
            o_cpl.status = ST_OK;
            o_cpl.value0 = STATE_PEER_FIN;
            o_word.pend_fin = 1'b0;
          end else if (i_word.pend_abort) begin
            o_cpl_load = 1'b1;
            o_cpl.status = ST_ABORTED;
            o_cpl.value1 = i_word.done + 32'(i_word.abort_count);
            o_word.pend_abort = 1'b0;
            o_word.abort_count = '0;
          end else if (i_word.pend_close && !i_word.sends_owed) begin
            o_cpl_load = 1'b1;
            o_cpl_entry = i_word.close_report;
            o_cpl_free = 1'b1;
            o_cpl.kind = CQ_STATE;
            o_cpl.status = status_e'(8'(i_word.close_status));
            o_cpl.value0 = STATE_CLOSED;
            o_word.pend_close = 1'b0;
          end
          if (!qp_held) begin
            o_idq_push = pending(o_word);
          end
        end

        default: begin
        end
      endcase
    end
  end

`ifndef SYNTHESIS
  a_fill_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_POST) && !i_post.init && !i_post.established && match) |->
      (i_word.reserved != '0));
  a_established_qp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_POST) && !i_post.init && i_post.established && match) |->
      (i_post.qp == i_word.qp));
  a_established_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_CPL) && o_cpl_load &&
       ((o_cpl.kind == CQ_RECV) ||
       ((o_cpl.kind == CQ_STATE) && (o_cpl.value0 == STATE_PEER_FIN)))) |->
      !i_word.pend_established);
  a_held_requeued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_CPL) && qp_held) |-> (o_idq_push && !o_cpl_load && !o_write));
  a_close_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cpl_free |-> !pending(o_word));
  a_owed_own :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_BARRIER) && pending(i_word)) |-> match);
  a_close_dead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_CLOSE)) |-> (!i_word.live && !i_word.pend_close));
  a_close_sends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_CLOSE) && !i_close.sends) |-> !i_word.sends_owed);
  a_drained_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_DRAINED)) |-> (i_word.pend_close == i_word.sends_owed));
  a_close_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid && (i_op == RING_CLOSE)) |-> (i_close.status[7:4] == '0));
  a_ring_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_write |-> (int'(o_word.count) + int'(o_word.reserved) <= N_RING));
`endif

endmodule

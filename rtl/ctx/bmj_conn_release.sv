// Close barrier: one release at a time, from the lookup delete and the
// acknowledgements of every unit to the ID's return and the closing report
//
// A release waits while its connection still has an insert pending. It then
// deletes the tuple (a failed insert has none), broadcasts the barrier, and
// collects the acknowledgements and the delete's answer. A STATE entry owed
// to the host is pushed only after that, so the ABORTED entries of the
// connection's sends and buffers are always ahead of it. A report whose queue
// pair has a full completion list moves to the held queue with its ID, and the
// barrier goes on with the next release. The ID returns to the free list when
// the report is pushed. When bmj_rx_place still owes the connection receive
// reports, or bmj_tx_build ABORTED send entries, bmj_rx_place takes the
// closing report and later frees the ID itself.
module bmj_conn_release
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
#(
    parameter  int N_CONN     = 8192,
    parameter  int N_QP       = 64,
    localparam int ID_W       = width_of(N_CONN),
    localparam int ID_COUNT_W = $clog2(N_CONN + 1),
    localparam int QPI_W      = width_of(N_QP)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [N_QP-1:0] i_qp_full,
    input logic i_release_valid,
    input closing_t i_closing,
    output release_t o_head,
    input logic i_waiting,
    input logic i_failed,
    output logic o_checking,
    output logic o_want_delete,
    input logic i_delete_issue,
    input logic i_delete_resp,
    output logic o_barrier_valid,
    output barrier_req_t o_barrier,
    input barrier_t i_barrier_ack,
    input logic i_barrier_owed,
    input logic i_sends_owed,
    input logic i_tx_cpl_busy,
    output logic o_close_valid,
    output close_report_t o_close,
    input logic i_id_free_valid,
    input logic [ID_W-1:0] i_id_free,
    output logic o_want_report,
    output closing_t o_report,
    input logic i_report_push,
    output logic o_passed,
    output logic o_free,
    output logic [ID_W-1:0] o_free_id
);

  typedef enum logic [2:0] {
    REL_IDLE = 3'd0,
    REL_CHECK = 3'd1,
    REL_DELETE = 3'd2,
    REL_COLLECT = 3'd3,
    REL_FREE = 3'd4,
    REL_REPORT = 3'd5,
    REL_HAND = 3'd6
  } rel_state_e;

  logic rel_valid;
  logic [ID_COUNT_W-1:0] rel_count;
  rel_state_e state_r;
  rel_state_e state_nxt;
  barrier_t acks_r;
  logic owed_r;
  logic owed;
  logic sends_owed_r;
  logic sends_owed;
  logic hand;
  logic own_free;
  logic deleted_r;
  logic skip_delete_r;
  closing_t head;
  logic pop;
  logic head_full;
  logic head_want;
  logic park;

  bmj_conn_queue #(
      .WIDTH($bits(closing_t)),
      .DEPTH(N_CONN)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_release_valid),
      .i_push_data (i_closing),
      .o_head_valid(rel_valid),
      .o_head      (head),
      .i_pop       (pop),
      .o_count     (rel_count)
  );

  // Reports held for full queue pairs. Every status code fits in four bits,
  // which packs two entries into a tile word.
  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
    qp_id_t qp;
    logic [3:0] status;
  } held_t;

  logic [N_QP-1:0] qp_full_r;
  logic held_valid;
  logic held_ready;
  logic held_full;
  logic held_want;
  logic held_pop;
  held_t held_push_data;
  held_t held_head;
  logic [$bits(held_t)-1:0] held_bits;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qp_full_r <= '0;
    end else begin
      qp_full_r <= i_qp_full;
    end
  end

  assign head_full = qp_full_r[head.rel.qp[QPI_W-1:0]];
  assign head_want = (state_r == REL_REPORT) && !head_full;
  assign park = (state_r == REL_REPORT) && head_full && held_ready;

  assign held_head = held_t'(held_bits);
  assign held_full = qp_full_r[held_head.qp[QPI_W-1:0]];
  // An ID from bmj_rx_place goes first, then the barrier's own in REL_FREE
  assign held_want = held_valid && !held_full && !head_want && (state_r != REL_FREE) &&
      !i_id_free_valid;
  assign held_pop = held_want && i_report_push;
  assign held_push_data = '{
          conn: head.rel.conn,
          inc: head.rel.inc,
          qp: head.rel.qp,
          status: head.status[3:0]
      };

  // The queue has a place for every ID
  bmj_held_queue #(
      .WIDTH($bits(held_t)),
      .DEPTH(N_CONN)
  ) u_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (park),
      .i_push_data(held_push_data),
      .o_ready    (held_ready),
      .o_valid    (held_valid),
      .o_head     (held_bits),
      .i_head_full(held_full),
      .i_pop      (held_pop)
  );

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      REL_IDLE: begin
        if (rel_valid) begin
          state_nxt = REL_CHECK;
        end
      end
      REL_CHECK: begin
        if (!i_waiting) begin
          state_nxt = i_failed ? REL_COLLECT : REL_DELETE;
        end
      end
      REL_DELETE: begin
        if (i_delete_issue) begin
          state_nxt = REL_COLLECT;
        end
      end
      REL_COLLECT: begin
        if ((&(acks_r | i_barrier_ack)) && (deleted_r || i_delete_resp)) begin
          if (owed || sends_owed) begin
            state_nxt = REL_HAND;
          end else begin
            state_nxt = head.report ? REL_REPORT : REL_FREE;
          end
        end
      end
      REL_REPORT: begin
        if (park) begin
          state_nxt = REL_IDLE;
        end else if (head_want && i_report_push) begin
          state_nxt = REL_FREE;
        end
      end
      REL_FREE: begin
        if (!i_id_free_valid) begin
          state_nxt = REL_IDLE;
        end
      end
      REL_HAND: begin
        if (hand) begin
          state_nxt = REL_IDLE;
        end
      end
      default: begin
        state_nxt = REL_IDLE;
      end
    endcase
  end

  // The barrier goes out as the check ends; acks may come in that same cycle
  assign o_barrier_valid = (state_r == REL_CHECK) && !i_waiting;
  assign o_head = head.rel;
  assign o_barrier.conn = head.rel.conn;
  assign o_barrier.inc = head.rel.inc;
  assign o_checking = (state_r == REL_CHECK);
  assign o_want_delete = (state_r == REL_DELETE);
  assign o_want_report = head_want || held_want;
  assign pop = own_free || park || hand;
  assign o_passed = pop;
  assign own_free = (state_r == REL_FREE) && !i_id_free_valid;
  assign o_free = i_id_free_valid || own_free || held_pop;

  always_comb begin
    if (i_id_free_valid) begin
      o_free_id = i_id_free;
    end else if (state_r == REL_FREE) begin
      o_free_id = ID_W'(head.rel.conn);
    end else begin
      o_free_id = ID_W'(held_head.conn);
    end
  end

  // Hand-over to bmj_rx_place, once tx_build's ABORTED entries have left
  assign owed = owed_r || (i_barrier_owed && i_barrier_ack.rx_place);
  assign sends_owed = sends_owed_r || (i_sends_owed && i_barrier_ack.tx_build);
  assign hand = (state_r == REL_HAND) && !i_tx_cpl_busy;
  assign o_close_valid = hand;
  assign o_close.report = head.report;
  assign o_close.sends = sends_owed_r;
  assign o_close.status = head.status;

  always_comb begin
    o_report = head;
    if (!head_want) begin
      o_report = '0;
      o_report.rel.conn = held_head.conn;
      o_report.rel.inc = held_head.inc;
      o_report.rel.qp = held_head.qp;
      o_report.report = 1'b1;
      o_report.status = status_e'(8'(held_head.status));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REL_IDLE;
      acks_r <= '0;
      owed_r <= 1'b0;
      sends_owed_r <= 1'b0;
      deleted_r <= 1'b0;
      skip_delete_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (o_barrier_valid) begin
        acks_r <= i_barrier_ack;
        owed_r <= i_barrier_owed && i_barrier_ack.rx_place;
        sends_owed_r <= i_sends_owed && i_barrier_ack.tx_build;
        deleted_r <= i_failed;
        skip_delete_r <= i_failed;
      end else if (state_r != REL_IDLE) begin
        acks_r <= acks_r | i_barrier_ack;
        owed_r <= owed;
        sends_owed_r <= sends_owed;
        deleted_r <= deleted_r || i_delete_resp;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_release_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_valid |-> (int'(rel_count) < N_CONN));
  a_del_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_delete_resp |-> (state_r == REL_COLLECT && !deleted_r && !skip_delete_r));
  a_ack_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_barrier_ack != '0) |->
      (o_barrier_valid || state_r == REL_DELETE || state_r == REL_COLLECT));
  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == REL_DELETE || state_r == REL_COLLECT) |-> ((acks_r & i_barrier_ack) == '0));
  a_report_after_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_report_push && head_want) |-> ((&acks_r) && deleted_r));
  a_report_wanted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_report_push |-> o_want_report);
  a_report_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_want_report |-> !qp_full_r[o_report.rel.qp[QPI_W-1:0]]);
  a_held_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) park |-> (head.status[7:4] == '0));
  a_owed_with_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_barrier_owed |-> i_barrier_ack.rx_place);
  a_sends_owed_with_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sends_owed |-> i_barrier_ack.tx_build);
  a_one_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({i_id_free_valid, own_free, held_pop}));
  a_hand_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hand |-> (head.status[7:4] == '0));
  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == REL_REPORT && head_full) |-> held_ready);
`endif

endmodule

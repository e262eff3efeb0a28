// Close barrier: one release at a time, from the lookup delete and the
// acknowledgements of every unit to the ID's return and the closing report
//
// A release waits while its connection still has an insert pending. It then
// deletes the tuple (a failed insert has none), broadcasts the barrier, and
// collects the acknowledgements and the delete's answer. A STATE entry owed
// to the host is pushed only after that, so the ABORTED entries of the
// connection's sends and buffers are always ahead of it.
module bmj_conn_release
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
#(
    parameter  int N_CONN     = 8192,
    localparam int ID_W       = width_of(N_CONN),
    localparam int ID_COUNT_W = $clog2(N_CONN + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_release_valid,
    input closing_t i_closing,
    output closing_t o_head,
    input logic i_waiting,
    input logic i_failed,
    output logic o_checking,
    output logic o_want_delete,
    input logic i_delete_issue,
    input logic i_delete_resp,
    output logic o_barrier_valid,
    output barrier_req_t o_barrier,
    input barrier_t i_barrier_ack,
    output logic o_want_report,
    input logic i_report_push,
    output logic o_free,
    output logic [ID_W-1:0] o_free_id
);

  typedef enum logic [2:0] {
    REL_IDLE = 3'd0,
    REL_CHECK = 3'd1,
    REL_DELETE = 3'd2,
    REL_COLLECT = 3'd3,
    REL_FREE = 3'd4,
    REL_REPORT = 3'd5
  } rel_state_e;

  logic rel_valid;
  logic [ID_COUNT_W-1:0] rel_count;
  rel_state_e state_r;
  rel_state_e state_nxt;
  barrier_t acks_r;
  logic deleted_r;
  logic skip_delete_r;

  bmj_conn_queue #(
      .WIDTH($bits(closing_t)),
      .DEPTH(N_CONN)
  ) u_release (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_release_valid),
      .i_push_data (i_closing),
      .o_head_valid(rel_valid),
      .o_head      (o_head),
      .i_pop       (o_free),
      .o_count     (rel_count)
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
          state_nxt = o_head.report ? REL_REPORT : REL_FREE;
        end
      end
      REL_REPORT: begin
        if (i_report_push) begin
          state_nxt = REL_FREE;
        end
      end
      default: begin
        state_nxt = REL_IDLE;
      end
    endcase
  end

  // The barrier goes out as the check ends; acks may come in that same cycle
  assign o_barrier_valid = (state_r == REL_CHECK) && !i_waiting;
  assign o_barrier.conn = o_head.rel.conn;
  assign o_barrier.inc = o_head.rel.inc;
  assign o_checking = (state_r == REL_CHECK);
  assign o_want_delete = (state_r == REL_DELETE);
  assign o_want_report = (state_r == REL_REPORT);
  assign o_free = (state_r == REL_FREE);
  assign o_free_id = ID_W'(o_head.rel.conn);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= REL_IDLE;
      acks_r <= '0;
      deleted_r <= 1'b0;
      skip_delete_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (o_barrier_valid) begin
        acks_r <= i_barrier_ack;
        deleted_r <= i_failed;
        skip_delete_r <= i_failed;
      end else if (state_r != REL_IDLE) begin
        acks_r <= acks_r | i_barrier_ack;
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
      i_report_push |-> (state_r == REL_REPORT && (&acks_r) && deleted_r));
`endif

endmodule

// Pending entries: one per allocation whose insert has not been answered
//
// An entry is taken at allocation and keeps the queue pair and cookie of the
// allocating command, or the tuple, listener and negotiated options of a SYN.
// The insert result closes it, except that a CONNECT keeps it until its SYN
// request has left, and a passive entry also waits out its guard before it
// asks for its SYN-ACK. A passive entry that reuses a tuple is held until its
// ticket shows that the old connection's release has been freed.
module bmj_conn_pend
  import bmj_pkg::*;
#(
    parameter  int N_CONN       = 8192,
    parameter  int N_PEND       = 8,
    parameter  int GUARD_CYCLES = 128,
    localparam int PEND_W       = width_of(N_PEND),
    localparam int COUNT_W      = $clog2(N_PEND + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_alloc,
    input logic i_alloc_syn,
    input conn_id_t i_alloc_conn,
    input logic i_alloc_connect,
    input qp_id_t i_alloc_qp,
    input logic [63:0] i_alloc_cookie,
    input offload_t i_alloc_offload,
    input logic [LISTEN_W-1:0] i_alloc_listen,
    input logic [LISTEN_GEN_W-1:0] i_alloc_listen_gen,
    input logic i_alloc_hit,
    input logic i_alloc_reopen,
    input conn_id_t i_alloc_old_conn,
    input inc_t i_alloc_old_inc,
    output logic o_any_free,
    output logic [N_PEND-1:0] o_new,
    output logic [PEND_W-1:0] o_new_index,
    output logic [N_PEND-1:0] o_syn_candidate,
    output tuple_t [N_PEND-1:0] o_tuple,
    input logic i_syn_repeat,
    input logic [N_PEND-1:0] i_syn_match,
    input logic i_ins_resp,
    input lookup_resp_t i_lookup_resp,
    output logic o_resp_passive,
    output logic o_resp_connect,
    output qp_id_t o_resp_qp,
    output logic [63:0] o_resp_cookie,
    output logic [PEND_W-1:0] o_resp_index,
    output logic [COUNT_W-1:0] o_waiting_count,
    output logic [COUNT_W-1:0] o_inserting_count,
    output logic o_guard_valid,
    input logic i_guard_push,
    output logic [PEND_W-1:0] o_guard_index,
    output logic o_guard_repeat,
    output conn_id_t o_guard_conn,
    output inc_t o_guard_inc,
    output qp_id_t o_guard_qp,
    input logic i_start_pop,
    input logic [PEND_W-1:0] i_start_index,
    input conn_id_t i_rel_conn,
    input logic i_rel_checking,
    input logic i_barrier_valid,
    output logic o_rel_waiting,
    output logic o_rel_failed,
    input logic i_release_valid,
    input logic i_rel_passed,
    input logic i_reopen_done,
    input conn_id_t i_reopen_conn,
    input inc_t i_reopen_inc,
    input logic [PEND_W-1:0] i_passive_index,
    output logic o_passive_hold,
    output host_event_t o_passive_ev,
    input logic [PEND_W-1:0] i_reopen_index,
    output host_event_t o_reopen_ev
);

  localparam int GUARD_W = $clog2(GUARD_CYCLES + 1);
  // Release tickets count pushes and frees of the release queue, one bit
  // wider than its depth so that a serial compare holds
  localparam int TICKET_W = $clog2(N_CONN + 1) + 1;

  logic [N_PEND-1:0] pend_valid_r;
  logic [N_PEND-1:0] pend_failed_r;
  logic [N_PEND-1:0] pend_connect_r;
  logic [N_PEND-1:0] pend_start_r;
  logic [N_PEND-1:0] pend_passive_r;
  logic [N_PEND-1:0] pend_pushed_r;
  logic [N_PEND-1:0] pend_repeat_r;
  logic [N_PEND-1:0] pend_hold_r;
  logic [N_PEND-1:0] pend_reopen_r;
  logic [N_PEND-1:0] pend_ticket_valid_r;
  logic [TICKET_W-1:0] pend_ticket_r[N_PEND];
  conn_id_t pend_old_conn_r[N_PEND];
  inc_t pend_old_inc_r[N_PEND];
  logic [GUARD_W-1:0] pend_guard_r[N_PEND];
  offload_t pend_offload_r[N_PEND];
  logic [LISTEN_W-1:0] pend_listen_r[N_PEND];
  logic [LISTEN_GEN_W-1:0] pend_listen_gen_r[N_PEND];
  inc_t pend_inc_r[N_PEND];
  conn_id_t pend_conn_r[N_PEND];
  qp_id_t pend_qp_r[N_PEND];
  logic [63:0] pend_cookie_r[N_PEND];
  logic [N_PEND-1:0] pend_free;
  logic [N_PEND-1:0] pend_inserting;
  logic [N_PEND-1:0] pend_waiting;
  logic [N_PEND-1:0] resp_match;
  logic [N_PEND-1:0] rel_match;

  // Free entries, counts and the SYN stages' view
  assign pend_free = ~pend_valid_r;
  assign o_any_free = pend_free != '0;
  assign o_new = pend_free & (~pend_free + 1'b1);
  assign pend_inserting = pend_valid_r & ~pend_failed_r & ~pend_start_r;
  assign pend_waiting = pend_inserting & ~pend_passive_r;
  assign o_syn_candidate = pend_valid_r & pend_passive_r & ~pend_failed_r;

  always_comb begin
    o_new_index = '0;
    for (int i = N_PEND - 1; i >= 0; i--) begin
      o_tuple[i] = pend_offload_r[i].tuple;
      if (pend_free[i]) begin
        o_new_index = PEND_W'(i);
      end
    end
  end

  always_comb begin
    o_waiting_count   = '0;
    o_inserting_count = '0;
    for (int i = 0; i < N_PEND; i++) begin
      o_waiting_count   = o_waiting_count + COUNT_W'(pend_waiting[i]);
      o_inserting_count = o_inserting_count + COUNT_W'(pend_inserting[i]);
    end
  end

  // Insert results
  always_comb begin
    o_resp_index = '0;
    for (int i = 0; i < N_PEND; i++) begin
      resp_match[i] = pend_inserting[i] && (pend_conn_r[i] == i_lookup_resp.conn);
      if (resp_match[i]) begin
        o_resp_index = PEND_W'(i);
      end
    end
  end

  assign o_resp_passive = (resp_match & pend_passive_r) != '0;
  assign o_resp_connect = pend_connect_r[o_resp_index];
  assign o_resp_qp = pend_qp_r[o_resp_index];
  assign o_resp_cookie = pend_cookie_r[o_resp_index];

  // SYN-ACK requests of passive entries whose guard has run out
  logic [N_PEND-1:0] guard_done;
  logic [N_PEND-1:0] guard_pick;

  assign guard_done = pend_valid_r & pend_passive_r & pend_start_r & ~pend_pushed_r;

  always_comb begin
    guard_pick = '0;
    o_guard_index = '0;
    for (int i = N_PEND - 1; i >= 0; i--) begin
      if (guard_done[i] && pend_guard_r[i] == '0) begin
        guard_pick = N_PEND'(1) << i;
        o_guard_index = PEND_W'(i);
      end
    end
  end

  assign o_guard_valid = guard_pick != '0;
  assign o_guard_repeat = pend_repeat_r[o_guard_index];
  assign o_guard_conn = pend_conn_r[o_guard_index];
  assign o_guard_inc = pend_inc_r[o_guard_index];
  assign o_guard_qp = pend_qp_r[o_guard_index];

  // Releases against pending entries
  always_comb begin
    for (int i = 0; i < N_PEND; i++) begin
      rel_match[i] = pend_valid_r[i] && (pend_conn_r[i] == i_rel_conn);
    end
  end

  assign o_rel_waiting = (rel_match & ~pend_failed_r) != '0;
  assign o_rel_failed  = (rel_match & pend_failed_r) != '0;

  // Release tickets. A held passive entry takes the count of releases pushed
  // so far, its old connection's among them, and goes on once as many have
  // passed the barrier.
  logic [TICKET_W-1:0] rel_pushed_r;
  logic [TICKET_W-1:0] rel_passed_r;
  logic [TICKET_W-1:0] ticket_now;
  logic [  N_PEND-1:0] reopen_match;
  logic [  N_PEND-1:0] ticket_reached;

  assign ticket_now = rel_pushed_r + TICKET_W'(i_release_valid);

  always_comb begin
    logic [TICKET_W-1:0] ahead;
    for (int i = 0; i < N_PEND; i++) begin
      reopen_match[i] = pend_valid_r[i] && pend_reopen_r[i] &&
          pend_old_conn_r[i] == i_reopen_conn && pend_old_inc_r[i] == i_reopen_inc;
      ahead = rel_passed_r - pend_ticket_r[i];
      ticket_reached[i] = !ahead[TICKET_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_pushed_r <= '0;
      rel_passed_r  <= '0;
    end else begin
      rel_pushed_r <= ticket_now;
      rel_passed_r  <= rel_passed_r + TICKET_W'(i_rel_passed);
    end
  end

  // Events read from an entry: the passive open and the reopen of its old connection
  assign o_passive_hold = pend_hold_r[i_passive_index];

  always_comb begin
    o_passive_ev = '0;
    o_passive_ev.op = OP_CONNECT;
    o_passive_ev.alloc = 1'b1;
    o_passive_ev.passive = 1'b1;
    o_passive_ev.qp = pend_qp_r[i_passive_index];
    o_passive_ev.conn = pend_conn_r[i_passive_index];
    o_passive_ev.listen_idx = pend_listen_r[i_passive_index];
    o_passive_ev.listen_gen = pend_listen_gen_r[i_passive_index];
    o_passive_ev.offload = pend_offload_r[i_passive_index];
  end

  // A silent abort that writes the old connection's STATE entry and ends TIME_WAIT
  always_comb begin
    o_reopen_ev = '0;
    o_reopen_ev.op = OP_ABORT;
    o_reopen_ev.silent = 1'b1;
    o_reopen_ev.reopen = 1'b1;
    o_reopen_ev.conn = pend_old_conn_r[i_reopen_index];
    o_reopen_ev.inc = pend_old_inc_r[i_reopen_index];
  end

  // Entry state: taken at allocation, closed by the insert result, the
  // CONNECT's SYN request or the release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
      pend_failed_r <= '0;
      pend_start_r <= '0;
      pend_passive_r <= '0;
      pend_pushed_r <= '0;
      pend_repeat_r <= '0;
      pend_hold_r <= '0;
      pend_reopen_r <= '0;
      pend_ticket_valid_r <= '0;
      for (int i = 0; i < N_PEND; i++) begin
        pend_guard_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N_PEND; i++) begin
        if (i_alloc && o_new[i]) begin
          pend_valid_r[i]   <= 1'b1;
          pend_failed_r[i]  <= 1'b0;
          pend_start_r[i]   <= 1'b0;
          pend_passive_r[i] <= i_alloc_syn;
          pend_pushed_r[i]  <= 1'b0;
          pend_repeat_r[i]  <= 1'b0;
        end else if (i_ins_resp && resp_match[i]) begin
          pend_valid_r[i]  <= !i_lookup_resp.ok || pend_connect_r[i] || pend_passive_r[i];
          pend_failed_r[i] <= !i_lookup_resp.ok;
          pend_start_r[i]  <= i_lookup_resp.ok;
          pend_pushed_r[i] <= !pend_passive_r[i];
          pend_guard_r[i]  <= GUARD_W'(GUARD_CYCLES);
        end else if (i_start_pop && int'(i_start_index) == i) begin
          pend_valid_r[i] <= 1'b0;
          pend_start_r[i] <= 1'b0;
        end else if (i_barrier_valid && rel_match[i]) begin
          pend_valid_r[i] <= 1'b0;
        end else begin
          if (i_guard_push && guard_pick[i]) begin
            pend_pushed_r[i] <= 1'b1;
          end
          if (pend_guard_r[i] != '0) begin
            pend_guard_r[i] <= pend_guard_r[i] - 1'b1;
          end
        end
        if (i_syn_repeat && i_syn_match[i] && !(i_alloc && o_new[i])) begin
          pend_repeat_r[i] <= 1'b1;
        end

        // Hold of a passive entry behind its old connection's release
        if (i_alloc && o_new[i]) begin
          pend_hold_r[i] <= i_alloc_syn && i_alloc_hit;
          pend_reopen_r[i] <= i_alloc_syn && i_alloc_reopen;
          pend_ticket_valid_r[i] <= i_alloc_syn && i_alloc_hit && !i_alloc_reopen;
        end else if (i_reopen_done && reopen_match[i]) begin
          pend_reopen_r[i] <= 1'b0;
          pend_ticket_valid_r[i] <= 1'b1;
        end else if (pend_ticket_valid_r[i] && ticket_reached[i]) begin
          pend_hold_r[i] <= 1'b0;
          pend_ticket_valid_r[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < N_PEND; i++) begin
      if (i_alloc && o_new[i]) begin
        pend_conn_r[i] <= i_alloc_conn;
        pend_connect_r[i] <= i_alloc_connect;
        pend_qp_r[i] <= i_alloc_qp;
        pend_cookie_r[i] <= i_alloc_cookie;
        pend_offload_r[i] <= i_alloc_offload;
        pend_listen_r[i] <= i_alloc_listen;
        pend_listen_gen_r[i] <= i_alloc_listen_gen;
        pend_old_conn_r[i] <= i_alloc_old_conn;
        pend_old_inc_r[i] <= i_alloc_old_inc;
        pend_ticket_r[i] <= ticket_now;
      end
      if (i_reopen_done && reopen_match[i]) begin
        pend_ticket_r[i] <= ticket_now;
      end
      if (i_ins_resp && resp_match[i]) begin
        pend_inc_r[i] <= i_lookup_resp.inc;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_ins_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_resp |-> $onehot(resp_match));
  a_reopen_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reopen_done |-> $onehot(reopen_match));
  a_hold_passive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pend_hold_r & ~(pend_valid_r & pend_passive_r)) == '0);
  a_held_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_hold_r & pend_start_r) == '0);
  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_pop |-> pend_start_r[i_start_index]);
  a_no_release_while_starting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_barrier_valid |-> ((rel_match & pend_start_r) == '0));
  a_pend_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rel_checking |-> $onehot0(rel_match));
  a_tickets_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(TICKET_W'(rel_pushed_r - rel_passed_r)) <= N_CONN);
  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_any_free);
`endif

endmodule

// Context ID allocation, lookup insert results, listen commands and the close barrier
//
// An allocating host event takes the next ID from bmj_conn_free and a pending
// entry that keeps its queue pair and cookie until the lookup answers its
// insert. A failed insert is followed by a silent abort and a CONNECT's by its
// SYN request, both from one queue that goes ahead of host events. A SYN on a
// listener takes an ID and a pending entry here as well, and its allocating
// event follows that queue. A SYN that found its tuple's old connection
// closed or in TIME_WAIT holds its allocating event until that connection's
// release has passed the barrier, so the old delete goes ahead of the new
// insert, and one in TIME_WAIT first sends that connection a reopen event,
// which ends TIME_WAIT. The pending entries are kept in bmj_conn_pend,
// releases go through the close barrier in bmj_conn_release, LISTEN and
// UNLISTEN through bmj_conn_listen, and bmj_conn_lookup issues the lookup
// commands.
module bmj_conn
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_QP   = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [31:0] i_isn_key = '0,
    input logic [TICK_W-1:0] i_now_us = '0,
    output logic o_init_done,
    input logic i_host_valid,
    output logic o_host_ready,
    input host_event_t i_host_event,
    output logic o_ev_valid,
    input logic i_ev_ready,
    output host_event_t o_ev,
    input logic i_ins_valid,
    input lookup_cmd_t i_ins_cmd,
    input logic i_listen_valid = 1'b0,
    input listen_msg_t i_listen_msg = '0,
    output logic [N_STATS-1:0] o_stat_inc,
    input logic i_release_valid,
    input release_t i_release,
    input logic i_rx_cpl_valid,
    input cpl_req_t i_rx_cpl,
    output logic o_rx_cpl_valid,
    output cpl_req_t o_rx_cpl,
    input logic i_tx_cpl_busy,
    input logic [N_QP-1:0] i_qp_full,
    output logic o_lookup_valid,
    input logic i_lookup_ready,
    output lookup_cmd_t o_lookup_cmd,
    input logic i_lookup_resp_valid,
    input lookup_resp_t i_lookup_resp,
    output logic o_barrier_valid,
    output barrier_req_t o_barrier,
    input barrier_t i_barrier_ack,
    input logic i_barrier_owed,
    input logic i_sends_owed,
    output logic o_close_valid,
    output close_report_t o_close,
    input logic i_id_free_valid,
    input logic [width_of(N_CONN)-1:0] i_id_free,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_report_valid,
    output qp_id_t o_report_qp,
    output logic [$clog2(N_CONN + 1)-1:0] o_free_count
);

  localparam int ID_W = width_of(N_CONN);
  localparam int ID_COUNT_W = $clog2(N_CONN + 1);
  localparam int N_PEND = 8;
  localparam int PEND_W = width_of(N_PEND);
  localparam int CPL_DEPTH = N_PEND + 4;
  localparam int CPL_COUNT_W = $clog2(CPL_DEPTH + 1);
  localparam int ABORT_DEPTH = N_PEND;
  localparam int ABORT_COUNT_W = $clog2(ABORT_DEPTH + 1);
  localparam int INS_COUNT_W = $clog2(N_PEND + 1);
  localparam int GUARD_CYCLES = 128;
  localparam logic [15:0] CONNECT_MSS_MIN = 16'd536;
  localparam logic [15:0] CONNECT_MSS_MAX = 16'd9000;
  typedef logic [ID_W-1:0] id_t;
  // A SYN looked up just before its tuple's insert landed can reach us
  // GUARD_CYCLES after the insert's answer: 32 receive events queued at three
  // cycles each, the pipeline and our two stages. We keep a passive entry
  // that long.

  // Events that follow an insert result: a silent abort when it failed, the
  // SYN request of a CONNECT when it succeeded
  typedef struct packed {
    logic start;
    logic syn_again;
    logic [PEND_W-1:0] pend;
    conn_id_t conn;
    inc_t inc;
    qp_id_t qp;
  } abort_t;

  // Free list
  logic init_done;
  logic free_valid;
  id_t free_head;
  logic free_pop;
  logic [ID_COUNT_W-1:0] free_count;
  logic rel_free;
  id_t rel_free_id;

  bmj_conn_free #(
      .N_CONN(N_CONN)
  ) u_free (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_init_done (init_done),
      .i_return    (rel_free),
      .i_return_id (rel_free_id),
      .o_head_valid(free_valid),
      .o_head      (free_head),
      .i_pop       (free_pop),
      .o_count     (free_count)
  );

  assign o_init_done  = init_done;
  assign o_free_count = free_count;

  // Pending entries, read by the SYN stages, the insert results and the events
  logic pend_any_free;
  logic [N_PEND-1:0] pend_new;
  logic [PEND_W-1:0] pend_new_idx;
  logic [N_PEND-1:0] syn_candidate;
  tuple_t [N_PEND-1:0] pend_tuple;
  logic resp_passive;
  logic resp_connect;
  qp_id_t resp_qp;
  logic [63:0] resp_cookie;
  logic [PEND_W-1:0] resp_idx;
  logic [INS_COUNT_W-1:0] waiting_count;
  logic [INS_COUNT_W-1:0] inserting_count;
  logic guard_valid;
  logic [PEND_W-1:0] guard_idx;
  logic guard_repeat;
  conn_id_t guard_conn;
  inc_t guard_inc;
  qp_id_t guard_qp;
  logic rel_waiting;
  logic rel_failed;

  // Lookup responses
  logic ins_resp;
  logic del_resp;
  logic listen_resp;

  assign ins_resp = i_lookup_resp_valid && (i_lookup_resp.op == LK_INSERT);
  assign del_resp = i_lookup_resp_valid && (i_lookup_resp.op == LK_DELETE);
  assign listen_resp = i_lookup_resp_valid &&
      (i_lookup_resp.op == LK_LISTEN_ADD || i_lookup_resp.op == LK_LISTEN_DEL);

  // Listen commands, each holding a completion slot from the moment it is taken
  logic listen_busy;
  logic listen_want_issue;
  logic listen_done;
  host_event_t listen_ev;
  status_e listen_status;
  logic listen_take;
  logic listen_issue;
  logic listen_push;
  logic [INS_COUNT_W:0] reserved;

  // Every allocation and listen command keeps room for its completion beside
  // one per insert still waiting and one for a listen command in progress
  assign reserved = (INS_COUNT_W + 1)'(waiting_count) + (INS_COUNT_W + 1)'(listen_busy);

  listener_t listener;
  logic listener_full;
  logic syn_alloc;
  logic syn_leave;
  logic [LISTEN_W-1:0] syn_listen_idx;

  bmj_conn_listen u_listen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_take       (listen_take),
      .i_event      (i_host_event),
      .i_issue      (listen_issue),
      .i_resp_valid (listen_resp),
      .i_resp_status(i_lookup_resp.listen_status),
      .i_resp_index (i_lookup_resp.listen_idx),
      .i_push       (listen_push),
      .o_busy       (listen_busy),
      .o_want_issue (listen_want_issue),
      .o_done       (listen_done),
      .o_event      (listen_ev),
      .o_status     (listen_status),
      .i_read_index (syn_listen_idx),
      .o_read       (listener),
      .o_read_full  (listener_full),
      .i_open       (syn_alloc),
      .i_open_index (syn_listen_idx),
      .i_leave      (syn_leave),
      .i_leave_index(i_listen_msg.listen_idx),
      .i_leave_gen  (i_listen_msg.listen_gen)
  );

  // SYNs on listeners
  logic [N_PEND-1:0] syn_match;
  logic syn_repeat;
  offload_t syn_offload;
  logic syn_backlog_drop;
  logic syn_context_drop;
  logic syn_hit;
  logic syn_reopen;
  conn_id_t syn_old_conn;
  inc_t syn_old_inc;
  logic passive_ready;
  // The passive queue holds at most one index per pending entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INS_COUNT_W-1:0] passive_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign syn_leave = i_listen_valid && !i_listen_msg.syn && !i_listen_msg.reopen_done;

  bmj_conn_syn #(
      .N_PEND(N_PEND)
  ) u_syn (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_isn_key      (i_isn_key),
      .i_now_us       (i_now_us),
      .i_listen_valid (i_listen_valid),
      .i_listen_msg   (i_listen_msg),
      .i_candidate    (syn_candidate),
      .i_pend_tuple   (pend_tuple),
      .i_pend_new     (pend_new),
      .i_can_alloc    (init_done && free_valid && pend_any_free),
      .o_listen_idx   (syn_listen_idx),
      .i_listener     (listener),
      .i_listener_full(listener_full),
      .o_alloc        (syn_alloc),
      .o_repeat       (syn_repeat),
      .o_match        (syn_match),
      .o_backlog_drop (syn_backlog_drop),
      .o_context_drop (syn_context_drop),
      .o_hit          (syn_hit),
      .o_reopen       (syn_reopen),
      .o_old_conn     (syn_old_conn),
      .o_old_inc      (syn_old_inc),
      .o_offload      (syn_offload)
  );

  logic reopen_done;

  assign reopen_done = i_listen_valid && i_listen_msg.reopen_done;

  // Counters of the SYN stages
  always_comb begin
    o_stat_inc = '0;
    o_stat_inc[STAT_RX_DROP_BACKLOG] = syn_backlog_drop;
    o_stat_inc[STAT_RX_DROP_NO_CONTEXT] = syn_context_drop;
    o_stat_inc[STAT_TIME_WAIT_REUSE] = reopen_done && i_listen_msg.reopen_ended;
  end

  // Completions from the host path, the insert results and the close barrier
  logic cpl_room;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic refuse;
  logic bad_param;
  logic report_push;
  release_t rel_head;
  closing_t rel_report;
  logic rel_passed;
  logic rel_checking;
  logic rel_want_delete;
  logic rel_want_report;

  bmj_conn_cpl #(
      .N_PEND(N_PEND)
  ) u_cpl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_reserved     (reserved),
      .o_room         (cpl_room),
      .o_count        (cpl_count),
      .i_listen_done  (listen_done),
      .i_listen_ev    (listen_ev),
      .i_listen_status(listen_status),
      .o_listen_push  (listen_push),
      .i_want_report  (rel_want_report),
      .i_tx_cpl_busy  (i_tx_cpl_busy),
      .i_report       (rel_report),
      .o_report_push  (report_push),
      .i_ins_resp     (ins_resp),
      .i_ins_report   (!resp_passive),
      .i_lookup_resp  (i_lookup_resp),
      .i_resp_connect (resp_connect),
      .i_resp_qp      (resp_qp),
      .i_resp_cookie  (resp_cookie),
      .i_refuse       (refuse),
      .i_bad_param    (bad_param),
      .i_host_event   (i_host_event),
      .o_cpl_valid    (o_cpl_valid),
      .i_cpl_ready    (i_cpl_ready),
      .o_cpl          (o_cpl)
  );

  // Silent aborts for failed inserts and SYN requests for done ones
  logic abort_push;
  abort_t abort_push_data;
  logic abort_valid;
  abort_t abort_head;
  logic abort_pop;
  logic abort_fifo_ready;
  // The abort queue holds at most one entry per pending insert, so its count is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ABORT_COUNT_W-1:0] abort_count;
  /* verilator lint_on UNUSEDSIGNAL */

  logic resp_push;
  logic guard_push;

  assign resp_push  = ins_resp && (!i_lookup_resp.ok || (resp_connect && !resp_passive));
  assign guard_push = !resp_push && guard_valid;
  assign abort_push = resp_push || guard_push;

  always_comb begin
    abort_push_data.start = i_lookup_resp.ok;
    abort_push_data.syn_again = 1'b0;
    abort_push_data.pend = resp_idx;
    abort_push_data.conn = i_lookup_resp.conn;
    abort_push_data.inc = i_lookup_resp.inc;
    abort_push_data.qp = resp_qp;
    if (!resp_push) begin
      abort_push_data.start = 1'b1;
      abort_push_data.syn_again = guard_repeat;
      abort_push_data.pend = guard_idx;
      abort_push_data.conn = guard_conn;
      abort_push_data.inc = guard_inc;
      abort_push_data.qp = guard_qp;
    end
  end

  bmj_fifo #(
      .WIDTH($bits(abort_t)),
      .DEPTH(ABORT_DEPTH)
  ) u_abort (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(abort_push),
      .o_ready(abort_fifo_ready),
      .i_data (abort_push_data),
      .o_valid(abort_valid),
      .i_ready(abort_pop),
      .o_data (abort_head),
      .o_count(abort_count)
  );

  // Host events to the pipeline; aborts go first
  logic ev_valid_r;
  host_event_t ev_r;
  logic ev_load;
  logic host_alloc;
  logic host_take;
  logic free_empty;
  logic host_listen;
  logic host_connect;
  host_event_t abort_ev;
  host_event_t passive_ev;
  host_event_t reopen_ev;
  logic passive_valid;
  logic passive_go;
  logic passive_pop;
  logic [PEND_W-1:0] passive_head;
  logic passive_hold;
  logic reopen_push;
  logic reopen_valid;
  logic reopen_pop;
  logic reopen_ready;
  logic [PEND_W-1:0] reopen_head;
  // The reopen queue holds at most one index per pending entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INS_COUNT_W-1:0] reopen_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ev_load = !ev_valid_r || i_ev_ready;
  assign host_alloc = i_host_event.alloc;
  assign host_listen = (i_host_event.op == OP_LISTEN) || (i_host_event.op == OP_UNLISTEN);
  assign host_connect = i_host_event.op == OP_CONNECT;
  assign bad_param = host_alloc && host_connect && (i_host_event.offload.rcv_wscale > MAX_WSCALE ||
      i_host_event.offload.mss < CONNECT_MSS_MIN || i_host_event.offload.mss > CONNECT_MSS_MAX);
  assign passive_go = passive_valid && !passive_hold;
  assign abort_pop = ev_load && abort_valid;
  assign reopen_pop = ev_load && !abort_valid && reopen_valid;
  assign passive_pop = ev_load && !abort_valid && !reopen_valid && passive_go;

  assign free_empty = (free_count == '0);

  always_comb begin
    host_take = 1'b0;
    if (init_done && i_host_valid && ev_load && !abort_valid && !reopen_valid && !passive_go) begin
      if (host_listen) begin
        host_take = !listen_busy && cpl_room;
      end else if (!host_alloc) begin
        host_take = 1'b1;
      end else if (syn_alloc) begin
        host_take = 1'b0;
      end else if (bad_param) begin
        host_take = cpl_room && !ins_resp;
      end else if (free_valid) begin
        host_take = pend_any_free && cpl_room;
      end else begin
        host_take = free_empty && cpl_room && !ins_resp;
      end
    end
  end

  assign o_host_ready = host_take;
  assign free_pop = (host_take && host_alloc && free_valid && !bad_param) || syn_alloc;
  assign refuse = host_take && host_alloc && (!free_valid || bad_param);

  always_comb begin
    abort_ev = '0;
    abort_ev.op = abort_head.start ? OP_CONNECT : OP_ABORT;
    abort_ev.qp = abort_head.qp;
    abort_ev.conn = abort_head.conn;
    abort_ev.inc = abort_head.inc;
    abort_ev.silent = !abort_head.start;
    abort_ev.syn_again = abort_head.syn_again;
  end

  assign reopen_push = syn_alloc && syn_reopen;

  bmj_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(N_PEND)
  ) u_reopen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(reopen_push),
      .o_ready(reopen_ready),
      .i_data (pend_new_idx),
      .o_valid(reopen_valid),
      .i_ready(reopen_pop),
      .o_data (reopen_head),
      .o_count(reopen_count)
  );

  bmj_fifo #(
      .WIDTH(PEND_W),
      .DEPTH(N_PEND)
  ) u_passive (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(syn_alloc),
      .o_ready(passive_ready),
      .i_data (pend_new_idx),
      .o_valid(passive_valid),
      .i_ready(passive_pop),
      .o_data (passive_head),
      .o_count(passive_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_valid_r <= 1'b0;
    end else if (ev_load) begin
      ev_valid_r <= abort_valid || reopen_valid || passive_go ||
          (host_take && !refuse && !host_listen);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ev_load) begin
      if (abort_valid) begin
        ev_r <= abort_ev;
      end else if (reopen_valid) begin
        ev_r <= reopen_ev;
      end else if (passive_go) begin
        ev_r <= passive_ev;
      end else begin
        ev_r <= i_host_event;
        if (host_alloc) begin
          ev_r.conn <= conn_id_t'(free_head);
        end
      end
    end
  end

  assign o_ev_valid = ev_valid_r;
  assign o_ev = ev_r;

  // Closing completions of the receive compute. A STATE entry that comes with
  // a release is held back until the barrier is done, and a host abort, which
  // completes as a command, owes a STATE entry as well. A silent abort owes none.
  closing_t closing;
  logic closing_state;

  assign closing_state = i_rx_cpl_valid && (i_rx_cpl.kind == CQ_STATE);
  assign closing.rel = i_release;
  assign closing.report = i_rx_cpl_valid;
  assign closing.status = closing_state ? i_rx_cpl.status : ST_OK;
  assign o_rx_cpl_valid = i_rx_cpl_valid && !(i_release_valid && closing_state);
  assign o_rx_cpl = i_rx_cpl;

  // A close report owes the completion store an entry from the moment it is queued
  assign o_report_valid = report_push;
  assign o_report_qp = rel_report.rel.qp;

  // Close barrier
  logic del_issue;

  bmj_conn_release #(
      .N_CONN(N_CONN),
      .N_QP  (N_QP)
  ) u_release (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_qp_full      (i_qp_full),
      .i_release_valid(i_release_valid),
      .i_closing      (closing),
      .o_head         (rel_head),
      .i_waiting      (rel_waiting),
      .i_failed       (rel_failed),
      .o_checking     (rel_checking),
      .o_want_delete  (rel_want_delete),
      .i_delete_issue (del_issue),
      .i_delete_resp  (del_resp),
      .o_barrier_valid(o_barrier_valid),
      .o_barrier      (o_barrier),
      .i_barrier_ack  (i_barrier_ack),
      .i_barrier_owed (i_barrier_owed),
      .i_sends_owed   (i_sends_owed),
      .i_tx_cpl_busy  (i_tx_cpl_busy),
      .o_close_valid  (o_close_valid),
      .o_close        (o_close),
      .i_id_free_valid(i_id_free_valid),
      .i_id_free      (i_id_free),
      .o_want_report  (rel_want_report),
      .o_report       (rel_report),
      .i_report_push  (report_push),
      .o_passed       (rel_passed),
      .o_free         (rel_free),
      .o_free_id      (rel_free_id)
  );

  // Lookup commands
  logic ins_q_ready;
  logic [INS_COUNT_W-1:0] ins_q_count;

  bmj_conn_lookup #(
      .N_PEND(N_PEND)
  ) u_lookup (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ins_valid   (i_ins_valid),
      .i_ins_cmd     (i_ins_cmd),
      .o_ins_ready   (ins_q_ready),
      .o_ins_count   (ins_q_count),
      .i_want_delete (rel_want_delete),
      .i_delete      (rel_head),
      .o_delete_issue(del_issue),
      .i_want_listen (listen_want_issue),
      .i_listen_ev   (listen_ev),
      .o_listen_issue(listen_issue),
      .o_lookup_valid(o_lookup_valid),
      .i_lookup_ready(i_lookup_ready),
      .o_lookup_cmd  (o_lookup_cmd)
  );

  assign listen_take = host_take && host_listen;

  // Pending entries: taken at allocation, closed by the insert result or the
  // release. A CONNECT keeps its entry until its SYN request has left, which
  // bounds the follow-up queue by the pending entries. A passive entry also
  // waits out its guard after the insert, so that a SYN looked up before the
  // insert landed still finds it.
  bmj_conn_pend #(
      .N_CONN      (N_CONN),
      .N_PEND      (N_PEND),
      .GUARD_CYCLES(GUARD_CYCLES)
  ) u_pend (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_alloc           (free_pop),
      .i_alloc_syn       (syn_alloc),
      .i_alloc_conn      (conn_id_t'(free_head)),
      .i_alloc_connect   (host_connect && !syn_alloc),
      .i_alloc_qp        (syn_alloc ? listener.qp : i_host_event.qp),
      .i_alloc_cookie    (i_host_event.cookie),
      .i_alloc_offload   (syn_offload),
      .i_alloc_listen    (syn_listen_idx),
      .i_alloc_listen_gen(listener.gen),
      .i_alloc_hit       (syn_hit),
      .i_alloc_reopen    (syn_reopen),
      .i_alloc_old_conn  (syn_old_conn),
      .i_alloc_old_inc   (syn_old_inc),
      .o_any_free        (pend_any_free),
      .o_new             (pend_new),
      .o_new_index       (pend_new_idx),
      .o_syn_candidate   (syn_candidate),
      .o_tuple           (pend_tuple),
      .i_syn_repeat      (syn_repeat),
      .i_syn_match       (syn_match),
      .i_ins_resp        (ins_resp),
      .i_lookup_resp     (i_lookup_resp),
      .o_resp_passive    (resp_passive),
      .o_resp_connect    (resp_connect),
      .o_resp_qp         (resp_qp),
      .o_resp_cookie     (resp_cookie),
      .o_resp_index      (resp_idx),
      .o_waiting_count   (waiting_count),
      .o_inserting_count (inserting_count),
      .o_guard_valid     (guard_valid),
      .i_guard_push      (guard_push),
      .o_guard_index     (guard_idx),
      .o_guard_repeat    (guard_repeat),
      .o_guard_conn      (guard_conn),
      .o_guard_inc       (guard_inc),
      .o_guard_qp        (guard_qp),
      .i_start_pop       (abort_pop && abort_head.start),
      .i_start_index     (abort_head.pend),
      .i_rel_conn        (rel_head.conn),
      .i_rel_checking    (rel_checking),
      .i_barrier_valid   (o_barrier_valid),
      .o_rel_waiting     (rel_waiting),
      .o_rel_failed      (rel_failed),
      .i_release_valid   (i_release_valid),
      .i_rel_passed      (rel_passed),
      .i_reopen_done     (reopen_done),
      .i_reopen_conn     (i_listen_msg.conn),
      .i_reopen_inc      (i_listen_msg.inc),
      .i_passive_index   (passive_head),
      .o_passive_hold    (passive_hold),
      .o_passive_ev      (passive_ev),
      .i_reopen_index    (reopen_head),
      .o_reopen_ev       (reopen_ev)
  );

  // Checks
`ifndef SYNTHESIS
  a_ins_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> ins_q_ready);
  a_abort_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_push |-> abort_fifo_ready);
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ev_valid && !i_ev_ready) |=> (o_ev_valid && $stable(
      o_ev
  )));
  a_ins_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_q_count <= inserting_count);
  a_passive_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_alloc |-> passive_ready);
  a_reopen_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reopen_push |-> reopen_ready);
  a_syn_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      syn_alloc |-> !(host_take && host_alloc));
  a_closing_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release_valid && i_rx_cpl_valid) |->
      ((i_rx_cpl.kind == CQ_STATE) || (i_rx_cpl.kind == CQ_CMD)));
  a_rx_answers_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rx_cpl_valid |-> (o_rx_cpl.kind == CQ_CMD));
  a_listen_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listen_busy |-> (int'(cpl_count) + int'(waiting_count) < CPL_DEPTH));
`endif

endmodule

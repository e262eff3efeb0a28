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
// which ends TIME_WAIT. Releases go through the close barrier in
// bmj_conn_release, and LISTEN and UNLISTEN through bmj_conn_listen. Lookup
// commands are issued here: inserts first, then the release's delete, then a
// listen command.
module bmj_conn
  import bmj_pkg::*;
  import bmj_conn_pkg::*;
#(
    parameter int N_CONN = 8192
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
    output logic o_lookup_valid,
    input logic i_lookup_ready,
    output lookup_cmd_t o_lookup_cmd,
    input logic i_lookup_resp_valid,
    input lookup_resp_t i_lookup_resp,
    output logic o_barrier_valid,
    output barrier_req_t o_barrier,
    input barrier_t i_barrier_ack,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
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
  localparam logic [31:0] STATE_CLOSED = 32'd2;
  localparam logic [15:0] CONNECT_MSS_MIN = 16'd536;
  localparam logic [15:0] CONNECT_MSS_MAX = 16'd9000;
  localparam logic [3:0] WSCALE_MAX = 4'd14;
  // A SYN looked up just before its tuple's insert landed can reach us this
  // long after the insert's answer: 32 receive events queued at three cycles
  // each, the pipeline and our two stages. We keep a passive entry that long.
  localparam int GUARD_CYCLES = 128;
  localparam int GUARD_W = $clog2(GUARD_CYCLES + 1);
  // Release tickets count pushes and frees of the release queue, one bit
  // wider than its depth so that a serial compare holds
  localparam int TICKET_W = ID_COUNT_W + 1;

  typedef logic [ID_W-1:0] id_t;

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

  assign o_init_done = init_done;
  assign o_free_count = free_count;

  // Pending inserts: qp and cookie of the allocating command per connection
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
  logic [N_PEND-1:0] pend_new;
  logic [N_PEND-1:0] resp_match;
  logic [N_PEND-1:0] rel_match;
  logic [PEND_W-1:0] resp_idx;
  logic [N_PEND-1:0] pend_inserting;
  logic [N_PEND-1:0] pend_waiting;
  logic [INS_COUNT_W-1:0] waiting_count;
  logic [INS_COUNT_W-1:0] inserting_count;

  // Only host allocations reserve a completion slot, because a passive
  // insert is answered without one
  assign pend_free = ~pend_valid_r;
  assign pend_new = pend_free & (~pend_free + 1'b1);
  assign pend_inserting = pend_valid_r & ~pend_failed_r & ~pend_start_r;
  assign pend_waiting = pend_inserting & ~pend_passive_r;

  always_comb begin
    waiting_count   = '0;
    inserting_count = '0;
    for (int i = 0; i < N_PEND; i++) begin
      waiting_count   = waiting_count + INS_COUNT_W'(pend_waiting[i]);
      inserting_count = inserting_count + INS_COUNT_W'(pend_inserting[i]);
    end
  end

  // Lookup responses
  logic ins_resp;
  logic del_resp;
  logic listen_resp;

  assign ins_resp = i_lookup_resp_valid && (i_lookup_resp.op == LK_INSERT);
  assign del_resp = i_lookup_resp_valid && (i_lookup_resp.op == LK_DELETE);
  assign listen_resp = i_lookup_resp_valid &&
      (i_lookup_resp.op == LK_LISTEN_ADD || i_lookup_resp.op == LK_LISTEN_DEL);

  always_comb begin
    resp_idx = '0;
    for (int i = 0; i < N_PEND; i++) begin
      resp_match[i] = pend_inserting[i] && (pend_conn_r[i] == i_lookup_resp.conn);
      if (resp_match[i]) begin
        resp_idx = PEND_W'(i);
      end
    end
  end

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
  logic [N_PEND-1:0] syn_candidate;
  tuple_t [N_PEND-1:0] pend_tuple;
  logic [N_PEND-1:0] syn_match;
  logic syn_repeat;
  offload_t syn_offload;
  logic syn_backlog_drop;
  logic syn_context_drop;
  logic syn_hit;
  logic syn_reopen;
  conn_id_t syn_old_conn;
  inc_t syn_old_inc;
  logic [PEND_W-1:0] pend_new_idx;
  logic passive_ready;
  // The passive queue holds at most one index per pending entry
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INS_COUNT_W-1:0] passive_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign syn_leave = i_listen_valid && !i_listen_msg.syn && !i_listen_msg.reopen_done;
  assign syn_candidate = pend_valid_r & pend_passive_r & ~pend_failed_r;

  always_comb begin
    pend_new_idx = '0;
    for (int i = N_PEND - 1; i >= 0; i--) begin
      pend_tuple[i] = pend_offload_r[i].tuple;
      if (pend_free[i]) begin
        pend_new_idx = PEND_W'(i);
      end
    end
  end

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
      .i_can_alloc    (init_done && free_valid && (pend_free != '0)),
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

  // Release tickets. A held passive entry takes the count of releases pushed
  // so far, its old connection's among them, and goes on once as many have
  // been freed.
  logic [TICKET_W-1:0] rel_pushed_r;
  logic [TICKET_W-1:0] rel_freed_r;
  logic [TICKET_W-1:0] ticket_now;
  logic reopen_done;
  logic [N_PEND-1:0] reopen_match;
  logic [N_PEND-1:0] ticket_reached;

  assign ticket_now = rel_pushed_r + TICKET_W'(i_release_valid);
  assign reopen_done = i_listen_valid && i_listen_msg.reopen_done;

  always_comb begin
    logic [TICKET_W-1:0] ahead;
    for (int i = 0; i < N_PEND; i++) begin
      reopen_match[i] = pend_valid_r[i] && pend_reopen_r[i] &&
          pend_old_conn_r[i] == i_listen_msg.conn && pend_old_inc_r[i] == i_listen_msg.inc;
      ahead = rel_freed_r - pend_ticket_r[i];
      ticket_reached[i] = !ahead[TICKET_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_pushed_r <= '0;
      rel_freed_r  <= '0;
    end else begin
      rel_pushed_r <= ticket_now;
      rel_freed_r  <= rel_freed_r + TICKET_W'(rel_free);
    end
  end

  // Counters of the SYN stages
  always_comb begin
    o_stat_inc = '0;
    o_stat_inc[STAT_RX_DROP_BACKLOG] = syn_backlog_drop;
    o_stat_inc[STAT_RX_DROP_NO_CONTEXT] = syn_context_drop;
    o_stat_inc[STAT_TIME_WAIT_REUSE] = reopen_done && i_listen_msg.reopen_ended;
  end

  // Completions from the host path and from insert results
  logic cpl_push;
  cpl_req_t cpl_push_data;
  logic cpl_fifo_ready;
  logic [CPL_COUNT_W-1:0] cpl_count;
  logic refuse;
  logic bad_param;
  logic report_push;
  closing_t rel_head;

  always_comb begin
    cpl_push_data = '0;
    cpl_push_data.kind = CQ_CMD;
    // Command completions carry their opcode in value1
    cpl_push_data.value1 = 32'(OP_OFFLOAD);
    if (listen_push) begin
      cpl_push_data.status = listen_status;
      cpl_push_data.value1 = 32'(listen_ev.op);
      cpl_push_data.qp = listen_ev.qp;
      cpl_push_data.cookie = listen_ev.cookie;
    end else if (report_push) begin
      cpl_push_data.kind = CQ_STATE;
      cpl_push_data.status = rel_head.status;
      cpl_push_data.qp = rel_head.rel.qp;
      cpl_push_data.conn = rel_head.rel.conn;
      cpl_push_data.inc = rel_head.rel.inc;
      cpl_push_data.value0 = STATE_CLOSED;
      cpl_push_data.value1 = '0;
    end else if (ins_resp) begin
      if (i_lookup_resp.ok) begin
        cpl_push_data.status = ST_OK;
      end else begin
        cpl_push_data.status = i_lookup_resp.full ? ST_LOOKUP_FULL : ST_TUPLE_IN_USE;
      end
      cpl_push_data.value1 = pend_connect_r[resp_idx] ? 32'(OP_CONNECT) : 32'(OP_OFFLOAD);
      cpl_push_data.qp = pend_qp_r[resp_idx];
      cpl_push_data.conn = i_lookup_resp.conn;
      cpl_push_data.inc = i_lookup_resp.inc;
      cpl_push_data.cookie = pend_cookie_r[resp_idx];
    end else begin
      cpl_push_data.status = bad_param ? ST_BAD_PARAM : ST_NO_CONTEXT;
      cpl_push_data.value1 = 32'(i_host_event.op);
      cpl_push_data.qp = i_host_event.qp;
      cpl_push_data.cookie = i_host_event.cookie;
    end
  end

  logic resp_passive;

  assign resp_passive = (resp_match & pend_passive_r) != '0;
  assign cpl_push = (ins_resp && !resp_passive) || refuse || report_push || listen_push;

  bmj_fifo #(
      .WIDTH($bits(cpl_req_t)),
      .DEPTH(CPL_DEPTH)
  ) u_cpl (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cpl_push),
      .o_ready(cpl_fifo_ready),
      .i_data (cpl_push_data),
      .o_valid(o_cpl_valid),
      .i_ready(i_cpl_ready),
      .o_data (o_cpl),
      .o_count(cpl_count)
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
  logic [N_PEND-1:0] guard_done;
  logic [N_PEND-1:0] guard_pick;
  logic [PEND_W-1:0] guard_idx;
  logic guard_push;

  // A passive entry whose insert is done asks for its SYN-ACK once its guard has run out
  assign guard_done = pend_valid_r & pend_passive_r & pend_start_r & ~pend_pushed_r;

  always_comb begin
    guard_pick = '0;
    guard_idx  = '0;
    for (int i = N_PEND - 1; i >= 0; i--) begin
      if (guard_done[i] && pend_guard_r[i] == '0) begin
        guard_pick = N_PEND'(1) << i;
        guard_idx  = PEND_W'(i);
      end
    end
  end

  assign resp_push = ins_resp && (!i_lookup_resp.ok || (pend_connect_r[resp_idx] && !resp_passive));
  assign guard_push = !resp_push && guard_pick != '0;
  assign abort_push = resp_push || guard_push;

  always_comb begin
    abort_push_data.start = i_lookup_resp.ok;
    abort_push_data.syn_again = 1'b0;
    abort_push_data.pend = resp_idx;
    abort_push_data.conn = i_lookup_resp.conn;
    abort_push_data.inc = i_lookup_resp.inc;
    abort_push_data.qp = pend_qp_r[resp_idx];
    if (!resp_push) begin
      abort_push_data.start = 1'b1;
      abort_push_data.syn_again = pend_repeat_r[guard_idx];
      abort_push_data.pend = guard_idx;
      abort_push_data.conn = pend_conn_r[guard_idx];
      abort_push_data.inc = pend_inc_r[guard_idx];
      abort_push_data.qp = pend_qp_r[guard_idx];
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
  logic cpl_room;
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
  assign bad_param = host_alloc && host_connect && (i_host_event.offload.rcv_wscale > WSCALE_MAX ||
      i_host_event.offload.mss < CONNECT_MSS_MIN || i_host_event.offload.mss > CONNECT_MSS_MAX);
  assign passive_go = passive_valid && !pend_hold_r[passive_head];
  assign abort_pop = ev_load && abort_valid;
  assign reopen_pop = ev_load && !abort_valid && reopen_valid;
  assign passive_pop = ev_load && !abort_valid && !reopen_valid && passive_go;

  // Every allocation and listen command keeps room for its completion beside
  // one per insert still waiting and one for a listen command in progress
  assign cpl_room = int'(cpl_count) + int'(reserved) < CPL_DEPTH;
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
        host_take = (pend_free != '0) && cpl_room;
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

  // Reopen event: ends the TIME_WAIT connection that a new SYN found, as a
  // silent abort that writes the connection's STATE entry
  always_comb begin
    reopen_ev = '0;
    reopen_ev.op = OP_ABORT;
    reopen_ev.silent = 1'b1;
    reopen_ev.reopen = 1'b1;
    reopen_ev.conn = pend_old_conn_r[reopen_head];
    reopen_ev.inc = pend_old_inc_r[reopen_head];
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

  // Allocating event of a passive open, with the ISS chosen at the SYN
  always_comb begin
    passive_ev = '0;
    passive_ev.op = OP_CONNECT;
    passive_ev.alloc = 1'b1;
    passive_ev.passive = 1'b1;
    passive_ev.qp = pend_qp_r[passive_head];
    passive_ev.conn = pend_conn_r[passive_head];
    passive_ev.listen_idx = pend_listen_r[passive_head];
    passive_ev.listen_gen = pend_listen_gen_r[passive_head];
    passive_ev.offload = pend_offload_r[passive_head];
  end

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

  // Inserts from the pipeline wait here for the lookup
  logic ins_q_valid;
  lookup_cmd_t ins_q_cmd;
  logic ins_q_pop;
  logic ins_q_ready;
  logic [INS_COUNT_W-1:0] ins_q_count;

  bmj_fifo #(
      .WIDTH($bits(lookup_cmd_t)),
      .DEPTH(N_PEND)
  ) u_ins (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ins_valid),
      .o_ready(ins_q_ready),
      .i_data (i_ins_cmd),
      .o_valid(ins_q_valid),
      .i_ready(ins_q_pop),
      .o_data (ins_q_cmd),
      .o_count(ins_q_count)
  );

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

  // Close barrier
  logic rel_waiting;
  logic rel_failed;
  logic rel_checking;
  logic rel_want_delete;
  logic rel_want_report;
  logic del_issue;

  always_comb begin
    for (int i = 0; i < N_PEND; i++) begin
      rel_match[i] = pend_valid_r[i] && (pend_conn_r[i] == rel_head.rel.conn);
    end
  end

  assign rel_waiting = (rel_match & ~pend_failed_r) != '0;
  assign rel_failed  = (rel_match & pend_failed_r) != '0;

  bmj_conn_release #(
      .N_CONN(N_CONN)
  ) u_release (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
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
      .o_want_report  (rel_want_report),
      .i_report_push  (report_push),
      .o_free         (rel_free),
      .o_free_id      (rel_free_id)
  );

  // tx_build acknowledges its barrier when its ABORTED entries are queued, not
  // when they have left, so the report also waits for its completion output to
  // drain. The report keeps one entry free beside the reserve of the allocations.
  assign report_push = rel_want_report && !i_tx_cpl_busy && !ins_resp && !refuse &&
      (int'(cpl_count) + int'(reserved) + 1 < CPL_DEPTH);

  // Lookup commands: inserts first, then the release's delete, then a listen
  // command. A command offered and not taken stays offered, so the choice is held.
  logic sel_del;
  logic sel_listen;
  logic hold_r;
  logic held_del_r;
  logic held_listen_r;

  assign sel_del = hold_r ? held_del_r : (!ins_q_valid && rel_want_delete);
  assign sel_listen = hold_r ? held_listen_r :
      (!ins_q_valid && !rel_want_delete && listen_want_issue);
  assign del_issue = sel_del && i_lookup_ready;
  assign listen_issue = sel_listen && i_lookup_ready;
  assign ins_q_pop = !sel_del && !sel_listen && ins_q_valid && i_lookup_ready;
  assign o_lookup_valid = sel_del || sel_listen || ins_q_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= 1'b0;
      held_del_r <= 1'b0;
      held_listen_r <= 1'b0;
    end else begin
      hold_r <= o_lookup_valid && !i_lookup_ready;
      held_del_r <= sel_del;
      held_listen_r <= sel_listen;
    end
  end

  always_comb begin
    o_lookup_cmd = ins_q_cmd;
    if (sel_del) begin
      o_lookup_cmd = '0;
      o_lookup_cmd.op = LK_DELETE;
      o_lookup_cmd.tuple = rel_head.rel.tuple;
      o_lookup_cmd.conn = rel_head.rel.conn;
      o_lookup_cmd.inc = rel_head.rel.inc;
    end else if (sel_listen) begin
      o_lookup_cmd = '0;
      o_lookup_cmd.op = (listen_ev.op == OP_LISTEN) ? LK_LISTEN_ADD : LK_LISTEN_DEL;
      o_lookup_cmd.tuple = listen_ev.offload.tuple;
    end
  end

  assign listen_take = host_take && host_listen;
  assign listen_push = listen_done && !ins_resp && !refuse && !report_push;

  // Pending entries: taken at allocation, closed by the insert result or the
  // release. A CONNECT keeps its entry until its SYN request has left, which
  // bounds the follow-up queue by the pending entries. A passive entry also
  // waits out its guard after the insert, so that a SYN looked up before the
  // insert landed still finds it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r   <= '0;
      pend_failed_r  <= '0;
      pend_start_r   <= '0;
      pend_passive_r <= '0;
      pend_pushed_r  <= '0;
      pend_repeat_r  <= '0;
      pend_hold_r    <= '0;
      pend_reopen_r  <= '0;
      pend_ticket_valid_r <= '0;
      for (int i = 0; i < N_PEND; i++) begin
        pend_guard_r[i] <= '0;
      end
    end else begin
      for (int i = 0; i < N_PEND; i++) begin
        if (free_pop && pend_new[i]) begin
          pend_valid_r[i]   <= 1'b1;
          pend_failed_r[i]  <= 1'b0;
          pend_start_r[i]   <= 1'b0;
          pend_passive_r[i] <= syn_alloc;
          pend_pushed_r[i]  <= 1'b0;
          pend_repeat_r[i]  <= 1'b0;
        end else if (ins_resp && resp_match[i]) begin
          pend_valid_r[i]  <= !i_lookup_resp.ok || pend_connect_r[i] || pend_passive_r[i];
          pend_failed_r[i] <= !i_lookup_resp.ok;
          pend_start_r[i]  <= i_lookup_resp.ok;
          pend_pushed_r[i] <= !pend_passive_r[i];
          pend_guard_r[i]  <= GUARD_W'(GUARD_CYCLES);
        end else if (abort_pop && abort_head.start && int'(abort_head.pend) == i) begin
          pend_valid_r[i] <= 1'b0;
          pend_start_r[i] <= 1'b0;
        end else if (o_barrier_valid && rel_match[i]) begin
          pend_valid_r[i] <= 1'b0;
        end else begin
          if (guard_push && guard_pick[i]) begin
            pend_pushed_r[i] <= 1'b1;
          end
          if (pend_guard_r[i] != '0) begin
            pend_guard_r[i] <= pend_guard_r[i] - 1'b1;
          end
        end
        if (syn_repeat && syn_match[i] && !(free_pop && pend_new[i])) begin
          pend_repeat_r[i] <= 1'b1;
        end

        // Hold of a passive entry behind its old connection's release
        if (free_pop && pend_new[i]) begin
          pend_hold_r[i] <= syn_alloc && syn_hit;
          pend_reopen_r[i] <= syn_alloc && syn_reopen;
          pend_ticket_valid_r[i] <= syn_alloc && syn_hit && !syn_reopen;
        end else if (reopen_done && reopen_match[i]) begin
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
      if (free_pop && pend_new[i]) begin
        pend_conn_r[i] <= conn_id_t'(free_head);
        pend_connect_r[i] <= host_connect && !syn_alloc;
        pend_qp_r[i] <= syn_alloc ? listener.qp : i_host_event.qp;
        pend_cookie_r[i] <= i_host_event.cookie;
        pend_offload_r[i] <= syn_offload;
        pend_listen_r[i] <= syn_listen_idx;
        pend_listen_gen_r[i] <= listener.gen;
        pend_old_conn_r[i] <= syn_old_conn;
        pend_old_inc_r[i] <= syn_old_inc;
        pend_ticket_r[i] <= ticket_now;
      end
      if (reopen_done && reopen_match[i]) begin
        pend_ticket_r[i] <= ticket_now;
      end
      if (ins_resp && resp_match[i]) begin
        pend_inc_r[i] <= i_lookup_resp.inc;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_ins_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ins_valid |-> ins_q_ready);
  a_cpl_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_push |-> cpl_fifo_ready);
  a_abort_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort_push |-> abort_fifo_ready);
  a_ins_resp_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_resp |-> $onehot(resp_match));
  a_ev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ev_valid && !i_ev_ready) |=> (o_ev_valid && $stable(
      o_ev
  )));
  a_lookup_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_lookup_valid && !i_lookup_ready) |=> o_lookup_valid);
  a_ins_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ins_q_count <= inserting_count);
  a_passive_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) syn_alloc |-> passive_ready);
  a_reopen_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reopen_push |-> reopen_ready);
  a_reopen_done_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) reopen_done |-> $onehot(reopen_match));
  a_hold_passive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (pend_hold_r & ~(pend_valid_r & pend_passive_r)) == '0);
  a_held_not_started :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pend_hold_r & pend_start_r) == '0);
  a_tickets_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(TICKET_W'(rel_pushed_r - rel_freed_r)) <= N_CONN);
  a_syn_one_alloc :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      syn_alloc |-> !(host_take && host_alloc));
  a_closing_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_release_valid && i_rx_cpl_valid) |->
      ((i_rx_cpl.kind == CQ_STATE) || (i_rx_cpl.kind == CQ_CMD)));
  a_listen_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      listen_busy |-> (int'(cpl_count) + int'(waiting_count) < CPL_DEPTH));
  a_start_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (abort_pop && abort_head.start) |-> pend_start_r[abort_head.pend]);
  a_no_release_while_starting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_barrier_valid |-> ((rel_match & pend_start_r) == '0));
  a_pend_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rel_checking |-> $onehot0(rel_match));
`endif

endmodule

// Testbench for bmj_conn: free list sweep, allocation, insert results, CONNECT, listen commands and the close barrier
module tb_conn;
  import bmj_pkg::*;

  localparam int N_CONN = 16;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LISTEN_CAP = 4;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic init_done;
  logic host_valid;
  logic host_ready;
  host_event_t host_event;
  logic ev_valid;
  logic ev_ready;
  host_event_t ev;
  logic ins_valid;
  lookup_cmd_t ins_cmd;
  logic release_valid;
  release_t release_req;
  logic rx_cpl_valid;
  cpl_req_t rx_cpl;
  logic host_rx_cpl_valid;
  cpl_req_t host_rx_cpl;
  logic tx_cpl_busy;
  logic lookup_valid;
  logic lookup_ready;
  lookup_cmd_t lookup_cmd;
  logic lookup_resp_valid;
  lookup_resp_t lookup_resp;
  logic barrier_valid;
  barrier_req_t barrier;
  barrier_t barrier_ack;
  logic barrier_owed;
  logic sends_owed;
  logic close_valid;
  close_report_t close;
  logic id_free_valid;
  logic [width_of(N_CONN)-1:0] id_free;
  logic cpl_valid;
  logic cpl_ready;
  logic report_valid;
  qp_id_t report_qp;
  qp_id_t announced[$];
  cpl_req_t cpl;
  logic [63:0] qp_full;
  logic [$clog2(N_CONN + 1)-1:0] free_count;

  bmj_conn #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .o_init_done        (init_done),
      .i_host_valid       (host_valid),
      .o_host_ready       (host_ready),
      .i_host_event       (host_event),
      .o_ev_valid         (ev_valid),
      .i_ev_ready         (ev_ready),
      .o_ev               (ev),
      .i_ins_valid        (ins_valid),
      .i_ins_cmd          (ins_cmd),
      .i_release_valid    (release_valid),
      .i_release          (release_req),
      .i_rx_cpl_valid     (rx_cpl_valid),
      .i_rx_cpl           (rx_cpl),
      .o_rx_cpl_valid     (host_rx_cpl_valid),
      .o_rx_cpl           (host_rx_cpl),
      .i_tx_cpl_busy      (tx_cpl_busy),
      .i_qp_full          (qp_full),
      .o_lookup_valid     (lookup_valid),
      .i_lookup_ready     (lookup_ready),
      .o_lookup_cmd       (lookup_cmd),
      .i_lookup_resp_valid(lookup_resp_valid),
      .i_lookup_resp      (lookup_resp),
      .o_barrier_valid    (barrier_valid),
      .o_barrier          (barrier),
      .i_barrier_ack      (barrier_ack),
      .i_barrier_owed     (barrier_owed),
      .i_sends_owed       (sends_owed),
      .o_close_valid      (close_valid),
      .o_close            (close),
      .i_id_free_valid    (id_free_valid),
      .i_id_free          (id_free),
      .o_cpl_valid        (cpl_valid),
      .i_cpl_ready        (cpl_ready),
      .o_cpl              (cpl),
      .o_report_valid     (report_valid),
      .o_report_qp        (report_qp),
      .o_free_count       (free_count)
  );

  typedef struct {
    cq_kind_e kind;
    status_e status;
    qp_id_t qp;
    int conn;
    inc_t inc;
    opcode_e op;
  } exp_cpl_t;

  // Listener key as the listen table sees it
  typedef struct packed {
    logic v6;
    ip_addr_t local_ip;
    logic [15:0] local_port;
  } listen_key_t;

  typedef struct {
    longint at;
    lookup_resp_t resp;
  } timed_resp_t;

  typedef struct {
    longint at;
    lookup_cmd_t cmd;
  } timed_ins_t;

  // A release comes with no completion (silent abort), a closing STATE entry,
  // or the CMD completion of a host abort
  typedef enum int {
    CLOSE_SILENT,
    CLOSE_STATE,
    CLOSE_ABORT
  } close_kind_e;

  typedef struct {
    longint at;
    release_t rel;
    close_kind_e kind;
    status_e status;
  } timed_rel_t;

  typedef struct {
    status_e status;
    qp_id_t qp;
    inc_t inc;
  } exp_report_t;

  typedef struct {
    longint at;
    int conn;
  } timed_free_t;

  longint cycle;
  int errors;
  host_event_t host_q[$];
  host_event_t fwd_q[$];
  exp_cpl_t exp_cpl[longint];
  timed_resp_t resp_q[$];
  timed_ins_t ins_q[$];
  timed_rel_t rel_q[$];
  longint ack_at[4];
  bit conn_busy[int];
  bit conn_fail[int];
  bit conn_full[int];
  inc_t conn_inc[int];
  qp_id_t conn_qp[int];
  bit conn_returning[int];
  int fail_plan[longint];
  bit conn_connect[int];
  inc_t start_expect[int];
  bit connect_told[int];
  bit after_told[longint];
  int starts_seen;
  int bad_params_seen;
  int lookup_full_seen;
  bit delete_done[int];
  int acks_left[int];
  int allocated;
  int no_context_seen;
  int released;
  int failed_inserts;
  int barrier_conn;
  exp_report_t exp_report[int];
  longint busy_until;
  longint busy_of[int];
  bit owe_next;
  bit owe_cur;
  bit sends_next;
  bit sends_cur;
  bit hand_sends;
  int hand_conn;
  timed_free_t free_q[$];
  int handed;
  int handed_reports;
  int handed_sends;
  int reports_seen;
  int passed_through;
  longint next_cookie;
  bit expect_no_context;
  int ev_ready_pct;
  int cpl_ready_pct;
  int lookup_ready_pct;
  host_event_t listen_expect[$];
  bit listen_table[listen_key_t];
  int listen_status_seen[status_e];
  int listen_outstanding;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    $display("TEST FAILED");
    $fatal(1, msg);
  endfunction

  function automatic tuple_t tuple_of(input int conn, input inc_t inc);
    tuple_t t;
    t = '0;
    t.remote_ip = 128'(32'hc0a8_0000 + conn);
    t.local_port = 16'(1000 + conn);
    t.remote_port = 16'(inc);
    return t;
  endfunction

  // Insert outcomes planned per command
  localparam int INS_OK = 0;
  localparam int INS_TUPLE = 1;
  localparam int INS_FULL = 2;

  // Host commands: an allocating offload or connect, or an event that goes through untouched
  task automatic queue_alloc(input bit connect, input int insert_fails);
    host_event_t h;
    h = '0;
    h.op = connect ? OP_CONNECT : OP_OFFLOAD;
    h.alloc = 1'b1;
    if (connect) begin
      case ($urandom_range(0, 3))
        0: h.offload.mss = 16'd536;
        1: h.offload.mss = 16'd9000;
        default: h.offload.mss = 16'($urandom_range(536, 9000));
      endcase
      h.offload.rcv_wscale = ($urandom_range(0, 3) == 0) ? 4'd14 : 4'($urandom_range(0, 14));
    end else begin
      h.offload.mss = 16'($urandom);
      h.offload.rcv_wscale = 4'($urandom);
    end
    h.qp = qp_id_t'($urandom_range(0, 63));
    h.cookie = 64'(next_cookie);
    h.conn = conn_id_t'($urandom);
    h.inc = inc_t'($urandom);
    fail_plan[next_cookie] = insert_fails;
    next_cookie++;
    host_q.push_back(h);
  endtask

  task automatic queue_offload(input bit insert_fails);
    queue_alloc(1'b0, insert_fails ? (($urandom_range(0, 1) == 0) ? INS_TUPLE : INS_FULL) : INS_OK);
  endtask

  // CONNECT with a field out of range: refused before an ID is taken
  function automatic bit bad_connect(input host_event_t h);
    return h.alloc && h.op == OP_CONNECT &&
        (h.offload.rcv_wscale > 4'd14 || h.offload.mss < 16'd536 || h.offload.mss > 16'd9000);
  endfunction

  task automatic queue_bad_connect();
    host_event_t h;
    h = '0;
    h.op = OP_CONNECT;
    h.alloc = 1'b1;
    h.qp = qp_id_t'($urandom_range(0, 63));
    h.cookie = 64'(next_cookie);
    h.offload.mss = 16'($urandom_range(536, 9000));
    h.offload.rcv_wscale = 4'($urandom_range(0, 14));
    case ($urandom_range(0, 4))
      0: h.offload.mss = 16'd535;
      1: h.offload.mss = 16'd9001;
      2: h.offload.mss = 16'($urandom_range(0, 535));
      3: h.offload.mss = 16'($urandom_range(9001, 65535));
      default: h.offload.rcv_wscale = 4'($urandom_range(15, 15));
    endcase
    exp_cpl[next_cookie] = '{CQ_CMD, ST_BAD_PARAM, h.qp, 0, '0, OP_CONNECT};
    next_cookie++;
    host_q.push_back(h);
  endtask

  // LISTEN or UNLISTEN on a small key set, so every answer comes up
  task automatic queue_listen(input bit add, input int backlog);
    host_event_t h;
    h = '0;
    h.op = add ? OP_LISTEN : OP_UNLISTEN;
    h.qp = qp_id_t'($urandom_range(0, 63));
    h.cookie = 64'(next_cookie);
    h.conn = conn_id_t'($urandom);
    h.offload.tuple.v6 = 1'($urandom_range(0, 1));
    case ($urandom_range(0, 2))
      0: h.offload.tuple.local_ip = '0;
      1: h.offload.tuple.local_ip = 128'h0a00_0001;
      default: h.offload.tuple.local_ip = 128'hfd00_0000_0000_0000_0000_0000_0000_0001;
    endcase
    h.offload.tuple.local_port = ($urandom_range(0, 1) == 0) ? 16'd80 : 16'd443;
    h.len = 32'(backlog);
    if (add && backlog == 0) begin
      exp_cpl[next_cookie] = '{CQ_CMD, ST_BAD_PARAM, h.qp, 0, '0, h.op};
    end else begin
      listen_expect.push_back(h);
    end
    next_cookie++;
    host_q.push_back(h);
  endtask

  function automatic bit is_listen(input opcode_e op);
    return op == OP_LISTEN || op == OP_UNLISTEN;
  endfunction

  task automatic queue_plain(input int conn);
    host_event_t h;
    h = '0;
    h.op = OP_POST_RECV;
    h.qp = qp_id_t'($urandom_range(0, 63));
    h.cookie = 64'(next_cookie++);
    h.conn = conn_id_t'(conn);
    h.len = $urandom;
    host_q.push_back(h);
  endtask

  // Host side
  always @(posedge clk) begin
    if (!rst_n) begin
      host_valid <= 1'b0;
    end else begin
      if (host_valid && host_ready) begin
        if (!init_done) fail("host event taken before init done");
        // A command the host sends once it knows the handle must reach the
        // pipeline after the SYN request
        if (!host_q[0].alloc && connect_told.exists(int'(host_q[0].conn))) begin
          after_told[longint'(host_q[0].cookie)] = 1'b1;
        end
        if (!(host_q[0].alloc && expect_no_context) && !is_listen(host_q[0].op) &&
            !bad_connect(host_q[0])) begin
          fwd_q.push_back(host_q[0]);
        end
        void'(host_q.pop_front());
      end
      host_valid <= (host_q.size() != 0);
      if (host_q.size() != 0) host_event <= host_q[0];
    end
  end

  // Pipeline side: allocations, plain events and silent aborts
  always @(posedge clk) begin
    host_event_t h;
    timed_ins_t  ti;
    if (rst_n && ev_valid && ev_ready) begin
      if (is_listen(ev.op)) fail("listen command passed to the pipeline");
      if (ev.op == OP_ABORT && ev.silent) begin
        if (!conn_fail.exists(int'(ev.conn)) || ev.inc != conn_inc[int'(ev.conn)]) begin
          fail($sformatf("unexpected silent abort for %0d", ev.conn));
        end
        rel_q.push_back('{cycle + $urandom_range(2, 40),
                        '{ev.conn, ev.inc, tuple_of(ev.conn, ev.inc), ev.qp}, CLOSE_SILENT,
                        ST_OK});
      end else if (ev.op == OP_CONNECT && !ev.alloc) begin
        // SYN request of a CONNECT whose insert is done
        if (!start_expect.exists(int'(ev.conn)) || ev.inc != start_expect[int'(ev.conn)] ||
            ev.qp != conn_qp[int'(ev.conn)] || ev.silent) begin
          fail($sformatf("unexpected SYN request for %0d", ev.conn));
        end
        start_expect.delete(int'(ev.conn));
        connect_told.delete(int'(ev.conn));
        starts_seen++;
      end else begin
        if (fwd_q.size() == 0) fail("event that the host never sent");
        h = fwd_q.pop_front();
        if (h.alloc) begin
          if (ev.op != h.op || ev.cookie != h.cookie || ev.qp != h.qp) begin
            fail("allocating event changed");
          end
          if (int'(ev.conn) >= N_CONN) fail("ID out of range");
          if (conn_busy.exists(int'(ev.conn))) fail($sformatf("ID %0d given twice", ev.conn));
          if (conn_returning.exists(int'(ev.conn))) begin
            fail($sformatf("ID %0d reused before its barrier ended", ev.conn));
          end
          conn_busy[int'(ev.conn)] = 1'b1;
          conn_inc[int'(ev.conn)]  = inc_t'($urandom);
          conn_qp[int'(ev.conn)]   = ev.qp;
          conn_connect[int'(ev.conn)] = (ev.op == OP_CONNECT);
          allocated++;
          ti.at = cycle + $urandom_range(7, 20);
          ti.cmd = '0;
          ti.cmd.op = LK_INSERT;
          ti.cmd.conn = ev.conn;
          ti.cmd.inc = conn_inc[int'(ev.conn)];
          ti.cmd.tuple = tuple_of(int'(ev.conn), conn_inc[int'(ev.conn)]);
          ins_q.push_back(ti);
          exp_cpl[longint'(ev.cookie)] = '{
              CQ_CMD,
              (fail_plan[longint'(ev.cookie)] == INS_TUPLE) ? ST_TUPLE_IN_USE :
              (fail_plan[longint'(ev.cookie)] == INS_FULL) ? ST_LOOKUP_FULL : ST_OK,
              ev.qp,
              int'(ev.conn),
              conn_inc[int'(ev.conn)],
              ev.op
          };
          if (fail_plan[longint'(ev.cookie)] != INS_OK) begin
            conn_fail[int'(ev.conn)] = 1'b1;
            conn_full[int'(ev.conn)] = (fail_plan[longint'(ev.cookie)] == INS_FULL);
          end
        end else if (ev != h) begin
          fail("plain host event changed");
        end else if (after_told.exists(longint'(h.cookie)) && start_expect.exists(int'(h.conn))) begin
          fail($sformatf("command for %0d overtook its SYN request", h.conn));
        end
      end
    end
    ev_ready <= $urandom_range(0, 99) < ev_ready_pct;
  end

  // Inserts from the pipeline's W, in order, no ready
  always @(posedge clk) begin
    ins_valid <= 1'b0;
    if (rst_n && ins_q.size() != 0 && ins_q[0].at <= cycle) begin
      ins_valid <= 1'b1;
      ins_cmd   <= ins_q.pop_front().cmd;
    end
  end

  // Listen table stand-in with room for LISTEN_CAP listeners. Its answer
  // sets the completion expected from the command.
  function automatic lookup_resp_t listen_answer(input lookup_cmd_t c);
    lookup_resp_t r;
    host_event_t h;
    listen_key_t k;
    status_e st;
    if (listen_expect.size() == 0) fail("listen command that the host never sent");
    if (listen_outstanding != 0) fail("second listen command before the first was answered");
    h = listen_expect.pop_front();
    if (c.op != (h.op == OP_LISTEN ? LK_LISTEN_ADD : LK_LISTEN_DEL)) fail("listen command kind");
    if (c.tuple.v6 != h.offload.tuple.v6 || c.tuple.local_ip != h.offload.tuple.local_ip ||
        c.tuple.local_port != h.offload.tuple.local_port) begin
      fail("listen command with another key");
    end
    k = '{c.tuple.v6, c.tuple.local_ip, c.tuple.local_port};
    r = '0;
    r.op = c.op;
    if (c.op == LK_LISTEN_ADD) begin
      if (listen_table.exists(k)) begin
        r.listen_status = LS_IN_USE;
        st = ST_ADDR_IN_USE;
      end else if (listen_table.size() == LISTEN_CAP) begin
        r.listen_status = LS_FULL;
        st = ST_LISTEN_FULL;
      end else begin
        r.listen_status = LS_OK;
        st = ST_OK;
        listen_table[k] = 1'b1;
      end
    end else if (listen_table.exists(k)) begin
      r.listen_status = LS_OK;
      st = ST_OK;
      listen_table.delete(k);
    end else begin
      r.listen_status = LS_NOT_LISTENING;
      st = ST_NOT_LISTENING;
    end
    r.ok = (r.listen_status == LS_OK);
    r.listen_idx = LISTEN_W'($urandom);
    exp_cpl[longint'(h.cookie)] = '{CQ_CMD, st, h.qp, 0, '0, h.op};
    listen_outstanding++;
    return r;
  endfunction

  // Lookup model: answers every command after a delay, in order
  always @(posedge clk) begin
    timed_resp_t tr;
    lookup_resp_valid <= 1'b0;
    if (rst_n && lookup_valid && lookup_ready) begin
      tr.at = (resp_q.size() != 0 ? resp_q[$].at : cycle) + $urandom_range(1, 12);
      tr.resp = '0;
      tr.resp.op = lookup_cmd.op;
      tr.resp.conn = lookup_cmd.conn;
      tr.resp.inc = lookup_cmd.inc;
      tr.resp.ok = 1'b1;
      if (lookup_cmd.op == LK_INSERT) begin
        if (conn_fail.exists(int'(lookup_cmd.conn))) begin
          tr.resp.ok = 1'b0;
          tr.resp.full = conn_full[int'(lookup_cmd.conn)];
        end
      end else if (lookup_cmd.op == LK_DELETE) begin
        if (conn_fail.exists(int'(lookup_cmd.conn))) fail("delete after a failed insert");
        if (lookup_cmd.conn != barrier_conn || barrier_conn < 0) fail("delete for another ID");
        if (lookup_cmd.tuple != tuple_of(int'(lookup_cmd.conn), lookup_cmd.inc)) begin
          fail("delete with the wrong tuple");
        end
      end else begin
        tr.resp = listen_answer(lookup_cmd);
      end
      resp_q.push_back(tr);
    end
    if (rst_n && resp_q.size() != 0 && resp_q[0].at <= cycle) begin
      tr = resp_q.pop_front();
      lookup_resp_valid <= 1'b1;
      lookup_resp <= tr.resp;
      if (tr.resp.op == LK_DELETE) delete_done[int'(tr.resp.conn)] = 1'b1;
      if (tr.resp.op == LK_INSERT && tr.resp.ok && conn_connect[int'(tr.resp.conn)]) begin
        start_expect[int'(tr.resp.conn)] = tr.resp.inc;
      end
      if (tr.resp.op == LK_LISTEN_ADD || tr.resp.op == LK_LISTEN_DEL) listen_outstanding--;
    end
    lookup_ready <= $urandom_range(0, 99) < lookup_ready_pct;
  end

  // Releases from the pipeline's W, with the completion of the same event, and
  // other receive-compute completions that must pass straight through
  cpl_req_t rx_cpl_sent;
  bit rx_cpl_withheld;

  always @(posedge clk) begin
    timed_rel_t r;
    release_valid <= 1'b0;
    rx_cpl_valid  <= 1'b0;
    rx_cpl_withheld <= 1'b0;
    if (rst_n && rel_q.size() != 0 && rel_q[0].at <= cycle) begin
      cpl_req_t c;
      r = rel_q.pop_front();
      release_valid <= 1'b1;
      release_req   <= r.rel;
      c = '0;
      c.qp = r.rel.qp;
      c.conn = r.rel.conn;
      c.inc = r.rel.inc;
      if (r.kind == CLOSE_STATE) begin
        c.kind = CQ_STATE;
        c.status = r.status;
        c.value0 = (r.status == ST_OK) ? 32'd2 : 32'd0;
        rx_cpl_withheld <= 1'b1;
      end else begin
        c.kind = CQ_CMD;
        c.status = ST_OK;
        c.cookie = 64'hABCD_0000 + 64'(r.rel.conn);
        c.value1 = 32'(OP_ABORT);
      end
      rx_cpl_valid <= (r.kind != CLOSE_SILENT);
      rx_cpl <= c;
      if (r.kind != CLOSE_SILENT) begin
        exp_report[int'(r.rel.conn)] = '{(r.kind == CLOSE_STATE) ? r.status : ST_OK, r.rel.qp,
                                         r.rel.inc};
      end
    end else if (rst_n && $urandom_range(0, 9) == 0) begin
      cpl_req_t c;
      c = '0;
      c.kind = CQ_CMD;
      c.status = ST_WRONG_STATE;
      c.qp = qp_id_t'($urandom);
      c.conn = conn_id_t'($urandom_range(0, N_CONN - 1));
      c.value1 = 32'(OP_POST_RECV);
      rx_cpl_valid <= 1'b1;
      rx_cpl <= c;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_cpl_valid) begin
        if (rx_cpl_withheld) begin
          if (host_rx_cpl_valid) fail("closing STATE entry passed to the host at W");
        end else begin
          if (!host_rx_cpl_valid || host_rx_cpl != rx_cpl) fail("completion not passed through");
          passed_through++;
        end
      end else if (host_rx_cpl_valid) begin
        fail("completion to the host from nothing");
      end
    end
  end

  // tx_build's completion output is busy for a while after each barrier
  always @(posedge clk) tx_cpl_busy <= (cycle < busy_until);

  // Barrier: each unit acks once, in the request cycle or later
  logic [3:0] same_cycle_mask;
  logic [3:0] late_ack;

  assign barrier_ack = (barrier_valid ? same_cycle_mask : 4'b0) | late_ack;

  // bmj_rx_place leaves reports owed at one barrier in three, and bmj_tx_build
  // ABORTED send entries at one in four, each with its own ack
  assign barrier_owed = barrier_ack.rx_place && (barrier_valid ? owe_next : owe_cur);
  assign sends_owed = barrier_ack.tx_build && (barrier_valid ? sends_next : sends_cur);

  always @(posedge clk) begin
    late_ack <= '0;
    if (rst_n && barrier_valid) begin
      if (barrier_conn >= 0) fail("barrier while another is open");
      if (!conn_busy.exists(
              int'(barrier.conn)
          ) || barrier.inc != conn_inc[int'(barrier.conn)]) begin
        fail($sformatf("barrier for %0d that was not released", barrier.conn));
      end
      barrier_conn = int'(barrier.conn);
      owe_cur = owe_next;
      sends_cur = sends_next;
      busy_until = cycle + $urandom_range(0, 100);
      busy_of[int'(barrier.conn)] = busy_until;
      conn_returning[barrier_conn] = 1'b1;
      conn_busy.delete(barrier_conn);
      for (int u = 0; u < 4; u++) begin
        ack_at[u] = same_cycle_mask[u] ? -1 : cycle + $urandom_range(1, 60);
      end
    end
    for (int u = 0; u < 4; u++) begin
      if (rst_n && ack_at[u] >= 0 && ack_at[u] == cycle + 1) begin
        late_ack[u] <= 1'b1;
        ack_at[u] = -1;
      end
    end
    same_cycle_mask <= 4'($urandom);
    owe_next <= ($urandom_range(0, 2) == 0);
    sends_next <= ($urandom_range(0, 3) == 0);
  end

  // The ID may come back once every ack and the delete are in. When reports
  // were owed, the closing report is handed to bmj_rx_place instead, which
  // frees the ID later, here after up to 3,000 cycles as for a full ring.
  always @(posedge clk) begin
    if (rst_n && barrier_conn >= 0 && ack_at[0] < 0 && ack_at[1] < 0 && ack_at[2] < 0 &&
        ack_at[3] < 0 && late_ack == '0 &&
        (delete_done.exists(
            barrier_conn
        ) || conn_fail.exists(
            barrier_conn
        ))) begin
      if (owe_cur || sends_cur) begin
        hand_conn = barrier_conn;
        hand_sends = sends_cur;
      end else begin
        conn_returning.delete(barrier_conn);
      end
      delete_done.delete(barrier_conn);
      conn_fail.delete(barrier_conn);
      released++;
      barrier_conn = -1;
    end
    if (rst_n && close_valid) begin
      if (hand_conn < 0) fail("closing report handed over without a barrier that owed reports");
      if (cycle <= busy_of[hand_conn]) fail("closing report handed over while tx_build still had completions queued");
      if (close.sends != hand_sends) begin
        fail($sformatf("closing report of %0d handed over with sends %0d, expected %0d", hand_conn,
                       close.sends, hand_sends));
      end
      if (hand_sends) handed_sends++;
      if (exp_report.exists(hand_conn)) begin
        if (!close.report || close.status != exp_report[hand_conn].status) begin
          fail($sformatf("closing report of %0d handed over with status %0d", hand_conn, close.status));
        end
        exp_report.delete(hand_conn);
        handed_reports++;
      end else if (close.report) begin
        fail($sformatf("closing report handed over for %0d, which owes none", hand_conn));
      end
      free_q.push_back('{cycle + $urandom_range(1, 3000), hand_conn});
      free_q.sort() with (item.at);
      handed++;
      hand_conn = -1;
    end
  end

  // IDs freed by bmj_rx_place once its reports are out
  always @(posedge clk) begin
    id_free_valid <= 1'b0;
    if (rst_n && free_q.size() != 0 && free_q[0].at <= cycle) begin
      timed_free_t f;
      f = free_q.pop_front();
      if (!conn_returning.exists(f.conn)) fail($sformatf("ID %0d freed twice", f.conn));
      conn_returning.delete(f.conn);
      id_free_valid <= 1'b1;
      id_free <= ($bits(id_free))'(f.conn);
    end
  end

  // Close reports announce their queue pair as they are queued
  always @(posedge clk) begin
    if (rst_n && report_valid) announced.push_back(report_qp);
  end

  // Completions
  always @(posedge clk) begin
    exp_cpl_t e;
    if (rst_n && cpl_valid && cpl_ready && cpl.kind == CQ_STATE) begin
      exp_report_t r;
      if (!exp_report.exists(int'(cpl.conn))) fail($sformatf("unexpected STATE entry for %0d", cpl.conn));
      if (qp_full[cpl.qp]) fail($sformatf("STATE entry for %0d on full queue pair %0d", cpl.conn, cpl.qp));
      r = exp_report[int'(cpl.conn)];
      if (conn_returning.exists(int'(cpl.conn))) fail("STATE entry before the barrier ended");
      if (cycle <= busy_of[int'(cpl.conn)]) fail("STATE entry while tx_build still had completions queued");
      if (cpl.status != r.status || cpl.qp != r.qp || cpl.inc != r.inc || cpl.value0 != 32'd2 ||
          cpl.value1 != 0 || cpl.cookie != 0) begin
        fail($sformatf("STATE entry for %0d status %0d value %0d", cpl.conn, cpl.status, cpl.value0));
      end
      exp_report.delete(int'(cpl.conn));
      reports_seen++;
      if (announced.size() == 0) fail($sformatf("STATE entry for %0d never announced", cpl.conn));
      else if (announced.pop_front() != cpl.qp) fail($sformatf("STATE entry for %0d announced on another queue pair", cpl.conn));
    end else if (rst_n && cpl_valid && cpl_ready) begin
      if (!exp_cpl.exists(longint'(cpl.cookie))) fail("unexpected completion");
      e = exp_cpl[longint'(cpl.cookie)];
      if (e.status == ST_OK && e.op != OP_LISTEN && e.op != OP_UNLISTEN && exp_report.exists(e.conn))
        fail($sformatf("completion of a new connection on %0d ahead of the old one's STATE entry", e.conn));
      if (cpl.kind != e.kind || cpl.status != e.status || cpl.qp != e.qp ||
          cpl.value1 != 32'(e.op) || cpl.value0 != 0 ||
          (e.status != ST_NO_CONTEXT && e.status != ST_BAD_PARAM &&
           (int'(cpl.conn) != e.conn || cpl.inc != e.inc))) begin
        fail($sformatf("completion %0d status %0d, expected %0d", cpl.cookie, cpl.status,
                       e.status));
      end
      if (is_listen(e.op)) listen_status_seen[e.status]++;
      if (e.status == ST_NO_CONTEXT) no_context_seen++;
      if (e.status == ST_TUPLE_IN_USE || e.status == ST_LOOKUP_FULL) failed_inserts++;
      if (e.status == ST_LOOKUP_FULL) lookup_full_seen++;
      if (e.status == ST_BAD_PARAM && e.op == OP_CONNECT) bad_params_seen++;
      if (e.op == OP_CONNECT && e.status == ST_OK) connect_told[int'(cpl.conn)] = 1'b1;
      exp_cpl.delete(longint'(cpl.cookie));
    end
    cpl_ready <= $urandom_range(0, 99) < cpl_ready_pct;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: cycle limit reached");
    end
  end

  task automatic wait_quiet(input int limit);
    int n;
    n = 0;
    while ((host_q.size() != 0 || fwd_q.size() != 0 || ins_q.size() != 0 || resp_q.size() != 0 ||
            listen_expect.size() != 0 || start_expect.size() != 0 ||
            rel_q.size() != 0 || exp_cpl.size() != 0 || exp_report.size() != 0 ||
            barrier_conn >= 0 || hand_conn >= 0 || free_q.size() != 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (n >= limit) fail("no progress");
    repeat (20) @(posedge clk);
  endtask

  // Release every live ID in random order, as the pipeline would at CLOSED
  task automatic release_all();
    int ids[$];
    foreach (conn_busy[c]) begin
      if (!conn_fail.exists(c) && !start_expect.exists(c)) ids.push_back(c);
    end
    ids.shuffle();
    foreach (ids[i]) begin
      int pick;
      status_e st;
      pick = $urandom_range(0, 3);
      st = (pick == 0) ? ST_RESET : (pick == 1) ? ST_TIMEOUT : ST_OK;
      rel_q.push_back('{cycle + i * $urandom_range(0, 5),
                      '{
                          conn_id_t'(ids[i]),
                          conn_inc[ids[i]],
                          tuple_of(ids[i], conn_inc[ids[i]]),
                          conn_qp[ids[i]]
                      },
                      (pick == 3) ? CLOSE_ABORT : CLOSE_STATE,
                      st
                      });
    end
  endtask

  initial begin
    longint t0;
    errors = 0;
    cycle = 0;
    next_cookie = 1;
    allocated = 0;
    released = 0;
    no_context_seen = 0;
    failed_inserts = 0;
    barrier_conn = -1;
    hand_conn = -1;
    handed = 0;
    handed_reports = 0;
    handed_sends = 0;
    owe_cur = 1'b0;
    owe_next = 1'b0;
    sends_cur = 1'b0;
    sends_next = 1'b0;
    hand_sends = 1'b0;
    id_free_valid = 1'b0;
    id_free = '0;
    busy_until = 0;
    reports_seen = 0;
    passed_through = 0;
    starts_seen = 0;
    bad_params_seen = 0;
    lookup_full_seen = 0;
    expect_no_context = 1'b0;
    for (int u = 0; u < 4; u++) ack_at[u] = -1;
    listen_outstanding = 0;
    ev_ready_pct = 70;
    cpl_ready_pct = 60;
    lookup_ready_pct = 60;
    rst_n = 1'b0;
    host_valid = 1'b0;
    ins_valid = 1'b0;
    release_valid = 1'b0;
    rx_cpl_valid = 1'b0;
    rx_cpl_withheld = 1'b0;
    tx_cpl_busy = 1'b0;
    qp_full = '0;
    lookup_resp_valid = 1'b0;
    late_ack = '0;
    repeat (4) @(posedge clk);

    // Sweep, with an offload already waiting
    queue_offload(1'b0);
    rst_n <= 1'b1;
    t0 = cycle;
    while (!init_done) @(posedge clk);
    if (cycle - t0 < N_CONN) fail("sweep shorter than the free list");
    wait_quiet(5000);

    // Allocate until the list is empty, with plain events between, then one too many
    for (int i = 1; i < N_CONN; i++) begin
      queue_offload(1'b0);
      if ($urandom_range(0, 2) == 0) queue_plain($urandom_range(0, N_CONN - 1));
    end
    wait_quiet(20000);
    if (allocated != N_CONN) fail($sformatf("%0d IDs allocated", allocated));
    next_cookie = 1000;
    expect_no_context = 1'b1;
    queue_offload(1'b0);
    exp_cpl[1000] = '{CQ_CMD, ST_NO_CONTEXT, host_q[0].qp, 0, '0, OP_OFFLOAD};
    wait_quiet(5000);
    expect_no_context = 1'b0;
    if (no_context_seen != 1) fail("no ST_NO_CONTEXT completion");

    // Release everything with acks in random order and delay, then allocate again
    for (int round = 0; round < 6; round++) begin
      release_all();
      t0 = cycle;
      while (conn_busy.size() != 0 && cycle - t0 < 50000) @(posedge clk);
      wait_quiet(50000);
      if (conn_busy.size() != 0) fail($sformatf("%0d IDs never released", conn_busy.size()));
      next_cookie = 2000 + round * 100;
      allocated   = 0;
      // Two CONNECTs to an OFFLOAD, so that every seed sends more SYN requests than IDs
      for (int i = 0; i < N_CONN; i++) begin
        if (i % 3 == 0) begin
          queue_offload($urandom_range(0, 5) == 0);
        end else begin
          queue_alloc(1'b1, ($urandom_range(0, 5) != 0) ? INS_OK :
                      ($urandom_range(0, 1) == 0) ? INS_TUPLE : INS_FULL);
        end
        if ($urandom_range(0, 3) == 0) queue_bad_connect();
        if ($urandom_range(0, 1) == 0) queue_plain($urandom_range(0, N_CONN - 1));
        if ($urandom_range(0, 1) == 0) queue_listen($urandom_range(0, 2) != 0, $urandom_range(0, 3));
      end
      cpl_ready_pct = 10 + (round % 3) * 40;
      wait_quiet(50000);
      if (allocated != N_CONN) fail($sformatf("round %0d: %0d IDs allocated", round, allocated));
    end

    // Closing reports of full queue pairs wait with their IDs, and the barrier
    // and the other queue pairs' reports go on
    begin
      int held;
      for (int q = 0; q < 64; q += 2) qp_full[q] = 1'b1;
      repeat (4) @(posedge clk);
      cpl_ready_pct = 60;
      release_all();
      t0 = cycle;
      do begin
        @(posedge clk);
        held = 0;
        foreach (exp_report[c]) begin
          if (!qp_full[exp_report[c].qp]) held = -1000;
          else held++;
        end
        if (cycle - t0 > 50000) fail("reports of queue pairs with room held");
      end while (held < 0 || rel_q.size() != 0 || barrier_conn >= 0 || conn_busy.size() != 0 ||
                 hand_conn >= 0 || free_q.size() != 0);
      repeat (200) @(posedge clk);
      $display("%0d closing reports held for full queue pairs", held);
      if (held == 0) fail("no report held for a full queue pair");
      if (exp_report.size() != held) fail("report of a full queue pair sent");
      if (int'(free_count) != N_CONN - held)
        fail($sformatf("%0d IDs free with %0d reports held", free_count, held));
      qp_full = '0;
      wait_quiet(20000);
      if (int'(free_count) != N_CONN) fail($sformatf("%0d IDs free once the reports left", free_count));
      next_cookie = 3000;
      allocated = 0;
      for (int i = 0; i < N_CONN; i++) queue_offload(1'b0);
      wait_quiet(50000);
      if (allocated != N_CONN) fail($sformatf("%0d IDs allocated after the held reports", allocated));
    end

    // Listen commands alone, back to back, with the completion output mostly stalled
    cpl_ready_pct = 5;
    for (int i = 0; i < 300; i++) queue_listen($urandom_range(0, 2) != 0, $urandom_range(0, 8));
    wait_quiet(100000);

    $display("%0d releases, %0d failed inserts, %0d closing STATE entries, %0d passed through",
             released, failed_inserts, reports_seen, passed_through);
    $display("%0d releases handed to the receive rings, %0d of them with a closing report, %0d with sends owed",
             handed, handed_reports, handed_sends);
    if (announced.size() != 0) fail("closing report announced but never written");
    $display("listen answers: OK %0d, LISTEN_FULL %0d, ADDR_IN_USE %0d, NOT_LISTENING %0d, BAD_PARAM %0d",
             listen_status_seen[ST_OK], listen_status_seen[ST_LISTEN_FULL],
             listen_status_seen[ST_ADDR_IN_USE], listen_status_seen[ST_NOT_LISTENING],
             listen_status_seen[ST_BAD_PARAM]);
    if (listen_status_seen.size() != 5) fail("listen answers too little exercised");
    $display("%0d SYN requests, %0d LOOKUP_FULL, %0d CONNECT BAD_PARAM", starts_seen,
             lookup_full_seen, bad_params_seen);
    if (released < 2 * N_CONN || failed_inserts == 0) fail("too little exercised");
    if (starts_seen < N_CONN || lookup_full_seen == 0 || bad_params_seen == 0) begin
      fail("CONNECT too little exercised");
    end
    if (reports_seen < 2 * N_CONN || passed_through == 0) fail("closing reports too little exercised");
    if (handed < N_CONN || handed_reports == 0 || handed_sends == 0) fail("hand-overs too little exercised");
    $display("TEST PASSED");
    $finish;
  end

endmodule

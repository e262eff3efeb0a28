// Directed testbench for the SYN stages of bmj_conn: TIME_WAIT reopen, holds behind releases, backlog,
// listener generations and SYNs with no context left
//
// We stand in for the pipeline, the lookup and the barrier units. The lookup
// model keeps its own table and fails any insert of a tuple it still holds,
// so an insert that overtakes its old tuple's delete shows. Expected outcomes
// follow the passive open and TIME_WAIT rules of the interface specification.
module tb_conn_syn;
  import bmj_pkg::*;

  localparam int N_CONN = 16;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int PIPE_CYCLES = 7;
  localparam int ACK_CYCLES = 30;
  localparam int LISTEN_INDEX = 3;
  localparam logic [15:0] LISTEN_PORT = 16'd4420;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic init_done;
  logic host_valid;
  logic host_ready;
  host_event_t host_event;
  logic ev_valid;
  host_event_t ev;
  logic ins_valid;
  lookup_cmd_t ins_cmd;
  logic listen_valid;
  listen_msg_t listen_msg;
  logic [N_STATS-1:0] stat_inc;
  logic release_valid;
  release_t release_req;
  logic rx_cpl_valid;
  cpl_req_t rx_cpl;
  logic host_rx_cpl_valid;
  cpl_req_t host_rx_cpl;
  logic lookup_valid;
  lookup_cmd_t lookup_cmd;
  logic lookup_resp_valid;
  lookup_resp_t lookup_resp;
  logic barrier_valid;
  barrier_req_t barrier;
  barrier_t barrier_ack;
  logic cpl_valid;
  cpl_req_t cpl;

  bmj_conn #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_isn_key          (32'h1234_5678),
      .i_now_us           ('0),
      .o_init_done        (init_done),
      .i_host_valid       (host_valid),
      .o_host_ready       (host_ready),
      .i_host_event       (host_event),
      .o_ev_valid         (ev_valid),
      .i_ev_ready         (1'b1),
      .o_ev               (ev),
      .i_ins_valid        (ins_valid),
      .i_ins_cmd          (ins_cmd),
      .i_listen_valid     (listen_valid),
      .i_listen_msg       (listen_msg),
      .o_stat_inc         (stat_inc),
      .i_release_valid    (release_valid),
      .i_release          (release_req),
      .i_rx_cpl_valid     (rx_cpl_valid),
      .i_rx_cpl           (rx_cpl),
      .o_rx_cpl_valid     (host_rx_cpl_valid),
      .o_rx_cpl           (host_rx_cpl),
      .i_tx_cpl_busy      (1'b0),
      .i_qp_full          ('0),
      .o_lookup_valid     (lookup_valid),
      .i_lookup_ready     (1'b1),
      .o_lookup_cmd       (lookup_cmd),
      .i_lookup_resp_valid(lookup_resp_valid),
      .i_lookup_resp      (lookup_resp),
      .o_barrier_valid    (barrier_valid),
      .o_barrier          (barrier),
      .i_barrier_ack      (barrier_ack),
      .i_barrier_owed     (1'b0),
      .i_sends_owed       (1'b0),
      .o_close_valid      (),
      .o_close            (),
      .i_id_free_valid    (1'b0),
      .i_id_free          ('0),
      .o_cpl_valid        (cpl_valid),
      .i_cpl_ready        (1'b1),
      .o_cpl              (cpl),
      .o_free_count       ()
  );

  typedef struct {
    longint at;
    lookup_cmd_t cmd;
  } timed_cmd_t;

  longint cycle = 0;
  int errors = 0;
  string step = "";

  // What the stand-ins saw
  host_event_t events[$];
  longint event_at[$];
  cpl_req_t cpls[$];
  int stat_seen[N_STATS];
  longint delete_done_at[int];
  conn_id_t table_conn[tuple_t];
  inc_t conn_inc[int];
  tuple_t conn_tuple[int];
  timed_cmd_t ins_q[$];
  timed_cmd_t resp_q[$];
  longint barrier_at;
  logic [LISTEN_GEN_W-1:0] passive_gen[int];

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: [%s] %s (cycle %0d)", step, msg, cycle);
    $fatal(1, "mismatch");
  endfunction

  function automatic tuple_t tuple_of(input int n);
    tuple_t t;
    t = '0;
    t.local_ip = 128'h0A00_0001;
    t.remote_ip = 128'h0A01_0000 + 128'(n);
    t.local_port = LISTEN_PORT;
    t.remote_port = 16'd30000 + 16'(n);
    return t;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // Pipeline: every allocating event issues its insert from W
  always @(posedge clk) begin
    ins_valid <= 1'b0;
    if (rst_n && ev_valid) begin
      events.push_back(ev);
      event_at.push_back(cycle);
      if (ev.alloc) begin
        timed_cmd_t t;
        t.at = cycle + PIPE_CYCLES;
        t.cmd = '0;
        t.cmd.op = LK_INSERT;
        t.cmd.tuple = ev.offload.tuple;
        t.cmd.conn = ev.conn;
        t.cmd.inc = conn_inc.exists(int'(ev.conn)) ? conn_inc[int'(ev.conn)] + 1'b1 : inc_t'(1);
        conn_inc[int'(ev.conn)] = t.cmd.inc;
        conn_tuple[int'(ev.conn)] = ev.offload.tuple;
        if (ev.passive) passive_gen[int'(ev.conn)] = ev.listen_gen;
        ins_q.push_back(t);
      end
    end
    if (rst_n && ins_q.size() != 0 && ins_q[0].at <= cycle) begin
      timed_cmd_t t;
      t = ins_q.pop_front();
      ins_valid <= 1'b1;
      ins_cmd <= t.cmd;
    end
  end

  // Lookup: one table, answers three cycles after each command
  always @(posedge clk) begin
    lookup_resp_valid <= 1'b0;
    if (rst_n && lookup_valid) begin
      timed_cmd_t t;
      t.at  = cycle + 3;
      t.cmd = lookup_cmd;
      resp_q.push_back(t);
    end
    if (rst_n && resp_q.size() != 0 && resp_q[0].at <= cycle) begin
      timed_cmd_t t;
      lookup_resp_t r;
      t = resp_q.pop_front();
      r = '0;
      r.op = t.cmd.op;
      r.conn = t.cmd.conn;
      r.inc = t.cmd.inc;
      r.ok = 1'b1;
      unique case (t.cmd.op)
        LK_INSERT: begin
          if (table_conn.exists(t.cmd.tuple)) begin
            fail($sformatf("insert for %0d of a tuple still held by %0d", t.cmd.conn,
                           table_conn[t.cmd.tuple]));
          end
          table_conn[t.cmd.tuple] = t.cmd.conn;
        end
        LK_DELETE: begin
          if (!table_conn.exists(t.cmd.tuple) || table_conn[t.cmd.tuple] != t.cmd.conn) begin
            fail($sformatf("delete for %0d of a tuple it does not hold", t.cmd.conn));
          end
          table_conn.delete(t.cmd.tuple);
          delete_done_at[int'(t.cmd.conn)] = cycle;
        end
        default: begin
          r.listen_status = LS_OK;
          r.listen_idx = LISTEN_W'(LISTEN_INDEX);
        end
      endcase
      lookup_resp_valid <= 1'b1;
      lookup_resp <= r;
    end
  end

  // Barrier units acknowledge a fixed time after the request
  always @(posedge clk) begin
    barrier_ack <= '0;
    if (rst_n && barrier_valid) barrier_at = cycle;
    if (rst_n && barrier_at >= 0 && cycle == barrier_at + ACK_CYCLES) begin
      barrier_ack <= '1;
      barrier_at = -1;
    end
  end

  // Completions and counters
  always @(posedge clk) begin
    if (rst_n && cpl_valid) cpls.push_back(cpl);
    if (rst_n) begin
      for (int i = 0; i < N_STATS; i++) stat_seen[i] += int'(stat_inc[i]);
    end
  end

  // Drivers
  task automatic host_command(input host_event_t h);
    @(negedge clk);
    host_valid = 1'b1;
    host_event = h;
    do @(posedge clk); while (!host_ready);
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  task automatic listen(input opcode_e op, input int backlog);
    host_event_t h;
    int n;
    h = '0;
    h.op = op;
    h.qp = qp_id_t'(5);
    h.cookie = 64'(op);
    h.len = 32'(backlog);
    h.offload.tuple.local_port = LISTEN_PORT;
    h.offload.ts_ok = 1'b1;
    h.offload.mss = 16'd1460;
    n = cpls.size();
    host_command(h);
    repeat (40) @(posedge clk);
    if (cpls.size() != n + 1 || cpls[n].status != ST_OK) fail($sformatf("%s not completed", op.name()));
  endtask

  task automatic offload(input int n, output int conn);
    host_event_t h;
    h = '0;
    h.op = OP_OFFLOAD;
    h.alloc = 1'b1;
    h.qp = qp_id_t'(2);
    h.cookie = 64'h100 + 64'(n);
    h.offload.tuple = tuple_of(n);
    h.offload.mss = 16'd1460;
    host_command(h);
    repeat (20) @(posedge clk);
    conn = int'(events[$].conn);
    if (!events[$].alloc || events[$].offload.tuple != tuple_of(n)) fail("offload event");
  endtask

  task automatic send_listen(input listen_msg_t m);
    @(negedge clk);
    listen_valid = 1'b1;
    listen_msg = m;
    @(negedge clk);
    listen_valid = 1'b0;
  endtask

  function automatic listen_msg_t syn_msg(input int n, input bit hit, input bit reopen,
                                          input bit new_ts, input bit new_seq,
                                          input int old_conn);
    listen_msg_t m;
    m = '0;
    m.syn = 1'b1;
    m.hit = hit;
    m.reopen = reopen;
    m.new_ts = new_ts;
    m.new_seq = new_seq;
    m.conn = conn_id_t'(old_conn);
    m.inc = conn_inc.exists(old_conn) ? conn_inc[old_conn] : '0;
    m.listen_idx = LISTEN_W'(LISTEN_INDEX);
    m.tuple = tuple_of(n);
    m.seq = 32'h5000_0000 + 32'(n);
    m.wnd = 16'd65535;
    m.ts_present = 1'b1;
    m.tsval = 32'd77;
    return m;
  endfunction

  // The receive compute's W for the end of a connection: release, STATE entry
  // and, for a reopen event, the report back
  task automatic release_conn(input int conn, input bit reopen_done);
    listen_msg_t m;
    @(negedge clk);
    release_valid = 1'b1;
    release_req.conn = conn_id_t'(conn);
    release_req.inc = conn_inc[conn];
    release_req.tuple = conn_tuple[conn];
    release_req.qp = qp_id_t'(2);
    rx_cpl_valid = 1'b1;
    rx_cpl = '0;
    rx_cpl.kind = CQ_STATE;
    rx_cpl.status = ST_OK;
    rx_cpl.qp = qp_id_t'(2);
    rx_cpl.conn = conn_id_t'(conn);
    rx_cpl.inc = conn_inc[conn];
    rx_cpl.value0 = 32'd2;
    m = '0;
    m.reopen_done = 1'b1;
    m.reopen_ended = 1'b1;
    m.conn = conn_id_t'(conn);
    m.inc = conn_inc[conn];
    listen_valid = reopen_done;
    listen_msg = m;
    @(negedge clk);
    release_valid = 1'b0;
    rx_cpl_valid = 1'b0;
    listen_valid = 1'b0;
  endtask

  function automatic int find_event(input int from, input bit passive, input tuple_t t);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].alloc && events[i].passive == passive && events[i].offload.tuple == t) return i;
    end
    return -1;
  endfunction

  function automatic int count_passive(input int from);
    int n = 0;
    for (int i = from; i < events.size(); i++) n += int'(events[i].alloc && events[i].passive);
    return n;
  endfunction

  initial begin
    int old_conn;
    int other[4];
    int first;
    int i_reopen;
    int i_passive;
    int n_events;
    int s15;
    int s24;
    int new_conn;
    logic [LISTEN_GEN_W-1:0] old_gen;
    barrier_at = -1;
    rst_n = 1'b0;
    host_valid = 1'b0;
    host_event = '0;
    listen_valid = 1'b0;
    listen_msg = '0;
    release_valid = 1'b0;
    release_req = '0;
    rx_cpl_valid = 1'b0;
    rx_cpl = '0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    step = "setup";
    listen(OP_LISTEN, 2);
    offload(1, old_conn);
    for (int k = 0; k < 4; k++) offload(2 + k, other[k]);

    // Four releases ahead of the reopen, each holding the barrier for a while
    step = "reopen behind releases";
    for (int k = 0; k < 4; k++) release_conn(other[k], 1'b0);
    n_events = events.size();
    send_listen(syn_msg(1, 1'b1, 1'b1, 1'b1, 1'b0, old_conn));
    repeat (20) @(posedge clk);
    if (stat_seen[STAT_TIME_WAIT_REUSE] != 0) fail("counted before the connection ended");
    i_reopen = -1;
    for (int i = n_events; i < events.size(); i++) begin
      if (events[i].op == OP_ABORT && events[i].reopen) i_reopen = i;
    end
    if (i_reopen < 0) fail("no reopen event");
    if (int'(events[i_reopen].conn) != old_conn || events[i_reopen].inc != conn_inc[old_conn] ||
        !events[i_reopen].silent) begin
      fail("reopen event for the wrong connection");
    end
    if (find_event(n_events, 1'b1, tuple_of(1)) >= 0) fail("passive open ahead of the old release");

    // A repeat of the SYN meanwhile, to the old connection
    send_listen(syn_msg(1, 1'b1, 1'b1, 1'b1, 1'b1, old_conn));
    release_conn(old_conn, 1'b1);
    repeat (800) @(posedge clk);
    if (stat_seen[STAT_TIME_WAIT_REUSE] != 1) fail("counter 23 not counted once");
    i_passive = find_event(n_events, 1'b1, tuple_of(1));
    if (i_passive < 0) fail("no passive open after the old release");
    if (!delete_done_at.exists(old_conn) || event_at[i_passive] <= delete_done_at[old_conn]) begin
      fail("passive open before the old tuple was deleted");
    end
    for (int k = 0; k < 4; k++) begin
      if (!delete_done_at.exists(other[k]) || event_at[i_passive] <= delete_done_at[other[k]]) begin
        fail("passive open before an earlier release was done");
      end
    end
    new_conn = int'(events[i_passive].conn);
    if (new_conn == old_conn) fail("new connection on the old ID");
    if (count_passive(n_events) != 1) fail("repeat allocated a second context");
    begin
      bit synack = 1'b0;
      for (int i = i_passive; i < events.size(); i++) begin
        if (events[i].op == OP_CONNECT && !events[i].alloc && int'(events[i].conn) == new_conn) begin
          synack = 1'b1;
          if (!events[i].syn_again) fail("SYN-ACK request without the mark of the repeat");
        end
      end
      if (!synack) fail("no SYN-ACK request");
    end
    foreach (cpls[i]) begin
      if (cpls[i].kind == CQ_STATE && int'(cpls[i].conn) == old_conn && cpls[i].status != ST_OK) begin
        fail("old connection's STATE entry");
      end
    end

    // A SYN that is new only by sequence number, to a listener with timestamps
    step = "not new";
    n_events = events.size();
    s15 = stat_seen[STAT_RX_DROP_BACKLOG];
    send_listen(syn_msg(6, 1'b1, 1'b1, 1'b0, 1'b1, new_conn));
    repeat (60) @(posedge clk);
    if (events.size() != n_events) fail("a SYN that is not new reached the pipeline");
    if (stat_seen[STAT_RX_DROP_BACKLOG] != s15 || stat_seen[STAT_RX_DROP_NO_CONTEXT] != 0) begin
      fail("a SYN that is not new was counted");
    end

    // Backlog 2: one more passive open fills it, and a new SYN from TIME_WAIT is refused
    step = "backlog";
    send_listen(syn_msg(7, 1'b0, 1'b0, 1'b1, 1'b1, 0));
    repeat (200) @(posedge clk);
    if (count_passive(n_events) != 1) fail("second passive open not taken");
    n_events = events.size();
    send_listen(syn_msg(8, 1'b1, 1'b1, 1'b1, 1'b1, new_conn));
    repeat (60) @(posedge clk);
    if (events.size() != n_events) fail("refused SYN reached the pipeline");
    if (stat_seen[STAT_RX_DROP_BACKLOG] != s15 + 1) fail("refused SYN not counted in 15");

    // A listener at the same index again: the old connections leave no count of it
    step = "listener generation";
    old_gen = passive_gen[new_conn];
    listen(OP_UNLISTEN, 0);
    listen(OP_LISTEN, 2);
    n_events = events.size();
    send_listen(syn_msg(9, 1'b0, 1'b0, 1'b1, 1'b1, 0));
    repeat (200) @(posedge clk);
    if (count_passive(n_events) != 1) fail("passive open on the new listener");
    if (passive_gen[int'(events[$].conn)] == old_gen) fail("new listener with the old generation");
    for (int k = 0; k < 2; k++) begin
      listen_msg_t m;
      m = '0;
      m.listen_idx = LISTEN_W'(LISTEN_INDEX);
      m.listen_gen = old_gen;
      send_listen(m);
    end
    s15 = stat_seen[STAT_RX_DROP_BACKLOG];
    n_events = events.size();
    send_listen(syn_msg(10, 1'b0, 1'b0, 1'b1, 1'b1, 0));
    repeat (20) @(posedge clk);
    send_listen(syn_msg(11, 1'b0, 1'b0, 1'b1, 1'b1, 0));
    repeat (200) @(posedge clk);
    if (count_passive(n_events) != 1 || stat_seen[STAT_RX_DROP_BACKLOG] != s15 + 1) begin
      fail("backlog of the new listener changed by old connections");
    end

    // Nine SYNs on every other cycle, a little faster than minimum frames at
    // 100 Gb/s, find eight pending entries
    step = "no context";
    listen(OP_UNLISTEN, 0);
    listen(OP_LISTEN, 20);
    n_events = events.size();
    s15 = stat_seen[STAT_RX_DROP_BACKLOG];
    s24 = stat_seen[STAT_RX_DROP_NO_CONTEXT];
    for (int k = 0; k < 9; k++) begin
      send_listen(syn_msg(20 + k, 1'b0, 1'b0, 1'b1, 1'b1, 0));
      @(negedge clk);
    end
    repeat (400) @(posedge clk);
    if (count_passive(n_events) != 8) begin
      fail($sformatf("%0d passive opens, counters 15 and 24 moved by %0d and %0d",
                     count_passive(n_events), stat_seen[STAT_RX_DROP_BACKLOG] - s15,
                     stat_seen[STAT_RX_DROP_NO_CONTEXT] - s24));
    end
    if (stat_seen[STAT_RX_DROP_NO_CONTEXT] != s24 + 1) fail("SYN without a context not counted in 24");
    if (stat_seen[STAT_TIME_WAIT_REUSE] != 1) fail("counter 23 moved");

    $display("%0d events, %0d completions, counters 15/23/24: %0d %0d %0d", events.size(),
             cpls.size(), stat_seen[STAT_RX_DROP_BACKLOG], stat_seen[STAT_TIME_WAIT_REUSE],
             stat_seen[STAT_RX_DROP_NO_CONTEXT]);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

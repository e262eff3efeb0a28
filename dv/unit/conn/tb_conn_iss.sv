// Directed and random testbench for the ISS of passive opens in bmj_conn
//
// We stand in for the pipeline, the lookup and the barrier units, send SYNs
// that open a fresh tuple, reuse a closed one or reopen TIME_WAIT, and check
// the ISS of each allocating event against our own CRC-32C of the tuple and
// the reuse rule of the interface specification.
module tb_conn_iss;
  import bmj_pkg::*;

  localparam int N_CONN = 16;
  localparam int N_RANDOM = 240;
  localparam int PIPE_CYCLES = 7;
  localparam int ACK_CYCLES = 30;
  localparam int LISTEN_INDEX = 3;
  localparam logic [15:0] LISTEN_PORT = 16'd4420;
  localparam logic [31:0] ISN_KEY = 32'hC3A5_0F96;
  localparam longint MARGIN = 64'd65536;
  localparam longint HALF = 64'h8000_0000;
  localparam longint WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic [TICK_W-1:0] now_us;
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
  logic release_valid;
  release_t release_req;
  logic rx_cpl_valid;
  cpl_req_t rx_cpl;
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
      .i_isn_key          (ISN_KEY),
      .i_now_us           (now_us),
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
      .o_stat_inc         (),
      .i_release_valid    (release_valid),
      .i_release          (release_req),
      .i_rx_cpl_valid     (rx_cpl_valid),
      .i_rx_cpl           (rx_cpl),
      .o_rx_cpl_valid     (),
      .o_rx_cpl           (),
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
  int checked = 0;
  int kept = 0;
  int raised = 0;
  string step = "";

  host_event_t events[$];
  inc_t conn_inc[int];
  tuple_t conn_tuple[int];
  timed_cmd_t ins_q[$];
  timed_cmd_t resp_q[$];
  longint barrier_at;

  function automatic void fail(input string msg);
    errors++;
    $display("TEST FAILED: [%s] %s (cycle %0d)", step, msg, cycle);
    $fatal(1, "mismatch");
  endfunction

  function automatic tuple_t tuple_of(input int n);
    tuple_t t;
    t = '0;
    t.local_ip = 128'h0A00_0001;
    t.remote_ip = 128'h0A02_0000 + 128'(n * 7);
    t.local_port = LISTEN_PORT;
    t.remote_port = 16'd40000 + 16'(n);
    return t;
  endfunction

  // CRC-32C (polynomial 0x1EDC6F41, not reflected) of the packed tuple, most
  // significant bit first, from a seed, with its halves folded
  function automatic logic [15:0] crc_fold(input tuple_t t, input logic [31:0] seed);
    logic [$bits(tuple_t)-1:0] bits;
    logic [31:0] crc;
    bits = t;
    crc  = seed;
    for (int i = $bits(tuple_t) - 1; i >= 0; i--) begin
      logic top;
      top = crc[31] ^ bits[i];
      crc = {crc[30:0], 1'b0};
      if (top) crc = crc ^ 32'h1EDC_6F41;
    end
    return crc[15:0] ^ crc[31:16];
  endfunction

  function automatic longint hash_of(input tuple_t t);
    return longint'({crc_fold(t, 32'h6ED9_EBA1), crc_fold(t, 32'h5A82_7999)} ^ ISN_KEY);
  endfunction

  function automatic longint mod32(input longint v);
    return v & 64'hFFFF_FFFF;
  endfunction

  // The rule: 4 T + H, unless the SYN reuses its tuple and 4 T + H is less
  // than the margin above the old SND.NXT, serially, when it is that SND.NXT
  // plus the margin
  function automatic longint expected_iss(input tuple_t t, input longint now, input bit reuse,
                                          input longint old_snd_nxt);
    longint hashed;
    longint gap;
    hashed = mod32(4 * now + hash_of(t));
    gap = mod32(hashed - old_snd_nxt);
    if (!reuse || (gap >= MARGIN && gap < HALF)) return hashed;
    return mod32(old_snd_nxt + MARGIN);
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

  // Lookup: answers every command three cycles later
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
      r.listen_status = LS_OK;
      r.listen_idx = LISTEN_W'(LISTEN_INDEX);
      lookup_resp_valid <= 1'b1;
      lookup_resp <= r;
    end
  end

  always @(posedge clk) begin
    barrier_ack <= '0;
    if (rst_n && barrier_valid) barrier_at = cycle;
    if (rst_n && barrier_at >= 0 && cycle == barrier_at + ACK_CYCLES) begin
      barrier_ack <= '1;
      barrier_at = -1;
    end
  end

  task automatic host_command(input host_event_t h);
    @(negedge clk);
    host_valid = 1'b1;
    host_event = h;
    do @(posedge clk); while (!host_ready);
    @(negedge clk);
    host_valid = 1'b0;
  endtask

  task automatic send_listen(input listen_msg_t m);
    @(negedge clk);
    listen_valid = 1'b1;
    listen_msg = m;
    @(negedge clk);
    listen_valid = 1'b0;
  endtask

  function automatic int find_alloc(input int from, input tuple_t t);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].alloc && events[i].passive && events[i].offload.tuple == t) return i;
    end
    return -1;
  endfunction

  function automatic int find_offload(input int from, input tuple_t t);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].alloc && !events[i].passive && events[i].offload.tuple == t) return i;
    end
    return -1;
  endfunction

  function automatic int find_start(input int from, input int conn);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].op == OP_CONNECT && !events[i].alloc && int'(events[i].conn) == conn) return i;
    end
    return -1;
  endfunction

  function automatic int find_reopen(input int from, input int conn);
    for (int i = from; i < events.size(); i++) begin
      if (events[i].op == OP_ABORT && events[i].reopen && int'(events[i].conn) == conn) return i;
    end
    return -1;
  endfunction

  // The receive compute's W for the end of a connection, with the report
  // back of a reopen event when asked
  task automatic release_conn(input int conn, input bit reopen_done);
    @(negedge clk);
    release_valid = 1'b1;
    release_req.conn = conn_id_t'(conn);
    release_req.inc = conn_inc[conn];
    release_req.tuple = conn_tuple[conn];
    release_req.qp = qp_id_t'(2);
    listen_valid = reopen_done;
    listen_msg = '0;
    listen_msg.reopen_done = 1'b1;
    listen_msg.reopen_ended = 1'b1;
    listen_msg.conn = conn_id_t'(conn);
    listen_msg.inc = conn_inc[conn];
    @(negedge clk);
    release_valid = 1'b0;
    listen_valid  = 1'b0;
  endtask

  task automatic wait_for(input string what, ref int index, input int kind, input int from,
                          input tuple_t t, input int conn);
    repeat (2000) begin
      @(posedge clk);
      unique case (kind)
        0: index = find_alloc(from, t);
        1: index = find_start(from, conn);
        2: index = find_offload(from, t);
        default: index = find_reopen(from, conn);
      endcase
      if (index >= 0) return;
    end
    fail($sformatf("no %s", what));
  endtask

  // One SYN at time now. reuse sends it as finding its tuple's old connection
  // (closed, or in TIME_WAIT with reopen) with SND.NXT old_snd_nxt. The new
  // connection leaves SYN_RCVD and is released once its SYN-ACK is asked for.
  task automatic open_one(input int n, input longint now, input bit reuse, input bit reopen,
                          input longint old_snd_nxt);
    listen_msg_t m;
    int from;
    int i_alloc;
    int i_start;
    int i_reopen;
    int old_conn;
    int conn;
    longint want;
    tuple_t t;
    t = tuple_of(n);
    from = events.size();
    old_conn = 0;
    if (reopen) begin
      host_event_t h;
      h = '0;
      h.op = OP_OFFLOAD;
      h.alloc = 1'b1;
      h.qp = qp_id_t'(2);
      h.offload.tuple = t;
      h.offload.mss = 16'd1460;
      host_command(h);
      wait_for("offload event", i_alloc, 2, from, t, 0);
      old_conn = int'(events[i_alloc].conn);
    end
    @(negedge clk);
    now_us = TICK_W'(now);
    m = '0;
    m.syn = 1'b1;
    m.hit = reuse;
    m.reopen = reopen;
    m.new_ts = 1'b1;
    m.new_seq = 1'b1;
    m.listen_idx = LISTEN_W'(LISTEN_INDEX);
    m.tuple = t;
    m.seq = 32'h1234_0000 + 32'(n);
    m.wnd = 16'd65535;
    m.snd_nxt = seq_t'(old_snd_nxt);
    if (reopen) begin
      m.conn = conn_id_t'(old_conn);
      m.inc  = conn_inc[old_conn];
    end
    send_listen(m);
    repeat (4) @(negedge clk);
    now_us = TICK_W'(now + 977);

    if (reopen) begin
      wait_for("reopen event", i_reopen, 3, from, t, old_conn);
      repeat (10) @(posedge clk);
      release_conn(old_conn, 1'b1);
    end
    wait_for("passive open", i_alloc, 0, from, t, 0);
    conn = int'(events[i_alloc].conn);
    want = expected_iss(t, now, reuse, old_snd_nxt);
    checked++;
    if (reuse && want == mod32(old_snd_nxt + MARGIN)) raised++;
    else kept++;
    if (longint'(events[i_alloc].offload.snd_nxt) != want) begin
      fail($sformatf("SYN %0d at T %0d, reuse %0d, old SND.NXT %08h: ISS %08h, expected %08h", n,
                     now, reuse, old_snd_nxt, events[i_alloc].offload.snd_nxt, want));
    end

    wait_for("SYN-ACK request", i_start, 1, i_alloc, t, conn);
    m = '0;
    m.listen_idx = LISTEN_W'(LISTEN_INDEX);
    m.listen_gen = events[i_alloc].listen_gen;
    send_listen(m);
    release_conn(conn, 1'b0);
    repeat (80) @(posedge clk);
  endtask

  // A SYN reusing its tuple with 4 T + H at gap above the old SND.NXT
  task automatic open_at_gap(input int n, input longint now, input bit reopen, input longint gap);
    longint hashed;
    hashed = mod32(4 * now + hash_of(tuple_of(n)));
    open_one(n, now, 1'b1, reopen, mod32(hashed - gap));
  endtask

  initial begin
    int n;
    barrier_at = -1;
    rst_n = 1'b0;
    now_us = '0;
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

    step = "listen";
    begin
      host_event_t h;
      h = '0;
      h.op = OP_LISTEN;
      h.qp = qp_id_t'(5);
      h.len = 32'd4;
      h.offload.tuple.local_port = LISTEN_PORT;
      h.offload.mss = 16'd1460;
      host_command(h);
      repeat (40) @(posedge clk);
    end

    // Fresh tuples keep 4 T + H whatever the message's SND.NXT, T past 2^30 included
    step = "fresh tuple";
    n = 0;
    open_one(n++, 64'd1000, 1'b0, 1'b0, 64'd0);
    open_one(n++, 64'd5_000_000, 1'b0, 1'b0, mod32(4 * 64'd5_000_000 + hash_of(tuple_of(1))));
    open_one(n++, 64'h4000_0123, 1'b0, 1'b0, 64'h0);
    open_one(n++, 64'hFFFF_FFF0, 1'b0, 1'b0, 64'h0);

    // Both sides of the margin and of half the sequence space
    step = "closed tuple";
    open_at_gap(n++, 64'd2000, 1'b0, MARGIN);
    open_at_gap(n++, 64'd2000, 1'b0, MARGIN - 1);
    open_at_gap(n++, 64'd2000, 1'b0, MARGIN + 1);
    open_at_gap(n++, 64'd2000, 1'b0, 64'd1);
    open_at_gap(n++, 64'd2000, 1'b0, 64'd0);
    open_at_gap(n++, 64'd2000, 1'b0, HALF - 1);
    open_at_gap(n++, 64'd2000, 1'b0, HALF);
    open_at_gap(n++, 64'd2000, 1'b0, HALF + 1);
    open_at_gap(n++, 64'd2000, 1'b0, 64'hFFFF_FFFF);
    open_one(n++, 64'd3000, 1'b1, 1'b0, 64'hFFFF_FFF0);
    open_one(n++, 64'd3000, 1'b1, 1'b0, 64'h7FFF_FFF8);

    // The old connection sent more than 4 bytes per microsecond since its ISS
    step = "TIME_WAIT";
    open_at_gap(n++, 64'd9000, 1'b1, 64'hFFFF_0000);
    open_at_gap(n++, 64'd9000, 1'b1, MARGIN - 1);
    open_at_gap(n++, 64'd9000, 1'b1, MARGIN);
    open_at_gap(n++, 64'd9000, 1'b1, HALF);

    step = "random";
    for (int k = 0; k < N_RANDOM; k++) begin
      longint now;
      longint gap;
      int pick;
      now  = longint'($urandom());
      pick = $urandom_range(0, 5);
      unique case (pick)
        0: gap = longint'($urandom());
        1: gap = MARGIN + longint'($urandom_range(0, 8)) - 4;
        2: gap = HALF + longint'($urandom_range(0, 8)) - 4;
        3: gap = mod32(64'h1_0000_0000 - longint'($urandom_range(0, 70000)));
        4: gap = longint'($urandom_range(0, 70000));
        default: gap = longint'($urandom_range(65536, 32'h7FFF_FFFF));
      endcase
      if (pick == 5 && k % 2 == 0) begin
        open_one(n++, now, 1'b0, 1'b0, longint'($urandom()));
      end else begin
        open_at_gap(n++, now, k % 7 == 0, mod32(gap));
      end
    end

    $display("%0d ISS checked, %0d at 4 T + H, %0d above the old SND.NXT", checked, kept, raised);
    if (kept < 40 || raised < 40) fail("random cases missed one side of the rule");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule

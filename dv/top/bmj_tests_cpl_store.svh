// Completion rings the host does not read hold back neither the receive path nor other queue pairs

// One answer owed to a ring that is not read, with what the specification gives for its entry
class bmj_owed;
  bmj_cmd k;
  int kind;
  int status;
  int opcode = -1;
  longint handle = -1;
  int unsigned value0;
  string what;
endclass

// Steps shared by the tests below
class bmj_cpl_store_test extends bmj_close_test;
  localparam int STREAM_BYTES = 40000;
  localparam longint RECV_LIMIT = 40000;
  localparam longint OFFLOAD_LIMIT = 20000;
  localparam int STAT_SYN_DROP_NO_CONTEXT = 24;
  bmj_conn data;
  bmj_conn list[$];
  int free_qp;
  longint offload_baseline, offload_bound;
  longint recv_baseline, recv_bound;
  longint offload_held = -1, recv_held = -1;
  bmj_conn probe;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function bmj_conn quiet_conn(int qp);
    bmj_conn c = env.new_conn(qp, 0, 1, 1);
    c.auto_run = 0;
    traffic(c, 0, 0);
    list.push_back(c);
    return c;
  endfunction

  // Held rings, for fault messages
  virtual function string held_text();
    return "";
  endfunction

  // The specification gives no latency for these operations, only that a full ring stalls nothing else, so the
  // bound comes from the same operation with every ring read. Four times that plus 2,000 cycles covers memory
  // latency draws of 20 to 200 cycles on each access and turns taken with other queue pairs' entries.
  function longint bound_from(longint baseline, longint limit);
    longint b = 4 * baseline + 2000;
    return b < limit ? b : limit;
  endfunction

  // OFFLOAD timed from its submission to its CMD entry, a fault after bound cycles and a wait of up to patience
  task offload_timed(bmj_conn c, longint bound, longint patience, string what, output longint took);
    longint start = cycle;
    took = -1;
    env.host.offload(c);
    while (!c.have_handle && cycle - start <= patience) begin
      env.wait_cycles(1);
      if (cycle - start == bound + 1)
        fault($sformatf("%s: OFFLOAD on QP %0d submitted at cycle %0d has no CMD entry by cycle %0d (bound %0d cycles), %s",
                        what, c.qp, start, cycle, bound, held_text()));
    end
    if (c.have_handle) took = cycle - start;
  endtask

  // 40,000 more bytes from the peer into buffers posted before, timed to the RECV entry of the last byte
  task receive_timed(longint bound, longint patience, string what, output longint took);
    longint start = cycle;
    longint target = data.p_target + STREAM_BYTES;
    took = -1;
    data.p_target = target;
    while (data.rx_edge < target && cycle - start <= patience) begin
      env.wait_cycles(1);
      if (cycle - start == bound + 1)
        fault($sformatf({"%s: %0d of the %0d bytes the peer sent from cycle %0d on QP 0 are reported by RECV entries ",
                         "by cycle %0d (bound %0d cycles) and %0d delivered to the block, %s"}, what,
                        data.rx_edge - (target - STREAM_BYTES), STREAM_BYTES, start, cycle, bound,
                        data.d_data.front - (target - STREAM_BYTES), held_text()));
    end
    if (data.rx_edge >= target) took = cycle - start;
  endtask

  // Baselines with every ring read
  task baselines();
    bmj_conn base;
    longint start;
    data = env.new_conn(0, 0, 1, 1);
    data.post_min = STREAM_BYTES / 2;
    data.post_max = STREAM_BYTES / 2;
    traffic(data, 0, 0);
    list.push_back(data);
    install(data);
    data.rx_target = 2 * STREAM_BYTES;
    env.host.poke(data);
    start = cycle;
    while (data.posted_confirmed_end < data.rx_target) begin
      env.wait_cycles(16);
      if (cycle - start > 20000)
        tb_fail($sformatf("QP 0 buffers for %0d bytes not posted in 20,000 cycles", data.rx_target));
    end

    base = quiet_conn(free_qp);
    offload_timed(base, OFFLOAD_LIMIT, OFFLOAD_LIMIT, "baseline", offload_baseline);
    if (!base.have_handle)
      tb_fail($sformatf("baseline OFFLOAD on QP %0d not completed in %0d cycles", free_qp, OFFLOAD_LIMIT));
    offload_bound = bound_from(offload_baseline, OFFLOAD_LIMIT);
    tb_note($sformatf("baseline OFFLOAD on QP %0d completed in %0d cycles, bound %0d cycles", free_qp, offload_baseline,
                      offload_bound));

    receive_timed(RECV_LIMIT, RECV_LIMIT, "baseline", recv_baseline);
    if (recv_baseline < 0)
      tb_fail($sformatf("baseline: %0d bytes on QP 0 not received in %0d cycles", STREAM_BYTES, RECV_LIMIT));
    recv_bound = bound_from(recv_baseline, RECV_LIMIT);
    tb_note($sformatf("baseline: %0d bytes on QP 0 received in %0d cycles, bound %0d cycles", STREAM_BYTES, recv_baseline,
                      recv_bound));
    idle_wait();
  endtask

  // Data and OFFLOAD beside the unread rings
  task beside_held();
    receive_timed(recv_bound, RECV_LIMIT, "beside the unread rings", recv_held);
    if (recv_held >= 0)
      tb_note($sformatf("%0d bytes on QP 0 beside the unread rings received in %0d cycles (baseline %0d)", STREAM_BYTES,
                        recv_held, recv_baseline));
    else
      tb_note($sformatf("%0d bytes on QP 0 beside the unread rings not received in %0d cycles", STREAM_BYTES, RECV_LIMIT));

    probe = quiet_conn(free_qp);
    offload_timed(probe, offload_bound, OFFLOAD_LIMIT, "beside the unread rings", offload_held);
    if (offload_held >= 0)
      tb_note($sformatf("OFFLOAD on QP %0d beside the unread rings completed in %0d cycles (baseline %0d)", free_qp,
                        offload_held, offload_baseline));
    else
      tb_note($sformatf("OFFLOAD on QP %0d beside the unread rings not completed in %0d cycles", free_qp, OFFLOAD_LIMIT));
  endtask

  // Held-up work completing late
  function bit late_work_done(longint start);
    if (recv_held < 0 && data.rx_edge >= data.p_target) begin
      recv_held = cycle - start;
      tb_note($sformatf("late data on QP 0 received about %0d cycles after the rings are read again", recv_held));
    end
    if (offload_held < 0 && probe.have_handle) begin
      offload_held = cycle - start;
      tb_note($sformatf("late OFFLOAD on QP %0d completed about %0d cycles after the rings are read again", free_qp,
                        offload_held));
    end
    return recv_held >= 0 && offload_held >= 0;
  endfunction

  // Every answer once, on its own ring, as the specification gives it
  function void check_owed(bmj_owed owed[$], int qps[$]);
    int per_qp[int];
    foreach (owed[i]) begin
      bmj_owed w = owed[i];
      bytes_t e = w.k.done_entry;
      string problem = "";
      if (!per_qp.exists(w.k.qp)) per_qp[w.k.qp] = 0;
      per_qp[w.k.qp]++;
      if (!w.k.done) problem = "never answered";
      else if (w.k.done_qp != w.k.qp) problem = $sformatf("answered on QP %0d", w.k.done_qp);
      else if (e[0] != w.kind || e[1] != w.status)
        problem = $sformatf("answered with kind %0d and status 0x%02x", e[0], e[1]);
      else if (w.opcode >= 0 && e[2] != w.opcode)
        problem = $sformatf("answered with opcode 0x%02x", e[2]);
      else if (w.handle >= 0 && env.host.le32(e, 4) != w.handle)
        problem = $sformatf("answered with handle 0x%0h", env.host.le32(e, 4));
      else if (env.host.le32(e, 16) != w.value0 || env.host.le32(e, 20) != 0)
        problem = $sformatf("answered with values %0d and %0d", env.host.le32(e, 16), env.host.le32(e, 20));
      if (problem != "")
        fault($sformatf("QP %0d %s (cookie 0x%0h) %s, expected kind %0d, status 0x%02x, value 0 %0d%s%s", w.k.qp, w.what,
                        w.k.cookie, problem, w.kind, w.status, w.value0,
                        w.opcode >= 0 ? $sformatf(", opcode 0x%02x", w.opcode) : "",
                        w.handle >= 0 ? $sformatf(", handle 0x%0h", w.handle) : ""));
    end
    foreach (qps[n]) begin
      int qp = qps[n];
      int seen[longint unsigned];
      int others = 0;
      foreach (env.host.qps[qp].entries[i]) begin
        bytes_t e = env.host.qps[qp].entries[i];
        longint unsigned cookie = {env.host.le32(e, 12), env.host.le32(e, 8)};
        bit found = 0;
        foreach (owed[j])
          if (owed[j].k.qp == qp && owed[j].k.cookie == cookie) found = 1;
        if (!found) begin
          others++;
          if (others == 1)
            fault($sformatf("ring %0d entry %0d is none of the answers owed there: %s", qp, i, env.host.entry_hex(e)));
        end else if (seen.exists(cookie)) begin
          fault($sformatf("ring %0d holds the answer with cookie 0x%0h twice", qp, cookie));
        end else begin
          seen[cookie] = 1;
        end
      end
      if (seen.num() != per_qp[qp] || others != 0)
        fault($sformatf("ring %0d holds %0d of its %0d answers and %0d other entries", qp, seen.num(), per_qp[qp], others));
      env.host.qps[qp].keep_entries = 0;
    end
  endfunction
endclass

// A listener on a queue pair whose 4-entry ring the host stops reading, while a peer opens 300 passive
// connections one after another. Every SYN must get its SYN-ACK, queue pair 0 must go on receiving and queue
// pair 2 taking OFFLOADs, and once ring 1 is read again each connection is reported there exactly once.
class test_cpl_store_listener extends bmj_cpl_store_test;
  localparam int HELD_QP = 1;
  localparam int LISTEN_PORT = 7300;
  localparam int BACKLOG = 255;
  localparam int WSCALE = 7;
  localparam int LISTEN_MSS = 1460;
  localparam int OPENS = 300;
  localparam int BASE_MSS = 600;
  localparam longint SYNACK_LIMIT = 10000;
  localparam int NEXT_SYN_GAP = 20;
  bmj_conn passive[$];
  longint synack_bound;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual function string held_text();
    int established = 0;
    foreach (passive[i]) if (op.rec(passive[i]).ack_delivered) established++;
    return $sformatf("with ring %0d holding %0d unread entries and %0d passive connections established behind it",
                     HELD_QP, env.host.qps[HELD_QP].cq_written - env.host.qps[HELD_QP].cq_reaped, established);
  endfunction

  // Passive connection from the one client
  function bmj_open passive_conn(int mss);
    bmj_conn c = env.new_conn(HELD_QP, 0, 1, 1);
    bmj_open o;
    c.peer_mac = '{8'h02, 8'h50, 8'h43, 8'h4C, 8'h00, 8'h01};
    c.peer_ip = '{10, 3, 0, 1, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    set_local_port(c, LISTEN_PORT);
    traffic(c, 0, 0);
    o = op.expect_passive(c, HELD_QP, 1, 1, 0, WSCALE, LISTEN_MSS);
    o.peer_mss = mss;
    o.peer_wscale = WSCALE;
    o.peer_sack = 1;
    o.peer_ts = 1;
    o.peer_ecn = 0;
    return o;
  endfunction

  // SYN, SYN-ACK and the peer's ACK of ISS + 1, with took -1 when no SYN-ACK came in time
  task open_one(bmj_open o, longint patience, output longint sent, output longint took);
    sent = cycle;
    took = -1;
    op.send_syn(o);
    while (!o.have_syn && cycle - sent <= patience) env.wait_cycles(1);
    if (!o.have_syn) return;
    took = o.syn_cycles[0] - sent;
    while (!o.ack_delivered) begin
      env.wait_cycles(1);
      if (cycle - sent > patience + 10000)
        tb_fail($sformatf("%s: the peer's ACK of the SYN-ACK not delivered %0d cycles after the SYN", o.conn.name,
                          cycle - sent));
    end
    if (o.ack_delivered_cycle + NEXT_SYN_GAP > cycle) env.wait_cycles(o.ack_delivered_cycle + NEXT_SYN_GAP - cycle);
  endtask

  // Reported and due passive connections
  function void report_counts(output int reported, output int due);
    reported = 0;
    due = 0;
    foreach (passive[i]) begin
      if (op.rec(passive[i]).established_reports > 0) reported++;
      if (op.rec(passive[i]).ack_delivered) due++;
    end
  endfunction

  // Established report value 1 with every option in use
  function int unsigned expected_options(int mss);
    int unsigned send_mss = mss < LISTEN_MSS ? mss : LISTEN_MSS;
    return {16'(send_mss), 4'(WSCALE), 4'(WSCALE), 3'b000, 1'b0, 1'b1, 1'b1, 2'b00};
  endfunction

  virtual task body();
    bmj_cmd k;
    bmj_open base_open;
    bmj_qp held;
    longint sent, took, start, slowest = 0, drain, synack_baseline;
    int answered = 0, unanswered = -1, reported = 0, due = 0;
    free_qp = 2;
    env.max_cycles = 4000000;
    env.host.n_qp_used = 3;
    env.host.qps[HELD_QP].cq_log = 2;
    op.match_by_value = 1;
    env.bring_up();
    held = env.host.qps[HELD_QP];
    listen_ok(HELD_QP, 0, LISTEN_PORT, BACKLOG, 1, 1, 0, WSCALE, LISTEN_MSS, 1);
    baselines();

    // baseline passive open
    base_open = passive_conn(1400);
    list.push_back(base_open.conn);
    open_one(base_open, SYNACK_LIMIT, sent, synack_baseline);
    if (synack_baseline < 0)
      tb_fail($sformatf("baseline SYN on port %0d has no SYN-ACK in %0d cycles", LISTEN_PORT, SYNACK_LIMIT));
    synack_bound = bound_from(synack_baseline, SYNACK_LIMIT);
    start = cycle;
    while (base_open.established_reports == 0) begin
      env.wait_cycles(16);
      if (cycle - start > 20000) tb_fail("baseline passive connection not reported established in 20,000 cycles");
    end
    tb_note($sformatf("baseline SYN answered in %0d cycles, bound %0d cycles", synack_baseline, synack_bound));
    idle_wait();

    // passive opens beside the unread ring
    keep_entries(HELD_QP);
    held.reap = 0;
    start = cycle;
    for (int n = 0; n < OPENS; n++) begin
      bmj_open o = passive_conn(BASE_MSS + n);
      passive.push_back(o.conn);
      open_one(o, SYNACK_LIMIT, sent, took);
      if (took < 0) begin
        fault($sformatf("SYN %0d of %0d (source port %0d) sent at cycle %0d has no SYN-ACK in %0d cycles, %s", n + 1, OPENS,
                        o.conn.peer_port, sent, SYNACK_LIMIT, held_text()));
        unanswered = n + 1;
        break;
      end
      if (took > synack_bound)
        fault($sformatf("SYN %0d of %0d (source port %0d) answered after %0d cycles, bound %0d cycles, %s", n + 1, OPENS,
                        o.conn.peer_port, took, synack_bound, held_text()));
      if (took > slowest) slowest = took;
      answered++;
    end
    tb_note($sformatf("%0d of %0d SYNs answered in %0d cycles, the slowest SYN-ACK after %0d cycles (baseline %0d)%s",
                      answered, OPENS, cycle - start, slowest, synack_baseline,
                      unanswered >= 0 ? $sformatf(", and no SYN sent after SYN %0d", unanswered) : ""));
    if (held.cq_written - held.cq_reaped != held.cq_size() - 1)
      fault($sformatf("ring %0d holds %0d entries after %0d passive opens, expected it full at %0d", HELD_QP,
                      held.cq_written - held.cq_reaped, answered, held.cq_size() - 1));

    beside_held();

    // ring 1 read again
    held.reap = 1;
    start = cycle;
    drain = 40000 + 100 * OPENS;
    for (int pass = 0; pass < 2; pass++) begin
      do begin
        env.wait_cycles(16);
        report_counts(reported, due);
        if (cycle - start > drain)
          tb_fail($sformatf({"%0d cycles after ring %0d is read again: %0d of %0d passive connections reported, ",
                             "data on QP 0 %0s, OFFLOAD on QP %0d %0s"}, drain, HELD_QP, reported, due,
                            recv_held >= 0 ? "received" : "not received", free_qp,
                            offload_held >= 0 ? "completed" : "not completed"));
      end while (!late_work_done(start) || reported < due);
      idle_wait();
    end
    tb_note($sformatf("ring %0d: %0d passive connections reported within %0d cycles after it is read again", HELD_QP,
                      reported, cycle - start));

    // one report per connection
    begin
      int by_mss[int];
      foreach (held.entries[i]) begin
        bytes_t e = held.entries[i];
        int unsigned v1 = env.host.le32(e, 20);
        int n = int'(v1 >> 16) - BASE_MSS;
        if (e[0] != CQ_STATE || e[1] != ST_OK || env.host.le32(e, 16) != STATE_ESTABLISHED) begin
          fault($sformatf("ring %0d entry %0d is no established report: %s", HELD_QP, i, env.host.entry_hex(e)));
          continue;
        end
        if (n < 0 || n >= passive.size()) begin
          fault($sformatf("ring %0d entry %0d reports MSS %0d, which no SYN offered: %s", HELD_QP, i, v1 >> 16,
                          env.host.entry_hex(e)));
          continue;
        end
        if (by_mss.exists(n))
          fault($sformatf("the connection of SYN %0d (MSS %0d) reported twice, entries %0d and %0d", n + 1, BASE_MSS + n,
                          by_mss[n], i));
        by_mss[n] = i;
        if (v1 != expected_options(BASE_MSS + n))
          fault($sformatf("the connection of SYN %0d reported with value 1 = 0x%08x, its SYN and the listener give 0x%08x",
                          n + 1, v1, expected_options(BASE_MSS + n)));
        if (env.host.le32(e, 4) != passive[n].handle)
          fault($sformatf("the connection of SYN %0d reported with handle 0x%0h, the host took 0x%0h for it", n + 1,
                          env.host.le32(e, 4), passive[n].handle));
      end
      foreach (passive[n])
        if (op.rec(passive[n]).ack_delivered && !by_mss.exists(n))
          fault($sformatf("the connection of SYN %0d (source port %0d) established and never reported on ring %0d",
                          n + 1, passive[n].peer_port, HELD_QP));
      tb_note($sformatf("ring %0d: %0d entries since it stopped being read, %0d passive connections reported", HELD_QP,
                        held.entries.size(), by_mss.num()));
      held.keep_entries = 0;
    end

    // close, then remove the listener
    foreach (passive[i])
      if (passive[i].have_handle) list.push_back(passive[i]);
      else passive[i].exempt = 1;
    close_all(list);
    k = op.unlisten(HELD_QP, 0, LISTEN_PORT, 1);
    wait_cmd(k, "UNLISTEN", 20000);
    if (k.status != ST_OK) fault($sformatf("UNLISTEN of port %0d completed with status 0x%02x", LISTEN_PORT, k.status));
    env.final_checks(1);
    begin
      string errors[$];
      env.compare_stat(STAT_RX_DROP_BACKLOG, 0, "SYNs dropped, backlog full", errors);
      env.compare_stat(STAT_SYN_DROP_NO_CONTEXT, 0, "SYNs dropped, no context or allocation entry", errors);
      foreach (errors[i]) fault(errors[i]);
    end
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

// Rings of 4 entries that the host stops reading, each owed 40 answers at once, to the undefined opcode alone or
// to a mix of commands that different parts of the block answer. Queue pair 0 must go on receiving and the free
// queue pair taking OFFLOADs, and once the rings are read again every answer arrives once, on its own ring.
class test_cpl_store_rings extends bmj_cpl_store_test;
  localparam int OWED_PER_QP = 40;
  localparam int HOLD_CYCLES = 20000;
  localparam int OPCODE_UNDEFINED = 'h0F;
  localparam int ST_NOT_LISTENING = 'h0E;
  localparam int KINDS = 10;
  int n_qp;
  bit mix;
  int held_qps[$];
  bmj_conn own[int];
  bmj_owed owed[$];

  function new(bmj_env env, string name, int n_qp, bit mix);
    super.new(env, name);
    this.n_qp = n_qp;
    this.mix = mix;
  endfunction

  function int waiting();
    int n = 0;
    foreach (owed[i]) if (!owed[i].k.done) n++;
    return n;
  endfunction

  virtual function string held_text();
    longint unread = 0;
    foreach (held_qps[i]) unread += env.host.qps[held_qps[i]].cq_written - env.host.qps[held_qps[i]].cq_reaped;
    return $sformatf("with %0d unread rings holding %0d entries and %0d of their %0d answers not yet written",
                     held_qps.size(), unread, owed.size() - int'(unread), owed.size());
  endfunction

  function bytes_t owe(int qp, int opcode, int unsigned handle, int kind, int status, longint want_handle,
                       int unsigned value0, string what);
    bmj_owed w = new();
    w.k = env.host.new_cmd(null, opcode, qp);
    w.k.test_checks = 1;
    w.k.exp_status = status;
    w.kind = kind;
    w.status = status;
    w.opcode = kind == CQ_CMD ? opcode : -1;
    w.handle = want_handle;
    w.value0 = value0;
    w.what = what;
    owed.push_back(w);
    return env.host.entry(opcode, handle, w.k.cookie);
  endfunction

  // Entry j of queue pair qp, each with an answer the specification gives in advance. The stale handle names the
  // queue pair's own connection with another incarnation, so it names no live connection.
  function void owed_entry(int qp, int j);
    bmj_conn c = own.exists(qp) ? own[qp] : null;
    int unsigned stale = c != null ? c.handle ^ 32'h0080_0000 : 0;
    bytes_t e;
    case (mix ? (j + qp) % KINDS : 0)
      0: e = owe(qp, OPCODE_UNDEFINED, 0, CQ_CMD, ST_BAD_OPCODE, -1, 0, "undefined opcode 0x0F");
      1: begin
        e = owe(qp, OP_UNLISTEN, 0, CQ_CMD, ST_NOT_LISTENING, 0, 0, "UNLISTEN of a port nobody listens on");
        env.host.put_le(e, 18, 9000 + qp, 2);
      end
      2: begin
        e = owe(qp, OP_LISTEN, 0, CQ_CMD, ST_BAD_PARAM, 0, 0, "LISTEN with backlog 0");
        env.host.put_le(e, 18, 9000 + qp, 2);
        env.host.put_le(e, 22, 1460, 2);
      end
      3: e = owe(qp, OP_ABORT, stale, CQ_CMD, ST_UNKNOWN_CONN, -1, 0, "ABORT of a stale handle");
      4: e = owe(qp, OP_CLOSE, stale, CQ_CMD, ST_UNKNOWN_CONN, -1, 0, "CLOSE of a stale handle");
      5: begin
        e = owe(qp, OP_POST_RECV, stale, CQ_CMD, ST_UNKNOWN_CONN, -1, 0, "POST_RECV on a stale handle");
        env.host.put_le(e, 16, env.mem.alloc(64, 64), 8);
        env.host.put_le(e, 24, 64, 4);
      end
      6: begin
        e = owe(qp, OP_POST_RECV, c.handle, CQ_CMD, ST_BAD_PARAM, c.handle, 0, "POST_RECV of 2^31 + 1 bytes");
        env.host.put_le(e, 16, env.mem.alloc(64, 64), 8);
        env.host.put_le(e, 24, 32'h8000_0001, 4);
      end
      7: begin
        e = owe(qp, OP_SEND, c.handle, CQ_SEND, ST_BAD_PARAM, c.handle, 0, "SEND of 0 bytes");
        env.host.put_le(e, 16, env.mem.alloc(64, 64), 8);
      end
      8: begin
        e = owe(qp, OP_SEND, stale, CQ_SEND, ST_UNKNOWN_CONN, -1, 100, "SEND on a stale handle");
        env.host.put_le(e, 16, env.mem.alloc(100, 64), 8);
        env.host.put_le(e, 24, 100, 4);
      end
      default: begin
        e = owe(qp, OP_CONN_STATS, stale, CQ_CMD, ST_UNKNOWN_CONN, -1, 0, "CONN_STATS of a stale handle");
        env.host.put_le(e, 16, env.mem.alloc(64, 64), 8);
      end
    endcase
    env.host.submit(qp, e);
  endfunction

  virtual task body();
    bmj_conn owners[$];
    longint start, drain;
    free_qp = n_qp - 1;
    env.max_cycles = 2000000;
    env.host.n_qp_used = n_qp;
    for (int i = 0; i < n_qp; i++) begin
      env.host.qps[i].sq_log = 6;
      env.host.qps[i].cq_log = 2;
    end
    for (int i = 1; i < free_qp; i++) held_qps.push_back(i);
    env.bring_up();
    if (mix) begin
      foreach (held_qps[i]) begin
        own[held_qps[i]] = quiet_conn(held_qps[i]);
        owners.push_back(own[held_qps[i]]);
      end
      install_all(owners);
    end
    baselines();

    // rings held, answers owed
    foreach (held_qps[i]) begin
      keep_entries(held_qps[i]);
      env.host.qps[held_qps[i]].reap = 0;
    end
    foreach (held_qps[i])
      for (int j = 0; j < OWED_PER_QP; j++) owed_entry(held_qps[i], j);
    env.wait_cycles(HOLD_CYCLES);
    foreach (held_qps[i]) begin
      bmj_qp q = env.host.qps[held_qps[i]];
      if (q.cq_written - q.cq_reaped != q.cq_size() - 1)
        fault($sformatf("ring %0d holds %0d entries %0d cycles after its %0d answers were due, expected it full at %0d",
                        q.index, q.cq_written - q.cq_reaped, HOLD_CYCLES, OWED_PER_QP, q.cq_size() - 1));
    end

    beside_held();

    // rings read again
    foreach (held_qps[i]) env.host.qps[held_qps[i]].reap = 1;
    start = cycle;
    drain = 40000 + 20 * owed.size();
    while (!late_work_done(start) || waiting() > 0) begin
      env.wait_cycles(16);
      if (cycle - start > drain)
        tb_fail($sformatf({"%0d cycles after the rings are read again: %0d of %0d answers there, data on QP 0 %0s, ",
                           "OFFLOAD on QP %0d %0s"},
                          drain, owed.size() - waiting(), owed.size(), recv_held >= 0 ? "received" : "not received",
                          free_qp, offload_held >= 0 ? "completed" : "not completed"));
    end
    tb_note($sformatf("%0d answers on %0d rings all in %0d cycles after they are read again", owed.size(), held_qps.size(),
                      cycle - start));
    idle_wait();
    begin
      int faults_seen = faults.size();
      check_owed(owed, held_qps);
      if (faults.size() == faults_seen)
        tb_note($sformatf("%0d rings checked, each with its own %0d answers", held_qps.size(), OWED_PER_QP));
    end

    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

// An entry that a connection owes its ring, as the specification gives it
class bmj_due;
  string what;
  int kind;
  int status;
  int opcode = -1;
  int unsigned handle;
  int unsigned value0;
  int unsigned value1;
endclass

// Queue pairs 0 and 1 with 64-entry submission rings and 4-entry completion rings: R on queue pair 1, G and A on
// queue pair 0, each with receive buffers posted and advertised. The host stops reading ring 1 and fills it with
// 40 BAD_OPCODE answers, R's peer sends 3,000 bytes and then a RST at RCV.NXT, and 3,000 cycles later G's peer
// sends a RST at RCV.NXT while the host aborts A. G's and A's entries must reach ring 0, and A's RST the wire,
// within CLOSE_BOUND cycles while ring 1 is still full. Once ring 1 is read again, R's entries and the 40 answers
// must arrive there, each once, and every context ID must be free again. A reset and an abort with every ring
// read come first, against the same bound.
class test_close_barrier_full_ring extends bmj_close_test;
  localparam int OPCODE_UNDEFINED = 'h0F;
  localparam int OWED = 40;
  localparam int HELD_QP = 1;
  localparam int R_BUFFER = 3000;
  localparam int R_BUFFERS = 3;
  localparam int G_BUFFER = 3000;
  localparam int A_BUFFER = 2000;
  localparam int R_BYTES = 3000;
  localparam int SETTLE_CYCLES = 2000;
  localparam int HOLD_CYCLES = 20000;
  localparam int RST_GAP = 2000;
  localparam int CLOSE_GAP = 3000;
  localparam int WATCH_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 40000;
  // The specification gives no closing latency, only that a full ring stalls no other queue pair. 5,000 cycles
  // from the RST's hand-over to the link, or from the ABORT's submission, covers the doorbell, the fetch and a
  // few completion writes at the memory model's 20 to 200 cycles per access, and the 256-cycle timer barrier.
  localparam longint CLOSE_BOUND = 5000;
  int seed;
  bmj_cmd answers[$];
  longint arrived0[$];
  longint arrived1[$];

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // A fault with the test, seed and cycle, and what the specification expects against what was seen
  function void miss(string what, string expected, string seen);
    fault($sformatf("%s, seed %0d, cycle %0d: %s: expected %s, seen %s", name, seed, cycle, what, expected, seen));
  endfunction

  function bmj_conn quiet_conn(int qp);
    bmj_conn c = env.new_conn(qp, 0, 1, 1);
    template_apart(c);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  function void keep(int qp);
    keep_entries(qp);
    if (qp == 0) arrived0.delete();
    else arrived1.delete();
  endfunction

  // Cycles with the read cycle of every kept entry of rings 0 and 1
  task step(longint n);
    repeat (n) begin
      env.wait_cycles(1);
      while (arrived0.size() < env.host.qps[0].entries.size()) arrived0.push_back(cycle);
      while (arrived1.size() < env.host.qps[HELD_QP].entries.size()) arrived1.push_back(cycle);
    end
  endtask

  function string entry_text(bytes_t e);
    return $sformatf("kind %0d status 0x%02x opcode 0x%02x handle 0x%0h value 0 0x%08x value 1 %0d", e[0], e[1], e[2],
                     env.host.le32(e, 4), env.host.le32(e, 16), env.host.le32(e, 20));
  endfunction

  function string due_text(bmj_due d);
    return $sformatf("%s (kind %0d status 0x%02x%s handle 0x%0h value 0 0x%08x value 1 %0d)", d.what, d.kind, d.status,
                     d.opcode >= 0 ? $sformatf(" opcode 0x%02x", d.opcode) : "", d.handle, d.value0, d.value1);
  endfunction

  function string dues_text(bmj_due dues[$]);
    string s = "";
    foreach (dues[i]) s = {s, i > 0 ? ", then " : "", due_text(dues[i])};
    return s;
  endfunction

  function bit is_due(bytes_t e, bmj_due d);
    return e[0] == d.kind && e[1] == d.status && (d.opcode < 0 || e[2] == d.opcode) && env.host.le32(e, 4) == d.handle &&
           env.host.le32(e, 16) == d.value0 && env.host.le32(e, 20) == d.value1;
  endfunction

  function bmj_due due(bmj_conn c, string what, int kind, int status, int unsigned value0, int unsigned value1,
                       int opcode = -1);
    bmj_due d = new();
    d.what = $sformatf("%s: %s", c.name, what);
    d.kind = kind;
    d.status = status;
    d.opcode = opcode;
    d.handle = c.handle;
    d.value0 = value0;
    d.value1 = value1;
    return d;
  endfunction

  // Entries owed after the peer's RST and after ABORT
  function void reset_dues(bmj_conn c, int bytes, int buffers, ref bmj_due dues[$]);
    dues.push_back(due(c, "RECV with ABORTED", CQ_RECV, ST_ABORTED, c.peer_isn + bytes, buffers));
    dues.push_back(due(c, "closing STATE with RESET", CQ_STATE, ST_RESET, STATE_CLOSED, 0));
  endfunction

  function void abort_dues(bmj_conn c, int buffers, ref bmj_due dues[$]);
    dues.push_back(due(c, "CMD of ABORT with OK", CQ_CMD, ST_OK, 0, 0, OP_ABORT));
    dues.push_back(due(c, "RECV with ABORTED", CQ_RECV, ST_ABORTED, c.peer_isn, buffers));
    dues.push_back(due(c, "closing STATE with OK", CQ_STATE, ST_OK, STATE_CLOSED, 0));
  endfunction

  function string seen_text(int qp, int unsigned handle);
    string s = "";
    foreach (env.host.qps[qp].entries[i]) begin
      bytes_t e = env.host.qps[qp].entries[i];
      if (env.host.le32(e, 4) != handle) continue;
      s = {s, s != "" ? "; " : "", $sformatf("entry %0d: %s", i, entry_text(e))};
    end
    return s != "" ? s : $sformatf("no entry of handle 0x%0h on ring %0d", handle, qp);
  endfunction

  function int answered();
    int n = 0;
    foreach (answers[i]) if (answers[i].done) n++;
    return n;
  endfunction

  function string held_text();
    bmj_qp q = env.host.qps[HELD_QP];
    return $sformatf("ring %0d holding %0d unread entries, %0d of its %0d answers read", HELD_QP, q.cq_written - q.cq_reaped,
                     answered(), OWED);
  endfunction

  // Index of the kept entry of qp matching d, or -1
  function int find_due(int qp, bmj_due d);
    foreach (env.host.qps[qp].entries[i]) if (is_due(env.host.qps[qp].entries[i], d)) return i;
    return -1;
  endfunction

  // Every entry due on ring 0 read, and A's RST on the wire, by trigger + CLOSE_BOUND
  function void bound_check(string what, bmj_due dues[$], bmj_conn abort_conn, longint trigger);
    foreach (dues[i])
      if (find_due(0, dues[i]) < 0)
        miss($sformatf("%s: %0d cycles after the trigger at cycle %0d, with %s", what, cycle - trigger, trigger, held_text()),
             $sformatf("%s on ring 0 within %0d cycles", due_text(dues[i]), CLOSE_BOUND), seen_text(0, dues[i].handle));
    if (env.peer.taken.size() == 0)
      miss($sformatf("%s: %0d cycles after ABORT at cycle %0d", what, cycle - trigger, trigger),
           $sformatf("%s: RST on the wire within %0d cycles", abort_conn.name, CLOSE_BOUND), "no RST");
  endfunction

  // The entries of c on ring qp in order: RECV reports of data that move the edge up to bytes, then exactly dues.
  // With cmd_free, the ABORT's CMD entry (dues[0]) may come anywhere before the closing STATE entry.
  function void check_sequence(int qp, bmj_conn c, bmj_due dues[$], int bytes, bit cmd_free, string what);
    bytes_t mine[$];
    int unsigned reached = 0;
    int k = 0;
    string seen = seen_text(qp, c.handle);
    string expected = $sformatf("RECV entries with OK moving the edge up to RCV.NXT + %0d, then %s", bytes,
                                dues_text(dues));
    foreach (env.host.qps[qp].entries[i])
      if (env.host.le32(env.host.qps[qp].entries[i], 4) == c.handle) mine.push_back(env.host.qps[qp].entries[i]);
    if (cmd_free) begin
      int good = 0, bad = 0;
      for (int i = 0; i < mine.size(); i++)
        if (mine[i][0] == CQ_CMD) begin
          if (is_due(mine[i], dues[0]) && i < mine.size() - 1) good++;
          else bad++;
          mine.delete(i);
          i--;
        end
      if (good != 1 || bad != 0) miss(what, $sformatf("one %s before the closing STATE entry", due_text(dues[0])), seen);
      void'(dues.pop_front());
    end
    while (k < mine.size() && mine[k][0] == CQ_RECV && mine[k][1] == ST_OK) begin
      int unsigned at = env.host.le32(mine[k], 16) - c.peer_isn;
      if (at <= reached || at > bytes) begin
        miss(what, expected, seen);
        return;
      end
      reached = at;
      k++;
    end
    if (mine.size() - k != dues.size()) begin
      miss(what, expected, seen);
      return;
    end
    foreach (dues[i])
      if (!is_due(mine[k+i], dues[i])) begin
        miss(what, expected, seen);
        return;
      end
    tb_note($sformatf("%s: %0d entries on ring %0d as the specification gives them", c.name, mine.size(), qp));
  endfunction

  task advertised(bmj_conn list[$]);
    longint start = cycle;
    foreach (list[i]) wait_posted(list[i]);
    foreach (list[i])
      while (list[i].b_right_max + (longint'(1) << list[i].rcv_wscale) <= list[i].posted_end) begin
        env.wait_cycles(16);
        if (cycle - start > 20000)
          tb_fail($sformatf("%s: buffers of %0d bytes not advertised in 20,000 cycles", list[i].name, list[i].posted_end));
      end
  endtask

  // The peer's RST at RCV.NXT on one connection and the host's ABORT of another, in the same cycle
  function void reset_and_abort(bmj_conn reset_conn, bmj_conn abort_conn, output longint trigger,
                                output int unsigned abort_seq);
    reset_conn.p_hold = 1;
    reset_conn.aborting = 1;
    reset_conn.expect_close_status = ST_RESET;
    abort_conn.expect_close_status = ST_OK;
    abort_seq = off_to_seq(abort_conn.blk_isn, abort_conn.b_nxt_max);
    env.peer.taker = abort_conn;
    env.peer.taken.delete();
    trigger = cycle;
    env.peer.send_seg(reset_conn, peer_segment(reset_conn, reset_conn.p_nxt, 0, TCP_RST));
    env.host.simple(abort_conn, OP_ABORT);
  endfunction

  // A's RST at SND.NXT from its template, by the bound
  function void rst_check(bmj_conn abort_conn, int unsigned abort_seq, longint trigger, string what);
    bmj_frame rst = one_rst(abort_conn, abort_seq, what);
    if (rst != null && rst.first_cycle - trigger > CLOSE_BOUND)
      miss($sformatf("%s: %s's RST", what, abort_conn.name), $sformatf("RST within %0d cycles of ABORT", CLOSE_BOUND),
           $sformatf("RST %0d cycles after ABORT", rst.first_cycle - trigger));
    env.peer.taker = null;
  endfunction

  // The same reset and abort with every ring read
  task baseline();
    bmj_conn reset_conn = quiet_conn(0);
    bmj_conn abort_conn = quiet_conn(0);
    bmj_conn pair[$];
    bmj_due dues[$];
    longint trigger;
    int unsigned abort_seq;
    pair.push_back(reset_conn);
    pair.push_back(abort_conn);
    install_all(pair);
    void'(env.host.post(reset_conn, G_BUFFER, 0));
    void'(env.host.post(abort_conn, A_BUFFER, 0));
    advertised(pair);
    idle_wait();
    keep(0);
    reset_dues(reset_conn, 0, 1, dues);
    abort_dues(abort_conn, 1, dues);
    reset_and_abort(reset_conn, abort_conn, trigger, abort_seq);
    while (!reset_conn.closed || !abort_conn.closed) begin
      step(1);
      if (cycle - trigger == CLOSE_BOUND) bound_check("with every ring read", dues, abort_conn, trigger);
      if (cycle - trigger > WATCH_CYCLES) begin
        miss("with every ring read", "both connections closed", $sformatf("%s %0s and %s %0s %0d cycles after the trigger",
             reset_conn.name, reset_conn.closed ? "closed" : "open", abort_conn.name, abort_conn.closed ? "closed" : "open",
             WATCH_CYCLES));
        report_faults();
      end
    end
    tb_note($sformatf("with every ring read: %s closed by its peer's RST and %s by ABORT within %0d cycles", reset_conn.name,
                      abort_conn.name, cycle - trigger));
    step(200);
    rst_check(abort_conn, abort_seq, trigger, "ABORT with every ring read");
    env.host.qps[0].keep_entries = 0;
  endtask

  // Queue pairs 0 and 1 with 64-entry submission rings and 4-entry completion rings, and the baseline
  task start_up();
    void'($value$plusargs("verilator+seed+%d", seed));
    tb_note($sformatf("seed %0d, bound %0d cycles from each trigger", seed, CLOSE_BOUND));
    env.max_cycles = 600000;
    env.host.n_qp_used = 2;
    for (int i = 0; i < 2; i++) begin
      env.host.qps[i].sq_log = 6;
      env.host.qps[i].cq_log = 2;
    end
    env.bring_up();
    baseline();
    idle_wait();
  endtask

  // Ring 1 no longer read, and OWED answers owed there
  task fill_held();
    bmj_qp held = env.host.qps[HELD_QP];
    keep(HELD_QP);
    held.reap = 0;
    for (int i = 0; i < OWED; i++) begin
      bmj_cmd k = env.host.new_cmd(null, OPCODE_UNDEFINED, HELD_QP);
      k.test_checks = 1;
      k.exp_status = ST_BAD_OPCODE;
      answers.push_back(k);
      env.host.submit(HELD_QP, env.host.entry(OPCODE_UNDEFINED, 0, k.cookie));
    end
    step(HOLD_CYCLES);
    if (held.cq_written - held.cq_reaped != held.cq_size() - 1)
      miss("ring 1 after the BAD_OPCODE entries", $sformatf("%0d unread entries", held.cq_size() - 1),
           $sformatf("%0d", held.cq_written - held.cq_reaped));
  endtask

  // G's peer resets G and the host aborts A while ring 1 stays full and the held connection open
  task close_beside(bmj_conn g, bmj_conn a, bmj_conn stuck, ref bmj_due dues[$], output longint trigger);
    bmj_qp held = env.host.qps[HELD_QP];
    int unsigned abort_seq;
    keep(0);
    reset_dues(g, 0, 1, dues);
    abort_dues(a, 1, dues);
    reset_and_abort(g, a, trigger, abort_seq);
    while (cycle - trigger < WATCH_CYCLES) begin
      step(1);
      if (cycle - trigger == CLOSE_BOUND) bound_check("beside the full ring 1", dues, a, trigger);
    end
    if (held.cq_written - held.cq_reaped != held.cq_size() - 1 || stuck.closed)
      miss("ring 1 while it is not read", $sformatf("%0d unread entries and %s open", held.cq_size() - 1, stuck.name),
           $sformatf("%0d unread entries and %s %0s", held.cq_written - held.cq_reaped, stuck.name,
                     stuck.closed ? "closed" : "open"));
    foreach (dues[i]) begin
      int at = find_due(0, dues[i]);
      if (at >= 0)
        tb_note($sformatf("%s read %0d cycles after the trigger", due_text(dues[i]), arrived0[at] - trigger));
      else
        tb_note($sformatf("%s not read %0d cycles after the trigger", due_text(dues[i]), WATCH_CYCLES));
    end
    rst_check(a, abort_seq, trigger, "ABORT beside the full ring 1");
  endtask

  function bit drained(bmj_conn list[$]);
    foreach (list[i]) if (!list[i].closed) return 0;
    return answered() == OWED;
  endfunction

  // Ring 1 read again until every connection of the list is closed and every answer read
  task drain(bmj_conn list[$], bmj_due dues[$], longint trigger, output longint reread);
    bmj_qp held = env.host.qps[HELD_QP];
    bmj_conn stuck = list[0];
    held.reap = 1;
    reread = cycle;
    while (!drained(list)) begin
      step(16);
      if (cycle - reread > DRAIN_CYCLES) begin
        string state = "";
        foreach (list[i]) state = {state, $sformatf("%s %0s, ", list[i].name, list[i].closed ? "closed" : "open")};
        miss($sformatf("%0d cycles after ring 1 is read again", DRAIN_CYCLES),
             $sformatf("every connection closed and %0d answers read", OWED), {state, held_text()});
        report_faults();
      end
    end
    step(2000);
    tb_note($sformatf("every entry read within %0d cycles after ring 1 is read again at cycle %0d", cycle - reread, reread));
    foreach (dues[i]) begin
      int at = find_due(0, dues[i]);
      if (at >= 0 && arrived0[at] > trigger + WATCH_CYCLES)
        tb_note($sformatf("%s read %0d cycles after ring 1 is read again", due_text(dues[i]), arrived0[at] - reread));
    end
    foreach (held.entries[i])
      if (env.host.le32(held.entries[i], 4) == stuck.handle)
        tb_note($sformatf("%s's entry %0d of ring 1 read %0d cycles after ring 1 is read again: %s", stuck.name, i,
                          arrived1[i] - reread, entry_text(held.entries[i])));
  endtask

  // Ring 0 holds entries of G and A only, and ring 1 the held connection's entries and each answer once
  function void check_rings(bmj_conn g, bmj_conn a, bmj_conn stuck);
    bmj_qp held = env.host.qps[HELD_QP];
    int seen[longint unsigned];
    foreach (env.host.qps[0].entries[i]) begin
      int unsigned h = env.host.le32(env.host.qps[0].entries[i], 4);
      if (h != g.handle && h != a.handle)
        miss("ring 0", $sformatf("entries of %s and %s only", g.name, a.name),
             $sformatf("entry %0d: %s", i, entry_text(env.host.qps[0].entries[i])));
    end
    foreach (held.entries[i]) begin
      bytes_t e = held.entries[i];
      longint unsigned cookie = {env.host.le32(e, 12), env.host.le32(e, 8)};
      bit owed = 0;
      if (env.host.le32(e, 4) == stuck.handle && e[0] != CQ_CMD) continue;
      foreach (answers[j]) if (answers[j].cookie == cookie) owed = 1;
      if (!owed || e[0] != CQ_CMD || e[1] != ST_BAD_OPCODE || e[2] != OPCODE_UNDEFINED || env.host.le32(e, 4) != 0 ||
          env.host.le32(e, 16) != 0 || env.host.le32(e, 20) != 0)
        miss("ring 1", $sformatf("%s's entries or the answer to one of the %0d undefined opcodes (kind 1 status 0x%02x opcode 0x%02x handle 0 values 0)",
                                 stuck.name, OWED, ST_BAD_OPCODE, OPCODE_UNDEFINED),
             $sformatf("entry %0d: %s cookie 0x%0h", i, entry_text(e), cookie));
      else if (seen.exists(cookie))
        miss("ring 1", $sformatf("the answer with cookie 0x%0h once", cookie), $sformatf("again in entry %0d", i));
      else seen[cookie] = 1;
      if (i < held.cq_size() - 1 && e[0] != CQ_CMD)
        miss("ring 1", $sformatf("entry %0d one of the answers that filled the ring before %s closed", i, stuck.name),
             entry_text(e));
    end
    if (seen.num() != OWED)
      miss("ring 1", $sformatf("%0d answers to the undefined opcode", OWED), $sformatf("%0d", seen.num()));
    foreach (answers[i])
      if (!answers[i].done || answers[i].done_qp != HELD_QP)
        miss("ring 1", $sformatf("the answer with cookie 0x%0h on ring %0d", answers[i].cookie, HELD_QP),
             answers[i].done ? $sformatf("on ring %0d", answers[i].done_qp) : "none");
    env.host.qps[0].keep_entries = 0;
    held.keep_entries = 0;
  endfunction

  // Every context ID free again, new connections on both queue pairs, and the counters
  task wrap_up();
    bmj_conn fresh[$];
    string errors[$];
    int unsigned v;
    env.wait_quiet(QUIESCE_CYCLES + 200);
    env.lite.read(REG_FREE_CONN, v);
    if (v[15:0] != env.n_conn)
      miss("FREE_CONN once every connection is closed", $sformatf("%0d", env.n_conn), $sformatf("%0d", v[15:0]));
    else tb_note($sformatf("FREE_CONN %0d of %0d", v[15:0], env.n_conn));
    fresh.push_back(quiet_conn(0));
    fresh.push_back(quiet_conn(HELD_QP));
    install_all(fresh);
    close_all(fresh);
    env.compare_stat(STAT_CONN_OPENED, 7, "connections opened", errors);
    env.compare_stat(STAT_CONN_CLOSED, 7, "connections closed", errors);
    env.compare_stat(STAT_CONN_RESET, 3, "connections reset by the peer", errors);
    foreach (errors[i]) miss("counters", "the testbench's counts", errors[i]);
    env.final_checks(1);
    env.tshark_checks(0);
    report_faults();
  endtask

  virtual task body();
    bmj_conn r, g, a;
    bmj_conn three[$];
    bmj_due dues[$];
    bmj_due r_dues[$];
    longint start, trigger, reread;
    start_up();

    // three connections with buffers advertised
    r = quiet_conn(HELD_QP);
    g = quiet_conn(0);
    a = quiet_conn(0);
    three.push_back(r);
    three.push_back(g);
    three.push_back(a);
    install_all(three);
    for (int i = 0; i < R_BUFFERS; i++) void'(env.host.post(r, R_BUFFER, 0));
    void'(env.host.post(g, G_BUFFER, 0));
    void'(env.host.post(a, A_BUFFER, 0));
    advertised(three);
    step(SETTLE_CYCLES);
    tb_note($sformatf("R is %s on QP %0d, G is %s and A is %s on QP 0", r.name, HELD_QP, g.name, a.name));
    fill_held();

    // R's data, then its peer's RST
    r.p_target = R_BYTES;
    start = cycle;
    while (r.p_una < R_BYTES) begin
      step(16);
      if (cycle - start > 20000)
        tb_fail($sformatf("%s: %0d of the peer's %0d bytes acknowledged by the block in 20,000 cycles", r.name, r.p_una,
                          R_BYTES));
    end
    r.p_hold = 1;
    step(RST_GAP);
    r.aborting = 1;
    r.expect_close_status = ST_RESET;
    env.peer.send_seg(r, peer_segment(r, r.p_nxt, 0, TCP_RST));
    step(CLOSE_GAP);

    close_beside(g, a, r, dues, trigger);
    drain(three, dues, trigger, reread);

    // every entry once and in order
    begin
      bmj_due g_dues[$], a_dues[$];
      reset_dues(g, 0, 1, g_dues);
      abort_dues(a, 1, a_dues);
      reset_dues(r, R_BYTES, R_BUFFERS, r_dues);
      check_sequence(0, g, g_dues, 0, 0, $sformatf("%s's entries on ring 0", g.name));
      check_sequence(0, a, a_dues, 0, 1, $sformatf("%s's entries on ring 0", a.name));
      check_sequence(HELD_QP, r, r_dues, R_BYTES, 0, $sformatf("%s's entries on ring 1", r.name));
    end
    check_rings(g, a, r);
    wrap_up();
  endtask
endclass

// The same with S on queue pair 1 in place of R, owing SEND completions. S has one buffer posted and three sends of
// 3,000 bytes on the wire that its peer never acknowledges when ring 1 fills, and its peer then sends a RST at RCV.NXT
// whose ACK field repeats SND.UNA. G's and A's entries must again reach ring 0 within CLOSE_BOUND cycles. Once ring 1
// is read again, S's three SEND entries with ABORTED must arrive in submission order and the RECV entry with ABORTED
// for its buffer in any place among them, then its closing STATE entry with RESET, each once.
class test_close_barrier_full_ring_sends extends test_close_barrier_full_ring;
  localparam int S_SEND = 3000;
  localparam int S_SENDS = 3;
  localparam int S_BUFFER = 2000;
  localparam int S_BUFFERS = 1;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // S's entries on ring 1: its sends with ABORTED in submission order and the ABORTED report of its buffers, the
  // two kinds in any order, then exactly one closing STATE entry
  function void check_closing(bmj_conn c, bmj_cmd sends[$], string what);
    bmj_qp held = env.host.qps[HELD_QP];
    bytes_t mine[$];
    bmj_due ends[$];
    int k = 0, reports = 0;
    string seen = seen_text(HELD_QP, c.handle);
    string expected = "";
    foreach (sends[i])
      expected = {expected, $sformatf("SEND with ABORTED (kind %0d status 0x%02x cookie 0x%0h value 0 %0d value 1 0), ",
                                      CQ_SEND, ST_ABORTED, sends[i].cookie, sends[i].send.len)};
    reset_dues(c, 0, S_BUFFERS, ends);
    expected = {"in this order ", expected, "with ", due_text(ends[0]), " anywhere among them, then ", due_text(ends[1])};
    foreach (held.entries[i]) if (env.host.le32(held.entries[i], 4) == c.handle) mine.push_back(held.entries[i]);
    if (mine.size() != sends.size() + 2 || !is_due(mine[mine.size() - 1], ends[1])) begin
      miss(what, expected, seen);
      return;
    end
    for (int i = 0; i < mine.size() - 1; i++) begin
      bytes_t e = mine[i];
      longint unsigned cookie = {env.host.le32(e, 12), env.host.le32(e, 8)};
      if (e[0] == CQ_SEND && k < sends.size() && e[1] == ST_ABORTED && cookie == sends[k].cookie &&
          env.host.le32(e, 16) == sends[k].send.len && env.host.le32(e, 20) == 0)
        k++;
      else if (is_due(e, ends[0]) && cookie == 0)
        reports++;
      else begin
        miss(what, expected, seen);
        return;
      end
    end
    if (k != sends.size() || reports != 1) begin
      miss(what, expected, seen);
      return;
    end
    tb_note($sformatf("%s: %0d entries on ring %0d as the specification gives them", c.name, mine.size(), HELD_QP));
  endfunction

  virtual task body();
    bmj_conn s, g, a;
    bmj_conn three[$];
    bmj_cmd sends[$];
    bmj_due dues[$];
    bmj_seg rst;
    longint start, trigger, reread;
    start_up();

    // three connections with buffers advertised, and S's peer silent from here on
    s = quiet_conn(HELD_QP);
    g = quiet_conn(0);
    a = quiet_conn(0);
    three.push_back(s);
    three.push_back(g);
    three.push_back(a);
    install_all(three);
    s.p_hold = 1;
    for (int i = 0; i < S_BUFFERS; i++) void'(env.host.post(s, S_BUFFER, 0));
    void'(env.host.post(g, G_BUFFER, 0));
    void'(env.host.post(a, A_BUFFER, 0));
    advertised(three);
    tb_note($sformatf("S is %s on QP %0d, G is %s and A is %s on QP 0", s.name, HELD_QP, g.name, a.name));

    // S's sends on the wire and never acknowledged
    for (int i = 0; i < S_SENDS; i++) sends.push_back(env.host.send(s, S_SEND, 0));
    start = cycle;
    while (s.p_rcv.front < S_SENDS * S_SEND) begin
      step(16);
      if (cycle - start > 20000)
        tb_fail($sformatf("%s: %0d of the host's %0d bytes at the peer in 20,000 cycles", s.name, s.p_rcv.front,
                          S_SENDS * S_SEND));
    end
    step(SETTLE_CYCLES);
    fill_held();
    if (s.d_ack_max != 0 || s.sends.size() != S_SENDS)
      tb_fail($sformatf("%s: %0d bytes acknowledged to the block and %0d sends open before its RST, expected 0 and %0d",
                        s.name, s.d_ack_max, s.sends.size(), S_SENDS));

    // the peer's RST at RCV.NXT, acknowledging nothing new
    step(RST_GAP);
    s.aborting = 1;
    s.expect_close_status = ST_RESET;
    rst = peer_segment(s, s.p_nxt, 0, TCP_RST);
    rst.ack = off_to_seq(s.blk_isn, s.d_ack_max);
    env.peer.send_seg(s, rst);
    step(CLOSE_GAP);

    close_beside(g, a, s, dues, trigger);
    drain(three, dues, trigger, reread);

    // every entry once and in order
    begin
      bmj_due g_dues[$], a_dues[$];
      reset_dues(g, 0, 1, g_dues);
      abort_dues(a, 1, a_dues);
      check_sequence(0, g, g_dues, 0, 0, $sformatf("%s's entries on ring 0", g.name));
      check_sequence(0, a, a_dues, 0, 1, $sformatf("%s's entries on ring 0", a.name));
      check_closing(s, sends, $sformatf("%s's entries on ring 1", s.name));
    end
    check_rings(g, a, s);
    wrap_up();
  endtask
endclass

function automatic bmj_test cpl_store_test(bmj_env env, string name);
  case (name)
    "cpl_store_listener": begin
      test_cpl_store_listener t = new(env, name);
      return t;
    end
    "cpl_store_rings": begin
      test_cpl_store_rings t = new(env, name, 11, 0);
      return t;
    end
    "cpl_store_all_rings": begin
      test_cpl_store_rings t = new(env, name, env.n_qp, 1);
      return t;
    end
    "close_barrier_full_ring": begin
      test_close_barrier_full_ring t = new(env, name);
      return t;
    end
    "close_barrier_full_ring_sends": begin
      test_close_barrier_full_ring_sends t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

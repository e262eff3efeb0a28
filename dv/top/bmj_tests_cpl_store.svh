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
    default: return null;
  endcase
endfunction

// Closing frames, FIN completions and raw receive posts

// Completion entries of a queue pair kept by the host, read back by the tests below
class bmj_close_test extends bmj_conn_test;
  string faults[$];

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // A case that fails is logged and the rest of the test still runs, so its end checks are seen too
  function void fault(string msg);
    tb_note({"FAULT: ", msg});
    faults.push_back(msg);
  endfunction

  function void report_faults();
    if (faults.size() > 0) tb_fail($sformatf("%0d faults, the first: %s", faults.size(), faults[0]));
  endfunction

  function void keep_entries(int qp);
    env.host.qps[qp].keep_entries = 1;
    env.host.qps[qp].entries.delete();
  endfunction

  // Index of the first kept entry from index from on with this kind, handle and (for STATE and RECV) value 0
  // filter; -1 when there is none
  function int find_entry(int qp, int from, int kind, int unsigned handle, int opcode = -1, int state = -1);
    bytes_t e;
    for (int i = from; i < env.host.qps[qp].entries.size(); i++) begin
      e = env.host.qps[qp].entries[i];
      if (e[0] != kind || env.host.le32(e, 4) != handle) continue;
      if (opcode >= 0 && e[2] != opcode) continue;
      if (state >= 0 && env.host.le32(e, 16) != state) continue;
      return i;
    end
    return -1;
  endfunction

  // A TTL and traffic class that a stateless RST (64 and 0) never has
  function void template_apart(bmj_conn c);
    if (c.ttl == 64) c.ttl = 65;
    if (c.tos == 0) c.tos = 8'h28;
  endfunction

  // The RSTs taken aside on c: exactly one at seq from the connection's template, else a fault and null
  function bmj_frame one_rst(bmj_conn c, int unsigned seq, string what);
    bmj_frame rsts[$];
    bmj_seg s;
    foreach (env.peer.taken[i]) begin
      if (env.peer.taken[i].seg.flags & TCP_RST) rsts.push_back(env.peer.taken[i]);
      else tb_fail($sformatf("%s: %s: segment taken aside that is no RST: %s", c.name, what,
                             env.peer.taken[i].seg.describe()));
    end
    if (rsts.size() != 1) begin
      fault($sformatf("%s: %s: %0d RSTs sent by cycle %0d, expected one with SEQ = SND.NXT = %0d", c.name, what,
                      rsts.size(), cycle, seq));
      return null;
    end
    s = rsts[0].seg;
    tb_note($sformatf("%s: %s: RST at cycle %0d: %s", c.name, what, rsts[0].first_cycle, s.describe()));
    if (s.seq != seq) fault($sformatf("%s: %s: RST with SEQ %0d, SND.NXT is %0d", c.name, what, s.seq, seq));
    if (s.flags & (TCP_SYN | TCP_FIN)) fault($sformatf("%s: %s: RST with flags 0x%02x", c.name, what, s.flags));
    if (s.payload_len() != 0) fault($sformatf("%s: %s: RST with %0d bytes of data", c.name, what, s.payload_len()));
    if (s.ttl != c.ttl || s.tos != c.tos || c.ipv6 && s.flow != c.flow)
      fault($sformatf("%s: %s: RST with TTL %0d, traffic class 0x%02x and flow 0x%0h, the template has %0d, 0x%02x, 0x%0h",
                      c.name, what, s.ttl, s.tos, s.flow, c.ttl, c.tos, c.flow));
    return rsts[0];
  endfunction
endclass

// ABORT sends one RST at SND.NXT from the connection's template in every synchronized state, and none in SYN_SENT
// (RFC 9293 section 3.10.5); CMD comes first, then STATE 2 with OK
class test_abort_rst extends bmj_close_test;
  int quiet_cycles = 5000;
  int aborts;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  task abort_check(bmj_conn c, bit rst_due, string what);
    bmj_open o = op.rec(c);
    int unsigned handle = c.handle;
    int unsigned snd_nxt = off_to_seq(c.blk_isn, c.b_nxt_max);
    int syns = o != null ? o.syns : 0;
    int at_cmd, at_state;
    longint start;
    idle_wait();
    keep_entries(c.qp);
    env.peer.taker = c;
    env.peer.taken.delete();
    c.expect_close_status = ST_OK;
    env.host.simple(c, OP_ABORT);
    aborts++;
    start = cycle;
    while (!c.closed) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: %s: no closing STATE entry %0d cycles after ABORT", c.name, what,
                                                    budget));
    end
    env.wait_cycles(quiet_cycles);
    if (rst_due) void'(one_rst(c, snd_nxt, what));
    else if (env.peer.taken.size() != 0)
      fault($sformatf("%s: %s: %0d segments after ABORT, none expected, the first %s", c.name, what,
                      env.peer.taken.size(), env.peer.taken[0].seg.describe()));
    if (o != null && o.syns != syns) tb_fail($sformatf("%s: %s: SYN sent after ABORT", c.name, what));
    at_cmd = find_entry(c.qp, 0, CQ_CMD, handle, OP_ABORT);
    at_state = find_entry(c.qp, 0, CQ_STATE, handle, -1, STATE_CLOSED);
    if (at_cmd < 0 || at_state < 0 || at_state < at_cmd)
      tb_fail($sformatf("%s: %s: ABORT's CMD entry at %0d and the closing STATE entry at %0d, CMD first expected", c.name,
                        what, at_cmd, at_state));
    if (env.host.qps[c.qp].entries[at_cmd][1] != ST_OK)
      tb_fail($sformatf("%s: %s: ABORT completed with status 0x%02x", c.name, what, env.host.qps[c.qp].entries[at_cmd][1]));
    env.peer.taker = null;
    env.host.qps[c.qp].keep_entries = 0;
    tb_note($sformatf("%s: ABORT in %s done", c.name, what));
  endtask

  function bmj_conn offloaded(bit ts);
    bmj_conn c = env.new_conn(0, 0, ts, 1);
    template_apart(c);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_open o;
    longint start;
    env.host.n_qp_used = 1;
    env.bring_up();

    // ESTABLISHED, idle
    c = offloaded(1);
    install(c);
    env.wait_cycles(500);
    expect_state(c, 4, "idle");
    abort_check(c, 1, "ESTABLISHED, idle");

    // ESTABLISHED, with 3,000 bytes of posted buffer advertised
    c = offloaded(0);
    install(c);
    void'(env.host.post(c, 3000, 0));
    start = cycle;
    while (c.b_right_max + (longint'(1) << c.rcv_wscale) <= 3000) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: posted buffer never advertised", c.name));
    end
    abort_check(c, 1, "ESTABLISHED, 3,000 bytes posted");

    // ESTABLISHED, after a 2,000-byte SEND acknowledged
    c = offloaded(1);
    install(c);
    void'(env.host.send(c, 2000, 0));
    start = cycle;
    while (c.tx_completed < 2000) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: 2,000-byte SEND not completed", c.name));
    end
    abort_check(c, 1, "ESTABLISHED, 2,000 bytes sent and acknowledged");

    // ESTABLISHED, after 1,000 bytes from the peer acknowledged
    c = offloaded(0);
    install(c);
    void'(env.host.post(c, 1000, 0));
    wait_posted(c);
    c.p_target = 1000;
    start = cycle;
    while (c.rx_edge < 1000 || c.p_una < 1000) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's 1,000 bytes not delivered and acknowledged", c.name));
    end
    abort_check(c, 1, "ESTABLISHED, 1,000 bytes received and acknowledged");

    // ESTABLISHED, 5,000 bytes in flight and the peer silent
    c = offloaded(1);
    install(c);
    c.p_hold = 1;
    void'(env.host.send(c, 5000, 0));
    start = cycle;
    while (c.b_nxt_max < 5000) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: 5,000 bytes not sent", c.name));
    end
    env.wait_cycles(500);
    abort_check(c, 1, "ESTABLISHED, 5,000 bytes in flight");

    // FIN_WAIT_1: the peer holds back the ACK of the FIN
    c = offloaded(1);
    install(c);
    c.p_hold = 1;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN after CLOSE", c.name));
    end
    expect_state(c, 5, "with its FIN unacknowledged");
    abort_check(c, 1, "FIN_WAIT_1");

    // FIN_WAIT_2: the peer acknowledges the FIN and sends none of its own
    c = offloaded(0);
    install(c);
    c.p_hold = 1;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN after CLOSE", c.name));
    end
    env.peer.send_ack(c);
    idle_wait();
    expect_state(c, 6, "with its FIN acknowledged");
    abort_check(c, 1, "FIN_WAIT_2");

    // CLOSE_WAIT
    c = offloaded(1);
    install(c);
    c.p_want_fin = 1;
    start = cycle;
    while (!c.fin_reported) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not reported", c.name));
    end
    expect_state(c, 7, "after the peer's FIN");
    abort_check(c, 1, "CLOSE_WAIT");

    // SYN_RCVD: a simultaneous open whose SYN-ACK the peer holds back
    c = offloaded(1);
    o = op.track(c, 0);
    o.simultaneous = 1;
    o.hold_ack = 1;
    void'(op.connect(c, 0));
    start = cycle;
    while (!c.have_handle || !o.converted) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: no SYN-ACK after the crossing SYN", c.name));
    end
    expect_state(c, 3, "after the crossing SYN");
    abort_check(c, 1, "SYN_RCVD");

    // SYN_SENT: the peer ignores the SYN, and ABORT ends the attempt without a RST
    c = offloaded(0);
    o = op.track(c, 0);
    o.ignore_syns = 100;
    void'(op.connect(c, 0));
    start = cycle;
    while (!c.have_handle || o.syns == 0) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: no SYN after CONNECT", c.name));
    end
    expect_state(c, 2, "with its SYN unanswered");
    abort_check(c, 0, "SYN_SENT");

    env.final_checks(1);
    counts(aborts, aborts, 0, 0, 0);
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

// Keepalive probes used up with the peer silent: one RST at SND.NXT and STATE 2 with TIMEOUT, for RETRY[11:8] = 0
// to 3
class test_keepalive_rst extends bmj_close_test;
  longint idle = 200 * 480;
  longint interval = 100 * 480;
  longint late = 5 * 480;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  task silent_peer(int probes_due);
    bmj_conn c;
    bmj_cc_state st;
    bmj_frame rst;
    longint start, due, at;
    int probes = 0;
    longint last_probe = -1;
    int from;
    env.lite.write(REG_RETRY, 32'h3000 | (probes_due << 8) | 32'h6F);
    c = env.new_conn(0, 0, probes_due % 2, 1);
    template_apart(c);
    c.keepalive = 1;
    c.auto_run = 0;
    traffic(c, 0, 0);
    install(c);
    void'(env.host.send(c, 3000, 0));
    start = cycle;
    while (c.tx_completed < 3000) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: 3,000-byte SEND not completed", c.name));
    end
    idle_wait();

    c.p_hold = 1;
    c.aborting = 1;
    c.exempt = 1;
    c.expect_close_status = ST_TIMEOUT;
    st = env.peer.cc.state_of(c);
    env.peer.taker = c;
    env.peer.taken.delete();
    keep_entries(c.qp);
    from = c.b_frames.size();
    env.skip_max_us = 1000000;
    due = env.time_in_cycles(st.last_rx) + idle + probes_due * interval + 20 * 480;
    while (!c.closed) begin
      env.wait_cycles(16);
      if (env.time_in_cycles(cycle) > due + 40000)
        tb_fail($sformatf("%s: not closed with %0d keepalive probes, %0d cycles of time after the last was due", c.name,
                          probes_due, env.time_in_cycles(cycle) - due));
    end
    env.wait_cycles(5000);
    env.skip_max_us = 0;
    for (int k = from; k < c.b_frames.size(); k++)
      if (c.b_frames[k].probe) begin
        probes++;
        last_probe = c.b_frames[k].first_cycle;
      end
    if (probes != probes_due)
      tb_fail($sformatf("%s: %0d keepalive probes with RETRY[11:8] = %0d", c.name, probes, probes_due));
    rst = one_rst(c, off_to_seq(c.blk_isn, c.b_nxt_max), $sformatf("keepalive timeout after %0d probes", probes_due));
    due = probes_due == 0 ? env.time_in_cycles(st.last_rx) + idle : env.time_in_cycles(last_probe) + interval;
    if (rst != null) begin
      at = env.time_in_cycles(rst.first_cycle);
      tb_note($sformatf("%s: RST %0d cycles of time from the expiry that closes the connection", c.name, at - due));
      if (at < due - 480 || at > due + late)
        fault($sformatf("%s: RST at cycle %0d of time, the closing expiry is due at %0d", c.name, at, due));
    end
    if (find_entry(c.qp, 0, CQ_STATE, c.handle, -1, STATE_CLOSED) < 0)
      tb_fail($sformatf("%s: no closing STATE entry", c.name));
    env.peer.taker = null;
    env.host.qps[c.qp].keep_entries = 0;
  endtask

  virtual task body();
    env.host.n_qp_used = 1;
    env.max_cycles = 1500000;
    env.peer.keep_frames = 1;
    env.peer.cc.enabled = 1;
    env.bring_up();
    env.lite.write(REG_KEEPALIVE, 200);
    env.lite.write(REG_KEEPALIVE_INTVL, 100);
    for (int probes = 0; probes <= 3; probes++) silent_peer(probes);
    env.check_stat(STAT_CONN_TIMEOUT, 4, "connections closed because retries ran out");
    env.final_checks(1);
    report_faults();
  endtask
endclass

// The peer's FIN in host completions: the last RECV edge counts data bytes only, a buffer the FIN ends early is
// not complete, and STATE 1 follows the RECV entry that covers every byte before the FIN
class test_fin_recv extends bmj_close_test;
  localparam int CASE_BUDGET = 20000;
  int cases;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function bmj_conn fresh(bit ts);
    bmj_conn c = env.new_conn(0, 0, ts, 1);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  // The peer's stream ends at len, with the FIN sent by the test
  function void fin_sent(bmj_conn c, int len);
    c.p_target = len;
    c.p_nxt = len + 1;
    if (c.p_max < len + 1) c.p_max = len + 1;
    c.p_want_fin = 1;
    c.p_fin_sent = 1;
    c.p_rto_due = cycle + c.p_rto_cycles;
  endfunction

  task wait_fin(bmj_conn c, int len, string what);
    longint start = cycle;
    while (!c.fin_reported || c.rx_edge < len) begin
      env.wait_cycles(16);
      if (cycle - start > CASE_BUDGET)
        tb_fail($sformatf("%s: %s: FIN reported %0d, RECV edge %0d of %0d after %0d cycles", c.name, what, c.fin_reported,
                          c.rx_edge, len, CASE_BUDGET));
    end
    env.wait_cycles(2000);
  endtask

  // Every RECV entry up to the end of the stream, the last at len with the buffers it fills, before STATE 1
  function void check_order(bmj_conn c, int len, int bufs, string what);
    int at_fin = find_entry(c.qp, 0, CQ_STATE, c.handle, -1, STATE_PEER_CLOSED);
    int at_recv = -1;
    int unsigned last_edge = 0;
    int last_bufs = 0;
    foreach (env.host.qps[c.qp].entries[i]) begin
      bytes_t e = env.host.qps[c.qp].entries[i];
      int unsigned reported;
      if (e[0] != CQ_RECV || env.host.le32(e, 4) != c.handle) continue;
      reported = env.host.le32(e, 16) - c.peer_isn;
      if (reported > len)
        fault($sformatf("%s: %s: RECV edge RCV.NXT + %0d, the data ends at + %0d", c.name, what, reported, len));
      if (reported == len && at_recv < 0) at_recv = i;
      last_edge = reported;
      last_bufs = env.host.le32(e, 20);
    end
    if (at_recv < 0) fault($sformatf("%s: %s: no RECV entry at RCV.NXT + %0d (last at + %0d)", c.name, what, len, last_edge));
    if (last_bufs != bufs)
      fault($sformatf("%s: %s: RECV counts %0d buffers done, %0d are filled", c.name, what, last_bufs, bufs));
    if (at_fin < at_recv)
      fault($sformatf("%s: %s: STATE 1 is entry %0d, before the RECV entry %0d that reports RCV.NXT + %0d", c.name, what,
                        at_fin, at_recv, len));
    tb_note($sformatf("%s: %s: RECV at RCV.NXT + %0d in entry %0d, STATE 1 in entry %0d", c.name, what, len, at_recv,
                      at_fin));
  endfunction

  // Each case ends with ABORT, which completes a buffer the FIN left part filled with ABORTED. The
  // specification gives no completion for such a buffer at a CLOSE.
  task close(bmj_conn c);
    longint start = cycle;
    c.expect_close_status = ST_OK;
    env.host.simple(c, OP_ABORT);
    while (!c.closed) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: not closed after ABORT in CLOSE_WAIT", c.name));
    end
    env.host.qps[c.qp].keep_entries = 0;
  endtask

  task setup(bmj_conn c, int buffer);
    install(c);
    void'(env.host.post(c, buffer, 0));
    wait_posted(c);
    idle_wait();
    keep_entries(c.qp);
  endtask

  // Data and FIN in one segment
  task one_segment(int len, int buffer);
    bmj_conn c = fresh(len % 2);
    string what = $sformatf("%0d bytes and FIN in one segment into %0d bytes", len, buffer);
    setup(c, buffer);
    env.peer.send_seg(c, peer_segment(c, 0, len, TCP_FIN));
    fin_sent(c, len);
    wait_fin(c, len, what);
    check_order(c, len, len == buffer ? 1 : 0, what);
    close(c);
    cases++;
  endtask

  // Data, then the FIN alone in the next frame
  task fin_behind(int len, int buffer);
    bmj_conn c = fresh(1);
    string what = $sformatf("%0d bytes, then the FIN alone, into %0d bytes", len, buffer);
    setup(c, buffer);
    env.peer.send_seg(c, peer_segment(c, 0, len));
    env.peer.send_seg(c, peer_segment(c, len, 0, TCP_FIN));
    fin_sent(c, len);
    wait_fin(c, len, what);
    check_order(c, len, len == buffer ? 1 : 0, what);
    close(c);
    cases++;
  endtask

  // Data held out of order, then a segment that fills the hole; the FIN rides on the held data or on the filler
  task hole(bit fin_on_filler);
    bmj_conn c = fresh(0);
    string what = fin_on_filler ? "FIN on the segment that fills the hole below held data" :
        "FIN on held data, then the hole filled";
    setup(c, 4000);
    env.peer.send_seg(c, peer_segment(c, 600, 600, fin_on_filler ? 8'h00 : TCP_FIN));
    env.wait_cycles(400);
    if (fin_on_filler) env.peer.send_seg(c, peer_segment(c, 0, 1200, TCP_FIN));
    else env.peer.send_seg(c, peer_segment(c, 0, 600));
    fin_sent(c, 1200);
    wait_fin(c, 1200, what);
    check_order(c, 1200, 0, what);
    close(c);
    cases++;
  endtask

  // A FIN on the ACK that completes a passive open: STATE 3, then STATE 1, and no RECV edge past the FIN
  task passive();
    bmj_conn c;
    bmj_open o;
    bmj_cmd k;
    int at_open, at_fin;
    string what = "FIN on the ACK that completes a passive open";
    listen_ok(0, 0, 6600, 4, 1, 1, 0, 7, 1460, 1);
    c = fresh(1);
    set_local_port(c, 6600);
    o = op.expect_passive(c, 0, 1, 1, 0, 7, 1460);
    o.fin_on_ack = 1;
    keep_entries(0);
    open_passive(c);
    void'(env.host.post(c, 1000, 0));
    wait_fin(c, 0, what);
    wait_posted(c);
    env.wait_cycles(2000);
    at_open = find_entry(0, 0, CQ_STATE, c.handle, -1, STATE_ESTABLISHED);
    at_fin = find_entry(0, 0, CQ_STATE, c.handle, -1, STATE_PEER_CLOSED);
    if (at_open < 0 || at_fin < at_open)
      fault($sformatf("%s: %s: STATE 3 in entry %0d, STATE 1 in entry %0d", c.name, what, at_open, at_fin));
    foreach (env.host.qps[0].entries[i]) begin
      bytes_t e = env.host.qps[0].entries[i];
      if (e[0] == CQ_RECV && env.host.le32(e, 4) == c.handle && env.host.le32(e, 16) != c.peer_isn)
        fault($sformatf("%s: %s: RECV edge RCV.NXT + %0d with no data", c.name, what,
                          env.host.le32(e, 16) - c.peer_isn));
    end
    close(c);
    k = op.unlisten(0, 0, 6600, 1);
    wait_cmd(k, "UNLISTEN", 20000);
    cases++;
  endtask

  // +fin_case=N runs case N alone
  virtual task body();
    int only = -1;
    void'($value$plusargs("fin_case=%d", only));
    env.host.n_qp_used = 1;
    env.time_wait_us = tw_us;
    env.bring_up();
    if (only < 0 || only == 0) one_segment(600, 1000);
    if (only < 0 || only == 1) one_segment(999, 1000);
    if (only < 0 || only == 2) one_segment(1000, 1000);
    if (only < 0 || only == 3) one_segment(1, 4000);
    if (only < 0 || only == 4) one_segment(1400, 4000);
    if (only < 0 || only == 5) one_segment(rand_range(2, 1399), 4000);
    if (only < 0 || only == 6) fin_behind(600, 1000);
    if (only < 0 || only == 7) fin_behind(1, 4000);
    if (only < 0 || only == 8) fin_behind(1400, 4000);
    if (only < 0 || only == 9) hole(1);
    if (only < 0 || only == 10) hole(0);
    if (only < 0 || only == 11) passive();
    env.final_checks(1);
    counts(cases, cases, 0, 0, 0);
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

// More than 16 RAW_POST_RECV entries: the posts past 16 complete at once with RING_FULL and dispatch of every
// ring goes on; then exception frames fill the 16 posted buffers in posting order
class test_raw_post_limit extends bmj_close_test;
  localparam int RAW_LIMIT = 16;
  // Every entry ahead of the commands costs at most one fetch and one completion write under the memory model's
  // 200-cycle latency, so 62 entries take under 25,000 cycles
  localparam int CMD_BOUND = 30000;
  bit own_ring;
  int raw_qp = 1;

  function new(bmj_env env, string name, bit own_ring);
    super.new(env, name);
    this.own_ring = own_ring;
  endfunction

  function int refused(bmj_cmd posts[$]);
    int n = 0;
    foreach (posts[i]) if (posts[i].done && posts[i].status == ST_RING_FULL) n++;
    return n;
  endfunction

  function bmj_conn quiet_conn(int qp);
    bmj_conn c = env.new_conn(qp, 0, 1, 1);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  virtual task body();
    bmj_conn c0, c1;
    bmj_conn list[$];
    bmj_cmd posts[$];
    bmj_cmd stats;
    bytes_t frames[$];
    int n, post_qp;
    longint start;
    void'($value$plusargs("raw_qp=%d", raw_qp));
    if (own_ring) raw_qp = 1;
    env.host.n_qp_used = 2;
    env.host.raw_qp = raw_qp;
    env.bring_up();
    env.lite.write(REG_RAW_QP, raw_qp);
    c0 = quiet_conn(0);
    install(c0);
    list.push_back(c0);
    idle_wait();

    // the raw posts and their doorbell, with no exception frame on the wire
    post_qp = own_ring ? 1 : 0;
    n = rand_range(41, 60);
    if (own_ring) void'($value$plusargs("own_posts=%d", n));
    for (int i = 0; i < n; i++) posts.push_back(env.host.raw_post(post_qp, MAX_RX_FRAME, i < RAW_LIMIT ? ST_OK : ST_RING_FULL));
    if (!own_ring) env.wait_cycles(2000);

    // an OFFLOAD on queue pair 1 and a CONN_STATS on queue pair 0, both behind raw posts
    c1 = quiet_conn(1);
    list.push_back(c1);
    start = cycle;
    env.host.offload(c1);
    stats = env.host.conn_stats(c0, 1);
    while (!c1.have_handle || !stats.done || refused(posts) < n - RAW_LIMIT) begin
      env.wait_cycles(16);
      if (cycle - start > CMD_BOUND)
        tb_fail($sformatf({"%0d RAW_POST_RECV entries on QP %0d with RAW_QP %0d: OFFLOAD %0s, CONN_STATS %0s and %0d of ",
                           "%0d posts past %0d refused %0d cycles later"}, n, post_qp, raw_qp,
                          c1.have_handle ? "completed" : "not completed", stats.done ? "completed" : "not completed",
                          refused(posts), n - RAW_LIMIT, RAW_LIMIT, CMD_BOUND));
    end
    tb_note($sformatf("%0d raw posts on QP %0d: OFFLOAD and CONN_STATS completed %0d cycles after their submission", n,
                      post_qp, cycle - start));
    if (env.mem.read8(stats.rec_addr + 48) != 4)
      tb_fail($sformatf("%s: CONN_STATS state %0d, ESTABLISHED expected", c0.name, env.mem.read8(stats.rec_addr + 48)));
    foreach (posts[i]) begin
      if (i < RAW_LIMIT && posts[i].done)
        tb_fail($sformatf("RAW_POST_RECV %0d completed with no exception frame received", i));
    end

    // exception frames fill the posted buffers in posting order
    for (int i = 0; i < RAW_LIMIT && i < n; i++) begin
      frames.push_back(udp_frame(c0, 100 + 37 * i));
      void'(inject(frames[i], 3));
      env.wait_cycles(300);
    end
    start = cycle;
    while (env.host.raw_rx_done < frames.size()) begin
      env.wait_cycles(16);
      if (cycle - start > CMD_BOUND)
        tb_fail($sformatf("%0d of %0d exception frames delivered", env.host.raw_rx_done, frames.size()));
    end
    foreach (frames[i]) begin
      if (env.host.raw_rx_completed[i] != posts[i]) tb_fail($sformatf("raw buffer %0d of the ring completed out of order", i));
      for (int b = 0; b < frames[i].size(); b++)
        if (env.mem.read8(posts[i].raw.addr + b) != frames[i][b])
          tb_fail($sformatf("raw buffer %0d holds another frame than exception frame %0d", i, i));
    end
    env.check_stat(STAT_RX_EXC, frames.size(), "raw receive completions");
    env.check_stat(STAT_RX_EXC_DROP, 0, "exception frames dropped");
    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

function automatic bmj_test close_test(bmj_env env, string name);
  case (name)
    "abort_rst": begin
      test_abort_rst t = new(env, name);
      return t;
    end
    "keepalive_rst": begin
      test_keepalive_rst t = new(env, name);
      return t;
    end
    "fin_recv": begin
      test_fin_recv t = new(env, name);
      return t;
    end
    "raw_post_limit": begin
      test_raw_post_limit t = new(env, name, 0);
      return t;
    end
    "raw_post_own_ring": begin
      test_raw_post_limit t = new(env, name, 1);
      return t;
    end
    default: return null;
  endcase
endfunction

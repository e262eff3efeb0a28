// ABORT in each state a connection can be in

// One connection per case is brought into a state, shown by CONN_STATS, and aborted. ABORT completes with CMD OK
// and then STATE 2 with OK in every case. The wire must carry exactly one RST at SND.NXT in SYN_RCVD, ESTABLISHED,
// FIN_WAIT_1, FIN_WAIT_2 and CLOSE_WAIT, and nothing at all in CLOSING, LAST_ACK and TIME_WAIT (RFC 9293 section
// 3.10.5).
class test_abort_states extends bmj_close_test;
  // RTO_MIN, RTO_MAX, SYN_RTO and DELACK, so that every timer that sends a frame falls due within the watch
  localparam int TIMER_US = 20;
  localparam longint TIMER_CYCLES = longint'(TIMER_US) * 480;
  localparam longint WATCH_CYCLES = 3 * TIMER_CYCLES;
  int cases;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function bmj_conn offloaded(bit ts);
    bmj_conn c = env.new_conn(0, 0, ts, 1);
    template_apart(c);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  // Copies of the FIN, or of the SYN-ACK while the handshake is open, sent so far
  function int copies(bmj_conn c);
    bmj_open o = op.rec(c);
    return c.b_fins + (o != null ? o.syns : 0);
  endfunction

  // The ABORT of a case with a retransmission due goes out right after one, so that the next copy can never cross
  // it. The connection's frames are then watched for three timer periods after the closing entry.
  task abort_in(bmj_conn c, int state, bit rst_due, string what, bit after_copy = 0);
    int unsigned handle = c.handle;
    int unsigned snd_nxt;
    bmj_frame others[$];
    bmj_frame rsts[$];
    int at_cmd, at_state;
    longint start, copy_at;
    int sent;
    expect_state(c, state, {"in ", what});
    if (after_copy) begin
      sent = copies(c);
      start = cycle;
      while (copies(c) == sent) begin
        env.wait_cycles(4);
        if (cycle - start > 2 * TIMER_CYCLES)
          tb_fail($sformatf("%s: %s: nothing sent again %0d cycles after copy %0d, the timers are at %0d us", c.name,
                            what, cycle - start, sent, TIMER_US));
      end
      copy_at = cycle;
    end
    idle_wait();
    snd_nxt = off_to_seq(c.blk_isn, c.b_nxt_max);
    keep_entries(c.qp);
    env.peer.taker = c;
    env.peer.take_all = 1;
    env.peer.taken.delete();
    c.expect_close_status = ST_OK;
    if (after_copy && cycle - copy_at > TIMER_CYCLES / 2)
      tb_fail($sformatf("%s: %s: ABORT %0d cycles after the last retransmission, which lets the next one cross it",
                        c.name, what, cycle - copy_at));
    env.host.simple(c, OP_ABORT);
    start = cycle;
    while (!c.closed) begin
      env.wait_cycles(16);
      if (cycle - start > budget)
        tb_fail($sformatf("%s: %s: no closing STATE entry %0d cycles after ABORT", c.name, what, budget));
    end
    env.wait_cycles(WATCH_CYCLES);

    // frames on the wire
    foreach (env.peer.taken[i])
      if (env.peer.taken[i].seg.flags & TCP_RST) rsts.push_back(env.peer.taken[i]);
      else others.push_back(env.peer.taken[i]);
    if (!rst_due && env.peer.taken.size() != 0)
      fault($sformatf("%s: %s: %0d frames within %0d cycles of ABORT, none expected, the first at cycle %0d: %s",
                      c.name, what, env.peer.taken.size(), cycle - start, env.peer.taken[0].first_cycle,
                      env.peer.taken[0].seg.describe()));
    if (rst_due && others.size() != 0)
      fault($sformatf("%s: %s: %0d frames other than the RST after ABORT, the first at cycle %0d: %s", c.name, what,
                      others.size(), others[0].first_cycle, others[0].seg.describe()));
    if (rst_due) begin
      env.peer.taken = rsts;
      void'(one_rst(c, snd_nxt, what));
    end

    // completions
    at_cmd = find_entry(c.qp, 0, CQ_CMD, handle, OP_ABORT);
    at_state = find_entry(c.qp, 0, CQ_STATE, handle, -1, STATE_CLOSED);
    if (at_cmd < 0 || at_state < 0 || at_state < at_cmd)
      fault($sformatf("%s: %s: ABORT's CMD entry at %0d and the closing STATE entry at %0d, CMD first expected", c.name,
                      what, at_cmd, at_state));
    if (at_cmd >= 0 && env.host.qps[c.qp].entries[at_cmd][1] != ST_OK)
      fault($sformatf("%s: %s: ABORT's CMD entry with status 0x%02x", c.name, what,
                      env.host.qps[c.qp].entries[at_cmd][1]));
    if (at_state >= 0 && env.host.qps[c.qp].entries[at_state][1] != ST_OK)
      fault($sformatf("%s: %s: closing STATE entry with status 0x%02x", c.name, what,
                      env.host.qps[c.qp].entries[at_state][1]));

    env.peer.taker = null;
    env.peer.take_all = 0;
    env.peer.taken.delete();
    env.host.qps[c.qp].keep_entries = 0;
    cases++;
    tb_note($sformatf("%s: ABORT in %s done, %0d frames in the %0d cycles after it", c.name, what,
                      rsts.size() + others.size(), cycle - start));
  endtask

  task established();
    bmj_conn c = offloaded(1);
    install(c);
    idle_wait();
    abort_in(c, 4, 1, "ESTABLISHED");
  endtask

  // The peer holds back the ACK of the FIN
  task fin_wait_1();
    bmj_conn c = offloaded(0);
    longint start;
    install(c);
    c.p_hold = 1;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN at the peer after CLOSE", c.name));
    end
    abort_in(c, 5, 1, "FIN_WAIT_1", 1);
  endtask

  // The peer acknowledges the FIN and sends none of its own
  task fin_wait_2();
    bmj_conn c = offloaded(1);
    longint start;
    install(c);
    c.p_hold = 1;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN at the peer after CLOSE", c.name));
    end
    env.peer.send_ack(c);
    idle_wait();
    abort_in(c, 6, 1, "FIN_WAIT_2");
  endtask

  task close_wait();
    bmj_conn c = offloaded(0);
    longint start;
    install(c);
    c.p_want_fin = 1;
    start = cycle;
    while (!c.fin_reported) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not reported", c.name));
    end
    idle_wait();
    abort_in(c, 7, 1, "CLOSE_WAIT");
  endtask

  // A passive connection has no handle before it is established, so the host can only abort SYN_RCVD after a
  // simultaneous open. The peer holds back its SYN-ACK.
  task syn_rcvd();
    bmj_conn c = offloaded(1);
    bmj_open o = op.track(c, 0);
    longint start;
    o.simultaneous = 1;
    o.hold_ack = 1;
    void'(op.connect(c, 0));
    start = cycle;
    while (!c.have_handle || !o.converted) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: no SYN-ACK after the crossing SYN", c.name));
    end
    abort_in(c, 3, 1, "SYN_RCVD", 1);
  endtask

  // The FINs cross, our own is held on the link, and the peer never acknowledges it
  task closing();
    bmj_conn c = offloaded(0);
    longint start;
    install(c);
    idle_wait();
    env.link_out.delay = 8000;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.b_fin_sent) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN after CLOSE", c.name));
    end
    c.p_want_fin = 1;
    start = cycle;
    while (!c.p_fin_sent) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer sent no FIN", c.name));
    end
    c.p_hold = 1;
    if (c.p_fin_received) tb_fail($sformatf("%s: the FINs did not cross", c.name));
    start = cycle;
    while (!c.fin_reported) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not reported", c.name));
    end
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the block's FIN not at the peer", c.name));
    end
    env.link_out.delay = 0;
    abort_in(c, 8, 0, "CLOSING", 1);
  endtask

  // The peer closes first and holds back the ACK of our FIN
  task last_ack();
    bmj_conn c = offloaded(1);
    longint start;
    install(c);
    c.p_want_fin = 1;
    start = cycle;
    while (!c.fin_reported) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not reported", c.name));
    end
    idle_wait();
    c.p_hold = 1;
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.p_fin_received) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: no FIN at the peer after CLOSE", c.name));
    end
    abort_in(c, 9, 0, "LAST_ACK", 1);
  endtask

  // The peer acknowledges our FIN and sends its own
  task time_wait();
    bmj_conn c = offloaded(1);
    longint start;
    install(c);
    idle_wait();
    env.host.simple(c, OP_CLOSE);
    start = cycle;
    while (!c.fin_reported) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not reported", c.name));
    end
    start = cycle;
    while (c.b_ack_last != c.p_target + 1) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s: the peer's FIN not acknowledged", c.name));
    end
    idle_wait();
    abort_in(c, 10, 0, "TIME_WAIT");
  endtask

  // +abort_case=N runs case N alone
  virtual task body();
    int only = -1;
    void'($value$plusargs("abort_case=%d", only));
    env.host.n_qp_used = 1;
    env.max_cycles = 2000000;
    env.rto_min_us = TIMER_US;
    env.rto_max_us = TIMER_US;
    env.delack_us = TIMER_US;
    env.time_wait_us = 3000;
    env.bring_up();
    env.lite.write(REG_SYN_RTO, TIMER_US);
    if (only < 0 || only == 0) syn_rcvd();
    if (only < 0 || only == 1) established();
    if (only < 0 || only == 2) fin_wait_1();
    if (only < 0 || only == 3) fin_wait_2();
    if (only < 0 || only == 4) close_wait();
    if (only < 0 || only == 5) closing();
    if (only < 0 || only == 6) last_ack();
    if (only < 0 || only == 7) time_wait();
    env.final_checks(0);
    counts(cases, cases, 0, 0, 0);
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

function automatic bmj_test abort_test(bmj_env env, string name);
  case (name)
    "abort_states": begin
      test_abort_states t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

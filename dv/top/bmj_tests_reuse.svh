// Top-level tests of a tuple used again: TIME_WAIT reopened by a new SYN, spurious RTOs, ICMP errors and raw order

// A passive connection that the block closes first, so it sits in TIME_WAIT for the rest of the test
class bmj_reuse_test extends bmj_conn_test;
  localparam int PORT = 6700;
  localparam int ACCEPT_QP = 1;
  localparam int WSCALE = 6;
  bmj_conn old;
  bmj_open old_open;
  bmj_conn list[$];
  bit ipv6;
  bit ts;
  int mss;

  function new(bmj_env env, string name, bit ipv6, bit ts);
    super.new(env, name);
    this.ipv6 = ipv6;
    this.ts = ts;
    mss = ipv6 ? 1440 : 1460;
  endfunction

  // Sequence number after the old connection's FIN from the peer
  function int unsigned old_rcv_nxt();
    return off_to_seq(old.peer_isn, old.p_target + 1);
  endfunction

  task open_old(int tw_register_us);
    bmj_conn first[$];
    tw_us = tw_register_us;
    env.time_wait_us = tw_register_us;
    env.host.n_qp_used = 2;
    env.peer.keep_frames = 1;
    env.bring_up();
    listen_ok(ACCEPT_QP, ipv6, PORT, 4, ts, 1, 0, WSCALE, mss, 1);
    old = env.new_conn(ACCEPT_QP, ipv6, ts, 1);
    old.name = "old conn";
    set_local_port(old, PORT);
    old.send_max = 6000;
    old.post_max = 5000;
    traffic(old, 20000, 20000);
    first.push_back(old);
    old_open = op.expect_passive(old, ACCEPT_QP, ts, 1, 0, WSCALE, mss);
    old_open.peer_ts = ts;
    old_open.peer_wscale = 5;
    open_passive(old);
    negotiated(old, ts, 1, 0, 5, WSCALE, mss);
    env.wait_done(first, "data on the old connection");

    // the block closes first: FIN_WAIT, the peer's FIN, then TIME_WAIT
    begin
      longint start = cycle;
      old.expect_close_status = ST_OK;
      env.host.simple(old, OP_CLOSE);
      while (old_open.peer_fin_cycle < 0 || old.b_ack_last != old.p_target + 1 || !old.fin_reported) begin
        env.wait_cycles(16);
        if (cycle - start > budget)
          tb_fail($sformatf("%s: FIN exchange not over %0d cycles after CLOSE (FIN sent %0d, peer's FIN delivered %0d)",
                            old.name, cycle - start, old.b_fin_sent, old_open.peer_fin_cycle >= 0));
      end
    end
    idle_wait();
    old.p_hold = 1;
    expect_state(old, 10, "after the ACK of the peer's FIN");
    if (old_open.closed_cycle >= 0) tb_fail($sformatf("%s: closed before TIME_WAIT could be tested", old.name));
    // one TSval unit of the peer is 1 us, so the peer's clock is past TS.Recent from here on
    env.wait_cycles(1000);
    tb_note($sformatf("%s in TIME_WAIT: RCV.NXT %0d, TS.Recent %0d, peer's FIN delivered at cycle %0d", old.name,
                      old_rcv_nxt(), old.d_tsval_max, old_open.peer_fin_cycle));
  endtask

  // TIME_WAIT goes on and ends at its time from the last FIN received, with its STATE entry
  task expect_time_wait_end();
    longint tw = longint'(tw_us) * 480;
    while (old_open.closed_cycle < 0) begin
      env.wait_cycles(64);
      if (cycle - old_open.peer_fin_cycle > tw + budget)
        tb_fail($sformatf("%s: not closed %0d cycles after the peer's FIN, TIME_WAIT is %0d cycles", old.name,
                          cycle - old_open.peer_fin_cycle, tw));
    end
    if (old_open.closed_cycle - old_open.peer_fin_cycle < tw - 480 ||
        old_open.closed_cycle - old_open.peer_fin_cycle > tw + 480 + 4000)
      tb_fail($sformatf("%s: closed %0d cycles after the peer's FIN, TIME_WAIT is %0d us (%0d cycles)", old.name,
                        old_open.closed_cycle - old_open.peer_fin_cycle, tw_us, tw));
    if (old_open.closed_status != ST_OK)
      tb_fail($sformatf("%s: TIME_WAIT ended with status 0x%02x", old.name, old_open.closed_status));
  endtask

  task remove_listener();
    bmj_cmd k = op.unlisten(ACCEPT_QP, ipv6, PORT, 1);
    wait_cmd(k, "UNLISTEN", 20000);
    if (k.status != ST_OK) tb_fail($sformatf("UNLISTEN of port %0d completed with status 0x%02x", PORT, k.status));
  endtask

  task expect_reopened(longint n);
    string errors[$];
    env.compare_stat(STAT_TW_REOPENED, n, "TIME_WAIT connections reopened", errors);
    if (errors.size() > 0) tb_fail(errors[0]);
  endtask

  // Nothing leaves the block for the given cycles
  task expect_silence(longint cycles, string what);
    longint frames = env.tx_frames;
    env.wait_cycles(cycles);
    if (env.tx_frames != frames) tb_fail($sformatf("%0d frames sent in answer to %s", env.tx_frames - frames, what));
  endtask
endclass

// A new SYN on the tuple of a TIME_WAIT connection with a listener: the old connection ends with OK, and the SYN
// opens a new one with a new handle. With timestamps the SYN's TSval is above TS.Recent and its sequence number
// below RCV.NXT, so only the TSval makes it new; without timestamps the sequence number is above RCV.NXT.
class test_tw_reuse extends bmj_reuse_test;
  function new(bmj_env env, string name, bit ipv6, bit ts);
    super.new(env, name, ipv6, ts);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_open o;
    longint syn_at;
    open_old(1000000);

    // the peer reconnects from the same port
    env.next_pcaps();
    c = env.new_conn(ACCEPT_QP, ipv6, ts, 1);
    c.name = "new conn";
    op.take_tuple(old, c);
    c.send_max = 6000;
    c.post_max = 5000;
    traffic(c, 30000, 30000);
    list.push_back(c);
    o = op.expect_passive(c, ACCEPT_QP, ts, 1, 0, WSCALE, mss);
    o.peer_ts = ts;
    o.peer_wscale = 3;
    if (ts) begin
      o.peer_syn_tsval = env.peer.tsclock();
      if (int'(o.peer_syn_tsval - old.d_tsval_max) <= 0)
        tb_fail($sformatf("peer clock %0d not past TS.Recent %0d", o.peer_syn_tsval, old.d_tsval_max));
      o.peer_iss = old_rcv_nxt() - 32'd100000;
    end else begin
      o.peer_iss = old_rcv_nxt() + 32'd1000000;
    end
    tb_note($sformatf("new SYN: sequence %0d, TSval %0d", o.peer_iss, o.peer_syn_tsval));
    syn_at = cycle;
    open_passive(c);
    negotiated(c, ts, 1, 0, 3, WSCALE, mss);

    // the old connection ended at the SYN, before the new one was reported
    if (old_open.closed_cycle < 0) tb_fail($sformatf("%s: no closing STATE entry after the new SYN", old.name));
    if (old_open.closed_status != ST_OK)
      tb_fail($sformatf("%s: closed with status 0x%02x after the new SYN, expected OK", old.name, old_open.closed_status));
    if (old_open.closed_cycle < syn_at || old_open.closed_cycle - syn_at > 6000)
      tb_fail($sformatf("%s: closed %0d cycles after the new SYN was sent", old.name, old_open.closed_cycle - syn_at));
    if (old_open.closed_cycle > o.established_cycle)
      tb_fail($sformatf("%s: closing STATE entry after the new connection's established one", old.name));
    if (o.syns != 1) tb_fail($sformatf("%s: %0d SYN-ACKs for one SYN", c.name, o.syns));
    if (c.handle == old.handle) tb_fail($sformatf("%s: new connection took the old handle 0x%0h", c.name, c.handle));
    tb_note($sformatf("handles: old 0x%0h, new 0x%0h", old.handle, c.handle));

    env.wait_done(list, "data on the new connection");
    close_peer_first(c);
    remove_listener();
    env.final_checks(1);
    counts(2, 2, 0, 0, 0);
    expect_reopened(1);
    env.tshark_checks(0);
  endtask
endclass

// SYNs that are not new, with the listener in place: no answer, and TIME_WAIT ends at its time
class test_tw_reuse_old extends bmj_reuse_test;
  function new(bmj_env env, string name);
    super.new(env, name, 0, 1);
  endfunction

  virtual task body();
    int unsigned ts_recent;
    open_old(300);
    ts_recent = old.d_tsval_max;

    // TSval equal to TS.Recent and the sequence number at RCV.NXT
    op.send_syn_on(old, old_rcv_nxt(), 1, ts_recent);
    expect_silence(4000, "a SYN with TSval equal to TS.Recent at RCV.NXT");
    expect_state(old, 10, "after a SYN that is not new");

    // TSval below TS.Recent and the sequence number below RCV.NXT
    op.send_syn_on(old, old_rcv_nxt() - 32'd5000, 1, ts_recent - 1);
    expect_silence(4000, "a SYN with TSval below TS.Recent");
    if (old_open.closed_cycle >= 0) tb_fail($sformatf("%s: closed by a SYN that is not new", old.name));

    expect_time_wait_end();
    remove_listener();
    env.final_checks(1);
    counts(1, 1, 0, 0, 0);
    expect_reopened(0);
    env.tshark_checks(0);
  endtask
endclass

// A new SYN with the listener removed: an ACK from TIME_WAIT, which goes on and ends at its time
class test_tw_reuse_no_listener extends bmj_reuse_test;
  function new(bmj_env env, string name);
    super.new(env, name, 0, 1);
  endfunction

  virtual task body();
    int segs, frames;
    longint start;
    bmj_frame f;
    open_old(300);
    remove_listener();
    env.wait_cycles(500);
    segs = old.b_frames.size();
    op.send_syn_on(old, old_rcv_nxt() + 32'd1000000, 1, env.peer.tsclock());
    start = cycle;
    while (old.b_frames.size() == segs) begin
      env.wait_cycles(4);
      if (cycle - start > 4000) tb_fail($sformatf("%s: new SYN in TIME_WAIT without a listener not answered", old.name));
    end
    f = old.b_frames[segs];
    if (f.seg.flags != TCP_ACK || f.seg.payload_len() != 0)
      tb_fail($sformatf("%s: answer to the new SYN is not a pure ACK: %s", old.name, f.seg.describe()));
    if (f.seg.seq != off_to_seq(old.blk_isn, old.tx_submitted + 1) || f.seg.ack != old_rcv_nxt())
      tb_fail($sformatf("%s: ACK from TIME_WAIT with sequence %0d and ACK %0d, expected %0d and %0d", old.name, f.seg.seq,
                        f.seg.ack, off_to_seq(old.blk_isn, old.tx_submitted + 1), old_rcv_nxt()));
    frames = old.b_frames.size();
    expect_silence(4000, "the ACK from TIME_WAIT");
    if (old.b_frames.size() != frames) tb_fail($sformatf("%s: more than one answer to the new SYN", old.name));
    expect_state(old, 10, "after a new SYN with no listener");
    expect_time_wait_end();
    env.final_checks(1);
    counts(1, 1, 0, 0, 0);
    expect_reopened(0);
    env.tshark_checks(0);
  endtask
endclass

function automatic bmj_test reuse_test(bmj_env env, string name);
  case (name)
    "tw_reuse_ts": begin
      test_tw_reuse t = new(env, name, 0, 1);
      return t;
    end
    "tw_reuse_seq": begin
      test_tw_reuse t = new(env, name, 0, 0);
      return t;
    end
    "tw_reuse_ipv6": begin
      test_tw_reuse t = new(env, name, 1, 1);
      return t;
    end
    "tw_reuse_old": begin
      test_tw_reuse_old t = new(env, name);
      return t;
    end
    "tw_reuse_no_listener": begin
      test_tw_reuse_no_listener t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

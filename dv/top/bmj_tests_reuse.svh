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
  longint old_tx = 20000;
  int old_send_max = 6000;
  longint old_syn_at;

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
    old.send_max = old_send_max;
    old.post_max = 5000;
    traffic(old, old_tx, 20000);
    first.push_back(old);
    old_open = op.expect_passive(old, ACCEPT_QP, ts, 1, 0, WSCALE, mss);
    old_open.peer_ts = ts;
    old_open.peer_wscale = 5;
    old_syn_at = cycle;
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
    int seen = old.b_frames.size();
    env.wait_cycles(cycles);
    if (env.tx_frames != frames)
      tb_fail($sformatf("%0d frames sent in answer to %s, the first %s", env.tx_frames - frames, what,
                        old.b_frames.size() > seen ? old.b_frames[seen].seg.describe() : "not on the old tuple"));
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

// A flight of eight segments whose ACKs come only after the RTO has sent SND.UNA again. Mode 0: the ACKs are
// held on the link and then released one at a time, so the first ACK of new data echoes an original TSval and
// the RTO is undone. Mode 1: the original flight is lost, so the first ACK echoes the retransmission and the RTO
// stands. Mode 2: held ACKs as in mode 0 without timestamps, so the RTO stands.
class test_rto_spurious extends bmj_conn_test;
  localparam int FLIGHT = 8;
  localparam int GAP = 2000;
  int mode;

  function new(bmj_env env, string name, int mode);
    super.new(env, name);
    this.mode = mode;
  endfunction

  // The congestion window field of a CONN_STATS record
  task read_cwnd(bmj_conn c, output longint cwnd, output longint rtx);
    bmj_cmd k = env.host.conn_stats(c, 1);
    wait_cmd(k, "CONN_STATS", 20000);
    cwnd = {env.mem.read8(k.rec_addr + 47), env.mem.read8(k.rec_addr + 46), env.mem.read8(k.rec_addr + 45),
            env.mem.read8(k.rec_addr + 44)};
    rtx = {env.mem.read8(k.rec_addr + 35), env.mem.read8(k.rec_addr + 34), env.mem.read8(k.rec_addr + 33),
           env.mem.read8(k.rec_addr + 32)};
  endtask

  task expect_counts(longint rtos, longint undone);
    string errors[$];
    env.compare_stat(STAT_RTO, rtos, "retransmission timeouts", errors);
    env.compare_stat(STAT_RTO_UNDONE, undone, "spurious RTOs undone", errors);
    foreach (errors[i]) tb_note(errors[i]);
    if (errors.size() > 0) tb_fail($sformatf("%0d RTO counters differ", errors.size()));
  endtask

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bit ts = mode != 2;
    longint smss, una0, flight_end, start, start_at, rtx_at, cwnd, rtx_rec, undo_cwnd, rto_bound, una;
    longint rtx_before_ack = -1;
    int unsigned orig_tsval_max, rtx_tsval;
    int frames0, steps0;
    bit decided;
    env.host.n_qp_used = 1;
    env.rto_min_us = 20;
    env.rto_max_us = 3000;
    env.max_cycles = 4000000;
    env.time_wait_us = tw_us;
    env.peer.keep_frames = 1;
    // the peer acknowledges every segment, even with its ACKs held on the link
    env.peer.queue_depth = 256;
    env.bring_up();
    c = env.new_conn(0, 0, ts, 1);
    c.send_max = 8000;
    c.post_max = 8000;
    traffic(c, 30000, 10000);
    list.push_back(c);
    install(c);
    void'(follow(c));
    env.wait_done(list, "warm-up data");
    idle_wait();
    smss = c.seg_limit();
    una0 = c.d_ack_max;
    flight_end = una0 + FLIGHT * smss;
    if (env.peer.total_rtx_segs != 0) tb_fail("retransmissions during the warm-up on a clean link");

    // the flight, with its ACKs held or its segments lost
    frames0 = c.b_frames.size();
    if (mode == 1) env.link_out.drop_ppm = 1000000;
    else env.link_in.hold = 1;
    c.send_min = FLIGHT * int'(smss);
    c.send_max = FLIGHT * int'(smss);
    c.tx_target = flight_end;
    env.host.poke(c);
    start = cycle;
    while (c.b_nxt_max < flight_end || mode != 1 && c.p_rcv.front < flight_end) begin
      env.wait_cycles(1);
      if (cycle - start > 40000) tb_fail($sformatf("%s: flight of %0d segments not sent in 40,000 cycles", c.name, FLIGHT));
    end
    env.link_out.drop_ppm = 0;
    orig_tsval_max = 0;
    for (int k = frames0; k < c.b_frames.size(); k++)
      if (c.b_frames[k].seg.payload_len() > 0) orig_tsval_max = c.b_frames[k].seg.tsval;
    tb_note($sformatf("%s: flight %0d..%0d sent, last original TSval %0d", c.name, una0, flight_end, orig_tsval_max));

    // the RTO sends SND.UNA again. The time input skips the idle wait for it, and nothing after it, because the
    // held ACKs must reach the block well before the doubled RTO.
    start = cycle;
    start_at = env.time_in_cycles(cycle);
    env.skip_max_us = 1000000;
    while (env.peer.total_rtx_segs == 0) begin
      env.wait_cycles(16);
      if (env.time_in_cycles(cycle) - start_at > 3000 * 480 + 40000)
        tb_fail($sformatf("%s: no RTO %0d cycles of time after the flight", c.name, env.time_in_cycles(cycle) - start_at));
    end
    env.skip_max_us = 0;
    begin
      bmj_frame f;
      longint off;
      for (int k = frames0; k < c.b_frames.size() && f == null; k++)
        if (c.b_frames[k].seg.payload_len() > 0 && seq_to_off(una0, c.blk_isn, c.b_frames[k].seg.seq) < flight_end &&
            c.b_frames[k].first_cycle > start)
          f = c.b_frames[k];
      if (f == null) tb_fail($sformatf("%s: retransmission counted but not found among the frames", c.name));
      off = seq_to_off(una0, c.blk_isn, f.seg.seq);
      if (off != una0 || f.seg.payload_len() > smss)
        tb_fail($sformatf("%s: first retransmission of %0d bytes at %0d, SND.UNA is %0d", c.name, f.seg.payload_len(), off, una0));
      rtx_tsval = f.seg.tsval;
      rtx_at = env.time_in_cycles(f.first_cycle);
    end
    tb_note($sformatf("%s: RTO %0d cycles after the flight, retransmission TSval %0d", c.name, rtx_at - start_at, rtx_tsval));
    if (ts && int'(rtx_tsval - orig_tsval_max) <= 0)
      tb_fail($sformatf("%s: retransmission TSval %0d in the unit of the original flight (%0d)", c.name, rtx_tsval,
                        orig_tsval_max));
    steps0 = c.d_ack_steps.size();
    env.wait_cycles(GAP);
    if (mode != 1 && env.peer.total_rtx_segs != 1)
      tb_fail($sformatf("%s: %0d retransmissions before any ACK, cwnd after an RTO is one SMSS", c.name,
                        env.peer.total_rtx_segs));

    // the held ACKs reach the block one at a time; the specification's undo and the RTO bound follow them
    una = una0;
    decided = 0;
    undo_cwnd = 0;
    if (mode != 1) begin
      bmj_frame f;
      env.link_in.hold = 0;
      while ((f = env.link_in.release_one()) != null) begin
        longint a = seq_to_off(una, c.blk_isn, f.seg.ack);
        if (a > una) begin
          longint acked = a - una;
          if (!decided) begin
            decided = 1;
            rtx_before_ack = env.peer.total_rtx_segs;
            if (ts && int'(f.seg.tsecr - rtx_tsval) >= 0)
              tb_fail($sformatf("%s: the first held ACK of new data echoes %0d, not an original TSval", c.name, f.seg.tsecr));
            undo_cwnd = flight_end - a + (acked < 10 * smss ? acked : 10 * smss);
            tb_note($sformatf("%s: first ACK of new data acknowledges %0d bytes and echoes TSval %0d", c.name, acked,
                              f.seg.tsecr));
          end else begin
            undo_cwnd += acked < 2 * smss ? acked : 2 * smss;
          end
          una = a;
        end
        env.wait_cycles(GAP);
      end
    end else begin
      start = cycle;
      while (c.p_rcv.front < flight_end) begin
        env.wait_cycles(16);
        if (cycle - start > 200000)
          tb_fail($sformatf("%s: lost flight not sent again within 200,000 cycles of the RTO (peer has %0d of %0d)",
                            c.name, c.p_rcv.front - una0, flight_end - una0));
      end
      rtx_before_ack = 1;
    end
    idle_wait();

    // after the RTO, cwnd is one SMSS and grows by at most 2 SMSS for each ACK of new data
    rto_bound = smss;
    for (int k = steps0; k < c.d_ack_steps.size(); k++)
      rto_bound += c.d_ack_steps[k] < 2 * smss ? c.d_ack_steps[k] : 2 * smss;
    read_cwnd(c, cwnd, rtx_rec);
    tb_note($sformatf("%s: cwnd %0d after the ACKs (undo gives %0d, a standing RTO at most %0d), %0d retransmissions", c.name,
                      cwnd, undo_cwnd, rto_bound, env.peer.total_rtx_segs));
    if (c.d_ack_max != flight_end) tb_fail($sformatf("%s: flight acknowledged up to %0d of %0d", c.name, c.d_ack_max, flight_end));
    if (mode == 0) begin
      if (env.peer.total_rtx_segs != 1)
        tb_fail($sformatf("%s: %0d segments sent again after the spurious RTO was undone, only SND.UNA expected", c.name,
                          env.peer.total_rtx_segs - 1));
      if (cwnd != undo_cwnd) tb_fail($sformatf("%s: cwnd %0d after the undo, expected %0d", c.name, cwnd, undo_cwnd));
      if (rtx_rec != 1) tb_fail($sformatf("%s: CONN_STATS counts %0d retransmissions, expected 1", c.name, rtx_rec));
      expect_counts(1, 1);
    end else begin
      if (env.peer.total_rtx_segs <= rtx_before_ack)
        tb_fail($sformatf("%s: nothing more of the old flight sent again after the first ACK, the RTO must stand", c.name));
      if (cwnd > rto_bound) tb_fail($sformatf("%s: cwnd %0d after a standing RTO, at most %0d", c.name, cwnd, rto_bound));
      expect_counts(1, 0);
    end

    // the connection carries on both ways and closes
    c.send_min = 1;
    c.send_max = 8000;
    traffic(c, flight_end + 20000, c.rx_target + 10000);
    env.host.poke(c);
    env.wait_done(list, "data after the RTO");
    close_host_first(c);
    env.final_checks(0);
    if (mode == 0 && env.peer.total_rtx_segs != 1)
      tb_fail($sformatf("%0d retransmissions in the test, only the spurious RTO's expected", env.peer.total_rtx_segs));
    expect_counts(1, mode == 0 ? 1 : 0);
    counts(1, 1, 0, 0, 0);
    env.peer.cc.report();
    env.tshark_checks(0);
  endtask
endclass

// ICMP fragmentation-needed and ICMPv6 packet-too-big quoting a live connection's own segment: delivered on the
// raw receive queue with reason 2, and the connection goes on as before with its full segment size
class test_icmp_live_tuple extends bmj_test;
  localparam int ICMP_MTU4 = 1000;
  localparam int ICMP_MTU6 = 1280;
  byte unsigned router4[4] = '{10, 9, 9, 1};
  byte unsigned router6[16] = '{8'hFD, 8'h00, 8'h00, 8'h09, 8'h00, 8'h00, 8'h00, 8'h00,
                                8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01};

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // The newest data segment the block sent on c, as the frame the router quotes
  function bmj_frame last_data(bmj_conn c);
    for (int k = c.b_frames.size() - 1; k >= 0; k--) if (c.b_frames[k].seg.payload_len() > 0) return c.b_frames[k];
    tb_fail($sformatf("%s: no data segment to quote", c.name));
    return null;
  endfunction

  // Type 3 code 4 with the next-hop MTU, quoting the IP header and 8 bytes of the TCP header (RFC 792, RFC 1191)
  function bytes_t frag_needed(bmj_conn c, bmj_frame quoted);
    bytes_t d;
    int total;
    shortint unsigned sum;
    foreach (env.local_mac[i]) d.push_back(env.local_mac[i]);
    foreach (c.peer_mac[i]) d.push_back(c.peer_mac[i]);
    d.push_back(8'h08);
    d.push_back(8'h00);
    total = 20 + 8 + 28;
    d.push_back(8'h45);
    d.push_back(8'hC0);
    d.push_back(8'(total >> 8));
    d.push_back(8'(total));
    d.push_back(8'($urandom));
    d.push_back(8'($urandom));
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'd255);
    d.push_back(8'd1);
    d.push_back(8'h00);
    d.push_back(8'h00);
    foreach (router4[i]) d.push_back(router4[i]);
    foreach (env.local_ip4[i]) d.push_back(env.local_ip4[i]);
    {d[24], d[25]} = csum_fold(csum_add(0, d, 14, 34));
    d.push_back(8'd3);
    d.push_back(8'd4);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'(ICMP_MTU4 >> 8));
    d.push_back(8'(ICMP_MTU4));
    for (int i = 14; i < 14 + 28; i++) d.push_back(quoted.data[i]);
    {d[36], d[37]} = csum_fold(csum_add(0, d, 34, d.size()));
    while (d.size() < 60) d.push_back(8'h00);
    return d;
  endfunction

  // Type 2 code 0 with the MTU, quoting as much of the segment as fits in 1,280 bytes (RFC 4443 section 3.2)
  function bytes_t packet_too_big(bmj_conn c, bmj_frame quoted);
    bytes_t d;
    int quote = quoted.data.size() - 14;
    int plen;
    int unsigned sum = 0;
    if (quote > ICMP_MTU6 - 48) quote = ICMP_MTU6 - 48;
    plen = 8 + quote;
    foreach (env.local_mac[i]) d.push_back(env.local_mac[i]);
    foreach (c.peer_mac[i]) d.push_back(c.peer_mac[i]);
    d.push_back(8'h86);
    d.push_back(8'hDD);
    d.push_back(8'h60);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'(plen >> 8));
    d.push_back(8'(plen));
    d.push_back(8'd58);
    d.push_back(8'd255);
    foreach (router6[i]) d.push_back(router6[i]);
    foreach (env.local_ip6[i]) d.push_back(env.local_ip6[i]);
    d.push_back(8'd2);
    d.push_back(8'd0);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'(ICMP_MTU6 >> 24));
    d.push_back(8'(ICMP_MTU6 >> 16));
    d.push_back(8'(ICMP_MTU6 >> 8));
    d.push_back(8'(ICMP_MTU6));
    for (int i = 14; i < 14 + quote; i++) d.push_back(quoted.data[i]);
    // pseudo header: addresses, upper-layer length and next header 58
    sum = csum_add(0, d, 22, 54);
    sum += plen;
    sum += 58;
    sum = csum_add(sum, d, 54, d.size());
    {d[56], d[57]} = csum_fold(sum);
    return d;
  endfunction

  // Largest payload of the data segments c sent from frame index from on
  function int largest_segment(bmj_conn c, int from);
    int best = 0;
    for (int k = from; k < c.b_frames.size(); k++)
      if (c.b_frames[k].seg.payload_len() > best) best = c.b_frames[k].seg.payload_len();
    return best;
  endfunction

  virtual task body();
    bmj_conn c4, c6;
    bmj_conn list[$];
    int from4, from6;
    longint start;
    env.host.n_qp_used = 2;
    env.host.raw_qp = 0;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 0);
    c4 = env.new_conn(0, 0, 1, 1);
    c6 = env.new_conn(1, 1, 1, 1);
    c4.send_min = 4000;
    c6.send_min = 4000;
    traffic(c4, 400000, 200000);
    traffic(c6, 400000, 200000);
    list.push_back(c4);
    list.push_back(c6);
    install_all(list);
    for (int i = 0; i < 4; i++) void'(env.host.raw_post(0, 1536));
    while (c4.p_rcv.front < 60000 || c6.p_rcv.front < 60000) env.wait_cycles(64);

    // each ICMP error quotes the newest data segment of its connection
    begin
      bytes_t f4 = frag_needed(c4, last_data(c4));
      bytes_t f6 = packet_too_big(c6, last_data(c6));
      from4 = c4.b_frames.size();
      from6 = c6.b_frames.size();
      void'(inject(f4, 2));
      env.wait_cycles(rand_range(50, 400));
      void'(inject(f6, 2));
    end
    start = cycle;
    while (env.host.raw_rx_done < 2) begin
      env.wait_cycles(64);
      if (cycle - start > 40000) tb_fail($sformatf("%0d of 2 ICMP errors delivered on the raw receive queue", env.host.raw_rx_done));
    end

    // the connections go on unchanged: every byte both ways, no RST, full-size segments
    env.wait_done(list, "data after the ICMP errors");
    if (largest_segment(c4, from4) != int'(c4.seg_limit()))
      tb_fail($sformatf("%s: largest segment after fragmentation-needed is %0d bytes, the segment size is %0d", c4.name,
                        largest_segment(c4, from4), c4.seg_limit()));
    if (largest_segment(c6, from6) != int'(c6.seg_limit()))
      tb_fail($sformatf("%s: largest segment after packet-too-big is %0d bytes, the segment size is %0d", c6.name,
                        largest_segment(c6, from6), c6.seg_limit()));
    if (!c4.live || !c6.live || c4.closed || c6.closed) tb_fail("a connection closed after an ICMP error");
    close_all(list);
    env.final_checks(1);
    env.check_stat(STAT_RX_EXC, 2, "raw receive completions");
    env.check_stat(STAT_RX_EXC_DROP, 0, "exception frames dropped");
    env.check_stat(STAT_EXC_BASE + 2, 2, "reason 2");
    env.check_stat(STAT_RX_RST_SENT, 0, "stateless RSTs sent");
    env.check_stat(STAT_CONN_RESET, 0, "connections reset");
    env.check_stat(STAT_CONN_CLOSED, 2, "connections closed");
    // tshark also checks the TCP checksum of the segment quoted in the packet-too-big, which is cut short there
    env.tshark_checks(1);
  endtask
endclass

// Raw frames from one submission ring among full-rate offloaded traffic both ways: they leave in submission order
// and byte for byte as written (a UDP checksum that is deliberately wrong included), and their completions come
// on RAW_QP in the same order, each after its frame's last beat
class test_raw_order extends bmj_test;
  localparam int RAW_RING = 1;
  localparam int BURST = 6;
  bmj_cmd submitted[$];
  bit raw_run = 1;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // IPv4 UDP from the block's address to the peer, numbered in its payload, with its checksum off by a constant
  function bytes_t raw_udp(bmj_conn c, int len, int id);
    bytes_t d;
    int unsigned sum;
    shortint unsigned udp_len = 16'(len - 34);
    shortint unsigned good;
    foreach (c.peer_mac[i]) d.push_back(c.peer_mac[i]);
    foreach (env.local_mac[i]) d.push_back(env.local_mac[i]);
    d.push_back(8'h08);
    d.push_back(8'h00);
    d.push_back(8'h45);
    d.push_back(8'h00);
    d.push_back(8'((len - 14) >> 8));
    d.push_back(8'(len - 14));
    d.push_back(8'(id >> 8));
    d.push_back(8'(id));
    d.push_back(8'h40);
    d.push_back(8'h00);
    d.push_back(8'd64);
    d.push_back(8'd17);
    d.push_back(8'h00);
    d.push_back(8'h00);
    for (int i = 0; i < 4; i++) d.push_back(env.local_ip4[i]);
    for (int i = 0; i < 4; i++) d.push_back(c.peer_ip[i]);
    {d[24], d[25]} = csum_fold(csum_add(0, d, 14, 34));
    d.push_back(8'h13);
    d.push_back(8'h89);
    d.push_back(8'h13);
    d.push_back(8'h89);
    d.push_back(udp_len[15:8]);
    d.push_back(udp_len[7:0]);
    d.push_back(8'h00);
    d.push_back(8'h00);
    d.push_back(8'(id >> 8));
    d.push_back(8'(id));
    while (d.size() < len) d.push_back(8'($urandom));
    sum = csum_add(0, d, 26, 34) + 17 + udp_len;
    sum = csum_add(sum, d, 34, d.size());
    good = csum_fold(sum);
    {d[40], d[41]} = good ^ 16'h5A5A;
    return d;
  endfunction

  function int place(bmj_cmd order[$], bmj_cmd k);
    foreach (order[i]) if (order[i] == k) return i;
    return -1;
  endfunction

  task raw_bursts(bmj_conn list[$]);
    int id = 0;
    while (raw_run) begin
      int n = rand_range(1, BURST);
      for (int i = 0; i < n; i++) begin
        bmj_conn c = list[$urandom % list.size()];
        submitted.push_back(env.host.raw_send(RAW_RING, raw_udp(c, rand_range(60, 1518), id)));
        id++;
      end
      env.wait_cycles(rand_range(200, 3000));
    end
  endtask

  virtual task body();
    bmj_conn list[$];
    longint start;
    env.host.n_qp_used = 2;
    env.host.raw_qp = 0;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 0);
    for (int i = 0; i < 4; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 3, 1, i % 2 == 0);
      traffic(c, 500000, 500000);
      list.push_back(c);
    end
    install_all(list);
    fork
      raw_bursts(list);
    join_none
    env.wait_done(list, "data with raw frames");
    raw_run = 0;
    start = cycle;
    while (env.host.raw_tx_cmds.size() > 0 || env.host.raw_tx_done < submitted.size()) begin
      env.wait_cycles(64);
      if (cycle - start > 100000)
        tb_fail($sformatf("%0d of %0d RAW_SENDs completed", env.host.raw_tx_done, submitted.size()));
    end
    env.wait_quiet(400);
    tb_note($sformatf("%0d raw frames from QP %0d among %0d offloaded frames sent", submitted.size(), RAW_RING,
                      env.tx_frames - submitted.size()));
    if (submitted.size() < 50) tb_fail($sformatf("only %0d raw frames sent; lengthen the test", submitted.size()));
    if (env.host.raw_tx_left.size() != submitted.size())
      tb_fail($sformatf("%0d of %0d raw frames left as written", env.host.raw_tx_left.size(), submitted.size()));
    foreach (submitted[i]) begin
      if (env.host.raw_tx_left[i] != submitted[i])
        tb_fail($sformatf("raw frame %0d of the ring left in place %0d of the wire order", i,
                          place(env.host.raw_tx_left, submitted[i])));
      if (env.host.raw_tx_completed[i] != submitted[i])
        tb_fail($sformatf("RAW_SEND %0d of the ring completed in place %0d", i,
                          place(env.host.raw_tx_completed, submitted[i])));
    end
    if (env.host.raw_tx_on_raw_qp != submitted.size())
      tb_fail($sformatf("%0d of %0d RAW_SEND completions of QP %0d on RAW_QP", env.host.raw_tx_on_raw_qp, submitted.size(),
                        RAW_RING));
    env.check_stat(STAT_TX_RAW, submitted.size(), "raw frames transmitted");
    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// The block's clock follows the time input, which starts at 75 s and steps forward by 3 s between two passive
// opens of one tuple, the first closed and gone before the step. Every TSval the block sends is checked against the
// time input. Both ISS values are 4 T + H with the same H, so they differ by four times the microseconds between
// the SYNs, where each T lies between its SYN's send and its SYN-ACK's first beat.
class test_clock_time_input extends bmj_reuse_test;
  localparam longint START_NS = 64'd75_000_000_000;
  localparam longint STEP_NS = 64'd3_000_000_000;
  localparam int TW_US = 100;
  localparam int CATCH_UP_CYCLES = 100000;

  function new(bmj_env env, string name);
    super.new(env, name, 0, 1);
  endfunction

  // Microsecond count of the time input at a cycle
  function longint us_at(longint at);
    return (env.time_base + at * 25 / 12) / 1000;
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_open o;
    longint syn_at, t1_lo, t1_hi, t2_lo, t2_hi, k;
    int unsigned diff;
    env.time_base = START_NS;
    env.peer.check_tsval = 1;
    open_old(TW_US);
    t1_lo = us_at(old_syn_at);
    t1_hi = us_at(old_open.syn_cycles[0]);
    tb_note($sformatf("%s: SYN-ACK with ISS %0d and TSval %0d, T from %0d to %0d us", old.name, old_open.blk_iss,
                      old_open.blk_syn_tsval, t1_lo, t1_hi));
    expect_time_wait_end();
    env.wait_cycles(5000);

    // the time input steps forward with nothing in flight; the wheel's walk then catches up with the count
    env.time_base += STEP_NS;
    tb_note($sformatf("time input stepped forward by %0d ns to %0d ns", STEP_NS, env.time_base + cycle * 25 / 12));
    env.wait_cycles(CATCH_UP_CYCLES);

    // the peer opens the tuple again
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
    o.peer_syn_tsval = env.peer.tsclock();
    syn_at = cycle;
    open_passive(c);
    negotiated(c, ts, 1, 0, 3, WSCALE, mss);
    t2_lo = us_at(syn_at);
    t2_hi = us_at(o.syn_cycles[0]);
    diff = o.blk_iss - old_open.blk_iss;
    k = longint'(diff / 4);
    tb_note($sformatf("%s: SYN-ACK with ISS %0d and TSval %0d, T from %0d to %0d us; the ISS moved by 4 x %0d", c.name,
                      o.blk_iss, o.blk_syn_tsval, t2_lo, t2_hi, k));
    if (diff % 4 != 0 || k < t2_lo - t1_hi || k > t2_hi - t1_lo)
      tb_fail($sformatf("ISS moved by %0d between the opens, 4 x T moved by 4 x %0d to 4 x %0d", diff, t2_lo - t1_hi,
                        t2_hi - t1_lo));

    env.wait_done(list, "data on the new connection");
    close_peer_first(c);
    remove_listener();
    if (env.peer.tsval_checked == 0) tb_fail("no TSval of the block was checked");
    tb_note($sformatf("%0d TSvals of the block checked against the time input", env.peer.tsval_checked));
    env.final_checks(1);
    counts(2, 2, 0, 0, 0);
    expect_reopened(0);
    env.tshark_checks(0);
  endtask
endclass

function automatic bmj_test reuse_test(bmj_env env, string name);
  case (name)
    "clock_time_input": begin
      test_clock_time_input t = new(env, name);
      return t;
    end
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
    "rto_spurious": begin
      test_rto_spurious t = new(env, name, 0);
      return t;
    end
    "rto_spurious_not": begin
      test_rto_spurious t = new(env, name, 1);
      return t;
    end
    "rto_spurious_nots": begin
      test_rto_spurious t = new(env, name, 2);
      return t;
    end
    "icmp_live_tuple": begin
      test_icmp_live_tuple t = new(env, name);
      return t;
    end
    "raw_order": begin
      test_raw_order t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

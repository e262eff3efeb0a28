// Lookup capacity, pacing beside unpaced bulk data and the ACK frames' fields

localparam int ST_LOOKUP_FULL = 'h0F;

// Frames of the peer that a test builds and pushes itself, so it can see when each one arrived
function automatic bmj_frame peer_frame(bmj_env env, bmj_conn c, bmj_seg s);
  bmj_frame f = new();
  f.seg = s;
  f.conn = c;
  f.data = s.build();
  env.link_in.push(f);
  return f;
endfunction

// N_CONN OFFLOADs of random IPv4 tuples on one queue pair must all find room in the lookup (four ways and the
// overflow CAM), and the status registers must count them
class test_lookup_random extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_cmd offloads[$];
    bit used[int];
    int statuses[int];
    int first_bad = -1;
    longint first_bad_cycle;
    int unsigned first_bad_lookup, lookup, free_conn;
    longint start;
    bit all;
    env.host.n_qp_used = 1;
    env.host.offload_status_free = 1;
    env.max_cycles = 3000000;
    env.bring_up();

    // the peer keys its connections by their ports, so the draws keep those distinct too
    for (int i = 0; i < env.n_conn; i++) begin
      bmj_conn c = env.new_conn(0, 0, 0, 0);
      int k;
      env.peer.remove(c);
      do begin
        int unsigned ip = $urandom;
        ip[31:24] = 8'(rand_range(1, 223));
        if (ip[31:24] == 127) ip[31:24] = 8'd126;
        for (int b = 0; b < 4; b++) c.peer_ip[b] = ip[31-8*b-:8];
        c.local_port = 16'(rand_range(1, 65535));
        c.peer_port = 16'(rand_range(1, 65535));
        k = c.key();
      end while (used.exists(k));
      used[k] = 1;
      env.peer.add(c);
      c.auto_run = 0;
      traffic(c, 0, 0);
      list.push_back(c);
    end

    start = cycle;
    foreach (list[i]) begin
      env.host.offload(list[i]);
      offloads.push_back(env.host.cmds[{8'(list[i].qp), 8'hB0, 48'(env.host.next_cookie - 1)}]);
    end
    do begin
      env.wait_cycles(32);
      all = 1;
      foreach (offloads[i]) begin
        if (!offloads[i].done) all = 0;
        else if (offloads[i].status != ST_OK && first_bad < 0) begin
          first_bad = i;
          first_bad_cycle = offloads[i].done_cycle;
          env.lite.read(REG_LOOKUP_USED, first_bad_lookup);
        end
      end
      if (cycle - start > 2000000) tb_fail($sformatf("%0d OFFLOADs not completed in 2,000,000 cycles", list.size()));
    end while (!all);
    foreach (offloads[i]) begin
      if (!statuses.exists(offloads[i].status)) statuses[offloads[i].status] = 0;
      statuses[offloads[i].status]++;
    end
    foreach (statuses[s]) tb_note($sformatf("%0d OFFLOADs completed with status 0x%02x", statuses[s], s));

    // every context in use and every tuple in the hash table or the CAM
    env.wait_cycles(500);
    env.lite.read(REG_FREE_CONN, free_conn);
    env.lite.read(REG_LOOKUP_USED, lookup);
    tb_note($sformatf("after %0d OFFLOADs: FREE_CONN %0d, LOOKUP_USED %0d in the hash table and %0d in the CAM",
                      list.size(), free_conn[15:0], lookup[15:0], lookup[23:16]));
    if (first_bad >= 0)
      tb_fail($sformatf({"%0d of %0d OFFLOADs of random tuples did not complete OK, the first (%s, OFFLOAD %0d) with ",
                         "status 0x%02x at cycle %0d, when LOOKUP_USED read %0d hash and %0d CAM entries; after all of ",
                         "them FREE_CONN reads %0d"}, list.size() - (statuses.exists(ST_OK) ? statuses[ST_OK] : 0),
                        list.size(), list[first_bad].name, first_bad, offloads[first_bad].status, first_bad_cycle,
                        first_bad_lookup[15:0], first_bad_lookup[23:16], free_conn[15:0]));
    if (free_conn[15:0] != 0)
      tb_fail($sformatf("FREE_CONN reads %0d with all %0d contexts in use", free_conn[15:0], env.n_conn));
    if (int'(lookup[15:0]) + int'(lookup[23:16]) != env.n_conn)
      tb_fail($sformatf("LOOKUP_USED counts %0d hash and %0d CAM entries for %0d connections", lookup[15:0],
                        lookup[23:16], env.n_conn));

    // all closed again, after which the end checks find FREE_CONN at N_CONN and the lookup empty
    foreach (list[i]) env.host.simple(list[i], OP_ABORT);
    env.wait_done(list, "abort of every connection");
    env.final_checks(1);
  endtask
endclass

// In-window RSTs not at RCV.NXT, back to back or at wire spacing, at the start of one challenge window: each
// is answered by a challenge ACK as long as the limit of 64 a window allows, in order of arrival
class test_challenge_burst extends bmj_test;
  localparam int LIMIT = 64;
  localparam longint WINDOW_US = 1024;
  localparam longint START_US = 20;
  int n_conns;
  int n_rsts;
  bit bunched;

  function new(bmj_env env, string name, int n_conns, int n_rsts, bit bunched);
    super.new(env, name);
    this.n_conns = n_conns;
    this.n_rsts = n_rsts;
    this.bunched = bunched;
  endfunction

  function longint us_at(longint at);
    return (env.time_base + at * 25 / 12) / 1000;
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_frame rsts[$];
    int acks0[$];
    int expect_total, got_total;
    longint w, at, start;
    string errors[$];
    env.time_base = 0;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.peer.keep_frames = 1;
    env.bring_up();
    for (int i = 0; i < n_conns; i++) begin
      bmj_conn c = env.new_conn(0, 0, 0, 0);
      c.rcv_wscale = 0;
      c.snd_wscale = 0;
      c.peer_wnd_init = 65535;
      c.restart();
      c.auto_run = 0;
      traffic(c, 0, 0);
      list.push_back(c);
    end
    install_all(list);
    foreach (list[i]) begin
      void'(env.host.post(list[i], 30000, 0));
      wait_posted(list[i]);
    end
    idle_wait();
    foreach (list[i]) list[i].p_hold = 1;

    // in the current window while it has room for every RST and its answer, else START_US into the next one
    w = us_at(cycle) / WINDOW_US;
    if (us_at(cycle) % WINDOW_US > WINDOW_US - 100) begin
      w++;
      at = (w * WINDOW_US + START_US) * 1000 * 12 / 25;
      env.wait_cycles(at - longint'(cycle));
    end
    foreach (list[i]) acks0.push_back(list[i].b_pure_acks);
    env.mac_rx.back_to_back = bunched;
    for (int k = 0; k < n_rsts; k++) begin
      bmj_conn c = list[k % n_conns];
      bmj_seg s = peer_segment(c, 100 + 10 * (k / n_conns), 0);
      s.flags = TCP_RST;
      rsts.push_back(peer_frame(env, c, s));
    end
    start = cycle;
    while (rsts[$].last_cycle == 0) begin
      env.wait_cycles(4);
      if (cycle - start > 4000) tb_fail($sformatf("%0d RSTs not taken by the MAC in 4,000 cycles", n_rsts));
    end
    idle_wait();
    env.mac_rx.back_to_back = 0;
    tb_note($sformatf("%0d RSTs on %0d connections arrived from cycle %0d to %0d, at %0d to %0d us of window %0d", n_rsts,
                      n_conns, rsts[0].last_cycle, rsts[$].last_cycle, us_at(rsts[0].last_cycle) % WINDOW_US,
                      us_at(rsts[$].last_cycle) % WINDOW_US, w));
    if (us_at(rsts[0].last_cycle) / WINDOW_US != w || us_at(cycle) / WINDOW_US != w)
      tb_fail("test timing: the RSTs or their answers left the challenge window");
    if (bunched && rsts[$].last_cycle - rsts[0].last_cycle > 2 * (n_rsts - 1))
      tb_fail($sformatf("test plan: %0d RSTs took %0d cycles, not back to back", n_rsts,
                        rsts[$].last_cycle - rsts[0].last_cycle));

    // the first LIMIT RSTs in arrival order are answered, with RCV.NXT
    expect_total = n_rsts < LIMIT ? n_rsts : LIMIT;
    got_total = 0;
    foreach (list[i]) begin
      bmj_conn c = list[i];
      int want = 0;
      int got = c.b_pure_acks - acks0[i];
      for (int k = 0; k < expect_total; k++) if (k % n_conns == i) want++;
      got_total += got;
      tb_note($sformatf("%s: %0d challenge ACKs, %0d expected", c.name, got, want));
      if (got != want)
        errors.push_back($sformatf("%s: %0d challenge ACKs, %0d expected", c.name, got, want));
      for (int k = c.b_pure_ack_offs.size() - got; k < c.b_pure_ack_offs.size(); k++)
        if (c.b_pure_ack_offs[k] != 0)
          errors.push_back($sformatf("%s: challenge ACK with ACK %0d, RCV.NXT is 0", c.name, c.b_pure_ack_offs[k]));
    end
    if (got_total != expect_total || errors.size() > 0) begin
      string how = "at wire spacing";
      if (bunched) how = "back to back";
      tb_fail($sformatf("%0d RSTs %s drew %0d challenge ACKs, the limit of %0d a window allows %0d (%0d errors, the first: %s)",
                        n_rsts, how, got_total, LIMIT, expect_total, errors.size(), errors[0]));
    end

    // the connections still carry data
    foreach (list[i]) begin
      list[i].p_hold = 0;
      list[i].auto_run = 1;
      traffic(list[i], 3000, 3000);
      env.host.poke(list[i]);
    end
    env.wait_done(list, "data");
    env.final_checks(1);
  endtask
endclass

// The ECE state goes on every frame with ACK set. DCTCP: a second CE-marked segment leaves the state at 1 and is
// acknowledged by the delayed ACK, which must carry ECE. NewReno and CUBIC: after a CE mark with no CWR from the
// peer, every data segment and ACK carries ECE (RFC 3168 section 6.1.3).
class test_ece_hold extends bmj_test;
  localparam int DELACK_US = 5;
  int algo;

  function new(bmj_env env, string name, int algo);
    super.new(env, name);
    this.algo = algo;
  endfunction

  // The first pure ACK from frame index from on that acknowledges exactly off
  task wait_pure_ack(bmj_conn c, int from, longint off, longint limit, string what, output bmj_frame f);
    longint start = cycle;
    f = null;
    while (f == null) begin
      for (int k = from; k < c.b_frames.size(); k++)
        if (c.b_frames[k].seg.payload_len() == 0 && seq_to_off(off, c.peer_isn, c.b_frames[k].seg.ack) == off) begin
          f = c.b_frames[k];
          break;
        end
      if (f != null) break;
      env.wait_cycles(1);
      if (cycle - start > limit) tb_fail($sformatf("%s: no pure ACK of %0d in %0d cycles after %s", c.name, off, limit, what));
    end
  endtask

  // Every frame that started after cycle from carries ECE
  function void check_ece(bmj_conn c, longint from, string what);
    int n = 0, bad = 0, data = 0;
    bmj_frame first;
    foreach (c.b_frames[k]) begin
      bmj_frame f = c.b_frames[k];
      if (f.first_cycle <= from) continue;
      n++;
      if (f.seg.payload_len() > 0) data++;
      if (!(f.seg.flags & TCP_ECE)) begin
        if (bad == 0) first = f;
        bad++;
      end
    end
    tb_note($sformatf("%s: %0d frames after %s (%0d with data), %0d without ECE", c.name, n, what, data, bad));
    if (n == 0) tb_fail($sformatf("%s: no frame after %s", c.name, what));
    if (bad > 0)
      tb_fail($sformatf("%s: %0d of %0d frames after %s carry ECE 0, the first at cycle %0d (%0d bytes, ACK %0d), while the connection's ECE state is 1",
                        c.name, bad, n, what, first.first_cycle, first.seg.payload_len(),
                        seq_to_off(0, c.peer_isn, first.seg.ack)));
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_seg s;
    bmj_frame mark, ack;
    int first, len;
    env.host.n_qp_used = 1;
    env.delack_us = DELACK_US;
    env.max_cycles = 600000;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 0, 0);
    c.ecn = 1;
    c.cc_algo = algo;
    c.delack = algo == CC_DCTCP;
    c.snd_wscale = 7;
    c.peer_wnd_init = ((c.p_rcv_wnd >> 7) > 65535 ? 65535 : (c.p_rcv_wnd >> 7)) << 7;
    c.restart();
    c.auto_run = 0;
    traffic(c, 0, 0);
    c.p_hold = 1;
    list.push_back(c);
    install(c);
    void'(env.host.post(c, 30000, 0));
    wait_posted(c);
    idle_wait();

    // 100 bytes marked CE: the state changes and the ACK leaves at once with ECE
    first = c.b_frames.size();
    s = peer_segment(c, 0, 100);
    s.tos = 8'h03;
    mark = peer_frame(env, c, s);
    advance_peer(c, 100);
    wait_pure_ack(c, first, 100, 1000, "the first CE-marked segment", ack);
    if (!(ack.seg.flags & TCP_ECE))
      tb_fail($sformatf("%s: the ACK of the first CE-marked segment (cycle %0d) has ECE 0", c.name, ack.first_cycle));
    idle_wait();

    if (algo == CC_DCTCP) begin
      // 100 more bytes marked CE leave the state at 1, and their ACK is delayed
      first = c.b_frames.size();
      s = peer_segment(c, 100, 100);
      s.tos = 8'h03;
      mark = peer_frame(env, c, s);
      advance_peer(c, 200);
      wait_pure_ack(c, first, 200, DELACK_US * 480 + 1500, "the second CE-marked segment", ack);
      tb_note($sformatf("%s: ACK of the second CE-marked segment %0d cycles after its last beat, ECE %0d", c.name,
                        ack.first_cycle - mark.last_cycle, (ack.seg.flags & TCP_ECE) != 0));
      idle_wait();
      check_ece(c, mark.last_cycle, "the second CE-marked segment");
      c.rx_target = 200;
    end else begin
      // data from the host once every frame has left, acknowledged by a peer that sends no CWR
      env.wait_cycles(3000);
      len = rand_range(5000, 20000);
      void'(env.host.send(c, len, 0));
      c.tx_target = len;
      c.rx_target = 100;
      c.p_hold = 0;
      env.wait_done(list, "data");
      idle_wait();
      check_ece(c, mark.last_cycle, $sformatf("the CE-marked segment, with %0d bytes sent,", len));
    end
    c.p_hold = 0;
    env.wait_done(list, "data");
    env.final_checks(1);
  endtask
endclass

// No frame may carry a SACK block at or below its own ACK number. The block holds part of the peer's stream out of
// order, the MAC holds i_tx_tready low for 3,000 cycles, and meanwhile the block builds frames with that SACK block
// and the peer fills the hole. With data the frames are the host's segments (bytes 1,000 to 1,999 held). Without
// it the frame is the window update of a POST_RECV that finds less than a segment free (700 to 999 held in a
// 1,440-byte buffer). A frame already past the patch stages behind the held bus keeps the fields it had, so the
// update is queued behind the duplicate ACKs of the held bytes sent again four times.
class test_sack_stale extends bmj_test;
  localparam int HOLD_CYCLES = 3000;
  bit control;

  function new(bmj_env env, string name, bit control);
    super.new(env, name);
    this.control = control;
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_frame f;
    int first, after, ooo_acks, data_at_top, acks_at_top, updates;
    longint held, start;
    longint lo = control ? 700 : 1000;
    longint top = control ? 1000 : 2000;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.max_cycles = 400000;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.peer.check_sack_above = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.auto_run = 0;
    traffic(c, 0, 0);
    c.p_hold = 1;
    list.push_back(c);
    install(c);
    void'(env.host.post(c, control ? 1440 : 30000, 0));
    wait_posted(c);
    idle_wait();

    // the bytes from lo to top with those below lo missing draw a duplicate ACK with that block
    first = c.b_frames.size();
    f = peer_frame(env, c, peer_segment(c, lo, int'(top - lo)));
    idle_wait();
    ooo_acks = 0;
    for (int k = first; k < c.b_frames.size(); k++) begin
      bmj_seg a = c.b_frames[k].seg;
      if (a.payload_len() == 0 && seq_to_off(0, c.peer_isn, a.ack) == 0 && a.nsack == 1 &&
          seq_to_off(0, c.peer_isn, a.sack_left[0]) == lo && seq_to_off(0, c.peer_isn, a.sack_right[0]) == top)
        ooo_acks++;
    end
    if (ooo_acks != 1)
      tb_fail($sformatf("test plan: %0d duplicate ACKs with the block %0d..%0d for the out-of-order segment", ooo_acks, lo, top));

    // the MAC takes nothing while frames are built with the block and the hole is filled
    env.mac_tx.ready_pct = 0;
    held = cycle;
    if (control) begin
      repeat (4) void'(peer_frame(env, c, peer_segment(c, lo, int'(top - lo))));
      env.wait_cycles(200);
      void'(env.host.post(c, 30000, 0));
    end else begin
      void'(env.host.send(c, 8000, 0));
      c.tx_target = 8000;
    end
    env.wait_cycles(1000);
    f = peer_frame(env, c, peer_segment(c, 0, int'(lo)));
    advance_peer(c, top);
    env.wait_cycles(held + HOLD_CYCLES - longint'(cycle));
    after = c.b_frames.size();
    env.mac_tx.ready_pct = 100;
    idle_wait();
    if (f.last_cycle == 0) tb_fail("the segment that fills the hole was not taken by the MAC");

    // what left after the fill: the peer has checked every block against its frame's ACK
    data_at_top = 0;
    acks_at_top = 0;
    updates = 0;
    for (int k = after; k < c.b_frames.size(); k++) begin
      bmj_seg a = c.b_frames[k].seg;
      if (seq_to_off(0, c.peer_isn, a.ack) != top) continue;
      if (a.payload_len() > 0) data_at_top++;
      else acks_at_top++;
      if (a.payload_len() == 0 && top + (longint'(a.wnd) << c.rcv_wscale) > top + 1448) updates++;
    end
    tb_note($sformatf("%s: after the hold %0d data segments and %0d pure ACKs left with ACK %0d, %0d of them with the new buffer's window",
                      c.name, data_at_top, acks_at_top, top, updates));
    if (!control && data_at_top == 0) tb_fail("test plan: no data segment left with ACK 2000 after the hold");
    if (control && updates == 0) tb_fail("test plan: no pure ACK after the hold advertises the new buffer");
    c.rx_target = top;
    c.p_hold = 0;
    env.wait_done(list, "data");
    env.final_checks(1);
  endtask
endclass

// Paced connections beside unpaced bulk with send backlogs, 8 MB windows and prompt ACKs, measured in a window
// after a warm-up. Every paced rate must hold within 0.1%. Below the line the unpaced data must take the rest
// of it, and with the paced rates past the line the unpaced data books only through the wait bound. With an
// offered load for the unpaced connections (light) the link stays unsaturated, so the paced starts are held to
// 16 ns as in test_pace and the unpaced data must get what it is offered.
class test_pace_beside extends test_pace;
  localparam real BUSY_MIN = 0.99;
  localparam int BOUND_SLACK = 3;
  localparam int SEND_BYTES = 1448 * 44;
  int paced_ps[$];
  int n_plain;
  int want_gbps;
  real warm_us = 15.0;
  real window_us = 60.0;
  real offer_gbps = 0.0;
  int burst_bytes = 1448 * 4;
  bit over;
  longint samp_cycle[$];
  int unsigned samp_value[$];
  longint plain_offered;
  string errors[$];

  function new(bmj_env env, string name, int want_gbps, int n_plain);
    super.new(env, name, 0);
    this.want_gbps = want_gbps;
    this.n_plain = n_plain;
    if (want_gbps < 100) begin
      warm_us = 20.0;
      window_us = 90.0;
    end
  endfunction

  function void add_error(string e);
    tb_note(e);
    errors.push_back(e);
  endfunction

  // Counter 25 every POLL_GAP cycles, kept as samples and as the moves that bound_near reads
  task poll_samples();
    int unsigned last, value;
    longint polled = cycle;
    env.lite.read(REG_STAT_LO + 8 * STAT_PACE_BOUND, last);
    samp_cycle.push_back(cycle);
    samp_value.push_back(last);
    while (poll_run) begin
      longint issued;
      env.wait_cycles(POLL_GAP);
      issued = cycle;
      env.lite.read(REG_STAT_LO + 8 * STAT_PACE_BOUND, value);
      polls++;
      samp_cycle.push_back(cycle);
      samp_value.push_back(value);
      if (value != last) begin
        bound_lo.push_back(polled);
        bound_hi.push_back(cycle);
        bound_total += value - last;
      end
      last = value;
      polled = issued;
    end
    poll_done = 1;
  endtask

  // Firings of the bound that can lie between two times, from the last read before the first to the first read
  // after the second
  function longint firings(real from_ns, real to_ns);
    int lo = 0, hi = samp_cycle.size() - 1;
    foreach (samp_cycle[i]) if (cycle_ns(samp_cycle[i]) <= from_ns) lo = i;
    for (int i = samp_cycle.size() - 1; i >= 0; i--) if (cycle_ns(samp_cycle[i]) >= to_ns) hi = i;
    return longint'(samp_value[hi] - samp_value[lo]);
  endfunction

  // A connection with an 8 MB window and sends of whole segments
  function bmj_conn bulk_conn(int qp, longint bytes);
    bmj_conn c = env.new_conn(qp, 0, 1, 1);
    c.snd_wscale = 8;
    c.p_rcv_wnd = 8 << 20;
    c.peer_wnd_init = (c.p_rcv_wnd >> 8) << 8;
    c.restart();
    c.send_min = SEND_BYTES;
    c.send_max = SEND_BYTES;
    traffic(c, bytes, 0);
    return c;
  endfunction

  // The unpaced connections' offered load: one burst of whole segments each period
  task offer(bmj_conn list[$], real until_ns);
    real period_ns = real'(burst_bytes) * 8.0 / offer_gbps;
    real next_ns = cycle_ns(cycle);
    while (cycle_ns(cycle) < until_ns) begin
      foreach (list[i]) begin
        list[i].tx_target += burst_bytes;
        env.host.poke(list[i]);
      end
      plain_offered += burst_bytes;
      next_ns += period_ns;
      while (cycle_ns(cycle) < next_ns) env.wait_cycles(1);
    end
  endtask

  // The long-run rate as test_pace measures it: from the least late departure among the first third of the
  // window's segments to the least late among the last third
  function void check_rate(bmj_conn c, real t0, real t1);
    real step = real'(longint'(c.pace_ps) * 67109 / 1024) / 65536.0;
    real offs[$], starts[$];
    int wires[$];
    real sum = 0.0, span, ideal_span, err;
    int n, third, first_ok = -1, last_ok = -1;
    longint bytes = 0;
    foreach (c.b_frames[k]) begin
      bmj_frame f = c.b_frames[k];
      if (f.seg.payload_len() == 0 || start_ns(f) < t0 || start_ns(f) >= t1) continue;
      offs.push_back(sum);
      starts.push_back(start_ns(f));
      wires.push_back(wire_bytes(f));
      sum += real'(wire_bytes(f)) * step;
    end
    n = starts.size();
    third = n / 3;
    if (third < 1) begin
      add_error($sformatf("%s: %0d paced segments in the window, too few to measure its rate", c.name, n));
      return;
    end
    for (int k = 0; k < third; k++)
      if (first_ok < 0 || starts[k] - offs[k] < starts[first_ok] - offs[first_ok]) first_ok = k;
    for (int k = n - third; k < n; k++)
      if (last_ok < 0 || starts[k] - offs[k] < starts[last_ok] - offs[last_ok]) last_ok = k;
    for (int k = first_ok; k < last_ok; k++) bytes += wires[k];
    span = starts[last_ok] - starts[first_ok];
    ideal_span = real'(bytes) * real'(c.pace_ps) / 1000.0;
    if (ideal_span < RATE_SPAN_MIN_NS) begin
      add_error($sformatf("%s: departures %0d and %0d of %0d are %.1f us apart at its rate, too close to measure it to 0.1%%",
                          c.name, first_ok, last_ok, n, ideal_span / 1000.0));
      return;
    end
    err = (span - ideal_span) / ideal_span;
    tb_note($sformatf("%s: paced at %0d ps a byte, %0d segments in the window, rate off by %.4f%% between departures %0d and %0d",
                      c.name, c.pace_ps, n, 100.0 * err, first_ok, last_ok));
    if (err > 0.001 || err < -0.001)
      add_error($sformatf("%s: paced rate off by %.4f%% between departures %0d and %0d of %0d (%.1f ns against %.1f ns)",
                          c.name, 100.0 * err, first_ok, last_ok, n, span, ideal_span));
  endfunction

  // Payload bytes of a connection's frames that started in the window
  function longint window_bytes(bmj_conn c, real t0, real t1, output int frames);
    longint bytes = 0;
    frames = 0;
    foreach (c.b_frames[k]) begin
      bmj_frame f = c.b_frames[k];
      if (f.seg.payload_len() == 0 || start_ns(f) < t0 || start_ns(f) >= t1) continue;
      bytes += f.seg.payload_len();
      frames++;
    end
    return bytes;
  endfunction

  virtual task body();
    bmj_conn paced[$];
    bmj_conn plain[$];
    bmj_conn all[$];
    bmj_frame frames[$];
    real t0, t1, busy_ns = 0.0, ns_per_byte, busy;
    real paced_gbps = 0.0;
    longint line_bytes;
    if (env.line_gbps != want_gbps)
      tb_fail($sformatf("test plan: the rates are chosen for a %0d Gb/s line, this build has %0d Gb/s", want_gbps,
                        env.line_gbps));
    env.host.n_qp_used = 2;
    env.max_cycles = 600000;
    env.mac_tx.paced = 1;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    env.lite.read(REG_PACE_LEAD, pace_lead);
    ns_per_byte = 8.0 / real'(env.line_gbps);
    line_bytes = longint'((warm_us + window_us + 20.0) * 1000.0 / ns_per_byte);
    foreach (paced_ps[i]) begin
      bmj_conn c = bulk_conn(i % 2, line_bytes);
      c.pace_ps = paced_ps[i];
      paced_gbps += 8000.0 / real'(c.pace_ps);
      paced.push_back(c);
      all.push_back(c);
    end
    for (int i = 0; i < n_plain; i++) begin
      bmj_conn c = bulk_conn((i + 1) % 2, offer_gbps > 0.0 ? 0 : line_bytes);
      if (offer_gbps > 0.0) begin
        c.send_min = burst_bytes;
        c.send_max = burst_bytes;
      end
      plain.push_back(c);
      all.push_back(c);
    end
    tb_note($sformatf("PACE_LEAD %0d ns; %0d paced connections, %.2f Gb/s of paced frames on a %0d Gb/s line, beside %0d unpaced %s",
                      pace_lead, paced.size(), paced_gbps, env.line_gbps, plain.size(),
                      offer_gbps > 0.0 ? $sformatf("offered %.1f Gb/s each", offer_gbps) : "with backlogs"));
    poll_run = 1;
    fork
      poll_samples();
    join_none
    install_all(all);
    t0 = cycle_ns(cycle) + warm_us * 1000.0;
    t1 = t0 + window_us * 1000.0;
    if (offer_gbps > 0.0)
      fork
        offer(plain, t1 + 5000.0);
      join_none
    while (cycle_ns(cycle) < t1 + 3000.0) env.wait_cycles(64);

    // everything is stopped once the window has passed
    poll_run = 0;
    foreach (all[i]) begin
      all[i].exempt = 1;
      env.host.simple(all[i], OP_ABORT);
    end
    env.wait_done(all, "abort of every connection");
    while (!poll_done) env.wait_cycles(16);

    // wire time in the window, each frame's own share of it
    foreach (all[i]) foreach (all[i].b_frames[k]) frames.push_back(all[i].b_frames[k]);
    foreach (frames[i]) begin
      real s = start_ns(frames[i]);
      real e = s + real'(wire_bytes(frames[i])) * ns_per_byte;
      if (s < t0) s = t0;
      if (e > t1) e = t1;
      if (e > s) busy_ns += e - s;
    end
    busy = busy_ns / (t1 - t0);
    foreach (all[i]) begin
      int n;
      longint bytes;
      string kind = "unpaced";
      if (all[i].pace_ps != 0) kind = "paced";
      bytes = window_bytes(all[i], t0, t1, n);
      tb_note($sformatf("%s (%s): %0d segments, %.2f Gb/s of payload in the window", all[i].name, kind, n,
                        real'(bytes) * 8.0 / (t1 - t0)));
    end
    tb_note($sformatf("window of %.0f us after %.0f us of warm-up: the wire is busy %.3f%% of it, counter 25 moved %0d times in it",
                      window_us, warm_us, 100.0 * busy, firings(t0, t1)));

    if (over) begin
      // the paced rates pass the line rate: the others book only when the wait bound fires
      int n = 0;
      longint fired;
      // The wait bound is 1,024 ns at 100 Gb/s and 4,096 ns at 25 Gb/s
      real bound_ns = env.line_gbps >= 100 ? 1024.0 : 4096.0;
      foreach (plain[i]) begin
        int m;
        void'(window_bytes(plain[i], t0, t1, m));
        n += m;
      end
      fired = firings(t0 - real'(pace_lead) - bound_ns - 1000.0, t1);
      tb_note($sformatf("%0d unpaced segments started in the window, counter 25 moved %0d times from %0.0f ns before it to its end",
                        n, fired, real'(pace_lead) + bound_ns + 1000.0));
      if (fired == 0) add_error($sformatf("counter 25 never moved in the window, with %0d unpaced segments sent in it", n));
      else if (n > fired + BOUND_SLACK)
        add_error($sformatf("%0d unpaced segments started in the window, more than the %0d firings of the wait bound allow",
                            n, fired));
    end else begin
      foreach (paced[i]) check_rate(paced[i], t0, t1);
      if (offer_gbps == 0.0 && busy < BUSY_MIN)
        add_error($sformatf("the wire is busy %.3f%% of the window with unpaced backlogs beside %.2f Gb/s of paced frames, at least %.0f%% expected",
                            100.0 * busy, paced_gbps, 100.0 * BUSY_MIN));
      if (offer_gbps > 0.0) begin
        bmj_frame others[$];
        real worst;
        foreach (plain[i]) begin
          int n;
          longint bytes;
          longint want = longint'(offer_gbps / 8.0 * (t1 - t0)) - 3 * burst_bytes;
          bytes = window_bytes(plain[i], t0, t1, n);
          if (bytes < want)
            add_error($sformatf("%s: %0d unpaced bytes in the window (%.2f Gb/s), %.1f Gb/s offered, at least %0d expected",
                                plain[i].name, bytes, real'(bytes) * 8.0 / (t1 - t0), offer_gbps, want));
        end
        // every paced start within 16 ns of its computed departure, as test_pace checks it, in the window only
        foreach (frames[i])
          if (start_ns(frames[i]) >= t0 - 5000.0 && start_ns(frames[i]) < t1 + 1000.0) others.push_back(frames[i]);
        others.sort() with (start_ns(item));
        foreach (paced[i]) begin
          bmj_frame keep[$];
          foreach (paced[i].b_frames[k])
            if (start_ns(paced[i].b_frames[k]) >= t0 && start_ns(paced[i].b_frames[k]) < t1)
              keep.push_back(paced[i].b_frames[k]);
          paced[i].b_frames = keep;
        end
        worst = check_paced(paced, others);
        tb_note($sformatf("paced starts: worst lateness beyond the paced allowance %.1f ns, %0d late starts, %0d explained by the wait bound",
                          worst, late_fails, bound_explained));
        foreach (failures[i]) errors.push_back({"pacing: ", failures[i]});
      end
    end
    if (errors.size() > 0) tb_fail($sformatf("%0d errors, the first: %s", errors.size(), errors[0]));
    env.final_checks(0);
  endtask
endclass

function automatic bmj_test frames_test(bmj_env env, string name);
  case (name)
    "lookup_random": begin
      test_lookup_random t = new(env, name);
      return t;
    end
    "challenge_ack_bunched": begin
      test_challenge_burst t = new(env, name, 1, 60, 1);
      return t;
    end
    "challenge_ack_limit": begin
      test_challenge_burst t = new(env, name, 3, 100, 0);
      return t;
    end
    "ece_dctcp_delack": begin
      test_ece_hold t = new(env, name, CC_DCTCP);
      return t;
    end
    "ece_newreno_until_cwr": begin
      test_ece_hold t = new(env, name, CC_NEWRENO);
      return t;
    end
    "ece_cubic_until_cwr": begin
      test_ece_hold t = new(env, name, CC_CUBIC);
      return t;
    end
    "sack_stale_data": begin
      test_sack_stale t = new(env, name, 0);
      return t;
    end
    "sack_stale_control": begin
      test_sack_stale t = new(env, name, 1);
      return t;
    end
    // 60.2 and 30.1 Gb/s are 133 and 266 ps a byte; 15.0, 7.5 and 11.25 Gb/s are 533, 1,067 and 711
    "pace_beside_60": begin
      test_pace_beside t = new(env, name, 100, 1);
      t.paced_ps.push_back(133);
      return t;
    end
    "pace_beside_30": begin
      test_pace_beside t = new(env, name, 100, 2);
      t.paced_ps.push_back(266);
      return t;
    end
    "pace_beside_60_light": begin
      test_pace_beside t = new(env, name, 100, 1);
      t.paced_ps.push_back(133);
      t.offer_gbps = 25.0;
      return t;
    end
    "pace_beside_15": begin
      test_pace_beside t = new(env, name, 25, 1);
      t.paced_ps.push_back(533);
      return t;
    end
    "pace_beside_7": begin
      test_pace_beside t = new(env, name, 25, 2);
      t.paced_ps.push_back(1067);
      return t;
    end
    "pace_over_line": begin
      test_pace_beside t = new(env, name, 25, 1);
      repeat (3) t.paced_ps.push_back(711);
      t.over = 1;
      return t;
    end
    default: return null;
  endcase
endfunction

// Loss recovery, congestion control, pacing and timer tests

localparam real NS_PER_CYCLE = 25.0 / 12.0;

function automatic real cycle_ns(longint c);
  return real'(c) * NS_PER_CYCLE;
endfunction

// Wire start of a frame the block sent, from the paced MAC model when it timed it
function automatic real start_ns(bmj_frame f);
  return f.wire_start_ns >= 0.0 ? f.wire_start_ns : cycle_ns(f.first_cycle);
endfunction

// Wire bytes of a frame: the frame padded to 60 bytes, its FCS, preamble and inter-frame gap
function automatic int wire_bytes(bmj_frame f);
  return (f.data.size() < 60 ? 60 : f.data.size()) + 24;
endfunction

// Lossy link in both directions with one congestion algorithm, SACK on or off
class test_cc_lossy extends bmj_test;
  int algo;
  bit sack;

  function new(bmj_env env, string name, int algo, bit sack);
    super.new(env, name);
    this.algo = algo;
    this.sack = sack;
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_link links[2] = '{env.link_in, env.link_out};
    int recoveries = 0;
    env.host.n_qp_used = 2;
    env.rto_min_us = 20;
    env.rto_max_us = 100;
    env.max_cycles = 700000;
    env.peer.cc.enabled = 1;
    env.bring_up();
    // A one-way delay of 2,400 cycles (5 us) keeps a reduction in force for longer than the model's lag
    foreach (links[i]) begin
      links[i].drop_ppm = 15000;
      links[i].dup_ppm = 10000;
      links[i].reorder_ppm = 15000;
      links[i].corrupt_ppm = 10000;
      links[i].jitter = 40;
      links[i].delay = 2400;
    end
    env.link_in.mac_error_ppm = 5000;
    // The peer counts frames still on the link against its queue depth
    env.peer.queue_depth = 256;
    for (int i = 0; i < 4; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 3, i != 2, sack);
      c.cc_algo = algo;
      c.p_rto_cycles = 40000;
      c.send_max = 20000;
      c.post_max = 20000;
      c.p_seg_min = 200;
      // One connection crosses 2^32 in both directions while it recovers
      if (i == 1) begin
        c.blk_isn = 32'hFFFF_FFFF - 32'd60000;
        c.peer_isn = 32'hFFFF_FFFF - 32'd50000;
      end
      traffic(c, 200000, 60000);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    env.peer.cc.report();
    foreach (env.peer.cc.states[i]) recoveries += env.peer.cc.states[i].recoveries;
    tb_note($sformatf("link in: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted, %0d MAC errors",
                      env.link_in.dropped, env.link_in.duplicated, env.link_in.reordered, env.link_in.corrupted,
                      env.link_in.mac_errors));
    tb_note($sformatf("link out: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted", env.link_out.dropped,
                      env.link_out.duplicated, env.link_out.reordered, env.link_out.corrupted));
    if (recoveries == 0 || env.link_out.dropped == 0 || env.link_in.corrupted == 0)
      tb_fail("no fast recovery in the congestion model, or no loss or corruption on the link; lengthen the test");
    env.final_checks(0);
    env.tshark_checks(int'(env.rx_corrupt));
  endtask
endclass

// Global counter of the times the wait bound for control, raw and unpaced requests began to hold paced grants back
localparam int STAT_PACE_BOUND = 25;

// Paced connections with raw frames, each paced segment checked against its departure and its rate
class test_pace extends bmj_test;
  localparam int POLL_GAP = 64;
  localparam real RATE_SPAN_MIN_NS = 16000.0;
  localparam int FAIL_LINES = 20;

  int n_conn = 64;
  real load_gbps = 50.0;
  int span_us = 400;
  bit with_raw = 1;
  int raw_gap = 3000;
  // PACE_LEAD in ns, written when set_lead is on and otherwise read back after bring-up
  int unsigned pace_lead = 1800;
  bit set_lead;
  // Unpaced bulk connections beside the paced ones, peer data towards the
  // paced connections (one lane ACK per segment) and host read latency in cycles
  int n_bulk = 0;
  longint peer_bytes = 0;
  int rd_lat_max = 0;
  // MSS of the unpaced bulk above 1,460 (jumbo segments); every other bulk connection is then IPv6
  int bulk_mss = 0;
  // Every n-th paced connection at MSS 9,000, and every n-th one IPv6 without timestamps (0 for none)
  int paced_jumbo_every = 0;
  int paced_plain6_every = 0;
  // Segments each paced connection must send, and the spread of their rates
  int min_segments = 8;
  real weight_spread = 1.0;
  real worst_rate;
  real worst_raw_rate;
  bmj_cmd raws[$];
  bit raw_run;
  // Moves of counter 25, each from the poll before it to the end of the poll that saw it
  bit poll_run;
  bit poll_done;
  int polls;
  longint unsigned bound_total;
  longint bound_lo[$];
  longint bound_hi[$];
  int bound_explained;
  string failures[$];
  int late_fails;
  int rate_fails;
  int unmeasured;

  function new(bmj_env env, string name, int n_conn);
    super.new(env, name);
    this.n_conn = n_conn;
    // At 1,024 connections and 90 Gb/s each runs at about 88 Mb/s, one
    // segment in 140 us. Most departures collide, so the rate check takes
    // the least late of the first two or three segments and of the last two
    // or three, some 600 us apart. Rates within 10% of each other keep the
    // slowest at six segments in 960 us.
    if (n_conn > 64) begin
      load_gbps = 90.0;
      span_us = 960;
      min_segments = 6;
      weight_spread = 0.2;
    end
  endfunction

  task raw_traffic(bmj_conn list[$]);
    while (raw_run) begin
      bmj_conn c = list[$urandom % list.size()];
      raws.push_back(env.host.raw_send(0, other_frame(c.peer_mac, env.local_mac, rand_range(60, 1518))));
      env.wait_cycles(rand_range(raw_gap / 2, raw_gap));
    end
  endtask

  // Only the low half is read, so no STAT_HI capture is left for another reader
  task poll_bound();
    int unsigned last, value;
    longint polled = cycle;
    env.lite.read(REG_STAT_LO + 8 * STAT_PACE_BOUND, last);
    while (poll_run) begin
      longint issued;
      env.wait_cycles(POLL_GAP);
      issued = cycle;
      env.lite.read(REG_STAT_LO + 8 * STAT_PACE_BOUND, value);
      polls++;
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

  // The bound explains a late start only when counter 25 moved within PACE_LEAD plus 1,024 ns before it,
  // the time a control or unpaced booking made when it fired takes to reach the wire plus the bound itself
  function bit bound_near(real start);
    foreach (bound_lo[i])
      if (cycle_ns(bound_hi[i]) >= start - real'(pace_lead) - 1024.0 && cycle_ns(bound_lo[i]) <= start) return 1;
    return 0;
  endfunction

  // Every segment books the wire time of the frame it sends, and so does a raw frame
  function real booked_ns(bmj_frame f);
    return real'(wire_bytes(f)) * 0.08;
  endfunction

  // Late starts are logged up to FAIL_LINES, every connection's rate failure in full
  function void pace_fail(string msg, bit late = 0);
    if (!late || late_fails <= FAIL_LINES) tb_note({"pacing: ", msg});
    failures.push_back(msg);
  endfunction

  // Checks every paced connection's segments; returns the worst lateness beyond what paced bookings explain
  function real check_paced(bmj_conn list[$], bmj_frame others[$]);
    real worst = 0.0;
    real reach_max = 0.0;
    foreach (others[j])
      if (booked_ns(others[j]) - 123.04 > reach_max) reach_max = booked_ns(others[j]) - 123.04;
    foreach (list[i]) begin
      bmj_conn c = list[i];
      real step = real'(longint'(c.pace_ps) * 67109 / 1024) / 65536.0;
      real offs[$];
      real starts[$];
      longint firsts[$];
      int wires[$];
      real sum = 0.0;
      real dmin = 1.0e30;
      int n;
      foreach (c.b_frames[k]) begin
        bmj_frame f = c.b_frames[k];
        if (f.seg.payload_len() == 0) continue;
        offs.push_back(sum);
        starts.push_back(start_ns(f));
        firsts.push_back(f.first_cycle);
        wires.push_back(wire_bytes(f));
        sum += real'(wire_bytes(f)) * step;
      end
      n = starts.size();
      if (n < min_segments) pace_fail($sformatf("%s: only %0d paced segments", c.name, n));
      foreach (starts[k]) if (starts[k] - offs[k] < dmin) dmin = starts[k] - offs[k];

      // Each start against its ideal departure and the frames that started since
      foreach (starts[k]) begin
        real late = starts[k] - offs[k] - dmin;
        real ideal = dmin + offs[k];
        real by_paced = 16.0;
        real by_all = 16.0;
        int lo = 0, hi = others.size();
        string near = "";
        while (lo < hi) begin
          int mid = (lo + hi) / 2;
          if (start_ns(others[mid]) < ideal - 160.0 - reach_max - real'(pace_lead)) lo = mid + 1;
          else hi = mid;
        end
        for (int j = lo; j < others.size() && start_ns(others[j]) < starts[k]; j++) begin
          bmj_frame o = others[j];
          bit paced = o.seg != null && o.seg.payload_len() > 0 && o.conn != null && o.conn.pace_ps != 0;
          real booked = booked_ns(o);
          // A frame that starts 160 ns before the ideal departure can still push it, and a jumbo frame from
          // further back. Control, raw and unpaced frames can leave up to PACE_LEAD ahead of their booking.
          real reach = 160.0 + (booked > 123.04 ? booked - 123.04 : 0.0) + (paced ? 0.0 : real'(pace_lead));
          if (o.conn == c && o.seg != null && o.seg.payload_len() > 0) continue;
          if (start_ns(o) < ideal - reach) continue;
          by_all += booked;
          if (paced) by_paced += booked;
          begin
            string who = "raw";
            if (o.seg != null) who = paced ? o.conn.name : {o.conn.name, " (not paced)"};
            near = {near, $sformatf(" %s at %.1f ns", who, start_ns(o) - ideal)};
          end
        end
        if (late > by_paced && late <= by_all && bound_near(starts[k])) begin
          bound_explained++;
          continue;
        end
        if (late - by_paced > worst) worst = late - by_paced;
        if (late > by_paced) begin
          string bound = "still";
          late_fails++;
          if (bound_near(starts[k])) bound = "moved before it";
          pace_fail($sformatf("%s: paced segment %0d left %.1f ns after its ideal departure (cycle %0d), at most %.1f explained by paced frames booked before it, %.1f by every frame, counter 25 %s (frames since, relative to the ideal departure:%s)",
                              c.name, k, late, firsts[k], by_paced, by_all, bound, near), 1);
        end
      end

      // The long-run rate runs from the least late departure among the first third of the segments to the
      // least late among the last third. A departure that paced bookings held back cannot anchor it, because
      // the connection may then catch up by up to 1,024 ns of frames, more than 0.1% of any span shorter
      // than about 1 ms. At 90% load few departures leave on time, but each third has one held back little.
      begin
        int first_ok = -1, last_ok = -1;
        int third = n / 3;
        longint bytes = 0;
        real span, ideal_span, err, raw_err;
        if (third < 1) begin
          unmeasured++;
          pace_fail($sformatf("%s: %0d departures, too few to measure its rate", c.name, n));
          continue;
        end
        for (int k = 0; k < third; k++)
          if (first_ok < 0 || starts[k] - offs[k] < starts[first_ok] - offs[first_ok]) first_ok = k;
        for (int k = n - third; k < n; k++)
          if (last_ok < 0 || starts[k] - offs[k] < starts[last_ok] - offs[last_ok]) last_ok = k;
        for (int k = first_ok; k < last_ok; k++) bytes += wires[k];
        span = starts[last_ok] - starts[first_ok];
        ideal_span = real'(bytes) * real'(c.pace_ps) / 1000.0;
        // Span of 16 us at least, so that 0.1% of it exceeds the 16 ns start tolerance
        if (ideal_span < RATE_SPAN_MIN_NS) begin
          unmeasured++;
          pace_fail($sformatf("%s: departures %0d and %0d of %0d are %.1f us apart at its rate, too close to measure it to 0.1%%",
                              c.name, first_ok, last_ok, n, ideal_span / 1000.0));
          continue;
        end
        err = (span - ideal_span) / ideal_span;
        if (err > worst_rate || -err > worst_rate) worst_rate = err > 0 ? err : -err;
        if (err > 0.001 || err < -0.001) rate_fails++;
        if (err > 0.001 || err < -0.001)
          pace_fail($sformatf("%s: paced rate off by %.4f%% between departures %0d and %0d of %0d (%.1f ns against %.1f ns, %.1f ns and %.1f ns after the ideal departure)",
                              c.name, 100.0 * err, first_ok, last_ok, n, span, ideal_span,
                              starts[first_ok] - offs[first_ok] - dmin, starts[last_ok] - offs[last_ok] - dmin));
        // From the very first departure to the last, for the log only
        bytes = 0;
        for (int k = 0; k < n - 1; k++) bytes += wires[k];
        raw_err = (starts[n-1] - starts[0]) / (real'(bytes) * real'(c.pace_ps) / 1000.0) - 1.0;
        if (raw_err > worst_raw_rate || -raw_err > worst_raw_rate) worst_raw_rate = raw_err > 0 ? raw_err : -raw_err;
      end
    end
    return worst;
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_conn bulk[$];
    bmj_frame others[$];
    real weights[$];
    real wsum = 0.0;
    longint start;
    real worst;
    int jumbo_paced = 0, plain6_paced = 0;
    env.host.n_qp_used = 2;
    env.host.raw_qp = 0;
    env.max_cycles = 400000 + longint'(span_us) * 960;
    env.mac_tx.paced = 1;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    if (rd_lat_max > 0) env.mem.lat_max = rd_lat_max;
    // Line-rate receive needs every write beat. At the usual 80% the 256-bit write channel
    // carries 98 Gb/s, less than the partial beats and completion entries of 100GbE placement,
    // so frame slots fill and frames are dropped.
    if (peer_bytes > 0) env.mem.ready_pct = 100;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 0);
    if (set_lead) begin
      env.lite.write(REG_PACE_LEAD, pace_lead);
      tb_note($sformatf("PACE_LEAD %0d ns, written by the test", pace_lead));
    end else begin
      env.lite.read(REG_PACE_LEAD, pace_lead);
      tb_note($sformatf("PACE_LEAD %0d ns at reset", pace_lead));
    end
    for (int i = 0; i < n_conn; i++) begin
      weights.push_back(1.0 - weight_spread / 2.0 + weight_spread * real'($urandom % 1000) / 1000.0);
      wsum += weights[i];
    end
    for (int i = 0; i < n_conn; i++) begin
      bit plain6 = paced_plain6_every > 0 && i % paced_plain6_every == paced_plain6_every - 1;
      bmj_conn c = env.new_conn(i % 2, plain6, !plain6, i % 2 == 0);
      real gbps = load_gbps * weights[i] / wsum;
      longint bytes = longint'(gbps * real'(span_us) / 8.0 * 1000.0);
      int seg;
      c.pace_ps = int'(8000.0 / gbps);
      if (paced_jumbo_every > 0 && i % paced_jumbo_every == 0) begin
        c.mss = 9000;
        jumbo_paced++;
      end
      if (plain6) plain6_paced++;
      // Whole segments in one send, so every segment is full but the last
      seg = c.mss - (c.ts ? 12 : 0);
      bytes = (bytes / seg + 1) * seg;
      c.send_min = int'(bytes);
      c.send_max = int'(bytes);
      traffic(c, bytes, peer_bytes);
      list.push_back(c);
    end
    if (jumbo_paced + plain6_paced > 0)
      tb_note($sformatf("%0d paced connections at MSS 9,000, %0d IPv6 without timestamps", jumbo_paced, plain6_paced));
    for (int i = 0; i < n_bulk; i++) begin
      bmj_conn c = env.new_conn(i % 2, bulk_mss > 0 && i % 2 == 1, 1, 1);
      if (bulk_mss > 1460) c.mss = bulk_mss;
      if (bulk_mss > 0) begin
        c.send_min = 65536;
        c.send_max = 65536;
      end
      traffic(c, longint'(span_us) * 1000 * 5, 0);
      bulk.push_back(c);
    end
    poll_run = 1;
    fork
      poll_bound();
    join_none
    install_all(list);
    install_all(bulk);
    raw_run = with_raw;
    fork
      raw_traffic(list);
    join_none
    env.wait_done(list, "paced data");
    raw_run = 0;
    foreach (bulk[i]) begin
      bulk[i].exempt = 1;
      env.host.simple(bulk[i], OP_ABORT);
    end
    env.wait_done(bulk, "abort of the unpaced connections");
    start = cycle;
    foreach (raws[i])
      while (!raws[i].raw.left) begin
        env.wait_cycles(16);
        if (cycle - start > 20000) tb_fail($sformatf("raw frame %0d of %0d never left", i, raws.size()));
      end
    poll_run = 0;
    while (!poll_done) env.wait_cycles(16);
    tb_note($sformatf("counter 25 read %0d times, %0d firings of the wait bound in %0d moves", polls, bound_total,
                      bound_lo.size()));
    if (polls < 100) tb_fail($sformatf("counter 25 read only %0d times during the paced traffic", polls));
    foreach (list[i]) foreach (list[i].b_frames[k]) others.push_back(list[i].b_frames[k]);
    foreach (bulk[i]) foreach (bulk[i].b_frames[k]) others.push_back(bulk[i].b_frames[k]);
    foreach (raws[i]) begin
      bmj_frame f = new();
      f.first_cycle = raws[i].raw.left_cycle - (raws[i].raw.len + env.beat_bytes - 1) / env.beat_bytes + 1;
      for (int b = 0; b < raws[i].raw.len; b++) f.data.push_back(8'h00);
      others.push_back(f);
    end
    others.sort() with (start_ns(item));
    if (bulk_mss > 0) begin
      int jumbo = 0, longest = 0;
      foreach (bulk[i])
        foreach (bulk[i].b_frames[k]) begin
          int len = bulk[i].b_frames[k].data.size();
          if (len > 1514) jumbo++;
          if (len > longest) longest = len;
        end
      tb_note($sformatf("unpaced bulk at MSS %0d: %0d frames longer than 1,514 bytes, the longest %0d bytes", bulk_mss,
                        jumbo, longest));
      if (bulk_mss > 1460 && jumbo == 0) tb_fail("the unpaced bulk sent no jumbo frame");
    end
    if (jumbo_paced > 0) begin
      int jumbo = 0;
      foreach (list[i]) foreach (list[i].b_frames[k]) if (list[i].b_frames[k].data.size() > 1514) jumbo++;
      tb_note($sformatf("%0d paced frames longer than 1,514 bytes", jumbo));
      if (jumbo == 0) tb_fail("the paced connections at MSS 9,000 sent no jumbo frame");
    end
    worst = check_paced(list, others);
    tb_note($sformatf("%0d paced connections, %0d raw frames, worst lateness beyond the paced allowance %.1f ns, %0d late starts explained by the wait bound, worst rate error %.4f%% (%.4f%% from the very first departure)",
                      n_conn, raws.size(), worst, bound_explained, 100.0 * worst_rate, 100.0 * worst_raw_rate));
    if (failures.size() > 0)
      tb_fail($sformatf("%s (%0d pacing failures in all: %0d late starts, %0d rates off, %0d connections unmeasured)",
                        failures[0], failures.size(), late_fails, rate_fails, unmeasured));
    env.final_checks(n_bulk == 0);
  endtask
endclass

// Paced load at or above the line rate must not starve unpaced data or raw frames
class test_pace_starve extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn paced[$];
    bmj_conn plain[$];
    bmj_conn all[$];
    bmj_cmd raws[$];
    longint start;
    env.host.n_qp_used = 2;
    env.host.raw_qp = 0;
    env.max_cycles = 1200000;
    env.mac_tx.paced = 1;
    env.peer.keep_frames = 1;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 0);
    // Eight connections at 15 Gb/s each, 120 Gb/s in all
    for (int i = 0; i < 8; i++) begin
      bmj_conn c = env.new_conn(i % 2, 0, 1, 1);
      c.pace_ps = 8000 * 1000 / 15000;
      traffic(c, 2000000, 0);
      paced.push_back(c);
      all.push_back(c);
    end
    for (int i = 0; i < 2; i++) begin
      bmj_conn c = env.new_conn(i % 2, 0, 1, 1);
      traffic(c, 200000, 20000);
      plain.push_back(c);
      all.push_back(c);
    end
    install_all(all);
    start = cycle;
    // Raw frames one at a time, each must leave within 20 us of its submission
    while (!env.conn_done(plain[0]) || !env.conn_done(plain[1])) begin
      bmj_cmd k = env.host.raw_send(0, other_frame(plain[0].peer_mac, env.local_mac, rand_range(60, 1518)));
      longint issued = cycle;
      raws.push_back(k);
      while (!k.raw.left) begin
        env.wait_cycles(8);
        if (cycle - issued > 9600)
          tb_fail($sformatf("raw frame %0d not sent in 20 us under paced load above the line rate", raws.size()));
      end
      env.wait_cycles(rand_range(500, 2000));
      if (cycle - start > 900000) tb_fail("unpaced connections not done in 900,000 cycles under paced load");
    end
    foreach (plain[i]) begin
      bmj_conn c = plain[i];
      longint lo = -1, hi = -1;
      longint bytes = 0;
      real gbps;
      foreach (c.b_frames[k])
        if (c.b_frames[k].seg.payload_len() > 0) begin
          if (lo < 0) lo = c.b_frames[k].first_cycle;
          hi = c.b_frames[k].last_cycle;
          bytes += c.b_frames[k].seg.payload_len();
        end
      gbps = real'(bytes) * 8.0 / cycle_ns(hi - lo);
      tb_note($sformatf("%s: unpaced data at %.2f Gb/s beside 120 Gb/s of paced load", c.name, gbps));
      // Deficit round robin over ten connections gives each about 10 Gb/s
      if (gbps < 5.0) tb_fail($sformatf("%s: unpaced data at %.2f Gb/s, below half its share of 10 Gb/s", c.name, gbps));
    end
    tb_note($sformatf("%0d raw frames sent under paced load", raws.size()));
    foreach (paced[i]) paced[i].exempt = 1;
    foreach (paced[i]) env.host.simple(paced[i], OP_ABORT);
    env.wait_done(paced, "abort of the paced connections");
    env.final_checks(0);
  endtask
endclass

// A paced connection that goes idle must not burst to catch up when data comes back
class test_pace_idle extends bmj_test;
  int idle_us = 200;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    real step;
    int first_after;
    longint seen;
    env.host.n_qp_used = 1;
    env.max_cycles = 1500000;
    env.mac_tx.paced = 1;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.pace_ps = 800;
    c.auto_run = 0;
    traffic(c, 0, 0);
    list.push_back(c);
    install(c);
    step = real'(longint'(c.pace_ps) * 67109 / 1024) / 65536.0;
    void'(env.host.send(c, 1448 * 20, 0));
    c.tx_target = 1448 * 20;
    env.wait_done(list, "first burst");
    env.wait_cycles(idle_us * 480);
    first_after = c.b_frames.size();
    void'(env.host.send(c, 1448 * 200, 0));
    c.tx_target += 1448 * 200;
    env.wait_done(list, "data after idle");
    // Every segment after the idle period is at least its paced interval after the one before it
    seen = 0;
    for (int k = first_after; k < c.b_frames.size(); k++) begin
      bmj_frame f = c.b_frames[k];
      if (f.seg.payload_len() == 0) continue;
      for (int j = k - 1; j >= first_after; j--) begin
        bmj_frame p = c.b_frames[j];
        real gap, need;
        if (p.seg.payload_len() == 0) continue;
        gap = start_ns(f) - start_ns(p);
        need = real'(wire_bytes(p)) * step;
        if (gap < need - 16.0 - NS_PER_CYCLE)
          tb_fail($sformatf("%s: segment %0d after the idle period %.1f ns after the one before, its interval is %.1f ns",
                            c.name, k, gap, need));
        break;
      end
      seen++;
    end
    tb_note($sformatf("%s: %0d segments after %0d us idle, none early", c.name, seen, idle_us));
    if (seen < 150) tb_fail($sformatf("%s: only %0d segments after the idle period", c.name, seen));
    env.final_checks(1);
  endtask
endclass

// RTO with exponential backoff, then RTO_MAX lowered below the next interval, one segment from SND.UNA each
// time, then data in order from SND.UNA once the link heals
class test_rto_backoff extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint unit = 1024 * 480;
    longint cap = 300 * 480;
    longint slack = 20 * 480;
    longint rtx_cycles[$];
    longint una, cut, last, last_at, last_new, first_gap, sent_max, g1, g2;
    int seen;
    env.host.n_qp_used = 1;
    env.rto_min_us = 20;
    env.max_cycles = 2500000;
    env.peer.keep_frames = 1;
    env.peer.cc.enabled = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 0);
    c.send_min = 1448 * 4;
    c.send_max = 1448 * 4;
    traffic(c, 1448 * 40, 0);
    list.push_back(c);
    install(c);
    while (c.p_rcv.front < 1448 * 8) env.wait_cycles(16);

    // everything the block sends from here on is lost, and the peer has nothing to answer
    env.link_out.drop_ppm = 1000000;
    env.skip_max_us = 1000000;
    seen = 0;
    sent_max = 0;
    last = cycle;
    last_at = env.time_in_cycles(cycle);
    while (rtx_cycles.size() < 3) begin
      int count_before = rtx_cycles.size();
      env.wait_cycles(16);
      for (int k = seen; k < c.b_frames.size(); k++) begin
        bmj_frame f = c.b_frames[k];
        int len = f.seg.payload_len();
        longint off = seq_to_off(sent_max, c.blk_isn, f.seg.seq);
        if (len == 0) continue;
        if (f.first_cycle >= last && off + len <= sent_max) begin
          if (off != c.d_ack_max || len > c.seg_limit())
            tb_fail($sformatf("%s: retransmission of %0d bytes at offset %0d, SND.UNA is %0d", c.name, len, off, c.d_ack_max));
          // The timer restarts at each ACK of new data (RFC 6298 section 5.3), not when data leaves
          if (rtx_cycles.size() == 0)
            first_gap = env.time_in_cycles(f.first_cycle) - env.time_in_cycles(env.peer.cc.state_of(c).last_rx);
          rtx_cycles.push_back(env.time_in_cycles(f.first_cycle));
          last = f.first_cycle;
        end else if (f.first_cycle >= last && rtx_cycles.size() > 0) begin
          tb_fail($sformatf("%s: segment at offset %0d after an RTO with no ACK since; cwnd must be one SMSS", c.name, off));
        end
        if (off + len > sent_max) begin
          sent_max = off + len;
          last_new = f.first_cycle;
        end
      end
      seen = c.b_frames.size();
      // The first timeout has armed the second with twice its RTO, so the new limit shows at the third
      if (count_before == 0 && rtx_cycles.size() > 0) env.lite.write(REG_RTO_MAX, 300);
      if (rtx_cycles.size() > 0) last_at = rtx_cycles[rtx_cycles.size()-1];
      if (env.time_in_cycles(cycle) - last_at > 10 * unit + slack)
        tb_fail($sformatf("%s: %0d retransmission timeouts, none in the last %0d cycles of time", c.name, rtx_cycles.size(),
                          env.time_in_cycles(cycle) - last_at));
    end
    g1 = rtx_cycles[1] - rtx_cycles[0];
    g2 = rtx_cycles[2] - rtx_cycles[1];
    tb_note($sformatf("%s: timeouts %0d (from the last ACK), %0d and %0d cycles apart", c.name, first_gap, g1, g2));
    if (first_gap < unit - 480 || first_gap > 5 * unit + 2000)
      tb_fail($sformatf("%s: first timeout %0d cycles after the last ACK, expected %0d to %0d", c.name, first_gap,
                        unit - 480, 5 * unit + 2000));
    if (g1 < 2 * first_gap - slack || g1 > 2 * first_gap + slack)
      tb_fail($sformatf("%s: second timeout %0d cycles after the first, expected twice %0d within %0d", c.name, g1,
                        first_gap, slack));
    if (g2 < cap - 480 || g2 > cap + slack)
      tb_fail($sformatf("%s: third timeout %0d cycles after the second, expected RTO_MAX (%0d)", c.name, g2, cap));

    // the link heals and the block sends again in order from SND.UNA up to what it had sent
    env.link_out.drop_ppm = 0;
    env.skip_max_us = 0;
    cut = c.b_frames.size();
    una = c.d_ack_max;
    env.wait_done(list, "data after the timeouts");
    begin
      longint expect_off = una;
      for (int k = cut; k < c.b_frames.size() && expect_off < sent_max; k++) begin
        bmj_frame f = c.b_frames[k];
        longint off = seq_to_off(una, c.blk_isn, f.seg.seq);
        if (f.seg.payload_len() == 0) continue;
        if (off != expect_off && off != una)
          tb_fail($sformatf("%s: after the timeouts a segment at %0d, expected the frontier at %0d (SND.UNA %0d, sent up to %0d)",
                            c.name, off, expect_off, una, sent_max));
        expect_off = off + f.seg.payload_len();
      end
    end
    env.final_checks(0);
  endtask
endclass

// Zero window: the persist interval doubles after a probe, and RTO_MAX lowered below the next one limits it
class test_persist_backoff extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint unit = 1024 * 480;
    longint cap = 300 * 480;
    longint slack = unit / 2;
    longint probes[$];
    longint start, zero_at, g0, g1, g2;
    int seen;
    env.host.n_qp_used = 1;
    env.rto_min_us = 20;
    env.max_cycles = 2500000;
    env.peer.keep_frames = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.send_min = 1448 * 5;
    c.send_max = 1448 * 5;
    c.snd_wscale = 0;
    c.peer_wnd_init = 1448 * 14;
    c.p_rcv_wnd = 1448 * 14;
    c.p_adv_right = 1448 * 14;
    c.p_zero_window = 1;
    traffic(c, 1448 * 40, 0);
    list.push_back(c);
    install(c);
    start = env.time_in_cycles(cycle);
    seen = 0;
    zero_at = -1;
    while (probes.size() < 4) begin
      int count_before = probes.size();
      env.wait_cycles(16);
      if (zero_at < 0 && c.d_zero_since >= 0) begin
        zero_at = env.time_in_cycles(c.d_zero_since);
        env.skip_max_us = 1000000;
      end
      for (int k = seen; k < c.b_frames.size(); k++)
        if (c.b_frames[k].probe) probes.push_back(env.time_in_cycles(c.b_frames[k].first_cycle));
      seen = c.b_frames.size();
      // The first probe has armed the second interval already, so the new limit shows from the third
      if (count_before == 0 && probes.size() > 0) env.lite.write(REG_RTO_MAX, 300);
      if (env.time_in_cycles(cycle) - start > 2000000)
        tb_fail($sformatf("%s: %0d window probes in 2,000,000 cycles of time", c.name, probes.size()));
    end
    g0 = probes[0] - zero_at;
    g1 = probes[1] - probes[0];
    g2 = probes[2] - probes[1];
    tb_note($sformatf("%s: window probes %0d, %0d, %0d and %0d cycles apart", c.name, g0, g1, g2, probes[3] - probes[2]));
    if (g0 < unit - 480 || g0 > 5 * unit + 2000)
      tb_fail($sformatf("%s: first window probe %0d cycles after the window closed, expected %0d to %0d", c.name, g0,
                        unit - 480, 5 * unit + 2000));
    if (g1 < 2 * g0 - slack || g1 > 2 * g0 + slack)
      tb_fail($sformatf("%s: second window probe %0d cycles after the first, expected twice %0d within %0d", c.name, g1, g0,
                        slack));
    for (int k = 2; k < 4; k++)
      if (probes[k] - probes[k-1] < cap - 480 || probes[k] - probes[k-1] > cap + 20 * 480)
        tb_fail($sformatf("%s: window probe %0d came %0d cycles after the one before, expected RTO_MAX (%0d)", c.name, k,
                          probes[k] - probes[k-1], cap));
    if (c.b_nxt_max > c.p_adv_right) tb_fail("data sent past the closed window");
    env.skip_max_us = 0;
    c.p_zero_window = 0;
    c.p_ack_pending = 1;
    env.wait_done(list, "data after the window opened");
    env.final_checks(1);
  endtask
endclass

// Helpers for tests that lose one chosen segment of the block
class bmj_loss_test_base extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // Takes the first data segment of c at or above offset from off the block-to-peer link. The link delay must
  // be long enough for the test thread to find the frame there.
  task drop_segment(bmj_conn c, longint from, output longint off, output int len, input longint budget);
    longint start = cycle;
    forever begin
      foreach (env.link_out.q[i]) begin
        bmj_frame f = env.link_out.q[i];
        if (f.conn == c && f.seg != null && f.seg.payload_len() > 0 && seq_to_off(from, c.blk_isn, f.seg.seq) >= from) begin
          off = seq_to_off(from, c.blk_isn, f.seg.seq);
          len = f.seg.payload_len();
          env.link_out.q.delete(i);
          env.link_out.dropped++;
          return;
        end
      end
      env.wait_cycles(1);
      if (cycle - start > budget) tb_fail($sformatf("%s: no data segment at or above %0d in %0d cycles", c.name, from, budget));
    end
  endtask

  // Retransmitted data segments of c from frame index first on, as offsets and lengths
  function void retransmissions(bmj_conn c, ref longint offs[$], ref int lens[$], ref longint at[$]);
    longint sent_max = 0;
    offs.delete();
    lens.delete();
    at.delete();
    foreach (c.b_frames[k]) begin
      bmj_frame f = c.b_frames[k];
      int len = f.seg.payload_len();
      longint off = seq_to_off(sent_max, c.blk_isn, f.seg.seq);
      if (len == 0) continue;
      if (off < sent_max) begin
        offs.push_back(off);
        lens.push_back(len);
        at.push_back(f.first_cycle);
      end
      if (off + len > sent_max) sent_max = off + len;
    end
  endfunction

  // Waits until the peer has delivered three duplicate ACKs for SND.UNA at the block
  task wait_dupacks(bmj_conn c, longint dups_before, longint budget);
    longint start = cycle;
    while (c.d_dups_strict < dups_before + 3) begin
      env.wait_cycles(4);
      if (cycle - start > budget) tb_fail($sformatf("%s: three duplicate ACKs not delivered in %0d cycles", c.name, budget));
    end
  endtask
endclass

// One segment lost with SACK; while its hole waits, the peer sends data and opens its window
class test_sack_hole_update extends bmj_loss_test_base;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint hole, drop_at;
    int hole_len;
    longint offs[$], at[$];
    int lens[$];
    env.host.n_qp_used = 1;
    env.max_cycles = 600000;
    env.peer.keep_frames = 1;
    env.peer.cc.enabled = 1;
    env.link_in.delay = 300;
    env.peer.queue_depth = 64;
    env.link_out.delay = 300;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.p_rcv_wnd = 65536;
    c.peer_wnd_init = ((c.p_rcv_wnd >> c.snd_wscale) > 65535 ? 65535 : (c.p_rcv_wnd >> c.snd_wscale)) << c.snd_wscale;
    c.restart();
    // The peer acknowledges but has no data of its own until the loss
    traffic(c, 400000, 150000);
    c.p_target = 0;
    list.push_back(c);
    install(c);
    while (c.b_nxt_max < 60000) env.wait_cycles(16);
    drop_segment(c, c.b_nxt_max, hole, hole_len, 20000);
    drop_at = cycle;
    // new data from the peer and a window update reach the block while it recovers
    c.p_rcv_wnd = 262144;
    c.p_target = 150000;
    env.wait_done(list, "data");
    retransmissions(c, offs, lens, at);
    if (offs.size() == 0) tb_fail($sformatf("%s: the hole at %0d was never retransmitted", c.name, hole));
    foreach (offs[i]) begin
      tb_note($sformatf("%s: retransmission of %0d bytes at %0d, %0d cycles after the loss", c.name, lens[i], offs[i],
                        at[i] - drop_at));
      if (offs[i] < hole || offs[i] + lens[i] > hole + hole_len)
        tb_fail($sformatf("%s: retransmitted %0d..%0d, only the hole %0d..%0d was lost", c.name, offs[i], offs[i] + lens[i],
                          hole, hole + hole_len));
    end
    // RTO is at least 1,024 us, so a retransmission within 60 us is the fast one
    if (at[0] - drop_at > 30000)
      tb_fail($sformatf("%s: the hole was retransmitted %0d cycles after the loss, not by fast retransmit", c.name,
                        at[0] - drop_at));
    if (c.p_dup_bytes != 0) tb_fail($sformatf("%s: the peer received %0d bytes twice", c.name, c.p_dup_bytes));
    env.peer.cc.report();
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// RST during recovery: in the window but not at RCV.NXT it gets a challenge ACK, at RCV.NXT it resets
class test_rst_in_recovery extends bmj_loss_test_base;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint hole, dups;
    int hole_len, first;
    bmj_frame acks[$];
    bit challenged;
    longint start;
    longint unsigned resets_before;
    env.host.n_qp_used = 1;
    env.max_cycles = 1500000;
    env.peer.keep_frames = 1;
    env.link_in.delay = 300;
    env.peer.queue_depth = 64;
    env.link_out.delay = 300;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    // Buffers posted so the receive window covers the RST's sequence number, but the peer sends no data
    traffic(c, 2000000, 60000);
    c.p_target = 0;
    list.push_back(c);
    install(c);
    env.read_stat(19, resets_before);

    // first recovery: a RST 1,000 bytes into the window
    while (c.b_nxt_max < 60000) env.wait_cycles(16);
    wait_posted(c);
    dups = c.d_dups_strict;
    drop_segment(c, c.b_nxt_max, hole, hole_len, 20000);
    wait_dupacks(c, dups, 20000);
    first = c.b_frames.size();
    env.peer.send_seg(c, peer_segment(c, c.p_nxt + 1000, 0, TCP_RST));
    start = cycle;
    while (!challenged) begin
      env.wait_cycles(4);
      pure_acks(c, first, acks);
      foreach (acks[k]) if (seq_to_off(c.p_nxt, c.peer_isn, acks[k].seg.ack) == c.p_nxt) challenged = 1;
      if (cycle - start > 3000) tb_fail($sformatf("%s: no challenge ACK for a RST in the window during recovery", c.name));
    end
    if (!c.live) tb_fail($sformatf("%s: closed by a RST not at RCV.NXT", c.name));
    while (c.p_rcv.front < hole + hole_len + 20000) begin
      env.wait_cycles(16);
      if (cycle - start > 100000) tb_fail($sformatf("%s: stalled after the challenged RST", c.name));
    end

    // second recovery: a RST at RCV.NXT resets the connection
    dups = c.d_dups_strict;
    drop_segment(c, c.b_nxt_max, hole, hole_len, 20000);
    wait_dupacks(c, dups, 20000);
    c.aborting = 1;
    c.expect_close_status = ST_RESET;
    c.exempt = 1;
    env.peer.allow_rst = 1;
    env.peer.send_seg(c, peer_segment(c, c.p_nxt, 0, TCP_RST));
    start = cycle;
    while (!c.closed) begin
      env.wait_cycles(16);
      if (cycle - start > 20000) tb_fail($sformatf("%s: no closing STATE with RESET 20,000 cycles after a RST at RCV.NXT", c.name));
    end
    env.check_stat(19, resets_before + 1, "connections reset by the peer");
    env.final_checks(0);
  endtask
endclass

// The segment that carries the sequence number past 2^32 is lost, with timestamps on and SACK off
class test_wrap_recovery extends bmj_loss_test_base;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint hole, drop_at, wrap_off;
    int hole_len;
    longint offs[$], at[$];
    int lens[$];
    env.host.n_qp_used = 1;
    env.max_cycles = 1000000;
    env.peer.keep_frames = 1;
    env.peer.cc.enabled = 1;
    env.link_in.delay = 300;
    env.peer.queue_depth = 64;
    env.link_out.delay = 300;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 0);
    c.blk_isn = 32'hFFFF_FFFF - 32'd40000;
    c.peer_isn = 32'hFFFF_FFFF - 32'd30000;
    c.send_min = 4096;
    c.send_max = 4096;
    traffic(c, 200000, 60000);
    list.push_back(c);
    install(c);
    wrap_off = 64'h1_0000_0000 - longint'(c.blk_isn);
    drop_segment(c, wrap_off - c.seg_limit() + 1, hole, hole_len, 200000);
    drop_at = cycle;
    if (hole > wrap_off || hole + hole_len <= wrap_off)
      tb_note($sformatf("%s: the lost segment %0d..%0d does not straddle the wrap at %0d", c.name, hole, hole + hole_len, wrap_off));
    env.wait_done(list, "data");
    retransmissions(c, offs, lens, at);
    if (offs.size() == 0) tb_fail($sformatf("%s: the segment at %0d was never retransmitted", c.name, hole));
    foreach (offs[i]) begin
      tb_note($sformatf("%s: retransmission of %0d bytes at %0d, %0d cycles after the loss", c.name, lens[i], offs[i],
                        at[i] - drop_at));
      if (offs[i] < hole || offs[i] + lens[i] > hole + hole_len)
        tb_fail($sformatf("%s: retransmitted %0d..%0d, only %0d..%0d was lost", c.name, offs[i], offs[i] + lens[i], hole,
                          hole + hole_len));
    end
    if (at[0] - drop_at > 30000)
      tb_fail($sformatf("%s: the lost segment was retransmitted %0d cycles after the loss, not by fast retransmit", c.name,
                        at[0] - drop_at));
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// Keepalive probes on an idle connection: answered ones keep it, and after the last unanswered one it closes
class test_keepalive extends bmj_test;
  longint idle = 200 * 480;
  longint interval = 100 * 480;
  longint late = 5 * 480;
  int retries = 3;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // Waits for the next keepalive probe of c from frame index from on and checks that it left at due
  task next_probe(bmj_conn c, ref int from, input longint due, input string what);
    longint start = cycle;
    forever begin
      for (int k = from; k < c.b_frames.size(); k++)
        if (c.b_frames[k].probe) begin
          longint at = env.time_in_cycles(c.b_frames[k].first_cycle);
          from = k + 1;
          tb_note($sformatf("%s: %s %0d cycles from its due time", c.name, what, at - due));
          if (at < due - 480 || at > due + late)
            tb_fail($sformatf("%s: %s at cycle %0d, due at %0d (no earlier than 1 us before, at most 5 us after)", c.name,
                              what, at, due));
          return;
        end
      env.wait_cycles(16);
      if (env.time_in_cycles(cycle) > due + late + 480)
        tb_fail($sformatf("%s: no %s by cycle %0d of time, due at %0d", c.name, what, env.time_in_cycles(cycle), due));
    end
  endtask

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_cc_state st;
    longint due, start;
    int from;
    longint unsigned timeouts_before;
    env.host.n_qp_used = 1;
    env.max_cycles = 900000;
    env.peer.keep_frames = 1;
    env.peer.cc.enabled = 1;
    env.bring_up();
    env.lite.write(REG_KEEPALIVE, 200);
    env.lite.write(REG_KEEPALIVE_INTVL, 100);
    env.lite.write(REG_RETRY, 32'h3000 | (retries << 8) | 32'h6F);
    env.read_stat(20, timeouts_before);
    c = env.new_conn(0, 0, 1, 1);
    c.keepalive = 1;
    traffic(c, 20000, 20000);
    list.push_back(c);
    install(c);
    env.wait_done(list, "data");
    env.skip_max_us = 1000000;
    st = env.peer.cc.state_of(c);

    // answered probes, each KEEPALIVE after the last segment from the peer
    from = c.b_frames.size();
    for (int i = 0; i < 2; i++) begin
      longint answered = st.last_rx;
      next_probe(c, from, env.time_in_cycles(answered) + idle, $sformatf("answered keepalive probe %0d", i));
      start = cycle;
      while (st.last_rx == answered) begin
        env.wait_cycles(16);
        if (cycle - start > 20000) tb_fail($sformatf("%s: the peer's answer to a keepalive probe never arrived", c.name));
      end
    end
    if (!c.live) tb_fail($sformatf("%s: closed although its keepalive probes were answered", c.name));

    // unanswered probes every KEEPALIVE_INTVL, then a RST and TIMEOUT one interval after the last
    env.link_out.drop_ppm = 1000000;
    env.peer.allow_rst = 1;
    c.aborting = 1;
    c.exempt = 1;
    c.expect_close_status = ST_TIMEOUT;
    due = env.time_in_cycles(st.last_rx) + idle;
    for (int i = 0; i < retries; i++) begin
      next_probe(c, from, due, $sformatf("unanswered keepalive probe %0d", i));
      due = env.time_in_cycles(c.b_frames[from-1].first_cycle) + interval;
    end
    start = cycle;
    forever begin
      for (int k = from; k < c.b_frames.size(); k++) begin
        if (c.b_frames[k].probe) tb_fail($sformatf("%s: keepalive probe beyond RETRY[11:8] = %0d", c.name, retries));
      end
      if (c.closed) break;
      env.wait_cycles(16);
      if (env.time_in_cycles(cycle) > due + 40000)
        tb_fail($sformatf("%s: not closed 40,000 cycles of time after the last keepalive interval ran out", c.name));
    end
    if (env.time_in_cycles(cycle) < due - 480)
      tb_fail($sformatf("%s: closed at cycle %0d of time, before the last interval ran out at %0d", c.name,
                        env.time_in_cycles(cycle), due));
    env.skip_max_us = 0;
    env.check_stat(20, timeouts_before + 1, "connections closed because retries ran out");
    env.final_checks(0);
  endtask
endclass

// DCTCP with ECN: the block echoes the CE of each segment on its ACK, and as a sender cuts cwnd by alpha / 2
// once per observation window, with alpha from the marked fraction of each window
class test_ecn_dctcp extends bmj_test;
  longint smss = 1460;
  longint una;
  longint cwnd;
  longint ssthresh = longint'(1) << 40;
  longint acked_ca;
  longint alpha = 65535;
  longint window_end;
  longint window_bytes;
  longint window_marked;
  bit cut_in_window;
  int cuts;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // No frame either way for n cycles, long enough to cover a payload read
  task quiet_wait(int n);
    int still = 0;
    longint last = env.tx_frames + env.rx_frames;
    while (still < n) begin
      env.wait_cycles(16);
      if (env.tx_frames + env.rx_frames == last && env.link_in.pending() == 0 && env.link_out.pending() == 0) still += 16;
      else still = 0;
      last = env.tx_frames + env.rx_frames;
    end
  endtask

  // One ACK of one SMSS from the peer, with or without ECE, then the model's step and the block's flight
  task ack_step(bmj_conn c, bit ece, int step);
    bmj_seg s = peer_segment(c, c.p_nxt, 0);
    longint nxt_before = c.b_nxt_max;
    longint right = 2000000;
    longint flight, tol;
    int first = c.b_frames.size();
    bit cut = 0;
    una += smss;
    s.ack = off_to_seq(c.blk_isn, una);
    s.wnd = 16'((right - una) >> c.snd_wscale);
    if (ece) s.flags |= TCP_ECE;
    env.peer.send_seg(c, s);
    quiet_wait(1500);

    // the model, in the order the specification gives
    window_bytes += smss;
    if (ece) window_marked += smss;
    if (ece && !cut_in_window) begin
      ssthresh = cwnd - cwnd * alpha / 131072;
      if (ssthresh < 2 * smss) ssthresh = 2 * smss;
      cwnd = ssthresh;
      acked_ca = 0;
      cut = 1;
      cuts++;
    end else if (cwnd < ssthresh) begin
      cwnd += smss;
    end else begin
      acked_ca += smss;
      if (acked_ca >= cwnd) begin
        acked_ca -= cwnd;
        cwnd += smss;
      end
    end
    if (cut) cut_in_window = 1;
    if (una > window_end) begin
      alpha = alpha - alpha / 16 + window_marked * 65535 / window_bytes / 16;
      window_end = nxt_before;
      window_bytes = 0;
      window_marked = 0;
      // the cut of an ACK that ends a window counts for the new one
      cut_in_window = cut;
    end

    // the flight the block has left open
    flight = c.b_nxt_max - una;
    tol = 2 * smss + cwnd / 64;
    tb_note($sformatf("%s: step %0d, ACK %0d%s: flight %0d, model cwnd %0d, alpha %0d/65536", c.name, step, una,
                      ece ? " with ECE" : "", flight, cwnd, alpha));
    if (c.b_nxt_max > nxt_before && flight > cwnd + tol)
      tb_fail($sformatf("%s: step %0d: flight %0d after the ACK, the model's cwnd is %0d (allowed %0d more)", c.name, step,
                        flight, cwnd, tol));
    if (flight < cwnd - tol - smss)
      tb_fail($sformatf("%s: step %0d: flight %0d after the ACK with data queued, the model's cwnd is %0d", c.name, step,
                        flight, cwnd));

    // CWR goes with the first new data after a cut, and only then
    for (int k = first; k < c.b_frames.size(); k++) begin
      bmj_frame f = c.b_frames[k];
      longint off = seq_to_off(una, c.blk_isn, f.seg.seq);
      if (f.seg.payload_len() == 0 || off < nxt_before) continue;
      if (((f.seg.flags & TCP_CWR) != 0) != (off == cwr_due))
        tb_fail($sformatf("%s: step %0d: new data at %0d with CWR %0d, CWR due on the first new data after a cut (%0d)",
                          c.name, step, off, (f.seg.flags & TCP_CWR) != 0, cwr_due));
      if (off == cwr_due) cwr_due = -1;
    end
    if (cut && cwr_due < 0) cwr_due = c.b_nxt_max;
  endtask

  longint cwr_due = -1;

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_frame acks[$];
    bit ce[$];
    longint ends[$];
    int first, matched;
    env.host.n_qp_used = 1;
    env.max_cycles = 900000;
    env.peer.keep_frames = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 0, 0);
    c.ecn = 1;
    c.cc_algo = CC_DCTCP;
    c.snd_wscale = 7;
    c.peer_wnd_init = ((c.p_rcv_wnd >> 7) > 65535 ? 65535 : (c.p_rcv_wnd >> 7)) << 7;
    c.restart();
    c.auto_run = 0;
    traffic(c, 0, 0);
    c.p_hold = 1;
    list.push_back(c);
    install(c);

    // the block as receiver: each pure ACK carries the CE of its own segment (RFC 8257 section 3.2)
    void'(env.host.post(c, 30000, 0));
    wait_posted(c);
    quiet_wait(1500);
    first = c.b_frames.size();
    for (int k = 0; k < 30; k++) begin
      bmj_seg s = peer_segment(c, c.p_nxt, 1000);
      ce.push_back(($urandom % 100) < 40);
      s.tos = ce[k] ? 8'h03 : 8'h02;
      env.peer.send_seg(c, s);
      advance_peer(c, c.p_nxt + 1000);
      ends.push_back(c.p_nxt);
      env.wait_cycles(rand_range(60, 300));
    end
    c.rx_target = c.p_nxt;
    quiet_wait(1500);
    pure_acks(c, first, acks);
    matched = 0;
    foreach (acks[i]) begin
      longint a = seq_to_off(0, c.peer_isn, acks[i].seg.ack);
      foreach (ends[k])
        if (ends[k] == a) begin
          matched++;
          if (((acks[i].seg.flags & TCP_ECE) != 0) != ce[k])
            tb_fail($sformatf("%s: ACK of segment %0d has ECE %0d, the segment's CE was %0d", c.name, k,
                              (acks[i].seg.flags & TCP_ECE) != 0, ce[k]));
        end
    end
    if (matched != 30) tb_fail($sformatf("%s: %0d of 30 segments got their own pure ACK", c.name, matched));

    // the block as sender: ACKs of one SMSS with ECE on chosen steps
    void'(env.host.send(c, 300000, 0));
    c.tx_target = 300000;
    quiet_wait(1500);
    cwnd = 10 * smss;
    una = 0;
    window_end = 0;
    if (c.b_nxt_max != cwnd) tb_fail($sformatf("%s: %0d bytes sent in the initial window of 10 SMSS", c.name, c.b_nxt_max));
    for (int step = 1; step <= 40; step++) ack_step(c, step == 6 || step == 7 || step == 14 || step == 15 || step == 30, step);
    if (cuts < 3) tb_fail($sformatf("%s: only %0d cuts in the model; the steps no longer cross the windows", c.name, cuts));

    // the peer takes over and the rest of the data flows
    c.p_hold = 0;
    c.p_ack_pending = 1;
    env.wait_done(list, "data");
    env.final_checks(1);
  endtask
endclass

// NewReno or CUBIC with ECN: an ACK with ECE cuts cwnd as a loss would, at most once per window of data and
// without a retransmission, and the first new data after each cut carries CWR
class test_ecn_loss extends test_ecn_dctcp;
  int algo;
  longint cut_end = -1;

  function new(bmj_env env, string name, int algo);
    super.new(env, name);
    this.algo = algo;
  endfunction

  // One ACK of one SMSS from the peer, with or without ECE, then the model's step and the block's flight
  task loss_step(bmj_conn c, bit ece, int step);
    bmj_seg s = peer_segment(c, c.p_nxt, 0);
    longint nxt_before = c.b_nxt_max;
    longint flight_before = c.b_nxt_max - una;
    longint right = 2000000;
    longint flight, tol;
    int first = c.b_frames.size();
    bit cut = 0;
    una += smss;
    s.ack = off_to_seq(c.blk_isn, una);
    s.wnd = 16'((right - una) >> c.snd_wscale);
    if (ece) s.flags |= TCP_ECE;
    env.peer.send_seg(c, s);
    quiet_wait(1500);

    // the model: a cut as for a loss, once the ACK passes the SND.NXT of the previous cut
    if (ece && una > cut_end) begin
      ssthresh = (algo == CC_CUBIC) ? flight_before * 7 / 10 : flight_before / 2;
      if (ssthresh < 2 * smss) ssthresh = 2 * smss;
      cwnd = ssthresh;
      acked_ca = 0;
      cut_end = nxt_before;
      cut = 1;
      cuts++;
    end else if (cwnd < ssthresh) begin
      cwnd += smss;
    end else begin
      // CUBIC grows by its Reno-friendly rate this early in its epoch
      acked_ca += smss;
      if (acked_ca >= cwnd) begin
        acked_ca -= cwnd;
        cwnd += (algo == CC_CUBIC) ? smss * 17 / 32 : smss;
      end
    end

    flight = c.b_nxt_max - una;
    tol = 2 * smss + cwnd / 64;
    tb_note($sformatf("%s: step %0d, ACK %0d%s: flight %0d, model cwnd %0d", c.name, step, una,
                      ece ? " with ECE" : "", flight, cwnd));
    if (c.b_nxt_max > nxt_before && flight > cwnd + tol)
      tb_fail($sformatf("%s: step %0d: flight %0d after the ACK, the model's cwnd is %0d (allowed %0d more)", c.name, step,
                        flight, cwnd, tol));
    if (flight < cwnd - tol - smss)
      tb_fail($sformatf("%s: step %0d: flight %0d after the ACK with data queued, the model's cwnd is %0d", c.name, step,
                        flight, cwnd));

    // CWR goes with the first new data after a cut, and only then
    for (int k = first; k < c.b_frames.size(); k++) begin
      bmj_frame f = c.b_frames[k];
      longint off = seq_to_off(una, c.blk_isn, f.seg.seq);
      if (f.seg.payload_len() == 0 || off < nxt_before) continue;
      if (((f.seg.flags & TCP_CWR) != 0) != (off == cwr_due))
        tb_fail($sformatf("%s: step %0d: new data at %0d with CWR %0d, CWR due on the first new data after a cut (%0d)",
                          c.name, step, off, (f.seg.flags & TCP_CWR) != 0, cwr_due));
      if (off == cwr_due) cwr_due = -1;
    end
    if (cut && cwr_due < 0) cwr_due = c.b_nxt_max;
  endtask

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    env.host.n_qp_used = 1;
    env.max_cycles = 900000;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 0, 0);
    c.ecn = 1;
    c.cc_algo = algo;
    c.snd_wscale = 7;
    c.peer_wnd_init = ((c.p_rcv_wnd >> 7) > 65535 ? 65535 : (c.p_rcv_wnd >> 7)) << 7;
    c.restart();
    c.auto_run = 0;
    traffic(c, 0, 0);
    c.p_hold = 1;
    list.push_back(c);
    install(c);

    void'(env.host.send(c, 300000, 0));
    c.tx_target = 300000;
    quiet_wait(1500);
    cwnd = 10 * smss;
    una = 0;
    if (c.b_nxt_max != cwnd) tb_fail($sformatf("%s: %0d bytes sent in the initial window of 10 SMSS", c.name, c.b_nxt_max));
    // ECE on 7, 14 and 25 falls in the window of the cut before it
    for (int step = 1; step <= 40; step++)
      loss_step(c, step inside {6, 7, 14, 24, 25, 38}, step);
    if (cuts < 3) tb_fail($sformatf("%s: only %0d cuts in the model; the steps no longer cross the windows", c.name, cuts));

    // the peer takes over and the rest of the data flows
    c.p_hold = 0;
    c.p_ack_pending = 1;
    env.wait_done(list, "data");
    env.final_checks(1);
  endtask
endclass

function automatic bmj_test bmj_loss_test(bmj_env env, string name);
  case (name)
    "cc_lossy_newreno_sack": begin
      test_cc_lossy t = new(env, name, CC_NEWRENO, 1);
      return t;
    end
    "cc_lossy_newreno_nosack": begin
      test_cc_lossy t = new(env, name, CC_NEWRENO, 0);
      return t;
    end
    "cc_lossy_cubic_sack": begin
      test_cc_lossy t = new(env, name, CC_CUBIC, 1);
      return t;
    end
    "cc_lossy_cubic_nosack": begin
      test_cc_lossy t = new(env, name, CC_CUBIC, 0);
      return t;
    end
    "cc_lossy_dctcp_sack": begin
      test_cc_lossy t = new(env, name, CC_DCTCP, 1);
      return t;
    end
    "cc_lossy_dctcp_nosack": begin
      test_cc_lossy t = new(env, name, CC_DCTCP, 0);
      return t;
    end
    "pace_64": begin
      test_pace t = new(env, name, 64);
      return t;
    end
    "pace_1024": begin
      test_pace t = new(env, name, 1024);
      return t;
    end
    "pace_starve": begin
      test_pace_starve t = new(env, name);
      return t;
    end
    "pace_idle": begin
      test_pace_idle t = new(env, name);
      return t;
    end
    "rto_backoff": begin
      test_rto_backoff t = new(env, name);
      return t;
    end
    "persist_backoff": begin
      test_persist_backoff t = new(env, name);
      return t;
    end
    "sack_hole_update": begin
      test_sack_hole_update t = new(env, name);
      return t;
    end
    "rst_in_recovery": begin
      test_rst_in_recovery t = new(env, name);
      return t;
    end
    "wrap_recovery": begin
      test_wrap_recovery t = new(env, name);
      return t;
    end
    "keepalive": begin
      test_keepalive t = new(env, name);
      return t;
    end
    "ecn_dctcp": begin
      test_ecn_dctcp t = new(env, name);
      return t;
    end
    "ecn_newreno": begin
      test_ecn_loss t = new(env, name, CC_NEWRENO);
      return t;
    end
    "ecn_cubic": begin
      test_ecn_loss t = new(env, name, CC_CUBIC);
      return t;
    end
    default: return null;
  endcase
endfunction

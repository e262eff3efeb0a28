// Directed pacing tests of the design review cases Q1 to Q4 and R1

// Q1: payload reads that complete out of order, up to 1,250 ns, ahead of paced bookings. The reads are
// slower than the 1 us that PACE_LEAD covers at reset, so the test raises it as a driver would for such
// memory, to the slowest read plus the 800 ns that the reset value allows for the build.
class test_pace_q1 extends test_pace;
  function new(bmj_env env, string name);
    super.new(env, name, 16);
    load_gbps = 40.0;
    span_us = 200;
    n_bulk = 4;
    rd_lat_max = 600;
    set_lead = 1;
    pace_lead = int'(cycle_ns(rd_lat_max) + 1800.0 - 1000.0);
  endfunction
endclass

// Q2: the paced connections receive at line rate with delayed ACK off, so a lane ACK follows
// nearly every received segment, while unpaced bulk books runs of frames between paced ones
class test_pace_q2 extends test_pace;
  function new(bmj_env env, string name);
    super.new(env, name, 16);
    load_gbps = 40.0;
    span_us = 200;
    n_bulk = 4;
    with_raw = 0;
    peer_bytes = 1448 * 240;
  endfunction
endclass

// Q4: paced connections at 20% of the link beside unpaced bulk
class test_pace_q4 extends test_pace;
  function new(bmj_env env, string name);
    super.new(env, name, 16);
    load_gbps = 20.0;
    span_us = 200;
    n_bulk = 4;
    with_raw = 0;
  endfunction
endclass

// Paced connections beside unpaced bulk with jumbo segments (MSS 9,000, frames up to 9,074 bytes). A data
// segment books at most 1,538 bytes of wire time, so a jumbo frame runs up to 604 ns past its booking.
// +bulk_mss=1460 runs the same load with standard frames for comparison.
class test_pace_jumbo extends test_pace;
  function new(bmj_env env, string name);
    super.new(env, name, 16);
    load_gbps = 30.0;
    span_us = 200;
    n_bulk = 4;
    with_raw = 0;
    bulk_mss = 9000;
    void'($value$plusargs("bulk_mss=%d", bulk_mss));
  endfunction
endclass

// Paced jumbo frames: of twelve paced connections at 30 Gb/s, every third sends at MSS 9,000 and every
// fourth is IPv6 without timestamps (conn 3 is both), beside unpaced bulk at MSS 1,460 or, with
// bulk_mss 9,000, at jumbo size too. Each is checked against the wire bytes of its own frames.
class test_pace_jumbo_paced extends test_pace;
  function new(bmj_env env, string name, int bulk_mss);
    super.new(env, name, 12);
    load_gbps = 30.0;
    span_us = 400;
    weight_spread = 0.2;
    n_bulk = 4;
    with_raw = 0;
    paced_jumbo_every = 3;
    paced_plain6_every = 4;
    this.bulk_mss = bulk_mss;
  endfunction
endclass

// Q3: bounded credit. A paced connection after 1 ms idle, and one that shared the link with an
// over-subscribed neighbour and then runs alone, never exceed their rate by more than the credit.
class test_pace_q3 extends bmj_test;
  localparam real CREDIT_NS = 1024.0;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // No run of segments leaves faster than the rate allows, beyond the credit and the start tolerance
  function int check_rate(bmj_conn c, int first, string what);
    real step = real'(longint'(c.pace_ps) * 67109 / 1024) / 65536.0;
    real starts[$];
    real offs[$];
    real sum = 0.0;
    real worst = 0.0;
    for (int k = first; k < c.b_frames.size(); k++) begin
      bmj_frame f = c.b_frames[k];
      if (f.seg.payload_len() == 0) continue;
      starts.push_back(start_ns(f));
      offs.push_back(sum);
      sum += real'(wire_bytes(f)) * step;
    end
    for (int k = 1; k < starts.size(); k++)
      for (int j = 0; j < k; j++) begin
        real ahead = (offs[k] - offs[j]) - (starts[k] - starts[j]);
        if (ahead > worst) worst = ahead;
      end
    tb_note($sformatf("%s: %s, %0d segments, worst run ahead of the rate %.1f ns", c.name, what, starts.size(), worst));
    if (worst > CREDIT_NS + 16.0)
      tb_fail($sformatf("%s: %s, segments ran %.1f ns ahead of the rate, more than the %.0f ns credit", c.name, what,
                        worst, CREDIT_NS));
    return starts.size();
  endfunction

  virtual task body();
    bmj_conn idle, lone, hog;
    bmj_conn list[$];
    int first;
    env.host.n_qp_used = 2;
    env.max_cycles = 1500000;
    env.mac_tx.paced = 1;
    env.peer.keep_frames = 1;
    env.peer.expect_no_rtx = 1;
    env.bring_up();

    // 1 ms idle at 10 Gb/s
    idle = env.new_conn(0, 0, 1, 1);
    idle.pace_ps = 800;
    idle.auto_run = 0;
    traffic(idle, 0, 0);
    list.push_back(idle);
    install(idle);
    void'(env.host.send(idle, 1448 * 20, 0));
    idle.tx_target = 1448 * 20;
    env.wait_done(list, "burst before the idle spell");
    env.wait_cycles(480000);
    first = idle.b_frames.size();
    void'(env.host.send(idle, 1448 * 100, 0));
    idle.tx_target += 1448 * 100;
    env.wait_done(list, "data after 1 ms idle");
    if (check_rate(idle, first, "after 1 ms idle") < 100) tb_fail("too few segments after the idle spell");

    // 20 Gb/s beside a 100 Gb/s neighbour, then alone
    list.delete();
    lone = env.new_conn(1, 0, 1, 1);
    lone.pace_ps = 400;
    lone.auto_run = 0;
    traffic(lone, 0, 0);
    hog = env.new_conn(0, 0, 1, 1);
    hog.pace_ps = 80;
    traffic(hog, 1448 * 600, 0);
    install(lone);
    install(hog);
    void'(env.host.send(lone, 1448 * 400, 0));
    lone.tx_target = 1448 * 400;
    list.push_back(hog);
    env.wait_done(list, "over-subscribed neighbour");
    first = lone.b_frames.size();
    list.push_back(lone);
    env.wait_done(list, "alone after the neighbour");
    if (check_rate(lone, first, "alone after the neighbour") < 50) tb_fail("too few segments sent alone");
    env.final_checks(1);
  endtask
endclass

// R1: paced load summing to the line rate beside unpaced bulk, control and raw frames
class test_pace_r1 extends bmj_test;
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
    // Eight connections at 12.5 Gb/s each, 100 Gb/s in all
    for (int i = 0; i < 8; i++) begin
      bmj_conn c = env.new_conn(i % 2, 0, 1, 1);
      c.pace_ps = 640;
      traffic(c, 2000000, 0);
      paced.push_back(c);
      all.push_back(c);
    end
    // Unpaced bulk, and a connection that receives, so the block sends control segments
    for (int i = 0; i < 2; i++) begin
      bmj_conn c = env.new_conn(i % 2, 0, 1, 1);
      traffic(c, 200000, 200000);
      plain.push_back(c);
      all.push_back(c);
    end
    install_all(all);
    start = cycle;
    while (!env.conn_done(plain[0]) || !env.conn_done(plain[1])) begin
      bmj_cmd k = env.host.raw_send(0, other_frame(plain[0].peer_mac, env.local_mac, rand_range(60, 1518)));
      longint issued = cycle;
      raws.push_back(k);
      while (!k.raw.left) begin
        env.wait_cycles(8);
        if (cycle - issued > 9600)
          tb_fail($sformatf("raw frame %0d not sent in 20 us beside paced load at the line rate", raws.size()));
      end
      env.wait_cycles(rand_range(500, 2000));
      if (cycle - start > 900000) tb_fail("unpaced connections not done in 900,000 cycles beside paced load");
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
      tb_note($sformatf("%s: unpaced data at %.2f Gb/s beside 100 Gb/s of paced load", c.name, gbps));
      // Deficit round robin over ten connections gives each about 10 Gb/s
      if (gbps < 5.0) tb_fail($sformatf("%s: unpaced data at %.2f Gb/s, below half its share of 10 Gb/s", c.name, gbps));
    end
    tb_note($sformatf("%0d raw frames sent beside paced load", raws.size()));
    foreach (paced[i]) paced[i].exempt = 1;
    foreach (paced[i]) env.host.simple(paced[i], OP_ABORT);
    env.wait_done(paced, "abort of the paced connections");
    env.final_checks(0);
  endtask
endclass

function automatic bmj_test bmj_pace_test(bmj_env env, string name);
  case (name)
    "pace_q1": begin
      test_pace_q1 t = new(env, name);
      return t;
    end
    "pace_q2": begin
      test_pace_q2 t = new(env, name);
      return t;
    end
    "pace_q3": begin
      test_pace_q3 t = new(env, name);
      return t;
    end
    "pace_q4": begin
      test_pace_q4 t = new(env, name);
      return t;
    end
    "pace_jumbo": begin
      test_pace_jumbo t = new(env, name);
      return t;
    end
    "pace_jumbo_paced": begin
      test_pace_jumbo_paced t = new(env, name, 0);
      return t;
    end
    "pace_jumbo_paced_bulk": begin
      test_pace_jumbo_paced t = new(env, name, 9000);
      return t;
    end
    "pace_r1": begin
      test_pace_r1 t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

// Several paced connections beside an unpaced backlog, and jumbo segments of an active open on the small build

// Paced connections at the given rates beside one unpaced backlog, checked as test_pace_beside: every paced rate
// within 0.1% over the window and the wire busy at least 99% of it, so the backlog takes the rest of the line.
// Between frames of two different paced connections the gaps are often shorter than a standard frame.
class test_pace_mix extends test_pace_beside;
  function new(bmj_env env, string name, int line_gbps);
    super.new(env, name, line_gbps, 1);
  endfunction

  // The nearest pacing interval in ps a byte
  function void add_rate(real gbps);
    paced_ps.push_back(int'(8000.0 / gbps));
  endfunction
endclass

// CONNECT with MSS 9,000 on both sides, then sends of 9,000 to 30,000 bytes that the peer acknowledges as they
// arrive. The peer checks every byte, the host every completion, and any assertion in the block stops the run.
class test_jumbo_connect extends bmj_conn_test;
  localparam int MSS = 9000;
  localparam longint BYTES = 2000000;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_open o;
    int jumbo = 0, longest = 0;
    env.host.n_qp_used = 1;
    env.time_wait_us = tw_us;
    env.max_cycles = 1500000;
    env.peer.keep_frames = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.rcv_wscale = 7;
    c.send_min = 9000;
    c.send_max = 30000;
    traffic(c, BYTES, 0);
    list.push_back(c);
    o = op.track(c, 0);
    o.cmd_mss = MSS;
    o.peer_mss = MSS;
    o.peer_wscale = 9;
    o.peer_ecn = 0;
    open_active(c, 0);
    negotiated(c, 1, 1, 0, 9, 7, MSS);
    env.wait_done(list, "data");

    // the stream went out in jumbo frames
    foreach (c.b_frames[k]) begin
      int len = c.b_frames[k].data.size();
      if (len > 1514) jumbo++;
      if (len > longest) longest = len;
    end
    tb_note($sformatf("%s: %0d bytes sent, %0d frames longer than 1,514 bytes, the longest %0d bytes", c.name, BYTES,
                      jumbo, longest));
    if (jumbo == 0) tb_fail("test plan: no jumbo frame sent at MSS 9,000");

    close_host_first(c);
    env.final_checks(1);
    counts(1, 1, 0, 0, 0);
    env.tshark_checks(0);
  endtask
endclass

// 40 and 10 Gb/s are 200 and 800 ps a byte; 35, 25 and 15 Gb/s are 229, 320 and 533; 8, 6 and 4 Gb/s are 1,000,
// 1,333 and 2,000
function automatic bmj_test pace_mix_test(bmj_env env, string name);
  case (name)
    "pace_two_40": begin
      test_pace_mix t = new(env, name, 100);
      repeat (2) t.add_rate(40.0);
      return t;
    end
    "pace_three_75": begin
      test_pace_mix t = new(env, name, 100);
      t.add_rate(35.0);
      t.add_rate(25.0);
      t.add_rate(15.0);
      return t;
    end
    "pace_two_10": begin
      test_pace_mix t = new(env, name, 25);
      repeat (2) t.add_rate(10.0);
      return t;
    end
    "pace_three_18": begin
      test_pace_mix t = new(env, name, 25);
      t.add_rate(8.0);
      t.add_rate(6.0);
      t.add_rate(4.0);
      return t;
    end
    "jumbo_connect": begin
      test_jumbo_connect t = new(env, name);
      return t;
    end
    default: return null;
  endcase
endfunction

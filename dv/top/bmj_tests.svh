// Top-level tests, chosen with +test=NAME

class bmj_test;
  bmj_env env;
  string name;

  function new(bmj_env env, string name);
    this.env = env;
    this.name = name;
  endfunction

  virtual task body();
  endtask

  task run();
    env.test_name = name;
    tb_note($sformatf("test %s, DATA_W %0d, %0d connections, %0d queue pairs", name, env.data_w, env.n_conn, env.n_qp));
    body();
    env.pass();
  endtask

  // Offloads a connection and waits for its handle
  task install(bmj_conn c);
    longint start = cycle;
    env.host.offload(c);
    while (!c.have_handle) begin
      env.wait_cycles(16);
      if (cycle - start > 40000) tb_fail($sformatf("%s: OFFLOAD not completed in 40,000 cycles", c.name));
    end
  endtask

  task install_all(bmj_conn list[$]);
    bit all;
    longint start = cycle;
    foreach (list[i]) env.host.offload(list[i]);
    do begin
      env.wait_cycles(32);
      all = 1;
      foreach (list[i]) if (!list[i].have_handle) all = 0;
      if (cycle - start > 400000) tb_fail("OFFLOAD commands not completed in 400,000 cycles");
    end while (!all);
  endtask

  // Waits until nothing has moved in either direction for 150 cycles
  task idle_wait();
    int quiet = 0;
    longint last = env.tx_frames;
    while (quiet < 150) begin
      env.wait_cycles(1);
      if (env.tx_frames == last && !env.mac_rx.busy() && env.link_in.pending() == 0 && env.link_out.pending() == 0 &&
          !env.mac_tx.in_frame && !env.mac_tx.vif.tvalid)
        quiet++;
      else quiet = 0;
      last = env.tx_frames;
    end
  endtask

  // A segment of the peer's stream built by the test, which keeps the peer's own sender out of the way
  function bmj_seg peer_segment(bmj_conn c, longint off, int len, byte unsigned flags = 0);
    bmj_seg s = env.peer.make_seg(c);
    s.seq = off_to_seq(c.peer_isn, off);
    for (int i = 0; i < len; i++) s.payload.push_back(stream_byte(c.rx_salt, off + i));
    s.flags |= flags;
    if (len > 0) s.flags |= TCP_PSH;
    if (off + len > c.p_max) c.p_max = off + len;
    return s;
  endfunction

  function void advance_peer(bmj_conn c, longint to);
    if (to > c.p_nxt) c.p_nxt = to;
    if (to > c.p_max) c.p_max = to;
    c.p_target = c.p_nxt;
  endfunction

  function bit posts_open(bmj_conn c);
    foreach (env.host.cmds[k]) if (env.host.cmds[k].conn == c && env.host.cmds[k].opcode == OP_POST_RECV) return 1;
    return 0;
  endfunction

  task wait_posted(bmj_conn c);
    longint start = cycle;
    while (posts_open(c)) begin
      env.wait_cycles(16);
      if (cycle - start > 20000) tb_fail($sformatf("%s: POST_RECV not completed in 20,000 cycles", c.name));
    end
  endtask

  // Pure ACKs (not probes) the block sent on a connection since frame index from
  function void pure_acks(bmj_conn c, int from, ref bmj_frame acks[$]);
    acks.delete();
    for (int i = from; i < c.b_frames.size(); i++)
      if (c.b_frames[i].seg.payload_len() == 0 && !c.b_frames[i].probe && !(c.b_frames[i].seg.flags & TCP_FIN))
        acks.push_back(c.b_frames[i]);
  endfunction

  function void traffic(bmj_conn c, longint tx, longint rx);
    c.tx_target = tx;
    c.rx_target = rx;
    c.p_target = rx;
  endfunction

  // Forgets every connection and transfer, as the block does while reset is held
  function void forget_all();
    env.next_pcaps();
    foreach (env.conns[i]) env.drop_conn(env.conns[i]);
    env.conns.delete();
    env.mem.retire_buffers();
    env.init_done = 0;
    env.enabled = 0;
    env.rx_frames = 0;
    env.tx_frames = 0;
    env.rx_before_init = 0;
    env.rx_mac_errors = 0;
    env.rx_corrupt = 0;
    env.peer.total_data_segs = 0;
    env.peer.total_pure_acks = 0;
    env.peer.total_probes = 0;
    env.peer.total_rtx_segs = 0;
    env.mem.reset_bus();
    env.lite.reset_bus();
    env.mac_rx.reset_bus();
    env.mac_tx.reset_bus();
    env.link_in.clear();
    env.link_out.clear();
    foreach (env.host.qps[i]) env.host.clear_qp(env.host.qps[i]);
    env.host.cmds.delete();
    env.host.work.delete();
  endfunction

  task close_all(bmj_conn list[$]);
    foreach (list[i]) env.host.simple(list[i], OP_CLOSE);
    env.wait_done(list, "close");
    foreach (list[i])
      if (!list[i].fin_reported) tb_fail($sformatf("%s: closed without a peer-closed report", list[i].name));
  endtask
endclass

// One connection each way, random send and buffer sizes and alignments, then CLOSE
class test_smoke extends bmj_test;
  bit ipv6;

  function new(bmj_env env, string name, bit ipv6);
    super.new(env, name);
    this.ipv6 = ipv6;
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    env.host.n_qp_used = 2;
    env.host.split_offload = 1;
    env.mem.ready_pct = 70;
    env.mac_tx.ready_pct = 80;
    env.bring_up();
    c = env.new_conn(1, ipv6, 1, 1);
    c.send_min = 1;
    c.send_max = 6000;
    c.post_min = 1;
    c.post_max = 5000;
    c.p_seg_min = 1;
    c.p_seg_max = 1460;
    traffic(c, 48000, 48000);
    list.push_back(c);
    install(c);
    env.wait_done(list, "data");
    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Sixty-four connections at once over eight queue pairs
class test_multi_conn extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    int n = 64;
    longint bytes = 12000;
    void'($value$plusargs("conns=%d", n));
    void'($value$plusargs("bytes=%d", bytes));
    env.host.n_qp_used = 8;
    env.bring_up();
    for (int i = 0; i < n; i++) begin
      bmj_conn c = env.new_conn(i % 8, i % 3 == 2, i % 2 == 0, i % 4 < 2);
      c.send_max = 4000;
      c.post_max = 4000;
      c.p_seg_min = 200;
      traffic(c, bytes, bytes);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Cycles from the last beat of an in-order segment to the first beat of its ACK
class test_ack_latency extends bmj_test;
  longint lat_min = -1;
  longint lat_max = -1;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  task background();
    int unsigned v;
    while (1) begin
      env.lite.read(REG_STAT_LO + 8 * ($urandom % 13), v);
      env.wait_cycles(rand_range(50, 250));
    end
  endtask

  task sample(bmj_conn c, int len, int nsack);
    bmj_seg s;
    int count = env.peer.latency_samples.size();
    longint start;
    // Buffers are posted between samples only, because a window update would make the transmit side busy
    c.post_hold = 0;
    while (c.posted_confirmed_end < c.p_nxt + len || env.host.cmds.num() > 0) env.wait_cycles(16);
    c.post_hold = 64'h7FFF_FFFF_FFFF;
    idle_wait();
    s = env.peer.make_seg(c);
    s.seq = off_to_seq(c.peer_isn, c.p_nxt);
    for (int i = 0; i < len; i++) s.payload.push_back(stream_byte(c.rx_salt, c.p_nxt + i));
    s.flags |= TCP_PSH;
    // D-SACK blocks over block data the peer already acknowledged, as many as the MTU leaves room for
    while (nsack > 0 && 20 + 12 + 4 + 8 * nsack + len > 1500 - (c.ipv6 ? 40 : 20)) nsack--;
    s.nsack = nsack;
    for (int k = 0; k < nsack; k++) begin
      s.sack_left[k] = off_to_seq(c.blk_isn, 100 * k);
      s.sack_right[k] = off_to_seq(c.blk_isn, 100 * k + 50);
    end
    env.peer.send_seg(c, s);
    c.p_nxt += len;
    c.p_max = c.p_nxt;
    start = cycle;
    while (env.peer.latency_samples.size() == count) begin
      env.wait_cycles(1);
      if (cycle - start > 3000) tb_fail($sformatf("%s: no pure ACK for a %0d-byte in-order segment", c.name, len));
    end
    begin
      longint got = env.peer.latency_samples[count];
      if (lat_min < 0 || got < lat_min) lat_min = got;
      if (got > lat_max) lat_max = got;
      if (got != ACK_LATENCY_CYCLES || got > ACK_LATENCY_LIMIT)
        tb_fail($sformatf("%s: ACK latency %0d cycles for a %0d-byte segment with %0d SACK blocks, expected %0d", c.name,
                          got, len, nsack, ACK_LATENCY_CYCLES));
    end
  endtask

  virtual task body();
    bmj_conn list[$];
    int lengths[$];
    int total = 0;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.host.qps[0].coal_count = 4;
    env.bring_up();
    env.lite.write(qp_reg(0, QP_COAL_TIME), 5);
    list.push_back(env.new_conn(0, 0, 0, 0));
    list.push_back(env.new_conn(0, 0, 1, 0));
    list.push_back(env.new_conn(0, 1, 1, 1));
    list.push_back(env.new_conn(0, 0, 0, 1));
    for (int i = 1; i <= 64; i++) lengths.push_back(i);
    foreach (list[i]) begin
      bmj_conn c = list[i];
      c.post_min = 2048;
      c.post_max = 4096;
      traffic(c, 400, 0);
      c.rx_target = 400000;
    end
    install_all(list);
    foreach (list[i]) while (list[i].tx_completed < 400) env.wait_cycles(64);
    fork
      background();
    join_none
    foreach (list[i]) begin
      bmj_conn c = list[i];
      int sl = c.seg_limit();
      int lens[$] = lengths;
      int max_sack = !c.sack ? 0 : c.ts ? 3 : 4;
      int longer[17] = '{65, 95, 96, 97, 127, 128, 129, 255, 256, 257, 511, 512, 513, 1000, 1023, 1024, 1025};
      foreach (longer[k]) lens.push_back(longer[k]);
      lens.push_back(sl - 33);
      lens.push_back(sl - 1);
      lens.push_back(sl);
      foreach (lens[k]) begin
        sample(c, lens[k], max_sack > 0 ? k % (max_sack + 1) : 0);
        total++;
      end
    end
    if (lat_min != lat_max || total == 0) tb_fail($sformatf("ACK latency not one fixed count: %0d to %0d cycles", lat_min, lat_max));
    $display("ACK LATENCY %0d cycles from last beat in to first ACK beat out, one count over %0d samples (at most %0d required)",
             lat_max, total, ACK_LATENCY_LIMIT);
    foreach (list[i]) begin
      list[i].p_target = list[i].p_nxt;
      list[i].rx_target = list[i].p_nxt;
    end
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Every send size through one MSS and around two, three and four, at every alignment
class test_send_sizes extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    int sizes[$];
    int top = 0;
    void'($value$plusargs("size_top=%d", top));
    env.host.n_qp_used = 2;
    env.bring_up();
    for (int i = 0; i < 8; i++) begin
      bmj_conn c = env.new_conn(i % 2, i >= 6, i % 2, 1);
      traffic(c, 0, 2000);
      list.push_back(c);
    end
    if (top == 0) top = list[0].seg_limit() + 64;
    for (int s = 1; s <= top; s++) sizes.push_back(s);
    for (int m = 2; m <= 4; m++)
      for (int d = -2; d <= 2; d++) sizes.push_back(m * 1448 + d);
    foreach (sizes[i]) begin
      bmj_conn c = list[i % 8];
      c.send_len_list.push_back(sizes[i]);
      c.send_align_list.push_back((sizes[i] * 11) % 64);
      c.tx_target += sizes[i];
    end
    install_all(list);
    env.wait_done(list, "sends");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Posted buffers of every small size and alignment, and segments running past the posted space
class test_recv_buffers extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    env.host.n_qp_used = 1;
    env.bring_up();
    for (int i = 0; i < 3; i++) begin
      bmj_conn c = env.new_conn(0, 0, i != 1, i == 2);
      c.post_min = 1;
      c.post_max = i == 0 ? 300 : 3000;
      c.post_align = -1;
      c.p_seg_min = 1;
      c.p_seg_max = 1460;
      c.p_overshoot = (i == 2);
      c.p_rto_cycles = 3000;
      traffic(c, 1000, 60000);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// Three out-of-order segments while the block has data queued give three pure duplicate ACKs
class test_dupack_ooo extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function int dup_acks(bmj_conn c, longint hole, longint from);
    int n = 0;
    foreach (c.b_pure_ack_offs[i]) if (c.b_pure_ack_offs[i] == hole && c.b_pure_ack_cycles[i] >= from) n++;
    return n;
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_seg s;
    longint hole, first;
    env.host.n_qp_used = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    c.post_min = 4096;
    c.post_max = 4096;
    c.send_min = 16384;
    c.send_max = 16384;
    traffic(c, 200000, 32768);
    c.p_hold = 1;
    list.push_back(c);
    install(c);
    while (c.posted_confirmed_end < 32768 || c.b_nxt_max < 8 * 1448) env.wait_cycles(16);
    env.wait_quiet(300);
    if (c.tx_submitted <= c.b_nxt_max) tb_fail("block has no queued data for the duplicate-ACK check");
    s = env.peer.make_seg(c);
    s.seq = off_to_seq(c.peer_isn, c.p_nxt);
    for (int i = 0; i < 1000; i++) s.payload.push_back(stream_byte(c.rx_salt, c.p_nxt + i));
    env.peer.send_seg(c, s);
    c.p_nxt += 1000;
    c.p_max = c.p_nxt;
    env.wait_cycles(300);
    hole = c.p_nxt;
    first = cycle;
    for (int k = 1; k <= 3; k++) begin
      s = env.peer.make_seg(c);
      s.seq = off_to_seq(c.peer_isn, hole + 500 * k);
      for (int i = 0; i < 500; i++) s.payload.push_back(stream_byte(c.rx_salt, hole + 500 * k + i));
      env.peer.send_seg(c, s);
      env.wait_cycles(300);
      if (dup_acks(c, hole, first) != k)
        tb_fail($sformatf("%0d pure duplicate ACKs after %0d out-of-order segments", dup_acks(c, hole, first), k));
    end
    env.wait_cycles(2000);
    if (dup_acks(c, hole, first) != 3)
      tb_fail($sformatf("%0d pure duplicate ACKs for 3 out-of-order segments", dup_acks(c, hole, first)));
    s = env.peer.make_seg(c);
    s.seq = off_to_seq(c.peer_isn, hole);
    for (int i = 0; i < 500; i++) s.payload.push_back(stream_byte(c.rx_salt, hole + i));
    env.peer.send_seg(c, s);
    env.wait_cycles(400);
    if (c.b_ack_last < hole + 500) tb_fail($sformatf("ACK %0d after the hole was filled, expected at least %0d", c.b_ack_last, hole + 500));
    tb_note($sformatf("ACK %0d after the hole was filled; the block %s the out-of-order data", c.b_ack_last,
                      c.b_ack_last == hole + 2000 ? "kept" : "dropped"));
    c.p_nxt = c.b_ack_last;
    c.p_hold = 0;
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Drops, duplicates, reordering, corruption, MAC errors and delay in both directions
class test_lossy_link extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_link links[2] = '{env.link_in, env.link_out};
    env.host.n_qp_used = 2;
    env.rto_min_us = 20;
    env.bring_up();
    foreach (links[i]) begin
      links[i].drop_ppm = 20000;
      links[i].dup_ppm = 10000;
      links[i].reorder_ppm = 20000;
      links[i].corrupt_ppm = 10000;
      links[i].jitter = 40;
      links[i].delay = 20;
    end
    env.link_in.mac_error_ppm = 10000;
    env.peer.check_cwnd = 1;
    for (int i = 0; i < 8; i++) begin
      bmj_conn c = env.new_conn(i % 2, i >= 6, i % 4 != 3, i % 2 == 0);
      c.p_rto_cycles = 12000;
      c.send_max = 6000;
      c.post_max = 6000;
      c.p_seg_min = 100;
      traffic(c, 40000, 40000);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    tb_note($sformatf("link in: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted, %0d MAC errors",
                      env.link_in.dropped, env.link_in.duplicated, env.link_in.reordered, env.link_in.corrupted,
                      env.link_in.mac_errors));
    tb_note($sformatf("link out: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted", env.link_out.dropped,
                      env.link_out.duplicated, env.link_out.reordered, env.link_out.corrupted));
    if (env.link_in.corrupted == 0 || env.link_in.dropped == 0 || env.link_out.dropped == 0)
      tb_fail("the link impairments never fired; lengthen the test");
    env.final_checks(0);
    env.tshark_checks(int'(env.rx_corrupt));
  endtask
endclass

// Reset in mid-traffic, a register read in the first cycle after it, and a fresh start
class test_reset_mid_traffic extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_conn c;
    bmj_lite_req first;
    env.host.n_qp_used = 2;
    env.bring_up();
    for (int i = 0; i < 4; i++) begin
      c = env.new_conn(i % 2, i == 3, 1, 1);
      traffic(c, 400000, 400000);
      list.push_back(c);
    end
    install_all(list);
    env.wait_cycles(rand_range(8000, 16000));
    if (env.tx_frames == 0 || env.rx_frames == 0) tb_fail("no traffic before the reset");

    // reset, with the ID read presented in the first cycle after it
    env.rst_next = 0;
    env.wait_cycles(rand_range(2, 40));
    forget_all();
    first = env.lite.push(0, REG_ID);
    env.rst_next = 1;
    while (!first.done) env.wait_cycles(1);
    if (first.issued != env.reset_released)
      tb_fail($sformatf("register read presented %0d cycles after reset ended", first.issued - env.reset_released));
    if (first.rdata != ID_VALUE) tb_fail($sformatf("ID reads 0x%08x in the first access after reset", first.rdata));

    // two frames and a doorbell before the sweep ends
    c = env.new_conn(0, 0, 1, 0);
    traffic(c, 30000, 30000);
    begin
      bmj_frame f = new();
      bmj_seg s = env.peer.make_seg(c);
      s.seq = c.peer_isn;
      f.seg = s;
      f.data = s.build();
      f.conn = null;
      env.link_in.push(f);
      f = new();
      f.seg = s;
      f.data = s.build();
      env.link_in.push(f);
    end
    env.configure();
    env.host.offload(c);
    env.wait_init();
    if (env.rx_before_init != 2) tb_fail($sformatf("%0d frames delivered before INIT_DONE, expected 2", env.rx_before_init));
    env.enable();
    list.delete();
    list.push_back(c);
    while (!c.have_handle) env.wait_cycles(16);
    env.wait_done(list, "data after reset");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// ABORT during a burst of long frames, then OFFLOAD again on the same tuple
class test_abort_reoffload extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn old_conn, c, other;
    bmj_conn list[$];
    bmj_cmd stale;
    int unsigned old_handle;
    longint start;
    env.host.n_qp_used = 1;
    env.bring_up();
    old_conn = env.new_conn(0, 0, 1, 1);
    old_conn.post_min = 8192;
    old_conn.post_max = 16384;
    old_conn.p_seg_min = 1448;
    old_conn.p_seg_max = 1448;
    traffic(old_conn, 100000, 400000);
    other = env.new_conn(0, 1, 1, 0);
    traffic(other, 20000, 20000);
    install(old_conn);
    install(other);
    while (old_conn.p_nxt < 40000) env.wait_cycles(16);

    // abort with long frames back to back on the wire_clock
    env.mac_rx.back_to_back = 1;
    env.peer.queue_depth = 8;
    env.wait_cycles(rand_range(100, 400));
    old_handle = old_conn.handle;
    env.host.simple(old_conn, OP_ABORT);
    start = cycle;
    while (!old_conn.closed) begin
      env.wait_cycles(16);
      if (cycle - start > 100000) tb_fail("ABORT did not reach its closed report");
    end
    env.mac_rx.back_to_back = 0;
    env.peer.queue_depth = 2;
    env.peer.allow_rst = 1;
    env.wait_quiet(200);
    env.next_pcaps();

    // same tuple, new sequence numbers and contents
    c = env.new_conn(0, 0, 1, 1);
    c.local_port = old_conn.local_port;
    c.peer_port = old_conn.peer_port;
    c.peer_ip = old_conn.peer_ip;
    c.peer_mac = old_conn.peer_mac;
    c.blk_isn = old_conn.blk_isn + 32'h4000_0000;
    c.peer_isn = old_conn.peer_isn + 32'h4000_0000;
    c.name = "re-offloaded conn";
    c.restart();
    c.generation = old_conn.generation + 1;
    env.peer.remove(old_conn);
    env.peer.add(c);
    traffic(c, 30000, 30000);
    install(c);
    if (c.handle == old_handle) tb_fail($sformatf("re-offload reused handle 0x%0h", old_handle));
    tb_note($sformatf("handles: old 0x%0h, new 0x%0h", old_handle, c.handle));

    // the old handle names no connection now
    old_conn.handle = old_handle;
    stale = env.host.send(old_conn, 100, 0);
    stale.exp_status = ST_UNKNOWN_CONN;
    start = cycle;
    while (env.host.cmds.exists(stale.cookie)) begin
      env.wait_cycles(16);
      if (cycle - start > 20000) tb_fail("SEND on the old handle never completed");
    end
    list.push_back(c);
    list.push_back(other);
    env.wait_done(list, "data after re-offload");
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// One queue pair left unreaped and another in error while the rest run at line rate
class test_completion_ring_full extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_conn rest[$];
    bmj_conn held[$];
    bmj_qp stalled, broken;
    int unsigned v;
    longint start;
    env.host.n_qp_used = 6;
    env.host.qps[0].cq_log = 4;
    env.mac_rx.back_to_back = 1;
    env.peer.queue_depth = 4;
    env.bring_up();
    stalled = env.host.qps[0];
    broken = env.host.qps[1];
    for (int i = 0; i < 12; i++) begin
      bmj_conn c = env.new_conn(i % 6, 0, 1, 1);
      c.p_seg_min = 1448;
      c.p_seg_max = 1448;
      traffic(c, 30000, 60000);
      list.push_back(c);
      if (i % 6 == 0) held.push_back(c);
      else if (i % 6 != 1) rest.push_back(c);
      else c.exempt = 1;
    end
    install_all(list);
    stalled.reap = 0;
    broken.reap = 0;
    broken.lenient = 1;
    env.mem.err_lo.push_back(broken.cq_base);
    env.mem.err_hi.push_back(broken.cq_base + 32 * broken.cq_size());
    env.wait_done(rest, "queue pairs still served");
    if (stalled.cq_written - stalled.cq_reaped != stalled.cq_size() - 1)
      tb_fail($sformatf("unreaped ring holds %0d entries, expected it full at %0d", stalled.cq_written - stalled.cq_reaped,
                        stalled.cq_size() - 1));
    env.lite.read(qp_reg(1, QP_STATUS), v);
    if (!v[0]) tb_fail("QP_STATUS.ERROR clear after an SLVERR on the completion ring");
    start = cycle;
    while (broken.irqs == 0) begin
      env.wait_cycles(16);
      if (cycle - start > 5000) tb_fail("no interrupt from the queue pair in error");
    end

    // the held queue pair catches up once it is reaped again
    stalled.reap = 1;
    env.wait_done(held, "held completions");

    // the broken one resumes after W1C
    env.mem.err_lo.delete();
    env.mem.err_hi.delete();
    env.lite.write(qp_reg(1, QP_STATUS), 1);
    env.lite.read(qp_reg(1, QP_STATUS), v);
    if (v[0]) tb_fail("QP_STATUS.ERROR still set after writing 1");
    begin
      int unsigned head;
      void'(env.host.send(list[1], 64, 0));
      start = cycle;
      do begin
        env.wait_cycles(64);
        env.lite.read(qp_reg(1, QP_SQ_HEAD), head);
        if (cycle - start > 20000)
          tb_fail($sformatf("QP 1 SQ_HEAD stays at %0d, tail %0d, after its error was cleared", head, broken.sq_tail));
      end while (head != broken.sq_tail);
    end
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Minimum frames of one connection back to back
class test_min_segments extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    int n = 2000;
    env.host.n_qp_used = 1;
    env.bring_up();
    c = env.new_conn(0, 0, 0, 0);
    c.post_min = 2048;
    c.post_max = 2048;
    c.p_seg_min = 1;
    c.p_seg_max = 1;
    traffic(c, 0, n);
    list.push_back(c);
    install(c);
    while (c.posted_confirmed_end < n || c.blk_right < n) env.wait_cycles(16);
    env.mac_rx.back_to_back = 1;
    env.peer.queue_depth = 64;
    env.wait_done(list, "minimum segments");
    if (env.mac_rx.accepted_frames < n) tb_fail("fewer frames than segments");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Peer window closes with data queued, probes follow, then the window opens
class test_zero_window extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint start;
    env.host.n_qp_used = 1;
    env.rto_min_us = 20;
    env.probe_min_gap = 20 * 480;
    env.bring_up();
    c = env.new_conn(0, 0, 1, 1);
    // Whole segments fill the window exactly, so it closes whatever the sender's SWS rules
    c.send_min = 1448 * 5;
    c.send_max = 1448 * 5;
    c.snd_wscale = 0;
    c.peer_wnd_init = 1448 * 14;
    c.p_rcv_wnd = 1448 * 14;
    c.p_adv_right = 1448 * 14;
    c.p_zero_window = 1;
    traffic(c, 1448 * 80, 4000);
    list.push_back(c);
    install(c);
    start = cycle;
    while (c.b_probes < 3) begin
      env.wait_cycles(64);
      if (cycle - start > 200000) tb_fail($sformatf("%0d window probes in 200,000 cycles of zero window", c.b_probes));
    end
    if (c.b_nxt_max > c.p_adv_right) tb_fail("data sent past the closed window");
    c.p_zero_window = 0;
    c.p_ack_pending = 1;
    env.wait_done(list, "data after the window opened");
    tb_note($sformatf("%0d window probes", c.b_probes));
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Line rate both ways with 1,024 connections, then minimum-size ACKs at 148.8 Mpps
class test_throughput extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_conn ackers[$];
    int n = 1024;
    longint window = 400000;
    longint ack_cycles = 20000;
    longint unsigned drop0, drop1, frames0, frames1;
    longint sent;
    longint delivered0;
    real rx_gbps, tx_gbps, rx_good, tx_good, mpps;
    longint rx_payload0, tx_payload0;
    void'($value$plusargs("conns=%d", n));
    void'($value$plusargs("window=%d", window));
    void'($value$plusargs("ack_cycles=%d", ack_cycles));
    if (!$test$plusargs("max_cycles=")) env.max_cycles = window + ack_cycles + 300000;
    env.host.n_qp_used = env.n_qp < 64 ? env.n_qp : 64;
    env.mem.fixed_rd_lat = 480;
    env.mem.ready_pct = 100;
    env.mac_rx.back_to_back = 0;
    env.mac_tx.paced = 1;
    env.peer.queue_depth = 3;
    env.bring_up();
    for (int i = 0; i < n; i++) begin
      bmj_conn c = env.new_conn(i % env.host.n_qp_used, 0, 1, 1);
      c.send_min = 1448 * 4;
      c.send_max = 1448 * 4;
      c.post_min = 8192;
      c.post_max = 8192;
      c.p_seg_min = 1448;
      c.p_seg_max = 1448;
      c.snd_wscale = 7;
      c.rcv_wscale = 7;
      traffic(c, 1 << 16, 1 << 16);
      list.push_back(c);
    end
    for (int i = 0; i < 16; i++) begin
      bmj_conn c = env.new_conn(i % env.host.n_qp_used, 0, 0, 0);
      traffic(c, 0, 0);
      ackers.push_back(c);
    end
    install_all(list);
    install_all(ackers);
    tb_note("all connections installed");
    env.wait_cycles(30000);

    // measured window
    rx_payload0 = 0;
    tx_payload0 = 0;
    foreach (list[i]) begin
      rx_payload0 += list[i].d_data.front;
      tx_payload0 += list[i].p_rcv.front;
    end
    env.mac_rx.wire_clock.start_window();
    env.mac_tx.wire_clock.start_window();
    env.wait_cycles(window);
    env.mac_rx.wire_clock.measuring = 0;
    env.mac_tx.wire_clock.measuring = 0;
    rx_gbps = env.mac_rx.wire_clock.window_gbps();
    tx_gbps = env.mac_tx.wire_clock.window_gbps();
    rx_good = 0;
    tx_good = 0;
    foreach (list[i]) begin
      rx_good += list[i].d_data.front;
      tx_good += list[i].p_rcv.front;
    end
    rx_good = (rx_good - rx_payload0) * 8.0 / (real'(window) * 25.0 / 12.0);
    tx_good = (tx_good - tx_payload0) * 8.0 / (real'(window) * 25.0 / 12.0);
    $display("THROUGHPUT receive %.3f Gb/s on the wire (%.3f Gb/s payload), transmit %.3f Gb/s on the wire (%.3f Gb/s payload), %0d connections, 1,448-byte payloads, over %0d cycles",
             rx_gbps, rx_good, tx_gbps, tx_good, n, window);

    // minimum-size pure ACKs at line rate
    foreach (list[i]) list[i].p_hold = 1;
    env.peer.queue_depth = 0;
    while (env.link_in.pending() > 0 || env.mac_rx.busy()) env.wait_cycles(1);
    env.wait_cycles(200);
    env.read_stat(STAT_RX_DROP_NO_SLOT, drop0);
    env.read_stat(STAT_RX_FRAMES, frames0);
    delivered0 = env.rx_frames;
    sent = 0;
    env.mac_rx.wire_clock.start_window();
    for (longint t = 0; t < ack_cycles; t++) begin
      while (env.link_in.pending() < 2) begin
        bmj_conn c = ackers[sent % ackers.size()];
        bmj_seg s = env.peer.make_seg(c);
        s.seq = off_to_seq(c.peer_isn, c.p_nxt);
        env.peer.send_seg(c, s);
        sent++;
      end
      env.wait_cycles(1);
    end
    while (env.link_in.pending() > 0 || env.mac_rx.busy()) env.wait_cycles(1);
    env.mac_rx.wire_clock.measuring = 0;
    env.wait_cycles(200);
    env.read_stat(STAT_RX_DROP_NO_SLOT, drop1);
    env.read_stat(STAT_RX_FRAMES, frames1);
    mpps = real'(env.mac_rx.wire_clock.window_frames) * 1000.0 / (real'(env.mac_rx.wire_clock.free_at -
           env.mac_rx.wire_clock.window_start) * (25.0 / 12.0) / real'(env.mac_rx.wire_clock.units_per_cycle));
    $display("ACK RATE %.2f Mpps of 64-byte pure ACKs received, %0d frames, %0d dropped (counter 1 from %0d to %0d)", mpps,
             env.mac_rx.wire_clock.window_frames, drop1 - drop0, drop0, drop1);
    if (drop1 != 0) tb_fail($sformatf("%0d frames dropped for want of a frame slot", drop1));
    if (mpps < 148.8) tb_fail($sformatf("pure ACKs received at %.2f Mpps, below 148.8 Mpps", mpps));
    if (frames1 - frames0 != env.rx_frames - delivered0 || env.mac_rx.wire_clock.window_frames != sent)
      tb_fail($sformatf("counter 0 rose by %0d for %0d minimum frames sent, %0d delivered", frames1 - frames0, sent,
                        env.rx_frames - delivered0));
    if (rx_gbps < 100.0) tb_fail($sformatf("receive throughput %.3f Gb/s is below 100 Gb/s", rx_gbps));
    if (tx_gbps < 100.0) tb_fail($sformatf("transmit throughput %.3f Gb/s is below 100 Gb/s", tx_gbps));
    env.tshark_checks(0);
  endtask
endclass

// A POST_RECV and a peer segment land while a data segment's payload read is outstanding
class test_post_recv_during_fetch extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    int seg = 1200;
    int rounds = 6;
    env.host.n_qp_used = 1;
    env.mem.fixed_rd_lat = 480;
    env.mac_tx.ready_pct = 100;
    env.peer.keep_frames = 1;
    env.bring_up();
    for (int i = 0; i < 3; i++) begin
      bmj_conn c = env.new_conn(0, i == 2, i != 1, i != 0);
      c.rcv_wscale = i == 0 ? 0 : i == 1 ? 3 : 7;
      c.auto_run = 0;
      traffic(c, 0, 0);
      list.push_back(c);
    end
    install_all(list);
    foreach (list[i]) begin
      void'(env.host.post(list[i], seg, 0));
      wait_posted(list[i]);
    end
    foreach (list[i]) begin
      bmj_conn c = list[i];
      for (int r = 0; r < rounds; r++) begin
        longint reads, start, end_off, posted;
        int first;
        bmj_frame acks[$];
        bmj_frame data;
        idle_wait();
        reads = env.mem.send_reads;
        first = c.b_frames.size();

        // the send and the post share one submission fetch, so the post is taken while the payload is read
        void'(env.host.send(c, 1000 + 37 * r, r * 5));
        void'(env.host.post(c, seg, r * 3));
        posted = c.posted_end;
        start = cycle;
        while (env.mem.send_reads == reads) begin
          env.wait_cycles(1);
          if (cycle - start > 5000) tb_fail($sformatf("%s: no payload read for a SEND in 5,000 cycles", c.name));
        end
        env.peer.send_seg(c, peer_segment(c, c.p_nxt, seg));
        end_off = c.p_nxt + seg;
        advance_peer(c, end_off);

        start = cycle;
        while (c.b_nxt_max < c.tx_submitted) begin
          env.wait_cycles(1);
          if (cycle - start > 5000) tb_fail($sformatf("%s: SEND not on the wire 5,000 cycles after its read", c.name));
        end
        for (int k = first; k < c.b_frames.size(); k++)
          if (c.b_frames[k].seg.payload_len() > 0) begin
            data = c.b_frames[k];
            break;
          end
        pure_acks(c, first, acks);
        if (acks.size() == 0 || acks[0].first_cycle > data.first_cycle)
          tb_fail($sformatf("%s: no ACK left while the payload was read, round %0d", c.name, r));

        // the data segment carries the state of the moment it leaves
        begin
          longint a = seq_to_off(c.b_ack_last, c.peer_isn, data.seg.ack);
          longint w = (posted - a) >> c.rcv_wscale;
          if (w == 0 && posted > a) w = 1;
          if (w > 65535) w = 65535;
          if (a != end_off)
            tb_fail($sformatf("%s: data segment left with ACK %0d, the newest is %0d (round %0d)", c.name, a, end_off, r));
          if (data.seg.wnd != w)
            tb_fail($sformatf("%s: data segment left with window %0d, the newest is %0d (round %0d)", c.name, data.seg.wnd, w,
                              r));
        end
        wait_posted(c);
      end

      // fill the last buffer so every posted byte is reported
      env.peer.send_seg(c, peer_segment(c, c.p_nxt, seg));
      advance_peer(c, c.p_nxt + seg);
      c.tx_target = c.tx_submitted;
      c.rx_target = c.p_target;
    end
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// In-order minimum segments back to back with the transmitter idle: one ACK each at the fixed count
class test_ack_back_to_back extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    int bursts = 6;
    int burst_len = 16;
    int total = 0;
    longint lat_min = -1, lat_max = -1;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.bring_up();
    list.push_back(env.new_conn(0, 0, 0, 0));
    list.push_back(env.new_conn(0, 0, 1, 1));
    list.push_back(env.new_conn(0, 1, 1, 0));
    foreach (list[i]) begin
      list[i].auto_run = 0;
      traffic(list[i], 0, 0);
    end
    install_all(list);
    foreach (list[i]) begin
      bmj_conn c = list[i];
      int lens[$];
      int bytes = 0;
      for (int k = 0; k < bursts * burst_len; k++) begin
        lens.push_back(rand_range(1, 6));
        bytes += lens[k];
      end
      // one buffer for the whole run: a window update during a burst would make the transmitter busy
      void'(env.host.post(c, bytes, 0));
      wait_posted(c);
      for (int b = 0; b < bursts; b++) begin
        int count, acks0;
        idle_wait();
        count = env.peer.latency_samples.size();
        acks0 = c.b_pure_acks;
        env.mac_rx.back_to_back = b % 2 == 1;
        for (int k = 0; k < burst_len; k++) begin
          int len = lens[b*burst_len+k];
          env.peer.send_seg(c, peer_segment(c, c.p_nxt, len));
          advance_peer(c, c.p_nxt + len);
        end
        idle_wait();
        if (env.peer.latency_samples.size() - count != burst_len || c.b_pure_acks - acks0 != burst_len)
          tb_fail($sformatf("%s: %0d segments back to back gave %0d pure ACKs, %0d of them carrying their own segment's ACK number",
                            c.name, burst_len, c.b_pure_acks - acks0, env.peer.latency_samples.size() - count));
        for (int k = count; k < env.peer.latency_samples.size(); k++) begin
          longint got = env.peer.latency_samples[k];
          if (lat_min < 0 || got < lat_min) lat_min = got;
          if (got > lat_max) lat_max = got;
          if (got != ACK_LATENCY_CYCLES || got > ACK_LATENCY_LIMIT)
            tb_fail($sformatf("%s: ACK %0d of a back-to-back burst left after %0d cycles, expected %0d", c.name, k - count, got,
                              ACK_LATENCY_CYCLES));
          total++;
        end
      end
      c.rx_target = c.p_target;
    end
    env.mac_rx.back_to_back = 0;
    $display("ACK LATENCY back to back %0d cycles, one count over %0d samples", lat_max, total);
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// S2 to S5 before S1: one pure duplicate ACK per out-of-order segment with its own fields, then one new ACK
class test_reorder_burst extends bmj_test;
  bit sack;

  function new(bmj_env env, string name, bit sack);
    super.new(env, name);
    this.sack = sack;
  endfunction

  virtual task body();
    bmj_conn list[$];
    int sizes[5] = '{1, 40, 100, 300, 600};
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.peer.keep_frames = 1;
    env.bring_up();
    list.push_back(env.new_conn(0, 0, 1, sack));
    list.push_back(env.new_conn(0, 1, 0, sack));
    foreach (list[i]) begin
      list[i].auto_run = 0;
      traffic(list[i], 0, 0);
    end
    install_all(list);
    foreach (list[i]) begin
      bmj_conn c = list[i];
      int total = 0;
      foreach (sizes[r]) total += 5 * sizes[r];
      void'(env.host.post(c, total, 0));
      wait_posted(c);
      foreach (sizes[r]) begin
        int len = sizes[r];
        longint hole = c.p_nxt;
        int first;
        bmj_frame acks[$];
        int dups = 0;
        longint newest = -1;
        idle_wait();
        first = c.b_frames.size();
        c.p_hold = 1;
        env.mac_rx.back_to_back = r != 2;
        for (int k = 1; k <= 5; k++) begin
          int part = k % 5;
          env.peer.send_seg(c, peer_segment(c, hole + part * len, len));
        end
        advance_peer(c, hole + 5 * len);
        idle_wait();
        pure_acks(c, first, acks);
        foreach (acks[k]) begin
          longint a = seq_to_off(hole, c.peer_isn, acks[k].seg.ack);
          if (a == hole) begin
            if (newest >= 0)
              tb_fail($sformatf("%s: duplicate ACK at %0d after the ACK moved to %0d (segment size %0d)", c.name, hole, newest,
                                len));
            dups++;
            if (!sack && acks[k].seg.nsack != 0) tb_fail($sformatf("%s: SACK blocks without SACK permitted", c.name));
            if (sack) begin
              longint l = seq_to_off(hole, c.peer_isn, acks[k].seg.sack_left[0]);
              longint rr = seq_to_off(hole, c.peer_isn, acks[k].seg.sack_right[0]);
              if (acks[k].seg.nsack != 1 || l != hole + len || rr != hole + (dups + 1) * len)
                tb_fail($sformatf("%s: duplicate ACK %0d carries %0d SACK blocks, first %0d..%0d, expected one block %0d..%0d",
                                  c.name, dups, acks[k].seg.nsack, l, rr, hole + len, hole + (dups + 1) * len));
            end
          end else begin
            if (newest >= 0 && a == newest)
              tb_fail($sformatf("%s: pure ACK at %0d repeated after the burst (false duplicate, segment size %0d)", c.name, a,
                                len));
            if (a != hole + len && a != hole + 5 * len)
              tb_fail($sformatf("%s: ACK %0d after the hole was filled, expected %0d or %0d", c.name, a, hole + len,
                                hole + 5 * len));
            newest = a;
          end
        end
        if (dups != 4)
          tb_fail($sformatf("%s: %0d pure duplicate ACKs for 4 out-of-order segments of %0d bytes", c.name, dups, len));
        if (newest < 0) tb_fail($sformatf("%s: no ACK after the hole was filled", c.name));
        tb_note($sformatf("%s: %0d-byte segments, 4 duplicates at %0d, then ACK %0d", c.name, len, hole, newest));

        // the peer resends whatever the block did not keep
        c.p_nxt = c.p_una > newest ? c.p_una : newest;
        c.p_rto_due = -1;
        c.p_hold = 0;
        while (c.p_una < c.p_target) env.wait_cycles(16);
      end
      c.rx_target = c.p_target;
    end
    env.mac_rx.back_to_back = 0;
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Replies the block must send even when they repeat the last ACK, each after the previous ACK was lost
class test_required_replies extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // Sends one segment and expects exactly one pure ACK carrying the newest ACK number
  task expect_reply(bmj_conn c, bmj_seg s, string what, longint ack, bit lose);
    int acks0 = c.b_pure_acks;
    longint start = cycle;
    if (lose) begin
      env.link_out.drop_conn = c;
      env.link_out.drop_acks = 1;
    end
    env.peer.send_seg(c, s);
    while (c.b_pure_acks == acks0) begin
      env.wait_cycles(1);
      if (cycle - start > 3000) tb_fail($sformatf("%s: no reply to %s in 3,000 cycles", c.name, what));
    end
    idle_wait();
    if (c.b_pure_acks - acks0 != 1)
      tb_fail($sformatf("%s: %0d pure ACKs in reply to %s", c.name, c.b_pure_acks - acks0, what));
    if (c.b_pure_ack_offs[c.b_pure_ack_offs.size()-1] != ack)
      tb_fail($sformatf("%s: reply to %s carries ACK %0d, expected %0d", c.name, what, c.b_pure_ack_offs[c.b_pure_ack_offs.size()-1],
                        ack));
    if (lose && env.link_out.drop_acks != 0) tb_fail($sformatf("%s: the reply to %s was not the frame lost", c.name, what));
    env.link_out.drop_acks = 0;
    if (lose) tb_note($sformatf("%s: reply to %s with ACK %0d, lost on the link", c.name, what, ack));
    else tb_note($sformatf("%s: reply to %s with ACK %0d", c.name, what, ack));
  endtask

  virtual task body();
    bmj_conn list[$];
    int first = 3000;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.bring_up();
    list.push_back(env.new_conn(0, 0, 1, 1));
    list.push_back(env.new_conn(0, 1, 0, 0));
    foreach (list[i]) begin
      list[i].auto_run = 0;
      list[i].rcv_wscale = 0;
      traffic(list[i], 0, 0);
    end
    install_all(list);
    foreach (list[i]) begin
      bmj_conn c = list[i];
      longint seg_end;
      bmj_seg s;
      void'(env.host.post(c, first, 0));
      wait_posted(c);
      idle_wait();
      c.p_hold = 1;

      // old data: its ACK is lost, the peer retransmits
      s = peer_segment(c, 0, 1000);
      expect_reply(c, s, "new data", 1000, 1);
      s = peer_segment(c, 0, 1000);
      expect_reply(c, s, "old data retransmitted", 1000, 1);
      s = peer_segment(c, 0, 1000);
      expect_reply(c, s, "old data retransmitted again", 1000, 0);
      advance_peer(c, 1000);

      // challenge ACKs for a RST inside the window but not at RCV.NXT (RFC 5961 section 3.2)
      s = peer_segment(c, 1100, 0, TCP_RST);
      s.flags = TCP_RST;
      expect_reply(c, s, "an in-window RST", 1000, 1);
      s = peer_segment(c, 1200, 0, TCP_RST);
      s.flags = TCP_RST;
      expect_reply(c, s, "a second in-window RST", 1000, 0);

      // fill the posted space, so the window closes; that ACK is lost
      seg_end = first;
      s = peer_segment(c, 1000, 1000);
      expect_reply(c, s, "new data", 2000, 0);
      s = peer_segment(c, 2000, int'(seg_end - 2000));
      expect_reply(c, s, "data up to the posted edge", seg_end, 1);
      advance_peer(c, seg_end);

      // zero-window probes: one byte at RCV.NXT, trimmed
      s = peer_segment(c, seg_end, 1);
      expect_reply(c, s, "a zero-window probe", seg_end, 1);
      s = peer_segment(c, seg_end, 1);
      expect_reply(c, s, "a second zero-window probe", seg_end, 0);

      // keepalive probes at RCV.NXT - 1 with no data
      s = peer_segment(c, seg_end - 1, 0);
      expect_reply(c, s, "a keepalive probe", seg_end, 1);
      s = peer_segment(c, seg_end - 1, 0);
      expect_reply(c, s, "a second keepalive probe", seg_end, 0);

      // reopen and finish with ordinary traffic
      c.p_hold = 0;
      c.auto_run = 1;
      c.post_min = 1000;
      c.post_max = 3000;
      traffic(c, 5000, 12000);
      c.p_nxt = c.p_una;
      env.host.poke(c);
    end
    env.wait_done(list, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Sequence numbers of both directions and the peer's timestamps wrap past 2^32
class test_seq_wrap extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    longint unsigned wrap_ns = 64'd4294967296 * 64'd1024000;
    env.host.n_qp_used = 2;
    env.bring_up();

    // i_time_ns jumps forward, so a TSval taken from it steps from 0xFFFFFFFF to 0 about 20 us from now,
    // and the peer's TSval wraps about 10 us from now
    env.time_base = wrap_ns - 64'd20000 - cycle * 25 / 12;
    env.peer.ts_base = 32'hFFFF_FFFF - 32'd10 - 32'(cycle / 480);
    for (int i = 0; i < 3; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 1, 1, i != 2);
      c.blk_isn = 32'hFFFF_FFFF - 32'(20000 + 3001 * i);
      c.peer_isn = 32'hFFFF_FFFF - 32'(15000 + 2003 * i);
      c.send_max = 6000;
      c.post_max = 6000;
      c.p_seg_min = 100;
      traffic(c, 60000, 60000);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    foreach (list[i]) begin
      bmj_conn c = list[i];
      if (longint'(c.blk_isn) + c.b_nxt_max < 64'h1_0000_0000 || longint'(c.peer_isn) + c.d_data.front < 64'h1_0000_0000)
        tb_fail($sformatf("%s: the sequence numbers did not wrap", c.name));
      if (c.b_tsval_wrapped) tb_note($sformatf("%s: sequence numbers wrapped both ways, and the block's TSval", c.name));
      else tb_note($sformatf("%s: sequence numbers wrapped both ways, the block's TSval did not", c.name));
    end
    if (env.peer.tsclock() > 32'hFFFF_0000) tb_fail("the peer's TSval did not wrap");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Posted space ends inside a segment: the head is kept, the rest trimmed; a buffer past N_RING is refused
class test_buffers_run_out extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  task run_to_edge(bmj_conn c, string what);
    longint start = cycle;
    c.p_target = c.posted_end + 1500;
    c.p_nxt = c.p_una;
    c.p_hold = 0;
    while (c.b_ack_last < c.posted_end || c.rx_edge < c.posted_end) begin
      env.wait_cycles(16);
      if (cycle - start > 60000)
        tb_fail($sformatf("%s: %s: ACK %0d and RECV edge %0d, posted edge %0d", c.name, what, c.b_ack_last, c.rx_edge,
                          c.posted_end));
    end
    c.p_hold = 1;
    idle_wait();
    if (c.b_ack_last != c.posted_end)
      tb_fail($sformatf("%s: %s: ACK %0d passes the posted edge %0d", c.name, what, c.b_ack_last, c.posted_end));
    if (c.bufs_done != c.posts_all.size())
      tb_fail($sformatf("%s: %s: %0d of %0d buffers reported done", c.name, what, c.bufs_done, c.posts_all.size()));
    tb_note($sformatf("%s: %s: ACK and RECV edge at the posted edge %0d", c.name, what, c.posted_end));
  endtask

  virtual task body();
    bmj_conn list[$];
    // buffer sizes of each round, rounds separated by 0
    int plan[$] = '{1000, 0, 1, 2, 3, 517, 0, 1448, 0, 1447, 0, 2897, 0, 63, 64, 65, 0, 5000, 0};
    env.host.n_qp_used = 1;
    env.bring_up();
    for (int i = 0; i < 2; i++) begin
      bmj_conn c = env.new_conn(0, i == 1, 1, 1);
      c.rcv_wscale = i == 0 ? 0 : 5;
      c.auto_run = 0;
      c.p_overshoot = 1;
      c.p_seg_min = 1448;
      c.p_seg_max = 1448;
      c.p_rto_cycles = 1500;
      c.p_hold = 1;
      traffic(c, 0, 0);
      list.push_back(c);
    end
    install_all(list);
    foreach (list[i]) begin
      bmj_conn c = list[i];
      foreach (plan[k]) begin
        if (plan[k] > 0) begin
          void'(env.host.post(c, plan[k], (k * 13) % 64));
          continue;
        end
        wait_posted(c);
        run_to_edge(c, $sformatf("buffers ending at %0d", c.posted_end));
      end

      // N_RING buffers that cannot fill while the peer is held, then one more
      env.wait_cycles(300);
      for (int k = 0; k < env.n_ring; k++) void'(env.host.post(c, 100 + k, k));
      wait_posted(c);
      begin
        bmj_cmd refused = env.host.post(c, 4000, 0);
        if (refused.exp_status != ST_RING_FULL) tb_fail("host model did not expect RING_FULL past N_RING buffers");
        wait_posted(c);
      end
      run_to_edge(c, "after RING_FULL");
      c.p_target = c.posted_end;
      c.p_hold = 0;
      c.rx_target = c.p_target;
    end
    env.wait_done(list, "data");
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// A 48-byte posted buffer at window scale 7 still gets the one-unit window
class test_small_buffer_ws7 extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    env.host.n_qp_used = 1;
    env.peer.keep_frames = 1;
    env.bring_up();
    for (int i = 0; i < 2; i++) begin
      bmj_conn c = env.new_conn(0, 0, i == 0, 0);
      c.rcv_wscale = 7;
      c.post_min = 48;
      c.post_max = 48;
      c.post_depth = 1;
      c.p_seg_min = 1448;
      c.p_seg_max = 1448;
      c.p_rto_cycles = 2000;
      traffic(c, 0, 48 * 20);
      list.push_back(c);
    end
    install_all(list);
    env.wait_done(list, "data");
    foreach (list[i]) begin
      bmj_conn c = list[i];
      int ones = 0;
      foreach (c.b_frames[k]) if (c.b_frames[k].seg.wnd == 1) ones++;
      if (ones == 0) tb_fail($sformatf("%s: the one-unit window was never advertised", c.name));
      tb_note($sformatf("%s: %0d frames advertised the one-unit window", c.name, ones));
    end
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Many connections sending while the peer acknowledges in small steps at a high rate, with short RTO and delayed-ACK timers
class test_timer_ack_stream extends bmj_test;
  bmj_conn senders[$];
  bmj_conn receivers[$];
  longint acked[bmj_conn];
  longint pause_until[bmj_conn];
  longint next_pause[bmj_conn];
  longint pauses;
  longint ack_frames;
  longint ack_first = -1;
  longint ack_last;
  bit pumping = 1;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // Pure ACKs that each move SND.UNA by 8 to 256 bytes, round robin over the senders. Every 20,000 to 60,000
  // cycles a sender's ACKs stop for half to four fifths of the RTO, so a timer that fires early retransmits.
  task ack_pump();
    int next = 0;
    int rto_cycles = env.rto_min_us * 480;
    while (pumping) begin
      int tried = 0;
      while (env.link_in.pending() < 2 && tried < senders.size()) begin
        bmj_conn c = senders[next];
        next = (next + 1) % senders.size();
        tried++;
        if (c.live && c.p_rcv.front > acked[c] && cycle >= pause_until[c]) begin
          bmj_seg s;
          longint a = acked[c] + rand_range(8, 256);
          longint old_right = c.p_adv_right;
          if (a > c.p_rcv.front) a = c.p_rcv.front;
          s = env.peer.make_seg(c);
          s.seq = off_to_seq(c.peer_isn, c.p_nxt);
          s.ack = off_to_seq(c.blk_isn, a);
          s.wnd = 16'(c.p_rcv_wnd >> c.snd_wscale);
          s.nsack = 0;
          c.p_adv_right = a + (longint'(s.wnd) << c.snd_wscale);
          if (c.p_adv_right < old_right) c.p_adv_right = old_right;
          env.peer.send_seg(c, s);
          acked[c] = a;
          if (cycle >= next_pause[c]) begin
            pause_until[c] = cycle + rand_range(rto_cycles / 2, rto_cycles * 4 / 5);
            next_pause[c] = pause_until[c] + rand_range(20000, 60000);
            pauses++;
          end
          ack_frames++;
          if (ack_first < 0) ack_first = cycle;
          ack_last = cycle;
          tried = 0;
        end
      end
      env.wait_cycles(1);
    end
  endtask

  // One short segment at a time to a delayed-ACK receiver; its ACK must come within DELACK plus 1 us
  task trickle(bmj_conn c, int delack_cycles);
    while (pumping && c.p_nxt < c.rx_target) begin
      longint start;
      longint off = c.p_nxt;
      int len = rand_range(1, 300);
      bmj_seg s;
      if (off + len > c.rx_target) len = int'(c.rx_target - off);
      while (c.posted_confirmed_end < off + len) env.wait_cycles(16);
      s = peer_segment(c, off, len);
      // The segment acknowledges everything received, so the pump carries on from there and never repeats an ACK
      if (acked.exists(c) && c.p_rcv.front > acked[c]) acked[c] = c.p_rcv.front;
      env.peer.send_seg(c, s);
      c.p_nxt = off + len;
      start = cycle;
      while (c.b_ack_last < off + len) begin
        env.wait_cycles(4);
        if (cycle - start > delack_cycles + 480 + 600)
          tb_fail($sformatf("%s: no ACK for a %0d-byte segment %0d cycles after it was sent, DELACK is %0d cycles", c.name, len,
                            cycle - start, delack_cycles));
      end
      env.wait_cycles(rand_range(100, 3000));
    end
  endtask

  virtual task body();
    bmj_conn list[$];
    int n = 32;
    longint bytes = 131072;
    real mpps;
    void'($value$plusargs("conns=%d", n));
    void'($value$plusargs("bytes=%d", bytes));
    env.rto_min_us = 50;
    env.rto_max_us = 50;
    env.delack_us = 5;
    env.host.n_qp_used = 8;
    env.mem.fixed_rd_lat = 480;
    env.mem.ready_pct = 100;
    env.mac_tx.paced = 1;
    env.peer.expect_no_rtx = 1;
    if (!$test$plusargs("max_cycles=")) env.max_cycles = 600000;
    env.bring_up();

    // senders, a quarter of them with delayed ACK and a trickle from the peer
    for (int i = 0; i < n; i++) begin
      bmj_conn c = env.new_conn(i % 8, i % 5 == 4, i % 3 != 2, i % 2 == 0);
      c.delack = (i % 4 == 1);
      c.send_min = 32768;
      c.send_max = 32768;
      c.snd_wscale = rand_range(0, 4);
      c.p_rcv_wnd = 8192;
      c.peer_wnd_init = 8192;
      c.p_adv_right = 8192;
      c.p_hold = 1;
      c.post_min = 4096;
      c.post_max = 4096;
      traffic(c, bytes, c.delack ? 1500 : 0);
      acked[c] = 0;
      pause_until[c] = 0;
      next_pause[c] = rand_range(20000, 60000);
      senders.push_back(c);
      list.push_back(c);
    end
    for (int i = 0; i < n / 4; i++) begin
      bmj_conn c = env.new_conn(i % 8, 0, i % 2, 1);
      c.delack = 1;
      c.p_hold = 1;
      c.post_min = 2048;
      c.post_max = 2048;
      traffic(c, 0, 1500);
      receivers.push_back(c);
      list.push_back(c);
    end
    install_all(list);
    fork
      ack_pump();
    join_none
    foreach (senders[i])
      if (senders[i].delack) begin
        automatic bmj_conn c = senders[i];
        fork
          trickle(c, env.delack_us * 480);
        join_none
      end
    foreach (receivers[i]) begin
      automatic bmj_conn c = receivers[i];
      fork
        trickle(c, env.delack_us * 480);
      join_none
    end
    env.wait_done(list, "stream");
    mpps = ack_last > ack_first ? real'(ack_frames) * 480.0 / real'(ack_last - ack_first) : 0.0;
    $display("ACK STREAM %0d pure ACKs from the peer over %0d cycles (%.1f Mpps), %0d pauses, %0d senders, %0d delayed-ACK receivers",
             ack_frames, ack_last - ack_first, mpps, pauses, senders.size(), receivers.size());
    if (pauses == 0) tb_fail("the ACK stream never paused");
    if (ack_frames < longint'(n) * bytes / 512) tb_fail($sformatf("only %0d ACKs from the peer", ack_frames));
    pumping = 0;
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// 64 KB queued and CLOSE right behind it while the congestion window holds most of it back
class test_close_cwnd_limited extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    longint held[$];
    longint close_done[$];
    longint unsigned closes[$];
    bit waiting;
    env.host.n_qp_used = 2;
    env.rto_min_us = 100;
    env.rto_max_us = 100;
    env.peer.expect_no_rtx = 1;
    env.link_out.delay = 2000;
    env.bring_up();
    for (int i = 0; i < 4; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 3, i != 1, i % 2 == 0);
      // one 64 KB send, or eight of 8 KB
      c.send_min = i < 2 ? 65536 : 8192;
      c.send_max = c.send_min;
      c.p_rto_cycles = 20000;
      traffic(c, 65536, 2000);
      list.push_back(c);
    end
    install_all(list);

    // CLOSE once the whole 64 KB is on the ring, and note how much had left when it completed
    foreach (list[i]) while (list[i].tx_submitted < 65536) env.wait_cycles(1);
    foreach (list[i]) begin
      bmj_cmd k = env.host.new_cmd(list[i], OP_CLOSE);
      env.host.submit(list[i].qp, env.host.entry(OP_CLOSE, list[i].handle, k.cookie));
      list[i].closing = 1;
      closes.push_back(k.cookie);
      held.push_back(-1);
      close_done.push_back(-1);
    end
    do begin
      env.wait_cycles(1);
      waiting = 0;
      foreach (list[i])
        if (held[i] < 0) begin
          if (env.host.cmds.exists(closes[i])) waiting = 1;
          else begin
            held[i] = list[i].b_nxt_max;
            close_done[i] = cycle;
          end
        end
    end while (waiting);
    foreach (list[i])
      if (held[i] > 32768)
        tb_fail($sformatf("%s: %0d of 65,536 bytes had left when CLOSE completed, so the window held nothing back", list[i].name,
                          held[i]));
    env.wait_done(list, "close");
    foreach (list[i]) begin
      bmj_conn c = list[i];
      if (!c.fin_reported) tb_fail($sformatf("%s: closed without a peer-closed report", c.name));
      if (c.b_fins != 1) tb_fail($sformatf("%s: %0d FINs sent", c.name, c.b_fins));
      if (c.p_fin_off != 65536) tb_fail($sformatf("%s: the peer saw the FIN at offset %0d", c.name, c.p_fin_off));
      tb_note($sformatf("%s: %0d bytes sent when CLOSE completed, FIN %0d cycles later", c.name, held[i],
                        c.b_fin_cycle - close_done[i]));
    end
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// ABORT, then OFFLOAD on the freed context ID, the last one free, while long frames of the aborted connection keep arriving
class test_abort_long_frame extends bmj_test;
  bit streaming = 1;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // The same long segment of the old stream, again and again, back to back
  task old_frames(bmj_conn c, longint off, int len);
    while (streaming) begin
      if (env.link_in.pending() < 2) env.peer.send_seg(c, peer_segment(c, off, len));
      env.wait_cycles(1);
    end
  endtask

  virtual task body();
    bmj_conn old_conn, c;
    bmj_conn fillers[$];
    bmj_conn list[$];
    int unsigned old_handle;
    longint off, start;
    int len;
    env.host.n_qp_used = env.n_qp < 16 ? env.n_qp : 16;
    if (!$test$plusargs("max_cycles=")) env.max_cycles = 1500000;
    env.bring_up();
    old_conn = env.new_conn(0, 0, 1, 1);
    old_conn.post_min = 16384;
    old_conn.post_max = 16384;
    old_conn.p_seg_min = 1448;
    old_conn.p_seg_max = 1448;
    traffic(old_conn, 0, 1 << 30);
    install(old_conn);

    // every other context ID taken
    for (int i = 1; i < env.n_conn; i++) begin
      bmj_conn f = env.new_conn(i % env.host.n_qp_used, 0, 0, 0);
      traffic(f, 0, 0);
      fillers.push_back(f);
    end
    install_all(fillers);
    tb_note($sformatf("%0d connections installed", fillers.size() + 1));

    // the old connection takes one long segment, which is then repeated
    while (old_conn.p_nxt < 20000) env.wait_cycles(16);
    old_conn.p_hold = 1;
    env.wait_quiet(300);
    off = old_conn.p_nxt;
    len = old_conn.seg_limit();
    env.peer.send_seg(old_conn, peer_segment(old_conn, off, len));
    advance_peer(old_conn, off + len);
    start = cycle;
    while (old_conn.b_ack_last < off + len) begin
      env.wait_cycles(16);
      if (cycle - start > 20000) tb_fail("the old connection never acknowledged its last segment");
    end

    // The new connection expects exactly the old segment's sequence number and ACK number, so any of it that leaked
    // would be placed in its buffers
    c = env.new_conn(0, 0, 1, 1);
    env.peer.remove(c);
    c.blk_isn = old_conn.blk_isn;
    c.peer_isn = off_to_seq(old_conn.peer_isn, off);
    c.local_port = old_conn.local_port;
    c.name = "new conn";
    env.peer.add(c);
    c.p_hold = 1;
    c.post_min = 8192;
    c.post_max = 8192;
    traffic(c, 0, 30000);
    env.mac_rx.back_to_back = 1;
    fork
      old_frames(old_conn, off, len);
    join_none
    env.wait_cycles(rand_range(50, 300));
    old_handle = old_conn.handle;
    env.host.simple(old_conn, OP_ABORT);
    start = cycle;

    // The ID is only free once the closed report is out, so the OFFLOAD follows it at once
    while (!old_conn.closed) begin
      env.wait_cycles(1);
      if (cycle - start > 40000) tb_fail("ABORT did not reach its closed report");
    end
    env.host.offload(c);
    start = cycle;
    while (!c.have_handle) begin
      env.wait_cycles(4);
      if (cycle - start > 40000) tb_fail("OFFLOAD after the closed report not completed in 40,000 cycles");
    end
    tb_note($sformatf("handles: old 0x%0h, new 0x%0h", old_handle, c.handle));
    if ((c.handle & 32'h1FFF) != (old_handle & 32'h1FFF))
      tb_fail($sformatf("new connection got context %0d, not the aborted %0d, with every other ID in use", c.handle & 32'h1FFF,
                        old_handle & 32'h1FFF));
    if (c.handle == old_handle) tb_fail("the reused context ID kept its incarnation");
    while (c.posted_confirmed_end < 16384) env.wait_cycles(16);
    env.wait_cycles(4000);
    streaming = 0;
    env.wait_quiet(300);
    if (c.b_seen && c.b_ack_last != 0) tb_fail($sformatf("new connection acknowledged %0d bytes it was never sent", c.b_ack_last));
    if (c.rx_edge != 0) tb_fail($sformatf("new connection reported %0d bytes it was never sent", c.rx_edge));

    // the new connection then carries its own data both ways
    env.mac_rx.back_to_back = 0;
    env.next_pcaps();
    c.pcap_phase = env.pcap_phase;
    c.p_hold = 0;
    traffic(c, 30000, 30000);
    list.push_back(c);
    env.wait_done(list, "data on the new connection");
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// Register and frame accesses in the first cycle after a reset, at bring-up and after a one-cycle reset in mid-traffic
class test_reset_first_access extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // A write and a frame wait for the release; the write must be presented in the first cycle and take effect
  task release_with_access(bmj_conn c, int unsigned value);
    bmj_lite_req first;
    bmj_frame f = new();
    bmj_seg s = env.peer.make_seg(c);
    int unsigned v;
    s.seq = c.peer_isn;
    f.seg = s;
    f.data = s.build();
    env.link_in.push(f);
    first = env.lite.push(1, REG_RTO_MIN, value);
    // The wire clock may still hold the time of a frame that the reset cut short
    env.mac_rx.back_to_back = 1;
    env.rst_next = 1;
    while (!first.done) env.wait_cycles(1);
    env.mac_rx.back_to_back = 0;
    if (first.issued != env.reset_released)
      tb_fail($sformatf("register write presented %0d cycles after reset ended", first.issued - env.reset_released));
    if (f.first_cycle != env.reset_released + 1)
      tb_fail($sformatf("frame presented %0d cycles after reset ended", f.first_cycle - env.reset_released));
    env.lite.read(REG_RTO_MIN, v);
    if (v != value) tb_fail($sformatf("RTO_MIN reads %0d after a write in the first cycle after reset, expected %0d", v, value));
  endtask

  // Reset values from the register table, with RTO_MIN already rewritten
  task check_reset_values(int unsigned rto_min);
    int unsigned regs[$] = '{REG_CTRL, REG_MAC_LO, REG_MAC_HI, REG_IPV4, REG_IPV6_0, REG_IPV6_0 + 4, REG_IPV6_0 + 8,
                             REG_IPV6_0 + 12, REG_RTO_MIN, REG_RTO_MAX, REG_DELACK, REG_PACE_LEAD, REG_TIME_WAIT,
                             REG_KEEPALIVE, REG_RETRY, REG_RAW_QP};
    int unsigned values[$] = '{0, 0, 0, 0, 0, 0, 0, 0, rto_min, 16000000, 1000, 1200, 60000000, 0, 32'h396F, 0};
    foreach (regs[i]) env.reg_check(regs[i], values[i], $sformatf("register 0x%04x after reset", regs[i]));
    for (int i = 0; i < 13; i++) begin
      longint unsigned v;
      env.read_stat(i, v);
      if (v > (i == STAT_RX_FRAMES || i == STAT_RX_DROP_INIT ? 1 : 0))
        tb_fail($sformatf("counter %0d reads %0d after reset", i, v));
    end
  endtask

  virtual task body();
    bmj_conn list[$];
    bmj_conn c;
    bmj_lite_req pending;
    longint asserted;
    env.host.n_qp_used = 2;

    // bring-up with the first accesses waiting for the release
    env.open_pcaps();
    env.rst_next = 0;
    env.wait_cycles(8);
    c = env.new_conn(0, 0, 1, 1);
    release_with_access(c, 123457);
    env.wait_init();
    if (env.rx_before_init != 1) tb_fail($sformatf("%0d frames counted before INIT_DONE, expected 1", env.rx_before_init));
    env.configure();
    env.enable();
    env.lite.write(REG_PACE_LEAD, 3000);
    env.lite.write(REG_KEEPALIVE, 32'h7FFF_FFFF);
    env.lite.write(REG_RETRY, 32'h396E);
    env.lite.write(REG_RAW_QP, 1);
    env.lite.write(REG_DELACK, 500);
    for (int i = 0; i < 4; i++) begin
      bmj_conn t = i == 0 ? c : env.new_conn(i % 2, i == 3, 1, 1);
      traffic(t, 400000, 400000);
      list.push_back(t);
    end
    install_all(list);
    env.wait_cycles(rand_range(8000, 16000));
    if (env.tx_frames == 0 || env.rx_frames == 0) tb_fail("no traffic before the reset");

    // a one-cycle reset while a register write is in flight
    pending = env.lite.push(1, REG_TIME_WAIT, 12345);
    while (pending.issued == 0) env.wait_cycles(1);
    env.rst_next = 0;
    while (env.rst_n) env.wait_cycles(1);
    asserted = cycle;
    forget_all();
    c = env.new_conn(0, 0, 1, 0);
    release_with_access(c, 654321);
    tb_note($sformatf("reset held for %0d cycle(s)", env.reset_released - asserted + 1));
    if (env.reset_released != asserted) tb_fail("the reset pulse was longer than one cycle");
    check_reset_values(654321);

    // the block starts afresh
    traffic(c, 30000, 30000);
    env.configure();
    env.host.offload(c);
    env.wait_init();
    env.enable();
    list.delete();
    list.push_back(c);
    while (!c.have_handle) env.wait_cycles(16);
    env.wait_done(list, "data after reset");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

class bmj_test_factory;
  static function bmj_test create(bmj_env env);
    string name;
    if (!$value$plusargs("test=%s", name)) tb_fail("no +test= given");
    case (name)
      "smoke_ipv4": begin
        test_smoke t = new(env, name, 0);
        return t;
      end
      "smoke_ipv6": begin
        test_smoke t = new(env, name, 1);
        return t;
      end
      "multi_conn_64": begin
        test_multi_conn t = new(env, name);
        return t;
      end
      "ack_latency": begin
        test_ack_latency t = new(env, name);
        return t;
      end
      "send_sizes": begin
        test_send_sizes t = new(env, name);
        return t;
      end
      "recv_buffers": begin
        test_recv_buffers t = new(env, name);
        return t;
      end
      "dupack_ooo": begin
        test_dupack_ooo t = new(env, name);
        return t;
      end
      "lossy_link": begin
        test_lossy_link t = new(env, name);
        return t;
      end
      "reset_mid_traffic": begin
        test_reset_mid_traffic t = new(env, name);
        return t;
      end
      "abort_reoffload": begin
        test_abort_reoffload t = new(env, name);
        return t;
      end
      "completion_ring_full": begin
        test_completion_ring_full t = new(env, name);
        return t;
      end
      "min_segments": begin
        test_min_segments t = new(env, name);
        return t;
      end
      "zero_window": begin
        test_zero_window t = new(env, name);
        return t;
      end
      "throughput": begin
        test_throughput t = new(env, name);
        return t;
      end
      "post_recv_during_fetch": begin
        test_post_recv_during_fetch t = new(env, name);
        return t;
      end
      "ack_back_to_back": begin
        test_ack_back_to_back t = new(env, name);
        return t;
      end
      "reorder_burst_sack": begin
        test_reorder_burst t = new(env, name, 1);
        return t;
      end
      "reorder_burst_nosack": begin
        test_reorder_burst t = new(env, name, 0);
        return t;
      end
      "required_replies": begin
        test_required_replies t = new(env, name);
        return t;
      end
      "seq_wrap": begin
        test_seq_wrap t = new(env, name);
        return t;
      end
      "buffers_run_out": begin
        test_buffers_run_out t = new(env, name);
        return t;
      end
      "small_buffer_ws7": begin
        test_small_buffer_ws7 t = new(env, name);
        return t;
      end
      "timer_ack_stream": begin
        test_timer_ack_stream t = new(env, name);
        return t;
      end
      "close_cwnd_limited": begin
        test_close_cwnd_limited t = new(env, name);
        return t;
      end
      "abort_long_frame": begin
        test_abort_long_frame t = new(env, name);
        return t;
      end
      "reset_first_access": begin
        test_reset_first_access t = new(env, name);
        return t;
      end
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    return null;
  endfunction
endclass

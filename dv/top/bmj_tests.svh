// Top-level tests, chosen with +test=NAME

`include "exc_frames.svh"

function automatic bytes_t hex_bytes(string h);
  bytes_t d;
  for (int k = 0; k + 1 < h.len(); k += 2) d.push_back(byte'(h.substr(k, k + 1).atohex()));
  return d;
endfunction

// One line of the exception cases: name, outcome (exc, seg, segbad, drop), reason and frame
class bmj_exc_case;
  string name;
  string outcome;
  int reason;
  bytes_t data;

  function new(int i);
    string f[$];
    string line = exc_case_line[i];
    int from = 0;
    for (int k = 0; k <= line.len(); k++)
      if (k == line.len() || line[k] == " ") begin
        f.push_back(line.substr(from, k - 1));
        from = k + 1;
      end
    name = f[0];
    outcome = f[1];
    reason = f[2].atoi();
    data = hex_bytes(f[10]);
  endfunction
endclass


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
    env.end_checks();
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

  // Addresses of the block as the exception cases were generated
  function void use_case_addresses();
    bytes_t mac = hex_bytes(EXC_CFG.substr(0, 11));
    bytes_t ip4 = hex_bytes(EXC_CFG.substr(13, 20));
    bytes_t ip6 = hex_bytes(EXC_CFG.substr(22, 53));
    foreach (mac[i]) begin
      env.local_mac[i] = mac[i];
      env.peer.local_mac[i] = mac[i];
    end
    foreach (ip4[i]) env.local_ip4[i] = ip4[i];
    foreach (ip6[i]) env.local_ip6[i] = ip6[i];
  endfunction

  // A frame for no connection, or one that never reaches a connection
  function bmj_frame inject(bytes_t data, int reason, bit len_drop = 0);
    bmj_frame f = new();
    f.data = data;
    f.exc_reason = reason;
    f.len_drop = len_drop;
    env.link_in.push(f);
    return f;
  endfunction

  function bytes_t arp_frame(int op, byte unsigned eth_dst[6], byte unsigned sha[6], byte unsigned spa[4],
                             byte unsigned tha[6], byte unsigned tpa[4]);
    bytes_t d;
    foreach (eth_dst[i]) d.push_back(eth_dst[i]);
    foreach (sha[i]) d.push_back(sha[i]);
    d.push_back(8'h08);
    d.push_back(8'h06);
    d.push_back(8'h00);
    d.push_back(8'h01);
    d.push_back(8'h08);
    d.push_back(8'h00);
    d.push_back(8'd6);
    d.push_back(8'd4);
    d.push_back(8'h00);
    d.push_back(8'(op));
    foreach (sha[i]) d.push_back(sha[i]);
    foreach (spa[i]) d.push_back(spa[i]);
    foreach (tha[i]) d.push_back(tha[i]);
    foreach (tpa[i]) d.push_back(tpa[i]);
    while (d.size() < 60) d.push_back(8'h00);
    return d;
  endfunction

  // Ethernet frame of an experimental ethertype (0x88B5) with random payload
  function bytes_t other_frame(byte unsigned dst[6], byte unsigned src[6], int len);
    bytes_t d;
    foreach (dst[i]) d.push_back(dst[i]);
    foreach (src[i]) d.push_back(src[i]);
    d.push_back(8'h88);
    d.push_back(8'hB5);
    while (d.size() < len) d.push_back(8'($urandom));
    return d;
  endfunction

  // IPv4 UDP datagram (checksum 0, none) to the block's address: reason 3
  function bytes_t udp_frame(bmj_conn c, int payload);
    bytes_t d;
    int unsigned sum = 0;
    shortint unsigned total = 16'(20 + 8 + payload);
    foreach (env.local_mac[i]) d.push_back(env.local_mac[i]);
    foreach (c.peer_mac[i]) d.push_back(c.peer_mac[i]);
    d.push_back(8'h08);
    d.push_back(8'h00);
    d.push_back(8'h45);
    d.push_back(8'h00);
    d.push_back(total[15:8]);
    d.push_back(total[7:0]);
    d.push_back(8'($urandom));
    d.push_back(8'($urandom));
    d.push_back(8'h40);
    d.push_back(8'h00);
    d.push_back(8'd64);
    d.push_back(8'd17);
    d.push_back(8'h00);
    d.push_back(8'h00);
    for (int i = 0; i < 4; i++) d.push_back(c.peer_ip[i]);
    for (int i = 0; i < 4; i++) d.push_back(env.local_ip4[i]);
    sum = csum_add(0, d, 14, 34);
    {d[24], d[25]} = csum_fold(sum);
    d.push_back(8'h00);
    d.push_back(8'h09);
    d.push_back(8'h00);
    d.push_back(8'h09);
    d.push_back(8'((8 + payload) >> 8));
    d.push_back(8'(8 + payload));
    d.push_back(8'h00);
    d.push_back(8'h00);
    for (int i = 0; i < payload; i++) d.push_back(8'($urandom));
    while (d.size() < 60) d.push_back(8'h00);
    return d;
  endfunction

  task wait_cmd(bmj_cmd k, string what, longint budget);
    longint start = cycle;
    while (!k.done) begin
      env.wait_cycles(16);
      if (cycle - start > budget) tb_fail($sformatf("%s not completed in %0d cycles", what, budget));
    end
  endtask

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
    $display("RECV BUFFERS %0d stream bytes written again", env.mem.rewrites);
    if (env.mem.rewrites == 0) tb_fail("no in-order segment overlapped a range held out of order");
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
    // RTO is at least SRTT + 1,024 us unless RTO_MAX caps it, and tail losses wait for it
    env.rto_min_us = 20;
    env.rto_max_us = 100;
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
    // Host memory takes every write beat, so only the full completion ring holds the block back
    env.mem.ready_pct = 100;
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

// One connection's minimum frames at 100GbE wire spacing, with short MAC bunches that stay within the line rate.
// Every segment must be taken in order and acknowledged by its own pure ACK within the specified latency.
class test_min_segments extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    int n = 2000;
    int bytes = 0;
    int lens[$];
    longint due[$];
    longint wire_start, t0, last_due, done_by, previous, v = -1;
    int count, acks0, held = 0, exact = 0;
    longint lat_min = -1, lat_max = -1;
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.max_cycles = 400000;
    env.bring_up();
    c = env.new_conn(0, 0, 0, 0);
    c.auto_run = 0;
    traffic(c, 0, 0);
    list.push_back(c);
    install(c);
    for (int i = 0; i < n; i++) begin
      lens.push_back(rand_range(1, 6));
      bytes += lens[i];
    end
    // One buffer for the whole run, so no window update makes the transmit side busy
    void'(env.host.post(c, bytes, 0));
    wait_posted(c);
    idle_wait();

    // Delivery schedule in units of 1/96 byte time (2,500 a cycle). A 60-byte frame holds the wire for 84 bytes.
    // Now and then the MAC holds a frame for 4 to 9 cycles and then hands over the frames behind it on consecutive
    // beats. No frame starts before its wire slot, so the long-run rate is the line rate.
    t0 = cycle + 20;
    wire_start = t0 * 2500;
    last_due = -1;
    for (int i = 0; i < n; i++) begin
      longint arrived = (wire_start + 2499) / 2500;
      longint d = arrived;
      if (i > 0 && chance(25000)) d += rand_range(4, 9);
      if (last_due >= 0 && d < last_due + 2) d = last_due + 2;
      due.push_back(d);
      last_due = d;
      wire_start += longint'(60 + 24) * 96;
    end
    count = env.peer.latency_samples.size();
    acks0 = c.b_pure_acks;
    previous = c.b_pure_ack_cycles.size() > 0 ? c.b_pure_ack_cycles[$] : -1;
    env.mac_rx.back_to_back = 1;
    for (int i = 0; i < n; i++) begin
      bmj_frame f = new();
      f.seg = peer_segment(c, c.p_nxt, lens[i]);
      f.conn = c;
      f.data = f.seg.build();
      if (f.data.size() != 60) tb_fail($sformatf("segment %0d is a %0d-byte frame, not a minimum frame", i, f.data.size()));
      f.due = due[i];
      env.link_in.insert(f);
      advance_peer(c, c.p_nxt + lens[i]);
    end

    // Each ACK is due 40 cycles after its respaced last beat, so everything is over well before this
    done_by = last_due + 2 + 4 * n + ACK_LATENCY_CYCLES + 200;
    while (env.peer.latency_samples.size() - count < n || env.link_in.pending() > 0 || env.mac_rx.busy()) begin
      env.wait_cycles(16);
      if (cycle > done_by)
        tb_fail($sformatf("%s: %0d of %0d minimum segments acknowledged by their own pure ACK %0d cycles after the last was offered",
                          c.name, env.peer.latency_samples.size() - count, n, cycle - last_due));
    end
    idle_wait();
    env.mac_rx.back_to_back = 0;
    if (c.b_pure_acks - acks0 != n)
      tb_fail($sformatf("%s: %0d minimum segments gave %0d pure ACKs", c.name, n, c.b_pure_acks - acks0));
    for (int k = count; k < count + n; k++) begin
      longint got = env.peer.latency_ack_cycle[k];
      longint beat = env.peer.latency_seg_cycle[k];
      v = (v >= 0 && v + ACK_BUNCHED_GAP > beat) ? v + ACK_BUNCHED_GAP : beat;
      if (v != beat) held++;
      else exact++;
      if (got < beat + ACK_LATENCY_CYCLES || got > v + ACK_LATENCY_CYCLES || (previous >= 0 && got <= previous))
        tb_fail($sformatf({"%s: ACK of segment %0d left %0d cycles after its last beat and %0d after the previous ACK, ",
                           "expected %0d to %0d after the last beat and after the previous ACK"}, c.name, k - count,
                          got - beat, previous < 0 ? -1 : got - previous, ACK_LATENCY_CYCLES,
                          v + ACK_LATENCY_CYCLES - beat));
      if (lat_min < 0 || got - beat < lat_min) lat_min = got - beat;
      if (got - beat > lat_max) lat_max = got - beat;
      previous = got;
    end
    if (held == 0) tb_fail("no segment arrived within 3 cycles of the one before, so no bunch was offered");
    $display("MIN SEGMENTS %0d frames over %0d cycles, ACK latency %0d to %0d cycles, %0d at wire spacing, %0d bunched",
             n, last_due - t0, lat_min, lat_max, exact, held);
    c.rx_target = c.p_target;
    env.wait_done(list, "minimum segments");
    if (env.mac_rx.accepted_frames < n) tb_fail("fewer frames than segments");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Peer window closes with data queued, probes follow, then the window opens. RTO_MIN is set low, so the persist
// timer runs on SRTT + 1,024 us. RTT samples are 0 or 1 timestamp unit here, so the first probe is due 1 to 5
// units after the window closed, and the second one twice that interval later. Timers count whole microseconds,
// so a probe may come up to 1 us short of the interval measured in cycles.
class test_zero_window extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    longint start, zero_at = -1, first = -1, gap1, gap2;
    longint unit = 1024 * 480;
    longint first_limit = 5 * unit + 2000;
    longint slack = unit / 2;
    longint tick = 480;
    env.host.n_qp_used = 1;
    env.rto_min_us = 20;
    env.probe_min_gap = int'(unit - tick);
    env.max_cycles = 9000000;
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
    start = env.time_in_cycles(cycle);
    while (c.b_probes < 2) begin
      longint now;
      env.wait_cycles(256);
      now = env.time_in_cycles(cycle);
      if (zero_at < 0 && c.d_zero_since >= 0) begin
        zero_at = env.time_in_cycles(c.d_zero_since);
        env.skip_max_us = 1000000;
      end
      if (c.b_probes == 1 && first < 0) first = env.time_in_cycles(c.b_last_probe);
      if (zero_at >= 0 && first < 0 && now - zero_at > first_limit)
        tb_fail($sformatf("no window probe %0d cycles of time after the window closed, at most %0d expected", now - zero_at,
                          first_limit));
      if (first >= 0 && now - first > 2 * (first - zero_at) + slack)
        tb_fail($sformatf("no second window probe %0d cycles of time after the first, which came %0d after the window closed",
                          now - first, first - zero_at));
      if (now - start > 8500000) tb_fail($sformatf("%0d window probes in 8,500,000 cycles of time", c.b_probes));
    end
    if (first < 0) first = env.time_in_cycles(c.b_last_probe);
    gap1 = first - zero_at;
    gap2 = env.time_in_cycles(c.b_last_probe) - first;
    tb_note($sformatf("window probes %0d and %0d cycles apart (%0d and %0d us)", gap1, gap2, gap1 / 480, gap2 / 480));
    if (gap1 < unit - tick || gap1 > first_limit)
      tb_fail($sformatf("first window probe %0d cycles after the window closed, expected %0d to %0d", gap1, unit - tick,
                        first_limit));
    if (gap2 < 2 * gap1 - slack || gap2 > 2 * gap1 + slack)
      tb_fail($sformatf("second window probe %0d cycles after the first, expected twice %0d within %0d", gap2, gap1, slack));
    if (c.b_nxt_max > c.p_adv_right) tb_fail("data sent past the closed window");
    env.skip_max_us = 0;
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
    int unsigned pace_lead;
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
    // PACE_LEAD is left at reset unless the run gives one
    if ($value$plusargs("pace_lead=%d", pace_lead)) env.lite.write(REG_PACE_LEAD, pace_lead);
    env.lite.read(REG_PACE_LEAD, pace_lead);
    tb_note($sformatf("PACE_LEAD %0d ns", pace_lead));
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
    // Submission entries written during the window, and the most that waited for ring space
    begin
      int tails[$];
      longint entries = 0;
      int backlog_max = 0;
      foreach (env.host.qps[q]) tails.push_back(env.host.qps[q].sq_tail);
      for (longint t = 0; t < window; t += 64) begin
        env.wait_cycles(64);
        foreach (env.host.qps[q]) begin
          entries += (env.host.qps[q].sq_tail - tails[q]) & (env.host.qps[q].sq_size() - 1);
          tails[q] = env.host.qps[q].sq_tail;
          if (env.host.qps[q].backlog.size() > backlog_max) backlog_max = env.host.qps[q].backlog.size();
        end
      end
      $display("DISPATCH %0d submission entries in %0d cycles, one per %.1f cycles, at most %0d groups waiting for ring space in a queue pair",
               entries, window, real'(window) / real'(entries > 0 ? entries : 1), backlog_max);
    end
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

// In-order minimum segments at wire spacing and bunched closer, with the transmitter idle. At wire spacing every
// ACK leaves at the fixed count. A bunched segment's ACK leaves between the fixed count after its last beat and the
// fixed count after that beat respaced to ACK_BUNCHED_GAP cycles behind the previous segment's respaced beat.
class test_ack_back_to_back extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn list[$];
    int bursts = 6;
    int burst_len = 16;
    int total = 0;
    int held = 0;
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
        bit bunched = b % 2 == 1;
        string kind = bunched ? "bunched" : "wire-spaced";
        longint previous;
        longint spaced = -1;
        idle_wait();
        count = env.peer.latency_samples.size();
        acks0 = c.b_pure_acks;
        previous = c.b_pure_ack_cycles.size() > 0 ? c.b_pure_ack_cycles[$] : -1;
        env.mac_rx.back_to_back = bunched;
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
          longint got = env.peer.latency_ack_cycle[k];
          longint beat = env.peer.latency_seg_cycle[k];
          longint earliest = beat + ACK_LATENCY_CYCLES;
          longint latest;
          spaced = (spaced >= 0 && spaced + ACK_BUNCHED_GAP > beat) ? spaced + ACK_BUNCHED_GAP : beat;
          latest = spaced + ACK_LATENCY_CYCLES;
          if (spaced != beat) held++;
          if (got < earliest || got > latest || (previous >= 0 && got <= previous))
            tb_fail($sformatf({"%s: ACK %0d of a %s burst left %0d cycles after its segment's last beat and %0d after the ",
                               "previous ACK, expected %0d to %0d after the last beat and after the previous ACK"}, c.name,
                              k - count, kind, got - beat, previous < 0 ? -1 : got - previous, earliest - beat,
                              latest - beat));
          if (lat_min < 0 || env.peer.latency_samples[k] < lat_min) lat_min = env.peer.latency_samples[k];
          if (env.peer.latency_samples[k] > lat_max) lat_max = env.peer.latency_samples[k];
          previous = got;
          total++;
        end
      end
      c.rx_target = c.p_target;
    end
    env.mac_rx.back_to_back = 0;
    if (held == 0) tb_fail("no segment arrived closer than the respacing gap, so the bunched rule was never exercised");
    $display("ACK LATENCY back to back %0d to %0d cycles over %0d samples, %0d of them bunched", lat_min, lat_max, total,
             held);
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
    // TSval is 0 in the last unit before 2^32 units of 1,024 us, so it wraps one unit earlier
    longint unsigned wrap_ns = 64'd4294967295 * 64'd1024000;
    env.host.n_qp_used = 2;
    env.peer.check_tsval = 1;
    env.bring_up();

    // i_time_ns jumps forward, so the block's TSval steps from 0xFFFFFFFF to 0 about 9 us from now, and the
    // peer's TSval wraps about 10 us from now
    env.time_base = wrap_ns - 64'd9000 - cycle * 25 / 12;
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
      // the first frame carries 0xFFFFFFFF, and the last one 0 or more
      tb_note($sformatf("%s: segments with timestamps from %0d to %0d ns, the block's TSval wraps at %0d ns", c.name,
                        c.b_ts_first_ns, c.b_ts_last_ns, wrap_ns));
      if (c.b_ts_first_ns < 0 || c.b_ts_first_ns >= wrap_ns || c.b_ts_last_ns < wrap_ns + env.peer.tsval_lag_ns)
        tb_fail($sformatf("test plan: %s sent segments with timestamps from %0d to %0d ns, not across the TSval wrap at %0d ns",
                          c.name, c.b_ts_first_ns, c.b_ts_last_ns, wrap_ns));
      if (!c.b_tsval_wrapped) tb_fail($sformatf("%s: the block's TSval did not wrap", c.name));
      tb_note($sformatf("%s: sequence numbers and the block's TSval wrapped", c.name));
    end
    if (env.peer.tsval_checked == 0) tb_fail("no TSval of the block was checked");
    tb_note($sformatf("%0d TSvals of the block checked against the time input", env.peer.tsval_checked));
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
    int unsigned values[$] = '{0, 0, 0, 0, 0, 0, 0, 0, rto_min, 16000000, 1000, 1800, 60000000, 0, 32'h396F, 0};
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

// ARP through the raw path: the peer's request reaches the raw receive queue, the host's reply leaves unchanged
class test_raw_arp extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn c;
    bmj_conn list[$];
    bmj_cmd post, reply, bad[2];
    bytes_t request, answer, empty, long_frame;
    byte unsigned broadcast[6] = '{default: 8'hFF};
    byte unsigned nobody[6] = '{default: 8'h00};
    byte unsigned peer_ip4[4];
    byte unsigned local_ip4[4];
    env.host.n_qp_used = 2;
    env.host.raw_qp = 1;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 1);
    c = env.new_conn(0, 0, 1, 1);
    traffic(c, 30000, 30000);
    list.push_back(c);
    install(c);
    for (int i = 0; i < 4; i++) begin
      peer_ip4[i] = c.peer_ip[i];
      local_ip4[i] = env.local_ip4[i];
    end

    // request from the peer, broadcast, while data flows
    post = env.host.raw_post(0, 1536);
    env.wait_cycles(3000);
    request = arp_frame(1, broadcast, c.peer_mac, peer_ip4, nobody, local_ip4);
    void'(inject(request, 1));
    wait_cmd(post, "RAW_RECV of the ARP request", 20000);
    tb_note($sformatf("ARP request delivered to the raw receive queue at cycle %0d", post.done_cycle));

    // reply by RAW_SEND, checked byte for byte as it leaves
    answer = arp_frame(2, c.peer_mac, env.local_mac, local_ip4, c.peer_mac, peer_ip4);
    reply = env.host.raw_send(0, answer);
    wait_cmd(reply, "RAW_SEND of the ARP reply", 20000);
    tb_note($sformatf("ARP reply left at cycle %0d and completed at cycle %0d", reply.raw.left_cycle, reply.done_cycle));

    // lengths outside 1 to 1,518 are refused
    for (int i = 0; i < 1519; i++) long_frame.push_back(8'(i));
    bad[0] = env.host.raw_send(0, empty, ST_BAD_PARAM);
    bad[1] = env.host.raw_send(0, long_frame, ST_BAD_PARAM);
    foreach (bad[i]) wait_cmd(bad[i], "RAW_SEND of a bad length", 20000);

    env.wait_done(list, "data");
    env.check_stat(STAT_RX_EXC, env.host.raw_rx_done, "raw receive completions");
    env.check_stat(STAT_RX_EXC_DROP, 0, "exception frames dropped");
    env.check_stat(STAT_TX_RAW, env.host.raw_tx_frames, "raw frames transmitted");
    env.check_stat(STAT_EXC_BASE + 1, env.exc_frames[1], "exception frames, ARP");
    tb_note($sformatf("%0d of 3 RAW_SEND completions written to RAW_QP rather than their own queue pair",
                      env.host.raw_tx_on_raw_qp));
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Raw frames both ways among offloaded connections at full rate, then a burst into an empty raw queue
class test_raw_interleave extends bmj_test;
  int raw_depth = 4;
  bit raw_run = 1;
  int exc_sent;
  int raw_sent;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function bytes_t exception_frame(bmj_conn c, output int reason);
    byte unsigned broadcast[6] = '{default: 8'hFF};
    byte unsigned nobody[6] = '{default: 8'h00};
    byte unsigned peer_ip4[4];
    byte unsigned local_ip4[4];
    for (int i = 0; i < 4; i++) begin
      peer_ip4[i] = c.peer_ip[i];
      local_ip4[i] = env.local_ip4[i];
    end
    case ($urandom % 3)
      0: begin
        reason = 1;
        return arp_frame(1, broadcast, c.peer_mac, peer_ip4, nobody, local_ip4);
      end
      1: begin
        reason = 3;
        return udp_frame(c, rand_range(0, 1400));
      end
      default: begin
        reason = 11;
        return other_frame(env.local_mac, c.peer_mac, rand_range(60, 1514));
      end
    endcase
  endfunction

  // Raw frames both ways at random times, with raw buffers kept posted while raw_run is set
  task raw_traffic(bmj_conn list[$]);
    while (raw_run) begin
      int reason;
      bmj_conn c = list[$urandom % list.size()];
      bytes_t f;
      while (env.host.raw_posted < raw_depth) void'(env.host.raw_post(1, 1536 + 64 * rand_range(0, 4)));
      f = exception_frame(c, reason);
      void'(inject(f, reason));
      exc_sent++;
      void'(env.host.raw_send($urandom % 2, other_frame(c.peer_mac, env.local_mac, rand_range(60, 1518))));
      raw_sent++;
      env.wait_cycles(rand_range(300, 2500));
    end
  endtask

  virtual task body();
    bmj_conn list[$];
    longint start;
    int burst = 64;
    env.host.n_qp_used = 2;
    env.host.raw_qp = 0;
    env.bring_up();
    env.lite.write(REG_RAW_QP, 0);
    env.peer.expect_no_rtx = 1;
    for (int i = 0; i < 4; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 3, 1, i % 2 == 0);
      traffic(c, 600000, 600000);
      list.push_back(c);
    end
    install_all(list);
    fork
      raw_traffic(list);
    join_none
    while (list[0].rx_edge < 200000) env.wait_cycles(64);

    // a burst of exception frames with no raw buffer posted, among the offloaded frames
    raw_depth = 0;
    start = cycle;
    while (env.host.raw_posted > 0) begin
      env.wait_cycles(64);
      if (cycle - start > 40000) tb_fail("posted raw buffers not used up in 40,000 cycles of exception frames");
    end
    for (int i = 0; i < burst; i++) begin
      int reason;
      bytes_t f = exception_frame(list[i % list.size()], reason);
      void'(inject(f, reason));
      exc_sent++;
      env.wait_cycles(rand_range(4, 40));
    end
    raw_depth = 4;
    env.wait_done(list, "data with raw frames");
    raw_run = 0;
    start = cycle;
    while (env.host.raw_tx_cmds.size() > 0 || env.host.raw_tx_done < raw_sent) begin
      env.wait_cycles(64);
      if (cycle - start > 100000) tb_fail($sformatf("%0d of %0d RAW_SENDs completed", env.host.raw_tx_done, raw_sent));
    end
    env.wait_quiet(400);
    tb_note($sformatf("%0d exception frames sent, %0d delivered; %0d raw frames sent, %0d completed on RAW_QP from the other queue pair",
                      exc_sent, env.host.raw_rx_done, env.host.raw_tx_frames, env.host.raw_tx_on_raw_qp));
    if (env.host.raw_rx_done == 0 || env.host.raw_rx_done >= exc_sent)
      tb_fail($sformatf("%0d of %0d exception frames delivered; the test needs some of each", env.host.raw_rx_done, exc_sent));
    env.check_stat(STAT_RX_EXC, env.host.raw_rx_done, "raw receive completions");
    env.check_stat(STAT_RX_EXC_DROP, exc_sent - env.host.raw_rx_done, "exception frames dropped");
    env.check_stat(STAT_TX_RAW, env.host.raw_tx_frames, "raw frames transmitted");
    foreach (env.exc_frames[r]) if (r > 0) env.check_stat(STAT_EXC_BASE + r, env.exc_frames[r], $sformatf("reason %0d", r));
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Every global counter against the testbench's own count
class test_counters extends bmj_test;
  string errors[$];
  int rst_needed;

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // A TCP segment from a host with no connection
  function bytes_t stray_segment(int i, byte unsigned flags, int port = -1, bit count = 1);
    bmj_seg s = new();
    s.ipv6 = 0;
    s.dst_mac = env.local_mac;
    s.src_mac = '{8'h02, 8'h60, 8'h00, 8'h00, 8'(i >> 8), 8'(i)};
    s.src_ip = '{10, 3, 8'(i >> 8), 8'(i), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int k = 0; k < 4; k++) s.dst_ip[k] = env.local_ip4[k];
    s.ttl = 64;
    s.sport = 16'(20000 + i);
    s.dport = port >= 0 ? 16'(port) : 16'(9000 + i % 7);
    s.ip_id = 16'($urandom);
    s.seq = $urandom;
    s.ack = (flags & TCP_ACK) ? $urandom : 0;
    s.flags = flags;
    s.wnd = 16'hFFFF;
    if (!(flags & TCP_RST)) begin
      if (count) rst_needed++;
      env.peer.stray_rst_seq.push_back((flags & TCP_ACK) ? s.ack : 0);
    end
    return s.build();
  endfunction

  // The reply a case's TCP segment for no connection must get: a RST at its ACK number, or at 0 without ACK
  function void expect_rst_for(bytes_t d);
    int at = ({d[12], d[13]} == 16'h8100) ? 18 : 14;
    int tcp = ({d[at-2], d[at-1]} == 16'h86DD) ? at + 40 : at + 4 * (d[at] & 8'h0F);
    byte unsigned flags = d[tcp+13];
    if (flags & TCP_RST) return;
    rst_needed++;
    env.peer.stray_rst_seq.push_back((flags & TCP_ACK) ? {d[tcp+8], d[tcp+9], d[tcp+10], d[tcp+11]} : 0);
  endfunction

  virtual task body();
    bmj_conn list[$];
    bmj_conn reset_conn, timeout_conn;
    bmj_cmd listener;
    bmj_exc_case cases[$];
    bytes_t tcp_plain;
    longint start;
    longint unsigned expected[int];
    string what[int];
    int rto_starts = 0;
    longint rsts_before_listen;
    byte unsigned broadcast[6] = '{default: 8'hFF};
    byte unsigned nobody[6] = '{default: 8'h00};
    byte unsigned peer_ip4[4];
    byte unsigned local_ip4[4];
    env.host.n_qp_used = 2;
    env.host.raw_qp = 1;
    // RTO_MAX caps the timeout below the 1,024 us floor. Two retries give the silent peer's connection one
    // counted RTO and then the closing expiry, 400 us in all
    env.rto_min_us = 20;
    env.rto_max_us = 200;
    env.max_cycles = 3000000;
    use_case_addresses();
    for (int i = 0; i < EXC_CASES; i++) begin
      bmj_exc_case x = new(i);
      cases.push_back(x);
      if (x.name == "tcp_plain") tcp_plain = x.data;
    end

    // frames before INIT_DONE and while ENABLE is clear
    env.open_pcaps();
    env.apply_reset(8);
    for (int i = 0; i < 3; i++) void'(inject(cases[i].data, 0));
    env.wait_init();
    env.configure();
    for (int i = 0; i < 2; i++) void'(inject(tcp_plain, 0));
    while (env.link_in.pending() > 0 || env.mac_rx.busy()) env.wait_cycles(4);
    env.wait_cycles(64);
    env.enable();
    env.lite.write(REG_RAW_QP, 1);
    env.lite.write(REG_RETRY, 32'h3962);
    env.peer.strays_expected = 1;

    // offloaded traffic, one connection the peer resets and one whose peer goes silent
    for (int i = 0; i < 3; i++) begin
      bmj_conn c = env.new_conn(i % 2, i == 1, i != 2, i == 0);
      traffic(c, 80000, 80000);
      list.push_back(c);
    end
    reset_conn = env.new_conn(0, 0, 1, 0);
    traffic(reset_conn, 5000, 5000);
    timeout_conn = env.new_conn(1, 0, 1, 0);
    traffic(timeout_conn, 60000, 0);
    timeout_conn.send_max = 2000;
    list.push_back(reset_conn);
    list.push_back(timeout_conn);
    install_all(list);
    void'(list.pop_back());
    void'(list.pop_back());

    // the silent peer stops answering at the first data it sees, so data stays outstanding until retries run out
    while (timeout_conn.b_bytes == 0) env.wait_cycles(1);
    timeout_conn.p_hold = 1;
    timeout_conn.aborting = 1;
    timeout_conn.expect_close_status = ST_TIMEOUT;
    for (int i = 0; i < 4; i++) peer_ip4[i] = list[0].peer_ip[i];
    for (int i = 0; i < 4; i++) local_ip4[i] = env.local_ip4[i];

    // every exception and length case, MAC errors, checksum failures and raw sends, spread over the traffic
    // The specification gives no limit on posted raw buffers, so a few are kept posted rather than all at once
    foreach (cases[i]) begin
      bmj_exc_case x = cases[i];
      bmj_frame f;
      while (env.host.raw_posted < 4) void'(env.host.raw_post(0, 1536));
      if (x.outcome == "exc") f = inject(x.data, x.reason);
      else if (x.outcome == "drop") f = inject(x.data, 0, 1);
      else if (x.outcome == "segbad") begin
        f = inject(x.data, 0);
        f.corrupt = 1;
      end else begin
        expect_rst_for(x.data);
        f = inject(x.data, 0);
      end
      if (i % 16 == 0) begin
        bmj_frame e = inject(tcp_plain, 0);
        e.mac_error = 1;
        void'(env.host.raw_send(i % 2, arp_frame(2, list[0].peer_mac, env.local_mac, local_ip4, list[0].peer_mac, peer_ip4)));
      end
      env.wait_cycles(rand_range(150, 400));
    end

    // a RST at RCV.NXT from the peer
    begin
      bmj_conn one[$];
      one.push_back(reset_conn);
      env.wait_done(one, "data before the peer's RST");
      reset_conn.aborting = 1;
      reset_conn.expect_close_status = ST_RESET;
      env.peer.send_seg(reset_conn, peer_segment(reset_conn, reset_conn.p_nxt, 0, TCP_RST));
    end
    env.wait_done(list, "data");
    close_all(list);
    start = cycle;
    while (!reset_conn.closed || !timeout_conn.closed) begin
      env.wait_cycles(256);
      if (cycle - start > 2000000)
        tb_fail($sformatf("connection closes not reported: reset by the peer %0d, timed out %0d", reset_conn.closed,
                          timeout_conn.closed));
    end
    tb_note($sformatf("silent peer's connection timed out at cycle %0d", cycle));

    // segments for no connection while the transmit side is slow, so stateless RSTs can find their queue full
    env.mac_tx.ready_pct = 3;
    for (int i = 0; i < 300; i++) void'(inject(stray_segment(i, i % 5 == 0 ? TCP_SYN : TCP_ACK | (i % 3 == 0 ? TCP_PSH : 0)), 0));
    void'(inject(stray_segment(300, TCP_RST | TCP_ACK), 0));
    while (env.link_in.pending() > 0 || env.mac_rx.busy()) env.wait_cycles(16);
    env.wait_cycles(2000);
    env.mac_tx.ready_pct = 100;
    env.wait_quiet(2000);

    rsts_before_listen = env.peer.stray_rsts;

    // a listener with a backlog of one takes the first of three SYNs
    listener = env.host.listen(0, 7000, 1, 0);
    start = cycle;
    while (!listener.done && cycle - start < 20000) env.wait_cycles(16);
    if (!listener.done) errors.push_back("LISTEN not completed in 20,000 cycles");
    else if (listener.status != ST_OK) errors.push_back($sformatf("LISTEN completed with status 0x%02x", listener.status));
    // a RST answering one of these SYNs is tolerated here and shows in counters 7, 15 and 17
    for (int i = 0; i < 3; i++) begin
      void'(inject(stray_segment(400 + i, TCP_SYN, 7000, 0), 0));
      env.wait_cycles(300);
    end
    env.wait_quiet(2000);
    tb_note($sformatf("listener: %0d SYN-ACKs, stateless RSTs so far %0d", env.peer.stray_synacks, env.peer.stray_rsts));

    // expected values
    foreach (list[i]) rto_starts += list[i].b_rto_starts;
    rto_starts += reset_conn.b_rto_starts + timeout_conn.b_rto_starts;
    expected[STAT_RX_FRAMES] = env.rx_frames;
    expected[STAT_RX_DROP_NO_SLOT] = 0;
    expected[STAT_RX_DROP_ERR] = env.rx_mac_errors;
    expected[STAT_RX_DROP_INIT] = env.rx_before_init;
    expected[STAT_RX_CSUM_FAIL] = env.rx_corrupt;
    expected[STAT_RX_EXC] = env.host.raw_rx_done;
    expected[STAT_RX_EXC_DROP] = 0;
    foreach (env.exc_frames[r]) expected[STAT_RX_EXC_DROP] += env.exc_frames[r];
    expected[STAT_RX_EXC_DROP] -= env.host.raw_rx_done;
    expected[STAT_RX_RST_SENT] = env.peer.stray_rsts;
    expected[STAT_TX_FRAMES] = env.tx_frames;
    expected[STAT_TX_DATA_SEGS] = env.peer.total_data_segs;
    expected[STAT_TX_PURE_ACKS] = env.peer.total_pure_acks;
    expected[STAT_TX_RTX_SEGS] = env.peer.total_rtx_segs;
    expected[STAT_TX_RAW] = env.host.raw_tx_frames;
    expected[STAT_RX_BYTES] = env.rx_bytes;
    expected[STAT_TX_BYTES] = env.tx_bytes;
    expected[STAT_RX_DROP_BACKLOG] = 2;
    expected[STAT_TX_DROP_RST] = rst_needed - rsts_before_listen;
    expected[STAT_CONN_OPENED] = env.host.opened + 1;
    expected[STAT_CONN_CLOSED] = env.host.closed_reports;
    expected[STAT_CONN_RESET] = 1;
    expected[STAT_CONN_TIMEOUT] = 1;
    expected[STAT_RTO] = rto_starts;
    for (int r = 1; r <= 11; r++) expected[STAT_EXC_BASE + r] = env.exc_frames[r];
    what[STAT_RX_FRAMES] = "frames received";
    what[STAT_RX_DROP_NO_SLOT] = "no frame slot";
    what[STAT_RX_DROP_ERR] = "MAC error or length";
    what[STAT_RX_DROP_INIT] = "before INIT_DONE or ENABLE";
    what[STAT_RX_CSUM_FAIL] = "TCP checksum failure";
    what[STAT_RX_EXC] = "raw receive completions";
    what[STAT_RX_EXC_DROP] = "exception frames dropped";
    what[STAT_RX_RST_SENT] = "stateless RSTs sent";
    what[STAT_TX_FRAMES] = "frames transmitted";
    what[STAT_TX_DATA_SEGS] = "data segments";
    what[STAT_TX_PURE_ACKS] = "pure ACKs";
    what[STAT_TX_RTX_SEGS] = "retransmitted segments";
    what[STAT_TX_RAW] = "raw frames transmitted";
    what[STAT_RX_BYTES] = "bytes received";
    what[STAT_TX_BYTES] = "bytes transmitted";
    what[STAT_RX_DROP_BACKLOG] = "SYNs dropped, backlog full";
    what[STAT_TX_DROP_RST] = "stateless RSTs dropped";
    what[STAT_CONN_OPENED] = "connections opened";
    what[STAT_CONN_CLOSED] = "connections closed";
    what[STAT_CONN_RESET] = "reset by the peer";
    what[STAT_CONN_TIMEOUT] = "retries ran out";
    what[STAT_RTO] = "retransmission timeouts";
    for (int i = 0; i < N_STATS; i++) begin
      if (!expected.exists(i)) begin
        expected[i] = 0;
        what[i] = "reserved";
      end
      if (i > STAT_EXC_BASE && i <= STAT_EXC_BASE + 11) what[i] = $sformatf("exception reason %0d", i - STAT_EXC_BASE);
    end
    tb_note($sformatf("stateless RSTs: %0d needed, %0d seen; exception frames %0d delivered", rst_needed,
                      env.peer.stray_rsts, env.host.raw_rx_done));
    if (rsts_before_listen >= rst_needed) errors.push_back("no stateless RST was dropped; the slow transmit side did not fill the queue");
    if (rto_starts == 0) errors.push_back("the silent peer's connection saw no retransmission timeout");
    for (int i = 0; i < N_STATS; i++) env.compare_stat(i, expected[i], what[i], errors);
    if (errors.size() > 0) begin
      foreach (errors[i]) tb_note(errors[i]);
      tb_fail($sformatf("%0d counter checks failed, the first: %s", errors.size(), errors[0]));
    end
    env.final_checks(0);
  endtask
endclass

// CONN_STATS records against the peer's own counts, and UNKNOWN_CONN for a dead handle
class test_conn_stats extends bmj_test;
  string errors[$];

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  function longint unsigned field(bmj_cmd k, int at, int n);
    longint unsigned v = 0;
    for (int i = n - 1; i >= 0; i--) v = (v << 8) | env.mem.read8(k.rec_addr + at + i);
    return v;
  endfunction

  function void expect_field(bmj_conn c, string what, longint unsigned got, longint unsigned expected);
    tb_note($sformatf("%s: %s %0d, peer counts %0d", c.name, what, got, expected));
    if (got != expected) errors.push_back($sformatf("%s: CONN_STATS %s is %0d, expected %0d", c.name, what, got, expected));
  endfunction

  task check_record(bmj_conn c, int state);
    bmj_cmd k = env.host.conn_stats(c, 1);
    longint unsigned srtt;
    wait_cmd(k, $sformatf("%s: CONN_STATS", c.name), 20000);
    expect_field(c, "segments received", field(k, 0, 8), c.d_segs);
    expect_field(c, "bytes received", field(k, 8, 8), c.d_bytes);
    expect_field(c, "segments sent", field(k, 16, 8), c.b_segs);
    expect_field(c, "bytes sent", field(k, 24, 8), c.b_bytes);
    expect_field(c, "retransmitted segments", field(k, 32, 4), c.b_rtx_segs);
    expect_field(c, "duplicate ACKs received", field(k, 36, 4), c.d_dups_strict);
    srtt = field(k, 40, 4);
    // RTT samples come from timestamp echoes in 1,024 us units; the peer answers within a unit
    if (!c.ts) expect_field(c, "smoothed RTT (us)", srtt, 0);
    else if (srtt > 1024) errors.push_back($sformatf("%s: CONN_STATS smoothed RTT %0d us, at most 1,024 expected", c.name, srtt));
    if (c.cwnd_exact) expect_field(c, "congestion window", field(k, 44, 4), c.d_cwnd);
    expect_field(c, "state", field(k, 48, 1), state);
    for (int i = 49; i < 64; i++)
      if (field(k, i, 1) != 0) errors.push_back($sformatf("%s: CONN_STATS reserved byte %0d is 0x%02x", c.name, i, field(k, i, 1)));
  endtask

  virtual task body();
    bmj_conn list[$];
    bmj_conn lossy, dead;
    bmj_cmd k;
    longint start, sent_edge;
    env.host.n_qp_used = 1;
    env.bring_up();
    list.push_back(env.new_conn(0, 0, 1, 1));
    list.push_back(env.new_conn(0, 1, 1, 0));
    list.push_back(env.new_conn(0, 0, 0, 1));
    dead = env.new_conn(0, 0, 1, 0);
    traffic(list[0], 30000, 20000);
    traffic(list[1], 10000, 40000);
    traffic(list[2], 25000, 25000);
    traffic(dead, 2000, 2000);
    list.push_back(dead);
    install_all(list);
    env.wait_done(list, "data");
    void'(list.pop_back());

    // three duplicate ACKs on the first connection while its data is outstanding: a fast retransmit
    lossy = list[0];
    lossy.cwnd_exact = 0;
    lossy.p_hold = 1;
    lossy.tx_target += 12000;
    env.host.poke(lossy);
    start = cycle;
    do begin
      sent_edge = lossy.b_nxt_max;
      env.wait_cycles(400);
      if (cycle - start > 40000) tb_fail("data never left on the held connection");
    end while (lossy.b_nxt_max == 30000 || lossy.b_nxt_max != sent_edge);
    for (int i = 0; i < 3; i++) begin
      bmj_seg s = env.peer.make_seg(lossy);
      s.seq = off_to_seq(lossy.peer_isn, lossy.p_nxt);
      s.ack = off_to_seq(lossy.blk_isn, lossy.d_ack_max);
      s.wnd = 16'(lossy.d_wnd_last);
      s.nsack = 0;
      env.peer.send_seg(lossy, s);
      env.wait_cycles(200);
    end
    env.wait_cycles(2000);
    lossy.p_hold = 0;
    lossy.p_ack_pending = 1;

    // the peer closes its side of the third connection
    list[2].p_want_fin = 1;
    env.wait_done(list, "data after the duplicate ACKs");
    start = cycle;
    while (!list[2].fin_reported) begin
      env.wait_cycles(64);
      if (cycle - start > 40000) tb_fail("the peer's FIN was not reported");
    end

    // a dead handle
    env.host.simple(dead, OP_ABORT);
    start = cycle;
    while (!dead.closed) begin
      env.wait_cycles(64);
      if (cycle - start > 40000) tb_fail("ABORT not reported closed");
    end
    env.wait_quiet(600);

    check_record(list[0], 4);
    check_record(list[1], 4);
    check_record(list[2], 7);
    k = env.host.conn_stats(dead, 0);
    wait_cmd(k, "CONN_STATS for a dead handle", 20000);
    if (lossy.b_rtx_segs == 0) errors.push_back("three duplicate ACKs gave no retransmission");
    if (errors.size() > 0) begin
      foreach (errors[i]) tb_note(errors[i]);
      tb_fail($sformatf("%0d CONN_STATS checks failed, the first: %s", errors.size(), errors[0]));
    end
    env.final_checks(0);
    env.tshark_checks(0);
  endtask
endclass

// In-order minimum segments of several connections interleaved at wire spacing: one ACK each at the fixed count.
// The connections of a round share an option mix, so their segments and ACKs take the same number of beats and
// each ACK finds the transmit side idle.
class test_ack_interleaved extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  virtual task body();
    bmj_conn groups[3][$];
    int rounds = 6;
    int burst_len = 32;
    int total = 0;
    bmj_conn all[$];
    env.host.n_qp_used = 1;
    env.mac_tx.ready_pct = 100;
    env.bring_up();
    for (int i = 0; i < 4; i++) groups[0].push_back(env.new_conn(0, 0, 0, i % 2));
    for (int i = 0; i < 4; i++) groups[1].push_back(env.new_conn(0, 0, 1, i % 2));
    for (int i = 0; i < 2; i++) groups[2].push_back(env.new_conn(0, 1, 1, i % 2));
    foreach (groups[g]) foreach (groups[g][i]) all.push_back(groups[g][i]);
    foreach (all[i]) begin
      all[i].auto_run = 0;
      traffic(all[i], 0, 0);
    end
    install_all(all);
    foreach (all[i]) void'(env.host.post(all[i], 4096, 0));
    foreach (all[i]) wait_posted(all[i]);
    for (int r = 0; r < rounds; r++) begin
      bmj_conn list[$] = groups[r % 3];
      int count, acks0[$], per_conn[$];
      idle_wait();
      count = env.peer.latency_samples.size();
      foreach (list[i]) begin
        acks0.push_back(list[i].b_pure_acks);
        per_conn.push_back(0);
      end
      for (int k = 0; k < burst_len; k++) begin
        int i = r < 3 ? k % list.size() : int'($urandom % list.size());
        bmj_conn c = list[i];
        int len = rand_range(1, 6);
        env.peer.send_seg(c, peer_segment(c, c.p_nxt, len));
        advance_peer(c, c.p_nxt + len);
        per_conn[i]++;
      end
      idle_wait();
      if (env.peer.latency_samples.size() - count != burst_len)
        tb_fail($sformatf("round %0d: %0d interleaved segments gave %0d ACKs carrying their own segment's ACK number", r,
                          burst_len, env.peer.latency_samples.size() - count));
      foreach (list[i])
        if (list[i].b_pure_acks - acks0[i] != per_conn[i])
          tb_fail($sformatf("round %0d: %s got %0d pure ACKs for %0d segments", r, list[i].name,
                            list[i].b_pure_acks - acks0[i], per_conn[i]));
      for (int k = count; k < env.peer.latency_samples.size(); k++) begin
        if (env.peer.latency_samples[k] != ACK_LATENCY_CYCLES)
          tb_fail($sformatf("round %0d: ACK of %s left %0d cycles after its segment, expected %0d", r,
                            env.peer.latency_conn[k].name, env.peer.latency_samples[k], ACK_LATENCY_CYCLES));
        total++;
      end
    end
    $display("ACK LATENCY interleaved %0d cycles over %0d samples", ACK_LATENCY_CYCLES, total);
    foreach (all[i]) all[i].rx_target = all[i].p_target;
    env.wait_done(all, "data");
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// Doorbells written before INIT_DONE take effect after it, on many connections: at power-up, and with after_reset
// set also after a reset in mid-traffic that leaves the old connections' state in the RAMs for the sweep to clear
class test_init_doorbell extends bmj_test;
  bit after_reset;

  function new(bmj_env env, string name, bit after_reset);
    super.new(env, name);
    this.after_reset = after_reset;
  endfunction

  // Queue pairs, ENABLE and one OFFLOAD per connection, all written before the sweep ends
  task early_doorbells(bmj_conn list[$]);
    int unsigned status;
    longint start;
    env.configure();
    env.enable();
    foreach (list[i]) env.host.offload(list[i]);
    start = cycle;
    while (env.host.qps[0].sq_db_pending || env.host.qps[0].sq_db_busy || env.host.qps[1].sq_db_pending ||
           env.host.qps[1].sq_db_busy) begin
      env.wait_cycles(1);
      if (cycle - start > 2000) tb_fail("doorbells not written in 2,000 cycles");
    end
    env.lite.read(REG_STATUS, status);
    if (status[0]) tb_fail("INIT_DONE was set before the doorbells were written, so the test covers nothing");
    env.wait_init();
    start = cycle;
    foreach (list[i])
      while (!list[i].have_handle) begin
        env.wait_cycles(32);
        if (cycle - start > 400000) tb_fail("OFFLOAD commands written before INIT_DONE not completed");
      end
  endtask

  function void new_list(ref bmj_conn list[$], input longint bytes);
    list.delete();
    for (int i = 0; i < 24; i++) begin
      bmj_conn c = env.new_conn(i % 2, i % 5 == 4, i % 3 != 2, i % 2 == 0);
      traffic(c, bytes, bytes);
      list.push_back(c);
    end
  endfunction

  virtual task body();
    bmj_conn list[$];
    env.host.n_qp_used = 2;

    // power-up
    env.open_pcaps();
    env.apply_reset(8);
    new_list(list, after_reset ? 200000 : 20000);
    early_doorbells(list);
    if (!after_reset) begin
      env.wait_done(list, "data");
      close_all(list);
      env.final_checks(1);
      env.tshark_checks(0);
      return;
    end
    env.wait_cycles(rand_range(8000, 16000));
    if (env.tx_frames == 0 || env.rx_frames == 0) tb_fail("no traffic before the reset");

    // reset in mid-traffic, then the same again on a fresh set of connections
    env.rst_next = 0;
    env.wait_cycles(rand_range(2, 40));
    forget_all();
    env.rst_next = 1;
    env.wait_cycles(2);
    new_list(list, 20000);
    early_doorbells(list);
    env.wait_done(list, "data");
    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
  endtask
endclass

// TCP checksums over IPv4 pseudo headers with extreme addresses, with corrupted and readdressed copies dropped
class test_csum_ipv4 extends bmj_test;
  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // A copy of a segment with one bit of the IPv4 source address flipped and the header checksum redone
  function bmj_frame readdressed(bmj_conn c, longint off, int len);
    bmj_frame f = new();
    bmj_seg s;
    bytes_t d;
    int bit_index = rand_range(0, 31);
    shortint unsigned header_sum;
    if (off + len > c.p_max) len = int'(c.p_max - off);
    s = peer_segment(c, off, len);
    d = s.build();
    d[26 + bit_index / 8] ^= 8'(1 << (bit_index % 8));
    {d[24], d[25]} = 16'h0000;
    header_sum = csum_fold(csum_add(0, d, 14, 34));
    {d[24], d[25]} = header_sum;
    f.data = d;
    f.seg = s;
    f.corrupt = 1;
    return f;
  endfunction

  virtual task body();
    bmj_conn list[$];
    byte unsigned addresses[6][4] = '{'{223, 255, 255, 254}, '{1, 0, 0, 1}, '{255, 255, 255, 253}, '{128, 0, 255, 255},
                                      '{0, 255, 0, 255}, '{254, 254, 254, 254}};
    env.host.n_qp_used = 2;
    env.bring_up();
    env.peer.strays_expected = 1;
    for (int i = 0; i < 6; i++) begin
      bmj_conn c = env.new_conn(i % 2, 0, i % 3 != 1, i % 2 == 0);
      for (int k = 0; k < 4; k++) c.peer_ip[k] = addresses[i][k];
      c.p_seg_min = 1;
      c.p_seg_max = 1460;
      traffic(c, 40000, 60000);
      list.push_back(c);
    end
    env.link_in.corrupt_ppm = 20000;
    install_all(list);
    for (int i = 0; i < 60; i++) begin
      bmj_conn c = list[i % list.size()];
      env.link_in.push(readdressed(c, c.p_una, rand_range(0, 200)));
      env.wait_cycles(rand_range(200, 1500));
    end
    env.wait_done(list, "data");
    tb_note($sformatf("%0d corrupted segments, %0d in all with bad checksums", env.link_in.corrupted, env.rx_corrupt));
    env.final_checks(0);
    env.tshark_checks(int'(env.rx_corrupt));
  endtask
endclass

`include "bmj_tests_loss.svh"
`include "bmj_tests_conn.svh"
`include "bmj_tests_pace.svh"
`include "bmj_tests_soak.svh"
`include "bmj_tests_reuse.svh"
`include "bmj_tests_state.svh"
`include "bmj_tests_exact.svh"
`include "bmj_tests_close.svh"
`include "bmj_tests_frames.svh"
`include "bmj_tests_abort.svh"
`include "bmj_tests_isolation.svh"
`include "bmj_tests_cpl_store.svh"
`include "bmj_tests_pace_mix.svh"

class bmj_test_factory;
  static function bmj_test create(bmj_env env);
    string name;
    bmj_test loss;
    if (!$value$plusargs("test=%s", name)) tb_fail("no +test= given");
    loss = bmj_loss_test(env, name);
    if (loss != null) return loss;
    begin
      bmj_test t = conn_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = reuse_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = state_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = bmj_pace_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = exact_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = close_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = frames_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = abort_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = isolation_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = cpl_store_test(env, name);
      if (t != null) return t;
    end
    begin
      bmj_test t = pace_mix_test(env, name);
      if (t != null) return t;
    end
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
      "raw_arp": begin
        test_raw_arp t = new(env, name);
        return t;
      end
      "raw_interleave": begin
        test_raw_interleave t = new(env, name);
        return t;
      end
      "counters": begin
        test_counters t = new(env, name);
        return t;
      end
      "conn_stats": begin
        test_conn_stats t = new(env, name);
        return t;
      end
      "ack_interleaved": begin
        test_ack_interleaved t = new(env, name);
        return t;
      end
      "init_doorbell": begin
        test_init_doorbell t = new(env, name, 0);
        return t;
      end
      "init_doorbell_reset": begin
        test_init_doorbell t = new(env, name, 1);
        return t;
      end
      "csum_ipv4": begin
        test_csum_ipv4 t = new(env, name);
        return t;
      end
      "soak": begin
        test_soak t = new(env, name);
        return t;
      end
      default: tb_fail($sformatf("unknown test %s", name));
    endcase
    return null;
  endfunction
endclass

// Environment: builds the models, runs them every cycle, and holds the end-of-test checks

class bmj_env;
  virtual bmj_misc_if misc;
  bmj_mem mem;
  bmj_lite lite;
  bmj_host host;
  bmj_peer peer;
  bmj_mac_rx mac_rx;
  bmj_mac_tx mac_tx;
  bmj_link link_in;
  bmj_link link_out;

  // build
  int data_w;
  int beat_bytes;
  int n_conn;
  int n_qp;
  int n_ring;
  int n_rtag;
  int n_wburst;
  int line_gbps;

  // identity of the block
  byte unsigned local_mac[6] = '{8'h02, 8'h42, 8'h4D, 8'h4A, 8'h00, 8'h01};
  byte unsigned local_ip4[4] = '{10, 0, 0, 1};
  byte unsigned local_ip6[16] = '{8'hFD, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01,
                                  8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h01};

  bit rst_n;
  bit rst_next;
  longint reset_released = -1;
  longint max_cycles = 200000;
  longint time_base;
  int unsigned isn_key;
  int probe_min_gap;
  int rto_min_us = 200000;
  int rto_max_us = 16000000;
  int delack_us = 1000;
  int time_wait_us = 20;

  // idle time skipping, off while skip_max_us is 0
  longint skip_max_us;
  int skip_margin_us = 30;
  int skip_quiet_cycles = 2000;
  longint skip_quiet_from;
  longint skips;
  longint skipped_us;
  longint skip_timer_events;
  bit skip_allowed = 1;
  bit trace_timers;
  int unsigned traced_deadline[int];
  longint base_log_cycle[$];
  longint base_log_value[$];

  // pcap files
  int pcap_rx = -1;
  int pcap_tx = -1;
  string pcap_rx_name;
  string pcap_tx_name;
  int pcap_phase;
  bmj_conn pcap_conns_rx[int];
  bmj_conn pcap_conns_tx[int];

  // delivery accounting
  longint rx_frames;
  longint rx_mac_errors;
  longint rx_corrupt;
  longint rx_before_init;
  longint tx_frames;
  longint rx_bytes;
  longint tx_bytes;
  longint exc_frames[12];
  bit init_done;
  bit enabled;
  longint conn_count;
  bmj_conn conns[$];
  string test_name;

  function new(virtual bmj_misc_if misc, virtual bmj_stream_if rx, virtual bmj_stream_if tx,
               virtual bmj_axi_if axi, virtual bmj_lite_if lite_vif, int data_w, int n_conn, int n_qp,
               int n_ring, int n_rtag, int n_wburst);
    longint mb = 64;
    this.misc = misc;
    this.data_w = data_w;
    beat_bytes = data_w / 8;
    this.n_conn = n_conn;
    this.n_qp = n_qp;
    this.n_ring = n_ring;
    this.n_rtag = n_rtag;
    this.n_wburst = n_wburst;
    line_gbps = data_w >= 256 ? 100 : 25;
    void'($value$plusargs("mem_mb=%d", mb));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($test$plusargs("no_time_skip")) skip_allowed = 0;
    trace_timers = $test$plusargs("trace_timers");
    mem = new(mb);
    mem.vif = axi;
    mem.beat_bytes = beat_bytes;
    mem.n_rtag = n_rtag;
    mem.n_wburst = n_wburst;
    lite = new();
    lite.vif = lite_vif;
    lite.env = this;
    host = new();
    host.env = this;
    host.mem = mem;
    host.lite = lite;
    host.n_ring = n_ring;
    host.n_conn = n_conn;
    mem.host = host;
    peer = new();
    peer.env = this;
    peer.local_mac = local_mac;
    peer.ts_base = $urandom;
    mac_rx = new();
    mac_rx.vif = rx;
    mac_rx.env = this;
    mac_rx.beat_bytes = beat_bytes;
    mac_rx.wire_clock.set_rate(line_gbps);
    mac_tx = new();
    mac_tx.vif = tx;
    mac_tx.env = this;
    mac_tx.beat_bytes = beat_bytes;
    mac_tx.wire_clock.set_rate(line_gbps);
    link_in = new("peer to block");
    link_out = new("block to peer");
    time_base = longint'({$urandom, $urandom} & 64'h0000_00FF_FFFF_FFFF);
    isn_key = $urandom;
    for (int i = 0; i < n_qp; i++) begin
      bmj_qp q = new();
      q.index = i;
      q.vector = 100 + 3 * i;
      if (i < 64) host.add_qp(q);
    end
  endfunction

  // Ends the current capture, checks its checksums, and starts the next one
  function void next_pcaps();
    bmj_pcap_close(pcap_rx);
    bmj_pcap_close(pcap_tx);
    tshark_csum(pcap_tx_name, 0);
    tshark_csum(pcap_rx_name, int'(rx_corrupt));
    pcap_phase++;
    open_pcaps();
  endfunction

  function void open_pcaps();
    pcap_conns_rx.delete();
    pcap_conns_tx.delete();
    pcap_rx_name = $sformatf("rx%0d.pcap", pcap_phase);
    pcap_tx_name = $sformatf("tx%0d.pcap", pcap_phase);
    pcap_rx = bmj_pcap_open(pcap_rx_name);
    pcap_tx = bmj_pcap_open(pcap_tx_name);
    if (pcap_rx < 0 || pcap_tx < 0) tb_fail("cannot open the pcap files");
  endfunction

  function void pcap_write(int h, bmj_frame f);
    bmj_pcap_begin(h, longint'(time_ns), f.data.size());
    foreach (f.data[i]) bmj_pcap_byte(h, f.data[i]);
  endfunction

  // Called by the MAC models
  function bmj_frame next_rx_frame(bit wire_free);
    if (!wire_free) return null;
    return link_in.pop_ready();
  endfunction

  function void rx_delivered(bmj_frame f);
    rx_frames++;
    rx_bytes += f.data.size();
    if (f.mac_error || f.len_drop) begin
      rx_mac_errors++;
      return;
    end
    if (!(init_done && enabled)) begin
      rx_before_init++;
      return;
    end
    if (f.corrupt) rx_corrupt++;
    if (f.exc_reason > 0) begin
      exc_frames[f.exc_reason]++;
      host.raw_rx_expected(f.data, f.exc_reason);
    end
    if (pcap_rx >= 0 && (f.conn == null || peer.current(f.conn))) begin
      pcap_write(pcap_rx, f);
      if (f.conn != null) pcap_conns_rx[f.conn.index] = f.conn;
    end
    peer.delivered(f);
  endfunction

  function void tx_frame(bmj_frame f);
    tx_frames++;
    tx_bytes += f.data.size();
    if (pcap_tx >= 0) pcap_write(pcap_tx, f);
    if (host.raw_tx_take(f)) return;
    peer.observe(f);
    if (f.conn != null) pcap_conns_tx[f.conn.index] = f.conn;
    link_out.push(f);
  endfunction

  function void lite_done(bmj_lite_req r);
    host.lite_done(r);
  endfunction

  // Everything that runs once a cycle, at the rising front
  function void tick();
    bit in_reset = !rst_n;
    bmj_frame f;
    if (cycle > max_cycles) begin
      report_stall();
      tb_fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
    end
    if (!in_reset && skip_max_us > 0 && skip_allowed) skip_idle_time();
    else skip_quiet_from = cycle;
    if (trace_timers) trace_timer_arms();
    log_time_base();
    time_ns = time_base + cycle * 25 / 12;
    misc.time_ns <= time_ns;
    misc.rst_n <= rst_next;
    if (rst_next && !rst_n) reset_released = cycle;
    rst_n = rst_next;
    if (in_reset) begin
      host.listeners = 0;
      mem.reset_bus();
      lite.tick(rst_next, 1);
      // A frame may start in the first cycle after reset, like a register access
      mac_rx.tick(!rst_next, 0);
      mac_tx.tick(1);
      misc.irq_ready <= 0;
      return;
    end
    mem.tick();
    lite.tick(1);
    if (misc.irq_valid && misc.irq_ready) host.irq(misc.irq_vector);
    misc.irq_ready <= ($urandom % 100) < 70;
    mac_tx.tick(0);
    while ((f = link_out.pop_ready()) != null) peer.receive(f);
    host.tick();
    peer.tick();
    mac_rx.tick(0, reset_released >= 0 && cycle > reset_released + 1);
  endfunction

  // Steps the time input forward while the ports, the links and the timer have been quiet for
  // skip_quiet_cycles, to skip_margin_us before the earliest armed timer. Timers keep their deadlines across a
  // forward step, and the margin leaves the divider and the wheel's walk time to catch up, so every timer still
  // fires on time. An expiry counts as activity, because the frame it sends leaves some cycles later.
  function void skip_idle_time();
    bit found = 0;
    longint nearest = 0;
    longint step_us;
    longint timer_events = timer_watch == null ? 0 :
        timer_watch.arms + timer_watch.cancels + timer_watch.fired + timer_watch.fired_stale + timer_watch.barriers;
    if (timer_events != skip_timer_events) begin
      skip_timer_events = timer_events;
      skip_quiet_from = cycle;
      return;
    end
    if (mac_tx.vif.tvalid || mac_rx.vif.tvalid || mem.vif.arvalid || mem.vif.awvalid || mem.vif.wvalid ||
        mem.vif.rvalid || mem.vif.bvalid || lite.vif.awvalid || lite.vif.wvalid || lite.vif.arvalid ||
        lite.vif.bvalid || lite.vif.rvalid || misc.irq_valid || link_in.moving() || link_out.moving()) begin
      skip_quiet_from = cycle;
      return;
    end
    if (cycle - skip_quiet_from < skip_quiet_cycles) return;
    if (timer_watch == null || !timer_watch.now_valid) return;
    foreach (timer_watch.pending[k]) begin
      longint left = timer_watch.us_diff(timer_watch.pending[k].deadline_us, timer_watch.now_us);
      if (!found || left < nearest) nearest = left;
      found = 1;
    end
    // A replaced arm may still fire from the release stage until a little past its deadline, and one that has
    // not fired by a margin after it never will
    foreach (timer_watch.stale[k])
      foreach (timer_watch.stale[k][i]) begin
        longint left = timer_watch.us_diff(timer_watch.stale[k][i].deadline_us, timer_watch.now_us);
        if (left > -skip_margin_us && (!found || left < nearest)) nearest = left;
        if (left > -skip_margin_us) found = 1;
      end
    if (!found) return;
    step_us = nearest - skip_margin_us;
    if (step_us > skip_max_us) step_us = skip_max_us;
    if (step_us < 2) return;
    time_base += step_us * 1000;
    if (trace_timers) tb_note($sformatf("time input stepped forward %0d us", step_us));
    skips++;
    skipped_us += step_us;
    skip_quiet_from = cycle;
  endfunction

  // One line for each timer arm seen, with its deadline from now
  function void trace_timer_arms();
    if (timer_watch == null) return;
    foreach (timer_watch.pending[k])
      if (!traced_deadline.exists(k) || traced_deadline[k] != timer_watch.pending[k].deadline_us) begin
        traced_deadline[k] = timer_watch.pending[k].deadline_us;
        tb_note($sformatf("%s armed, due in %0d us", timer_watch.rec_name(k),
                          timer_watch.us_diff(timer_watch.pending[k].deadline_us, timer_watch.now_us)));
      end
  endfunction

  function void log_time_base();
    if (base_log_value.size() > 0 && base_log_value[$] == time_base) return;
    base_log_cycle.push_back(cycle);
    base_log_value.push_back(time_base);
  endfunction

  // The time input at cycle at, in cycles since the first logged base, so that intervals measured with it
  // include the time skipped
  function longint time_in_cycles(longint at);
    int i = base_log_cycle.size() - 1;
    if (i < 0) return at;
    while (i > 0 && base_log_cycle[i] > at) i--;
    return at + (base_log_value[i] - base_log_value[0]) * 12 / 25;
  endfunction

  function void report_stall();
    int shown = 0;
    foreach (conns[i]) begin
      bmj_conn c = conns[i];
      if (conn_done(c) || shown >= 8) continue;
      shown++;
      tb_note($sformatf({"%s: live %0d handle 0x%0h | host sent %0d done %0d, peer has %0d | peer sent %0d of %0d, ",
                         "acked %0d, block window edge %0d, host edge %0d of %0d, posted %0d | block ACK %0d, sent %0d"},
                        c.name, c.live, c.handle, c.tx_submitted, c.tx_completed, c.p_rcv.front, c.p_nxt, c.p_target,
                        c.p_una, c.blk_right, c.rx_edge, c.rx_target, c.posted_end, c.b_ack_last, c.b_nxt_max));
    end
    foreach (host.qps[i])
      if (i < host.n_qp_used)
        tb_note($sformatf("QP %0d: SQ tail %0d head %0d backlog %0d, CQ written %0d reaped %0d, armed %0d, interrupts %0d",
                          i, host.qps[i].sq_tail, host.qps[i].sq_head, host.qps[i].backlog.size(), host.qps[i].cq_written,
                          host.qps[i].cq_reaped, host.qps[i].armed, host.qps[i].irqs));
    tb_note($sformatf("outstanding commands %0d, frames in %0d out %0d", host.cmds.num(), rx_frames, tx_frames));
  endfunction

  // Connection factory
  function bmj_conn new_conn(int qp, bit ipv6, bit ts, bit sack);
    bmj_conn c = new(int'(conn_count));
    conn_count++;
    c.pcap_phase = pcap_phase;
    c.qp = qp;
    c.ipv6 = ipv6;
    c.ts = ts;
    c.sack = sack;
    c.peer_mac = '{8'h02, 8'h50, 8'h45, 8'h45, 8'(c.index >> 8), 8'(c.index)};
    if (ipv6) begin
      c.local_ip = local_ip6;
      c.peer_ip = '{8'hFD, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h02, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00,
                    8'(c.index >> 8), 8'(c.index + 2)};
      c.flow = $urandom & 32'hFFFFF;
      c.mss = 1440;
    end else begin
      for (int i = 0; i < 16; i++) c.local_ip[i] = i < 4 ? local_ip4[i] : 0;
      c.peer_ip = '{10, 1, 8'(c.index >> 8), 8'(c.index + 2), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
      c.mss = 1460;
    end
    c.local_port = 16'(5000 + c.index);
    c.peer_port = 16'(40000 + c.index);
    c.ttl = 8'(rand_range(32, 255));
    c.tos = 8'(rand_range(0, 63) << 2);
    c.snd_wscale = rand_range(0, 9);
    c.rcv_wscale = rand_range(0, 7);
    c.blk_isn = $urandom;
    c.peer_isn = $urandom;
    c.p_rcv_wnd = 1 << 20;
    c.peer_wnd_init = ((c.p_rcv_wnd >> c.snd_wscale) > 65535 ? 65535 : (c.p_rcv_wnd >> c.snd_wscale)) << c.snd_wscale;
    c.ts_recent_init = peer.tsclock() - 5;
    c.restart();
    conns.push_back(c);
    host.conns.push_back(c);
    peer.add(c);
    return c;
  endfunction

  function void drop_conn(bmj_conn c);
    peer.remove(c);
    foreach (host.conns[i])
      if (host.conns[i] == c) begin
        host.conns.delete(i);
        break;
      end
  endfunction

  // Sequences, run from the test's own thread
  task wait_cycles(longint n);
    repeat (n) @(posedge misc.clk);
  endtask

  task apply_reset(int cycles);
    rst_next = 0;
    wait_cycles(cycles);
    init_done = 0;
    enabled = 0;
    mem.reset_bus();
    lite.reset_bus();
    mac_rx.reset_bus();
    mac_tx.reset_bus();
    link_in.clear();
    link_out.clear();
    rst_next = 1;
    wait_cycles(2);
  endtask

  task reg_check(int unsigned addr, int unsigned expected, string what);
    int unsigned v;
    lite.read(addr, v);
    if (v != expected) tb_fail($sformatf("%s reads 0x%08x, expected 0x%08x", what, v, expected));
  endtask

  task wait_init();
    int unsigned v = 0;
    longint start = cycle;
    while (!v[0]) begin
      lite.read(REG_STATUS, v);
      if (cycle - reset_released > INIT_SWEEP_LIMIT + 200)
        tb_fail($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", cycle - reset_released));
    end
    init_done = 1;
    tb_note($sformatf("INIT_DONE after %0d cycles", cycle - reset_released));
  endtask

  task configure();
    int unsigned build = ((n_conn / 64) << 16) | (n_qp << 8) | beat_bytes;
    reg_check(REG_ID, ID_VALUE, "ID");
    reg_check(REG_BUILD, build, "BUILD");
    lite.write(REG_MAC_LO, {local_mac[2], local_mac[3], local_mac[4], local_mac[5]});
    lite.write(REG_MAC_HI, {local_mac[0], local_mac[1]});
    lite.write(REG_IPV4, {local_ip4[0], local_ip4[1], local_ip4[2], local_ip4[3]});
    for (int i = 0; i < 4; i++)
      lite.write(REG_IPV6_0 + 4 * i, {local_ip6[4*i], local_ip6[4*i+1], local_ip6[4*i+2], local_ip6[4*i+3]});
    reg_check(REG_MAC_HI, {local_mac[0], local_mac[1]}, "MAC_HI");
    lite.write(REG_RTO_MIN, rto_min_us);
    lite.write(REG_RTO_MAX, rto_max_us);
    lite.write(REG_DELACK, delack_us);
    lite.write(REG_TIME_WAIT, time_wait_us);
    // A drawn key makes the ISS of a passive open differ between seeds
    lite.write(REG_ISN_KEY, isn_key);
    tb_note($sformatf("time input base %0d ns, peer TSval base %0d, ISN_KEY 0x%08x", time_base, peer.ts_base, isn_key));
    for (int i = 0; i < host.n_qp_used; i++) host.setup_qp(host.qps[i]);
  endtask

  task enable();
    lite.write(REG_CTRL, 1);
    enabled = 1;
  endtask

  // Reset, initialization sweep, registers and queue pairs
  task bring_up();
    open_pcaps();
    apply_reset(8);
    wait_init();
    configure();
    enable();
  endtask

  task read_stat(int i, output longint unsigned v);
    int unsigned lo, hi;
    lite.read(REG_STAT_LO + 8 * i, lo);
    lite.read(REG_STAT_LO + 8 * i + 4, hi);
    v = {hi, lo};
  endtask

  // Compares one counter and keeps a line for each mismatch, so that one test can report them all
  task compare_stat(int i, longint unsigned expected, string what, ref string errors[$]);
    longint unsigned v;
    read_stat(i, v);
    tb_note($sformatf("counter %0d (%s) = %0d, testbench counts %0d", i, what, v, expected));
    if (v != expected) errors.push_back($sformatf("counter %0d (%s) is %0d, expected %0d", i, what, v, expected));
  endtask

  task check_stat(int i, longint unsigned expected, string what);
    longint unsigned v;
    read_stat(i, v);
    if (v != expected) tb_fail($sformatf("counter %0d (%s) is %0d, expected %0d", i, what, v, expected));
    tb_note($sformatf("counter %0d (%s) = %0d", i, what, v));
  endtask

  function bit conn_done(bmj_conn c);
    if (c.aborting || c.closing) return c.closed;
    return c.live && c.tx_completed >= c.tx_target && c.p_rcv.front >= c.tx_target && c.rx_edge >= c.rx_target &&
           c.p_una >= c.p_target;
  endfunction

  task wait_done(bmj_conn list[$], string what);
    bit all;
    do begin
      wait_cycles(64);
      all = 1;
      foreach (list[i]) if (!conn_done(list[i])) all = 0;
    end while (!all);
    tb_note($sformatf("%s: done", what));
  endtask

  task wait_quiet(int cycles);
    longint last = tx_frames + rx_frames;
    int still = 0;
    while (still < cycles) begin
      wait_cycles(16);
      if (tx_frames + rx_frames == last && link_in.pending() == 0 && link_out.pending() == 0) still += 16;
      else still = 0;
      last = tx_frames + rx_frames;
    end
  endtask

  // Streams and counters, once traffic has stopped
  task final_checks(bit clean);
    longint data_segs, pure_acks, probes, rtx;
    wait_quiet(400);
    if (skips > 0) tb_note($sformatf("time input stepped forward %0d times in idle stretches, %0d us in all", skips, skipped_us));
    data_segs = peer.total_data_segs;
    pure_acks = peer.total_pure_acks;
    probes = peer.total_probes;
    rtx = peer.total_rtx_segs;
    foreach (conns[i]) begin
      bmj_conn c = conns[i];
      if (c.aborting || c.exempt) continue;
      if (c.p_rcv.front < c.tx_submitted)
        tb_fail($sformatf("%s: peer holds %0d of the host's %0d bytes", c.name, c.p_rcv.front, c.tx_submitted));
      if (c.tx_completed != c.tx_submitted)
        tb_fail($sformatf("%s: %0d of %0d sent bytes completed", c.name, c.tx_completed, c.tx_submitted));
      if (c.rx_edge != c.p_target)
        tb_fail($sformatf("%s: host holds %0d of the peer's %0d bytes", c.name, c.rx_edge, c.p_target));
      if (clean && c.p_dup_bytes != 0) tb_fail($sformatf("%s: peer received %0d bytes twice on a clean link", c.name, c.p_dup_bytes));
    end
    foreach (host.cmds[k])
      if (host.cmds[k].conn == null) begin
        // A raw receive buffer completes only when a frame is written into it
        if (host.cmds[k].opcode != OP_RAW_POST_RECV)
          tb_fail($sformatf("command 0x%02x (cookie 0x%0h) never completed", host.cmds[k].opcode, k));
      end else if (!host.cmds[k].conn.aborting && !host.cmds[k].conn.exempt)
        tb_fail($sformatf("%s: command 0x%02x (cookie 0x%0h) never completed", host.cmds[k].conn.name, host.cmds[k].opcode, k));
    check_stat(STAT_RX_FRAMES, rx_frames, "frames received");
    check_stat(STAT_RX_DROP_NO_SLOT, 0, "no frame slot");
    check_stat(STAT_RX_DROP_ERR, rx_mac_errors, "MAC error");
    check_stat(STAT_RX_DROP_INIT, rx_before_init, "before INIT_DONE or ENABLE");
    check_stat(STAT_RX_CSUM_FAIL, rx_corrupt, "TCP checksum failure");
    check_stat(STAT_TX_FRAMES, tx_frames, "frames transmitted");
    check_stat(STAT_TX_DATA_SEGS, data_segs, "data segments");
    if (probes == 0) check_stat(STAT_TX_PURE_ACKS, pure_acks, "pure ACKs");
    check_stat(STAT_TX_RTX_SEGS, rtx, "retransmitted segments");
    if (clean && rtx != 0) tb_fail($sformatf("%0d retransmissions on a clean link", rtx));
  endtask

  // tshark: checksums and reassembled streams of both pcap files
  function void tshark_checks(int expect_bad_rx);
    bmj_pcap_close(pcap_rx);
    bmj_pcap_close(pcap_tx);
    pcap_rx = -1;
    pcap_tx = -1;
    tshark_csum(pcap_tx_name, 0);
    tshark_csum(pcap_rx_name, expect_bad_rx);
    tshark_streams(pcap_tx_name, 1);
    tshark_streams(pcap_rx_name, 0);
  endfunction

  function string tab_field(string line, int n);
    int k = 0, from = 0;
    for (int i = 0; i <= line.len(); i++)
      if (i == line.len() || line[i] == "\t" || line[i] == "\n") begin
        if (k == n) return line.substr(from, i - 1);
        k++;
        from = i + 1;
      end
    return "";
  endfunction

  function void tshark_csum(string file, int expect_bad);
    string out = {file, ".csum.txt"};
    string cmd;
    int fd, bad = 0, lines = 0, rc;
    string line;
    cmd = $sformatf({"tshark -n -r %s -o tcp.check_checksum:TRUE -o ip.check_checksum:TRUE ",
                     "-T fields -e frame.number -e tcp.checksum.status -e ip.checksum.status -e _ws.expert.message ",
                     "> %s 2> %s.err"}, file, out, out);
    rc = $system(cmd);
    if (rc != 0) tb_fail($sformatf("tshark failed (%0d) on %s", rc, file));
    fd = $fopen(out, "r");
    if (fd == 0) tb_fail($sformatf("cannot read %s", out));
    while ($fgets(line, fd)) begin
      string msg = tab_field(line, 3);
      bit is_bad = tab_field(line, 1) == "0" || tab_field(line, 2) == "0";
      lines++;
      if (tab_field(line, 0).atoi() != lines) tb_fail($sformatf("tshark on %s: unparsed line %s", file, line));
      for (int i = 0; i + 11 < msg.len(); i++) if (msg.substr(i, i + 11) == "Bad checksum") is_bad = 1;
      if (is_bad) bad++;
    end
    $fclose(fd);
    if (lines == 0) tb_fail($sformatf("tshark reads no frames from %s", file));
    if (bad != expect_bad) tb_fail($sformatf("tshark finds %0d frames with bad checksums in %s, expected %0d", bad, file, expect_bad));
    tb_note($sformatf("tshark: %0d frames in %s, %0d with bad checksums", lines, file, bad));
  endfunction

  // Reassembled stream of every connection in one pass; from_block picks the direction
  function void tshark_streams(string file, bit from_block);
    string out = {file, ".follow.txt"};
    string cmd;
    int fd, rc, checked = 0, limit = 256, n = 0;
    string line;
    bmj_conn c;
    longint pos;
    bit node0_block;
    longint seen[int];
    bmj_conn found[int];
    bmj_conn present[int];
    bit skip = 0;
    int port0 = 0;
    if (from_block) present = pcap_conns_tx;
    else present = pcap_conns_rx;
    n = present.num();
    void'($value$plusargs("tshark_streams=%d", limit));
    if (n > limit) n = limit;
    // The block's pure ACKs may carry a SND.NXT ahead of its data on the wire, and tshark would anchor the stream
    // there, so only its segments with payload or FIN are followed. The peer's side keeps its first pure ACK, which
    // anchors a stream whose first data segment the link reordered.
    if (from_block)
      cmd = $sformatf({"tshark -n -r %s -q -o tcp.check_checksum:TRUE -2 ",
                       "-R \"!(tcp.checksum.status == 0) && (tcp.len > 0 || tcp.flags.fin == 1)\""}, file);
    else cmd = $sformatf("tshark -n -r %s -q -o tcp.check_checksum:TRUE -2 -R \"!(tcp.checksum.status == 0)\"", file);
    for (int i = 0; i < n; i++) cmd = {cmd, $sformatf(" -z follow,tcp,raw,%0d", i)};
    cmd = {cmd, " > ", out, " 2> ", out, ".err"};
    rc = $system(cmd);
    if (rc != 0) tb_fail($sformatf("tshark follow failed (%0d) on %s", rc, file));
    fd = $fopen(out, "r");
    if (fd == 0) tb_fail($sformatf("cannot read %s", out));
    c = null;
    while ($fgets(line, fd)) begin
      int k = line.len() - 1;
      while (k >= 0 && (line[k] == "\n" || line[k] == " " || line[k] == "\r")) k--;
      if (k < 0) continue;
      line = line.substr(0, k);
      if (line.len() >= 7 && line.substr(0, 6) == "Node 0:") begin
        int m = line.len() - 1;
        int port;
        while (m > 0 && line[m] != ":") m--;
        port = line.substr(m + 1, line.len() - 1).atoi();
        c = null;
        // A stream whose frames were all filtered out carries no bytes to compare
        if (port == 0) begin
          checked++;
          skip = 1;
          continue;
        end
        port0 = port;
        skip = 0;
      end else if (line.len() >= 7 && line.substr(0, 6) == "Node 1:" && !skip) begin
        // Passive connections share their listener's port, so both ends name the connection
        int m = line.len() - 1;
        int port;
        while (m > 0 && line[m] != ":") m--;
        port = line.substr(m + 1, line.len() - 1).atoi();
        foreach (present[i])
          if (present[i].local_port == port0 && present[i].peer_port == port ||
              present[i].local_port == port && present[i].peer_port == port0)
            c = present[i];
        if (c == null) tb_fail($sformatf("tshark stream with ports %0d and %0d in %s matches no connection", port0, port,
                                         file));
        if (found.exists(c.index)) tb_fail($sformatf("tshark shows %s twice in %s", c.name, file));
        found[c.index] = c;
        node0_block = (c.local_port == port0);
        pos = 0;
        seen[c.index] = 0;
        checked++;
        // A stream that began in an earlier capture starts mid-stream here; the scoreboard has checked it
        skip = c.pcap_phase != pcap_phase;
        if (skip) begin
          found.delete(c.index);
          c = null;
        end
      end else if (line[0] == "=" || (line.len() >= 5 && (line.substr(0, 4) == "Node " || line.substr(0, 4) == "Follo" ||
                   line.substr(0, 4) == "Filte"))) begin
        if (line[0] == "=") begin
          c = null;
          skip = 0;
        end
      end else if (skip) begin
        continue;
      end else if (c != null) begin
        bit tab = line[0] == "\t";
        bit is_block = (!tab) == node0_block;
        if (is_block == from_block) begin
          for (int j = tab ? 1 : 0; j + 1 < line.len(); j += 2) begin
            byte unsigned b = byte'(line.substr(j, j + 1).atohex());
            byte unsigned expected = from_block ? stream_byte(c.tx_salt, pos) : stream_byte(c.rx_salt, pos);
            if (b != expected) tb_fail($sformatf("tshark stream of %s in %s differs at offset %0d", c.name, file, pos));
            pos++;
          end
          seen[c.index] = pos;
        end
      end else begin
        tb_fail($sformatf("tshark follow output of %s: unparsed line %s", file, line));
      end
    end
    $fclose(fd);
    if (checked != n) tb_fail($sformatf("tshark followed %0d streams in %s, expected %0d", checked, file, n));
    if (n == present.num())
      foreach (present[i])
        if (!found.exists(i) && present[i].pcap_phase == pcap_phase &&
            (from_block ? present[i].p_rcv.front : present[i].d_data.front) > 0)
          tb_fail($sformatf("tshark shows no payload of %s in %s", present[i].name, file));
    foreach (found[i]) begin
      longint expected = from_block ? found[i].p_rcv.front : found[i].d_data.front;
      // After an abort the peer stops taking data that the block may still have sent, and tshark has checked
      // every byte it reassembles against the stream
      if (seen[i] != expected && !(from_block && found[i].aborting && seen[i] > expected))
        tb_fail($sformatf("tshark reassembles %0d bytes of %s in %s, expected %0d", seen[i], found[i].name, file, expected));
    end
    tb_note($sformatf("tshark: %0d streams in %s, %0d of them compared with the host's bytes and equal", checked, file, found.num()));
  endfunction

  // Why the status registers cannot be checked now, or "" when every connection and listener is gone
  function string held_state();
    int open_conns = 0;
    string first;
    if (!rst_n || !init_done) return "the block is in reset or before INIT_DONE";
    foreach (conns[i]) begin
      bmj_conn c = conns[i];
      if (c.have_handle || c.live || ((c.closing || c.aborting) && !c.closed)) begin
        if (open_conns == 0) first = c.name;
        open_conns++;
      end
    end
    if (open_conns > 0) return $sformatf("%0d connections are not closed (first %s)", open_conns, first);
    foreach (host.cmds[k])
      if (host.cmds[k].opcode inside {OP_OFFLOAD, OP_CONNECT})
        return "an OFFLOAD or CONNECT has not completed";
    if (host.listeners > 0) return $sformatf("%0d listeners remain", host.listeners);
    return "";
  endfunction

  // Free contexts, lookup, timer and scheduler occupancy once the block is quiet and holds no connection
  task check_status_regs();
    int unsigned v;
    string held = held_state();
    string errors[$];
    if (held != "") begin
      tb_note({"status registers not checked: ", held});
      return;
    end
    wait_quiet(QUIESCE_CYCLES + 200);
    lite.read(REG_FREE_CONN, v);
    tb_note($sformatf("FREE_CONN %0d of %0d", v[15:0], n_conn));
    if (v[15:0] != n_conn) errors.push_back($sformatf("FREE_CONN reads %0d, the build has %0d connections", v[15:0], n_conn));
    lite.read(REG_LOOKUP_USED, v);
    if (v != 0) errors.push_back($sformatf("LOOKUP_USED reads 0x%08x", v));
    lite.read(REG_TIMER_USED, v);
    if (v != 0) errors.push_back($sformatf("TIMER_USED reads 0x%08x", v));
    lite.read(REG_SCHED_USED, v);
    if (v != 0) errors.push_back($sformatf("SCHED_USED reads 0x%08x", v));
    lite.read(REG_BUSY, v);
    if (v != 0) errors.push_back($sformatf("BUSY reads 0x%08x", v));
    foreach (errors[i]) tb_note(errors[i]);
    if (errors.size() > 0)
      tb_fail($sformatf("quiesced block with every connection closed still holds state: %s", errors[0]));
  endtask

  // Every test ends here: timer records, then the status registers
  task end_checks();
    if (timer_watch != null) timer_watch.final_check();
    else tb_note("timer records not checked: no bmj_timer in this build");
    check_status_regs();
  endtask

  function void pass();
    bmj_pcap_close_all();
    $display("TEST PASSED: %s at cycle %0d", test_name, cycle);
    $finish;
  endfunction
endclass

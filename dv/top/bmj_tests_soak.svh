// Constrained-random soak: hundreds of connections opened, used and closed over an impaired link

// One connection of the soak and where it stands
class bmj_soak_conn;
  bmj_conn conn;
  bmj_rand_conn setup;
  bmj_open open;
  longint started;
  longint rst_sent = -1;
  longint syn_sent = -1;
  bit closing_started;
  bit bulk;
endclass

class test_soak extends bmj_conn_test;
  localparam int PASSIVE_PORT4 = 7200;
  localparam int PASSIVE_PORT6 = 7201;
  localparam int PASSIVE_BACKLOG = 16;
  localparam int SYN_RTO_US = 50;
  localparam int RST_REPEAT_CYCLES = 6000;
  localparam int SYN_REPEAT_CYCLES = 24000;

  int n_conns = 240;
  int n_bulk = 0;
  int bulk_bytes = 1048576;
  int width = 64;
  longint open_cycles = 250000;
  longint stall_cycles = 120000;
  bit passive;
  bmj_soak_conn active[$];
  int started;
  int finished;
  int opened_by[3];
  int ended_by[4];
  int aborted_mid;
  int stats_read;
  longint small_bytes;
  string bulk_lines[$];

  function new(bmj_env env, string name);
    super.new(env, name);
  endfunction

  // Offload, CONNECT or a SYN on a listener, with the drawn options and stream sizes
  function void open_one(bit bulk = 0);
    bmj_soak_conn s = new();
    bmj_rand_xfer x = new();
    bmj_conn c;
    s.setup = new();
    s.setup.passive_allowed = passive;
    s.bulk = bulk;
    if (!s.setup.randomize()) tb_fail("connection draw failed");
    // A bulk stream takes sends, buffers and peer segments of useful size, so that its megabytes take
    // hundreds of commands and not hundreds of thousands
    if (bulk) begin
      x.min_bytes = bulk_bytes;
      x.max_bytes = bulk_bytes + bulk_bytes / 8;
      x.min_send = 4096;
      x.min_post = 1024;
      x.min_seg = 536;
    end
    if (!x.randomize()) tb_fail("transfer draw failed");
    c = env.new_conn(s.setup.passive ? 0 : s.setup.qp, s.setup.ipv6, s.setup.ts, s.setup.sack);
    s.conn = c;
    s.started = cycle;
    x.apply(c);
    c.delack = s.setup.delack;
    c.expect_close_status = s.setup.close_kind == RESET_PEER ? ST_RESET : ST_OK;
    opened_by[s.setup.open_kind()]++;
    case (s.setup.open_kind())
      OPEN_OFFLOAD: begin
        c.cc_algo = s.setup.cc_algo;
        c.ecn = s.setup.ecn;
        env.host.offload(c);
      end
      OPEN_CONNECT: begin
        c.cc_algo = s.setup.cc_algo;
        s.open = op.track(c, 0);
        void'(op.connect(c, s.setup.ecn));
      end
      default: begin
        c.cc_algo = CC_NEWRENO;
        set_local_port(c, c.ipv6 ? PASSIVE_PORT6 : PASSIVE_PORT4);
        s.open = op.expect_passive(c, 0, 1, 1, 0, 4, 1460);
        op.send_syn(s.open);
        s.syn_sent = cycle;
      end
    endcase
    active.push_back(s);
    started++;
    if (bulk) begin
      string how = "a SYN on a listener";
      if (s.setup.open_kind() == OPEN_OFFLOAD) how = "OFFLOAD";
      if (s.setup.open_kind() == OPEN_CONNECT) how = "CONNECT";
      bulk_lines.push_back($sformatf("%s: %0d bytes to the peer, %0d from it, opened by %s", c.name, x.tx_bytes, x.rx_bytes,
                                     how));
    end else begin
      small_bytes += x.tx_bytes + x.rx_bytes;
    end
  endfunction

  // Bulk connections are never aborted in mid-stream, so that they carry their whole streams
  function bmj_soak_conn pick_live(int pick, bit small_only = 0);
    bmj_soak_conn live[$];
    foreach (active[i])
      if (active[i].conn.live && !active[i].closing_started && !active[i].conn.aborting && !(small_only && active[i].bulk))
        live.push_back(active[i]);
    if (live.size() == 0) return null;
    return live[pick % live.size()];
  endfunction

  // The peer's RST goes out at its RCV.NXT once the block has acknowledged every byte the peer sent
  function void send_reset(bmj_soak_conn s);
    bmj_conn c = s.conn;
    env.peer.send_seg(c, peer_segment(c, c.p_nxt, 0, TCP_RST));
    s.rst_sent = cycle;
  endfunction

  function void begin_close(bmj_soak_conn s);
    bmj_conn c = s.conn;
    s.closing_started = 1;
    case (s.setup.close_kind)
      CLOSE_HOST: env.host.simple(c, OP_CLOSE);
      CLOSE_PEER: c.p_want_fin = 1;
      ABORT_HOST: begin
        c.exempt = 1;
        env.host.simple(c, OP_ABORT);
      end
      default: begin
        c.exempt = 1;
        c.aborting = 1;
        c.auto_run = 0;
        c.p_hold = 1;
      end
    endcase
  endfunction

  // Moves every connection on by one step of its life; returns the number that closed
  function int advance();
    int closed = 0;
    for (int i = 0; i < active.size(); i++) begin
      bmj_soak_conn s = active[i];
      bmj_conn c = s.conn;
      if (c.closed) begin
        active.delete(i);
        i--;
        finished++;
        closed++;
        continue;
      end
      if (s.syn_sent >= 0 && !c.have_handle && cycle - s.syn_sent > SYN_REPEAT_CYCLES) begin
        op.send_syn(s.open);
        s.syn_sent = cycle;
      end
      if (!s.closing_started) begin
        if (c.live && !c.aborting && env.conn_done(c)) begin
          begin_close(s);
          ended_by[s.setup.close_kind]++;
        end
        continue;
      end
      if (s.setup.close_kind == CLOSE_PEER && c.fin_reported && !c.closing) env.host.simple(c, OP_CLOSE);
      if (s.setup.close_kind == RESET_PEER && c.p_una >= c.p_nxt && (s.rst_sent < 0 || cycle - s.rst_sent > RST_REPEAT_CYCLES))
        send_reset(s);
    end
    return closed;
  endfunction

  // Stream bytes delivered so far on the open bulk connections
  function longint bulk_moved();
    longint sum = 0;
    foreach (active[i]) if (active[i].bulk) sum += active[i].conn.p_rcv.front + active[i].conn.rx_edge;
    return sum;
  endfunction

  task step(bmj_rand_step st);
    case (st.kind)
      STEP_OPEN:
      for (int i = 0; i < st.count; i++) if (started < n_conns && active.size() < width && cycle < open_cycles) open_one();
      STEP_STATS: begin
        bmj_soak_conn s = pick_live(st.pick);
        // A peer RST could release the context under the command, so only host-closed connections are read
        if (s != null && s.setup.close_kind != RESET_PEER) begin
          void'(env.host.conn_stats(s.conn, 1));
          stats_read++;
        end
      end
      STEP_ABORT: begin
        bmj_soak_conn s = pick_live(st.pick, 1);
        if (s != null) begin
          s.closing_started = 1;
          s.setup.close_kind = ABORT_HOST;
          s.conn.expect_close_status = ST_OK;
          s.conn.exempt = 1;
          env.host.simple(s.conn, OP_ABORT);
          aborted_mid++;
        end
      end
      default: ;
    endcase
  endtask

  virtual task body();
    bmj_rand_link link_draw = new();
    bmj_rand_host host_draw = new();
    bmj_rand_step st = new();
    longint last_close, last_moved, moved = -1;
    int p = 0;
    void'($value$plusargs("soak_conns=%d", n_conns));
    void'($value$plusargs("soak_bulk=%d", n_bulk));
    void'($value$plusargs("soak_bulk_bytes=%d", bulk_bytes));
    void'($value$plusargs("soak_width=%d", width));
    void'($value$plusargs("soak_cycles=%d", open_cycles));
    if ($value$plusargs("soak_passive=%d", p)) passive = p != 0;
    env.host.n_qp_used = 4;
    env.max_cycles = open_cycles + 1000000;
    tw_us = 2;
    env.time_wait_us = tw_us;
    env.rto_min_us = 20;
    env.rto_max_us = 200;

    // link and host profile
    if (!link_draw.randomize()) tb_fail("link draw failed");
    link_draw.apply(env.link_in, 1);
    tb_note({"link to the block: ", link_draw.describe()});
    if (!link_draw.randomize()) tb_fail("link draw failed");
    link_draw.apply(env.link_out, 0);
    tb_note({"link from the block: ", link_draw.describe()});
    if (!host_draw.randomize()) tb_fail("host draw failed");
    host_draw.apply(env);
    tb_note(host_draw.describe());

    env.bring_up();
    env.lite.write(REG_SYN_RTO, SYN_RTO_US);
    if (passive) begin
      listen_ok(0, 0, PASSIVE_PORT4, PASSIVE_BACKLOG, 1, 1, 0, 4, 1460, 1);
      listen_ok(0, 1, PASSIVE_PORT6, PASSIVE_BACKLOG, 1, 1, 0, 4, 1460, 1);
    end

    for (int i = 0; i < n_bulk; i++) open_one(1);
    last_close = cycle;
    last_moved = cycle;
    while (finished < started || (started < n_conns && cycle < open_cycles)) begin
      if (!st.randomize()) tb_fail("step draw failed");
      step(st);
      env.wait_cycles(st.wait_cycles);
      if (advance() > 0 || active.size() == 0) last_close = cycle;
      // The bulk streams can outlast every other connection, so their progress also counts
      if (bulk_moved() != moved) begin
        moved = bulk_moved();
        last_moved = cycle;
      end
      if (cycle - last_close > stall_cycles && cycle - last_moved > stall_cycles) begin
        env.report_stall();
        foreach (active[k])
          if (k < 8)
            tb_note($sformatf("%s: %s, closing %0d, peer FIN sent %0d, reported %0d, block FIN sent %0d, RST sent at %0d",
                              active[k].conn.name, active[k].setup.describe(), active[k].closing_started,
                              active[k].conn.p_fin_sent, active[k].conn.fin_reported, active[k].conn.b_fin_sent,
                              active[k].rst_sent));
        tb_fail($sformatf("%0d of %0d connections closed, none in the last %0d cycles", finished, started, stall_cycles));
      end
    end
    tb_note($sformatf({"soak: %0d connections (%0d OFFLOAD, %0d CONNECT, %0d passive), ended by host CLOSE %0d, peer FIN %0d, ",
                       "host ABORT %0d, peer RST %0d, ABORT mid-stream %0d, %0d CONN_STATS"}, started,
                      opened_by[OPEN_OFFLOAD], opened_by[OPEN_CONNECT], opened_by[OPEN_PASSIVE], ended_by[CLOSE_HOST],
                      ended_by[CLOSE_PEER], ended_by[ABORT_HOST], ended_by[RESET_PEER], aborted_mid, stats_read));
    foreach (bulk_lines[i]) tb_note({"soak bulk ", bulk_lines[i]});
    tb_note($sformatf({"soak: %0d bytes in the other %0d connections, %0d data segments from the block, %0d frames to the ",
                       "block and %0d from it, last close at cycle %0d"}, small_bytes, started - n_bulk,
                      env.peer.total_data_segs, env.rx_frames, env.tx_frames, cycle));
    tb_note($sformatf("link in: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted, %0d MAC errors",
                      env.link_in.dropped, env.link_in.duplicated, env.link_in.reordered, env.link_in.corrupted,
                      env.link_in.mac_errors));
    tb_note($sformatf("link out: %0d dropped, %0d duplicated, %0d reordered, %0d corrupted", env.link_out.dropped,
                      env.link_out.duplicated, env.link_out.reordered, env.link_out.corrupted));
    if (passive) begin
      bmj_cmd k = env.host.new_cmd(null, OP_UNLISTEN, 0);
      bytes_t e;
      for (int v6 = 0; v6 < 2; v6++) begin
        if (v6 == 1) k = env.host.new_cmd(null, OP_UNLISTEN, 0);
        e = env.host.entry(OP_UNLISTEN, 0, k.cookie);
        e[16] = 8'(v6);
        env.host.put_le(e, 18, v6 ? PASSIVE_PORT6 : PASSIVE_PORT4, 2);
        env.host.submit(0, e);
        wait_cmd(k, "UNLISTEN", 20000);
      end
    end
    env.final_checks(0);
    env.tshark_checks(int'(env.rx_corrupt));
  endtask
endclass

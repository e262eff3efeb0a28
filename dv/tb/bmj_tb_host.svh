// Host driver: queue pairs in host memory, commands, completions and interrupts

// A raw frame to send, or a raw receive buffer
class bmj_raw_rec;
  longint unsigned addr;
  int len;
  bytes_t frame;
  bit left;
  longint left_cycle;
endclass

class bmj_cmd;
  int qp;
  int opcode;
  longint unsigned cookie;
  bmj_conn conn;
  int generation;
  int exp_status;
  bmj_send_rec send;
  bmj_post_rec post;
  bmj_raw_rec raw;
  longint unsigned rec_addr;
  longint issued;
  bit done;
  int status;
  longint done_cycle;
  int done_qp = -1;
  // With test_checks set, the completion is only kept here, whatever its kind, for the test to check
  bit test_checks;
  bytes_t done_entry;
endclass

class bmj_qp;
  int index;
  longint unsigned sq_base;
  longint unsigned cq_base;
  int sq_log = 10;
  int cq_log = 12;
  int sq_tail;
  int sq_head;
  bit sq_db_pending;
  bit sq_db_busy;
  bit sq_head_busy;
  longint sq_entries;
  int cq_head;
  bit phase = 1;
  bit cq_db_pending;
  bit cq_db_busy;
  bytes_t backlog[$];
  bit reap = 1;
  bit irq_on = 1;
  bit armed;
  bit arm_busy;
  bit arm_confirmed;
  longint arm_confirmed_at;
  int vector;
  int coal_count;
  longint cq_written;
  longint cq_reaped;
  longint since_irq;
  longint since_irq_at;
  longint irqs;
  bit error_seen;
  bit in_error;
  bit lenient;
  bmj_region cq_region;
  // every completion entry in ring order, kept while keep_entries is set
  bit keep_entries;
  bytes_t entries[$];

  function int sq_size();
    return 1 << sq_log;
  endfunction

  function int cq_size();
    return 1 << cq_log;
  endfunction
endclass

class bmj_host;
  bmj_env env;
  bmj_mem mem;
  bmj_lite lite;
  int n_qp_used = 4;
  bmj_qp qps[$];
  bmj_cmd cmds[longint unsigned];
  bmj_conn conns[$];
  longint unsigned next_cookie = 1;
  int n_ring = 8;
  int n_conn = 8192;
  int reap_per_tick = 8;
  int irq_deadline = 3000;
  bit split_offload;
  // An OFFLOAD that completes with another status than expected is left to the test, which reads it from the command
  bit offload_status_free;
  longint completions;
  longint delayed_due[$];
  int delayed_qp[$];
  bytes_t delayed_entry[$];
  bmj_conn work[$];

  // raw path and connection counts
  int raw_qp;
  int raw_posted;
  bytes_t raw_rx_expect[$];
  int raw_rx_reason[$];
  bmj_cmd raw_tx_cmds[$];
  longint raw_rx_done;
  longint raw_tx_done;
  longint raw_tx_frames;
  longint raw_tx_on_raw_qp;
  bmj_cmd raw_tx_left[$];
  bmj_cmd raw_tx_completed[$];
  bmj_cmd raw_rx_completed[$];
  longint opened;
  longint closed_reports;
  int listeners;

  function void poke(bmj_conn c);
    if (c.queued) return;
    c.queued = 1;
    work.push_back(c);
  endfunction

  function void add_qp(bmj_qp q);
    bmj_region r;
    q.sq_base = mem.alloc(64 * q.sq_size(), 4096);
    q.cq_base = mem.alloc(32 * q.cq_size(), 4096);
    r = new();
    r.lo = q.sq_base;
    r.hi = q.sq_base + 64 * q.sq_size();
    r.kind = REGION_SQ;
    r.qp = q.index;
    mem.add_region(r);
    r = new();
    r.lo = q.cq_base;
    r.hi = q.cq_base + 32 * q.cq_size();
    r.kind = REGION_CQ;
    r.qp = q.index;
    mem.add_region(r);
    q.cq_region = r;
    qps.push_back(q);
  endfunction

  // Ring state as after writing SQ_SIZE and CQ_SIZE, with the completion ring cleared
  function void clear_qp(bmj_qp q);
    for (longint unsigned a = q.cq_base; a < q.cq_base + 32 * q.cq_size(); a++) mem.write8(a, 0);
    q.sq_tail = 0;
    q.sq_head = 0;
    q.cq_head = 0;
    q.phase = 1;
    q.cq_written = 0;
    q.cq_reaped = 0;
    q.backlog.delete();
    q.sq_db_pending = 0;
    q.sq_db_busy = 0;
    q.sq_head_busy = 0;
    q.cq_db_pending = 0;
    q.cq_db_busy = 0;
    q.armed = 0;
    q.arm_busy = 0;
    q.arm_confirmed = 0;
    q.since_irq = 0;
    q.in_error = 0;
  endfunction

  task setup_qp(bmj_qp q);
    clear_qp(q);
    lite.write(qp_reg(q.index, QP_SQ_BASE_LO), q.sq_base[31:0]);
    lite.write(qp_reg(q.index, QP_SQ_BASE_HI), q.sq_base[63:32]);
    lite.write(qp_reg(q.index, QP_SQ_SIZE), q.sq_log);
    lite.write(qp_reg(q.index, QP_CQ_BASE_LO), q.cq_base[31:0]);
    lite.write(qp_reg(q.index, QP_CQ_BASE_HI), q.cq_base[63:32]);
    lite.write(qp_reg(q.index, QP_CQ_SIZE), q.cq_log);
    lite.write(qp_reg(q.index, QP_IRQ_VECTOR), q.vector);
    lite.write(qp_reg(q.index, QP_COAL_COUNT), q.coal_count);
    lite.write(qp_reg(q.index, QP_COAL_TIME), 0);
  endtask

  // Submission entries
  function bytes_t entry(int opcode, int unsigned handle, longint unsigned cookie);
    bytes_t e;
    for (int i = 0; i < 64; i++) e.push_back(0);
    e[0] = 8'(opcode);
    for (int i = 0; i < 4; i++) e[4+i] = handle[8*i+:8];
    for (int i = 0; i < 8; i++) e[8+i] = cookie[8*i+:8];
    return e;
  endfunction

  function void put_le(ref bytes_t e, input int at, input longint unsigned v, input int n);
    for (int i = 0; i < n; i++) e[at+i] = v[8*i+:8];
  endfunction

  function bmj_cmd new_cmd(bmj_conn c, int opcode, int qp = -1);
    bmj_cmd k = new();
    k.qp = c != null ? c.qp : qp;
    k.opcode = opcode;
    k.conn = c;
    k.generation = c != null ? c.generation : 0;
    k.cookie = {8'(k.qp), 8'hB0, 48'(next_cookie)};
    k.issued = cycle;
    next_cookie++;
    cmds[k.cookie] = k;
    return k;
  endfunction

  function void submit(int qp, bytes_t group);
    bmj_qp q = qps[qp];
    if (q.backlog.size() > 0 || !sq_write(q, group)) q.backlog.push_back(group);
  endfunction

  function bit sq_write(bmj_qp q, bytes_t group);
    int n = group.size() / 64;
    int used = (q.sq_tail - q.sq_head) & (q.sq_size() - 1);
    if (used + n > q.sq_size() - 1) return 0;
    for (int k = 0; k < n; k++) begin
      longint unsigned a = q.sq_base + 64 * q.sq_tail;
      mem.sq_slot_reused(a);
      for (int i = 0; i < 64; i++) mem.write8(a + i, group[64*k+i]);
      q.sq_tail = (q.sq_tail + 1) & (q.sq_size() - 1);
      q.sq_entries++;
    end
    q.sq_db_pending = 1;
    return 1;
  endfunction

  function void offload(bmj_conn c);
    bmj_cmd k = new_cmd(c, OP_OFFLOAD);
    bytes_t e1 = entry(OP_OFFLOAD, 0, k.cookie);
    bytes_t e2 = entry(OP_SECOND, 0, k.cookie);
    bytes_t both;
    e1[16] = {c.keepalive, c.pace_ps != 0, c.delack, c.ecn, c.sack, c.ts, 1'b0, c.ipv6};
    e1[17] = {4'(c.rcv_wscale), 4'(c.snd_wscale)};
    e1[18] = 8'(c.cc_algo);
    e1[19] = c.ttl;
    put_le(e1, 22, c.mss, 2);
    for (int i = 0; i < 6; i++) e1[24+i] = c.peer_mac[i];
    put_le(e1, 30, c.local_port, 2);
    put_le(e1, 32, c.peer_port, 2);
    e1[34] = c.tos;
    put_le(e1, 36, c.flow & 32'hFFFFF, 4);
    put_le(e1, 40, c.blk_isn, 4);
    put_le(e1, 44, c.peer_isn, 4);
    put_le(e1, 48, c.peer_wnd_init, 4);
    put_le(e1, 52, c.ts_recent_init, 4);
    put_le(e1, 56, c.pace_ps, 3);
    for (int i = 0; i < 16; i++) begin
      e2[16+i] = (c.ipv6 || i < 4) ? c.local_ip[i] : 8'h00;
      e2[32+i] = (c.ipv6 || i < 4) ? c.peer_ip[i] : 8'h00;
    end
    c.d_right_max = c.peer_wnd_init;
    if (split_offload) begin
      submit(c.qp, e1);
      delayed_due.push_back(cycle + 300);
      delayed_qp.push_back(c.qp);
      delayed_entry.push_back(e2);
    end else begin
      both = e1;
      foreach (e2[i]) both.push_back(e2[i]);
      submit(c.qp, both);
    end
  endfunction

  function bmj_cmd send(bmj_conn c, int len, int align);
    bmj_cmd k = new_cmd(c, OP_SEND);
    bmj_send_rec s = new();
    bmj_region r = new();
    bytes_t e;
    s.addr = mem.alloc(len, 64, align);
    s.len = len;
    s.off_lo = c.tx_submitted;
    s.off_hi = c.tx_submitted + len;
    s.cookie = k.cookie;
    for (int i = 0; i < len; i++) mem.write8(s.addr + i, stream_byte(c.tx_salt, s.off_lo + i));
    r.lo = s.addr;
    r.hi = s.addr + len;
    r.kind = REGION_SEND;
    r.conn = c;
    mem.add_region(r);
    c.tx_submitted += len;
    c.sends.push_back(s);
    k.send = s;
    e = entry(OP_SEND, c.handle, k.cookie);
    put_le(e, 16, s.addr, 8);
    put_le(e, 24, len, 4);
    submit(c.qp, e);
    return k;
  endfunction

  // The block refuses a buffer while N_RING are outstanding, and then it takes no sequence space. The host
  // counts a buffer as outstanding until a RECV report covers it, which can lag the block, so a refusal is
  // only predicted when no data has reached the block since the oldest outstanding buffer was posted.
  function bmj_cmd post(bmj_conn c, int len, int align);
    bmj_cmd k = new_cmd(c, OP_POST_RECV);
    bmj_post_rec p = new();
    bmj_region r = new();
    bytes_t e;
    p.addr = mem.alloc(len, 64, align);
    p.len = len;
    p.cookie = k.cookie;
    p.issued = cycle;
    e = entry(OP_POST_RECV, c.handle, k.cookie);
    put_le(e, 16, p.addr, 8);
    put_le(e, 24, len, 4);
    if (c.posts.size() >= n_ring) begin
      if (!c.p_hold || env.link_in.pending() > 0 || env.mac_rx.busy() || c.d_last_data + 200 >= c.posts[0].issued)
        tb_fail($sformatf("%s: POST_RECV beyond N_RING while an outstanding buffer can still fill", c.name));
      k.exp_status = ST_RING_FULL;
      submit(c.qp, e);
      return k;
    end
    p.off_lo = c.posted_end;
    p.off_hi = c.posted_end + len;
    r.lo = p.addr;
    r.hi = p.addr + len;
    r.kind = REGION_RECV;
    r.conn = c;
    r.generation = c.generation;
    r.post = p;
    mem.add_region(r);
    c.posted_end += len;
    c.posts.push_back(p);
    c.posts_all.push_back(p);
    k.post = p;
    submit(c.qp, e);
    return k;
  endfunction

  // Raw receive buffer; its RAW_RECV completion goes to the RAW_QP ring. A post that the test expects to be
  // refused (RING_FULL) owns no memory, so a write into it fails.
  function bmj_cmd raw_post(int qp, int len, int exp_status = ST_OK);
    bmj_cmd k = new_cmd(null, OP_RAW_POST_RECV, qp);
    bmj_region r = new();
    bytes_t e = entry(OP_RAW_POST_RECV, 0, k.cookie);
    k.raw = new();
    k.raw.len = len;
    k.raw.addr = mem.alloc(len, 64);
    k.exp_status = exp_status;
    if (exp_status == ST_OK) begin
      r.lo = k.raw.addr;
      r.hi = k.raw.addr + len;
      r.kind = REGION_RAW;
      r.qp = qp;
      mem.add_region(r);
      raw_posted++;
    end
    put_le(e, 16, k.raw.addr, 8);
    put_le(e, 24, len, 2);
    submit(qp, e);
    return k;
  endfunction

  function bmj_cmd raw_send(int qp, bytes_t frame, int exp_status = ST_OK);
    bmj_cmd k = new_cmd(null, OP_RAW_SEND, qp);
    bytes_t e = entry(OP_RAW_SEND, 0, k.cookie);
    k.raw = new();
    k.raw.frame = frame;
    k.raw.len = frame.size();
    k.raw.addr = mem.alloc(frame.size() > 0 ? frame.size() : 1, 64, rand_range(0, 63));
    foreach (frame[i]) mem.write8(k.raw.addr + i, frame[i]);
    k.exp_status = exp_status;
    put_le(e, 16, k.raw.addr, 8);
    put_le(e, 24, frame.size(), 2);
    if (exp_status == ST_OK) raw_tx_cmds.push_back(k);
    submit(qp, e);
    return k;
  endfunction

  // A frame the block sent that is the frame of an outstanding RAW_SEND, byte for byte
  function bit raw_tx_take(bmj_frame f);
    foreach (raw_tx_cmds[i]) begin
      bmj_cmd k = raw_tx_cmds[i];
      bit same = k.raw.frame.size() == f.data.size();
      for (int b = 0; same && b < f.data.size(); b++) if (k.raw.frame[b] != f.data[b]) same = 0;
      if (same) begin
        k.raw.left = 1;
        k.raw.left_cycle = f.last_cycle;
        raw_tx_cmds.delete(i);
        raw_tx_frames++;
        raw_tx_left.push_back(k);
        return 1;
      end
    end
    return 0;
  endfunction

  // An exception frame the block accepted, which may reach the raw receive queue
  function void raw_rx_expected(bytes_t frame, int reason);
    raw_rx_expect.push_back(frame);
    raw_rx_reason.push_back(reason);
  endfunction

  function bmj_cmd conn_stats(bmj_conn c, bit live_handle);
    bmj_cmd k = new_cmd(c, OP_CONN_STATS);
    bytes_t e = entry(OP_CONN_STATS, c.handle, k.cookie);
    k.rec_addr = mem.alloc(64, 64);
    // A dead handle writes nothing, so its record is left outside every region
    if (live_handle) begin
      bmj_region r = new();
      r.lo = k.rec_addr;
      r.hi = k.rec_addr + 64;
      r.kind = REGION_RECORD;
      r.conn = c;
      mem.add_region(r);
    end
    k.exp_status = live_handle ? ST_OK : ST_UNKNOWN_CONN;
    put_le(e, 16, k.rec_addr, 8);
    submit(c.qp, e);
    return k;
  endfunction

  function bmj_cmd listen(int qp, int port, int backlog, bit ipv6);
    bmj_cmd k = new_cmd(null, OP_LISTEN, qp);
    bytes_t e = entry(OP_LISTEN, 0, k.cookie);
    e[16] = {7'(0), ipv6};
    e[17] = 8'(backlog);
    put_le(e, 18, port, 2);
    put_le(e, 22, 1460, 2);
    submit(qp, e);
    return k;
  endfunction

  // Completions of commands that name no connection
  function void other_completion(bmj_qp q, bmj_cmd k, int kind, int status, int unsigned v0, int unsigned v1, bytes_t e);
    if (k.opcode == OP_RAW_POST_RECV) begin
      int n;
      bit found = 0;
      if (kind != CQ_RAW_RECV) tb_fail($sformatf("RAW_POST_RECV completed with kind %0d, entry %s", kind, entry_hex(e)));
      if (q.index != raw_qp) tb_fail($sformatf("RAW_RECV written to QP %0d, RAW_QP is %0d", q.index, raw_qp));
      if (status != k.exp_status)
        tb_fail($sformatf("RAW_RECV with status 0x%02x, expected 0x%02x, entry %s", status, k.exp_status, entry_hex(e)));
      if (status != ST_OK) begin
        if (v0 != 0 || v1 != 0) tb_fail($sformatf("refused RAW_POST_RECV completed with values %0d and %0d", v0, v1));
        k.done = 1;
        k.status = status;
        k.done_cycle = cycle;
        k.done_qp = q.index;
        cmds.delete(k.cookie);
        return;
      end
      raw_posted--;
      raw_rx_completed.push_back(k);
      raw_rx_done++;
      n = int'(v0) < k.raw.len ? int'(v0) : k.raw.len;
      foreach (raw_rx_expect[i]) begin
        bit same = raw_rx_expect[i].size() == int'(v0) && raw_rx_reason[i] == int'(v1);
        for (int b = 0; same && b < n; b++) if (mem.read8(k.raw.addr + b) != raw_rx_expect[i][b]) same = 0;
        if (same) begin
          raw_rx_expect.delete(i);
          raw_rx_reason.delete(i);
          found = 1;
          break;
        end
      end
      if (!found)
        tb_fail($sformatf("RAW_RECV of %0d bytes with reason %0d matches no exception frame the block received", v0, v1));
    end else if (k.opcode == OP_RAW_SEND) begin
      if (kind != CQ_RAW_SEND) tb_fail($sformatf("RAW_SEND completed with kind %0d, entry %s", kind, entry_hex(e)));
      // The specification names no ring for RAW_SEND completions beyond writing them in turn with RAW_RECV ones, so
      // the submitting queue pair and RAW_QP are both taken, and the choice is logged
      if (k.qp != q.index && q.index != raw_qp)
        tb_fail($sformatf("RAW_SEND of QP %0d completed on QP %0d, which is neither its own nor RAW_QP", k.qp, q.index));
      if (k.qp != q.index) raw_tx_on_raw_qp++;
      if (status != k.exp_status)
        tb_fail($sformatf("RAW_SEND of %0d bytes completed with status 0x%02x, expected 0x%02x", k.raw.len, status, k.exp_status));
      if (int'(v0) != k.raw.len) tb_fail($sformatf("RAW_SEND completion value %0d for a %0d-byte frame", v0, k.raw.len));
      if (status == ST_OK && !k.raw.left) tb_fail($sformatf("RAW_SEND of %0d bytes completed before its frame left", k.raw.len));
      raw_tx_done++;
      raw_tx_completed.push_back(k);
    end else begin
      if (kind != CQ_CMD) tb_fail($sformatf("command 0x%02x completed with kind %0d", k.opcode, kind));
      if (k.qp != q.index) tb_fail($sformatf("command 0x%02x of QP %0d completed on QP %0d", k.opcode, k.qp, q.index));
      if (e[2] != k.opcode) tb_fail($sformatf("CMD completion opcode 0x%02x for a 0x%02x command", e[2], k.opcode));
      if (status == ST_OK && k.opcode == OP_LISTEN) listeners++;
      if (status == ST_OK && k.opcode == OP_UNLISTEN) listeners--;
    end
    k.done = 1;
    k.status = status;
    k.done_cycle = cycle;
    k.done_qp = q.index;
    cmds.delete(k.cookie);
  endfunction

  function void simple(bmj_conn c, int opcode);
    bmj_cmd k = new_cmd(c, opcode);
    submit(c.qp, entry(opcode, c.handle, k.cookie));
    if (opcode == OP_ABORT) begin
      c.aborting = 1;
      c.live = 0;
    end
    if (opcode == OP_CLOSE) c.closing = 1;
  endfunction

  // Keeps sends and posted buffers outstanding until the connection's targets are met
  function void autopilot(bmj_conn c);
    if (!c.live || !c.auto_run || c.aborting) return;
    while (c.sends.size() < n_ring && c.send_len_list.size() > 0) begin
      void'(send(c, c.send_len_list.pop_front(), c.send_align_list.pop_front()));
    end
    while (c.sends.size() < n_ring && c.tx_submitted < c.tx_target && c.send_len_list.size() == 0) begin
      longint len = rand_range(c.send_min, c.send_max);
      if (len > c.tx_target - c.tx_submitted) len = c.tx_target - c.tx_submitted;
      void'(send(c, int'(len), c.send_align >= 0 ? c.send_align : rand_range(0, 63)));
    end
    while (c.posts.size() < (c.post_depth > 0 && c.post_depth < n_ring ? c.post_depth : n_ring) &&
           c.posted_end < c.rx_target && cycle >= c.post_hold) begin
      longint len = rand_range(c.post_min, c.post_max);
      if (len > c.rx_target - c.posted_end) len = c.rx_target - c.posted_end;
      void'(post(c, int'(len), c.post_align >= 0 ? c.post_align : rand_range(0, 63)));
    end
  endfunction

  // Completion ring writes, byte by byte as the memory model applies them
  function void cq_byte_written(int qp, longint unsigned offset, byte unsigned v);
    bmj_qp q = qps[qp];
    int slot;
    if (offset % 32 != 31 || q.lenient) return;
    slot = int'(offset / 32);
    if (slot != q.cq_written % q.cq_size())
      tb_fail($sformatf("QP %0d completion written to slot %0d, next slot is %0d", qp, slot, q.cq_written % q.cq_size()));
    if (q.cq_written - q.cq_reaped >= q.cq_size() - 1)
      tb_fail($sformatf("QP %0d completion written into a full ring", qp));
    if (v[7] != (((q.cq_written / q.cq_size()) % 2) == 0))
      tb_fail($sformatf("QP %0d completion slot %0d written with phase %0d", qp, slot, v[7]));
    q.cq_written++;
    if (q.since_irq == 0) q.since_irq_at = cycle;
    q.since_irq++;
    recv_landed(q, offset - 31, v);
  endfunction

  // A RECV entry decides delivery: when it lands, every byte below its edge must already be in the host's
  // buffers, written once, so the completion cannot overtake its data
  function void recv_landed(bmj_qp q, longint unsigned slot_off, byte unsigned last);
    bytes_t e;
    bmj_conn c;
    longint front, off;
    int unsigned v0;
    for (int i = 0; i < 31; i++) e.push_back(mem.read8(q.cq_base + slot_off + i));
    e.push_back(last);
    if (e[0] != CQ_RECV || e[1] != ST_OK) return;
    c = conn_of_handle(le32(e, 4));
    if (c == null) return;
    v0 = le32(e, 16);
    front = seq_to_off(c.rx_landed, c.peer_isn, v0);
    off = c.rx_landed;
    foreach (c.posts_all[i]) begin
      bmj_post_rec p = c.posts_all[i];
      if (off >= front) break;
      if (p.off_hi <= off) continue;
      if (p.off_lo > off) break;
      for (; off < front && off < p.off_hi; off++) begin
        longint unsigned a = p.addr + longint'(off - p.off_lo);
        if (mem.wcount[a-mem.base] != 1)
          tb_fail($sformatf("%s: RECV entry with edge %0d written while stream offset %0d is not in the host buffer",
                            c.name, front, off));
      end
    end
    if (off < front)
      tb_fail($sformatf("%s: RECV entry with edge %0d written, beyond the posted buffers at %0d", c.name, front, off));
    if (front > c.rx_landed) c.rx_landed = front;
  endfunction

  function void reap(bmj_qp q);
    for (int n = 0; n < reap_per_tick && q.cq_reaped < q.cq_written; n++) begin
      bytes_t e;
      longint unsigned a = q.cq_base + 32 * q.cq_head;
      for (int i = 0; i < 32; i++) e.push_back(mem.read8(a + i));
      if (e[31][7] != q.phase) tb_fail($sformatf("QP %0d slot %0d phase bit not flipped", q.index, q.cq_head));
      completion(q, e);
      q.cq_reaped++;
      q.cq_head = (q.cq_head + 1) & (q.cq_size() - 1);
      if (q.cq_head == 0) q.phase = !q.phase;
      q.cq_db_pending = 1;
    end
  endfunction

  function int unsigned le32(bytes_t e, int at);
    return {e[at+3], e[at+2], e[at+1], e[at]};
  endfunction

  function string entry_hex(bytes_t e);
    string s = "";
    foreach (e[i]) s = {s, $sformatf("%02x", e[i])};
    return s;
  endfunction

  function bmj_conn conn_of_handle(int unsigned handle);
    foreach (conns[i]) if (conns[i].have_handle && conns[i].handle == handle) return conns[i];
    return null;
  endfunction

  function void completion(bmj_qp q, bytes_t e);
    int kind = e[0];
    int status = e[1];
    int unsigned handle = le32(e, 4);
    longint unsigned cookie = {le32(e, 12), le32(e, 8)};
    int unsigned v0 = le32(e, 16);
    int unsigned v1 = le32(e, 20);
    bmj_cmd k;
    bmj_conn c;
    completions++;
    if (q.keep_entries) q.entries.push_back(e);
    if (kind == CQ_RECV || kind == CQ_STATE) begin
      if (cookie != 0) tb_fail($sformatf("QP %0d %s completion with cookie 0x%0h", q.index, kind == CQ_RECV ? "RECV" : "STATE", cookie));
      c = conn_of_handle(handle);
      if (c == null && kind == CQ_STATE && v0 == STATE_ESTABLISHED && env.peer.opener != null)
        c = env.peer.opener.accepted(q.index, handle, v1);
      if (c == null) tb_fail($sformatf("QP %0d completion kind %0d for handle 0x%0h, which no connection holds", q.index, kind, handle));
      if (kind == CQ_STATE && env.peer.opener != null) env.peer.opener.state_seen(c, status, v0, v1);
      if (kind == CQ_RECV) recv_report(c, status, v0, v1);
      else state_report(c, status, v0);
      return;
    end
    if (!cmds.exists(cookie))
      tb_fail($sformatf("QP %0d completion kind %0d status %0d with unknown cookie 0x%0h", q.index, kind, status, cookie));
    k = cmds[cookie];
    if (k.test_checks) begin
      k.done = 1;
      k.status = status;
      k.done_cycle = cycle;
      k.done_qp = q.index;
      k.done_entry = e;
      cmds.delete(cookie);
      return;
    end
    c = k.conn;
    if (c == null) begin
      other_completion(q, k, kind, status, v0, v1, e);
      return;
    end
    if (k.qp != q.index) tb_fail($sformatf("completion for a QP %0d command arrived on QP %0d", k.qp, q.index));
    if (kind == CQ_CMD) begin
      if (e[2] != k.opcode)
        tb_fail($sformatf("CMD completion opcode 0x%02x for a 0x%02x command, entry %s", e[2], k.opcode, entry_hex(e)));
      if (v0 != 0 || v1 != 0) tb_fail("CMD completion with non-zero values");
      if (status != k.exp_status && !(k.opcode == OP_OFFLOAD && offload_status_free))
        tb_fail($sformatf("%s: command 0x%02x completed with status 0x%02x, expected 0x%02x, entry %s", c.name, k.opcode,
                          status, k.exp_status, entry_hex(e)));
      if (k.opcode == OP_CONNECT && env.peer.opener != null) begin
        env.peer.opener.connect_done(c, handle, status);
      end else if (k.opcode == OP_OFFLOAD) begin
        if (handle & ~32'h00FF1FFF) tb_fail($sformatf("handle 0x%0h has reserved bits set", handle));
        if ((handle & 32'h1FFF) >= n_conn) tb_fail($sformatf("handle 0x%0h names context %0d of %0d", handle, handle & 32'h1FFF, n_conn));
        if (status == ST_OK && conn_of_handle(handle) != null)
          tb_fail($sformatf("handle 0x%0h given out while another connection holds it", handle));
        c.handle = handle;
        if (status == ST_OK) opened++;
        c.have_handle = (status == ST_OK);
        c.live = (status == ST_OK);
        c.p_probe_at = cycle + 4000;
        if (c.live) env.peer.hello(c);
        poke(c);
      end else if (handle != c.handle) begin
        tb_fail($sformatf("%s: CMD completion handle 0x%0h, expected 0x%0h", c.name, handle, c.handle));
      end
      if (k.opcode == OP_POST_RECV && k.post != null) begin
        k.post.confirmed = 1;
        k.post.confirm_cycle = cycle;
        if (k.post.off_hi > c.posted_confirmed_end) c.posted_confirmed_end = k.post.off_hi;
        c.confirm_off.push_back(k.post.off_hi);
        c.confirm_at.push_back(cycle);
      end
      k.done = 1;
      k.status = status;
      k.done_cycle = cycle;
      if (k.opcode != OP_SEND) cmds.delete(cookie);
      return;
    end
    if (kind == CQ_SEND) begin
      bmj_send_rec s = k.send;
      if (k.opcode != OP_SEND) tb_fail("SEND completion for a command that is not a SEND");
      if (handle != c.handle) tb_fail($sformatf("%s: SEND completion handle 0x%0h, expected 0x%0h", c.name, handle, c.handle));
      if (v0 != s.len) tb_fail($sformatf("%s: SEND completion value %0d for a send of %0d bytes", c.name, v0, s.len));
      if (c.sends.size() == 0 || c.sends[0] != s) tb_fail($sformatf("%s: sends completed out of submission order", c.name));
      if (k.exp_status != ST_OK || status != ST_OK) begin
        if (!(status == k.exp_status || (c.aborting && status == ST_ABORTED)))
          tb_fail($sformatf("%s: SEND completed with status 0x%02x, expected 0x%02x", c.name, status, k.exp_status));
      end else if (c.d_ack_max < s.off_hi) begin
        tb_fail($sformatf("%s: SEND ending at offset %0d completed, the peer has acknowledged only %0d", c.name, s.off_hi, c.d_ack_max));
      end
      void'(c.sends.pop_front());
      if (status == ST_OK) c.tx_completed = s.off_hi;
      poke(c);
      cmds.delete(cookie);
      return;
    end
    tb_fail($sformatf("QP %0d unexpected completion kind %0d", q.index, kind));
  endfunction

  function void recv_report(bmj_conn c, int status, int unsigned v0, int unsigned v1);
    longint front = seq_to_off(c.rx_edge, c.peer_isn, v0);
    int done_expect = 0;
    if (status != ST_OK && !((c.aborting || c.closing) && status == ST_ABORTED))
      tb_fail($sformatf("%s: RECV with status 0x%02x", c.name, status));
    if (front < c.rx_edge) tb_fail($sformatf("%s: RECV edge went back from %0d to %0d", c.name, c.rx_edge, front));
    if (front > c.d_data.front) tb_fail($sformatf("%s: RECV edge %0d beyond the bytes delivered in order (%0d)", c.name, front, c.d_data.front));
    if (front > c.posted_end) tb_fail($sformatf("%s: RECV edge %0d beyond the posted space %0d", c.name, front, c.posted_end));
    foreach (c.posts_all[i]) if (c.posts_all[i].off_hi <= front) done_expect++;
    if (status == ST_OK && int'(v1) != done_expect)
      tb_fail($sformatf("%s: RECV reports %0d buffers done, %0d lie below the edge %0d", c.name, v1, done_expect, front));
    if (int'(v1) < c.bufs_done || int'(v1) > c.posts_all.size())
      tb_fail($sformatf("%s: RECV buffer count %0d (was %0d, %0d posted)", c.name, v1, c.bufs_done, c.posts_all.size()));
    for (longint off = c.rx_edge; off < front; off++) begin
      longint unsigned a = 0;
      bit found = 0;
      foreach (c.posts_all[i])
        if (off >= c.posts_all[i].off_lo && off < c.posts_all[i].off_hi) begin
          a = c.posts_all[i].addr + longint'(off - c.posts_all[i].off_lo);
          found = 1;
          break;
        end
      if (!found || mem.wcount[a-mem.base] == 0)
        tb_fail($sformatf("%s: RECV edge %0d covers offset %0d, which was never written", c.name, front, off));
      if (mem.read8(a) != stream_byte(c.rx_salt, off))
        tb_fail($sformatf("%s: host buffer byte at offset %0d differs from the peer's stream", c.name, off));
    end
    c.rx_edge = front;
    while (c.bufs_done < int'(v1)) begin
      c.bufs_done++;
      if (c.posts.size() > 0) void'(c.posts.pop_front());
    end
    poke(c);
  endfunction

  function void state_report(bmj_conn c, int status, int unsigned v0);
    if (v0 == STATE_PEER_CLOSED) begin
      if (!c.p_fin_sent) tb_fail($sformatf("%s: peer-closed reported before the peer sent FIN", c.name));
      c.fin_reported = 1;
    end else if (v0 == STATE_CLOSED) begin
      if (!(c.aborting || c.closing)) tb_fail($sformatf("%s: closed reported without CLOSE or ABORT", c.name));
      if (c.sends.size() != 0) tb_fail($sformatf("%s: closed reported with %0d sends outstanding", c.name, c.sends.size()));
      if (c.expect_close_status >= 0 && status != c.expect_close_status)
        tb_fail($sformatf("%s: closing STATE completion with status 0x%02x, expected 0x%02x", c.name, status,
                          c.expect_close_status));
      closed_reports++;
      if (c.bufs_done != c.posts_all.size())
        tb_fail($sformatf("%s: closed reported with %0d of %0d buffers completed", c.name, c.bufs_done, c.posts_all.size()));
      c.closed = 1;
      c.live = 0;
      c.have_handle = 0;
    end else if (v0 != STATE_ESTABLISHED || env.peer.opener == null) begin
      tb_fail($sformatf("%s: STATE completion value %0d", c.name, v0));
    end
  endfunction

  function void irq(int vector);
    bit found = 0;
    foreach (qps[i])
      if (qps[i].vector == vector && i < n_qp_used) begin
        found = 1;
        if (!qps[i].armed) tb_fail($sformatf("interrupt for QP %0d, which is not armed", i));
        qps[i].armed = 0;
        qps[i].arm_confirmed = 0;
        qps[i].since_irq = 0;
        qps[i].irqs++;
      end
    if (!found) tb_fail($sformatf("interrupt with vector %0d, which no queue pair uses", vector));
  endfunction

  function void lite_done(bmj_lite_req r);
    bmj_qp q;
    if (r.qp < 0) return;
    q = qps[r.qp];
    case (r.purpose)
      LITE_SQ_TAIL: q.sq_db_busy = 0;
      LITE_CQ_HEAD: q.cq_db_busy = 0;
      LITE_IRQ_ARM: begin
        q.arm_busy = 0;
        q.arm_confirmed = 1;
        q.arm_confirmed_at = cycle;
      end
      LITE_SQ_HEAD: begin
        int used_before = (q.sq_tail - q.sq_head) & (q.sq_size() - 1);
        int moved = (int'(r.rdata) - q.sq_head) & (q.sq_size() - 1);
        if (r.rdata >= q.sq_size() || moved > used_before)
          tb_fail($sformatf("QP %0d SQ_HEAD reads %0d, head was %0d and tail %0d", q.index, r.rdata, q.sq_head, q.sq_tail));
        q.sq_head = r.rdata;
        q.sq_head_busy = 0;
      end
      default: ;
    endcase
  endfunction

  function void tick();
    for (int i = 0; i < delayed_due.size(); i++)
      if (delayed_due[i] <= cycle) begin
        submit(delayed_qp[i], delayed_entry[i]);
        delayed_due.delete(i);
        delayed_qp.delete(i);
        delayed_entry.delete(i);
        i--;
      end
    for (int n = 0; n < 16 && work.size() > 0; n++) begin
      bmj_conn c = work.pop_front();
      c.queued = 0;
      autopilot(c);
    end
    if (cycle % 256 == 0)
      foreach (conns[i]) poke(conns[i]);
    for (int i = 0; i < n_qp_used; i++) begin
      bmj_qp q = qps[i];
      while (q.backlog.size() > 0 && sq_write(q, q.backlog[0])) void'(q.backlog.pop_front());
      if (q.backlog.size() > 0 && !q.sq_head_busy) begin
        q.sq_head_busy = 1;
        void'(lite.push(0, qp_reg(i, QP_SQ_HEAD), 0, i, LITE_SQ_HEAD));
      end
      if (q.reap) reap(q);
      if (q.sq_db_pending && !q.sq_db_busy) begin
        q.sq_db_pending = 0;
        q.sq_db_busy = 1;
        void'(lite.push(1, qp_reg(i, QP_SQ_TAIL), q.sq_tail, i, LITE_SQ_TAIL));
      end
      if (q.cq_db_pending && !q.cq_db_busy) begin
        q.cq_db_pending = 0;
        q.cq_db_busy = 1;
        void'(lite.push(1, qp_reg(i, QP_CQ_HEAD), q.cq_head, i, LITE_CQ_HEAD));
      end
      if (q.irq_on && !q.armed && !q.arm_busy && q.reap) begin
        q.armed = 1;
        q.arm_busy = 1;
        void'(lite.push(1, qp_reg(i, QP_IRQ_ARM), 1, i, LITE_IRQ_ARM));
      end
      if (q.irq_on && q.arm_confirmed && q.since_irq >= (q.coal_count > 1 ? q.coal_count : 1) &&
          cycle - (q.since_irq_at > q.arm_confirmed_at ? q.since_irq_at : q.arm_confirmed_at) > irq_deadline)
        tb_fail($sformatf("QP %0d is armed with %0d completions counted and sent no interrupt in %0d cycles", i,
                          q.since_irq, irq_deadline));
    end
  endfunction
endclass

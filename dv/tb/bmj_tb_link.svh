// Link between the peer and the MAC model, with its own rate for every impairment

class bmj_link;
  localparam longint HELD = longint'(1) << 62;
  string name;
  int drop_ppm;
  int dup_ppm;
  int reorder_ppm;
  int corrupt_ppm;
  int mac_error_ppm;
  int delay = 0;
  int jitter = 0;
  int reorder_delay = 600;
  bmj_frame q[$];
  bmj_conn drop_conn;
  int drop_acks;
  bit hold;

  longint dropped;
  longint duplicated;
  longint reordered;
  longint corrupted;
  longint mac_errors;

  function new(string name);
    this.name = name;
  endfunction

  function void insert(bmj_frame f);
    int k = q.size();
    while (k > 0 && q[k-1].due > f.due) k--;
    q.insert(k, f);
  endfunction

  function bmj_frame copy(bmj_frame f);
    bmj_frame c = new();
    c.data = f.data;
    c.seg = f.seg;
    c.conn = f.conn;
    c.link_copy = 1;
    return c;
  endfunction

  // Flips one byte inside the TCP segment, so only its checksum can catch it
  function void corrupt(bmj_frame f);
    int tcp_start = f.seg.ipv6 ? 54 : 34;
    int tcp_end = tcp_start + 20 + f.seg.opt_len() + f.seg.payload_len();
    int at = f.seg.payload_len() > 0 ? rand_range(tcp_end - f.seg.payload_len(), tcp_end - 1) : tcp_start + 16;
    f.data[at] = f.data[at] ^ 8'(rand_range(1, 255));
    f.corrupt = 1;
  endfunction

  function void push(bmj_frame f);
    longint base = hold ? HELD : cycle + delay + (jitter > 0 ? rand_range(0, jitter) : 0);
    // Tests lose chosen pure ACKs here to force a repeat of the last ACK sent
    if (drop_acks > 0 && f.conn == drop_conn && f.seg != null && f.seg.payload_len() == 0 && !f.probe &&
        !(f.seg.flags & (TCP_FIN | TCP_RST))) begin
      drop_acks--;
      dropped++;
      return;
    end
    if (chance(mac_error_ppm)) begin
      bmj_frame e = copy(f);
      e.mac_error = 1;
      e.due = base;
      insert(e);
      mac_errors++;
    end
    if (chance(drop_ppm)) begin
      dropped++;
      return;
    end
    if (chance(corrupt_ppm)) begin
      f = copy(f);
      f.link_copy = 0;
      corrupt(f);
      corrupted++;
    end
    f.due = base;
    if (chance(reorder_ppm)) begin
      f.due += rand_range(reorder_delay / 2, reorder_delay);
      reordered++;
    end
    insert(f);
    if (chance(dup_ppm)) begin
      bmj_frame d = copy(f);
      d.corrupt = f.corrupt;
      d.due = f.due + rand_range(1, 50);
      insert(d);
      duplicated++;
    end
  endfunction

  // Frames pushed while hold is set wait, in order, until released one at a time
  function bmj_frame release_one();
    foreach (q[i])
      if (q[i].due == HELD) begin
        bmj_frame f = q[i];
        q.delete(i);
        f.due = cycle;
        insert(f);
        return f;
      end
    return null;
  endfunction

  function bmj_frame pop_ready();
    if (q.size() == 0 || q[0].due > cycle) return null;
    return q.pop_front();
  endfunction

  // A frame on its way, held frames aside
  function bit moving();
    foreach (q[i]) if (q[i].due != HELD) return 1;
    return 0;
  endfunction

  function int pending();
    return q.size();
  endfunction

  function void clear();
    q.delete();
  endfunction
endclass

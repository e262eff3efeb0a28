// Behavioural stand-in for the block, used only to check the testbench itself.
// It follows the interface specification with the simplest choices: go-back-N
// retransmission, out-of-order data dropped, no SACK, one DMA read per connection.

class bmj_ref_conn;
  int ctx;
  int unsigned handle;
  int qp;
  bit ipv6;
  bit ts;
  byte unsigned peer_mac[6];
  byte unsigned local_ip[16];
  byte unsigned peer_ip[16];
  shortint unsigned local_port;
  shortint unsigned peer_port;
  byte unsigned ttl;
  byte unsigned tos;
  int unsigned flow;
  int snd_ws;
  int rcv_ws;
  int unsigned mss;
  int unsigned snd_una;
  int unsigned snd_nxt;
  int unsigned snd_max;
  int unsigned snd_right;
  longint cwnd;
  longint ssthresh = longint'(1) << 40;
  longint acked_ca;
  int dupacks;
  int unsigned rcv_nxt;
  int unsigned placed;
  int unsigned posted_end;
  int unsigned right_last;
  bit sent_any;
  int unsigned ack_sent;
  int unsigned right_sent;
  int unsigned ts_recent;
  int bufs_done;
  int unsigned buf_seq[$];
  longint unsigned buf_addr[$];
  int unsigned buf_len[$];
  longint unsigned send_addr[$];
  int unsigned send_seq[$];
  int unsigned send_len[$];
  longint unsigned send_cookie[$];
  int send_qp[$];
  int unsigned queued_end;
  bit tx_reading;
  longint rto_due = -1;
  longint last_ack_at = -1;
  shortint unsigned last_wnd;
  longint unsigned segs_rx;
  longint unsigned bytes_rx;
  longint unsigned segs_tx;
  longint unsigned bytes_tx;
  int unsigned rtx_segs;
  int unsigned dups_rx;
  int rto_shift;
  bit closing;
  bit close_qp;
  bit fin_sent;
  bit peer_fin;
  bit peer_fin_reported;
  longint close_due = -1;
  int unsigned rx_done_edge[$];
endclass

class bmj_ref_job;
  bit write;
  longint unsigned addr;
  bytes_t data;
  int kind;
  int qp;
  bmj_ref_conn conn;
  int unsigned seq;
  int pending;
  bit err;
  longint unsigned cookie;
  int unsigned handle;
  int len;
  int reason;
endclass

class bmj_ref_burst;
  bmj_ref_job job;
  longint unsigned addr;
  int beats;
  int id;
  int got;
endclass

class bmj_ref_qp;
  longint unsigned sq_base;
  int sq_log;
  int sq_tail;
  int sq_head;
  bit fetching;
  longint unsigned cq_base;
  int cq_log;
  int cq_head;
  int cq_tail;
  int vector;
  int coal;
  bit armed;
  int count;
  bit error;
  bit error_pending;
  longint cq_written;
  bytes_t held[$];
endclass

localparam int REF_SQ = 1;
localparam int REF_CQ = 2;
localparam int REF_TX = 3;
localparam int REF_RX = 4;
localparam int REF_RAW_TX = 5;
localparam int REF_RAW_RX = 6;
localparam int REF_RECORD = 7;

class bmj_ref_model;
  // transmit frame kinds
  localparam int TX_ACK = 1;
  localparam int TX_PROBE = 2;
  localparam int TX_DATA = 3;
  localparam int TX_DUP = 4;
  localparam int TX_REPLY = 5;
  localparam int TX_UPDATE = 6;
  localparam int TX_RAW = 7;

  int beat_bytes;
  int n_conn;
  int n_qp;
  int n_ring;

  // inputs, sampled at the clock edge
  bit rst_n;
  logic [255:0] rx_tdata;
  logic [31:0] rx_tkeep;
  bit rx_tlast, rx_tuser, rx_tvalid;
  bit tx_tready;
  bit awready, wready, bvalid, arready, rvalid, rlast;
  int bid, rid, bresp, rresp;
  logic [255:0] rdata;
  int unsigned s_awaddr, s_araddr, s_wdata;
  bit s_awvalid, s_wvalid, s_bready, s_arvalid, s_rready;
  bit irq_ready;
  longint unsigned now_ns;

  // outputs, driven for the next edge
  bit o_rx_tready;
  logic [255:0] tx_tdata;
  logic [31:0] tx_tkeep;
  bit tx_tlast, tx_tvalid;
  bit o_awvalid, o_wvalid, o_bready, o_arvalid, o_rready, o_wlast;
  int o_awid, o_arid, o_awlen, o_arlen;
  longint unsigned o_awaddr, o_araddr;
  logic [255:0] o_wdata;
  logic [31:0] o_wstrb;
  bit s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  int unsigned s_rdata;
  bit o_irq_valid;
  int o_irq_vector;

  // registers
  bit enable;
  int init_count;
  // The stand-in's sweep takes a fixed 4,096 cycles, well inside the 20,000 allowed
  localparam int INIT_CYCLES = 4096;
  byte unsigned mac[6];
  byte unsigned ip4[4];
  byte unsigned ip6[16];
  int unsigned rto_min;
  int unsigned rto_max;
  int unsigned delack;
  int unsigned pace_lead;
  int unsigned time_wait;
  int unsigned keepalive;
  int unsigned retry;
  int unsigned raw_qp;
  longint unsigned stats[48];

  // raw path: posted buffers, frames waiting for their buffer writes, the raw frame on the wire
  longint unsigned raw_buf_addr[$];
  int raw_buf_len[$];
  longint unsigned raw_buf_cookie[$];
  int raw_waiting;
  longint unsigned tx_raw_cookie[$];
  int tx_raw_qp[$];
  bit cur_raw;
  longint unsigned cur_raw_cookie;
  int cur_raw_qp;
  int unsigned stat_hi;
  bmj_ref_qp qps[];
  bit have_aw, have_w;
  int unsigned w_addr, w_data;

  bmj_ref_conn conns[int];
  bmj_ref_conn by_key[int];
  int incarnation[int];
  int next_ctx;

  bytes_t rx_acc;

  bytes_t tx_q[$];
  longint tx_at[$];
  bmj_ref_conn tx_conn_q[$];
  int unsigned tx_seq_q[$];
  int tx_kind[$];
  bit tx_fin[$];
  int unsigned tx_ev_ack[$];
  int unsigned tx_ev_wnd[$];
  int unsigned tx_ev_tsecr[$];
  bytes_t tx_cur;
  int tx_beat;
  bit tx_busy;

  bmj_ref_burst ar_q[$];
  bmj_ref_burst ar_cur;
  bmj_ref_burst aw_q[$];
  bmj_ref_burst aw_cur;
  bmj_ref_burst w_q[$];
  int w_beat;
  bmj_ref_burst rd_by_id[int];
  bmj_ref_burst wr_by_id[int];
  bit rd_busy[16];
  bit wr_busy[16];
  int irq_q[$];
  int cyc;

  function new(int data_w, int n_conn, int n_qp, int n_ring);
    beat_bytes = data_w / 8;
    this.n_conn = n_conn;
    this.n_qp = n_qp;
    this.n_ring = n_ring;
    do_reset();
  endfunction

  function void do_reset();
    enable = 0;
    init_count = 0;
    rto_min = 200000;
    rto_max = 16000000;
    delack = 1000;
    pace_lead = 1800;
    time_wait = 60000000;
    keepalive = 0;
    retry = 32'h396F;
    raw_qp = 0;
    mac = '{default: 0};
    ip4 = '{default: 0};
    ip6 = '{default: 0};
    foreach (stats[i]) stats[i] = 0;
    raw_buf_addr.delete();
    raw_buf_len.delete();
    raw_buf_cookie.delete();
    raw_waiting = 0;
    tx_raw_cookie.delete();
    tx_raw_qp.delete();
    cur_raw = 0;
    qps = new[n_qp];
    foreach (qps[i]) qps[i] = new();
    conns.delete();
    by_key.delete();
    rx_acc.delete();
    tx_q.delete();
    tx_at.delete();
    tx_conn_q.delete();
    tx_kind.delete();
    tx_fin.delete();
    tx_seq_q.delete();
    tx_ev_ack.delete();
    tx_ev_wnd.delete();
    tx_ev_tsecr.delete();
    tx_busy = 0;
    ar_q.delete();
    ar_cur = null;
    aw_q.delete();
    aw_cur = null;
    w_q.delete();
    w_beat = 0;
    rd_by_id.delete();
    wr_by_id.delete();
    foreach (rd_busy[i]) rd_busy[i] = 0;
    foreach (wr_busy[i]) wr_busy[i] = 0;
    irq_q.delete();
    have_aw = 0;
    have_w = 0;
    o_rx_tready = 0;
    tx_tvalid = 0;
    o_awvalid = 0;
    o_wvalid = 0;
    o_arvalid = 0;
    o_bready = 0;
    o_rready = 0;
    s_awready = 0;
    s_wready = 0;
    s_arready = 0;
    s_bvalid = 0;
    s_rvalid = 0;
    o_irq_valid = 0;
  endfunction

  function int key_of(bit ipv6, shortint unsigned local_port, shortint unsigned peer_port);
    return {ipv6, 15'(0), local_port} ^ (int'(peer_port) << 15);
  endfunction

  // DMA jobs, split into bursts of at most 8 beats inside 4 KB
  function void dma(bmj_ref_job j);
    longint unsigned a = j.addr / beat_bytes * beat_bytes;
    longint unsigned stop = j.addr + j.data.size();
    j.pending = 0;
    while (a < stop) begin
      bmj_ref_burst b = new();
      longint unsigned page_end = (a | 64'hFFF) + 1;
      int beats = 8;
      if (a + beats * beat_bytes > page_end) beats = int'((page_end - a) / beat_bytes);
      while (beats > 1 && a + (beats - 1) * beat_bytes >= stop) beats--;
      b.job = j;
      b.addr = a;
      b.beats = beats;
      a += beats * beat_bytes;
      j.pending++;
      if (j.write) begin
        aw_q.push_back(b);
        w_q.push_back(b);
      end else ar_q.push_back(b);
    end
  endfunction

  function void read_job(longint unsigned addr, int len, int kind, int qp, bmj_ref_conn c, int unsigned seq = 0);
    bmj_ref_job j = new();
    j.addr = addr;
    for (int i = 0; i < len; i++) j.data.push_back(0);
    j.kind = kind;
    j.qp = qp;
    j.conn = c;
    j.seq = seq;
    dma(j);
  endfunction

  function void write_job(longint unsigned addr, bytes_t data, int kind, int qp, bmj_ref_conn c, int unsigned seq = 0);
    bmj_ref_job j = new();
    j.write = 1;
    j.addr = addr;
    j.data = data;
    j.kind = kind;
    j.qp = qp;
    j.conn = c;
    j.seq = seq;
    dma(j);
  endfunction

  function void dma_tick();
    if (o_arvalid && arready) begin
      rd_by_id[ar_cur.id] = ar_cur;
      ar_cur = null;
    end
    if (o_rready && rvalid) begin
      bmj_ref_burst b = rd_by_id[rid];
      for (int k = 0; k < beat_bytes; k++) begin
        longint at = longint'(b.addr + b.got * beat_bytes + k) - longint'(b.job.addr);
        if (at >= 0 && at < b.job.data.size()) b.job.data[at] = rdata[8*k+:8];
      end
      if (rresp != 0) b.job.err = 1;
      b.got++;
      if (rlast) begin
        rd_by_id.delete(rid);
        rd_busy[rid] = 0;
        b.job.pending--;
        if (b.job.pending == 0) read_done(b.job);
      end
    end
    if (ar_cur == null && ar_q.size() > 0)
      for (int i = 0; i < 16; i++)
        if (!rd_busy[i]) begin
          ar_cur = ar_q.pop_front();
          ar_cur.id = i;
          rd_busy[i] = 1;
          break;
        end
    o_arvalid = ar_cur != null;
    if (ar_cur != null) begin
      o_arid = ar_cur.id;
      o_araddr = ar_cur.addr;
      o_arlen = ar_cur.beats - 1;
    end
    o_rready = 1;

    if (o_awvalid && awready) begin
      wr_by_id[aw_cur.id] = aw_cur;
      aw_cur = null;
    end
    if (o_wvalid && wready) begin
      w_beat++;
      if (w_beat == w_q[0].beats) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (o_bready && bvalid) begin
      bmj_ref_burst b = wr_by_id[bid];
      wr_by_id.delete(bid);
      wr_busy[bid] = 0;
      if (bresp != 0) b.job.err = 1;
      b.job.pending--;
      if (b.job.pending == 0) write_done(b.job);
    end
    if (aw_cur == null && aw_q.size() > 0)
      for (int i = 0; i < 16; i++)
        if (!wr_busy[i]) begin
          aw_cur = aw_q.pop_front();
          aw_cur.id = i;
          wr_busy[i] = 1;
          break;
        end
    o_awvalid = aw_cur != null;
    if (aw_cur != null) begin
      o_awid = aw_cur.id;
      o_awaddr = aw_cur.addr;
      o_awlen = aw_cur.beats - 1;
    end
    o_wvalid = w_q.size() > 0;
    if (w_q.size() > 0) begin
      bmj_ref_burst b = w_q[0];
      longint unsigned a = b.addr + w_beat * beat_bytes;
      o_wdata = '0;
      o_wstrb = '0;
      for (int k = 0; k < beat_bytes; k++) begin
        longint at = longint'(a + k) - longint'(b.job.addr);
        if (at >= 0 && at < b.job.data.size()) begin
          o_wdata[8*k+:8] = b.job.data[at];
          o_wstrb[k] = 1;
        end
      end
      o_wlast = w_beat == b.beats - 1;
    end
    o_bready = 1;
  endfunction

  // Registers
  function int unsigned reg_read(int unsigned a);
    if (a >= 'h1000 && a < 'h1000 + 'h40 * n_qp) begin
      bmj_ref_qp q = qps[(a - 'h1000) / 'h40];
      case ((a - 'h1000) % 'h40)
        'h00: return q.sq_base[31:0];
        'h04: return q.sq_base[63:32];
        'h08: return q.sq_log;
        'h0C: return q.sq_tail;
        'h10: return q.sq_head;
        'h14: return q.cq_base[31:0];
        'h18: return q.cq_base[63:32];
        'h1C: return q.cq_log;
        'h20: return q.cq_head;
        'h24: return q.cq_tail;
        'h28: return q.vector;
        'h2C: return q.coal;
        'h38: return q.error;
        default: return 0;
      endcase
    end
    if (a >= 'h80 && a < 'h80 + 8 * 48) begin
      int i = (a - 'h80) / 8;
      if (a % 8 == 0) begin
        stat_hi = stats[i][63:32];
        return stats[i][31:0];
      end
      return stat_hi;
    end
    case (a)
      'h00: return 32'h424D4A31;
      'h04: return ((n_conn / 64) << 16) | (n_qp << 8) | beat_bytes;
      'h08: return enable;
      'h0C: return init_count >= INIT_CYCLES;
      'h10: return {mac[2], mac[3], mac[4], mac[5]};
      'h14: return {mac[0], mac[1]};
      'h18: return {ip4[0], ip4[1], ip4[2], ip4[3]};
      'h20, 'h24, 'h28, 'h2C: return {ip6[a-'h20], ip6[a-'h20+1], ip6[a-'h20+2], ip6[a-'h20+3]};
      'h30: return rto_min;
      'h34: return rto_max;
      'h38: return delack;
      'h3C: return pace_lead;
      'h40: return time_wait;
      'h44: return keepalive;
      'h48: return retry;
      'h4C: return raw_qp;
      // The stand-in keeps no lookup tables, timer wheel or scheduler lists, so only its contexts show
      'h60: return n_conn - conns.num();
      'h64: return by_key.num();
      default: return 0;
    endcase
  endfunction

  function void reg_write(int unsigned a, int unsigned v);
    if (a >= 'h1000 && a < 'h1000 + 'h40 * n_qp) begin
      bmj_ref_qp q = qps[(a - 'h1000) / 'h40];
      case ((a - 'h1000) % 'h40)
        'h00: q.sq_base[31:0] = v;
        'h04: q.sq_base[63:32] = v;
        'h08: begin
          q.sq_log = v & 31;
          q.sq_head = 0;
          q.sq_tail = 0;
        end
        'h0C: q.sq_tail = v;
        'h14: q.cq_base[31:0] = v;
        'h18: q.cq_base[63:32] = v;
        'h1C: begin
          q.cq_log = v & 31;
          q.cq_head = 0;
          q.cq_tail = 0;
          q.cq_written = 0;
        end
        'h20: q.cq_head = v;
        'h28: q.vector = v & 11'h7FF;
        'h2C: q.coal = v & 16'hFFFF;
        'h34: if (v[0]) q.armed = 1;
        'h38: if (v[0]) q.error = 0;
        default: ;
      endcase
      return;
    end
    case (a)
      'h08: enable = v[0];
      'h10: {mac[2], mac[3], mac[4], mac[5]} = v;
      'h14: {mac[0], mac[1]} = v[15:0];
      'h18: {ip4[0], ip4[1], ip4[2], ip4[3]} = v;
      'h20, 'h24, 'h28, 'h2C: {ip6[a-'h20], ip6[a-'h20+1], ip6[a-'h20+2], ip6[a-'h20+3]} = v;
      'h30: rto_min = v & 24'hFFFFFF;
      'h34: rto_max = v & 24'hFFFFFF;
      'h38: delack = v & 24'hFFFFFF;
      'h3C: pace_lead = v & 16'hFFFF;
      'h40: time_wait = v;
      'h44: keepalive = v;
      'h48: retry = v & 16'hFFFF;
      'h4C: raw_qp = v;
      default: ;
    endcase
  endfunction

  function void lite_tick();
    if (s_bvalid && s_bready) s_bvalid = 0;
    if (s_rvalid && s_rready) s_rvalid = 0;
    if (s_awready && s_awvalid) begin
      have_aw = 1;
      w_addr = s_awaddr;
    end
    if (s_wready && s_wvalid) begin
      have_w = 1;
      w_data = s_wdata;
    end
    if (have_aw && have_w && !s_bvalid) begin
      reg_write(w_addr, w_data);
      have_aw = 0;
      have_w = 0;
      s_bvalid = 1;
    end
    if (s_arready && s_arvalid) begin
      s_rdata = reg_read(s_araddr);
      s_rvalid = 1;
    end
    s_awready = !have_aw && !s_bvalid;
    s_wready = !have_w && !s_bvalid;
    s_arready = !s_rvalid;
  endfunction

  // Completions: held while the ring is full, written in order
  function void complete(int qp, int kind, int status, int opcode, int unsigned handle, longint unsigned cookie,
                         int unsigned v0, int unsigned v1);
    bytes_t e;
    for (int i = 0; i < 32; i++) e.push_back(0);
    e[0] = 8'(kind);
    e[1] = 8'(status);
    e[2] = 8'(opcode);
    for (int i = 0; i < 4; i++) begin
      e[4+i] = handle[8*i+:8];
      e[16+i] = v0[8*i+:8];
      e[20+i] = v1[8*i+:8];
    end
    for (int i = 0; i < 8; i++) e[8+i] = cookie[8*i+:8];
    qps[qp].held.push_back(e);
  endfunction

  function void cq_tick();
    foreach (qps[i]) begin
      bmj_ref_qp q = qps[i];
      int size = 1 << q.cq_log;
      while (q.held.size() > 0 && !q.error && q.cq_log > 0 && ((q.cq_tail + 1) & (size - 1)) != q.cq_head) begin
        bytes_t e = q.held.pop_front();
        e[31] = ((q.cq_written / size) % 2 == 0) ? 8'h80 : 8'h00;
        q.cq_written++;
        write_job(q.cq_base + 32 * q.cq_tail, e, REF_CQ, i, null);
        q.cq_tail = (q.cq_tail + 1) & (size - 1);
      end
      if (q.armed && (q.error_pending || q.count >= (q.coal > 1 ? q.coal : 1))) begin
        irq_q.push_back(q.vector);
        q.armed = 0;
        q.count = 0;
        q.error_pending = 0;
      end
    end
  endfunction
  // Submission rings
  function void sq_tick();
    if (!enable || init_count < INIT_CYCLES) return;
    foreach (qps[i]) begin
      bmj_ref_qp q = qps[i];
      int size = 1 << q.sq_log;
      int avail;
      if (q.sq_log == 0 || q.fetching || q.error) continue;
      avail = (q.sq_tail - q.sq_head) & (size - 1);
      if (avail == 0) continue;
      q.fetching = 1;
      read_job(q.sq_base + 64 * q.sq_head, 64 * (avail >= 2 && q.sq_head + 1 < size ? 2 : 1), REF_SQ, i, null);
    end
  endfunction

  function int unsigned le(bytes_t e, int at, int n);
    int unsigned v = 0;
    for (int i = n - 1; i >= 0; i--) v = (v << 8) | e[at+i];
    return v;
  endfunction

  function longint unsigned le64(bytes_t e, int at);
    return {le(e, at + 4, 4), le(e, at, 4)};
  endfunction

  function bytes_t slice(bytes_t d, int at, int n);
    bytes_t r;
    for (int i = 0; i < n; i++) r.push_back(d[at+i]);
    return r;
  endfunction

  function bmj_ref_conn conn_of(int unsigned handle);
    int ctx = handle & 32'h1FFF;
    if (!conns.exists(ctx) || conns[ctx].handle != handle) return null;
    return conns[ctx];
  endfunction

  // Returns how many entries it used
  function int dispatch(int qp, bytes_t e, int have);
    int op = e[0];
    int unsigned handle = le(e, 4, 4);
    longint unsigned cookie = le64(e, 8);
    bmj_ref_conn c;
    case (op)
      'h03: begin
        bytes_t e2;
        int ctx;
        if (have < 2) return 0;
        e2 = slice(e, 64, 64);
        ctx = next_ctx;
        while (conns.exists(ctx)) ctx = (ctx + 1) % n_conn;
        next_ctx = (ctx + 1) % n_conn;
        c = new();
        c.ctx = ctx;
        incarnation[ctx] = incarnation.exists(ctx) ? (incarnation[ctx] + 1) % 256 : 1;
        c.handle = (incarnation[ctx] << 16) | ctx;
        c.qp = qp;
        c.ipv6 = e[16][0];
        c.ts = e[16][2];
        c.snd_ws = e[17][3:0];
        c.rcv_ws = e[17][7:4];
        c.ttl = e[19];
        c.mss = le(e, 22, 2);
        for (int i = 0; i < 6; i++) c.peer_mac[i] = e[24+i];
        c.local_port = le(e, 30, 2);
        c.peer_port = le(e, 32, 2);
        c.tos = e[34];
        c.flow = le(e, 36, 4) & 32'hFFFFF;
        c.snd_nxt = le(e, 40, 4);
        c.snd_una = c.snd_nxt;
        c.snd_max = c.snd_nxt;
        c.queued_end = c.snd_nxt;
        c.rcv_nxt = le(e, 44, 4);
        c.placed = c.rcv_nxt;
        c.posted_end = c.rcv_nxt;
        c.right_last = c.rcv_nxt;
        c.snd_right = c.snd_una + le(e, 48, 4);
        c.ts_recent = le(e, 52, 4);
        c.cwnd = 10 * (c.ts ? c.mss - 12 : c.mss);
        for (int i = 0; i < 16; i++) begin
          c.local_ip[i] = c.ipv6 ? e2[16+i] : (i < 4 ? e2[16+i] : 0);
          c.peer_ip[i] = c.ipv6 ? e2[32+i] : (i < 4 ? e2[32+i] : 0);
        end
        conns[ctx] = c;
        by_key[key_of(c.ipv6, c.local_port, c.peer_port)] = c;
        complete(qp, 1, 0, op, c.handle, cookie, 0, 0);
        return 2;
      end
      'h04: begin
        int unsigned len = le(e, 24, 4);
        c = conn_of(handle);
        if (c == null) complete(qp, 2, 1, op, handle, cookie, len, 0);
        else if (c.send_len.size() >= n_ring) complete(qp, 2, 3, op, handle, cookie, len, 0);
        else begin
          c.send_addr.push_back(le64(e, 16));
          c.send_len.push_back(len);
          c.send_seq.push_back(c.queued_end);
          c.send_cookie.push_back(cookie);
          c.send_qp.push_back(qp);
          c.queued_end += len;
        end
      end
      'h05: begin
        int unsigned len = le(e, 24, 4);
        c = conn_of(handle);
        if (c == null) complete(qp, 1, 1, op, handle, cookie, 0, 0);
        else if (c.buf_len.size() >= n_ring) complete(qp, 1, 3, op, handle, cookie, 0, 0);
        else begin
          c.buf_addr.push_back(le64(e, 16));
          c.buf_len.push_back(len);
          c.buf_seq.push_back(c.posted_end);
          if (int'(c.right_last - c.rcv_nxt) < int'(c.mss)) send_ack(c, cyc, TX_UPDATE);
          c.posted_end += len;
          complete(qp, 1, 0, op, handle, cookie, 0, 0);
        end
      end
      'h06: begin
        c = conn_of(handle);
        if (c == null) complete(qp, 1, 1, op, handle, cookie, 0, 0);
        else begin
          c.closing = 1;
          c.close_qp = qp;
          complete(qp, 1, 0, op, handle, cookie, 0, 0);
        end
      end
      'h07: begin
        c = conn_of(handle);
        if (c == null) complete(qp, 1, 1, op, handle, cookie, 0, 0);
        else begin
          complete(qp, 1, 0, op, handle, cookie, 0, 0);
          foreach (c.send_len[i]) complete(c.send_qp[i], 2, 7, 4, handle, c.send_cookie[i], c.send_len[i], 0);
          complete(c.qp, 3, 7, 0, handle, 0, c.placed, c.bufs_done + c.buf_len.size());
          complete(c.qp, 4, 0, 0, handle, 0, 2, 0);
          free_conn(c);
        end
      end
      'h08: begin
        int len = le(e, 24, 2);
        if (len == 0 || len > 1518) complete(qp, 5, 'h0C, op, 0, cookie, len, 0);
        else begin
          bmj_ref_job j = new();
          j.addr = le64(e, 16);
          for (int i = 0; i < len; i++) j.data.push_back(0);
          j.kind = REF_RAW_TX;
          j.qp = qp;
          j.cookie = cookie;
          dma(j);
        end
      end
      'h09: begin
        raw_buf_addr.push_back(le64(e, 16));
        raw_buf_len.push_back(le(e, 24, 2));
        raw_buf_cookie.push_back(cookie);
      end
      'h0B: begin
        c = conn_of(handle);
        if (c == null) complete(qp, 1, 1, op, handle, cookie, 0, 0);
        else begin
          bmj_ref_job j = new();
          j.write = 1;
          j.addr = le64(e, 16);
          j.data = record(c);
          j.kind = REF_RECORD;
          j.qp = qp;
          j.cookie = cookie;
          j.handle = handle;
          dma(j);
        end
      end
      default: complete(qp, 1, 8, op, handle, cookie, 0, 0);
    endcase
    return 1;
  endfunction

  // CONN_STATS record. The stand-in takes no RTT samples, so its smoothed RTT is 0
  function bytes_t record(bmj_ref_conn c);
    bytes_t r;
    int state = 4;
    longint unsigned fields[8] = '{c.segs_rx, c.bytes_rx, c.segs_tx, c.bytes_tx, 0, 0, 0, 0};
    if (c.peer_fin && !c.closing) state = 7;
    else if (c.closing && !c.peer_fin) state = c.fin_sent ? 5 : 4;
    else if (c.closing && c.peer_fin) state = 9;
    for (int k = 0; k < 4; k++) for (int i = 0; i < 8; i++) r.push_back(fields[k][8*i+:8]);
    for (int i = 0; i < 4; i++) r.push_back(c.rtx_segs[8*i+:8]);
    for (int i = 0; i < 4; i++) r.push_back(c.dups_rx[8*i+:8]);
    for (int i = 0; i < 4; i++) r.push_back(8'h00);
    for (int i = 0; i < 4; i++) r.push_back(c.cwnd[8*i+:8]);
    r.push_back(8'(state));
    while (r.size() < 64) r.push_back(8'h00);
    return r;
  endfunction

  function void queue_raw(bytes_t frame, longint unsigned cookie, int qp);
    int k = tx_q.size();
    while (k > 0 && tx_at[k-1] > cyc) k--;
    tx_q.insert(k, frame);
    tx_at.insert(k, cyc);
    tx_conn_q.insert(k, null);
    tx_kind.insert(k, TX_RAW);
    tx_fin.insert(k, 0);
    tx_seq_q.insert(k, 0);
    tx_ev_ack.insert(k, 0);
    tx_ev_wnd.insert(k, 0);
    tx_ev_tsecr.insert(k, 0);
    tx_raw_cookie.push_back(cookie);
    tx_raw_qp.push_back(qp);
  endfunction

  function void free_conn(bmj_ref_conn c);
    conns.delete(c.ctx);
    if (by_key.exists(key_of(c.ipv6, c.local_port, c.peer_port)) && by_key[key_of(c.ipv6, c.local_port, c.peer_port)] == c)
      by_key.delete(key_of(c.ipv6, c.local_port, c.peer_port));
  endfunction

  function void read_done(bmj_ref_job j);
    if (j.kind == REF_SQ) begin
      bmj_ref_qp q = qps[j.qp];
      int used;
      q.fetching = 0;
      if (j.err) begin
        q.error = 1;
        q.error_pending = 1;
        return;
      end
      used = dispatch(j.qp, j.data, j.data.size() / 64);
      q.sq_head = (q.sq_head + used) & ((1 << q.sq_log) - 1);
    end else if (j.kind == REF_RAW_TX) begin
      if (j.err) complete(j.qp, 5, 'h09, 8, 0, j.cookie, j.data.size(), 0);
      else queue_raw(j.data, j.cookie, j.qp);
    end else if (j.kind == REF_TX) begin
      bmj_ref_conn c = j.conn;
      c.tx_reading = 0;
      if (!conns.exists(c.ctx) || conns[c.ctx] != c) return;
      if (j.err) return;
      send_segment(c, j.seq, j.data, 0);
    end
  endfunction

  function void write_done(bmj_ref_job j);
    if (j.kind == REF_RAW_RX) begin
      raw_waiting--;
      stats[5]++;
      complete(raw_qp, 6, j.err ? 'h09 : 0, 0, 0, j.cookie, j.len, j.reason);
    end else if (j.kind == REF_RECORD) begin
      complete(j.qp, 1, j.err ? 'h09 : 0, 'h0B, j.handle, j.cookie, 0, 0);
    end else if (j.kind == REF_CQ) begin
      if (j.err) begin
        qps[j.qp].error = 1;
        qps[j.qp].error_pending = 1;
      end else qps[j.qp].count++;
    end else if (j.kind == REF_RX) begin
      bmj_ref_conn c = j.conn;
      if (!conns.exists(c.ctx) || conns[c.ctx] != c) return;
      if (int'(j.seq - c.placed) > 0) c.placed = j.seq;
      while (c.buf_len.size() > 0 && int'(c.placed - (c.buf_seq[0] + c.buf_len[0])) >= 0) begin
        void'(c.buf_len.pop_front());
        void'(c.buf_seq.pop_front());
        void'(c.buf_addr.pop_front());
        c.bufs_done++;
      end
      complete(c.qp, 3, 0, 0, c.handle, 0, c.placed, c.bufs_done);
    end
  endfunction

  // Transmit: frames queued with the cycle before which they must not start. Data, probes, window updates
  // and required replies take the newest ACK fields when they start. The ACK for a received segment keeps
  // the fields of its own event and is dropped once a frame that already left carried the same or a newer
  // state, and a duplicate ACK once a higher ACK number left.
  function void queue_frame(bytes_t payload, longint at, bmj_ref_conn c, int kind, int unsigned seq, bit fin);
    int k = tx_q.size();
    while (k > 0 && tx_at[k-1] > at) k--;
    tx_q.insert(k, payload);
    tx_at.insert(k, at);
    tx_conn_q.insert(k, c);
    tx_kind.insert(k, kind);
    tx_fin.insert(k, fin);
    tx_seq_q.insert(k, seq);
    tx_ev_ack.insert(k, c.rcv_nxt + (c.peer_fin ? 1 : 0));
    tx_ev_wnd.insert(k, window(c));
    tx_ev_tsecr.insert(k, c.ts_recent);
  endfunction

  function int unsigned window(bmj_ref_conn c);
    int unsigned free_space = c.posted_end - c.rcv_nxt;
    int unsigned w = free_space >> c.rcv_ws;
    if (int'(free_space) <= 0) return 0;
    if (w == 0) w = 1;
    if (w > 65535) w = 65535;
    return w;
  endfunction

  // Returns an empty frame when the ACK is dropped
  function bytes_t launch(bytes_t payload, bmj_ref_conn c, int kind, int unsigned seq, bit fin, int unsigned ev_ack,
                          int unsigned ev_wnd, int unsigned ev_tsecr);
    bmj_seg s = header(c);
    bytes_t none;
    int unsigned right;
    if (kind == TX_ACK || kind == TX_DUP) begin
      s.ack = ev_ack;
      s.wnd = 16'(ev_wnd);
      s.tsecr = ev_tsecr;
    end
    right = s.ack + (int'(s.wnd) << c.rcv_ws);
    if (c.sent_any && int'(c.ack_sent - s.ack) > 0 && (kind == TX_ACK || kind == TX_DUP)) return none;
    if (c.sent_any && c.ack_sent == s.ack && int'(c.right_sent - right) >= 0 && (kind == TX_ACK || kind == TX_UPDATE))
      return none;
    // A duplicate that would pull the right edge back behind a window update already sent is dropped
    if (c.sent_any && c.ack_sent == s.ack && int'(c.right_sent - right) > 0 && kind == TX_DUP) return none;
    s.seq = kind == TX_PROBE ? c.snd_una - 1 : (kind == TX_DATA ? seq : c.snd_max);
    s.payload = payload;
    if (fin) s.flags |= TCP_FIN;
    if (payload.size() > 0) s.flags |= TCP_PSH;
    stats[8]++;
    if (kind != TX_DATA && kind != TX_PROBE) stats[10]++;
    if (payload.size() > 0) stats[9]++;
    if (int'(seq - c.snd_max) < 0 && (payload.size() > 0 || fin)) begin
      stats[11]++;
      c.rtx_segs++;
    end
    c.segs_tx++;
    c.bytes_tx += payload.size();
    if (kind == TX_DATA && int'(seq + payload.size() + fin - c.snd_max) > 0) c.snd_max = seq + payload.size() + fin;
    c.sent_any = 1;
    c.ack_sent = s.ack;
    c.right_sent = right;
    if (int'(right - c.right_last) > 0) c.right_last = right;
    return s.build();
  endfunction

  function bmj_seg header(bmj_ref_conn c);
    bmj_seg s = new();
    s.ipv6 = c.ipv6;
    s.dst_mac = c.peer_mac;
    s.src_mac = mac;
    s.src_ip = c.local_ip;
    s.dst_ip = c.peer_ip;
    s.ttl = c.ttl;
    s.tos = c.tos;
    s.flow = c.flow;
    s.sport = c.local_port;
    s.dport = c.peer_port;
    s.ack = c.rcv_nxt + (c.peer_fin ? 1 : 0);
    s.wnd = 16'(window(c));
    s.flags = TCP_ACK;
    if (c.ts) begin
      s.has_ts = 1;
      s.tsval = int'(now_ns / 1024000) + 1;
      s.tsecr = c.ts_recent;
    end
    return s;
  endfunction

  function void send_ack(bmj_ref_conn c, longint at, int kind = TX_ACK);
    bytes_t none;
    queue_frame(none, at, c, kind, 0, 0);
  endfunction

  // The backed-off timeout, held between RTO_MIN and RTO_MAX. The stand-in takes no RTT samples, so SRTT is 0
  // and the timeout is at least the 1,024 us clock granularity.
  function longint rto_cycles(int shift);
    longint base = rto_min > 1024 ? longint'(rto_min) : 1024;
    longint us = base << shift;
    if (us > longint'(rto_max)) us = rto_max;
    if (us < longint'(rto_min)) us = rto_min;
    return us * 480;
  endfunction

  function void send_segment(bmj_ref_conn c, int unsigned seq, bytes_t data, bit fin);
    queue_frame(data, cyc, c, TX_DATA, seq, fin);
    if (c.rto_due < 0) c.rto_due = cyc + rto_cycles(c.rto_shift);
  endfunction

  function void tx_conn(bmj_ref_conn c);
    longint limit;
    int unsigned len;
    int unsigned seg = c.ts ? c.mss - 12 : c.mss;
    if (c.tx_reading) return;
    limit = int'(c.snd_right - c.snd_una);
    if (c.cwnd < limit) limit = c.cwnd;
    if (int'(c.snd_nxt - c.queued_end) < 0) begin
      len = c.queued_end - c.snd_nxt;
      if (len > seg) len = seg;
      for (int i = 0; i < c.send_seq.size(); i++)
        if (int'(c.snd_nxt - c.send_seq[i]) >= 0 && int'(c.snd_nxt - (c.send_seq[i] + c.send_len[i])) < 0) begin
          int unsigned room = c.send_seq[i] + c.send_len[i] - c.snd_nxt;
          if (len > room) len = room;
          if (longint'(c.snd_nxt - c.snd_una) + len > limit) return;
          c.tx_reading = 1;
          read_job(c.send_addr[i] + 32'(c.snd_nxt - c.send_seq[i]), len, REF_TX, 0, c, c.snd_nxt);
          c.snd_nxt += len;
          return;
        end
      return;
    end
    if (c.closing && !c.fin_sent && c.snd_nxt == c.queued_end) begin
      bytes_t none;
      c.fin_sent = 1;
      send_segment(c, c.snd_nxt, none, 1);
      c.snd_nxt++;
    end
  endfunction

  // Receive: one TCP segment for a live connection
  function void rx_segment(bmj_ref_conn c, bmj_seg s, longint last_cycle);
    int unsigned ack = s.ack;
    int len = s.payload_len();
    longint ack_at = last_cycle + 39;
    bit fin = (s.flags & TCP_FIN) != 0;
    c.segs_rx++;
    c.bytes_rx += len;
    // ACKs of segments bunched closer than wire spacing keep a minimum distance
    if (c.last_ack_at >= 0 && c.last_ack_at + ACK_BUNCHED_GAP > ack_at) ack_at = c.last_ack_at + ACK_BUNCHED_GAP;
    c.last_ack_at = ack_at;
    // RFC 5961: a RST at exactly RCV.NXT resets, one elsewhere in the window and any SYN get a challenge ACK
    if (s.flags & TCP_RST) begin
      if (s.seq == c.rcv_nxt) free_conn(c);
      else if (int'(s.seq - c.rcv_nxt) > 0 && int'(s.seq - c.rcv_nxt) < int'(c.posted_end - c.rcv_nxt))
        send_ack(c, ack_at, TX_REPLY);
      return;
    end
    if (s.flags & TCP_SYN) begin
      send_ack(c, ack_at, TX_REPLY);
      return;
    end
    if (int'(ack - c.snd_una) > 0 && int'(ack - c.snd_max) <= 0) begin
      int unsigned acked = ack - c.snd_una;
      c.snd_una = ack;
      if (int'(c.snd_nxt - ack) < 0) c.snd_nxt = ack;
      // Slow start below ssthresh, then one SMSS per cwnd of bytes acknowledged (RFC 5681)
      if (c.cwnd < c.ssthresh) begin
        c.cwnd += acked < 2 * (c.ts ? c.mss - 12 : c.mss) ? acked : 2 * (c.ts ? c.mss - 12 : c.mss);
      end else begin
        c.acked_ca += acked;
        if (c.acked_ca >= c.cwnd) begin
          c.acked_ca -= c.cwnd;
          c.cwnd += c.ts ? c.mss - 12 : c.mss;
        end
      end
      c.dupacks = 0;
      c.rto_shift = 0;
      c.rto_due = c.snd_una == c.snd_max ? -1 : cyc + rto_cycles(0);
      while (c.send_len.size() > 0 && int'(c.snd_una - (c.send_seq[0] + c.send_len[0])) >= 0) begin
        complete(c.send_qp[0], 2, 0, 4, c.handle, c.send_cookie[0], c.send_len[0], 0);
        void'(c.send_len.pop_front());
        void'(c.send_seq.pop_front());
        void'(c.send_addr.pop_front());
        void'(c.send_cookie.pop_front());
        void'(c.send_qp.pop_front());
      end
    end else if (ack == c.snd_una && len == 0 && c.snd_una != c.snd_max && !fin && s.wnd == c.last_wnd) begin
      c.dupacks++;
      c.dups_rx++;
      if (c.dupacks == 3) begin
        c.snd_nxt = c.snd_una;
        c.fin_sent = 0;
        c.cwnd = c.cwnd / 2 > 2 * (c.ts ? c.mss - 12 : c.mss) ? c.cwnd / 2 : 2 * (c.ts ? c.mss - 12 : c.mss);
        c.ssthresh = c.cwnd;
        c.acked_ca = 0;
      end
    end
    if (int'(ack - c.snd_una) >= 0) c.last_wnd = s.wnd;
    if (int'(ack + (int'(s.wnd) << c.snd_ws) - c.snd_right) > 0) c.snd_right = ack + (int'(s.wnd) << c.snd_ws);
    if (len > 0 || fin) begin
      if (s.seq == c.rcv_nxt) begin
        int keep = len;
        if (int'(c.posted_end - c.rcv_nxt) < keep) keep = int'(c.posted_end - c.rcv_nxt) > 0 ? int'(c.posted_end - c.rcv_nxt) : 0;
        if (s.has_ts) c.ts_recent = s.tsval;
        if (keep > 0) place(c, s.payload, keep);
        c.rcv_nxt += keep;
        if (fin && keep == len && !c.peer_fin) begin
          c.peer_fin = 1;
          complete(c.qp, 4, 0, 0, c.handle, 0, 1, 0);
        end
        send_ack(c, ack_at, keep > 0 || fin && keep == len ? TX_ACK : TX_REPLY);
      end else begin
        send_ack(c, ack_at, int'(s.seq - c.rcv_nxt) > 0 ? TX_DUP : TX_REPLY);
      end
    end else if (s.seq != c.rcv_nxt) begin
      send_ack(c, ack_at, TX_REPLY);
    end
    if (c.closing && c.fin_sent && c.peer_fin && c.snd_una == c.snd_max && c.close_due < 0)
      c.close_due = cyc + longint'(time_wait) * 480;
  endfunction

  function void place(bmj_ref_conn c, bytes_t data, int keep);
    int unsigned seq = c.rcv_nxt;
    int done = 0;
    while (done < keep) begin
      bit found = 0;
      foreach (c.buf_seq[i])
        if (int'(seq - c.buf_seq[i]) >= 0 && int'(seq - (c.buf_seq[i] + c.buf_len[i])) < 0) begin
          int room = int'(c.buf_seq[i] + c.buf_len[i] - seq);
          int n = keep - done < room ? keep - done : room;
          bytes_t part;
          for (int k = 0; k < n; k++) part.push_back(data[done+k]);
          write_job(c.buf_addr[i] + 32'(seq - c.buf_seq[i]), part, REF_RX, c.qp, c, seq + n);
          seq += n;
          done += n;
          found = 1;
          break;
        end
      if (!found) break;
    end
  endfunction

  // Exception reason of a frame, 0 for a TCP segment for the block, -1 for a length drop. The stand-in covers the
  // Ethernet, ARP and IP rules; IPv6 extension headers and malformed TCP are left to the TCP parser.
  function int classify(bytes_t f);
    int at = 14;
    int etype = {f[12], f[13]};
    bit mac_ok = 1;
    for (int i = 0; i < 6; i++) if (f[i] != mac[i]) mac_ok = 0;
    if (etype == 'h8100) begin
      at = 18;
      etype = {f[16], f[17]};
    end
    if (f[6][0] || etype == 'h8100 || etype == 'h88A8) return 7;
    if (etype == 'h0806) return f.size() < at + 28 ? -1 : 1;
    if (!mac_ok) return 4;
    if (etype == 'h0800) begin
      int ihl = f[at] & 8'h0F;
      int total = {f[at+2], f[at+3]};
      int unsigned sum = 0;
      bit ip_ok = 1;
      if (f.size() < at + 20) return -1;
      if (f[at][7:4] != 4 || ihl < 5 || total < 4 * ihl || at + total > f.size()) return 8;
      sum = csum_add(0, f, at, at + 4 * ihl);
      if (csum_fold(sum) != 0) return 9;
      for (int i = 0; i < 4; i++) if (f[at+16+i] != ip4[i]) ip_ok = 0;
      if (!ip_ok) return 4;
      if (f[at+6][5] || f[at+6][4:0] != 0 || f[at+7] != 0) return 5;
      if (f[at+9] == 1) return 2;
      if (f[at+9] != 6) return 3;
      return 0;
    end
    if (etype == 'h86DD) begin
      bit ip_ok = 1;
      if (f.size() < at + 40) return -1;
      if (f[at][7:4] != 6 || at + 40 + {f[at+4], f[at+5]} > f.size()) return 8;
      for (int i = 0; i < 16; i++) if (f[at+24+i] != ip6[i]) ip_ok = 0;
      if (!ip_ok) return 4;
      if (f[at+6] == 58) return 2;
      if (f[at+6] != 6) return 3;
      return 0;
    end
    return 11;
  endfunction

  function void raw_frame(bytes_t f, int reason);
    bytes_t part;
    bmj_ref_job j;
    stats[32+reason]++;
    if (raw_buf_addr.size() == 0 || raw_waiting >= 8) begin
      stats[6]++;
      return;
    end
    j = new();
    j.write = 1;
    j.addr = raw_buf_addr.pop_front();
    for (int i = 0; i < f.size() && i < raw_buf_len[0]; i++) j.data.push_back(f[i]);
    void'(raw_buf_len.pop_front());
    j.cookie = raw_buf_cookie.pop_front();
    j.kind = REF_RAW_RX;
    j.len = f.size();
    j.reason = reason;
    raw_waiting++;
    dma(j);
  endfunction

  function void rx_frame(bytes_t f, bit err, longint last_cycle);
    bmj_seg s = new();
    bmj_ref_conn c;
    int reason;
    stats[0]++;
    stats[13] += f.size();
    if (err || f.size() < 14 || f.size() > 1522) begin
      stats[2]++;
      return;
    end
    if (!enable || init_count < INIT_CYCLES) begin
      stats[3]++;
      return;
    end
    reason = classify(f);
    if (reason < 0) begin
      stats[2]++;
      return;
    end
    if (reason > 0) begin
      raw_frame(f, reason);
      return;
    end
    if (!s.parse(f)) begin
      stats[6]++;
      return;
    end
    if (!s.tcp_csum_ok) begin
      stats[4]++;
      return;
    end
    if (!by_key.exists(key_of(s.ipv6, s.dport, s.sport))) begin
      stats[6]++;
      return;
    end
    c = by_key[key_of(s.ipv6, s.dport, s.sport)];
    rx_segment(c, s, last_cycle);
  endfunction

  function void timers();
    foreach (conns[k]) begin
      bmj_ref_conn c = conns[k];
      if (c.rto_due >= 0 && cyc >= c.rto_due) begin
        c.rto_due = -1;
        if (c.rto_shift < 6) c.rto_shift++;
        if (c.snd_una != c.snd_max) begin
          c.snd_nxt = c.snd_una;
          c.fin_sent = 0;
          c.ssthresh = c.cwnd / 2 > 2 * (c.ts ? c.mss - 12 : c.mss) ? c.cwnd / 2 : 2 * (c.ts ? c.mss - 12 : c.mss);
          c.acked_ca = 0;
          c.cwnd = c.ts ? c.mss - 12 : c.mss;
          c.rto_due = cyc + rto_cycles(c.rto_shift);
        end
      end
      if (c.snd_una == c.snd_max && int'(c.queued_end - c.snd_nxt) > 0 && int'(c.snd_right - c.snd_nxt) <= 0) begin
        if (c.rto_due < 0) c.rto_due = cyc + rto_cycles(c.rto_shift);
        else if (cyc + 1 >= c.rto_due) begin
          send_ack(c, cyc, TX_PROBE);
          if (c.rto_shift < 6) c.rto_shift++;
          c.rto_due = cyc + 1 + rto_cycles(c.rto_shift);
        end
      end
      if (c.close_due >= 0 && cyc >= c.close_due) begin
        complete(c.qp, 4, 0, 0, c.handle, 0, 2, 0);
        free_conn(c);
        continue;
      end
      tx_conn(c);
    end
  endfunction

  function void tick();
    cyc++;
    if (!rst_n) begin
      do_reset();
      return;
    end
    if (init_count < INIT_CYCLES) init_count++;
    o_rx_tready = 1;
    lite_tick();

    if (rx_tvalid && o_rx_tready) begin
      for (int k = 0; k < beat_bytes; k++) if (rx_tkeep[k]) rx_acc.push_back(rx_tdata[8*k+:8]);
      if (rx_tlast) begin
        rx_frame(rx_acc, rx_tuser, cyc);
        rx_acc.delete();
      end
    end

    if (tx_tvalid && tx_tready) begin
      tx_beat++;
      if (tx_beat * beat_bytes >= tx_cur.size()) begin
        tx_busy = 0;
        stats[14] += tx_cur.size();
        if (cur_raw) begin
          stats[12]++;
          complete(cur_raw_qp, 5, 0, 8, 0, cur_raw_cookie, tx_cur.size(), 0);
          cur_raw = 0;
        end
      end
    end
    while (!tx_busy && tx_q.size() > 0 && tx_at[0] <= cyc) begin
      bmj_ref_conn c = tx_conn_q.pop_front();
      int kind = tx_kind.pop_front();
      bit fin = tx_fin.pop_front();
      int unsigned seq = tx_seq_q.pop_front();
      int unsigned ev_ack = tx_ev_ack.pop_front();
      int unsigned ev_wnd = tx_ev_wnd.pop_front();
      int unsigned ev_tsecr = tx_ev_tsecr.pop_front();
      bytes_t payload = tx_q.pop_front();
      void'(tx_at.pop_front());
      tx_cur.delete();
      if (kind == TX_RAW) begin
        tx_cur = payload;
        cur_raw = 1;
        cur_raw_cookie = tx_raw_cookie.pop_front();
        cur_raw_qp = tx_raw_qp.pop_front();
        stats[8]++;
      end else if (conns.exists(c.ctx) && conns[c.ctx] == c) begin
        tx_cur = launch(payload, c, kind, seq, fin, ev_ack, ev_wnd, ev_tsecr);
      end
      tx_beat = 0;
      tx_busy = tx_cur.size() > 0;
    end
    tx_tvalid = tx_busy;
    if (tx_busy) begin
      tx_tdata = '0;
      tx_tkeep = '0;
      for (int k = 0; k < beat_bytes; k++)
        if (tx_beat * beat_bytes + k < tx_cur.size()) begin
          tx_tdata[8*k+:8] = tx_cur[tx_beat*beat_bytes+k];
          tx_tkeep[k] = 1;
        end
      tx_tlast = (tx_beat + 1) * beat_bytes >= tx_cur.size();
    end

    if (o_irq_valid && irq_ready) o_irq_valid = 0;
    if (!o_irq_valid && irq_q.size() > 0) begin
      o_irq_valid = 1;
      o_irq_vector = irq_q.pop_front();
    end

    sq_tick();
    timers();
    cq_tick();
    dma_tick();
  endfunction
endclass

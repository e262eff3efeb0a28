// Directed testbench of the protocol computes (bmj_rx_tcp with bmj_cc and bmj_tx_compute)
// and of the side engines of congestion control in their loop through the pipeline
//
// We stand in for bmj_ctx: the testbench holds the four banks of each
// connection, presents an event with its banks in X1 and applies the bank
// writes it sees at W two cycles later. Expected values come from the RFC rules
// worked out here, never from the design.
module tb_rx_tcp;
  import bmj_pkg::*;
  import bmj_rx_tcp_pkg::*;
  import bmj_ctx_pkg::*;

  localparam int WATCHDOG_CYCLES = 20000;
  localparam int N_MODEL = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog");
      $fatal(1, "watchdog");
    end
  end

  // DUT connections
  cfg_t cfg;
  logic [TICK_W-1:0] now_us;
  logic [63:0] time_ns;
  logic x_valid;
  pipe_ev_t x_ev;
  tmpl_t x_tmpl;
  rxs_t x_rxs;
  cong_t x_cong;
  txs_t x_txs;
  logic x_stale;
  logic w_squash;
  rx2tx_t rx2tx;
  logic w_tmpl_we;
  tmpl_t w_tmpl;
  logic w_rxs_we;
  rxs_t w_rxs;
  logic w_cong_we;
  cong_t w_cong;
  logic w_txs_we;
  txs_t w_txs;
  logic place_valid;
  place_cmd_t place;
  logic rxbuf_valid;
  rxbuf_post_t rxbuf;
  logic tmr_valid;
  tmr_cmd_t tmr_cmd;
  logic retire_valid;
  retire_t retire;
  logic cpl_valid;
  cpl_req_t cpl;
  logic ins_valid;
  lookup_cmd_t ins_cmd;
  logic rx_sched_valid;
  sched_msg_t rx_sched;
  logic release_valid;
  release_t release_req;
  logic rst_valid;
  rst_req_t rst_req;
  logic seg_valid;
  seg_cmd_t seg_cmd;
  logic ack_valid;
  ack_req_t ack_req;
  logic tx_sched_valid;
  sched_msg_t tx_sched;
  logic ackst_valid;
  ack_state_t ackst;
  logic listen_valid;
  listen_msg_t listen_msg;
  logic x_rto_spurious;

  bmj_rx_tcp u_rx_tcp (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_now_us       (now_us),
      .i_now_high     ('0),
      .i_x_valid      (x_valid),
      .i_x_ev         (x_ev),
      .i_x_tmpl       (x_tmpl),
      .i_x_rxs        (x_rxs),
      .i_x_cong       (x_cong),
      .i_x_txs        (x_txs),
      .i_x_stale      (x_stale),
      .i_w_squash     (w_squash),
      .o_rx2tx        (rx2tx),
      .o_w_tmpl_we    (w_tmpl_we),
      .o_w_tmpl       (w_tmpl),
      .o_w_rxs_we     (w_rxs_we),
      .o_w_rxs        (w_rxs),
      .o_w_cong_we    (w_cong_we),
      .o_w_cong       (w_cong),
      .o_place_valid  (place_valid),
      .o_place        (place),
      .o_rxbuf_valid  (rxbuf_valid),
      .o_rxbuf        (rxbuf),
      .o_tmr_valid    (tmr_valid),
      .o_tmr_cmd      (tmr_cmd),
      .o_retire_valid (retire_valid),
      .o_retire       (retire),
      .o_cpl_valid    (cpl_valid),
      .o_cpl          (cpl),
      .o_ins_valid    (ins_valid),
      .o_ins_cmd      (ins_cmd),
      .o_sched_valid  (rx_sched_valid),
      .o_sched        (rx_sched),
      .o_release_valid(release_valid),
      .o_release      (release_req),
      .o_rst_valid    (rst_valid),
      .o_rst          (rst_req),
      .o_ackst_valid  (ackst_valid),
      .o_ackst        (ackst),
      .o_listen_valid (listen_valid),
      .o_listen_msg   (listen_msg),
      .o_x_rto_spurious(x_rto_spurious)
  );

  bmj_tx_compute u_tx_compute (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_cfg        (cfg),
      .i_now_us     (now_us),
      .i_now_high   ('0),
      .i_time_ns    (time_ns),
      .i_x_valid    (x_valid),
      .i_x_ev       (x_ev),
      .i_x_tmpl     (x_tmpl),
      .i_x_rxs      (x_rxs),
      .i_x_cong     (x_cong),
      .i_x_txs      (x_txs),
      .i_x_stale    (x_stale),
      .i_w_squash   (w_squash),
      .i_rx2tx      (rx2tx),
      .o_w_txs_we   (w_txs_we),
      .o_w_txs      (w_txs),
      .o_seg_valid  (seg_valid),
      .o_seg        (seg_cmd),
      .o_ack_valid  (ack_valid),
      .o_ack        (ack_req),
      .o_sched_valid(tx_sched_valid),
      .o_sched      (tx_sched),
      .o_tsval      ()
  );

  // Side engines fed from the congestion write at W, as at the top
  conn_id_t side_x2_conn_r;
  inc_t side_x2_inc_r;
  conn_id_t side_w_conn_r;
  inc_t side_w_inc_r;
  logic side_valid;
  cc_event_t side_ev;
  cc_event_t side_q[$];

  always_ff @(posedge clk) begin
    side_x2_conn_r <= x_ev.conn;
    side_x2_inc_r  <= x_ev.inc;
    side_w_conn_r  <= side_x2_conn_r;
    side_w_inc_r   <= side_x2_inc_r;
    if (rst_n && side_valid) side_q.push_back(side_ev);
  end

  bmj_cc_side u_cc_side (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_valid (w_cong_we),
      .i_conn  (side_w_conn_r),
      .i_inc   (side_w_inc_r),
      .i_cong  (w_cong),
      .o_valid (side_valid),
      .o_conn  (side_ev.conn),
      .o_inc   (side_ev.inc),
      .o_result(side_ev.result)
  );

  // Bank model
  tmpl_t m_tmpl[N_MODEL];
  rxs_t  m_rxs [N_MODEL];
  cong_t m_cong[N_MODEL];
  txs_t  m_txs [N_MODEL];

  // What W produced for the last event
  typedef struct {
    bit place_v;
    place_cmd_t place;
    bit rxbuf_v;
    rxbuf_post_t rxbuf;
    bit tmr_v;
    tmr_cmd_t tmr;
    bit retire_v;
    retire_t retire;
    bit cpl_v;
    cpl_req_t cpl;
    bit ins_v;
    lookup_cmd_t ins;
    bit rx_sched_v;
    sched_msg_t rx_sched;
    bit release_v;
    release_t release_msg;
    bit rst_v;
    rst_req_t rst;
    bit seg_v;
    seg_cmd_t seg;
    bit ack_v;
    ack_req_t ack;
    bit tx_sched_v;
    sched_msg_t tx_sched;
    bit ackst_v;
    ack_state_t ackst;
    bit listen_v;
    listen_msg_t listen;
    bit tmpl_we;
    bit rxs_we;
    bit cong_we;
    bit txs_we;
  } result_t;

  result_t r;
  int errors = 0;
  string step = "";

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("TEST FAILED: [%s] %s", step, what);
      $fatal(1, "mismatch");
    end
  endtask

  task automatic check_eq(input longint got, input longint exp, input string what);
    if (got != exp) begin
      errors++;
      $display("TEST FAILED: [%s] %s: got %0d (0x%0h), expected %0d (0x%0h)", step, what, got, got,
               exp, exp);
      $fatal(1, "mismatch");
    end
  endtask

  // The segment sums and bank compares that bmj_ctx forms on the way to X1
  function automatic pipe_ev_t with_pre(input pipe_ev_t ev);
    pipe_ev_t p;
    int c;
    c = int'(ev.conn);
    p = ev;
    p.pre = rx_pre_bank(rx_pre_of(ev.rx.seg), ev.rx.seg, m_tmpl[c], m_rxs[c], m_txs[c]);
    return p;
  endfunction

  // One event through X1, X2 and W
  task automatic run(input pipe_ev_t ev, input bit stale = 1'b0, input bit squash = 1'b0);
    int c;
    c = int'(ev.conn);
    @(negedge clk);
    x_valid = 1'b1;
    x_ev = with_pre(ev);
    x_tmpl = m_tmpl[c];
    x_rxs = m_rxs[c];
    x_cong = m_cong[c];
    x_txs = m_txs[c];
    x_stale = stale;
    @(negedge clk);
    x_valid = 1'b0;
    x_ev = '0;
    @(negedge clk);
    w_squash = squash;
    #1;
    r.place_v = place_valid;
    r.place = place;
    r.rxbuf_v = rxbuf_valid;
    r.rxbuf = rxbuf;
    r.tmr_v = tmr_valid;
    r.tmr = tmr_cmd;
    r.retire_v = retire_valid;
    r.retire = retire;
    r.cpl_v = cpl_valid;
    r.cpl = cpl;
    r.ins_v = ins_valid;
    r.ins = ins_cmd;
    r.rx_sched_v = rx_sched_valid;
    r.rx_sched = rx_sched;
    r.release_v = release_valid;
    r.release_msg = release_req;
    r.rst_v = rst_valid;
    r.rst = rst_req;
    r.seg_v = seg_valid;
    r.seg = seg_cmd;
    r.ack_v = ack_valid;
    r.ack = ack_req;
    r.tx_sched_v = tx_sched_valid;
    r.tx_sched = tx_sched;
    r.ackst_v = ackst_valid;
    r.ackst = ackst;
    r.listen_v = listen_valid;
    r.listen = listen_msg;
    r.tmpl_we = w_tmpl_we;
    r.rxs_we = w_rxs_we;
    r.cong_we = w_cong_we;
    r.txs_we = w_txs_we;
    if (w_tmpl_we) m_tmpl[c] = w_tmpl;
    if (w_rxs_we) m_rxs[c] = w_rxs;
    if (w_cong_we) m_cong[c] = w_cong;
    if (w_txs_we) m_txs[c] = w_txs;
    check_ack_state(ev, stale, squash, r);
    @(posedge clk);
    #1;
    w_squash = 1'b0;
  endtask

  // Two events of different connections in consecutive cycles; the banks of
  // each are presented as the model holds them
  result_t r_first;

  task automatic run_pair(input pipe_ev_t ev_a, input pipe_ev_t ev_b);
    int a;
    int b;
    a = int'(ev_a.conn);
    b = int'(ev_b.conn);
    @(negedge clk);
    x_valid = 1'b1;
    x_ev = with_pre(ev_a);
    x_tmpl = m_tmpl[a];
    x_rxs = m_rxs[a];
    x_cong = m_cong[a];
    x_txs = m_txs[a];
    x_stale = 1'b0;
    @(negedge clk);
    x_ev   = with_pre(ev_b);
    x_tmpl = m_tmpl[b];
    x_rxs  = m_rxs[b];
    x_cong = m_cong[b];
    x_txs  = m_txs[b];
    @(negedge clk);
    x_valid = 1'b0;
    x_ev = '0;
    #1;
    r_first = '{default: 0};
    r_first.place_v = place_valid;
    r_first.place = place;
    r_first.ack_v = ack_valid;
    r_first.ack = ack_req;
    r_first.seg_v = seg_valid;
    r_first.seg = seg_cmd;
    r_first.ackst_v = ackst_valid;
    r_first.ackst = ackst;
    if (w_rxs_we) m_rxs[a] = w_rxs;
    if (w_txs_we) m_txs[a] = w_txs;
    if (w_cong_we) m_cong[a] = w_cong;
    check_ack_state(ev_a, 1'b0, 1'b0, r_first);
    @(negedge clk);
    #1;
    r = '{default: 0};
    r.place_v = place_valid;
    r.place = place;
    r.ack_v = ack_valid;
    r.ack = ack_req;
    r.seg_v = seg_valid;
    r.seg = seg_cmd;
    r.ackst_v = ackst_valid;
    r.ackst = ackst;
    if (w_rxs_we) m_rxs[b] = w_rxs;
    if (w_txs_we) m_txs[b] = w_txs;
    if (w_cong_we) m_cong[b] = w_cong;
    check_ack_state(ev_b, 1'b0, 1'b0, r);
  endtask

  // Event builders
  function automatic pipe_ev_t ev_offload(
      input int conn, input int qp, input seq_t snd_nxt, input seq_t rcv_nxt, input int snd_wnd,
      input seq_t ts_recent, input logic [3:0] sws, input logic [3:0] rws, input bit delack);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_HOST;
    ev.conn = conn_id_t'(conn);
    ev.host.op = OP_OFFLOAD;
    ev.host.qp = qp_id_t'(qp);
    ev.host.conn = conn_id_t'(conn);
    ev.host.alloc = 1'b1;
    ev.host.cookie = 64'hC0FF_EE00 + 64'(conn);
    ev.host.offload.tuple.local_ip = 128'h0A00_0001;
    ev.host.offload.tuple.remote_ip = 128'h0A00_0002 + 128'(conn);
    ev.host.offload.tuple.local_port = 16'd4420;
    ev.host.offload.tuple.remote_port = 16'd40000 + 16'(conn);
    ev.host.offload.remote_mac = 48'h02_00_00_00_00_02;
    ev.host.offload.ttl = 8'd64;
    ev.host.offload.mss = 16'd1460;
    ev.host.offload.snd_wscale = sws;
    ev.host.offload.rcv_wscale = rws;
    ev.host.offload.ts_ok = 1'b1;
    ev.host.offload.sack_ok = 1'b1;
    ev.host.offload.delack_en = delack;
    ev.host.offload.cc_algo = CC_NEWRENO;
    ev.host.offload.snd_nxt = snd_nxt;
    ev.host.offload.rcv_nxt = rcv_nxt;
    ev.host.offload.snd_wnd = snd_wnd;
    ev.host.offload.ts_recent = ts_recent;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_host(input int conn, input opcode_e op, input int len = 0,
                                       input bit silent = 1'b0);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_HOST;
    ev.conn = conn_id_t'(conn);
    ev.inc = m_tmpl[conn].inc;
    ev.host.op = op;
    ev.host.qp = m_tmpl[conn].qp;
    ev.host.conn = conn_id_t'(conn);
    ev.host.inc = m_tmpl[conn].inc;
    ev.host.cookie = 64'h1234_0000 + 64'(op);
    ev.host.addr = 64'h8000_0000 + 64'(len);
    ev.host.len = len;
    ev.host.silent = silent;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_seg(
      input int conn, input seq_t seq, input seq_t ack, input tcp_flags_t flags, input int wnd,
      input int len, input bit ts = 1'b1, input int tsval = 0, input int tsecr = 0);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_RX;
    ev.conn = conn_id_t'(conn);
    ev.inc = m_tmpl[conn].inc;
    ev.rx.hit = 1'b1;
    ev.rx.conn = conn_id_t'(conn);
    ev.rx.inc = m_tmpl[conn].inc;
    ev.rx.seg.slot = 5'd17;
    ev.rx.seg.stamp = 16'hBEE0 + 16'(len);
    ev.rx.seg.tuple.local_ip = 128'h0A00_0001;
    ev.rx.seg.tuple.remote_ip = 128'h0A00_0002 + 128'(conn);
    ev.rx.seg.tuple.local_port = 16'd4420;
    ev.rx.seg.tuple.remote_port = 16'd40000 + 16'(conn);
    ev.rx.seg.remote_mac = 48'h02_00_00_00_00_02;
    ev.rx.seg.seq = seq;
    ev.rx.seg.ack = ack;
    ev.rx.seg.flags = flags;
    ev.rx.seg.wnd = 16'(wnd);
    ev.rx.seg.payload_len = 16'(len);
    ev.rx.seg.payload_off = 11'd66;
    ev.rx.seg.opts.ts_present = ts;
    ev.rx.seg.opts.tsval = tsval;
    ev.rx.seg.opts.tsecr = tsecr;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_tx(
      input int conn, input seq_t queued_end, input bit fin_marked = 1'b0,
      input grant_kind_e kind = GRANT_DATA, input ctrl_bits_t ctrl = '0);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_TX;
    ev.conn = conn_id_t'(conn);
    ev.inc = m_tmpl[conn].inc;
    ev.tx.conn = conn_id_t'(conn);
    ev.tx.inc = m_tmpl[conn].inc;
    ev.tx.kind = kind;
    ev.tx.ctrl = ctrl;
    ev.tx.queued_end = queued_end;
    ev.tx.fin_marked = fin_marked;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_timer(input int conn, input tmr_which_e which,
                                        input logic [GEN_W-1:0] gen,
                                        input logic [TICK_W-1:0] deadline);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_TIMER;
    ev.conn = conn_id_t'(conn);
    ev.inc = m_tmpl[conn].inc;
    ev.tmr.which = which;
    ev.tmr.conn = conn_id_t'(conn);
    ev.tmr.inc = m_tmpl[conn].inc;
    ev.tmr.gen = gen;
    ev.tmr.deadline_us = deadline;
    return ev;
  endfunction

  localparam tcp_flags_t F_ACK = '{ack: 1'b1, default: 1'b0};
  localparam tcp_flags_t F_FIN_ACK = '{ack: 1'b1, fin: 1'b1, default: 1'b0};
  localparam tcp_flags_t F_RST = '{rst: 1'b1, default: 1'b0};
  localparam tcp_flags_t F_SYN = '{syn: 1'b1, default: 1'b0};

  // Reference rules, written from the specification
  function automatic longint unsigned mod32(input longint value);
    return longint'(value) & 64'hFFFF_FFFF;
  endfunction

  // Advertised window: free posted space >> scale, rounded down, and one unit
  // when less than a unit is free
  function automatic int exp_wnd(input seq_t posted, input seq_t rcv_nxt, input int ws);
    longint unsigned avail;
    longint unsigned unit_count;
    avail = mod32(longint'(posted) - longint'(rcv_nxt));
    if (avail >= 64'h8000_0000) avail = 0;
    unit_count = avail >> ws;
    if (unit_count == 0 && avail > 0) unit_count = 1;
    if (unit_count > 65535) unit_count = 65535;
    return int'(unit_count);
  endfunction

  // ACK state model: the last state the receive compute sent for each
  // connection. A message is due exactly when the ACK number, window field,
  // TSecr or ECE differs from it, or when the connection is allocated, and
  // each message bumps the version by one. Frames built in the same event
  // carry that state and version.
  ack_state_t m_acks[N_MODEL];
  bit m_acks_known[N_MODEL];
  int ack_messages = 0;

  task automatic check_ack_state(input pipe_ev_t ev, input bit stale, input bit squash,
                                 input result_t res);
    int c;
    int ws;
    bit alloc;
    bit changed;
    ack_state_t want;
    c = int'(ev.conn);
    ws = (m_tmpl[c].rcv_wscale > 14) ? 14 : int'(m_tmpl[c].rcv_wscale);
    alloc = !stale && !squash && ev.kind == EV_HOST && ev.host.alloc &&
        (ev.host.op == OP_OFFLOAD || ev.host.op == OP_CONNECT);
    want = m_acks[c];
    want.conn = conn_id_t'(c);
    want.inc = m_tmpl[c].inc;
    want.ack = m_rxs[c].rcv_nxt;
    want.wnd = 16'(exp_wnd(m_rxs[c].posted_edge, m_rxs[c].rcv_nxt, ws));
    want.tsecr = m_rxs[c].ts_recent;
    want.ece = 1'b0;
    want.hold = 1'b0;
    changed = !squash && (alloc || (m_acks_known[c] && (want.ack != m_acks[c].ack ||
        want.wnd != m_acks[c].wnd || want.tsecr != m_acks[c].tsecr)));
    if (changed) begin
      want.version = m_acks[c].version + 1'b1;
      check(res.ackst_v, "ACK state sent on a change");
      check(res.ackst == want, $sformatf("ACK state message %p, expected %p", res.ackst, want));
      m_acks[c] = want;
      m_acks_known[c] = 1;
      ack_messages++;
    end else begin
      check(!res.ackst_v, "no ACK state message without a change");
    end
    if (m_acks_known[c] && res.ack_v) begin
      check(res.ack.version == m_acks[c].version && res.ack.ack == m_acks[c].ack &&
            res.ack.wnd == m_acks[c].wnd && res.ack.tsecr == m_acks[c].tsecr,
            "ACK request carries the event's ACK state and version");
    end
    if (m_acks_known[c] && res.seg_v && !res.seg.flags.rst) begin
      check(res.seg.version == m_acks[c].version && res.seg.ack == m_acks[c].ack &&
            res.seg.wnd == m_acks[c].wnd && res.seg.tsecr == m_acks[c].tsecr,
            "segment carries the event's ACK state and version");
    end
  endtask

  function automatic longint unsigned lmin(input longint unsigned a, input longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic longint unsigned lmax(input longint unsigned a, input longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  localparam int MSS = 1460 - 12;
  localparam int RWS = 7;
  localparam int SWS = 2;

  seq_t rn;
  seq_t posted;
  seq_t right_edge;
  seq_t una;
  seq_t nxt;
  seq_t qend;
  int exp_w;
  longint unsigned exp_cwnd;
  longint unsigned exp_ssthresh;
  logic [GEN_W-1:0] gen;
  logic [TICK_W-1:0] deadline;
  seq_t fin_seq;
  string scenario;

  // ==========================================================================
  // Feature scenarios, selected with +test=NAME

  function automatic pipe_ev_t with_sack(input pipe_ev_t ev, input int count, input seq_t l0 = 0,
                                         input seq_t r0 = 0, input seq_t l1 = 0, input seq_t r1 = 0,
                                         input seq_t l2 = 0, input seq_t r2 = 0);
    ev.rx.seg.opts.sack_count = 3'(count);
    ev.rx.seg.opts.sack[0] = '{left: l0, right: r0};
    ev.rx.seg.opts.sack[1] = '{left: l1, right: r1};
    ev.rx.seg.opts.sack[2] = '{left: l2, right: r2};
    return ev;
  endfunction

  task automatic check_range(input seq_range_t got, input seq_t left, input seq_t right,
                             input string what);
    check_eq(got.left, left, {what, " left"});
    check_eq(got.right, right, {what, " right"});
  endtask

  // Out-of-order receive: held ranges, merging, the fifth range, filling holes
  // and the SACK option, with RCV.NXT wrapping past 2^32
  task automatic scenario_ooo();
    seq_t base;
    seq_t post_end;
    int   tsv;
    base = 32'hFFFF_F000;
    tsv  = 2000;
    run(ev_offload(3, 1, 32'h1000_0000, base, 65535, 32'd1000, 0, 0, 1'b0));
    run(ev_host(3, OP_POST_RECV, 20000));
    post_end = base + 20000;

    step = "first out-of-order segment";
    run(ev_seg(3, base + 2000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check(r.place_v && r.place.len == 1000, "held data is placed");
    check_eq(r.place.seq, seq_t'(base + 2000), "at its own sequence number");
    check_eq(r.place.frame_off, 66, "from the start of the payload");
    check_eq(r.place.rcv_nxt, base, "rcv_nxt does not move");
    check(r.ack_v && r.ack.dupack, "answered at once by a duplicate ACK");
    check(!r.ack.required, "a duplicate ACK for held data is not a required reply");
    check_eq(r.ack.ack, base, "acknowledging rcv_nxt");
    check_eq(r.ack.tsecr, 1000, "TS.Recent kept for a segment past the last ACK");
    check_eq(r.ack.sack_count, 1, "one SACK block");
    check_range(r.ack.sack[0], base + 2000, base + 3000, "block 0");
    check_eq(m_rxs[3].ooo_valid, 4'b0001, "one range held");

    step = "second range past 2^32";
    tsv++;
    run(ev_seg(3, base + 6000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check_eq(seq_t'(base + 6000), 32'h0000_0770, "range starts past the wrap");
    check(r.ack_v && r.ack.dupack && r.ack.sack_count == 2, "two blocks");
    check_range(r.ack.sack[0], base + 6000, base + 7000, "newest first");
    check_range(r.ack.sack[1], base + 2000, base + 3000, "older second");

    step = "adjacent segment merges";
    tsv++;
    run(ev_seg(3, base + 3000, 32'h1000_0000, F_ACK, 65535, 500, 1'b1, tsv, 0));
    check(r.place.len == 500 && r.place.seq == base + 3000, "placed");
    check_eq(r.ack.sack_count, 2, "still two blocks");
    check_range(r.ack.sack[0], base + 2000, base + 3500, "merged range moves to the front");
    check_range(r.ack.sack[1], base + 6000, base + 7000, "other range");

    step = "third and fourth ranges";
    tsv++;
    run(ev_seg(3, base + 9000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    tsv++;
    run(ev_seg(3, base + 12000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check_eq(m_rxs[3].ooo_valid, 4'b1111, "four ranges held");
    check_eq(r.ack.sack_count, 3, "three blocks fit beside timestamps");
    check_range(r.ack.sack[0], base + 12000, base + 13000, "block 0");
    check_range(r.ack.sack[1], base + 9000, base + 10000, "block 1");
    check_range(r.ack.sack[2], base + 2000, base + 3500, "block 2");
    check_range(m_rxs[3].ooo[3], base + 6000, base + 7000, "oldest range kept in the list");

    step = "fifth range dropped";
    tsv++;
    run(ev_seg(3, base + 15000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check(r.place_v && r.place.len == 0, "not placed");
    check(r.ack_v && r.ack.dupack, "still answered by a duplicate ACK");
    check_eq(r.ack.sack_count, 3, "blocks unchanged");
    check_range(r.ack.sack[0], base + 12000, base + 13000, "and not SACKed");
    check_eq(m_rxs[3].ooo_valid, 4'b1111, "list unchanged");
    check_range(m_rxs[3].ooo[3], base + 6000, base + 7000, "oldest range unchanged");

    step = "overlap placed once";
    tsv++;
    run(ev_seg(3, base + 6500, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check(r.place.seq == base + 7000 && r.place.len == 500, "only the bytes past the held range");
    check_eq(r.place.frame_off, 66 + 500, "frame offset past the held bytes");
    check_range(r.ack.sack[0], base + 6000, base + 7500, "range grown and moved first");
    check_range(r.ack.sack[1], base + 12000, base + 13000, "block 1");
    check_range(r.ack.sack[2], base + 9000, base + 10000, "block 2");

    step = "held bytes sent again";
    tsv++;
    run(ev_seg(3, base + 6000, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check(r.place_v && r.place.len == 0, "nothing placed twice");
    check(r.ack_v && r.ack.dupack, "answered by a duplicate ACK");
    check_range(r.ack.sack[0], base + 6000, base + 7500, "held range unchanged");
    check_eq(m_rxs[3].ooo_valid, 4'b1111, "list unchanged");

    step = "segment joins two ranges";
    tsv++;
    run(ev_seg(3, base + 7500, 32'h1000_0000, F_ACK, 65535, 1500, 1'b1, tsv, 0));
    check_eq(m_rxs[3].ooo_valid, 4'b0111, "three ranges left");
    check_range(r.ack.sack[0], base + 6000, base + 10000, "joined");
    check_range(r.ack.sack[1], base + 12000, base + 13000, "block 1");
    check_range(r.ack.sack[2], base + 2000, base + 3500, "block 2");

    step = "hole at rcv_nxt filled";
    tsv++;
    run(ev_seg(3, base, 32'h1000_0000, F_ACK, 65535, 2000, 1'b1, tsv, 0));
    check(r.place.seq == base && r.place.len == 2000, "in-order part placed");
    check_eq(r.place.rcv_nxt, seq_t'(base + 3500), "rcv_nxt jumps over the held range");
    check_eq(m_rxs[3].rcv_nxt, seq_t'(base + 3500), "context rcv_nxt");
    check(r.ack_v && !r.ack.dupack, "ACK at once for a filled hole");
    check_eq(r.ack.ack, seq_t'(base + 3500), "ACK number");
    check_eq(r.ack.tsecr, tsv, "TS.Recent taken from the in-order segment");
    check_eq(r.ack.wnd, 20000 - 3500, "window from the posted space");
    check_eq(r.ack.sack_count, 2, "two blocks left");
    check_range(r.ack.sack[0], base + 6000, base + 10000, "order kept");
    check_range(r.ack.sack[1], base + 12000, base + 13000, "order kept");

    step = "second hole filled past 2^32";
    tsv++;
    run(ev_seg(3, base + 3500, 32'h1000_0000, F_ACK, 65535, 3000, 1'b1, tsv, 0));
    check(r.place.seq == base + 3500 && r.place.len == 3000, "placed whole over the held range");
    check_eq(r.place.rcv_nxt, seq_t'(base + 10000), "rcv_nxt jumps");
    check_eq(r.place.rcv_nxt, 32'h0000_1710, "and wraps");
    check_eq(r.ack.sack_count, 1, "one block left");
    check_range(r.ack.sack[0], base + 12000, base + 13000, "block 0");

    // Held bytes are written again with the same data, and the bytes past the range are kept
    step = "in-order segment covers a range";
    tsv++;
    run(ev_seg(3, base + 10000, 32'h1000_0000, F_ACK, 65535, 3500, 1'b1, tsv, 0));
    check(r.place.seq == base + 10000 && r.place.len == 3500, "placed whole");
    check_eq(r.place.rcv_nxt, seq_t'(base + 13500), "rcv_nxt at the end of the segment");
    check_eq(m_rxs[3].ooo_valid, 4'b0000, "list empty");
    check(r.ack_v && !r.ack.dupack && r.ack.sack_count == 0, "no SACK option");

    step = "held segment trimmed at the posted edge";
    tsv++;
    run(ev_seg(3, post_end - 500, 32'h1000_0000, F_ACK, 65535, 1000, 1'b1, tsv, 0));
    check(r.place.seq == post_end - 500 && r.place.len == 500, "trimmed to the posted space");
    check_range(r.ack.sack[0], post_end - 500, post_end, "range ends at the posted edge");
    tsv++;
    run(ev_seg(3, post_end, 32'h1000_0000, F_ACK, 65535, 100, 1'b1, tsv, 0));
    check(r.place.len == 0 && r.ack.dupack, "nothing past the posted edge");

    // Without timestamps four blocks fit; without SACK none is sent
    step = "four blocks without timestamps";
    begin
      pipe_ev_t ev;
      ev = ev_offload(6, 1, 32'h2000, 32'h0, 65535, 32'd0, 0, 0, 1'b0);
      ev.host.offload.ts_ok = 1'b0;
      run(ev);
      run(ev_host(6, OP_POST_RECV, 20000));
      for (int k = 1; k <= 4; k++) begin
        run(ev_seg(6, 32'(k * 2000), 32'h2000, F_ACK, 65535, 100, 1'b0));
      end
      check_eq(r.ack.sack_count, 4, "four blocks");
      for (int k = 0; k < 4; k++) begin
        check_range(r.ack.sack[k], 32'((4 - k) * 2000), 32'((4 - k) * 2000 + 100), "block");
      end
      ev = ev_offload(7, 1, 32'h2000, 32'h0, 65535, 32'd0, 0, 0, 1'b0);
      ev.host.offload.sack_ok = 1'b0;
      run(ev);
      run(ev_host(7, OP_POST_RECV, 20000));
      run(ev_seg(7, 32'd2000, 32'h2000, F_ACK, 65535, 100, 1'b1, 5, 0));
      check(r.ack_v && r.ack.dupack && r.ack.sack_count == 0, "no SACK without sack_ok");
      check(r.place.len == 100 && m_rxs[7].ooo_valid == 4'b0001, "data still held");

      // A segment that runs into a held range from below places only its new bytes
      run(ev_seg(7, 32'd1950, 32'h2000, F_ACK, 65535, 100, 1'b1, 6, 0));
      check(r.place.seq == 32'd1950 && r.place.len == 50, "placed up to the held range");
      check(m_rxs[7].ooo_valid == 4'b0001 && m_rxs[7].ooo[0].left == 32'd1950 &&
            m_rxs[7].ooo[0].right == 32'd2100, "held range grown downwards");
    end

    // A peer that has sent up to the advertised edge over a hole sends its
    // ACKs there. Such a segment is taken for its ACK and window, while one
    // past the edge or one carrying data at the edge is refused.
    step = "pure ACK at the right edge";
    begin
      seq_t win_end;
      check(r.ack_v && r.ack.ack == 32'd0, "edge taken from the last ACK sent");
      win_end = r.ack.ack + seq_t'(r.ack.wnd);
      run(ev_seg(7, win_end, 32'h2000, F_ACK, 30000, 0, 1'b1, 7, 0));
      check(!r.ack_v, "taken without an answer");
      check_eq(m_rxs[7].snd_wnd, 30000, "its window taken");
      check_eq(m_rxs[7].rcv_nxt, 32'd0, "RCV.NXT kept");
      check_eq(m_rxs[7].ooo_valid, 4'b0001, "held range kept");

      step = "pure ACK past the right edge";
      run(ev_seg(7, win_end + 1, 32'h2000, F_ACK, 40000, 0, 1'b1, 8, 0));
      check(r.ack_v && r.ack.dupack && r.ack.ack == 32'd0, "answered by an ACK");
      check_eq(m_rxs[7].snd_wnd, 30000, "window kept");

      step = "data at the right edge";
      run(ev_seg(7, win_end, 32'h2000, F_ACK, 40000, 100, 1'b1, 9, 0));
      check(r.ack_v && r.ack.dupack && r.ack.ack == 32'd0, "answered by an ACK");
      check(!r.place_v || r.place.len == 0, "nothing placed");
      check_eq(m_rxs[7].snd_wnd, 30000, "window kept");
      check_eq(m_rxs[7].ooo_valid, 4'b0001, "nothing held");
    end

    // With window scaling the rounded-down field lets the edge fall back by
    // less than a unit. Segments up to one unit past the current edge are
    // taken, because the peer may have sent up to the older edge.
    step = "edge falls back by less than a unit";
    begin
      seq_t old_edge;
      seq_t new_edge;
      int   unit;
      unit = 1 << RWS;
      run(ev_offload(8, 1, 32'h2000, 32'h0, 65535, 32'd0, 0, RWS, 1'b0));
      run(ev_host(8, OP_POST_RECV, 20000));
      run(ev_seg(8, 32'd0, 32'h2000, F_ACK, 30000, 28, 1'b1, 10, 0));
      check(r.ack_v && r.ack.ack == 32'd28, "in-order data acknowledged");
      check_eq(r.ack.wnd, exp_wnd(32'd20000, 32'd28, RWS), "window field");
      old_edge = r.ack.ack + (seq_t'(r.ack.wnd) << RWS);
      run(ev_seg(8, 32'd28, 32'h2000, F_ACK, 30000, 100, 1'b1, 10, 0));
      check(r.ack_v && r.ack.ack == 32'd128, "in-order data acknowledged");
      check_eq(r.ack.wnd, exp_wnd(32'd20000, 32'd128, RWS), "window field");
      new_edge = r.ack.ack + (seq_t'(r.ack.wnd) << RWS);
      check(seq_lt(new_edge, old_edge) && seq_lt(old_edge, new_edge + unit),
            "edge moved back by less than a unit");
      check(seq_lt(new_edge + 10, 32'd20000), "posted space behind the older edge");

      step = "pure ACK past the edge inside the older one";
      run(ev_seg(8, new_edge + 1, 32'h2000, F_ACK, 31000, 0, 1'b1, 11, 0));
      check(!r.ack_v, "taken without an answer");
      check_eq(m_rxs[8].snd_wnd, 31000, "its window taken");
      check_eq(m_rxs[8].rcv_nxt, 32'd128, "RCV.NXT kept");

      step = "data past the edge inside the older one";
      run(ev_seg(8, new_edge + 1, 32'h2000, F_ACK, 32000, 10, 1'b1, 12, 0));
      check(r.place_v && r.place.len == 10, "held data is placed");
      check_eq(r.place.seq, seq_t'(new_edge + 1), "at its own sequence number");
      check(r.ack_v && r.ack.dupack && !r.ack.required, "answered by a duplicate ACK");
      check_eq(m_rxs[8].ooo_valid, 4'b0001, "one range held");
      check_eq(m_rxs[8].snd_wnd, 32000, "its window taken");

      step = "pure ACK a unit past the edge";
      run(ev_seg(8, new_edge + unit, 32'h2000, F_ACK, 33000, 0, 1'b1, 13, 0));
      check(r.ack_v && r.ack.required && r.ack.ack == 32'd128, "answered by a required ACK");
      check_eq(m_rxs[8].snd_wnd, 32000, "window kept");

      step = "data inside the unit but past the posted space";
      run(ev_seg(8, new_edge + unit - 1, 32'h2000, F_ACK, 33000, 1, 1'b1, 14, 0));
      check(r.ack_v && r.ack.required && r.ack.ack == 32'd128, "answered by a required ACK");
      check(!r.place_v || r.place.len == 0, "nothing placed");
      check_eq(m_rxs[8].snd_wnd, 32000, "window kept");

      // Less than a unit of posted space still gives one unit, and once that
      // space is filled the closed window's edge lies below what the peer sent
      step = "closed window below the one-unit minimum";
      run(ev_offload(9, 1, 32'h2000, 32'h0, 65535, 32'd0, 0, RWS, 1'b0));
      run(ev_host(9, OP_POST_RECV, 100));
      run(ev_seg(9, 32'd0, 32'h2000, F_ACK, 30000, 60, 1'b1, 10, 0));
      check(r.ack_v && r.ack.ack == 32'd60, "in-order data acknowledged");
      check_eq(r.ack.wnd, 1, "one unit for 40 bytes free");
      run(ev_seg(9, 32'd60, 32'h2000, F_ACK, 30000, unit, 1'b1, 11, 0));
      check(r.ack_v && r.ack.ack == 32'd100, "trimmed to the posted space");
      check_eq(r.ack.wnd, 0, "window closed");

      step = "pure ACK inside the older edge of a closed window";
      run(ev_seg(9, 32'd60 + unit, 32'h2000, F_ACK, 31000, 0, 1'b1, 12, 0));
      check(!r.ack_v, "taken without an answer");
      check_eq(m_rxs[9].snd_wnd, 31000, "its window taken");
      check_eq(m_rxs[9].rcv_nxt, 32'd100, "RCV.NXT kept");

      step = "pure ACK a unit past a closed window";
      run(ev_seg(9, 32'd100 + unit, 32'h2000, F_ACK, 32000, 0, 1'b1, 13, 0));
      check(r.ack_v && r.ack.required && r.ack.ack == 32'd100, "answered by a required ACK");
      check_eq(m_rxs[9].snd_wnd, 31000, "window kept");
    end
  endtask

  // Send-side scoreboard and hole choice (RFC 6675), SND.UNA near 2^32.
  // Segments 0, 2 and 5 of ten are lost.
  task automatic scenario_sack();
    seq_t u;
    seq_t q;
    int tsv;
    longint unsigned ssthresh_exp;
    longint unsigned cwnd_exp;
    u   = 32'hFFFF_F800;
    q   = u + 20000;
    tsv = 100;
    run(ev_offload(2, 1, u, 32'h100, 60000, 32'd50, 0, 0, 1'b0));
    for (int i = 0; i < 10; i++) begin
      run(ev_tx(2, q));
      check(r.seg_v && r.seg.seq == u + 32'(i * MSS) && r.seg.len == MSS, "flight of ten");
    end
    check_eq(m_txs[2].snd_nxt, seq_t'(u + 10 * MSS), "snd_nxt wrapped");
    run(ev_tx(2, q));
    check(!r.seg_v, "cwnd full");

    step = "SACK blocks fill the scoreboard";
    tsv++;
    run(with_sack(ev_seg(2, 32'h100, u, F_ACK, 60000, 0, 1'b1, tsv, 0), 1, u + MSS, u + 2 * MSS));
    check_eq(m_rxs[2].dupacks, 1, "duplicate ACK");
    check_eq(m_rxs[2].sacked_valid, 4'b0001, "one range");
    check_range(m_rxs[2].sacked[0], u + MSS, u + 2 * MSS, "range 0");
    tsv++;
    run(with_sack(
        ev_seg(
            2, 32'h100, u, F_ACK, 60000, 0, 1'b1, tsv, 0
        ),
        2,
        u + 3 * MSS,
        u + 5 * MSS,
        u + MSS,
        u + 2 * MSS
        ));
    check_eq(m_rxs[2].sacked_valid, 4'b0011, "two ranges");
    check_range(m_rxs[2].sacked[0], u + 3 * MSS, u + 5 * MSS, "peer's first block first");
    tsv++;
    run(with_sack(
        ev_seg(
            2, 32'h100, u, F_ACK, 60000, 0, 1'b1, tsv, 0
        ),
        3,
        u + 6 * MSS,
        u + 7 * MSS,
        u + 3 * MSS,
        u + 5 * MSS,
        u + MSS,
        u + 2 * MSS
        ));
    check(m_rxs[2].in_recovery && r.rx_sched_v && r.rx_sched.op == SM_RTX, "fast retransmit");
    check_eq(m_rxs[2].sacked_valid, 4'b0111, "three ranges");
    check_range(m_rxs[2].sacked[0], u + 6 * MSS, u + 7 * MSS, "range 0");
    check_range(m_rxs[2].sacked[1], u + 3 * MSS, u + 5 * MSS, "range 1");
    check_range(m_rxs[2].sacked[2], u + MSS, u + 2 * MSS, "range 2");
    // RFC 6675: cwnd = ssthresh at entry, and pipe does the accounting
    ssthresh_exp = 10 * MSS / 2;
    cwnd_exp = ssthresh_exp;
    check_eq(m_cong[2].cwnd, cwnd_exp, "cwnd = ssthresh");

    step = "first hole";
    run(ev_tx(2, q));
    check(r.seg_v && r.seg.seq == u && r.seg.len == MSS, "segment 0 resent whatever pipe is");
    check_eq(m_txs[2].rtx_next, seq_t'(u + MSS), "frontier");
    check_eq(m_txs[2].snd_nxt, seq_t'(u + 10 * MSS), "snd_nxt kept");
    check(!m_txs[2].sack_entry, "first segment done");

    // Holes 0 and 2 are lost, 5 is not: pipe = 10 - 4 SACKed - 2 lost + 1
    // below the frontier = 5 MSS, which fills cwnd
    step = "pipe holds the second hole";
    run(ev_tx(2, q));
    check(!r.seg_v && r.tx_sched.op == SM_INELIGIBLE, "cwnd - pipe below one SMSS");

    step = "more duplicate ACKs shrink pipe";
    for (int i = 0; i < 3; i++) begin
      tsv++;
      run(with_sack(
          ev_seg(
              2, 32'h100, u, F_ACK, 60000, 0, 1'b1, tsv, 0
          ),
          3,
          u + 6 * MSS,
          u + 10 * MSS,
          u + 3 * MSS,
          u + 5 * MSS,
          u + MSS,
          u + 2 * MSS
          ));
      check(r.rx_sched_v && r.rx_sched.op == SM_RTX, "retransmission work reported");
    end
    check_eq(m_cong[2].cwnd, cwnd_exp, "no inflation with SACK");
    check_range(m_rxs[2].sacked[0], u + 6 * MSS, u + 10 * MSS, "grown range replaces the old");
    check(r.rx_sched.snd_limit == mod32(longint'(u) + cwnd_exp), "limit");
    check(m_rxs[2].sack_sum.lost_valid && m_rxs[2].sack_sum.lost_edge == u + 6 * MSS,
          "holes 0, 2 and 5 lost");
    check_eq(m_rxs[2].sack_sum.lost_bytes, 3 * MSS, "lost bytes");
    check_eq(m_rxs[2].sack_sum.sacked_bytes, 7 * MSS, "SACKed bytes");

    // Pipe = 10 - 7 - 3 + 1 = 1 MSS, then 2 after the first resend
    step = "lost holes in order";
    run(ev_tx(2, q));
    check(r.seg_v && r.seg.seq == u + 2 * MSS && r.seg.len == MSS, "segment 2 resent");
    check_eq(m_txs[2].rtx_next, seq_t'(u + 3 * MSS), "frontier");
    run(ev_tx(2, q));
    check(r.seg_v && r.seg.seq == u + 5 * MSS && r.seg.len == MSS, "segment 5 resent");
    check_eq(m_txs[2].snd_nxt, seq_t'(u + 10 * MSS), "no new data");
    run(ev_tx(2, q));
    check(!r.seg_v && r.tx_sched.op == SM_INELIGIBLE,
          "new data held by the send limit, and no rescue before SND.UNA moves");

    step = "partial ACK keeps the epoch";
    tsv++;
    run(with_sack(
        ev_seg(
            2, 32'h100, u + 2 * MSS, F_ACK, 60000, 0, 1'b1, tsv, 0
        ),
        2,
        u + 6 * MSS,
        u + 10 * MSS,
        u + 3 * MSS,
        u + 5 * MSS
        ));
    check(r.retire_v && r.retire.snd_una == u + 2 * MSS, "retire");
    check_eq(m_rxs[2].epoch, 1, "no new epoch with a scoreboard");
    check(m_rxs[2].in_recovery, "still in recovery");
    check_eq(m_rxs[2].sacked_valid, 4'b0011, "range below snd_una gone");
    check_eq(m_cong[2].cwnd, cwnd_exp, "cwnd kept through a SACK recovery (RFC 6675)");
    check(r.rx_sched_v && r.rx_sched.op == SM_RTX, "pipe shrank, so retransmission work");
    run(ev_tx(2, q));
    check(!r.seg_v && r.tx_sched.op == SM_INELIGIBLE, "no hole left and the top is SACKed");

    step = "full ACK";
    tsv++;
    run(ev_seg(2, 32'h100, u + 10 * MSS, F_ACK, 60000, 0, 1'b1, tsv, 0));
    check(!m_rxs[2].in_recovery, "recovery over");
    check_eq(m_cong[2].cwnd, ssthresh_exp, "cwnd = ssthresh");
    check_eq(m_rxs[2].sacked_valid, 4'b0000, "scoreboard empty");
    check(r.tmr_v && r.tmr.op == TMR_CANCEL, "RTX cancelled");
  endtask

  // A duplicate ACK starts a SACK recovery when its own scoreboard makes
  // SND.UNA lost (RFC 6675 section 5), by bytes or by ranges
  task automatic sack_entry_case(input int conn, input int variant);
    seq_t u;
    seq_t q;
    longint unsigned ssthresh_exp;
    logic [EPOCH_W-1:0] epoch0;
    pipe_ev_t ev;
    u = 32'hFFFF_FC00 + 32'(conn) * 32'h0010_0000;
    q = u + 40 * MSS;
    step = $sformatf("SACK entry %0d", variant);
    run(ev_offload(conn, 1, u, 32'h100, 60000, 32'd50, 0, 0, 1'b0));
    for (int i = 0; i < 10; i++) run(ev_tx(conn, q));
    check_eq(m_txs[conn].snd_nxt, seq_t'(u + 10 * MSS), "flight of ten");
    epoch0 = m_rxs[conn].epoch;
    ssthresh_exp = lmax(10 * MSS / 2, 2 * MSS);
    case (variant)
      // 3 SMSS SACKed, more than (DupThresh - 1) SMSS
      0: ev = with_sack(ev_seg(conn, 32'h100, u, F_ACK, 60000, 0, 1'b1, 100, 0), 1, u + MSS, u + 4 * MSS);
      // three ranges of 100 bytes, DupThresh ranges above SND.UNA
      1: ev = with_sack(ev_seg(conn, 32'h100, u, F_ACK, 60000, 0, 1'b1, 100, 0), 3, u + 5 * MSS,
                        u + 5 * MSS + 100, u + 3 * MSS, u + 3 * MSS + 100, u + MSS, u + MSS + 100);
      // 2 SMSS in one range is not enough
      default: ev = with_sack(ev_seg(conn, 32'h100, u, F_ACK, 60000, 0, 1'b1, 100, 0), 1, u + MSS,
                              u + 3 * MSS);
    endcase
    run(ev);
    check_eq(m_rxs[conn].dupacks, 1, "first duplicate ACK");
    if (variant == 2) begin
      check(!m_rxs[conn].in_recovery && !m_rxs[conn].recover_valid, "SND.UNA not lost yet");
      check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT, "limited transmit");
      check_eq(r.rx_sched.snd_limit, mod32(longint'(u) + 11 * MSS), "one SMSS past cwnd");
      check(!r.tmr_v, "no timer command");
      run(ev_tx(conn, q));
      check(r.seg_v && r.seg.seq == u + 10 * MSS, "limited transmit sends new data");
      // A second block brings the SACKed bytes to 3 SMSS
      ev = with_sack(ev_seg(conn, 32'h100, u, F_ACK, 60000, 0, 1'b1, 101, 0), 2, u + 4 * MSS,
                     u + 5 * MSS, u + MSS, u + 3 * MSS);
      run(ev);
      check_eq(m_rxs[conn].dupacks, 2, "second duplicate ACK");
      ssthresh_exp = lmax(11 * MSS / 2, 2 * MSS);
    end
    check(m_rxs[conn].in_recovery && m_rxs[conn].recover_valid, "recovery started by this ACK");
    check_eq(m_rxs[conn].recover, m_txs[conn].snd_nxt, "recovery point at SND.NXT");
    check_eq(m_rxs[conn].epoch, epoch0 + 1'b1, "new epoch");
    check(r.rx_sched_v && r.rx_sched.op == SM_RTX && r.rx_sched.epoch == epoch0 + 1'b1,
          "retransmission work in the new epoch");
    check_eq(m_cong[conn].ssthresh, ssthresh_exp, "ssthresh = max(FlightSize / 2, 2 SMSS)");
    check_eq(m_cong[conn].cwnd, ssthresh_exp, "cwnd = ssthresh at entry");
    check_eq(r.rx_sched.snd_limit, mod32(longint'(u) + ssthresh_exp), "no limited transmit in recovery");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.which == TMR_PROTO, "retransmission timer armed");
    check_eq(r.tmr.deadline_us, now_us + m_cong[conn].rto_us, "with RTO");
    check(m_rxs[conn].ptimer_armed && m_rxs[conn].ptimer_kind == PT_RTX &&
          m_rxs[conn].ptimer_gen == r.tmr.gen, "timer record");
    run(ev_tx(conn, q));
    check(r.seg_v && r.seg.seq == u && r.seg.len == MSS, "SND.UNA sent first");
  endtask

  task automatic scenario_sack_entry();
    for (int v = 0; v <= 2; v++) sack_entry_case(v + 3, v);
  endtask

  // Persist timer: arm at a zero window, probe at SND.UNA - 1 with backoff,
  // cancel when the window opens
  task automatic scenario_persist();
    seq_t u;
    seq_t q;
    logic [GEN_W-1:0] g;
    logic [TICK_W-1:0] d;
    u = 32'hFFFF_FFF0;
    q = u + 5000;
    run(ev_offload(8, 1, u, 32'h5000, 3000, 32'd50, 0, 0, 1'b0));
    run(ev_tx(8, q));
    run(ev_tx(8, q));
    run(ev_tx(8, q));
    check_eq(r.seg.len, 3000 - 2 * MSS, "window-limited tail");
    check_eq(m_txs[8].snd_nxt, seq_t'(u + 3000), "snd_nxt past 2^32");

    step = "zero window arms persist";
    g = m_rxs[8].ptimer_gen;
    run(ev_seg(8, 32'h5000, u + 3000, F_ACK, 0, 0, 1'b1, 60, 0));
    check_eq(m_rxs[8].snd_wnd, 0, "zero window");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.which == TMR_PROTO, "persist armed");
    check_eq(r.tmr.gen, 4'(g + 1), "generation bumped");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 1_000_000), "first interval is the RTO");
    check(m_rxs[8].ptimer_armed && m_rxs[8].ptimer_kind == PT_PERSIST, "recorded");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;
    run(ev_tx(8, q));
    check(!r.seg_v && !r.tmr_v, "blocked, persist left running");

    step   = "first probe";
    now_us = d;
    run(ev_timer(8, TMR_PROTO, g, d));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.probe, "probe requested");
    check(!r.tmr_v && !m_rxs[8].ptimer_armed, "no rearm before the probe goes");
    check_eq(m_rxs[8].persist_shift, 1, "backoff");
    run(ev_tx(8, q, 1'b0, GRANT_CTRL, '{probe: 1'b1, default: '0}));
    check(r.seg_v && r.seg.len == 0 && r.seg.seq == u + 3000 - 1, "probe at snd_una - 1");
    check(r.seg.flags.ack && !r.seg.flags.rst, "probe flags");
    check(r.tx_sched_v && r.tx_sched.op == SM_LIMIT && r.tx_sched.ctrl.probe, "probe built");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.gen == 4'(g + 1), "rearmed");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 2_000_000), "twice the interval");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;
    run(ev_seg(8, 32'h5000, u + 3000, F_ACK, 0, 0, 1'b1, 61, 0));
    check(!r.tmr_v && m_rxs[8].ptimer_armed, "answer to the probe leaves the timer");

    step   = "second probe";
    now_us = d;
    run(ev_timer(8, TMR_PROTO, g, d));
    check(r.rx_sched_v && r.rx_sched.ctrl.probe, "probe requested");
    run(ev_tx(8, q, 1'b0, GRANT_CTRL, '{probe: 1'b1, default: '0}));
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 4_000_000), "four times the interval");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;

    step = "window opens";
    run(ev_seg(8, 32'h5000, u + 3000, F_ACK, 2000, 0, 1'b1, 62, 0));
    check(r.tmr_v && r.tmr.op == TMR_CANCEL && r.tmr.which == TMR_PROTO, "persist cancelled");
    check_eq(r.tmr.gen, g, "cancel names the armed record");
    check(!m_rxs[8].ptimer_armed && m_rxs[8].persist_shift == 0, "context cleared");
    check(r.rx_sched_v && r.rx_sched.snd_limit == u + 3000 + 2000, "limit");
    run(ev_tx(8, q));
    check(r.seg_v && r.seg.seq == u + 3000 && r.seg.len == MSS, "data flows");
    check(r.tmr_v && r.tmr.op == TMR_ARM && m_rxs[8].ptimer_kind == PT_RTX, "RTX armed");
    run(ev_timer(8, TMR_PROTO, g, d));
    check(!r.rx_sched_v && !r.seg_v, "old persist expiry discarded");
  endtask

  // Keepalive: idle expiry, probe at SND.UNA - 1, an answer restarts the
  // idle time, and unanswered probes close the connection with a RST
  task automatic scenario_keepalive();
    seq_t u;
    logic [GEN_W-1:0] g;
    logic [TICK_W-1:0] d;
    logic [TICK_W-1:0] answered;
    pipe_ev_t offload;
    u = 32'hFFFF_FFFE;
    cfg.keepalive_us = 32'd5000;
    cfg.keepalive_intvl_us = 32'd1000;
    cfg.keepalive_probes = 4'd2;
    now_us = 32'd2_000_000;

    step = "offload arms the keepalive";
    offload = ev_offload(11, 1, u, 32'h9000, 3000, 32'd50, 0, 0, 1'b0);
    offload.host.offload.keepalive = 1'b1;
    run(offload);
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.which == TMR_PROTO, "armed");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 5000), "idle time");
    check(m_rxs[11].ptimer_kind == PT_KEEPALIVE, "keepalive kind");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;

    step   = "idle expiry sends a probe";
    now_us = d;
    run(ev_timer(11, TMR_PROTO, g, d));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.probe, "probe requested");
    check_eq(m_rxs[11].keepalive_sent, 1, "counted");
    check(r.tmr_v && r.tmr.op == TMR_ARM, "rearmed");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 1000), "probe interval");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;
    run(ev_tx(11, u, 1'b0, GRANT_CTRL, '{probe: 1'b1, default: '0}));
    check(r.seg_v && r.seg.len == 0 && r.seg.seq == u - 1, "probe at snd_una - 1");
    check(!r.tmr_v, "the probe arms nothing");

    step = "an answer restarts the idle time";
    now_us = now_us + 300;
    answered = now_us;
    run(ev_seg(11, 32'h9000, u, F_ACK, 3000, 0, 1'b1, 70, 0));
    check(!r.tmr_v && m_rxs[11].ptimer_armed, "timer left running");
    check_eq(m_rxs[11].keepalive_sent, 0, "count cleared");
    now_us = d;
    run(ev_timer(11, TMR_PROTO, g, d));
    check(!r.rx_sched_v, "no probe after an answer");
    check(r.tmr_v && r.tmr.op == TMR_ARM, "rearmed");
    check_eq(r.tmr.deadline_us, TICK_W'(answered + 5000), "idle time from the answer");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;

    step = "unanswered probes close the connection";
    for (int p = 1; p <= 2; p++) begin
      now_us = d;
      run(ev_timer(11, TMR_PROTO, g, d));
      check(r.rx_sched_v && r.rx_sched.ctrl.probe, "probe requested");
      check_eq(m_rxs[11].keepalive_sent, p, "counted");
      g = r.tmr.gen;
      d = r.tmr.deadline_us;
    end
    now_us = d;
    run(ev_timer(11, TMR_PROTO, g, d));
    check(r.cpl_v && r.cpl.kind == CQ_STATE && r.cpl.status == ST_TIMEOUT, "TIMEOUT");
    check(r.release_v, "released");
    check(r.seg_v && r.seg.flags.rst && r.seg.seq == u, "RST sent");
    check_eq(m_rxs[11].state, TCP_CLOSED, "closed");
    cfg.keepalive_us = '0;
  endtask

  // TIME_WAIT restarts on a retransmitted FIN, RCV.NXT wrapping to zero
  task automatic scenario_time_wait();
    seq_t u;
    seq_t n;
    logic [GEN_W-1:0] g;
    logic [TICK_W-1:0] d;
    u = 32'h7000;
    n = 32'hFFFF_FF9C;
    run(ev_offload(10, 1, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(10, OP_POST_RECV, 1000));
    run(ev_host(10, OP_CLOSE));
    run(ev_tx(10, u + 1, 1'b1));
    check(r.seg_v && r.seg.flags.fin && r.seg.seq == u, "our FIN");
    run(ev_seg(10, n, u + 1, F_ACK, 5000, 0, 1'b1, 20, 0));
    check_eq(m_rxs[10].state, TCP_FIN_WAIT_2, "FIN_WAIT_2");
    run(ev_seg(10, n, u + 1, F_ACK, 5000, 100, 1'b1, 21, 0));
    check_eq(m_rxs[10].rcv_nxt, 32'h0, "data up to 2^32");

    step = "peer FIN";
    run(ev_seg(10, 32'h0, u + 1, F_FIN_ACK, 5000, 0, 1'b1, 22, 0));
    check_eq(m_rxs[10].state, TCP_TIME_WAIT, "TIME_WAIT");
    check_eq(m_rxs[10].rcv_nxt, 32'h1, "FIN takes one sequence number");
    check(r.tmr_v && r.tmr.op == TMR_ARM, "2 MSL timer");
    g = r.tmr.gen;
    d = r.tmr.deadline_us;
    check_eq(d, TICK_W'(now_us + 60_000_000), "deadline");

    step   = "retransmitted FIN";
    now_us = now_us + 5_000_000;
    run(ev_seg(10, 32'h0, u + 1, F_FIN_ACK, 5000, 0, 1'b1, 23, 0));
    check(r.ack_v && r.ack.ack == 32'h1, "acknowledged again");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.gen == 4'(g + 1), "timer restarted");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 60_000_000), "full 2 MSL from now");
    check_eq(m_rxs[10].state, TCP_TIME_WAIT, "still TIME_WAIT");
    run(ev_seg(10, 32'h0, u + 1, F_FIN_ACK, 5000, 0, 1'b1, 5, 0));
    check(r.ack_v && !r.tmr_v, "a FIN failing PAWS is acknowledged but restarts nothing");

    step = "old expiry";
    run(ev_timer(10, TMR_PROTO, g, d));
    check(!r.release_v && m_rxs[10].state == TCP_TIME_WAIT, "discarded");
    g = m_rxs[10].ptimer_gen;
    d = m_rxs[10].ptimer_deadline;
    run(ev_timer(10, TMR_PROTO, g, d));
    check(r.release_v && m_rxs[10].state == TCP_CLOSED, "closed at the restarted deadline");
  endtask

  // SYN without ACK in TIME_WAIT (RFC 6191 section 2, and the TIME_WAIT
  // rows of the connection states in the interface specification). The
  // expected verdicts are worked out here from RCV.NXT and TS.Recent.
  function automatic pipe_ev_t ev_tw_syn(input int conn, input seq_t seq, input bit ts,
                                         input seq_t tsval, input bit listener);
    pipe_ev_t ev;
    ev = ev_seg(conn, seq, 32'h0, F_SYN, 64000, 0, ts, tsval, 0);
    ev.rx.listen_hit = listener;
    ev.rx.listen_idx = listener ? LISTEN_W'(5) : '0;
    return ev;
  endfunction

  // SND.NXT of connection 12 in TIME_WAIT, which a SYN hands to the listener side
  seq_t tw_snd_nxt;

  task automatic check_tw_syn(input seq_t seq, input bit ts, input seq_t tsval);
    rxs_t old_rxs;
    rxs_t marked_rxs;
    bit seq_new;
    bit ts_new;
    old_rxs = m_rxs[12];
    seq_new = seq != old_rxs.rcv_nxt && mod32(longint'(seq) - longint'(old_rxs.rcv_nxt)) < 64'h8000_0000;
    ts_new = seq_new;
    if (ts) begin
      ts_new = (tsval != old_rxs.ts_recent &&
                mod32(longint'(tsval) - longint'(old_rxs.ts_recent)) < 64'h8000_0000) ||
               (tsval == old_rxs.ts_recent && seq_new);
    end

    run(ev_tw_syn(12, seq, ts, tsval, 1'b1));
    check(r.listen_v && r.listen.syn && r.listen.hit && r.listen.reopen, "handed to the listener");
    check_eq(r.listen.new_seq, seq_new, "new by sequence number");
    check_eq(r.listen.new_ts, ts_new, "new by timestamp");
    check_eq(r.listen.conn, 12, "old connection");
    check_eq(r.listen.inc, m_tmpl[12].inc, "old incarnation");
    check_eq(r.listen.snd_nxt, tw_snd_nxt, "old SND.NXT");
    check_eq(r.listen.listen_idx, 5, "listener index");
    check_eq(r.listen.seq, seq, "SYN sequence number");
    check(!r.ack_v && !r.seg_v && !r.rst_v && !r.tmr_v && !r.release_v && !r.cpl_v,
          "no answer, timer or release for a listener's SYN");
    marked_rxs = old_rxs;
    marked_rxs.reopen_asked = old_rxs.reopen_asked || ts_new;
    check(m_rxs[12] == marked_rxs, "TIME_WAIT left as it was, marked after a new SYN");

    run(ev_tw_syn(12, seq, ts, tsval, 1'b0));
    check(!r.listen_v && !r.seg_v && !r.rst_v && !r.tmr_v && !r.release_v, "no listener");
    check_eq(r.ack_v, seq_new, "only a new SYN is acknowledged without a listener");
    if (r.ack_v) check_eq(r.ack.ack, old_rxs.rcv_nxt, "ACK of RCV.NXT");
    check(m_rxs[12].state == TCP_TIME_WAIT && m_rxs[12].ptimer_gen == old_rxs.ptimer_gen,
          "TIME_WAIT goes on with its timer");
  endtask

  task automatic scenario_time_wait_syn();
    seq_t u;
    seq_t n;
    pipe_ev_t ev;
    u = 32'h9000;
    n = 32'hFFFF_FFF0;
    run(ev_offload(12, 2, u, n, 5000, 32'hFFFF_FF00, 0, 0, 1'b0));
    run(ev_host(12, OP_POST_RECV, 1000));
    run(ev_host(12, OP_CLOSE));
    run(ev_tx(12, u + 1, 1'b1));
    run(ev_seg(12, n, u + 1, F_ACK, 5000, 0, 1'b1, 32'hFFFF_FF10, 0));
    run(ev_seg(12, n, u + 1, F_FIN_ACK, 5000, 0, 1'b1, 32'hFFFF_FFFE, 0));
    check_eq(m_rxs[12].state, TCP_TIME_WAIT, "TIME_WAIT");
    check_eq(m_rxs[12].rcv_nxt, 32'hFFFF_FFF1, "RCV.NXT");
    check_eq(m_rxs[12].ts_recent, 32'hFFFF_FFFE, "TS.Recent");
    // The FIN took the only sequence number sent
    tw_snd_nxt = u + 1;

    // Sequence numbers and TSvals on both sides of RCV.NXT and TS.Recent,
    // across the 2^32 wrap
    step = "SYN in TIME_WAIT";
    check_tw_syn(32'h0000_1000, 1'b1, 32'h0000_0003);
    check_tw_syn(32'hFFFF_FF00, 1'b1, 32'h0000_0003);
    check_tw_syn(32'h0000_1000, 1'b1, 32'hFFFF_FF00);
    check_tw_syn(32'h0000_1000, 1'b1, 32'hFFFF_FFFE);
    check_tw_syn(32'hFFFF_FFF1, 1'b1, 32'hFFFF_FFFE);
    check_tw_syn(32'hFFFF_FFF2, 1'b0, 32'h0);
    check_tw_syn(32'hFFFF_FFF1, 1'b0, 32'h0);
    check_tw_syn(32'h7FFF_FFF2, 1'b0, 32'h0);
    check_tw_syn(32'h7FFF_FFF0, 1'b1, 32'h7FFF_FFFD);

    // Until the reopen event arrives, the old peer's segments behind the new
    // SYN get no answer, not even a repeated FIN
    step = "old segments behind a new SYN in TIME_WAIT";
    check(m_rxs[12].reopen_asked, "marked by a new SYN");
    run(ev_seg(12, n - 32'd4000, u + 1, F_ACK, 5000, 0, 1'b1, 32'hFFFF_FFFE, 0));
    check(!r.ack_v && !r.seg_v && !r.rst_v && !r.tmr_v && !r.release_v, "no ACK below the window");
    run(ev_seg(12, n, u + 1, F_FIN_ACK, 5000, 0, 1'b1, 32'hFFFF_FFFE, 0));
    check(!r.ack_v && !r.seg_v && !r.rst_v && !r.tmr_v && !r.release_v, "no ACK for a repeated FIN");
    check_eq(m_rxs[12].state, TCP_TIME_WAIT, "still TIME_WAIT");

    step = "SYN with RST in TIME_WAIT";
    ev = ev_tw_syn(12, 32'h0000_1000, 1'b1, 32'h3, 1'b1);
    ev.rx.seg.flags.rst = 1'b1;
    run(ev);
    check(!r.listen_v && !r.ack_v && !r.release_v, "ignored as a RST");

    step = "reopen event";
    ev = ev_host(12, OP_ABORT, 0, 1'b1);
    ev.host.reopen = 1'b1;
    run(ev);
    check(r.release_v && r.release_msg.conn == 12, "released");
    check(r.cpl_v && r.cpl.kind == CQ_STATE && r.cpl.status == ST_OK && r.cpl.value0 == 2 &&
          r.cpl.qp == 2, "STATE entry of status OK");
    check(!r.seg_v && !r.rst_v, "no RST");
    check(r.listen_v && r.listen.reopen_done && r.listen.reopen_ended && !r.listen.syn &&
          r.listen.conn == 12, "end reported to the listener side");
    check(r.tmr_v == 1'b0 && !m_rxs[12].ptimer_armed, "TIME_WAIT timer dropped");
    check_eq(m_rxs[12].state, TCP_CLOSED, "CLOSED");

    step = "reopen event for a closed connection";
    ev = ev_host(12, OP_ABORT, 0, 1'b1);
    ev.host.reopen = 1'b1;
    run(ev);
    check(!r.release_v && !r.cpl_v, "nothing to release");
    check(r.listen_v && r.listen.reopen_done && !r.listen.reopen_ended, "done, nothing ended");

    step = "SYN on a closed connection before its delete";
    run(ev_tw_syn(12, 32'h0000_1000, 1'b1, 32'h3, 1'b1));
    check(r.listen_v && r.listen.syn && r.listen.hit && !r.listen.reopen && r.listen.new_ts &&
          r.listen.new_seq, "passive open on the listener");
    check_eq(r.listen.snd_nxt, tw_snd_nxt, "old SND.NXT of the closed connection");
    check(!r.rst_v && !r.ack_v, "no RST");
  endtask

  // Active open: CONNECT allocation, SYN, retries, SYN-ACK processing, the
  // error paths of SYN_SENT and a simultaneous open. The expected fields come
  // from RFC 9293 section 3.10.7.3, RFC 7323, RFC 2018, RFC 3168 section 6.1.1
  // and the CONNECT rules of the interface specification.
  localparam int SYN_RTO = 3000;

  function automatic pipe_ev_t ev_connect(input int conn, input seq_t iss, input int mss,
                                          input int rws, input bit ts, input bit sack,
                                          input bit ecn);
    pipe_ev_t ev;
    ev = ev_offload(conn, 2, iss, 32'hDEAD_BEEF, 12345, 32'd99, 4'd9, 4'(rws), 1'b0);
    ev.host.op = OP_CONNECT;
    ev.host.offload.mss = 16'(mss);
    ev.host.offload.ts_ok = ts;
    ev.host.offload.sack_ok = sack;
    ev.host.offload.ecn_ok = ecn;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_start(input int conn);
    pipe_ev_t ev;
    ev = ev_host(conn, OP_CONNECT);
    ev.host.alloc = 1'b0;
    return ev;
  endfunction

  function automatic pipe_ev_t ev_synack(input int conn, input seq_t irs, input seq_t ack,
                                         input tcp_flags_t flags, input int wnd, input bit mss_on,
                                         input int mss, input bit ws_on, input int ws,
                                         input bit sack, input bit ts, input int tsval);
    pipe_ev_t ev;
    ev = ev_seg(conn, irs, ack, flags, wnd, 0, ts, tsval, 0);
    ev.rx.seg.opts.mss_present = mss_on;
    ev.rx.seg.opts.mss = 16'(mss);
    ev.rx.seg.opts.ws_present = ws_on;
    ev.rx.seg.opts.ws = 4'(ws);
    ev.rx.seg.opts.sack_ok = sack;
    return ev;
  endfunction

  function automatic logic [31:0] options_value(input bit ts, input bit sack, input bit ecn,
                                                input int sws, input int rws, input int mss);
    return {16'(mss), 4'(rws), 4'(sws), 3'd0, ecn, sack, ts, 2'd0};
  endfunction

  // The STATE entry with value 0 = 3 of a CONNECT (queue pair 2, incarnation
  // 42) leaves with the message to the receive ring, never at the completion
  // output, and an opening of the ring travels in the same message
  task automatic check_established(input int conn, input bit init, input logic [31:0] options);
    check(!r.cpl_v, "no completion at the output");
    check(r.rxbuf_v && r.rxbuf.established, "established reported to the receive ring");
    check_eq(r.rxbuf.init, init, "ring opened in the same message");
    check_eq(r.rxbuf.conn, conn, "handle");
    check_eq(r.rxbuf.inc, 42, "incarnation");
    check_eq(r.rxbuf.qp, 2, "queue pair");
    check_eq(r.rxbuf.options, options, "negotiated options");
  endtask

  // Connect on conn and answer the insert, leaving the first SYN built
  task automatic open_active(input int conn, input seq_t iss, input int rws, input bit ts,
                             input bit sack, input bit ecn);
    tcp_flags_t f;
    step = $sformatf("CONNECT %0d", conn);
    run(ev_connect(conn, iss, 1460, rws, ts, sack, ecn));
    check(r.tmpl_we && r.rxs_we && r.cong_we && r.txs_we, "every bank written");
    check(r.ins_v && r.ins.op == LK_INSERT && r.ins.inc == 8'd42, "insert from W");
    check(!r.seg_v && !r.ack_v && !r.cpl_v && !r.tmr_v, "nothing sent before the insert");
    check_eq(m_rxs[conn].state, TCP_SYN_SENT, "SYN_SENT");
    check_eq(m_rxs[conn].snd_una, iss, "SND.UNA is the ISS");
    check_eq(m_txs[conn].snd_nxt, seq_t'(iss + 1), "the SYN takes the ISS");
    check_eq(m_tmpl[conn].mss, 1460, "MSS offered");
    check_eq(m_tmpl[conn].snd_wscale, 0, "no send scale before the SYN-ACK");
    check_eq(m_tmpl[conn].rcv_wscale, rws, "receive scale offered");
    check(r.tx_sched_v && r.tx_sched.op == SM_INIT && r.tx_sched.snd_nxt == iss + 1 &&
          r.tx_sched.queued_end == iss + 1, "send ring opened above the SYN");
    check(seq_le(r.tx_sched.snd_limit, iss + 1), "no data before the handshake");

    step = $sformatf("SYN request %0d", conn);
    run(ev_start(conn));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.syn, "SYN requested");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.which == TMR_PROTO, "SYN timer");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + SYN_RTO), "first timeout SYN_RTO");
    check_eq(m_rxs[conn].ptimer_kind, PT_SYN, "timer kind");
    check(!r.cpl_v, "the CMD entry is written by bmj_conn");

    step = $sformatf("SYN %0d", conn);
    f = '0;
    f.syn = 1'b1;
    f.ece = ecn;
    f.cwr = ecn;
    run(ev_tx(conn, iss + 1, 1'b0, GRANT_CTRL, '{syn: 1'b1, default: 1'b0}));
    check(r.seg_v && r.seg.flags == f, $sformatf("SYN flags %b", r.seg.flags));
    check_eq(r.seg.seq, iss, "SYN sequence number");
    check_eq(r.seg.len, 0, "no data");
    check_eq(r.seg.wnd, 0, "window 0");
    check_eq(r.seg.ts_present, ts, "timestamps as requested");
    check(!ts || r.seg.tsecr == 0, "TSecr 0");
    check(!r.seg.at_edge, "sequence number kept");
    check(r.tx_sched_v && r.tx_sched.ctrl.syn, "SYN request cleared");
    check_eq(m_txs[conn].snd_nxt, seq_t'(iss + 1), "SND.NXT unchanged");
  endtask

  task automatic scenario_connect();
    seq_t iss;
    seq_t irs;
    logic [GEN_W-1:0] g;
    logic [TICK_W-1:0] d;
    int exp_mss;
    cfg.syn_rto_us = 24'(SYN_RTO);
    cfg.syn_retries = 4'd2;
    cfg.rto_max_us = 24'd10_000;

    // Full options
    iss = 32'hFFFF_FFFF;
    irs = 32'h5000_0000;
    open_active(7, iss, 7, 1'b1, 1'b1, 1'b1);

    step = "SYN retry";
    g = m_rxs[7].ptimer_gen;
    d = m_rxs[7].ptimer_deadline;
    run(ev_timer(7, TMR_PROTO, g, d));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "SYN requested again");
    check(r.tmr_v && r.tmr.op == TMR_ARM, "rearmed");
    check_eq(r.tmr.deadline_us, TICK_W'(now_us + 2 * SYN_RTO), "timeout doubled");
    check_eq(m_rxs[7].retries, 1, "one retry");

    step = "SYN-ACK with a wrong ACK";
    run(ev_synack(7, irs, iss + 5, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 5000, 1, 1400, 1, 3,
                  1, 1, 777));
    check(r.rst_v && r.rst.seq == iss + 5 && !r.rst.ack_flag, "RST with the segment's ACK");
    check_eq(m_rxs[7].state, TCP_SYN_SENT, "state kept");
    run(ev_synack(7, irs, iss + 5, '{rst: 1'b1, ack: 1'b1, default: 1'b0}, 0, 0, 0, 0, 0, 0, 0,
                  0));
    check(!r.rst_v && !r.release_v && m_rxs[7].state == TCP_SYN_SENT, "RST with a wrong ACK ignored");
    run(ev_synack(7, irs, 0, F_RST, 0, 0, 0, 0, 0, 0, 0, 0));
    check(!r.release_v && m_rxs[7].state == TCP_SYN_SENT, "RST without ACK ignored");
    run(ev_synack(7, irs, iss + 1, F_ACK, 5000, 0, 0, 0, 0, 0, 1, 5));
    check(!r.rst_v && !r.cpl_v && m_rxs[7].state == TCP_SYN_SENT, "ACK without SYN dropped");

    step = "SYN-ACK";
    exp_mss = 1400 - 12;
    run(ev_synack(7, irs, iss + 1, '{syn: 1'b1, ack: 1'b1, ece: 1'b1, default: 1'b0}, 5000, 1,
                  1400, 1, 3, 1, 1, 777));
    check_eq(m_rxs[7].state, TCP_ESTABLISHED, "ESTABLISHED");
    check_eq(m_rxs[7].rcv_nxt, seq_t'(irs + 1), "RCV.NXT past the peer's SYN");
    check_eq(m_rxs[7].snd_una, seq_t'(iss + 1), "our SYN acknowledged");
    check_eq(m_rxs[7].snd_wnd, 5000, "SYN-ACK window taken unscaled");
    check_eq(m_rxs[7].ts_recent, 777, "TS.Recent");
    check_eq(m_tmpl[7].mss, 1400, "send MSS");
    check_eq(m_tmpl[7].snd_wscale, 3, "send scale");
    check_eq(m_tmpl[7].rcv_wscale, 7, "receive scale");
    check(m_tmpl[7].ts_ok && m_tmpl[7].sack_ok && m_tmpl[7].ecn_ok, "options in use");
    check_established(7, 1'b1, options_value(1, 1, 1, 3, 7, 1400));
    check(r.ack_v && r.ack.ack == irs + 1 && r.ack.seq == iss + 1 && r.ack.ts_present &&
          r.ack.tsecr == 777, "ACK of the SYN-ACK");
    check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT, "send limit");
    check_eq(r.rx_sched.snd_limit, seq_t'(iss + 1 + 5000), "SND.UNA + min(cwnd, SND.WND)");
    check_eq(m_cong[7].cwnd, 10 * exp_mss, "initial window from the send MSS");
    check(r.tmr_v && r.tmr.op == TMR_CANCEL, "SYN timer cancelled");
    check(r.rxbuf_v && r.rxbuf.init && r.rxbuf.seq_start == irs + 1, "receive ring at RCV.NXT");
    check(!r.release_v, "kept");
    run(ev_timer(7, TMR_PROTO, g + 1'b1, d));
    check(!r.seg_v && !r.rx_sched_v && m_rxs[7].state == TCP_ESTABLISHED, "old expiry ignored");

    // Options refused: no timestamps, no scale, no SACK, no MSS, ECN with CWR
    iss = 32'h1234_0000;
    irs = 32'h0000_0010;
    open_active(8, iss, 5, 1'b1, 1'b1, 1'b1);
    step = "SYN-ACK without options";
    run(ev_synack(8, irs, iss + 1, '{syn: 1'b1, ack: 1'b1, ece: 1'b1, cwr: 1'b1, default: 1'b0},
                  700, 0, 0, 0, 0, 0, 0, 0));
    check_eq(m_rxs[8].state, TCP_ESTABLISHED, "ESTABLISHED");
    check_eq(m_tmpl[8].mss, 536, "default MSS for IPv4");
    check(m_tmpl[8].snd_wscale == 0 && m_tmpl[8].rcv_wscale == 0, "no scaling");
    check(!m_tmpl[8].ts_ok && !m_tmpl[8].sack_ok && !m_tmpl[8].ecn_ok, "nothing else");
    check_established(8, 1'b1, options_value(0, 0, 0, 0, 0, 536));
    check(r.ack_v && !r.ack.ts_present, "ACK without timestamps");
    check_eq(m_cong[8].cwnd, 10 * 536, "initial window");

    step = "SYN-ACK with a larger MSS";
    open_active(9, iss, 14, 1'b0, 1'b0, 1'b0);
    run(ev_synack(9, irs, iss + 1, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 700, 1, 9000, 1, 15,
                  1, 1, 3));
    check_eq(m_tmpl[9].mss, 1460, "our MSS bounds the send MSS");
    check_eq(m_tmpl[9].snd_wscale, 14, "scale above 14 taken as 14");
    check(!m_tmpl[9].ts_ok && !m_tmpl[9].sack_ok, "options not requested stay off");
    check(r.ack_v && !r.ack.ts_present, "ACK without timestamps");

    step = "RST in SYN_SENT";
    open_active(10, iss, 0, 1'b0, 1'b0, 1'b0);
    run(ev_synack(10, 0, iss + 1, '{rst: 1'b1, ack: 1'b1, default: 1'b0}, 0, 0, 0, 0, 0, 0, 0, 0));
    check(r.release_v && m_rxs[10].state == TCP_CLOSED, "released");
    check(r.cpl_v && r.cpl.kind == CQ_STATE && r.cpl.status == ST_RESET, "RESET reported");
    check(!r.seg_v && !r.ack_v && !r.rst_v, "nothing sent");

    step = "SYN timeout";
    open_active(11, iss, 0, 1'b0, 1'b0, 1'b0);
    for (int i = 1; i <= 2; i++) begin
      g = m_rxs[11].ptimer_gen;
      d = m_rxs[11].ptimer_deadline;
      run(ev_timer(11, TMR_PROTO, g, d));
      check(r.rx_sched_v && r.rx_sched.ctrl.syn && !r.release_v, "retry");
      check_eq(r.tmr.deadline_us, TICK_W'(now_us + ((SYN_RTO << i) > 10_000 ? 10_000 : (SYN_RTO << i))),
               "backoff limited to RTO_MAX");
    end
    g = m_rxs[11].ptimer_gen;
    d = m_rxs[11].ptimer_deadline;
    run(ev_timer(11, TMR_PROTO, g, d));
    check(r.release_v && m_rxs[11].state == TCP_CLOSED, "closed after the SYN retries");
    check(r.cpl_v && r.cpl.status == ST_TIMEOUT, "TIMEOUT reported");
    check(!r.rx_sched_v, "no SYN after the last retry");

    step = "ABORT in SYN_SENT";
    open_active(12, iss, 0, 1'b0, 1'b0, 1'b0);
    run(ev_host(12, OP_ABORT));
    check(r.release_v && !r.seg_v, "released without a RST");

    step = "CLOSE in SYN_SENT";
    iss = 32'h0BAD_0000;
    open_active(15, iss, 0, 1'b0, 1'b0, 1'b0);
    run(ev_host(15, OP_CLOSE));
    check(r.cpl_v && r.cpl.kind == CQ_CMD && r.cpl.status == ST_OK, "CLOSE accepted");
    check_eq(m_rxs[15].state, TCP_SYN_SENT, "still SYN_SENT");
    run(ev_synack(15, irs, iss + 1, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 3000, 0, 0, 0, 0, 0, 0,
                  0));
    check_eq(m_rxs[15].state, TCP_FIN_WAIT_1, "handshake ends in FIN_WAIT_1");
    check_established(15, 1'b1, options_value(0, 0, 0, 0, 0, 536));
    run(ev_tx(15, iss + 2, 1'b1));
    check(r.seg_v && r.seg.flags.fin && r.seg.seq == iss + 1, "FIN after the handshake");

    step = "simultaneous open";
    iss = 32'h0000_F000;
    irs = 32'h8000_0000;
    open_active(13, iss, 2, 1'b1, 1'b0, 1'b0);
    run(ev_synack(13, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 55));
    check_eq(m_rxs[13].state, TCP_SYN_RCVD, "SYN_RCVD");
    check_eq(m_rxs[13].rcv_nxt, seq_t'(irs + 1), "RCV.NXT");
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "SYN-ACK requested");
    check(!r.cpl_v, "not reported yet");
    check(r.rxbuf_v && r.rxbuf.init && !r.rxbuf.established, "ring opened, not established");
    run(ev_tx(13, iss + 1, 1'b0, GRANT_CTRL, '{syn: 1'b1, default: 1'b0}));
    check(r.seg_v && r.seg.flags == '{syn: 1'b1, ack: 1'b1, default: 1'b0}, "SYN-ACK flags");
    check(r.seg.seq == iss && r.seg.ack == irs + 1, "SYN-ACK with our ISS");
    check(r.seg.ts_present && r.seg.tsecr == 55, "timestamps echo the SYN");
    run(ev_synack(13, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 56));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "repeated SYN answered with the SYN-ACK");
    run(ev_synack(13, irs, iss + 1, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 4000, 1, 1300, 1, 1, 0,
                  1, 57));
    check_eq(m_rxs[13].state, TCP_ESTABLISHED, "their SYN-ACK completes it");
    check_established(13, 1'b0, options_value(1, 0, 0, 1, 2, 1300));
    check(!r.seg_v && !r.ack_v, "nothing sent");
    check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT, "send limit");

    step = "simultaneous open ended by an ACK";
    open_active(14, iss, 2, 1'b1, 1'b0, 1'b0);
    run(ev_synack(14, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 55));
    run(ev_synack(14, irs + 1, iss + 3, F_ACK, 4000, 0, 0, 0, 0, 0, 1, 56));
    check(r.rst_v && r.rst.seq == iss + 3, "bad ACK answered with a RST");
    check_eq(m_rxs[14].state, TCP_SYN_RCVD, "state kept");

    // The sequence test and PAWS come ahead of the ACK check (RFC 9293
    // section 3.10.7.4, RFC 7323 section 5.3), so none of these gets a RST
    step = "bad ACKs outside the window in SYN_RCVD";
    run(ev_synack(14, irs - 32'd1000, iss + 3, F_ACK, 4000, 0, 0, 0, 0, 0, 1, 56));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "below the window: the SYN-ACK");
    check(!r.rst_v && !r.ack_v, "below the window: no RST or bare ACK");
    run(ev_synack(14, irs + 32'h4000_0000, iss + 3, F_ACK, 4000, 0, 0, 0, 0, 0, 1, 56));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "far above the window: the SYN-ACK");
    check(!r.rst_v && !r.ack_v, "far above the window: no RST or bare ACK");
    run(ev_synack(14, irs, iss + 3, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 4000, 1, 1300, 1, 1, 0,
                  1, 56));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "repeated SYN with a bad ACK: the SYN-ACK");
    check(!r.rst_v && !r.ack_v, "repeated SYN with a bad ACK: no RST or bare ACK");
    run(ev_synack(14, irs + 1, iss + 3, F_ACK, 4000, 0, 0, 0, 0, 0, 1, 50));
    check(r.ack_v && r.ack.dupack && r.ack.required, "PAWS failure: an ACK");
    check(!r.rst_v && !r.rx_sched_v, "PAWS failure: no RST or SYN-ACK");
    check(m_rxs[14].state == TCP_SYN_RCVD && m_rxs[14].rcv_nxt == irs + 1 &&
          m_rxs[14].ts_recent == 55, "state, RCV.NXT and TS.Recent kept");
    run(ev_synack(14, irs + 1, iss + 1, F_ACK, 4000, 0, 0, 0, 0, 0, 1, 57));
    check_eq(m_rxs[14].state, TCP_ESTABLISHED, "ESTABLISHED");
    check_established(14, 1'b0, options_value(1, 0, 0, 1, 2, 1300));
    check_eq(m_rxs[14].snd_una, seq_t'(iss + 1), "SYN acknowledged");
    check(r.retire_v && r.retire.snd_una == iss + 1, "send ring told");
    check_eq(m_rxs[14].snd_wnd, 4000 << 1, "the final ACK's window, scaled");
    check(r.tmr_v && r.tmr.op == TMR_CANCEL,
          $sformatf("SYN timer cancelled (valid %0d op %0d which %0d armed %0d kind %0d)", r.tmr_v,
                    r.tmr.op, r.tmr.which, m_rxs[14].ptimer_armed, m_rxs[14].ptimer_kind));
  endtask

  // Answers in SYN_RCVD, here after a simultaneous open, whose insert is done.
  // By the connection-state rules of the interface specification a repeated
  // SYN gets the SYN-ACK again, and a SYN at another sequence number and a
  // segment outside the window need an answer, which in SYN_RCVD is the
  // SYN-ACK and never a bare ACK. None of them changes the state.
  task automatic scenario_syn_rcvd();
    seq_t iss;
    seq_t irs;
    rxs_t held;
    cfg.syn_rto_us = 24'(SYN_RTO);
    cfg.syn_retries = 4'd2;
    cfg.rto_max_us = 24'd10_000;
    iss = 32'h0001_2000;
    irs = 32'h4000_0000;
    step = "SYN_RCVD";
    open_active(13, iss, 2, 1'b1, 1'b0, 1'b0);
    run(ev_synack(13, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 55));
    check_eq(m_rxs[13].state, TCP_SYN_RCVD, "SYN_RCVD");
    run(ev_tx(13, iss + 1, 1'b0, GRANT_CTRL, '{syn: 1'b1, default: 1'b0}));
    check(r.seg_v && r.seg.flags == '{syn: 1'b1, ack: 1'b1, default: 1'b0}, "first SYN-ACK");
    held = m_rxs[13];

    step = "repeated SYN";
    run(ev_synack(13, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 56));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "answered with the SYN-ACK");
    check(!r.ack_v && !r.rst_v, "no bare ACK or RST");

    step = "SYN at another sequence number";
    run(ev_synack(13, irs + 32'd5000, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 57));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "answered with the SYN-ACK");
    check(!r.ack_v && !r.rst_v, "no bare ACK or RST");
    check(m_rxs[13].state == TCP_SYN_RCVD && m_rxs[13].rcv_nxt == held.rcv_nxt,
          "state and RCV.NXT kept");

    step = "segment outside the window";
    run(ev_seg(13, irs + 32'h0100_0001, iss + 1, F_ACK, 4000, 0, 1'b1, 58, 0));
    check(r.rx_sched_v && r.rx_sched.ctrl.syn, "answered with the SYN-ACK");
    check(!r.ack_v && !r.rst_v, "no bare ACK or RST");
    check(m_rxs[13].state == TCP_SYN_RCVD && m_rxs[13].rcv_nxt == held.rcv_nxt,
          "state and RCV.NXT kept");

    // The receive window is closed until the handshake ends, so a RST off
    // RCV.NXT is outside it and needs no answer
    step = "RST off RCV.NXT";
    run(ev_seg(13, irs + 32'd10, 0, F_RST, 0, 0, 1'b0));
    check(!r.rx_sched_v && !r.ack_v && !r.rst_v, "dropped without an answer");
    check(m_rxs[13].state == TCP_SYN_RCVD && m_rxs[13].rcv_nxt == held.rcv_nxt,
          "state and RCV.NXT kept");

    // The send MSS is the SYN-ACK's 1,300 less 12 bytes of timestamps
    step = "ACK that completes the handshake";
    check_eq(m_cong[13].cwnd, 10 * (1300 - 12), "initial window before the ACK");
    run(ev_seg(13, irs + 1, iss + 1, F_ACK, 4000, 0, 1'b1, 59, 0));
    check_eq(m_rxs[13].state, TCP_ESTABLISHED, "ESTABLISHED");
    check_established(13, 1'b0, options_value(1, 0, 0, 1, 2, 1300));
    check_eq(m_rxs[13].snd_una, seq_t'(iss + 1), "our SYN acknowledged");
    check_eq(m_cong[13].cwnd, 10 * (1300 - 12), "the ACK of our SYN leaves the initial window");
  endtask

  // Congestion side results come back as events of their connection
  function automatic pipe_ev_t ev_cc(input cc_event_t side);
    pipe_ev_t ev;
    ev = '0;
    ev.kind = EV_CC;
    ev.conn = side.conn;
    ev.inc = side.inc;
    ev.cc = side.result;
    return ev;
  endfunction

  task automatic wait_side(output cc_event_t side);
    int waited;
    waited = 0;
    while (side_q.size() == 0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    check(side_q.size() == 1, $sformatf("one side result, %0d found", side_q.size()));
    side = side_q.pop_front();
  endtask

  // Allowed differences of the interface specification
  function automatic bit near(input real got, input real exp, input real tol);
    return (got - exp <= tol) && (exp - got <= tol);
  endfunction

  // DCTCP (RFC 8257): the ECE of ACKs of new data, the cut at the first marked
  // ACK of a window with CWR on the next new data, and alpha at the window's end
  task automatic scenario_dctcp();
    seq_t u;
    seq_t q;
    int tsv;
    cc_event_t side;
    cc_event_t held;
    longint unsigned cwnd_w;
    real alpha;
    real alpha_exp;
    real cut_exp;
    real tol;
    longint unsigned ce;
    longint unsigned total;
    localparam tcp_flags_t F_ACK_ECE = '{ack: 1'b1, ece: 1'b1, default: 1'b0};
    u   = 32'h0100_0000;
    q   = u + 40 * MSS;
    tsv = 100;
    step = "dctcp offload";
    begin
      pipe_ev_t ev;
      ev = ev_offload(11, 1, u, 32'h300, 65535, 32'd50, 0, 0, 1'b0);
      ev.host.offload.cc_algo = CC_DCTCP;
      ev.host.offload.ecn_ok = 1'b1;
      run(ev);
    end
    check_eq(m_cong[11].dctcp_alpha, 16'hFFFF, "alpha starts at one");
    for (int i = 0; i < 10; i++) run(ev_tx(11, q));
    check_eq(m_txs[11].snd_nxt, seq_t'(u + 10 * MSS), "initial window sent");

    step = "first marked ACK";
    tsv++;
    run(ev_seg(11, 32'h300, u + 2 * MSS, F_ACK_ECE, 65535, 0, 1'b1, tsv, 0));
    check(r.cong_we && m_cong[11].dctcp_req_alpha,
          "the first ACK ends the empty first window and asks for alpha");
    check_eq(m_cong[11].dctcp_ce_bytes, 2 * MSS, "marked bytes counted from ECE");
    check_eq(m_cong[11].dctcp_total_bytes, 2 * MSS, "every acknowledged byte counted");
    check_eq(m_cong[11].dctcp_window_end, 8 * MSS, "next window is the rest of the flight");
    alpha = 65535.0 / 65536.0;
    cwnd_w = 10 * MSS;
    cut_exp = real'(cwnd_w) * (1.0 - alpha / 2.0);
    tol = real'(cwnd_w) / 512.0 + 8.0;
    check(real'(m_cong[11].cwnd) >= cut_exp && real'(m_cong[11].cwnd) < cut_exp + tol,
          $sformatf("cwnd %0d cut at once from 10 MSS, expected %f", m_cong[11].cwnd, cut_exp));
    check_eq(m_cong[11].ssthresh, m_cong[11].cwnd, "ssthresh set to the cut cwnd");
    check_eq(m_cong[11].ece_cuts, 1, "one reduction for ECE");
    cwnd_w = m_cong[11].cwnd;
    wait_side(side);
    check(side.conn == 11 && side.inc == m_tmpl[11].inc, "result tagged with the connection");
    check(side.result.alpha_valid, "alpha returned");
    alpha_exp = alpha * 15.0 / 16.0 + 1.0 / 16.0;
    check(near(real'(side.result.alpha) / 65536.0, alpha_exp, 1.0 / 256.0),
          $sformatf("alpha %0d, expected %f", side.result.alpha, alpha_exp * 65536.0));

    step = "result of a stale incarnation";
    run(ev_cc(side), 1'b1);
    check(!r.cong_we && !r.rxs_we && !r.tmpl_we && !r.txs_we, "nothing written");

    step = "alpha applied";
    run(ev_cc(side));
    check(r.cong_we && !r.rxs_we && !r.seg_v && !r.ack_v, "only the congestion bank written");
    check_eq(m_cong[11].cwnd, cwnd_w, "cwnd kept");
    check_eq(m_cong[11].dctcp_alpha, side.result.alpha, "alpha from the result");
    check(!m_cong[11].dctcp_req_alpha, "request cleared");
    alpha = real'(m_cong[11].dctcp_alpha) / 65536.0;

    step = "second mark in the window";
    tsv++;
    run(ev_seg(11, 32'h300, u + 3 * MSS, F_ACK_ECE, 65535, 0, 1'b1, tsv, 0));
    check(!m_cong[11].dctcp_req_alpha && m_cong[11].ece_cuts == 1, "no second cut");
    check_eq(m_cong[11].cwnd, cwnd_w, "cwnd kept in congestion avoidance");
    ce = MSS;
    total = MSS;
    repeat (60) @(posedge clk);
    check(side_q.size() == 0, "neither the result event nor this ACK asked for anything");

    // The window ends only once SND.UNA passes the SND.NXT of its start
    step = "window ends unmarked";
    tsv++;
    run(ev_seg(11, 32'h300, u + 10 * MSS, F_ACK, 65535, 0, 1'b1, tsv, 0));
    total += 7 * MSS;
    check(!m_cong[11].dctcp_req_alpha, "an ACK up to the window's end does not close it");
    run(ev_tx(11, q));
    check(r.seg_v && r.seg.seq == u + 10 * MSS, "one more segment");
    check(r.seg.flags.cwr && m_txs[11].cwr_cuts == 1, "CWR on the first new data after the cut");
    run(ev_tx(11, q));
    check(r.seg_v && r.seg.seq == u + 11 * MSS && !r.seg.flags.cwr, "CWR only once");
    tsv++;
    run(ev_seg(11, 32'h300, u + 11 * MSS, F_ACK, 65535, 0, 1'b1, tsv, 0));
    total += MSS;
    check(m_cong[11].dctcp_req_alpha && m_cong[11].ece_cuts == 1, "alpha asked, no cut");
    check_eq(m_cong[11].dctcp_ce_bytes, ce, "marked bytes of the window");
    check_eq(m_cong[11].dctcp_total_bytes, total, "bytes of the window");
    wait_side(side);
    alpha_exp = alpha * 15.0 / 16.0 + (real'(ce) / real'(total)) / 16.0;
    check(near(real'(side.result.alpha) / 65536.0, alpha_exp, 1.0 / 256.0),
          $sformatf("alpha %0d, expected %f", side.result.alpha, alpha_exp * 65536.0));
    held = side;
    run(ev_cc(held));
    check_eq(m_cong[11].dctcp_alpha, held.result.alpha, "alpha applied");
    check_eq(m_cong[11].dctcp_ce_bytes, 0, "next window starts empty");
  endtask

  // CUBIC (RFC 9438) through the side engine: K after a loss, and a K that
  // a newer loss has overtaken is dropped by its generation
  task automatic scenario_cubic();
    seq_t u;
    seq_t q;
    int tsv;
    cc_event_t first;
    cc_event_t second;
    real k_exp;
    real wmax;
    real ssthresh;
    u   = 32'h0200_0000;
    q   = u + 40 * MSS;
    tsv = 100;
    step = "cubic offload";
    begin
      pipe_ev_t ev;
      ev = ev_offload(12, 1, u, 32'h400, 65535, 32'd50, 0, 0, 1'b0);
      ev.host.offload.cc_algo = CC_CUBIC;
      ev.host.offload.sack_ok = 1'b0;
      run(ev);
    end
    for (int i = 0; i < 10; i++) run(ev_tx(12, q));

    step = "fast retransmit";
    for (int i = 0; i < 3; i++) begin
      tsv++;
      run(ev_seg(12, 32'h400, u, F_ACK, 65535, 0, 1'b1, tsv, 0));
    end
    check(m_rxs[12].in_recovery, "recovery entered");
    check(m_cong[12].cubic_req_k && m_cong[12].cubic_gen == 4'd1, "K asked, generation 1");
    check_eq(m_cong[12].ssthresh, (10 * MSS * 179) / 256, "beta_cubic of the flight");
    wait_side(first);
    check(first.result.k_valid && first.result.gen == 4'd1,
          $sformatf("K returned with its generation: %p", first.result));
    check_eq(first.result.wmax, 10 * MSS, "W_max is cwnd without fast convergence");
    wmax = real'(first.result.wmax);
    ssthresh = real'(m_cong[12].ssthresh);
    k_exp = $pow((wmax - ssthresh) / (0.4 * MSS), 1.0 / 3.0) * 1.0e6 / 1024.0;
    check(near(real'(first.result.k), k_exp, 2.0 + k_exp / 1024.0),
          $sformatf("K %0d ticks, expected %f", first.result.k, k_exp));

    step = "timeout before the result is back";
    now_us = m_rxs[12].ptimer_deadline;
    run(ev_timer(12, TMR_PROTO, m_rxs[12].ptimer_gen, m_rxs[12].ptimer_deadline));
    check(m_cong[12].cubic_req_k && m_cong[12].cubic_gen == 4'd2, "K asked again, generation 2");
    check_eq(m_cong[12].cwnd, MSS, "one segment after RTO");
    wait_side(second);

    step = "overtaken K dropped";
    run(ev_cc(first));
    check(!m_cong[12].cubic_k_valid, "generation 1 result not applied");

    step = "current K applied";
    run(ev_cc(second));
    check(m_cong[12].cubic_k_valid, "K valid");
    check_eq(m_cong[12].cubic_k, second.result.k, "K from the result");
    check_eq(m_cong[12].cubic_wmax, second.result.wmax, "W_max from the result");
  endtask

  // Spurious RTO undone by the timestamp echo (RFC 3522, RFC 4015)
  int spurious_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && x_valid && x_rto_spurious) spurious_pulses++;
  end

  // TSval of a frame leaving at microsecond count t: 1,024 us units plus one
  function automatic logic [31:0] ts_at(input logic [TICK_W-1:0] t);
    return 32'(t >> 10) + 32'd1;
  endfunction

  // RFC 6298 update with sample r_us, kept as 8 SRTT and 4 RTTVAR as the
  // bank keeps them; returns RTO within the limits of this testbench
  function automatic longint unsigned rto_update(ref longint unsigned srtt8,
                                                 ref longint unsigned rttvar4,
                                                 input longint unsigned r_us);
    longint err;
    err = longint'(r_us) - longint'(srtt8 / 8);
    if (err < 0) err = -err;
    srtt8 = 7 * srtt8 / 8 + r_us;
    rttvar4 = 3 * rttvar4 / 4 + longint'(err);
    return lmin(lmax(srtt8 / 8 + lmax(1024, rttvar4), 200_000), 16_000_000);
  endfunction

  // Variants: 0 spurious, 1 echo of the retransmission, 2 ECE, 3 TSecr of 0,
  // 4 spurious on CUBIC
  task automatic rto_case(input int conn, input int variant);
    seq_t u;
    seq_t q;
    logic [31:0] ts_first;
    logic [31:0] ts_second;
    logic [31:0] ts_first_rto;
    logic [31:0] tsecr;
    longint unsigned rto1;
    longint unsigned rto2;
    longint unsigned rto_exp;
    longint unsigned srtt8;
    longint unsigned rttvar4;
    longint unsigned pipe_prev;
    longint unsigned flight;
    longint unsigned loss_ssthresh;
    logic [3:0] cubic_gen;
    logic [31:0] cubic_wmax;
    int pulses;
    pipe_ev_t ev;

    u = 32'hFFFF_8000 + 32'(conn) * 32'h0100_0000;
    q = u + 40 * MSS;
    now_us = 32'd10_240_000 + 32'(conn) * 32'd1_000_000;
    @(negedge clk);
    step = $sformatf("rto case %0d offload", variant);
    ev = ev_offload(conn, 1, u, 32'h600, 65535, 32'd77, 0, 0, 1'b0);
    ev.host.offload.sack_ok = (variant % 2) == 0;
    ev.host.offload.ecn_ok = variant == 2;
    ev.host.offload.cc_algo = (variant == 4) ? CC_CUBIC : CC_NEWRENO;
    run(ev);

    // Ten segments leave in one TSval unit
    ts_first = ts_at(now_us);
    for (int i = 0; i < 10; i++) run(ev_tx(conn, q));
    check_eq(m_txs[conn].snd_nxt, u + 10 * MSS, "initial window sent");

    // Two samples of 100 units, with two more segments sent between them
    step = $sformatf("rto case %0d samples", variant);
    now_us = now_us + 100 * 1024;
    @(negedge clk);
    run(ev_seg(conn, 32'h600, u + MSS, F_ACK, 65535, 0, 1'b1, 500, ts_first));
    srtt8 = 8 * 100 * 1024;
    rttvar4 = 4 * 50 * 1024;
    rto1 = lmax(100 * 1024 + 4 * 50 * 1024, 200_000);
    check_eq(m_cong[conn].rto_us, rto1, "RTO from the first sample");
    check_eq(m_cong[conn].cwnd, 11 * MSS, "slow start");
    ts_second = ts_at(now_us);
    run(ev_tx(conn, q));
    run(ev_tx(conn, q));
    check_eq(m_txs[conn].snd_nxt, u + 12 * MSS, "cwnd filled");
    now_us = now_us + 100 * 1024;
    @(negedge clk);
    run(ev_seg(conn, 32'h600, u + 2 * MSS, F_ACK, 65535, 0, 1'b1, 501, ts_second));
    rto2 = rto_update(srtt8, rttvar4, 100 * 1024);
    check_eq(m_cong[conn].rto_us, rto2, "RTO from the second sample");
    flight = 10 * MSS;
    loss_ssthresh = (variant == 4) ? lmax(flight * 179 / 256, 2 * MSS) : lmax(flight / 2, 2 * MSS);

    // First expiry: the clock and max(flight, ssthresh before) are recorded
    step = $sformatf("rto case %0d first expiry", variant);
    now_us = m_rxs[conn].ptimer_deadline;
    @(negedge clk);
    ts_first_rto = ts_at(now_us);
    pipe_prev = lmax(flight, m_cong[conn].ssthresh);
    run(ev_timer(conn, TMR_PROTO, m_rxs[conn].ptimer_gen, m_rxs[conn].ptimer_deadline));
    check_eq(m_cong[conn].cwnd, MSS, "one segment");
    check_eq(m_cong[conn].rto_us, 2 * rto2, "backed off");
    check_eq(m_cong[conn].ssthresh, loss_ssthresh, "ssthresh of the algorithm");
    check(m_rxs[conn].recover_valid && !m_rxs[conn].in_recovery, "RTO recovery");
    run(ev_tx(conn, q));
    check(r.seg_v && r.seg.seq == u + 2 * MSS && r.seg.len == MSS, "SND.UNA sent again");

    // Second expiry: the record stays that of the first
    step = $sformatf("rto case %0d second expiry", variant);
    now_us = m_rxs[conn].ptimer_deadline;
    @(negedge clk);
    run(ev_timer(conn, TMR_PROTO, m_rxs[conn].ptimer_gen, m_rxs[conn].ptimer_deadline));
    check_eq(m_cong[conn].rto_us, 4 * rto2, "backed off twice");
    check_eq(m_cong[conn].ssthresh, loss_ssthresh, "same flight, same ssthresh");
    check_eq(m_rxs[conn].retries, 2, "two retries");
    cubic_gen = m_cong[conn].cubic_gen;
    cubic_wmax = m_cong[conn].cubic_wmax;
    run(ev_tx(conn, q));
    check(r.seg_v && r.seg.seq == u + 2 * MSS, "SND.UNA sent a third time");

    // The deciding ACK acknowledges three segments
    step = $sformatf("rto case %0d deciding ACK", variant);
    now_us = now_us + 5000;
    @(negedge clk);
    case (variant)
      1: tsecr = ts_first_rto;
      3: tsecr = '0;
      default: tsecr = ts_second;
    endcase
    pulses = spurious_pulses;
    ev = ev_seg(conn, 32'h600, u + 5 * MSS, F_ACK, 65535, 0, 1'b1, 600, tsecr);
    if (variant == 2) ev.rx.seg.flags.ece = 1'b1;
    run(ev);
    check_eq(m_rxs[conn].snd_una, u + 5 * MSS, "SND.UNA moved");
    check_eq(m_rxs[conn].retries, 0, "retries cleared");
    if (variant == 0 || variant == 4) begin
      check_eq(spurious_pulses, pulses + 1, "counted as spurious");
      check(!m_rxs[conn].recover_valid && !m_rxs[conn].in_recovery, "RTO recovery ended");
      check_eq(m_cong[conn].ssthresh, pipe_prev, "ssthresh = pipe_prev of the first expiry");
      check_eq(m_cong[conn].cwnd, 7 * MSS + lmin(3 * MSS, 10 * MSS), "flight + min(acked, IW)");
      rto_exp = rto_update(srtt8, rttvar4, longint'(ts_at(now_us) - ts_second) * 1024);
      check_eq(m_cong[conn].rto_us, rto_exp, "RTO from SRTT and RTTVAR with this sample");
      if (variant == 4) begin
        check_eq(m_cong[conn].cubic_gen, cubic_gen, "CUBIC generation kept");
        check_eq(m_cong[conn].cubic_wmax, cubic_wmax, "W_max kept");
      end
      run(ev_tx(conn, q));
      check(r.seg_v && r.seg.seq == u + 12 * MSS && r.seg.len == MSS, "new data, no resend");
      run(ev_tx(conn, q));
      run(ev_tx(conn, q));
      check_eq(m_txs[conn].snd_nxt, u + 15 * MSS, "cwnd - flight of new data");
      run(ev_tx(conn, q));
      check(!r.seg_v, "cwnd full");

      // A later ACK with an old echo decides nothing
      step = $sformatf("rto case %0d after the undo", variant);
      run(ev_seg(conn, 32'h600, u + 6 * MSS, F_ACK, 65535, 0, 1'b1, 601, ts_first));
      check_eq(spurious_pulses, pulses + 1, "decided once");
      check_eq(m_cong[conn].ssthresh, pipe_prev, "ssthresh kept");
    end else begin
      check_eq(spurious_pulses, pulses, "the RTO stands");
      check(m_rxs[conn].recover_valid, "RTO recovery goes on");
      check_eq(m_cong[conn].ssthresh, loss_ssthresh, "ssthresh of the RTO");
      check_eq(m_cong[conn].cwnd, MSS + lmin(3 * MSS, 2 * MSS), "slow start from one segment");
      run(ev_tx(conn, q));
      check(r.seg_v && r.seg.seq == u + 5 * MSS, "resend goes on from SND.UNA");
    end
  endtask

  task automatic scenario_rto_undo();
    for (int v = 0; v <= 4; v++) rto_case(v + 1, v);
  endtask

  // A FIN that ends the data exactly at the posted edge needs no buffer
  task automatic scenario_fin_edge();
    seq_t u;
    seq_t n;
    u = 32'h0100_0000;
    n = 32'h0200_0000;
    run(ev_offload(12, 1, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(12, OP_POST_RECV, 1000));
    run(ev_seg(12, n, u, F_ACK, 5000, 1000, 1'b1, 20, 0));
    check_eq(m_rxs[12].rcv_nxt, n + 1000, "posted space filled");
    check(r.ack_v && r.ack.wnd == 16'd0, "zero window");

    step = "FIN at the posted edge";
    run(ev_seg(12, n + 1000, u, F_FIN_ACK, 5000, 0, 1'b1, 21, 0));
    check_eq(m_rxs[12].state, TCP_CLOSE_WAIT, "FIN taken");
    check_eq(m_rxs[12].rcv_nxt, n + 1001, "FIN takes one sequence number");
    check(r.ack_v && r.ack.ack == n + 1001 && r.ack.wnd == 16'd0, "FIN acknowledged, window 0");
    check(r.place_v && r.place.fin && r.place.len == 0, "FIN handed to the placement");
    check_eq(r.place.rcv_nxt, seq_t'(n + 1000), "edge at the FIN's own sequence number");
    check(!r.cpl_v, "the placement reports the FIN");
  endtask

  // A FIN taken hands the placement its own sequence number as the edge, and
  // the placement writes its STATE entry, so the receive compute writes none.
  // Expected edges are the data ends worked out here.
  task automatic check_fin_placed(input int conn, input seq_t fin_at, input int len);
    check(r.place_v && r.place.fin, "FIN handed to the placement");
    check_eq(r.place.len, len, "bytes placed");
    check_eq(r.place.rcv_nxt, fin_at, "edge at the FIN's own sequence number");
    check(!r.cpl_v, "no completion from the receive compute");
    check_eq(m_rxs[conn].rcv_nxt, seq_t'(fin_at + 1), "FIN takes one sequence number");
    check(m_rxs[conn].fin_rcvd && m_rxs[conn].fin_seq == fin_at, "FIN recorded");
    check(r.ack_v && r.ack.ack == seq_t'(fin_at + 1), "FIN acknowledged at once");
  endtask

  task automatic scenario_fin_place();
    seq_t u;
    seq_t n;
    seq_t iss;
    seq_t irs;
    u = 32'h1000_0000;
    n = 32'hFFFF_FE00;

    step = "600 bytes and FIN";
    run(ev_offload(1, 2, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(1, OP_POST_RECV, 1000));
    run(ev_seg(1, n, u, F_FIN_ACK, 5000, 600, 1'b1, 20, 0));
    check_eq(m_rxs[1].state, TCP_CLOSE_WAIT, "CLOSE_WAIT");
    check_eq(r.place.seq, n, "placed from RCV.NXT");
    check_fin_placed(1, seq_t'(n + 600), 600);

    step = "999 bytes and FIN in a 1000-byte buffer";
    run(ev_offload(2, 2, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(2, OP_POST_RECV, 1000));
    run(ev_seg(2, n, u, F_FIN_ACK, 5000, 999, 1'b1, 20, 0));
    check_fin_placed(2, seq_t'(n + 999), 999);

    step = "FIN alone after the data";
    run(ev_offload(3, 2, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(3, OP_POST_RECV, 4000));
    run(ev_seg(3, n, u, F_ACK, 5000, 1400, 1'b1, 20, 0));
    check(r.place_v && r.place.len == 1400 && !r.place.fin, "data placed without a FIN");
    check_eq(r.place.rcv_nxt, seq_t'(n + 1400), "edge at the data end");
    run(ev_seg(3, n + 1400, u, F_FIN_ACK, 5000, 0, 1'b1, 21, 0));
    check_fin_placed(3, seq_t'(n + 1400), 0);

    step = "FIN on the segment that fills a hole";
    run(ev_offload(4, 2, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(4, OP_POST_RECV, 4000));
    run(ev_seg(4, n + 1000, u, F_ACK, 5000, 500, 1'b1, 20, 0));
    check(r.place_v && r.place.len == 500 && !r.place.fin, "held out of order");
    check_eq(r.place.rcv_nxt, n, "edge stays at RCV.NXT");
    run(ev_seg(4, n, u, F_FIN_ACK, 5000, 1500, 1'b1, 21, 0));
    check_eq(m_rxs[4].ooo_valid, 0, "held range closed");
    check_eq(r.place.seq, n, "placed whole from RCV.NXT");
    check_fin_placed(4, seq_t'(n + 1500), 1500);

    step = "squashed FIN";
    run(ev_offload(6, 2, u, n, 5000, 32'd10, 0, 0, 1'b0));
    run(ev_host(6, OP_POST_RECV, 1000));
    run(ev_seg(6, n, u, F_FIN_ACK, 5000, 100, 1'b1, 20, 0), 1'b0, 1'b1);
    check(r.place_v && r.place.len == 0 && !r.place.fin, "only the slot is freed");
    check(!r.cpl_v && m_rxs[6].state == TCP_ESTABLISHED && !m_rxs[6].fin_rcvd, "FIN not taken");
    run(ev_seg(6, n, u, F_FIN_ACK, 5000, 100, 1'b1, 20, 0));
    check_fin_placed(6, seq_t'(n + 100), 100);

    // The FIN on the ACK that completes SYN_RCVD: its event hands the receive
    // ring the STATE entry with value 0 = 3 and the placement the FIN, and the
    // relabelled SYN timer is cancelled as after any ACK of everything sent
    step = "FIN on the ACK that completes the handshake";
    cfg.syn_rto_us = 24'(SYN_RTO);
    cfg.syn_retries = 4'd2;
    iss = 32'h0001_2000;
    irs = 32'h4000_0000;
    open_active(8, iss, 2, 1'b1, 1'b0, 1'b0);
    run(ev_synack(8, irs, 0, F_SYN, 4000, 1, 1300, 1, 1, 0, 1, 55));
    check_eq(m_rxs[8].state, TCP_SYN_RCVD, "SYN_RCVD");
    run(ev_tx(8, iss + 1, 1'b0, GRANT_CTRL, '{syn: 1'b1, default: 1'b0}));
    check(r.seg_v && r.seg.flags == '{syn: 1'b1, ack: 1'b1, default: 1'b0}, "SYN-ACK");
    check(m_rxs[8].ptimer_armed, "SYN-ACK timer armed");
    run(ev_seg(8, irs + 1, iss + 1, F_FIN_ACK, 4000, 0, 1'b1, 59, 0));
    check_eq(m_rxs[8].state, TCP_CLOSE_WAIT, "established and closed by the peer");
    check_established(8, 1'b0, options_value(1, 0, 0, 1, 2, 1300));
    check(r.place_v && r.place.fin && r.place.len == 0, "FIN handed to the placement");
    check_eq(r.place.rcv_nxt, seq_t'(irs + 1), "edge at the FIN's own sequence number");
    check_eq(m_rxs[8].rcv_nxt, seq_t'(irs + 2), "FIN takes one sequence number");
    check(r.ack_v && r.ack.ack == seq_t'(irs + 2), "FIN acknowledged at once");
    check(r.tmr_v && r.tmr.op == TMR_CANCEL && r.tmr.which == TMR_PROTO, "SYN-ACK timer cancelled");
    check(!m_rxs[8].ptimer_armed && !m_rxs[8].dtimer_armed, "no timer left armed");
  endtask

  // Small buffers into a closed window with scale 7, one unit being 128 bytes
  task automatic scenario_wnd_update();
    seq_t u;
    seq_t n;
    u = 32'h0300_0000;
    n = 32'h0400_0000;
    run(ev_offload(13, 1, u, n, 5000, 32'd10, 4'd0, 4'd7, 1'b0));
    run(ev_host(13, OP_POST_RECV, 1000));
    run(ev_seg(13, n, u, F_ACK, 5000, 1000, 1'b1, 20, 0));
    check_eq(m_rxs[13].rcv_nxt, n + 1000, "posted space filled");
    check(r.ack_v && r.ack.wnd == 16'd0, "zero window");

    step = "first small buffer";
    run(ev_host(13, OP_POST_RECV, 40));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.wnd_update,
          "window update when the window opens");

    step = "second small buffer";
    run(ev_host(13, OP_POST_RECV, 40));
    check_eq(m_rxs[13].posted_edge, n + 1080, "posted edge advanced");
    check(!r.rx_sched_v, "no update while the field stays at one unit");

    step = "buffer that reaches two units";
    run(ev_host(13, OP_POST_RECV, 200));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.wnd_update,
          "window update when the field grows");

    step = "buffer inside the same unit";
    run(ev_host(13, OP_POST_RECV, 10));
    check(!r.rx_sched_v, "no update for the same field");
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.rto_min_us = 24'd200_000;
    cfg.rto_max_us = 24'd16_000_000;
    cfg.delack_us = 24'd1_000;
    cfg.time_wait_us = 32'd60_000_000;
    cfg.rtx_retries = 4'd15;
    cfg.dupack_threshold = 4'd3;
    now_us = 32'd50_000_000;
    time_ns = 64'd50_000_000_000;
    x_valid = 1'b0;
    x_ev = '0;
    x_tmpl = '0;
    x_rxs = '0;
    x_cong = '0;
    x_txs = '0;
    x_stale = 1'b0;
    w_squash = 1'b0;
    for (int i = 0; i < N_MODEL; i++) begin
      m_tmpl[i] = '0;
      m_rxs[i] = '0;
      m_cong[i] = '0;
      m_txs[i] = '0;
      m_tmpl[i].inc = 8'd41;
      m_rxs[i].ptimer_gen = 4'(i);
      m_rxs[i].dtimer_gen = 4'(i + 3);
      m_acks[i] = '0;
      m_acks_known[i] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    if ($value$plusargs("test=%s", scenario)) begin
      case (scenario)
        "ooo": scenario_ooo();
        "sack": scenario_sack();
        "persist": scenario_persist();
        "keepalive": scenario_keepalive();
        "time_wait": scenario_time_wait();
        "time_wait_syn": scenario_time_wait_syn();
        "dctcp": scenario_dctcp();
        "cubic": scenario_cubic();
        "fin_edge": scenario_fin_edge();
        "fin_place": scenario_fin_place();
        "connect": scenario_connect();
        "rto_undo": scenario_rto_undo();
        "sack_entry": scenario_sack_entry();
        "wnd_update": scenario_wnd_update();
        "syn_rcvd": scenario_syn_rcvd();
        default: check(1'b0, {"unknown scenario ", scenario});
      endcase
      $display("TEST PASSED");
      $finish;
    end

    // ------------------------------------------------------------------------
    step = "offload";
    rn   = 32'hFFFF_FF00;
    una  = 32'hFFFF_F000;
    // Without SACK, so the recovery below is NewReno
    begin
      pipe_ev_t offload;
      offload = ev_offload(5, 3, una, rn, 8000, 32'd100, SWS, RWS, 1'b0);
      offload.host.offload.sack_ok = 1'b0;
      run(offload);
    end
    check(r.tmpl_we && r.rxs_we && r.cong_we && r.txs_we, "every bank written");
    check_eq(m_tmpl[5].inc, 42, "incarnation bumped");
    check(m_tmpl[5].in_use, "in use");
    check_eq(m_tmpl[5].qp, 3, "queue pair from the event");
    check_eq(m_rxs[5].state, TCP_ESTABLISHED, "state");
    check_eq(m_rxs[5].rcv_nxt, rn, "rcv_nxt");
    check_eq(m_rxs[5].posted_edge, rn, "posted right_edge");
    check_eq(m_rxs[5].rcv_edge, rn, "window right_edge");
    check_eq(m_rxs[5].snd_una, una, "snd_una");
    check_eq(m_rxs[5].snd_wnd, 8000, "snd_wnd");
    check_eq(m_rxs[5].ts_recent, 100, "ts_recent");
    check_eq(m_cong[5].cwnd, 10 * MSS, "initial window of RFC 6928");
    check(m_cong[5].ssthresh >= 32'h7FFF_FFFF, "ssthresh large");
    check_eq(m_cong[5].rto_us, 1_000_000, "initial RTO of RFC 6298");
    check_eq(m_txs[5].snd_nxt, una, "snd_nxt");
    check_eq(m_txs[5].rtx_next, una, "rtx_next");
    check_eq(m_txs[5].ip_id, 0, "ip_id");
    check_eq(m_txs[5].last_ack_sent, rn, "last_ack_sent");
    check(!m_txs[5].fin_sent, "fin_sent clear");
    check(r.ins_v && r.ins.op == LK_INSERT && r.ins.conn == 5 && r.ins.inc == 42,
          "lookup insert with the new incarnation");
    check(r.ins.tuple.remote_port == 40005, "insert tuple");
    check(r.tx_sched_v && r.tx_sched.op == SM_INIT, "SM_INIT");
    check_eq(r.tx_sched.snd_nxt, una, "SM_INIT snd_nxt");
    check_eq(r.tx_sched.queued_end, una, "SM_INIT queued_end");
    check_eq(r.tx_sched.snd_limit, mod32(longint'(una) + 8000), "SM_INIT limit");
    check_eq(r.tx_sched.inc, 42, "SM_INIT incarnation");
    check(!r.place_v && !r.ack_v && !r.seg_v && !r.cpl_v, "nothing else");

    // ------------------------------------------------------------------------
    step   = "post_recv";
    posted = rn + 3000;
    run(ev_host(5, OP_POST_RECV, 3000));
    check(r.rxbuf_v, "buffer posted");
    check_eq(r.rxbuf.seq_start, rn, "buffer starts at the posted right_edge");
    check_eq(r.rxbuf.len, 3000, "buffer length");
    check_eq(m_rxs[5].posted_edge, posted, "posted right_edge advanced");
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.wnd_update,
          "window update from a closed window");
    check(r.cpl_v && r.cpl.kind == CQ_CMD && r.cpl.status == ST_OK, "command completion");
    check_eq(r.cpl.cookie, 64'h1234_0000 + OP_POST_RECV, "cookie");
    right_edge = rn + 32'(exp_wnd(posted, rn, RWS) << RWS);
    check_eq(m_rxs[5].rcv_edge, right_edge, "right_edge after posting");
    check(r.ackst_v && r.ackst.wnd == 3000 >> RWS && r.ackst.ack == rn,
          "a posted buffer sends the wider window with no frame");

    // ------------------------------------------------------------------------
    step   = "in-order data across 2^32";
    now_us = 32'd50_001_000;
    run(ev_seg(5, rn, una, F_ACK, 2000, 1000, 1'b1, 5000, 0));
    check(r.place_v, "placement");
    check_eq(r.place.seq, rn, "place seq");
    check_eq(r.place.len, 1000, "place len");
    check_eq(r.place.frame_off, 66, "frame offset");
    check_eq(r.place.slot, 17, "slot");
    check_eq(r.place.qp, 3, "qp");
    rn = rn + 1000;
    check_eq(rn, 32'h0000_02E8, "sequence wrapped");
    check_eq(r.place.rcv_nxt, rn, "place rcv_nxt");
    check_eq(m_rxs[5].rcv_nxt, rn, "rcv_nxt advanced");
    check_eq(m_rxs[5].ts_recent, 5000, "TS.Recent updated");
    check_eq(m_rxs[5].snd_wnd, 2000 << SWS, "peer window scaled");
    check(!r.rx_sched_v, "no limit message while nothing changed");
    check(r.ack_v && !r.ack.dupack, "immediate ACK with delayed ACK off");
    check_eq(r.ack.ack, rn, "ACK number");
    check_eq(r.ack.stamp, 16'hBEE0 + 1000, "ACK stamp is the segment stamp");
    check_eq(r.ack.tsecr, 5000, "TSecr echoes TSval");
    check_eq(r.ack.tsval, (50_001_000 >> 10) + 1, "TSval in 1,024 us units from 1");
    check_eq(r.ack.seq, una, "ACK seq is snd_nxt");
    exp_w = exp_wnd(posted, rn, RWS);
    check_eq(r.ack.wnd, exp_w, "advertised window");
    check(exp_w == 2000 / 128, "window rounded down to whole units");
    check(seq_lt(right_edge, rn + 32'(exp_w << RWS) + 128),
          "right edge fell back by less than one unit");
    right_edge = rn + 32'(exp_w << RWS);
    check_eq(m_rxs[5].rcv_edge, right_edge, "right_edge");
    check(r.ackst_v && r.ackst.ack == rn && r.ackst.tsecr == 5000 && r.ack.version == r.ackst.version,
          "ACK state sent with the ACK of the same version");
    check(!r.ack.required, "an in-order ACK is not a required reply");
    check(r.txs_we && m_txs[5].ip_id == 1, "IPv4 ID advanced by the ACK");
    check_eq(m_txs[5].last_ack_sent, rn, "last ACK sent");

    // ------------------------------------------------------------------------
    step = "out of order";
    run(ev_seg(5, rn + 2000, una, F_ACK, 2000, 500, 1'b1, 5001, 0));
    check(r.place_v && r.place.len == 0, "zero-length placement frees the slot");
    check(r.ack_v && r.ack.dupack, "duplicate ACK");
    check(r.ack.required, "a segment past the advertised right edge is unacceptable");
    check_eq(r.ack.ack, rn, "dupack carries rcv_nxt");
    check_eq(m_rxs[5].rcv_nxt, rn, "rcv_nxt unchanged");

    step = "old duplicate";
    run(ev_seg(5, rn - 1000, una, F_ACK, 2000, 1000, 1'b1, 5001, 0));
    check(r.place_v && r.place.len == 0, "nothing placed");
    check(r.ack_v && r.ack.dupack, "duplicate ACK for an unacceptable segment");
    check(r.ack.required, "the reply to an old segment is required");

    step = "overlap trimmed in front";
    run(ev_seg(5, rn - 100, una, F_ACK, 2000, 600, 1'b1, 5002, 0));
    check_eq(r.place.seq, rn, "placement starts at rcv_nxt");
    check_eq(r.place.len, 500, "front trimmed");
    check_eq(r.place.frame_off, 66 + 100, "frame offset moved past the trimmed bytes");
    rn = rn + 500;
    check_eq(m_rxs[5].rcv_nxt, rn, "rcv_nxt");
    exp_w = exp_wnd(posted, rn, RWS);
    check_eq(r.ack.wnd, exp_w, "window");
    right_edge = rn + 32'(exp_w << RWS);

    step = "PAWS";
    run(ev_seg(5, rn, una, F_ACK, 2000, 100, 1'b1, 4000, 0));
    check(r.place_v && r.place.len == 0, "PAWS failure places nothing");
    check(r.ack_v && r.ack.dupack, "PAWS failure is answered by a duplicate ACK");
    check(r.ack.required, "the reply to a PAWS failure is required");
    check_eq(m_rxs[5].ts_recent, 5002, "TS.Recent kept");

    step = "in order up to the posted right_edge";
    run(ev_seg(5, rn, una, F_ACK, 2000, MSS, 1'b1, 5003, 0));
    check_eq(r.place.len, MSS, "full segment");
    rn = rn + MSS;
    exp_w = exp_wnd(posted, rn, RWS);
    check_eq(r.ack.wnd, exp_w, "window");
    right_edge = rn + 32'(exp_w << RWS);
    run(ev_seg(5, rn, una, F_ACK, 2000, MSS, 1'b1, 5004, 0));
    check_eq(r.place.len, mod32(longint'(posted) - longint'(rn)),
             "trimmed at the posted right_edge");
    rn = posted;
    check_eq(m_rxs[5].rcv_nxt, rn, "rcv_nxt at the posted right_edge");
    exp_w = exp_wnd(posted, rn, RWS);
    check_eq(r.ack.wnd, 0, "window closed at the posted edge");
    right_edge = rn + 32'(exp_w << RWS);
    check(r.ack_v && !r.ack.dupack, "ACK for the placed part");
    run(ev_seg(5, rn, una, F_ACK, 2000, MSS, 1'b1, 5005, 0));
    check(r.place_v && r.place.len == 0, "no posted space, nothing placed");
    check(r.ack_v && r.ack.dupack && r.ack.required, "a probe into a closed window is answered");

    // ------------------------------------------------------------------------
    step = "send into an empty flight";
    nxt  = una;
    qend = una + 5000;
    gen  = m_rxs[5].ptimer_gen;
    run(ev_tx(5, qend));
    check(r.seg_v, "segment sent");
    check_eq(r.seg.seq, una, "from snd_nxt");
    check_eq(r.seg.len, MSS, "MSS minus timestamp option");
    check(r.seg.flags.ack && !r.seg.flags.psh && !r.seg.flags.fin, "flags");
    check_eq(r.seg.ack, rn, "ack = rcv_nxt");
    check_eq(r.seg.tsecr, 5005, "TSecr = TS.Recent");
    check(r.seg.ts_present, "TS option");
    check_eq(r.seg.ip_id, 8, "IPv4 ID counts the eight ACKs before");
    nxt = nxt + MSS;
    check_eq(m_txs[5].snd_nxt, nxt, "snd_nxt committed");
    check(r.tx_sched_v && r.tx_sched.op == SM_LIMIT, "SM_LIMIT after sending");
    check_eq(r.tx_sched.snd_nxt, nxt, "SM_LIMIT snd_nxt");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.which == TMR_PROTO, "RTX timer armed");
    check_eq(r.tmr.gen, 4'(gen + 1), "generation bumped");
    check_eq(r.tmr.deadline_us, now_us + 1_000_000, "deadline now + RTO");
    check(m_rxs[5].ptimer_armed && m_rxs[5].ptimer_kind == PT_RTX, "context records the arm");
    gen = r.tmr.gen;
    deadline = r.tmr.deadline_us;

    step = "send more";
    run(ev_tx(5, qend));
    check(!r.tmr_v, "no rearm with data in flight");
    nxt = nxt + MSS;
    run(ev_tx(5, qend));
    nxt = nxt + MSS;
    run(ev_tx(5, qend));
    check_eq(r.seg.len, 5000 - 3 * MSS, "tail segment");
    check(r.seg.flags.psh, "PSH on the last queued byte");
    nxt = qend;
    check_eq(m_txs[5].snd_nxt, nxt, "all queued data sent");
    run(ev_tx(5, qend));
    check(!r.seg_v, "nothing left");
    check(r.tx_sched_v && r.tx_sched.op == SM_INELIGIBLE, "ineligible report");
    check_eq(r.tx_sched.queued_end, qend, "with the queued_end used");
    check_eq(r.tx_sched.snd_limit, mod32(longint'(una) + lmin(10 * MSS, 8000)), "and limit");

    step = "send limit";
    qend = una + 20000;
    run(ev_tx(5, qend));
    check_eq(r.seg.len, MSS, "full segment");
    run(ev_tx(5, qend));
    check_eq(r.seg.len, MSS, "full segment");
    run(ev_tx(5, qend));
    check_eq(r.seg.len, 8000 - 5000 - 2 * MSS, "new data stops at snd_una + min(cwnd, wnd)");
    nxt = una + 8000;
    run(ev_tx(5, qend));
    check(!r.seg_v && r.tx_sched.op == SM_INELIGIBLE, "window full");

    // ------------------------------------------------------------------------
    step   = "new ACK with RTT sample";
    now_us = 32'd50_102_400;
    // The block's TSval is the 1,024 us count plus one, so this echo is 50 ticks old
    run(ev_seg(5, rn, una + MSS, F_ACK, 3000, 0, 1'b1, 5006, (50_102_400 >> 10) + 1 - 50));
    una = una + MSS;
    check(r.retire_v && r.retire.snd_una == una, "retire");
    check_eq(m_rxs[5].snd_una, una, "snd_una");
    check_eq(m_rxs[5].snd_wnd, 3000 << SWS, "window scaled");
    exp_cwnd = 10 * MSS + lmin(MSS, 2 * MSS);
    check_eq(m_cong[5].cwnd, exp_cwnd, "slow start with ABC");
    check_eq(r.rx_sched.snd_limit, mod32(longint'(una) + lmin(exp_cwnd, 12000)), "limit");
    // First sample R = 50 ticks: SRTT = R, RTTVAR = R/2, RTO = SRTT + max(G, 4 RTTVAR)
    check_eq(m_cong[5].srtt_us8, 8 * 51200, "SRTT");
    check_eq(m_cong[5].rttvar_us4, 4 * 25600, "RTTVAR");
    check_eq(m_cong[5].rto_us, 200_000, "RTO clamped to the minimum");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.gen == 4'(gen + 1), "RTX rearmed");
    gen = r.tmr.gen;
    check(!r.ack_v, "pure ACK is not acknowledged");

    step = "duplicate ACKs";
    for (int i = 1; i <= 3; i++) begin
      run(ev_seg(5, rn, una, F_ACK, 3000, 0, 1'b1, 5006, 0));
      check_eq(m_rxs[5].dupacks, i, "duplicate ACK counted");
      // Limited transmit (RFC 3042) raises the limit by one SMSS per duplicate ACK
      if (i < 3) begin
        check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT, "limit message below the threshold");
        check_eq(r.rx_sched.snd_limit, mod32(longint'(una) + lmin(exp_cwnd + i * MSS, 3000 << SWS)),
                 "limit past cwnd");
      end
    end
    exp_ssthresh = lmax((8000 - MSS) / 2, 2 * MSS);
    check_eq(m_cong[5].ssthresh, exp_ssthresh, "ssthresh = max(flight/2, 2 MSS)");
    check_eq(m_cong[5].cwnd, exp_ssthresh + 3 * MSS, "cwnd = ssthresh + 3 MSS");
    check(r.rx_sched_v && r.rx_sched.op == SM_RTX, "SM_RTX");
    check_eq(m_rxs[5].epoch, 1, "new epoch");
    check(m_rxs[5].in_recovery, "fast recovery");
    check_eq(m_rxs[5].recover, nxt, "recover = snd_nxt");

    step = "fast retransmit";
    run(ev_tx(5, qend));
    check(r.seg_v && r.seg.seq == una && r.seg.len == MSS, "hole resent from snd_una");
    check_eq(m_txs[5].rtx_epoch, 1, "epoch taken");
    check_eq(m_txs[5].snd_nxt, nxt, "snd_nxt never rewound");
    run(ev_seg(5, rn, una, F_ACK, 3000, 0, 1'b1, 5006, 0));
    check_eq(m_cong[5].cwnd, exp_ssthresh + 4 * MSS, "inflated by MSS");
    check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT, "limit after inflation");

    step = "full ACK";
    run(ev_seg(5, rn, nxt, F_ACK, 3000, 0, 1'b1, 5006, 0));
    una = nxt;
    check(!m_rxs[5].in_recovery, "recovery over");
    check_eq(m_cong[5].cwnd, exp_ssthresh, "cwnd = ssthresh");
    check(r.tmr_v && r.tmr.op == TMR_CANCEL, "RTX cancelled with nothing in flight");
    check(!m_rxs[5].ptimer_armed, "context disarmed");

    // ------------------------------------------------------------------------
    step = "peer FIN";
    run(ev_seg(5, rn, una, F_FIN_ACK, 3000, 0, 1'b1, 5007, 0));
    check_eq(m_rxs[5].state, TCP_CLOSE_WAIT, "CLOSE_WAIT");
    rn = rn + 1;
    check_eq(m_rxs[5].rcv_nxt, rn, "FIN takes one sequence number");
    check(r.place_v && r.place.fin && r.place.len == 0, "FIN handed to the placement");
    check_eq(r.place.rcv_nxt, seq_t'(rn - 1), "edge at the FIN's own sequence number");
    check(!r.cpl_v, "the placement reports the FIN");
    check(r.ack_v && r.ack.ack == rn, "FIN acknowledged at once");

    step = "close from CLOSE_WAIT";
    run(ev_host(5, OP_CLOSE));
    check_eq(m_rxs[5].state, TCP_LAST_ACK, "LAST_ACK");
    check(r.cpl_v && r.cpl.kind == CQ_CMD && r.cpl.status == ST_OK, "command done");
    qend = una + 1;
    run(ev_tx(5, qend, 1'b1));
    check(r.seg_v && r.seg.flags.fin && r.seg.len == 0 && r.seg.seq == una, "FIN alone");
    fin_seq = una;
    check(m_txs[5].fin_sent && m_txs[5].fin_seq == fin_seq, "FIN recorded");
    check_eq(m_txs[5].snd_nxt, una + 1, "FIN takes a sequence number");
    check(r.tmr_v && r.tmr.op == TMR_ARM, "RTX armed for the FIN");
    run(ev_seg(5, rn, una + 1, F_ACK, 3000, 0, 1'b1, 5008, 0));
    check_eq(m_rxs[5].state, TCP_CLOSED, "CLOSED");
    check(r.release_v && r.release_msg.conn == 5 && r.release_msg.inc == 42, "released");
    check(r.cpl_v && r.cpl.kind == CQ_STATE && r.cpl.value0 == 2, "closed reported");
    check(!m_tmpl[5].in_use, "template freed");

    step = "stale segment";
    run(ev_seg(5, 32'h1000, 32'h2000, F_ACK, 100, 10), 1'b1);
    check(r.place_v && r.place.len == 0, "slot freed");
    check(r.rst_v && r.rst.seq == 32'h2000 && !r.rst.ack_flag, "RST <SEQ=SEG.ACK>");
    check(!r.rxs_we && !r.ack_v, "no state change");
    run(ev_seg(5, 32'h1000, 0, F_SYN, 100, 0), 1'b1);
    check(r.rst_v && r.rst.ack_flag && r.rst.seq == 0 && r.rst.ack == 32'h1001,
          "RST <SEQ=0><ACK=SEG.SEQ+SEG.LEN>");
    run(ev_seg(5, 32'h1000, 0, F_RST, 100, 0), 1'b1);
    check(!r.rst_v, "no RST for a RST");

    // ------------------------------------------------------------------------
    // Second connection: RST checks, squash, delayed ACK, timers, abort
    step = "offload 9";
    rn   = 32'h7FFF_FFF0;
    una  = 32'h1000;
    run(ev_offload(9, 1, una, rn, 65535, 32'd0, 0, 0, 1'b1));
    run(ev_host(9, OP_POST_RECV, 10000));
    posted = rn + 10000;

    step   = "squash";
    run(ev_seg(9, rn, una, F_ACK, 65535, 100), 1'b0, 1'b1);
    check(r.place_v && r.place.len == 0, "squashed placement is zero length");
    check(!r.ack_v && !r.rxs_we && !r.txs_we && !r.cpl_v, "squash drops writes and ACK");
    check(!r.ackst_v, "squash drops the ACK state message");
    check_eq(m_rxs[9].rcv_nxt, rn, "rcv_nxt unchanged");

    step = "delayed ACK";
    gen  = m_rxs[9].dtimer_gen;
    run(ev_seg(9, rn, una, F_ACK, 65535, 100, 1'b0));
    rn = rn + 100;
    check(r.place.len == 100 && !r.ack_v, "first segment not acknowledged at once");
    check(r.tmr_v && r.tmr.which == TMR_DELACK && r.tmr.op == TMR_ARM, "delayed-ACK timer");
    check_eq(r.tmr.deadline_us, now_us + 1000, "deadline now + delack_us");
    check_eq(r.tmr.gen, 4'(gen + 1), "generation bumped");
    gen = r.tmr.gen;
    deadline = r.tmr.deadline_us;
    // RFC 5681 section 4.2: at least every second full-size segment is acknowledged
    run(ev_seg(9, rn, una, F_ACK, 65535, 100, 1'b0));
    rn = rn + 100;
    check(!r.ack_v && !r.tmr_v, "second small segment waits on the running timer");
    check_eq(m_rxs[9].ack_owed, 1, "small segments owed");
    run(ev_seg(9, rn, una, F_ACK, 65535, MSS, 1'b0));
    rn = rn + MSS;
    check(!r.ack_v && !r.tmr_v, "first full-size segment waits");
    check_eq(m_rxs[9].ack_owed, 2, "a full-size segment owed");
    run(ev_seg(9, rn, una, F_ACK, 65535, MSS, 1'b0));
    rn = rn + MSS;
    check(r.ack_v && !r.ack.dupack && r.ack.ack == rn, "second full-size segment acknowledged");
    check_eq(m_rxs[9].ack_owed, 0, "nothing owed");
    check(!m_rxs[9].dtimer_armed, "delayed-ACK timer served");
    run(ev_timer(9, TMR_DELACK, gen, deadline));
    check(!r.rx_sched_v, "expiry of a timer already served is discarded");
    run(ev_seg(9, rn, una, F_ACK, 65535, 100, 1'b0));
    rn = rn + 100;
    gen = r.tmr.gen;
    deadline = r.tmr.deadline_us;
    run(ev_timer(9, TMR_DELACK, gen, deadline));
    check(r.rx_sched_v && r.rx_sched.op == SM_CTRL && r.rx_sched.ctrl.ack,
          "delayed ACK sent through the control class");

    step = "RST";
    run(ev_seg(9, rn + 5, una, F_RST, 0, 0, 1'b0));
    check(r.ack_v && r.ack.dupack && r.ack.ack == rn, "challenge ACK for an inexact RST");
    check(r.ack.required, "a challenge ACK is required");
    check_eq(m_rxs[9].state, TCP_ESTABLISHED, "still established");
    run(ev_seg(9, rn + 20000, una, F_RST, 0, 0, 1'b0));
    check(!r.ack_v && !r.release_v, "RST out of window ignored");
    run(ev_seg(9, rn, una, F_SYN, 0, 0, 1'b0));
    check(r.ack_v && r.ack.dupack, "challenge ACK for a SYN");
    check(r.ack.required, "a challenge ACK for a SYN is required");

    // 64 challenge ACKs per 1,024 us window, counted for the whole block
    step = "challenge ACK limit";
    now_us = now_us + 32'd1024;
    @(negedge clk);
    for (int k = 0; k < 64; k++) begin
      if (k % 2 == 0) run(ev_seg(9, rn, una, F_SYN, 0, 0, 1'b0));
      else run(ev_seg(9, rn + 7, una, F_RST, 0, 0, 1'b0));
      check(r.ack_v && r.ack.required, $sformatf("challenge ACK %0d of the window sent", k));
    end
    run(ev_seg(9, rn, una, F_SYN, 0, 0, 1'b0));
    check(!r.ack_v, "challenge ACK 65 of the window not sent");
    run(ev_seg(9, rn + 7, una, F_RST, 0, 0, 1'b0));
    check(!r.ack_v, "challenge ACK for an inexact RST not sent over the limit");
    check_eq(m_rxs[9].state, TCP_ESTABLISHED, "still established over the limit");
    now_us = now_us + 32'd1024;
    @(negedge clk);
    run(ev_seg(9, rn, una, F_SYN, 0, 0, 1'b0));
    check(r.ack_v && r.ack.required, "challenge ACK sent again in the next window");

    step = "RTO";
    qend = una + 3000;
    run(ev_tx(9, qend));
    check(r.tmr_v && r.tmr.op == TMR_ARM, "armed");
    gen = r.tmr.gen;
    deadline = r.tmr.deadline_us;
    run(ev_tx(9, qend));
    run(ev_timer(9, TMR_PROTO, gen - 1'b1, deadline));
    check(!r.rxs_we && !r.rx_sched_v, "expiry with an old generation discarded");
    run(ev_timer(9, TMR_PROTO, gen, deadline + 1));
    check(!r.rx_sched_v, "expiry with another deadline discarded");
    now_us = deadline;
    run(ev_timer(9, TMR_PROTO, gen, deadline));
    check(r.rx_sched_v && r.rx_sched.op == SM_RTX, "SM_RTX");
    check_eq(m_cong[9].cwnd, MSS, "loss window of one MSS");
    check_eq(m_cong[9].ssthresh, lmax(2 * MSS / 2, 2 * MSS), "ssthresh");
    check_eq(m_cong[9].rto_us, 2_000_000, "RTO doubled");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.gen == 4'(gen + 1), "rearmed");
    check_eq(r.tmr.deadline_us, now_us + 2_000_000, "with the backed-off RTO");
    check_eq(m_rxs[9].retries, 1, "retry counted");
    run(ev_tx(9, qend));
    check(r.seg_v && r.seg.seq == una && r.seg.len == MSS, "go back to snd_una");
    check_eq(m_txs[9].snd_nxt, una + 2 * MSS, "snd_nxt kept");

    step = "abort";
    run(ev_host(9, OP_ABORT));
    check(r.seg_v && r.seg.flags.rst && r.seg.len == 0, "RST sent");
    check(r.release_v, "released");
    check(r.cpl_v && r.cpl.kind == CQ_CMD && r.cpl.status == ST_OK, "command done");
    check_eq(m_rxs[9].state, TCP_CLOSED, "CLOSED");
    run(ev_host(9, OP_ABORT), 1'b1);
    check(r.cpl_v && r.cpl.status == ST_UNKNOWN_CONN, "stale handle");

    // ------------------------------------------------------------------------
    step = "one scaled unit for a small free space";
    rn   = 32'h100;
    run(ev_offload(11, 2, 32'h5000, rn, 65535, 32'd0, 0, 7, 1'b0));
    run(ev_host(11, OP_POST_RECV, 100));
    check_eq(m_rxs[11].rcv_edge, rn + 128, "right_edge one unit out");
    run(ev_tx(11, 32'h5000, 1'b0, GRANT_CTRL, '{wnd_update: 1'b1, default: '0}));
    check(r.seg_v && r.seg.len == 0 && r.seg.wnd == 1, "window of one unit for 100 bytes");

    step = "active close to TIME_WAIT";
    run(ev_host(11, OP_CLOSE));
    check_eq(m_rxs[11].state, TCP_FIN_WAIT_1, "FIN_WAIT_1");
    run(ev_tx(11, 32'h5001, 1'b1));
    check(r.seg_v && r.seg.flags.fin, "FIN");
    run(ev_seg(11, rn, 32'h5001, F_ACK, 1000, 0, 1'b0));
    check_eq(m_rxs[11].state, TCP_FIN_WAIT_2, "FIN_WAIT_2");
    run(ev_seg(11, rn, 32'h5001, F_FIN_ACK, 1000, 0, 1'b0));
    check_eq(m_rxs[11].state, TCP_TIME_WAIT, "TIME_WAIT");
    check(r.tmr_v && r.tmr.op == TMR_ARM && r.tmr.deadline_us == now_us + 60_000_000,
          "TIME_WAIT timer");
    gen = r.tmr.gen;
    deadline = r.tmr.deadline_us;
    run(ev_timer(11, TMR_PROTO, gen, deadline));
    check_eq(m_rxs[11].state, TCP_CLOSED, "CLOSED");
    check(r.release_v && r.cpl_v && r.cpl.value0 == 2, "released and reported");

    step = "back to back";
    run(ev_offload(13, 4, 32'h9000, 32'h100, 65535, 32'd0, 0, 0, 1'b0));
    run(ev_offload(14, 5, 32'hA000, 32'h200, 65535, 32'd0, 0, 0, 1'b0));
    run(ev_host(13, OP_POST_RECV, 5000));
    run(ev_host(14, OP_POST_RECV, 5000));
    run_pair(ev_seg(13, 32'h100, 32'h9000, F_ACK, 1000, 300, 1'b0), ev_seg(
             14, 32'h200, 32'hA000, F_ACK, 1000, 700, 1'b0));
    check(r_first.place_v && r_first.place.conn == 13 && r_first.place.len == 300,
          "first placement");
    check(r.place_v && r.place.conn == 14 && r.place.len == 700, "second placement");
    check(r_first.ack_v && r_first.ack.conn == 13 && r_first.ack.ack == 32'h100 + 300, "first ACK");
    check(r.ack_v && r.ack.conn == 14 && r.ack.ack == 32'h200 + 700, "second ACK");
    check_eq(r_first.ack.wnd, 5000 - 300, "first window");
    check_eq(r.ack.wnd, 5000 - 700, "second window");
    check_eq(m_rxs[13].rcv_nxt, 32'h100 + 300, "first rcv_nxt");
    check_eq(m_rxs[14].rcv_nxt, 32'h200 + 700, "second rcv_nxt");

    step = "control bits of an empty data grant";
    run(ev_tx(13, 32'h9000, 1'b0, GRANT_DATA, '{ack: 1'b1, default: '0}));
    check(r.seg_v && r.seg.len == 0 && r.seg.flags.ack && r.seg.seq == 32'h9000,
          "pure segment carries the ACK");
    check_eq(r.seg.ack, 32'h100 + 300, "with rcv_nxt");
    check(r.tx_sched_v && r.tx_sched.op == SM_INELIGIBLE, "and the grant is reported ineligible");
    check_eq(r.tx_sched.queued_end, 32'h9000, "with its queued_end");
    run(ev_tx(13, 32'h9000, 1'b0, GRANT_CTRL, '{probe: 1'b1, default: '0}));
    check(r.seg_v && r.seg.len == 0 && r.seg.seq == 32'h9000 - 1, "probe at snd_una - 1");
    check(r.tx_sched_v && r.tx_sched.op == SM_LIMIT, "a control grant is not reported ineligible");
    check(r.tx_sched.ctrl.probe && !r.tx_sched.ctrl.rst, "but answered with the probe it built");
    check_eq(m_txs[13].snd_nxt, 32'h9000, "probe leaves snd_nxt");

    step = "zero window";
    run(ev_seg(13, 32'h100 + 300, 32'h9000, F_ACK, 0, 0, 1'b0));
    check_eq(m_rxs[13].snd_wnd, 0, "peer closed its window");
    check(r.rx_sched_v && r.rx_sched.op == SM_LIMIT && r.rx_sched.snd_limit == 32'h9000,
          "limit at snd_una");
    run(ev_tx(13, 32'h9000 + 100));
    check(!r.seg_v && !r.tmr_v, "nothing sent and no timer into a zero window");

    step = "no connection";
    begin
      pipe_ev_t ev;
      ev = ev_seg(12, 32'h10, 32'h20, F_ACK, 10, 5);
      ev.rx.hit = 1'b0;
      run(ev);
      check(r.rst_v && r.place_v && r.place.len == 0, "RST and slot freed");
    end

    check(ack_messages > 10, "ACK state messages checked");
    $display("%0d ACK state messages checked", ack_messages);
    $display("TEST PASSED");
    $finish;
  end

endmodule

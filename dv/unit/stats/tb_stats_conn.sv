// Testbench of bmj_stats_conn: pipeline events at X1 and W, departures from
// the transmit mux, CONN_STATS records checked byte by byte against a reference
// count of the same events
module tb_stats_conn;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_stats_pkg::*;

  parameter int N_CONN = 16;
  parameter int N_EVENTS = 60000;
  localparam int N_HOT = 3;
  localparam int W_DELAY = 2;

  logic clk;
  logic rst_n;
  logic init_done;
  logic x_valid;
  pipe_ev_t x_ev;
  tmpl_t x_tmpl;
  rxs_t x_rxs;
  cong_t x_cong;
  logic x_stale;
  logic x_dupack;
  logic x_rto;
  logic x_rto_spurious;
  logic w_squash;
  logic ins_valid;
  lookup_cmd_t ins;
  logic sent_valid;
  conn_id_t sent_conn;
  logic [15:0] sent_bytes;
  logic sent_rtx;
  logic admit;
  logic room;
  logic wr_valid;
  logic wr_ready;
  dma_wr_req_t wr_req;
  logic wrr_valid;
  dma_wr_resp_t wrr;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic [N_STATS-1:0] stat_inc;

  bmj_stats_conn #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .o_init_done(init_done),
      .i_x_valid  (x_valid),
      .i_x_ev     (x_ev),
      .i_x_tmpl   (x_tmpl),
      .i_x_rxs    (x_rxs),
      .i_x_cong   (x_cong),
      .i_x_stale  (x_stale),
      .i_x_dupack (x_dupack),
      .i_x_rto    (x_rto),
      .i_x_rto_spurious(x_rto_spurious),
      .i_w_squash (w_squash),
      .i_ins_valid(ins_valid),
      .i_ins      (ins),
      .i_sent_valid(sent_valid),
      .i_sent_conn(sent_conn),
      .i_sent_bytes(sent_bytes),
      .i_sent_rtx (sent_rtx),
      .i_admit    (admit),
      .o_room     (room),
      .o_wr_valid (wr_valid),
      .i_wr_ready (wr_ready),
      .o_wr_req   (wr_req),
      .i_wrr_valid(wrr_valid),
      .i_wrr      (wrr),
      .o_cpl_valid(cpl_valid),
      .i_cpl_ready(cpl_ready),
      .o_cpl      (cpl),
      .o_stat_inc (stat_inc)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // What each event shows at W, two cycles after X1
  typedef struct {
    logic squash;
    logic ins_valid;
    lookup_cmd_t ins;
    bit read;
    int cmd;
  } w_side_t;

  // A departure, taken by the transmit lane in the first cycle from eligible on
  // in which W neither clears nor reads
  typedef struct {
    int id;
    int bytes;
    bit rtx;
    int eligible;
  } sent_t;

  typedef struct {
    longint unsigned rx_segs;
    longint unsigned rx_bytes;
    longint unsigned tx_segs;
    longint unsigned tx_bytes;
    int unsigned rtx;
    int unsigned dupacks;
  } counts_t;

  typedef struct {
    bit live;
    qp_id_t qp;
    conn_id_t conn;
    inc_t inc;
    logic [63:0] cookie;
    logic [63:0] addr;
    byte unsigned rec[64];
    int writes;
    int answers;
    bit err;
  } cmd_t;

  typedef struct {
    int cmd;
    logic [7:0] user;
    bit err;
    int due;
  } resp_t;

  int errors = 0;
  int cycle = 0;
  counts_t model[N_CONN];
  counts_t tx_model[N_CONN];
  sent_t sent_q[$];
  int last_sent = 0;
  int n_sent = 0;
  int n_sent_waited = 0;
  int hot[N_HOT];
  w_side_t w_queue[$];
  cmd_t cmds[$];
  int next_write_cmd = 0;
  int next_write_half = 0;
  int next_cpl_cmd = 0;
  resp_t resp_q[$];
  int rto_expected = 0;
  int rto_seen = 0;
  int spurious_expected = 0;
  int spurious_seen = 0;
  int n_ok = 0;
  int n_dma_error = 0;
  int n_unknown = 0;
  int n_rtx = 0;
  int n_dup = 0;
  int n_squashed = 0;
  int n_clear = 0;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Record layout of the interface specification, little-endian fields
  function automatic void put(ref byte unsigned rec[64], input int at, input int n,
                              input longint unsigned v);
    for (int i = 0; i < n; i++) rec[at+i] = byte'(v >> (8 * i));
  endfunction

  function automatic int pick_id();
    if (($urandom % 4) != 0) return hot[$urandom % N_HOT];
    return int'($urandom % N_CONN);
  endfunction

  // One pipeline event: X1 inputs now, W inputs queued for two cycles later
  task automatic drive_event();
    w_side_t w;
    int kind;
    int id;
    w = '{default: '0};
    x_valid = 1'b0;
    x_ev = '0;
    x_tmpl = '0;
    x_rxs = '0;
    x_cong = '0;
    x_stale = 1'b0;
    x_dupack = 1'b0;
    x_rto = 1'b0;
    x_rto_spurious = 1'b0;
    admit = 1'b0;

    id = pick_id();
    kind = int'($urandom % 100);
    x_ev.conn = conn_id_t'(id);
    x_ev.inc = inc_t'($urandom);
    x_tmpl.in_use = 1'b1;
    x_tmpl.inc = x_ev.inc;

    if (kind < 30) begin
      // Receive event, sometimes of no connection or squashed at W
      x_valid = 1'b1;
      x_ev.kind = EV_RX;
      x_ev.rx.hit = ($urandom % 10) != 0;
      x_stale = ($urandom % 10) == 0;
      x_ev.rx.seg.payload_len = (($urandom % 3) == 0) ? '0 : 16'($urandom % 9000);
      x_dupack = ($urandom % 3) == 0;
      x_rto_spurious = !x_dupack && ($urandom % 6) == 0;
      w.squash = ($urandom % 8) == 0;
      if (x_ev.rx.hit && !x_stale && !w.squash && x_rto_spurious) spurious_expected++;
      if (x_ev.rx.hit && !x_stale && !w.squash) begin
        model[id].rx_segs++;
        model[id].rx_bytes += x_ev.rx.seg.payload_len;
        if (x_dupack) begin
          model[id].dupacks++;
          n_dup++;
        end
      end else if (w.squash) begin
        n_squashed++;
      end
    end else if (kind < 60) begin
      // Transmit event: what it builds is counted only when it leaves
      x_valid = 1'b1;
      x_ev.kind = EV_TX;
    end else if (kind < 66) begin
      // Allocating event: clears the ID
      x_valid = 1'b1;
      x_ev.kind = EV_HOST;
      x_ev.host.op = OP_OFFLOAD;
      x_ev.host.alloc = 1'b1;
      w.ins_valid = 1'b1;
      w.ins.op = LK_INSERT;
      w.ins.conn = x_ev.conn;
      model[id].rx_segs = 0;
      model[id].rx_bytes = 0;
      model[id].dupacks = 0;
      n_clear++;
    end else if (kind < 70) begin
      // Timer event that starts a recovery epoch
      x_valid = 1'b1;
      x_ev.kind = EV_TIMER;
      x_rto = 1'b1;
      rto_expected++;
    end else if (kind < 82 && room) begin
      // CONN_STATS, live or not
      cmd_t c;
      counts_t m;
      int dead;
      x_valid = 1'b1;
      admit = 1'b1;
      x_ev.kind = EV_HOST;
      x_ev.host.op = OP_CONN_STATS;
      x_ev.host.qp = qp_id_t'($urandom);
      x_ev.host.conn = x_ev.conn;
      x_ev.host.inc = x_ev.inc;
      x_ev.host.cookie = {32'($urandom), 32'($urandom)};
      x_ev.host.addr = {32'($urandom), 26'($urandom), 6'd0};
      x_rxs.state = tcp_state_e'(4 + $urandom % 7);
      x_cong.cwnd = 32'($urandom);
      x_cong.rtt_valid = 1'($urandom);
      x_cong.srtt_us8 = 24'($urandom);
      dead = int'($urandom % 6);
      if (dead == 0) x_stale = 1'b1;
      if (dead == 1) x_tmpl.in_use = 1'b0;
      if (dead == 2 && N_CONN < (1 << CONN_W)) begin
        x_ev.conn = conn_id_t'($urandom_range((1 << CONN_W) - 1, N_CONN));
        x_ev.host.conn = x_ev.conn;
      end
      c.live = dead > 2 || (dead == 2 && N_CONN == (1 << CONN_W));
      c.qp = x_ev.host.qp;
      c.conn = x_ev.conn;
      c.inc = x_ev.inc;
      c.cookie = x_ev.host.cookie;
      c.addr = x_ev.host.addr;
      c.writes = 0;
      c.answers = 0;
      c.err = 0;
      m = model[id];
      foreach (c.rec[i]) c.rec[i] = 0;
      put(c.rec, 0, 8, m.rx_segs);
      put(c.rec, 8, 8, m.rx_bytes);
      put(c.rec, 36, 4, m.dupacks);
      put(c.rec, 40, 4, x_cong.rtt_valid ? x_cong.srtt_us8 / 8 : 0);
      put(c.rec, 44, 4, x_cong.cwnd);
      put(c.rec, 48, 1, x_rxs.state);
      cmds.push_back(c);
      w.read = c.live;
      w.cmd = cmds.size() - 1;
    end
    w_queue.push_back(w);
  endtask

  // Departures at most one every two cycles, the rate of the shortest frame
  task automatic drive_sent();
    sent_valid = 1'b0;
    sent_conn = '0;
    sent_bytes = '0;
    sent_rtx = 1'b0;
    if (cycle - last_sent >= 2 && ($urandom % 5) < 2) begin
      sent_t d;
      d.id = pick_id();
      d.bytes = (($urandom % 3) == 0) ? 0 : int'(1 + $urandom % 9000);
      d.rtx = ($urandom % 6) == 0;
      d.eligible = cycle + 1;
      sent_valid = 1'b1;
      sent_conn = conn_id_t'(d.id);
      sent_bytes = 16'(d.bytes);
      sent_rtx = d.rtx;
      sent_q.push_back(d);
      last_sent = cycle;
      n_sent++;
    end
  endtask

  // W: clears and reads take the transmit lane, and a waiting departure takes
  // it otherwise. A record counts every departure taken before its read.
  task automatic drive_w();
    w_side_t w;
    w = w_queue.pop_front();
    w_squash = w.squash;
    ins_valid = w.ins_valid;
    ins = w.ins;
    if (w.ins_valid) begin
      tx_model[int'(w.ins.conn)] = '{default: 0};
    end else if (w.read) begin
      counts_t m;
      m = tx_model[int'(cmds[w.cmd].conn)];
      put(cmds[w.cmd].rec, 16, 8, m.tx_segs);
      put(cmds[w.cmd].rec, 24, 8, m.tx_bytes);
      put(cmds[w.cmd].rec, 32, 4, m.rtx);
    end else if (sent_q.size() != 0 && sent_q[0].eligible <= cycle) begin
      sent_t d;
      d = sent_q.pop_front();
      if (d.eligible < cycle) n_sent_waited++;
      tx_model[d.id].tx_segs++;
      tx_model[d.id].tx_bytes += d.bytes;
      if (d.rtx) begin
        tx_model[d.id].rtx++;
        n_rtx++;
      end
    end
    if (w.ins_valid || w.read) begin
      foreach (sent_q[i]) begin
        if (sent_q[i].eligible <= cycle) n_sent_waited++;
      end
    end
  endtask

  // Host memory: writes taken at random, answered in order a few cycles later
  task automatic check_write();
    cmd_t c;
    int half;
    while (next_write_cmd < cmds.size() && !cmds[next_write_cmd].live) next_write_cmd++;
    if (next_write_cmd >= cmds.size()) begin
      fail("record write with no command waiting");
      return;
    end
    c = cmds[next_write_cmd];
    half = next_write_half;
    if (wr_req.addr != c.addr + 64'(32 * half)) begin
      fail($sformatf("write address %0h, expected %0h", wr_req.addr, c.addr + 64'(32 * half)));
    end
    if (wr_req.len != 16'd32 || !wr_req.src_inline) fail("record write is not a 32-byte entry");
    for (int i = 0; i < 32; i++) begin
      if (wr_req.inline_data[8*i+:8] != c.rec[32*half+i]) begin
        fail($sformatf("conn %0d record byte %0d is %0h, expected %0h", c.conn, 32 * half + i,
                       wr_req.inline_data[8*i+:8], c.rec[32*half+i]));
      end
    end
    resp_q.push_back('{cmd: next_write_cmd, user: wr_req.user, err: ($urandom % 16) == 0,
                       due: cycle + 2 + int'($urandom % 12)});
    cmds[next_write_cmd].writes++;
    if (half == 1) begin
      next_write_half = 0;
      next_write_cmd++;
    end else begin
      next_write_half = 1;
    end
  endtask

  task automatic check_cpl();
    cmd_t c;
    status_e want;
    if (next_cpl_cmd >= cmds.size()) begin
      fail("completion with no command");
      return;
    end
    c = cmds[next_cpl_cmd];
    want = !c.live ? ST_UNKNOWN_CONN : c.err ? ST_DMA_ERROR : ST_OK;
    if (c.live && c.answers != 2) fail($sformatf("completion after %0d write responses", c.answers));
    if (cpl.kind != CQ_CMD || cpl.status != want || cpl.qp != c.qp || cpl.conn != c.conn ||
        cpl.inc != c.inc || cpl.cookie != c.cookie || cpl.value1 != 32'(OP_CONN_STATS) ||
        cpl.value0 != 0) begin
      fail($sformatf("completion kind %0d status %0d qp %0d conn %0d cookie %0h, expected status %0d qp %0d conn %0d cookie %0h",
                     cpl.kind, cpl.status, cpl.qp, cpl.conn, cpl.cookie, want, c.qp, c.conn, c.cookie));
    end
    if (want == ST_OK) n_ok++;
    else if (want == ST_DMA_ERROR) n_dma_error++;
    else n_unknown++;
    next_cpl_cmd++;
  endtask

  always @(negedge clk) begin
    if (rst_n && stat_inc[STAT_RTO]) rto_seen++;
    if (rst_n && stat_inc[STAT_RTO_SPURIOUS]) spurious_seen++;
    if (rst_n && (stat_inc & ~(N_STATS'(1) << STAT_RTO) & ~(N_STATS'(1) << STAT_RTO_SPURIOUS)) != '0)
      fail("counter pulse other than 21 and 22");
  end

  initial begin
    int events;
    rst_n = 1'b0;
    x_valid = 1'b0;
    x_ev = '0;
    x_tmpl = '0;
    x_rxs = '0;
    x_cong = '0;
    x_stale = 1'b0;
    x_dupack = 1'b0;
    x_rto = 1'b0;
    x_rto_spurious = 1'b0;
    admit = 1'b0;
    w_squash = 1'b0;
    ins_valid = 1'b0;
    ins = '0;
    sent_valid = 1'b0;
    sent_conn = '0;
    sent_bytes = '0;
    sent_rtx = 1'b0;
    wr_ready = 1'b0;
    wrr_valid = 1'b0;
    wrr = '0;
    cpl_ready = 1'b0;
    foreach (model[i]) model[i] = '{default: 0};
    foreach (tx_model[i]) tx_model[i] = '{default: 0};
    for (int h = 0; h < N_HOT; h++) hot[h] = (h == 0) ? N_CONN - 1 : int'($urandom % N_CONN);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
    for (int i = 0; i < W_DELAY; i++) w_queue.push_back('{cmd: -1, default: '0});

    events = 0;
    while (events < N_EVENTS || next_cpl_cmd < cmds.size()) begin
      @(negedge clk);
      cycle++;

      // Handshakes at the next edge: outputs as they are now, readies as driven now
      wr_ready = ($urandom % 3) != 0;
      cpl_ready = ($urandom % 4) != 0;
      if (wr_valid && wr_ready) check_write();
      if (cpl_valid && cpl_ready) check_cpl();
      wrr_valid = 1'b0;
      if (resp_q.size() != 0 && resp_q[0].due <= cycle) begin
        resp_t r;
        r = resp_q.pop_front();
        wrr_valid = 1'b1;
        wrr.user = r.user;
        wrr.err = r.err;
        cmds[r.cmd].answers++;
        if (r.err) cmds[r.cmd].err = 1;
      end
      if (events < N_EVENTS && ($urandom % 8) != 0) begin
        drive_event();
        events++;
      end else begin
        x_valid = 1'b0;
        x_dupack = 1'b0;
        x_rto = 1'b0;
        x_rto_spurious = 1'b0;
        admit = 1'b0;
        w_queue.push_back('{cmd: -1, default: '0});
      end
      if (events < N_EVENTS) drive_sent();
      else sent_valid = 1'b0;
      drive_w();

      if (cycle > 20 * N_EVENTS) begin
        fail("timed out");
        break;
      end
    end
    @(negedge clk);
    x_valid = 1'b0;
    x_rto = 1'b0;
    x_rto_spurious = 1'b0;
    admit = 1'b0;
    sent_valid = 1'b0;
    repeat (8) @(negedge clk);

    $display("records: %0d OK, %0d DMA_ERROR, %0d UNKNOWN_CONN; departures %0d (%0d waited for W), retransmissions %0d, duplicate ACKs %0d, squashed %0d, clears %0d",
             n_ok, n_dma_error, n_unknown, n_sent, n_sent_waited, n_rtx, n_dup, n_squashed, n_clear);
    if (sent_q.size() != 0) fail($sformatf("%0d departures never taken", sent_q.size()));
    if (n_sent_waited < 100) fail("too few departures waited behind W");
    if (rto_seen != rto_expected) fail($sformatf("%0d RTO pulses, expected %0d", rto_seen, rto_expected));
    if (spurious_seen != spurious_expected || spurious_expected < 100) begin
      fail($sformatf("%0d spurious RTO pulses, expected %0d", spurious_seen, spurious_expected));
    end
    if (n_ok < 100 || n_dma_error < 10 || n_unknown < 100) fail("too few records of some outcome");
    if (resp_q.size() != 0) fail("write responses left over");
    foreach (cmds[i]) begin
      if (cmds[i].live && cmds[i].writes != 2) fail($sformatf("command %0d wrote %0d halves", i, cmds[i].writes));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule

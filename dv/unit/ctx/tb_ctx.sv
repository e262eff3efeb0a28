// Testbench for bmj_ctx: reference context, fake computes, random and directed traffic
module tb_ctx;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;

  localparam int N_CONN = 16;
  localparam int N_HOT = 4;
  localparam int N_PORT = 4;
  localparam int P_RX = 0;
  localparam int P_TMR = 1;
  localparam int P_TX = 2;
  localparam int P_HOST = 3;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  logic rx_valid;
  rx_event_t rx_event;
  logic verdict_valid;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_ok;
  logic tmr_valid;
  logic tmr_ready;
  tmr_event_t tmr_event;
  logic tx_valid;
  logic tx_ready;
  tx_event_t tx_event;
  logic host_valid;
  logic host_ready;
  host_event_t host_event;
  logic queues_ok;
  logic seg_space_ok;
  logic x_valid;
  pipe_ev_t x_ev;
  tmpl_t x_tmpl;
  rxs_t x_rxs;
  cong_t x_cong;
  txs_t x_txs;
  logic x_stale;
  logic w_squash;
  logic w_tmpl_we;
  tmpl_t w_tmpl;
  logic w_rxs_we;
  rxs_t w_rxs;
  logic w_cong_we;
  cong_t w_cong;
  logic w_txs_we;
  txs_t w_txs;

  bmj_ctx #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_rx_valid     (rx_valid),
      .i_rx_event     (rx_event),
      .i_verdict_valid(verdict_valid),
      .i_verdict_slot (verdict_slot),
      .i_verdict_ok   (verdict_ok),
      .i_tmr_valid    (tmr_valid),
      .o_tmr_ready    (tmr_ready),
      .i_tmr_event    (tmr_event),
      .i_tx_valid     (tx_valid),
      .o_tx_ready     (tx_ready),
      .i_tx_event     (tx_event),
      .i_host_valid   (host_valid),
      .o_host_ready   (host_ready),
      .i_host_event   (host_event),
      .i_queues_ok    (queues_ok),
      .i_seg_space_ok (seg_space_ok),
      .o_x_valid      (x_valid),
      .o_x_ev         (x_ev),
      .o_x_tmpl       (x_tmpl),
      .o_x_rxs        (x_rxs),
      .o_x_cong       (x_cong),
      .o_x_txs        (x_txs),
      .o_x_stale      (x_stale),
      .o_w_squash     (w_squash),
      .i_w_tmpl_we    (w_tmpl_we),
      .i_w_tmpl       (w_tmpl),
      .i_w_rxs_we     (w_rxs_we),
      .i_w_rxs        (w_rxs),
      .i_w_cong_we    (w_cong_we),
      .i_w_cong       (w_cong),
      .i_w_txs_we     (w_txs_we),
      .i_w_txs        (w_txs)
  );

  // Stimulus item: one event for one port, presented no earlier than cycle at
  typedef struct {
    int port;
    int id;
    int conn;
    logic has_conn;
    logic alloc;
    logic csum_ok;
    int inc;
    opcode_e op;
    longint at;
  } item_t;

  // Event as the reference sees it
  typedef struct {
    int   port;
    logic has_conn;
    int   conn;
    logic alloc;
    logic csum_ok;
    int   inc;
    int   slot;
  } sent_t;

  // Bank writes that the fake computes hand to W
  typedef struct {
    logic valid;
    int id;
    logic tmpl_we;
    logic rxs_we;
    logic cong_we;
    logic txs_we;
    tmpl_t tmpl;
    rxs_t rxs;
    cong_t cong;
    txs_t txs;
  } wr_t;

  item_t port_q[N_PORT][$];
  sent_t sent[int];
  int last_id[N_PORT];
  int next_id;
  longint cycle;
  int errors;
  int checked;
  int stale_seen;
  int host_past_seg;
  int squash_seen;
  int fwd_seen;
  bit in_reset;
  bit qok_forced;
  bit qok_value;
  int qok_percent;

  // Reference context, valid per connection once an allocation has written it
  bit known[int];
  tmpl_t ref_tmpl[int];
  rxs_t ref_rxs[int];
  cong_t ref_cong[int];
  txs_t ref_txs[int];

  // Frame slots and their verdicts
  bit slot_busy[N_RX_SLOT];
  int rx_outstanding;

  wr_t x2_wr;
  wr_t w_wr;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("TEST FAILED");
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic int ev_id(input pipe_ev_t ev);
    case (ev.kind)
      EV_RX: return int'(ev.rx.seg.seq);
      EV_TIMER: return int'(ev.tmr.deadline_us);
      EV_TX: return int'(ev.tx.queued_end);
      default: return int'(ev.host.len);
    endcase
  endfunction

  function automatic void add_item(input int port, input int conn, input logic has_conn,
                                   input logic alloc, input logic csum_ok, input longint at);
    item_t it;
    it.port = port;
    it.id = next_id++;
    it.conn = conn;
    it.has_conn = has_conn;
    it.alloc = alloc;
    it.csum_ok = csum_ok;
    it.inc = -1;
    it.op = alloc ? OP_OFFLOAD :
        (!has_conn ? OP_LISTEN : ($urandom_range(0, 31) == 0 ? OP_CLOSE :
                                 ($urandom_range(0, 15) == 0 ? OP_ABORT : OP_POST_RECV)));
    it.at = at;
    port_q[port].push_back(it);
  endfunction

  // Current incarnation, or a wrong one now and then
  function automatic int pick_inc(input int conn);
    if (known.exists(conn) && ($urandom_range(0, 9) != 0)) begin
      return int'(ref_tmpl[conn].inc);
    end
    return int'($urandom_range(0, 255));
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < N_RX_SLOT; s++) begin
      if (!slot_busy[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  // Fake computes: each owned bank moves on from the value read, and records the event
  function automatic wr_t compute(input pipe_ev_t ev, input tmpl_t t, input rxs_t r, input cong_t c,
                                  input txs_t x, input logic has_conn, input logic alloc);
    wr_t wr;
    int  id;
    id = ev_id(ev);
    wr.valid = 1'b1;
    wr.id = id;
    wr.tmpl = t;
    wr.rxs = r;
    wr.cong = c;
    wr.txs = x;
    wr.tmpl_we = 1'b0;
    wr.rxs_we = 1'b0;
    wr.cong_we = 1'b0;
    wr.txs_we = 1'b0;
    if (!has_conn) begin
      return wr;
    end
    case (ev.kind)
      EV_RX: begin
        wr.rxs_we  = 1'b1;
        wr.cong_we = 1'b1;
        wr.txs_we  = 1'b1;
      end
      EV_TIMER: begin
        wr.rxs_we  = 1'b1;
        wr.cong_we = 1'b1;
      end
      EV_TX: begin
        wr.txs_we = 1'b1;
      end
      default: begin
        wr.tmpl_we = 1'b1;
        wr.rxs_we  = 1'b1;
        wr.cong_we = $urandom_range(0, 1) != 0;
        wr.txs_we  = $urandom_range(0, 1) != 0;
      end
    endcase
    if (alloc) begin
      wr.tmpl_we = 1'b1;
      wr.rxs_we = 1'b1;
      wr.cong_we = 1'b1;
      wr.txs_we = 1'b1;
      wr.tmpl = '0;
      wr.rxs = '0;
      wr.cong = '0;
      wr.txs = '0;
      wr.tmpl.inc = t.inc + 1'b1;
      wr.tmpl.in_use = 1'b1;
    end else begin
      wr.tmpl.mss = t.mss + 1'b1;
      wr.tmpl.flow_label = 20'(id);
      wr.rxs.rcv_nxt = r.rcv_nxt + 1;
      wr.rxs.ts_recent = id;
      wr.cong.cwnd = c.cwnd + 1;
      wr.cong.dctcp_window_end = id;
      wr.txs.snd_nxt = x.snd_nxt + 1;
      wr.txs.last_ack_sent = id;
      if (ev.kind == EV_HOST && ev.host.op == OP_CLOSE) begin
        wr.tmpl.in_use = 1'b0;
      end
    end
    return wr;
  endfunction

  assign w_tmpl_we = w_wr.valid && w_wr.tmpl_we;
  assign w_rxs_we = w_wr.valid && w_wr.rxs_we;
  assign w_cong_we = w_wr.valid && w_wr.cong_we;
  assign w_txs_we = w_wr.valid && w_wr.txs_we;
  assign w_tmpl = w_wr.tmpl;
  assign w_rxs = w_wr.rxs;
  assign w_cong = w_wr.cong;
  assign w_txs = w_wr.txs;

  // X1: check what the event read, then compute its writes
  task automatic check_x1();
    int id;
    sent_t s;
    logic exp_stale;
    id = ev_id(x_ev);
    if (!sent.exists(id)) begin
      fail($sformatf("event %0d at X1 was never sent", id));
      return;
    end
    s = sent[id];
    if (id <= last_id[s.port]) begin
      fail($sformatf("event %0d of port %0d after event %0d", id, s.port, last_id[s.port]));
    end
    last_id[s.port] = id;
    if (s.has_conn && int'(x_ev.conn) != s.conn) begin
      fail($sformatf("event %0d carries connection %0d, sent %0d", id, x_ev.conn, s.conn));
    end
    if (s.has_conn && known.exists(s.conn)) begin
      checked++;
      if (x_tmpl != ref_tmpl[s.conn]) fail($sformatf("event %0d stale template", id));
      if (x_rxs != ref_rxs[s.conn]) fail($sformatf("event %0d stale receive state", id));
      if (x_cong != ref_cong[s.conn]) fail($sformatf("event %0d stale congestion", id));
      if (x_txs != ref_txs[s.conn]) fail($sformatf("event %0d stale transmit state", id));
      exp_stale = ((s.inc != int'(ref_tmpl[s.conn].inc)) || !ref_tmpl[s.conn].in_use) && !s.alloc;
      if (x_stale != exp_stale) fail($sformatf("event %0d stale flag %0b", id, x_stale));
      if (x_stale) stale_seen++;
    end else if (!s.has_conn && !x_stale) begin
      fail($sformatf("event %0d without connection not marked stale", id));
    end
    // As in the computes, an event of an old incarnation writes nothing
    x2_wr <= compute(x_ev, x_tmpl, x_rxs, x_cong, x_txs, s.has_conn && !x_stale, s.alloc);
  endtask

  // W: the reference takes the writes unless the checksum failed
  task automatic apply_w();
    sent_t s;
    logic  exp_squash;
    s = sent[w_wr.id];
    exp_squash = (s.port == P_RX) && !s.csum_ok;
    if (w_squash != exp_squash) fail($sformatf("event %0d squash %0b", w_wr.id, w_squash));
    if (w_squash) squash_seen++;
    if (s.has_conn && !exp_squash) begin
      if (s.alloc) begin
        known[s.conn] = 1'b1;
      end
      if (known.exists(s.conn)) begin
        if (w_wr.tmpl_we) ref_tmpl[s.conn] = w_wr.tmpl;
        if (w_wr.rxs_we) ref_rxs[s.conn] = w_wr.rxs;
        if (w_wr.cong_we) ref_cong[s.conn] = w_wr.cong;
        if (w_wr.txs_we) ref_txs[s.conn] = w_wr.txs;
      end
    end
    if (s.port == P_RX) begin
      slot_busy[s.slot] = 1'b0;
      rx_outstanding--;
    end
    sent.delete(w_wr.id);
  endtask

  // Port drivers and the compute pipeline
  task automatic drive_ports();
    item_t it;
    sent_t s;
    int slot;

    if (in_reset) begin
      rx_valid <= 1'b0;
      verdict_valid <= 1'b0;
      tmr_valid <= 1'b0;
      tx_valid <= 1'b0;
      host_valid <= 1'b0;
      return;
    end

    // Handshakes of the cycle just ended
    if (((tmr_valid && tmr_ready) || (tx_valid && tx_ready)) && !seg_space_ok) begin
      fail("timer or TX event taken while the segment queue had no room");
    end
    if (host_valid && host_ready && !seg_space_ok) begin
      if (host_event.op == OP_ABORT) fail("host abort taken while the segment queue had no room");
      else host_past_seg++;
    end
    if (tmr_valid && tmr_ready) void'(port_q[P_TMR].pop_front());
    if (tx_valid && tx_ready) void'(port_q[P_TX].pop_front());
    if (host_valid && host_ready) void'(port_q[P_HOST].pop_front());

    // Receive: pushed into the FIFO with its verdict in the same cycle
    rx_valid <= 1'b0;
    verdict_valid <= 1'b0;
    if (port_q[P_RX].size() != 0 && port_q[P_RX][0].at <= cycle &&
        rx_outstanding < N_RX_SLOT - 2) begin
      slot = free_slot();
      if (slot >= 0) begin
        it = port_q[P_RX].pop_front();
        it.inc = pick_inc(it.conn);
        slot_busy[slot] = 1'b1;
        rx_outstanding++;
        s.port = P_RX;
        s.has_conn = it.has_conn;
        s.conn = it.conn;
        s.alloc = 1'b0;
        s.csum_ok = it.csum_ok;
        s.inc = it.inc;
        s.slot = slot;
        sent[it.id] = s;
        rx_event <= '0;
        rx_event.hit <= it.has_conn;
        rx_event.conn <= conn_id_t'(it.has_conn ? it.conn : $urandom_range(0, N_CONN - 1));
        rx_event.inc <= inc_t'(it.inc);
        rx_event.seg.seq <= it.id;
        rx_event.seg.slot <= SLOT_W'(slot);
        rx_valid <= 1'b1;
        verdict_valid <= 1'b1;
        verdict_slot <= SLOT_W'(slot);
        verdict_ok <= it.csum_ok;
      end
    end

    // Timer, TX and host hold their head until it is taken
    for (int p = P_TMR; p <= P_HOST; p++) begin
      logic v;
      v = 1'b0;
      if (port_q[p].size() != 0 && port_q[p][0].at <= cycle) begin
        if (port_q[p][0].inc < 0) begin
          port_q[p][0].inc = port_q[p][0].alloc ? 0 : pick_inc(port_q[p][0].conn);
          s.port = p;
          s.has_conn = port_q[p][0].has_conn;
          s.conn = port_q[p][0].conn;
          s.alloc = port_q[p][0].alloc;
          s.csum_ok = 1'b1;
          s.inc = port_q[p][0].inc;
          s.slot = 0;
          sent[port_q[p][0].id] = s;
        end
        v = 1'b1;
      end
      it = (port_q[p].size() != 0) ? port_q[p][0] : it;
      case (p)
        P_TMR: begin
          tmr_valid <= v;
          if (v) begin
            tmr_event <= '0;
            tmr_event.conn <= conn_id_t'(it.conn);
            tmr_event.inc <= inc_t'(it.inc);
            tmr_event.deadline_us <= it.id;
          end
        end
        P_TX: begin
          tx_valid <= v;
          if (v) begin
            tx_event <= '0;
            tx_event.conn <= conn_id_t'(it.conn);
            tx_event.inc <= inc_t'(it.inc);
            tx_event.queued_end <= it.id;
          end
        end
        default: begin
          host_valid <= v;
          if (v) begin
            host_event <= '0;
            host_event.op <= it.op;
            host_event.conn <= conn_id_t'(it.conn);
            host_event.inc <= inc_t'(it.inc);
            host_event.alloc <= it.alloc;
            host_event.len <= it.id;
          end
        end
      endcase
    end

    if (qok_forced) begin
      queues_ok <= qok_value;
      seg_space_ok <= qok_value;
    end else begin
      queues_ok <= $urandom_range(0, 99) < qok_percent;
      seg_space_ok <= $urandom_range(0, 99) < qok_percent;
    end
  endtask

  // A held head must not change: the driver only rewrites it after a handshake
  always @(posedge clk) begin
    if (!rst_n) begin
      x2_wr.valid <= 1'b0;
      w_wr.valid  <= 1'b0;
    end else begin
      if (w_wr.valid) apply_w();
      w_wr <= x2_wr;
      x2_wr.valid <= 1'b0;
      if (x_valid) check_x1();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    drive_ports();
    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED");
      $fatal(1, "watchdog: cycle limit reached");
    end
  end

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((port_q[0].size() + port_q[1].size() + port_q[2].size() + port_q[3].size() != 0 ||
            sent.size() != 0) && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 20000) fail($sformatf("no drain: %0d events outstanding", sent.size()));
    repeat (10) @(posedge clk);
  endtask

  task automatic allocate_all(input int count);
    for (int c = 0; c < count; c++) begin
      add_item(P_HOST, c, 1'b1, 1'b1, 1'b1, cycle);
    end
    wait_idle();
  endtask

  // Events added by first_events are presented in the first cycle after reset
  task automatic do_reset(input int cycles, input bit first_events);
    in_reset = 1'b1;
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    for (int p = 0; p < N_PORT; p++) port_q[p].delete();
    sent.delete();
    known.delete();
    for (int s = 0; s < N_RX_SLOT; s++) slot_busy[s] = 1'b0;
    rx_outstanding = 0;
    for (int p = 0; p < N_PORT; p++) last_id[p] = -1;
    if (first_events) begin
      add_item(P_HOST, 0, 1'b1, 1'b1, 1'b1, 0);
      add_item(P_RX, 0, 1'b1, 1'b0, 1'b1, 0);
      add_item(P_RX, 2, 1'b0, 1'b0, 1'b1, 0);
      add_item(P_TX, 0, 1'b1, 1'b0, 1'b1, 0);
    end
    @(negedge clk);
    in_reset = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // Random traffic on all ports at once, mostly on a few connections
  task automatic random_traffic(input int count);
    for (int n = 0; n < count; n++) begin
      int   p;
      int   c;
      logic hc;
      p = $urandom_range(0, N_PORT - 1);
      c = ($urandom_range(0, 3) == 0) ? $urandom_range(0, N_CONN - 1) :
          $urandom_range(0, N_HOT - 1);
      hc = 1'b1;
      if (p == P_RX && $urandom_range(0, 9) == 0) hc = 1'b0;
      if (p == P_HOST && $urandom_range(0, 19) == 0) hc = 1'b0;
      add_item(p, c, hc, (p == P_HOST) && hc && ($urandom_range(0, 7) == 0), $urandom_range(0, 5
               ) != 0, cycle);
      if ($urandom_range(0, 3) == 0) @(posedge clk);
      while (port_q[0].size() + port_q[1].size() + port_q[2].size() + port_q[3].size() > 24)
      @(posedge clk);
    end
  endtask

  // Model traces: two events of one connection, the second presented gap cycles later
  task automatic pair_case(input int first_port, input int second_port, input int gap,
                           input logic first_ok);
    longint t0;
    @(posedge clk);
    qok_forced = 1'b1;
    qok_value = 1'b1;
    t0 = cycle + 2;
    add_item(first_port, 1, 1'b1, 1'b0, first_ok, t0);
    add_item(second_port, 1, 1'b1, 1'b0, 1'b1, t0 + gap);
    wait_idle();
    qok_forced = 1'b0;
  endtask

  initial begin
    errors = 0;
    checked = 0;
    stale_seen = 0;
    host_past_seg = 0;
    squash_seen = 0;
    cycle = 0;
    next_id = 1;
    qok_forced = 1'b0;
    qok_value = 1'b1;
    qok_percent = 80;
    rx_valid = 1'b0;
    verdict_valid = 1'b0;
    tmr_valid = 1'b0;
    tx_valid = 1'b0;
    host_valid = 1'b0;
    queues_ok = 1'b1;
    seg_space_ok = 1'b1;
    rx_outstanding = 0;
    x2_wr.valid = 1'b0;
    w_wr.valid = 1'b0;
    in_reset = 1'b1;
    do_reset(5, 1'b1);
    wait_idle();
    allocate_all(N_CONN);

    // Directed cases from the pipeline model, each at every gap from 1 to 7
    for (int gap = 1; gap <= 7; gap++) begin
      pair_case(P_RX, P_HOST, gap, 1'b1);
      pair_case(P_HOST, P_TX, gap, 1'b1);
      pair_case(P_RX, P_HOST, gap, 1'b0);
      pair_case(P_TX, P_TMR, gap, 1'b1);
      pair_case(P_TMR, P_TX, gap, 1'b1);
    end
    $display("directed cases done, %0d reads checked", checked);

    // Random traffic with queue space mostly present, then scarce
    random_traffic(6000);
    wait_idle();
    qok_percent = 30;
    random_traffic(4000);
    wait_idle();
    qok_percent = 90;

    // Reset in mid-traffic, then allocate again and carry on
    fork
      random_traffic(3000);
      begin
        repeat (700) @(posedge clk);
        do_reset(3, 1'b1);
      end
    join_any
    disable fork;
    wait_idle();
    allocate_all(N_CONN);
    random_traffic(6000);
    wait_idle();

    $display("%0d reads checked, %0d stale, %0d squashed, %0d host events past a full segment queue",
             checked, stale_seen, squash_seen, host_past_seg);
    if (checked < 10000 || stale_seen == 0 || squash_seen == 0 || host_past_seg == 0) begin
      fail("too little checked");
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule

// Testbench of bmj_tx_sched against a per-connection model of the transmit compute
module tb_tx_sched;
  import bmj_pkg::*;

  localparam int N_CONN = 64;
  localparam int QUANTUM = 1514;
  localparam int MAX_SEG = 1448;
  localparam int N_ACTIVE = 24;
  localparam int WATCHDOG = 1000000;
  ctrl_bits_t ctrl_shape;
  localparam int DUPACK_W = $bits(ctrl_shape.dupacks);
  localparam int DUPACK_MAX = (1 << DUPACK_W) - 1;

  logic clk;
  logic rst_n;
  logic init_done;
  cfg_t cfg;
  logic rx_valid;
  sched_msg_t rx_msg;
  logic tx_valid;
  sched_msg_t tx_msg;
  logic build_valid;
  sched_msg_t build_msg;
  logic space_ok;
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic barrier_valid;
  barrier_req_t barrier;
  logic barrier_ack;
  logic [63:0] time_ns;
  longint time_ps;
  longint time_base_ns;

  // No mux here, so every grant's booking counts as started once the grant is taken
  bmj_tx_sched #(
      .N_CONN(N_CONN),
      .QUANTUM_BYTES(QUANTUM)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_init_done      (init_done),
      .i_cfg            (cfg),
      .i_time_ns        (time_ns),
      .i_rx_msg_valid   (rx_valid),
      .i_rx_msg         (rx_msg),
      .i_tx_msg_valid   (tx_valid),
      .i_tx_msg         (tx_msg),
      .i_build_msg_valid(build_valid),
      .i_build_msg      (build_msg),
      .o_space_ok       (space_ok),
      .o_grant_valid    (grant_valid),
      .i_grant_ready    (grant_ready),
      .o_grant          (grant),
      .o_next_resv_valid(),
      .o_next_resv_ns   (),
      .o_after_resv_valid(),
      .o_after_resv_ns  (),
      .i_started_valid  (grant_valid && grant_ready),
      .i_started_ns     (grant.depart_ns),
      .i_lane_wire_valid(1'b0),
      .i_lane_wire_len  (16'd0),
      .i_raw_book_valid (1'b0),
      .i_raw_book_len   (16'd0),
      .o_raw_book_ready (),
      .o_raw_book_depart_ns(),
      .i_barrier_valid  (barrier_valid),
      .i_barrier        (barrier),
      .o_barrier_ack    (barrier_ack),
      .o_starve_event   ()
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Connection model, as the transmit compute would see the context
  typedef struct {
    bit live;
    inc_t inc;
    seq_t snd_nxt;
    seq_t snd_limit;
    seq_t queued_end;
    logic [EPOCH_W-1:0] epoch;
    int rtx_work;
    ctrl_bits_t ctrl;
    // Bits asked for again while a grant carrying them was in flight. Whether
    // that grant's report clears them depends on the order in which the
    // scheduler sees the report and the request, so either outcome is right.
    ctrl_bits_t ctrl_maybe;
    ctrl_bits_t ctrl_again;
    int mss;
    bit in_flight;
    longint bytes;
    int grants;
    int ctrl_grants;
    int empty_grants;
  } conn_model_t;

  conn_model_t model[N_CONN];

  // Feedback waiting for its W cycle
  typedef struct {
    int due;
    grant_t g;
  } pending_t;

  pending_t fb_q[$];
  sched_msg_t rx_q[$];
  sched_msg_t build_q[$];
  sched_msg_t forced_q[$];

  int cycle;
  int errors;
  bit hold_feedback;
  int ready_pct;
  int fb_min;
  int fb_span;
  int barrier_acks;
  bit count_bytes;
  int pending_inits;

  task automatic fail(input string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cycle);
    $fatal(1, "TEST FAILED");
  endtask

  function automatic sched_msg_t base_msg(input int c, input sched_op_e op);
    sched_msg_t m;
    m = '0;
    m.op = op;
    m.conn = conn_id_t'(c);
    m.inc = model[c].inc;
    m.frame_extra = 8'd90;
    m.frame_payload = 14'(model[c].mss);
    m.seg_extra = 8'd90;
    return m;
  endfunction

  // Scheduler-visible updates, applied to the model when the message is sent
  task automatic open_conn(input int c, input seq_t start, input int mss);
    sched_msg_t m;
    model[c].live = 1;
    model[c].inc = model[c].inc + 1'b1;
    model[c].snd_nxt = start;
    model[c].snd_limit = start + 32'd65535;
    model[c].queued_end = start;
    model[c].epoch = '0;
    model[c].rtx_work = 0;
    model[c].ctrl = '0;
    model[c].mss = mss;
    model[c].in_flight = 0;
    m = base_msg(c, SM_INIT);
    m.snd_nxt = start;
    m.snd_limit = model[c].snd_limit;
    m.queued_end = start;
    // SM_INIT comes from the transmit compute at W
    fb_q.push_back('{due: cycle,
                   g: '{
                       conn: conn_id_t'(c),
                       inc: model[c].inc,
                       kind: GRANT_DATA,
                       ctrl: '0,
                       depart_ns: 40'hFF_FFFF_FFFF
                   }
                   });
    pending_inits++;
    while (pending_inits != 0) @(posedge clk);
  endtask

  task automatic close_conn(input int c);
    sched_msg_t m;
    m = base_msg(c, SM_RELEASE);
    model[c].live = 0;
    rx_q.push_back(m);
  endtask

  task automatic queue_data(input int c, input int bytes);
    sched_msg_t m;
    model[c].queued_end = model[c].queued_end + seq_t'(bytes);
    m = base_msg(c, SM_QUEUED);
    m.queued_end = model[c].queued_end;
    build_q.push_back(m);
  endtask

  task automatic open_window(input int c, input int bytes);
    sched_msg_t m;
    model[c].snd_limit = model[c].snd_limit + seq_t'(bytes);
    m = base_msg(c, SM_LIMIT);
    m.snd_limit = model[c].snd_limit;
    rx_q.push_back(m);
  endtask

  task automatic request_ctrl(input int c, input ctrl_bits_t bits);
    sched_msg_t m;
    if (model[c].in_flight) begin
      model[c].ctrl_again.ack |= bits.ack & model[c].ctrl.ack;
      model[c].ctrl_again.wnd_update |= bits.wnd_update & model[c].ctrl.wnd_update;
      model[c].ctrl_again.probe |= bits.probe & model[c].ctrl.probe;
      model[c].ctrl_again.rst |= bits.rst & model[c].ctrl.rst;
      model[c].ctrl_again.syn |= bits.syn & model[c].ctrl.syn;
      model[c].ctrl_again.dupacks = DUPACK_W'(int'(model[c].ctrl_again.dupacks) + int'(bits.dupacks) > DUPACK_MAX ? DUPACK_MAX :
                                       int'(model[c].ctrl_again.dupacks) + int'(bits.dupacks));
    end
    model[c].ctrl.ack |= bits.ack;
    model[c].ctrl.wnd_update |= bits.wnd_update;
    model[c].ctrl.probe |= bits.probe;
    model[c].ctrl.rst |= bits.rst;
    model[c].ctrl.syn |= bits.syn;
    model[c].ctrl.dupacks = (int'(model[c].ctrl.dupacks) + int'(bits.dupacks) > DUPACK_MAX) ? DUPACK_W'(DUPACK_MAX) :
        model[c].ctrl.dupacks + bits.dupacks;
    m = base_msg(c, SM_CTRL);
    m.ctrl = bits;
    rx_q.push_back(m);
  endtask

  task automatic start_recovery(input int c, input int segments);
    sched_msg_t m;
    model[c].epoch = model[c].epoch + 1'b1;
    model[c].rtx_work = segments;
    m = base_msg(c, SM_RTX);
    m.epoch = model[c].epoch;
    rx_q.push_back(m);
  endtask

  function automatic int data_avail(input int c);
    seq_t to_end;
    seq_t to_limit;
    to_end   = model[c].queued_end - model[c].snd_nxt;
    to_limit = model[c].snd_limit - model[c].snd_nxt;
    if (to_end[31] || to_limit[31]) return 0;
    return (int'(to_end) < int'(to_limit)) ? int'(to_end) : int'(to_limit);
  endfunction

  // What the transmit compute does with a TX event
  function automatic sched_msg_t run_event(input grant_t g);
    sched_msg_t m;
    int c;
    int seg;
    c = int'(g.conn);
    m = base_msg(c, SM_LIMIT);
    m.inc = g.inc;
    if (g.depart_ns == 40'hFF_FFFF_FFFF) begin
      m.op = SM_INIT;
      m.snd_nxt = model[c].snd_nxt;
      m.snd_limit = model[c].snd_limit;
      m.queued_end = model[c].queued_end;
      pending_inits--;
      return m;
    end
    model[c].in_flight = 0;
    if (g.inc != model[c].inc || !model[c].live) begin
      m.op = SM_INELIGIBLE;
      return m;
    end
    m.snd_limit = model[c].snd_limit;
    m.queued_end = model[c].queued_end;
    m.epoch = model[c].epoch;
    m.ctrl = g.ctrl;
    if (g.kind == GRANT_CTRL) begin
      model[c].ctrl_grants++;
      model[c].ctrl.ack &= !g.ctrl.ack;
      model[c].ctrl.wnd_update &= !g.ctrl.wnd_update;
      model[c].ctrl.probe &= !g.ctrl.probe;
      model[c].ctrl.rst &= !g.ctrl.rst;
      model[c].ctrl.syn &= !g.ctrl.syn;
      model[c].ctrl.dupacks = model[c].ctrl.dupacks - g.ctrl.dupacks;
      model[c].ctrl_maybe.ack |= g.ctrl.ack & model[c].ctrl_again.ack;
      model[c].ctrl_maybe.wnd_update |= g.ctrl.wnd_update & model[c].ctrl_again.wnd_update;
      model[c].ctrl_maybe.probe |= g.ctrl.probe & model[c].ctrl_again.probe;
      model[c].ctrl_maybe.rst |= g.ctrl.rst & model[c].ctrl_again.rst;
      model[c].ctrl_maybe.syn |= g.ctrl.syn & model[c].ctrl_again.syn;
      model[c].ctrl_maybe.dupacks = DUPACK_W'(int'(model[c].ctrl_maybe.dupacks) + int'(model[c].ctrl_again.dupacks) > DUPACK_MAX ? DUPACK_MAX :
                                       int'(model[c].ctrl_maybe.dupacks) + int'(model[c].ctrl_again.dupacks));
    end
    model[c].ctrl_again = '0;
    seg = data_avail(c);
    if (seg > model[c].mss) seg = model[c].mss;
    if (model[c].rtx_work > 0) begin
      model[c].rtx_work--;
      m.op = SM_LIMIT;
    end else if (seg > 0) begin
      model[c].snd_nxt = model[c].snd_nxt + seq_t'(seg);
      if (count_bytes) model[c].bytes += seg;
      m.op = SM_LIMIT;
    end else if (g.kind == GRANT_CTRL) begin
      m.op = SM_LIMIT;
    end else begin
      m.op = SM_INELIGIBLE;
      model[c].empty_grants++;
    end
    m.snd_nxt = model[c].snd_nxt;
    return m;
  endfunction

  // Grant checks
  task automatic take_grant(input grant_t g);
    int c;
    c = int'(g.conn);
    if (c >= N_CONN) fail("grant for a connection out of range");
    if (g.inc == model[c].inc && model[c].live) begin
      if (model[c].in_flight) fail($sformatf("second grant in flight for connection %0d", c));
      model[c].in_flight = 1;
      model[c].grants++;
      if (g.kind == GRANT_CTRL) begin
        ctrl_bits_t may;
        may = model[c].ctrl | model[c].ctrl_maybe;
        may.dupacks = 3'(int'(model[c].ctrl.dupacks) + int'(model[c].ctrl_maybe.dupacks) > 7 ? 7 :
                         int'(model[c].ctrl.dupacks) + int'(model[c].ctrl_maybe.dupacks));
        if ((g.ctrl.ack && !may.ack) || (g.ctrl.wnd_update && !may.wnd_update) ||
            (g.ctrl.probe && !may.probe) || (g.ctrl.rst && !may.rst) ||
            (g.ctrl.syn && !may.syn) || (g.ctrl.dupacks > may.dupacks)) begin
          fail($sformatf("control grant for connection %0d carries bits not requested", c));
        end
        if (g.ctrl == '0) fail("control grant without control bits");
        model[c].ctrl_maybe.ack &= !g.ctrl.ack;
        model[c].ctrl_maybe.wnd_update &= !g.ctrl.wnd_update;
        model[c].ctrl_maybe.probe &= !g.ctrl.probe;
        model[c].ctrl_maybe.rst &= !g.ctrl.rst;
        model[c].ctrl_maybe.syn &= !g.ctrl.syn;
        model[c].ctrl_maybe.dupacks = (g.ctrl.dupacks > model[c].ctrl.dupacks) ?
            model[c].ctrl_maybe.dupacks - (g.ctrl.dupacks - model[c].ctrl.dupacks) : model[c].ctrl_maybe.dupacks;
      end else if (g.kind != GRANT_DATA) begin
        fail("unexpected grant kind");
      end
    end
    fb_q.push_back('{due: cycle + fb_min + int'($urandom_range(0, fb_span)), g: g});
  endtask

  // Drive and sample
  // Time input at 480 MHz
  always @(posedge clk) begin
    time_ps <= time_ps + 2083;
    time_ns <= 64'(time_ps / 1000);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) fail("watchdog");
    if (rst_n) begin
      if (grant_valid && grant_ready) take_grant(grant);
      if (barrier_ack) barrier_acks++;

      grant_ready <= ($urandom_range(0, 99) < ready_pct);
      rx_valid <= 1'b0;
      tx_valid <= 1'b0;
      build_valid <= 1'b0;
      if (init_done) begin
        // W cycle: the transmit compute of a due event, or a receive message
        if (forced_q.size() != 0) begin
          tx_valid <= 1'b1;
          tx_msg   <= forced_q.pop_front();
        end else if (!hold_feedback && fb_q.size() != 0 && fb_q[0].due <= cycle && space_ok) begin
          tx_valid <= 1'b1;
          tx_msg   <= run_event(fb_q[0].g);
          void'(fb_q.pop_front());
        end else if (rx_q.size() != 0 && space_ok && $urandom_range(0, 3) != 0) begin
          rx_valid <= 1'b1;
          rx_msg   <= rx_q.pop_front();
        end
        if (build_q.size() != 0 && $urandom_range(0, 3) == 0) begin
          build_valid <= 1'b1;
          build_msg   <= build_q.pop_front();
        end
      end
    end
  end

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(input int quiet);
    int idle;
    idle = 0;
    while (idle < quiet) begin
      @(posedge clk);
      if (fb_q.size() == 0 && rx_q.size() == 0 && forced_q.size() == 0 && build_q.size() == 0 && !grant_valid)
        idle++;
      else idle = 0;
    end
  endtask

  // Nothing the model still owes may be left once the scheduler is quiet
  task automatic check_all_served(input string phase);
    for (int c = 0; c < N_CONN; c++) begin
      if (!model[c].live) continue;
      if (model[c].ctrl != '0) fail($sformatf("%s: control bits of %0d never granted", phase, c));
      if (model[c].rtx_work != 0)
        fail($sformatf("%s: retransmission of %0d never granted", phase, c));
      if (data_avail(c) != 0) fail($sformatf("%s: data of %0d never granted", phase, c));
    end
    $display("%s: all work served", phase);
  endtask

  // DRR fairness among backlogged connections with unequal segment sizes
  task automatic phase_fairness();
    longint lo;
    longint hi;
    longint bound;
    for (int c = 0; c < N_ACTIVE; c++) begin
      open_conn(c, $urandom(), 200 + int'($urandom_range(0, MAX_SEG - 200)));
      model[c].bytes = 0;
      queue_data(c, 2000000);
      open_window(c, 4000000);
    end
    ready_pct = 100;
    wait_cycles(3000);
    count_bytes = 1;
    wait_cycles(20000);
    count_bytes = 0;
    lo = model[0].bytes;
    hi = model[0].bytes;
    for (int c = 0; c < N_ACTIVE; c++) begin
      if (model[c].bytes < lo) lo = model[c].bytes;
      if (model[c].bytes > hi) hi = model[c].bytes;
    end
    bound = 2 * QUANTUM + 2 * MAX_SEG;
    $display("fairness: bytes per connection between %0d and %0d, bound on spread %0d", lo, hi,
             bound);
    for (int c = 0; c < N_ACTIVE; c++)
      $display(
          "conn %0d mss %0d bytes %0d grants %0d", c, model[c].mss, model[c].bytes, model[c].grants
      );
    if (lo == 0) fail("a backlogged connection sent nothing");
    if (hi - lo > bound) fail("deficit round robin spread beyond its bound");
    // Stop the backlog and let the queued data run out
    for (int c = 0; c < N_ACTIVE; c++) begin
      close_conn(c);
    end
    drain(200);
  endtask

  // Control requests go ahead of backlogged data
  task automatic phase_control();
    int start;
    int target;
    ctrl_bits_t bits;
    for (int c = 0; c < N_ACTIVE; c++) begin
      open_conn(c, $urandom(), 1448);
      queue_data(c, 400000);
      open_window(c, 400000);
    end
    ready_pct = 100;
    wait_cycles(2000);
    for (int round = 0; round < 40; round++) begin
      target = int'($urandom_range(0, N_ACTIVE - 1));
      bits = '0;
      bits.ack = 1'b1;
      bits.dupacks = 3'($urandom_range(0, 2));
      request_ctrl(target, bits);
      start = cycle;
      while (model[target].ctrl != '0) begin
        @(posedge clk);
        if (cycle - start > 150) fail($sformatf("control for %0d waited behind data", target));
      end
      wait_cycles(int'($urandom_range(5, 60)));
    end
    $display("control: 40 requests served ahead of backlogged data");
    for (int c = 0; c < N_ACTIVE; c++) begin
      close_conn(c);
    end
    drain(200);
  endtask

  // Random traffic with back-pressure, recovery, control and stale messages
  task automatic phase_random();
    ctrl_bits_t bits;
    sched_msg_t m;
    for (int c = 0; c < N_CONN; c++) begin
      open_conn(c, $urandom(), 100 + int'($urandom_range(0, MAX_SEG - 100)));
    end
    ready_pct = 40;
    fb_span   = 40;
    for (int step = 0; step < 4000; step++) begin
      int c;
      c = int'($urandom_range(0, N_CONN - 1));
      unique case ($urandom_range(
          0, 9
      ))
        0, 1, 2: queue_data(c, int'($urandom_range(1, 6000)));
        3, 4: open_window(c, int'($urandom_range(1, 8000)));
        5: begin
          bits = ctrl_bits_t'($urandom_range(1, 31) << 3);
          request_ctrl(c, bits);
        end
        6: start_recovery(c, int'($urandom_range(1, 3)));
        7: begin
          // Stale incarnation must be ignored
          m = base_msg(c, SM_CTRL);
          m.inc = model[c].inc - 1'b1;
          m.ctrl.syn = 1'b1;
          rx_q.push_back(m);
        end
        default: begin
        end
      endcase
      wait_cycles(int'($urandom_range(1, 6)));
    end
    drain(400);
    check_all_served("random");
  endtask

  // Second-review case 2: a late ineligible report must not cancel a new send
  task automatic phase_ineligible_race();
    sched_msg_t m;
    int c;
    int grants_before;
    c = 5;
    ready_pct = 100;
    fb_span = 0;
    open_conn(c, 32'hFFFF_F000, 1000);
    drain(50);
    // Stale report: the grant saw the old queue end, the host has queued more
    hold_feedback = 1;
    queue_data(c, 500);
    wait_cycles(30);
    if (!model[c].in_flight) fail("race: no grant for queued data");
    queue_data(c, 700);
    wait_cycles(30);
    m = base_msg(c, SM_INELIGIBLE);
    m.snd_nxt = model[c].snd_nxt;
    m.snd_limit = model[c].snd_limit;
    m.queued_end = model[c].queued_end - 32'd700;
    m.epoch = model[c].epoch;
    fb_q.delete();
    model[c].in_flight = 0;
    hold_feedback = 0;
    forced_q.push_back(m);
    grants_before = model[c].grants;
    drain(100);
    if (model[c].grants == grants_before)
      fail("race: stale ineligible report cancelled the new send");
    if (data_avail(c) != 0) fail("race: queued data left unsent");

    // Matching report: the connection stays quiet until something changes
    model[c].mss = 100000;
    queue_data(c, 300);
    hold_feedback = 1;
    wait_cycles(30);
    if (!model[c].in_flight) fail("race: no grant for the second send");
    m = base_msg(c, SM_INELIGIBLE);
    m.snd_nxt = model[c].snd_nxt;
    m.snd_limit = model[c].snd_limit;
    m.queued_end = model[c].queued_end;
    m.epoch = model[c].epoch;
    fb_q.delete();
    model[c].in_flight = 0;
    forced_q.push_back(m);
    grants_before = model[c].grants;
    hold_feedback = 0;
    wait_cycles(100);
    if (model[c].grants != grants_before) fail("race: matching ineligible report did not block");
    open_window(c, 10);
    drain(100);
    if (model[c].grants == grants_before) fail("race: a new send limit did not unblock");
    $display("ineligible race: stale report ignored, matching report honoured");
    close_conn(c);
    drain(50);
  endtask

  // Barrier drops the connection and acknowledges once
  task automatic phase_barrier();
    int c;
    int acks;
    c = 9;
    open_conn(c, 32'h1000, 1448);
    ready_pct = 0;
    queue_data(c, 50000);
    open_window(c, 60000);
    wait_cycles(60);
    acks = barrier_acks;
    @(posedge clk);
    barrier_valid <= 1'b1;
    barrier.conn  <= conn_id_t'(c);
    barrier.inc   <= model[c].inc;
    wait_cycles(20);
    barrier_valid <= 1'b0;
    wait_cycles(5);
    if (barrier_acks != acks + 1) fail("barrier acknowledged other than once");
    model[c].live = 0;
    ready_pct = 100;
    drain(100);
    // A new incarnation on the same ID starts clean
    open_conn(c, 32'h9000, 1448);
    queue_data(c, 3000);
    drain(100);
    if (data_avail(c) != 0) fail("barrier: new incarnation not served");
    $display("barrier: one acknowledgement, new incarnation served");
    close_conn(c);
    drain(50);
  endtask

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    cfg.pace_lead_ns = 16'd1200;
    // A time base past 2^39 ns makes a booked end left at zero look far ahead
    if (!$value$plusargs("time_base_ns=%d", time_base_ns)) time_base_ns = 0;
    time_ps = time_base_ns * 1000;
    time_ns = 64'(time_base_ns);
    rx_valid = 1'b0;
    tx_valid = 1'b0;
    build_valid = 1'b0;
    rx_msg = '0;
    tx_msg = '0;
    build_msg = '0;
    grant_ready = 1'b0;
    barrier_valid = 1'b0;
    barrier = '0;
    cycle = 0;
    errors = 0;
    hold_feedback = 0;
    ready_pct = 100;
    fb_min = 8;
    fb_span = 20;
    barrier_acks = 0;
    count_bytes = 0;
    pending_inits = 0;
    for (int c = 0; c < N_CONN; c++) begin
      model[c] = '{default: 0};
    end
    wait_cycles(5);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    phase_fairness();
    phase_control();
    phase_ineligible_race();
    phase_barrier();
    phase_random();

    $display("finished at cycle %0d", cycle);
    $display("TEST PASSED");
    $finish;
  end

endmodule

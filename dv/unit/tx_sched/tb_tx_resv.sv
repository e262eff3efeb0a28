// Directed testbench of the wire-time bookings: the kind of a booking whose
// frame goes to the other queue, the latest booking taken back, the order of
// the booking choice, the yield of a paced grant's gap to unpaced data, and
// control and raw frames beside paced load at the line rate
module tb_tx_resv;
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;

  localparam int CYCLE_PS = 2083;
  localparam int LEAD_NS = 1200;
  localparam int PACED_LEAD_NS = LEAD_NS + 192;
  // Mux timing of the data gate, as in bmj_tx_build_out_pick
  localparam int SEG_LOOK_NS = 15;
  localparam longint WIRE_Q16_PER_BYTE = 5243;
  localparam int FULL_WIRE = 1538;
  localparam int CTRL_WIRE = 142;

  logic clk;
  logic rst_n;
  longint time_ps;
  logic [63:0] time_ns;
  logic req_valid;
  grant_req_t req;
  logic raw_valid;
  logic [15:0] raw_len;
  logic raw_ready;
  logic [39:0] raw_depart;
  logic started_valid;
  logic [39:0] started_ns;
  logic grant_valid;
  grant_t grant;
  logic kind_valid;
  logic kind_ctrl;
  logic [39:0] kind_ns;
  logic next_valid;
  logic [39:0] next_ns;
  logic after_valid;
  logic [39:0] after_ns;
  logic prot_valid;
  logic [39:0] prot_ns;
  logic ctrl_raw_valid;
  logic [39:0] ctrl_raw_ns;
  logic cand_valid;
  logic [39:0] cand_start;
  logic [31:0] cand_wire_q16;
  logic early_ok;
  logic settled;
  logic other_waiting;
  logic data_waiting;
  logic open;
  logic [$clog2(PACE_GRANT_DEPTH+1)-1:0] paced_count;
  logic starve_event;
  logic ctrl_pop;
  int starve_events;
  logic unused;

  bmj_tx_sched_resv dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_now_ns       (time_ns[PACE_NS_W-1:0]),
      .i_now_lead_ns  (time_ns[PACE_NS_W-1:0] + PACE_NS_W'(LEAD_NS)),
      .i_now_paced_ns (time_ns[PACE_NS_W-1:0] + PACE_NS_W'(PACED_LEAD_NS)),
      .i_ctrl_listed  (other_waiting),
      .i_data_listed  (1'b0),
      .i_data_waiting (data_waiting),
      .i_ctrl_pop     (ctrl_pop),
      .i_data_pop     (1'b0),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_req_ready    (),
      .o_count        (),
      .o_paced_count  (paced_count),
      .o_open         (open),
      .o_grant_valid  (grant_valid),
      .i_grant_ready  (1'b1),
      .o_grant        (grant),
      .i_raw_valid    (raw_valid),
      .i_raw_len      (raw_len),
      .o_raw_ready    (raw_ready),
      .o_raw_depart_ns(raw_depart),
      .i_lane_valid   (1'b0),
      .i_lane_len     (16'd0),
      .i_started_valid(started_valid),
      .i_started_ns   (started_ns),
      .i_kind_valid   (kind_valid),
      .i_kind_ctrl    (kind_ctrl),
      .i_kind_ns      (kind_ns),
      .o_next_valid   (next_valid),
      .o_next_ns      (next_ns),
      .o_after_valid  (after_valid),
      .o_after_ns     (after_ns),
      .o_prot_valid   (prot_valid),
      .o_prot_ns      (prot_ns),
      .o_ctrl_raw_valid(ctrl_raw_valid),
      .o_ctrl_raw_ns  (ctrl_raw_ns),
      .o_starve_event (starve_event)
  );

  // The data gate of the mux, which leaves room for control and raw bookings only
  bmj_tx_gate #(
      .LOOK_NS(SEG_LOOK_NS),
      .TAG_W  (8)
  ) u_data_gate (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_ns      (time_ns),
      .i_next_valid   (ctrl_raw_valid),
      .i_next_ns      (ctrl_raw_ns),
      .i_after_valid  (1'b0),
      .i_after_ns     ('0),
      .i_wire_free    ({time_ns[39:0], 16'd0}),
      .i_cand_valid   (cand_valid),
      .i_cand_tag     (8'd1),
      .i_cand_wire_q16(cand_wire_q16),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (1'b0),
      .i_cand_start_ns(cand_start),
      .o_at_start     (),
      .o_early_ok     (early_ok),
      .o_lane_ok      (),
      .o_given_up     (),
      .o_settled      (settled)
  );

  assign unused = ^{next_valid, next_ns, after_valid, after_ns};

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) begin
    if (rst_n && starve_event) starve_events <= starve_events + 1;
  end

  always @(posedge clk) begin
    time_ps <= time_ps + CYCLE_PS;
    time_ns <= 64'((time_ps + CYCLE_PS) / 1000);
  end

  task automatic fail(input string what);
    $display("TEST FAILED: %s (time %0d ns)", what, time_ns);
    $fatal(1, "TEST FAILED");
  endtask

  function automatic longint now_ns();
    return longint'(time_ns);
  endfunction

  // Every control or unpaced grant comes from a list pop two cycles ahead
  task automatic pop_list();
    @(negedge clk);
    ctrl_pop = 1'b1;
    @(negedge clk);
    ctrl_pop = 1'b0;
  endtask

  // One grant of the given kind and wire bytes; returns its booked start
  task automatic book(input int conn, input grant_kind_e kind, input int bytes,
                      output longint depart);
    int waited;
    if (kind != GRANT_PACED) pop_list();
    @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.grant.conn = conn_id_t'(conn);
    req.grant.kind = kind;
    req.ideal = '0;
    req.wire_bytes = PACE_BYTES_W'(bytes);
    @(negedge clk);
    req_valid = 1'b0;
    waited = 0;
    while (!grant_valid) begin
      @(negedge clk);
      if (++waited > 2000) fail($sformatf("grant of connection %0d never booked", conn));
    end
    depart = longint'(grant.depart_ns);
  endtask

  // A raw frame's booking, asked for in one cycle and answered later
  task automatic book_raw(input int len, output longint depart);
    int waited;
    @(negedge clk);
    raw_valid = 1'b1;
    raw_len = 16'(len);
    @(negedge clk);
    raw_valid = 1'b0;
    waited = 0;
    while (!raw_ready) begin
      @(negedge clk);
      if (++waited > 2000) fail("raw frame never booked");
    end
    depart = longint'(raw_depart);
  endtask

  // The mux starts the frame of a booking
  task automatic start(input longint depart);
    @(negedge clk);
    started_valid = 1'b1;
    started_ns = 40'(depart);
    @(negedge clk);
    started_valid = 1'b0;
  endtask

  // The builder reports the queue a booked frame went to
  task automatic report(input longint depart, input bit ctrl);
    @(negedge clk);
    kind_valid = 1'b1;
    kind_ctrl = ctrl;
    kind_ns = 40'(depart);
    @(negedge clk);
    kind_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  task automatic expect_first(input string what, input logic valid, input logic [39:0] ns,
                              input bit want_valid, input longint want_ns);
    if (valid !== want_valid || (want_valid && longint'(ns) != want_ns))
      fail($sformatf("%s: %0d at %0d, expected %0d at %0d", what, valid, ns, want_valid, want_ns));
  endtask

  // Data gate verdict for a full frame starting at the next pick
  task automatic data_verdict(input longint start, output bit ok);
    @(negedge clk);
    cand_valid = 1'b1;
    cand_start = 40'(start);
    cand_wire_q16 = 32'(longint'(FULL_WIRE) * WIRE_Q16_PER_BYTE);
    repeat (3) @(negedge clk);
    if (!settled) fail("data gate verdict not settled");
    ok = early_ok;
    cand_valid = 1'b0;
  endtask

  task automatic wait_until(input longint ns);
    while (now_ns() < ns) @(negedge clk);
  endtask

  longint data_a;
  longint data_b;
  longint ctrl_c;
  longint ctrl_d;
  longint data_e;
  longint full_ns;
  bit ok;
  string test_case;

  task automatic case_kind();
    // Two data grants and a control grant, booked back to back
    book(1, GRANT_DATA, FULL_WIRE, data_a);
    book(2, GRANT_DATA, FULL_WIRE, data_b);
    book(3, GRANT_CTRL, CTRL_WIRE, ctrl_c);
    repeat (4) @(negedge clk);
    if (!(data_a < data_b && data_b < ctrl_c)) fail("bookings out of start order");
    expect_first("control or raw booking", ctrl_raw_valid, ctrl_raw_ns, 1, ctrl_c);
    expect_first("protected booking", prot_valid, prot_ns, 1, ctrl_c);

    // The first data grant found nothing to send and built a pure ACK, which
    // goes to the control queue. Its booking is then a control booking, for
    // the data gate and for lane frames.
    report(data_a, 1'b1);
    expect_first("control or raw booking after the pure ACK", ctrl_raw_valid, ctrl_raw_ns, 1, data_a);
    expect_first("protected booking after the pure ACK", prot_valid, prot_ns, 1, data_a);

    // The second data segment may go early only if it ends before the pure
    // ACK's booking. A start 100 ns before that booking would run into it.
    wait_until(data_a - 100 - SEG_LOOK_NS);
    data_verdict(data_b, ok);
    if (ok) fail("data segment allowed early into the booking of a pure ACK of the control queue");
    $display("data segment held back from the pure ACK's booking");

    // A control grant whose frame goes to the data queue (a FIN) leaves room
    // only for the control and raw bookings behind it
    book(4, GRANT_CTRL, CTRL_WIRE, ctrl_d);
    book(5, GRANT_DATA, FULL_WIRE, data_e);
    repeat (4) @(negedge clk);
    report(ctrl_d, 1'b0);
    wait_until(data_a + 20);
    expect_first("control or raw booking after the pure ACK started", ctrl_raw_valid, ctrl_raw_ns, 1,
                 ctrl_c);
    wait_until(ctrl_c + 20);
    expect_first("control or raw booking after the FIN moved", ctrl_raw_valid, ctrl_raw_ns, 0, 0);
    expect_first("protected booking after the FIN moved", prot_valid, prot_ns, 0, 0);

    // With no control booking left, a data segment that fits goes early
    data_verdict(data_e, ok);
    if (!ok) fail("data segment held back with no control or raw booking waiting");
  endtask

  // Every booking follows the end of those before it. The latest one is taken
  // back when its frame starts while the end before it lies at least 256 ns
  // ahead, and the end returns there. A start at the booked time gives
  // nothing back.
  task automatic case_return();
    longint raw_r;
    longint raw_s;
    longint raw_t;
    longint end_a;
    longint end_b;
    longint data_c;
    longint data_d;
    longint data_f;
    book(1, GRANT_DATA, FULL_WIRE, data_a);
    end_a = ((data_a <<< 16) + longint'(FULL_WIRE) * WIRE_Q16_PER_BYTE + 65535) >>> 16;
    book_raw(1000, raw_r);
    if (raw_r < end_a - 1 || raw_r > end_a) fail($sformatf("raw frame booked at %0d, not behind the end %0d", raw_r, end_a));
    start(raw_r);
    repeat (4) @(negedge clk);
    book(2, GRANT_DATA, FULL_WIRE, data_c);
    if (data_c < end_a - 1 || data_c > end_a)
      fail($sformatf("data booked at %0d after the raw frame started early, expected the end before it, %0d",
                     data_c, end_a));
    $display("raw frame started early: its booking was taken back");

    // A frame that starts at its booked time keeps its wire time
    end_b = ((data_c <<< 16) + longint'(FULL_WIRE) * WIRE_Q16_PER_BYTE + 65535) >>> 16;
    book_raw(1000, raw_s);
    if (raw_s < end_b - 1 || raw_s > end_b) fail($sformatf("raw frame booked at %0d, not behind the end %0d", raw_s, end_b));
    wait_until(raw_s - 10);
    start(raw_s);
    repeat (4) @(negedge clk);
    book_raw(100, raw_t);
    if (raw_t < raw_s + (longint'(1000 + 24) * 8) / 100)
      fail($sformatf("raw frame booked at %0d inside the raw frame that started on time at %0d", raw_t, raw_s));
    book(3, GRANT_DATA, FULL_WIRE, data_d);

    // Only the latest booking comes back: a start of an earlier one gives nothing
    book(4, GRANT_DATA, FULL_WIRE, data_f);
    start(data_d);
    repeat (4) @(negedge clk);
    book(5, GRANT_DATA, FULL_WIRE, data_a);
    if (data_a < data_f + full_ns)
      fail($sformatf("data booked at %0d inside the booking at %0d after an earlier one started", data_a, data_f));
    $display("frames started on time or behind the latest booking give nothing back");
  endtask

  // Bookings in the order of the choice. Four paced grants far behind their
  // ideal departures, a raw frame and an unpaced grant all wait. The paced
  // grants book first, however late, then the raw frame, then the unpaced
  // grant, with no turns between them.
  string order_seen;

  always @(posedge clk) begin
    if (rst_n && grant_valid) order_seen <= {order_seen, (grant.kind == GRANT_PACED) ? "P" :
                                             (grant.kind == GRANT_CTRL) ? "C" : "D"};
    else if (rst_n && raw_ready) order_seen <= {order_seen, "R"};
  end

  task automatic case_order();
    longint ideal_ns;
    order_seen = "";
    ideal_ns = now_ns() - 2000;
    for (int k = 0; k < 4; k++) begin
      @(negedge clk);
      req_valid = 1'b1;
      req = '0;
      req.grant.conn = conn_id_t'(10 + k);
      req.grant.kind = GRANT_PACED;
      req.ideal = pace_t'((ideal_ns + 10 * k) <<< 16);
      req.wire_bytes = PACE_BYTES_W'(FULL_WIRE);
    end
    @(negedge clk);
    req_valid = 1'b0;
    ctrl_pop = 1'b1;
    @(negedge clk);
    ctrl_pop = 1'b0;
    @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.grant.conn = conn_id_t'(20);
    req.grant.kind = GRANT_DATA;
    req.wire_bytes = PACE_BYTES_W'(FULL_WIRE);
    raw_valid = 1'b1;
    raw_len = 16'd1000;
    @(negedge clk);
    req_valid = 1'b0;
    raw_valid = 1'b0;
    wait_until(now_ns() + 3000);
    $display("booking order %s", order_seen);
    if (order_seen != "PPPPRD")
      fail($sformatf("bookings in the order %s, expected PPPPRD", order_seen));
    if (starve_events != 0) fail($sformatf("wait bound fired %0d times without starvation", starve_events));
  endtask

  // A paced grant whose ideal departure lies ahead of the horizon by less
  // than a standard frame plus 16 ns yields that gap while unpaced data waits
  // in the round: the unpaced grant books first and the paced one behind it.
  // After a frame starts more than 8 ns late it books at its ideal departure
  // instead, for about 1 us, and then yields again.
  localparam int YIELD_AHEAD_NS = 250;
  localparam int YIELD_GAP_NS = 80;
  localparam int LATE_HOLD_NS = 1024;

  longint paced_seen_ns;

  always @(posedge clk) begin
    if (rst_n && grant_valid && grant.kind == GRANT_PACED) paced_seen_ns <= longint'(grant.depart_ns);
  end

  task automatic paced_beside_unpaced(input bit want_yield, input string what);
    longint ideal_ns;
    longint data_ns;
    longint paced_ns;
    int waited;
    data_waiting = 1'b1;
    ideal_ns = now_ns() + LEAD_NS + YIELD_AHEAD_NS;
    @(negedge clk);
    req_valid = 1'b1;
    req = '0;
    req.grant.conn = conn_id_t'(30);
    req.grant.kind = GRANT_PACED;
    req.ideal = pace_t'(ideal_ns <<< 16);
    req.wire_bytes = PACE_BYTES_W'(FULL_WIRE);
    paced_seen_ns = -1;
    @(negedge clk);
    req_valid = 1'b0;
    wait_until(ideal_ns - LEAD_NS - YIELD_GAP_NS);
    if (want_yield && paced_seen_ns >= 0)
      fail($sformatf("%s: paced grant booked at %0d without yielding", what, paced_seen_ns));
    book(31, GRANT_DATA, FULL_WIRE, data_ns);
    waited = 0;
    while (paced_seen_ns < 0) begin
      @(negedge clk);
      if (++waited > 2000) fail($sformatf("%s: paced grant never booked", what));
    end
    paced_ns = paced_seen_ns;
    data_waiting = 1'b0;
    $display("%s: ideal departure %0d, paced booked %0d ns after it, unpaced %0d ns after it", what, ideal_ns,
             paced_ns - ideal_ns, data_ns - ideal_ns);
    if (want_yield) begin
      if (!(data_ns < ideal_ns && paced_ns >= data_ns + full_ns && paced_ns <= data_ns + full_ns + 1))
        fail($sformatf("%s: paced grant booked at %0d and unpaced at %0d, expected the paced one behind the unpaced one across %0d",
                       what, paced_ns, data_ns, ideal_ns));
    end else begin
      if (!(paced_ns == ideal_ns && data_ns >= paced_ns + full_ns))
        fail($sformatf("%s: paced grant booked at %0d and unpaced at %0d, expected the paced one at its ideal departure %0d",
                       what, paced_ns, data_ns, ideal_ns));
    end
    wait_until(now_ns() + LEAD_NS + 2 * full_ns);
  endtask

  task automatic case_yield();
    paced_beside_unpaced(1, "wire on time");
    start(now_ns() - 20);
    paced_beside_unpaced(0, "after a frame started 20 ns late");
    wait_until(now_ns() + LATE_HOLD_NS);
    paced_beside_unpaced(1, "after the pause");
  endtask

  // Eight paced connections at 640 ps per byte (41,943 in Q16), 1,538 bytes a
  // frame, released as the calendar does once the ideal departure is the
  // paced lead away. Together they ask for a frame every 123.04 ns, exactly
  // the wire time a full frame books.
  localparam int PACED_CONNS = 8;
  localparam longint PACED_STEP_Q16 = 64'd41943 * FULL_WIRE;
  localparam int CTRL_CONN = 100;
  // A waiting control, raw or unpaced request is booked within this long of
  // the last booking of one of them, or of the start of its wait
  localparam int OTHERS_BOUND_NS = 2000;

  bit paced_on;
  bit ctrl_ask;
  longint paced_ideal_q16[PACED_CONNS];
  int paced_next;
  longint paced_grants;
  longint last_paced_ns;
  longint ctrl_booked_ns;
  longint ctrl_depart_ns;

  always @(negedge clk) begin
    if (rst_n && (paced_on || ctrl_ask)) begin
      req_valid = 1'b0;
      if (ctrl_ask) begin
        req_valid = 1'b1;
        req = '0;
        req.grant.conn = conn_id_t'(CTRL_CONN);
        req.grant.kind = GRANT_CTRL;
        req.wire_bytes = PACE_BYTES_W'(CTRL_WIRE);
        ctrl_ask = 1'b0;
      end else if ((paced_ideal_q16[paced_next] >>> 16) <= now_ns() + PACED_LEAD_NS &&
                   int'(paced_count) < PACE_GRANT_DEPTH - 1) begin
        req_valid = 1'b1;
        req = '0;
        req.grant.conn = conn_id_t'(paced_next);
        req.grant.kind = GRANT_PACED;
        req.ideal = pace_t'(paced_ideal_q16[paced_next]);
        req.wire_bytes = PACE_BYTES_W'(FULL_WIRE);
        paced_ideal_q16[paced_next] += PACED_STEP_Q16;
        paced_next = (paced_next + 1) % PACED_CONNS;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && grant_valid) begin
      if (grant.kind == GRANT_PACED) begin
        paced_grants <= paced_grants + 1;
        last_paced_ns <= now_ns();
      end else if (int'(grant.conn) == CTRL_CONN) begin
        ctrl_booked_ns <= now_ns();
        ctrl_depart_ns <= longint'(grant.depart_ns);
      end
    end
  end

  // The scheduler's front pops a listed control connection only while the
  // bookings are open, and its grant reaches the bookings a few cycles later.
  // The pop in flight still counts as waiting.
  always @(negedge clk) begin
    if (rst_n && other_waiting && open) begin
      ctrl_pop = 1'b1;
      @(negedge clk);
      ctrl_pop = 1'b0;
      other_waiting = 1'b0;
      repeat (2) @(negedge clk);
      ctrl_ask = 1'b1;
    end
  end

  task automatic expect_paced_flowing(input string what);
    if (now_ns() - last_paced_ns > 1000) fail($sformatf("paced bookings stopped %s", what));
  endtask

  task automatic ask_ctrl(output longint booked);
    longint asked;
    ctrl_booked_ns = -1;
    asked = now_ns();
    pop_list();
    @(negedge clk);
    ctrl_ask = 1'b1;
    while (ctrl_booked_ns < 0) begin
      @(negedge clk);
      if (now_ns() - asked > 10 * OTHERS_BOUND_NS) fail("control grant never booked beside paced load");
    end
    booked = ctrl_booked_ns;
  endtask

  // Paced load at exactly the line rate. Raw frames and control grants must
  // still be booked within the bound, one kind after the other and both at
  // once, and control goes first.
  task automatic case_starve();
    longint asked;
    longint raw_at;
    longint ctrl_at;
    longint depart;
    for (int k = 0; k < PACED_CONNS; k++) begin
      paced_ideal_q16[k] = ((now_ns() + PACED_LEAD_NS) <<< 16) + longint'(k) * (PACED_STEP_Q16 / PACED_CONNS);
    end
    paced_next = 0;
    paced_grants = 0;
    last_paced_ns = now_ns();
    paced_on = 1'b1;
    wait_until(now_ns() + 5000);
    expect_paced_flowing("before the first raw frame");

    for (int round = 0; round < 4; round++) begin
      asked = now_ns();
      book_raw(1000, depart);
      raw_at = now_ns();
      if (raw_at - asked > OTHERS_BOUND_NS)
        fail($sformatf("raw frame booked %0d ns after it was asked for", raw_at - asked));
      $display("round %0d: raw frame booked %0d ns after its request", round, raw_at - asked);
      wait_until(now_ns() + 300);
      asked = now_ns();
      ask_ctrl(ctrl_at);
      if (ctrl_at - asked > OTHERS_BOUND_NS)
        fail($sformatf("control grant booked %0d ns after it was asked for", ctrl_at - asked));
      $display("round %0d: control grant booked %0d ns after its request", round, ctrl_at - asked);
      expect_paced_flowing($sformatf("in round %0d", round));
      wait_until(now_ns() + 2000);
    end

    // Both at once: the control grant goes first and the raw frame follows
    // within the bound of that booking
    ctrl_booked_ns = -1;
    @(negedge clk);
    raw_valid = 1'b1;
    raw_len = 16'd200;
    ctrl_pop = 1'b1;
    asked = now_ns();
    @(negedge clk);
    raw_valid = 1'b0;
    ctrl_pop = 1'b0;
    @(negedge clk);
    ctrl_ask = 1'b1;
    @(negedge clk);
    raw_valid = 1'b0;
    raw_at = -1;
    while (raw_at < 0) begin
      @(negedge clk);
      if (raw_ready) raw_at = now_ns();
      if (now_ns() - asked > 10 * OTHERS_BOUND_NS) fail("raw frame never booked beside paced load");
    end
    if (ctrl_booked_ns < 0) fail("raw frame booked ahead of a waiting control grant");
    if (ctrl_booked_ns - asked > OTHERS_BOUND_NS)
      fail($sformatf("control grant booked %0d ns after it was asked for", ctrl_booked_ns - asked));
    if (raw_at - ctrl_booked_ns > OTHERS_BOUND_NS)
      fail($sformatf("raw frame booked %0d ns after the control grant", raw_at - ctrl_booked_ns));
    $display("together: control booked after %0d ns, raw frame %0d ns after it",
             ctrl_booked_ns - asked, raw_at - ctrl_booked_ns);

    // A control connection still in the scheduler's list, which is popped
    // only while the bookings are open
    wait_until(now_ns() + 2000);
    ctrl_booked_ns = -1;
    @(negedge clk);
    other_waiting = 1'b1;
    asked = now_ns();
    while (ctrl_booked_ns < 0) begin
      @(negedge clk);
      if (now_ns() - asked > 10 * OTHERS_BOUND_NS) fail("listed control connection never booked");
    end
    if (ctrl_booked_ns - asked > OTHERS_BOUND_NS)
      fail($sformatf("listed control connection booked %0d ns after it was listed", ctrl_booked_ns - asked));
    $display("listed control connection booked %0d ns after it was listed", ctrl_booked_ns - asked);
    expect_paced_flowing("at the end");
    paced_on = 1'b0;
    $display("%0d paced bookings beside the others, wait bound fired %0d times", paced_grants,
             starve_events);
    if (starve_events == 0) fail("others booked beside paced load at the line rate without the wait bound");
  endtask

  initial begin
    rst_n = 1'b0;
    other_waiting = 1'b0;
    data_waiting = 1'b0;
    ctrl_pop = 1'b0;
    paced_on = 1'b0;
    ctrl_ask = 1'b0;
    time_ps = 64'd5_000_000_000;
    time_ns = 64'd5_000_000;
    req_valid = 1'b0;
    req = '0;
    kind_valid = 1'b0;
    kind_ctrl = 1'b0;
    kind_ns = '0;
    cand_valid = 1'b0;
    cand_start = '0;
    cand_wire_q16 = '0;
    raw_valid = 1'b0;
    raw_len = '0;
    started_valid = 1'b0;
    started_ns = '0;
    starve_events = 0;
    repeat (8) @(posedge clk);
    rst_n = 1'b1;
    repeat (8) @(posedge clk);
    full_ns = (longint'(FULL_WIRE) * WIRE_Q16_PER_BYTE) >>> 16;

    if (!$value$plusargs("case=%s", test_case)) test_case = "kind";
    if (test_case == "kind") case_kind();
    else if (test_case == "return") case_return();
    else if (test_case == "starve") case_starve();
    else if (test_case == "order") case_order();
    else if (test_case == "yield") case_yield();
    else fail($sformatf("unknown case %s", test_case));
    if (test_case != "starve" && starve_events != 0)
      fail($sformatf("wait bound fired %0d times with nothing starved", starve_events));
    $display("TEST PASSED (full frame %0d ns)", full_ns);
    $finish;
  end

endmodule

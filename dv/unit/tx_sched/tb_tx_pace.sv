// Pacing testbench of bmj_tx_sched and bmj_tx_gate with a wire model and a booking model
module tb_tx_pace #(
    parameter int DATA_W = 256
);
  import bmj_pkg::*;

  localparam int N_CONN = 64;
  localparam int LEAD_NS = 1200;
  localparam int MSS = 1448;
  localparam int HDR_BYTES = 66;
  localparam int WIRE_EXTRA = 24;
  localparam int FULL_WIRE = 1538;
  localparam int CTRL_WIRE = 142;
  localparam int CTRL_FRAME = 66;
  // The large build's line runs at 100 Gb/s (0.08 ns a byte) and the small
  // build's at 25 Gb/s (0.32 ns a byte)
  localparam bit LARGE = DATA_W >= 256;
  localparam longint WIRE_Q16_PER_BYTE = LARGE ? 5243 : 20972;
  localparam longint WIRE_PS_PER_BYTE = LARGE ? 80 : 320;
  localparam int RETURN_AHEAD_NS = LARGE ? 256 : 640;
  localparam longint PS_TO_Q16 = 67109;
  localparam int CYCLE_PS = 2083;
  localparam int ANCHOR_WINDOW_NS = 200;
  localparam int PACED_LEAD_NS = LEAD_NS + (LARGE ? 192 : 576);
  // Pacing credit and wait bound, eight standard frames at the line rate
  localparam int CREDIT_NS = LARGE ? 1024 : 4096;
  localparam int STARVE_NS = LARGE ? 1024 : 4096;
  // How long before the grant shows the scheduler may have read the time. A
  // paced grant waits for its booking up to the difference of the two leads.
  localparam int GRANT_LAG_NS = 4096;
  localparam int RAW_AHEAD_NS = 32;
  // The testbench starts a frame at the edge that shows the verdict, two
  // cycles after the time the gate used
  localparam int GATE_LOOK_NS = 3;
  localparam int RATE_SKIP_NS = 50_000;

  logic clk;
  logic rst_n;
  logic init_done;
  cfg_t cfg;
  logic [63:0] time_ns;
  longint time_ps;
  longint time_base_ns;
  logic rx_valid;
  sched_msg_t rx_msg;
  logic tx_valid;
  sched_msg_t tx_msg;
  logic space_ok;
  logic grant_valid;
  logic grant_ready;
  // A grant is booked in the model when it shows, which may be before it is taken
  bit grant_booked;
  longint grant_shown_ns;
  grant_t grant;
  logic next_valid;
  logic [39:0] next_ns;
  logic after_valid;
  logic [39:0] after_ns;
  logic started_valid;
  logic [39:0] started_ns;
  logic barrier_ack;
  logic raw_valid;
  logic [15:0] raw_len;
  logic raw_ready;
  logic [39:0] raw_depart;
  logic starve_event;
  int starve_events;

  bmj_tx_sched #(
      .DATA_W(DATA_W),
      .N_CONN(N_CONN)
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
      .i_build_msg_valid(1'b0),
      .i_build_msg      ('0),
      .o_space_ok       (space_ok),
      .o_grant_valid    (grant_valid),
      .i_grant_ready    (grant_ready),
      .o_grant          (grant),
      .o_next_resv_valid(next_valid),
      .o_next_resv_ns   (next_ns),
      .o_after_resv_valid(after_valid),
      .o_after_resv_ns  (after_ns),
      .i_started_valid  (started_valid),
      .i_started_ns     (started_ns),
      .i_lane_wire_valid(1'b0),
      .i_lane_wire_len  (16'd0),
      .i_raw_book_valid (raw_valid),
      .i_raw_book_len   (raw_len),
      .o_raw_book_ready (raw_ready),
      .o_raw_book_depart_ns(raw_depart),
      .i_barrier_valid  (1'b0),
      .i_barrier        ('0),
      .o_barrier_ack    (barrier_ack),
      .o_starve_event   (starve_event)
  );

  // One gate per queue head of the mux: the earliest paced segment, and the
  // control, raw or unpaced frame booked first
  logic paced_cand_valid;
  logic [15:0] paced_cand_len;
  logic [39:0] paced_cand_depart;
  logic [7:0] paced_cand_tag;
  logic paced_ok;
  logic other_cand_valid;
  logic [15:0] other_cand_len;
  logic [39:0] other_cand_depart;
  logic [7:0] other_cand_tag;
  logic other_at;
  logic other_early;
  logic [55:0] wire_free_q16;
  logic [5:0] unused_verdict;

  bmj_tx_gate #(
      .LOOK_NS(GATE_LOOK_NS)
  ) u_gate_paced (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_ns      (time_ns),
      .i_next_valid   (next_valid),
      .i_next_ns      (next_ns),
      .i_after_valid  (after_valid),
      .i_after_ns     (after_ns),
      .i_wire_free    (wire_free_q16),
      .i_cand_valid   (paced_cand_valid),
      .i_cand_tag     (paced_cand_tag),
      .i_cand_wire_q16(32'(longint'(paced_cand_len + 16'd24) * WIRE_Q16_PER_BYTE)),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (1'b1),
      .i_cand_start_ns(paced_cand_depart),
      .o_at_start     (paced_ok),
      .o_early_ok     (unused_verdict[0]),
      .o_lane_ok      (unused_verdict[1]),
      .o_given_up     (unused_verdict[2])
  );

  bmj_tx_gate #(
      .LOOK_NS(GATE_LOOK_NS)
  ) u_gate_other (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_time_ns      (time_ns),
      .i_next_valid   (next_valid),
      .i_next_ns      (next_ns),
      .i_after_valid  (after_valid),
      .i_after_ns     (after_ns),
      .i_wire_free    (wire_free_q16),
      .i_cand_valid   (other_cand_valid),
      .i_cand_tag     (other_cand_tag),
      .i_cand_wire_q16(32'(longint'(other_cand_len + 16'd24) * WIRE_Q16_PER_BYTE)),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (1'b0),
      .i_cand_start_ns(other_cand_depart),
      .o_at_start     (other_at),
      .o_early_ok     (other_early),
      .o_lane_ok      (unused_verdict[3]),
      .o_given_up     (unused_verdict[4])
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Connection model
  typedef struct {
    bit live;
    inc_t inc;
    seq_t snd_nxt;
    seq_t snd_limit;
    seq_t queued_end;
    ctrl_bits_t ctrl;
    bit paced;
    int ps_per_byte;
    longint rate_q16;
    longint ideal_lo_q16;
    longint ideal_hi_q16;
    bit anchored;
    bit credit_open;
    longint kick_ns;
    bit in_flight;
    int grants;
    int ctrl_grants;
    longint last_ctrl_req_ns;
    bit ctrl_waiting;
    longint first_start_ns;
    longint last_start_ns;
    longint wire_bytes_between;
    int starts;
    longint prev_depart_ns;
    // Frame header (Ethernet, VLAN tag, IP, TCP with options) and payload of a full segment
    int hdr;
    int mss;
  } conn_t;

  conn_t conns[N_CONN];

  // Built segments waiting in the store
  typedef struct {
    int conn;
    bit paced;
    bit ctrl;
    bit raw;
    int frame_len;
    // Its grant waited at the blocked output, so its booking had passed
    bit held;
    longint ready_ns;
    longint depart_ns;
    longint model_depart_q16;
    int id;
  } seg_t;

  seg_t store[$];
  int raw_q[$];
  bit raw_pend;

  typedef struct {
    longint due_ns;
    sched_msg_t msg;
  } pending_t;

  pending_t fb_q[$];
  sched_msg_t rx_q[$];

  longint res_end_q16;
  // The latest booking, and the end before it, which the scheduler returns to
  // when that booking's frame starts early. It does so a few cycles after the
  // start and only while no other booking came in between, so the model
  // takes the returned end only once a booking shows that it was taken.
  longint last_depart_ns;
  longint prev_end_q16;
  bit return_open;
  // The model's booked end may be short of the scheduler's by a fraction of a
  // nanosecond after a departure whose fraction it could not know
  bit end_fuzzy;
  longint wire_free_ps;

  assign wire_free_q16 = 56'((wire_free_ps <<< 16) / 1000);
  int seg_ids;
  int paced_cand_id;
  int other_cand_id;
  int paced_eval_id;
  int other_eval_id;
  bit paced_eval_valid;
  bit other_eval_valid;
  int paced_checked;
  int anchors;
  // Anchors after the credit floor left the ideal time open. The scheduler
  // applies the floor when it decides the grant, which the testbench sees only
  // after the grant waited for its booking, so these are not counted against
  // the exact checks.
  int credit_anchors;
  int bumped;
  int unanchored_bumped;
  // Paced grants whose booking the unpaced lead may have raised
  int lead_floored;
  longint worst_bump_ns;
  longint rate_from_ns;
  int worst_late_ns;
  int unpaced_starts;
  int raw_starts;
  int raw_booked;
  int returned;
  int ctrl_starts;
  int paced_starts;
  int ctrl_worst_ns;
  string phase;
  // Paced-beside-bulk window: every paced start with its wire bytes, and the
  // wire time of every frame started in it
  longint bulk_from_ns = 64'h7FFF_FFFF_FFFF;
  longint bulk_to_ns = 64'h7FFF_FFFF_FFFF;
  longint bulk_busy_ps;
  longint bulk_unpaced_bytes;
  longint bulk_start_ns[N_CONN][$];
  int bulk_wire[N_CONN][$];

  task automatic fail(input string what);
    $display("TEST FAILED: %s (time %0d ns)", what, time_ns);
    $fatal(1, "TEST FAILED");
  endtask

  function automatic longint now_ns();
    return longint'(time_ns);
  endfunction

  function automatic sched_msg_t base_msg(input int c, input sched_op_e op);
    sched_msg_t m;
    m = '0;
    m.op = op;
    m.conn = conn_id_t'(c);
    m.inc = conns[c].inc;
    m.frame_extra = 8'(conns[c].hdr + WIRE_EXTRA);
    m.frame_payload = 14'(conns[c].mss);
    m.seg_extra = 8'(conns[c].hdr + WIRE_EXTRA);
    return m;
  endfunction

  // Wire bytes of a data segment and of a full one
  function automatic int seg_wire(input int c, input int payload);
    return payload + conns[c].hdr + WIRE_EXTRA;
  endfunction

  function automatic int full_wire(input int c);
    return seg_wire(c, conns[c].mss);
  endfunction

  function automatic int sendable(input int c);
    seq_t to_end;
    seq_t to_limit;
    to_end   = conns[c].queued_end - conns[c].snd_nxt;
    to_limit = conns[c].snd_limit - conns[c].snd_nxt;
    if (to_end[31] || to_limit[31]) return 0;
    return (int'(to_end) < int'(to_limit)) ? int'(to_end) : int'(to_limit);
  endfunction

  // Rate as the specification states it: ns per byte in Q16
  function automatic longint rate_of(input int ps_per_byte);
    return (longint'(ps_per_byte) * PS_TO_Q16) >> 10;
  endfunction

  task automatic open_conn(input int c, input int ps_per_byte);
    open_frame_conn(c, ps_per_byte, HDR_BYTES, MSS);
  endtask

  task automatic open_frame_conn(input int c, input int ps_per_byte, input int hdr, input int mss);
    sched_msg_t m;
    conns[c] = '{default: 0};
    conns[c].hdr = hdr;
    conns[c].mss = mss;
    conns[c].live = 1;
    conns[c].inc = conns[c].inc + 1'b1;
    conns[c].snd_nxt = 32'h1000 * c;
    conns[c].snd_limit = conns[c].snd_nxt + 32'd100_000_000;
    conns[c].queued_end = conns[c].snd_nxt;
    conns[c].paced = (ps_per_byte != 0);
    conns[c].ps_per_byte = ps_per_byte;
    conns[c].rate_q16 = rate_of(ps_per_byte);
    conns[c].prev_depart_ns = -1;
    m = base_msg(c, SM_INIT);
    m.snd_nxt = conns[c].snd_nxt;
    m.snd_limit = conns[c].snd_limit;
    m.queued_end = conns[c].queued_end;
    m.pace_en = conns[c].paced;
    m.pace_ps_per_byte = 24'(ps_per_byte);
    fb_q.push_back('{due_ns: 0, msg: m});
  endtask

  task automatic queue_data(input int c, input int bytes);
    sched_msg_t m;
    if (sendable(c) == 0 && !conns[c].in_flight) begin
      conns[c].anchored = 0;
      conns[c].kick_ns = now_ns();
      if (conns[c].ideal_lo_q16 < (now_ns() + PACED_LEAD_NS - 16) <<< 16)
        conns[c].ideal_lo_q16 = (now_ns() + PACED_LEAD_NS - 16) <<< 16;
      if (conns[c].ideal_hi_q16 < (now_ns() + PACED_LEAD_NS + ANCHOR_WINDOW_NS) <<< 16)
        conns[c].ideal_hi_q16 = (now_ns() + PACED_LEAD_NS + ANCHOR_WINDOW_NS) <<< 16;
    end
    conns[c].queued_end = conns[c].queued_end + seq_t'(bytes);
    m = base_msg(c, SM_QUEUED);
    m.queued_end = conns[c].queued_end;
    rx_q.push_back(m);
  endtask

  task automatic request_ack(input int c);
    sched_msg_t m;
    conns[c].ctrl.ack = 1'b1;
    if (!conns[c].ctrl_waiting) begin
      conns[c].ctrl_waiting = 1;
      conns[c].last_ctrl_req_ns = now_ns();
    end
    m = base_msg(c, SM_CTRL);
    m.ctrl.ack = 1'b1;
    rx_q.push_back(m);
  endtask

  // A booking that starts before the end it was booked behind shows that
  // the latest booking's wire time was returned
  task automatic take_return(input longint depart_ns);
    if (return_open && depart_ns < (res_end_q16 >>> 16) && depart_ns >= (prev_end_q16 >>> 16)) begin
      res_end_q16 = prev_end_q16;
      returned++;
    end
    return_open = 0;
  endtask

  task automatic note_booking(input longint depart_ns);
    last_depart_ns = depart_ns;
    prev_end_q16 = res_end_q16;
    return_open = 0;
  endtask

  // Booking model: every grant books the wire from its departure, in grant order
  task automatic book(input grant_t g, input longint seen_ns);
    int c;
    longint depart_q16;
    longint floor_ns;
    int bytes;
    longint credit_q16;
    longint lo_q16;
    longint hi_q16;
    longint lead_lo_q16;
    longint lead_hi_q16;
    bit lead_bound;
    bit exact;
    c = int'(g.conn);
    take_return(longint'(g.depart_ns));
    floor_ns = res_end_q16 >>> 16;
    if (g.kind == GRANT_PACED) begin
      // The model keeps the scheduler's ideal time as an interval. A kick
      // after an idle spell and the credit floor at each grant raise it, and
      // both depend on the scheduler's own reading of the time, which the
      // model knows only to within a few cycles. A departure that was not
      // bumped by the booked end shows the ideal time, and the interval
      // closes on it.
      exact = (conns[c].ideal_hi_q16 - conns[c].ideal_lo_q16) <= (longint'(2) <<< 16);
      // A grant reaches the testbench at least three cycles after the scheduler decided it
      credit_q16 = (seen_ns - 6 + PACED_LEAD_NS - CREDIT_NS) <<< 16;
      if (conns[c].ideal_lo_q16 < credit_q16 - (longint'(GRANT_LAG_NS) <<< 16))
        conns[c].ideal_lo_q16 = credit_q16 - (longint'(GRANT_LAG_NS) <<< 16);
      if (conns[c].ideal_hi_q16 < credit_q16) begin
        conns[c].ideal_hi_q16 = credit_q16;
        if (exact) conns[c].credit_open = 1;
        exact = 0;
      end
      if (longint'(g.depart_ns) < floor_ns)
        fail($sformatf("connection %0d departs %0d, inside the booking ending %0d", c, g.depart_ns,
                       floor_ns));
      lo_q16 = (conns[c].ideal_lo_q16 > res_end_q16) ? conns[c].ideal_lo_q16 : res_end_q16;
      hi_q16 = (conns[c].ideal_hi_q16 > res_end_q16) ? conns[c].ideal_hi_q16 : res_end_q16;
      // A paced grant books no sooner than the unpaced lead from the booking
      // cycle, which the model knows to within a few cycles
      lead_lo_q16 = (seen_ns - 8 + LEAD_NS) <<< 16;
      lead_hi_q16 = (seen_ns + LEAD_NS) <<< 16;
      lead_bound = hi_q16 < lead_hi_q16;
      if (lo_q16 < lead_lo_q16) lo_q16 = lead_lo_q16;
      if (hi_q16 < lead_hi_q16) hi_q16 = lead_hi_q16;
      if (lead_bound) exact = 0;
      if (longint'(g.depart_ns) + 1 < (lo_q16 >>> 16) || longint'(g.depart_ns) > (hi_q16 >>> 16) + 1)
        fail($sformatf("connection %0d paced departure %0d, model %0d to %0d (ideal %0d to %0d, end %0d)", c,
                       g.depart_ns, lo_q16 >>> 16, hi_q16 >>> 16, conns[c].ideal_lo_q16 >>> 16,
                       conns[c].ideal_hi_q16 >>> 16, floor_ns));
      if (exact) begin
        paced_checked++;
        depart_q16 = (conns[c].ideal_lo_q16 > res_end_q16) ? conns[c].ideal_lo_q16 : res_end_q16;
        // A departure at an ideal time known to within the interval leaves
        // the end as uncertain
        if (conns[c].ideal_lo_q16 > res_end_q16 && conns[c].ideal_hi_q16 != conns[c].ideal_lo_q16)
          end_fuzzy = 1;
        if (conns[c].ideal_lo_q16 < res_end_q16) begin
          bumped++;
          if (((res_end_q16 - conns[c].ideal_lo_q16) >>> 16) > worst_bump_ns)
            worst_bump_ns = (res_end_q16 - conns[c].ideal_lo_q16) >>> 16;
        end
      end else if (lead_bound) begin
        lead_floored++;
        end_fuzzy = 1;
        depart_q16 = (longint'(g.depart_ns) == floor_ns) ? res_end_q16 : longint'(g.depart_ns) <<< 16;
      end else if (longint'(g.depart_ns) > floor_ns + 1) begin
        // Not bumped: the departure is the ideal time, raised to a whole nanosecond
        anchors++;
        if (conns[c].credit_open) credit_anchors++;
        conns[c].credit_open = 0;
        end_fuzzy = 1;
        conns[c].ideal_lo_q16 = longint'(g.depart_ns) <<< 16;
        conns[c].ideal_hi_q16 = longint'(g.depart_ns) <<< 16;
        depart_q16 = conns[c].ideal_lo_q16;
      end else begin
        unanchored_bumped++;
        end_fuzzy = 1;
        depart_q16 = (longint'(g.depart_ns) == floor_ns) ? res_end_q16 : longint'(g.depart_ns) <<< 16;
      end
      conns[c].anchored = (conns[c].ideal_hi_q16 - conns[c].ideal_lo_q16) <= (longint'(2) <<< 16);
      // The calendar releases a connection no earlier than a lead before its
      // ideal departure, allowing for slot rounding
      if ((conns[c].ideal_lo_q16 >>> 16) - seen_ns > PACED_LEAD_NS + 100)
        fail($sformatf("connection %0d granted at %0d for an ideal departure at %0d", c, seen_ns,
                       conns[c].ideal_lo_q16 >>> 16));
      // No burst after idle: a departure never comes sooner than the programmed gap
      if (phase == "r5" && conns[c].prev_depart_ns >= 0 && conns[c].anchored &&
          (longint'(g.depart_ns) - conns[c].prev_depart_ns) * 1000 <
          longint'(FULL_WIRE) * conns[c].ps_per_byte - 16000)
        fail($sformatf("connection %0d departures %0d and %0d closer than its rate", c,
                       conns[c].prev_depart_ns, g.depart_ns));
      conns[c].prev_depart_ns = longint'(g.depart_ns);
      bytes = (sendable(c) >= conns[c].mss) ? full_wire(c) : seg_wire(c, sendable(c));
    end else begin
      if (g.kind == GRANT_CTRL) bytes = CTRL_WIRE;
      else bytes = (sendable(c) >= conns[c].mss) ? full_wire(c) : seg_wire(c, sendable(c));
      if (longint'(g.depart_ns) == floor_ns || (end_fuzzy && longint'(g.depart_ns) == floor_ns + 1)) begin
        depart_q16 = (longint'(g.depart_ns) == floor_ns) ? res_end_q16 : longint'(g.depart_ns) <<< 16;
      end else begin
        // The scheduler books an unpaced grant a lead past its own time when the
        // wire is free by then
        end_fuzzy = 0;
        if (longint'(g.depart_ns) < floor_ns || longint'(g.depart_ns) > seen_ns + LEAD_NS ||
            longint'(g.depart_ns) < seen_ns + LEAD_NS - 12)
          fail($sformatf("unpaced departure %0d, booking end %0d, seen at %0d", g.depart_ns,
                         floor_ns, seen_ns));
        depart_q16 = longint'(g.depart_ns) <<< 16;
      end
    end
    note_booking(longint'(g.depart_ns));
    res_end_q16 = depart_q16 + longint'(bytes) * WIRE_Q16_PER_BYTE;
  endtask

  // A raw frame booked a little past the scheduler's own time, or behind the last booking
  task automatic book_raw(input int len, input longint depart_ns, input longint seen_ns);
    longint floor_ns;
    longint depart_q16;
    seg_t s;
    take_return(depart_ns);
    floor_ns = res_end_q16 >>> 16;
    if (depart_ns == floor_ns || (end_fuzzy && depart_ns == floor_ns + 1)) begin
      depart_q16 = (depart_ns == floor_ns) ? res_end_q16 : depart_ns <<< 16;
    end else begin
      end_fuzzy = 0;
      if (depart_ns < floor_ns || depart_ns > seen_ns + RAW_AHEAD_NS ||
          depart_ns < seen_ns + RAW_AHEAD_NS - 12)
        fail($sformatf("raw booking at %0d, booking end %0d, seen at %0d", depart_ns, floor_ns,
                       seen_ns));
      depart_q16 = depart_ns <<< 16;
    end
    note_booking(depart_ns);
    res_end_q16 = depart_q16 + longint'(len + 24) * WIRE_Q16_PER_BYTE;
    raw_booked++;
    s = '{default: 0};
    s.conn = N_CONN;
    s.id = seg_ids++;
    s.raw = 1;
    s.frame_len = len;
    s.depart_ns = depart_ns;
    s.ready_ns = now_ns();
    store.push_back(s);
  endtask

  // What the transmit compute does with a grant
  task automatic run_grant(input grant_t g);
    int c;
    int seg;
    sched_msg_t m;
    seg_t s;
    c = int'(g.conn);
    if (!conns[c].live || g.inc != conns[c].inc) fail("grant for a dead connection");
    if (conns[c].in_flight) fail($sformatf("second grant in flight for %0d", c));
    if (conns[c].paced != (g.kind == GRANT_PACED) && g.kind != GRANT_CTRL)
      fail($sformatf("grant kind %0d for connection %0d", g.kind, c));
    conns[c].grants++;
    m = base_msg(c, SM_LIMIT);
    m.snd_limit = conns[c].snd_limit;
    m.queued_end = conns[c].queued_end;
    s = '{default: 0};
    s.conn = c;
    s.id = seg_ids++;
    s.depart_ns = longint'(g.depart_ns);
    s.held = (now_ns() - grant_shown_ns > 100);
    if (g.kind == GRANT_CTRL) begin
      conns[c].ctrl_grants++;
      conns[c].ctrl.ack = 1'b0;
      m.ctrl = g.ctrl;
      s.ctrl = 1;
      s.frame_len = CTRL_FRAME;
      s.ready_ns = now_ns() + 40;
      if (now_ns() - conns[c].last_ctrl_req_ns > ctrl_worst_ns)
        ctrl_worst_ns = int'(now_ns() - conns[c].last_ctrl_req_ns);
      conns[c].ctrl_waiting = 0;
      m.snd_nxt = conns[c].snd_nxt;
    end else begin
      seg = sendable(c);
      if (seg > conns[c].mss) seg = conns[c].mss;
      if (seg == 0) begin
        m.op = SM_INELIGIBLE;
      end else begin
        conns[c].snd_nxt = conns[c].snd_nxt + seq_t'(seg);
        if (g.kind == GRANT_PACED) begin
          conns[c].ideal_lo_q16 += longint'(seg_wire(c, seg)) * conns[c].rate_q16;
          conns[c].ideal_hi_q16 += longint'(seg_wire(c, seg)) * conns[c].rate_q16;
          s.paced = 1;
        end
        s.frame_len = seg + conns[c].hdr;
        m.seg_len = 16'(seg);
        s.ready_ns = now_ns() + 300 + $urandom_range(0, 500);
      end
      m.snd_nxt = conns[c].snd_nxt;
    end
    conns[c].in_flight = 1;
    if (s.frame_len != 0) store.push_back(s);
    fb_q.push_back('{due_ns: now_ns() + 20 + $urandom_range(0, 30), msg: m});
  endtask

  // Wire start of one segment. The MAC model takes a frame in the cycle before
  // the wire frees and starts it at the instant the wire frees, as a MAC with a
  // small transmit FIFO would.
  task automatic start_seg(input int idx);
    seg_t s;
    int c;
    longint late;
    longint start_ps;
    longint start_ns;
    s = store[idx];
    c = s.conn;
    store.delete(idx);
    started_valid <= 1'b1;
    started_ns <= 40'(s.depart_ns);
    // The latest booking's wire time may come back when its frame starts well
    // before the end it was booked behind (256 ns, or 640 ns on the small
    // build, less the cycles the scheduler sees the start later)
    if (s.depart_ns == last_depart_ns && (prev_end_q16 >>> 16) - now_ns() >= RETURN_AHEAD_NS - 8 &&
        prev_end_q16 < res_end_q16)
      return_open = 1;
    start_ps = (longint'(time_ps) > wire_free_ps) ? longint'(time_ps) : wire_free_ps;
    start_ns = start_ps / 1000;
    wire_free_ps = start_ps + longint'(s.frame_len + 24) * WIRE_PS_PER_BYTE;
    if (start_ns >= bulk_from_ns && start_ns < bulk_to_ns) begin
      bulk_busy_ps += longint'(s.frame_len + 24) * WIRE_PS_PER_BYTE;
      if (s.paced) begin
        bulk_start_ns[c].push_back(start_ns);
        bulk_wire[c].push_back(s.frame_len + WIRE_EXTRA);
      end else if (!s.ctrl && !s.raw) begin
        bulk_unpaced_bytes += longint'(s.frame_len + 24);
      end
    end
    if (s.paced && !s.held) begin
      late = start_ns - s.depart_ns;
      if (late < 0) fail($sformatf("paced segment of %0d started %0d ns early", c, -late));
      if (late > 16)
        fail($sformatf("paced segment of %0d started %0d ns after its departure %0d", c, late,
                       s.depart_ns));
      if (int'(late) > worst_late_ns) worst_late_ns = int'(late);
      // The rate is measured from the first start after rate_from_ns, past the
      // bookings of the connections that all start together
      if (start_ns >= rate_from_ns) begin
        if (conns[c].starts == 0) conns[c].first_start_ns = start_ns;
        else conns[c].wire_bytes_between += longint'(s.frame_len + WIRE_EXTRA);
        conns[c].last_start_ns = start_ns;
        conns[c].starts++;
      end
      paced_starts++;
    end else if (s.ctrl) begin
      ctrl_starts++;
    end else if (s.raw) begin
      raw_starts++;
    end else begin
      unpaced_starts++;
    end
  endtask

  function automatic int find_seg(input int id);
    foreach (store[i]) if (store[i].id == id) return i;
    return -1;
  endfunction

  // Time at 480 MHz
  always @(posedge clk) begin
    time_ps <= time_ps + CYCLE_PS;
    time_ns <= 64'((time_ps + CYCLE_PS) / 1000);
  end

  // Messages, grants and the mux
  always @(posedge clk) begin
    int idx;
    int best;
    rx_valid <= 1'b0;
    tx_valid <= 1'b0;
    started_valid <= 1'b0;
    if (rst_n && init_done) begin
      if (grant_valid && !grant_booked) begin
        book(grant, now_ns());
        grant_booked = 1;
        grant_shown_ns = now_ns();
      end
      if (grant_valid && grant_ready) begin
        run_grant(grant);
        grant_booked = 0;
      end
      // A raw booking is asked for in one cycle and answered later
      if (raw_ready) begin
        if (!raw_pend) fail("raw booking answered without a request");
        book_raw(raw_q[0], longint'(raw_depart), now_ns());
        void'(raw_q.pop_front());
        raw_pend = 0;
      end
      raw_valid <= 1'b0;
      if (raw_q.size() != 0 && !raw_pend) begin
        raw_valid <= 1'b1;
        raw_len <= 16'(raw_q[0]);
        raw_pend = 1;
      end

      if (fb_q.size() != 0 && fb_q[0].due_ns <= now_ns() && space_ok) begin
        tx_valid <= 1'b1;
        tx_msg <= fb_q[0].msg;
        if (fb_q[0].msg.op != SM_INIT) conns[int'(fb_q[0].msg.conn)].in_flight = 0;
        void'(fb_q.pop_front());
      end else if (rx_q.size() != 0 && space_ok) begin
        rx_valid <= 1'b1;
        rx_msg   <= rx_q.pop_front();
      end

      // The gate verdicts are for the candidates it sampled at the last edge
      if (wire_free_ps <= longint'(time_ps) + CYCLE_PS) begin
        idx = (paced_eval_valid && paced_ok) ? find_seg(paced_eval_id) : -1;
        if (idx >= 0) begin
          start_seg(idx);
        end else begin
          idx = (other_eval_valid && (other_at || other_early)) ? find_seg(other_eval_id) : -1;
          if (idx >= 0) start_seg(idx);
        end
      end
      paced_eval_valid = paced_cand_valid;
      paced_eval_id = paced_cand_id;
      other_eval_valid = other_cand_valid;
      other_eval_id = other_cand_id;

      // Next candidates: the paced segment departing first, and control ahead of unpaced data
      paced_cand_valid <= 1'b0;
      other_cand_valid <= 1'b0;
      best = -1;
      foreach (store[i]) begin
        if (store[i].paced && store[i].ready_ns <= now_ns() &&
            (best < 0 || store[i].depart_ns < store[best].depart_ns))
          best = i;
      end
      if (best >= 0) begin
        paced_cand_valid <= 1'b1;
        paced_cand_len <= 16'(store[best].frame_len);
        paced_cand_depart <= 40'(store[best].depart_ns);
        paced_cand_tag <= 8'(store[best].id);
        paced_cand_id <= store[best].id;
      end
      best = -1;
      foreach (store[i]) begin
        if (!store[i].paced && store[i].ready_ns <= now_ns() &&
            (best < 0 || store[i].depart_ns < store[best].depart_ns))
          best = i;
      end
      if (best >= 0) begin
        other_cand_valid <= 1'b1;
        other_cand_len <= 16'(store[best].frame_len);
        other_cand_depart <= 40'(store[best].depart_ns);
        other_cand_tag <= 8'(store[best].id);
        other_cand_id <= store[best].id;
      end
    end
  end

  task automatic wait_ns(input longint ns);
    longint end_ns;
    end_ns = now_ns() + ns;
    while (now_ns() < end_ns) @(posedge clk);
  endtask

  task automatic settle();
    while (fb_q.size() != 0 || rx_q.size() != 0) @(posedge clk);
    wait_ns(100);
  endtask

  // Long-run rate of every paced connection against its programmed rate
  task automatic check_rates(input int first, input int last);
    real expect_ns;
    real got_ns;
    real err;
    real worst_err;
    worst_err = 0.0;
    for (int c = first; c <= last; c++) begin
      if (conns[c].starts < 10) fail($sformatf("connection %0d sent only %0d paced segments", c, conns[c].starts));
      expect_ns = real'(conns[c].wire_bytes_between) * real'(conns[c].ps_per_byte) / 1000.0;
      got_ns = real'(conns[c].last_start_ns - conns[c].first_start_ns);
      err = (got_ns - expect_ns) / expect_ns;
      if (err < 0.0) err = -err;
      if (err > worst_err) worst_err = err;
      if (err > 0.001)
        fail($sformatf("connection %0d rate off by %f%% (%0.0f ns against %0.0f ns)", c, err * 100.0,
                       got_ns, expect_ns));
    end
    $display("%s: worst long-run rate error %f%% over connections %0d to %0d", phase, worst_err * 100.0,
             first, last);
  endtask

  // Several rates from 1 to 60 Gb/s at once, with unpaced bulk and control, on an unsaturated link
  task automatic phase_steady();
    int ps[$];
    int c;
    // 60, 10, 4 x 2.5, 8 x 1 and 4 x 0.2 Gb/s paced, 88.8 Gb/s in all. A
    // 0.2 Gb/s connection departs past the calendar ring.
    ps.push_back(133);
    ps.push_back(800);
    repeat (4) ps.push_back(3200);
    repeat (8) ps.push_back(8000);
    repeat (4) ps.push_back(40000);
    foreach (ps[i]) open_conn(i, ps[i]);
    open_conn(20, 0);
    open_conn(21, 0);
    settle();
    // Staggered starts, so connections of one rate do not share a phase
    rate_from_ns = 64'h7FFF_FFFF_FFFF;
    foreach (ps[i]) begin
      queue_data(i, 100_000_000);
      wait_ns($urandom_range(100, 3000));
    end
    rate_from_ns = now_ns() + RATE_SKIP_NS;
    // Unpaced bulk at about 4 Gb/s, and an ACK request about every 2 us
    for (int step = 0; step < 200; step++) begin
      queue_data(20 + (step % 2), MSS);
      request_ack(20 + int'($urandom_range(0, 1)));
      raw_q.push_back($urandom_range(60, 1514));
      c = int'($urandom_range(0, ps.size() - 1));
      request_ack(c);
      wait_ns(2 * 1538 * 8 / 4);
    end
    $display("%s: %0d paced departures checked against the model, %0d anchors, %0d bumped, %0d bumped before an anchor, %0d raised to the lead",
             phase, paced_checked, anchors, bumped, unanchored_bumped, lead_floored);
    $display("%s: %0d paced, %0d unpaced and %0d control starts, worst paced start %0d ns after departure",
             phase, paced_starts, unpaced_starts, ctrl_starts, worst_late_ns);
    $display("%s: worst bump of a departure past its ideal time %0d ns", phase, worst_bump_ns);
    $display("%s: %0d anchors after the credit floor left the ideal time open", phase, credit_anchors);
    if (paced_checked < 10 * (anchors - credit_anchors)) fail("too few paced departures checked exactly");
    if (unpaced_starts < 100) fail("unpaced bulk did not reach the wire");
    if (ctrl_starts < 200) fail("control segments did not reach the wire");
    $display("%s: %0d raw frames booked, %0d started, %0d latest bookings returned", phase, raw_booked, raw_starts, returned);
    if (raw_starts < 195) fail("raw frames did not reach the wire");
    check_rates(0, ps.size() - 1);
  endtask

  // Connections of their own frame sizes, paced beside unpaced bulk. Each
  // must book and be paced by its own frames: IPv6 with timestamps (86-byte
  // header), IPv4 with a VLAN tag and no timestamps (58), IPv6 with a VLAN
  // tag (90), and IPv4 at MSS 1,448 or, with jumbo set, at 8,948, beside
  // unpaced bulk of the same MSS.
  task automatic phase_frames(input bit jumbo);
    int c;
    int big_mss;
    big_mss = jumbo ? 8948 : 1448;
    open_frame_conn(0, 1000, 86, 1428);
    open_frame_conn(1, 1000, 58, 1460);
    open_frame_conn(2, 400, 66, big_mss);
    open_frame_conn(3, 800, 90, 1424);
    open_frame_conn(20, 0, 66, big_mss);
    settle();
    rate_from_ns = 64'h7FFF_FFFF_FFFF;
    for (int k = 0; k < 4; k++) begin
      queue_data(k, 100_000_000);
      wait_ns($urandom_range(100, 3000));
    end
    rate_from_ns = now_ns() + RATE_SKIP_NS;
    // Unpaced bulk at about 23 or 36 Gb/s, and an ACK request about every 2 us
    for (int step = 0; step < 200; step++) begin
      queue_data(20, jumbo ? 8948 : 4 * 1448);
      raw_q.push_back($urandom_range(60, 1514));
      c = int'($urandom_range(0, 3));
      request_ack(c);
      wait_ns(2000);
    end
    $display("%s: %0d paced departures checked against the model, %0d anchors, %0d bumped", phase,
             paced_checked, anchors, bumped);
    $display("%s: %0d paced, %0d unpaced and %0d control starts, worst paced start %0d ns after departure",
             phase, paced_starts, unpaced_starts, ctrl_starts, worst_late_ns);
    if (unpaced_starts < 100) fail("unpaced bulk did not reach the wire");
    check_rates(0, 3);
  endtask

  // R1: paced load above line rate must not starve control or unpaced data
  // A blocked grant output, as when the builder's slots are full, must not
  // hold raw frames back, because the frames that would free the slots may be
  // waiting for their bookings on the raw port
  task automatic phase_hold();
    int booked_before;
    for (int c = 0; c < 4; c++) open_conn(c, 533);
    open_conn(4, 0);
    settle();
    for (int c = 0; c < 5; c++) queue_data(c, 100_000_000);
    wait_ns(10_000);
    request_ack(4);
    wait_ns(200);
    grant_ready <= 1'b0;
    wait_ns(2000);
    booked_before = raw_booked;
    repeat (10) raw_q.push_back($urandom_range(60, 1514));
    wait_ns(10_000);
    $display("%s: %0d of 10 raw frames booked with the grant output blocked", phase,
             raw_booked - booked_before);
    if (raw_booked - booked_before != 10) fail("raw frames held back by a blocked grant output");
    grant_ready <= 1'b1;
    wait_ns(20_000);
    $display("%s: %0d raw frames booked, %0d started", phase, raw_booked, raw_starts);
    if (raw_starts != raw_booked) fail("raw frames booked but not started");
  endtask

  task automatic phase_r1();
    int data_grants;
    int unpaced_grants;
    // 8 x 15 Gb/s paced, one unpaced bulk connection
    for (int c = 0; c < 8; c++) open_conn(c, 533);
    for (int c = 8; c < 13; c++) open_conn(c, 0);
    settle();
    for (int c = 0; c < 9; c++) queue_data(c, 100_000_000);
    for (int step = 0; step < 100; step++) begin
      request_ack(9 + (step % 4));
      raw_q.push_back($urandom_range(60, 1514));
      wait_ns(1000);
      for (int c = 9; c < 13; c++) begin
        if (conns[c].ctrl_waiting && now_ns() - conns[c].last_ctrl_req_ns > 5000)
          fail($sformatf("control request of %0d waited over 5 us", c));
      end
    end
    data_grants = 0;
    for (int c = 0; c < 9; c++) data_grants += conns[c].grants;
    unpaced_grants = conns[8].grants;
    $display("%s: %0d data grants, %0d unpaced, %0d control starts, worst control wait %0d ns", phase,
             data_grants, unpaced_grants, ctrl_starts, ctrl_worst_ns);
    $display("%s: %0d paced departures checked against the model, %0d bumped, %0d bumped before an anchor, worst paced start %0d ns after departure",
             phase, paced_checked, bumped, unanchored_bumped, worst_late_ns);
    $display("%s: %0d paced and %0d unpaced starts", phase, paced_starts, unpaced_starts);
    // Deficit round robin over nine backlogged connections gives the unpaced one a ninth
    if (unpaced_grants * 9 < data_grants / 2) fail("unpaced data starved by paced load");
    if (unpaced_starts * 9 < paced_starts / 2) fail("unpaced frames held off the wire");
    if (ctrl_starts < 90) fail("control segments starved by paced load");
    $display("%s: %0d raw frames booked, %0d started", phase, raw_booked, raw_starts);
    if (raw_starts < 95) fail("raw frames starved by paced load");
  endtask

  // Paced connections beside unpaced bulk, every connection backlogged. Below
  // the line rate, each paced connection keeps its long-run rate, leaves at
  // most a standard frame after its ideal departure, and the unpaced data
  // takes the rest of the line. Above it, the others get in through the wait
  // bound. The rate runs from the least late start of the first third to the
  // least late of the last third, as a connection that left late catches up.
  task automatic phase_bulk();
    int paced_n;
    int paced_ps;
    int unpaced_n;
    int span_us;
    real line_gbps;
    real paced_gbps;
    real busy;
    real unpaced_gbps;
    real late_max_ns;
    real worst_err;
    real worst_late;
    if (!$value$plusargs("paced_n=%d", paced_n)) paced_n = 1;
    if (!$value$plusargs("paced_ps=%d", paced_ps)) paced_ps = 133;
    if (!$value$plusargs("unpaced_n=%d", unpaced_n)) unpaced_n = 1;
    if (!$value$plusargs("span_us=%d", span_us)) span_us = 100;
    line_gbps = 8000.0 / real'(WIRE_PS_PER_BYTE);
    paced_gbps = real'(paced_n) * 8000.0 / real'(paced_ps);
    late_max_ns = real'(FULL_WIRE * WIRE_PS_PER_BYTE) / 1000.0 + 16.0;
    for (int c = 0; c < paced_n; c++) open_conn(c, paced_ps);
    for (int c = 0; c < unpaced_n; c++) open_conn(20 + c, 0);
    settle();
    for (int c = 0; c < paced_n; c++) begin
      queue_data(c, 100_000_000);
      wait_ns($urandom_range(100, 300));
    end
    for (int c = 0; c < unpaced_n; c++) queue_data(20 + c, 100_000_000);
    wait_ns(15_000);
    bulk_from_ns = now_ns();
    bulk_to_ns = now_ns() + longint'(span_us) * 1000;
    wait_ns(longint'(span_us) * 1000 + 2000);
    busy = real'(bulk_busy_ps) / (real'(bulk_to_ns - bulk_from_ns) * 1000.0);
    unpaced_gbps = real'(bulk_unpaced_bytes) * 8.0 / real'(bulk_to_ns - bulk_from_ns);
    $display("%s: %0d paced at %0d ps a byte (%.2f Gb/s in all) and %0d unpaced on a %.0f Gb/s line",
             phase, paced_n, paced_ps, paced_gbps, unpaced_n, line_gbps);
    $display("%s: line %.3f%% used, unpaced %.2f Gb/s, wait bound fired %0d times", phase,
             100.0 * busy, unpaced_gbps, starve_events);
    if (busy < 0.99) fail($sformatf("line only %.3f%% used beside an unpaced backlog", 100.0 * busy));
    if (paced_gbps >= line_gbps) begin
      if (starve_events == 0) fail("paced load past the line rate, and the wait bound never fired");
      if (unpaced_gbps * real'(2 * STARVE_NS) < real'(FULL_WIRE - 24) * 8.0)
        fail($sformatf("unpaced data at %.2f Gb/s, less than a frame per two wait bounds", unpaced_gbps));
      return;
    end
    if (unpaced_gbps < 0.99 * line_gbps - paced_gbps)
      fail($sformatf("unpaced data at %.2f Gb/s beside %.2f Gb/s paced on a %.0f Gb/s line", unpaced_gbps,
                     paced_gbps, line_gbps));
    worst_err = 0.0;
    worst_late = 0.0;
    for (int c = 0; c < paced_n; c++) begin
      real offs[$];
      real sum;
      real dmin;
      real span;
      real ideal_span;
      real err;
      int n;
      int third;
      int first_ok;
      int last_ok;
      longint bytes;
      n = bulk_start_ns[c].size();
      if (n < 30) fail($sformatf("connection %0d sent only %0d paced segments", c, n));
      sum = 0.0;
      dmin = 1.0e30;
      foreach (bulk_start_ns[c][k]) begin
        offs.push_back(sum);
        if (real'(bulk_start_ns[c][k]) - sum < dmin) dmin = real'(bulk_start_ns[c][k]) - sum;
        sum += real'(bulk_wire[c][k]) * real'(paced_ps) / 1000.0;
      end
      foreach (bulk_start_ns[c][k]) begin
        real late;
        late = real'(bulk_start_ns[c][k]) - offs[k] - dmin;
        if (late > worst_late) worst_late = late;
        if (late > late_max_ns)
          fail($sformatf("connection %0d segment %0d left %.1f ns after its ideal departure, past a standard frame",
                         c, k, late));
      end
      third = n / 3;
      first_ok = 0;
      last_ok = n - third;
      for (int k = 0; k < third; k++)
        if (real'(bulk_start_ns[c][k]) - offs[k] < real'(bulk_start_ns[c][first_ok]) - offs[first_ok])
          first_ok = k;
      for (int k = n - third; k < n; k++)
        if (real'(bulk_start_ns[c][k]) - offs[k] < real'(bulk_start_ns[c][last_ok]) - offs[last_ok])
          last_ok = k;
      bytes = 0;
      for (int k = first_ok; k < last_ok; k++) bytes += longint'(bulk_wire[c][k]);
      span = real'(bulk_start_ns[c][last_ok] - bulk_start_ns[c][first_ok]);
      ideal_span = real'(bytes) * real'(paced_ps) / 1000.0;
      err = (span - ideal_span) / ideal_span;
      if (err < 0.0) err = -err;
      if (err > worst_err) worst_err = err;
      if (err > 0.001)
        fail($sformatf("connection %0d rate off by %f%% (%0.0f ns against %0.0f ns)", c, err * 100.0, span,
                       ideal_span));
    end
    $display("%s: worst long-run rate error %f%%, worst paced start %.1f ns after its ideal departure",
             phase, worst_err * 100.0, worst_late);
  endtask

  // R5: a paced connection idle for a long time must not burst
  task automatic phase_r5();
    longint kick;
    open_conn(0, 800);
    settle();
    queue_data(0, 10 * MSS);
    wait_ns(30_000);
    if (conns[0].starts != 10) fail($sformatf("%0d of 10 segments sent before the idle spell", conns[0].starts));
    wait_ns(20_000);
    kick = now_ns();
    queue_data(0, 40 * MSS);
    wait_ns(60_000);
    if (conns[0].starts != 50) fail($sformatf("%0d of 50 segments sent after the idle spell", conns[0].starts));
    $display("%s: 50 segments, %0d anchors, departures after idle at least %0d ns apart", phase, anchors,
             FULL_WIRE * 800 / 1000);
    if (anchors != 2) fail($sformatf("expected 2 anchors, saw %0d", anchors));
  endtask

  always @(posedge clk) begin
    if (rst_n && starve_event) starve_events <= starve_events + 1;
  end

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    cfg.pace_lead_ns = 16'(LEAD_NS);
    // A time base past 2^39 ns makes a booked end left at zero look far ahead
    if (!$value$plusargs("time_base_ns=%d", time_base_ns)) time_base_ns = 0;
    time_ps = time_base_ns * 1000;
    time_ns = 64'(time_base_ns);
    rx_msg = '0;
    tx_msg = '0;
    paced_cand_valid = 1'b0;
    other_cand_valid = 1'b0;
    raw_valid = 1'b0;
    raw_pend = 0;
    grant_ready = 1'b1;
    grant_booked = 0;
    raw_len = '0;
    raw_starts = 0;
    raw_booked = 0;
    returned = 0;
    paced_cand_len = '0;
    other_cand_len = '0;
    paced_cand_depart = '0;
    other_cand_depart = '0;
    paced_cand_tag = '0;
    other_cand_tag = '0;
    started_valid = 1'b0;
    started_ns = '0;
    res_end_q16 = 0;
    end_fuzzy = 0;
    last_depart_ns = -1;
    prev_end_q16 = 0;
    return_open = 0;
    wire_free_ps = 0;
    seg_ids = 0;
    paced_checked = 0;
    anchors = 0;
    credit_anchors = 0;
    bumped = 0;
    unanchored_bumped = 0;
    worst_bump_ns = 0;
    rate_from_ns = 0;
    worst_late_ns = 0;
    unpaced_starts = 0;
    ctrl_starts = 0;
    paced_starts = 0;
    ctrl_worst_ns = 0;
    starve_events = 0;
    bulk_busy_ps = 0;
    bulk_unpaced_bytes = 0;
    for (int c = 0; c < N_CONN; c++) conns[c] = '{default: 0};
    paced_eval_valid = 0;
    other_eval_valid = 0;
    paced_eval_id = 0;
    other_eval_id = 0;
    paced_cand_id = 0;
    other_cand_id = 0;
    if (!$value$plusargs("phase=%s", phase)) phase = "steady";
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);

    case (phase)
      "steady": phase_steady();
      "r1": phase_r1();
      "r5": phase_r5();
      "hold": phase_hold();
      "frames": phase_frames(1'b0);
      "jumbo": phase_frames(1'b1);
      "bulk": phase_bulk();
      default: fail("unknown phase");
    endcase

    $display("%s: wait bound for control, raw and unpaced requests fired %0d times", phase,
             starve_events);
    $display("TEST PASSED");
    $finish;
  end

endmodule

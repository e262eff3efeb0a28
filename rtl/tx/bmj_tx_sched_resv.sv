// Wire-time bookings of the transmit scheduler
//
// Every grant, raw frame and frame booked again takes the port from its
// departure for exactly its wire time. Bookings follow each other from a
// single end pointer, which lane frames also push by their wire time when they
// start, so later bookings leave them room. The bookings not yet started wait
// in a ring in start order for the output gate, and leave it when their frame
// starts or when they are given up.
module bmj_tx_sched_resv
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;
#(
    parameter  int DATA_W        = 256,
    parameter  int GRANT_DEPTH   = 4,
    parameter  int RING_DEPTH    = 32,
    localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input pace_ns_t i_now_ns,
    input pace_ns_t i_now_lead_ns,
    input pace_ns_t i_now_paced_ns,
    input logic i_ctrl_listed,
    input logic i_data_listed,
    input logic i_data_waiting,
    input logic i_ctrl_pop,
    input logic i_data_pop,
    input logic i_req_valid,
    input grant_req_t i_req,
    output logic o_req_ready,
    output logic [GRANT_COUNT_W-1:0] o_count,
    output logic [$clog2(PACE_GRANT_DEPTH+1)-1:0] o_paced_count,
    output logic o_open,
    output logic o_grant_valid,
    input logic i_grant_ready,
    output grant_t o_grant,
    input logic i_raw_valid,
    input logic [15:0] i_raw_len,
    output logic o_raw_ready,
    output pace_ns_t o_raw_depart_ns,
    input logic i_lane_valid,
    input logic [15:0] i_lane_len,
    input logic i_started_valid,
    input pace_ns_t i_started_ns,
    input logic i_kind_valid,
    input logic i_kind_ctrl,
    input pace_ns_t i_kind_ns,
    output logic o_next_valid,
    output pace_ns_t o_next_ns,
    output logic o_after_valid,
    output pace_ns_t o_after_ns,
    output logic o_prot_valid,
    output pace_ns_t o_prot_ns,
    output logic o_ctrl_raw_valid,
    output pace_ns_t o_ctrl_raw_ns,
    output logic o_starve_event
);

  localparam int REQ_W = $bits(grant_req_t);
  localparam int RING_PTR_W = $clog2(RING_DEPTH);
  localparam int RING_COUNT_W = $clog2(RING_DEPTH + 1);
  // Bookings reach at most the largest lead (65,535 ns) plus a frame past now
  localparam int END_AHEAD_MAX_NS = 1 << 17;
  // A started frame names its booking by the low bits of its start, which
  // bookings at least 5 ns long keep unique across the ring
  localparam int MATCH_W = 20;
  // Waits are kept to 2^24 ns, far past the bound
  localparam int WAIT_W = 24;
  localparam int WIRE_Q16 = wire_q16_per_byte(DATA_W);
  // The frame overhead's wire time is added after the product instead of to
  // the length before it, so an input length goes straight into the product
  localparam int WIRE_EXTRA_Q16 = WIRE_EXTRA_BYTES * WIRE_Q16;
  localparam int RETURN_AHEAD_NS = pace_return_ahead_ns(DATA_W);
  localparam int STARVE_NS = pace_starve_ns(DATA_W);
  // Yields pause for about the wait bound after a late start
  localparam int LATE_HOLD_CYCLES = (STARVE_NS * 48 + 99) / 100;
  localparam int LATE_HOLD_W = $clog2(LATE_HOLD_CYCLES + 1);

  // Grants waiting for a booking, paced ones apart and earliest first
  logic [REQ_W-1:0] head_bits;
  grant_req_t head;
  grant_req_t paced;
  logic head_valid;
  logic paced_valid;
  logic fifo_ready;
  logic paced_fifo_ready;
  logic [GRANT_COUNT_W-1:0] fifo_count;
  logic [$clog2(PACE_GRANT_DEPTH+1)-1:0] paced_count;
  logic take;
  logic take_paced;
  logic req_paced;

  assign req_paced = i_req.grant.kind == GRANT_PACED;

  bmj_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(GRANT_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid && !req_paced),
      .o_ready(fifo_ready),
      .i_data (i_req),
      .o_valid(head_valid),
      .i_ready(take),
      .o_data (head_bits),
      .o_count(fifo_count)
  );

  bmj_tx_sched_paced #(
      .DEPTH(PACE_GRANT_DEPTH)
  ) u_paced (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid && req_paced),
      .o_ready(paced_fifo_ready),
      .i_req  (i_req),
      .o_valid(paced_valid),
      .i_take (take_paced),
      .o_req  (paced),
      .o_count(paced_count)
  );

  assign head = grant_req_t'(head_bits);
  assign o_req_ready = req_paced ? paced_fifo_ready : fifo_ready;

  // Raw booking request. The mux sends a one-cycle request and waits for the
  // answer, so the request is held here until it books, with its wire time
  // worked out on the way in.
  logic raw_req_r;
  pace_t raw_wire_r;
  logic take_raw;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_req_r <= 1'b0;
    end else if (i_raw_valid) begin
      raw_req_r <= 1'b1;
    end else if (take_raw) begin
      raw_req_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_raw_valid) begin
      raw_wire_r <= pace_t'(32'(i_raw_len) * 32'(WIRE_Q16)) + pace_t'(WIRE_EXTRA_Q16);
    end
  end

  // Departure
  pace_t res_end_r;
  logic book_valid_r;
  grant_t book_grant_r;
  pace_t book_depart_r;
  pace_t book_wire_r;
  logic book_raw_r;
  logic ring_room;
  logic [RING_COUNT_W-1:0] ring_count_r;
  logic out_free;
  logic within_lead_r;
  logic within_paced_r;
  logic booked_last_r;
  logic free_to_book;

  // Where an unpaced frame would start now (the horizon, the later of the
  // booked end and now plus the lead), and how far a waiting paced grant's
  // ideal departure lies past each of the two. The gaps are formed beside
  // the choice of the horizon, so it only selects.
  pace_t lead_past_end;
  logic end_later;
  pace_t gap_end;
  pace_t gap_lead;
  logic [31:0] other_wire;
  logic paced_ready;
  logic head_ctrl;
  logic head_open;
  logic raw_open;
  logic other_window;
  logic starve_r;

  assign lead_past_end = {i_now_lead_ns, PACE_FRAC_W'(0)} - res_end_r;
  assign end_later = lead_past_end[PACE_T_W-1];
  assign gap_end = paced.ideal - res_end_r;
  assign gap_lead = paced.ideal - {i_now_lead_ns, PACE_FRAC_W'(0)};

  // Wire time of the frame that would book next if the paced grant did not
  always_comb begin
    if (head_valid && head_ctrl) begin
      other_wire = 32'(head.wire_bytes) * 32'(WIRE_Q16);
    end else if (raw_req_r) begin
      other_wire = raw_wire_r[31:0];
    end else if (head_valid) begin
      other_wire = 32'(head.wire_bytes) * 32'(WIRE_Q16);
    end else begin
      other_wire = 32'(PACE_FULL_WIRE_BYTES) * 32'(WIRE_Q16);
    end
  end

  // Yield. A paced grant that waits until the next frame no longer fits in
  // front of it leaves that gap idle, whoever booked the frame before it, and
  // beside paced load an unpaced backlog would then get most of its frames
  // only through the wait bound. So when unpaced data of up to a standard
  // frame is next, the grant yields the gap and the unpaced frame books across
  // its ideal departure. The paced segment leaves at most that frame late, and
  // its ideal departure is not moved, so it catches up.
  logic [1:0] data_pop_r;
  logic paced_yield;
  logic [MATCH_W-1:0] start_lag_r;
  logic start_seen_r;
  logic start_late;
  logic [LATE_HOLD_W-1:0] late_hold_r;
  logic wire_late_r;

  // Bookings that yield every gap leave the wire no slack, so once a frame
  // starts late (a segment built late, a raw frame sent early in its place)
  // every frame after it would start late too, and the lag would grow until
  // the credit cut the paced rates. No grant yields for LATE_HOLD_CYCLES after
  // a frame is picked more than the lane allowance (8 ns) after its booked
  // start. The gaps left idle meanwhile take the lag up and give the segment
  // fetches room to catch up.
  always_ff @(posedge i_clk) begin
    start_lag_r <= i_now_ns[MATCH_W-1:0] - i_started_ns[MATCH_W-1:0];
  end

  assign start_late = start_seen_r && !start_lag_r[MATCH_W-1] && (start_lag_r > MATCH_W'(8));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_seen_r <= 1'b0;
      late_hold_r <= '0;
      wire_late_r <= 1'b0;
    end else begin
      start_seen_r <= i_started_valid;
      if (start_late) begin
        late_hold_r <= LATE_HOLD_W'(LATE_HOLD_CYCLES);
        wire_late_r <= 1'b1;
      end else if (late_hold_r != '0) begin
        late_hold_r <= late_hold_r - 1'b1;
      end else begin
        wire_late_r <= 1'b0;
      end
    end
  end

  // Unpaced data counts as next while any connection waits in either round,
  // because the next round opens only once the grants of the running one are
  // back. A popped data grant reaches the head three cycles after its pop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_pop_r <= '0;
    end else begin
      data_pop_r <= {data_pop_r[0], i_data_pop};
    end
  end

  assign paced_yield = !wire_late_r && !raw_req_r && (head_valid ?
      (!head_ctrl && (head.wire_bytes <= PACE_BYTES_W'(PACE_FULL_WIRE_BYTES))) :
      ((i_data_waiting || (data_pop_r != '0)) && !i_ctrl_listed));

  // A paced grant ahead of the horizon is ready once the next other frame
  // would not fit before it, unless it yields the gap. One at or
  // behind the horizon is ready at once, as long as the wire is booked no
  // more than the paced lead ahead. The yield clears the limit rather than
  // the result, so it stays off the path through the gap.
  pace_t gap_limit;
  logic behind_ready;

  function automatic logic gap_ready(input pace_t gap, input pace_t limit, input logic behind);
    logic ahead;
    ahead = !gap[PACE_T_W-1] && (gap != '0);
    return ahead ? (gap < limit) : behind;
  endfunction

  assign gap_limit = paced_yield ? '0 :
      pace_t'(other_wire) + (pace_t'(PACE_GAP_GUARD_NS) << PACE_FRAC_W);
  assign behind_ready = within_paced_r && !booked_last_r;
  assign paced_ready = paced_valid && (end_later ? gap_ready(gap_end, gap_limit, behind_ready) :
      gap_ready(gap_lead, gap_limit, behind_ready));

  // Control and unpaced grants book only while the wire is booked no more
  // than the lead and the pop margin ahead, as at their pop, or while they
  // starve no more than the paced lead ahead. A paced booking
  // made while one of them was on its way moves the end up to a frame past
  // the paced departures the calendar is about to release, and the grant
  // would otherwise land on one of them. Raw frames and frames booked again
  // book up to the paced lead ahead, because a control segment booked again
  // holds up the control queue.
  assign head_ctrl = head.grant.kind == GRANT_CTRL;
  assign head_open = head_valid && other_window && !booked_last_r;
  assign raw_open = raw_req_r && within_paced_r && !booked_last_r;

  // Wait bound of the others. Waits are measured on a clock that runs only
  // while the grant output is free, because a full builder holds every grant
  // alike and that time is not owed by paced bookings. A raw request, the
  // control list, the unpaced data list and the head grant each keep the
  // time their wait began. A popped grant takes the start of its list with
  // it, and the data list starts again at each pop, so unpaced data gets a
  // grant per bound. The control list keeps its start until it empties, so
  // every control connection listed behind an old one goes as old.
  pace_ns_t prev_now_r;
  pace_ns_t now_step;
  logic [WAIT_W-1:0] held_r;
  logic [WAIT_W-1:0] raw_since_r;
  logic [WAIT_W-1:0] ctrl_since_r;
  logic [WAIT_W-1:0] data_since_r;
  logic [WAIT_W-1:0] head_since_r;
  logic [WAIT_W-1:0] pop_since_r[2];
  logic [1:0] pop_valid_r;
  logic starve_counted_r;

  assign now_step = i_now_ns - prev_now_r;

  always_ff @(posedge i_clk) begin
    prev_now_r <= i_now_ns;
  end

  function automatic logic waited_out(input logic [WAIT_W-1:0] since);
    logic [WAIT_W-1:0] waited;
    waited = held_r - since;
    return waited >= WAIT_W'(STARVE_NS);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
      pop_valid_r <= '0;
    end else begin
      if (out_free) begin
        held_r <= held_r + ((now_step >= pace_ns_t'(STARVE_NS)) ? WAIT_W'(STARVE_NS) :
            WAIT_W'(now_step));
      end
      pop_valid_r <= {pop_valid_r[0], i_ctrl_pop || i_data_pop};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_raw_valid) begin
      raw_since_r <= held_r;
    end
    if (!i_ctrl_listed) begin
      ctrl_since_r <= held_r;
    end
    if (!i_data_listed || i_data_pop) begin
      data_since_r <= held_r;
    end
    if (i_ctrl_pop || i_data_pop) begin
      pop_since_r[0] <= i_ctrl_pop ? ctrl_since_r : data_since_r;
    end
    pop_since_r[1] <= pop_since_r[0];
    if (i_req_valid && !req_paced) begin
      head_since_r <= pop_since_r[1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_r <= 1'b0;
    end else begin
      starve_r <= (raw_req_r && waited_out(raw_since_r)) ||
          (i_ctrl_listed && waited_out(ctrl_since_r)) ||
          (i_data_listed && waited_out(data_since_r)) ||
          (head_valid && waited_out(head_since_r)) ||
          (pop_valid_r[0] && waited_out(pop_since_r[0])) ||
          (pop_valid_r[1] && waited_out(pop_since_r[1]));
    end
  end

  // Counted once per wait, at the first cycle the bound holds a ready paced
  // grant back
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      starve_counted_r <= 1'b0;
      o_starve_event <= 1'b0;
    end else begin
      o_starve_event <= starve_r && paced_ready && !starve_counted_r;
      if (!starve_r) begin
        starve_counted_r <= 1'b0;
      end else if (paced_ready) begin
        starve_counted_r <= 1'b1;
      end
    end
  end

  // Booking choice, the first row that holds:
  //
  //   paced due        a paced grant is ready and the others do not starve
  //   starvation       the others starve, so the paced grant waits below them
  //   control          the head grant is control and the wire is open
  //   raw or rebooked  a raw frame or a frame booked again waits
  //   unpaced          the head grant is unpaced data and the wire is open
  //
  // A grant books only while the grant output is free. A frame booked again
  // holds a segment slot, and the builder takes no grant while its slots are
  // full, so the raw row also books ahead of a paced grant that cannot leave.
  // Otherwise they would wait for each other for ever.
  logic paced_due;
  logic row_control;
  logic row_raw;
  logic row_unpaced;
  logic release_last;

  assign ring_room = int'(ring_count_r) < RING_DEPTH - 1;
  assign free_to_book = !book_valid_r && ring_room && !release_last;
  assign out_free = !o_grant_valid || i_grant_ready;
  assign paced_due = paced_ready && !starve_r;
  assign row_control = !paced_due && head_open && head_ctrl && out_free;
  assign row_raw = (!paced_due || !out_free) && raw_open && !(head_valid && head_ctrl && out_free);
  assign row_unpaced = !paced_due && head_open && !head_ctrl && out_free && !raw_open;

  assign take_paced = free_to_book && paced_due && out_free;
  assign take_raw = free_to_book && row_raw;
  assign take = free_to_book && (row_control || row_unpaced);

  // Times wrap at 2^40 ns, so the later of two is taken from the sign of
  // their difference
  function automatic pace_t later(input pace_t a, input pace_t b);
    pace_t a_past_b;
    a_past_b = a - b;
    return a_past_b[PACE_T_W-1] ? b : a;
  endfunction

  pace_ns_t end_past_now;
  logic end_stale;

  assign end_past_now = res_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_ns;
  assign end_stale = end_past_now[PACE_NS_W-1] || (end_past_now >= pace_ns_t'(END_AHEAD_MAX_NS));

  // The end is pulled up to now in the cycle after the booking, so a stale
  // end is read as now here too
  pace_t end_now;

  assign end_now = end_stale ? {i_now_ns, PACE_FRAC_W'(0)} : res_end_r;

  // Departures of the three kinds, worked out beside the choice so that the
  // choice only selects one. Control and unpaced data book no sooner than a
  // lead ahead, the time their segment takes to build, and so does a paced
  // grant behind its ideal departure. Its ideal departure is not moved, so it
  // still catches up on the bookings after. A frame waiting at the mux books
  // just far enough ahead for the mux to see its booking before it starts.
  pace_t lead_floor;
  pace_t raw_floor;
  pace_t depart_paced;
  pace_t depart_raw;
  pace_t depart_lead;

  // Each floor is compared with both ends the stale check can pick, and the
  // paced one with its ideal departure and the lead floor in parallel, so the
  // compares start from registers and the stale check only selects
  pace_t now_word;
  logic ideal_over_lead;
  logic ideal_over_end;
  logic paced_over_end;
  logic lead_over_end;

  function automatic logic earlier(input pace_t a, input pace_t b);
    pace_t a_past_b;
    a_past_b = a - b;
    return a_past_b[PACE_T_W-1];
  endfunction

  assign now_word = {i_now_ns, PACE_FRAC_W'(0)};
  assign lead_floor = {i_now_lead_ns, PACE_FRAC_W'(0)};
  assign raw_floor = {i_now_ns + pace_ns_t'(PACE_REBOOK_AHEAD_NS), PACE_FRAC_W'(0)};

  assign ideal_over_lead = !earlier(paced.ideal, lead_floor);
  assign ideal_over_end = end_stale ? !earlier(paced.ideal, now_word) :
      !earlier(paced.ideal, res_end_r);
  assign lead_over_end = end_stale ? !earlier(lead_floor, now_word) :
      !earlier(lead_floor, res_end_r);
  assign paced_over_end = ideal_over_lead ? ideal_over_end : lead_over_end;

  assign depart_paced = paced_over_end ? (ideal_over_lead ? paced.ideal : lead_floor) : end_now;
  assign depart_raw = end_stale ? later(raw_floor, now_word) : later(raw_floor, res_end_r);
  assign depart_lead = end_stale ? later(lead_floor, now_word) : later(lead_floor, res_end_r);

  // Wire times of the candidates, worked out beside the choice
  pace_t paced_wire;
  pace_t head_wire;

  assign paced_wire = pace_t'(32'(paced.wire_bytes) * 32'(WIRE_Q16));
  assign head_wire = pace_t'(32'(head.wire_bytes) * 32'(WIRE_Q16));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_valid_r <= 1'b0;
    end else begin
      book_valid_r <= take || take_raw || take_paced;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take || take_raw || take_paced) begin
      book_raw_r <= take_raw;
      book_grant_r <= take_paced ? paced.grant : head.grant;
      book_depart_r <= take_paced ? depart_paced : (take_raw ? depart_raw : depart_lead);
      book_wire_r <= take_paced ? paced_wire : (take_raw ? raw_wire_r : head_wire);
    end
  end

  // The raw booking is answered a cycle after it is made
  assign o_raw_ready = book_valid_r && book_raw_r;
  assign o_raw_depart_ns = book_depart_r[PACE_T_W-1:PACE_FRAC_W];

  // Lane frame wire time, added to the end a cycle after the frame starts
  logic lane_valid_r;
  pace_t lane_wire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= 1'b0;
    end else begin
      lane_valid_r <= i_lane_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    lane_wire_r <= pace_t'(32'(i_lane_len) * 32'(WIRE_Q16)) + pace_t'(WIRE_EXTRA_Q16);
  end

  // Booking
  pace_t book_end;
  pace_t end_base;

  assign book_end = book_depart_r + book_wire_r;

  // Latest booking, while its wire time can still be handed back. A raw
  // frame or a frame booked again lands at the end, up to the paced lead
  // ahead, and then mostly starts early in a gap. We return its wire time
  // when it does, or the next paced booking would wait behind a wire left
  // idle. Only a start well before the end it was booked behind counts as
  // early, so the frame itself has left the wire before that end.
  logic last_open_r;
  logic [MATCH_W-1:0] last_start_r;
  pace_t prev_end_r;
  logic last_hit_r;
  pace_ns_t prev_end_ahead;
  logic prev_end_far_r;

  // A lane frame booked behind the latest booking can leave the end before it
  // later than the current end, so nothing books in a cycle that hands wire
  // time back, or the new booking would start before the end. The booking
  // waits a cycle instead, which keeps the choice out of the end's path.
  assign prev_end_ahead = prev_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_ns;
  assign release_last   = last_hit_r && last_open_r && !book_valid_r && prev_end_far_r;

  // Registered, so it is a cycle old and the margin covers that
  always_ff @(posedge i_clk) begin
    prev_end_far_r <= !prev_end_ahead[PACE_NS_W-1] &&
        (prev_end_ahead >= pace_ns_t'(RETURN_AHEAD_NS));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_open_r <= 1'b0;
      last_hit_r  <= 1'b0;
    end else if (book_valid_r) begin
      last_open_r <= 1'b1;
      last_hit_r  <= 1'b0;
    end else begin
      if (release_last || end_stale) begin
        last_open_r <= 1'b0;
      end
      last_hit_r <= i_started_valid && last_open_r && !release_last &&
          (i_started_ns[MATCH_W-1:0] == last_start_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (book_valid_r) begin
      last_start_r <= book_depart_r[PACE_FRAC_W+MATCH_W-1:PACE_FRAC_W];
      prev_end_r   <= end_now + (lane_valid_r ? lane_wire_r : '0);
    end else if (lane_valid_r) begin
      prev_end_r <= prev_end_r + lane_wire_r;
    end
  end

  // The end starts at the time base and is pulled up to now when it is
  // behind. An end left far in the past would read as far ahead once the
  // difference wraps, and the pop gate would never open. An end further ahead
  // than bookings can reach means the time input stepped back, and is
  // pulled back too.
  always_comb begin
    if (book_valid_r) begin
      end_base = book_end;
    end else if (end_stale) begin
      end_base = {i_now_ns, PACE_FRAC_W'(0)};
    end else if (release_last) begin
      end_base = prev_end_r;
    end else begin
      end_base = res_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_end_r <= {i_now_ns, PACE_FRAC_W'(0)};
    end else begin
      res_end_r <= end_base + (lane_valid_r ? lane_wire_r : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_grant_valid <= 1'b0;
      o_grant <= '0;
    end else begin
      if (book_valid_r && !book_raw_r) begin
        o_grant_valid <= 1'b1;
        o_grant <= book_grant_r;
        o_grant.depart_ns <= book_depart_r[PACE_T_W-1:PACE_FRAC_W];
      end else if (i_grant_ready) begin
        o_grant_valid <= 1'b0;
      end
    end
  end

  assign o_count = GRANT_COUNT_W'(int'(fifo_count) + int'(book_valid_r) + int'(o_grant_valid));
  assign o_paced_count = paced_count;

  // The pipeline may pop one more grant while the wire is booked up to a lead
  // and the pop margin ahead. Holding pops until the last booking is seen
  // keeps the overshoot to one frame, so a control request never waits behind
  // a burst of bookings.
  pace_ns_t ahead;
  pace_ns_t ahead_paced;

  assign ahead = res_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_lead_ns - pace_ns_t'(PACE_OPEN_AHEAD_NS);
  assign ahead_paced = res_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_paced_ns;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      within_lead_r <= 1'b0;
      within_paced_r <= 1'b0;
      booked_last_r <= 1'b0;
    end else begin
      within_lead_r <= ahead[PACE_NS_W-1] || (ahead == '0);
      within_paced_r <= ahead_paced[PACE_NS_W-1] || (ahead_paced == '0);
      booked_last_r <= book_valid_r;
    end
  end

  assign other_window = within_lead_r || (starve_r && within_paced_r);
  assign o_open = other_window && !booked_last_r && !book_valid_r && !head_valid;

  // Bookings not yet started, in start order
  pace_ns_t ring_start_r[RING_DEPTH];
  logic [RING_DEPTH-1:0] ring_valid_r;
  logic [RING_DEPTH-1:0] ring_started_r;
  logic [RING_DEPTH-1:0] ring_prot_r;
  logic [RING_DEPTH-1:0] ring_ctrl_raw_r;
  logic [RING_PTR_W-1:0] ring_head_r;
  logic [RING_PTR_W-1:0] ring_tail_r;
  logic [RING_PTR_W-1:0] ring_second;
  logic ring_push;
  logic ring_pop;
  logic head_over;
  pace_ns_t since_head;

  assign ring_push = book_valid_r;

  // A start time reported by the builder names the ring entry booked to start then
  function automatic logic ring_holds(input logic [RING_PTR_W-1:0] entry,
                                      input logic [MATCH_W-1:0] start);
    return ring_valid_r[entry] && (ring_start_r[entry][MATCH_W-1:0] == start);
  endfunction
  assign ring_second = ring_head_r + 1'b1;

  // Start of the head entry. A register of its own follows the head and the
  // pushes, so the give-up test and the pop start from a flop rather than
  // from the ring's read mux. Both reads are formed before the pop picks one.
  pace_ns_t head_start_r;

  function automatic pace_ns_t start_after_push(input logic [RING_PTR_W-1:0] entry);
    return (ring_push && (ring_tail_r == entry)) ? book_depart_r[PACE_T_W-1:PACE_FRAC_W] :
        ring_start_r[entry];
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_start_r <= start_after_push('0);
    end else if (ring_pop) begin
      head_start_r <= start_after_push(ring_second);
    end else begin
      head_start_r <= start_after_push(ring_head_r);
    end
  end

  assign since_head = i_now_ns - head_start_r;
  assign head_over = !since_head[PACE_NS_W-1] && (since_head > pace_ns_t'(PACE_GIVEUP_NS));
  assign ring_pop = ring_valid_r[ring_head_r] && (ring_started_r[ring_head_r] || head_over);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ring_valid_r <= '0;
      ring_started_r <= '0;
      ring_head_r <= '0;
      ring_tail_r <= '0;
      ring_count_r <= '0;
    end else begin
      for (int k = 0; k < RING_DEPTH; k++) begin
        if (i_started_valid && ring_holds(RING_PTR_W'(k), i_started_ns[MATCH_W-1:0])) begin
          ring_started_r[k] <= 1'b1;
        end
      end
      if (ring_pop) begin
        ring_valid_r[ring_head_r] <= 1'b0;
        ring_head_r <= ring_head_r + 1'b1;
      end
      if (ring_push) begin
        ring_valid_r[ring_tail_r] <= 1'b1;
        ring_started_r[ring_tail_r] <= 1'b0;
        ring_tail_r <= ring_tail_r + 1'b1;
      end
      ring_count_r <= RING_COUNT_W'(int'(ring_count_r) + int'(ring_push) - int'(ring_pop));
    end
  end

  // A booking takes the kind of its grant, and then the kind of the queue its
  // frame went to when the builder reports that the two differ (a pure ACK of
  // a data grant goes to the control queue)
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < RING_DEPTH; k++) begin
      if (i_kind_valid && ring_holds(RING_PTR_W'(k), i_kind_ns[MATCH_W-1:0])) begin
        ring_prot_r[k] <= i_kind_ctrl;
        ring_ctrl_raw_r[k] <= i_kind_ctrl;
      end
    end
    if (ring_push) begin
      ring_start_r[ring_tail_r] <= book_depart_r[PACE_T_W-1:PACE_FRAC_W];
      ring_prot_r[ring_tail_r] <= book_raw_r || book_grant_r.kind != GRANT_DATA;
      ring_ctrl_raw_r[ring_tail_r] <= book_raw_r || book_grant_r.kind == GRANT_CTRL;
    end
  end

  // A started head is shown until it leaves, a cycle later, which only holds
  // early frames back for that cycle
  assign o_next_valid = ring_valid_r[ring_head_r];
  assign o_next_ns = head_start_r;
  assign o_after_valid = ring_valid_r[ring_second];
  assign o_after_ns = ring_start_r[ring_second];

  // Earliest protected booking not yet started (paced, control, raw and
  // booked again), which lane frames leave room for, and earliest control or
  // raw booking, frames booked again included, which data segments leave room
  // for. Every data booking not yet started belongs to the segment at the
  // head of the data queue or to one behind it, so a data segment late for
  // its own booking only has to leave the control and raw ones room. Each
  // search runs over the ring's flops and is registered, and a stale answer
  // is only ever earlier than the true one.
  function automatic logic [RING_PTR_W:0] first_open(input logic [RING_DEPTH-1:0] open,
                                                     input logic [RING_PTR_W-1:0] from);
    logic [RING_DEPTH-1:0] rotated;
    logic found;
    logic [RING_PTR_W-1:0] offset;
    rotated = RING_DEPTH'({open, open} >> from);
    found = 1'b0;
    offset = '0;
    for (int k = RING_DEPTH - 1; k >= 0; k--) begin
      if (rotated[k]) begin
        found = 1'b1;
        offset = RING_PTR_W'(k);
      end
    end
    return {found, from + offset};
  endfunction

  logic [RING_DEPTH-1:0] ring_open;
  logic [RING_PTR_W:0] prot_first;
  logic [RING_PTR_W:0] ctrl_raw_first;

  assign ring_open = ring_valid_r & ~ring_started_r;
  assign prot_first = first_open(ring_open & ring_prot_r, ring_head_r);
  assign ctrl_raw_first = first_open(ring_open & ring_ctrl_raw_r, ring_head_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_prot_valid <= 1'b0;
      o_prot_ns <= '0;
      o_ctrl_raw_valid <= 1'b0;
      o_ctrl_raw_ns <= '0;
    end else begin
      o_prot_valid <= prot_first[RING_PTR_W];
      o_prot_ns <= ring_start_r[prot_first[RING_PTR_W-1:0]];
      o_ctrl_raw_valid <= ctrl_raw_first[RING_PTR_W];
      o_ctrl_raw_ns <= ring_start_r[ctrl_raw_first[RING_PTR_W-1:0]];
    end
  end


  // Checks
`ifndef SYNTHESIS
  a_departs_later :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      depart_paced == later(later(paced.ideal, lead_floor), end_now) &&
      depart_raw == later(raw_floor, end_now) && depart_lead == later(lead_floor, end_now));

  pace_t depart_past_end;

  assign depart_past_end = book_depart_r - res_end_r;

  pace_ns_t book_end_past_now;

  assign book_end_past_now = book_end[PACE_T_W-1:PACE_FRAC_W] - i_now_ns;

  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> o_req_ready);
  a_raw_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_raw_valid |-> !raw_req_r && !o_raw_ready);
  a_one_booking :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({take, take_raw, take_paced}));
  a_ring_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ring_push |-> (int'(ring_count_r) < RING_DEPTH));
  a_head_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_start_r == ring_start_r[ring_head_r]);
  a_grant_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grant_valid && !i_grant_ready) |=> (o_grant_valid && $stable(o_grant)));
  // A lane frame pushes the end while a booking is in flight, so the booking
  // may start before the end by at most one lane frame
  a_bookings_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (book_valid_r && !lane_valid_r && !$past(lane_valid_r)) |-> !depart_past_end[PACE_T_W-1]);
  // While the others starve, no paced grant books, and one of them that can
  // book does so within STARVE_HOLD_CYCLES. They book up to the paced lead
  // ahead, and a paced booking can end the longest frame (9,078 bytes) past
  // it, plus the 128 ns by which the calendar may release a connection early.
  // The paced extra covers that and the booking cycles (443 cycles at 480 MHz
  // on the large build, 1,675 on the small one).
  localparam int LONGEST_WIRE_NS = ((9078 + WIRE_EXTRA_BYTES) * WIRE_Q16 + 65535) >> PACE_FRAC_W;
  localparam int STARVE_HOLD_CYCLES = ((LONGEST_WIRE_NS + pace_paced_extra_ns(DATA_W)) * 48 + 99) / 100;

  a_starve_holds_paced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_paced |-> !starve_r);
  a_one_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0({paced_due && out_free, row_control, row_raw, row_unpaced}));
  a_starve_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      not ((starve_r && out_free && ring_room && !take && !take_raw) [* STARVE_HOLD_CYCLES]));
  a_booking_near_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (book_valid_r && now_step < pace_ns_t'(16)) |->
      (book_end_past_now < pace_ns_t'(END_AHEAD_MAX_NS)));
`endif

endmodule

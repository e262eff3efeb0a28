// Wire-time reservations of the transmit scheduler
//
// Every grant and raw frame books the port from its departure for its wire
// time. A paced grant departs at the later of its ideal departure and the end
// of the previous booking, and the others no sooner than that end either. The
// stage books every other cycle, because the next departure needs the end just
// booked, and it keeps paced bookings until they end, for the output gate.
module bmj_tx_sched_resv
  import bmj_pkg::*;
  import bmj_tx_sched_pkg::*;
#(
    parameter  int GRANT_DEPTH   = 4,
    parameter  int PACED_DEPTH   = 32,
    localparam int GRANT_COUNT_W = $clog2(GRANT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input pace_ns_t i_now_ns,
    input pace_ns_t i_now_lead_ns,
    input logic i_req_valid,
    input grant_req_t i_req,
    output logic o_req_ready,
    output logic [GRANT_COUNT_W-1:0] o_count,
    output logic o_open,
    output logic o_grant_valid,
    input logic i_grant_ready,
    output grant_t o_grant,
    input logic i_raw_valid,
    input logic [15:0] i_raw_len,
    output logic o_raw_ready,
    output pace_ns_t o_raw_depart_ns,
    output logic o_next_valid,
    output pace_ns_t o_next_ns
);

  localparam int REQ_W = $bits(grant_req_t);
  localparam int PACED_COUNT_W = $clog2(PACED_DEPTH + 1);
  // Bookings reach at most the largest lead (65,535 ns) plus a frame past now
  localparam int END_AHEAD_MAX_NS = 1 << 17;

  typedef struct packed {
    pace_ns_t start;
    pace_ns_t finish;
  } booking_t;

  // Grants waiting for a booking
  logic [REQ_W-1:0] head_bits;
  grant_req_t head;
  logic head_valid;
  logic fifo_ready;
  logic [GRANT_COUNT_W-1:0] fifo_count;
  logic take;

  bmj_fifo #(
      .WIDTH(REQ_W),
      .DEPTH(GRANT_DEPTH)
  ) u_req_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_req_valid),
      .o_ready(fifo_ready),
      .i_data (i_req),
      .o_valid(head_valid),
      .i_ready(take),
      .o_data (head_bits),
      .o_count(fifo_count)
  );

  assign head = grant_req_t'(head_bits);
  assign o_req_ready = fifo_ready;

  // Departure
  pace_t res_end_r;
  pace_t floor_q;
  pace_t depart;
  logic book_valid_r;
  grant_t book_grant_r;
  pace_t book_depart_r;
  pace_t book_wire_r;
  logic book_raw_r;
  logic paced_room;
  logic [PACED_COUNT_W-1:0] paced_count;
  logic out_free;
  logic within_lead_r;
  logic booked_last_r;
  logic raw_first;
  logic take_raw;
  logic [15:0] book_bytes;
  logic book_paced;

  // A raw frame from the host books after control grants and before data, and
  // only while the wire is booked no more than a lead ahead
  assign raw_first = i_raw_valid && within_lead_r && !booked_last_r &&
      !(head_valid && head.grant.kind == GRANT_CTRL);
  assign take_raw = raw_first && !book_valid_r;
  assign o_raw_ready = take_raw;
  assign o_raw_depart_ns = depart[PACE_T_W-1:PACE_FRAC_W];

  assign out_free = !o_grant_valid || i_grant_ready;
  assign paced_room = int'(paced_count) < PACED_DEPTH - 1;
  assign take = head_valid && !book_valid_r && out_free && paced_room && !raw_first;
  assign book_paced = !raw_first && head.grant.kind == GRANT_PACED;
  // Control and unpaced data book no sooner than a lead ahead, the time their
  // segment takes to build, so that they are ready when their booking starts.
  // A raw frame is already waiting at the mux.
  always_comb begin
    if (raw_first) begin
      floor_q = {i_now_ns, PACE_FRAC_W'(0)};
    end else if (book_paced) begin
      floor_q = head.ideal;
    end else begin
      floor_q = {i_now_lead_ns, PACE_FRAC_W'(0)};
    end
  end
  // Times wrap at 2^40 ns, so the later of two is taken from the sign of
  // their difference
  pace_t floor_past_end;

  assign floor_past_end = floor_q - res_end_r;
  assign depart = floor_past_end[PACE_T_W-1] ? res_end_r : floor_q;
  assign book_bytes = raw_first ? i_raw_len + 16'(WIRE_EXTRA_BYTES) : head.wire_bytes;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_valid_r <= 1'b0;
    end else begin
      book_valid_r <= take || take_raw;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take || take_raw) begin
      book_raw_r <= take_raw;
      book_grant_r <= head.grant;
      book_depart_r <= depart;
      book_wire_r <= pace_t'(32'(book_bytes) * 32'(WIRE_Q16_PER_BYTE)) +
          (book_paced ? '0 : (pace_t'(UNPACED_SLACK_NS) << PACE_FRAC_W));
    end
  end

  // Booking
  pace_t book_end;
  pace_ns_t end_past_now;
  logic end_stale;

  assign book_end = book_depart_r + book_wire_r;
  assign end_past_now = res_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_ns;
  assign end_stale = end_past_now[PACE_NS_W-1] || (end_past_now >= pace_ns_t'(END_AHEAD_MAX_NS));

  // The end starts at the time base and is pulled up to now when it is
  // behind. An end left far in the past would read as far ahead once the
  // difference wraps, and the pop gate would never open. An end further ahead
  // than bookings can reach means the time input stepped back, and is
  // pulled back too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_end_r <= {i_now_ns, PACE_FRAC_W'(0)};
    end else if (book_valid_r) begin
      res_end_r <= book_end;
    end else if (end_stale) begin
      res_end_r <= {i_now_ns, PACE_FRAC_W'(0)};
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

  // The pipeline may pop one more grant while the wire is booked up to a lead
  // ahead. Holding pops until the last booking is seen keeps the overshoot to
  // one frame, so a control request never waits behind a burst of bookings.
  pace_ns_t ahead;

  assign ahead = res_end_r[PACE_T_W-1:PACE_FRAC_W] - i_now_lead_ns;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      within_lead_r <= 1'b0;
      booked_last_r <= 1'b0;
    end else begin
      within_lead_r <= ahead[PACE_NS_W-1] || (ahead == '0);
      booked_last_r <= book_valid_r;
    end
  end

  assign o_open = within_lead_r && !booked_last_r && !book_valid_r && !head_valid;

  // Paced bookings not yet over
  booking_t booking_in;
  booking_t booking_head;
  logic [$bits(booking_t)-1:0] booking_head_bits;
  logic booking_in_ready;
  logic booking_over;
  pace_ns_t since_finish;

  assign booking_in.start = book_depart_r[PACE_T_W-1:PACE_FRAC_W];
  assign booking_in.finish = book_end[PACE_T_W-1:PACE_FRAC_W];
  assign booking_head = booking_t'(booking_head_bits);
  assign since_finish = i_now_ns - booking_head.finish;
  assign booking_over = o_next_valid && !since_finish[PACE_NS_W-1];

  bmj_fifo #(
      .WIDTH($bits(booking_t)),
      .DEPTH(PACED_DEPTH)
  ) u_paced (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(book_valid_r && !book_raw_r && book_grant_r.kind == GRANT_PACED),
      .o_ready(booking_in_ready),
      .i_data (booking_in),
      .o_valid(o_next_valid),
      .i_ready(booking_over),
      .o_data (booking_head_bits),
      .o_count(paced_count)
  );

  assign o_next_ns = booking_head.start;

  // Checks
`ifndef SYNTHESIS
  pace_t depart_past_end;

  assign depart_past_end = book_depart_r - res_end_r;

  pace_ns_t book_end_past_now;
  pace_ns_t prev_now_r;
  pace_ns_t time_step;

  assign book_end_past_now = book_end[PACE_T_W-1:PACE_FRAC_W] - i_now_ns;

  always_ff @(posedge i_clk) begin
    prev_now_r <= i_now_ns;
  end

  assign time_step = i_now_ns - prev_now_r;

  a_req_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> fifo_ready);
  a_paced_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (book_valid_r && !book_raw_r && book_grant_r.kind == GRANT_PACED) |-> booking_in_ready);
  a_grant_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_grant_valid && !i_grant_ready) |=> (o_grant_valid && $stable(o_grant)));
  a_bookings_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      book_valid_r |-> !depart_past_end[PACE_T_W-1]);
  a_booking_near_now :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (book_valid_r && time_step < pace_ns_t'(16)) |->
      (book_end_past_now < pace_ns_t'(END_AHEAD_MAX_NS)));
`endif

endmodule

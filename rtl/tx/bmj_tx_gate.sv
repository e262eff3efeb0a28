// Output gate of the transmit mux, for one candidate frame
//
// A booked frame may start at its booked start, and a frame other than a paced
// one may start early if it ends before the earliest booking not yet started
// other than its own. A lane frame is not booked and may start while the wire
// runs behind the bookings by no more than LANE_ALLOW_NS once it has ended. The
// verdict takes three stages and names the candidate it was worked out for,
// so the mux can present the next frame as soon as one is picked.
module bmj_tx_gate #(
    parameter  int LOOK_NS       = 18,
    parameter  int GIVEUP_NS     = 5,
    parameter  int LANE_ALLOW_NS = 8,
    parameter  int TAG_W         = 8,
    localparam int NS_W          = 40
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic [63:0] i_time_ns,
    input logic i_next_valid,
    input logic [NS_W-1:0] i_next_ns,
    input logic i_after_valid,
    input logic [NS_W-1:0] i_after_ns,
    input logic [NS_W+15:0] i_wire_free,
    input logic i_cand_valid,
    input logic [TAG_W-1:0] i_cand_tag,
    input logic [15:0] i_cand_len,
    input logic i_cand_lane,
    input logic i_cand_paced,
    input logic [NS_W-1:0] i_cand_start_ns,
    output logic [31:0] o_wire_q16,
    output logic o_at_start,
    output logic o_early_ok,
    output logic o_lane_ok,
    output logic o_given_up
);

  localparam int FRAC_W = 16;
  localparam int T_W = NS_W + FRAC_W;
  localparam int WIRE_EXTRA_BYTES = 24;
  localparam int WIRE_Q16_PER_BYTE = 5243;

  typedef struct packed {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [15:0] len;
    logic lane;
    logic paced;
    logic [NS_W-1:0] start;
  } cand_t;

  cand_t cand;
  cand_t a_cand_r;
  cand_t b_cand_r;
  cand_t c_cand_r;

  assign cand.valid = i_cand_valid;
  assign cand.tag = i_cand_tag;
  assign cand.len = i_cand_len;
  assign cand.lane = i_cand_lane;
  assign cand.paced = i_cand_paced;
  assign cand.start = i_cand_start_ns;

  // Earliest wire start. It is worked out a cycle ahead, so its look adds the
  // 2 ns of that cycle.
  logic [NS_W-1:0] now;
  logic [T_W-1:0] look_r;
  logic [T_W-1:0] look_ahead_r;
  logic [T_W-1:0] begin_r;
  logic [T_W-1:0] look_past_free;

  assign now = i_time_ns[NS_W-1:0];
  assign look_past_free = look_ahead_r - i_wire_free;

  always_ff @(posedge i_clk) begin
    look_r <= {now + NS_W'(LOOK_NS), FRAC_W'(0)};
    look_ahead_r <= {now + NS_W'(LOOK_NS + 2), FRAC_W'(0)};
    begin_r <= look_past_free[T_W-1] ? i_wire_free : look_ahead_r;
  end

  // Stage A: wire bytes
  logic [15:0] a_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_cand_r <= '0;
    end else begin
      a_cand_r <= cand;
    end
  end

  always_ff @(posedge i_clk) begin
    a_bytes_r <= i_cand_len + 16'(WIRE_EXTRA_BYTES);
  end

  // Stage B: wire time, room before the limit, start and give-up
  logic own_next;
  logic limit_valid;
  logic [NS_W-1:0] limit_ns;
  logic [T_W-1:0] room;
  logic [T_W-1:0] lane_room;
  logic [NS_W-1:0] to_start;
  logic [NS_W-1:0] since_start;
  logic [31:0] b_wire_r;
  logic [T_W-1:0] b_room_r;
  logic b_limit_r;
  logic b_at_start_r;
  logic b_given_up_r;

  assign own_next = i_next_valid && !a_cand_r.lane && (i_next_ns == a_cand_r.start);
  assign limit_valid = own_next ? i_after_valid : i_next_valid;
  assign limit_ns = own_next ? i_after_ns : i_next_ns;
  assign room = {limit_ns, FRAC_W'(0)} - begin_r;
  assign lane_room = {i_next_ns + NS_W'(LANE_ALLOW_NS), FRAC_W'(0)} - begin_r;
  assign to_start = a_cand_r.start - look_r[T_W-1:FRAC_W];
  assign since_start = now - a_cand_r.start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_cand_r <= '0;
    end else begin
      b_cand_r <= a_cand_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_wire_r <= 32'(a_bytes_r) * 32'(WIRE_Q16_PER_BYTE);
    b_room_r <= a_cand_r.lane ? lane_room : room;
    b_limit_r <= a_cand_r.lane ? i_next_valid : limit_valid;
    b_at_start_r <= to_start[NS_W-1] || (to_start == '0);
    b_given_up_r <= !since_start[NS_W-1] && (since_start > NS_W'(GIVEUP_NS));
  end

  // Stage C: verdict
  logic fits;
  logic c_fits_r;
  logic c_at_start_r;
  logic c_given_up_r;
  logic [31:0] c_wire_r;

  assign fits = !b_limit_r || (!b_room_r[T_W-1] && (b_room_r >= T_W'(b_wire_r)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_cand_r <= '0;
      c_fits_r <= 1'b0;
      c_at_start_r <= 1'b0;
      c_given_up_r <= 1'b0;
    end else begin
      c_cand_r <= b_cand_r;
      c_fits_r <= b_cand_r.valid && fits;
      c_at_start_r <= b_cand_r.valid && !b_cand_r.lane && b_at_start_r;
      c_given_up_r <= b_cand_r.valid && !b_cand_r.lane && b_given_up_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_wire_r <= b_wire_r;
  end

  // A verdict holds only for the candidate it was worked out for
  logic same;

  assign same = i_cand_valid && (c_cand_r == cand);
  assign o_wire_q16 = c_wire_r;
  assign o_at_start = same && c_at_start_r;
  assign o_early_ok = same && !c_cand_r.lane && !c_cand_r.paced && c_fits_r;
  assign o_lane_ok = same && c_cand_r.lane && c_fits_r;
  assign o_given_up = same && c_given_up_r;

  logic unused_time;
  assign unused_time = ^i_time_ns[63:NS_W];

  // Checks
`ifndef SYNTHESIS
  a_start_needs_candidate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_at_start || o_early_ok || o_lane_ok) |-> i_cand_valid);
  a_lane_never_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lane_ok |-> !o_at_start);
`endif

endmodule

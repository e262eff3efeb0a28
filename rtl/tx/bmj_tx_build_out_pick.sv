// Frame choice of the transmit mux
//
// At each frame boundary we pick, in order, a lane frame (pure ACK or RST)
// that the lag allowance lets through, a dropped segment, the booked frame
// whose start has come, and then a control segment, raw frame or unpaced data
// segment that fits early. Each candidate has its own gate. A control segment
// or raw frame that missed its booking, and a raw frame new at the head of the
// raw queue, asks the scheduler for a booking, and the mux tracks when the
// wire frees.
module bmj_tx_build_out_pick
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int LANE_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_idle,
    // Only a segment may be picked now, into the stage behind the frame
    // streaming
    input logic i_seg_only,
    input logic i_raw_end,

    input logic i_lane_due,
    input logic i_lane_drop,
    input logic [HDR_LEN_W-1:0] i_lane_len,
    input logic [31:0] i_lane_wire_q16,
    input logic [LANE_W-1:0] i_lane_idx,
    input logic i_early_lane,

    input logic i_ctrl_ready,
    input logic i_data_ready,
    input logic [SEG_SLOT_W-1:0] i_ctrl_slot,
    input logic [SEG_SLOT_W-1:0] i_data_slot,
    input slot_info_t i_info_ctrl,
    input slot_info_t i_info_data,

    input logic [63:0] i_time_ns,
    input logic i_next_resv_valid,
    input logic [39:0] i_next_resv_ns,
    input logic i_after_resv_valid,
    input logic [39:0] i_after_resv_ns,
    input logic i_prot_resv_valid,
    input logic [39:0] i_prot_resv_ns,
    input logic i_ctrl_raw_resv_valid,
    input logic [39:0] i_ctrl_raw_resv_ns,
    output logic o_started_valid,
    output logic [39:0] o_started_ns,
    output logic o_lane_wire_valid,
    output logic [15:0] o_lane_wire_len,
    output logic o_raw_book_valid,
    output logic [15:0] o_raw_book_len,
    input logic i_raw_book_ready,
    input logic [39:0] i_raw_book_depart_ns,
    input logic i_raw_valid,
    input logic [15:0] i_raw_len,

    output logic o_lane_ok,
    output logic o_pick_lane,
    output logic o_pick_ctrl,
    output logic o_pick_raw,
    output logic o_pick_data
);

  localparam int NS_W = 40;
  localparam int T_W = NS_W + 16;
  localparam int TAG_W = SEG_SLOT_W + 1;
  localparam int WIRE_Q16 = bmj_tx_sched_pkg::wire_q16_per_byte(DATA_W);

  // Time from the gate's verdict to the first beat on the wire, by frame kind.
  // A segment's first beat leaves five cycles after its pick, a lane frame's
  // three and a raw frame's two, and the verdict is two cycles old.
  localparam int SEG_LOOK_NS = 15;
  localparam int LANE_LOOK_NS = 10;
  localparam int RAW_LOOK_NS = 8;
  localparam int SEG_PICK_NS = 10;
  localparam int LANE_PICK_NS = 6;
  localparam int RAW_PICK_NS = 4;

  // Bookings of the scheduler's view
  localparam int GIVEUP_NS = 5;
  localparam int LANE_ALLOW_NS = 8;

  logic [NS_W-1:0] now;

  assign now = i_time_ns[NS_W-1:0];

  // Own bookings. A segment starts with its grant's, and a control segment
  // that gave its booking up is given the booking made again. A raw frame has
  // none until it books. A data segment is never booked again.
  logic raw_booked_r;
  logic [NS_W-1:0] raw_start_r;
  logic ctrl_rebooked_r;
  logic [NS_W-1:0] ctrl_rebook_r;
  logic [NS_W-1:0] ctrl_start;
  logic [NS_W-1:0] data_start;

  assign ctrl_start = ctrl_rebooked_r ? ctrl_rebook_r : i_info_ctrl.depart_ns;
  assign data_start = i_info_data.depart_ns;

  // Wire free time, worked out by the mux from the frames it picked
  logic [T_W-1:0] wire_free_r;

  // Candidates and their gates
  logic ctrl_cand;
  logic data_cand;
  logic raw_cand;
  logic [31:0] ctrl_wire;
  logic [31:0] data_wire;
  logic [31:0] raw_wire;
  logic [31:0] lane_wire;
  logic ctrl_at;
  logic data_at;
  logic raw_at;
  logic ctrl_early;
  logic data_early;
  logic raw_early;
  logic ctrl_given_up;
  logic data_given_up;
  logic raw_given_up;
  logic lane_ok;
  logic ctrl_settled;
  logic raw_settled;
  logic [7:0] unused_gate;

  // Wire times. Segments and lane frames bring theirs from when they were
  // queued. The raw head's is registered from its length, which is there
  // long before its booking.
  assign ctrl_wire = i_info_ctrl.wire_q16;
  assign data_wire = i_info_data.wire_q16;
  assign lane_wire = i_lane_wire_q16;

  logic [15:0] raw_len_r;

  always_ff @(posedge i_clk) begin
    raw_len_r <= i_raw_len;
    raw_wire  <= 32'(i_raw_len + 16'(bmj_tx_sched_pkg::WIRE_EXTRA_BYTES)) * 32'(WIRE_Q16);
  end

  assign ctrl_cand = i_ctrl_ready && !i_info_ctrl.drop;
  assign data_cand = i_data_ready && !i_info_data.drop;
  assign raw_cand = i_raw_valid && raw_booked_r;

  // A paced segment that gave its booking up is gated like an unpaced one
  // from then on. It holds the data queue, and every data booking not yet
  // started is of a segment behind it, so waiting for a booking made again
  // would only make those miss theirs in turn.
  logic data_late_r;
  logic data_gate_paced;

  assign data_gate_paced = i_info_data.paced && !data_late_r;

  bmj_tx_gate #(
      .LOOK_NS      (SEG_LOOK_NS),
      .GIVEUP_NS    (GIVEUP_NS),
      .LANE_ALLOW_NS(LANE_ALLOW_NS),
      .TAG_W        (TAG_W)
  ) u_ctrl_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_next_valid   (i_next_resv_valid),
      .i_next_ns      (i_next_resv_ns),
      .i_after_valid  (i_after_resv_valid),
      .i_after_ns     (i_after_resv_ns),
      .i_wire_free    (wire_free_r),
      .i_cand_valid   (ctrl_cand),
      .i_cand_tag     (TAG_W'(i_ctrl_slot)),
      .i_cand_wire_q16(i_info_ctrl.wire_q16),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (1'b0),
      .i_cand_start_ns(ctrl_start),
      .o_at_start     (ctrl_at),
      .o_early_ok     (ctrl_early),
      .o_lane_ok      (unused_gate[0]),
      .o_given_up     (ctrl_given_up),
      .o_settled      (ctrl_settled)
  );

  // A data segment leaves room only for control and raw bookings. Those of
  // data are of segments queued behind it, in booking order, so one that
  // starts no later than its own booking ends before them.
  bmj_tx_gate #(
      .LOOK_NS      (SEG_LOOK_NS),
      .GIVEUP_NS    (GIVEUP_NS),
      .LANE_ALLOW_NS(LANE_ALLOW_NS),
      .TAG_W        (TAG_W)
  ) u_data_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_next_valid   (i_ctrl_raw_resv_valid),
      .i_next_ns      (i_ctrl_raw_resv_ns),
      .i_after_valid  (1'b0),
      .i_after_ns     (i_after_resv_ns),
      .i_wire_free    (wire_free_r),
      .i_cand_valid   (data_cand),
      .i_cand_tag     (TAG_W'(i_data_slot)),
      .i_cand_wire_q16(i_info_data.wire_q16),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (data_gate_paced),
      .i_cand_start_ns(data_start),
      .o_at_start     (data_at),
      .o_early_ok     (data_early),
      .o_lane_ok      (unused_gate[1]),
      .o_given_up     (data_given_up),
      .o_settled      (unused_gate[6])
  );

  bmj_tx_gate #(
      .LOOK_NS      (RAW_LOOK_NS),
      .GIVEUP_NS    (GIVEUP_NS),
      .LANE_ALLOW_NS(LANE_ALLOW_NS),
      .TAG_W        (TAG_W)
  ) u_raw_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_next_valid   (i_next_resv_valid),
      .i_next_ns      (i_next_resv_ns),
      .i_after_valid  (i_after_resv_valid),
      .i_after_ns     (i_after_resv_ns),
      .i_wire_free    (wire_free_r),
      .i_cand_valid   (raw_cand),
      .i_cand_tag     ('0),
      .i_cand_wire_q16(raw_wire),
      .i_cand_lane    (1'b0),
      .i_cand_paced   (1'b0),
      .i_cand_start_ns(raw_start_r),
      .o_at_start     (raw_at),
      .o_early_ok     (raw_early),
      .o_lane_ok      (unused_gate[2]),
      .o_given_up     (raw_given_up),
      .o_settled      (raw_settled)
  );

  // The lane head is gated from when it is built, so its verdict is ready
  // when it falls due. Lane frames answer only to protected bookings (paced,
  // control, raw and booked again).
  bmj_tx_gate #(
      .LOOK_NS      (LANE_LOOK_NS),
      .GIVEUP_NS    (GIVEUP_NS),
      .LANE_ALLOW_NS(LANE_ALLOW_NS),
      .TAG_W        (TAG_W)
  ) u_lane_gate (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_time_ns      (i_time_ns),
      .i_next_valid   (i_prot_resv_valid),
      .i_next_ns      (i_prot_resv_ns),
      .i_after_valid  (1'b0),
      .i_after_ns     (i_after_resv_ns),
      .i_wire_free    (wire_free_r),
      .i_cand_valid   (1'b1),
      .i_cand_tag     (TAG_W'(i_lane_idx)),
      .i_cand_wire_q16(lane_wire),
      .i_cand_lane    (1'b1),
      .i_cand_paced   (1'b0),
      .i_cand_start_ns('0),
      .o_at_start     (unused_gate[3]),
      .o_early_ok     (unused_gate[4]),
      .o_lane_ok      (lane_ok),
      .o_given_up     (unused_gate[5]),
      .o_settled      (unused_gate[7])
  );

  logic unused_verdicts;
  assign unused_verdicts = ^unused_gate;

  // With no protected booking waiting a lane frame goes at once, so a new lane
  // head need not wait for its verdict and the ACK latency stays fixed
  logic lane_go;

  assign lane_go = lane_ok || !i_prot_resv_valid;
  assign o_lane_ok = lane_go;

  // A frame ready before its booking was given up keeps it, even if the mux
  // is still busy at its start. One that was not ready gives it up.
  logic ctrl_keep_r;
  logic data_keep_r;
  logic raw_keep_r;
  logic ctrl_rebook_take;
  logic raw_book_take;
  logic book_wait_r;
  logic book_for_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_keep_r <= 1'b0;
      data_keep_r <= 1'b0;
      data_late_r <= 1'b0;
      raw_keep_r  <= 1'b0;
    end else begin
      if (o_pick_ctrl || ctrl_rebook_take) begin
        ctrl_keep_r <= 1'b0;
      end else if ((ctrl_at || ctrl_early) && !ctrl_given_up) begin
        ctrl_keep_r <= 1'b1;
      end
      if (o_pick_data) begin
        data_keep_r <= 1'b0;
      end else if ((data_at || data_early) && !data_given_up) begin
        data_keep_r <= 1'b1;
      end
      if (o_pick_data) begin
        data_late_r <= 1'b0;
      end else if (data_given_up && !data_keep_r && i_info_data.paced) begin
        data_late_r <= 1'b1;
      end
      if (o_pick_raw || raw_book_take) begin
        raw_keep_r <= 1'b0;
      end else if ((raw_at || raw_early) && !raw_given_up) begin
        raw_keep_r <= 1'b1;
      end
    end
  end

  // Of the booked frames whose start has come, the one booked first goes
  logic ctrl_go;
  logic data_go;
  logic raw_go;
  logic [NS_W-1:0] ctrl_minus_data;
  logic [NS_W-1:0] ctrl_minus_raw;
  logic [NS_W-1:0] raw_minus_data;
  logic ctrl_first;
  logic raw_first;

  // A frame waiting for the answer to its booking request is not picked
  logic ctrl_held;
  logic raw_held;

  assign ctrl_held = book_wait_r && book_for_ctrl_r;
  assign raw_held = book_wait_r && !book_for_ctrl_r;
  assign ctrl_go = ctrl_at && (ctrl_keep_r || !ctrl_given_up) && !ctrl_held;
  assign data_go = data_at && (data_keep_r || !data_given_up);
  assign raw_go = raw_at && (raw_keep_r || !raw_given_up) && !raw_held;
  assign ctrl_minus_data = ctrl_start - data_start;
  assign ctrl_minus_raw = ctrl_start - raw_start_r;
  assign raw_minus_data = raw_start_r - data_start;
  // Equal starts go in the order control, raw, data
  assign ctrl_first = ctrl_go && (!data_go || ctrl_minus_data[NS_W-1] || ctrl_minus_data == '0) &&
      (!raw_go || ctrl_minus_raw[NS_W-1] || ctrl_minus_raw == '0);
  assign raw_first = raw_go && !ctrl_first &&
      (!data_go || raw_minus_data[NS_W-1] || raw_minus_data == '0);

  // Frame choice at the boundary. Early frames go in the order control, raw,
  // data, and one waits while an earlier kind is presented and its verdict is
  // not out yet. Once it is out and says the earlier frame does not fit, a
  // later kind may go, because it ends before the earlier frame's booking.
  logic ctrl_unsettled;
  logic raw_unsettled;

  assign ctrl_unsettled = ctrl_cand && !ctrl_settled;
  assign raw_unsettled = raw_cand && !raw_settled;

  // While a frame streams, a choice of a lane or raw frame picks nothing and
  // waits for the boundary, so frames still leave in the order picked.
  logic sel_lane;
  logic sel_ctrl;
  logic sel_raw;
  logic sel_data;

  always_comb begin
    sel_lane = 1'b0;
    sel_ctrl = 1'b0;
    sel_raw  = 1'b0;
    sel_data = 1'b0;
    if (i_idle) begin
      if (i_lane_due && (i_lane_drop || lane_go)) begin
        sel_lane = 1'b1;
      end else if (i_ctrl_ready && i_info_ctrl.drop && !ctrl_held) begin
        sel_ctrl = 1'b1;
      end else if (i_data_ready && i_info_data.drop) begin
        sel_data = 1'b1;
      end else if (ctrl_first) begin
        sel_ctrl = 1'b1;
      end else if (raw_first) begin
        sel_raw = 1'b1;
      end else if (data_go) begin
        sel_data = 1'b1;
      end else if (ctrl_early && !ctrl_held) begin
        sel_ctrl = 1'b1;
      end else if (raw_early && !raw_held && !ctrl_unsettled) begin
        sel_raw = 1'b1;
      end else if (data_early && !ctrl_unsettled && !raw_unsettled) begin
        sel_data = 1'b1;
      end
    end
  end

  assign o_pick_lane = sel_lane && !i_seg_only;
  assign o_pick_ctrl = sel_ctrl;
  assign o_pick_raw  = sel_raw && !i_seg_only;
  assign o_pick_data = sel_data;

  // Booking requests: a raw frame new at the head of its queue, or a control
  // segment or raw frame that gave its booking up. A frame picked in this
  // cycle asks nothing. A request is a single cycle, and the scheduler answers
  // it two cycles later. Until then no other request goes out and the frame
  // that asked is not picked, so every booking made has its frame.
  logic ask_ctrl;
  logic ask_raw;

  assign ask_ctrl = ctrl_given_up && !ctrl_keep_r && !o_pick_ctrl;
  assign ask_raw = i_raw_valid && (!raw_booked_r || (raw_given_up && !raw_keep_r)) && !o_pick_raw;
  assign o_raw_book_valid = (ask_ctrl || ask_raw) && !book_wait_r;
  assign o_raw_book_len = ask_ctrl ? 16'(i_info_ctrl.frame_len) : i_raw_len;
  assign ctrl_rebook_take = i_raw_book_ready && book_for_ctrl_r;
  assign raw_book_take = i_raw_book_ready && !book_for_ctrl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      book_wait_r <= 1'b0;
      book_for_ctrl_r <= 1'b0;
    end else if (o_raw_book_valid) begin
      book_wait_r <= 1'b1;
      book_for_ctrl_r <= ask_ctrl;
    end else if (i_raw_book_ready) begin
      book_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_booked_r <= 1'b0;
      ctrl_rebooked_r <= 1'b0;
    end else begin
      if (i_raw_end) begin
        raw_booked_r <= 1'b0;
      end else if (raw_book_take) begin
        raw_booked_r <= 1'b1;
      end
      if (o_pick_ctrl) begin
        ctrl_rebooked_r <= 1'b0;
      end else if (ctrl_rebook_take) begin
        ctrl_rebooked_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_rebook_take) begin
      ctrl_rebook_r <= i_raw_book_depart_ns;
    end
    if (raw_book_take) begin
      raw_start_r <= i_raw_book_depart_ns;
    end
  end

  // Every booked frame picked, dropped or not, frees its booking. Lane frames
  // push the scheduler's booked end by their wire time.
  always_comb begin
    o_started_valid = o_pick_ctrl || o_pick_raw || o_pick_data;
    o_started_ns = o_pick_ctrl ? ctrl_start : (o_pick_raw ? raw_start_r : data_start);
  end

  assign o_lane_wire_valid = (o_pick_lane && !i_lane_drop) || i_early_lane;
  assign o_lane_wire_len = 16'(i_lane_len);

  // Wire free time
  logic [T_W-1:0] pick_begin;
  logic [T_W-1:0] pick_look;
  logic [T_W-1:0] look_past_free;
  logic [31:0] pick_wire;
  logic pick_any;

  assign pick_any = (o_pick_lane && !i_lane_drop) || i_early_lane ||
      (o_pick_ctrl && !i_info_ctrl.drop) || o_pick_raw || (o_pick_data && !i_info_data.drop);

  always_comb begin
    if (o_pick_lane || i_early_lane) begin
      pick_look = {now + NS_W'(LANE_PICK_NS), 16'(0)};
      pick_wire = lane_wire;
    end else if (o_pick_raw) begin
      pick_look = {now + NS_W'(RAW_PICK_NS), 16'(0)};
      pick_wire = raw_wire;
    end else begin
      pick_look = {now + NS_W'(SEG_PICK_NS), 16'(0)};
      pick_wire = o_pick_ctrl ? ctrl_wire : data_wire;
    end
  end

  assign look_past_free = pick_look - wire_free_r;
  assign pick_begin = look_past_free[T_W-1] ? wire_free_r : pick_look;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_free_r <= {now, 16'(0)};
    end else if (pick_any) begin
      wire_free_r <= pick_begin + T_W'(pick_wire);
    end
  end


  // Checks
`ifndef SYNTHESIS
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pick_lane, o_pick_ctrl, o_pick_raw, o_pick_data}
  ));
  // The registered wire time is of the raw frame picked
  a_raw_wire_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_raw |-> (raw_len_r == i_raw_len));
  a_raw_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_raw |-> raw_booked_r);
  a_pick_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pick_lane || o_pick_ctrl || o_pick_raw || o_pick_data) |-> i_idle);
  a_seg_only_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seg_only |-> !(o_pick_lane || o_pick_raw));
  a_book_answer_awaited :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_raw_book_ready |-> book_wait_r);
  a_paced_never_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pick_data && i_info_data.paced && !i_info_data.drop) |-> data_at);
`endif

endmodule

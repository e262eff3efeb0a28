// Frame choice of the transmit mux
//
// At each frame boundary we pick, in order, a due lane frame (pure ACK or
// RST), a paced data segment whose departure has come, then a control
// segment, a raw frame or an unpaced data segment that the output gate lets
// through. Segments that are dropped are picked ahead of all of them and need
// no gate. A raw frame books its bytes once it is at the head of the raw
// queue and is picked only after that.
module bmj_tx_build_out_pick
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic i_idle,
    input logic i_raw_end,

    input logic i_lane_due,

    input logic i_ctrl_ready,
    input logic i_data_ready,
    input logic [SEG_SLOT_W-1:0] i_ctrl_slot,
    input logic [SEG_SLOT_W-1:0] i_data_slot,
    input slot_info_t i_info_ctrl,
    input slot_info_t i_info_data,

    input logic [63:0] i_time_ns,
    input logic i_next_resv_valid,
    input logic [39:0] i_next_resv_ns,
    output logic o_raw_book_valid,
    output logic [15:0] o_raw_book_len,
    input logic i_raw_book_ready,
    input logic i_raw_valid,

    output logic o_pick_lane,
    output logic o_pick_ctrl,
    output logic o_pick_raw,
    output logic o_pick_data
);

  localparam int NS_W = 40;
  // The raw queue does not tell the frame length ahead, so raw frames book
  // and pass the gate as the longest frame the raw queue takes
  localparam logic [15:0] RAW_BOOK_BYTES = 16'd1518;
  // A segment's first beat leaves four cycles (8.3 ns) after its pick, so
  // both gates look that far ahead
  localparam logic [NS_W-1:0] PICK_TO_WIRE_NS = NS_W'(8);

  // Raw frame booking, made once the frame is at the head of the raw queue
  logic raw_booked_r;

  assign o_raw_book_valid = i_raw_valid && !raw_booked_r;
  assign o_raw_book_len = RAW_BOOK_BYTES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_booked_r <= 1'b0;
    end else if (i_raw_end) begin
      raw_booked_r <= 1'b0;
    end else if (o_raw_book_valid && i_raw_book_ready) begin
      raw_booked_r <= 1'b1;
    end
  end

  // Gate candidates. The paced data head waits for its departure. The other
  // candidate is the first of a control segment, a booked raw frame and an
  // unpaced data head, and must end before the next paced booking. A verdict
  // stands for the candidate of the cycle before, so a pick also needs the
  // candidate unchanged since then.
  logic paced_cand;
  logic other_ctrl;
  logic other_raw;
  logic other_data;
  logic other_cand;
  logic [15:0] other_len;
  logic [NS_W-1:0] paced_depart;
  logic [NS_W-1:0] other_limit;
  logic paced_ok;
  logic other_ok;
  logic [SEG_SLOT_W:0] paced_key;
  logic [SEG_SLOT_W:0] paced_key_r;
  logic [SEG_SLOT_W+2:0] other_key;
  logic [SEG_SLOT_W+2:0] other_key_r;
  logic paced_go;
  logic other_go;

  assign paced_cand = i_data_ready && !i_info_data.drop && i_info_data.paced;
  assign other_ctrl = i_ctrl_ready && !i_info_ctrl.drop;
  assign other_raw = !other_ctrl && i_raw_valid && raw_booked_r;
  assign other_data = !other_ctrl && !other_raw && i_data_ready && !i_info_data.drop &&
      !i_info_data.paced;
  assign other_cand = other_ctrl || other_raw || other_data;
  assign other_len = other_ctrl ? 16'(i_info_ctrl.frame_len) :
      (other_raw ? RAW_BOOK_BYTES : 16'(i_info_data.frame_len));
  assign paced_depart = i_info_data.depart_ns - PICK_TO_WIRE_NS;
  assign other_limit = i_next_resv_ns - PICK_TO_WIRE_NS;

  assign paced_key = {paced_cand, i_data_slot};
  assign other_key = {other_ctrl, other_raw, other_data, other_ctrl ? i_ctrl_slot : i_data_slot};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paced_key_r <= '0;
      other_key_r <= '0;
    end else begin
      paced_key_r <= paced_key;
      other_key_r <= other_key;
    end
  end

  bmj_tx_gate u_paced_gate (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_ns),
      .i_next_resv_valid(1'b0),
      .i_next_resv_ns   ('0),
      .i_cand_valid     (paced_cand),
      .i_cand_len       (16'(i_info_data.frame_len)),
      .i_cand_paced     (1'b1),
      .i_cand_depart_ns (paced_depart),
      .o_start_ok       (paced_ok)
  );

  bmj_tx_gate u_other_gate (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_time_ns        (i_time_ns),
      .i_next_resv_valid(i_next_resv_valid),
      .i_next_resv_ns   (other_limit),
      .i_cand_valid     (other_cand),
      .i_cand_len       (other_len),
      .i_cand_paced     (1'b0),
      .i_cand_depart_ns ('0),
      .o_start_ok       (other_ok)
  );

  assign paced_go = paced_cand && paced_ok && paced_key == paced_key_r;
  assign other_go = other_cand && other_ok && other_key == other_key_r;

  // Frame choice at the boundary
  always_comb begin
    o_pick_lane = 1'b0;
    o_pick_ctrl = 1'b0;
    o_pick_raw  = 1'b0;
    o_pick_data = 1'b0;
    if (i_idle) begin
      if (i_lane_due) begin
        o_pick_lane = 1'b1;
      end else if (i_ctrl_ready && i_info_ctrl.drop) begin
        o_pick_ctrl = 1'b1;
      end else if (i_data_ready && i_info_data.drop) begin
        o_pick_data = 1'b1;
      end else if (paced_go) begin
        o_pick_data = 1'b1;
      end else if (other_go) begin
        o_pick_ctrl = other_ctrl;
        o_pick_raw  = other_raw;
        o_pick_data = other_data;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_pick_lane, o_pick_ctrl, o_pick_raw, o_pick_data}
  ));
  a_raw_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pick_raw |-> raw_booked_r);
  a_pick_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_pick_lane || o_pick_ctrl || o_pick_raw || o_pick_data) |-> i_idle);
`endif

endmodule

// Transmit builder: send rings, segment store, pure ACK lane and transmit mux
//
// Host sends are appended to per-connection send rings, and scheduler grants
// read the ring into TX events. Segment commands from the transmit compute
// fetch their payload into the segment store behind headers built from the
// template, pure ACKs and stateless RSTs take their own lane, and the mux sends
// lane frames, control segments, raw frames and data in that order. Frames
// take their connection's newest ACK state from a small table when they leave.
module bmj_tx_build
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_CONN = 8192,
    parameter int N_RING = 8,
    parameter int N_QP = LARGE_N_QP
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,
    input cfg_t i_cfg,
    input stamp_t i_cycle,
    input logic [63:0] i_time_ns,
    // Pacing: the two earliest bookings not yet started, and bookings of raw
    // frames and of frames that missed theirs. Benches without a scheduler
    // leave them at no booking, and answer each raw booking request two
    // cycles after it.
    input logic i_next_resv_valid = 1'b0,
    input logic [39:0] i_next_resv_ns = '0,
    input logic i_after_resv_valid = 1'b0,
    input logic [39:0] i_after_resv_ns = '0,
    input logic i_prot_resv_valid = 1'b0,
    input logic [39:0] i_prot_resv_ns = '0,
    input logic i_ctrl_raw_resv_valid = 1'b0,
    input logic [39:0] i_ctrl_raw_resv_ns = '0,
    output logic o_started_valid,
    output logic [39:0] o_started_ns,
    output logic o_kind_valid,
    output logic o_kind_ctrl,
    output logic [39:0] o_kind_ns,
    output logic o_lane_wire_valid,
    output logic [15:0] o_lane_wire_len,
    output logic o_raw_book_valid,
    output logic [15:0] o_raw_book_len,
    input logic i_raw_book_ready,
    input logic [39:0] i_raw_book_depart_ns = '0,
    input logic [31:0] i_tsval,
    input logic i_send_valid,
    output logic o_send_ready,
    input send_req_t i_send,
    output logic o_send_resp_valid,
    output status_e o_send_resp_status,
    input logic i_grant_valid,
    output logic o_grant_ready,
    input grant_t i_grant,
    output logic o_txev_valid,
    input logic i_txev_ready,
    output tx_event_t o_txev,
    output logic o_sched_valid,
    output sched_msg_t o_sched,
    input logic i_snoop_valid,
    input sched_msg_t i_snoop,
    input logic i_seg_valid,
    input seg_cmd_t i_seg,
    output logic o_seg_space_ok,
    input logic i_ack_valid,
    input ack_req_t i_ack,
    input logic i_ackst_valid,
    input ack_state_t i_ackst,
    input logic i_rst_valid,
    input rst_req_t i_rst,
    input logic i_retire_valid,
    input retire_t i_retire,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_cpl_busy,
    // Queue pairs whose completion store is full; benches without a host leave it clear
    input logic [N_QP-1:0] i_qp_full = '0,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    input logic i_raw_valid,
    output logic o_raw_ready,
    input logic [DATA_W-1:0] i_raw_data,
    input logic [DATA_W/8-1:0] i_raw_keep,
    input logic i_raw_last,
    input logic [15:0] i_raw_len = '0,
    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [DATA_W/8-1:0] o_tx_tkeep,
    output logic o_tx_tlast,
    output logic o_tx_tuser,
    output logic o_tx_tvalid,
    input logic i_tx_tready,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_ack,
    output logic o_barrier_owed,
    // Last ABORTED send entry of a barrier acknowledged as owed has left;
    // benches without bmj_rx_place leave the ready set
    output logic o_drained_valid,
    input logic i_drained_ready = 1'b1,
    output conn_id_t o_drained_conn,
    output logic [N_STATS-1:0] o_stat_inc,
    output logic o_sent_valid,
    output conn_id_t o_sent_conn,
    output logic [15:0] o_sent_bytes,
    output logic o_sent_rtx
);

  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int SLOT_BEATS = SEG_SLOT_BYTES / BEAT_BYTES;
  localparam int STORE_ADDR_W = $clog2(N_SEG_SLOT * SLOT_BEATS);
  localparam int N_LANE = 8;
  localparam int LANE_W = $clog2(N_LANE);
  localparam int OUT_LEAD = 3;
  localparam int CTRL_DEPTH = 4;
  localparam int STAT_IDX_W = $clog2(N_STATS);

  // Send rings
  logic map_valid;
  logic map_ready;
  map_req_t map_req;
  logic pieces_valid;
  logic [SEG_SLOT_W-1:0] pieces_slot;
  piece_t [N_RING-1:0] pieces;
  logic done_valid;
  fetch_done_t done;
  logic ring_sched_valid;
  sched_msg_t ring_sched;
  logic ring_barrier_done;

  bmj_tx_build_ring #(
      .N_CONN(N_CONN),
      .N_RING(N_RING),
      .N_QP  (N_QP)
  ) u_ring (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .o_init_done       (o_init_done),
      .i_qp_full         (i_qp_full),
      .i_snoop_valid     (i_snoop_valid),
      .i_snoop           (i_snoop),
      .i_send_valid      (i_send_valid),
      .o_send_ready      (o_send_ready),
      .i_send            (i_send),
      .o_send_resp_valid (o_send_resp_valid),
      .o_send_resp_status(o_send_resp_status),
      .o_sched_valid     (ring_sched_valid),
      .o_sched           (ring_sched),
      .i_grant_valid     (i_grant_valid),
      .o_grant_ready     (o_grant_ready),
      .i_grant           (i_grant),
      .o_txev_valid      (o_txev_valid),
      .i_txev_ready      (i_txev_ready),
      .o_txev            (o_txev),
      .i_map_valid       (map_valid),
      .o_map_ready       (map_ready),
      .i_map             (map_req),
      .o_pieces_valid    (pieces_valid),
      .o_pieces_slot     (pieces_slot),
      .o_pieces          (pieces),
      .i_done_valid      (done_valid),
      .i_done            (done),
      .i_retire_valid    (i_retire_valid),
      .i_retire          (i_retire),
      .o_cpl_valid       (o_cpl_valid),
      .i_cpl_ready       (i_cpl_ready),
      .o_cpl             (o_cpl),
      .o_cpl_busy        (o_cpl_busy),
      .i_barrier_valid   (i_barrier_valid),
      .i_barrier         (i_barrier),
      .o_barrier_done    (ring_barrier_done),
      .o_barrier_owed    (o_barrier_owed),
      .o_drained_valid   (o_drained_valid),
      .i_drained_ready   (i_drained_ready),
      .o_drained_conn    (o_drained_conn)
  );

  // ACK state table. Every command and ACK request takes its entry at W,
  // except SYN and RST segments, which are never patched.
  logic seg_takes;
  logic take_valid;
  conn_id_t take_conn;
  inc_t take_inc;
  ack_fields_t take_fields;
  logic take_ok;
  logic [ACKS_W-1:0] take_entry;
  logic lane_release_valid;
  logic [ACKS_W-1:0] lane_release_entry;
  logic depart_valid;
  ack_done_t depart;
  ack_fields_t [ACKS_DEPTH-1:0] fresh;
  logic [ACKS_DEPTH-1:0] sent_valid;
  logic [ACKS_DEPTH-1:0][ACK_VER_W-1:0] sent_version;
  seq_t [ACKS_DEPTH-1:0] sent_ack;
  logic [ACKS_DEPTH-1:0][15:0] sent_wnd;
  logic [ACKS_DEPTH-1:0] edge_valid;
  seq_t [ACKS_DEPTH-1:0] send_edge;

  assign seg_takes = i_seg_valid && !i_seg.flags.syn && !i_seg.flags.rst;
  assign take_valid = seg_takes || i_ack_valid;
  assign take_conn = i_ack_valid ? i_ack.conn : i_seg.conn;
  assign take_inc = i_ack_valid ? i_ack.tmpl.inc : i_seg.inc;

  always_comb begin
    if (i_ack_valid) begin
      take_fields.version = i_ack.version;
      take_fields.ack = i_ack.ack;
      take_fields.wnd = i_ack.wnd;
      take_fields.tsecr = i_ack.tsecr;
      take_fields.ece = i_ack.flags.ece;
    end else begin
      take_fields.version = i_seg.version;
      take_fields.ack = i_seg.ack;
      take_fields.wnd = i_seg.wnd;
      take_fields.tsecr = i_seg.tsecr;
      take_fields.ece = i_seg.flags.ece;
    end
  end

  bmj_tx_build_acks u_acks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ackst_valid  (i_ackst_valid),
      .i_ackst        (i_ackst),
      .i_take_valid   (take_valid),
      .i_take_store   (seg_takes),
      .i_take_conn    (take_conn),
      .i_take_inc     (take_inc),
      .i_take_fields  (take_fields),
      .i_take_new     (seg_takes && i_seg.new_data),
      .i_take_seq     (i_seg.seq),
      .o_take_ok      (take_ok),
      .o_take_entry   (take_entry),
      .i_release_valid(lane_release_valid),
      .i_release_entry(lane_release_entry),
      .i_done_valid   (depart_valid),
      .i_done         (depart),
      .o_fresh        (fresh),
      .o_sent_valid   (sent_valid),
      .o_sent_version (sent_version),
      .o_sent_ack     (sent_ack),
      .o_sent_wnd     (sent_wnd),
      .o_edge_valid   (edge_valid),
      .o_edge         (send_edge)
  );

  // Segment store
  logic ctrl_ready;
  logic data_ready;
  logic [SEG_SLOT_W-1:0] ctrl_slot;
  logic [SEG_SLOT_W-1:0] data_slot;
  logic take_ctrl;
  logic take_data;
  slot_info_t info_ctrl;
  slot_info_t info_data;
  logic hdr_rd_en;
  logic [SEG_SLOT_W-1:0] hdr_rd_slot;
  logic [HDR_BYTES*8-1:0] hdr_rd_data;
  logic store_rd_en;
  logic [STORE_ADDR_W-1:0] store_rd_addr;
  logic [DATA_W-1:0] store_rd_data;
  logic free_valid;
  logic [SEG_SLOT_W-1:0] free_slot;

  bmj_tx_build_seg #(
      .DATA_W(DATA_W),
      .N_RING(N_RING)
  ) u_seg (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_seg_valid    (i_seg_valid),
      .i_seg          (i_seg),
      .i_seg_has_entry(seg_takes && take_ok),
      .i_seg_entry    (take_entry),
      .o_seg_space_ok (o_seg_space_ok),
      .o_map_valid    (map_valid),
      .i_map_ready    (map_ready),
      .o_map          (map_req),
      .i_pieces_valid (pieces_valid),
      .i_pieces_slot  (pieces_slot),
      .i_pieces       (pieces),
      .o_done_valid   (done_valid),
      .o_done         (done),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_req       (o_rd_req),
      .i_rdd_valid    (i_rdd_valid),
      .i_rdd_data     (i_rdd_data),
      .i_rdd_keep     (i_rdd_keep),
      .i_rdd_meta     (i_rdd_meta),
      .o_ctrl_ready   (ctrl_ready),
      .o_data_ready   (data_ready),
      .o_ctrl_slot    (ctrl_slot),
      .o_data_slot    (data_slot),
      .i_take_ctrl    (take_ctrl),
      .i_take_data    (take_data),
      .o_info_ctrl    (info_ctrl),
      .o_info_data    (info_data),
      .i_hdr_rd_en    (hdr_rd_en),
      .i_hdr_rd_slot  (hdr_rd_slot),
      .o_hdr_rd_data  (hdr_rd_data),
      .i_store_rd_en  (store_rd_en),
      .i_store_rd_addr(store_rd_addr),
      .o_store_rd_data(store_rd_data),
      .i_free_valid   (free_valid),
      .i_free_slot    (free_slot),
      .o_kind_valid   (o_kind_valid),
      .o_kind_ctrl    (o_kind_ctrl),
      .o_kind_ns      (o_kind_ns),
      .i_barrier_valid(i_barrier_valid),
      .i_barrier      (i_barrier)
  );

  // Pure ACK lane
  logic lane_ctrl_valid;
  sched_msg_t lane_ctrl;
  logic lane_due;
  logic lane_drop;
  logic lane_rst;
  logic [HDR_LEN_W-1:0] lane_len;
  logic [LANE_W-1:0] lane_idx;
  slot_info_t lane_info;
  logic lane_take;
  logic lane_rd_en;
  logic [LANE_W-1:0] lane_rd_idx;
  logic [HDR_BYTES*8-1:0] lane_rd_data;
  logic stat_rst_drop;

  bmj_tx_build_lane #(
      .DATA_W  (DATA_W),
      .OUT_LEAD(OUT_LEAD),
      .N_LANE  (N_LANE)
  ) u_lane (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (i_cfg),
      .i_cycle        (i_cycle),
      .i_ack_valid    (i_ack_valid),
      .i_ack          (i_ack),
      .i_ack_has_entry(take_ok),
      .i_ack_entry    (take_entry),
      .i_rst_valid    (i_rst_valid),
      .i_rst          (i_rst),
      .o_ctrl_valid   (lane_ctrl_valid),
      .o_ctrl         (lane_ctrl),
      .o_release_valid(lane_release_valid),
      .o_release_entry(lane_release_entry),
      .i_sent_valid   (sent_valid),
      .i_sent_version (sent_version),
      .i_sent_ack     (sent_ack),
      .i_sent_wnd     (sent_wnd),
      .o_head_due     (lane_due),
      .o_head_drop    (lane_drop),
      .o_head_rst     (lane_rst),
      .o_head_len     (lane_len),
      .o_head_idx     (lane_idx),
      .o_head_info    (lane_info),
      .i_take         (lane_take),
      .i_rd_en        (lane_rd_en),
      .i_rd_idx       (lane_rd_idx),
      .o_rd_data      (lane_rd_data),
      .i_barrier_valid(i_barrier_valid),
      .i_barrier      (i_barrier),
      .o_stat_rst_drop(stat_rst_drop)
  );

  // Transmit mux
  logic stat_frame;
  logic stat_data;
  logic stat_ack;
  logic stat_rst;
  logic stat_raw;

  bmj_tx_build_out #(
      .DATA_W(DATA_W),
      .N_LANE(N_LANE)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lane_due     (lane_due),
      .i_lane_drop    (lane_drop),
      .i_lane_rst     (lane_rst),
      .i_lane_len     (lane_len),
      .i_lane_idx     (lane_idx),
      .i_lane_info    (lane_info),
      .o_lane_take    (lane_take),
      .o_lane_rd_en   (lane_rd_en),
      .o_lane_rd_idx  (lane_rd_idx),
      .i_lane_rd_data (lane_rd_data),
      .i_ctrl_ready   (ctrl_ready),
      .i_data_ready   (data_ready),
      .i_ctrl_slot    (ctrl_slot),
      .i_data_slot    (data_slot),
      .o_take_ctrl    (take_ctrl),
      .o_take_data    (take_data),
      .i_info_ctrl    (info_ctrl),
      .i_info_data    (info_data),
      .o_hdr_rd_en    (hdr_rd_en),
      .o_hdr_rd_slot  (hdr_rd_slot),
      .i_hdr_rd_data  (hdr_rd_data),
      .o_store_rd_en  (store_rd_en),
      .o_store_rd_addr(store_rd_addr),
      .i_store_rd_data(store_rd_data),
      .o_free_valid   (free_valid),
      .o_free_slot    (free_slot),
      .i_fresh        (fresh),
      .i_edge_valid   (edge_valid),
      .i_edge         (send_edge),
      .i_tsval        (i_tsval),
      .o_done_valid   (depart_valid),
      .o_done         (depart),
      .i_time_ns      (i_time_ns),
      .i_next_resv_valid(i_next_resv_valid),
      .i_next_resv_ns (i_next_resv_ns),
      .i_after_resv_valid(i_after_resv_valid),
      .i_after_resv_ns(i_after_resv_ns),
      .i_prot_resv_valid(i_prot_resv_valid),
      .i_prot_resv_ns (i_prot_resv_ns),
      .i_ctrl_raw_resv_valid(i_ctrl_raw_resv_valid),
      .i_ctrl_raw_resv_ns(i_ctrl_raw_resv_ns),
      .o_started_valid(o_started_valid),
      .o_started_ns   (o_started_ns),
      .o_lane_wire_valid(o_lane_wire_valid),
      .o_lane_wire_len(o_lane_wire_len),
      .o_raw_book_valid(o_raw_book_valid),
      .o_raw_book_len (o_raw_book_len),
      .i_raw_book_ready(i_raw_book_ready),
      .i_raw_book_depart_ns(i_raw_book_depart_ns),
      .i_raw_len      (i_raw_len),
      .i_raw_valid    (i_raw_valid),
      .o_raw_ready    (o_raw_ready),
      .i_raw_data     (i_raw_data),
      .i_raw_keep     (i_raw_keep),
      .i_raw_last     (i_raw_last),
      .o_tx_tdata     (o_tx_tdata),
      .o_tx_tkeep     (o_tx_tkeep),
      .o_tx_tlast     (o_tx_tlast),
      .o_tx_tuser     (o_tx_tuser),
      .o_tx_tvalid    (o_tx_tvalid),
      .i_tx_tready    (i_tx_tready),
      .o_stat_frame   (stat_frame),
      .o_stat_data    (stat_data),
      .o_stat_ack     (stat_ack),
      .o_stat_rst     (stat_rst),
      .o_stat_raw     (stat_raw),
      .o_sent_valid   (o_sent_valid),
      .o_sent_conn    (o_sent_conn),
      .o_sent_bytes   (o_sent_bytes),
      .o_sent_rtx     (o_sent_rtx)
  );

  // Scheduler messages, queue ends ahead of lane overflow
  logic ctrl_q_ready;
  logic ctrl_q_valid;
  logic [$bits(sched_msg_t)-1:0] ctrl_q_bits;
  logic [$clog2(CTRL_DEPTH+1)-1:0] ctrl_q_count;

  bmj_fifo #(
      .WIDTH($bits(sched_msg_t)),
      .DEPTH(CTRL_DEPTH)
  ) u_ctrl_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(lane_ctrl_valid),
      .o_ready(ctrl_q_ready),
      .i_data (lane_ctrl),
      .o_valid(ctrl_q_valid),
      .i_ready(!ring_sched_valid),
      .o_data (ctrl_q_bits),
      .o_count(ctrl_q_count)
  );

  assign o_sched_valid = ring_sched_valid || ctrl_q_valid;
  assign o_sched = ring_sched_valid ? ring_sched : sched_msg_t'(ctrl_q_bits);

  // The ring finishes the barrier last, after every read of the connection.
  // Sends left for a full completion store are owed and complete later.
  assign o_barrier_ack = ring_barrier_done;

  // Statistics
  always_comb begin
    o_stat_inc = '0;
    o_stat_inc[STAT_IDX_W'(STAT_TX_FRAMES)] = stat_frame;
    o_stat_inc[STAT_IDX_W'(STAT_TX_DATA_SEGS)] = stat_data;
    o_stat_inc[STAT_IDX_W'(STAT_TX_PURE_ACKS)] = stat_ack;
    o_stat_inc[STAT_IDX_W'(STAT_TX_RTX_SEGS)] = o_sent_valid && o_sent_rtx;
    o_stat_inc[STAT_IDX_W'(STAT_TX_RAW)] = stat_raw;
    o_stat_inc[STAT_IDX_W'(STAT_RX_RST_SENT)] = stat_rst;
    o_stat_inc[STAT_IDX_W'(STAT_TX_DROP_RST)] = stat_rst_drop;
  end

  // Checks
`ifndef SYNTHESIS
  a_ctrl_q_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_ctrl_valid |-> ctrl_q_ready);
  a_one_frame_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_seg_valid && i_ack_valid));
  a_ctrl_q_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(ctrl_q_count) <= CTRL_DEPTH);
`endif

endmodule

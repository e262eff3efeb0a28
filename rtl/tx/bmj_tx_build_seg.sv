// Segment store of bmj_tx_build
//
// A segment command takes a store slot, asks the header builder for its
// headers and the send ring for the host pieces of its payload, which
// bmj_tx_build_fetch reads into the slot right after the headers. Slots are
// queued for output in command order, control segments apart, and freed when
// the output is done.
// Each command carries its ACK state table entry, taken at W.
module bmj_tx_build_seg
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_RING = 8,
    localparam int BEAT_BYTES = DATA_W / 8,
    localparam int SLOT_BEATS = SEG_SLOT_BYTES / BEAT_BYTES,
    localparam int STORE_DEPTH = N_SEG_SLOT * SLOT_BEATS,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,

    input logic i_seg_valid,
    input seg_cmd_t i_seg,
    input logic i_seg_has_entry,
    input logic [ACKS_W-1:0] i_seg_entry,
    output logic o_seg_space_ok,

    output logic o_map_valid,
    input logic i_map_ready,
    output map_req_t o_map,
    input logic i_pieces_valid,
    input logic [SEG_SLOT_W-1:0] i_pieces_slot,
    input piece_t [N_RING-1:0] i_pieces,
    output logic o_done_valid,
    output fetch_done_t o_done,

    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,

    output logic o_ctrl_ready,
    output logic o_data_ready,
    output logic [SEG_SLOT_W-1:0] o_ctrl_slot,
    output logic [SEG_SLOT_W-1:0] o_data_slot,
    input logic i_take_ctrl,
    input logic i_take_data,
    output slot_info_t o_info_ctrl,
    output slot_info_t o_info_data,
    input logic i_hdr_rd_en,
    input logic [SEG_SLOT_W-1:0] i_hdr_rd_slot,
    output logic [HDR_BYTES*8-1:0] o_hdr_rd_data,
    input logic i_store_rd_en,
    input logic [STORE_ADDR_W-1:0] i_store_rd_addr,
    output logic [DATA_W-1:0] o_store_rd_data,
    input logic i_free_valid,
    input logic [SEG_SLOT_W-1:0] i_free_slot,
    output logic o_kind_valid,
    output logic o_kind_ctrl,
    output logic [39:0] o_kind_ns,

    input logic i_barrier_valid,
    input barrier_req_t i_barrier
);

  localparam int SEG_DEPTH = 16;
  localparam int WIRE_Q16 = bmj_tx_sched_pkg::wire_q16_per_byte(DATA_W);
  localparam int SEG_RESERVE = 8;
  localparam int SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam int PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);
  localparam int SLOT_COUNT_W = $clog2(N_SEG_SLOT + 1);

  // Command queue
  logic seg_in_ready;
  logic seg_head_valid;
  logic seg_pop;
  logic [$bits(seg_cmd_t)+ACKS_W:0] seg_head_bits;
  seg_cmd_t seg_head;
  logic seg_head_has_entry;
  logic [ACKS_W-1:0] seg_head_entry;
  logic [SEG_COUNT_W-1:0] seg_count;

  assign {seg_head_has_entry, seg_head_entry, seg_head} = seg_head_bits;
  assign o_seg_space_ok = int'(seg_count) <= SEG_DEPTH - SEG_RESERVE;

  bmj_fifo #(
      .WIDTH($bits(seg_cmd_t) + ACKS_W + 1),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_seg_valid),
      .o_ready(seg_in_ready),
      .i_data ({i_seg_has_entry, i_seg_entry, i_seg}),
      .o_valid(seg_head_valid),
      .i_ready(seg_pop),
      .o_data (seg_head_bits),
      .o_count(seg_count)
  );

  // Slot state
  slot_info_t [N_SEG_SLOT-1:0] info_r;
  logic [N_SEG_SLOT-1:0] busy_r;
  logic [N_SEG_SLOT-1:0] hdr_done_r;
  logic [N_SEG_SLOT-1:0] fetch_done_r;
  logic [SEG_SLOT_W-1:0] free_slot;
  logic free_found;

  always_comb begin
    free_slot  = '0;
    free_found = 1'b0;
    for (int i = N_SEG_SLOT - 1; i >= 0; i--) begin
      if (!busy_r[i]) begin
        free_slot  = SEG_SLOT_W'(i);
        free_found = 1'b1;
      end
    end
  end

  // Start: slot, header request and ring mapping in one cycle
  logic [PIECE_COUNT_W-1:0] piece_count;
  logic [2:0] maps_in_flight_r;
  logic map_room;
  logic seg_has_payload;
  logic seg_is_ctrl;
  logic [HDR_LEN_W-1:0] seg_hdr_len;
  logic [2:0] seg_sack;
  hdr_req_t hdr_req;
  logic hdr_out_valid;
  logic [HDR_BYTES*8-1:0] hdr_out;
  logic [HDR_LEN_W-1:0] hdr_out_len;
  logic [HDR_LEN_W-1:0] hdr_out_tcp_off;
  logic [15:0] hdr_out_sum;
  seq_t hdr_out_sack_low;
  logic [15:0] hdr_out_sack_strip;
  logic [SEG_SLOT_W-1:0] hdr_out_slot;

  assign seg_has_payload = (seg_head.len != '0);
  assign seg_is_ctrl = !seg_has_payload && !seg_head.flags.fin;
  assign map_room = (int'(piece_count) + int'(maps_in_flight_r)) < PIECE_DEPTH;
  assign seg_pop = seg_head_valid && free_found && (!seg_has_payload || (i_map_ready && map_room));

  // Header length, worked out here because the DMA offset needs it at once
  always_comb begin
    seg_sack = seg_head.sack_count;
    if (seg_head.ts_present && seg_sack > 3'd3) begin
      seg_sack = 3'd3;
    end
    if (seg_sack > 3'(SACK_BLOCKS)) begin
      seg_sack = 3'(SACK_BLOCKS);
    end
    seg_hdr_len = HDR_LEN_W'(14 + 20 + 20);
    if (seg_head.tmpl.vlan_present) begin
      seg_hdr_len = seg_hdr_len + HDR_LEN_W'(4);
    end
    if (seg_head.tmpl.v6) begin
      seg_hdr_len = seg_hdr_len + HDR_LEN_W'(20);
    end
    if (seg_head.flags.syn) begin
      seg_hdr_len = seg_hdr_len + HDR_LEN_W'(syn_opt_len(hdr_req.syn.sack_ok,
                                                          hdr_req.syn.ws_present,
                                                          seg_head.ts_present));
    end else begin
      if (seg_head.ts_present) begin
        seg_hdr_len = seg_hdr_len + HDR_LEN_W'(12);
      end
      if (seg_sack != '0) begin
        seg_hdr_len = seg_hdr_len + HDR_LEN_W'(4) + HDR_LEN_W'(8 * int'(seg_sack));
      end
    end
  end

  // ECT(0) on new data of an ECN connection only, never on a retransmission
  // or a dataless frame (RFC 3168 sections 6.1.4 and 6.1.5)
  logic [1:0] seg_ecn;

  assign seg_ecn = (seg_head.tmpl.ecn_ok && seg_head.new_data && (seg_head.len != '0)) ?
      IP_ECN_ECT0 : IP_ECN_NOT_ECT;

  always_comb begin
    hdr_req.v6 = seg_head.tmpl.v6;
    hdr_req.remote_mac = seg_head.tmpl.remote_mac;
    hdr_req.vlan_present = seg_head.tmpl.vlan_present;
    hdr_req.vlan_tci = seg_head.tmpl.vlan_tci;
    hdr_req.local_ip = seg_head.tmpl.local_ip;
    hdr_req.remote_ip = seg_head.tmpl.remote_ip;
    hdr_req.local_port = seg_head.tmpl.local_port;
    hdr_req.remote_port = seg_head.tmpl.remote_port;
    hdr_req.ttl = seg_head.tmpl.ttl;
    hdr_req.tclass = {seg_head.tmpl.tclass[7:2], seg_ecn};
    hdr_req.flow_label = seg_head.tmpl.flow_label;
    hdr_req.seq = seg_head.seq;
    hdr_req.ack = seg_head.ack;
    hdr_req.flags = seg_head.flags;
    hdr_req.wnd = seg_head.wnd;
    hdr_req.ip_id = seg_head.ip_id;
    hdr_req.ts_present = seg_head.ts_present;
    hdr_req.tsval = seg_head.tsval;
    hdr_req.tsecr = seg_head.tsecr;
    hdr_req.sack_count = seg_head.sack_count;
    hdr_req.sack = seg_head.sack;
    hdr_req.payload_len = seg_head.len;
    hdr_req.syn = syn_opts_of(seg_head.tmpl, seg_head.flags);
  end

  bmj_tx_build_hdr #(
      .TAG_W(SEG_SLOT_W)
  ) u_hdr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_local_mac (i_cfg.local_mac),
      .i_valid     (seg_pop),
      .i_req       (hdr_req),
      .i_tag       (free_slot),
      .o_valid     (hdr_out_valid),
      .o_hdr       (hdr_out),
      .o_hdr_len   (hdr_out_len),
      .o_tcp_off   (hdr_out_tcp_off),
      .o_tcp_sum   (hdr_out_sum),
      .o_sack_low  (hdr_out_sack_low),
      .o_sack_strip(hdr_out_sack_strip),
      .o_tag       (hdr_out_slot)
  );

  assign o_map_valid = seg_head_valid && free_found && seg_has_payload && map_room;
  assign o_map.conn = seg_head.conn;
  assign o_map.inc = seg_head.inc;
  assign o_map.seq = seg_head.seq;
  assign o_map.seq_end = seg_head.seq + 32'(seg_head.len);
  assign o_map.hdr_len = seg_hdr_len;
  assign o_map.slot = free_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      maps_in_flight_r <= '0;
    end else begin
      maps_in_flight_r <= maps_in_flight_r + 3'(seg_pop && seg_has_payload) - 3'(i_pieces_valid);
    end
  end

  // Header store, one word per slot
  logic hdr_wr_en;

  assign hdr_wr_en = hdr_out_valid;

  bmj_ram_1r1w #(
      .WIDTH  (HDR_BYTES * 8),
      .DEPTH  (N_SEG_SLOT),
      .OUT_REG(0)
  ) u_hdr_ram (
      .i_clk    (i_clk),
      .i_wr_en  (hdr_wr_en),
      .i_wr_addr(hdr_out_slot),
      .i_wr_data(hdr_out),
      .i_rd_en  (i_hdr_rd_en),
      .i_rd_addr(i_hdr_rd_slot),
      .o_rd_data(o_hdr_rd_data)
  );

  // Output order: control segments apart, everything else in command order
  logic ctrl_q_ready;
  logic data_q_ready;
  logic ctrl_q_valid;
  logic data_q_valid;
  logic [SLOT_COUNT_W-1:0] ctrl_q_count;
  logic [SLOT_COUNT_W-1:0] data_q_count;

  bmj_fifo #(
      .WIDTH(SEG_SLOT_W),
      .DEPTH(N_SEG_SLOT)
  ) u_ctrl_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seg_pop && seg_is_ctrl),
      .o_ready(ctrl_q_ready),
      .i_data (free_slot),
      .o_valid(ctrl_q_valid),
      .i_ready(i_take_ctrl),
      .o_data (o_ctrl_slot),
      .o_count(ctrl_q_count)
  );

  bmj_fifo #(
      .WIDTH(SEG_SLOT_W),
      .DEPTH(N_SEG_SLOT)
  ) u_data_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(seg_pop && !seg_is_ctrl),
      .o_ready(data_q_ready),
      .i_data (free_slot),
      .o_valid(data_q_valid),
      .i_ready(i_take_data),
      .o_data (o_data_slot),
      .o_count(data_q_count)
  );

  // Booking kind. A segment that goes to the other queue than its grant's
  // kind has its booking made over to that queue, so the gates leave room for
  // it as for the frames of that queue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_kind_valid <= 1'b0;
    end else begin
      o_kind_valid <= seg_pop && seg_head.booked &&
          (seg_is_ctrl != (seg_head.grant_kind == GRANT_CTRL));
    end
  end

  always_ff @(posedge i_clk) begin
    o_kind_ctrl <= seg_is_ctrl;
    o_kind_ns   <= seg_head.depart_ns;
  end

  assign o_ctrl_ready = ctrl_q_valid && hdr_done_r[o_ctrl_slot] && fetch_done_r[o_ctrl_slot];
  assign o_data_ready = data_q_valid && hdr_done_r[o_data_slot] && fetch_done_r[o_data_slot];
  assign o_info_ctrl  = info_r[o_ctrl_slot];
  assign o_info_data  = info_r[o_data_slot];

  // Payload fetch
  conn_id_t [N_SEG_SLOT-1:0] slot_conn;
  logic empty_valid;
  logic [SEG_SLOT_W-1:0] empty_slot;
  logic landed_valid;
  logic [SEG_SLOT_W-1:0] landed_slot;
  logic [15:0] landed_sum;
  logic landed_err;

  always_comb begin
    for (int i = 0; i < N_SEG_SLOT; i++) begin
      slot_conn[i] = info_r[i].conn;
    end
  end

  bmj_tx_build_fetch #(
      .DATA_W(DATA_W),
      .N_RING(N_RING)
  ) u_fetch (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_pieces_valid (i_pieces_valid),
      .i_pieces_slot  (i_pieces_slot),
      .i_pieces       (i_pieces),
      .o_piece_count  (piece_count),
      .i_slot_conn    (slot_conn),
      .o_done_valid   (o_done_valid),
      .o_done         (o_done),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd_req       (o_rd_req),
      .i_rdd_valid    (i_rdd_valid),
      .i_rdd_data     (i_rdd_data),
      .i_rdd_keep     (i_rdd_keep),
      .i_rdd_meta     (i_rdd_meta),
      .i_store_rd_en  (i_store_rd_en),
      .i_store_rd_addr(i_store_rd_addr),
      .o_store_rd_data(o_store_rd_data),
      .o_empty_valid  (empty_valid),
      .o_empty_slot   (empty_slot),
      .o_landed_valid (landed_valid),
      .o_landed_slot  (landed_slot),
      .o_landed_sum   (landed_sum),
      .o_landed_err   (landed_err)
  );

  // Slot bookkeeping
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      hdr_done_r <= '0;
      fetch_done_r <= '0;
    end else begin
      if (i_free_valid) begin
        busy_r[i_free_slot] <= 1'b0;
        hdr_done_r[i_free_slot] <= 1'b0;
        fetch_done_r[i_free_slot] <= 1'b0;
      end
      if (seg_pop) begin
        busy_r[free_slot] <= 1'b1;
        hdr_done_r[free_slot] <= 1'b0;
        fetch_done_r[free_slot] <= !seg_has_payload;
      end
      if (hdr_out_valid) begin
        hdr_done_r[hdr_out_slot] <= 1'b1;
      end
      if (empty_valid) begin
        fetch_done_r[empty_slot] <= 1'b1;
      end
      if (landed_valid) begin
        fetch_done_r[landed_slot] <= 1'b1;
      end
    end
  end

  // Wire time of a new slot's frame, written a cycle after the slot fills and
  // long before its header is built, for the output gate
  logic wire_pend_r;
  logic [SEG_SLOT_W-1:0] wire_slot_r;
  logic [15:0] wire_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wire_pend_r <= 1'b0;
    end else begin
      wire_pend_r <= seg_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_pop) begin
      wire_slot_r  <= free_slot;
      wire_bytes_r <= 16'(seg_hdr_len) + 16'(seg_head.len[FRAME_LEN_W-1:0]) +
          16'(bmj_tx_sched_pkg::WIRE_EXTRA_BYTES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (wire_pend_r) begin
      info_r[wire_slot_r].wire_q16 <= 32'(wire_bytes_r) * 32'(WIRE_Q16);
    end
    if (seg_pop) begin
      info_r[free_slot] <= '0;
      info_r[free_slot].conn <= seg_head.conn;
      info_r[free_slot].inc <= seg_head.inc;
      info_r[free_slot].has_payload <= seg_has_payload;
      info_r[free_slot].paced <= seg_head.paced;
      info_r[free_slot].depart_ns <= seg_head.depart_ns;
      info_r[free_slot].frame_len <= FRAME_LEN_W'(seg_hdr_len) + seg_head.len[FRAME_LEN_W-1:0];
      info_r[free_slot].ts_present <= seg_head.ts_present;
      info_r[free_slot].sack_count <= seg_head.sack_count;
      info_r[free_slot].ack <= seg_head.ack;
      info_r[free_slot].wnd <= seg_head.wnd;
      info_r[free_slot].tsecr <= seg_head.tsecr;
      info_r[free_slot].flags <= seg_head.flags;
      info_r[free_slot].version <= seg_head.version;
      info_r[free_slot].has_entry <= seg_head_has_entry;
      info_r[free_slot].entry <= seg_head_entry;
      info_r[free_slot].patchable <= seg_head_has_entry && !seg_head.flags.syn &&
          !seg_head.flags.rst;
      info_r[free_slot].seq <= seg_head.seq;
      info_r[free_slot].seq_end <= seg_head.seq + 32'(seg_head.len) + 32'(seg_head.flags.fin);
      info_r[free_slot].tsval <= seg_head.tsval;
      info_r[free_slot].new_data <= seg_head_has_entry && seg_head.new_data;
      info_r[free_slot].at_edge <= seg_head_has_entry && seg_head.at_edge;
    end
    if (hdr_out_valid) begin
      info_r[hdr_out_slot].hdr_len <= hdr_out_len;
      info_r[hdr_out_slot].tcp_off <= hdr_out_tcp_off;
      info_r[hdr_out_slot].hdr_sum <= hdr_out_sum;
      info_r[hdr_out_slot].sack_low <= hdr_out_sack_low;
      info_r[hdr_out_slot].sack_strip <= hdr_out_sack_strip;
    end
    if (empty_valid) begin
      info_r[empty_slot].drop <= 1'b1;
    end
    if (landed_valid) begin
      info_r[landed_slot].pay_sum <= landed_sum;
      if (landed_err) begin
        info_r[landed_slot].drop <= 1'b1;
      end
    end
    // The barrier spares the RST of the abort or keepalive timeout that closed the connection
    if (i_barrier_valid) begin
      for (int i = 0; i < N_SEG_SLOT; i++) begin
        if (busy_r[i] && info_r[i].conn == i_barrier.conn && info_r[i].inc == i_barrier.inc &&
            !info_r[i].flags.rst) begin
          info_r[i].drop <= 1'b1;
        end
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_seg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |-> seg_in_ready);
  a_queues_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_pop |-> (ctrl_q_ready && data_q_ready));
  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ctrl_q_count) + int'(data_q_count) <= N_SEG_SLOT);
  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_pop |-> (int'(seg_hdr_len) + int'(seg_head.len) <= SEG_SLOT_BYTES));
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_slot]);
  // A ready segment carries the wire time of its own frame
  a_wire_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_ctrl_ready && !o_info_ctrl.drop) |->
      (o_info_ctrl.wire_q16 == (32'(o_info_ctrl.frame_len) + 32'(bmj_tx_sched_pkg::WIRE_EXTRA_BYTES)) *
      32'(WIRE_Q16)));
  a_wire_ready_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_data_ready && !o_info_data.drop) |->
      (o_info_data.wire_q16 == (32'(o_info_data.frame_len) + 32'(bmj_tx_sched_pkg::WIRE_EXTRA_BYTES)) *
      32'(WIRE_Q16)));
`endif

endmodule

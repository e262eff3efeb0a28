// Segment store of bmj_tx_build
//
// A segment command takes a store slot, asks the header builder for its
// headers and the send ring for the host pieces of its payload, and issues one
// DMA read per piece with the payload landing right after the headers. The
// payload checksum is summed as the data lands. Slots are queued for output in
// command order, control segments apart, and freed when the output is done.
// Each command carries its ACK state table entry, taken at W.
module bmj_tx_build_seg
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_CONN = 8192,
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

    input logic i_barrier_valid,
    input barrier_req_t i_barrier,

    output logic o_stat_rtx
);

  localparam int SEG_DEPTH = 16;
  localparam int SEG_RESERVE = 8;
  localparam int SEG_COUNT_W = $clog2(SEG_DEPTH + 1);
  localparam int PIECE_DEPTH = 4;
  localparam int PIECE_COUNT_W = $clog2(PIECE_DEPTH + 1);
  localparam int TRACK_DEPTH = 64;
  localparam int TRACK_COUNT_W = $clog2(TRACK_DEPTH + 1);
  localparam int SLOT_COUNT_W = $clog2(N_SEG_SLOT + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int ID_W = width_of(N_CONN);
  localparam int SUM_W = 16 + $clog2(DATA_W / 16) + 1;
  localparam int SLOT_BEAT_W = $clog2(SLOT_BEATS);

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
    if (seg_head.ts_present) begin
      seg_hdr_len = seg_hdr_len + HDR_LEN_W'(12);
    end
    if (seg_sack != '0) begin
      seg_hdr_len = seg_hdr_len + HDR_LEN_W'(4) + HDR_LEN_W'(8 * int'(seg_sack));
    end
  end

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
    hdr_req.tclass = seg_head.tmpl.tclass;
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
  end

  bmj_tx_build_hdr #(
      .TAG_W(SEG_SLOT_W)
  ) u_hdr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_local_mac(i_cfg.local_mac),
      .i_valid    (seg_pop),
      .i_req      (hdr_req),
      .i_tag      (free_slot),
      .o_valid    (hdr_out_valid),
      .o_hdr      (hdr_out),
      .o_hdr_len  (hdr_out_len),
      .o_tcp_off  (hdr_out_tcp_off),
      .o_tcp_sum  (hdr_out_sum),
      .o_tag      (hdr_out_slot)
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

  assign o_ctrl_ready = ctrl_q_valid && hdr_done_r[o_ctrl_slot] && fetch_done_r[o_ctrl_slot];
  assign o_data_ready = data_q_valid && hdr_done_r[o_data_slot] && fetch_done_r[o_data_slot];
  assign o_info_ctrl  = info_r[o_ctrl_slot];
  assign o_info_data  = info_r[o_data_slot];

  // Pieces waiting for their DMA reads
  logic piece_in_ready;
  logic piece_valid;
  logic piece_pop;
  logic [SEG_SLOT_W+$bits(piece_t)*N_RING-1:0] piece_bits;
  logic [SEG_SLOT_W-1:0] piece_slot;
  piece_t [N_RING-1:0] piece_list;
  logic [N_RING-1:0] piece_sent_r;
  logic [N_RING-1:0] piece_left;
  logic [$clog2(N_RING)-1:0] piece_pick;
  logic piece_any;
  logic piece_last;
  logic piece_empty;

  bmj_fifo #(
      .WIDTH(SEG_SLOT_W + $bits(piece_t) * N_RING),
      .DEPTH(PIECE_DEPTH)
  ) u_piece_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_pieces_valid),
      .o_ready(piece_in_ready),
      .i_data ({i_pieces_slot, i_pieces}),
      .o_valid(piece_valid),
      .i_ready(piece_pop),
      .o_data (piece_bits),
      .o_count(piece_count)
  );

  assign {piece_slot, piece_list} = piece_bits;

  always_comb begin
    for (int k = 0; k < N_RING; k++) begin
      piece_left[k] = piece_list[k].valid && !piece_sent_r[k];
    end
    piece_pick = '0;
    piece_any  = 1'b0;
    for (int k = N_RING - 1; k >= 0; k--) begin
      if (piece_left[k]) begin
        piece_pick = $clog2(N_RING)'(k);
        piece_any  = 1'b1;
      end
    end
    piece_last = 1'b1;
    for (int k = 0; k < N_RING; k++) begin
      if (piece_left[k] && k > int'(piece_pick)) begin
        piece_last = 1'b0;
      end
    end
  end

  // A mapping that found nothing (stale incarnation) leaves the slot dropped
  assign piece_empty = piece_valid && !piece_any && (piece_sent_r == '0);

  // Read tracking, in issue order like the returned data
  typedef struct packed {
    logic [SEG_SLOT_W-1:0] slot;
    conn_id_t conn;
    logic [RING_W-1:0] idx;
    logic [10:0] dst_off;
    logic last;
  } track_t;

  track_t track_in;
  logic track_in_ready;
  logic track_valid;
  logic track_pop;
  logic [$bits(track_t)-1:0] track_bits;
  track_t track_head;
  logic [TRACK_COUNT_W-1:0] track_count;
  logic issue;

  assign issue = piece_valid && piece_any && track_in_ready;
  assign o_rd_valid = issue;
  assign o_rd_req.addr = piece_list[piece_pick].addr;
  assign o_rd_req.len = piece_list[piece_pick].len;
  assign o_rd_req.dst_off = piece_list[piece_pick].dst_off;
  assign o_rd_req.user = 8'(piece_slot);
  assign piece_pop = (issue && i_rd_ready && piece_last) || piece_empty;

  assign track_in.slot = piece_slot;
  assign track_in.conn = info_r[piece_slot].conn;
  assign track_in.idx = piece_list[piece_pick].idx;
  assign track_in.dst_off = piece_list[piece_pick].dst_off;
  assign track_in.last = piece_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      piece_sent_r <= '0;
    end else if (piece_pop) begin
      piece_sent_r <= '0;
    end else if (issue && i_rd_ready) begin
      piece_sent_r[piece_pick] <= 1'b1;
    end
  end

  bmj_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue && i_rd_ready),
      .o_ready(track_in_ready),
      .i_data (track_in),
      .o_valid(track_valid),
      .i_ready(track_pop),
      .o_data (track_bits),
      .o_count(track_count)
  );

  assign track_head = track_t'(track_bits);
  assign track_pop  = i_rdd_valid && i_rdd_meta.last;

  // Landing. A beat whose upper lanes belong to the next piece is held and
  // merged with it, so the store needs no byte enables.
  logic first_beat_r;
  logic [SLOT_BEAT_W-1:0] beat_idx_r;
  logic [SLOT_BEAT_W-1:0] beat_idx;
  logic hold_valid_r;
  logic [DATA_W-1:0] hold_data_r;
  logic [DATA_W/8-1:0] hold_keep_r;
  logic [SLOT_BEAT_W-1:0] hold_beat_r;
  logic [DATA_W-1:0] merged_data;
  logic [DATA_W/8-1:0] merged_keep;
  logic seg_last_beat;
  logic store_wr_en;
  logic [STORE_ADDR_W-1:0] store_wr_addr;

  assign beat_idx = first_beat_r ? SLOT_BEAT_W'(track_head.dst_off >> BEAT_SHIFT) :
      beat_idx_r + 1'b1;
  assign seg_last_beat = i_rdd_meta.last && track_head.last;

  always_comb begin
    merged_data = i_rdd_data;
    merged_keep = i_rdd_keep;
    if (hold_valid_r && hold_beat_r == beat_idx) begin
      for (int b = 0; b < BEAT_BYTES; b++) begin
        if (!i_rdd_keep[b]) begin
          merged_data[8*b+:8] = hold_data_r[8*b+:8];
        end
      end
      merged_keep = i_rdd_keep | hold_keep_r;
    end
  end

  assign store_wr_en   = i_rdd_valid && (merged_keep[BEAT_BYTES-1] || seg_last_beat);
  assign store_wr_addr = STORE_ADDR_W'(int'(track_head.slot) * SLOT_BEATS + int'(beat_idx));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_beat_r <= 1'b1;
      beat_idx_r   <= '0;
      hold_valid_r <= 1'b0;
    end else if (i_rdd_valid) begin
      first_beat_r <= i_rdd_meta.last;
      beat_idx_r   <= beat_idx;
      hold_valid_r <= !store_wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rdd_valid) begin
      hold_data_r <= merged_data;
      hold_keep_r <= merged_keep;
      hold_beat_r <= beat_idx;
    end
  end

  bmj_ram_1r1w #(
      .WIDTH  (DATA_W),
      .DEPTH  (STORE_DEPTH),
      .OUT_REG(0)
  ) u_store (
      .i_clk    (i_clk),
      .i_wr_en  (store_wr_en),
      .i_wr_addr(store_wr_addr),
      .i_wr_data(merged_data),
      .i_rd_en  (i_store_rd_en),
      .i_rd_addr(i_store_rd_addr),
      .o_rd_data(o_store_rd_data)
  );

  // Fetch completion per send-ring entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid <= 1'b0;
    end else begin
      o_done_valid <= track_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    o_done.conn <= track_head.conn;
    o_done.idx  <= track_head.idx;
    o_done.err  <= i_rdd_meta.err;
  end

  // Payload checksum, two cycles behind the data
  logic csum_valid;
  logic [SUM_W-1:0] csum_sum;
  logic [1:0] csum_end_r;
  logic [1:0][SEG_SLOT_W-1:0] csum_slot_r;
  logic [1:0] csum_err_r;
  logic seg_err_r;
  logic [15:0] csum_acc_r;
  logic [15:0] csum_beat;
  logic [15:0] csum_total;
  logic [16:0] csum_once;

  bmj_csum_tree #(
      .DATA_W(DATA_W)
  ) u_csum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rdd_valid),
      .i_data (i_rdd_data),
      .i_keep (i_rdd_keep),
      .o_valid(csum_valid),
      .o_sum  (csum_sum)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csum_end_r <= '0;
      csum_err_r <= '0;
      seg_err_r  <= 1'b0;
    end else begin
      csum_end_r <= {csum_end_r[0], i_rdd_valid && seg_last_beat};
      csum_err_r <= {csum_err_r[0], i_rdd_valid && i_rdd_meta.err};
      if (csum_valid && csum_end_r[1]) begin
        seg_err_r <= 1'b0;
      end else if (csum_err_r[1]) begin
        seg_err_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    csum_slot_r <= {csum_slot_r[0], track_head.slot};
  end

  assign csum_once  = {1'b0, csum_sum[15:0]} + 17'(csum_sum[SUM_W-1:16]);
  assign csum_beat  = csum_once[15:0] + {15'd0, csum_once[16]};
  assign csum_total = csum_add(csum_acc_r, csum_beat);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      csum_acc_r <= '0;
    end else if (csum_valid) begin
      csum_acc_r <= csum_end_r[1] ? 16'd0 : csum_total;
    end
  end

  // Retransmission count: a segment that starts below the highest end sent
  logic hi_rd_valid_r;
  conn_id_t hi_conn_r;
  inc_t hi_inc_r;
  seq_t hi_seq_r;
  seq_t hi_end_r;
  logic hi_last_valid_r;
  conn_id_t hi_last_conn_r;
  logic [INC_W+32-1:0] hi_last_r;
  logic [INC_W+32-1:0] hi_rd_data;
  logic [INC_W+32-1:0] hi_cur;
  logic [INC_W+32-1:0] hi_wr_data;
  logic hi_rtx;

  bmj_ram_1r1w #(
      .WIDTH  (INC_W + 32),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_highest (
      .i_clk    (i_clk),
      .i_wr_en  (hi_rd_valid_r),
      .i_wr_addr(ID_W'(hi_conn_r)),
      .i_wr_data(hi_wr_data),
      .i_rd_en  (seg_pop && seg_has_payload),
      .i_rd_addr(ID_W'(seg_head.conn)),
      .o_rd_data(hi_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_rd_valid_r   <= 1'b0;
      hi_last_valid_r <= 1'b0;
    end else begin
      hi_rd_valid_r   <= seg_pop && seg_has_payload;
      hi_last_valid_r <= hi_rd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    hi_conn_r <= seg_head.conn;
    hi_inc_r <= seg_head.inc;
    hi_seq_r <= seg_head.seq;
    hi_end_r <= seg_head.seq + 32'(seg_head.len);
    hi_last_conn_r <= hi_conn_r;
    hi_last_r <= hi_wr_data;
  end

  assign hi_cur = (hi_last_valid_r && hi_last_conn_r == hi_conn_r) ? hi_last_r : hi_rd_data;
  assign hi_rtx = (hi_cur[INC_W+31:32] == hi_inc_r) && seq_lt(hi_seq_r, hi_cur[31:0]);
  assign hi_wr_data = ((hi_cur[INC_W+31:32] == hi_inc_r) && !seq_lt(
      hi_cur[31:0], hi_end_r
  )) ? hi_cur : {hi_inc_r, hi_end_r};

  assign o_stat_rtx = hi_rd_valid_r && hi_rtx;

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
      if (piece_empty) begin
        fetch_done_r[piece_slot] <= 1'b1;
      end
      if (csum_valid && csum_end_r[1]) begin
        fetch_done_r[csum_slot_r[1]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seg_pop) begin
      info_r[free_slot] <= '0;
      info_r[free_slot].conn <= seg_head.conn;
      info_r[free_slot].inc <= seg_head.inc;
      info_r[free_slot].has_payload <= seg_has_payload;
      info_r[free_slot].paced <= seg_head.paced;
      info_r[free_slot].frame_len <= 11'(seg_hdr_len) + seg_head.len[10:0];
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
    end
    if (hdr_out_valid) begin
      info_r[hdr_out_slot].hdr_len <= hdr_out_len;
      info_r[hdr_out_slot].tcp_off <= hdr_out_tcp_off;
      info_r[hdr_out_slot].hdr_sum <= hdr_out_sum;
    end
    if (piece_empty) begin
      info_r[piece_slot].drop <= 1'b1;
    end
    if (csum_valid && csum_end_r[1]) begin
      info_r[csum_slot_r[1]].pay_sum <= csum_total;
      if (seg_err_r || csum_err_r[1]) begin
        info_r[csum_slot_r[1]].drop <= 1'b1;
      end
    end
    if (i_barrier_valid) begin
      for (int i = 0; i < N_SEG_SLOT; i++) begin
        if (busy_r[i] && info_r[i].conn == i_barrier.conn && info_r[i].inc == i_barrier.inc) begin
          info_r[i].drop <= 1'b1;
        end
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_seg_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seg_valid |-> seg_in_ready);
  a_piece_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pieces_valid |-> piece_in_ready);
  a_queues_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_pop |-> (ctrl_q_ready && data_q_ready));
  a_queue_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(ctrl_q_count) + int'(data_q_count) <= N_SEG_SLOT);
  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seg_pop |-> (int'(seg_hdr_len) + int'(seg_head.len) <= SEG_SLOT_BYTES));
  a_track_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdd_valid |-> track_valid);
  a_track_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(track_count) <= TRACK_DEPTH);
  a_hold_merges :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rdd_valid && hold_valid_r) |-> (hold_beat_r == beat_idx));
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_req
  )));
  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> busy_r[i_free_slot]);
`endif

endmodule

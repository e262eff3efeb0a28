// Transmit mux of bmj_tx_build
//
// At each frame boundary we pick, in order, a due lane frame (pure ACK or
// RST), a paced data segment whose departure has come, then a control
// segment, a raw frame or an unpaced data segment that the output gate lets
// through, and stream it one beat per cycle. A lane frame's first beat leaves OUT_LEAD cycles after it is
// picked. A segment, and a required reply from the lane, takes its
// connection's newest ACK state when picked, gets its TCP checksum and that
// patch applied to the header register, then merges header and store beats.
// A lane frame that keeps its own fields can also be picked during the last
// two beats of the frame before it, so ACKs of back-to-back segments follow
// each other without a gap. Every frame of a connection also takes the send
// edge as its sequence number if it is dataless, and the timestamp clock as
// its TSval, so neither goes backwards on the wire. A duplicate ACK from the
// lane can also take the window of a newer frame that already left.
module bmj_tx_build_out
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_LANE = 8,
    localparam int BEAT_BYTES = DATA_W / 8,
    localparam int SLOT_BEATS = SEG_SLOT_BYTES / BEAT_BYTES,
    localparam int STORE_ADDR_W = $clog2(N_SEG_SLOT * SLOT_BEATS),
    localparam int LANE_W = $clog2(N_LANE)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_lane_due,
    input logic i_lane_drop,
    input logic i_lane_rst,
    input logic [HDR_LEN_W-1:0] i_lane_len,
    input logic [LANE_W-1:0] i_lane_idx,
    input slot_info_t i_lane_info,
    output logic o_lane_take,
    output logic o_lane_rd_en,
    output logic [LANE_W-1:0] o_lane_rd_idx,
    input logic [HDR_BYTES*8-1:0] i_lane_rd_data,

    input logic i_ctrl_ready,
    input logic i_data_ready,
    input logic [SEG_SLOT_W-1:0] i_ctrl_slot,
    input logic [SEG_SLOT_W-1:0] i_data_slot,
    output logic o_take_ctrl,
    output logic o_take_data,
    input slot_info_t i_info_ctrl,
    input slot_info_t i_info_data,
    output logic o_hdr_rd_en,
    output logic [SEG_SLOT_W-1:0] o_hdr_rd_slot,
    input logic [HDR_BYTES*8-1:0] i_hdr_rd_data,
    output logic o_store_rd_en,
    output logic [STORE_ADDR_W-1:0] o_store_rd_addr,
    input logic [DATA_W-1:0] i_store_rd_data,
    output logic o_free_valid,
    output logic [SEG_SLOT_W-1:0] o_free_slot,

    input ack_fields_t [ACKS_DEPTH-1:0] i_fresh,
    input logic [ACKS_DEPTH-1:0] i_edge_valid,
    input seq_t [ACKS_DEPTH-1:0] i_edge,
    input logic [31:0] i_tsval,
    output logic o_done_valid,
    output ack_done_t o_done,

    input logic [63:0] i_time_ns,
    input logic i_next_resv_valid,
    input logic [39:0] i_next_resv_ns,
    output logic o_raw_book_valid,
    output logic [15:0] o_raw_book_len,
    input logic i_raw_book_ready,

    input logic i_raw_valid,
    output logic o_raw_ready,
    input logic [DATA_W-1:0] i_raw_data,
    input logic [DATA_W/8-1:0] i_raw_keep,
    input logic i_raw_last,

    output logic [DATA_W-1:0] o_tx_tdata,
    output logic [DATA_W/8-1:0] o_tx_tkeep,
    output logic o_tx_tlast,
    output logic o_tx_tuser,
    output logic o_tx_tvalid,
    input logic i_tx_tready,

    output logic o_stat_frame,
    output logic o_stat_data,
    output logic o_stat_ack,
    output logic o_stat_rst,
    output logic o_stat_raw
);

  localparam int HDR_BEATS = (HDR_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int BEAT_W = $clog2(SLOT_BEATS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PATCH_TERMS = 16;
  localparam int NS_W = 40;
  // The raw queue does not tell the frame length ahead, so raw frames book
  // and pass the gate as the longest frame the raw queue takes
  localparam logic [15:0] RAW_BOOK_BYTES = 16'd1518;
  // A segment's first beat leaves four cycles (8.3 ns) after its pick, so
  // both gates look that far ahead
  localparam logic [NS_W-1:0] PICK_TO_WIRE_NS = NS_W'(8);

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_LOAD = 3'd1,
    ST_SUM = 3'd2,
    ST_PATCH = 3'd3,
    ST_STREAM = 3'd4,
    ST_RAW = 3'd5
  } state_e;

  typedef enum logic [1:0] {
    KIND_LANE = 2'd0,
    KIND_SEG  = 2'd1
  } kind_e;

  state_e state_r;
  kind_e kind_r;
  logic rst_frame_r;
  logic data_frame_r;
  logic pure_frame_r;
  slot_info_t info_r;
  logic [SEG_SLOT_W-1:0] slot_r;
  logic [HDR_BYTES*8-1:0] hdr_r;
  logic [10:0] frame_len_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] last_beat_r;
  logic advance;

  assign advance = !o_tx_tvalid || i_tx_tready;

  // Raw frame booking, made once the frame is at the head of the raw queue
  logic raw_booked_r;
  logic raw_end;

  assign o_raw_book_valid = i_raw_valid && !raw_booked_r;
  assign o_raw_book_len = RAW_BOOK_BYTES;
  assign raw_end = state_r == ST_RAW && advance && i_raw_valid && i_raw_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      raw_booked_r <= 1'b0;
    end else if (raw_end) begin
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

  // Frame choice at the boundary. Segments that are dropped need no gate.
  logic pick_lane;
  logic pick_ctrl;
  logic pick_raw;
  logic pick_data;
  logic drop_ctrl;
  logic drop_data;
  logic drop_lane;

  always_comb begin
    pick_lane = 1'b0;
    pick_ctrl = 1'b0;
    pick_raw  = 1'b0;
    pick_data = 1'b0;
    if (state_r == ST_IDLE) begin
      if (i_lane_due) begin
        pick_lane = 1'b1;
      end else if (i_ctrl_ready && i_info_ctrl.drop) begin
        pick_ctrl = 1'b1;
      end else if (i_data_ready && i_info_data.drop) begin
        pick_data = 1'b1;
      end else if (paced_go) begin
        pick_data = 1'b1;
      end else if (other_go) begin
        pick_ctrl = other_ctrl;
        pick_raw  = other_raw;
        pick_data = other_data;
      end
    end
  end

  // Lane frame picked while streaming. On the second-to-last beat its header
  // waits at the lane RAM output and is loaded with the last beat.
  logic early_lane;
  logic early_wait_r;
  slot_info_t next_info_r;
  logic [10:0] next_len_r;
  logic next_rst_r;

  assign early_lane = state_r == ST_STREAM && advance && !early_wait_r && i_lane_due &&
      !i_lane_drop && !i_lane_info.patchable &&
      (beat_r == last_beat_r || beat_r + 1'b1 == last_beat_r);

  assign drop_lane = pick_lane && i_lane_drop;
  assign drop_ctrl = pick_ctrl && i_info_ctrl.drop;
  assign drop_data = pick_data && i_info_data.drop;
  assign o_lane_take = pick_lane || early_lane;
  assign o_take_ctrl = pick_ctrl;
  assign o_take_data = pick_data;
  assign o_lane_rd_en = pick_lane || early_lane;
  assign o_lane_rd_idx = i_lane_idx;
  assign o_hdr_rd_en = pick_ctrl || pick_data;
  assign o_hdr_rd_slot = pick_ctrl ? i_ctrl_slot : i_data_slot;
  assign o_free_valid = drop_ctrl || drop_data ||
      (state_r == ST_STREAM && kind_r == KIND_SEG && advance && beat_r == last_beat_r);
  assign o_free_slot = drop_ctrl ? i_ctrl_slot : (drop_data ? i_data_slot : slot_r);

  // Checksum with the ACK patch as an RFC 1624 update of the words it
  // changes. The flags word differs only in its low byte.
  logic [PATCH_TERMS-1:0][15:0] terms;
  logic [19:0] part_a_r;
  logic [19:0] part_b_r;
  logic [15:0] csum_r;
  logic [20:0] total;
  logic [16:0] total_once;
  logic [15:0] total_fold;

  always_comb begin
    terms = '0;
    terms[0] = info_r.hdr_sum;
    terms[1] = info_r.pay_sum;
    if (info_r.patch) begin
      terms[2] = ~info_r.ack[31:16];
      terms[3] = ~info_r.ack[15:0];
      terms[4] = ~info_r.wnd;
      terms[5] = ~{8'd0, info_r.flags};
      terms[6] = info_r.fresh.ack[31:16];
      terms[7] = info_r.fresh.ack[15:0];
      terms[8] = info_r.fresh.wnd;
      terms[9] = {8'd0, info_r.flags[7], info_r.fresh.ece, info_r.flags[5:0]};
      if (info_r.ts_present) begin
        terms[10] = csum_add(~info_r.tsecr[31:16], info_r.fresh.tsecr[31:16]);
        terms[11] = csum_add(~info_r.tsecr[15:0], info_r.fresh.tsecr[15:0]);
      end
    end
    if (info_r.move_seq) begin
      terms[12] = csum_add(~info_r.seq[31:16], info_r.seq_now[31:16]);
      terms[13] = csum_add(~info_r.seq[15:0], info_r.seq_now[15:0]);
    end
    if (info_r.move_tsval) begin
      terms[14] = csum_add(~info_r.tsval[31:16], info_r.tsval_now[31:16]);
      terms[15] = csum_add(~info_r.tsval[15:0], info_r.tsval_now[15:0]);
    end
  end

  assign total = 21'(part_a_r) + 21'(part_b_r);
  assign total_once = {1'b0, total[15:0]} + 17'(total[20:16]);
  assign total_fold = total_once[15:0] + {15'd0, total_once[16]};

  always_ff @(posedge i_clk) begin
    part_a_r <= 20'(terms[0]) + 20'(terms[1]) + 20'(terms[2]) + 20'(terms[3]) + 20'(terms[4]) +
        20'(terms[5]) + 20'(terms[12]) + 20'(terms[14]);
    part_b_r <= 20'(terms[6]) + 20'(terms[7]) + 20'(terms[8]) + 20'(terms[9]) + 20'(terms[10]) +
        20'(terms[11]) + 20'(terms[13]) + 20'(terms[15]);
    csum_r <= ~total_fold;
  end

  // What the picked frame carries, reported at its pick
  slot_info_t pick_info;
  ack_fields_t pick_fresh;
  logic pick_any;
  logic pick_drop;

  assign pick_info = (pick_lane || early_lane) ? i_lane_info :
      (pick_ctrl ? i_info_ctrl : i_info_data);
  assign pick_fresh = i_fresh[pick_info.entry];

  // Sequence number and TSval that the picked frame leaves with
  slot_info_t pick_moved;

  always_comb begin
    pick_moved = pick_info;
    pick_moved.move_seq = pick_info.at_edge && i_edge_valid[pick_info.entry];
    pick_moved.seq_now = i_edge[pick_info.entry];
    pick_moved.move_tsval = pick_info.ts_present && (pick_info.patchable || pick_info.at_edge);
    pick_moved.tsval_now = i_tsval;
  end
  assign pick_any = pick_lane || early_lane || pick_ctrl || pick_data;
  assign pick_drop = drop_lane || drop_ctrl || drop_data;

  always_comb begin
    o_done = '0;
    o_done_valid = pick_any && pick_info.has_entry;
    o_done.entry = pick_info.entry;
    o_done.sent = !pick_drop;
    o_done.own = !pick_info.patchable;
    o_done.version = pick_info.patchable ? pick_fresh.version : pick_info.version;
    o_done.ack = pick_info.patchable ? pick_fresh.ack : pick_info.ack;
    o_done.wnd = pick_info.patchable ? pick_fresh.wnd :
        (pick_info.move_wnd ? pick_info.wnd_now : pick_info.wnd);
    o_done.new_data = pick_info.new_data;
    o_done.seq_end = pick_info.seq_end;
  end

  // Header patch at the template's offsets
  logic [HDR_BYTES*8-1:0] hdr_patched;
  int tcp_off;

  assign tcp_off = int'(info_r.tcp_off);

  always_comb begin
    hdr_patched = hdr_r;
    for (int b = 0; b < HDR_BYTES - 4; b++) begin
      if (b == tcp_off) begin
        if (info_r.patch) begin
          for (int k = 0; k < 4; k++) begin
            hdr_patched[8*(b+8+k)+:8] = info_r.fresh.ack[8*(3-k)+:8];
          end
          hdr_patched[8*(b+13)+6]  = info_r.fresh.ece;
          hdr_patched[8*(b+14)+:8] = info_r.fresh.wnd[15:8];
          hdr_patched[8*(b+15)+:8] = info_r.fresh.wnd[7:0];
        end
        if (info_r.move_seq) begin
          for (int k = 0; k < 4; k++) begin
            hdr_patched[8*(b+4+k)+:8] = info_r.seq_now[8*(3-k)+:8];
          end
        end
        hdr_patched[8*(b+16)+:8] = csum_r[15:8];
        hdr_patched[8*(b+17)+:8] = csum_r[7:0];
      end
      if (b == tcp_off + 24 && info_r.move_tsval) begin
        for (int k = 0; k < 4; k++) begin
          hdr_patched[8*(b+k)+:8] = info_r.tsval_now[8*(3-k)+:8];
        end
      end
      if (b == tcp_off + 28 && info_r.patch && info_r.ts_present) begin
        for (int k = 0; k < 4; k++) begin
          hdr_patched[8*(b+k)+:8] = info_r.fresh.tsecr[8*(3-k)+:8];
        end
      end
    end
  end

  // Lane frames that keep their own ACK fields skip the patch states, so we
  // move their sequence number and TSval while beat 0 leaves. The TCP header
  // starts past the first beat in both widths. The checksum is taken from the
  // lane's header sum, not from the header, so a stalled beat 0 rewrites the
  // same value.
  logic [4:0][15:0] lane_diff_r;
  logic [15:0] lane_sum_r;
  logic [18:0] lane_part_r;
  logic [16:0] lane_once;
  logic [15:0] lane_csum;
  logic lane_move;
  logic [HDR_BYTES*8-1:0] hdr_lane_moved;

  always_ff @(posedge i_clk) begin
    if (pick_lane || early_lane) begin
      lane_diff_r <= '0;
      lane_sum_r  <= i_lane_info.hdr_sum;
      if (pick_moved.move_seq) begin
        lane_diff_r[0] <= csum_add(~pick_info.seq[31:16], pick_moved.seq_now[31:16]);
        lane_diff_r[1] <= csum_add(~pick_info.seq[15:0], pick_moved.seq_now[15:0]);
      end
      if (pick_moved.move_tsval) begin
        lane_diff_r[2] <= csum_add(~pick_info.tsval[31:16], pick_moved.tsval_now[31:16]);
        lane_diff_r[3] <= csum_add(~pick_info.tsval[15:0], pick_moved.tsval_now[15:0]);
      end
      if (pick_info.move_wnd) begin
        lane_diff_r[4] <= csum_add(~pick_info.wnd, pick_info.wnd_now);
      end
    end
    lane_part_r <= 19'(lane_sum_r) + 19'(lane_diff_r[0]) + 19'(lane_diff_r[1]) +
        19'(lane_diff_r[2]) + 19'(lane_diff_r[3]) + 19'(lane_diff_r[4]);
  end

  assign lane_once = {1'b0, lane_part_r[15:0]} + 17'(lane_part_r[18:16]);
  assign lane_csum = ~(lane_once[15:0] + {15'd0, lane_once[16]});
  assign lane_move = state_r == ST_STREAM && kind_r == KIND_LANE && !info_r.patch &&
      beat_r == '0 && (info_r.move_seq || info_r.move_tsval || info_r.move_wnd);

  always_comb begin
    hdr_lane_moved = hdr_r;
    for (int b = 0; b < HDR_BYTES - 4; b++) begin
      if (b == tcp_off) begin
        if (info_r.move_seq) begin
          for (int k = 0; k < 4; k++) begin
            hdr_lane_moved[8*(b+4+k)+:8] = info_r.seq_now[8*(3-k)+:8];
          end
        end
        if (info_r.move_wnd) begin
          hdr_lane_moved[8*(b+14)+:8] = info_r.wnd_now[15:8];
          hdr_lane_moved[8*(b+15)+:8] = info_r.wnd_now[7:0];
        end
        hdr_lane_moved[8*(b+16)+:8] = lane_csum[15:8];
        hdr_lane_moved[8*(b+17)+:8] = lane_csum[7:0];
      end
      if (b == tcp_off + 24 && info_r.move_tsval) begin
        for (int k = 0; k < 4; k++) begin
          hdr_lane_moved[8*(b+k)+:8] = info_r.tsval_now[8*(3-k)+:8];
        end
      end
    end
  end

  // Sequencer
  logic [DATA_W-1:0] beat_data;
  logic [DATA_W/8-1:0] beat_keep;
  logic [DATA_W-1:0] hdr_beat;
  logic [10:0] tail_bytes;

  always_comb begin
    hdr_beat = '0;
    for (int k = 0; k < HDR_BEATS; k++) begin
      if (int'(beat_r) == k) begin
        hdr_beat = hdr_r[k*DATA_W+:DATA_W];
      end
    end
    beat_data = i_store_rd_data;
    for (int j = 0; j < BEAT_BYTES; j++) begin
      if (kind_r == KIND_LANE || (int'(beat_r) * BEAT_BYTES + j < int'(info_r.hdr_len))) begin
        beat_data[8*j+:8] = hdr_beat[8*j+:8];
      end
    end
    tail_bytes = frame_len_r - 11'(int'(beat_r) * BEAT_BYTES);
    beat_keep  = '1;
    if (beat_r == last_beat_r) begin
      for (int j = 0; j < BEAT_BYTES; j++) begin
        beat_keep[j] = (j < int'(tail_bytes));
      end
    end
  end

  // The read ahead stops at the last beat, whose next address may lie past the store
  assign o_store_rd_en = (state_r == ST_PATCH) ||
      (state_r == ST_STREAM && advance && beat_r != last_beat_r);
  assign o_store_rd_addr = STORE_ADDR_W'(int'(slot_r) * SLOT_BEATS +
      ((state_r == ST_PATCH) ? 0 : int'(beat_r) + 1));
  assign o_raw_ready = (state_r == ST_RAW) && advance;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_wait_r <= 1'b0;
    end else if (early_lane && beat_r != last_beat_r) begin
      early_wait_r <= 1'b1;
    end else if (state_r == ST_STREAM && advance && beat_r == last_beat_r) begin
      early_wait_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      o_tx_tvalid <= 1'b0;
      o_tx_tlast <= 1'b0;
    end else begin
      if (advance) begin
        o_tx_tvalid <= 1'b0;
      end
      unique case (state_r)
        ST_IDLE: begin
          if ((pick_lane && !drop_lane) || ((pick_ctrl || pick_data) && !drop_ctrl && !drop_data)) begin
            state_r <= ST_LOAD;
          end else if (pick_raw) begin
            state_r <= ST_RAW;
          end
        end
        ST_LOAD:  state_r <= (kind_r == KIND_LANE && !info_r.patch) ? ST_STREAM : ST_SUM;
        ST_SUM:   state_r <= ST_PATCH;
        ST_PATCH: state_r <= ST_STREAM;
        ST_STREAM: begin
          if (advance) begin
            o_tx_tvalid <= 1'b1;
            o_tx_tlast  <= (beat_r == last_beat_r);
            if (beat_r == last_beat_r) begin
              if (early_wait_r) begin
                state_r <= ST_STREAM;
              end else if (early_lane) begin
                state_r <= ST_LOAD;
              end else begin
                state_r <= ST_IDLE;
              end
            end
          end
        end
        ST_RAW: begin
          if (advance && i_raw_valid) begin
            o_tx_tvalid <= 1'b1;
            o_tx_tlast  <= i_raw_last;
            if (i_raw_last) begin
              state_r <= ST_IDLE;
            end
          end
        end
        default:  state_r <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_IDLE) begin
      beat_r <= '0;
      kind_r <= pick_lane ? KIND_LANE : KIND_SEG;
      rst_frame_r <= i_lane_rst;
      data_frame_r <= pick_data && i_info_data.has_payload;
      pure_frame_r <= !pick_info.has_payload && !pick_info.flags.fin && !pick_info.flags.rst &&
          !pick_info.flags.syn;
      slot_r <= pick_ctrl ? i_ctrl_slot : i_data_slot;
      info_r <= pick_moved;
      info_r.patch <= pick_info.patchable;
      info_r.fresh <= pick_fresh;
      frame_len_r <= pick_lane ? 11'(i_lane_len) : (pick_ctrl ? i_info_ctrl.frame_len :
          i_info_data.frame_len);
    end
    if (state_r == ST_LOAD) begin
      hdr_r <= (kind_r == KIND_LANE) ? i_lane_rd_data : i_hdr_rd_data;
      last_beat_r <= BEAT_W'(((int'(frame_len_r) + BEAT_BYTES - 1) >> BEAT_SHIFT) - 1);
    end
    if (state_r == ST_PATCH) begin
      hdr_r <= hdr_patched;
    end
    if (lane_move) begin
      hdr_r <= hdr_lane_moved;
    end
    if (state_r == ST_STREAM && advance) begin
      beat_r <= beat_r + 1'b1;
    end

    // Lane frame picked during the last two beats
    if (early_lane) begin
      next_info_r <= pick_moved;
      next_len_r <= 11'(i_lane_len);
      next_rst_r <= i_lane_rst;
    end
    if (early_lane && beat_r == last_beat_r) begin
      beat_r <= '0;
      kind_r <= KIND_LANE;
      rst_frame_r <= i_lane_rst;
      data_frame_r <= 1'b0;
      info_r <= pick_moved;
      info_r.patch <= 1'b0;
      frame_len_r <= 11'(i_lane_len);
    end
    if (state_r == ST_STREAM && advance && beat_r == last_beat_r && early_wait_r) begin
      beat_r <= '0;
      kind_r <= KIND_LANE;
      rst_frame_r <= next_rst_r;
      data_frame_r <= 1'b0;
      info_r <= next_info_r;
      info_r.patch <= 1'b0;
      frame_len_r <= next_len_r;
      hdr_r <= i_lane_rd_data;
      last_beat_r <= BEAT_W'(((int'(next_len_r) + BEAT_BYTES - 1) >> BEAT_SHIFT) - 1);
    end

    if (state_r == ST_STREAM && advance) begin
      o_tx_tdata <= beat_data;
      o_tx_tkeep <= beat_keep;
    end else if (state_r == ST_RAW && advance && i_raw_valid) begin
      o_tx_tdata <= i_raw_data;
      o_tx_tkeep <= i_raw_keep;
    end
  end

  assign o_tx_tuser = 1'b0;

  // Statistics on the last beat of each frame
  logic frame_end;

  assign frame_end = advance && ((state_r == ST_STREAM && beat_r == last_beat_r) ||
      (state_r == ST_RAW && i_raw_valid && i_raw_last));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_frame <= 1'b0;
      o_stat_data  <= 1'b0;
      o_stat_ack   <= 1'b0;
      o_stat_rst   <= 1'b0;
      o_stat_raw   <= 1'b0;
    end else begin
      o_stat_frame <= frame_end;
      o_stat_data  <= frame_end && state_r == ST_STREAM && kind_r == KIND_SEG && data_frame_r;
      o_stat_ack   <= frame_end && state_r == ST_STREAM &&
          (kind_r == KIND_LANE ? !rst_frame_r : pure_frame_r);
      o_stat_rst   <= frame_end && state_r == ST_STREAM && kind_r == KIND_LANE && rst_frame_r;
      o_stat_raw   <= frame_end && state_r == ST_RAW;
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tx_tvalid && !i_tx_tready) |=> (o_tx_tvalid && $stable(
      o_tx_tdata
  ) && $stable(
      o_tx_tkeep
  ) && $stable(
      o_tx_tlast
  )));
  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {pick_lane, pick_ctrl, pick_raw, pick_data}
  ));
  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_STREAM) |-> (int'(last_beat_r) < SLOT_BEATS));
  // The lane's verdict on its next head, registered a cycle after the take,
  // sees the departure recorded at this pick
  a_done_before_next_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_done_valid && o_done.sent) |=> !(pick_lane || early_lane));
  a_raw_booked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pick_raw |-> raw_booked_r);
  a_early_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_wait_r |-> (state_r == ST_STREAM && !o_lane_rd_en));
`endif

endmodule

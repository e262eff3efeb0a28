// Transmit mux of bmj_tx_build
//
// The pick module chooses the next frame at each frame boundary, and we
// stream it one beat per cycle. A lane frame's first beat leaves OUT_LEAD
// cycles after it is picked. A segment takes its connection's newest ACK
// state when picked and passes the patch states in a stage of its own, then
// merges header and store beats. It can be picked into the stage during the
// last beats of the frame before it and follows that frame without a gap. A
// required reply from the lane passes the same patch states in the sequencer.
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
    output logic o_stat_raw,
    output logic o_sent_valid,
    output conn_id_t o_sent_conn,
    output logic [15:0] o_sent_bytes,
    output logic o_sent_rtx
);

  localparam int HDR_BEATS = (HDR_BYTES + BEAT_BYTES - 1) / BEAT_BYTES;
  localparam int BEAT_W = $clog2(SLOT_BEATS + 1);
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);

  typedef enum logic [2:0] {
    ST_IDLE = 3'd0,
    ST_LOAD = 3'd1,
    ST_SUM = 3'd2,
    ST_PATCH = 3'd3,
    ST_STREAM = 3'd4,
    ST_RAW = 3'd5,
    ST_STAGE = 3'd6
  } state_e;

  typedef enum logic [2:0] {
    STG_EMPTY = 3'd0,
    STG_LOAD  = 3'd1,
    STG_SUM   = 3'd2,
    STG_PATCH = 3'd3,
    STG_READY = 3'd4
  } stage_e;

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
  logic [FRAME_LEN_W-1:0] frame_len_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] last_beat_r;
  logic advance;

  assign advance = !o_tx_tvalid || i_tx_tready;

  function automatic logic [BEAT_W-1:0] last_beat_of(input logic [FRAME_LEN_W-1:0] len);
    return BEAT_W'(((int'(len) + BEAT_BYTES - 1) >> BEAT_SHIFT) - 1);
  endfunction

  // A segment is picked into the stage, which loads and patches its header
  // while the frame before it streams. The stage opens STAGE_BEATS beats
  // before that frame's last beat, so with the MAC taking every beat the
  // segment is still picked five cycles before its first beat, and one behind
  // a short lane frame does not wait for its own load and patch states.
  localparam int STAGE_BEATS = 3;

  stage_e stage_r;
  logic stage_window;
  logic stage_pick;
  logic stage_go;
  logic stage_xfer;
  logic [BEAT_W-1:0] beats_left;
  logic early_wait_r;

  // Frame choice at the boundary
  logic idle;
  logic raw_end;
  logic pick_lane;
  logic pick_ctrl;
  logic pick_raw;
  logic pick_data;
  logic drop_ctrl;
  logic drop_data;
  logic drop_lane;

  assign idle = state_r == ST_IDLE;
  assign raw_end = state_r == ST_RAW && advance && i_raw_valid && i_raw_last;

  // The stage opens near the end of a streaming frame, but not on the last
  // beat of a segment, which frees a slot that a dropped pick would also free.
  // Behind a short lane frame it opens while the lane header loads, because
  // the frame streams for fewer beats than the stage takes to load and patch.
  logic lane_loading;

  assign beats_left = last_beat_r - beat_r;
  assign lane_loading = state_r == ST_LOAD && kind_r == KIND_LANE && !info_r.patch &&
      (last_beat_of(frame_len_r) <= BEAT_W'(STAGE_BEATS));
  assign stage_window = stage_r == STG_EMPTY && !early_wait_r &&
      ((state_r == ST_STREAM && (beats_left <= BEAT_W'(STAGE_BEATS)) &&
      !(advance && beat_r == last_beat_r && kind_r == KIND_SEG)) || lane_loading);

  logic early_lane;
  logic lane_ok;

  bmj_tx_build_out_pick #(
      .DATA_W(DATA_W),
      .LANE_W(LANE_W)
  ) u_pick (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_idle           (idle || stage_window),
      .i_seg_only       (stage_window),
      .i_raw_end        (raw_end),
      .i_lane_due       (i_lane_due),
      .i_lane_drop      (i_lane_drop),
      .i_lane_len       (i_lane_len),
      .i_lane_wire_q16  (i_lane_info.wire_q16),
      .i_lane_idx       (i_lane_idx),
      .i_early_lane     (early_lane),
      .i_ctrl_ready     (i_ctrl_ready),
      .i_data_ready     (i_data_ready),
      .i_ctrl_slot      (i_ctrl_slot),
      .i_data_slot      (i_data_slot),
      .i_info_ctrl      (i_info_ctrl),
      .i_info_data      (i_info_data),
      .i_time_ns        (i_time_ns),
      .i_next_resv_valid(i_next_resv_valid),
      .i_next_resv_ns   (i_next_resv_ns),
      .i_after_resv_valid(i_after_resv_valid),
      .i_after_resv_ns  (i_after_resv_ns),
      .i_prot_resv_valid(i_prot_resv_valid),
      .i_prot_resv_ns   (i_prot_resv_ns),
      .i_ctrl_raw_resv_valid(i_ctrl_raw_resv_valid),
      .i_ctrl_raw_resv_ns(i_ctrl_raw_resv_ns),
      .o_started_valid  (o_started_valid),
      .o_started_ns     (o_started_ns),
      .o_lane_wire_valid(o_lane_wire_valid),
      .o_lane_wire_len  (o_lane_wire_len),
      .o_raw_book_valid (o_raw_book_valid),
      .o_raw_book_len   (o_raw_book_len),
      .i_raw_book_ready (i_raw_book_ready),
      .i_raw_book_depart_ns(i_raw_book_depart_ns),
      .i_raw_valid      (i_raw_valid),
      .i_raw_len        (i_raw_len),
      .o_lane_ok        (lane_ok),
      .o_pick_lane      (pick_lane),
      .o_pick_ctrl      (pick_ctrl),
      .o_pick_raw       (pick_raw),
      .o_pick_data      (pick_data)
  );

  // Lane frame picked while streaming. On the second-to-last beat its header
  // waits at the lane RAM output and is loaded with the last beat.
  slot_info_t next_info_r;
  logic [FRAME_LEN_W-1:0] next_len_r;
  logic next_rst_r;

  assign early_lane = state_r == ST_STREAM && advance && !early_wait_r && stage_r == STG_EMPTY &&
      i_lane_due && !i_lane_drop && !i_lane_info.patchable && lane_ok &&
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

  // Header patch, and the moves of a lane frame that keeps its own fields
  logic lane_pick;
  logic lane_move;
  logic [HDR_BYTES*8-1:0] hdr_patched;
  logic [HDR_BYTES*8-1:0] hdr_lane_moved;

  assign lane_pick = pick_lane || early_lane;
  assign lane_move = state_r == ST_STREAM && kind_r == KIND_LANE && !info_r.patch &&
      beat_r == '0 && (info_r.move_seq || info_r.move_tsval || info_r.move_wnd);

  bmj_tx_build_out_patch u_patch (
      .i_clk           (i_clk),
      .i_info          (info_r),
      .i_hdr           (hdr_r),
      .o_hdr_patched   (hdr_patched),
      .i_lane_pick     (lane_pick),
      .i_pick          (pick_moved),
      .o_hdr_lane_moved(hdr_lane_moved)
  );

  // Segment stage
  logic [SEG_SLOT_W-1:0] stage_slot_r;
  slot_info_t stage_info_r;
  logic [FRAME_LEN_W-1:0] stage_len_r;
  logic stage_data_r;
  logic stage_pure_r;
  logic [HDR_BYTES*8-1:0] stage_hdr_r;
  logic [BEAT_W-1:0] stage_last_beat_r;
  logic [HDR_BYTES*8-1:0] stage_hdr_patched;
  logic [HDR_BYTES*8-1:0] stage_hdr_unused;

  assign stage_pick = (pick_ctrl && !drop_ctrl) || (pick_data && !drop_data);
  assign stage_go = stage_r == STG_PATCH || stage_r == STG_READY;
  assign stage_xfer = stage_go &&
      ((state_r == ST_STREAM && advance && beat_r == last_beat_r) || state_r == ST_STAGE);

  bmj_tx_build_out_patch u_stage_patch (
      .i_clk           (i_clk),
      .i_info          (stage_info_r),
      .i_hdr           (stage_hdr_r),
      .o_hdr_patched   (stage_hdr_patched),
      .i_lane_pick     (1'b0),
      .i_pick          ('0),
      .o_hdr_lane_moved(stage_hdr_unused)
  );

  logic unused_stage;
  assign unused_stage = ^stage_hdr_unused;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= STG_EMPTY;
    end else begin
      unique case (stage_r)
        STG_EMPTY: begin
          if (stage_pick) begin
            stage_r <= STG_LOAD;
          end
        end
        STG_LOAD:  stage_r <= STG_SUM;
        STG_SUM:   stage_r <= STG_PATCH;
        STG_PATCH: stage_r <= stage_xfer ? STG_EMPTY : STG_READY;
        STG_READY: begin
          if (stage_xfer) begin
            stage_r <= STG_EMPTY;
          end
        end
        default:   stage_r <= STG_EMPTY;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_pick) begin
      stage_slot_r <= pick_ctrl ? i_ctrl_slot : i_data_slot;
      stage_info_r <= pick_moved;
      stage_info_r.patch <= pick_info.patchable;
      stage_info_r.fresh <= pick_fresh;
      stage_len_r <= pick_ctrl ? i_info_ctrl.frame_len : i_info_data.frame_len;
      stage_data_r <= pick_data && i_info_data.has_payload;
      stage_pure_r <= !pick_info.has_payload && !pick_info.flags.fin && !pick_info.flags.rst &&
          !pick_info.flags.syn;
    end
    if (stage_r == STG_LOAD) begin
      stage_hdr_r <= i_hdr_rd_data;
      stage_last_beat_r <= last_beat_of(stage_len_r);
    end
    if (stage_r == STG_PATCH) begin
      stage_hdr_r <= stage_hdr_patched;
    end
  end

  // Sequencer
  logic [DATA_W-1:0] beat_data;
  logic [DATA_W/8-1:0] beat_keep;
  logic [DATA_W-1:0] hdr_beat;
  logic [FRAME_LEN_W-1:0] tail_bytes;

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
    tail_bytes = frame_len_r - FRAME_LEN_W'(int'(beat_r) * BEAT_BYTES);
    beat_keep  = '1;
    if (beat_r == last_beat_r) begin
      for (int j = 0; j < BEAT_BYTES; j++) begin
        beat_keep[j] = (j < int'(tail_bytes));
      end
    end
  end

  // The read ahead stops at the last beat, whose next address may lie past the
  // store. Reset holds the read off, because the store depth is no power of two
  // and a state left from before reset can point past it.
  assign o_store_rd_en = i_rst_n && ((state_r == ST_PATCH) ||
      (state_r == ST_STREAM && advance && beat_r != last_beat_r) || stage_xfer);
  assign o_store_rd_addr = stage_xfer ? STORE_ADDR_W'(int'(stage_slot_r) * SLOT_BEATS) :
      STORE_ADDR_W'(int'(slot_r) * SLOT_BEATS + ((state_r == ST_PATCH) ? 0 : int'(beat_r) + 1));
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
          if (pick_lane && !drop_lane) begin
            state_r <= ST_LOAD;
          end else if (stage_pick) begin
            state_r <= ST_STAGE;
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
              if (stage_go) begin
                state_r <= ST_STREAM;
              end else if (stage_r != STG_EMPTY) begin
                state_r <= ST_STAGE;
              end else if (early_wait_r) begin
                state_r <= ST_STREAM;
              end else if (early_lane) begin
                state_r <= ST_LOAD;
              end else if (stage_pick) begin
                state_r <= ST_STAGE;
              end else begin
                state_r <= ST_IDLE;
              end
            end
          end
        end
        ST_STAGE: begin
          if (stage_go) begin
            state_r <= ST_STREAM;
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
      frame_len_r <= pick_lane ? FRAME_LEN_W'(i_lane_len) : (pick_ctrl ? i_info_ctrl.frame_len :
          i_info_data.frame_len);
    end
    if (state_r == ST_LOAD) begin
      hdr_r <= (kind_r == KIND_LANE) ? i_lane_rd_data : i_hdr_rd_data;
      last_beat_r <= last_beat_of(frame_len_r);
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
      next_len_r <= FRAME_LEN_W'(i_lane_len);
      next_rst_r <= i_lane_rst;
    end
    if (early_lane && beat_r == last_beat_r) begin
      beat_r <= '0;
      kind_r <= KIND_LANE;
      rst_frame_r <= i_lane_rst;
      data_frame_r <= 1'b0;
      info_r <= pick_moved;
      info_r.patch <= 1'b0;
      frame_len_r <= FRAME_LEN_W'(i_lane_len);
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
      last_beat_r <= last_beat_of(next_len_r);
    end

    // Staged segment takes over, with its beat 0 read in this cycle
    if (stage_xfer) begin
      beat_r <= '0;
      kind_r <= KIND_SEG;
      rst_frame_r <= 1'b0;
      data_frame_r <= stage_data_r;
      pure_frame_r <= stage_pure_r;
      slot_r <= stage_slot_r;
      info_r <= stage_info_r;
      frame_len_r <= stage_len_r;
      last_beat_r <= stage_last_beat_r;
      hdr_r <= (stage_r == STG_PATCH) ? stage_hdr_patched : stage_hdr_r;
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

  // Per-connection count of the frame leaving, every frame but stateless RSTs and raw frames
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_sent_valid <= 1'b0;
    end else begin
      o_sent_valid <= frame_end && state_r == ST_STREAM && (kind_r == KIND_SEG || !rst_frame_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_sent_conn  <= info_r.conn;
    o_sent_bytes <= (kind_r == KIND_SEG) ?
        info_r.seq_end[15:0] - info_r.seq[15:0] - 16'(info_r.flags.fin) : '0;
    o_sent_rtx   <= kind_r == KIND_SEG && !info_r.new_data && (info_r.has_payload || info_r.flags.fin) &&
        !info_r.flags.syn && !info_r.flags.rst;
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
  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_STREAM) |-> (int'(last_beat_r) < SLOT_BEATS));
  // The lane's verdict on its next head, registered a cycle after the take,
  // sees the departure recorded at this pick
  a_done_before_next_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_done_valid && o_done.sent) |=> !(pick_lane || early_lane));
  a_stage_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(stage_pick && (early_lane || early_wait_r || stage_r != STG_EMPTY)));
  a_stage_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_STAGE) |-> (stage_r != STG_EMPTY));
  a_early_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      early_wait_r |-> (state_r == ST_STREAM && !o_lane_rd_en));
`endif

endmodule

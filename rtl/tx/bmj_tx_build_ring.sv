// Send rings of bmj_tx_build
//
// Each connection keeps its queued sends in one wide RAM word and its ring
// state (head, count, next sequence, acknowledged edge, fetch counts) in a
// second RAM. Every request goes through one read-modify-write pipeline (S0
// pick and read, S1 update, S2 write and answer), so appends, grants, segment
// mapping, fetch completions, retires and barriers all see each other's
// writes. A send completes only when it is acknowledged and no payload read of
// it is left. A close takes no entry: it marks the FIN after the queued data
// in the state. A barrier is acknowledged once the connection's sends have
// all completed with ABORTED, or as owed once the rest only waits for a full
// completion store. Those sends stay in the ring and complete when the store
// has room, and the last of them carries the notice for bmj_rx_place. The
// pick is made in bmj_tx_build_ring_intake, and the answers and output queues
// sit in bmj_tx_build_ring_out.
module bmj_tx_build_ring
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_RING = 8,
    parameter int N_QP = LARGE_N_QP
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,
    input  logic [N_QP-1:0] i_qp_full,

    input logic i_snoop_valid,
    input sched_msg_t i_snoop,

    input logic i_send_valid,
    output logic o_send_ready,
    input send_req_t i_send,
    output logic o_send_resp_valid,
    output status_e o_send_resp_status,
    output logic o_sched_valid,
    output sched_msg_t o_sched,

    input logic i_grant_valid,
    output logic o_grant_ready,
    input grant_t i_grant,
    output logic o_txev_valid,
    input logic i_txev_ready,
    output tx_event_t o_txev,

    input logic i_map_valid,
    output logic o_map_ready,
    input map_req_t i_map,
    output logic o_pieces_valid,
    output logic [SEG_SLOT_W-1:0] o_pieces_slot,
    output piece_t [N_RING-1:0] o_pieces,

    input logic i_done_valid,
    input fetch_done_t i_done,

    input logic i_retire_valid,
    input retire_t i_retire,

    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_cpl_busy,

    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_done,
    output logic o_barrier_owed,
    output logic o_drained_valid,
    input logic i_drained_ready,
    output conn_id_t o_drained_conn
);

  localparam int ID_W = width_of(N_CONN);
  localparam int FETCH_W = $clog2(N_SEG_SLOT + 1);
  localparam int COUNT_W = $clog2(N_RING + 1);
  localparam int IDX_W = $clog2(N_RING);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int QPI_W = width_of(N_QP);

  typedef struct packed {
    logic valid;
    logic closing;
    inc_t inc;
    logic [IDX_W-1:0] head;
    logic [COUNT_W-1:0] count;
    seq_t next_seq;
    seq_t una;
    logic fin_marked;
    logic walk_pending;
    logic owed;
    logic [N_RING-1:0] err;
    logic [N_RING-1:0][FETCH_W-1:0] fetch;
  } state_t;

  typedef ring_entry_t [N_RING-1:0] entries_t;

  localparam int STATE_W = $bits(state_t);
  localparam int ENTRIES_W = $bits(entries_t);

  // Initialization sweep
  logic init_active_r;
  logic [ID_W-1:0] init_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_idx_r <= '0;
    end else if (init_active_r) begin
      init_idx_r <= init_idx_r + 1'b1;
      if (int'(init_idx_r) == N_CONN - 1) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // S0: request intake
  logic s1_valid_r;
  ring_op_e s1_op_r;
  logic s2_valid_r;
  ring_op_e s2_op_r;
  logic [OUT_COUNT_W-1:0] txev_count;
  logic [OUT_COUNT_W-1:0] cpl_count;
  int txev_pending;
  int cpl_pending;
  logic txev_room;
  logic cpl_room;
  ring_op_e s0_op;
  logic [ID_W-1:0] s0_conn;
  ring_req_t s0_req;
  logic walk_push;
  logic [ID_W-1:0] walk_conn;
  logic barrier_issue;
  logic barrier_active;
  conn_id_t barrier_conn;
  logic barrier_finish;

  // Only walks and barriers write completions, so retires and fetch ends never
  // wait for completion space (their queues have no back-pressure)
  logic s1_completes_r;
  logic s2_completes_r;

  assign txev_pending = int'(s1_valid_r && s1_op_r == RING_OP_GRANT) +
      int'(s2_valid_r && s2_op_r == RING_OP_GRANT);
  assign cpl_pending = int'(s1_valid_r && s1_completes_r) + int'(s2_valid_r && s2_completes_r);
  assign txev_room = int'(txev_count) + txev_pending < OUT_DEPTH;
  assign cpl_room = int'(cpl_count) + cpl_pending < OUT_DEPTH;

  // Queue pairs whose completion store is full, a cycle late
  logic [N_QP-1:0] qp_full_r;
  logic held_push;
  logic [QPI_W-1:0] held_qp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qp_full_r <= '0;
    end else begin
      qp_full_r <= i_qp_full;
    end
  end

  bmj_tx_build_ring_intake #(
      .N_CONN(N_CONN),
      .N_QP  (N_QP)
  ) u_intake (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hold          (init_active_r),
      .i_snoop_valid   (i_snoop_valid),
      .i_snoop         (i_snoop),
      .i_send_valid    (i_send_valid),
      .o_send_ready    (o_send_ready),
      .i_send          (i_send),
      .i_grant_valid   (i_grant_valid),
      .o_grant_ready   (o_grant_ready),
      .i_grant         (i_grant),
      .i_map_valid     (i_map_valid),
      .o_map_ready     (o_map_ready),
      .i_map           (i_map),
      .i_done_valid    (i_done_valid),
      .i_done          (i_done),
      .i_retire_valid  (i_retire_valid),
      .i_retire        (i_retire),
      .i_barrier_valid (i_barrier_valid),
      .i_barrier       (i_barrier),
      .i_txev_room     (txev_room),
      .i_cpl_room      (cpl_room),
      .i_walk_push     (walk_push),
      .i_walk_conn     (walk_conn),
      .i_qp_full       (qp_full_r),
      .i_held_push     (held_push),
      .i_held_conn     (walk_conn),
      .i_held_qp       (held_qp),
      .i_barrier_finish(barrier_finish),
      .o_op            (s0_op),
      .o_conn          (s0_conn),
      .o_req           (s0_req),
      .o_barrier_issue (barrier_issue),
      .o_barrier_active(barrier_active),
      .o_barrier_conn  (barrier_conn)
  );

  // Tables
  logic state_wr_en;
  logic [ID_W-1:0] state_wr_addr;
  state_t state_wr_data;
  logic [STATE_W-1:0] state_rd_bits;
  logic entries_wr_en;
  logic [ENTRIES_W-1:0] entries_rd_bits;
  logic [ID_W-1:0] s2_conn_r;
  state_t s2_state_r;
  entries_t s2_entries_r;
  logic s2_entries_we_r;

  always_comb begin
    if (init_active_r) begin
      state_wr_en   = 1'b1;
      state_wr_addr = init_idx_r;
      state_wr_data = '0;
    end else begin
      state_wr_en   = s2_valid_r;
      state_wr_addr = s2_conn_r;
      state_wr_data = s2_state_r;
    end
  end

  assign entries_wr_en = s2_valid_r && s2_entries_we_r;

  bmj_ram_1r1w #(
      .WIDTH  (STATE_W),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_state (
      .i_clk    (i_clk),
      .i_wr_en  (state_wr_en),
      .i_wr_addr(state_wr_addr),
      .i_wr_data(state_wr_data),
      .i_rd_en  (s0_op != RING_OP_NONE),
      .i_rd_addr(s0_conn),
      .o_rd_data(state_rd_bits)
  );

  bmj_ram_1r1w #(
      .WIDTH  (ENTRIES_W),
      .DEPTH  (N_CONN),
      .OUT_REG(0)
  ) u_entries (
      .i_clk    (i_clk),
      .i_wr_en  (entries_wr_en),
      .i_wr_addr(s2_conn_r),
      .i_wr_data(s2_entries_r),
      .i_rd_en  (s0_op != RING_OP_NONE),
      .i_rd_addr(s0_conn),
      .o_rd_data(entries_rd_bits)
  );

  // S1: forward and update
  logic [ID_W-1:0] s1_conn_r;
  ring_req_t s1_req_r;
  logic s3_valid_r;
  logic [ID_W-1:0] s3_conn_r;
  state_t s3_state_r;
  entries_t s3_entries_r;
  logic s3_entries_we_r;
  state_t s1_state;
  entries_t s1_entries;
  state_t s1_new;
  entries_t s1_new_entries;
  logic s1_entries_we;
  logic s1_live;
  status_e s1_send_status;
  seq_t s1_send_end;
  logic s1_complete;
  cpl_req_t s1_cpl;
  logic [IDX_W-1:0] s1_tail;
  logic [N_RING-1:0] s1_in_ring;
  logic [N_RING-1:0] s1_overlap;
  logic s1_barrier_done;
  ring_entry_t head_entry;
  logic s1_do_complete;
  state_t s1_after;
  logic [IDX_W-1:0] done_idx;
  logic s1_acked;
  logic s1_push_walk;
  logic s1_walk_cleared;
  logic s1_held;
  logic s1_park;
  logic s1_barrier_here;
  logic s1_owe;
  logic s1_drained;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_op_r <= RING_OP_NONE;
    end else begin
      s1_valid_r <= (s0_op != RING_OP_NONE);
      s1_op_r <= s0_op;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_completes_r <= s0_req.walk || barrier_issue;
  end

  always_ff @(posedge i_clk) begin
    s1_conn_r <= s0_conn;
    s1_req_r  <= s0_req;
  end

  always_comb begin
    s1_state   = state_t'(state_rd_bits);
    s1_entries = entries_t'(entries_rd_bits);
    if (s2_valid_r && s2_conn_r == s1_conn_r) begin
      s1_state = s2_state_r;
      if (s2_entries_we_r) begin
        s1_entries = s2_entries_r;
      end
    end else if (s3_valid_r && s3_conn_r == s1_conn_r) begin
      s1_state = s3_state_r;
      if (s3_entries_we_r) begin
        s1_entries = s3_entries_r;
      end
    end
  end

  assign done_idx = IDX_W'(s1_req_r.done.idx);
  assign s1_live  = s1_state.valid && (s1_state.inc == s1_req_r.inc);

  // Send answer. A close needs no entry, so only a send can find the ring full.
  always_comb begin
    if (!s1_live) begin
      s1_send_status = ST_UNKNOWN_CONN;
    end else if (s1_state.fin_marked) begin
      s1_send_status = ST_WRONG_STATE;
    end else if (!s1_req_r.send.fin && int'(s1_state.count) == N_RING) begin
      s1_send_status = ST_RING_FULL;
    end else begin
      s1_send_status = ST_OK;
    end
  end

  assign s1_send_end = s1_state.next_seq + (s1_req_r.send.fin ? 32'd1 : s1_req_r.send.len);
  assign s1_tail = s1_state.head + IDX_W'(s1_state.count);
  assign head_entry = s1_entries[s1_state.head];

  always_comb begin
    for (int i = 0; i < N_RING; i++) begin
      s1_in_ring[i] = (IDX_W'(i - int'(s1_state.head)) < IDX_W'(s1_state.count)) ||
          (int'(s1_state.count) == N_RING);
      s1_overlap[i] = s1_live && s1_in_ring[i] && seq_lt(s1_req_r.map.seq, s1_entries[i].end_seq) &&
          seq_lt(s1_entries[i].start, s1_req_r.map.seq_end);
    end
  end

  // The head completes once acknowledged (or dropped) with no read outstanding
  // A retire's new edge is compared in parallel with the stored one
  assign s1_acked = seq_le(
      head_entry.end_seq, s1_state.una
  ) || (s1_op_r == RING_OP_RETIRE && !s1_req_r.walk && s1_live && seq_le(
      head_entry.end_seq, s1_req_r.seq
  ));
  assign s1_complete = (s1_new.valid || s1_new.closing) && (s1_state.count != '0) &&
      (s1_new.fetch[s1_state.head] == '0) && (s1_new.closing || s1_acked);

  always_comb begin
    s1_cpl = '0;
    s1_cpl.kind = CQ_SEND;
    s1_cpl.status = s1_new.closing ? ST_ABORTED :
        (s1_state.err[s1_state.head] ? ST_DMA_ERROR : ST_OK);
    s1_cpl.qp = head_entry.qp;
    s1_cpl.conn = conn_id_t'(s1_conn_r);
    s1_cpl.inc = s1_state.inc;
    s1_cpl.cookie = head_entry.cookie;
    s1_cpl.value0 = head_entry.len;
  end

  always_comb begin
    s1_new = s1_state;
    s1_new_entries = s1_entries;
    s1_entries_we = 1'b0;
    unique case (s1_op_r)
      RING_OP_INIT: begin
        s1_new = '0;
        s1_new.walk_pending = s1_state.walk_pending;
        s1_new.valid = 1'b1;
        s1_new.inc = s1_req_r.inc;
        s1_new.next_seq = s1_req_r.seq;
        s1_new.una = s1_req_r.seq;
      end
      RING_OP_SEND: begin
        if (s1_send_status == ST_OK) begin
          s1_new.next_seq   = s1_send_end;
          s1_new.fin_marked = s1_req_r.send.fin;
        end
        if (s1_send_status == ST_OK && !s1_req_r.send.fin) begin
          s1_entries_we = 1'b1;
          s1_new_entries[s1_tail].addr = s1_req_r.send.addr;
          s1_new_entries[s1_tail].len = s1_req_r.send.len;
          s1_new_entries[s1_tail].start = s1_state.next_seq;
          s1_new_entries[s1_tail].end_seq = s1_send_end;
          s1_new_entries[s1_tail].cookie = s1_req_r.send.cookie;
          s1_new_entries[s1_tail].qp = s1_req_r.send.qp;
          s1_new.count = s1_state.count + 1'b1;
          s1_new.err[s1_tail] = 1'b0;
          s1_new.fetch[s1_tail] = '0;
        end
      end
      RING_OP_MAP: begin
        for (int i = 0; i < N_RING; i++) begin
          if (s1_overlap[i]) begin
            s1_new.fetch[i] = s1_state.fetch[i] + 1'b1;
          end
        end
      end
      RING_OP_DONE: begin
        if (s1_state.fetch[done_idx] != '0) begin
          s1_new.fetch[done_idx] = s1_state.fetch[done_idx] - 1'b1;
        end
        if (s1_req_r.done.err) begin
          s1_new.err[done_idx] = 1'b1;
        end
      end
      RING_OP_RETIRE: begin
        if (!s1_req_r.walk && s1_live && seq_lt(s1_state.una, s1_req_r.seq)) begin
          s1_new.una = s1_req_r.seq;
        end
      end
      RING_OP_BARRIER: begin
        if (s1_live) begin
          s1_new.valid   = 1'b0;
          s1_new.closing = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // S2: completion, answers and write-back. At most one send completes per
  // pass, and the walk queue brings the connection back for the next head.
  ring_req_t s2_req_r;
  status_e s2_send_status_r;
  logic s2_complete;
  logic [N_RING-1:0] s2_overlap_r;
  logic s2_new_complete_r;
  cpl_req_t s2_cpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_op_r <= RING_OP_NONE;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_op_r <= s1_op_r;
    end
  end

  // A head whose queue pair has a full completion store is parked in the held
  // queue, and its send stays in the ring until the store has room
  assign s1_held = qp_full_r[head_entry.qp[QPI_W-1:0]];
  assign s1_do_complete = s1_completes_r && s1_complete && !s1_held;

  // Each connection waits in the walk list or the held queue at most once
  assign s1_walk_cleared = !s1_req_r.walk && s1_state.walk_pending;
  assign s1_park = !s1_walk_cleared && s1_completes_r && s1_complete && s1_held;
  assign s1_push_walk = !s1_walk_cleared && !s1_park && (s1_do_complete ? (s1_after.count != '0) :
      (s1_complete && (s1_op_r == RING_OP_DONE || s1_op_r == RING_OP_RETIRE)));

  // A closing connection whose next send waits for a full store, with no
  // payload read left, acknowledges its barrier as owed. Its last send carries
  // the drained notice.
  assign s1_barrier_here = barrier_active && (s1_conn_r == ID_W'(barrier_conn));
  assign s1_owe = s1_barrier_here && s1_new.closing && !s1_state.owed && (s1_new.count != '0) &&
      !s1_do_complete && s1_held && (s1_new.fetch == '0);
  assign s1_drained = s1_state.owed && s1_do_complete && (s1_after.count == '0);

  // A barrier for an incarnation the ring does not hold is done at once
  always_comb begin
    s1_after = s1_new;
    s1_barrier_done = (s1_op_r == RING_OP_BARRIER) && !s1_live;
    if (s1_do_complete) begin
      s1_after.head  = s1_new.head + 1'b1;
      s1_after.count = s1_new.count - 1'b1;
    end
    if (s1_new.closing && s1_after.count == '0) begin
      s1_after.closing = 1'b0;
      s1_after.owed    = 1'b0;
      s1_barrier_done  = !s1_state.owed;
    end
    if (s1_owe) begin
      s1_after.owed = 1'b1;
    end
    if (s1_req_r.walk) begin
      s1_after.walk_pending = 1'b0;
    end
    if (s1_push_walk || s1_park) begin
      s1_after.walk_pending = 1'b1;
    end
  end

  logic s2_barrier_done_r;
  logic s2_owe_r;
  logic s2_drained_r;
  logic s2_push_walk_r;
  logic s2_park_r;
  logic [QPI_W-1:0] s2_park_qp_r;

  always_ff @(posedge i_clk) begin
    s2_conn_r <= s1_conn_r;
    s2_req_r <= s1_req_r;
    s2_state_r <= s1_after;
    s2_entries_r <= s1_new_entries;
    s2_entries_we_r <= s1_entries_we;
    s2_send_status_r <= s1_send_status;
    s2_overlap_r <= s1_overlap;
    s2_new_complete_r <= s1_do_complete;
    s2_completes_r <= s1_completes_r;
    s2_push_walk_r <= s1_push_walk;
    s2_park_r <= s1_park;
    s2_park_qp_r <= head_entry.qp[QPI_W-1:0];
    s2_cpl_r <= s1_cpl;
    s2_barrier_done_r <= s1_barrier_done && s1_barrier_here;
    s2_owe_r <= s1_owe;
    s2_drained_r <= s1_drained;
  end

  assign s2_complete = s2_valid_r && s2_new_complete_r;
  assign walk_push = s2_valid_r && s2_push_walk_r;
  assign walk_conn = s2_conn_r;
  assign held_push = s2_valid_r && s2_park_r;
  assign held_qp = s2_park_qp_r;
  assign barrier_finish = s2_valid_r && (s2_barrier_done_r || s2_owe_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      o_barrier_done <= 1'b0;
      o_barrier_owed <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      o_barrier_done <= barrier_finish;
      o_barrier_owed <= s2_valid_r && s2_owe_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_conn_r <= s2_conn_r;
    s3_state_r <= s2_state_r;
    s3_entries_r <= s2_entries_r;
    s3_entries_we_r <= s2_entries_we_r;
  end

  // S2: answers and output queues
  bmj_tx_build_ring_out #(
      .N_CONN   (N_CONN),
      .N_RING   (N_RING),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (s2_valid_r),
      .i_op              (s2_op_r),
      .i_conn            (s2_conn_r),
      .i_req             (s2_req_r),
      .i_send_status     (s2_send_status_r),
      .i_inc             (s2_state_r.inc),
      .i_next_seq        (s2_state_r.next_seq),
      .i_fin_marked      (s2_state_r.fin_marked),
      .i_head            (s2_state_r.head),
      .i_entries         (s2_entries_r),
      .i_overlap         (s2_overlap_r),
      .i_complete        (s2_complete),
      .i_cpl             (s2_cpl_r),
      .i_drained         (s2_drained_r),
      .o_txev_count      (txev_count),
      .o_cpl_count       (cpl_count),
      .o_send_resp_valid (o_send_resp_valid),
      .o_send_resp_status(o_send_resp_status),
      .o_sched_valid     (o_sched_valid),
      .o_sched           (o_sched),
      .o_txev_valid      (o_txev_valid),
      .i_txev_ready      (i_txev_ready),
      .o_txev            (o_txev),
      .o_cpl_valid       (o_cpl_valid),
      .i_cpl_ready       (i_cpl_ready),
      .o_cpl             (o_cpl),
      .o_cpl_busy        (o_cpl_busy),
      .o_drained_valid   (o_drained_valid),
      .i_drained_ready   (i_drained_ready),
      .o_drained_conn    (o_drained_conn),
      .o_pieces_valid    (o_pieces_valid),
      .o_pieces_slot     (o_pieces_slot),
      .o_pieces          (o_pieces)
  );

  // Checks
`ifndef SYNTHESIS
  a_one_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(walk_push && held_push));
  a_no_fetch_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_op_r == RING_OP_DONE) |-> (s1_state.fetch[done_idx] != '0));
  a_owed_closing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_state.owed) |-> (s1_state.closing && !s1_live));
  a_closing_barrier :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_state.closing && !s1_state.owed) |-> s1_barrier_here);
  a_drained_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (s2_valid_r && s2_drained_r) |-> s2_complete);
`endif

endmodule

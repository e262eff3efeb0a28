// Send rings of bmj_tx_build
//
// Each connection keeps its queued sends in one wide RAM word and its ring
// state (head, count, next sequence, acknowledged edge, fetch counts) in a
// second RAM. Every request goes through one read-modify-write pipeline (S0
// read, S1 update, S2 write and answer), so appends, grants, segment mapping,
// fetch completions, retires and barriers all see each other's writes. A send
// completes only when it is acknowledged and no payload read of it is left. A
// close takes no entry: it marks the FIN after the queued data in the state.
module bmj_tx_build_ring
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter int N_CONN = 8192,
    parameter int N_RING = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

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

    input logic i_barrier_valid,
    input barrier_req_t i_barrier,
    output logic o_barrier_done
);

  localparam int ID_W = width_of(N_CONN);
  localparam int FETCH_W = $clog2(N_SEG_SLOT + 1);
  localparam int COUNT_W = $clog2(N_RING + 1);
  localparam int IDX_W = $clog2(N_RING);
  localparam int FIFO_DEPTH = 16;
  localparam int OUT_DEPTH = 4;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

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
    logic [N_RING-1:0] err;
    logic [N_RING-1:0][FETCH_W-1:0] fetch;
  } state_t;

  typedef ring_entry_t [N_RING-1:0] entries_t;

  localparam int STATE_W = $bits(state_t);
  localparam int ENTRIES_W = $bits(entries_t);

  typedef enum logic [2:0] {
    RING_OP_NONE = 3'd0,
    RING_OP_INIT = 3'd1,
    RING_OP_SEND = 3'd2,
    RING_OP_GRANT = 3'd3,
    RING_OP_MAP = 3'd4,
    RING_OP_DONE = 3'd5,
    RING_OP_RETIRE = 3'd6,
    RING_OP_BARRIER = 3'd7
  } op_e;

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

  // Message queues without back-pressure
  logic snoop_push;
  logic snoop_ready;
  logic snoop_valid;
  logic snoop_pop;
  logic [$bits(sched_msg_t)-1:0] snoop_bits;
  sched_msg_t snoop_head;
  logic [FIFO_COUNT_W-1:0] snoop_count;
  logic done_ready;
  logic done_valid;
  logic done_pop;
  logic [$bits(fetch_done_t)-1:0] done_bits;
  fetch_done_t done_head;
  logic [FIFO_COUNT_W-1:0] done_count;
  logic retire_ready;
  logic retire_valid;
  logic retire_pop;
  logic [$bits(retire_t)-1:0] retire_bits;
  retire_t retire_head;
  logic [FIFO_COUNT_W-1:0] retire_count;
  logic walk_push;
  logic walk_valid;
  logic walk_pop;
  logic walk_empty;
  logic [ID_W-1:0] walk_head;
  logic [ID_W-1:0] walk_conn;

  assign snoop_push  = i_snoop_valid && (i_snoop.op == SM_INIT);
  assign snoop_head  = sched_msg_t'(snoop_bits);
  assign done_head   = fetch_done_t'(done_bits);
  assign retire_head = retire_t'(retire_bits);

  bmj_fifo #(
      .WIDTH($bits(sched_msg_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_snoop_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(snoop_push),
      .o_ready(snoop_ready),
      .i_data (i_snoop),
      .o_valid(snoop_valid),
      .i_ready(snoop_pop),
      .o_data (snoop_bits),
      .o_count(snoop_count)
  );

  bmj_fifo #(
      .WIDTH($bits(fetch_done_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_done_valid),
      .o_ready(done_ready),
      .i_data (i_done),
      .o_valid(done_valid),
      .i_ready(done_pop),
      .o_data (done_bits),
      .o_count(done_count)
  );

  bmj_fifo #(
      .WIDTH($bits(retire_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_retire_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_retire_valid),
      .o_ready(retire_ready),
      .i_data (i_retire),
      .o_valid(retire_valid),
      .i_ready(retire_pop),
      .o_data (retire_bits),
      .o_count(retire_count)
  );

  // Connections whose head send may complete next, each listed at most once
  bmj_tx_sched_list #(
      .N_CONN(N_CONN)
  ) u_walk_list (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(walk_push),
      .i_push_id   (walk_conn),
      .o_head_valid(walk_valid),
      .i_pop       (walk_pop),
      .o_head_id   (walk_head),
      .o_empty     (walk_empty)
  );

  // Barrier capture
  logic barrier_seen_r;
  logic barrier_pending_r;
  logic barrier_active_r;
  barrier_req_t barrier_r;
  logic barrier_issue;
  logic barrier_finish;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      barrier_seen_r <= 1'b0;
      barrier_pending_r <= 1'b0;
      barrier_active_r <= 1'b0;
      barrier_r <= '0;
    end else begin
      if (!i_barrier_valid) begin
        barrier_seen_r <= 1'b0;
      end else if (!barrier_seen_r && !barrier_pending_r && !barrier_active_r) begin
        barrier_seen_r <= 1'b1;
        barrier_pending_r <= 1'b1;
        barrier_r <= i_barrier;
      end
      if (barrier_issue) begin
        barrier_pending_r <= 1'b0;
        barrier_active_r  <= 1'b1;
      end
      if (barrier_finish) begin
        barrier_active_r <= 1'b0;
      end
    end
  end

  // S0: one request per cycle
  logic s1_valid_r;
  op_e s1_op_r;
  logic s2_valid_r;
  op_e s2_op_r;
  logic [OUT_COUNT_W-1:0] txev_count;
  logic [OUT_COUNT_W-1:0] cpl_count;
  int txev_pending;
  int cpl_pending;
  logic txev_room;
  logic cpl_room;
  op_e s0_op;
  logic [ID_W-1:0] s0_conn;

  // Only walks and barriers write completions, so retires and fetch ends never
  // wait for completion space (their queues have no back-pressure)
  logic s1_completes_r;
  logic s2_completes_r;

  assign txev_pending = int'(s1_valid_r && s1_op_r == RING_OP_GRANT) +
      int'(s2_valid_r && s2_op_r == RING_OP_GRANT);
  assign cpl_pending = int'(s1_valid_r && s1_completes_r) + int'(s2_valid_r && s2_completes_r);
  assign txev_room = int'(txev_count) + txev_pending < OUT_DEPTH;
  assign cpl_room = int'(cpl_count) + cpl_pending < OUT_DEPTH;

  // A walk is a retire check without a new acknowledged edge
  logic s0_walk;

  always_comb begin
    s0_op = RING_OP_NONE;
    s0_conn = '0;
    s0_walk = 1'b0;
    barrier_issue = 1'b0;
    snoop_pop = 1'b0;
    done_pop = 1'b0;
    retire_pop = 1'b0;
    walk_pop = 1'b0;
    o_send_ready = 1'b0;
    o_grant_ready = 1'b0;
    o_map_ready = 1'b0;
    if (init_active_r) begin
      s0_op = RING_OP_NONE;
    end else if (snoop_valid) begin
      s0_op = RING_OP_INIT;
      s0_conn = ID_W'(snoop_head.conn);
      snoop_pop = 1'b1;
    end else if (done_valid) begin
      s0_op = RING_OP_DONE;
      s0_conn = ID_W'(done_head.conn);
      done_pop = 1'b1;
    end else if (barrier_pending_r && cpl_room) begin
      s0_op = RING_OP_BARRIER;
      s0_conn = ID_W'(barrier_r.conn);
      barrier_issue = 1'b1;
    end else if (i_map_valid) begin
      s0_op = RING_OP_MAP;
      s0_conn = ID_W'(i_map.conn);
      o_map_ready = 1'b1;
    end else if (walk_valid && cpl_room) begin
      s0_op = RING_OP_RETIRE;
      s0_conn = walk_head;
      s0_walk = 1'b1;
      walk_pop = 1'b1;
    end else if (retire_valid) begin
      s0_op = RING_OP_RETIRE;
      s0_conn = ID_W'(retire_head.conn);
      retire_pop = 1'b1;
    end else if (i_grant_valid && txev_room) begin
      s0_op = RING_OP_GRANT;
      s0_conn = ID_W'(i_grant.conn);
      o_grant_ready = 1'b1;
    end else if (i_send_valid) begin
      s0_op = RING_OP_SEND;
      s0_conn = ID_W'(i_send.conn);
      o_send_ready = 1'b1;
    end
  end

  // Request fields carried down the pipeline
  typedef struct packed {
    logic walk;
    inc_t inc;
    seq_t seq_a;
    seq_t seq_b;
    send_req_t send;
    grant_t grant;
    map_req_t map;
    fetch_done_t done;
  } req_t;

  req_t s0_req;

  always_comb begin
    s0_req = '0;
    s0_req.walk = s0_walk;
    s0_req.send = i_send;
    s0_req.grant = i_grant;
    s0_req.map = i_map;
    s0_req.done = done_head;
    unique case (s0_op)
      RING_OP_INIT: begin
        s0_req.inc   = snoop_head.inc;
        s0_req.seq_a = snoop_head.snd_nxt;
      end
      RING_OP_SEND: s0_req.inc = i_send.inc;
      RING_OP_GRANT: s0_req.inc = i_grant.inc;
      RING_OP_MAP: s0_req.inc = i_map.inc;
      RING_OP_RETIRE: begin
        s0_req.inc   = retire_head.inc;
        s0_req.seq_a = retire_head.snd_una;
      end
      RING_OP_BARRIER: s0_req.inc = barrier_r.inc;
      default: begin
      end
    endcase
  end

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
  req_t s1_req_r;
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
    s1_completes_r <= s0_walk || barrier_issue;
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
      head_entry.end_seq, s1_req_r.seq_a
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
        s1_new.next_seq = s1_req_r.seq_a;
        s1_new.una = s1_req_r.seq_a;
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
        if (!s1_req_r.walk && s1_live && seq_lt(s1_state.una, s1_req_r.seq_a)) begin
          s1_new.una = s1_req_r.seq_a;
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
  req_t s2_req_r;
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


  assign s1_do_complete = s1_completes_r && s1_complete;

  // Each connection waits in the walk list at most once
  assign s1_walk_cleared = !s1_req_r.walk && s1_state.walk_pending;
  assign s1_push_walk = !s1_walk_cleared && (s1_do_complete ? (s1_after.count != '0) :
      (s1_complete && (s1_op_r == RING_OP_DONE || s1_op_r == RING_OP_RETIRE)));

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
      s1_barrier_done  = 1'b1;
    end
    if (s1_req_r.walk) begin
      s1_after.walk_pending = 1'b0;
    end
    if (s1_push_walk) begin
      s1_after.walk_pending = 1'b1;
    end
  end

  logic s2_barrier_done_r;
  logic s2_push_walk_r;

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
    s2_cpl_r <= s1_cpl;
    s2_barrier_done_r <= s1_barrier_done && barrier_active_r &&
        (s1_conn_r == ID_W'(barrier_r.conn));
  end

  assign s2_complete = s2_valid_r && s2_new_complete_r;
  assign walk_push = s2_valid_r && s2_push_walk_r;
  assign walk_conn = s2_conn_r;
  assign barrier_finish = s2_valid_r && s2_barrier_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
      o_barrier_done <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
      o_barrier_done <= barrier_finish;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_conn_r <= s2_conn_r;
    s3_state_r <= s2_state_r;
    s3_entries_r <= s2_entries_r;
    s3_entries_we_r <= s2_entries_we_r;
  end

  // Send answers and queue end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_send_resp_valid <= 1'b0;
      o_send_resp_status <= ST_OK;
      o_sched_valid <= 1'b0;
    end else begin
      o_send_resp_valid <= s2_valid_r && s2_op_r == RING_OP_SEND;
      o_send_resp_status <= s2_send_status_r;
      o_sched_valid <= s2_valid_r && s2_op_r == RING_OP_SEND && s2_send_status_r == ST_OK;
    end
  end

  always_ff @(posedge i_clk) begin
    o_sched <= '0;
    o_sched.op <= SM_QUEUED;
    o_sched.conn <= conn_id_t'(s2_conn_r);
    o_sched.inc <= s2_state_r.inc;
    o_sched.queued_end <= s2_state_r.next_seq;
    o_sched.snd_nxt <= s2_state_r.next_seq;
  end

  // TX events
  tx_event_t txev_nxt;
  logic txev_in_ready;
  logic [$bits(tx_event_t)-1:0] txev_bits;

  always_comb begin
    txev_nxt.conn = s2_req_r.grant.conn;
    txev_nxt.inc = s2_req_r.grant.inc;
    txev_nxt.kind = s2_req_r.grant.kind;
    txev_nxt.ctrl = s2_req_r.grant.ctrl;
    txev_nxt.queued_end = s2_state_r.next_seq;
    txev_nxt.fin_marked = s2_state_r.fin_marked;
    txev_nxt.depart_ns = s2_req_r.grant.depart_ns;
  end

  bmj_fifo #(
      .WIDTH($bits(tx_event_t)),
      .DEPTH(OUT_DEPTH)
  ) u_txev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s2_valid_r && s2_op_r == RING_OP_GRANT),
      .o_ready(txev_in_ready),
      .i_data (txev_nxt),
      .o_valid(o_txev_valid),
      .i_ready(i_txev_ready),
      .o_data (txev_bits),
      .o_count(txev_count)
  );

  assign o_txev = tx_event_t'(txev_bits);

  // Completions
  logic cpl_in_ready;
  logic [$bits(cpl_req_t)-1:0] cpl_bits;
  logic cpl_push;

  assign cpl_push = s2_complete;

  bmj_fifo #(
      .WIDTH($bits(cpl_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cpl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(cpl_push),
      .o_ready(cpl_in_ready),
      .i_data (s2_cpl_r),
      .o_valid(o_cpl_valid),
      .i_ready(i_cpl_ready),
      .o_data (cpl_bits),
      .o_count(cpl_count)
  );

  assign o_cpl = cpl_req_t'(cpl_bits);

  // Payload pieces of a mapped segment
  bmj_tx_build_piece #(
      .N_RING(N_RING)
  ) u_piece (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (s2_valid_r && s2_op_r == RING_OP_MAP),
      .i_map         (s2_req_r.map),
      .i_entries     (s2_entries_r),
      .i_overlap     (s2_overlap_r),
      .i_head        (s2_state_r.head),
      .o_pieces_valid(o_pieces_valid),
      .o_pieces_slot (o_pieces_slot),
      .o_pieces      (o_pieces)
  );

  // Checks
`ifndef SYNTHESIS
  a_snoop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_push |-> snoop_ready);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> done_ready);
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_ready);
  a_walk_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_valid |-> !walk_empty);
  a_txev_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s2_valid_r && s2_op_r == RING_OP_GRANT) |-> txev_in_ready);
  a_cpl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_push |-> cpl_in_ready);
  a_txev_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_txev_valid && !i_txev_ready) |=> (o_txev_valid && $stable(
      o_txev
  )));
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
      o_cpl
  )));
  a_no_fetch_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (s1_valid_r && s1_op_r == RING_OP_DONE) |-> (s1_state.fetch[done_idx] != '0));
  a_queues_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(snoop_count) <= FIFO_DEPTH && int'(done_count) <= FIFO_DEPTH &&
      int'(retire_count) <= FIFO_DEPTH);
`endif

endmodule

// Request intake of the send rings
//
// Snoops, fetch ends and retires arrive without back-pressure and wait in
// their own queues, and connections whose head send may complete wait in the
// walk list. A connection whose head send belongs to a queue pair with a full
// completion store waits in the held queue instead, which passes over it until
// the store has room. Every cycle we pick one request for the ring pipeline,
// queues ahead of handshakes, and a barrier or walk goes only with completion
// room and a grant only with TX event room.
module bmj_tx_build_ring_intake
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter  int N_CONN = 8192,
    parameter  int N_QP   = LARGE_N_QP,
    localparam int ID_W   = width_of(N_CONN),
    localparam int QPI_W  = width_of(N_QP)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hold,

    input logic i_snoop_valid,
    input sched_msg_t i_snoop,
    input logic i_send_valid,
    output logic o_send_ready,
    input send_req_t i_send,
    input logic i_grant_valid,
    output logic o_grant_ready,
    input grant_t i_grant,
    input logic i_map_valid,
    output logic o_map_ready,
    input map_req_t i_map,
    input logic i_done_valid,
    input fetch_done_t i_done,
    input logic i_retire_valid,
    input retire_t i_retire,
    input logic i_barrier_valid,
    input barrier_req_t i_barrier,

    input logic i_txev_room,
    input logic i_cpl_room,
    input logic i_walk_push,
    input logic [ID_W-1:0] i_walk_conn,
    input logic [N_QP-1:0] i_qp_full,
    input logic i_held_push,
    input logic [ID_W-1:0] i_held_conn,
    input logic [QPI_W-1:0] i_held_qp,
    input logic i_barrier_finish,

    output ring_op_e o_op,
    output logic [ID_W-1:0] o_conn,
    output ring_req_t o_req,
    output logic o_barrier_issue,
    output logic o_barrier_active,
    output conn_id_t o_barrier_conn
);

  localparam int FIFO_DEPTH = 16;
  localparam int FIFO_COUNT_W = $clog2(FIFO_DEPTH + 1);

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
  logic walk_valid;
  logic walk_pop;
  logic walk_empty;
  logic [ID_W-1:0] walk_head;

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
      .i_push_valid(i_walk_push),
      .i_push_id   (i_walk_conn),
      .o_head_valid(walk_valid),
      .i_pop       (walk_pop),
      .o_head_id   (walk_head),
      .o_empty     (walk_empty)
  );

  // Connections held for a full completion store
  typedef struct packed {
    logic [ID_W-1:0]  conn;
    logic [QPI_W-1:0] qp;
  } held_t;

  logic held_valid;
  logic held_ready;
  logic held_pop;
  logic held_head_full;
  held_t held_push_data;
  held_t held_head;
  logic [$bits(held_t)-1:0] held_bits;

  assign held_head = held_t'(held_bits);
  assign held_head_full = i_qp_full[held_head.qp];
  assign held_push_data = '{conn: i_held_conn, qp: i_held_qp};

  bmj_held_queue #(
      .WIDTH($bits(held_t)),
      .DEPTH(N_CONN)
  ) u_held (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_held_push),
      .i_push_data(held_push_data),
      .o_ready    (held_ready),
      .o_valid    (held_valid),
      .o_head     (held_bits),
      .i_head_full(held_head_full),
      .i_pop      (held_pop)
  );

  // Barrier capture
  logic barrier_seen_r;
  logic barrier_pending_r;
  logic barrier_active_r;
  barrier_req_t barrier_r;
  logic barrier_issue;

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
      if (i_barrier_finish) begin
        barrier_active_r <= 1'b0;
      end
    end
  end

  assign o_barrier_issue  = barrier_issue;
  assign o_barrier_active = barrier_active_r;
  assign o_barrier_conn   = barrier_r.conn;

  // S0: one request per cycle. A walk is a retire check without a new
  // acknowledged edge.
  logic walk;

  always_comb begin
    o_op = RING_OP_NONE;
    o_conn = '0;
    walk = 1'b0;
    barrier_issue = 1'b0;
    snoop_pop = 1'b0;
    done_pop = 1'b0;
    retire_pop = 1'b0;
    walk_pop = 1'b0;
    held_pop = 1'b0;
    o_send_ready = 1'b0;
    o_grant_ready = 1'b0;
    o_map_ready = 1'b0;
    if (i_hold) begin
      o_op = RING_OP_NONE;
    end else if (snoop_valid) begin
      o_op = RING_OP_INIT;
      o_conn = ID_W'(snoop_head.conn);
      snoop_pop = 1'b1;
    end else if (done_valid) begin
      o_op = RING_OP_DONE;
      o_conn = ID_W'(done_head.conn);
      done_pop = 1'b1;
    end else if (barrier_pending_r && i_cpl_room) begin
      o_op = RING_OP_BARRIER;
      o_conn = ID_W'(barrier_r.conn);
      barrier_issue = 1'b1;
    end else if (i_map_valid) begin
      o_op = RING_OP_MAP;
      o_conn = ID_W'(i_map.conn);
      o_map_ready = 1'b1;
    end else if (walk_valid && i_cpl_room) begin
      o_op = RING_OP_RETIRE;
      o_conn = walk_head;
      walk = 1'b1;
      walk_pop = 1'b1;
    end else if (held_valid && !held_head_full && i_cpl_room) begin
      o_op = RING_OP_RETIRE;
      o_conn = held_head.conn;
      walk = 1'b1;
      held_pop = 1'b1;
    end else if (retire_valid) begin
      o_op = RING_OP_RETIRE;
      o_conn = ID_W'(retire_head.conn);
      retire_pop = 1'b1;
    end else if (i_grant_valid && i_txev_room) begin
      o_op = RING_OP_GRANT;
      o_conn = ID_W'(i_grant.conn);
      o_grant_ready = 1'b1;
    end else if (i_send_valid) begin
      o_op = RING_OP_SEND;
      o_conn = ID_W'(i_send.conn);
      o_send_ready = 1'b1;
    end
  end

  // Request fields
  always_comb begin
    o_req = '0;
    o_req.walk = walk;
    o_req.send = i_send;
    o_req.grant = i_grant;
    o_req.map = i_map;
    o_req.done = done_head;
    unique case (o_op)
      RING_OP_INIT: begin
        o_req.inc = snoop_head.inc;
        o_req.seq = snoop_head.snd_nxt;
      end
      RING_OP_SEND: o_req.inc = i_send.inc;
      RING_OP_GRANT: o_req.inc = i_grant.inc;
      RING_OP_MAP: o_req.inc = i_map.inc;
      RING_OP_RETIRE: begin
        o_req.inc = retire_head.inc;
        o_req.seq = retire_head.snd_una;
      end
      RING_OP_BARRIER: o_req.inc = barrier_r.inc;
      default: begin
      end
    endcase
  end

  // Checks
`ifndef SYNTHESIS
  a_snoop_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snoop_push |-> snoop_ready);
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_valid |-> done_ready);
  a_retire_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire_valid |-> retire_ready);
  a_held_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_held_push |-> held_ready);
  a_walk_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) walk_valid |-> !walk_empty);
  a_queues_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(snoop_count) <= FIFO_DEPTH && int'(done_count) <= FIFO_DEPTH &&
      int'(retire_count) <= FIFO_DEPTH);
`endif

endmodule

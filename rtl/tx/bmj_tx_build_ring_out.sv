// Answers and output queues of the send rings
//
// The last pipeline stage answers sends and reports the new queue end to the
// scheduler, turns grants into TX events and completed sends into completion
// requests, and hands mapped segments to the piece stages. The pipeline only
// issues a grant, walk or barrier when its queue has room for the result.
module bmj_tx_build_ring_out
  import bmj_pkg::*;
  import bmj_tx_build_pkg::*;
#(
    parameter  int N_CONN      = 8192,
    parameter  int N_RING      = 8,
    parameter  int OUT_DEPTH   = 4,
    localparam int ID_W        = width_of(N_CONN),
    localparam int IDX_W       = $clog2(N_RING),
    localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_valid,
    input ring_op_e i_op,
    input logic [ID_W-1:0] i_conn,
    input ring_req_t i_req,
    input status_e i_send_status,
    input inc_t i_inc,
    input seq_t i_next_seq,
    input logic i_fin_marked,
    input logic [IDX_W-1:0] i_head,
    input ring_entry_t [N_RING-1:0] i_entries,
    input logic [N_RING-1:0] i_overlap,
    input logic i_complete,
    input cpl_req_t i_cpl,
    input logic i_drained,
    output logic [OUT_COUNT_W-1:0] o_txev_count,
    output logic [OUT_COUNT_W-1:0] o_cpl_count,

    output logic o_send_resp_valid,
    output status_e o_send_resp_status,
    output logic o_sched_valid,
    output sched_msg_t o_sched,
    output logic o_txev_valid,
    input logic i_txev_ready,
    output tx_event_t o_txev,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic o_cpl_busy,
    output logic o_drained_valid,
    input logic i_drained_ready,
    output conn_id_t o_drained_conn,
    output logic o_pieces_valid,
    output logic [SEG_SLOT_W-1:0] o_pieces_slot,
    output piece_t [N_RING-1:0] o_pieces
);

  logic send_done;
  logic grant_done;

  assign send_done  = i_valid && i_op == RING_OP_SEND;
  assign grant_done = i_valid && i_op == RING_OP_GRANT;

  // Send answers and queue end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_send_resp_valid <= 1'b0;
      o_send_resp_status <= ST_OK;
      o_sched_valid <= 1'b0;
    end else begin
      o_send_resp_valid <= send_done;
      o_send_resp_status <= i_send_status;
      o_sched_valid <= send_done && i_send_status == ST_OK;
    end
  end

  always_ff @(posedge i_clk) begin
    o_sched <= '0;
    o_sched.op <= SM_QUEUED;
    o_sched.conn <= conn_id_t'(i_conn);
    o_sched.inc <= i_inc;
    o_sched.queued_end <= i_next_seq;
    o_sched.snd_nxt <= i_next_seq;
  end

  // TX events
  tx_event_t txev_nxt;
  logic txev_in_ready;
  logic [$bits(tx_event_t)-1:0] txev_bits;

  always_comb begin
    txev_nxt.conn = i_req.grant.conn;
    txev_nxt.inc = i_req.grant.inc;
    txev_nxt.kind = i_req.grant.kind;
    txev_nxt.ctrl = i_req.grant.ctrl;
    txev_nxt.queued_end = i_next_seq;
    txev_nxt.fin_marked = i_fin_marked;
    txev_nxt.depart_ns = i_req.grant.depart_ns;
  end

  bmj_fifo #(
      .WIDTH($bits(tx_event_t)),
      .DEPTH(OUT_DEPTH)
  ) u_txev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(grant_done),
      .o_ready(txev_in_ready),
      .i_data (txev_nxt),
      .o_valid(o_txev_valid),
      .i_ready(i_txev_ready),
      .o_data (txev_bits),
      .o_count(o_txev_count)
  );

  assign o_txev = tx_event_t'(txev_bits);

  // Completions. The last ABORTED entry of a barrier acknowledged as owed is
  // marked, and it leaves only when bmj_rx_place can take the drained notice.
  // Only this notice fills that place, so the ready cannot fall under it.
  typedef struct packed {
    logic drained;
    cpl_req_t cpl;
  } cpl_out_t;

  logic cpl_in_ready;
  logic cpl_head_valid;
  logic cpl_pop;
  cpl_out_t cpl_in;
  cpl_out_t cpl_head;
  logic [$bits(cpl_out_t)-1:0] cpl_bits;

  assign cpl_in = '{drained: i_drained, cpl: i_cpl};

  bmj_fifo #(
      .WIDTH($bits(cpl_out_t)),
      .DEPTH(OUT_DEPTH)
  ) u_cpl_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_complete),
      .o_ready(cpl_in_ready),
      .i_data (cpl_in),
      .o_valid(cpl_head_valid),
      .i_ready(cpl_pop),
      .o_data (cpl_bits),
      .o_count(o_cpl_count)
  );

  assign cpl_head = cpl_out_t'(cpl_bits);
  assign o_cpl = cpl_head.cpl;
  assign o_cpl_busy = cpl_head_valid;
  assign o_cpl_valid = cpl_head_valid && (!cpl_head.drained || i_drained_ready);
  assign cpl_pop = o_cpl_valid && i_cpl_ready;
  assign o_drained_valid = cpl_pop && cpl_head.drained;
  assign o_drained_conn = cpl_head.cpl.conn;

  // Payload pieces of a mapped segment
  bmj_tx_build_piece #(
      .N_RING(N_RING)
  ) u_piece (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (i_valid && i_op == RING_OP_MAP),
      .i_map         (i_req.map),
      .i_entries     (i_entries),
      .i_overlap     (i_overlap),
      .i_head        (i_head),
      .o_pieces_valid(o_pieces_valid),
      .o_pieces_slot (o_pieces_slot),
      .o_pieces      (o_pieces)
  );

  // Checks
`ifndef SYNTHESIS
  a_txev_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant_done |-> txev_in_ready);
  a_cpl_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_complete |-> cpl_in_ready);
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
`endif

endmodule

// Placement writes of bmj_rx_place
//
// Cut placements wait in a small queue and leave as one DMA write per buffer
// piece, one a cycle. The frame slot is freed as soon as the DMA engine has
// read the last piece out of the frame buffer. The connection and in-order
// edge wait in a record queue until the response of the last write, which
// hands the edge back to the ring. A placement with no piece frees its slot at
// once, and a FIN without a piece still queues its record, which passes as
// soon as the records ahead of it have.
module bmj_rx_place_wr
  import bmj_pkg::*;
  import bmj_rx_place_pkg::*;
#(
    parameter int N_RING = 8,
    parameter int SPLIT_DEPTH = 4,
    parameter int REC_DEPTH = 128
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_split_valid,
    input place_cmd_t              i_split_cmd,
    input logic       [N_RING-1:0] i_split_mask,
    input piece_t     [N_RING-1:0] i_split_piece,
    output logic                   o_split_pop,

    output logic         o_wr_valid,
    input  logic         i_wr_ready,
    output dma_wr_req_t  o_wr_req,
    output logic         o_wr_issue,
    input  logic         i_wrr_valid,
    input  dma_wr_resp_t i_wrr,
    input  logic         i_src_valid,
    input  logic [  7:0] i_src_user,

    output logic              o_rec_push,
    output logic              o_edge_valid,
    input  logic              i_edge_ready,
    output edge_t             o_edge,
    output logic              o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot
);

  // The queue depth is the placement credit of the ring, so its count stays open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam int IDX_W = width_of(N_RING);
  localparam int LAST_BIT = 7;

  typedef struct packed {
    place_cmd_t cmd;
    logic [N_RING-1:0] mask;
    piece_t [N_RING-1:0] piece;
  } split_t;

  // Cut placements
  split_t split_in;
  split_t split_head;
  logic split_q_valid;
  logic split_q_pop;
  logic split_in_ready;

  assign split_in.cmd   = i_split_cmd;
  assign split_in.mask  = i_split_mask;
  assign split_in.piece = i_split_piece;

  bmj_fifo #(
      .WIDTH($bits(split_t)),
      .DEPTH(SPLIT_DEPTH)
  ) u_split_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_split_valid),
      .o_ready(split_in_ready),
      .i_data (split_in),
      .o_valid(split_q_valid),
      .i_ready(split_q_pop),
      .o_data (split_head),
      .o_count()
  );

  // Pieces to DMA, lowest buffer first
  logic [N_RING-1:0] sent_r;
  logic [N_RING-1:0] unsent;
  logic [N_RING-1:0] pick;
  logic [IDX_W-1:0] pick_idx;
  logic pick_last;
  logic wr_load;
  logic wr_issue;
  logic rec_ready;
  logic free_by_src;
  logic free_by_cmd;
  logic [SLOT_W-1:0] src_slot;

  assign unsent = split_head.mask & ~sent_r;
  assign pick = unsent & (~unsent + 1'b1);
  assign pick_last = ((unsent & ~pick) == '0);

  always_comb begin
    pick_idx = '0;
    for (int i = 0; i < N_RING; i++) begin
      if (pick[i]) begin
        pick_idx = IDX_W'(i);
      end
    end
  end

  assign wr_load = !o_wr_valid || i_wr_ready;
  assign wr_issue = split_q_valid && (unsent != '0) && wr_load && (rec_ready || !pick_last);
  assign free_by_cmd = split_q_valid && (unsent == '0) && !free_by_src &&
      (rec_ready || !split_head.cmd.fin);
  assign split_q_pop = (wr_issue && pick_last) || free_by_cmd;
  assign o_split_pop = split_q_pop;
  assign o_wr_issue = wr_issue;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else if (split_q_pop) begin
      sent_r <= '0;
    end else if (wr_issue) begin
      sent_r <= sent_r | pick;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wr_valid <= 1'b0;
    end else if (wr_load) begin
      o_wr_valid <= wr_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_issue) begin
      o_wr_req <= '0;
      o_wr_req.addr <= split_head.piece[pick_idx].addr;
      o_wr_req.len <= split_head.piece[pick_idx].len;
      o_wr_req.src_inline <= 1'b0;
      o_wr_req.fb_slot <= split_head.cmd.slot;
      o_wr_req.fb_off <= split_head.piece[pick_idx].fb_off;
      o_wr_req.user <= {pick_last, 2'b00, split_head.cmd.slot};
    end
  end

  // Edge records from the last piece to the last response. The DMA queue
  // answers in order, so the records and the error of the frame in progress
  // need no slot index. A bare record has no write and waits for no response.
  typedef struct packed {
    logic  bare;
    edge_t record;
  } rec_t;

  rec_t rec_in;
  rec_t rec_head;
  logic rec_push;
  logic rec_valid;
  logic rec_pop;
  logic done_pop;
  logic done_in_ready;
  logic done_valid;
  logic done_err;
  logic resp_last;
  logic resp_err;
  logic err_acc_r;

  always_comb begin
    rec_in = '0;
    rec_in.bare = (unsent == '0);
    rec_in.record.conn = split_head.cmd.conn;
    rec_in.record.inc = split_head.cmd.inc;
    rec_in.record.qp = split_head.cmd.qp;
    rec_in.record.rcv_nxt = split_head.cmd.rcv_nxt;
    rec_in.record.fin = split_head.cmd.fin;
  end

  assign rec_push = (wr_issue && pick_last) || (free_by_cmd && split_head.cmd.fin);
  assign o_rec_push = rec_push;

  bmj_fifo #(
      .WIDTH($bits(rec_t)),
      .DEPTH(REC_DEPTH)
  ) u_rec_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rec_push),
      .o_ready(rec_ready),
      .i_data (rec_in),
      .o_valid(rec_valid),
      .i_ready(rec_pop),
      .o_data (rec_head),
      .o_count()
  );

  assign resp_last = i_wrr_valid && i_wrr.user[LAST_BIT];
  assign resp_err  = err_acc_r || i_wrr.err;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_acc_r <= 1'b0;
    end else if (i_wrr_valid) begin
      err_acc_r <= !resp_last && resp_err;
    end
  end

  // Error flags of frames whose last response is in
  bmj_fifo #(
      .WIDTH(1),
      .DEPTH(REC_DEPTH)
  ) u_done_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(resp_last),
      .o_ready(done_in_ready),
      .i_data (resp_err),
      .o_valid(done_valid),
      .i_ready(done_pop),
      .o_data (done_err),
      .o_count()
  );

  assign rec_pop = rec_valid && (rec_head.bare || done_valid) && i_edge_ready;
  assign done_pop = rec_pop && !rec_head.bare;
  assign o_edge_valid = rec_pop;

  always_comb begin
    o_edge = rec_head.record;
    o_edge.err = !rec_head.bare && done_err;
  end

  // Frame slot frees, at the last source read or at once without a piece
  assign free_by_src = i_src_valid && i_src_user[LAST_BIT];
  assign src_slot = i_src_user[SLOT_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_valid <= 1'b0;
    end else begin
      o_free_valid <= free_by_src || free_by_cmd;
    end
  end

  always_ff @(posedge i_clk) begin
    o_free_slot <= free_by_src ? src_slot : split_head.cmd.slot;
  end

  // Checks
`ifndef SYNTHESIS
  a_split_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_split_valid |-> split_in_ready);
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      o_wr_req
  )));
  a_done_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resp_last |-> done_in_ready);
  a_done_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_valid |-> rec_valid);
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_push |-> rec_ready);
  a_piece_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> (o_wr_req.len != '0));
`endif

endmodule

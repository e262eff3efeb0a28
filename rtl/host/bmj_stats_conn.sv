// Per-connection counters and the CONN_STATS command
//
// We count received segments per context ID at W of the context pipeline and
// sent segments as the transmit mux hands their last beat to the MAC, in two
// bmj_stats_lane units, one per direction. The allocating event clears both
// words. CONN_STATS reaches W as a host event and reads both lanes in order with
// the updates, with SRTT, cwnd and state taken from the banks at X1. The record
// is written to host memory in two 32-byte halves, and the CMD completion
// follows the second write response.
module bmj_stats_conn
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_stats_pkg::*;
#(
    parameter int N_CONN = 8192,
    localparam int ID_W = width_of(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    output logic o_init_done,

    // X1 of the context pipeline
    input logic i_x_valid,
    input pipe_ev_t i_x_ev,
    input tmpl_t i_x_tmpl,
    input rxs_t i_x_rxs,
    input cong_t i_x_cong,
    input logic i_x_stale,
    input logic i_x_dupack,
    input logic i_x_rto,
    input logic i_x_rto_spurious,

    // W of the receive and transmit computes
    input logic i_w_squash,
    input logic i_ins_valid,
    input lookup_cmd_t i_ins,

    // Segments of a connection leaving the transmit mux
    input logic i_sent_valid,
    input conn_id_t i_sent_conn,
    input logic [15:0] i_sent_bytes,
    input logic i_sent_rtx,

    // CONN_STATS admission into the pipeline
    input  logic i_admit,
    output logic o_room,

    // Record writes
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,

    // CMD completions
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,

    output logic [N_STATS-1:0] o_stat_inc
);

  localparam int LANE_LATENCY = 4;
  localparam int REC_DEPTH = 4;
  localparam int N_SLOT = 4;
  localparam int SLOT_IDX_W = $clog2(N_SLOT);
  localparam int CREDIT_W = $clog2(REC_DEPTH + 1);
  localparam int SENT_DEPTH = 4;

  typedef struct packed {
    stats_cmd_t cmd;
    conn_count_t rx;
    conn_count_t tx;
  } rec_entry_t;

  localparam int ENTRY_W = $bits(rec_entry_t);

  // X1 capture
  logic x_rx;
  logic x_cmd;
  stats_cmd_t x_meta;

  assign x_rx = i_x_valid && (i_x_ev.kind == EV_RX) && i_x_ev.rx.hit && !i_x_stale &&
      i_x_tmpl.in_use;
  assign x_cmd = i_x_valid && (i_x_ev.kind == EV_HOST) && (i_x_ev.host.op == OP_CONN_STATS);

  always_comb begin
    x_meta = '0;
    x_meta.live = !i_x_stale && i_x_tmpl.in_use && (int'(i_x_ev.conn) < N_CONN);
    x_meta.qp = i_x_ev.host.qp;
    x_meta.conn = i_x_ev.conn;
    x_meta.inc = i_x_ev.inc;
    x_meta.cookie = i_x_ev.host.cookie;
    x_meta.addr = i_x_ev.host.addr[63:6];
    x_meta.srtt_us = i_x_cong.rtt_valid ? 32'(i_x_cong.srtt_us8 >> 3) : '0;
    x_meta.cwnd = i_x_cong.cwnd;
    x_meta.state = i_x_rxs.state;
  end

  // X2 and W alignment
  logic x2_rx_r;
  logic x2_dupack_r;
  logic x2_rto_r;
  logic x2_spurious_r;
  logic x2_cmd_r;
  conn_id_t x2_conn_r;
  logic [15:0] x2_len_r;
  stats_cmd_t x2_meta_r;
  logic w_rx_r;
  logic w_dupack_r;
  logic w_rto_r;
  logic w_spurious_r;
  logic w_cmd_r;
  conn_id_t w_conn_r;
  logic [15:0] w_len_r;
  stats_cmd_t w_meta_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_rx_r  <= 1'b0;
      x2_rto_r <= 1'b0;
      x2_spurious_r <= 1'b0;
      x2_cmd_r <= 1'b0;
      w_rx_r   <= 1'b0;
      w_rto_r  <= 1'b0;
      w_spurious_r <= 1'b0;
      w_cmd_r  <= 1'b0;
    end else begin
      x2_rx_r  <= x_rx;
      x2_rto_r <= i_x_valid && i_x_rto;
      x2_spurious_r <= x_rx && i_x_rto_spurious;
      x2_cmd_r <= x_cmd;
      w_rx_r   <= x2_rx_r;
      w_rto_r  <= x2_rto_r;
      w_spurious_r <= x2_spurious_r;
      w_cmd_r  <= x2_cmd_r;
    end
  end

  always_ff @(posedge i_clk) begin
    x2_dupack_r <= i_x_dupack;
    x2_conn_r <= i_x_ev.conn;
    x2_len_r <= i_x_ev.rx.seg.payload_len;
    x2_meta_r <= x_meta;
    w_dupack_r <= x2_dupack_r;
    w_conn_r <= x2_conn_r;
    w_len_r <= x2_len_r;
    w_meta_r <= x2_meta_r;
  end

  // Departures wait here while W holds the transmit lane. They come at most
  // one per frame of two beats and W takes it only for a clear or a read, so
  // the queue stays short.
  typedef struct packed {
    conn_id_t conn;
    logic [15:0] bytes;
    logic rtx;
  } sent_t;

  sent_t sent_in;
  logic sent_in_ready;
  logic sent_valid;
  logic sent_pop;
  logic [$bits(sent_t)-1:0] sent_bits;
  sent_t sent_head;
  logic [$clog2(SENT_DEPTH+1)-1:0] sent_count;

  assign sent_in.conn  = i_sent_conn;
  assign sent_in.bytes = i_sent_bytes;
  assign sent_in.rtx   = i_sent_rtx;

  bmj_fifo #(
      .WIDTH($bits(sent_t)),
      .DEPTH(SENT_DEPTH)
  ) u_sent (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_sent_valid),
      .o_ready(sent_in_ready),
      .i_data (sent_in),
      .o_valid(sent_valid),
      .i_ready(sent_pop),
      .o_data (sent_bits),
      .o_count(sent_count)
  );

  assign sent_head = sent_t'(sent_bits);

  // Lane operations at W. A squashed receive event counts nothing.
  logic w_rx_count;
  logic w_read;
  logic rx_op_valid;
  count_op_t rx_op;
  logic tx_op_valid;
  count_op_t tx_op;

  assign w_rx_count = w_rx_r && !i_w_squash;
  assign w_read = w_cmd_r && w_meta_r.live;
  assign sent_pop = sent_valid && !w_read && !i_ins_valid;

  always_comb begin
    rx_op_valid = w_rx_count || w_read || i_ins_valid;
    rx_op = '0;
    rx_op.clear = i_ins_valid;
    rx_op.id = i_ins_valid ? i_ins.conn : w_conn_r;
    rx_op.seg = w_rx_count;
    rx_op.bytes = w_rx_count ? w_len_r : '0;
    rx_op.mark = w_rx_count && w_dupack_r;

    tx_op_valid = sent_pop || w_read || i_ins_valid;
    tx_op = '0;
    tx_op.clear = i_ins_valid;
    if (i_ins_valid) begin
      tx_op.id = i_ins.conn;
    end else if (w_read) begin
      tx_op.id = w_conn_r;
    end else begin
      tx_op.id = sent_head.conn;
    end
    tx_op.seg = sent_pop;
    tx_op.bytes = sent_pop ? sent_head.bytes : '0;
    tx_op.mark = sent_pop && sent_head.rtx;
  end

  // Counter lanes
  logic rx_init_done;
  logic tx_init_done;
  logic rx_out_valid;
  logic tx_out_valid;
  logic [ID_W-1:0] rx_out_id;
  logic [ID_W-1:0] tx_out_id;
  conn_count_t rx_count;
  conn_count_t tx_count;

  bmj_stats_lane #(
      .N_CONN(N_CONN)
  ) u_rx_lane (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(rx_init_done),
      .i_op_valid (rx_op_valid),
      .i_op       (rx_op),
      .o_valid    (rx_out_valid),
      .o_id       (rx_out_id),
      .o_count    (rx_count)
  );

  bmj_stats_lane #(
      .N_CONN(N_CONN)
  ) u_tx_lane (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_init_done(tx_init_done),
      .i_op_valid (tx_op_valid),
      .i_op       (tx_op),
      .o_valid    (tx_out_valid),
      .o_id       (tx_out_id),
      .o_count    (tx_count)
  );

  assign o_init_done = rx_init_done && tx_init_done;

  // Commands wait beside the lanes for their counts
  logic [LANE_LATENCY-1:0] delay_valid_r;
  stats_cmd_t delay_meta_r[LANE_LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_valid_r <= '0;
    end else begin
      delay_valid_r <= {delay_valid_r[LANE_LATENCY-2:0], w_cmd_r};
    end
  end

  always_ff @(posedge i_clk) begin
    delay_meta_r[0] <= w_meta_r;
    for (int i = 1; i < LANE_LATENCY; i++) begin
      delay_meta_r[i] <= delay_meta_r[i-1];
    end
  end

  // Records
  logic rec_push;
  rec_entry_t rec_in;
  logic rec_ready;
  logic rec_valid;
  logic rec_pop;
  logic [ENTRY_W-1:0] rec_bits;
  rec_entry_t rec_head;
  logic [CREDIT_W-1:0] rec_count;

  assign rec_push = delay_valid_r[LANE_LATENCY-1];
  assign rec_in.cmd = delay_meta_r[LANE_LATENCY-1];
  assign rec_in.rx = rx_count;
  assign rec_in.tx = tx_count;

  bmj_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(REC_DEPTH)
  ) u_rec (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rec_push),
      .o_ready(rec_ready),
      .i_data (rec_in),
      .o_valid(rec_valid),
      .i_ready(rec_pop),
      .o_data (rec_bits),
      .o_count(rec_count)
  );

  assign rec_head = rec_entry_t'(rec_bits);

  // Every admitted command takes a record place until it leaves the FIFO
  logic [CREDIT_W-1:0] credit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_r <= CREDIT_W'(REC_DEPTH);
    end else begin
      credit_r <= credit_r - CREDIT_W'(i_admit) + CREDIT_W'(rec_pop);
    end
  end

  assign o_room = (credit_r != '0);

  // Completion slots, freed in order once a record's writes are answered
  typedef enum logic [1:0] {
    I_IDLE,
    I_LOW,
    I_HIGH
  } issue_state_e;

  issue_state_e issue_r;
  logic [SLOT_IDX_W-1:0] alloc_slot_r;
  logic [SLOT_IDX_W-1:0] done_slot_r;
  logic [N_SLOT-1:0] busy_r;
  logic [N_SLOT-1:0] live_r;
  logic [N_SLOT-1:0] err_r;
  logic [1:0] answered_r[N_SLOT];
  stats_cmd_t slot_cmd_r[N_SLOT];
  stats_record_t record_r;
  logic [63:6] addr_r;
  logic [SLOT_IDX_W-1:0] resp_slot;
  logic slot_done;
  logic cpl_take;

  assign rec_pop = (issue_r == I_IDLE) && rec_valid && !busy_r[alloc_slot_r];
  assign resp_slot = i_wrr.user[SLOT_IDX_W:1];
  assign slot_done = busy_r[done_slot_r] &&
      (!live_r[done_slot_r] || (answered_r[done_slot_r] == 2'd2));
  assign cpl_take = slot_done && i_cpl_ready;

  function automatic stats_record_t record_of(input rec_entry_t e);
    stats_record_t r;
    r = '0;
    r.rx_segs = e.rx.segs;
    r.rx_bytes = e.rx.bytes;
    r.tx_segs = e.tx.segs;
    r.tx_bytes = e.tx.bytes;
    r.rtx_segs = e.tx.marked;
    r.dupacks = e.rx.marked;
    r.srtt_us = e.cmd.srtt_us;
    r.cwnd = e.cmd.cwnd;
    r.state = 8'(e.cmd.state);
    return r;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_r <= I_IDLE;
      alloc_slot_r <= '0;
      done_slot_r <= '0;
      busy_r <= '0;
      for (int s = 0; s < N_SLOT; s++) begin
        answered_r[s] <= '0;
      end
    end else begin
      unique case (issue_r)
        I_IDLE: begin
          if (rec_pop) begin
            alloc_slot_r <= alloc_slot_r + 1'b1;
            issue_r <= rec_head.cmd.live ? I_LOW : I_IDLE;
          end
        end
        I_LOW: if (i_wr_ready) issue_r <= I_HIGH;
        I_HIGH: if (i_wr_ready) issue_r <= I_IDLE;
        default: issue_r <= I_IDLE;
      endcase

      for (int s = 0; s < N_SLOT; s++) begin
        if (rec_pop && (int'(alloc_slot_r) == s)) begin
          busy_r[s] <= 1'b1;
          answered_r[s] <= '0;
        end else if (i_wrr_valid && (int'(resp_slot) == s)) begin
          answered_r[s] <= answered_r[s] + 1'b1;
        end
        if (cpl_take && (int'(done_slot_r) == s)) begin
          busy_r[s] <= 1'b0;
        end
      end
      if (cpl_take) begin
        done_slot_r <= done_slot_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_pop) begin
      record_r <= record_of(rec_head);
      addr_r <= rec_head.cmd.addr;
    end
    for (int s = 0; s < N_SLOT; s++) begin
      if (rec_pop && (int'(alloc_slot_r) == s)) begin
        slot_cmd_r[s] <= rec_head.cmd;
        live_r[s] <= rec_head.cmd.live;
        err_r[s] <= 1'b0;
      end else if (i_wrr_valid && (int'(resp_slot) == s) && i_wrr.err) begin
        err_r[s] <= 1'b1;
      end
    end
  end

  // Record writes, the low half first
  logic [SLOT_IDX_W-1:0] issue_slot;

  assign issue_slot = alloc_slot_r - 1'b1;

  always_comb begin
    o_wr_req = '0;
    o_wr_req.len = 16'(RECORD_HALF_BYTES);
    o_wr_req.src_inline = 1'b1;
    if (issue_r == I_HIGH) begin
      o_wr_req.addr = {addr_r, 6'(RECORD_HALF_BYTES)};
      o_wr_req.inline_data = record_r[8*RECORD_BYTES-1:8*RECORD_HALF_BYTES];
      o_wr_req.user = 8'({issue_slot, 1'b1});
    end else begin
      o_wr_req.addr = {addr_r, 6'd0};
      o_wr_req.inline_data = record_r[8*RECORD_HALF_BYTES-1:0];
      o_wr_req.user = 8'({issue_slot, 1'b0});
    end
  end

  assign o_wr_valid = (issue_r == I_LOW) || (issue_r == I_HIGH);

  // CMD completion
  always_comb begin
    stats_cmd_t c;
    c = slot_cmd_r[done_slot_r];
    o_cpl = '0;
    o_cpl.kind = CQ_CMD;
    o_cpl.status = !live_r[done_slot_r] ? ST_UNKNOWN_CONN :
        err_r[done_slot_r] ? ST_DMA_ERROR : ST_OK;
    o_cpl.qp = c.qp;
    o_cpl.conn = c.conn;
    o_cpl.inc = c.inc;
    o_cpl.cookie = c.cookie;
    o_cpl.value1 = 32'(OP_CONN_STATS);
  end

  assign o_cpl_valid = slot_done;

  // Retransmission timeouts and spurious ones for the global counters. The
  // spurious one comes from an ACK, so a failed checksum takes it back.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_stat_inc <= '0;
    end else begin
      o_stat_inc <= '0;
      o_stat_inc[int'(STAT_RTO)] <= w_rto_r;
      o_stat_inc[int'(STAT_RTO_SPURIOUS)] <= w_spurious_r && !i_w_squash;
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_push |-> rec_ready);
  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(credit_r) + int'(rec_count) <= REC_DEPTH);
  a_admit_with_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_admit |-> o_room);
  a_one_event_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({w_rx_r, w_cmd_r, i_ins_valid}));
  a_sent_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(sent_count) <= SENT_DEPTH);
  a_sent_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sent_valid |-> sent_in_ready);
  a_sent_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_sent_valid |-> (int'(i_sent_conn) < N_CONN));
  a_read_before_counts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rec_push && rec_in.cmd.live |-> (rx_out_valid && tx_out_valid &&
      (rx_out_id == ID_W'(rec_in.cmd.conn)) && (tx_out_id == ID_W'(rec_in.cmd.conn))));
  a_resp_for_busy_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrr_valid |-> (busy_r[resp_slot] && live_r[resp_slot] && (answered_r[resp_slot] != 2'd2)));
  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      o_wr_req
  )));
  a_cpl_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
      o_cpl
  )));
`endif

endmodule

// Exception path: raw receive and raw transmit frames between the wire and the host
//
// Exception frames from bmj_rx_parse are paired in order with raw receive buffers
// posted by the host and written out by DMA straight from their frame slot. The
// slot is returned and a completion sent once the write response arrives. With no
// buffer posted, or with PEND_DEPTH frames already waiting, the frame is dropped
// and its slot returned at once. Raw transmit frames are fetched by DMA into a
// two-frame local buffer and streamed to tx_build one frame at a time, each
// completed after the MAC has taken its last beat.
module bmj_exc
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256
) (
    input logic i_clk,
    input logic i_rst_n,
    input cfg_t i_cfg,
    input logic i_exc_valid,
    input exc_notice_t i_exc,
    output logic o_free_valid,
    output logic [SLOT_W-1:0] o_free_slot,
    input logic i_raw_post_valid,
    output logic o_raw_post_ready,
    input raw_req_t i_raw_post,
    input logic i_raw_send_valid,
    output logic o_raw_send_ready,
    input raw_req_t i_raw_send,
    output logic o_wr_valid,
    input logic i_wr_ready,
    output dma_wr_req_t o_wr_req,
    input logic i_wrr_valid,
    input dma_wr_resp_t i_wrr,
    output logic o_rd_valid,
    input logic i_rd_ready,
    output dma_rd_req_t o_rd_req,
    input logic i_rdd_valid,
    input logic [DATA_W-1:0] i_rdd_data,
    input logic [DATA_W/8-1:0] i_rdd_keep,
    input dma_rd_meta_t i_rdd_meta,
    output logic o_raw_valid,
    input logic i_raw_ready,
    output logic [DATA_W-1:0] o_raw_data,
    output logic [DATA_W/8-1:0] o_raw_keep,
    output logic o_raw_last,
    output logic [15:0] o_raw_len,
    input logic i_tx_last_taken,
    output logic o_cpl_valid,
    input logic i_cpl_ready,
    output cpl_req_t o_cpl,
    output logic [N_STATS-1:0] o_stat_inc
);

  localparam int BYTES = DATA_W / 8;
  localparam int LANE_W = $clog2(BYTES);
  localparam int POST_DEPTH = 16;
  localparam int SEND_DEPTH = 4;
  // Raw frames keep their frame slots until the host buffer is written, so we let
  // at most a quarter of the slots wait here and keep the rest for connections.
  localparam int PEND_DEPTH = N_RX_SLOT / 4;
  localparam int PEND_W = $clog2(PEND_DEPTH);
  localparam int N_TX_BUF = 2;
  localparam int TX_BUF_W = $clog2(N_TX_BUF);
  localparam int TX_SLOT_BEATS = RX_SLOT_BYTES / BYTES;
  localparam int TX_BEAT_W = $clog2(TX_SLOT_BEATS);
  localparam int RAW_MAX_BYTES = 1518;
  localparam int OUT_DEPTH = 4;
  localparam int OUT_W = DATA_W + BYTES + 1 + TX_BUF_W;

  // Raw receive buffers posted by the host
  logic post_valid;
  logic post_ready;
  logic post_pop;
  raw_req_t post_head;
  logic [$clog2(POST_DEPTH+1)-1:0] post_count;
  logic post_in_ready;

  bmj_fifo #(
      .WIDTH($bits(raw_req_t)),
      .DEPTH(POST_DEPTH)
  ) u_post_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_raw_post_valid && i_rst_n),
      .o_ready(post_in_ready),
      .i_data (i_raw_post),
      .o_valid(post_valid),
      .i_ready(post_pop),
      .o_data (post_head),
      .o_count(post_count)
  );

  // Ready is low only while POST_DEPTH buffers are posted. Dispatch reads it
  // as room before it offers a post, and answers a post without room itself.
  assign o_raw_post_ready = post_in_ready && i_rst_n;
  assign post_ready = post_valid;

  // Pending exception frames, one entry per frame slot, in arrival order
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [10:0] len;
    exc_reason_e reason;
    host_addr_t addr;
    logic [15:0] buf_len;
    logic [63:0] cookie;
  } pend_t;

  pend_t pend_r[PEND_DEPTH];
  logic [PEND_DEPTH-1:0] pend_err_r;
  logic [PEND_W:0] wr_ptr_r;
  logic [PEND_W:0] issue_ptr_r;
  logic [PEND_W:0] resp_ptr_r;
  logic [PEND_W:0] retire_ptr_r;
  logic pend_full;
  logic [PEND_W:0] pend_used;
  logic accept;
  logic drop;
  logic issue;
  logic retire;
  pend_t issue_entry;
  pend_t retire_entry;

  assign pend_used = wr_ptr_r - retire_ptr_r;
  assign pend_full = (wr_ptr_r[PEND_W] != retire_ptr_r[PEND_W]) &&
      (wr_ptr_r[PEND_W-1:0] == retire_ptr_r[PEND_W-1:0]);
  assign accept = i_exc_valid && post_ready && !pend_full;
  assign drop = i_exc_valid && !accept;
  assign post_pop = accept;
  assign issue_entry = pend_r[issue_ptr_r[PEND_W-1:0]];
  assign retire_entry = pend_r[retire_ptr_r[PEND_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (accept) begin
      pend_r[wr_ptr_r[PEND_W-1:0]] <= '{
          slot: i_exc.slot,
          len: i_exc.len,
          reason: i_exc.reason,
          addr: post_head.addr,
          buf_len: post_head.len,
          cookie: post_head.cookie
      };
    end
    if (i_wrr_valid) begin
      pend_err_r[resp_ptr_r[PEND_W-1:0]] <= i_wrr.err;
    end
  end

  // DMA write of the frame into its raw buffer
  assign o_wr_valid = (issue_ptr_r != wr_ptr_r);
  assign issue = o_wr_valid && i_wr_ready;

  always_comb begin
    o_wr_req = '0;
    o_wr_req.addr = issue_entry.addr;
    o_wr_req.len = (16'(issue_entry.len) < issue_entry.buf_len) ? 16'(issue_entry.len) :
        issue_entry.buf_len;
    o_wr_req.src_inline = 1'b0;
    o_wr_req.fb_slot = issue_entry.slot;
    o_wr_req.fb_off = '0;
    o_wr_req.user = 8'(issue_ptr_r[PEND_W-1:0]);
  end

  // Raw transmit requests
  logic send_valid;
  logic send_pop;
  raw_req_t send_head;
  logic [$clog2(SEND_DEPTH+1)-1:0] send_count;
  logic send_in_ready;

  bmj_fifo #(
      .WIDTH($bits(raw_req_t)),
      .DEPTH(SEND_DEPTH)
  ) u_send_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_raw_send_valid && i_rst_n),
      .o_ready(send_in_ready),
      .i_data (i_raw_send),
      .o_valid(send_valid),
      .i_ready(send_pop),
      .o_data (send_head),
      .o_count(send_count)
  );

  assign o_raw_send_ready = send_in_ready && i_rst_n;

  // Local transmit frame buffers
  typedef enum logic [2:0] {
    TXB_FREE,
    TXB_FETCH,
    TXB_READY,
    TXB_SEND,
    TXB_DONE
  } txb_state_e;

  txb_state_e txb_state_r[N_TX_BUF];
  logic [15:0] txb_len_r[N_TX_BUF];
  logic [63:0] txb_cookie_r[N_TX_BUF];
  status_e txb_status_r[N_TX_BUF];
  logic [N_TX_BUF-1:0] txb_noread_r;
  logic [TX_BUF_W-1:0] fetch_ptr_r;
  logic [TX_BUF_W-1:0] fill_ptr_r;
  logic [TX_BUF_W-1:0] send_ptr_r;
  logic [TX_BUF_W-1:0] cpl_ptr_r;
  logic [TX_BEAT_W-1:0] fill_beat_r;
  logic [TX_BEAT_W-1:0] send_beat_r;
  logic rd_valid_r;
  dma_rd_req_t rd_req_r;
  logic bad_len;
  logic start_fetch;

  assign bad_len = (send_head.len == '0) || (send_head.len > 16'(RAW_MAX_BYTES));
  assign start_fetch = send_valid && (txb_state_r[fetch_ptr_r] == TXB_FREE) && !rd_valid_r;
  assign send_pop = start_fetch;
  assign o_rd_valid = rd_valid_r;
  assign o_rd_req = rd_req_r;

  // Read data lands beat by beat in the oldest buffer being fetched
  logic fill_write;

  assign fill_write = i_rdd_valid && (int'(fill_beat_r) < TX_SLOT_BEATS);

  // Streaming out through the buffer RAM and a small output FIFO
  logic [DATA_W-1:0] txb_rd_data;
  logic rd_issue;
  logic rd_last;
  logic [1:0] rd_pipe_r;
  logic [1:0] rd_last_pipe_r;
  logic [BYTES-1:0] rd_keep_pipe_r[2];
  logic [TX_BUF_W-1:0] rd_buf_pipe_r[2];
  logic [TX_BUF_W-1:0] out_buf;
  logic [BYTES-1:0] rd_keep;
  logic [2:0] inflight;
  logic out_in_ready;
  logic out_valid;
  logic [OUT_W-1:0] out_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic [15:0] send_len;
  logic [TX_BEAT_W:0] send_beats;
  logic [LANE_W-1:0] tail_bytes;
  logic skip_send;

  assign send_len = txb_len_r[send_ptr_r];
  assign send_beats = (TX_BEAT_W + 1)'((send_len + 16'(BYTES - 1)) >> LANE_W);
  assign tail_bytes = send_len[LANE_W-1:0];
  assign inflight = 3'(rd_pipe_r[0]) + 3'(rd_pipe_r[1]);
  assign skip_send = (txb_state_r[send_ptr_r] == TXB_READY) && (txb_status_r[send_ptr_r] != ST_OK);
  assign rd_issue = (txb_state_r[send_ptr_r] == TXB_READY) && !skip_send &&
      (32'(out_count) + 32'(inflight) < OUT_DEPTH);
  assign rd_last = ((TX_BEAT_W + 1)'(send_beat_r) + 1'b1 == send_beats);

  always_comb begin
    for (int lane = 0; lane < BYTES; lane++) begin
      rd_keep[lane] = !rd_last || (tail_bytes == '0) || (lane < int'(tail_bytes));
    end
  end

  bmj_ram_1r1w #(
      .WIDTH  (DATA_W),
      .DEPTH  (N_TX_BUF * TX_SLOT_BEATS),
      .OUT_REG(1)
  ) u_tx_buf (
      .i_clk    (i_clk),
      .i_wr_en  (fill_write),
      .i_wr_addr({fill_ptr_r, fill_beat_r}),
      .i_wr_data(i_rdd_data),
      .i_rd_en  (rd_issue),
      .i_rd_addr({send_ptr_r, send_beat_r}),
      .o_rd_data(txb_rd_data)
  );

  always_ff @(posedge i_clk) begin
    rd_keep_pipe_r[0] <= rd_keep;
    rd_keep_pipe_r[1] <= rd_keep_pipe_r[0];
    rd_buf_pipe_r[0]  <= send_ptr_r;
    rd_buf_pipe_r[1]  <= rd_buf_pipe_r[0];
  end

  bmj_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rd_pipe_r[1]),
      .o_ready(out_in_ready),
      .i_data ({rd_buf_pipe_r[1], rd_last_pipe_r[1], rd_keep_pipe_r[1], txb_rd_data}),
      .o_valid(out_valid),
      .i_ready(i_raw_ready),
      .o_data (out_data),
      .o_count(out_count)
  );

  assign o_raw_valid = out_valid;
  assign o_raw_data  = out_data[DATA_W-1:0];
  assign o_raw_keep  = out_data[DATA_W+:BYTES];
  assign o_raw_last  = out_data[DATA_W+BYTES];
  assign out_buf     = out_data[OUT_W-1-:TX_BUF_W];
  assign o_raw_len   = txb_len_r[out_buf];

  // The last beat we hand over waits in the transmit mux's output register
  // until the MAC takes it, so the next tlast the MAC takes is that beat
  logic leaving_r;
  logic [TX_BUF_W-1:0] leaving_buf_r;
  logic raw_last_taken;

  assign raw_last_taken = o_raw_valid && i_raw_ready && o_raw_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leaving_r <= 1'b0;
    end else if (raw_last_taken) begin
      leaving_r <= 1'b1;
    end else if (i_tx_last_taken) begin
      leaving_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (raw_last_taken) begin
      leaving_buf_r <= out_buf;
    end
  end

  // Completions, alternating between receive and transmit when both wait
  logic cpl_valid_r;
  cpl_req_t cpl_r;
  logic cpl_load;
  logic rx_cpl_ready;
  logic tx_cpl_ready;
  logic pick_tx;
  logic prefer_tx_r;
  logic tx_retire;

  assign cpl_load = !cpl_valid_r || i_cpl_ready;
  assign rx_cpl_ready = (retire_ptr_r != resp_ptr_r) && !drop;
  assign tx_cpl_ready = (txb_state_r[cpl_ptr_r] == TXB_DONE);
  assign pick_tx = tx_cpl_ready && (!rx_cpl_ready || prefer_tx_r);
  assign retire = cpl_load && rx_cpl_ready && !pick_tx;
  assign tx_retire = cpl_load && pick_tx;
  assign o_cpl_valid = cpl_valid_r;
  assign o_cpl = cpl_r;

  always_ff @(posedge i_clk) begin
    if (retire) begin
      cpl_r <= '{
          kind: CQ_RAW_RECV,
          status: pend_err_r[retire_ptr_r[PEND_W-1:0]] ? ST_DMA_ERROR : ST_OK,
          qp: i_cfg.raw_qp,
          conn: '0,
          inc: '0,
          cookie: retire_entry.cookie,
          value0: 32'(retire_entry.len),
          value1: 32'(retire_entry.reason)
      };
    end else if (tx_retire) begin
      cpl_r <= '{
          kind: CQ_RAW_SEND,
          status: txb_status_r[cpl_ptr_r],
          qp: i_cfg.raw_qp,
          conn: '0,
          inc: '0,
          cookie: txb_cookie_r[cpl_ptr_r],
          value0: 32'(txb_len_r[cpl_ptr_r]),
          value1: '0
      };
    end
  end

  // Slot returns: a drop goes out at once, a delivered frame with its completion
  always_ff @(posedge i_clk) begin
    if (drop) begin
      o_free_slot <= i_exc.slot;
    end else begin
      o_free_slot <= retire_entry.slot;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      issue_ptr_r <= '0;
      resp_ptr_r <= '0;
      retire_ptr_r <= '0;
      o_free_valid <= 1'b0;
      cpl_valid_r <= 1'b0;
      prefer_tx_r <= 1'b0;
      o_stat_inc <= '0;
      for (int b = 0; b < N_TX_BUF; b++) begin
        txb_state_r[b] <= TXB_FREE;
      end
      fetch_ptr_r <= '0;
      fill_ptr_r <= '0;
      send_ptr_r <= '0;
      cpl_ptr_r <= '0;
      fill_beat_r <= '0;
      send_beat_r <= '0;
      rd_valid_r <= 1'b0;
      rd_pipe_r <= '0;
      rd_last_pipe_r <= '0;
    end else begin
      // Raw receive
      if (accept) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (issue) begin
        issue_ptr_r <= issue_ptr_r + 1'b1;
      end
      if (i_wrr_valid) begin
        resp_ptr_r <= resp_ptr_r + 1'b1;
      end
      if (retire) begin
        retire_ptr_r <= retire_ptr_r + 1'b1;
      end
      o_free_valid <= drop || retire;
      o_stat_inc <= '0;
      o_stat_inc[int'(STAT_RX_EXC)] <= retire;
      o_stat_inc[int'(STAT_RX_EXC_DROP)] <= drop;
      if (i_exc_valid) begin
        o_stat_inc[STAT_EXC_BASE+int'(i_exc.reason)] <= 1'b1;
      end

      // Completion register
      if (cpl_load) begin
        cpl_valid_r <= retire || tx_retire;
        if (retire || tx_retire) begin
          prefer_tx_r <= retire;
        end
      end

      // Fetch of a raw transmit frame into a free buffer
      if (rd_valid_r && i_rd_ready) begin
        rd_valid_r <= 1'b0;
      end
      if (start_fetch) begin
        txb_len_r[fetch_ptr_r] <= send_head.len;
        txb_cookie_r[fetch_ptr_r] <= send_head.cookie;
        fetch_ptr_r <= fetch_ptr_r + 1'b1;
        txb_state_r[fetch_ptr_r] <= TXB_FETCH;
        txb_noread_r[fetch_ptr_r] <= bad_len;
        if (bad_len) begin
          txb_status_r[fetch_ptr_r] <= ST_BAD_PARAM;
        end else begin
          txb_status_r[fetch_ptr_r] <= ST_OK;
          rd_valid_r <= 1'b1;
          rd_req_r <= '{
              addr: send_head.addr,
              len: send_head.len,
              dst_off: '0,
              user: 8'(fetch_ptr_r)
          };
        end
      end

      // Read data, in issue order; a buffer without a read is passed over
      if (txb_state_r[fill_ptr_r] == TXB_FETCH && txb_noread_r[fill_ptr_r]) begin
        txb_state_r[fill_ptr_r] <= TXB_READY;
        fill_ptr_r <= fill_ptr_r + 1'b1;
      end else if (i_rdd_valid) begin
        fill_beat_r <= fill_beat_r + 1'b1;
        if (i_rdd_meta.err) begin
          txb_status_r[fill_ptr_r] <= ST_DMA_ERROR;
        end
        if (i_rdd_meta.last) begin
          fill_beat_r <= '0;
          fill_ptr_r <= fill_ptr_r + 1'b1;
          txb_state_r[fill_ptr_r] <= TXB_READY;
        end
      end

      // Streaming, or passing over a failed frame
      rd_pipe_r <= {rd_pipe_r[0], rd_issue};
      rd_last_pipe_r <= {rd_last_pipe_r[0], rd_issue && rd_last};
      if (skip_send) begin
        txb_state_r[send_ptr_r] <= TXB_DONE;
        send_ptr_r <= send_ptr_r + 1'b1;
      end else if (rd_issue) begin
        send_beat_r <= send_beat_r + 1'b1;
        if (rd_last) begin
          send_beat_r <= '0;
          txb_state_r[send_ptr_r] <= TXB_SEND;
          send_ptr_r <= send_ptr_r + 1'b1;
        end
      end

      // A frame is done once the MAC has its last beat
      if (leaving_r && i_tx_last_taken) begin
        txb_state_r[leaving_buf_r] <= TXB_DONE;
      end
      if (tx_retire) begin
        txb_state_r[cpl_ptr_r] <= TXB_FREE;
        cpl_ptr_r <= cpl_ptr_r + 1'b1;
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  a_pend_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(pend_used) <= PEND_DEPTH);
  a_reason_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_exc_valid |-> (i_exc.reason != EXC_NONE) && (i_exc.reason <= EXC_OTHER_ETHERTYPE));
  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wrr_valid |-> (resp_ptr_r != issue_ptr_r));
  a_wr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_wr_valid && !i_wr_ready) |=> (o_wr_valid && $stable(
      o_wr_req
  )));
  a_rd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
      o_rd_req
  )));
  a_cpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cpl_valid && !i_cpl_ready) |=> (o_cpl_valid && $stable(
      o_cpl
  )));
  a_read_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rdd_valid |-> (txb_state_r[fill_ptr_r] == TXB_FETCH) && !txb_noread_r[fill_ptr_r]);
  a_out_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rd_pipe_r[1] |-> out_in_ready);
  a_handed_over_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      raw_last_taken |-> (txb_state_r[out_buf] == TXB_SEND));
  a_one_leaving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      raw_last_taken |-> (!leaving_r || i_tx_last_taken));
  a_leaving_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      leaving_r |-> (txb_state_r[leaving_buf_r] == TXB_SEND));
  a_post_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(post_count) <= POST_DEPTH);
  a_send_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(send_count) <= SEND_DEPTH);
  a_keep_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rdd_valid |-> (i_rdd_keep != '0));
`endif

endmodule

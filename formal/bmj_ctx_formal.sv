// Formal harness for bmj_ctx: connection spacing, newest bank value, write gating and port waits
module bmj_ctx_formal
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
#(
    parameter  int N_CONN = 4,
    parameter  int DATA_W = 4,
    localparam int ADDR_W = $clog2(N_CONN)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_valid,
    input rx_event_t i_rx_event,
    input logic i_verdict_valid,
    input logic [SLOT_W-1:0] i_verdict_slot,
    input logic i_verdict_ok,
    input logic i_tmr_valid,
    input tmr_event_t i_tmr_event,
    input logic i_tx_valid,
    input tx_event_t i_tx_event,
    input logic i_host_valid,
    input host_event_t i_host_event,
    input logic i_queues_ok,
    input logic i_seg_space_ok,
    input logic i_tmpl_we,
    input logic i_rxs_we,
    input logic i_cong_we,
    input logic i_txs_we
);

  logic tmr_ready;
  logic tx_ready;
  logic host_ready;
  logic x_valid;
  pipe_ev_t x_ev;
  tmpl_t x_tmpl;
  rxs_t x_rxs;
  cong_t x_cong;
  txs_t x_txs;
  logic x_stale;
  logic w_squash;

  // Fake compute: every bank comes back as the value read plus one
  // Only the low DATA_W bits of a bank are counted and compared, and the rest is
  // written as zero, which lets the solver drop the unused RAM bits. The
  // forwarding muxes select whole banks, so a wrong source shows in these bits.
  typedef logic [DATA_W-1:0] data_t;

  data_t x2_tmpl_r;
  data_t x2_rxs_r;
  data_t x2_cong_r;
  data_t x2_txs_r;
  data_t w_tmpl_r;
  data_t w_rxs_r;
  data_t w_cong_r;
  data_t w_txs_r;

  // The incarnation and the in-use bit pass through, and an allocation bumps
  // and sets them. Only live events write, as the computes do.
  inc_t  x2_inc_r;
  logic  x2_in_use_r;
  logic  x2_live_r;
  inc_t  w_inc_r;
  logic  w_in_use_r;
  logic  w_live_r;
  tmpl_t w_tmpl_word;
  logic  tmpl_we;
  logic  rxs_we;
  logic  cong_we;
  logic  txs_we;

  always_comb begin
    w_tmpl_word = tmpl_t'(TMPL_W'(w_tmpl_r));
    w_tmpl_word.inc = w_inc_r;
    w_tmpl_word.in_use = w_in_use_r;
  end

  assign tmpl_we = i_tmpl_we && w_live_r;
  assign rxs_we  = i_rxs_we && w_live_r;
  assign cong_we = i_cong_we && w_live_r;
  assign txs_we  = i_txs_we && w_live_r;

  bmj_ctx #(
      .N_CONN(N_CONN)
  ) u_ctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rx_valid     (i_rx_valid),
      .i_rx_event     (i_rx_event),
      .i_verdict_valid(i_verdict_valid),
      .i_verdict_slot (i_verdict_slot),
      .i_verdict_ok   (i_verdict_ok),
      .i_tmr_valid    (i_tmr_valid),
      .o_tmr_ready    (tmr_ready),
      .i_tmr_event    (i_tmr_event),
      .i_tx_valid     (i_tx_valid),
      .o_tx_ready     (tx_ready),
      .i_tx_event     (i_tx_event),
      .i_host_valid   (i_host_valid),
      .o_host_ready   (host_ready),
      .i_host_event   (i_host_event),
      .i_queues_ok    (i_queues_ok),
      .i_seg_space_ok (i_seg_space_ok),
      .o_x_valid      (x_valid),
      .o_x_ev         (x_ev),
      .o_x_tmpl       (x_tmpl),
      .o_x_rxs        (x_rxs),
      .o_x_cong       (x_cong),
      .o_x_txs        (x_txs),
      .o_x_stale      (x_stale),
      .o_w_squash     (w_squash),
      .i_w_tmpl_we    (tmpl_we),
      .i_w_tmpl       (w_tmpl_word),
      .i_w_rxs_we     (rxs_we),
      .i_w_rxs        (rxs_t'(RXS_W'(w_rxs_r))),
      .i_w_cong_we    (cong_we),
      .i_w_cong       (cong_t'(CONG_W'(w_cong_r))),
      .i_w_txs_we     (txs_we),
      .i_w_txs        (txs_t'(TXS_W'(w_txs_r)))
  );

  // Event tracking from X1 to W
  logic x1_conn;
  logic [ADDR_W-1:0] x1_addr;
  logic x2_conn_r;
  logic [ADDR_W-1:0] x2_addr_r;
  logic x2_alloc_r;
  logic w_conn_r;
  logic [ADDR_W-1:0] w_addr_r;
  logic w_alloc_r;

  always_comb begin
    x1_conn = x_valid;
    if (x_ev.kind == EV_RX) begin
      x1_conn = x_valid && x_ev.rx.hit;
    end else if (x_ev.kind == EV_HOST) begin
      x1_conn = x_valid && !(x_ev.host.op inside {OP_NOP, OP_LISTEN, OP_UNLISTEN});
    end
  end

  assign x1_addr = x_ev.conn[ADDR_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      x2_conn_r <= 1'b0;
      w_conn_r  <= 1'b0;
    end else begin
      x2_conn_r <= x1_conn;
      w_conn_r  <= x2_conn_r;
    end
    x2_addr_r <= x1_addr;
    x2_alloc_r <= (x_ev.kind == EV_HOST) && x_ev.host.alloc;
    w_addr_r <= x2_addr_r;
    w_alloc_r <= x2_alloc_r;
    x2_inc_r <= x_tmpl.inc + inc_t'((x_ev.kind == EV_HOST) && x_ev.host.alloc);
    x2_in_use_r <= x_tmpl.in_use || ((x_ev.kind == EV_HOST) && x_ev.host.alloc);
    x2_live_r <= !x_stale;
    w_inc_r <= x2_inc_r;
    w_in_use_r <= x2_in_use_r;
    w_live_r <= x2_live_r;
    x2_tmpl_r <= x_tmpl[DATA_W-1:0] + 1'b1;
    x2_rxs_r <= x_rxs[DATA_W-1:0] + 1'b1;
    x2_cong_r <= x_cong[DATA_W-1:0] + 1'b1;
    x2_txs_r <= x_txs[DATA_W-1:0] + 1'b1;
    w_tmpl_r <= x2_tmpl_r;
    w_rxs_r <= x2_rxs_r;
    w_cong_r <= x2_cong_r;
    w_txs_r <= x2_txs_r;
  end

  // Shadow banks
  // The RAMs power up with any contents, so an entry is compared only once the
  // shadow has seen a write to it.
  logic commit;
  logic [N_CONN-1:0] tmpl_known_r;
  logic [N_CONN-1:0] rxs_known_r;
  logic [N_CONN-1:0] cong_known_r;
  logic [N_CONN-1:0] txs_known_r;
  data_t [N_CONN-1:0] tmpl_shadow_r;
  data_t [N_CONN-1:0] rxs_shadow_r;
  data_t [N_CONN-1:0] cong_shadow_r;
  data_t [N_CONN-1:0] txs_shadow_r;

  assign commit = w_conn_r && !w_squash;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmpl_known_r <= '0;
      rxs_known_r  <= '0;
      cong_known_r <= '0;
      txs_known_r  <= '0;
    end else begin
      if (commit && tmpl_we) begin
        tmpl_known_r[w_addr_r]  <= 1'b1;
        tmpl_shadow_r[w_addr_r] <= w_tmpl_r;
      end
      if (commit && rxs_we) begin
        rxs_known_r[w_addr_r]  <= 1'b1;
        rxs_shadow_r[w_addr_r] <= w_rxs_r;
      end
      if (commit && cong_we) begin
        cong_known_r[w_addr_r]  <= 1'b1;
        cong_shadow_r[w_addr_r] <= w_cong_r;
      end
      if (commit && txs_we) begin
        txs_known_r[w_addr_r]  <= 1'b1;
        txs_shadow_r[w_addr_r] <= w_txs_r;
      end
    end
  end

  // Recent commits, for the covers
  logic [2:0] commit_hist_r;
  logic [2:0][ADDR_W-1:0] commit_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_hist_r <= '0;
    end else begin
      commit_hist_r <= {commit_hist_r[1:0], commit && (tmpl_we || rxs_we || cong_we || txs_we)};
    end
    commit_addr_r <= {commit_addr_r[1:0], w_addr_r};
  end

  // Port waits
  // A receive event waits only while its connection is in R1 or R2. The
  // transmit and host ports share the round robin slot, so each waits at most
  // one grant of the other while it keeps requesting.
  localparam int TX = 0;
  localparam int HOST = 1;

  logic [2:0] rx_wait_r;
  logic [1:0] tx_wait_r;
  logic [1:0] host_wait_r;
  logic rr_idle;

  assign rr_idle = (u_ctx.rr_req != '0) && !u_ctx.rx_go && !u_ctx.cc_go && !u_ctx.tmr_go &&
      !u_ctx.rr_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !u_ctx.rxq_valid || u_ctx.rx_go || !u_ctx.live_r) begin
      rx_wait_r <= '0;
    end else if (rx_wait_r != '1) begin
      rx_wait_r <= rx_wait_r + 1'b1;
    end
    if (!i_rst_n || !u_ctx.rr_req[TX] || tx_ready) begin
      tx_wait_r <= '0;
    end else if (host_ready && tx_wait_r != '1) begin
      tx_wait_r <= tx_wait_r + 1'b1;
    end
    if (!i_rst_n || !u_ctx.rr_req[HOST] || host_ready) begin
      host_wait_r <= '0;
    end else if (tx_ready && host_wait_r != '1) begin
      host_wait_r <= host_wait_r + 1'b1;
    end
  end

  // Environment
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  m_reset :
  assume property (@(posedge i_clk) i_rst_n == !init_r);
  m_rx_conn :
  assume property (@(posedge i_clk) int'(i_rx_event.conn) < N_CONN);
  m_tmr_conn :
  assume property (@(posedge i_clk) int'(i_tmr_event.conn) < N_CONN);
  m_tx_conn :
  assume property (@(posedge i_clk) int'(i_tx_event.conn) < N_CONN);
  m_host_conn :
  assume property (@(posedge i_clk) int'(i_host_event.conn) < N_CONN);

  // Checks for the proof
  f_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(x1_conn && x2_conn_r && (x1_addr == x2_addr_r)) &&
      !(x1_conn && w_conn_r && (x1_addr == w_addr_r)));
  f_newest_tmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(x1_conn && tmpl_known_r[x1_addr]) || (x_tmpl[DATA_W-1:0] == tmpl_shadow_r[x1_addr]));
  f_newest_rxs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(x1_conn && rxs_known_r[x1_addr]) || (x_rxs[DATA_W-1:0] == rxs_shadow_r[x1_addr]));
  f_newest_cong :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(x1_conn && cong_known_r[x1_addr]) || (x_cong[DATA_W-1:0] == cong_shadow_r[x1_addr]));
  f_newest_txs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(x1_conn && txs_known_r[x1_addr]) || (x_txs[DATA_W-1:0] == txs_shadow_r[x1_addr]));
  f_write_tmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.tmpl_wr == (commit && tmpl_we)) && (!u_ctx.tmpl_wr || (u_ctx.wr_addr == w_addr_r)));
  f_write_rxs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.rxs_wr == (commit && rxs_we)) && (!u_ctx.rxs_wr || (u_ctx.wr_addr == w_addr_r)));
  f_write_cong :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.cong_wr == (commit && cong_we)) && (!u_ctx.cong_wr || (u_ctx.wr_addr == w_addr_r)));
  f_write_txs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.txs_wr == (commit && txs_we)) && (!u_ctx.txs_wr || (u_ctx.wr_addr == w_addr_r)));

  f_rx_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rx_wait_r) <= 2);
  f_tx_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(tx_wait_r) <= 1);
  f_host_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(host_wait_r) <= 1);
  f_rr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rr_idle);

  c_rx_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) int'(rx_wait_r) == 2 && u_ctx.rx_go);
  c_tx_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) tx_wait_r == 2'd1 && tx_ready);
  c_host_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) host_wait_r == 2'd1 && host_ready);
  c_fwd_w :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      x1_conn && commit_hist_r[0] && (commit_addr_r[0] == x1_addr));
  c_fwd_wb1 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      x1_conn && commit_hist_r[1] && (commit_addr_r[1] == x1_addr));
  c_fwd_wb2 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      x1_conn && commit_hist_r[2] && (commit_addr_r[2] == x1_addr));
  c_squash :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) w_conn_r && w_squash && tmpl_we);
  c_back_to_back :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      x1_conn && x2_conn_r && w_conn_r && (x1_addr == 0) && (x2_addr_r == 1) && (w_addr_r == 2));

  // Checks for simulation
`ifndef SYNTHESIS
  a_spacing_x2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && x2_conn_r) |-> (x1_addr != x2_addr_r));
  a_spacing_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && w_conn_r) |-> (x1_addr != w_addr_r));
  a_newest_tmpl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && tmpl_known_r[x1_addr]) |-> (x_tmpl[DATA_W-1:0] == tmpl_shadow_r[x1_addr]));
  a_newest_rxs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && rxs_known_r[x1_addr]) |-> (x_rxs[DATA_W-1:0] == rxs_shadow_r[x1_addr]));
  a_newest_cong :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && cong_known_r[x1_addr]) |-> (x_cong[DATA_W-1:0] == cong_shadow_r[x1_addr]));
  a_newest_txs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x1_conn && txs_known_r[x1_addr]) |-> (x_txs[DATA_W-1:0] == txs_shadow_r[x1_addr]));
  a_write_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.tmpl_wr || u_ctx.rxs_wr || u_ctx.cong_wr || u_ctx.txs_wr) |->
      (commit && (u_ctx.wr_addr == w_addr_r)));
  a_write_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      commit |-> ({u_ctx.tmpl_wr, u_ctx.rxs_wr, u_ctx.cong_wr, u_ctx.txs_wr} ==
                  {tmpl_we, rxs_we, cong_we, txs_we}));
  a_rx_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.live_r && u_ctx.rxq_valid && int'(rx_wait_r) == 2) |-> u_ctx.rx_go);
  a_tx_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.rr_req[TX] && tx_wait_r == 2'd1) |-> !host_ready);
  a_host_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.rr_req[HOST] && host_wait_r == 2'd1) |-> !tx_ready);
  a_rr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (u_ctx.rr_req != '0 && !u_ctx.rx_go && !u_ctx.cc_go && !u_ctx.tmr_go) |-> u_ctx.rr_go);
`endif

endmodule

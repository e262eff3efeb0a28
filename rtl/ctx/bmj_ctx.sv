// Context banks and their read-modify-write pipeline
//
// Five ports feed one event per cycle into stages A, R1, R2, F, X1, X2 and W.
// A holds an event whose connection is still in R1 or R2, the banks are read
// in R1 and R2, and F replaces the RAM data, bank by bank, with the newest
// write of the same connection from W or the two write-back cycles before it.
// The computes see the event in X1 and hand back bank writes in W, which we
// drop when the receive checksum failed.
module bmj_ctx
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
#(
    parameter int N_CONN = 8192
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_rx_valid,
    input rx_event_t i_rx_event,
    input logic i_verdict_valid,
    input logic [SLOT_W-1:0] i_verdict_slot,
    input logic i_verdict_ok,
    input logic i_tmr_valid,
    output logic o_tmr_ready,
    input tmr_event_t i_tmr_event,
    input logic i_tx_valid,
    output logic o_tx_ready,
    input tx_event_t i_tx_event,
    input logic i_host_valid,
    output logic o_host_ready,
    input host_event_t i_host_event,
    // Side-engine results of congestion control; unit benches leave them idle
    input logic i_cc_valid = 1'b0,
    output logic o_cc_ready,
    input cc_event_t i_cc_event = '0,
    input logic i_queues_ok,
    input logic i_seg_space_ok,
    output logic o_x_valid,
    output pipe_ev_t o_x_ev,
    output tmpl_t o_x_tmpl,
    output rxs_t o_x_rxs,
    output cong_t o_x_cong,
    output txs_t o_x_txs,
    output logic o_x_stale,
    output logic o_w_squash,
    input logic i_w_tmpl_we,
    input tmpl_t i_w_tmpl,
    input logic i_w_rxs_we,
    input rxs_t i_w_rxs,
    input logic i_w_cong_we,
    input cong_t i_w_cong,
    input logic i_w_txs_we,
    input txs_t i_w_txs
);

  localparam int ADDR_W = width_of(N_CONN);
  localparam int RXQ_COUNT_W = $clog2(N_RX_SLOT + 1);
  localparam int PORT_TX = 0;
  localparam int PORT_HOST = 1;

  typedef logic [ADDR_W-1:0] addr_t;

  // Where an event stands in the pipeline beyond X1
  typedef struct packed {
    logic valid;
    logic has_conn;
    conn_id_t conn;
    ev_kind_e kind;
    logic alloc;
    logic [SLOT_W-1:0] slot;
  } tag_t;


  function automatic pipe_ev_t from_rx(input rx_event_t ev);
    pipe_ev_t p;
    p = '0;
    p.kind = EV_RX;
    p.conn = ev.conn;
    p.inc = ev.inc;
    p.rx = ev;
    return p;
  endfunction

  function automatic pipe_ev_t from_tmr(input tmr_event_t ev);
    pipe_ev_t p;
    p = '0;
    p.kind = EV_TIMER;
    p.conn = ev.conn;
    p.inc = ev.inc;
    p.tmr = ev;
    return p;
  endfunction

  function automatic pipe_ev_t from_tx(input tx_event_t ev);
    pipe_ev_t p;
    p = '0;
    p.kind = EV_TX;
    p.conn = ev.conn;
    p.inc = ev.inc;
    p.tx = ev;
    return p;
  endfunction

  function automatic pipe_ev_t from_host(input host_event_t ev);
    pipe_ev_t p;
    p = '0;
    p.kind = EV_HOST;
    p.conn = ev.conn;
    p.inc = ev.inc;
    p.host = ev;
    return p;
  endfunction

  function automatic pipe_ev_t from_cc(input cc_event_t ev);
    pipe_ev_t p;
    p = '0;
    p.kind = EV_CC;
    p.conn = ev.conn;
    p.inc = ev.inc;
    p.cc = ev.result;
    return p;
  endfunction

  // Listen commands belong to the lookup table, not to a context
  function automatic logic host_has_conn(input opcode_e op);
    return !(op inside {OP_NOP, OP_LISTEN, OP_UNLISTEN});
  endfunction

  // Of the host events, only an abort can put a segment (its RST) on the segment queue
  function automatic logic host_uses_seg(input opcode_e op);
    return op == OP_ABORT;
  endfunction

  function automatic logic same_conn(input logic a_valid, input conn_id_t a_conn,
                                     input logic b_valid, input conn_id_t b_conn);
    return a_valid && b_valid && (a_conn == b_conn);
  endfunction

  // Receive event FIFO
  logic rxq_valid;
  rx_event_t rxq_event;
  logic rxq_ready;
  logic rxq_take;
  logic [RXQ_COUNT_W-1:0] rxq_count;

  bmj_fifo #(
      .WIDTH($bits(rx_event_t)),
      .DEPTH(N_RX_SLOT)
  ) u_rxq (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_rx_valid),
      .o_ready(rxq_ready),
      .i_data (i_rx_event),
      .o_valid(rxq_valid),
      .i_ready(rxq_take),
      .o_data (rxq_event),
      .o_count(rxq_count)
  );

  // Stage registers
  logic live_r;
  logic r1_valid_r;
  logic r1_has_conn_r;
  pipe_ev_t r1_ev_r;
  logic r2_valid_r;
  logic r2_has_conn_r;
  pipe_ev_t r2_ev_r;
  logic f_valid_r;
  logic f_has_conn_r;
  pipe_ev_t f_ev_r;
  logic x1_valid_r;
  logic x1_has_conn_r;
  pipe_ev_t x1_ev_r;
  tmpl_t x1_tmpl_r;
  rxs_t x1_rxs_r;
  cong_t x1_cong_r;
  txs_t x1_txs_r;
  logic x1_stale_r;
  tag_t x2_r;
  tag_t w_r;
  logic w_squash_r;

  // Hazard check at A
  logic rx_conflict;
  logic cc_conflict;
  logic tmr_conflict;
  logic tx_conflict;
  logic host_conflict;

  function automatic logic held(input logic has_conn, input conn_id_t conn);
    return has_conn && (same_conn(r1_valid_r && r1_has_conn_r, r1_ev_r.conn, 1'b1, conn) ||
                        same_conn(r2_valid_r && r2_has_conn_r, r2_ev_r.conn, 1'b1, conn));
  endfunction

  assign rx_conflict   = held(rxq_event.hit, rxq_event.conn);
  assign cc_conflict   = held(1'b1, i_cc_event.conn);
  assign tmr_conflict  = held(1'b1, i_tmr_event.conn);
  assign tx_conflict   = held(1'b1, i_tx_event.conn);
  assign host_conflict = held(host_has_conn(i_host_event.op), i_host_event.conn);

  // Arbiter: receive, congestion results, timer, then TX and host in round
  // robin. A result uses no queue, so it needs no space check.
  logic rx_go;
  logic cc_go;
  logic tmr_go;
  logic rr_go;
  logic [1:0] rr_req;
  logic rr_valid;
  logic [1:0] rr_grant;
  logic rr_idx;

  assign rx_go = live_r && rxq_valid && !rx_conflict;
  // Host events other than aborts pass a full segment queue. Under transmit load
  // that queue sits above its reserve almost every cycle, and gating them on it
  // held OFFLOAD and POST_RECV back for hundreds of cycles each.
  logic host_space_ok;

  assign host_space_ok = i_queues_ok && (i_seg_space_ok || !host_uses_seg(i_host_event.op));
  assign cc_go = live_r && !rx_go && i_cc_valid && !cc_conflict;
  assign tmr_go = live_r && !rx_go && !cc_go && i_tmr_valid && !tmr_conflict && i_queues_ok && i_seg_space_ok;
  assign rr_req[PORT_TX] = live_r && i_tx_valid && !tx_conflict && i_queues_ok && i_seg_space_ok;
  assign rr_req[PORT_HOST] = live_r && i_host_valid && !host_conflict && host_space_ok;
  assign rr_go = !rx_go && !cc_go && !tmr_go && rr_valid;

  bmj_rr_arb #(
      .N(2)
  ) u_rr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req      (rr_req),
      .i_advance  (rr_go),
      .o_valid    (rr_valid),
      .o_grant    (rr_grant),
      .o_grant_idx(rr_idx)
  );

  assign rxq_take = rx_go;
  assign o_cc_ready = cc_go;
  assign o_tmr_ready = tmr_go;
  assign o_tx_ready = rr_go && rr_grant[PORT_TX];
  assign o_host_ready = rr_go && rr_grant[PORT_HOST];

  logic a_valid;
  logic a_has_conn;
  pipe_ev_t a_ev;

  always_comb begin
    a_valid = 1'b1;
    a_has_conn = 1'b1;
    a_ev = from_host(i_host_event);
    if (rx_go) begin
      a_has_conn = rxq_event.hit;
      a_ev = from_rx(rxq_event);
    end else if (cc_go) begin
      a_ev = from_cc(i_cc_event);
    end else if (tmr_go) begin
      a_ev = from_tmr(i_tmr_event);
    end else if (rr_go && rr_idx == 1'(PORT_TX)) begin
      a_ev = from_tx(i_tx_event);
    end else begin
      a_valid = rr_go;
      a_has_conn = host_has_conn(i_host_event.op);
    end
  end

  // Bank RAMs, read in R1 with data in F
  logic  w_write;
  logic  tmpl_wr;
  logic  rxs_wr;
  logic  cong_wr;
  logic  txs_wr;
  addr_t rd_addr;
  addr_t wr_addr;
  tmpl_t ram_tmpl;
  rxs_t  ram_rxs;
  cong_t ram_cong;
  txs_t  ram_txs;

  assign rd_addr = addr_t'(r1_ev_r.conn);
  assign wr_addr = addr_t'(w_r.conn);
  assign w_write = w_r.valid && w_r.has_conn && !w_squash_r;
  assign tmpl_wr = w_write && i_w_tmpl_we;
  assign rxs_wr  = w_write && i_w_rxs_we;
  assign cong_wr = w_write && i_w_cong_we;
  assign txs_wr  = w_write && i_w_txs_we;

  bmj_ram_1r1w #(
      .WIDTH(TMPL_W),
      .DEPTH(N_CONN)
  ) u_tmpl (
      .i_clk    (i_clk),
      .i_wr_en  (tmpl_wr),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_w_tmpl),
      .i_rd_en  (r1_valid_r),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_tmpl)
  );

  bmj_ram_1r1w #(
      .WIDTH(RXS_W),
      .DEPTH(N_CONN)
  ) u_rxs (
      .i_clk    (i_clk),
      .i_wr_en  (rxs_wr),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_w_rxs),
      .i_rd_en  (r1_valid_r),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_rxs)
  );

  bmj_ram_1r1w #(
      .WIDTH(CONG_W),
      .DEPTH(N_CONN)
  ) u_cong (
      .i_clk    (i_clk),
      .i_wr_en  (cong_wr),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_w_cong),
      .i_rd_en  (r1_valid_r),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_cong)
  );

  bmj_ram_1r1w #(
      .WIDTH(TXS_W),
      .DEPTH(N_CONN)
  ) u_txs (
      .i_clk    (i_clk),
      .i_wr_en  (txs_wr),
      .i_wr_addr(wr_addr),
      .i_wr_data(i_w_txs),
      .i_rd_en  (r1_valid_r),
      .i_rd_addr(rd_addr),
      .o_rd_data(ram_txs)
  );

  // Forwarding at F, newest first: W, then one and two cycles after W
  tmpl_t f_tmpl;
  rxs_t  f_rxs;
  cong_t f_cong;
  txs_t  f_txs;
  logic  f_alloc;
  logic  f_stale;

  bmj_ctx_fwd u_fwd (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_w_conn    (w_r.conn),
      .i_tmpl_wr   (tmpl_wr),
      .i_rxs_wr    (rxs_wr),
      .i_cong_wr   (cong_wr),
      .i_txs_wr    (txs_wr),
      .i_w_tmpl    (i_w_tmpl),
      .i_w_rxs     (i_w_rxs),
      .i_w_cong    (i_w_cong),
      .i_w_txs     (i_w_txs),
      .i_f_valid   (f_valid_r),
      .i_f_has_conn(f_has_conn_r),
      .i_f_conn    (f_ev_r.conn),
      .i_ram_tmpl  (ram_tmpl),
      .i_ram_rxs   (ram_rxs),
      .i_ram_cong  (ram_cong),
      .i_ram_txs   (ram_txs),
      .o_f_tmpl    (f_tmpl),
      .o_f_rxs     (f_rxs),
      .o_f_cong    (f_cong),
      .o_f_txs     (f_txs)
  );

  // Staleness against the forwarded template
  assign f_alloc = (f_ev_r.kind == EV_HOST) && f_ev_r.host.alloc;
  assign f_stale = !f_has_conn_r || (((f_ev_r.inc != f_tmpl.inc) || !f_tmpl.in_use) && !f_alloc);

  // Checksum verdict per frame slot, read in X2 for the squash in W
  logic [N_RX_SLOT-1:0] verdict_ok_r;
  logic squash_nxt;

  always_ff @(posedge i_clk) begin
    if (i_verdict_valid) begin
      verdict_ok_r[i_verdict_slot] <= i_verdict_ok;
    end
  end

  assign squash_nxt = x2_r.valid && (x2_r.kind == EV_RX) && !verdict_ok_r[x2_r.slot];

  // Segment against the forwarded banks, so that the receive compute starts
  // X1 from registers
  rx_pre_t f_pre_bank;

  assign f_pre_bank = rx_pre_bank(f_ev_r.pre, f_ev_r.rx.seg, f_tmpl, f_rxs, f_txs);

  // Pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r <= 1'b0;
      r1_valid_r <= 1'b0;
      r2_valid_r <= 1'b0;
      f_valid_r <= 1'b0;
      x1_valid_r <= 1'b0;
      x2_r.valid <= 1'b0;
      x2_r.has_conn <= 1'b0;
      w_r.valid <= 1'b0;
      w_r.has_conn <= 1'b0;
      w_squash_r <= 1'b0;
    end else begin
      live_r <= 1'b1;
      r1_valid_r <= a_valid;
      r2_valid_r <= r1_valid_r;
      f_valid_r <= r2_valid_r;
      x1_valid_r <= f_valid_r;
      x2_r.valid <= x1_valid_r;
      x2_r.has_conn <= x1_valid_r && x1_has_conn_r;
      w_r.valid <= x2_r.valid;
      w_r.has_conn <= x2_r.has_conn;
      w_squash_r <= squash_nxt;
    end
  end

  // Pipeline data
  always_ff @(posedge i_clk) begin
    r1_has_conn_r <= a_has_conn;
    r1_ev_r <= a_ev;
    r2_has_conn_r <= r1_has_conn_r;
    r2_ev_r <= r1_ev_r;
    f_has_conn_r <= r2_has_conn_r && r2_valid_r;
    f_ev_r <= r2_ev_r;
    f_ev_r.pre <= rx_pre_of(r2_ev_r.rx.seg);
    x1_has_conn_r <= f_has_conn_r;
    x1_ev_r <= f_ev_r;
    x1_ev_r.pre <= f_pre_bank;
    x1_tmpl_r <= f_tmpl;
    x1_rxs_r <= f_rxs;
    x1_cong_r <= f_cong;
    x1_txs_r <= f_txs;
    x1_stale_r <= f_stale;
    x2_r.conn <= x1_ev_r.conn;
    x2_r.kind <= x1_ev_r.kind;
    x2_r.alloc <= (x1_ev_r.kind == EV_HOST) && x1_ev_r.host.alloc;
    x2_r.slot <= x1_ev_r.rx.seg.slot;
    w_r.conn <= x2_r.conn;
    w_r.kind <= x2_r.kind;
    w_r.alloc <= x2_r.alloc;
    w_r.slot <= x2_r.slot;
  end

  // Outputs
  assign o_x_valid = x1_valid_r;
  assign o_x_ev = x1_ev_r;
  assign o_x_tmpl = x1_tmpl_r;
  assign o_x_rxs = x1_rxs_r;
  assign o_x_cong = x1_cong_r;
  assign o_x_txs = x1_txs_r;
  assign o_x_stale = x1_stale_r;
  assign o_w_squash = w_r.valid && w_squash_r;

  // Checks
`ifndef SYNTHESIS
  logic [N_RX_SLOT-1:0] verdict_known_r;
  logic x1_conn;
  logic x2_conn;
  logic w_conn;
  logic f_conn;
  logic r2_conn;
  logic r1_conn;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      verdict_known_r <= '0;
    end else begin
      if (w_r.valid && w_r.kind == EV_RX) begin
        verdict_known_r[w_r.slot] <= 1'b0;
      end
      if (i_verdict_valid) begin
        verdict_known_r[i_verdict_slot] <= 1'b1;
      end
    end
  end

  assign r1_conn = r1_valid_r && r1_has_conn_r;
  assign r2_conn = r2_valid_r && r2_has_conn_r;
  assign f_conn  = f_valid_r && f_has_conn_r;
  assign x1_conn = x1_valid_r && x1_has_conn_r;
  assign x2_conn = x2_r.valid && x2_r.has_conn;
  assign w_conn  = w_r.valid && w_r.has_conn;

  a_rxq_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_valid |-> rxq_ready);
  a_rxq_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(rxq_count) <= N_RX_SLOT);
  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {rxq_take, o_tmr_ready, o_tx_ready, o_host_ready}
  ));
  a_tmr_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tmr_valid && !o_tmr_ready) |=> (i_tmr_valid && $stable(
      i_tmr_event
  )));
  a_cc_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cc_valid && !o_cc_ready) |=> (i_cc_valid && $stable(
      i_cc_event
  )));
  a_tx_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tx_valid && !o_tx_ready) |=> (i_tx_valid && $stable(
      i_tx_event
  )));
  a_host_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_host_valid && !o_host_ready) |=> (i_host_valid && $stable(
      i_host_event
  )));
  a_queues_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tmr_ready || o_tx_ready || o_host_ready) |-> i_queues_ok);
  a_seg_gate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_tmr_ready || o_tx_ready || (o_host_ready && i_host_event.op == OP_ABORT)) |->
      i_seg_space_ok);

  // Two events of one connection are at least three cycles apart
  a_spacing_r1 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_conn(
      r1_conn, r1_ev_r.conn, r2_conn, r2_ev_r.conn
  ) && !same_conn(
      r1_conn, r1_ev_r.conn, f_conn, f_ev_r.conn
  ));
  a_spacing_r2 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_conn(
      r2_conn, r2_ev_r.conn, f_conn, f_ev_r.conn
  ) && !same_conn(
      r2_conn, r2_ev_r.conn, x1_conn, x1_ev_r.conn
  ));
  a_spacing_f :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_conn(
      f_conn, f_ev_r.conn, x1_conn, x1_ev_r.conn
  ) && !same_conn(
      f_conn, f_ev_r.conn, x2_conn, x2_r.conn
  ));
  a_spacing_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !same_conn(
      x1_conn, x1_ev_r.conn, x2_conn, x2_r.conn
  ) && !same_conn(
      x1_conn, x1_ev_r.conn, w_conn, w_r.conn
  ) && !same_conn(
      x2_conn, x2_r.conn, w_conn, w_r.conn
  ));

  // Bank writes come only in W of an event with a connection
  a_tmpl_we_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_tmpl_we |-> w_conn);
  a_rxs_we_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_rxs_we |-> w_conn);
  a_cong_we_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_cong_we |-> w_conn);
  a_txs_we_at_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_w_txs_we |-> w_conn);
  a_no_write_on_squash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_w_squash |-> !(tmpl_wr || rxs_wr || cong_wr || txs_wr));
  a_alloc_writes_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_conn && w_r.alloc) |-> (tmpl_wr && rxs_wr && cong_wr && txs_wr));

  // Every receive event finds its checksum verdict
  a_verdict_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (x2_r.valid && x2_r.kind == EV_RX) |-> verdict_known_r[x2_r.slot]);

  // One writer per bank
  // Each bank has one write port, driven by its owning compute for the one
  // event in W. An event of an old incarnation is not the connection's path
  // and must not write, and only the allocating write moves the incarnation.
  logic x2_live_r;
  logic w_live_r;
  inc_t x2_read_inc_r;
  inc_t w_read_inc_r;

  always_ff @(posedge i_clk) begin
    x2_live_r <= !x1_stale_r;
    w_live_r <= x2_live_r;
    x2_read_inc_r <= x1_tmpl_r.inc;
    w_read_inc_r <= x2_read_inc_r;
  end

  a_tmpl_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tmpl_wr |-> w_live_r);
  a_rxs_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rxs_wr |-> w_live_r);
  a_cong_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cong_wr |-> w_live_r);
  a_txs_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) txs_wr |-> w_live_r);
  a_inc_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tmpl_wr && !w_r.alloc) |-> (i_w_tmpl.inc == w_read_inc_r));
  a_inc_bumped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (tmpl_wr && w_r.alloc) |-> (i_w_tmpl.inc != w_read_inc_r));
  a_result_cong_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (w_conn && w_r.kind == EV_CC) |-> !(tmpl_wr || rxs_wr || txs_wr));

  f_tmpl_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !tmpl_wr || w_live_r);
  f_rxs_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rxs_wr || w_live_r);
  f_cong_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cong_wr || w_live_r);
  f_txs_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !txs_wr || w_live_r);
  f_inc_writer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !tmpl_wr || ((i_w_tmpl.inc == w_read_inc_r) != w_r.alloc));
  f_result_cong_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(w_conn && w_r.kind == EV_CC) || !(tmpl_wr || rxs_wr || txs_wr));
`endif

endmodule

// Testbench for bmj_rx_place with DMA write and frame buffer models
module tb_rx_place
  import bmj_pkg::*;
#(
    parameter int N_CONN = 64,
    parameter int N_RING = 8
);

  // NC connections take the random traffic, and the ND after them the
  // directed cases of the STATE entry with value 0 = 3 and of barriers on a
  // held queue pair. The last one always uses the next queue pair.
  localparam int NC = 4;
  localparam int ND = 9;
  localparam int NT = NC + ND;
  localparam int QP = 5;
  localparam int OTHER = NT - 1;
  localparam logic [31:0] STATE_CLOSED = 32'd2;
  localparam logic [31:0] STATE_ESTABLISHED = 32'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  int unsigned n_segs;
  int unsigned max_cycles;
  int unsigned err_on;
  int unsigned hold_on;

  initial begin
    if (!$value$plusargs("hold=%d", hold_on)) hold_on = 0;
    if (!$value$plusargs("segs=%d", n_segs)) n_segs = 2000;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 300000;
    if (!$value$plusargs("err=%d", err_on)) err_on = 0;
  end

  logic init_done;
  logic place_valid;
  place_cmd_t place;
  logic rxbuf_valid;
  rxbuf_post_t rxbuf;
  logic space_ok;
  logic offer_valid;
  logic offer_ready;
  rxbuf_offer_t offer;
  logic offer_resp_valid;
  status_e offer_status;
  logic wr_valid;
  logic wr_ready;
  dma_wr_req_t wr_req;
  logic wrr_valid;
  dma_wr_resp_t wrr;
  logic src_valid;
  logic [7:0] src_user;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic barrier_valid;
  barrier_req_t barrier;
  logic barrier_ack;
  logic barrier_owed;
  logic drained_valid;
  logic drained_ready;
  conn_id_t drained_conn;
  logic close_valid;
  close_report_t close;
  logic id_free_valid;
  logic [width_of(N_CONN)-1:0] id_free;
  logic [LARGE_N_QP-1:0] qp_full;

  bmj_rx_place #(
      .N_CONN(N_CONN),
      .N_RING(N_RING)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_init_done    (init_done),
      .i_place_valid  (place_valid),
      .i_place        (place),
      .i_rxbuf_valid  (rxbuf_valid),
      .i_rxbuf        (rxbuf),
      .o_space_ok     (space_ok),
      .i_offer_valid  (offer_valid),
      .o_offer_ready  (offer_ready),
      .i_offer        (offer),
      .o_offer_resp_valid(offer_resp_valid),
      .o_offer_status (offer_status),
      .o_wr_valid     (wr_valid),
      .i_wr_ready     (wr_ready),
      .o_wr_req       (wr_req),
      .i_wrr_valid    (wrr_valid),
      .i_wrr          (wrr),
      .i_src_valid    (src_valid),
      .i_src_user     (src_user),
      .o_free_valid   (free_valid),
      .o_free_slot    (free_slot),
      .o_cpl_valid    (cpl_valid),
      .i_cpl_ready    (cpl_ready),
      .o_cpl          (cpl),
      .i_qp_full      (qp_full),
      .i_barrier_valid(barrier_valid),
      .i_barrier      (barrier),
      .o_barrier_ack  (barrier_ack),
      .o_barrier_owed (barrier_owed),
      .i_close_valid  (close_valid),
      .i_close        (close),
      .i_drained_valid(drained_valid),
      .o_drained_ready(drained_ready),
      .i_drained_conn (drained_conn),
      .o_id_free_valid(id_free_valid),
      .o_id_free      (id_free)
  );

  int unsigned cycle;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $display("TEST FAILED");
    $fatal(1, msg);
  endfunction

  function automatic logic [7:0] stream_byte(input int c, input logic [31:0] seq);
    logic [31:0] x;
    x = (seq ^ (32'(c) << 24)) * 32'h9E37_79B1;
    return x[23:16];
  endfunction

  // With +hold=1, odd connections use the next queue pair
  function automatic qp_id_t qp_of(input int c);
    if (c == OTHER) return QP_W'(QP + 1);
    return QP_W'((hold_on != 0) ? QP + c % 2 : QP);
  endfunction

  // Held queue pair: QP is reported full for a stretch of the run. After a
  // grace for completions taken before the flag, none of QP may come out,
  // and the other queue pair must keep completing.
  localparam int HOLD_GRACE = 16;
  int unsigned hold_since;
  int unsigned held_cpls;
  int unsigned other_cpls;

  always @(posedge clk) begin
    if (cpl_valid && cpl_ready && qp_full[QP] && (cycle - hold_since > HOLD_GRACE)) begin
      if (cpl.qp == QP_W'(QP)) held_cpls++;
      else other_cpls++;
    end
  end

  // Connection model
  typedef struct {
    longint unsigned addr;
    logic [31:0] start;
    logic [31:0] len;
  } buf_t;

  buf_t bufs[NT][$];
  int unsigned posted[NT];
  int unsigned done_reported[NT];
  int unsigned conn_id[NT];
  inc_t conn_inc[NT];
  logic [31:0] posted_edge[NT];
  logic [31:0] rcv_nxt[NT];
  logic [31:0] edge_reported[NT];
  bit got[NT][logic [31:0]];
  int unsigned refusals_seen;
  int unsigned unknown_seen;
  int unsigned aborts_expected[NT];
  int unsigned aborts_seen[NT];
  int unsigned cpl_count;
  int unsigned err_cpl_count;
  int unsigned err_responses[NT];
  int unsigned err_reports[NT];
  longint unsigned host_ptr;

  // FIN model: a FIN is placed at fin_at once every byte below it is placed
  // in order, and its STATE entry must follow the RECV entry that reaches it
  bit fin_sent[NT];
  bit fin_reported[NT];
  logic [31:0] fin_at[NT];
  logic [31:0] placed_top[NT];
  bit bar_done[NT];
  int unsigned fin_count;

  // Barrier model: a barrier that leaves reports owed is handed the closing
  // report, as bmj_conn does once every unit has acknowledged. That report
  // comes after every other entry of the connection, and the ID is freed
  // only once it has been taken, or once the last owed entry has when the
  // report owes the host no entry. At one barrier in three, bmj_tx_build
  // owes ABORTED send entries as well: the report is handed over then too,
  // and the closing entry and the ID wait for tx_build's drained notice,
  // which comes before or after the hand-over.
  bit bar_started[NT];
  bit bar_owed[NT];
  bit sends_owed[NT];
  bit drained[NT];
  int unsigned drains_sent;
  bit close_handed[NT];
  bit close_report[NT];
  status_e close_status[NT];
  bit closed_reported[NT];
  bit id_freed[NT];
  int unsigned closes_handed;
  int unsigned ids_freed;

  // Established model: once a post with established reaches a live ring of
  // its incarnation, exactly one STATE entry with value 0 = 3 and the posted
  // options comes out, ahead of every other entry of that connection
  bit est_sent[NT];
  bit est_reported[NT];
  logic [31:0] est_options[NT];
  int unsigned est_count;

  // Frame slots
  bit slot_busy[N_RX_SLOT];
  int slot_conn[N_RX_SLOT];
  logic [31:0] slot_seq[N_RX_SLOT];
  int unsigned slot_off[N_RX_SLOT];
  int unsigned slot_reads[N_RX_SLOT];

  // Host image and write responses
  logic [7:0] hmem[longint unsigned];
  bit responded[longint unsigned];

  function automatic int find_conn(input conn_id_t c);
    for (int i = 0; i < NT; i++) if (conn_id[i] == c) return i;
    return -1;
  endfunction

  // DMA write model: copies at acceptance, reports each source read done in
  // issue order, then answers in issue order no earlier than the source event
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned slot;
    int conn;
    int unsigned src_due;
    int unsigned due;
    bit err;
    logic [7:0] user;
  } wr_t;

  wr_t wq[$];
  wr_t srcq[$];
  int unsigned last_src_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ready  <= 1'b0;
      wrr_valid <= 1'b0;
      src_valid <= 1'b0;
      wq.delete();
      srcq.delete();
      last_src_due = 0;
    end else begin
      wrr_valid <= 1'b0;
      src_valid <= 1'b0;
      if (wr_valid && wr_ready) begin
        wr_t w;
        int  c;
        int  s;
        if (wr_req.len == 0) fail("zero-length write");
        if (wr_req.src_inline) fail("inline write from placement");
        s = wr_req.fb_slot;
        if (!slot_busy[s]) fail("write from a free frame slot");
        c = slot_conn[s];
        if ((wr_req.fb_off < slot_off[s]) || (wr_req.fb_off + wr_req.len > 2048)) begin
          fail("frame offset outside the segment");
        end
        for (int i = 0; i < int'(wr_req.len); i++) begin
          logic [31:0] seq;
          longint unsigned a;
          bit mapped;
          seq = slot_seq[s] + (wr_req.fb_off - slot_off[s]) + i;
          a = wr_req.addr + i;
          mapped = 1'b0;
          foreach (bufs[c][k]) begin
            if ((a >= bufs[c][k].addr) && (a < bufs[c][k].addr + bufs[c][k].len)) begin
              mapped = 1'b1;
              if (bufs[c][k].start + 32'(a - bufs[c][k].addr) != seq) begin
                fail($sformatf("byte of sequence %0d placed at the wrong offset", seq));
              end
            end
          end
          if (!mapped) fail($sformatf("write to %h outside every posted buffer", a));
          hmem[a] = stream_byte(c, seq);
        end
        if ($test$plusargs("trace"))
          $display(
              "%0d write slot %0d conn %0d seq %0d len %0d user %h",
              cycle,
              s,
              c,
              slot_seq[s] + (wr_req.fb_off - slot_off[s]),
              wr_req.len,
              wr_req.user
          );
        w.addr = wr_req.addr;
        w.len  = wr_req.len;
        w.slot = s;
        w.conn = c;
        w.src_due = cycle + 3 + $urandom % 12;
        if (w.src_due <= last_src_due) w.src_due = last_src_due + 1;
        last_src_due = w.src_due;
        w.due  = w.src_due + 1 + $urandom % 60;
        w.err  = (err_on != 0) && ($urandom % 50 == 0);
        w.user = wr_req.user;
        slot_reads[s]++;
        wq.push_back(w);
        srcq.push_back(w);
      end
      if ((srcq.size() != 0) && (srcq[0].src_due <= cycle)) begin
        wr_t w;
        w = srcq.pop_front();
        slot_reads[w.slot]--;
        src_valid <= 1'b1;
        src_user <= w.user;
      end
      wr_ready <= ($urandom % 100 < 70);
      if ((wq.size() != 0) && (wq[0].due <= cycle) && ($urandom % 4 != 0)) begin
        wr_t w;
        w = wq.pop_front();
        for (int i = 0; i < int'(w.len); i++) responded[w.addr+i] = 1'b1;
        wrr_valid <= 1'b1;
        wrr.err   <= w.err;
        if (w.err) err_responses[w.conn]++;
        wrr.user <= w.user;
      end
    end
  end

  // Frees and completions
  bit bar_wait;
  int bar_conn;
  bit bar_acked;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (free_valid) begin
        if (!slot_busy[free_slot]) fail("slot freed twice");
        if (slot_reads[free_slot] != 0) fail("slot freed before its source reads");
        slot_busy[free_slot] = 1'b0;
      end
      if (barrier_ack) begin
        if (!bar_wait || bar_acked) fail("barrier ack without a barrier");
        // Buffers left in the ring are always reported, so they leave a report owed
        if (!barrier_owed && (aborts_expected[bar_conn] != 0)) begin
          fail("barrier acknowledged with buffers left and no report owed");
        end
        bar_owed[bar_conn] = barrier_owed;
        bar_acked = 1'b1;
      end else if (barrier_owed) begin
        fail("owed reports signalled without an ack");
      end
      if (id_free_valid) begin
        int c;
        c = find_conn(conn_id_t'(id_free));
        if (c < 0) fail("ID freed that no connection holds");
        if (!close_handed[c]) fail("ID freed without a closing report handed over");
        if (id_freed[c]) fail("ID freed twice");
        if (close_report[c] && !closed_reported[c]) fail("ID freed before its closing STATE entry was taken");
        if (sends_owed[c] && !drained[c]) fail("ID freed ahead of tx_build's drained notice");
        if ((est_sent[c] && !est_reported[c]) || (fin_sent[c] && !fin_reported[c]) ||
            ((aborts_expected[c] != 0) && (aborts_seen[c] == 0)) || (edge_reported[c] != rcv_nxt[c])) begin
          fail("ID freed while its connection still owed reports");
        end
        id_freed[c] = 1'b1;
        ids_freed++;
      end
      if (cpl_valid && cpl_ready) begin
        int c;
        c = find_conn(cpl.conn);
        cpl_count++;
        if (cpl.cookie != 0) fail("completion cookie not 0");
        if ((c >= 0) && closed_reported[c] && (cpl.inc == conn_inc[c])) begin
          fail("entry of a connection after its closing STATE entry");
        end
        if (cpl.kind == CQ_CMD) begin
          fail("command completion from placement");
        end else if ((cpl.kind == CQ_STATE) && (cpl.value0 == STATE_CLOSED)) begin
          if (c < 0) fail("closing STATE entry for an unknown connection");
          if (cpl.inc != conn_inc[c]) fail("closing STATE entry incarnation");
          if (cpl.qp != qp_of(c)) fail("closing STATE entry queue pair");
          if (!close_handed[c] || !close_report[c]) fail("closing STATE entry that was not handed over");
          if (closed_reported[c]) fail("closing STATE entry twice");
          if ((cpl.status != close_status[c]) || (cpl.value1 != 0)) begin
            fail($sformatf("closing STATE entry status 0x%02x value 1 %0d, handed 0x%02x", cpl.status,
                           cpl.value1, close_status[c]));
          end
          if (est_sent[c] && !est_reported[c]) fail("closing STATE entry ahead of the STATE entry with value 0 = 3");
          if (fin_sent[c] && !fin_reported[c]) fail("closing STATE entry ahead of the FIN's STATE entry");
          if ((aborts_expected[c] != 0) && (aborts_seen[c] == 0)) fail("closing STATE entry ahead of the ABORTED entry");
          if (edge_reported[c] != rcv_nxt[c]) fail("closing STATE entry ahead of the RECV entry of its data");
          if (sends_owed[c] && !drained[c]) fail("closing STATE entry ahead of tx_build's drained notice");
          closed_reported[c] = 1'b1;
        end else if (cpl.kind == CQ_STATE) begin
          if (c < 0) fail("STATE entry for an unknown connection");
          if (cpl.inc != conn_inc[c]) fail("STATE entry incarnation");
          if (cpl.qp != qp_of(c)) fail("STATE entry queue pair");
          if ((cpl.status == ST_OK) && (cpl.value0 == STATE_ESTABLISHED)) begin
            if (!est_sent[c]) fail("STATE entry with value 0 = 3 without an established post");
            if (est_reported[c]) fail("STATE entry with value 0 = 3 twice");
            // Value 1 carries only the option fields of the specification
            if (cpl.value1 != (est_options[c] & 32'hFFFF_FF1C)) begin
              fail($sformatf("options 0x%08x reported, 0x%08x posted", cpl.value1, est_options[c]));
            end
            est_reported[c] = 1'b1;
            est_count++;
          end else begin
            if ((cpl.status != ST_OK) || (cpl.value0 != 1) || (cpl.value1 != 0)) begin
              fail($sformatf("STATE entry status 0x%02x values %0d %0d, expected a peer close",
                             cpl.status, cpl.value0, cpl.value1));
            end
            if (est_sent[c] && !est_reported[c]) begin
              fail("FIN's STATE entry ahead of the STATE entry with value 0 = 3");
            end
            if (!fin_sent[c]) fail("peer close reported without a FIN");
            if (fin_reported[c]) fail("FIN reported twice");
            if (edge_reported[c] != fin_at[c]) begin
              fail($sformatf("FIN at %0d reported while the RECV edge is at %0d", fin_at[c],
                             edge_reported[c]));
            end
            fin_reported[c] = 1'b1;
          end
        end else begin
          if (cpl.kind != CQ_RECV) fail("unexpected completion kind");
          if (c < 0) fail("completion for an unknown connection");
          if (cpl.inc != conn_inc[c]) fail("completion incarnation");
          if (cpl.qp != qp_of(c)) fail("completion queue pair");
          if (est_sent[c] && !est_reported[c]) begin
            fail("RECV entry ahead of the STATE entry with value 0 = 3");
          end
          if ((cpl.status != ST_ABORTED) && fin_reported[c]) begin
            fail("RECV entry after the FIN's STATE entry");
          end
          if (cpl.status == ST_ABORTED) begin
            if (fin_sent[c] && !fin_reported[c]) fail("ABORTED entry ahead of the FIN's STATE entry");
            if (!bar_started[c]) fail("abort outside a barrier");
            // value 1 stays cumulative: every buffer ever filled is done once this is written
            if (aborts_expected[c] == 0) fail("abort report with no buffer outstanding");
            if (cpl.value1 != posted[c]) begin
              fail($sformatf("abort report counts %0d buffers, %0d were posted", cpl.value1, posted[c]));
            end
            aborts_seen[c]++;
          end else begin
            int unsigned expect_done;
            logic [31:0] e;
            e = cpl.value0;
            if (cpl.status == ST_DMA_ERROR) begin
              err_reports[c]++;
              if (err_reports[c] > err_responses[c]) begin
                fail("DMA error reported without an error response");
              end
              err_cpl_count++;
            end else if (cpl.status != ST_OK) begin
              fail("unexpected receive status");
            end
            if (seq_lt(e, edge_reported[c])) fail("in-order edge went back");
            if (seq_lt(rcv_nxt[c], e)) fail("edge beyond the placed data");
            // Every byte below the edge has its write response
            foreach (bufs[c][k]) begin
              for (
                  logic [31:0] s = bufs[c][k].start;
                  seq_lt(s, bufs[c][k].start + bufs[c][k].len) && seq_lt(s, e);
                  s++
              ) begin
                logic [31:0] off;
                off = s - bufs[c][k].start;
                if (!responded[bufs[c][k].addr+off]) begin
                  fail($sformatf(
                       "edge %0d reported before the write of %0d (buffer %0d start %0d len %0d, written %0d, got %0d)",
                       e,
                       s,
                       k,
                       bufs[c][k].start,
                       bufs[c][k].len,
                       hmem.exists(
                           bufs[c][k].addr + off
                       ),
                       got[c].exists(
                           s
                       )
                       ));
                end
              end
            end
            expect_done = 0;
            foreach (bufs[c][k]) begin
              if (seq_le(bufs[c][k].start + bufs[c][k].len, e)) expect_done++;
            end
            if (cpl.value1 != expect_done) begin
              fail($sformatf("buffers done %0d, expected %0d", cpl.value1, expect_done));
            end
            edge_reported[c] = e;
            done_reported[c] = cpl.value1;
          end
        end
      end
    end
  end

  always @(posedge clk) cpl_ready <= ($urandom % 100 < 40);

  // Hand-over a few cycles after an ack that left reports or sends owed, with
  // a random closing status or none. The drained notice comes up to 200
  // cycles after the ack, when the placement has room for it.
  typedef struct {
    int at;
    int c;
  } drain_t;

  int hand_at;
  drain_t drain_q[$];

  always @(posedge clk) begin
    close_valid <= 1'b0;
    drained_valid <= 1'b0;
    if (!rst_n) begin
      hand_at = -1;
      drain_q.delete();
    end else begin
      if (barrier_ack) sends_owed[bar_conn] = ($urandom % 3 == 0);
      if (barrier_ack && (barrier_owed || sends_owed[bar_conn])) begin
        hand_at = int'(cycle) + $urandom % 30;
      end
      if (barrier_ack && sends_owed[bar_conn]) begin
        drain_q.push_back('{int'(cycle) + $urandom % 200, bar_conn});
        drain_q.sort() with (item.at);
      end
      if ((hand_at >= 0) && (int'(cycle) >= hand_at)) begin
        int pick;
        pick = $urandom % 4;
        close_report[bar_conn] = (pick != 0);
        close_status[bar_conn] = (pick == 1) ? ST_RESET : (pick == 2) ? ST_TIMEOUT : ST_OK;
        close_handed[bar_conn] = 1'b1;
        closes_handed++;
        close.report <= close_report[bar_conn];
        close.sends <= sends_owed[bar_conn];
        close.status <= close_status[bar_conn];
        close_valid <= 1'b1;
        hand_at = -1;
      end
      if ((drain_q.size() != 0) && (int'(cycle) >= drain_q[0].at) && drained_ready &&
          !drained_valid) begin
        drain_t d;
        d = drain_q.pop_front();
        drained[d.c] = 1'b1;
        drains_sent++;
        drained_conn <= conn_id_t'(conn_id[d.c]);
        drained_valid <= 1'b1;
      end
    end
  end

  // Stimulus
  task automatic send_rxbuf(input bit init, input int c, input longint unsigned addr,
                            input int unsigned len, input logic [31:0] start,
                            input bit established = 1'b0, input logic [31:0] options = '0,
                            input bit stale = 1'b0);
    @(negedge clk);
    while (!space_ok) @(negedge clk);
    rxbuf.init <= init;
    rxbuf.established <= established;
    rxbuf.conn <= conn_id_t'(conn_id[c]);
    rxbuf.inc <= conn_inc[c] + inc_t'(stale);
    rxbuf.qp <= qp_of(c);
    rxbuf.addr <= addr;
    rxbuf.len <= len;
    rxbuf.seq_start <= start;
    rxbuf.options <= options;
    rxbuf_valid <= 1'b1;
    @(posedge clk);
    rxbuf_valid <= 1'b0;
  endtask

  // A post that hands the ring its STATE entry with value 0 = 3. A stale one
  // carries the next incarnation and must be dropped.
  task automatic send_established(input int c, input bit init, input logic [31:0] options,
                                  input bit stale = 1'b0);
    if (!stale) begin
      est_sent[c] = 1'b1;
      est_reported[c] = 1'b0;
      est_options[c] = options;
    end
    send_rxbuf(init, c, 0, 0, posted_edge[c], 1'b1, options, stale);
  endtask

  task automatic wait_established(input int c, input int unsigned limit = 2000);
    int unsigned waited;
    waited = 0;
    while (!est_reported[c]) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail($sformatf("STATE entry with value 0 = 3 of connection %0d not taken", c));
    end
  endtask

  // Offers a buffer as dispatch does and returns the answer
  task automatic offer_buf(input int c, input inc_t inc, output status_e status);
    int unsigned waited;
    @(negedge clk);
    offer.conn  <= conn_id_t'(conn_id[c]);
    offer.inc   <= inc;
    offer_valid <= 1'b1;
    @(posedge clk);
    while (!offer_ready) @(posedge clk);
    @(negedge clk);
    offer_valid <= 1'b0;
    // A taken offer can still wait in its register behind edges, barriers,
    // completions and fills, which come first
    waited = 0;
    while (!offer_resp_valid) begin
      @(posedge clk);
      #0.1;
      waited++;
      if (waited > 100) fail("offer never answered");
    end
    status = offer_status;
  endtask

  // Offers stale incarnations of connections 0 and 1 in turn, each in the
  // cycle after the one before it was taken, and expects every one taken in
  // its first cycle and refused
  task automatic offer_burst(input int count);
    int taken;
    int answered;
    int waited;
    repeat (20) @(posedge clk);
    taken = 0;
    answered = 0;
    waited = 0;
    while (answered < count) begin
      @(negedge clk);
      if (offer_resp_valid) begin
        if (offer_status != ST_UNKNOWN_CONN) fail("offer in a burst not refused");
        answered++;
      end
      offer_valid <= (taken < count);
      offer.conn  <= conn_id_t'(conn_id[taken%2]);
      offer.inc   <= conn_inc[taken%2] + 1'b1;
      if (taken < count) begin
        if (!offer_ready) fail($sformatf("offer %0d of a burst not taken in its first cycle", taken));
        taken++;
      end
      waited++;
      if (waited > count + 10) fail("offer burst not answered");
    end
    offer_valid <= 1'b0;
  endtask

  task automatic post(input int c, input int unsigned len);
    buf_t b;
    status_e status;
    offer_buf(c, conn_inc[c], status);
    if (status != ST_OK) fail($sformatf("offer refused with 0x%02x while the ring had room", status));
    b.addr = host_ptr + $urandom % 64;
    b.start = posted_edge[c];
    b.len = len;
    host_ptr = b.addr + len + $urandom % 200;
    send_rxbuf(1'b0, c, b.addr, len, b.start);
    bufs[c].push_back(b);
    posted_edge[c] += len;
    posted[c]++;
  endtask

  // With established, the post of the STATE entry with value 0 = 3 is driven
  // in the same cycle as the placement, as W sends both for one event
  task automatic place_cmd(input int c, input logic [31:0] seq, input int unsigned len,
                           input bit fin = 1'b0, input bit established = 1'b0,
                           input logic [31:0] options = '0);
    int s;
    int unsigned off;
    @(negedge clk);
    while (established && !space_ok) @(negedge clk);
    s = -1;
    while (s < 0) begin
      for (int i = 0; i < N_RX_SLOT; i++) begin
        if (!slot_busy[i] && (s < 0) && ($urandom % 3 == 0)) s = i;
      end
      if (s < 0) @(negedge clk);
    end
    off = 54 + $urandom % (2048 - 54 - len + 1);
    slot_busy[s] = 1'b1;
    slot_conn[s] = c;
    slot_seq[s] = seq;
    slot_off[s] = off;
    slot_reads[s] = 0;
    for (int i = 0; i < int'(len); i++) got[c][seq+i] = 1'b1;
    while (got[c].exists(rcv_nxt[c])) rcv_nxt[c]++;
    if (seq_lt(placed_top[c], seq + len)) placed_top[c] = seq + len;
    if (fin) begin
      if (rcv_nxt[c] != seq + len) fail("stimulus: FIN placed above a hole or below held data");
      fin_sent[c] = 1'b1;
      fin_at[c] = rcv_nxt[c];
      fin_count++;
    end
    place.conn <= conn_id_t'(conn_id[c]);
    place.inc <= conn_inc[c];
    place.slot <= SLOT_W'(s);
    place.frame_off <= 11'(off);
    place.seq <= seq;
    place.len <= 16'(len);
    place.rcv_nxt <= rcv_nxt[c];
    place.qp <= qp_of(c);
    place.fin <= fin;
    place_valid <= 1'b1;
    if (established) begin
      est_sent[c] = 1'b1;
      est_reported[c] = 1'b0;
      est_options[c] = options;
      rxbuf <= '0;
      rxbuf.established <= 1'b1;
      rxbuf.conn <= conn_id_t'(conn_id[c]);
      rxbuf.inc <= conn_inc[c];
      rxbuf.qp <= qp_of(c);
      rxbuf.options <= options;
      rxbuf_valid <= 1'b1;
    end
    if ($test$plusargs("trace"))
      $display(
          "%0d place slot %0d conn %0d seq %0d len %0d rcv_nxt %0d fin %0d",
          cycle,
          s,
          c,
          seq,
          len,
          rcv_nxt[c],
          fin
      );
    @(posedge clk);
    place_valid <= 1'b0;
    rxbuf_valid <= 1'b0;
    @(posedge clk);
  endtask

  // Bytes placed above the in-order edge
  function automatic bit held_above(input int c);
    return seq_lt(rcv_nxt[c], placed_top[c]);
  endfunction

  // A FIN with up to one segment of data at the in-order edge, or alone
  task automatic place_fin(input int c);
    int unsigned len;
    int unsigned room;
    room = posted_edge[c] - rcv_nxt[c];
    len  = ($urandom % 3 == 0) ? 0 : 1 + $urandom % 1460;
    if (len > room) len = room;
    place_cmd(c, rcv_nxt[c], len, 1'b1);
  endtask

  // Queue pair QP full or free. A full one takes effect after the grace.
  task automatic hold_qp(input bit on);
    @(negedge clk);
    qp_full[QP] <= on;
    if (on) hold_since = cycle;
    repeat (HOLD_GRACE + 4) @(posedge clk);
  endtask

  // Every placement written and answered: its slot is free and no write waits
  task automatic drain_writes();
    bit busy;
    do begin
      @(posedge clk);
      busy = (wq.size() != 0) || wr_valid;
      for (int i = 0; i < N_RX_SLOT; i++) busy |= slot_busy[i];
    end while (busy);
    repeat (50) @(posedge clk);
  endtask

  // Buffers not filled up to the in-order edge are left to the barrier
  task automatic start_barrier(input int c);
    aborts_expected[c] = 0;
    foreach (bufs[c][k]) if (!seq_le(bufs[c][k].start + bufs[c][k].len, rcv_nxt[c])) aborts_expected[c]++;
    bar_started[c] = 1'b1;
    bar_wait = 1'b1;
    bar_conn = c;
    bar_acked = 1'b0;
    @(negedge clk);
    barrier.conn  <= conn_id_t'(conn_id[c]);
    barrier.inc   <= conn_inc[c];
    barrier_valid <= 1'b1;
    @(posedge clk);
    barrier_valid <= 1'b0;
  endtask

  // Waits for the ack and, when reports were owed, for the hand-over, after
  // which the next barrier may start
  task automatic wait_barrier(input int c, input int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (!bar_acked || ((bar_owed[c] || sends_owed[c]) && !close_handed[c])) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail($sformatf("barrier of connection %0d not acknowledged", c));
    end
    bar_wait = 1'b0;
  endtask

  // Waits until every report of a closed connection has been taken and, when
  // the barrier left reports owed, its ID has been freed
  task automatic wait_closed(input int c, input int unsigned limit = 20000);
    int unsigned waited;
    waited = 0;
    while (((bar_owed[c] || sends_owed[c]) && !id_freed[c]) || (fin_sent[c] && !fin_reported[c]) ||
           (est_sent[c] && !est_reported[c]) || (edge_reported[c] != rcv_nxt[c])) begin
      @(posedge clk);
      waited++;
      if (waited > limit) fail($sformatf("reports of connection %0d not all taken", c));
    end
  endtask

  // Model of a new incarnation whose ring opens at start
  task automatic reopen(input int c, input logic [31:0] start);
    conn_inc[c] += 1'b1;
    bufs[c].delete();
    got[c].delete();
    posted[c] = 0;
    done_reported[c] = 0;
    posted_edge[c] = start;
    rcv_nxt[c] = start;
    edge_reported[c] = start;
    placed_top[c] = start;
    fin_sent[c] = 1'b0;
    fin_reported[c] = 1'b0;
    aborts_expected[c] = 0;
    aborts_seen[c] = 0;
    bar_started[c] = 1'b0;
    bar_owed[c] = 1'b0;
    sends_owed[c] = 1'b0;
    drained[c] = 1'b0;
    close_handed[c] = 1'b0;
    closed_reported[c] = 1'b0;
    id_freed[c] = 1'b0;
  endtask

  // Directed cases of the STATE entry with value 0 = 3, on connections NC and
  // up. Every entry is checked by the completion monitor above.
  task automatic directed_established();
    int unsigned held_before;
    status_e status;

    // Opened and established by one post
    send_established(NC, 1'b1, 32'h05B4_7A1C);
    wait_established(NC);
    offer_buf(NC, conn_inc[NC], status);
    if (status != ST_OK) fail("ring not opened by the post that established it");

    // Stale incarnation and a ring never opened: both dropped. Then the post
    // of the live incarnation is reported with its own options.
    send_rxbuf(1'b1, NC + 1, 0, 0, posted_edge[NC+1]);
    send_established(NC + 1, 1'b0, 32'hDEAD_0001, 1'b1);
    send_rxbuf(1'b0, NC + 7, 0, 0, posted_edge[NC+7], 1'b1, 32'hDEAD_0002);
    repeat (300) @(posedge clk);
    if (est_reported[NC+1] || est_reported[NC+7]) fail("stale established post reported");
    send_established(NC + 1, 1'b0, 32'h2000_3304);
    wait_established(NC + 1);

    // FIN without data on the establishing event, both sent in one cycle
    send_rxbuf(1'b1, NC + 2, 0, 0, posted_edge[NC+2]);
    place_cmd(NC + 2, rcv_nxt[NC+2], 0, 1'b1, 1'b1, 32'h0584_0014);
    wait_established(NC + 2);
    while (!fin_reported[NC+2]) @(posedge clk);

    // Data and FIN on the establishing event: STATE 3, RECV, then STATE 1
    send_rxbuf(1'b1, NC + 3, 0, 0, posted_edge[NC+3]);
    post(NC + 3, 3000);
    place_cmd(NC + 3, rcv_nxt[NC+3], 1000, 1'b1, 1'b1, 32'h05A8_711C);
    wait_established(NC + 3);
    while (!fin_reported[NC+3]) @(posedge clk);

    // Held queue pair: RECV and FIN wait in the word when the established
    // post arrives, and it still goes first once the queue pair is free. In
    // the meantime the other queue pair is served.
    send_rxbuf(1'b1, NC + 4, 0, 0, posted_edge[NC+4]);
    post(NC + 4, 3000);
    hold_qp(1'b1);
    held_before = held_cpls;
    place_cmd(NC + 4, rcv_nxt[NC+4], 500, 1'b1);
    drain_writes();
    send_established(NC + 4, 1'b0, 32'h0218_0004);
    if (hold_on != 0) begin
      send_established(NC + 5, 1'b1, 32'h0400_8818);
      wait_established(NC + 5);
    end
    repeat (300) @(posedge clk);
    if (est_reported[NC+4] || fin_reported[NC+4] || (held_cpls != held_before)) begin
      fail("entry of a held queue pair taken");
    end
    hold_qp(1'b0);
    wait_established(NC + 4);
    while (!fin_reported[NC+4]) @(posedge clk);

    // A barrier on a held queue pair is acknowledged at once with reports
    // owed. The STATE entry with value 0 = 3 of a new incarnation that holds
    // no buffer and then the closing STATE entry come out once the queue pair
    // is free, and the ID is freed after them.
    hold_qp(1'b1);
    held_before = held_cpls;
    reopen(NC + 2, 32'h6000_0000);
    send_established(NC + 2, 1'b1, 32'h0218_2214);
    repeat (50) @(posedge clk);
    start_barrier(NC + 2);
    wait_barrier(NC + 2, 200);
    if (!bar_owed[NC+2]) fail("barrier behind a held STATE entry owed nothing");
    repeat (400) @(posedge clk);
    if (est_reported[NC+2] || id_freed[NC+2] || (held_cpls != held_before)) begin
      fail("entry of a held queue pair taken");
    end
    hold_qp(1'b0);
    wait_closed(NC + 2, 2000);
    bar_done[NC+2] = 1'b1;

    // The same with a RECV entry and buffers left to abort, while a
    // connection of the other queue pair takes data and a FIN and closes
    // through a barrier of its own. Its entries and ID come out while the
    // held queue pair still keeps every entry of the first.
    send_rxbuf(1'b1, NC + 6, 0, 0, posted_edge[NC+6]);
    post(NC + 6, 2000);
    post(NC + 6, 2000);
    send_rxbuf(1'b1, OTHER, 0, 0, posted_edge[OTHER]);
    post(OTHER, 3000);
    post(OTHER, 3000);
    hold_qp(1'b1);
    held_before = held_cpls;
    send_established(NC + 6, 1'b0, 32'h05B4_0000);
    place_cmd(NC + 6, rcv_nxt[NC+6], 900);
    drain_writes();
    start_barrier(NC + 6);
    wait_barrier(NC + 6, 200);
    if (!bar_owed[NC+6]) fail("barrier behind held reports owed nothing");
    place_cmd(OTHER, rcv_nxt[OTHER], 1200);
    place_cmd(OTHER, rcv_nxt[OTHER], 800, 1'b1);
    start_barrier(OTHER);
    wait_barrier(OTHER, 2000);
    wait_closed(OTHER, 2000);
    if (aborts_seen[OTHER] != 1) fail("no abort completion on the other queue pair");
    repeat (100) @(posedge clk);
    if (est_reported[NC+6] || (aborts_seen[NC+6] != 0) || id_freed[NC+6] ||
        (held_cpls != held_before)) begin
      fail("entry of a held queue pair taken");
    end
    hold_qp(1'b0);
    wait_closed(NC + 6, 2000);
    if (aborts_seen[NC+6] != 1) fail("no abort completion after the STATE entry");
    bar_done[NC+6] = 1'b1;

    // Opening a word still in the pending list: its old RECV report goes with
    // the old incarnation, and the STATE entry of the new one comes out once
    post(NC, 1500);
    hold_qp(1'b1);
    place_cmd(NC, rcv_nxt[NC], 700);
    drain_writes();
    reopen(NC, 32'h7FFF_F000);
    send_established(NC, 1'b1, 32'h05B4_0014);
    repeat (100) @(posedge clk);
    hold_qp(1'b0);
    wait_established(NC);
    repeat (300) @(posedge clk);
  endtask

  initial begin
    place_valid = 1'b0;
    rxbuf_valid = 1'b0;
    offer_valid = 1'b0;
    offer = '0;
    barrier_valid = 1'b0;
    close_valid = 1'b0;
    close = '0;
    drained_valid = 1'b0;
    drained_conn = '0;
    drains_sent = 0;
    closes_handed = 0;
    ids_freed = 0;
    place = '0;
    rxbuf = '0;
    barrier = '0;
    qp_full = '0;
    hold_since = 0;
    held_cpls = 0;
    other_cpls = 0;
    cycle = 0;
    host_ptr = 64'h0000_0007_FFFF_0000;
    for (int c = 0; c < NT; c++) begin
      conn_id[c] = (c < NC) ? 3 + 7 * c : 30 + c;
      conn_inc[c] = inc_t'(c + 1);
      posted_edge[c] = 32'hFFFF_0000 + 32'($urandom % 60000);
      rcv_nxt[c] = posted_edge[c];
      edge_reported[c] = posted_edge[c];
      placed_top[c] = posted_edge[c];
      fin_sent[c] = 1'b0;
      fin_reported[c] = 1'b0;
      bar_done[c] = 1'b0;
    end
    for (int i = 0; i < N_RX_SLOT; i++) slot_busy[i] = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        while (cycle < max_cycles) @(posedge clk);
        fail("watchdog: test did not finish");
      end
      begin
        while (!init_done) @(posedge clk);

        // Before its ring is opened a connection is unknown
        begin
          status_e status;
          offer_buf(0, conn_inc[0], status);
          if (status != ST_UNKNOWN_CONN) fail("offer to a ring never opened not refused");
          unknown_seen++;
        end
        // Connection 0 is opened and established by one post, and connection 1
        // established by a post of its own after the opening
        send_established(0, 1'b1, $urandom);
        for (int c = 1; c < NC; c++) send_rxbuf(1'b1, c, 0, 0, posted_edge[c]);
        send_established(1, 1'b0, $urandom);

        // Another incarnation is unknown too
        begin
          status_e status;
          offer_buf(1, conn_inc[1] + 1'b1, status);
          if (status != ST_UNKNOWN_CONN) fail("offer with a stale incarnation not refused");
          unknown_seen++;
        end

        // Offers of different connections are taken one per cycle
        offer_burst(8);

        // Ring full: N_RING posts fill connection 0, the next offer is refused,
        // and nothing of it is ever written
        for (int k = 0; k < N_RING; k++) post(0, 100 + $urandom % 3000);
        begin
          status_e status;
          offer_buf(0, conn_inc[0], status);
          if (status != ST_RING_FULL) fail("offer to a full ring not refused");
          refusals_seen++;
        end

        // A reservation counts against the ring before its buffer is filled
        for (int k = 0; k < N_RING / 2 - 1; k++) post(1, 1 + $urandom % 4000);
        begin
          status_e status;
          offer_buf(1, conn_inc[1], status);
          if (status != ST_OK) fail("offer refused while the ring had room");
          for (int k = N_RING / 2; k < N_RING; k++) begin
            offer_buf(1, conn_inc[1], status);
            if (status != ST_OK) fail("offer refused while the ring had room");
          end
          offer_buf(1, conn_inc[1], status);
          if (status != ST_RING_FULL) fail("reserved entries not counted");
          refusals_seen++;
          for (int k = N_RING / 2 - 1; k < N_RING; k++) begin
            buf_t b;
            b.addr = host_ptr + $urandom % 64;
            b.start = posted_edge[1];
            b.len = 1 + $urandom % 4000;
            host_ptr = b.addr + b.len + $urandom % 200;
            send_rxbuf(1'b0, 1, b.addr, b.len, b.start);
            bufs[1].push_back(b);
            posted_edge[1] += b.len;
            posted[1]++;
          end
        end
        for (int c = 2; c < NC; c++) begin
          for (int k = 0; k < N_RING / 2; k++) post(c, 1 + $urandom % 4000);
        end

        // Segments, some out of order and some ending on buffer ends
        for (int n = 0; n < int'(n_segs); n++) begin
          int c;
          logic [31:0] seq;
          int unsigned len;
          int unsigned room;
          if ((hold_on != 0) && (n == int'(n_segs) / 4)) begin
            qp_full[QP] <= 1'b1;
            hold_since = cycle;
          end
          if ((hold_on != 0) && (n == 3 * int'(n_segs) / 4)) begin
            // Other queue pair drained while QP is still held
            repeat (400) @(posedge clk);
            for (int k = 1; k < NC; k += 2) begin
              if (edge_reported[k] != rcv_nxt[k]) begin
                fail($sformatf("connection %0d blocked behind the held queue pair", k));
              end
            end
            if (held_cpls != 0) fail("completion of the held queue pair passed");
            if (other_cpls == 0) fail("no completion of the other queue pair while held");
            qp_full[QP] <= 1'b0;
          end
          c = $urandom % NC;
          if (fin_sent[c]) continue;
          // Connections 0 and 2 take a FIN in the second half, at the first
          // draw that finds nothing held above the in-order edge
          if (((c == 0) || (c == 2)) && (n >= int'(n_segs) / 2) && !held_above(c)) begin
            place_fin(c);
            continue;
          end
          if ($urandom % 10 == 0) begin
            place_cmd(c, rcv_nxt[c], 0);
            continue;
          end
          seq = rcv_nxt[c];
          // Connection 1 stays in order for the FIN that meets a barrier below
          if (($urandom % 5 == 0) && (c != 1)) seq += $urandom % 3000;
          if (!seq_lt(seq, posted_edge[c])) seq = rcv_nxt[c];
          room = posted_edge[c] - seq;
          if (room == 0) begin
            if (posted[c] - done_reported[c] < N_RING) post(c, 1 + $urandom % 5000);
            continue;
          end
          len = 1 + $urandom % 1460;
          if ($urandom % 4 == 0) begin
            foreach (bufs[c][k]) begin
              logic [31:0] stop;
              stop = bufs[c][k].start + bufs[c][k].len;
              if (seq_lt(seq, stop) && (stop - seq <= 1460)) len = stop - seq;
            end
          end
          if (len > room) len = room;
          place_cmd(c, seq, len);
          if ((posted[c] - done_reported[c] < N_RING) && ($urandom % 3 == 0)) begin
            post(c, 1 + $urandom % 5000);
          end
        end

        // A FIN whose writes are still out meets a barrier, as a reset right
        // behind the FIN does. Its STATE entry comes before the ack, and the
        // buffers left above the FIN are reported as aborted after it.
        if (!fin_sent[1]) begin
          if (held_above(1)) fail("stimulus: connection 1 holds data out of order");
          if ((posted_edge[1] == rcv_nxt[1]) && (posted[1] - done_reported[1] < N_RING)) begin
            post(1, 1 + $urandom % 3000);
          end
          place_fin(1);
          start_barrier(1);
          wait_barrier(1);
          if (!bar_owed[1]) fail("barrier behind a FIN with writes out owed nothing");
          wait_closed(1);
          if ((aborts_expected[1] != 0) && (aborts_seen[1] != 1)) fail("no abort completion");
          bar_done[1] = 1'b1;
        end

        // Drain, then check the image and close every connection
        while ((wq.size() != 0) || wr_valid) @(posedge clk);
        repeat (300) @(posedge clk);
        for (int c = 0; c < NC; c++) begin
          foreach (bufs[c][k]) begin
            for (int i = 0; i < int'(bufs[c][k].len); i++) begin
              logic [31:0] s;
              s = bufs[c][k].start + i;
              if (got[c].exists(s) && (hmem[bufs[c][k].addr+i] !== stream_byte(c, s))) begin
                fail($sformatf("host byte of connection %0d sequence %0d wrong", c, s));
              end
            end
          end
          if (edge_reported[c] != rcv_nxt[c]) begin
            fail($sformatf(
                 "connection %0d edge %0d never reported (at %0d)", c, rcv_nxt[c], edge_reported[c]
                 ));
          end
        end
        if ((refusals_seen != 2) || (unknown_seen != 2)) fail("refusals missing");
        for (int c = 0; c < NC; c++) begin
          if ((err_responses[c] != 0) && (err_reports[c] == 0)) fail("DMA error never reported");
          if (fin_sent[c] != fin_reported[c]) fail($sformatf("FIN of connection %0d never reported", c));
        end
        if (!fin_sent[0] || !fin_sent[1] || !fin_sent[2]) fail("stimulus: a FIN was not placed");
        for (int c = 0; c < NC; c++) begin
          if (bar_done[c]) continue;
          // A reservation whose event never filled it is dropped by the barrier uncounted
          if ((c == NC - 1) && (posted[c] - done_reported[c] < N_RING)) begin
            status_e status;
            offer_buf(c, conn_inc[c], status);
            if (status != ST_OK) fail("offer refused while the ring had room");
          end
          start_barrier(c);
          wait_barrier(c);
          wait_closed(c);
          if ((aborts_expected[c] != 0) && (aborts_seen[c] != 1)) fail("no abort completion");
          begin
            status_e status;
            offer_buf(c, conn_inc[c], status);
            if (status != ST_UNKNOWN_CONN) fail("offer after the barrier not refused");
          end
          repeat (5) @(posedge clk);
        end
        directed_established();
        for (int c = 0; c < NT; c++) begin
          if (est_sent[c] != est_reported[c]) begin
            fail($sformatf("STATE entry with value 0 = 3 of connection %0d never taken", c));
          end
        end
        for (int c = 0; c < NT; c++) begin
          if (close_handed[c] && !id_freed[c]) fail($sformatf("ID of connection %0d never freed", c));
          if (close_handed[c] && close_report[c] && !closed_reported[c]) begin
            fail($sformatf("closing STATE entry of connection %0d never taken", c));
          end
        end
        if (closes_handed == 0) fail("no barrier left reports owed");
        if (drains_sent == 0) fail("no barrier left sends owed");
        $display("segments %0d, completions %0d (%0d with DMA_ERROR), %0d FINs, %0d established, %0d host bytes placed",
                 n_segs, cpl_count, err_cpl_count, fin_count, est_count, hmem.size());
        $display("%0d closing reports handed over, %0d IDs freed, %0d drained notices", closes_handed,
                 ids_freed, drains_sent);
        $display("TEST PASSED");
        $finish;
      end
    join_any
  end

endmodule

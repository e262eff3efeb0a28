// Unit testbench for bmj_host
`timescale 1ns / 10ps
module tb_host
  import bmj_pkg::*;
#(
    parameter int DATA_W = 256,
    parameter int N_QP   = 64
);

  localparam int N_CONN = 8192;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int N_SRC = 7;
  localparam int SRC_RX = 0;
  localparam int SRC_PLACE = 1;
  localparam int SRC_TX = 2;
  localparam int SRC_CONN = 3;
  localparam int SRC_EXC = 4;
  localparam int SRC_STATS = 5;
  localparam int SRC_LOCAL = 6;
  localparam int N_IN = 5;
  localparam int ANSWER_MAX = 32;
  localparam longint WATCHDOG = 400_000;

  // Register map, written from the interface specification
  localparam int R_ID = 'h0000;
  localparam int R_BUILD = 'h0004;
  localparam int R_CTRL = 'h0008;
  localparam int R_STATUS = 'h000C;
  localparam int R_MAC_LO = 'h0010;
  localparam int R_MAC_HI = 'h0014;
  localparam int R_IPV4 = 'h0018;
  localparam int R_IPV6_0 = 'h0020;
  localparam int R_RTO_MIN = 'h0030;
  localparam int R_RTO_MAX = 'h0034;
  localparam int R_DELACK = 'h0038;
  localparam int R_PACE_LEAD = 'h003C;
  localparam int R_TIME_WAIT = 'h0040;
  localparam int R_KEEPALIVE = 'h0044;
  localparam int R_RETRY = 'h0048;
  localparam int R_RAW_QP = 'h004C;
  localparam int R_SYN_RTO = 'h0050;
  localparam int R_ISN_KEY = 'h0054;
  localparam int SQ_BASE_LO = 'h00;
  localparam int SQ_BASE_HI = 'h04;
  localparam int SQ_SIZE = 'h08;
  localparam int SQ_TAIL = 'h0C;
  localparam int SQ_HEAD = 'h10;
  localparam int CQ_BASE_LO = 'h14;
  localparam int CQ_BASE_HI = 'h18;
  localparam int CQ_SIZE = 'h1C;
  localparam int CQ_HEAD = 'h20;
  localparam int CQ_TAIL = 'h24;
  localparam int IRQ_VECTOR = 'h28;
  localparam int COAL_COUNT = 'h2C;
  localparam int COAL_TIME = 'h30;
  localparam int IRQ_ARM = 'h34;
  localparam int QP_STATUS = 'h38;

  function automatic int qpr(input int q, input int off);
    return 'h1000 + 'h40 * q + off;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  longint cycle = 0;
  longint time_offset = 64'd1_000_000_000_000;
  logic [63:0] time_ns;

  always #1 clk = !clk;
  always @(posedge clk) cycle <= cycle + 1;
  assign time_ns = time_offset + 64'(cycle) * 2;

  // DUT ports
  cfg_t cfg;
  logic [15:0] s_awaddr = '0;
  logic s_awvalid = 1'b0;
  logic s_awready;
  logic [31:0] s_wdata = '0;
  logic [3:0] s_wstrb = '0;
  logic s_wvalid = 1'b0;
  logic s_wready;
  logic [1:0] s_bresp;
  logic s_bvalid;
  logic s_bready = 1'b0;
  logic [15:0] s_araddr = '0;
  logic s_arvalid = 1'b0;
  logic s_arready;
  logic [31:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rvalid;
  logic s_rready = 1'b0;
  logic [IRQ_VEC_W-1:0] irq_vector;
  logic irq_valid;
  logic irq_ready = 1'b0;
  logic rd_valid;
  logic rd_ready = 1'b0;
  dma_rd_req_t rd_req;
  logic rdd_valid = 1'b0;
  logic [DATA_W-1:0] rdd_data = '0;
  dma_rd_meta_t rdd_meta = '0;
  logic wr_valid;
  logic wr_ready = 1'b0;
  dma_wr_req_t wr_req;
  logic wrr_valid = 1'b0;
  dma_wr_resp_t wrr = '0;
  logic ev_valid;
  logic ev_ready = 1'b0;
  host_event_t ev;
  logic space_ok;
  logic send_valid;
  logic send_ready = 1'b0;
  send_req_t send;
  logic send_resp_valid = 1'b0;
  status_e send_resp_status = ST_OK;
  logic offer_valid;
  logic offer_ready = 1'b0;
  rxbuf_offer_t offer;
  logic offer_resp_valid = 1'b0;
  status_e offer_status = ST_OK;
  logic raw_post_valid;
  logic raw_post_ready = 1'b0;
  raw_req_t raw_post;
  logic raw_send_valid;
  logic raw_send_ready = 1'b0;
  raw_req_t raw_send;
  logic rx_cpl_valid = 1'b0;
  cpl_req_t rx_cpl = '0;
  logic [N_IN-1:0] src_valid = '0;
  logic [N_IN-1:0] src_ready;
  cpl_req_t src_cpl[N_IN];
  logic conn_report_valid = 1'b0;
  qp_id_t conn_report_qp = '0;
  logic [N_QP-1:0] qp_full;
  logic [STAT_INDEX_W-1:0] stat_rd_idx;
  logic [63:0] stat_rd_value = '0;

  bmj_host #(
      .DATA_W(DATA_W),
      .N_QP  (N_QP),
      .N_CONN(N_CONN)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (init_done),
      .i_time_ns        (time_ns),
      .o_cfg            (cfg),
      .i_s_awaddr       (s_awaddr),
      .i_s_awvalid      (s_awvalid),
      .o_s_awready      (s_awready),
      .i_s_wdata        (s_wdata),
      .i_s_wstrb        (s_wstrb),
      .i_s_wvalid       (s_wvalid),
      .o_s_wready       (s_wready),
      .o_s_bresp        (s_bresp),
      .o_s_bvalid       (s_bvalid),
      .i_s_bready       (s_bready),
      .i_s_araddr       (s_araddr),
      .i_s_arvalid      (s_arvalid),
      .o_s_arready      (s_arready),
      .o_s_rdata        (s_rdata),
      .o_s_rresp        (s_rresp),
      .o_s_rvalid       (s_rvalid),
      .i_s_rready       (s_rready),
      .o_irq_vector     (irq_vector),
      .o_irq_valid      (irq_valid),
      .i_irq_ready      (irq_ready),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd_req         (rd_req),
      .i_rdd_valid      (rdd_valid),
      .i_rdd_data       (rdd_data),
      .i_rdd_keep       ('1),
      .i_rdd_meta       (rdd_meta),
      .o_wr_valid       (wr_valid),
      .i_wr_ready       (wr_ready),
      .o_wr_req         (wr_req),
      .i_wrr_valid      (wrr_valid),
      .i_wrr            (wrr),
      .o_ev_valid       (ev_valid),
      .i_ev_ready       (ev_ready),
      .o_ev             (ev),
      .o_space_ok       (space_ok),
      .o_qp_full        (qp_full),
      .o_send_valid     (send_valid),
      .i_send_ready     (send_ready),
      .o_send           (send),
      .i_send_resp_valid(send_resp_valid),
      .i_send_resp_status(send_resp_status),
      .o_offer_valid    (offer_valid),
      .i_offer_ready    (offer_ready),
      .o_offer          (offer),
      .i_offer_resp_valid(offer_resp_valid),
      .i_offer_status   (offer_status),
      .o_raw_post_valid (raw_post_valid),
      .i_raw_post_ready (raw_post_ready),
      .o_raw_post       (raw_post),
      .o_raw_send_valid (raw_send_valid),
      .i_raw_send_ready (raw_send_ready),
      .o_raw_send       (raw_send),
      .i_rx_cpl_valid   (rx_cpl_valid),
      .i_rx_cpl         (rx_cpl),
      .i_place_cpl_valid(src_valid[0]),
      .o_place_cpl_ready(src_ready[0]),
      .i_place_cpl      (src_cpl[0]),
      .i_tx_cpl_valid   (src_valid[1]),
      .o_tx_cpl_ready   (src_ready[1]),
      .i_tx_cpl         (src_cpl[1]),
      .i_conn_cpl_valid (src_valid[2]),
      .o_conn_cpl_ready (src_ready[2]),
      .i_conn_cpl       (src_cpl[2]),
      .i_conn_report_valid(conn_report_valid),
      .i_conn_report_qp (conn_report_qp),
      .i_exc_cpl_valid  (src_valid[3]),
      .o_exc_cpl_ready  (src_ready[3]),
      .i_exc_cpl        (src_cpl[3]),
      .i_stats_cpl_valid(src_valid[4]),
      .o_stats_cpl_ready(src_ready[4]),
      .i_stats_cpl      (src_cpl[4]),
      .o_stat_rd_idx    (stat_rd_idx),
      .i_stat_rd_value  (stat_rd_value),
      .i_status         ('0)
  );

  int errors = 0;

  function automatic void fail(input string msg);
    $display("[%0d] ERROR: %s", cycle, msg);
    $display("TEST FAILED");
    $fatal(1, msg);
  endfunction

  function automatic void check(input logic cond, input string msg);
    if (!cond) fail(msg);
  endfunction

  initial begin
    #(WATCHDOG * 2);
    for (int q = 0; q < N_QP; q++) begin
      if (sq_size[q] != 0)
        $display(
            "qp %0d: sq tail %0d lo %0d, %0d actions, cq head %0d, local %0d, dut list %0d wr_tail %0d head %0d err %0d full %0d owed %0d",
            q,
            sq_tail[q],
            sq_lo[q],
            act_q[q].size(),
            cq_head[q],
            cq_exp[q][SRC_LOCAL].size(),
            dut.u_cpl.list_cnt_r[q],
            dut.u_cpl.wr_tail_r[q],
            dut.u_cpl.cq_head_r[q],
            dut.u_irq.error_r[q],
            qp_full[q],
            dut.u_cpl.owed_r[q]
        );
    end
    $display("%0d reports held, %0d entries not yet offered", report_q.size(), later_q.size());
    fail("watchdog expired");
  end

  // Host memory
  logic [7:0] mem[longint];

  function automatic logic [7:0] mem_rd(input longint a);
    return mem.exists(a) ? mem[a] : 8'h00;
  endfunction

  // Statistics source: value registered one cycle after the index
  function automatic logic [63:0] stat_value(input int i);
    return {32'hA500_0000 | 32'(i), 32'h0000_7700 + 32'(i)};
  endfunction

  always @(posedge clk) stat_rd_value <= stat_value(int'(stat_rd_idx));

  // AXI4-Lite driver; every process drives at the falling edge and samples just after
  semaphore axi_lock = new(1);

  task automatic axil_write(input int addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
    axi_lock.get();
    fork
      begin
        repeat ($urandom % 3) @(negedge clk);
        s_awaddr  = 16'(addr);
        s_awvalid = 1'b1;
        #0.1;
        while (!s_awready) begin
          @(negedge clk);
          #0.1;
        end
        @(negedge clk);
        s_awvalid = 1'b0;
      end
      begin
        repeat ($urandom % 3) @(negedge clk);
        s_wdata  = data;
        s_wstrb  = strb;
        s_wvalid = 1'b1;
        #0.1;
        while (!s_wready) begin
          @(negedge clk);
          #0.1;
        end
        @(negedge clk);
        s_wvalid = 1'b0;
      end
    join
    s_bready = 1'b1;
    #0.1;
    while (!s_bvalid) begin
      @(negedge clk);
      #0.1;
    end
    check(s_bresp == 2'b00, "write response not OKAY");
    @(negedge clk);
    s_bready = 1'b0;
    axi_lock.put();
  endtask

  task automatic axil_read(input int addr, output logic [31:0] data);
    axi_lock.get();
    @(negedge clk);
    s_araddr  = 16'(addr);
    s_arvalid = 1'b1;
    #0.1;
    while (!s_arready) begin
      @(negedge clk);
      #0.1;
    end
    @(negedge clk);
    s_arvalid = 1'b0;
    s_rready  = 1'b1;
    #0.1;
    while (!s_rvalid) begin
      @(negedge clk);
      #0.1;
    end
    data = s_rdata;
    check(s_rresp == 2'b00, "read response not OKAY");
    @(negedge clk);
    s_rready = 1'b0;
    axi_lock.put();
  endtask

  task automatic expect_reg(input int addr, input logic [31:0] value);
    logic [31:0] d;
    axil_read(addr, d);
    if (d !== value)
      fail($sformatf("register 0x%04h read 0x%08h, expected 0x%08h", addr, d, value));
  endtask

  // Queue-pair model
  longint sq_base[N_QP];
  int sq_size[N_QP];
  int sq_tail[N_QP];
  int sq_lo[N_QP];
  longint cq_base[N_QP];
  int cq_size[N_QP];
  int cq_head[N_QP];
  int cq_db_head[N_QP];
  bit cq_phase[N_QP];
  bit reap_on[N_QP];
  int reaped[N_QP];

  typedef enum int {
    A_EV,
    A_SEND,
    A_RAWS,
    A_RAWP,
    A_OFFER,
    A_LOCAL
  } act_kind_e;

  typedef struct {
    act_kind_e kind;
    host_event_t ev;
    send_req_t snd;
    raw_req_t raw;
    cpl_req_t cpl;
    int entries;
    bit close;
  } act_t;

  act_t act_q[N_QP][$];
  localparam int RAW_POST_LIMIT = 16;
  int send_refuse_pct = 20;
  int ready_pct = 70;
  act_t send_pending;
  int send_pending_qp = -1;
  int send_resp_delay = 0;
  act_t offer_pending;
  int offer_pending_qp = -1;
  int offer_resp_delay = 0;
  status_e offer_answer;

  cpl_req_t cq_exp[N_QP][N_SRC][$];
  int local_entries[N_QP][$];
  int burst_hist[5];
  int n_ev = 0;
  int n_send = 0;
  int n_refused = 0;
  int n_offers = 0;
  int n_offers_refused = 0;
  int n_raw = 0;
  int n_raw_full = 0;
  int raw_posted = 0;
  bit raw_consume = 1'b1;
  int n_offload = 0;
  int n_local = 0;
  int n_cqe = 0;
  int n_wraps = 0;

  // Expected completion entry, byte by byte
  function automatic void cqe_bytes(input cpl_req_t c, input bit phase, output logic [7:0] b[32]);
    logic [31:0] handle;
    logic [63:0] cookie;
    logic [31:0] v1;
    handle = (32'(c.inc) << 16) | 32'(c.conn);
    cookie = (c.kind == CQ_RECV || c.kind == CQ_STATE) ? 64'd0 : c.cookie;
    v1 = (c.kind == CQ_CMD) ? 32'd0 : c.value1;
    for (int i = 0; i < 32; i++) b[i] = 8'h00;
    b[0] = 8'(c.kind);
    b[1] = 8'(c.status);
    b[2] = (c.kind == CQ_CMD) ? c.value1[7:0] : 8'h00;
    for (int i = 0; i < 4; i++) b[4+i] = handle[8*i+:8];
    for (int i = 0; i < 8; i++) b[8+i] = cookie[8*i+:8];
    for (int i = 0; i < 4; i++) b[16+i] = c.value0[8*i+:8];
    for (int i = 0; i < 4; i++) b[20+i] = v1[8*i+:8];
    b[31] = {phase, 7'd0};
  endfunction

  // Submission entries
  typedef logic [7:0] entry_t[64];

  function automatic logic [63:0] le(input entry_t e, input int at, input int n);
    logic [63:0] v = '0;
    for (int i = n - 1; i >= 0; i--) v = {v[55:0], e[at+i]};
    return v;
  endfunction

  function automatic logic [127:0] be(input entry_t e, input int at, input int n);
    logic [127:0] v = '0;
    for (int i = 0; i < n; i++) v = {v[119:0], e[at+i]};
    return v;
  endfunction

  function automatic void rand_entry(output entry_t e, input logic [7:0] op);
    for (int i = 0; i < 64; i++) e[i] = 8'($urandom);
    e[0] = op;
    e[1] = 8'h00;
    e[2] = 8'h00;
    e[3] = 8'h00;
    e[5] = e[5] & 8'h1F;
    e[7] = 8'h00;
  endfunction

  function automatic cpl_req_t local_cpl(input entry_t e, input int q, input cq_kind_e kind,
                                         input status_e st, input logic [31:0] v0);
    cpl_req_t c = '0;
    c.kind = kind;
    c.status = st;
    c.qp = qp_id_t'(q);
    c.conn = conn_id_t'(le(e, 4, 2));
    c.inc = inc_t'(e[6]);
    c.cookie = le(e, 8, 8);
    c.value0 = v0;
    c.value1 = (kind == CQ_CMD) ? 32'(e[0]) : 32'd0;
    return c;
  endfunction

  // Raw post refused because RAW_POST_LIMIT buffers are posted
  function automatic cpl_req_t raw_full_cpl(input raw_req_t r, input int q);
    cpl_req_t c = '0;
    c.kind = CQ_RAW_RECV;
    c.status = ST_RING_FULL;
    c.qp = qp_id_t'(q);
    c.cookie = r.cookie;
    return c;
  endfunction

  // Command completion of a refused receive buffer, from its event fields
  function automatic cpl_req_t local_cpl_of(input host_event_t x, input int q, input status_e st);
    cpl_req_t c = '0;
    c.kind = CQ_CMD;
    c.status = st;
    c.qp = qp_id_t'(q);
    c.conn = x.conn;
    c.inc = x.inc;
    c.cookie = x.cookie;
    c.value1 = 32'(OP_POST_RECV);
    return c;
  endfunction

  function automatic host_event_t exp_event(input entry_t e, input int q);
    host_event_t x = '0;
    x.op = opcode_e'(e[0]);
    x.qp = qp_id_t'(q);
    x.conn = conn_id_t'(le(e, 4, 2));
    x.inc = inc_t'(e[6]);
    x.cookie = le(e, 8, 8);
    x.addr = le(e, 16, 8);
    x.len = 32'(le(e, 24, 4));
    if (x.op == OP_LISTEN || x.op == OP_UNLISTEN) begin
      x.len = 32'(e[17]);
      x.offload.tuple.v6 = e[16][0];
      x.offload.tuple.local_ip = e[16][0] ? be(e, 32, 16) : {96'd0, be(e, 32, 4) [31:0]};
      x.offload.tuple.local_port = 16'(le(e, 18, 2));
      x.offload.ts_ok = e[16][2];
      x.offload.sack_ok = e[16][3];
      x.offload.ecn_ok = e[16][4];
      x.offload.delack_en = e[16][5];
      x.offload.rcv_wscale = e[20][3:0];
      x.offload.cc_algo = cc_algo_e'(e[21][1:0]);
      x.offload.mss = 16'(le(e, 22, 2));
    end
    return x;
  endfunction

  function automatic offload_t exp_offload(input entry_t a, input entry_t b);
    offload_t o = '0;
    logic v6;
    v6 = a[16][0];
    o.tuple.v6 = v6;
    o.tuple.local_ip = v6 ? be(b, 16, 16) : {96'd0, be(b, 16, 4) [31:0]};
    o.tuple.remote_ip = v6 ? be(b, 32, 16) : {96'd0, be(b, 32, 4) [31:0]};
    o.tuple.local_port = 16'(le(a, 30, 2));
    o.tuple.remote_port = 16'(le(a, 32, 2));
    o.remote_mac = be(a, 24, 6) [47:0];
    o.vlan_present = a[16][1];
    o.vlan_tci = 16'(le(a, 20, 2));
    o.ttl = a[19];
    o.tclass = a[34];
    o.flow_label = 20'(le(a, 36, 4));
    o.mss = 16'(le(a, 22, 2));
    o.snd_wscale = a[17][3:0];
    o.rcv_wscale = a[17][7:4];
    o.ts_ok = a[16][2];
    o.sack_ok = a[16][3];
    o.ecn_ok = a[16][4];
    o.delack_en = a[16][5];
    o.cc_algo = cc_algo_e'(a[18][1:0]);
    o.pace_en = a[16][6];
    o.keepalive = a[16][7];
    o.pace_ps_per_byte = 24'(le(a, 56, 3));
    o.snd_nxt = 32'(le(a, 40, 4));
    o.rcv_nxt = 32'(le(a, 44, 4));
    o.snd_wnd = 32'(le(a, 48, 4));
    o.ts_recent = 32'(le(a, 52, 4));
    return o;
  endfunction

  function automatic int sq_used(input int q);
    return (sq_tail[q] - sq_lo[q] + sq_size[q]) % sq_size[q];
  endfunction

  function automatic void put_entry(input int q, input entry_t e);
    longint a = sq_base[q] + 64 * sq_tail[q];
    for (int i = 0; i < 64; i++) mem[a+i] = e[i];
    sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
  endfunction

  function automatic void push_local(input int q, input cpl_req_t c, input int entries);
    cq_exp[q][SRC_LOCAL].push_back(c);
    local_entries[q].push_back(entries);
  endfunction

  // Expected actions of one command; entries is 1 or 2
  function automatic void expect_command(input int q, input entry_t e, input entry_t e2,
                                         input bit pair_ok);
    act_t a;
    logic [31:0] len;
    a.kind = A_LOCAL;
    a.ev = '0;
    a.snd = '0;
    a.raw = '0;
    a.cpl = '0;
    a.close = 1'b0;
    a.entries = 1;
    len = 32'(le(e, 24, 4));
    case (e[0])
      OP_OFFLOAD, OP_CONNECT: begin
        if (pair_ok) begin
          a.kind = A_EV;
          a.ev = exp_event(e, q);
          a.ev.alloc = 1'b1;
          a.ev.offload = exp_offload(e, e2);
          a.entries = 2;
        end else begin
          a.kind = A_LOCAL;
          a.cpl  = local_cpl(e, q, CQ_CMD, ST_BAD_OPCODE, 0);
        end
      end
      OP_SEND: begin
        if (len == 0 || len > 32'h8000_0000) begin
          a.kind = A_LOCAL;
          a.cpl  = local_cpl(e, q, CQ_SEND, ST_BAD_PARAM, 0);
        end else begin
          a.kind = A_SEND;
          a.snd.conn = conn_id_t'(le(e, 4, 2));
          a.snd.inc = inc_t'(e[6]);
          a.snd.qp = qp_id_t'(q);
          a.snd.addr = le(e, 16, 8);
          a.snd.len = len;
          a.snd.cookie = le(e, 8, 8);
          a.cpl = local_cpl(e, q, CQ_SEND, ST_RING_FULL, len);
        end
      end
      OP_CLOSE: begin
        a.kind = A_SEND;
        a.close = 1'b1;
        a.snd.conn = conn_id_t'(le(e, 4, 2));
        a.snd.inc = inc_t'(e[6]);
        a.snd.qp = qp_id_t'(q);
        a.snd.cookie = le(e, 8, 8);
        a.snd.fin = 1'b1;
        a.ev = exp_event(e, q);
        a.cpl = local_cpl(e, q, CQ_CMD, ST_RING_FULL, 0);
      end
      OP_POST_RECV: begin
        if (len == 0 || len > 32'h8000_0000) begin
          a.kind = A_LOCAL;
          a.cpl  = local_cpl(e, q, CQ_CMD, ST_BAD_PARAM, 0);
        end else begin
          a.kind = A_OFFER;
          a.ev   = exp_event(e, q);
        end
      end
      OP_ABORT, OP_LISTEN, OP_UNLISTEN, OP_CONN_STATS: begin
        a.kind = A_EV;
        a.ev   = exp_event(e, q);
      end
      OP_RAW_SEND, OP_RAW_POST_RECV: begin
        a.kind = (e[0] == OP_RAW_SEND) ? A_RAWS : A_RAWP;
        a.raw.addr = le(e, 16, 8);
        a.raw.len = 16'(le(e, 24, 2));
        a.raw.cookie = le(e, 8, 8);
      end
      default: begin
        a.kind = A_LOCAL;
        a.cpl  = local_cpl(e, q, CQ_CMD, ST_BAD_OPCODE, 0);
      end
    endcase
    act_q[q].push_back(a);
  endfunction

  // Local completions at the head of a ring's actions go to the completion model
  function automatic void settle(input int q);
    if (send_pending_qp == q || offer_pending_qp == q) return;
    while (act_q[q].size() > 0 && act_q[q][0].kind == A_LOCAL) begin
      push_local(q, act_q[q][0].cpl, act_q[q][0].entries);
      void'(act_q[q].pop_front());
      n_local++;
    end
  endfunction

  function automatic act_t take_action(input int q, input act_kind_e kind, input string what);
    act_t a;
    settle(q);
    if (act_q[q].size() == 0) fail($sformatf("unexpected %s on queue pair %0d", what, q));
    a = act_q[q].pop_front();
    if (a.kind != kind)
      fail($sformatf("%s on queue pair %0d, expected action kind %0d", what, q, a.kind));
    sq_lo[q] = (sq_lo[q] + a.entries) % sq_size[q];
    return a;
  endfunction

  // Answers owed to the completion store. Every event and raw send handed out
  // is answered by one entry on its queue pair after a random delay, and every
  // owed entry injected on its own is first announced on the report port, as
  // the close barrier does, while its queue pair is not full.
  typedef struct {
    int src;
    cpl_req_t cpl;
    longint due;
  } pending_t;

  pending_t report_q[$];
  pending_t later_q[$];
  int answer_src[3] = '{SRC_RX, SRC_CONN, SRC_STATS};
  int owed_tb[N_QP];
  int stored_tb[N_QP];
  int n_handed = 0;
  int n_reports = 0;
  bit steady = 1'b0;

  function automatic bit owes(input int s, input cpl_req_t c);
    return (s == SRC_RX) || (s == SRC_CONN) || (s == SRC_STATS) ||
        ((s == SRC_EXC) && (c.kind == CQ_RAW_SEND));
  endfunction

  function automatic bit self_held(input int s);
    return (s == SRC_PLACE) || (s == SRC_TX);
  endfunction

  function automatic void answer(input int s, input cpl_req_t c);
    pending_t p;
    p.src = s;
    p.cpl = c;
    p.due = cycle + 1 + $urandom % ANSWER_MAX;
    later_q.push_back(p);
  endfunction

  function automatic cpl_req_t event_answer(input host_event_t x);
    cpl_req_t c = '0;
    c.kind = CQ_CMD;
    c.status = (($urandom % 4) != 0) ? ST_OK : status_e'(8'(1 + $urandom % 15));
    c.qp = x.qp;
    c.conn = x.alloc ? conn_id_t'($urandom) : x.conn;
    c.inc = x.alloc ? inc_t'($urandom) : x.inc;
    c.cookie = x.cookie;
    c.value1 = 32'(x.op);
    return c;
  endfunction

  function automatic cpl_req_t raw_send_answer(input raw_req_t r, input int q);
    cpl_req_t c = '0;
    c.kind = CQ_RAW_SEND;
    c.status = (($urandom % 8) != 0) ? ST_OK : ST_DMA_ERROR;
    c.qp = qp_id_t'(q);
    c.cookie = r.cookie;
    c.value0 = 32'(r.len);
    return c;
  endfunction

  // Entry handed to the store, which settles an owed answer
  function automatic void handed(input int s, input cpl_req_t c);
    int q = int'(c.qp);
    if (owes(s, c)) begin
      if (owed_tb[q] == 0)
        fail($sformatf("source %0d offered an answer that qp %0d is not owed", s, q));
      owed_tb[q]--;
    end
    stored_tb[q]++;
    n_handed++;
  endfunction

  // Close barrier, and answers when they are due
  initial begin
    forever begin
      @(negedge clk);
      conn_report_valid = 1'b0;
      for (int i = 0; i < later_q.size();) begin
        if (later_q[i].due <= cycle) begin
          src_q[later_q[i].src].push_back(later_q[i].cpl);
          later_q.delete(i);
        end else begin
          i++;
        end
      end
      for (int i = 0; i < report_q.size(); i++) begin
        automatic int q = int'(report_q[i].cpl.qp);
        if (!qp_full[q]) begin
          automatic pending_t p = report_q[i];
          conn_report_valid = 1'b1;
          conn_report_qp = p.cpl.qp;
          owed_tb[q]++;
          n_reports++;
          p.due = cycle + 1 + $urandom % 4;
          later_q.push_back(p);
          report_q.delete(i);
          break;
        end
      end
    end
  end

  // Admissions and ring writes of one tracked queue pair
  int track_qp = -1;
  longint track_adm[$];
  longint track_last = 0;
  int track_count = 0;
  bit track_flag_seen = 1'b0;
  longint track_lat_worst = 0;
  longint track_gap_worst = 0;
  longint track_gap_max = 0;
  longint track_lat_max = 0;

  function automatic void track_admission();
    longint gap = cycle - track_last;
    if (track_count > 0 && !track_flag_seen)
      fail($sformatf("qp %0d admitted a second entry with no full flag between", track_qp));
    if (gap > track_gap_worst) track_gap_worst = gap;
    if (gap > track_gap_max)
      fail($sformatf("qp %0d admitted an entry %0d cycles after the last, bound %0d", track_qp, gap,
                     track_gap_max));
    track_adm.push_back(cycle);
    track_last = cycle;
    track_count++;
    track_flag_seen = 1'b0;
  endfunction

  function automatic void track_write();
    longint lat;
    if (track_adm.size() == 0)
      fail($sformatf("qp %0d ring written with nothing admitted", track_qp));
    lat = cycle - track_adm.pop_front();
    if (lat > track_lat_worst) track_lat_worst = lat;
    if (lat > track_lat_max)
      fail($sformatf("qp %0d completion written %0d cycles after its admission, bound %0d",
                     track_qp, lat, track_lat_max));
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (track_qp >= 0 && qp_full[track_qp]) track_flag_seen = 1'b1;
    end
  end

  // Downstream models

  initial begin
    forever begin
      @(negedge clk);
      ev_ready = ($urandom % 100) < ready_pct;
      send_ready = ($urandom % 100) < ready_pct;
      raw_send_ready = ($urandom % 100) < ready_pct;
      // Posted raw buffers, taken now and then by exception frames
      if (raw_consume && raw_posted > 0 && ($urandom % 4) == 0) raw_posted--;
      raw_post_ready = raw_posted < RAW_POST_LIMIT;
      irq_ready = ($urandom % 100) < ready_pct;
      send_resp_valid = 1'b0;
      send_resp_status = ST_OK;
      offer_ready = ($urandom % 100) < ready_pct;
      offer_resp_valid = 1'b0;
      offer_status = ST_OK;
      if (offer_pending_qp >= 0) begin
        if (offer_resp_delay == 0) begin
          automatic int q = offer_pending_qp;
          offer_resp_valid = 1'b1;
          offer_status = offer_answer;
          offer_pending_qp = -1;
          if (offer_answer != ST_OK) begin
            // A refused buffer becomes no event and completes here with the answer
            settle(q);
            if (act_q[q].size() == 0 || act_q[q][0].kind != A_EV) fail("post event missing");
            void'(act_q[q].pop_front());
            push_local(q, local_cpl_of(offer_pending.ev, q, offer_answer), 0);
            n_offers_refused++;
          end
        end else begin
          offer_resp_delay--;
        end
      end
      if (send_pending_qp >= 0) begin
        if (send_resp_delay == 0) begin
          automatic bit ok = ($urandom % 100) >= send_refuse_pct;
          automatic int q = send_pending_qp;
          automatic status_e st = ST_OK;
          // A refusal carries any of the ring's statuses, and the completion takes it
          if (!ok) st = status_e'(8'($urandom_range(int'(ST_UNKNOWN_CONN), int'(ST_RING_FULL))));
          send_resp_valid = 1'b1;
          send_resp_status = st;
          if (!ok) begin
            n_refused++;
            send_pending.cpl.status = st;
            if (send_pending.close) begin
              settle(q);
              if (act_q[q].size() == 0 || act_q[q][0].kind != A_EV) fail("close event missing");
              void'(act_q[q].pop_front());
            end
            push_local(q, send_pending.cpl, 0);
          end
          send_pending_qp = -1;
        end else begin
          send_resp_delay--;
        end
      end
      #0.1;
      if (ev_valid && ev_ready) begin
        automatic act_t a;
        automatic int   q = int'(ev.qp);
        a = take_action(q, A_EV, "host event");
        if (ev !== a.ev) fail($sformatf("host event mismatch on qp %0d op %0h", q, ev.op));
        if (ev.alloc) n_offload++;
        n_ev++;
        if ($test$plusargs("trace")) $display("[%0d] event qp %0d op %0h", cycle, q, ev.op);
        owed_tb[q]++;
        answer(answer_src[$urandom%3], event_answer(a.ev));
        if (q == track_qp) track_admission();
      end
      if (send_valid && send_ready) begin
        automatic act_t a;
        automatic int   q = int'(send.qp);
        if (send_pending_qp >= 0) fail("second send before the answer");
        a = take_action(q, A_SEND, "send request");
        if (send !== a.snd) fail($sformatf("send request mismatch on qp %0d", q));
        if (a.close) begin
          automatic act_t b = a;
          b.kind = A_EV;
          b.entries = 0;
          act_q[q].push_front(b);
        end
        send_pending = a;
        send_pending_qp = q;
        send_resp_delay = $urandom % 4;
        n_send++;
      end
      if (offer_valid && offer_ready) begin
        automatic act_t a;
        automatic int q = -1;
        automatic int pick;
        if (offer_pending_qp >= 0) fail("second offer before the answer");
        for (int i = 0; i < N_QP; i++) begin
          settle(i);
          if (q < 0 && act_q[i].size() > 0 && act_q[i][0].kind == A_OFFER &&
              act_q[i][0].ev.conn == offer.conn && act_q[i][0].ev.inc == offer.inc)
            q = i;
        end
        if (q < 0) fail("unexpected receive buffer offer");
        a = take_action(q, A_OFFER, "receive buffer offer");
        begin
          automatic act_t b = a;
          b.kind = A_EV;
          b.entries = 0;
          act_q[q].push_front(b);
        end
        pick = $urandom % 100;
        offer_answer = (pick < 70) ? ST_OK : (pick < 90) ? ST_RING_FULL : ST_UNKNOWN_CONN;
        offer_pending = a;
        offer_pending_qp = q;
        offer_resp_delay = $urandom % 4;
        n_offers++;
      end
      if (raw_send_valid && raw_send_ready) begin
        automatic act_t a;
        automatic int   q = -1;
        for (int i = 0; i < N_QP; i++) begin
          settle(i);
          if (q < 0 && act_q[i].size() > 0 && act_q[i][0].kind == A_RAWS && act_q[i][0].raw == raw_send)
            q = i;
        end
        if (q < 0) fail("unexpected raw send");
        a = take_action(q, A_RAWS, "raw send");
        n_raw++;
        owed_tb[int'(cfg.raw_qp)]++;
        answer(SRC_EXC, raw_send_answer(a.raw, int'(cfg.raw_qp)));
      end
      // A raw post is decoded in the cycle before its offer, and one that
      // finds no room then is answered by dispatch on RAW_QP's ring instead,
      // unless RAW_QP's list is full and the post waits in its ring
      if (dut.u_disp.state_r.name() == "D_DECODE" &&
          dut.u_disp.ent_r[7:0] == OP_RAW_POST_RECV && !raw_post_ready &&
          !dut.u_disp.must_wait) begin
        automatic act_t a;
        automatic int   q = int'(dut.u_disp.chunk_r.qp);
        automatic int   r = int'(cfg.raw_qp);
        a = take_action(q, A_RAWP, "raw post without room");
        settle(r);
        push_local(r, raw_full_cpl(a.raw, r), 0);
        n_raw_full++;
      end
      if (raw_post_valid && !raw_post_ready) fail("raw post offered without room");
      if (raw_post_valid && raw_post_ready) begin
        automatic act_t a;
        automatic int   q = -1;
        for (int i = 0; i < N_QP; i++) begin
          settle(i);
          if (q < 0 && act_q[i].size() > 0 && act_q[i][0].kind == A_RAWP && act_q[i][0].raw == raw_post)
            q = i;
        end
        if (q < 0) fail("unexpected raw post");
        a = take_action(q, A_RAWP, "raw post");
        raw_posted++;
        n_raw++;
      end
    end
  end

  // DMA read client model: in-order data after a random delay
  typedef struct {
    dma_rd_req_t req;
    longint due;
    bit err;
  } rd_item_t;

  rd_item_t rd_q[$];
  longint rd_err_addr[$];
  int beat_idx = 0;
  int n_fetch_err = 0;

  function automatic int qp_of_sq(input longint a);
    for (int q = 0; q < N_QP; q++) begin
      if (sq_size[q] != 0 && a >= sq_base[q] && a < sq_base[q] + 64 * sq_size[q]) return q;
    end
    return -1;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      rd_ready  = ($urandom % 100) < ready_pct;
      rdd_valid = 1'b0;
      rdd_meta  = '0;
      if (rd_q.size() > 0 && rd_q[0].due <= cycle && (steady || ($urandom % 4) != 0)) begin
        automatic int beats = int'(rd_q[0].req.len) / BEAT_BYTES;
        automatic longint a = longint'(rd_q[0].req.addr) + beat_idx * BEAT_BYTES;
        for (int i = 0; i < BEAT_BYTES; i++) rdd_data[8*i+:8] = mem_rd(a + i);
        rdd_valid = 1'b1;
        rdd_meta.err = rd_q[0].err;
        rdd_meta.user = rd_q[0].req.user;
        rdd_meta.last = (beat_idx == beats - 1);
        beat_idx++;
        if (beat_idx == beats) begin
          beat_idx = 0;
          void'(rd_q.pop_front());
        end
      end
      #0.1;
      if (rd_valid && rd_ready) begin
        automatic rd_item_t it;
        automatic longint a = longint'(rd_req.addr);
        automatic int q = qp_of_sq(a);
        automatic int n = int'(rd_req.len) / 64;
        automatic int idx;
        if (q < 0) fail($sformatf("fetch from 0x%0h outside every ring", a));
        idx = int'((a - sq_base[q]) / 64);
        if (a % 64 != 0 || rd_req.len % 64 != 0 || n < 1 || n > 4) fail("bad fetch shape");
        if (idx + n > sq_size[q]) fail("fetch crosses the ring end");
        if (rd_req.dst_off % 64 != 0) fail("fetch destination not entry aligned");
        for (int j = 0; j < n; j++) begin
          automatic int k = (idx + j) % sq_size[q];
          if ((k - sq_lo[q] + sq_size[q]) % sq_size[q] >= sq_used(q))
            fail($sformatf("qp %0d fetched entry %0d outside [%0d,%0d)", q, k, sq_lo[q], sq_tail[q]
                 ));
        end
        burst_hist[n]++;
        if ($test$plusargs("trace"))
          $display("[%0d] fetch qp %0d entry %0d count %0d", cycle, q, idx, n);
        it.req = rd_req;
        it.due = cycle + 4 + $urandom % 40;
        it.err = 1'b0;
        foreach (rd_err_addr[i]) begin
          if (rd_err_addr[i] >= a && rd_err_addr[i] < a + 64 * n) begin
            it.err = 1'b1;
            rd_err_addr.delete(i);
            n_fetch_err++;
            break;
          end
        end
        rd_q.push_back(it);
      end
    end
  end

  // DMA write client model: responses in issue order
  typedef struct {
    longint due;
    bit err;
  } wr_item_t;

  wr_item_t wr_q[$];
  longint wr_err_addr[$];

  function automatic int qp_of_cq(input longint a);
    for (int q = 0; q < N_QP; q++) begin
      if (cq_size[q] != 0 && a >= cq_base[q] && a < cq_base[q] + 32 * cq_size[q]) return q;
    end
    return -1;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      wr_ready = ($urandom % 100) < ready_pct;
      wrr_valid = 1'b0;
      wrr = '0;
      if (wr_q.size() > 0 && wr_q[0].due <= cycle) begin
        wrr_valid = 1'b1;
        wrr.err   = wr_q[0].err;
        void'(wr_q.pop_front());
      end
      #0.1;
      if (wr_valid && wr_ready) begin
        automatic wr_item_t it;
        automatic longint a = longint'(wr_req.addr);
        automatic int q = qp_of_cq(a);
        automatic int idx;
        if (q < 0) fail($sformatf("completion write to 0x%0h outside every ring", a));
        if (wr_req.len != 32 || !wr_req.src_inline || a % 32 != 0)
          fail("bad completion write shape");
        idx = int'((a - cq_base[q]) / 32);
        if ((idx - cq_db_head[q] + cq_size[q]) % cq_size[q] >= cq_size[q] - 1)
          fail($sformatf(
               "qp %0d completion written to entry %0d, ring not free (head %0d)",
               q,
               idx,
               cq_db_head[q]
               ));
        it.err = 1'b0;
        foreach (wr_err_addr[i]) begin
          if (wr_err_addr[i] == a) begin
            it.err = 1'b1;
            wr_err_addr.delete(i);
            break;
          end
        end
        if (!it.err) begin
          for (int i = 0; i < 32; i++) mem[a+i] = wr_req.inline_data[8*i+:8];
        end
        stored_tb[q]--;
        if (q == track_qp) track_write();
        it.due = cycle + 2 + $urandom % 30;
        wr_q.push_back(it);
      end
    end
  end

  // Completion sources
  cpl_req_t src_q[N_SRC-1][$];
  bit src_taken[N_IN];
  int rx_gap = 0;
  logic [N_QP-1:0] full_seen[3];

  function automatic cpl_req_t rand_cpl(input int q);
    cpl_req_t c;
    c.kind = cq_kind_e'(1 + $urandom % 6);
    c.status = status_e'($urandom % 13);
    c.qp = qp_id_t'(q);
    c.conn = conn_id_t'($urandom);
    c.inc = inc_t'($urandom);
    c.cookie = {$urandom, $urandom};
    c.value0 = $urandom;
    c.value1 = $urandom;
    return c;
  endfunction

  // Completion of a source is expected once it has been handed over. The
  // placement and send sources pass over a queue pair while it is full, and
  // see its flag three cycles late.
  initial begin
    for (int s = 0; s < N_IN; s++) src_cpl[s] = '0;
    for (int i = 0; i < 3; i++) full_seen[i] = '0;
    forever begin
      @(negedge clk);
      full_seen[2] = full_seen[1];
      full_seen[1] = full_seen[0];
      full_seen[0] = qp_full;
      rx_cpl_valid = 1'b0;
      if (src_q[SRC_RX].size() > 0 && rx_gap == 0) begin
        rx_cpl = src_q[SRC_RX].pop_front();
        rx_cpl_valid = 1'b1;
        cq_exp[int'(rx_cpl.qp)][SRC_RX].push_back(rx_cpl);
        handed(SRC_RX, rx_cpl);
        if ($test$plusargs("trace"))
          $display("[%0d] handover rx qp %0d conn %h kind %0d", cycle, rx_cpl.qp, rx_cpl.conn,
                   rx_cpl.kind);
        rx_gap = 6 + $urandom % 20;
      end else if (rx_gap > 0) begin
        rx_gap--;
      end
      for (int s = 0; s < N_IN; s++) begin
        if (src_taken[s]) src_valid[s] = 1'b0;
        src_taken[s] = 1'b0;
        if (!src_valid[s] && (steady || ($urandom % 3) == 0)) begin
          automatic int pick = -1;
          for (int i = 0; i < src_q[s+1].size() && pick < 0; i++) begin
            if (!self_held(s + 1) || !full_seen[2][int'(src_q[s+1][i].qp)]) pick = i;
          end
          if (pick >= 0) begin
            src_cpl[s] = src_q[s+1][pick];
            src_q[s+1].delete(pick);
            src_valid[s] = 1'b1;
          end
        end
      end
      #0.1;
      for (int s = 0; s < N_IN; s++) begin
        if (src_valid[s] && src_ready[s]) begin
          cq_exp[int'(src_cpl[s].qp)][s+1].push_back(src_cpl[s]);
          handed(s + 1, src_cpl[s]);
          src_taken[s] = 1'b1;
          if ($test$plusargs("trace"))
            $display(
                "[%0d] handover src %0d qp %0d conn %h kind %0d",
                cycle,
                s + 1,
                src_cpl[s].qp,
                src_cpl[s].conn,
                src_cpl[s].kind
            );
        end
      end
      if (dut.local_cpl_valid && dut.local_cpl_ready) begin
        stored_tb[int'(dut.local_cpl.qp)]++;
        n_handed++;
      end
    end
  end

  // Sources with a ready are never held for store room. Each waits at most
  // for the five other sources of the round robin and for one receive entry,
  // which comes at most every seventh cycle and goes first.
  localparam int SRC_WAIT_MAX = 6;
  int src_wait[N_IN];
  int src_wait_worst = 0;
  bit watch_space = 1'b0;
  bit watch_peak = 1'b0;
  int store_peak = 0;

  initial begin
    for (int s = 0; s < N_IN; s++) src_wait[s] = 0;
    forever begin
      @(negedge clk);
      #0.1;
      if (rst_n) begin
        for (int s = 0; s < N_IN; s++) begin
          if (src_valid[s] && !src_ready[s]) begin
            src_wait[s]++;
            if (src_wait[s] > src_wait_worst) src_wait_worst = src_wait[s];
            if (src_wait[s] > SRC_WAIT_MAX)
              fail($sformatf("source %0d waits %0d cycles for the store", s + 1, src_wait[s]));
          end else begin
            src_wait[s] = 0;
          end
        end
        if ((src_valid != '0 || dut.local_cpl_valid) && !dut.u_cpl.accept_ok_r)
          fail("a source with a ready waits for store room");
        if (watch_space && !space_ok) fail("space_ok low");
        if (watch_peak) begin
          automatic int held = 0;
          for (int q = 0; q < N_QP; q++) held += stored_tb[q];
          if (held > store_peak) store_peak = held;
        end
      end
    end
  end

  // Host reaper: checks each new entry against the heads of the expected lists
  int reap_batch[N_QP];

  task automatic reap_one(input int q, output bit got);
    logic [7:0] b[32];
    logic [7:0] x[32];
    longint a = cq_base[q] + 32 * cq_head[q];
    bit match;
    got = 0;
    if (mem_rd(a + 31) [7] != cq_phase[q]) return;
    settle(q);
    for (int i = 0; i < 32; i++) b[i] = mem_rd(a + i);
    match = 0;
    for (int s = 0; s < N_SRC && !match; s++) begin
      if (cq_exp[q][s].size() > 0) begin
        cqe_bytes(cq_exp[q][s][0], cq_phase[q], x);
        if (x == b) begin
          match = 1;
          void'(cq_exp[q][s].pop_front());
          if ($test$plusargs("trace"))
            $display("[%0d] reaped qp %0d idx %0d source %0d", cycle, q, cq_head[q], s);
          if (s == SRC_LOCAL) begin
            sq_lo[q] = (sq_lo[q] + local_entries[q].pop_front()) % sq_size[q];
          end
        end
      end
    end
    if (!match) begin
      string m = "";
      for (int i = 0; i < 32; i++) m = {m, $sformatf("%02h", b[i])};
      for (int s = 0; s < N_SRC; s++) begin
        if (cq_exp[q][s].size() > 0) begin
          string t = "";
          cqe_bytes(cq_exp[q][s][0], cq_phase[q], x);
          for (int i = 0; i < 32; i++) t = {t, $sformatf("%02h", x[i])};
          $display("source %0d head: %s (%0d queued)", s, t, cq_exp[q][s].size());
        end
      end
      fail($sformatf("qp %0d entry %0d unexpected: %s", q, cq_head[q], m));
    end
    n_cqe++;
    reaped[q]++;
    cq_head[q] = (cq_head[q] + 1) % cq_size[q];
    if (cq_head[q] == 0) begin
      cq_phase[q] = !cq_phase[q];
      n_wraps++;
    end
    got = 1;
  endtask

  task automatic reaper();
    forever begin
      bit any = 0;
      for (int q = 0; q < N_QP; q++) begin
        if (cq_size[q] != 0 && reap_on[q]) begin
          bit got;
          reap_one(q, got);
          if (got) begin
            any = 1;
            reap_batch[q]++;
          end
          if (reap_batch[q] > 0 && (!got || reap_batch[q] >= 2)) begin
            cq_db_head[q] = cq_head[q];
            axil_write(qpr(q, CQ_HEAD), 32'(cq_head[q]));
            reap_batch[q] = 0;
          end
        end
      end
      if (!any) repeat (4) @(negedge clk);
    end
  endtask

  // Interrupt monitor
  typedef struct {
    int vector;
    longint at;
  } irq_rec_t;
  irq_rec_t irq_log[$];

  initial begin
    forever begin
      @(negedge clk);
      #0.2;
      if (irq_valid && irq_ready) irq_log.push_back('{int'(irq_vector), cycle});
    end
  end

  // Setup
  task automatic setup_qp(input int q, input int sq_log2, input int cq_log2, input longint sqb,
                          input longint cqb);
    sq_base[q] = sqb;
    sq_size[q] = 1 << sq_log2;
    sq_tail[q] = 0;
    sq_lo[q] = 0;
    cq_base[q] = cqb;
    cq_size[q] = 1 << cq_log2;
    cq_head[q] = 0;
    cq_db_head[q] = 0;
    cq_phase[q] = 1'b1;
    for (int i = 0; i < 32 * cq_size[q]; i++) mem[cqb+i] = 8'h00;
    axil_write(qpr(q, SQ_BASE_LO), sqb[31:0]);
    axil_write(qpr(q, SQ_BASE_HI), sqb[63:32]);
    axil_write(qpr(q, CQ_BASE_LO), cqb[31:0]);
    axil_write(qpr(q, CQ_BASE_HI), cqb[63:32]);
    axil_write(qpr(q, CQ_SIZE), 32'(cq_log2));
    axil_write(qpr(q, SQ_SIZE), 32'(sq_log2));
    axil_write(qpr(q, IRQ_VECTOR), 32'(100 + q));
    reap_on[q] = 1'b1;
  endtask

  task automatic ring_doorbell(input int q);
    axil_write(qpr(q, SQ_TAIL), 32'(sq_tail[q]));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_idle();
    for (int q = 0; q < N_QP; q++) begin
      settle(q);
      if (act_q[q].size() != 0) return 0;
      for (int s = 0; s < N_SRC; s++) if (cq_exp[q][s].size() != 0) return 0;
    end
    for (int s = 0; s < N_SRC - 1; s++) if (src_q[s].size() != 0) return 0;
    for (int s = 0; s < N_IN; s++) if (src_taken[s]) return 0;
    return (send_pending_qp < 0) && (src_valid == '0) && (report_q.size() == 0) &&
        (later_q.size() == 0) && (rd_q.size() == 0) && (wr_q.size() == 0);
  endfunction

  task automatic drain(input string phase, input int limit = 60000);
    int n = 0;
    while (!all_idle()) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        for (int q = 0; q < N_QP; q++) begin
          if (act_q[q].size() != 0) $display("qp %0d: %0d actions left", q, act_q[q].size());
          for (int s = 0; s < N_SRC; s++)
          if (cq_exp[q][s].size() != 0)
            $display("qp %0d source %0d: %0d completions left", q, s, cq_exp[q][s].size());
        end
        fail({"drain timed out in ", phase});
      end
    end
    wait_cycles(50);
  endtask

  // Random commands for one queue pair, posted in a few doorbell batches
  task automatic post_random(input int q, input int count);
    int posted = 0;
    while (posted < count) begin
      int batch = 1 + $urandom % 6;
      for (int i = 0; i < batch && posted < count; i++) begin
        entry_t e;
        entry_t e2;
        int r = $urandom % 100;
        logic [7:0] op;
        if (r < 30) op = OP_SEND;
        else if (r < 42) op = OP_POST_RECV;
        else if (r < 50) op = OP_CLOSE;
        else if (r < 55) op = OP_ABORT;
        else if (r < 60) op = OP_LISTEN;
        else if (r < 63) op = OP_UNLISTEN;
        else if (r < 68) op = OP_RAW_SEND;
        else if (r < 73) op = OP_RAW_POST_RECV;
        else if (r < 85) op = ($urandom % 2) ? OP_OFFLOAD : OP_CONNECT;
        else if (r < 88) op = 8'h83;
        else if (r < 91) op = 8'h00;
        else op = 8'h0B + 8'($urandom % 100);
        rand_entry(e, op);
        if (op == OP_SEND || op == OP_POST_RECV) begin
          int lr = $urandom % 10;
          logic [31:0] len = (lr == 0) ? 32'd0 : (lr == 1) ? 32'h8000_0001 : (lr == 2) ? 32'h8000_0000 : 32'(1 + $urandom % 100000);
          for (int k = 0; k < 4; k++) e[24+k] = len[8*k+:8];
        end
        if (op == OP_CLOSE || op == OP_ABORT) begin
          for (int k = 16; k < 64; k++) e[k] = 8'h00;
        end
        if (op == OP_OFFLOAD || op == OP_CONNECT) begin
          bit good = ($urandom % 8) != 0;
          if (sq_used(q) + 2 > sq_size[q] - 1) ring_doorbell(q);
          while (sq_used(q) + 2 > sq_size[q] - 1) wait_cycles(20);
          rand_entry(e2, good ? 8'h83 : OP_SEND);
          if (!good) for (int k = 24; k < 28; k++) e2[k] = 8'h00;
          put_entry(q, e);
          put_entry(q, e2);
          expect_command(q, e, e2, good);
          if (!good) expect_command(q, e2, e2, 0);
          posted += 2;
          // Sometimes ring the doorbell between the two entries
          if (good && ($urandom % 3) == 0) begin
            sq_tail[q] = (sq_tail[q] - 1 + sq_size[q]) % sq_size[q];
            ring_doorbell(q);
            wait_cycles(100 + $urandom % 200);
            sq_tail[q] = (sq_tail[q] + 1) % sq_size[q];
          end
        end else begin
          if (sq_used(q) + 1 > sq_size[q] - 1) ring_doorbell(q);
          while (sq_used(q) + 1 > sq_size[q] - 1) wait_cycles(20);
          put_entry(q, e);
          expect_command(q, e, e, 0);
          posted++;
        end
      end
      ring_doorbell(q);
      wait_cycles($urandom % 50);
    end
  endtask

  // Random entries on one source. Receive entries are command answers, and
  // owed entries wait for their report. Only bmj_exc writes RAW_SEND entries,
  // and the store takes one from any source as an answer.
  function automatic void inject_at(input int s, input cpl_req_t c);
    pending_t p;
    if (s == SRC_RX) c.kind = CQ_CMD;
    if (self_held(s) && c.kind == CQ_RAW_SEND) c.kind = CQ_SEND;
    if (owes(s, c)) begin
      p.src = s;
      p.cpl = c;
      p.due = 0;
      report_q.push_back(p);
    end else begin
      src_q[s].push_back(c);
    end
  endfunction

  task automatic inject(input int q, input int count);
    for (int i = 0; i < count; i++) begin
      inject_at($urandom % 5, rand_cpl(q));
    end
  endtask

  // Phases
  task automatic phase_reset_and_registers();
    logic [31:0] d;
    // Register access in the first cycle after reset
    @(negedge clk);
    check(!s_awready && !s_wready && !s_arready, "ready high in reset");
    check(!rd_valid && !wr_valid && !irq_valid && !ev_valid && !send_valid, "valid high in reset");
    s_araddr = 16'(R_ID);
    s_arvalid = 1'b1;
    rst_n = 1'b1;
    #0.1;
    check(s_arready, "arready low in the first cycle after reset");
    @(negedge clk);
    s_arvalid = 1'b0;
    s_rready  = 1'b1;
    #0.1;
    while (!s_rvalid) begin
      @(negedge clk);
      #0.1;
    end
    check(s_rdata == 32'h424D4A31, "ID read in the first cycle after reset");
    @(negedge clk);
    s_rready = 1'b0;

    expect_reg(R_ID, 32'h424D4A31);
    expect_reg(R_BUILD, {16'(N_CONN / 64), 8'(N_QP), 8'(DATA_W / 8)});
    expect_reg(R_CTRL, 0);
    expect_reg(R_STATUS, 0);
    expect_reg(R_MAC_LO, 0);
    expect_reg(R_MAC_HI, 0);
    expect_reg(R_IPV4, 0);
    for (int i = 0; i < 4; i++) expect_reg(R_IPV6_0 + 4 * i, 0);
    expect_reg(R_RTO_MIN, 200000);
    expect_reg(R_RTO_MAX, 16000000);
    expect_reg(R_DELACK, 1000);
    expect_reg(R_PACE_LEAD, 1800);
    expect_reg(R_TIME_WAIT, 60000000);
    expect_reg(R_KEEPALIVE, 0);
    expect_reg(R_RETRY, 32'h396F);
    expect_reg(R_RAW_QP, 0);
    expect_reg(R_SYN_RTO, 1000000);
    expect_reg(R_ISN_KEY, 0);
    expect_reg('h007C, 0);
    expect_reg('h2000, 0);
    for (int off = 0; off < 'h40; off += 4) expect_reg(qpr(N_QP - 1, off), 0);
    if (N_QP < 64) expect_reg(qpr(N_QP, 0), 0);

    // Read and write, with masks and byte strobes
    axil_write(R_MAC_LO, 32'h33445566);
    axil_write(R_MAC_HI, 32'hFFFF1122);
    axil_write(R_IPV4, 32'hC0A80102);
    for (int i = 0; i < 4; i++) axil_write(R_IPV6_0 + 4 * i, 32'h5A5A5A5A);
    for (int i = 0; i < 4; i++) axil_write(R_IPV6_0 + 4 * i, 32'h00001234, 4'b0011);
    for (int i = 0; i < 4; i++) expect_reg(R_IPV6_0 + 4 * i, 32'h5A5A1234);
    for (int i = 0; i < 4; i++) axil_write(R_IPV6_0 + 4 * i, 32'h20010DB8 + i);
    axil_write(R_RTO_MIN, 32'hFF123456);
    axil_write(R_RETRY, 32'h00001234, 4'b0001);
    axil_write(R_KEEPALIVE, 32'hDEADBEEF);
    axil_write(R_RAW_QP, 32'd3);
    axil_write(R_SYN_RTO, 32'hAB00_0BB8);
    axil_write(R_ISN_KEY, 32'h0123_4567);
    axil_write(R_ISN_KEY, 32'hFFFF_89FF, 4'b0010);
    expect_reg(R_SYN_RTO, 32'h0000_0BB8);
    expect_reg(R_ISN_KEY, 0);
    expect_reg(R_MAC_LO, 32'h33445566);
    expect_reg(R_MAC_HI, 32'h00001122);
    expect_reg(R_IPV4, 32'hC0A80102);
    expect_reg(R_RTO_MIN, 32'h00123456);
    expect_reg(R_RETRY, 32'h00003934);
    expect_reg(R_KEEPALIVE, 32'hDEADBEEF);
    check(cfg.local_mac == 48'h112233445566, "cfg MAC");
    check(cfg.local_ipv4 == 32'hC0A80102, "cfg IPv4");
    check(cfg.local_ipv6 == {32'h20010DB8, 32'h20010DB9, 32'h20010DBA, 32'h20010DBB}, "cfg IPv6");
    check(cfg.rto_min_us == 24'h123456 && cfg.rto_max_us == 24'd16000000, "cfg RTO");
    check(
        cfg.rtx_retries == 4 && cfg.syn_retries == 3 && cfg.keepalive_probes == 9 &&
          cfg.dupack_threshold == 3,
        "cfg retry fields");
    check(
        cfg.keepalive_us == 32'hDEADBEEF && cfg.raw_qp == 3 && cfg.delack_us == 1000 &&
          cfg.pace_lead_ns == 1800 && cfg.time_wait_us == 60000000,
        "cfg timers");
    check(cfg.syn_rto_us == 24'd3000 && cfg.isn_key == 32'h0123_8967, "cfg SYN timeout and ISN key");
    check(!cfg.enable, "cfg enable before CTRL write");

    // Queue-pair registers
    axil_write(qpr(2, SQ_BASE_LO), 32'h12345678);
    axil_write(qpr(2, SQ_BASE_HI), 32'h9ABCDEF0);
    axil_write(qpr(2, CQ_BASE_LO), 32'h8765437F);
    axil_write(qpr(2, COAL_TIME), 32'hFFFFFFFF);
    axil_write(qpr(2, COAL_COUNT), 32'hFFFF0010);
    axil_write(qpr(2, IRQ_VECTOR), 32'hFFFF_FFFF);
    axil_write(qpr(2, SQ_SIZE), 32'd20);
    axil_write(qpr(2, SQ_TAIL), 32'h00012345);
    expect_reg(qpr(2, SQ_BASE_LO), 32'h12345640);
    expect_reg(qpr(2, SQ_BASE_HI), 32'h9ABCDEF0);
    expect_reg(qpr(2, CQ_BASE_LO), 32'h87654360);
    expect_reg(qpr(2, COAL_TIME), 32'h00FFFFFF);
    expect_reg(qpr(2, COAL_COUNT), 32'h00000010);
    expect_reg(qpr(2, IRQ_VECTOR), 32'h000007FF);
    expect_reg(qpr(2, SQ_SIZE), 32'd16);
    expect_reg(qpr(2, SQ_TAIL), 32'h00002345);
    expect_reg(qpr(2, IRQ_ARM), 0);
    axil_write(qpr(2, SQ_SIZE), 32'd3);
    expect_reg(qpr(2, SQ_TAIL), 0);
    axil_write(qpr(2, SQ_TAIL), 32'd13);
    expect_reg(qpr(2, SQ_TAIL), 32'd5);
    expect_reg(qpr(2, SQ_HEAD), 0);
    axil_write(qpr(2, SQ_SIZE), 0);

    // Statistics: STAT_HI returns what the last STAT_LO read captured
    axil_read('h0080 + 8 * 4, d);
    check(d == stat_value(4) [31:0], "STAT_LO[4]");
    axil_read('h0084 + 8 * 9, d);
    check(d == stat_value(4) [63:32], "STAT_HI after STAT_LO[4]");
    axil_read('h0080 + 8 * 12, d);
    check(d == stat_value(12) [31:0], "STAT_LO[12]");
    axil_read('h0084, d);
    check(d == stat_value(12) [63:32], "STAT_HI after STAT_LO[12]");
    axil_read('h0080 + 8 * 47, d);
    check(d == stat_value(47) [31:0], "STAT_LO[47]");
    axil_read('h0080 + 8 * 48, d);
    check(d == 0, "the offset past STAT_HI[47]");
    axil_read('h0084, d);
    check(d == stat_value(47) [63:32], "STAT_HI after STAT_LO[47]");

    // Write and read issued in the same cycle: the write goes first
    axi_lock.get();
    @(negedge clk);
    s_awaddr  = 16'(R_IPV4);
    s_awvalid = 1'b1;
    s_wdata   = 32'h0A000001;
    s_wstrb   = 4'hF;
    s_wvalid  = 1'b1;
    s_araddr  = 16'(R_IPV4);
    s_arvalid = 1'b1;
    s_bready  = 1'b1;
    s_rready  = 1'b1;
    #0.1;
    check(s_awready && s_wready && s_arready, "idle subordinate not ready");
    @(negedge clk);
    s_awvalid = 1'b0;
    s_wvalid  = 1'b0;
    s_arvalid = 1'b0;
    #0.1;
    while (!s_rvalid) begin
      @(negedge clk);
      #0.1;
    end
    check(s_rdata == 32'h0A000001, "read in the cycle of a write did not see the write");
    @(negedge clk);
    s_bready = 1'b0;
    s_rready = 1'b0;
    axi_lock.put();

    // Doorbells written before INIT_DONE take effect after it
    init_done = 1'b1;
    wait_cycles(4);
    expect_reg(R_STATUS, 1);
    $display("[%0d] registers done", cycle);
  endtask

  task automatic phase_traffic();
    int qs[6] = '{0, 3, 7, N_QP - 1, 5, 9 % N_QP};
    setup_qp(0, 2, 2, 64'h0000_0001_0000_0000, 64'h0000_0002_0000_0000);
    setup_qp(3, 3, 2, 64'h0000_0001_0010_0000, 64'h0000_0002_0010_0000);
    setup_qp(7, 4, 3, 64'h0000_0001_0020_0000, 64'h0000_0002_0020_0000);
    setup_qp(N_QP - 1, 3, 3, 64'hFFFF_FFFF_FFFF_F000 - 64'h1000, 64'hFFFF_FFFF_0000_0000);
    setup_qp(5, 5, 4, 64'h0000_0001_0040_0000, 64'h0000_0002_0040_0000);
    setup_qp(9 % N_QP, 1, 1, 64'h0000_0001_0050_0000, 64'h0000_0002_0050_0000);
    // Doorbell before ENABLE: nothing may be fetched yet
    begin
      entry_t e;
      rand_entry(e, OP_ABORT);
      put_entry(0, e);
      expect_command(0, e, e, 0);
      ring_doorbell(0);
      wait_cycles(200);
      check(burst_hist[1] + burst_hist[2] + burst_hist[3] + burst_hist[4] == 0,
            "fetch while disabled");
    end
    axil_write(R_CTRL, 1);
    fork
      post_random(0, 60);
      post_random(3, 80);
      post_random(7, 120);
      post_random(N_QP - 1, 60);
      post_random(5, 100);
      begin
        for (int i = 0; i < 30; i++) begin
          inject(qs[$urandom%5], 1 + $urandom % 4);
          inject_at(SRC_RX, rand_cpl(qs[$urandom%5]));
          wait_cycles($urandom % 200);
        end
      end
    join
    drain("traffic");
    for (int i = 0; i < 5; i++) begin
      expect_reg(qpr(qs[i], SQ_HEAD), 32'(sq_tail[qs[i]]));
      expect_reg(qpr(qs[i], CQ_TAIL), 32'(cq_head[qs[i]]));
    end
    $display(
        "[%0d] traffic done: %0d events (%0d offloads), %0d sends (%0d refused), %0d raw, %0d local, %0d entries, %0d wraps",
        cycle, n_ev, n_offload, n_send, n_refused, n_raw, n_local, n_cqe, n_wraps);
    $display("bursts of 1..4 entries: %0d %0d %0d %0d", burst_hist[1], burst_hist[2],
             burst_hist[3], burst_hist[4]);
    for (int n = 1; n <= 4; n++) check(burst_hist[n] > 0, $sformatf("no burst of %0d entries", n));
    $display("%0d receive buffers offered, %0d refused", n_offers, n_offers_refused);
    check(n_offload > 0 && n_refused > 0 && n_raw > 0 && n_local > 0 && n_wraps > 4,
          "traffic coverage");
    check(n_offers > n_offers_refused && n_offers_refused > 0, "receive buffer offer coverage");
  endtask

  // One ring full and unreaped while another keeps completing. Both get more
  // entries than the full one's list limit. The held sources and the barrier
  // keep the full one's entries once it is flagged, the exception path goes
  // on past the limit, and the other queue pair's entries still go through.
  task automatic phase_full_ring();
    int a = 3;
    int b = 7;
    int held0;
    int given = 0;
    longint t0;
    reap_on[a] = 1'b0;
    wait_cycles(20);
    if (cq_db_head[a] != cq_head[a]) begin
      cq_db_head[a] = cq_head[a];
      axil_write(qpr(a, CQ_HEAD), 32'(cq_head[a]));
    end
    inject(a, 10);
    inject(b, 10);
    for (int i = 0; i < 30; i++) begin
      inject_at(SRC_PLACE + i % 3, rand_cpl(a));
      inject_at(SRC_CONN + i % 2, rand_cpl(b));
    end
    given = 40;

    // Unheld entries once the full ring is flagged
    t0 = cycle;
    while (!qp_full[a]) begin
      if (cycle - t0 > 20000) fail("full ring never flagged");
      wait_cycles(1);
    end
    for (int i = 0; i < 15; i++) begin
      cpl_req_t c = rand_cpl(a);
      if (c.kind == CQ_RAW_SEND) c.kind = CQ_RAW_RECV;
      inject_at(SRC_EXC, c);
      inject_at(SRC_EXC, rand_cpl(b));
    end
    given += 15;
    for (int i = 0; i < 200; i++) begin
      inject(b, 1);
      wait_cycles(10);
    end
    wait_cycles(500);

    // Only the full ring's entries wait, in its held sources and the barrier
    for (int s = 0; s < N_SRC - 1; s++) begin
      foreach (src_q[s][i])
        check(self_held(s) && int'(src_q[s][i].qp) == a, "source held by a full queue pair");
    end
    foreach (report_q[i])
      check(int'(report_q[i].cpl.qp) == a, "report held for a queue pair that is not full");
    check(later_q.size() == 0, "answer not offered");
    check(src_valid == '0, "source held by a full queue pair");
    for (int s = 0; s < N_SRC; s++)
      check(cq_exp[b][s].size() == 0, "other queue pair stalled by a full ring");
    expect_reg(qpr(a, CQ_TAIL), 32'((cq_head[a] + cq_size[a] - 1) % cq_size[a]));
    check(dut.u_cpl.list_cnt_r[a] > 29, "full ring's list not past its limit");
    held0 = reaped[a];
    reap_on[a] = 1'b1;
    drain("full ring");
    check(reaped[a] - held0 == given, "full ring did not deliver every held completion");
    $display("[%0d] full ring done", cycle);
  endtask

  // Entries of a queue pair whose ring is not reaped wait in its submission
  // ring once its list is at the limit, and so do raw posts of any ring while
  // RAW_QP's list is, while another ring's entries still dispatch
  task automatic wait_reg(input int addr, input logic [31:0] value, input string what);
    logic [31:0] d;
    longint t0 = cycle;
    do begin
      axil_read(addr, d);
      if (cycle - t0 > 20000) fail($sformatf("%s: register 0x%04h stays 0x%08h", what, addr, d));
    end while (d != value);
  endtask

  task automatic phase_held_dispatch();
    int a = 2;
    int b = 5;
    int r = int'(cfg.raw_qp);
    int ev0;
    int full0;
    logic [31:0] head;
    entry_t e;
    setup_qp(a, 6, 2, 64'h0000_0001_0060_0000, 64'h0000_0002_0060_0000);

    // Undefined opcodes on a ring that is not reaped
    reap_on[a] = 1'b0;
    for (int i = 0; i < 50; i++) begin
      rand_entry(e, 8'h0F);
      put_entry(a, e);
      expect_command(a, e, e, 0);
    end
    ring_doorbell(a);
    wait_reg(qpr(a, CQ_TAIL), 32'(cq_size[a] - 1), "unreaped ring not filled");
    wait_cycles(2000);
    ev0 = n_ev;
    rand_entry(e, OP_ABORT);
    for (int k = 16; k < 64; k++) e[k] = 8'h00;
    put_entry(b, e);
    expect_command(b, e, e, 0);
    ring_doorbell(b);
    wait_cycles(1000);
    check(n_ev - ev0 == 1, "entry of another ring held behind a full completion list");
    axil_read(qpr(a, SQ_HEAD), head);
    $display("[%0d] %0d entries on a ring of 4 unreaped completions: %0d taken, list %0d", cycle, 50,
             head, dut.u_cpl.list_cnt_r[a]);
    check(head >= 32 && head < 36, "entries taken past the full list");
    reap_on[a] = 1'b1;
    drain("held ring reaped again");
    expect_reg(qpr(a, SQ_HEAD), 32'(sq_tail[a]));

    // Raw posts past the limit while RAW_QP's ring is not reaped
    while (raw_posted != 0) wait_cycles(1);
    raw_consume = 1'b0;
    full0 = n_raw_full;
    reap_on[r] = 1'b0;
    wait_cycles(20);
    if (cq_db_head[r] != cq_head[r]) begin
      cq_db_head[r] = cq_head[r];
      axil_write(qpr(r, CQ_HEAD), 32'(cq_head[r]));
    end
    for (int i = 0; i < RAW_POST_LIMIT + 40; i++) begin
      rand_entry(e, OP_RAW_POST_RECV);
      put_entry(a, e);
      expect_command(a, e, e, 0);
    end
    ring_doorbell(a);
    wait_reg(qpr(r, CQ_TAIL), 32'((cq_head[r] + cq_size[r] - 1) % cq_size[r]), "RAW_QP ring not filled");
    wait_cycles(2000);
    ev0 = n_ev;
    rand_entry(e, OP_ABORT);
    for (int k = 16; k < 64; k++) e[k] = 8'h00;
    put_entry(b, e);
    expect_command(b, e, e, 0);
    ring_doorbell(b);
    wait_cycles(1000);
    check(n_ev - ev0 == 1, "entry of another ring held behind RAW_QP's full list");
    axil_read(qpr(a, SQ_HEAD), head);
    $display("[%0d] %0d raw posts with RAW_QP's ring unreaped: %0d refused, SQ_HEAD %0d", cycle,
             RAW_POST_LIMIT + 40, n_raw_full - full0, head);
    check(n_raw_full - full0 >= 32 && n_raw_full - full0 < 36, "raw posts refused past RAW_QP's full list");
    check(head != sq_tail[a], "raw posts taken past RAW_QP's full list");
    reap_on[r] = 1'b1;
    drain("RAW_QP reaped again");
    check(n_raw_full - full0 == 40, "raw posts past the limit refused");
    expect_reg(qpr(a, SQ_HEAD), 32'(sq_tail[a]));
    raw_consume = 1'b1;
    $display("[%0d] held dispatch done", cycle);
  endtask

  // Raw posts past the limit with no exception frames: the excess completes at
  // once, and entries behind the posts and on other rings still dispatch
  task automatic phase_raw_full();
    int a = 5;
    int b = 7;
    int full0;
    int raw0;
    int ev0;
    entry_t e;
    while (raw_posted != 0) wait_cycles(1);
    raw_consume = 1'b0;
    full0 = n_raw_full;
    raw0 = n_raw;
    ev0 = n_ev;
    for (int i = 0; i < RAW_POST_LIMIT + 4; i++) begin
      rand_entry(e, OP_RAW_POST_RECV);
      put_entry(a, e);
      expect_command(a, e, e, 0);
    end
    rand_entry(e, OP_CONN_STATS);
    put_entry(a, e);
    expect_command(a, e, e, 0);
    ring_doorbell(a);
    wait_cycles(200);
    rand_entry(e, OP_ABORT);
    for (int k = 16; k < 64; k++) e[k] = 8'h00;
    put_entry(b, e);
    expect_command(b, e, e, 0);
    ring_doorbell(b);
    drain("raw posts past the limit", 20000);
    check(raw_posted == RAW_POST_LIMIT, "raw buffers posted up to the limit");
    check(n_raw - raw0 == RAW_POST_LIMIT, "raw posts taken");
    check(n_raw_full - full0 == 4, "raw posts past the limit refused");
    check(n_ev - ev0 == 2, "entries behind the raw posts");
    // Buffers taken by frames make room again
    raw_consume = 1'b1;
    while (raw_posted > RAW_POST_LIMIT - 4) wait_cycles(1);
    for (int i = 0; i < 4; i++) begin
      rand_entry(e, OP_RAW_POST_RECV);
      put_entry(a, e);
      expect_command(a, e, e, 0);
    end
    ring_doorbell(a);
    drain("raw posts after room was made");
    check(n_raw_full - full0 == 4, "raw post refused with room");
    $display("[%0d] raw posts past the limit done: %0d refused in all", cycle, n_raw_full);
  endtask

  // A RAW_SEND entry answers a raw send only when bmj_exc writes it. On the
  // send and placement sources it owes nothing and is written as it came.
  task automatic phase_raw_send_kind();
    int q = 5;
    for (int s = SRC_PLACE; s <= SRC_TX; s++) begin
      cpl_req_t c = rand_cpl(q);
      c.kind = CQ_RAW_SEND;
      src_q[s].push_back(c);
    end
    drain("RAW_SEND entries of the send and placement sources");
    for (int i = 0; i < N_QP; i++) check(owed_tb[i] == 0, "answer owed at rest");
    $display("[%0d] RAW_SEND kind on other sources done", cycle);
  endtask

  function automatic int irq_count(input int vector);
    int n = 0;
    foreach (irq_log[i]) if (irq_log[i].vector == vector) n++;
    return n;
  endfunction

  task automatic inject_one(input int q);
    inject_at(SRC_PLACE + $urandom % 4, rand_cpl(q));
  endtask

  // Count and time coalescing, and the arm bit
  task automatic phase_interrupts();
    int q = 7;
    int v = 100 + q;
    longint t0;
    int r0;
    // Clear what the traffic phase counted
    axil_write(qpr(q, COAL_COUNT), 1);
    axil_write(qpr(q, IRQ_ARM), 1);
    wait_cycles(100);
    irq_log.delete();
    // Count: three completions per message
    axil_write(qpr(q, COAL_COUNT), 3);
    axil_write(qpr(q, COAL_TIME), 0);
    axil_write(qpr(q, IRQ_ARM), 1);
    inject_one(q);
    inject_one(q);
    drain("count 2");
    wait_cycles(100);
    check(irq_count(v) == 0, "interrupt before the count was reached");
    inject_one(q);
    drain("count 3");
    wait_cycles(100);
    check(irq_count(v) == 1, "no interrupt at the count");
    // Disarmed after the message: more completions raise nothing
    for (int i = 0; i < 4; i++) inject_one(q);
    drain("disarmed");
    wait_cycles(100);
    check(irq_count(v) == 1, "interrupt while disarmed");
    // Arming with the count already reached sends at once
    axil_write(qpr(q, IRQ_ARM), 1);
    wait_cycles(100);
    check(irq_count(v) == 2, "no interrupt when armed past the count");
    // COAL_COUNT 0 means every completion
    axil_write(qpr(q, COAL_COUNT), 0);
    axil_write(qpr(q, IRQ_ARM), 1);
    inject_one(q);
    drain("count 0");
    wait_cycles(100);
    check(irq_count(v) == 3, "COAL_COUNT 0 did not signal one completion");
    // Time: 5 us after the first completion counted
    axil_write(qpr(q, COAL_COUNT), 1000);
    axil_write(qpr(q, COAL_TIME), 5);
    axil_write(qpr(q, IRQ_ARM), 1);
    r0 = reaped[q];
    inject_one(q);
    while (reaped[q] == r0) wait_cycles(1);
    t0 = cycle;
    while (irq_count(v) < 4 && cycle - t0 < 20000) wait_cycles(1);
    check(irq_count(v) == 4, "no interrupt from the coalescing timer");
    // The completion is counted when its write response returns, shortly before the reaper sees it
    check((irq_log[$].at - t0) * 2 >= 5000 - 200, $sformatf(
          "timer interrupt early: %0d ns", (irq_log[$].at - t0) * 2));
    check((irq_log[$].at - t0) * 2 <= 5000 + 1500, $sformatf(
          "timer interrupt late: %0d ns", (irq_log[$].at - t0) * 2));
    check(irq_log[$].vector == v, "interrupt vector");
    // Timer expired while disarmed: sent when armed
    inject_one(q);
    drain("timer disarmed");
    wait_cycles(4000);
    check(irq_count(v) == 4, "timer interrupt while disarmed");
    axil_write(qpr(q, IRQ_ARM), 1);
    wait_cycles(100);
    check(irq_count(v) == 5, "no interrupt when armed after the timer expired");
    axil_write(qpr(q, COAL_TIME), 0);
    $display("[%0d] interrupts done", cycle);
  endtask

  // AXI errors on a completion write and on a fetch
  task automatic phase_errors();
    int a = 0;
    int b = 5;
    int va = 100 + a;
    int n0;
    entry_t e;
    axil_write(qpr(a, IRQ_ARM), 1);
    wait_cycles(100);
    irq_log.delete();
    axil_write(qpr(a, IRQ_ARM), 1);
    // Completion write error: the entry is lost, the ring stops, others continue
    wr_err_addr.push_back(cq_base[a] + 32 * cq_head[a]);
    begin
      inject_at(SRC_PLACE, rand_cpl(a));
      while (src_q[1].size() != 0 || src_valid[0]) wait_cycles(1);
      while (cq_exp[a][1].size() == 0) wait_cycles(1);
    end
    wait_cycles(300);
    expect_reg(qpr(a, QP_STATUS), 1);
    check(irq_count(va) == 1, "no interrupt on entering the error state");
    void'(cq_exp[a][1].pop_back());
    inject(a, 3);
    inject(b, 8);
    wait_cycles(2000);
    for (int s = 0; s < N_SRC; s++)
      check(cq_exp[b][s].size() == 0, "queue pair stalled by another in error");
    expect_reg(qpr(a, CQ_TAIL), 32'(cq_head[a]));
    axil_write(qpr(a, QP_STATUS), 1);
    expect_reg(qpr(a, QP_STATUS), 0);
    drain("write error");
    // Fetch error: the queue pair stops before the entry and refetches it once cleared
    n0 = n_ev;
    wr_err_addr.delete();
    rd_err_addr.push_back(sq_base[a] + 64 * sq_tail[a]);
    rand_entry(e, OP_ABORT);
    put_entry(a, e);
    expect_command(a, e, e, 0);
    axil_write(qpr(a, IRQ_ARM), 1);
    wait_cycles(100);
    irq_log.delete();
    axil_write(qpr(a, IRQ_ARM), 1);
    ring_doorbell(a);
    wait_cycles(500);
    expect_reg(qpr(a, QP_STATUS), 1);
    check(n_ev == n0, "entry of a failed fetch was dispatched");
    check(n_fetch_err == 1, "fetch error not injected");
    check(irq_count(va) == 1, "no interrupt on a fetch error");
    expect_reg(qpr(a, SQ_HEAD), 32'((sq_tail[a] + sq_size[a] - 1) % sq_size[a]));
    axil_write(qpr(a, QP_STATUS), 1);
    drain("fetch error");
    check(n_ev == n0 + 1, "entry not dispatched after the error was cleared");
    $display("[%0d] errors done", cycle);
  endtask

  // The store runs tight. Every queue pair but one stops reading a ring of two
  // entries and is given more answers, reports and entries of the held sources
  // than the store holds, while the one left must go on an entry at a time
  // within the bounds below.
  localparam int CPL_DEPTH = (N_QP == 64) ? 2048 : (N_QP == 16) ? 512 : 0;
  localparam int TIGHT_AT = CPL_DEPTH - 32 - 13 * N_QP - 31 - 2;
  localparam int UNHELD_MAX = 31;
  localparam int TIGHT_EVENTS = 24;
  localparam int TIGHT_REPORTS = 8;
  localparam int TIGHT_HELD = 8;
  localparam int TIGHT_K = 16;
  localparam int BEATS_PER_ENTRY = 512 / DATA_W;

  // With every handshake ready and read data unbroken, a completion is
  // written within this many cycles of its admission: the answer delay, one
  // cycle of offer order, a receive gap of 25, 2 cycles into and out of the
  // receive FIFO, 7 from the store's take to the write, and one writer pass
  // of 7 for another ring. Cycles are counted where the testbench sees the
  // handshakes.
  localparam int TIGHT_LAT_MAX = ANSWER_MAX + 1 + 25 + 2 + 7 + 7;
  // The next admission follows within 6 cycles from that write to the refetch
  // request, 43 of read delay, the beats of the ring's entries read ahead and
  // of the new chunk, 2 cycles for each stale chunk released and 4 of
  // dispatch.
  localparam int TIGHT_GAP_MAX = TIGHT_LAT_MAX + 6 + 43 + (TIGHT_K + 4) * BEATS_PER_ENTRY +
      2 * (TIGHT_K / 4) + 4;

  function automatic cpl_req_t closing_state(input int q);
    cpl_req_t c = '0;
    c.kind = CQ_STATE;
    c.qp = qp_id_t'(q);
    c.conn = conn_id_t'($urandom);
    c.inc = inc_t'($urandom);
    c.value0 = 32'd2;
    return c;
  endfunction

  // Events, and undefined opcodes unless events_only, in one doorbell
  task automatic post_tight(input int q, input int count, input bit events_only);
    for (int i = 0; i < count; i++) begin
      entry_t e;
      int pick = $urandom % (events_only ? 7 : 8);
      logic [7:0] op;
      op = (pick < 3) ? OP_ABORT : (pick < 5) ? OP_CONN_STATS : (pick < 6) ? OP_LISTEN :
          (pick < 7) ? OP_UNLISTEN : 8'h0F;
      rand_entry(e, op);
      if (op == OP_ABORT) for (int k = 16; k < 64; k++) e[k] = 8'h00;
      put_entry(q, e);
      expect_command(q, e, e, 0);
    end
    ring_doorbell(q);
  endtask

  // Entries in the store and answers owed, over every queue pair
  function automatic void store_totals(output int held, output int owed);
    held = 0;
    owed = 0;
    for (int q = 0; q < N_QP; q++) begin
      held += stored_tb[q];
      owed += owed_tb[q];
    end
  endfunction

  task automatic phase_tight();
    int r = 7;
    int raw = int'(cfg.raw_qp);
    int given[N_QP];
    int reaped0[N_QP];
    int held;
    int owed;
    int quiet;
    int last;
    longint t0;
    if (CPL_DEPTH == 0)
      fail($sformatf("no completion store depth known for %0d queue pairs", N_QP));
    for (int q = 0; q < N_QP; q++)
      check(stored_tb[q] == 0 && owed_tb[q] == 0,
            $sformatf("qp %0d not at rest before the tight store", q));

    // Rings of two entries, not read
    for (int q = 0; q < N_QP; q++) reap_on[q] = 1'b0;
    wait_cycles(50);
    for (int q = 0; q < N_QP; q++) begin
      longint sqb = 64'h0000_0003_0000_0000 + 64'(q) * 64'h1_0000;
      longint cqb = 64'h0000_0004_0000_0000 + 64'(q) * 64'h1000;
      setup_qp(q, 5, (q == r) ? 3 : 1, sqb, cqb);
      if (q != r) reap_on[q] = 1'b0;
      reaped0[q] = reaped[q];
      given[q] = 0;
    end

    // More answers and reports than the store holds
    store_peak = 0;
    watch_peak = 1'b1;
    for (int q = 0; q < N_QP; q++) begin
      if (q == r) continue;
      post_tight(q, TIGHT_EVENTS, 0);
      for (int i = 0; i < TIGHT_REPORTS; i++) inject_at(SRC_CONN, closing_state(q));
      for (int i = 0; i < TIGHT_HELD; i++) inject_at(SRC_PLACE + i % 2, rand_cpl(q));
      given[q] = TIGHT_EVENTS + TIGHT_REPORTS + TIGHT_HELD;
    end
    // Wait until nothing is taken, owed or read for a while. Reads of chunks
    // that rewinds left stale can take long to drain on a narrow port.
    t0 = cycle;
    quiet = 0;
    last = -1;
    while (quiet < 1000) begin
      wait_cycles(100);
      if (n_handed == last && later_q.size() == 0 && rd_q.size() == 0) quiet += 100;
      else quiet = 0;
      last = n_handed;
      if (cycle - t0 > 100000) fail("tight store never came to rest");
    end

    // Tight at rest, with 32 entries free, every answer taken and a flag per entry
    store_totals(held, owed);
    $display("[%0d] tight store at rest: %0d entries and %0d answers owed, TIGHT_AT %0d", cycle,
             held, owed, TIGHT_AT);
    check(held + owed >= TIGHT_AT, "store not tight at rest");
    check(held <= CPL_DEPTH - 32, "store past its last 32 free entries");
    for (int s = 0; s < N_SRC - 1; s++)
      if (!self_held(s)) check(src_q[s].size() == 0, "answer left waiting for store room");
    check(src_valid == '0, "answer left waiting for store room");
    for (int q = 0; q < N_QP; q++) begin
      settle(q);
      check(qp_full[q] == (stored_tb[q] + owed_tb[q] > 0), $sformatf(
            "qp %0d full flag %0d with %0d entries and %0d answers owed in a tight store", q,
            qp_full[q], stored_tb[q], owed_tb[q]));
      if (act_q[q].size() > 0) check(qp_full[q], $sformatf("qp %0d idle with entries left", q));
      for (int s = SRC_PLACE; s <= SRC_TX; s++)
        foreach (src_q[s][i])
          if (int'(src_q[s][i].qp) == q)
            check(qp_full[q], $sformatf("qp %0d entry held with no flag", q));
    end

    // Raw receive entries past RAW_QP's flag, as many as bmj_exc can write
    check(qp_full[raw], "RAW_QP not flagged in a tight store");
    for (int i = 0; i < UNHELD_MAX; i++) begin
      cpl_req_t c = rand_cpl(raw);
      c.kind = CQ_RAW_RECV;
      inject_at(SRC_EXC, c);
    end
    given[raw] += UNHELD_MAX;
    t0 = cycle;
    while (src_q[SRC_EXC].size() != 0 || src_valid[SRC_EXC-1]) begin
      if (cycle - t0 > 40 * UNHELD_MAX) fail("raw receive entries held in a tight store");
      wait_cycles(1);
    end
    wait_cycles(20);
    held = 0;
    for (int q = 0; q < N_QP; q++) held += stored_tb[q];
    check(held <= CPL_DEPTH - 32, "store past its last 32 free entries after raw receive entries");

    // The ring still read, with every handshake ready
    steady = 1'b1;
    ready_pct = 100;
    track_qp = r;
    track_count = 0;
    track_adm.delete();
    track_lat_max = TIGHT_LAT_MAX;
    track_gap_max = TIGHT_GAP_MAX;
    track_last = cycle;
    post_tight(r, TIGHT_K, 1);
    given[r] = TIGHT_K;
    t0 = cycle;
    while (track_count < TIGHT_K || track_adm.size() != 0) begin
      if (cycle - t0 > longint'(TIGHT_K + 1) * TIGHT_GAP_MAX)
        fail($sformatf("qp %0d took %0d of %0d entries in a tight store", r, track_count, TIGHT_K));
      wait_cycles(1);
    end
    t0 = cycle;
    while (reaped[r] - reaped0[r] < TIGHT_K) begin
      if (cycle - t0 > 2000) fail("completions of the ring still read not reaped");
      wait_cycles(1);
    end
    store_totals(held, owed);
    check(held + owed >= TIGHT_AT, "store no longer tight after the ring still read");
    track_qp = -1;
    steady = 1'b0;
    ready_pct = 70;
    watch_peak = 1'b0;
    $display("[%0d] %0d entries through a tight store: worst %0d cycles to the ring (bound %0d),",
             cycle, TIGHT_K, track_lat_worst, TIGHT_LAT_MAX,
             " %0d between admissions (bound %0d)", track_gap_worst, TIGHT_GAP_MAX);
    $display("most entries in the store and its receive FIFO: %0d of %0d", store_peak, CPL_DEPTH);

    // Everything once the rings are read again
    for (int q = 0; q < N_QP; q++) reap_on[q] = 1'b1;
    drain("tight store read again", 300000);
    for (int q = 0; q < N_QP; q++) begin
      check(reaped[q] - reaped0[q] == given[q], $sformatf("qp %0d reaped %0d of %0d completions", q,
            reaped[q] - reaped0[q], given[q]));
      expect_reg(qpr(q, SQ_HEAD), 32'(sq_tail[q]));
      expect_reg(qpr(q, CQ_TAIL), 32'(cq_head[q]));
    end
    $display("[%0d] tight store done: %0d rings stopped, %0d reports", cycle, N_QP - 1, n_reports);
  endtask

  initial begin
    for (int q = 0; q < N_QP; q++) begin
      sq_size[q] = 0;
      cq_size[q] = 0;
      reap_on[q] = 0;
      reaped[q] = 0;
      reap_batch[q] = 0;
      owed_tb[q] = 0;
      stored_tb[q] = 0;
    end
    wait_cycles(5);
    phase_reset_and_registers();
    watch_space = 1'b1;
    fork
      reaper();
    join_none
    if ($test$plusargs("raw_send_kind_only")) begin
      setup_qp(5, 5, 4, 64'h0000_0001_0040_0000, 64'h0000_0002_0040_0000);
      axil_write(R_CTRL, 1);
      phase_raw_send_kind();
      $display("TEST PASSED");
      $finish;
    end
    if ($test$plusargs("raw_full_only")) begin
      setup_qp(3, 3, 2, 64'h0000_0001_0010_0000, 64'h0000_0002_0010_0000);
      setup_qp(5, 5, 4, 64'h0000_0001_0040_0000, 64'h0000_0002_0040_0000);
      setup_qp(7, 4, 3, 64'h0000_0001_0020_0000, 64'h0000_0002_0020_0000);
      axil_write(R_CTRL, 1);
      phase_raw_full();
      phase_held_dispatch();
      $display("TEST PASSED");
      $finish;
    end
    phase_traffic();
    phase_raw_full();
    phase_full_ring();
    phase_held_dispatch();
    phase_interrupts();
    phase_errors();
    phase_tight();
    check(space_ok, "space_ok low at rest");
    $display("longest wait of a source for the store: %0d cycles", src_wait_worst);
    $display("TEST PASSED");
    $finish;
  end

endmodule

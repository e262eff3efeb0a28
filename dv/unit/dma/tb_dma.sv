// Testbench for bmj_dma against an AXI4 memory model and a frame buffer model
module tb_dma
  import bmj_pkg::*;
#(
    parameter int DATA_W   = 256,
    parameter int N_RTAG   = 64,
    parameter int N_WBURST = 128
);

  localparam int KEEP_W = DATA_W / 8;
  localparam int LANE_W = $clog2(KEEP_W);
  localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / KEEP_W);
  localparam int NQ = 3;
  localparam int SLOT_BEAT_W = FB_ADDR_W - SLOT_W;
  localparam int CLK_MHZ = 480;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // Test knobs
  int unsigned n_reads;
  int unsigned n_writes;
  int unsigned max_cycles;
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_pct;
  int unsigned gap_pct;
  int unsigned err_on;
  int unsigned perf;
  int unsigned min_gbps;

  initial begin
    if (!$value$plusargs("reads=%d", n_reads)) n_reads = 200;
    if (!$value$plusargs("writes=%d", n_writes)) n_writes = 300;
    if (!$value$plusargs("cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("lat_min=%d", lat_min)) lat_min = 2;
    if (!$value$plusargs("lat_max=%d", lat_max)) lat_max = 120;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("err=%d", err_on)) err_on = 1;
    if (!$value$plusargs("perf=%d", perf)) perf = 0;
    if (!$value$plusargs("min_gbps=%d", min_gbps)) min_gbps = 100;
  end

  // DUT
  logic [NQ-1:0] rd_valid;
  logic [NQ-1:0] rd_ready;
  dma_rd_req_t [NQ-1:0] rd_req;
  logic [NQ-1:0] rdd_valid;
  logic [DATA_W-1:0] rdd_data;
  logic [KEEP_W-1:0] rdd_keep;
  dma_rd_meta_t rdd_meta;
  logic [NQ-1:0] wr_valid;
  logic [NQ-1:0] wr_ready;
  dma_wr_req_t [NQ-1:0] wr_req;
  logic [NQ-1:0] wrr_valid;
  dma_wr_resp_t wrr;
  logic [NQ-1:0] src_valid;
  logic [7:0] src_user;
  logic fb_rd_en;
  logic [FB_ADDR_W-1:0] fb_rd_addr;
  logic [DATA_W-1:0] fb_rd_data;
  logic [AXI_ID_W-1:0] awid;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [DATA_W-1:0] wdata;
  logic [KEEP_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  bmj_dma #(
      .DATA_W   (DATA_W),
      .N_RTAG   (N_RTAG),
      .N_WBURST (N_WBURST),
      .N_RDQ    (NQ),
      .N_WRQ    (NQ),
      .FB_ADDR_W(FB_ADDR_W)
  ) dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_rd_valid  (rd_valid),
      .o_rd_ready  (rd_ready),
      .i_rd_req    (rd_req),
      .o_rdd_valid (rdd_valid),
      .o_rdd_data  (rdd_data),
      .o_rdd_keep  (rdd_keep),
      .o_rdd_meta  (rdd_meta),
      .i_wr_valid  (wr_valid),
      .o_wr_ready  (wr_ready),
      .i_wr_req    (wr_req),
      .o_wrr_valid (wrr_valid),
      .o_wrr       (wrr),
      .o_src_valid (src_valid),
      .o_src_user  (src_user),
      .o_fb_rd_en  (fb_rd_en),
      .o_fb_rd_addr(fb_rd_addr),
      .i_fb_rd_data(fb_rd_data),
      .o_m_awid    (awid),
      .o_m_awaddr  (awaddr),
      .o_m_awlen   (awlen),
      .o_m_awsize  (awsize),
      .o_m_awburst (awburst),
      .o_m_awvalid (awvalid),
      .i_m_awready (awready),
      .o_m_wdata   (wdata),
      .o_m_wstrb   (wstrb),
      .o_m_wlast   (wlast),
      .o_m_wvalid  (wvalid),
      .i_m_wready  (wready),
      .i_m_bid     (bid),
      .i_m_bresp   (bresp),
      .i_m_bvalid  (bvalid),
      .o_m_bready  (bready),
      .o_m_arid    (arid),
      .o_m_araddr  (araddr),
      .o_m_arlen   (arlen),
      .o_m_arsize  (arsize),
      .o_m_arburst (arburst),
      .o_m_arvalid (arvalid),
      .i_m_arready (arready),
      .i_m_rid     (rid),
      .i_m_rdata   (rdata),
      .i_m_rresp   (rresp),
      .i_m_rlast   (rlast),
      .i_m_rvalid  (rvalid),
      .o_m_rready  (rready)
  );

  // Drivers per queue; whole-vector writes from several threads would race
  logic rd_valid_q[NQ];
  dma_rd_req_t rd_req_q[NQ];
  logic wr_valid_q[NQ];
  dma_wr_req_t wr_req_q[NQ];

  always_comb begin
    for (int q = 0; q < NQ; q++) begin
      rd_valid[q] = rd_valid_q[q];
      rd_req[q]   = rd_req_q[q];
      wr_valid[q] = wr_valid_q[q];
      wr_req[q]   = wr_req_q[q];
    end
  end

  // Reference contents
  function automatic logic [7:0] host_byte(input longint unsigned addr);
    longint unsigned x;
    x = addr * 64'h9E37_79B9_7F4A_7C15;
    return x[47:40] ^ addr[7:0];
  endfunction

  function automatic logic [7:0] fb_byte(input int unsigned slot, input int unsigned off);
    int unsigned x;
    x = (slot * 2048 + off) * 32'h2545_F491;
    return x[23:16] ^ 8'(off);
  endfunction

  // A beat address that answers with an error response
  function automatic logic bad_beat(input longint unsigned beat_addr);
    longint unsigned x;
    if (err_on == 0) return 1'b0;
    x = (beat_addr >> LANE_W) * 64'hD6E8_FEB8_6659_FD93;
    return x[52:41] == 12'd0;
  endfunction

  int unsigned cycle;
  int unsigned rd_err_count;
  int unsigned wr_err_count;
  int errors;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    $display("TEST FAILED");
    $fatal(1, msg);
  endfunction

  // Expected read requests per queue, in issue order
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned dst_off;
    int unsigned user;
    int unsigned beat;
    bit err;
  } rd_exp_t;

  rd_exp_t rd_exp[NQ][$];
  int unsigned rd_issued[NQ];
  int unsigned rd_done[NQ];
  longint unsigned rd_bytes;
  longint unsigned rd_beats_out;

  function automatic bit read_err(input longint unsigned addr, input int unsigned len);
    longint unsigned b;
    bit e;
    e = 1'b0;
    for (b = addr >> LANE_W; b <= (addr + len - 1) >> LANE_W; b++) begin
      e |= bad_beat(b << LANE_W);
    end
    return e;
  endfunction

  // Expected write requests per queue, in issue order
  typedef struct {
    longint unsigned addr;
    int unsigned len;
    int unsigned user;
    bit err;
  } wr_exp_t;

  wr_exp_t wr_exp[NQ][$];
  int unsigned wr_issued[NQ];
  int unsigned wr_done[NQ];
  logic [7:0] exp_wmem[longint unsigned];
  logic [7:0] wmem[longint unsigned];
  longint unsigned wr_ptr;

  function automatic bit write_err(input longint unsigned addr, input int unsigned len);
    longint unsigned b;
    bit e;
    e = 1'b0;
    for (b = addr >> LANE_W; b <= (addr + len - 1) >> LANE_W; b++) begin
      e |= bad_beat(b << LANE_W);
    end
    return e;
  endfunction

  // Request generation
  function automatic int unsigned rand_len();
    int unsigned pick;
    pick = $urandom % 100;
    if (pick < 35) return 1 + $urandom % 64;
    if (pick < 70) return 65 + $urandom % 1984;
    return 2049 + $urandom % 14336;
  endfunction

  task automatic new_read(input int q);
    dma_rd_req_t r;
    rd_exp_t e;
    r = '0;
    if (perf != 0) begin
      r.len  = 16'd1448;
      r.addr = 64'h0000_0040_0000_0000 + 64'($urandom % (1 << 30));
    end else begin
      r.len  = 16'(rand_len());
      r.addr = {24'h0, 8'($urandom % 4), 32'($urandom)};
      if ($urandom % 8 == 0) begin
        r.addr[11:0] = 12'hFFF - 12'($urandom % 64);
      end
    end
    r.dst_off = 11'($urandom);
    r.user = 8'($urandom);
    rd_req_q[q]   <= r;
    rd_valid_q[q] <= 1'b1;
    e.addr = r.addr;
    e.len = r.len;
    e.dst_off = r.dst_off;
    e.user = r.user;
    e.beat = 0;
    e.err = read_err(r.addr, r.len);
    rd_exp[q].push_back(e);
    rd_issued[q]++;
  endtask


  task automatic new_write(input int q);
    dma_wr_req_t r;
    wr_exp_t e;
    int unsigned gap;
    r = '0;
    r.src_inline = (q == 2) || ($urandom % 8 == 0);
    if (r.src_inline) begin
      r.len = 16'(1 + $urandom % 32);
      for (int i = 0; i < 8; i++) r.inline_data[32*i+:32] = $urandom;
    end else begin
      int unsigned off;
      int unsigned room;
      int unsigned len;
      off = $urandom % 2048;
      room = 2048 - off;
      r.fb_slot = SLOT_W'($urandom);
      r.fb_off = 11'(off);
      len = $urandom;
      len = 1 + len % room;
      if (($urandom % 4 == 0) && (room > 16)) len = 1 + len % 16;
      r.len = len[15:0];
      if (off + r.len > 2048)
        fail($sformatf("testbench frame offset past the slot %0d %0d %0d", off, room, r.len));
    end
    gap = ($urandom % 8 == 0) ? $urandom % 5000 : $urandom % 100;
    r.addr = wr_ptr + gap;
    wr_ptr = r.addr + r.len;
    r.user = 8'($urandom);
    for (int i = 0; i < int'(r.len); i++) begin
      exp_wmem[r.addr+i] = r.src_inline ? r.inline_data[8*i+:8] : fb_byte(r.fb_slot, r.fb_off + i);
    end
    wr_req_q[q]   <= r;
    wr_valid_q[q] <= 1'b1;
    e.addr = r.addr;
    e.len  = r.len;
    e.user = r.user;
    e.err  = write_err(r.addr, r.len);
    wr_exp[q].push_back(e);
    wr_issued[q]++;
  endtask

  // Frame buffer model, two-cycle latency
  logic fb_en_r;
  logic [FB_ADDR_W-1:0] fb_addr_r;

  always @(posedge clk) begin
    fb_en_r   <= fb_rd_en;
    fb_addr_r <= fb_rd_addr;
    if (fb_en_r) begin
      for (int l = 0; l < KEEP_W; l++) begin
        fb_rd_data[8*l+:8] <=
            fb_byte(fb_addr_r[FB_ADDR_W-1-:SLOT_W], fb_addr_r[FB_ADDR_W-SLOT_W-1:0] * KEEP_W + l);
      end
    end else begin
      fb_rd_data <= 'x;
    end
  end

  // Source-done events: in acceptance order, each after every frame buffer
  // beat of its request has been read and returned
  typedef struct {
    int q;
    int unsigned user;
    int unsigned slot;
    int unsigned first_beat;
    int unsigned beats;
    int unsigned read;
    int unsigned last_read;
  } src_exp_t;

  src_exp_t src_exp[$];
  int unsigned src_done[NQ];
  int unsigned src_events;
  int unsigned resp_seen[NQ];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fb_rd_en) begin
        int k;
        k = 0;
        while ((k < src_exp.size()) && (src_exp[k].read == src_exp[k].beats)) k++;
        if (k == src_exp.size()) fail("frame buffer read with no request waiting for one");
        if (fb_rd_addr != FB_ADDR_W'({SLOT_W'(src_exp[k].slot), SLOT_BEAT_W'(src_exp[k].first_beat + src_exp[k].read)}))
          fail($sformatf("frame buffer read of %h, expected slot %0d beat %0d", fb_rd_addr, src_exp[k].slot,
                         src_exp[k].first_beat + src_exp[k].read));
        src_exp[k].read++;
        src_exp[k].last_read = cycle;
      end
      if (src_valid != '0) begin
        src_exp_t e;
        if ($countones(src_valid) > 1) fail("source-done valid not one-hot");
        if (src_exp.size() == 0) fail("source-done event with no request");
        e = src_exp.pop_front();
        if (src_valid != NQ'(1 << e.q))
          fail($sformatf("source-done event on queue mask %b, expected queue %0d", src_valid, e.q));
        if (src_user != 8'(e.user)) fail("source-done user field");
        if (e.read != e.beats)
          fail($sformatf("source-done event after %0d of %0d frame buffer reads", e.read, e.beats));
        if ((e.beats != 0) && (cycle < e.last_read + 2)) fail("source-done event before the last beat returned");
        src_done[e.q]++;
        src_events++;
      end
      for (int q = 0; q < NQ; q++) begin
        if (wr_valid[q] && wr_ready[q]) begin
          src_exp_t e;
          e.q = q;
          e.user = wr_req[q].user;
          e.slot = wr_req[q].fb_slot;
          e.first_beat = wr_req[q].fb_off / KEEP_W;
          e.beats = wr_req[q].src_inline ? 0 :
              (wr_req[q].fb_off % KEEP_W + wr_req[q].len + KEEP_W - 1) / KEEP_W;
          e.read = 0;
          e.last_read = 0;
          src_exp.push_back(e);
        end
        if (wrr_valid[q]) begin
          if (src_done[q] <= resp_seen[q]) fail("write response before its source-done event");
          resp_seen[q]++;
        end
      end
    end
  end

  // AXI read model
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    int unsigned due;
  } rburst_t;

  rburst_t rq[$];
  bit id_busy[64];
  int unsigned tag_hist[int];
  longint unsigned tag_sum;
  int unsigned tag_max;

  function automatic void check_burst(input longint unsigned a, input int unsigned len,
                                      input int unsigned size, input int unsigned burst);
    if (size != LANE_W) fail("burst size");
    if (burst != 1) fail("burst type");
    if ((len + 1) * KEEP_W > 256) fail("burst longer than 256 bytes");
    if (a[LANE_W-1:0] != 0) fail("burst not beat aligned");
    if ((a & 64'hFFF) + (len + 1) * KEEP_W > 4096) fail("burst crosses 4 KB");
  endfunction

  function automatic int unsigned latency();
    if (perf != 0) return lat_min;
    if ($urandom % 10 == 0) return lat_min + $urandom % (4 * lat_max + 1);
    return lat_min + $urandom % (lat_max - lat_min + 1);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rq.delete();
      for (int i = 0; i < 64; i++) id_busy[i] = 1'b0;
    end else begin
      rburst_t b;
      int pick;
      int cand[$];
      if (arvalid && arready) begin
        check_burst(araddr, arlen, arsize, arburst);
        if (id_busy[arid]) fail("read ID reused while outstanding");
        id_busy[arid] = 1'b1;
        b.id = arid;
        b.addr = araddr;
        b.len = arlen;
        b.beat = 0;
        b.due = cycle + latency();
        rq.push_back(b);
      end
      arready <= (perf != 0) || ($urandom % 100 < ready_pct);

      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        cand.delete();
        for (int i = 0; i < rq.size(); i++) begin
          if (rq[i].due <= cycle) cand.push_back(i);
        end
        if ((cand.size() != 0) && ((perf != 0) || ($urandom % 100 >= gap_pct))) begin
          pick = (perf != 0) ? cand[0] : cand[$urandom%cand.size()];
          for (int l = 0; l < KEEP_W; l++) begin
            rdata[8*l+:8] <= host_byte(rq[pick].addr + rq[pick].beat * KEEP_W + l);
          end
          rid <= AXI_ID_W'(rq[pick].id);
          rresp <= bad_beat(
              rq[pick].addr + rq[pick].beat * KEEP_W
          ) ? (($urandom % 2 == 0) ? 2'b10 : 2'b11) : 2'b00;
          rlast <= (rq[pick].beat == rq[pick].len);
          rvalid <= 1'b1;
          if (rq[pick].beat == rq[pick].len) begin
            id_busy[rq[pick].id] = 1'b0;
            rq.delete(pick);
          end else begin
            rq[pick].beat++;
          end
        end
      end
    end
  end

  // AXI write model
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned len;
    int unsigned beat;
    bit err;
  } wburst_t;

  typedef struct {
    int unsigned id;
    int unsigned due;
    bit err;
  } bresp_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [KEEP_W-1:0] strb;
    logic last;
  } wbeat_t;

  wburst_t awq[$];
  wbeat_t  wq [$];
  bresp_t  bq [$];

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      awq.delete();
      wq.delete();
      bq.delete();
    end else begin
      wburst_t a;
      bresp_t r;
      int cand[$];
      bit seen[64];
      int pick;
      if (awvalid && awready) begin
        check_burst(awaddr, awlen, awsize, awburst);
        a.id   = awid;
        a.addr = awaddr;
        a.len  = awlen;
        a.beat = 0;
        a.err  = 1'b0;
        awq.push_back(a);
      end
      if ($test$plusargs("trace") && awvalid && awready)
        $display("%0d aw %h len %0d id %0d", cycle, awaddr, awlen, awid);
      if ($test$plusargs("trace") && wvalid && wready)
        $display("%0d w strb %h last %0d", cycle, wstrb, wlast);
      if (wvalid && wready) begin
        wbeat_t w;
        w.data = wdata;
        w.strb = wstrb;
        w.last = wlast;
        wq.push_back(w);
      end
      while ((awq.size() != 0) && (wq.size() != 0)) begin
        longint unsigned base;
        wbeat_t w;
        w = wq.pop_front();
        base = awq[0].addr + awq[0].beat * KEEP_W;
        if (w.last != (awq[0].beat == awq[0].len)) fail("wlast misplaced");
        for (int l = 0; l < KEEP_W; l++) begin
          if (w.strb[l]) begin
            if (!exp_wmem.exists(base + l)) begin
              fail($sformatf("write to unexpected byte %h", base + l));
            end
            if (exp_wmem[base+l] !== w.data[8*l+:8]) begin
              fail($sformatf(
                   "write byte %h is %h, expected %h", base + l, w.data[8*l+:8], exp_wmem[base+l]));
            end
            if (wmem.exists(base + l)) fail($sformatf("byte %h written twice", base + l));
            wmem[base+l] = w.data[8*l+:8];
          end
        end
        awq[0].err |= bad_beat(base);
        if (awq[0].beat == awq[0].len) begin
          r.id  = awq[0].id;
          r.due = cycle + latency();
          r.err = awq[0].err;
          bq.push_back(r);
          void'(awq.pop_front());
        end else begin
          awq[0].beat++;
        end
      end
      awready <= ($urandom % 100 < ready_pct);
      wready  <= ($urandom % 100 < ready_pct);

      // Oldest response of each ID may go, in any order across IDs
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        cand.delete();
        for (int i = 0; i < 64; i++) seen[i] = 1'b0;
        for (int i = 0; i < bq.size(); i++) begin
          if (!seen[bq[i].id]) begin
            seen[bq[i].id] = 1'b1;
            if (bq[i].due <= cycle) cand.push_back(i);
          end
        end
        if ((cand.size() != 0) && ($urandom % 100 >= gap_pct)) begin
          pick = cand[$urandom%cand.size()];
          bid <= AXI_ID_W'(bq[pick].id);
          bresp <= bq[pick].err ? (($urandom % 2 == 0) ? 2'b10 : 2'b11) : 2'b00;
          bvalid <= 1'b1;
          bq.delete(pick);
        end
      end
    end
  end

  // Client checks
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if ($countones(rdd_valid) > 1) fail("read data valid not one-hot");
      for (int q = 0; q < NQ; q++) begin
        if (rdd_valid[q]) begin
          rd_exp_t e;
          int unsigned lane0;
          int unsigned beats;
          if (rd_exp[q].size() == 0) fail("read data with no request");
          e = rd_exp[q][0];
          lane0 = e.dst_off % KEEP_W;
          beats = (lane0 + e.len + KEEP_W - 1) / KEEP_W;
          for (int l = 0; l < KEEP_W; l++) begin
            int pos;
            bit want;
            pos  = int'(e.beat * KEEP_W + l) - int'(lane0);
            want = (pos >= 0) && (pos < int'(e.len));
            if (rdd_keep[l] != want) begin
              fail($sformatf(
                   "queue %0d keep lane %0d beat %0d is %0d (addr %h len %0d dst %0d)",
                   q,
                   l,
                   e.beat,
                   rdd_keep[l],
                   e.addr,
                   e.len,
                   e.dst_off
                   ));
            end
            if (want && (rdd_data[8*l+:8] !== host_byte(e.addr + pos))) begin
              fail($sformatf(
                   "queue %0d read byte %0d of %h is %h, expected %h",
                   q,
                   pos,
                   e.addr,
                   rdd_data[8*l+:8],
                   host_byte(
                       e.addr + pos
                   )
                   ));
            end
            if (want) rd_bytes++;
          end
          rd_beats_out++;
          if (rdd_meta.user != 8'(e.user)) fail("read user field");
          if (rdd_meta.last != (e.beat + 1 == beats)) fail("read last flag");
          if (!e.err && rdd_meta.err) fail("read err without an error response");
          if (rdd_meta.last) begin
            if (e.err && !rdd_meta.err) fail("read error response not reported");
            rd_err_count += int'(e.err);
            void'(rd_exp[q].pop_front());
            rd_done[q]++;
          end else begin
            rd_exp[q][0].beat++;
          end
        end
        if (wrr_valid[q]) begin
          wr_exp_t e;
          if (wr_exp[q].size() == 0) fail("write response with no request");
          e = wr_exp[q].pop_front();
          if (wrr.user != 8'(e.user)) fail("write response user field");
          if (wrr.err != e.err)
            fail($sformatf("write response err %0d, expected %0d", wrr.err, e.err));
          for (int i = 0; i < int'(e.len); i++) begin
            if (!wmem.exists(e.addr + i)) fail("write response before its data");
          end
          wr_done[q]++;
          wr_err_count += int'(e.err);
        end
      end
      if ($countones(wrr_valid) > 1) fail("write response valid not one-hot");
    end
  end

  always @(posedge clk) begin
    if ($test$plusargs("trace") && rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        if (rd_valid[q] && rd_ready[q])
          $display(
              "%0d accept q%0d addr %h len %0d dst %0d",
              cycle,
              q,
              rd_req[q].addr,
              rd_req[q].len,
              rd_req[q].dst_off
          );
        if (wr_valid[q] && wr_ready[q])
          $display(
              "%0d waccept q%0d addr %h len %0d inl %0d off %0d",
              cycle,
              q,
              wr_req[q].addr,
              wr_req[q].len,
              wr_req[q].src_inline,
              wr_req[q].fb_off
          );
        if (rdd_valid[q])
          $display("%0d data q%0d keep %h last %0d", cycle, q, rdd_keep, rdd_meta.last);
      end
    end
  end

  // Tag occupancy
  always @(posedge clk) begin
    if (rst_n && dut.u_rd.tags_ready_r) begin
      int unsigned busy;
      busy = N_RTAG - int'(dut.u_rd.tag_free_count);
      tag_sum += busy;
      if (busy > tag_max) tag_max = busy;
    end
  end

  // Stimulus
  task automatic read_thread(input int q);
    for (int n = 0; n < int'(n_reads); n++) begin
      new_read(q);
      @(negedge clk);
      while (!rd_ready[q]) @(negedge clk);
      @(posedge clk);
      rd_valid_q[q] <= 1'b0;
      repeat ($urandom % 4) @(posedge clk);
    end
  endtask

  task automatic write_thread(input int q);
    for (int n = 0; n < int'(n_writes); n++) begin
      new_write(q);
      @(negedge clk);
      while (!wr_ready[q]) @(negedge clk);
      @(posedge clk);
      wr_valid_q[q] <= 1'b0;
      repeat ($urandom % 4) @(posedge clk);
    end
  endtask

  int unsigned perf_start;
  longint unsigned perf_bytes0;

  initial begin
    for (int q = 0; q < NQ; q++) begin
      rd_valid_q[q] = 1'b0;
      wr_valid_q[q] = 1'b0;
      rd_req_q[q]   = '0;
      wr_req_q[q]   = '0;
    end
    wr_ptr = 64'h0000_12FF_FFF8_0000;
    cycle = 0;
    tag_sum = 0;
    tag_max = 0;
    rd_bytes = 0;
    rd_beats_out = 0;
    if (perf != 0) begin
      lat_min = 480;
      ready_pct = 100;
      gap_pct = 0;
      err_on = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    fork
      begin
        while (cycle < max_cycles) @(posedge clk);
        fail("watchdog: test did not finish");
      end
      begin
        if (perf != 0) begin
          fork
            forever begin
              new_read(1);
              @(negedge clk);
              while (!rd_ready[1]) @(negedge clk);
              @(posedge clk);
            end
          join_none
          repeat (3000) @(posedge clk);
          perf_start  = cycle;
          perf_bytes0 = rd_bytes;
          repeat (20000) @(posedge clk);
          begin
            real bytes_per_cycle;
            real gbps;
            bytes_per_cycle = real'(rd_bytes - perf_bytes0) / real'(cycle - perf_start);
            gbps = bytes_per_cycle * 8.0 * CLK_MHZ / 1000.0;
            $display("read throughput: %0.1f Gb/s (%0.2f bytes/cycle) of 1448-byte requests", gbps,
                     bytes_per_cycle);
            $display("read latency %0d cycles, tags busy: mean %0.1f, max %0d of %0d", lat_min,
                     real'(tag_sum) / real'(cycle), tag_max, N_RTAG);
            if (gbps < real'(min_gbps)) fail($sformatf("throughput below %0d Gb/s", min_gbps));
          end
        end else begin
          fork
            read_thread(0);
            read_thread(1);
            read_thread(2);
            write_thread(0);
            write_thread(1);
            write_thread(2);
          join
          while ((rd_done[0] + rd_done[1] + rd_done[2] < 3 * n_reads) ||
                 (wr_done[0] + wr_done[1] + wr_done[2] < 3 * n_writes)) begin
            @(posedge clk);
          end
          repeat (200) @(posedge clk);
          foreach (exp_wmem[a]) begin
            if (!wmem.exists(a)) fail($sformatf("byte %h never written", a));
          end
          for (int q = 0; q < NQ; q++) begin
            if ((rd_exp[q].size() != 0) || (wr_exp[q].size() != 0)) fail("requests left over");
          end
          if ((src_exp.size() != 0) || (src_events != 3 * n_writes)) fail("source-done events missing");
          $display("reads %0d, %0d bytes checked; writes %0d, %0d bytes checked; %0d cycles",
                   3 * n_reads, rd_bytes, 3 * n_writes, exp_wmem.size(), cycle);
          $display("error responses: %0d reads, %0d writes", rd_err_count, wr_err_count);
          $display("tags busy: mean %0.1f, max %0d of %0d", real'(tag_sum) / real'(cycle), tag_max,
                   N_RTAG);
        end
        $display("TEST PASSED");
        $finish;
      end
    join_any
  end

endmodule

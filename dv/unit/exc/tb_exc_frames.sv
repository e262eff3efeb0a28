// Testbench of bmj_rx_parse into bmj_exc with the scapy frames of dv/cases
module tb_exc_frames;
  import bmj_pkg::*;

  parameter int DATA_W = 256;
  localparam int BYTES = DATA_W / 8;
  localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / BYTES);
  localparam qp_id_t RAW_QP = 6'd3;
  localparam int BUF_LEN = 2048;
  localparam logic [63:0] BUF_BASE = 64'h7000_0000;

  `include "exc_frames.svh"

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic [DATA_W-1:0] tdata;
  logic [BYTES-1:0] tkeep;
  logic tlast;
  logic tvalid;
  logic tready;
  logic seg_valid;
  rx_seg_t seg;
  logic verdict_valid;
  logic [SLOT_W-1:0] verdict_slot;
  logic verdict_ok;
  logic exc_valid;
  exc_notice_t exc;
  logic place_free_valid;
  logic [SLOT_W-1:0] place_free_slot;
  logic exc_free_valid;
  logic [SLOT_W-1:0] exc_free_slot;
  logic fb_rd_en;
  logic [FB_ADDR_W-1:0] fb_rd_addr;
  logic [DATA_W-1:0] fb_rd_data;
  logic [N_STATS-1:0] parse_stat;
  logic post_valid;
  logic post_ready;
  raw_req_t post;
  logic send_ready;
  logic wr_valid;
  logic wr_ready;
  dma_wr_req_t wr_req;
  logic wrr_valid;
  dma_wr_resp_t wrr;
  logic rd_valid;
  dma_rd_req_t rd_req;
  logic raw_valid;
  logic [DATA_W-1:0] raw_data;
  logic [BYTES-1:0] raw_keep;
  logic raw_last;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic [N_STATS-1:0] exc_stat;

  bmj_rx_parse #(
      .DATA_W(DATA_W)
  ) u_parse (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cfg             (cfg),
      .i_init_done       (1'b1),
      .i_cycle           (stamp_t'(cycle)),
      .i_rx_tdata        (tdata),
      .i_rx_tkeep        (tkeep),
      .i_rx_tlast        (tlast),
      .i_rx_tuser        (1'b0),
      .i_rx_tvalid       (tvalid),
      .o_rx_tready       (tready),
      .o_seg_valid       (seg_valid),
      .o_seg             (seg),
      .o_verdict_valid   (verdict_valid),
      .o_verdict_slot    (verdict_slot),
      .o_verdict_ok      (verdict_ok),
      .o_exc_valid       (exc_valid),
      .o_exc             (exc),
      .i_place_free_valid(place_free_valid),
      .i_place_free_slot (place_free_slot),
      .i_exc_free_valid  (exc_free_valid),
      .i_exc_free_slot   (exc_free_slot),
      .i_fb_rd_en        (fb_rd_en),
      .i_fb_rd_addr      (fb_rd_addr),
      .o_fb_rd_data      (fb_rd_data),
      .o_stat_inc        (parse_stat)
  );

  bmj_exc #(
      .DATA_W(DATA_W)
  ) u_exc (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_exc_valid     (exc_valid),
      .i_exc           (exc),
      .o_free_valid    (exc_free_valid),
      .o_free_slot     (exc_free_slot),
      .i_raw_post_valid(post_valid),
      .o_raw_post_ready(post_ready),
      .i_raw_post      (post),
      .i_raw_send_valid(1'b0),
      .o_raw_send_ready(send_ready),
      .i_raw_send      ('0),
      .o_wr_valid      (wr_valid),
      .i_wr_ready      (wr_ready),
      .o_wr_req        (wr_req),
      .i_wrr_valid     (wrr_valid),
      .i_wrr           (wrr),
      .o_rd_valid      (rd_valid),
      .i_rd_ready      (1'b1),
      .o_rd_req        (rd_req),
      .i_rdd_valid     (1'b0),
      .i_rdd_data      ('0),
      .i_rdd_keep      ('0),
      .i_rdd_meta      ('0),
      .o_raw_valid     (raw_valid),
      .i_raw_ready     (1'b1),
      .o_raw_data      (raw_data),
      .o_raw_keep      (raw_keep),
      .o_raw_last      (raw_last),
      .i_tx_last_taken (1'b0),
      .o_cpl_valid     (cpl_valid),
      .i_cpl_ready     (cpl_ready),
      .o_cpl           (cpl),
      .o_stat_inc      (exc_stat)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string msg);
    $display("ERROR at cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  // Cases, decoded from the generated lines
  typedef struct {
    string name;
    string outcome;
    int reason;
    int len;
    int opts[6];
    int first;
  } case_t;

  case_t cases[EXC_CASES];
  byte unsigned pool[$];

  function automatic void load_cases();
    for (int c = 0; c < EXC_CASES; c++) begin
      string hex;
      int n;
      n = $sscanf(exc_case_line[c], "%s %s %d %d %d %d %d %d %d %d %s", cases[c].name,
                  cases[c].outcome, cases[c].reason, cases[c].len, cases[c].opts[0],
                  cases[c].opts[1], cases[c].opts[2], cases[c].opts[3], cases[c].opts[4],
                  cases[c].opts[5], hex);
      if (n != 11 || hex.len() != 2 * cases[c].len) begin
        $fatal(1, "case line %0d does not parse", c);
      end
      cases[c].first = pool.size();
      for (int i = 0; i < cases[c].len; i++) begin
        pool.push_back(byte'(hex.substr(2 * i, 2 * i + 1).atohex()));
      end
    end
  endfunction

  // What the two blocks did with the frame in flight
  exc_notice_t seen_exc[$];
  rx_seg_t seen_seg[$];
  bit seen_verdict[$];
  int seen_drops = 0;
  int seen_class[16];
  int seen_delivered = 0;
  int seen_exc_drops = 0;
  int exp_class[16];
  int exp_delivered = 0;
  int exp_exc_drops = 0;

  // Raw receive expectations, in frame order
  typedef struct {
    int case_index;
    int buffer;
  } raw_exp_t;

  raw_exp_t exp_wr[$];
  raw_exp_t exp_cpl[$];
  int wr_due[$];
  typedef struct {
    int case_index;
    int slot;
  } fb_check_t;
  fb_check_t fb_q[$];
  int fb_beat = -1;
  int fb_pipe_beat[2] = '{-1, -1};
  fb_check_t fb_current;
  logic verdict_held = 1'b0;
  logic [SLOT_W-1:0] verdict_slot_held = '0;

  always @(negedge clk) begin
    if (rst_n) begin
      // Parser and exception outputs
      if (exc_valid) seen_exc.push_back(exc);
      if (seg_valid) seen_seg.push_back(seg);
      if (verdict_valid) seen_verdict.push_back(verdict_ok);
      if (parse_stat[STAT_RX_DROP_ERR]) seen_drops++;
      if (exc_stat[STAT_RX_EXC]) seen_delivered++;
      if (exc_stat[STAT_RX_EXC_DROP]) seen_exc_drops++;
      for (int r = 0; r < 16; r++) begin
        if (exc_stat[STAT_EXC_BASE+r]) seen_class[r]++;
      end
      if (raw_valid || rd_valid) fail("raw transmit activity without a raw send");

      // Placement frees a segment's slot the cycle after its verdict
      place_free_valid = verdict_held;
      place_free_slot = verdict_slot_held;
      verdict_held = verdict_valid;
      verdict_slot_held = verdict_slot;

      // DMA writes: the frame buffer slot must hold the frame, checked beat by beat
      wr_ready = ($urandom_range(0, 2) != 0);
      if (wr_valid && wr_ready) begin
        raw_exp_t want;
        if (exp_wr.size() == 0) fail("unexpected raw DMA write");
        else begin
          want = exp_wr.pop_front();
          if (wr_req.addr != BUF_BASE + 64'(want.buffer * BUF_LEN) ||
              int'(wr_req.len) != cases[want.case_index].len || wr_req.src_inline ||
              wr_req.fb_off != '0) begin
            fail($sformatf("%s: raw write addr %h len %0d", cases[want.case_index].name,
                           wr_req.addr, wr_req.len));
          end
          fb_q.push_back('{case_index: want.case_index, slot: int'(wr_req.fb_slot)});
          wr_due.push_back(cycle + $urandom_range(20, 60));
        end
      end
      wrr_valid = 1'b0;
      wrr = '0;
      if (wr_due.size() != 0 && wr_due[0] <= cycle && fb_q.size() == 0 && fb_beat < 0) begin
        wrr_valid = 1'b1;
        void'(wr_due.pop_front());
      end

      // Frame buffer reads land two edges after their address
      if (fb_pipe_beat[1] >= 0) begin
        for (int lane = 0; lane < BYTES; lane++) begin
          int pos;
          pos = fb_pipe_beat[1] * BYTES + lane;
          if (pos < cases[fb_current.case_index].len &&
              fb_rd_data[8*lane+:8] != pool[cases[fb_current.case_index].first+pos]) begin
            fail($sformatf("%s: frame buffer byte %0d", cases[fb_current.case_index].name, pos));
            break;
          end
        end
      end
      fb_pipe_beat[1] = fb_pipe_beat[0];
      fb_pipe_beat[0] = -1;
      fb_rd_en = 1'b0;
      if (fb_beat < 0 && fb_q.size() != 0 && fb_pipe_beat[1] < 0) begin
        fb_current = fb_q.pop_front();
        fb_beat = 0;
      end
      if (fb_beat >= 0) begin
        fb_rd_en = 1'b1;
        fb_rd_addr = {SLOT_W'(fb_current.slot), (FB_ADDR_W - SLOT_W)'(fb_beat)};
        fb_pipe_beat[0] = fb_beat;
        fb_beat++;
        if (fb_beat * BYTES >= cases[fb_current.case_index].len) fb_beat = -1;
      end

      // Completions
      cpl_ready = ($urandom_range(0, 3) != 0);
      if (cpl_valid && cpl_ready) begin
        raw_exp_t want;
        if (exp_cpl.size() == 0) fail($sformatf("unexpected completion %p", cpl));
        else begin
          want = exp_cpl.pop_front();
          if (cpl.kind != CQ_RAW_RECV || cpl.status != ST_OK || cpl.qp != RAW_QP ||
              cpl.cookie != 64'(want.buffer) || int'(cpl.value0) != cases[want.case_index].len ||
              int'(cpl.value1) != cases[want.case_index].reason) begin
            fail($sformatf("%s: completion %p", cases[want.case_index].name, cpl));
          end
        end
      end
    end
  end

  task automatic send_frame(input int c);
    int beats;
    beats = (cases[c].len + BYTES - 1) / BYTES;
    for (int b = 0; b < beats; b++) begin
      @(negedge clk);
      tvalid = 1'b1;
      tlast  = (b == beats - 1);
      for (int lane = 0; lane < BYTES; lane++) begin
        int pos;
        pos = b * BYTES + lane;
        tkeep[lane] = (pos < cases[c].len);
        tdata[8*lane+:8] = (pos < cases[c].len) ? pool[cases[c].first+pos] : 8'h00;
      end
    end
    @(negedge clk);
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  task automatic post_buffer(input int buffer);
    @(negedge clk);
    post_valid = 1'b1;
    post = '{addr: BUF_BASE + 64'(buffer * BUF_LEN), len: 16'(BUF_LEN), cookie: 64'(buffer)};
    do @(posedge clk); while (!post_ready);
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  // One frame alone, then its single outcome
  task automatic run_case(input int c, input bit buffer_posted, inout int buffer);
    int drops_before;
    drops_before = seen_drops;
    if (cases[c].outcome == "exc") begin
      exp_class[cases[c].reason]++;
      if (buffer_posted) begin
        exp_wr.push_back('{case_index: c, buffer: buffer});
        exp_cpl.push_back('{case_index: c, buffer: buffer});
        exp_delivered++;
        buffer++;
      end else begin
        exp_exc_drops++;
      end
    end
    send_frame(c);
    repeat (PARSE_LATENCY + 20) @(negedge clk);

    if (cases[c].outcome == "exc") begin
      if (seen_exc.size() != 1 || seen_seg.size() != 0) begin
        fail($sformatf("%s: %0d notices and %0d segments, expected one notice", cases[c].name,
                       seen_exc.size(), seen_seg.size()));
        // Its buffer goes to the next exception frame, so later cases stay checked
        if (buffer_posted && seen_exc.size() == 0) begin
          void'(exp_wr.pop_back());
          void'(exp_cpl.pop_back());
          exp_delivered--;
          buffer--;
        end
      end else if (int'(seen_exc[0].reason) != cases[c].reason ||
                   int'(seen_exc[0].len) != cases[c].len) begin
        fail($sformatf("%s: reason %0d length %0d, expected reason %0d length %0d",
                       cases[c].name, seen_exc[0].reason, seen_exc[0].len, cases[c].reason,
                       cases[c].len));
      end
    end else if (cases[c].outcome == "seg" || cases[c].outcome == "segbad") begin
      if (seen_seg.size() != 1 || seen_exc.size() != 0 || seen_verdict.size() != 1) begin
        fail($sformatf("%s: %0d segments and %0d notices, expected one segment", cases[c].name,
                       seen_seg.size(), seen_exc.size()));
      end else begin
        tcp_opts_t o;
        o = seen_seg[0].opts;
        if (seen_verdict[0] != (cases[c].outcome == "seg")) begin
          fail($sformatf("%s: checksum verdict %0d", cases[c].name, seen_verdict[0]));
        end
        if (int'(o.mss_present) != cases[c].opts[0] ||
            (o.mss_present && int'(o.mss) != cases[c].opts[1]) ||
            int'(o.ws_present) != cases[c].opts[2] ||
            (o.ws_present && int'(o.ws) != cases[c].opts[3]) ||
            int'(o.sack_ok) != cases[c].opts[4] || int'(o.ts_present) != cases[c].opts[5]) begin
          fail($sformatf("%s: options mss %0d/%0d ws %0d/%0d sack %0d ts %0d, expected %p",
                         cases[c].name, o.mss_present, o.mss, o.ws_present, o.ws, o.sack_ok,
                         o.ts_present, cases[c].opts));
        end
      end
    end else begin
      if (seen_seg.size() != 0 || seen_exc.size() != 0 || seen_drops != drops_before + 1) begin
        fail($sformatf("%s: %0d segments, %0d notices, %0d drops, expected one drop",
                       cases[c].name, seen_seg.size(), seen_exc.size(),
                       seen_drops - drops_before));
      end
    end
    seen_exc.delete();
    seen_seg.delete();
    seen_verdict.delete();
  endtask

  initial begin
    int buffer;
    int posted;
    rst_n = 1'b0;
    cfg = '0;
    tdata = '0;
    tkeep = '0;
    tlast = 1'b0;
    tvalid = 1'b0;
    post_valid = 1'b0;
    post = '0;
    wr_ready = 1'b0;
    wrr_valid = 1'b0;
    wrr = '0;
    cpl_ready = 1'b0;
    fb_rd_en = 1'b0;
    fb_rd_addr = '0;
    place_free_valid = 1'b0;
    place_free_slot = '0;
    load_cases();
    begin
      string mac;
      string ipv4;
      string ipv6;
      if ($sscanf(EXC_CFG, "%s %s %s", mac, ipv4, ipv6) != 3) $fatal(1, "cfg line");
      cfg.enable = 1'b1;
      cfg.raw_qp = RAW_QP;
      // atohex stops at 32 bits
      cfg.local_mac = {16'(mac.substr(0, 3).atohex()), 32'(mac.substr(4, 11).atohex())};
      cfg.local_ipv4 = ipv4.atohex();
      for (int w = 0; w < 4; w++) begin
        cfg.local_ipv6[127-32*w-:32] = ipv6.substr(8 * w, 8 * w + 7).atohex();
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Every case with a raw buffer posted, then every case with none
    buffer = 0;
    posted = 0;
    for (int c = 0; c < EXC_CASES; c++) begin
      if (cases[c].outcome == "exc" && posted == buffer) post_buffer(posted++);
      run_case(c, cases[c].outcome == "exc", buffer);
    end
    repeat (400) @(negedge clk);
    for (int c = 0; c < EXC_CASES; c++) begin
      run_case(c, 0, buffer);
    end
    repeat (400) @(negedge clk);

    if (exp_wr.size() != 0 || exp_cpl.size() != 0) begin
      fail($sformatf("%0d raw writes and %0d completions missing", exp_wr.size(), exp_cpl.size()));
    end
    if (seen_delivered != exp_delivered || seen_exc_drops != exp_exc_drops) begin
      fail($sformatf("raw delivered %0d dropped %0d, expected %0d and %0d", seen_delivered,
                     seen_exc_drops, exp_delivered, exp_exc_drops));
    end
    if (seen_class != exp_class) begin
      fail($sformatf("class counts %p, expected %p", seen_class, exp_class));
    end
    $display("%0d cases run twice, %0d frames delivered to the raw queue", EXC_CASES,
             exp_delivered);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #2000000;
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule

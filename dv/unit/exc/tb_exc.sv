// Directed and random testbench of bmj_exc with a DMA model and back-pressure
module tb_exc;
  import bmj_pkg::*;

  parameter int DATA_W = 256;
  localparam int BYTES = DATA_W / 8;
  localparam qp_id_t RAW_QP = 6'd9;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  logic exc_valid;
  exc_notice_t exc;
  logic free_valid;
  logic [SLOT_W-1:0] free_slot;
  logic post_valid;
  logic post_ready;
  raw_req_t post;
  logic send_valid;
  logic send_ready;
  raw_req_t send;
  logic wr_valid;
  logic wr_ready;
  dma_wr_req_t wr_req;
  logic wrr_valid;
  dma_wr_resp_t wrr;
  logic rd_valid;
  logic rd_ready;
  dma_rd_req_t rd_req;
  logic rdd_valid;
  logic tx_last_taken;
  logic [DATA_W-1:0] rdd_data;
  logic [BYTES-1:0] rdd_keep;
  dma_rd_meta_t rdd_meta;
  logic raw_valid;
  logic raw_ready;
  logic [DATA_W-1:0] raw_data;
  logic [BYTES-1:0] raw_keep;
  logic raw_last;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic [N_STATS-1:0] stat_inc;

  bmj_exc #(
      .DATA_W(DATA_W)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cfg           (cfg),
      .i_exc_valid     (exc_valid),
      .i_exc           (exc),
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .i_raw_post_valid(post_valid),
      .o_raw_post_ready(post_ready),
      .i_raw_post      (post),
      .i_raw_send_valid(send_valid),
      .o_raw_send_ready(send_ready),
      .i_raw_send      (send),
      .o_wr_valid      (wr_valid),
      .i_wr_ready      (wr_ready),
      .o_wr_req        (wr_req),
      .i_wrr_valid     (wrr_valid),
      .i_wrr           (wrr),
      .o_rd_valid      (rd_valid),
      .i_rd_ready      (rd_ready),
      .o_rd_req        (rd_req),
      .i_rdd_valid     (rdd_valid),
      .i_rdd_data      (rdd_data),
      .i_rdd_keep      (rdd_keep),
      .i_rdd_meta      (rdd_meta),
      .o_raw_valid     (raw_valid),
      .i_raw_ready     (raw_ready),
      .o_raw_data      (raw_data),
      .o_raw_keep      (raw_keep),
      .o_raw_last      (raw_last),
      .i_tx_last_taken (tx_last_taken),
      .o_cpl_valid     (cpl_valid),
      .i_cpl_ready     (cpl_ready),
      .o_cpl           (cpl),
      .o_stat_inc      (stat_inc)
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

  // Host memory content for raw transmit: a byte pattern of the address
  function automatic logic [7:0] mem_byte(input logic [63:0] addr);
    return addr[7:0] ^ addr[15:8] ^ 8'h5A;
  endfunction

  // Expected completions, in order per direction
  cpl_req_t exp_rx_cpl[$];
  cpl_req_t exp_tx_cpl[$];
  int exp_free[$];
  int frees_seen[$];
  int n_exc_stat = 0;
  int n_drop_stat = 0;
  int exp_exc_stat = 0;
  int exp_drop_stat = 0;
  int n_class_stat[16];
  bit hold_writes = 0;
  bit hold_cpl = 0;
  bit hold_mac = 0;
  // The transmit mux's output register holds the last beat of a raw frame
  // until the MAC takes it
  bit mac_holds_last = 0;
  int frames_left = 0;
  int tx_ok_cpls = 0;
  bit steady_raw = 0;
  bit raw_in_frame = 0;
  int exp_class_stat[16];

  // DMA model: writes answered after a delay in order, reads returned in order
  typedef struct {
    int due;
    bit err;
    int slot;
  } wr_pend_t;

  typedef struct {
    int due;
    dma_rd_req_t req;
    bit err;
  } rd_pend_t;

  wr_pend_t wr_q[$];
  rd_pend_t rd_q[$];
  dma_wr_req_t exp_wr[$];
  bit exp_wr_err[$];
  int read_err_at = -1;
  int reads_seen = 0;

  // Expected raw transmit bytes, frame by frame
  typedef struct {
    logic [63:0] addr;
    int len;
  } tx_frame_t;

  tx_frame_t exp_tx_frames[$];
  tx_frame_t exp_rd[$];
  int out_beat = 0;
  int tx_beat = 0;
  int tx_frames_seen = 0;
  int tx_cpls_seen = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      // Frees and statistics
      if (free_valid) frees_seen.push_back(int'(free_slot));
      if (stat_inc[STAT_RX_EXC]) n_exc_stat++;
      if (stat_inc[STAT_RX_EXC_DROP]) n_drop_stat++;
      for (int r = 0; r < 16; r++) begin
        if (stat_inc[STAT_EXC_BASE+r]) n_class_stat[r]++;
      end
      if (stat_inc & ~(N_STATS'((1 << STAT_RX_EXC) | (1 << STAT_RX_EXC_DROP)) |
                       (N_STATS'(16'hFFFF) << STAT_EXC_BASE))) begin
        fail("statistics pulse on an index bmj_exc does not own");
      end

      // Ready inputs for this cycle, then the handshakes they make at its end
      wr_ready  = !hold_writes && ($urandom_range(0, 3) != 0);
      rd_ready  = ($urandom_range(0, 2) != 0);
      tx_last_taken = mac_holds_last && !hold_mac && (steady_raw || $urandom_range(0, 2) != 0);
      if (tx_last_taken) frames_left++;
      raw_ready = (!mac_holds_last || tx_last_taken) && (steady_raw || ($urandom_range(0, 3) != 0));
      if (tx_last_taken) mac_holds_last = 0;
      if (raw_valid && raw_ready && raw_last) mac_holds_last = 1;
      cpl_ready = !hold_cpl && ($urandom_range(0, 2) != 0);

      // Write requests
      if (wr_valid && wr_ready) begin
        dma_wr_req_t want;
        if (exp_wr.size() == 0) fail("unexpected DMA write");
        else begin
          want = exp_wr.pop_front();
          if (wr_req.addr != want.addr || wr_req.len != want.len || wr_req.src_inline ||
              wr_req.fb_slot != want.fb_slot || wr_req.fb_off != '0) begin
            fail($sformatf(
                 "DMA write addr %h len %0d slot %0d, expected addr %h len %0d slot %0d",
                 wr_req.addr,
                 wr_req.len,
                 wr_req.fb_slot,
                 want.addr,
                 want.len,
                 want.fb_slot
                 ));
          end
        end
        wr_q.push_back('{due: cycle + $urandom_range(2, 20), err: exp_wr_err.pop_front(),
                       slot: int'(wr_req.fb_slot)});
      end
      wrr_valid = 1'b0;
      wrr = '0;
      if (wr_q.size() != 0 && wr_q[0].due <= cycle) begin
        wrr_valid = 1'b1;
        wrr.err   = wr_q[0].err;
        void'(wr_q.pop_front());
      end

      // Read requests and data
      if (rd_valid && rd_ready) begin
        // One read per send of a valid length, in request order
        if (exp_rd.size() == 0) fail($sformatf("unexpected DMA read of %0d bytes", rd_req.len));
        else begin
          tx_frame_t want;
          want = exp_rd.pop_front();
          if (rd_req.addr != want.addr || int'(rd_req.len) != want.len || rd_req.dst_off != '0) begin
            fail($sformatf(
                 "DMA read addr %h len %0d, expected addr %h len %0d",
                 rd_req.addr,
                 rd_req.len,
                 want.addr,
                 want.len
                 ));
          end
        end
        rd_q.push_back('{due: cycle + $urandom_range(3, 30), req: rd_req,
                       err: (reads_seen == read_err_at)});
        reads_seen++;
      end
      rdd_valid = 1'b0;
      rdd_meta  = '0;
      if (rd_q.size() != 0 && rd_q[0].due <= cycle) begin
        int beats;
        beats = (int'(rd_q[0].req.len) + BYTES - 1) / BYTES;
        rdd_valid = 1'b1;
        for (int lane = 0; lane < BYTES; lane++) begin
          rdd_data[8*lane+:8] = mem_byte(rd_q[0].req.addr + 64'(out_beat * BYTES + lane));
          rdd_keep[lane] = (out_beat * BYTES + lane < int'(rd_q[0].req.len));
        end
        rdd_meta.user = rd_q[0].req.user;
        rdd_meta.err  = rd_q[0].err && (out_beat == 0);
        rdd_meta.last = (out_beat == beats - 1);
        out_beat++;
        if (rdd_meta.last) begin
          out_beat = 0;
          void'(rd_q.pop_front());
        end
      end

      // Raw transmit stream, which must not pause inside a frame while the mux takes every beat
      if (steady_raw && raw_in_frame && !raw_valid) fail("raw frame paused mid-frame");
      if (raw_valid && raw_ready) raw_in_frame = !raw_last;
      if (raw_valid && raw_ready) begin
        if (exp_tx_frames.size() == 0) fail("unexpected raw beat");
        else begin
          int len;
          int beats;
          len   = exp_tx_frames[0].len;
          beats = (len + BYTES - 1) / BYTES;
          for (int lane = 0; lane < BYTES; lane++) begin
            int pos;
            pos = tx_beat * BYTES + lane;
            if ((pos < len) != raw_keep[lane]) fail("raw keep");
            if (pos < len && raw_data[8*lane+:8] != mem_byte(
                    exp_tx_frames[0].addr + 64'(pos)
                )) begin
              fail($sformatf("raw byte %0d", pos));
              break;
            end
          end
          if (raw_last != (tx_beat == beats - 1)) fail("raw last");
          tx_beat++;
          if (raw_last) begin
            tx_beat = 0;
            tx_frames_seen++;
            void'(exp_tx_frames.pop_front());
          end
        end
      end

      // Completions
      if (cpl_valid && cpl_ready) begin
        cpl_req_t want;
        if (cpl.kind == CQ_RAW_RECV && exp_rx_cpl.size() != 0) want = exp_rx_cpl.pop_front();
        else if (cpl.kind == CQ_RAW_SEND && exp_tx_cpl.size() != 0) want = exp_tx_cpl.pop_front();
        else begin
          fail($sformatf("unexpected completion %p", cpl));
          want = cpl;
        end
        if (cpl !== want) fail($sformatf("completion %p, expected %p", cpl, want));
        if (cpl.kind == CQ_RAW_SEND) tx_cpls_seen++;
        if (cpl.kind == CQ_RAW_SEND && cpl.status == ST_OK) begin
          tx_ok_cpls++;
          if (tx_ok_cpls > frames_left) fail("RAW_SEND completed before its last beat left");
        end
      end
    end
  end

  task automatic post_buffer(input logic [63:0] addr, input int len, input logic [63:0] cookie);
    @(negedge clk);
    post_valid = 1'b1;
    post = '{addr: addr, len: 16'(len), cookie: cookie};
    do @(posedge clk); while (!post_ready);
    @(negedge clk);
    post_valid = 1'b0;
  endtask

  task automatic notice(input int slot, input int len, input exc_reason_e reason,
                        input bit delivered, input logic [63:0] addr, input int buf_len,
                        input logic [63:0] cookie, input bit err);
    @(negedge clk);
    exc_valid = 1'b1;
    exc = '{slot: SLOT_W'(slot), len: 11'(len), reason: reason};
    if (delivered) begin
      exp_wr_err.push_back(err);
      exp_wr.push_back('{addr: addr, len: 16'((len < buf_len) ? len : buf_len), src_inline: 0,
                       fb_slot: SLOT_W'(slot), fb_off: '0, inline_data: '0, user: '0});
      exp_rx_cpl.push_back('{kind: CQ_RAW_RECV, status: err ? ST_DMA_ERROR : ST_OK, qp: RAW_QP,
                           conn: '0, inc: '0, cookie: cookie, value0: 32'(len),
                           value1: 32'(reason)});
      exp_exc_stat++;
    end else begin
      exp_drop_stat++;
    end
    exp_free.push_back(slot);
    exp_class_stat[int'(reason)]++;
    @(negedge clk);
    exc_valid = 1'b0;
  endtask

  task automatic raw_send(input logic [63:0] addr, input int len, input logic [63:0] cookie,
                          input status_e status);
    @(negedge clk);
    send_valid = 1'b1;
    send = '{addr: addr, len: 16'(len), cookie: cookie};
    do @(posedge clk); while (!send_ready);
    @(negedge clk);
    send_valid = 1'b0;
    if (status == ST_OK) exp_tx_frames.push_back('{addr: addr, len: len});
    if (status != ST_BAD_PARAM) exp_rd.push_back('{addr: addr, len: len});
    exp_tx_cpl.push_back('{kind: CQ_RAW_SEND, status: status, qp: RAW_QP, conn: '0, inc: '0,
                         cookie: cookie, value0: 32'(len), value1: '0});
  endtask

  task automatic drain();
    repeat (20000) begin
      @(negedge clk);
      if (exp_rx_cpl.size() == 0 && exp_tx_cpl.size() == 0 && exp_tx_frames.size() == 0) break;
    end
    repeat (20) @(negedge clk);
    if (exp_rx_cpl.size() != 0 || exp_tx_cpl.size() != 0 || exp_tx_frames.size() != 0) begin
      fail($sformatf(
           "left over: %0d receive and %0d transmit completions, %0d frames",
           exp_rx_cpl.size(),
           exp_tx_cpl.size(),
           exp_tx_frames.size()
           ));
    end
    if (exp_rd.size() != 0) fail($sformatf("%0d DMA reads missing", exp_rd.size()));
  endtask

  initial begin
    rst_n = 1'b0;
    cfg = '0;
    cfg.raw_qp = RAW_QP;
    exc_valid = 1'b0;
    exc = '0;
    post_valid = 1'b0;
    post = '0;
    send_valid = 1'b0;
    send = '0;
    wr_ready = 1'b0;
    wrr_valid = 1'b0;
    wrr = '0;
    rd_ready = 1'b0;
    rdd_valid = 1'b0;
    rdd_data = '0;
    rdd_keep = '0;
    rdd_meta = '0;
    raw_ready = 1'b0;
    cpl_ready = 1'b0;
    tx_last_taken = 1'b0;
    repeat (4) @(negedge clk);
    if (post_ready || send_ready) fail("ready asserted in reset");
    rst_n = 1'b1;

    // No buffer posted: dropped, slot returned at once
    notice(3, 60, EXC_ARP, 0, '0, 0, '0, 0);

    // Buffers in posting order, one short buffer and one write error
    post_buffer(64'h1000_0000, 2048, 64'hC0);
    post_buffer(64'h1000_0800, 40, 64'hC1);
    post_buffer(64'h1000_1000, 2048, 64'hC2);
    notice(7, 98, EXC_ICMP, 1, 64'h1000_0000, 2048, 64'hC0, 0);
    notice(8, 64, EXC_NOT_LOCAL, 1, 64'h1000_0800, 40, 64'hC1, 0);
    notice(9, 1514, EXC_BAD_TCP, 1, 64'h1000_1000, 2048, 64'hC2, 1);
    repeat (30) @(negedge clk);

    // Raw transmit: plain, bad length, read error, then frames of every tail size
    read_err_at = 1;
    raw_send(64'h2000_0003, 100, 64'hD0, ST_OK);
    raw_send(64'h2000_1000, 0, 64'hD1, ST_BAD_PARAM);
    raw_send(64'h2000_2000, 1518, 64'hD2, ST_DMA_ERROR);
    raw_send(64'h2000_3000, 1600, 64'hD3, ST_BAD_PARAM);
    for (int i = 0; i < 40; i++) begin
      raw_send(64'h3000_0000 + 64'(i * 4096 + $urandom_range(0, 31)), $urandom_range(14, 1518),
               64'hE000 + 64'(i), ST_OK);
      if ($urandom_range(0, 1) != 0) begin
        post_buffer(64'h4000_0000 + 64'(i * 2048), 2048, 64'hF000 + 64'(i));
        notice(i % N_RX_SLOT, $urandom_range(14, 1522), EXC_NON_TCP, 1,
               64'h4000_0000 + 64'(i * 2048), 2048, 64'hF000 + 64'(i), 0);
      end
    end

    drain();

    // Sends of length 0 and above 1518 passed over among valid ones: runs of
    // each, a read error after them, and the limits on both sides
    begin
      int n_read;
      int err_at;
      int lens[$];
      n_read = 0;
      err_at = 5;
      read_err_at = reads_seen + err_at;
      lens = '{0, 0, 1519, 100, 0, 1518, 65535, 1519, 1, 0, 1600, 61};
      for (int i = 0; i < 60; i++) begin
        int r;
        r = int'($urandom_range(0, 5));
        if (r == 0) lens.push_back(0);
        else if (r == 1) lens.push_back(int'($urandom_range(1519, 65535)));
        else lens.push_back(int'($urandom_range(1, 1518)));
      end
      foreach (lens[i]) begin
        status_e st;
        logic [63:0] addr;
        addr = 64'h5000_0000 + 64'(i * 2048 + $urandom_range(0, 63));
        if (lens[i] == 0 || lens[i] > 1518) st = ST_BAD_PARAM;
        else if (n_read++ == err_at) st = ST_DMA_ERROR;
        else st = ST_OK;
        raw_send(addr, lens[i], 64'hB000_0000 + 64'(i), st);
        if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 80)) @(negedge clk);
      end
    end
    drain();

    // Back-to-back raw frames with the mux taking every beat
    steady_raw = 1;
    for (int i = 0; i < 12; i++) begin
      raw_send(64'h6800_0000 + 64'(i * 2048 + i), 64 * (i + 1) + i, 64'hC800 + 64'(i), ST_OK);
    end
    drain();
    steady_raw = 0;

    // Completions held while both transmit buffers stream: each frame must
    // still be marked done, the second behind the first
    hold_cpl = 1;
    for (int i = 0; i < 4; i++) begin
      raw_send(64'h6C00_0000 + 64'(i * 2048), 200 + 100 * i, 64'hCC00 + 64'(i), ST_OK);
    end
    repeat (400) @(negedge clk);
    hold_cpl = 0;
    drain();

    // The MAC holds the last beat: no completion before it is taken
    hold_mac = 1;
    raw_send(64'h6E00_0000, 300, 64'hCE00, ST_OK);
    repeat (400) @(negedge clk);
    hold_mac = 0;
    drain();

    // Raw queue full: with the host writes held, a quarter of the frame slots wait
    // and the frames past them are dropped, leaving their buffers for later frames
    hold_writes = 1;
    for (int i = 0; i < 10; i++) begin
      post_buffer(64'h6000_0000 + 64'(i * 2048), 2048, 64'hA000 + 64'(i));
    end
    for (int i = 0; i < 10; i++) begin
      notice(i, 60 + i, EXC_IP_FRAGMENT, i < N_RX_SLOT / 4, 64'h6000_0000 + 64'(i * 2048), 2048,
             64'hA000 + 64'(i), 0);
    end
    repeat (10) @(negedge clk);
    hold_writes = 0;
    drain();
    for (int i = 0; i < 2; i++) begin
      notice(20 + i, 70, EXC_ICMP, 1, 64'h6000_0000 + 64'((N_RX_SLOT / 4 + i) * 2048), 2048,
             64'hA000 + 64'(N_RX_SLOT / 4 + i), 0);
    end
    drain();
    if (exp_wr.size() != 0) fail("DMA writes missing");
    frees_seen.sort();
    exp_free.sort();
    if (frees_seen != exp_free) fail("returned slots differ from the frames handed in");
    if (n_exc_stat != exp_exc_stat || n_drop_stat != exp_drop_stat) begin
      fail($sformatf(
           "statistics %0d/%0d, expected %0d/%0d",
           n_exc_stat,
           n_drop_stat,
           exp_exc_stat,
           exp_drop_stat
           ));
    end
    if (n_class_stat != exp_class_stat) begin
      fail($sformatf("class counts %p, expected %p", n_class_stat, exp_class_stat));
    end
    $display("%0d raw frames and %0d raw send completions checked", tx_frames_seen, tx_cpls_seen);
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #200000;
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule

// Directed testbench of bmj_tx_build with a DMA read model and its own frame builder
module tb_tx_build;
  import bmj_pkg::*;
  import bmj_ctx_pkg::*;
  import bmj_tx_build_pkg::ack_fields_t;

  parameter int DATA_W = 256;
  localparam int N_CONN = 64;
  parameter int N_RING = 8;
  localparam int BEAT_BYTES = DATA_W / 8;
  localparam int WATCHDOG = 400000;
  localparam int ACK_LATEST = 29;
  // A patched frame is picked five cycles before its first beat
  localparam int PATCH_LEAD = 5;
  // Wire bytes per cycle at 480 MHz: 100 Gb/s for the large build, 25 Gb/s for the small
  localparam real WIRE_BYTES = (DATA_W == 256) ? 100.0e9 / 8.0 / 480.0e6 : 25.0e9 / 8.0 / 480.0e6;

  logic clk;
  logic rst_n;
  logic init_done;
  cfg_t cfg;
  stamp_t cycle;
  logic send_valid;
  logic send_ready;
  send_req_t send;
  logic send_resp_valid;
  status_e send_resp_status;
  logic grant_valid;
  logic grant_ready;
  grant_t grant;
  logic txev_valid;
  logic txev_ready;
  tx_event_t txev;
  logic sched_valid;
  sched_msg_t sched;
  logic snoop_valid;
  sched_msg_t snoop;
  logic seg_valid;
  seg_cmd_t seg;
  logic seg_space_ok;
  logic ack_valid;
  ack_req_t ack;
  logic ackst_valid;
  ack_state_t ackst;
  logic rst_valid;
  rst_req_t rst;
  logic retire_valid;
  retire_t retire;
  logic cpl_valid;
  logic cpl_ready;
  cpl_req_t cpl;
  logic rd_valid;
  logic rd_ready;
  dma_rd_req_t rd_req;
  logic rdd_valid;
  logic [DATA_W-1:0] rdd_data;
  logic [DATA_W/8-1:0] rdd_keep;
  dma_rd_meta_t rdd_meta;
  logic raw_valid;
  logic raw_ready;
  logic [DATA_W-1:0] raw_data;
  logic [DATA_W/8-1:0] raw_keep;
  logic raw_last;
  logic [DATA_W-1:0] tx_tdata;
  logic [DATA_W/8-1:0] tx_tkeep;
  logic tx_tlast;
  logic tx_tuser;
  logic tx_tvalid;
  logic tx_tready;
  logic barrier_valid;
  barrier_req_t barrier;
  logic barrier_ack;
  logic barrier_owed;
  logic drained_valid;
  logic drained_ready;
  conn_id_t drained_conn;
  logic cpl_busy;
  logic [LARGE_N_QP-1:0] qp_full;
  logic [N_STATS-1:0] stat_inc;

  // Queue reports of booked segments
  logic kind_valid;
  logic kind_ctrl;
  logic [39:0] kind_ns;
  logic [40:0] kind_reports[$];
  bit seg_booked;
  grant_kind_e seg_kind;
  logic [39:0] seg_depart;

  always @(posedge clk) begin
    if (rst_n && kind_valid) kind_reports.push_back({kind_ctrl, kind_ns});
  end

  bmj_tx_build #(
      .DATA_W(DATA_W),
      .N_CONN(N_CONN),
      .N_RING(N_RING)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .o_init_done      (init_done),
      .i_cfg            (cfg),
      .i_cycle          (cycle),
      .i_time_ns        (64'd0),
      .i_tsval          (tsval_clock),
      .i_send_valid     (send_valid),
      .o_send_ready     (send_ready),
      .i_send           (send),
      .o_send_resp_valid(send_resp_valid),
      .o_send_resp_status(send_resp_status),
      .i_grant_valid    (grant_valid),
      .o_grant_ready    (grant_ready),
      .i_grant          (grant),
      .o_txev_valid     (txev_valid),
      .i_txev_ready     (txev_ready),
      .o_txev           (txev),
      .o_sched_valid    (sched_valid),
      .o_sched          (sched),
      .i_snoop_valid    (snoop_valid),
      .i_snoop          (snoop),
      .i_seg_valid      (seg_valid),
      .i_seg            (seg),
      .o_seg_space_ok   (seg_space_ok),
      .i_ack_valid      (ack_valid),
      .i_ack            (ack),
      .i_ackst_valid    (ackst_valid),
      .i_ackst          (ackst),
      .i_rst_valid      (rst_valid),
      .i_rst            (rst),
      .i_retire_valid   (retire_valid),
      .i_retire         (retire),
      .o_cpl_valid      (cpl_valid),
      .i_cpl_ready      (cpl_ready),
      .o_cpl            (cpl),
      .o_cpl_busy       (cpl_busy),
      .i_qp_full        (qp_full),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd_req         (rd_req),
      .i_rdd_valid      (rdd_valid),
      .i_rdd_data       (rdd_data),
      .i_rdd_keep       (rdd_keep),
      .i_rdd_meta       (rdd_meta),
      .i_raw_valid      (raw_valid),
      .o_raw_ready      (raw_ready),
      .i_raw_data       (raw_data),
      .i_raw_keep       (raw_keep),
      .i_raw_last       (raw_last),
      .o_raw_book_valid (raw_book_valid),
      .i_raw_book_ready (raw_book_answer_r[1]),
      .o_kind_valid     (kind_valid),
      .o_kind_ctrl      (kind_ctrl),
      .o_kind_ns        (kind_ns),
      .o_tx_tdata       (tx_tdata),
      .o_tx_tkeep       (tx_tkeep),
      .o_tx_tlast       (tx_tlast),
      .o_tx_tuser       (tx_tuser),
      .o_tx_tvalid      (tx_tvalid),
      .i_tx_tready      (tx_tready),
      .i_barrier_valid  (barrier_valid),
      .i_barrier        (barrier),
      .o_barrier_ack    (barrier_ack),
      .o_barrier_owed   (barrier_owed),
      .o_drained_valid  (drained_valid),
      .i_drained_ready  (drained_ready),
      .o_drained_conn   (drained_conn),
      .o_stat_inc       (stat_inc)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Raw booking answered two cycles after each request, departing at once
  logic raw_book_valid;
  logic [1:0] raw_book_answer_r;

  always_ff @(posedge clk) begin
    if (!rst_n) raw_book_answer_r <= '0;
    else raw_book_answer_r <= {raw_book_answer_r[0], raw_book_valid};
  end

  int cyc;
  bit dma_hold;

  // Timestamp clock. Commands carry a TSval a little behind it, and every
  // frame with timestamps except SYN and RST must leave with the clock.
  logic [31:0] tsval_clock;

  function automatic logic [31:0] built_tsval();
    return tsval_clock - 32'($urandom_range(0, 3));
  endfunction
  bit dma_err_next;
  bit cpl_block;
  int tready_pct;

  task automatic fail(input string what);
    $display("TEST FAILED: %s (cycle %0d)", what, cyc);
    $fatal(1, "TEST FAILED");
  endtask

  // Host memory: every byte is a function of its address
  function automatic logic [7:0] host_byte(input logic [63:0] addr);
    logic [63:0] h;
    h = addr * 64'h9E37_79B9_7F4A_7C15;
    return h[47:40] ^ addr[7:0];
  endfunction

  // DMA read model: in issue order, random gaps, no back-pressure on data
  dma_rd_req_t rd_q[$];
  int rd_beat;
  int rd_gap;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdd_valid <= 1'b0;
      rd_ready  <= 1'b0;
      rd_beat = 0;
      rd_gap  = 0;
    end else begin
      if (rd_valid && rd_ready) rd_q.push_back(rd_req);
      rd_ready  <= ($urandom_range(0, 3) != 0);
      rdd_valid <= 1'b0;
      if (rd_gap > 0) begin
        rd_gap--;
      end else if (!dma_hold && rd_q.size() != 0) begin
        dma_rd_req_t r;
        int first;
        int nbeats;
        r = rd_q[0];
        first = (int'(r.dst_off) / BEAT_BYTES) * BEAT_BYTES;
        nbeats = (int'(r.dst_off) + int'(r.len) - first + BEAT_BYTES - 1) / BEAT_BYTES;
        for (int j = 0; j < BEAT_BYTES; j++) begin
          int off;
          off = first + rd_beat * BEAT_BYTES + j;
          if (off >= int'(r.dst_off) && off < int'(r.dst_off) + int'(r.len)) begin
            rdd_keep[j] <= 1'b1;
            rdd_data[8*j+:8] <= host_byte(r.addr + 64'(off - int'(r.dst_off)));
          end else begin
            rdd_keep[j] <= 1'b0;
            rdd_data[8*j+:8] <= 8'($urandom);
          end
        end
        rdd_valid <= 1'b1;
        rdd_meta.user <= r.user;
        rdd_meta.err <= dma_err_next && (rd_beat == nbeats - 1);
        if (rd_beat == nbeats - 1) dma_err_next = 0;
        rdd_meta.last <= (rd_beat == nbeats - 1);
        if (rd_beat == nbeats - 1) begin
          rd_beat = 0;
          void'(rd_q.pop_front());
          rd_gap = int'($urandom_range(0, 6));
        end else begin
          rd_beat++;
          if ($urandom_range(0, 3) == 0) rd_gap = int'($urandom_range(1, 3));
        end
      end
    end
  end

  // Independent frame builder
  typedef logic [7:0] bytes_t[$];

  function automatic void put16(ref bytes_t b, input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  function automatic void put32(ref bytes_t b, input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  function automatic logic [15:0] ones_sum(input bytes_t b, input logic [31:0] start);
    logic [31:0] s;
    s = start;
    for (int i = 0; i < b.size(); i += 2) begin
      s += {b[i], (i + 1 < b.size()) ? b[i+1] : 8'd0};
    end
    while (s[31:16] != 0) s = s[15:0] + s[31:16];
    return s[15:0];
  endfunction

  function automatic bytes_t frame_of(
      input tmpl_t t, input seq_t sq, input seq_t ak, input logic [15:0] wnd,
      input tcp_flags_t flags, input logic [15:0] ip_id, input logic ts, input logic [31:0] tsval,
      input logic [31:0] tsecr, input int nsack, input seq_range_t [SACK_BLOCKS-1:0] sack,
      input bytes_t payload, input bit sack_nops = 0);
    bytes_t f;
    bytes_t tcp;
    bytes_t ip;
    bytes_t pseudo;
    logic [15:0] c;
    int tcp_len;
    if (ts && nsack > 3) nsack = 3;
    // TCP header and options
    put16(tcp, t.local_port);
    put16(tcp, t.remote_port);
    put32(tcp, sq);
    put32(tcp, ak);
    tcp.push_back(8'h00);
    tcp.push_back(flags);
    put16(tcp, wnd);
    put16(tcp, 16'h0000);
    put16(tcp, 16'h0000);
    if (flags.syn) begin
      // SYN options: MSS, SACK permitted and timestamps, window scale
      put16(tcp, 16'h0204);
      put16(tcp, t.mss);
      if (ts) begin
        put32(tcp, t.sack_ok ? 32'h0402_080A : 32'h0101_080A);
        put32(tcp, tsval);
        put32(tcp, tsecr);
      end else if (t.sack_ok) begin
        put32(tcp, 32'h0101_0402);
      end
      if (!flags.ack || t.rcv_wscale != 0 || t.snd_wscale != 0) begin
        put32(tcp, {24'h01_0303, 4'd0, t.rcv_wscale});
      end
    end else if (ts) begin
      put32(tcp, 32'h0101_080A);
      put32(tcp, tsval);
      put32(tcp, tsecr);
    end
    if (nsack > 0 && !flags.syn && sack_nops) begin
      for (int k = 0; k < 4 + 8 * nsack; k++) tcp.push_back(8'h01);
    end else if (nsack > 0 && !flags.syn) begin
      put16(tcp, 16'h0101);
      tcp.push_back(8'd5);
      tcp.push_back(8'(2 + 8 * nsack));
      for (int k = 0; k < nsack; k++) begin
        put32(tcp, sack[k].left);
        put32(tcp, sack[k].right);
      end
    end
    tcp[12] = 8'((tcp.size() / 4) << 4);
    foreach (payload[i]) tcp.push_back(payload[i]);
    tcp_len = tcp.size();
    // Pseudo-header and checksum
    if (t.v6) begin
      for (int k = 15; k >= 0; k--) pseudo.push_back(t.local_ip[8*k+:8]);
      for (int k = 15; k >= 0; k--) pseudo.push_back(t.remote_ip[8*k+:8]);
      put32(pseudo, 32'(tcp_len));
      put32(pseudo, 32'd6);
    end else begin
      put32(pseudo, t.local_ip[31:0]);
      put32(pseudo, t.remote_ip[31:0]);
      put16(pseudo, 16'd6);
      put16(pseudo, 16'(tcp_len));
    end
    c = ~ones_sum(tcp, 32'(ones_sum(pseudo, 0)));
    tcp[16] = c[15:8];
    tcp[17] = c[7:0];
    // Network header
    if (t.v6) begin
      put32(ip, {4'd6, t.tclass, t.flow_label});
      put16(ip, 16'(tcp_len));
      ip.push_back(8'd6);
      ip.push_back(t.ttl);
      for (int k = 15; k >= 0; k--) ip.push_back(t.local_ip[8*k+:8]);
      for (int k = 15; k >= 0; k--) ip.push_back(t.remote_ip[8*k+:8]);
    end else begin
      ip.push_back(8'h45);
      ip.push_back(t.tclass);
      put16(ip, 16'(20 + tcp_len));
      put16(ip, ip_id);
      put16(ip, 16'h4000);
      ip.push_back(t.ttl);
      ip.push_back(8'd6);
      put16(ip, 16'h0000);
      put32(ip, t.local_ip[31:0]);
      put32(ip, t.remote_ip[31:0]);
      c = ~ones_sum(ip, 0);
      ip[10] = c[15:8];
      ip[11] = c[7:0];
    end
    // Ethernet
    for (int k = 5; k >= 0; k--) f.push_back(t.remote_mac[8*k+:8]);
    for (int k = 5; k >= 0; k--) f.push_back(cfg.local_mac[8*k+:8]);
    if (t.vlan_present) begin
      put16(f, 16'h8100);
      put16(f, t.vlan_tci);
    end
    put16(f, t.v6 ? 16'h86DD : 16'h0800);
    foreach (ip[i]) f.push_back(ip[i]);
    foreach (tcp[i]) f.push_back(tcp[i]);
    return f;
  endfunction

  // ACK state model. Every command and ACK request carries its connection's
  // current state, and every change reaches the design as an ACK state
  // message in the cycle the receive compute would send it. The history keeps
  // each state with the cycle the design took it.
  ack_fields_t acks_now[N_CONN];
  ack_fields_t acks_hist[N_CONN][$];
  int acks_when[N_CONN][$];
  bit wire_seen[N_CONN];
  seq_t wire_ack[N_CONN];

  always @(posedge clk) begin
    if (rst_n && ackst_valid) begin
      ack_fields_t f;
      f.version = ackst.version;
      f.ack = ackst.ack;
      f.wnd = ackst.wnd;
      f.tsecr = ackst.tsecr;
      f.ece = ackst.ece;
      acks_hist[ackst.conn].push_back(f);
      acks_when[ackst.conn].push_back(cyc);
    end
  end

  function automatic logic ver_lt(input logic [ACK_VER_W-1:0] a, input logic [ACK_VER_W-1:0] b);
    logic [ACK_VER_W-1:0] d;
    d = a - b;
    return d[ACK_VER_W-1];
  endfunction

  // A TCP frame of a connection, rendered with the ACK state it leaves with
  class frame_recipe;
    int conn;
    bit patch;
    tmpl_t t;
    seq_t sq;
    tcp_flags_t flags;
    logic [15:0] ip_id;
    logic ts;
    logic [31:0] tsval;
    int nsack;
    seq_range_t [SACK_BLOCKS-1:0] sack;
    bytes_t payload;
    ack_fields_t own;
    bit ect;
    bit held;
    ack_fields_t held_st;
  endclass

  // The IP ECN field is ECT(0) on new data of an ECN connection, else Not-ECT.
  // A patched frame whose ACK number reached the left edge of one of its SACK
  // blocks carries NOPs where its SACK option was.
  function automatic bit sack_passed(frame_recipe r, seq_t ak);
    int n;
    n = (r.ts && r.nsack > 3) ? 3 : r.nsack;
    if (!r.patch || r.flags.syn) return 0;
    for (int k = 0; k < n; k++) if (seq_le(r.sack[k].left, ak)) return 1;
    return 0;
  endfunction

  function automatic bytes_t render(frame_recipe r, ack_fields_t st);
    tmpl_t t;
    t = r.t;
    t.tclass[1:0] = r.ect ? 2'b10 : 2'b00;
    return frame_of(t, r.sq, st.ack, st.wnd, {r.flags[7], st.ece, r.flags[5:0]}, r.ip_id, r.ts,
                    r.tsval, st.tsecr, r.nsack, r.sack, r.payload, sack_passed(r, st.ack));
  endfunction

  // The state a patched frame must carry: with the output never stalled it is
  // the newest one taken before the pick; under back-pressure the pick may be
  // earlier, so any state taken after the frame's own and before the pick
  // will do
  function automatic bit patched_match(frame_recipe r, bytes_t got, int first, bit exact,
                                       ref ack_fields_t used);
    ack_fields_t latest;
    int c;
    c = r.conn;
    latest = r.own;
    for (int i = 0; i < acks_hist[c].size(); i++) begin
      if (acks_when[c][i] <= first - PATCH_LEAD - 1 && !ver_lt(acks_hist[c][i].version, r.own.version))
        latest = acks_hist[c][i];
    end
    used = latest;
    if (render(r, latest) == got) return 1;
    if (exact) return 0;
    for (int i = 0; i < acks_hist[c].size(); i++) begin
      if (acks_when[c][i] <= first - PATCH_LEAD - 1 &&
          !ver_lt(acks_hist[c][i].version, r.own.version) && render(r, acks_hist[c][i]) == got) begin
        used = acks_hist[c][i];
        return 1;
      end
    end
    return 0;
  endfunction

  // Expected frames and the monitor
  bytes_t expect_q[$];
  string expect_name[$];
  frame_recipe expect_recipe[$];
  int first_cyc;
  string sent_name[$];
  seq_t sent_ack[$];
  stamp_t sent_first[$];
  bytes_t cur;
  int frames_seen;
  stamp_t last_first_stamp;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_tready <= 1'b1;
      frames_seen = 0;
    end else begin
      if (tx_tvalid && tx_tready) begin
        if (cur.size() == 0) begin
          last_first_stamp = cycle;
          first_cyc = cyc;
        end
        for (int j = 0; j < BEAT_BYTES; j++) begin
          if (tx_tkeep[j]) cur.push_back(tx_tdata[8*j+:8]);
        end
        if (tx_tuser) fail("tuser set");
        if (tx_tlast) begin
          int hit;
          ack_fields_t used;
          hit = -1;
          for (int k = 0; k < expect_q.size() && hit < 0; k++) begin
            if (expect_recipe[k] == null || !expect_recipe[k].patch) begin
              if (expect_q[k] == cur) begin
                hit = k;
                if (expect_recipe[k] != null) used = expect_recipe[k].own;
              end
            end else if (expect_recipe[k].held) begin
              if (render(expect_recipe[k], expect_recipe[k].held_st) == cur) begin
                hit = k;
                used = expect_recipe[k].held_st;
              end
            end else if (patched_match(expect_recipe[k], cur, first_cyc, tready_pct == 100, used)) begin
              hit = k;
            end
          end
          if (hit < 0) begin
            $display("unexpected frame of %0d bytes", cur.size());
            for (int i = 0; i < cur.size(); i++) begin
              if (expect_q.size() != 0 && i < expect_q[0].size() && cur[i] != expect_q[0][i])
                $display(
                    "  byte %0d: got %02x expected %02x (%s)",
                    i,
                    cur[i],
                    expect_q[0][i],
                    expect_name[0]
                );
            end
            if (expect_q.size() != 0) $display("  head expected %0d bytes", expect_q[0].size());
            fail("frame differs from the reference builder");
          end
          $display("frame %0d matched: %s", frames_seen, expect_name[hit]);
          // The ACK number sent on a connection never decreases
          if (expect_recipe[hit] != null) begin
            int c;
            c = expect_recipe[hit].conn;
            if (wire_seen[c] && seq_lt(used.ack, wire_ack[c]))
              fail($sformatf("connection %0d sent ACK number %0h after %0h", c, used.ack, wire_ack[c]));
            if (!wire_seen[c] || seq_lt(wire_ack[c], used.ack)) wire_ack[c] = used.ack;
            wire_seen[c] = 1;
          end
          sent_name.push_back(expect_name[hit]);
          sent_ack.push_back(used.ack);
          sent_first.push_back(last_first_stamp);
          expect_q.delete(hit);
          expect_name.delete(hit);
          expect_recipe.delete(hit);
          frames_seen++;
          cur.delete();
        end
      end
      tx_tready <= ($urandom_range(0, 99) < tready_pct);
    end
  end

  // Raw frame source: valid held until ready, random gaps between and inside frames
  bytes_t raw_q[$];
  int raw_pos;
  int raw_gap_pct;
  int raw_queued;
  int raw_stat;

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      raw_last  <= 1'b0;
      raw_pos  = 0;
      raw_stat = 0;
    end else begin
      if (stat_inc[STAT_TX_RAW]) raw_stat++;
      if (raw_valid && raw_ready) begin
        raw_pos += BEAT_BYTES;
        if (raw_last) begin
          void'(raw_q.pop_front());
          raw_pos = 0;
        end
      end
      if (!raw_valid || raw_ready) begin
        if (raw_q.size() != 0 && $urandom_range(0, 99) >= raw_gap_pct) begin
          raw_valid <= 1'b1;
          raw_last  <= (raw_pos + BEAT_BYTES >= raw_q[0].size());
          for (int j = 0; j < BEAT_BYTES; j++) begin
            raw_keep[j] <= (raw_pos + j < raw_q[0].size());
            raw_data[8*j+:8] <= (raw_pos + j < raw_q[0].size()) ? raw_q[0][raw_pos+j] :
                8'($urandom);
          end
        end else begin
          // Idle beats carry noise
          raw_valid <= 1'b0;
          raw_last  <= 1'($urandom);
          for (int j = 0; j < BEAT_BYTES; j++) begin
            raw_keep[j] <= 1'($urandom);
            raw_data[8*j+:8] <= 8'($urandom);
          end
        end
      end
    end
  end

  task automatic queue_raw(input int len, input string name);
    bytes_t f;
    for (int i = 0; i < len; i++) f.push_back(8'($urandom));
    raw_q.push_back(f);
    expect_q.push_back(f);
    expect_name.push_back(name);
    expect_recipe.push_back(null);
    raw_queued++;
  endtask

  // Lengths of 60 to 1518 bytes, one per tail size, then both limits
  function automatic void raw_lengths(ref int lens[$]);
    lens.delete();
    for (int t = 0; t < BEAT_BYTES; t++) begin
      int n;
      n = int'($urandom_range(60, 1518 - BEAT_BYTES));
      n += (t - n % BEAT_BYTES + BEAT_BYTES) % BEAT_BYTES;
      lens.push_back(n);
    end
    lens.push_back(60);
    lens.push_back(1518);
    lens.shuffle();
  endfunction

  // Completions and scheduler messages
  cpl_req_t   cpl_q  [$];
  sched_msg_t sched_q[$];
  int cpl_taken;
  int drained_seen[$];
  int owed_acks;

  // A drained notice leaves with its connection's last ABORTED entry, and
  // records that entry's place in the completion order
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > WATCHDOG) fail("watchdog");
    if (rst_n) begin
      if (cpl_valid && !cpl_busy) fail("completion output valid while not busy");
      if (barrier_owed && !barrier_ack) fail("owed sends signalled without an ack");
      if (barrier_ack && barrier_owed) owed_acks++;
      if (drained_valid) begin
        if (!drained_ready) fail("drained notice while the placement has no room");
        if (!(cpl_valid && cpl_ready) || cpl.conn != drained_conn || cpl.status != ST_ABORTED)
          fail("drained notice without its connection's ABORTED entry");
        drained_seen.push_back(int'(drained_conn));
        drained_seen.push_back(cpl_taken + 1);
      end
      if (cpl_valid && cpl_ready) begin
        cpl_q.push_back(cpl);
        cpl_taken++;
      end
      if (sched_valid) sched_q.push_back(sched);
      cpl_ready <= !cpl_block && ($urandom_range(0, 2) != 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  task automatic step(input int n = 1);
    repeat (n) @(posedge clk);
  endtask

  // Stimulus helpers
  tmpl_t tmpl[N_CONN];
  seq_t base_seq[N_CONN];
  logic [63:0] send_addr[N_CONN][$];
  int send_len[N_CONN][$];
  seq_t send_start[N_CONN][$];
  bit fin_marked[N_CONN];

  task automatic do_snoop_init(input int c, input seq_t s);
    @(posedge clk);
    snoop_valid <= 1'b1;
    snoop <= '0;
    snoop.op <= SM_INIT;
    snoop.conn <= conn_id_t'(c);
    snoop.inc <= tmpl[c].inc;
    snoop.snd_nxt <= s;
    snoop.queued_end <= s;
    @(posedge clk);
    snoop_valid <= 1'b0;
    base_seq[c] = s;
    fin_marked[c] = 0;
    send_addr[c].delete();
    send_len[c].delete();
    send_start[c].delete();
    // The connection's first ACK state, as its allocation left it
    acks_now[c].version = 8'($urandom);
    acks_now[c].ack = $urandom();
    acks_now[c].wnd = 16'($urandom);
    acks_now[c].tsecr = $urandom();
    acks_now[c].ece = 1'b0;
    acks_hist[c].delete();
    acks_when[c].delete();
    acks_hist[c].push_back(acks_now[c]);
    acks_when[c].push_back(-1000000);
    wire_seen[c] = 0;
    step(4);
  endtask

  // Queue ends reported for one connection, oldest first
  function automatic void queue_ends(input int c, output seq_t ends[$]);
    ends.delete();
    foreach (sched_q[i])
      if (sched_q[i].op == SM_QUEUED && sched_q[i].conn == conn_id_t'(c)) ends.push_back(sched_q[i].queued_end);
  endfunction

  // A send, or a close when fin is set, with the answer it must get. A stale
  // request carries the connection's previous incarnation.
  task automatic do_send(input int c, input logic [63:0] addr, input int len, input bit fin,
                         input status_e expect_status, input bit stale = 0);
    seq_t start;
    seq_t ends_before[$];
    seq_t ends_after[$];
    start = base_seq[c] + seq_t'(fin_marked[c]);
    for (int i = 0; i < send_len[c].size(); i++) start += seq_t'(send_len[c][i]);
    queue_ends(c, ends_before);
    @(posedge clk);
    send_valid <= 1'b1;
    send <= '0;
    send.conn <= conn_id_t'(c);
    send.inc <= stale ? tmpl[c].inc - 8'd1 : tmpl[c].inc;
    send.qp <= qp_id_t'(c % 7);
    send.addr <= addr;
    send.len <= 32'(len);
    send.cookie <= {32'(c), addr[31:0]};
    send.fin <= fin;
    do @(posedge clk); while (!send_ready);
    send_valid <= 1'b0;
    while (!send_resp_valid) @(posedge clk);
    if (send_resp_status != expect_status)
      fail($sformatf(
           "%s on connection %0d answered %s, expected %s",
           fin ? "close" : "send",
           c,
           send_resp_status.name(),
           expect_status.name()
           ));
    step(2);
    queue_ends(c, ends_after);
    if (expect_status != ST_OK) begin
      if (ends_after.size() != ends_before.size()) fail("SM_QUEUED after a refused send");
    end else begin
      if (fin) begin
        fin_marked[c] = 1;
      end else begin
        send_addr[c].push_back(addr);
        send_len[c].push_back(len);
        send_start[c].push_back(start);
      end
      if (ends_after.size() != ends_before.size() + 1) fail("no SM_QUEUED after a send");
      else if (ends_after[$] != start + seq_t'(fin ? 1 : len))
        fail("SM_QUEUED carries a wrong queue end");
    end
  endtask

  // Payload bytes of [sq, sq+len) through the testbench's own copy of the ring
  function automatic bytes_t payload_of(input int c, input seq_t sq, input int len);
    bytes_t p;
    for (int k = 0; k < len; k++) begin
      seq_t s;
      bit   found;
      s = sq + seq_t'(k);
      found = 0;
      for (int i = 0; i < send_start[c].size() && !found; i++) begin
        seq_t d;
        d = s - send_start[c][i];
        if (!d[31] && int'(d) < send_len[c][i]) begin
          p.push_back(host_byte(send_addr[c][i] + 64'(d)));
          found = 1;
        end
      end
      if (!found) p.push_back(8'hxx);
    end
    return p;
  endfunction

  // ACK state changes: a new ACK number, window and echo, sent as the
  // receive compute would
  task automatic new_state(input int c, input bit ece = 0);
    acks_now[c].version = acks_now[c].version + 1'b1;
    acks_now[c].ack = acks_now[c].ack + seq_t'($urandom_range(1, 3000));
    acks_now[c].wnd = 16'($urandom);
    acks_now[c].tsecr = $urandom();
    acks_now[c].ece = ece;
  endtask

  function automatic ack_state_t state_msg(input int c);
    ack_state_t m;
    m = '0;
    m.conn = conn_id_t'(c);
    m.inc = tmpl[c].inc;
    m.version = acks_now[c].version;
    m.ack = acks_now[c].ack;
    m.wnd = acks_now[c].wnd;
    m.tsecr = acks_now[c].tsecr;
    m.ece = acks_now[c].ece;
    return m;
  endfunction

  // A change with no frame of its own, such as a posted buffer widening the window
  task automatic change_state(input int c, input bit ece = 0);
    new_state(c, ece);
    @(posedge clk);
    ackst_valid <= 1'b1;
    ackst <= state_msg(c);
    @(posedge clk);
    ackst_valid <= 1'b0;
  endtask

  // A change that moves the ACK number to a given value
  task automatic move_ack(input int c, input seq_t ak);
    new_state(c);
    acks_now[c].ack = ak;
    @(posedge clk);
    ackst_valid <= 1'b1;
    ackst <= state_msg(c);
    @(posedge clk);
    ackst_valid <= 1'b0;
  endtask

  task automatic expect_frame(input frame_recipe r, input string name);
    expect_q.push_back(render(r, r.own));
    expect_name.push_back(name);
    expect_recipe.push_back(r);
  endtask

  task automatic do_seg(input int c, input seq_t sq, input int len, input tcp_flags_t flags,
                        input bit ts, input int nsack, input bit paced, input string name,
                        input bit new_data = 0, input bit at_edge = 0, input seq_t wire_seq = sq);
    seg_cmd_t s;
    seq_range_t [SACK_BLOCKS-1:0] blocks;
    frame_recipe r;
    s = '0;
    s.conn = conn_id_t'(c);
    s.inc = tmpl[c].inc;
    s.tmpl = tmpl[c];
    s.seq = sq;
    s.ack = acks_now[c].ack;
    s.wnd = acks_now[c].wnd;
    s.flags = flags;
    s.flags.ece = acks_now[c].ece;
    s.len = 16'(len);
    s.ip_id = 16'($urandom);
    s.ts_present = ts;
    s.tsval = built_tsval();
    s.tsecr = acks_now[c].tsecr;
    s.sack_count = 3'(nsack);
    s.new_data = new_data;
    s.at_edge = at_edge;
    s.version = acks_now[c].version;
    // Held ranges lie above the ACK number, as the receive side keeps them
    for (int k = 0; k < SACK_BLOCKS; k++) begin
      blocks[k].left  = acks_now[c].ack + seq_t'($urandom_range(1, 1 << 20));
      blocks[k].right = blocks[k].left + seq_t'($urandom_range(1, 9000));
    end
    if (use_blocks) blocks = seg_blocks;
    s.sack  = blocks;
    s.paced = paced;
    s.booked = seg_booked;
    s.grant_kind = seg_kind;
    s.depart_ns = seg_depart;
    while (!seg_space_ok) @(posedge clk);
    @(posedge clk);
    seg_valid <= 1'b1;
    seg <= s;
    @(posedge clk);
    seg_valid <= 1'b0;
    r = new();
    r.conn = c;
    r.patch = !flags.syn && !flags.rst;
    r.t = tmpl[c];
    r.sq = wire_seq;
    r.flags = s.flags;
    r.ip_id = s.ip_id;
    r.ts = ts;
    r.tsval = (flags.syn || flags.rst) ? s.tsval : tsval_clock;
    r.nsack = nsack;
    r.sack = blocks;
    r.payload = payload_of(c, sq, len);
    r.own = acks_now[c];
    r.ect = tmpl[c].ecn_ok && new_data && len > 0;
    expect_frame(r, name);
    last_seg = s;
  endtask

  seg_cmd_t last_seg;
  bit use_blocks;
  seq_range_t [SACK_BLOCKS-1:0] seg_blocks;

  // An ACK request with the connection's current state; the ACK reaches the
  // design age + 1 cycles after its stamp
  function automatic ack_req_t make_ack(input int c, input bit dupack, input int age = 20);
    ack_req_t a;
    a = '0;
    a.conn = conn_id_t'(c);
    a.stamp = cycle - stamp_t'(age);
    a.tmpl = tmpl[c];
    a.seq = $urandom();
    a.ack = acks_now[c].ack;
    a.wnd = acks_now[c].wnd;
    a.flags.ack = 1'b1;
    a.flags.ece = acks_now[c].ece;
    a.ip_id = 16'($urandom);
    a.ts_present = tmpl[c].ts_ok;
    a.tsval = built_tsval();
    a.tsecr = acks_now[c].tsecr;
    a.dupack = dupack;
    a.version = acks_now[c].version;
    return a;
  endfunction

  function automatic frame_recipe ack_recipe(input int c, input ack_req_t a);
    frame_recipe r;
    r = new();
    r.conn = c;
    r.patch = a.required;
    r.t = tmpl[c];
    r.sq = a.seq;
    r.flags = a.flags;
    r.ip_id = a.ip_id;
    r.ts = a.ts_present;
    r.tsval = tsval_clock;
    r.nsack = int'(a.sack_count);
    r.sack = a.sack;
    r.own = acks_now[c];
    return r;
  endfunction

  // One receive event's ACK request, with the ACK state message of the same
  // event when the event changed the state
  task automatic issue_ack(input ack_req_t a, input bit with_state);
    @(posedge clk);
    ack_valid <= 1'b1;
    ack <= a;
    ackst_valid <= with_state;
    ackst <= state_msg(int'(a.conn));
    @(posedge clk);
    ack_valid <= 1'b0;
    ackst_valid <= 1'b0;
  endtask

  task automatic drain_frames(input int limit);
    int t;
    t = 0;
    while (expect_q.size() != 0) begin
      @(posedge clk);
      if (++t > limit)
        fail($sformatf("%0d expected frames never sent, next: %s", expect_q.size(), expect_name[0]
             ));
    end
  endtask

  task automatic do_retire(input int c, input seq_t una);
    @(posedge clk);
    retire_valid <= 1'b1;
    retire.conn <= conn_id_t'(c);
    retire.inc <= tmpl[c].inc;
    retire.snd_una <= una;
    @(posedge clk);
    retire_valid <= 1'b0;
  endtask

  task automatic expect_cpl(input int c, input int index, input status_e st);
    int t;
    t = 0;
    while (cpl_q.size() == 0) begin
      @(posedge clk);
      if (++t > 500) fail($sformatf("no completion for send %0d of connection %0d", index, c));
    end
    if (cpl_q[0].kind != CQ_SEND || cpl_q[0].status != st || cpl_q[0].conn != conn_id_t'(c) ||
        cpl_q[0].cookie != {32'(c), send_addr[c][index][31:0]} ||
        cpl_q[0].value0 != 32'(send_len[c][index]))
      fail($sformatf(
           "completion of send %0d of connection %0d is wrong (status %0d)",
           index,
           c,
           cpl_q[0].status
           ));
    void'(cpl_q.pop_front());
  endtask

  // A pure ACK through the lane, on a connection with no segment to piggyback on
  // The ACK of an in-order segment, which moved the ACK number
  task automatic send_ack(input int c, input int age, input string name);
    ack_req_t a;
    new_state(c);
    a = make_ack(c, 0, age);
    issue_ack(a, 1);
    expect_frame(ack_recipe(c, a), name);
  endtask

  function automatic int pending_acks();
    int n;
    n = 0;
    foreach (expect_name[i]) if (expect_name[i] == "random pure ACK") n++;
    return n;
  endfunction

  // Barrier held high until its acknowledgement and `beyond` cycles more
  int barrier_acks;

  always @(posedge clk) begin
    if (!rst_n) barrier_acks = 0;
    else if (barrier_ack) barrier_acks++;
  end

  task automatic held_barrier(input int c, input inc_t inc, input int beyond);
    int acks0;
    int t;
    acks0 = barrier_acks;
    @(posedge clk);
    barrier_valid <= 1'b1;
    barrier.conn  <= conn_id_t'(c);
    barrier.inc   <= inc;
    t = 0;
    do begin
      @(posedge clk);
      if (++t > 2000) fail($sformatf("held barrier of connection %0d never acknowledged", c));
    end while (barrier_acks == acks0);
    step(beyond);
    barrier_valid <= 1'b0;
    step(400);
    if (barrier_acks - acks0 != 1)
      fail($sformatf(
           "barrier of connection %0d held %0d cycles past its acknowledgement acknowledged %0d times",
           c,
           beyond,
           barrier_acks - acks0
           ));
  endtask

  function automatic tmpl_t make_tmpl(input bit v6, input bit vlan, input bit ts);
    tmpl_t t;
    t = '0;
    t.inc = 8'($urandom_range(1, 200));
    t.in_use = 1'b1;
    t.v6 = v6;
    t.remote_mac = {$urandom(), 16'($urandom)};
    t.vlan_present = vlan;
    t.vlan_tci = 16'($urandom);
    t.local_ip = {$urandom(), $urandom(), $urandom(), $urandom()};
    t.remote_ip = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (!v6) begin
      t.local_ip[127:32]  = '0;
      t.remote_ip[127:32] = '0;
    end
    t.local_port = 16'($urandom);
    t.remote_port = 16'($urandom);
    t.ttl = 8'($urandom_range(1, 255));
    t.tclass = 8'($urandom);
    t.ecn_ok = 1'($urandom);
    t.flow_label = 20'($urandom);
    t.mss = 16'd1448;
    t.ts_ok = ts;
    return t;
  endfunction

  tcp_flags_t fl_ack;
  tcp_flags_t fl_fin;
  bytes_t no_payload;
  int raw_lens[$];

  initial begin
    seg_booked = 0;
    seg_kind = GRANT_DATA;
    seg_depart = '0;
    rst_n = 1'b0;
    cyc = 0;
    cfg = '0;
    cfg.local_mac = 48'h02_00_5E_10_20_30;
    send_valid = 0;
    grant_valid = 0;
    txev_ready = 1;
    snoop_valid = 0;
    seg_valid = 0;
    ack_valid = 0;
    ackst_valid = 0;
    rst_valid = 0;
    retire_valid = 0;
    raw_valid = 0;
    raw_gap_pct = 25;
    raw_queued = 0;
    barrier_valid = 0;
    cpl_ready = 1;
    send = '0;
    grant = '0;
    snoop = '0;
    seg = '0;
    ack = '0;
    ackst = '0;
    rst = '0;
    retire = '0;
    barrier = '0;
    dma_hold = 0;
    dma_err_next = 0;
    tsval_clock = $urandom();
    cpl_block = 0;
    qp_full = '0;
    drained_ready = 1'b1;
    owed_acks = 0;
    cpl_taken = 0;
    tready_pct = 100;
    fl_ack = '0;
    fl_ack.ack = 1'b1;
    fl_ack.psh = 1'b1;
    fl_fin = fl_ack;
    fl_fin.fin = 1'b1;
    step(4);
    rst_n = 1'b1;
    while (!init_done) @(posedge clk);
    step(2);

    // Connections: IPv4, IPv4 with VLAN and timestamps, IPv6 with timestamps
    tmpl[3]  = make_tmpl(0, 0, 0);
    tmpl[7]  = make_tmpl(0, 1, 1);
    tmpl[12] = make_tmpl(1, 0, 1);
    tmpl[3].ecn_ok = 1'b1;
    tmpl[7].ecn_ok = 1'b1;
    tmpl[12].ecn_ok = 1'b1;
    do_snoop_init(3, 32'hFFFF_FE00);
    do_snoop_init(7, 32'h1000_0000);
    do_snoop_init(12, 32'h7FFF_FFF0);

    // Sends and ring capacity
    do_send(3, 64'h0000_0001_0000_0003, 700, 0, ST_OK);
    do_send(3, 64'h0000_0002_0000_1001, 300, 0, ST_OK);
    do_send(3, 64'h0000_0003_0000_0FFF, 3000, 0, ST_OK);
    do_send(7, 64'h0000_0010_0000_0000, 5000, 0, ST_OK);
    do_send(12, 64'h0000_0020_0000_0011, 4000, 0, ST_OK);
    for (int i = 0; i < N_RING - 3; i++)
    do_send(3, 64'h0000_0030_0000_0000 + 64'(i * 4096), 100, 0, ST_OK);
    do_send(3, 64'h0000_0040_0000_0000, 100, 0, ST_RING_FULL);
    $display("send ring: appends, queue ends and the full ring checked");

    // Grant to TX event
    @(posedge clk);
    grant_valid <= 1'b1;
    grant <= '0;
    grant.conn <= conn_id_t'(7);
    grant.inc <= tmpl[7].inc;
    grant.kind <= GRANT_DATA;
    do @(posedge clk); while (!grant_ready);
    grant_valid <= 1'b0;
    while (!txev_valid) @(posedge clk);
    if (txev.conn != 7 || txev.queued_end != 32'h1000_0000 + 32'd5000 || txev.fin_marked)
      fail("TX event carries a wrong queue end");
    step(2);
    $display("grant: TX event checked");

    // Segments across send boundaries, with options, on both families
    tready_pct = 70;
    do_seg(3, 32'hFFFF_FE00, 1000, fl_ack, 0, 0, 0, "IPv4 segment over two sends", 1);
    do_seg(3, 32'hFFFF_FE00 + 32'd1000, 1448, fl_ack, 0, 2, 0, "IPv4 segment with SACK");
    do_seg(7, 32'h1000_0000, 1408, fl_ack, 1, 3, 0, "VLAN segment with timestamps and SACK");
    do_seg(7, 32'h1000_0000 + 32'd1408, 1, fl_ack, 1, 0, 0, "one-byte segment");
    do_seg(12, 32'h7FFF_FFF0, 1387, fl_ack, 1, 1, 0, "IPv6 segment across the sequence sign", 1);
    do_seg(12, 32'h7FFF_FFF0 + 32'd1387, 0, fl_ack, 1, 0, 0, "IPv6 pure control segment");
    drain_frames(5000);
    $display("segments: frames match the reference builder");

    // A dataless segment without FIN goes to the control queue and any other
    // to the data queue. A booked segment that goes to the other queue than
    // its grant's kind is reported once with its booking's start, the others
    // never. The starts lie within the mux's look at time zero.
    kind_reports.delete();
    seg_booked = 1;
    seg_kind = GRANT_DATA;
    seg_depart = 40'd1;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1387, 0, fl_ack, 1, 0, 0, "pure ACK of a data grant");
    seg_kind = GRANT_CTRL;
    seg_depart = 40'd2;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1387, 0, fl_ack, 1, 0, 0, "pure ACK of a control grant");
    seg_kind = GRANT_PACED;
    seg_depart = 40'd3;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1387, 0, fl_ack, 1, 0, 0, "pure ACK of a paced grant");
    seg_kind = GRANT_CTRL;
    seg_depart = 40'd4;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1387, 0, fl_fin, 1, 0, 0, "FIN of a control grant");
    seg_kind = GRANT_DATA;
    seg_depart = 40'd5;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1388, 0, fl_fin, 1, 0, 0, "FIN of a data grant");
    seg_booked = 0;
    seg_kind = GRANT_DATA;
    seg_depart = '0;
    do_seg(12, 32'h7FFF_FFF0 + 32'd1388, 0, fl_ack, 1, 0, 0, "unbooked pure ACK");
    drain_frames(5000);
    if (kind_reports.size() != 3 || kind_reports[0] != {1'b1, 40'd1} ||
        kind_reports[1] != {1'b1, 40'd3} || kind_reports[2] != {1'b0, 40'd4})
      fail($sformatf("queue reports %p, expected the pure ACKs of a data and a paced grant in the control queue and the FIN of a control grant in the data queue",
                     kind_reports));
    $display("booking kinds: segments in the other queue than their grant's kind are reported");

    // SYN and SYN-ACK options laid out from the template
    begin
      tmpl_t saved[3];
      int conns[3] = '{3, 7, 12};
      foreach (conns[i]) saved[i] = tmpl[conns[i]];
      tmpl[3].sack_ok = 1'b1;
      tmpl[3].rcv_wscale = 4'd7;
      tmpl[3].mss = 16'd1460;
      do_seg(3, 32'h0000_1000, 0, '{syn: 1'b1, default: 1'b0}, 0, 0, 0,
             "SYN with SACK permitted and window scale");
      tmpl[7].sack_ok = 1'b1;
      tmpl[7].rcv_wscale = 4'd0;
      do_seg(7, 32'hFFFF_FFFF, 0, '{syn: 1'b1, cwr: 1'b1, default: 1'b0}, 1, 0, 0,
             "SYN with SACK permitted, timestamps and scale 0");
      tmpl[12].sack_ok = 1'b0;
      tmpl[12].rcv_wscale = 4'd0;
      tmpl[12].snd_wscale = 4'd0;
      tmpl[12].mss = 16'd8960;
      do_seg(12, 32'h8000_0000, 0, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 1, 0, 0,
             "IPv6 SYN-ACK with timestamps and no scaling");
      tmpl[3].sack_ok = 1'b0;
      tmpl[3].rcv_wscale = 4'd0;
      tmpl[3].snd_wscale = 4'd2;
      do_seg(3, 32'h0000_2000, 0, '{syn: 1'b1, ack: 1'b1, default: 1'b0}, 0, 0, 0,
             "SYN-ACK answering a peer's scale with 0");
      drain_frames(5000);
      foreach (conns[i]) tmpl[conns[i]] = saved[i];
    end
    $display("SYN options: frames match the reference builder");

    // Pure ACK released exactly ACK_LATENCY after its stamp
    tready_pct = 100;
    step(20);
    for (int n = 0; n < 6; n++) begin
      ack_req_t a;
      int c;
      c = (n % 3 == 0) ? 3 : ((n % 3 == 1) ? 7 : 12);
      // The last one arrives at the latest cycle that still meets its release
      new_state(c);
      a = make_ack(c, 0, (n == 5) ? ACK_LATEST - 1 : 20);
      a.sack_count = 3'(n % 3);
      a.sack[0] = '{left: 32'd100, right: 32'd200};
      a.sack[1] = '{left: 32'd300, right: 32'd400};
      issue_ack(a, 1);
      expect_frame(ack_recipe(c, a), "pure ACK");
      drain_frames(200);
      if (last_first_stamp != a.stamp + stamp_t'(ACK_LATENCY))
        fail($sformatf("pure ACK first beat at cycle %0d, stamp %0d", last_first_stamp, a.stamp));
      step(10);
    end
    $display("ACK lane: first beat exactly %0d cycles after the stamp", ACK_LATENCY);

    // A window update and an in-order ACK land while a segment's payload read
    // is outstanding, then a newer state with ECE: the segment leaves with the
    // newest state and a checksum that matches
    begin
      ack_req_t a;
      dma_hold = 1;
      do_seg(7, 32'h1000_0000 + 32'd1409, 1200, fl_ack, 1, 0, 0, "segment patched at departure");
      step(30);
      change_state(7);
      step(10);
      new_state(7);
      a = make_ack(7, 0);
      issue_ack(a, 1);
      expect_frame(ack_recipe(7, a), "in-order ACK while the read is outstanding");
      step(60);
      change_state(7, 1);
      step(20);
      dma_hold = 0;
      drain_frames(3000);
      if (sent_name[$] != "segment patched at departure" || sent_ack[$] != acks_now[7].ack)
        fail("the segment did not leave last with the newest ACK number");
      if (sent_name[$-1] != "in-order ACK while the read is outstanding" ||
          sent_ack[$-1] != a.ack)
        fail("the in-order ACK did not keep its own ACK number");
    end
    $display("patch at departure: newest ACK number, window, TSecr and ECE, checksum matches");

    // Dataless frames built while new data waits for its payload leave with
    // the send edge, which is the start of the waiting data, and after it
    // with its end. A zero-window probe keeps its own sequence number. The
    // clock ticks while the data waits, and the data leaves with the new TSval.
    begin
      ack_req_t a;
      frame_recipe r;
      seq_t start;
      int len;
      start = 32'h1000_0000 + 32'd3200;
      len = 700;
      dma_hold = 1;
      do_seg(7, start, len, fl_ack, 1, 0, 0, "new data waiting", 1);
      step(20);
      new_state(7);
      a = make_ack(7, 0);
      a.seq = start + 32'(len);
      issue_ack(a, 1);
      r = ack_recipe(7, a);
      r.sq = start;
      expect_frame(r, "pure ACK behind waiting data");
      step(80);
      do_seg(7, start + 32'(len), 0, fl_ack, 1, 0, 0, "control segment behind waiting data", 0,
             1, start);
      do_seg(7, start - 32'd1, 0, fl_ack, 1, 0, 0, "probe behind waiting data");
      step(80);
      tsval_clock = tsval_clock + 32'd1;
      foreach (expect_name[k]) begin
        if (expect_name[k] == "new data waiting") expect_recipe[k].tsval = tsval_clock;
      end
      step(20);
      dma_hold = 0;
      drain_frames(3000);
      if (sent_name[$] != "new data waiting")
        fail("dataless frames did not overtake the waiting data");
      do_seg(7, start + 32'(len), 0, fl_ack, 1, 0, 0, "control segment after the data", 0, 1);
      drain_frames(300);
      tsval_clock = tsval_clock + 32'd1;
      new_state(7);
      a = make_ack(7, 0);
      a.seq = start + 32'(len);
      issue_ack(a, 1);
      expect_frame(ack_recipe(7, a), "pure ACK after the data");
      drain_frames(300);
    end
    $display("send edge: dataless frames never run ahead of waiting data; TSval follows the clock");

    // Duplicate ACKs keep their own fields. One is sent beside a fetching
    // segment; one is dropped because a frame with a higher ACK number left
    // before it was due.
    begin
      ack_req_t a;
      dma_hold = 1;
      do_seg(7, 32'h1000_0000 + 32'd2609, 500, fl_ack, 1, 0, 0, "segment beside a dupack");
      step(30);
      a = make_ack(7, 1);
      issue_ack(a, 0);
      expect_frame(ack_recipe(7, a), "duplicate ACK sent pure");
      step(80);
      dma_hold = 0;
      drain_frames(3000);
      step(20);
      a = make_ack(7, 1, 5);
      issue_ack(a, 0);
      step(2);
      change_state(7);
      step(1);
      do_seg(7, 32'h1000_0000 + 32'd3109, 0, fl_ack, 1, 0, 0, "control segment past a dupack");
      step(80);
      drain_frames(300);
      if (sent_name[$] != "control segment past a dupack")
        fail("duplicate ACK sent after a higher ACK number left");
    end
    $display("duplicate ACKs: own fields, dropped after a higher ACK number left");

    // An in-order ACK is dropped once a frame carried its state; a required
    // reply goes even then, with the newest state
    begin
      ack_req_t a;
      int sent0;
      new_state(7);
      a = make_ack(7, 0, 5);
      issue_ack(a, 1);
      step(2);
      do_seg(7, 32'h1000_0000 + 32'd3109, 0, fl_ack, 1, 0, 0, "control segment with the ACK");
      step(80);
      drain_frames(300);
      if (sent_name[$] != "control segment with the ACK") fail("ACK sent after a frame carried it");
      sent0 = sent_name.size();
      a = make_ack(7, 1, 5);
      a.required = 1'b1;
      issue_ack(a, 0);
      expect_frame(ack_recipe(7, a), "required reply repeating the last state");
      step(80);
      drain_frames(300);
      a = make_ack(7, 1, 5);
      a.required = 1'b1;
      issue_ack(a, 0);
      expect_frame(ack_recipe(7, a), "required reply with a newer state");
      step(3);
      change_state(7);
      step(80);
      drain_frames(300);
      if (sent_name.size() != sent0 + 2 || sent_ack[$] != acks_now[7].ack)
        fail("required reply dropped or sent without the newest state");
    end
    $display("required replies: never dropped, newest state");

    // ACKs of back-to-back in-order segments, each at the fixed count
    begin
      int conns[2];
      int lens[4];
      conns = '{3, 7};
      lens  = '{1, 64, 512, 1448};
      foreach (conns[ci]) begin
        foreach (lens[li]) begin
          int c;
          int bytes;
          int spacing;
          int sent0;
          ack_req_t a[4];
          c = conns[ci];
          bytes = 14 + (tmpl[c].vlan_present ? 4 : 0) + (tmpl[c].v6 ? 40 : 20) + 20 +
              (tmpl[c].ts_ok ? 12 : 0) + lens[li];
          if (bytes < 60) bytes = 60;
          spacing = int'($floor(real'(bytes + 4 + 20) / WIRE_BYTES));
          if (spacing < 3) spacing = 3;
          sent0 = sent_name.size();
          for (int i = 0; i < 4; i++) begin
            new_state(c);
            a[i] = make_ack(c, 0, 20);
            @(posedge clk);
            ack_valid <= 1'b1;
            ack <= a[i];
            ackst_valid <= 1'b1;
            ackst <= state_msg(c);
            expect_frame(ack_recipe(c, a[i]), $sformatf("back-to-back ACK %0d", i));
            @(posedge clk);
            ack_valid   <= 1'b0;
            ackst_valid <= 1'b0;
            step(spacing - 2);
          end
          drain_frames(400);
          for (int i = 0; i < 4; i++) begin
            if (sent_first[sent0+i] != a[i].stamp + stamp_t'(ACK_LATENCY))
              fail($sformatf(
                   "ACK %0d of segments of %0d bytes %0d cycles apart: first beat %0d cycles after its stamp",
                   i,
                   lens[li],
                   spacing,
                   16'(sent_first[sent0+i] - a[i].stamp)
                   ));
          end
          step(20);
        end
      end
    end
    $display("back-to-back ACKs: each first beat exactly %0d cycles after its stamp", ACK_LATENCY);

    // Completion waits for both the retire and the last fetch of the send
    begin
      cpl_q.delete();
      // sends 0 and 1 of connection 3 were fetched by the first two segments
      do_retire(3, send_start[3][1] + 32'd300);
      expect_cpl(3, 0, ST_OK);
      expect_cpl(3, 1, ST_OK);
      dma_hold = 1;
      do_seg(3, send_start[3][2] + 32'd100, 800, fl_ack, 0, 0, 0, "retransmission read");
      step(40);
      do_retire(3, send_start[3][2] + 32'd3000);
      step(100);
      if (cpl_q.size() != 0) fail("send completed while its payload read was outstanding");
      dma_hold = 0;
      expect_cpl(3, 2, ST_OK);
      drain_frames(3000);
    end
    $display("retire: completion only after acknowledgment and fetch");

    // Stateless RST
    begin
      rst_req_t r;
      tmpl_t t;
      r = '0;
      r.tuple.v6 = 1'b0;
      r.tuple.local_ip = 128'h0A00_0001;
      r.tuple.remote_ip = 128'h0A00_0002;
      r.tuple.local_port = 16'd80;
      r.tuple.remote_port = 16'd40000;
      r.remote_mac = 48'h0200_0000_0042;
      r.seq = 32'd0;
      r.ack = 32'h1234_5678;
      r.ack_flag = 1'b1;
      @(posedge clk);
      rst_valid <= 1'b1;
      rst <= r;
      @(posedge clk);
      rst_valid <= 1'b0;
      t = '0;
      t.remote_mac = r.remote_mac;
      t.local_ip = r.tuple.local_ip;
      t.remote_ip = r.tuple.remote_ip;
      t.local_port = r.tuple.local_port;
      t.remote_port = r.tuple.remote_port;
      t.ttl = 8'd64;
      expect_q.push_back(frame_of(t, r.seq, r.ack, 16'd0, 8'h14, 16'd0, 0, 0, 0, 0, '0, no_payload
                         ));
      expect_name.push_back("stateless RST");
      expect_recipe.push_back(null);
      drain_frames(300);
    end
    $display("RST: frame matches");

    // Raw frames alone, one of each tail size, with gaps and back-pressure
    tready_pct = 70;
    raw_lengths(raw_lens);
    foreach (raw_lens[i]) queue_raw(raw_lens[i], $sformatf("raw frame of %0d bytes", raw_lens[i]));
    drain_frames(20000);
    step(4);
    if (raw_stat != raw_queued)
      fail($sformatf("%0d raw frame statistics for %0d raw frames", raw_stat, raw_queued));
    tready_pct = 100;
    $display("raw: %0d frames match byte for byte", raw_queued);

    // DMA error: the segment is dropped and its send completes with an error
    begin
      int c;
      c = 30;
      tmpl[c] = make_tmpl(0, 0, 0);
      do_snoop_init(c, 32'h0000_1000);
      do_send(c, 64'h0000_0050_0000_0000, 600, 0, ST_OK);
      do_send(c, 64'h0000_0051_0000_0000, 600, 0, ST_OK);
      cpl_q.delete();
      dma_hold = 1;
      do_seg(c, 32'h0000_1000, 600, fl_ack, 0, 0, 0, "segment whose read fails");
      void'(expect_q.pop_back());
      void'(expect_name.pop_back());
      void'(expect_recipe.pop_back());
      do_seg(c, 32'h0000_1000 + 32'd600, 600, fl_ack, 0, 0, 0, "segment after the failed one");
      step(20);
      dma_err_next = 1;
      dma_hold = 0;
      drain_frames(3000);
      do_retire(c, 32'h0000_1000 + 32'd1200);
      expect_cpl(c, 0, ST_DMA_ERROR);
      expect_cpl(c, 1, ST_OK);
    end
    $display("DMA error: segment dropped, send completed with ST_DMA_ERROR");

    // Random traffic on two connections with back-pressure everywhere
    begin
      int   conns[2];
      seq_t nxt  [2];
      seq_t stop [2];
      conns[0] = 20;
      conns[1] = 21;
      tmpl[20] = make_tmpl(0, 0, 1);
      tmpl[21] = make_tmpl(1, 1, 0);
      do_snoop_init(20, $urandom());
      do_snoop_init(21, $urandom());
      for (int k = 0; k < 2; k++) begin
        int c;
        c = conns[k];
        for (int i = 0; i < N_RING; i++) begin
          do_send(c, {$urandom(), $urandom()} & 64'h0000_FFFF_FFFF_FFFF, int'($urandom_range(1, 4000
                  )), 0, ST_OK);
        end
        nxt[k]  = base_seq[c];
        stop[k] = send_start[c][N_RING-1] + seq_t'(send_len[c][N_RING-1]);
      end
      tready_pct = 60;
      cpl_q.delete();
      raw_lengths(raw_lens);
      while (nxt[0] != stop[0] || nxt[1] != stop[1]) begin
        int k;
        int c;
        int len;
        int room;
        int nsack;
        k = int'($urandom_range(0, 1));
        if (nxt[k] == stop[k]) k = 1 - k;
        c = conns[k];
        nsack = int'($urandom_range(0, 2));
        room = 1448 - (tmpl[c].ts_ok ? 12 : 0) - (nsack != 0 ? 4 + 8 * nsack : 0) -
            (tmpl[c].v6 ? 20 : 0);
        len = int'($urandom_range(1, room));
        if (seq_t'(len) > stop[k] - nxt[k]) len = int'(stop[k] - nxt[k]);
        do_seg(c, nxt[k], len, fl_ack, tmpl[c].ts_ok, nsack, 0, "random segment");
        nxt[k] += seq_t'(len);
        if (raw_lens.size() != 0 && $urandom_range(0, 2) != 0)
          queue_raw(raw_lens.pop_front(), "random raw frame");
        if ($urandom_range(0, 3) == 0 && pending_acks() < 3) send_ack(12, 20, "random pure ACK");
        if ($urandom_range(0, 3) == 0) step(int'($urandom_range(1, 40)));
      end
      while (raw_lens.size() != 0) begin
        queue_raw(raw_lens.pop_front(), "random raw frame");
        if ($urandom_range(0, 1) == 0 && pending_acks() < 3) send_ack(12, 20, "random pure ACK");
        step(int'($urandom_range(0, 60)));
      end
      drain_frames(20000);
      if (raw_stat != raw_queued)
        fail($sformatf("%0d raw frame statistics for %0d raw frames", raw_stat, raw_queued));
      // Retires keep flowing while the host takes no completions
      cpl_block = 1;
      for (int i = 0; i < 40; i++)
      do_retire(
          20,
          nxt[0] - stop[0] + base_seq[20] + seq_t'((int'(stop[0] - base_seq[20]) * (i + 1)) / 40));
      step(200);
      cpl_block = 0;
      for (int i = 0; i < N_RING; i++) expect_cpl(20, i, ST_OK);
      do_retire(21, stop[1]);
      for (int i = 0; i < N_RING; i++) expect_cpl(21, i, ST_OK);
      tready_pct = 100;
    end
    $display("random: segments, raw frames, ACKs, frames and completions match");

    // Jumbo segments up to the longest frame, 9,000-byte MSS behind IPv6, VLAN
    // and timestamps, queued while the wire is held and then sent back to back
    begin
      int conns[2];
      int lens[2][$];
      int sizes[$];
      int first_frame;
      int spacing;
      seq_t sq;
      seq_t ends[2];
      conns = '{22, 23};
      tmpl[22] = make_tmpl(1, 1, 1);
      tmpl[23] = make_tmpl(0, 0, 0);
      tmpl[22].mss = 16'd9000;
      tmpl[23].mss = 16'd9000;
      do_snoop_init(22, $urandom());
      do_snoop_init(23, $urandom());
      do_send(22, 64'h0000_0050_0000_0007, 9000, 0, ST_OK);
      do_send(22, 64'h0000_0051_0000_0FE1, 2500, 0, ST_OK);
      do_send(22, 64'h0000_0052_0000_0000, 9000, 0, ST_OK);
      do_send(22, 64'h0000_0053_0000_0013, 7000, 0, ST_OK);
      do_send(23, 64'h0000_0060_0000_0001, 9000, 0, ST_OK);
      do_send(23, 64'h0000_0061_0000_0020, 9000, 0, ST_OK);
      lens[0] = '{8988, 4084, 8988, 5440};
      lens[1] = '{9000, 1449, 7551};
      tready_pct = 0;
      step(2);
      first_frame = sent_name.size();
      foreach (conns[k]) begin
        sq = base_seq[conns[k]];
        foreach (lens[k][i]) begin
          do_seg(conns[k], sq, lens[k][i], fl_ack, tmpl[conns[k]].ts_ok, 0, 0,
                 $sformatf("jumbo segment of %0d bytes", lens[k][i]));
          sizes.push_back(14 + (tmpl[conns[k]].vlan_present ? 4 : 0) +
                          (tmpl[conns[k]].v6 ? 40 : 20) + 20 + (tmpl[conns[k]].ts_ok ? 12 : 0) +
                          lens[k][i]);
          sq += seq_t'(lens[k][i]);
        end
        ends[k] = sq;
      end
      if (sizes[0] != 9078) fail("the jumbo case misses the longest frame");
      // Time for every payload to land, at one beat per cycle with room to spare
      step(2 * (27500 + 18000) / BEAT_BYTES + 1000);
      tready_pct = 100;
      drain_frames(20000);
      if (sent_name.size() != first_frame + sizes.size())
        fail($sformatf("%0d of %0d jumbo frames sent", sent_name.size() - first_frame,
                       sizes.size()));
      // Each frame takes no more than its wire time at the line rate, plus a cycle
      for (int i = 1; i < sizes.size(); i++) begin
        spacing = int'($ceil(real'(sizes[i-1] + 24) / WIRE_BYTES)) + 1;
        if (int'(sent_first[first_frame+i] - sent_first[first_frame+i-1]) > spacing)
          fail($sformatf("jumbo frame %0d starts %0d cycles after the one before, bound %0d", i,
                         int'(sent_first[first_frame+i] - sent_first[first_frame+i-1]), spacing));
      end
      do_retire(22, ends[0]);
      for (int i = 0; i < 4; i++) expect_cpl(22, i, ST_OK);
      do_retire(23, ends[1]);
      for (int i = 0; i < 2; i++) expect_cpl(23, i, ST_OK);
    end
    $display("jumbo: frames up to 9,078 bytes built and sent back to back");

    // Order at a frame boundary: lane frame, control segment, raw frame, data segment
    begin
      int c;
      string want[$];
      c = 33;
      tmpl[c] = make_tmpl(0, 0, 1);
      do_snoop_init(c, 32'h0033_0000);
      do_send(c, 64'h0000_0070_0000_0100, 1000, 0, ST_OK);
      raw_gap_pct = 0;
      tready_pct  = 0;
      step(2);
      sent_name.delete();
      sent_ack.delete();
      sent_first.delete();
      queue_raw(1518, "blocking raw frame");
      // Its first beat waits at the MAC while the others get ready
      step(20);
      do_seg(c, 32'h0033_0000, 600, fl_ack, 1, 0, 0, "data segment");
      do_seg(c, 32'h0033_0000 + 32'd600, 0, fl_ack, 1, 0, 0, "control segment");
      queue_raw(77, "waiting raw frame");
      step(300);
      // Already late, so due at once
      send_ack(12, 100, "late pure ACK");
      step(30);
      tready_pct = 100;
      drain_frames(3000);
      want = '{
          "blocking raw frame",
          "late pure ACK",
          "control segment",
          "waiting raw frame",
          "data segment"
      };
      if (sent_name.size() != want.size()) fail($sformatf("%0d frames sent", sent_name.size()));
      foreach (want[i]) begin
        if (sent_name[i] != want[i])
          fail($sformatf("frame %0d at the boundary is %s, expected %s", i, sent_name[i], want[i]));
      end
      raw_gap_pct = 25;
    end
    $display("mux order: lane, control, raw, data");

    // Barrier: remaining sends complete aborted, then one acknowledgement
    begin
      int acks;
      acks = 0;
      cpl_q.delete();
      @(posedge clk);
      barrier_valid <= 1'b1;
      barrier.conn  <= conn_id_t'(3);
      barrier.inc   <= tmpl[3].inc;
      for (int t = 0; t < 400; t++) begin
        @(posedge clk);
        if (t == 3) barrier_valid <= 1'b0;
        if (barrier_ack) acks++;
      end
      if (acks != 1) fail($sformatf("barrier acknowledged %0d times", acks));
      for (int i = 3; i < send_len[3].size(); i++) expect_cpl(3, i, ST_ABORTED);
      if (cpl_q.size() != 0) fail("extra completions after the barrier");
    end
    $display("barrier: aborted completions and one acknowledgement");

    // Barrier held high past its acknowledgement: one run, one acknowledgement
    begin
      int c;
      c = 40;
      tmpl[c] = make_tmpl(0, 0, 0);
      do_snoop_init(c, 32'h0040_0000);
      for (int i = 0; i < 3; i++)
      do_send(c, 64'h0000_0080_0000_0000 + 64'(i * 8192), 200 + i, 0, ST_OK);
      cpl_q.delete();
      held_barrier(c, tmpl[c].inc, 8);
      for (int i = 0; i < 3; i++) expect_cpl(c, i, ST_ABORTED);
      if (cpl_q.size() != 0) fail("extra completions after the held barrier");
      // The ring no longer holds it, and an unknown incarnation: done at once
      held_barrier(c, tmpl[c].inc, 0);
      held_barrier(c, tmpl[c].inc + 8'd1, 3);
      if (cpl_q.size() != 0) fail("completions from a barrier on a closed connection");
      // One send fetched, sent and retired, two left for the barrier
      c = 41;
      tmpl[c] = make_tmpl(1, 0, 1);
      do_snoop_init(c, 32'hFFFF_FF00);
      for (int i = 0; i < 3; i++)
      do_send(c, 64'h0000_0090_0000_0007 + 64'(i * 8192), 300 + 100 * i, 0, ST_OK);
      do_seg(c, 32'hFFFF_FF00, 300, fl_ack, 1, 0, 0, "segment before a held barrier");
      drain_frames(3000);
      do_retire(c, 32'hFFFF_FF00 + 32'd300);
      expect_cpl(c, 0, ST_OK);
      held_barrier(c, tmpl[c].inc, 5);
      for (int i = 1; i < 3; i++) expect_cpl(c, i, ST_ABORTED);
      if (cpl_q.size() != 0) fail("extra completions after the held barrier");
    end
    $display("held barrier: one acknowledgement and one aborted completion per send");

    // Send answers: no live connection, full ring, a close behind a full ring and
    // requests after a close. A close takes no ring entry and has no completion.
    begin
      int   c;
      seq_t data_end;
      c = 50;
      tmpl[c] = make_tmpl(0, 0, 0);
      do_send(c, 64'h0000_00A0_0000_0000, 100, 0, ST_UNKNOWN_CONN);
      do_send(c, 64'h0, 0, 1, ST_UNKNOWN_CONN);
      do_snoop_init(c, 32'hFFFF_F000);
      do_send(c, 64'h0000_00A0_0000_0000, 100, 0, ST_UNKNOWN_CONN, 1);
      do_send(c, 64'h0, 0, 1, ST_UNKNOWN_CONN, 1);
      for (int i = 0; i < N_RING; i++)
      do_send(c, 64'h0000_00A1_0000_0000 + 64'(i * 8192), 500 + i, 0, ST_OK);
      do_send(c, 64'h0000_00A2_0000_0000, 100, 0, ST_RING_FULL);
      do_send(c, 64'h0, 0, 1, ST_OK);
      do_send(c, 64'h0000_00A2_0000_0000, 100, 0, ST_WRONG_STATE);
      do_send(c, 64'h0, 0, 1, ST_WRONG_STATE);
      data_end = 32'hFFFF_F000;
      foreach (send_len[c][i]) data_end += seq_t'(send_len[c][i]);

      // The TX event carries the FIN mark one past the data
      @(posedge clk);
      grant_valid <= 1'b1;
      grant <= '0;
      grant.conn <= conn_id_t'(c);
      grant.inc <= tmpl[c].inc;
      grant.kind <= GRANT_DATA;
      do @(posedge clk); while (!grant_ready);
      grant_valid <= 1'b0;
      while (!txev_valid) @(posedge clk);
      if (txev.conn != conn_id_t'(c) || txev.queued_end != data_end + 32'd1 || !txev.fin_marked)
        fail("TX event after a close behind a full ring carries a wrong queue end or no FIN mark");
      step(2);

      // Every send completes once the FIN is acknowledged, and the FIN adds nothing
      cpl_q.delete();
      do_retire(c, data_end + 32'd1);
      for (int i = 0; i < N_RING; i++) expect_cpl(c, i, ST_OK);
      step(100);
      if (cpl_q.size() != 0) fail("a completion for a close");
      held_barrier(c, tmpl[c].inc, 0);
      if (cpl_q.size() != 0) fail("completions from the barrier of a finished connection");
      do_send(c, 64'h0000_00A3_0000_0000, 100, 0, ST_UNKNOWN_CONN);
      do_send(c, 64'h0, 0, 1, ST_UNKNOWN_CONN);

      // A close on a partly filled ring: the data completes before the FIN is
      // acknowledged, and the barrier finds nothing left
      c = 51;
      tmpl[c] = make_tmpl(1, 0, 1);
      do_snoop_init(c, 32'h7FFF_FF00);
      do_send(c, 64'h0000_00B0_0000_0000, 256, 0, ST_OK);
      do_send(c, 64'h0000_00B1_0000_0000, 300, 0, ST_OK);
      do_send(c, 64'h0, 0, 1, ST_OK);
      cpl_q.delete();
      do_retire(c, 32'h7FFF_FF00 + 32'd556);
      expect_cpl(c, 0, ST_OK);
      expect_cpl(c, 1, ST_OK);
      do_retire(c, 32'h7FFF_FF00 + 32'd557);
      step(100);
      if (cpl_q.size() != 0) fail("a completion for an acknowledged FIN");
      held_barrier(c, tmpl[c].inc, 0);
      if (cpl_q.size() != 0) fail("completions from the barrier after a close");
    end
    $display("send answers: UNKNOWN_CONN, RING_FULL, WRONG_STATE and a close behind a full ring");

    // An ACK state with hold set belongs to the ACK sent at a change of CE
    // state. Until that ACK leaves, a segment of the connection is patched
    // with the held state, not with a newer one. The segment carries the
    // held version, so the held ACK is then dropped at the head of the lane.
    begin
      int c;
      ack_req_t a;
      ack_state_t m;
      ack_fields_t held;
      c = 62;
      tmpl[c] = make_tmpl(0, 0, 1);
      do_snoop_init(c, 32'h0004_0000);
      do_send(c, 64'h0000_00D0_0000_0000, 400, 0, ST_OK);
      dma_hold = 1;
      do_seg(c, 32'h0004_0000, 40, fl_ack, 1, 0, 0, "segment patched with the held state");
      step(30);
      new_state(c, 1);
      held = acks_now[c];
      a = make_ack(c, 0, 0);
      m = state_msg(c);
      m.hold = 1'b1;
      @(posedge clk);
      ack_valid <= 1'b1;
      ack <= a;
      ackst_valid <= 1'b1;
      ackst <= m;
      @(posedge clk);
      ack_valid <= 1'b0;
      ackst_valid <= 1'b0;
      change_state(c, 1);
      expect_recipe[$].held = 1;
      expect_recipe[$].held_st = held;
      dma_hold = 0;
      drain_frames(2000);
      step(100);
    end
    $display("hold: a segment leaves with the held state");

    // A patched frame whose new ACK number reaches the left edge of one of its
    // SACK blocks leaves with NOPs in place of the whole option, wherever that
    // block lies in it. One whose blocks all stay above the new ACK number
    // keeps them. A required reply from the lane is judged the same way.
    begin
      int c;
      ack_req_t a;
      seq_t ak;
      c = 7;
      ak = acks_now[c].ack;
      use_blocks = 1;
      seg_blocks[0] = '{left: ak + 32'd3000, right: ak + 32'd4000};
      seg_blocks[1] = '{left: ak + 32'd1000, right: ak + 32'd2000};
      seg_blocks[2] = '{left: ak + 32'd5000, right: ak + 32'd6000};
      seg_blocks[3] = '{left: ak + 32'd7000, right: ak + 32'd8000};
      dma_hold = 1;
      do_seg(c, 32'h1000_0000 + 32'd4000, 300, fl_ack, 1, 3, 0,
             "segment whose ACK number passes a SACK block");
      do_seg(c, 32'h1000_0000 + 32'd4300, 300, fl_ack, 1, 1, 0,
             "segment whose SACK block stays above the ACK number");
      seg_blocks[0] = '{left: ak + 32'd2000, right: ak + 32'd2500};
      do_seg(c, 32'h1000_0000 + 32'd4600, 300, fl_ack, 1, 1, 0,
             "segment whose ACK number reaches a SACK block");
      use_blocks = 0;
      a = make_ack(c, 1, 5);
      a.required = 1'b1;
      a.sack_count = 3'd2;
      a.sack[0] = '{left: ak + 32'd5000, right: ak + 32'd6000};
      a.sack[1] = '{left: ak + 32'd1000, right: ak + 32'd2000};
      issue_ack(a, 0);
      expect_frame(ack_recipe(c, a), "required reply whose ACK number passes a SACK block");
      step(3);
      move_ack(c, ak + 32'd2000);
      step(20);
      dma_hold = 0;
      drain_frames(3000);
      step(20);
    end
    $display("SACK option: NOPs once the ACK number reaches one of its blocks");

    // The close barrier drops the connection's frames still in the store, but
    // not the RST that its abort or keepalive timeout asked for
    begin
      int c;
      tcp_flags_t fl_rst;
      string want[$];
      c = 43;
      tmpl[c] = make_tmpl(0, 0, 1);
      do_snoop_init(c, 32'h0043_0000);
      do_send(c, 64'h0000_00E0_0000_0000, 800, 0, ST_OK);
      raw_gap_pct = 0;
      tready_pct  = 0;
      step(2);
      sent_name.delete();
      sent_ack.delete();
      sent_first.delete();
      queue_raw(1518, "raw frame ahead of the barrier");
      step(20);
      do_seg(c, 32'h0043_0000, 800, fl_ack, 1, 0, 0, "segment dropped by the barrier", 1);
      void'(expect_q.pop_back());
      void'(expect_name.pop_back());
      void'(expect_recipe.pop_back());
      fl_rst = '0;
      fl_rst.rst = 1'b1;
      fl_rst.ack = 1'b1;
      do_seg(c, 32'h0043_0000 + 32'd800, 0, fl_rst, 0, 0, 0, "RST of an abort");
      step(300);
      cpl_q.delete();
      held_barrier(c, tmpl[c].inc, 0);
      tready_pct = 100;
      drain_frames(3000);
      want = '{"raw frame ahead of the barrier", "RST of an abort"};
      if (sent_name.size() != want.size()) fail($sformatf("%0d frames sent", sent_name.size()));
      foreach (want[i]) begin
        if (sent_name[i] != want[i])
          fail($sformatf("frame %0d around the barrier is %s, expected %s", i, sent_name[i], want[i]));
      end
      expect_cpl(c, 0, ST_ABORTED);
      raw_gap_pct = 25;
    end
    $display("barrier: the RST of the close leaves, the other frames are dropped");

    // A full lane hands ACKs to the scheduler as control requests, an ordinary
    // ACK as the ACK bit, which merges with others, and each required reply as
    // one count of its own
    begin
      int c;
      int counted;
      int merged;
      ack_req_t a;
      c = 12;
      raw_gap_pct = 0;
      tready_pct  = 0;
      step(2);
      queue_raw(1518, "raw frame holding the lane");
      step(20);
      for (int i = 0; i < 8; i++) send_ack(c, 20, "ACK in a full lane");
      sched_q.delete();
      for (int i = 0; i < 3; i++) begin
        a = make_ack(c, 1, 20);
        a.required = 1'b1;
        issue_ack(a, 0);
      end
      new_state(c);
      a = make_ack(c, 0, 20);
      issue_ack(a, 1);
      step(10);
      counted = 0;
      merged = 0;
      foreach (sched_q[i]) begin
        if (sched_q[i].op == SM_CTRL && sched_q[i].conn == conn_id_t'(c)) begin
          if (sched_q[i].ctrl.dupacks == 3'd1 && !sched_q[i].ctrl.ack) counted++;
          else if (sched_q[i].ctrl.ack && sched_q[i].ctrl.dupacks == '0) merged++;
          else fail("control request from a full lane with other bits");
        end
      end
      if (counted != 3 || merged != 1)
        fail($sformatf("full lane: %0d counted and %0d merged control requests, expected 3 and 1",
                       counted, merged));
      tready_pct = 100;
      drain_frames(3000);
      raw_gap_pct = 25;
    end
    $display("full lane: required replies counted, ordinary ACKs merged");

    step(50);
    if (expect_q.size() != 0) fail("frames left unsent");
    if (raw_stat != raw_queued)
      fail($sformatf("%0d raw frame statistics for %0d raw frames", raw_stat, raw_queued));

    // A reset abandons every connection, and the sweep after it clears the
    // rings, so a send on a connection opened before the reset is refused
    // A connection closing with sends held for a full completion store is
    // acknowledged as owed, and a connection of another queue pair closes
    // behind it. The held sends complete in order once the store has room,
    // and the last of them waits for room for its drained notice.
    begin
      int c;
      int c2;
      int t;
      int acks0;
      c = 44;
      c2 = 43;
      tmpl[c] = make_tmpl(0, 0, 0);
      tmpl[c2] = make_tmpl(0, 0, 0);
      do_snoop_init(c, 32'h0044_0000);
      do_snoop_init(c2, 32'h0043_0000);
      for (int i = 0; i < 3; i++)
      do_send(c, 64'h0000_00A4_0000_0000 + 64'(i * 8192), 100 + i, 0, ST_OK);
      for (int i = 0; i < 2; i++)
      do_send(c2, 64'h0000_00A3_0000_0000 + 64'(i * 8192), 150 + i, 0, ST_OK);
      cpl_q.delete();
      drained_seen.delete();
      owed_acks = 0;
      qp_full[c % 7] <= 1'b1;
      step(4);

      acks0 = barrier_acks;
      @(posedge clk);
      barrier_valid <= 1'b1;
      barrier.conn  <= conn_id_t'(c);
      barrier.inc   <= tmpl[c].inc;
      @(posedge clk);
      barrier_valid <= 1'b0;
      t = 0;
      while (barrier_acks == acks0) begin
        @(posedge clk);
        if (++t > 2000) fail("barrier of a connection with sends for a full store held");
      end
      if (owed_acks != 1) fail("barrier with sends for a full store not acknowledged as owed");

      acks0 = barrier_acks;
      @(posedge clk);
      barrier_valid <= 1'b1;
      barrier.conn  <= conn_id_t'(c2);
      barrier.inc   <= tmpl[c2].inc;
      @(posedge clk);
      barrier_valid <= 1'b0;
      t = 0;
      while (barrier_acks == acks0) begin
        @(posedge clk);
        if (++t > 3000) fail("barrier of another queue pair held behind a full store");
      end
      if (owed_acks != 1) fail("barrier with room acknowledged as owed");
      $display("barrier of the other queue pair acknowledged %0d cycles after it started", t);
      for (int i = 0; i < 2; i++) expect_cpl(c2, i, ST_ABORTED);
      step(3000);
      if (cpl_q.size() != 0) fail("completion for a full store, or after the barrier");
      if (drained_seen.size() != 0) fail("drained notice while sends are still held");

      // Store has room, the placement not yet
      drained_ready <= 1'b0;
      qp_full[c % 7] <= 1'b0;
      step(500);
      if (cpl_q.size() != 2) fail($sformatf("%0d held sends completed while the notice had no room", cpl_q.size()));
      if (drained_seen.size() != 0) fail("drained notice without room");
      drained_ready <= 1'b1;
      for (int i = 0; i < 3; i++) expect_cpl(c, i, ST_ABORTED);
      step(200);
      if (cpl_q.size() != 0) fail("extra completions after the held sends");
      if (drained_seen.size() != 2 || drained_seen[0] != c || drained_seen[1] != cpl_taken)
        fail("drained notice not with the last held send, or not once");
      held_barrier(c, tmpl[c].inc, 0);
      if (cpl_q.size() != 0 || owed_acks != 1) fail("barrier on a drained connection not done at once");
    end
    $display("owed barrier: the other queue pair closes, held sends follow in order with one notice");

    begin
      int c;
      c = 60;
      tmpl[c] = make_tmpl(0, 0, 0);
      do_snoop_init(c, 32'h0000_1000);
      do_send(c, 64'h0000_00C0_0000_0000, 200, 0, ST_OK);
      step(20);
      rst_n = 1'b0;
      step(4);
      rst_n = 1'b1;
      step(1);
      while (!init_done) @(posedge clk);
      step(2);
      send_addr[c].delete();
      send_len[c].delete();
      send_start[c].delete();
      do_send(c, 64'h0000_00C1_0000_0000, 100, 0, ST_UNKNOWN_CONN);
      do_send(c, 64'h0, 0, 1, ST_UNKNOWN_CONN);
    end
    $display("reset: the rings are cleared");
    $display("TEST PASSED");
    $finish;
  end

endmodule

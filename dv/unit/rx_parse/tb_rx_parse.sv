// Testbench of bmj_rx_parse with bmj_stats, checked against the reference classifier
// Signals between the testbench classes and the design
interface rx_parse_if #(
    parameter int DATA_W = 256
) (
    input logic clk
);
  import bmj_pkg::*;

  localparam int BYTES = DATA_W / 8;
  localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / BYTES);

  logic rst_n;
  cfg_t cfg;
  logic init_done;
  int unsigned cyc;
  logic [DATA_W-1:0] tdata;
  logic [BYTES-1:0] tkeep;
  logic tlast;
  logic tuser;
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
  logic [N_STATS-1:0] stat_inc;
  logic [STAT_INDEX_W-1:0] stat_rd_idx;
  logic [63:0] stat_rd_value;
endinterface

module tb_rx_parse;
  import bmj_pkg::*;
  import rx_frame_pkg::*;

  parameter int DATA_W = 256;

  localparam int BYTES = DATA_W / 8;
  localparam int FB_ADDR_W = SLOT_W + $clog2(RX_SLOT_BYTES / BYTES);
  localparam int SLOT_BEATS = RX_SLOT_BYTES / BYTES;
  // Wire bits per clock: 100 Gb/s or 25 Gb/s at 480 MHz
  localparam real WIRE_BITS = (DATA_W == 256) ? 100.0e9 / 480.0e6 : 25.0e9 / 480.0e6;
  // Preamble, start delimiter, FCS and inter-frame gap
  localparam int WIRE_OVERHEAD = 24;

  logic clk;

  rx_parse_if #(DATA_W) bus (clk);

  bmj_rx_parse #(
      .DATA_W(DATA_W)
  ) dut (
      .i_clk             (clk),
      .i_rst_n           (bus.rst_n),
      .i_cfg             (bus.cfg),
      .i_init_done       (bus.init_done),
      .i_cycle           (stamp_t'(bus.cyc)),
      .i_rx_tdata        (bus.tdata),
      .i_rx_tkeep        (bus.tkeep),
      .i_rx_tlast        (bus.tlast),
      .i_rx_tuser        (bus.tuser),
      .i_rx_tvalid       (bus.tvalid),
      .o_rx_tready       (bus.tready),
      .o_seg_valid       (bus.seg_valid),
      .o_seg             (bus.seg),
      .o_verdict_valid   (bus.verdict_valid),
      .o_verdict_slot    (bus.verdict_slot),
      .o_verdict_ok      (bus.verdict_ok),
      .o_exc_valid       (bus.exc_valid),
      .o_exc             (bus.exc),
      .i_place_free_valid(bus.place_free_valid),
      .i_place_free_slot (bus.place_free_slot),
      .i_exc_free_valid  (bus.exc_free_valid),
      .i_exc_free_slot   (bus.exc_free_slot),
      .i_fb_rd_en        (bus.fb_rd_en),
      .i_fb_rd_addr      (bus.fb_rd_addr),
      .o_fb_rd_data      (bus.fb_rd_data),
      .o_stat_inc        (bus.stat_inc)
  );

  // Only the parser's own counters are exercised here
  bmj_stats #(
      .DATA_W(DATA_W)
  ) u_stats (
      .i_clk          (clk),
      .i_rst_n        (bus.rst_n),
      .i_inc          (bus.stat_inc),
      .i_rx_beat      (1'b0),
      .i_rx_keep      ('0),
      .i_tx_beat      (1'b0),
      .i_tx_keep      ('0),
      .i_alloc_valid  (1'b0),
      .i_release_valid(1'b0),
      .i_state_valid  (1'b0),
      .i_state        ('0),
      .i_rd_idx       (bus.stat_rd_idx),
      .o_rd_value     (bus.stat_rd_value)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) bus.cyc <= bus.cyc + 1;

  // Stimulus, reference model and checks
  class rx_parse_env;
    virtual rx_parse_if #(DATA_W) vif;

    function new(virtual rx_parse_if #(DATA_W) bus);
      vif = bus;
    endfunction

    // Test state
    typedef struct {
      bytes_t bytes;
      bit mac_err;
      int id;
    } tx_frame_t;

    typedef struct {
      int due;
      int id;
      int stamp;
      ref_out_t want;
      bytes_t bytes;
    } pending_t;

    typedef struct {
      int slot;
      bit to_exc;
      bytes_t bytes;
    } held_t;

    typedef struct {
      int due;
      int slot;
      bit to_exc;
    } free_req_t;

    typedef struct {
      int due;
      int beat;
      bytes_t bytes;
    } read_t;

    tx_frame_t send_q[$];
    pending_t pend_q[$];
    held_t check_q[$];
    free_req_t free_q[$];
    read_t read_q[$];
    bit owned[N_RX_SLOT];
    int free_cnt;
    int free_cnt_inc;
    int errors = 0;
    int next_id = 0;

    // Expected and observed counters
    longint exp_stat[N_STATS];
    longint seen_stat[N_STATS];
    int n_seg = 0;
    int n_exc[16];
    int n_drop_err = 0;
    int n_csum_bad = 0;

    // Driver state
    string timing = "wire";
    int max_hold = 64;
    bit cur_active = 0;
    tx_frame_t cur;
    int cur_beat = 0;
    bit cur_held = 0;
    real next_start = 0.0;
    int idle_left = 0;
    int reads_left = 0;
    held_t reading;
    bit reading_active = 0;
    int read_beat = 0;

    // Control inputs, applied at the start of the next cycle
    bit want_enable = 1;
    bit want_init_done = 0;

    function void fail(input string msg);
      $display("ERROR at cycle %0d: %s", vif.cyc, msg);
      errors++;
      if (errors > 10) begin
        $display("TEST FAILED");
        $fatal(1, "too many errors");
      end
    endfunction

    function void queue_frame(input bytes_t bytes, input bit mac_err);
      tx_frame_t t;
      t.bytes = bytes;
      t.mac_err = mac_err;
      t.id = next_id++;
      send_q.push_back(t);
    endfunction

    // Output checks for the current cycle
    function void monitor();
      bit due = (pend_q.size() != 0) && (pend_q[0].due == int'(vif.cyc));
      held_t held;
      for (int i = 0; i < N_STATS; i++) seen_stat[i] += vif.stat_inc[i];
      if (vif.stat_inc & ~N_STATS'((1 << STAT_RX_FRAMES) | (1 << STAT_RX_DROP_NO_SLOT) |
          (1 << STAT_RX_DROP_ERR) | (1 << STAT_RX_DROP_INIT) | (1 << STAT_RX_CSUM_FAIL))) begin
        fail("statistics pulse on an index rx_parse does not own");
      end
      if (pend_q.size() != 0 && pend_q[0].due < int'(vif.cyc)) begin
        fail($sformatf("frame %0d outcome missed", pend_q[0].id));
        void'(pend_q.pop_front());
      end
      if (!due) begin
        if (vif.seg_valid || vif.exc_valid || vif.verdict_valid) begin
          fail($sformatf(
               "unexpected output seg=%0b exc=%0b verdict=%0b",
               vif.seg_valid,
               vif.exc_valid,
               vif.verdict_valid
               ));
        end
        return;
      end
      begin
        pending_t p = pend_q.pop_front();
        case (p.want.outcome)
          OUT_SEG: begin
            rx_seg_t want_seg = p.want.seg;
            if (!vif.seg_valid || vif.exc_valid || !vif.verdict_valid) begin
              fail($sformatf(
                   "frame %0d: segment expected, seg=%0b exc=%0b (reason %0d)",
                   p.id,
                   vif.seg_valid,
                   vif.exc_valid,
                   vif.exc.reason
                   ));
              return;
            end
            want_seg.slot  = vif.seg.slot;
            want_seg.stamp = stamp_t'(p.stamp);
            if (vif.seg !== want_seg) begin
              fail($sformatf(
                   "frame %0d: segment fields differ\n got  %p\n want_seg %p",
                   p.id,
                   vif.seg,
                   want_seg
                   ));
            end
            if (vif.verdict_slot != vif.seg.slot || vif.verdict_ok !== p.want.csum_ok) begin
              fail($sformatf(
                   "frame %0d: verdict slot %0d ok %0b, expected slot %0d ok %0b",
                   p.id,
                   vif.verdict_slot,
                   vif.verdict_ok,
                   vif.seg.slot,
                   p.want.csum_ok
                   ));
            end
            if (owned[vif.seg.slot]) fail($sformatf("slot %0d issued while held", vif.seg.slot));
            owned[vif.seg.slot] = 1;
            held.slot = int'(vif.seg.slot);
            held.to_exc = 0;
            held.bytes = p.bytes;
            check_q.push_back(held);
            if (!p.want.csum_ok) begin
              exp_stat[STAT_RX_CSUM_FAIL]++;
              n_csum_bad++;
            end
            n_seg++;
          end
          OUT_EXC: begin
            if (!vif.exc_valid || vif.seg_valid || vif.verdict_valid) begin
              fail($sformatf(
                   "frame %0d: exception %0d expected, seg=%0b exc=%0b",
                   p.id,
                   p.want.reason,
                   vif.seg_valid,
                   vif.exc_valid
                   ));
              return;
            end
            if (vif.exc.reason != p.want.reason || int'(vif.exc.len) != p.bytes.size()) begin
              fail($sformatf(
                   "frame %0d: exception reason %0d len %0d, expected %0d len %0d",
                   p.id,
                   vif.exc.reason,
                   vif.exc.len,
                   p.want.reason,
                   p.bytes.size()
                   ));
            end
            if (owned[vif.exc.slot]) fail($sformatf("slot %0d issued while held", vif.exc.slot));
            owned[vif.exc.slot] = 1;
            held.slot = int'(vif.exc.slot);
            held.to_exc = 1;
            held.bytes = p.bytes;
            check_q.push_back(held);
            n_exc[p.want.reason]++;
          end
          default: begin
            if (vif.seg_valid || vif.exc_valid || vif.verdict_valid) begin
              fail($sformatf("frame %0d: drop expected", p.id));
            end
            exp_stat[STAT_RX_DROP_ERR]++;
            n_drop_err++;
            // The parser frees the slot this cycle
            free_cnt_inc++;
          end
        endcase
      end
    endfunction

    // Frame buffer reads of frames handed out
    function void check_reads();
      while (read_q.size() != 0 && read_q[0].due == int'(vif.cyc)) begin
        read_t r = read_q.pop_front();
        for (int lane = 0; lane < BYTES; lane++) begin
          int pos = r.beat * BYTES + lane;
          if (pos < r.bytes.size() && vif.fb_rd_data[8*lane+:8] != r.bytes[pos]) begin
            fail($sformatf(
                 "frame buffer byte %0d reads %02x, expected %02x",
                 pos,
                 vif.fb_rd_data[8*lane+:8],
                 r.bytes[pos]
                 ));
            break;
          end
        end
      end
    endfunction

    function void drive_reads();
      read_t rd;
      vif.fb_rd_en   = 1'b0;
      vif.fb_rd_addr = '0;
      if (!reading_active && check_q.size() != 0) begin
        reading = check_q.pop_front();
        reading_active = 1;
        read_beat = 0;
      end
      if (!reading_active) return;
      vif.fb_rd_en = 1'b1;
      vif.fb_rd_addr = {SLOT_W'(reading.slot), (FB_ADDR_W - SLOT_W)'(read_beat)};
      rd.due = int'(vif.cyc) + 2;
      rd.beat = read_beat;
      rd.bytes = reading.bytes;
      read_q.push_back(rd);
      read_beat++;
      if (read_beat * BYTES >= reading.bytes.size()) begin
        free_q.push_back('{due: int'(vif.cyc) + 3 + $urandom_range(0, max_hold),
                         slot: reading.slot, to_exc: reading.to_exc});
        reading_active = 0;
      end
    endfunction

    // Slot frees, at most one per port per cycle
    function void drive_frees();
      bit place_done = 0;
      bit exc_done = 0;
      vif.place_free_valid = 1'b0;
      vif.exc_free_valid = 1'b0;
      vif.place_free_slot = '0;
      vif.exc_free_slot = '0;
      for (int i = 0; i < free_q.size(); i++) begin
        if (free_q[i].due <= int'(vif.cyc)) begin
          if (!free_q[i].to_exc && !place_done) begin
            vif.place_free_valid = 1'b1;
            vif.place_free_slot = SLOT_W'(free_q[i].slot);
            place_done = 1;
          end else if (free_q[i].to_exc && !exc_done) begin
            vif.exc_free_valid = 1'b1;
            vif.exc_free_slot = SLOT_W'(free_q[i].slot);
            exc_done = 1;
          end else begin
            continue;
          end
          owned[free_q[i].slot] = 0;
          free_cnt_inc++;
          free_q.delete(i);
          i--;
        end
      end
    endfunction

    // Receive stream at the chosen timing
    function void drive_stream();
      vif.tvalid = 1'b0;
      vif.tlast  = 1'b0;
      vif.tuser  = 1'b0;
      vif.tkeep  = '0;
      for (int lane = 0; lane < BYTES; lane++) vif.tdata[8*lane+:8] = 8'($urandom_range(0, 255));
      if (!cur_active) begin
        if (send_q.size() == 0) return;
        if (timing == "wire" && real'(vif.cyc) < next_start) return;
        if (timing == "gaps" && idle_left > 0) begin
          idle_left--;
          return;
        end
        cur = send_q.pop_front();
        cur_active = 1;
        cur_beat = 0;
        if (real'(vif.cyc) > next_start) next_start = real'(vif.cyc);
        next_start += real'((cur.bytes.size() + WIRE_OVERHEAD) * 8) / WIRE_BITS;
        idle_left = $urandom_range(0, 3);
      end else if (timing == "gaps" && $urandom_range(0, 9) == 0) begin
        return;
      end

      vif.tvalid = 1'b1;
      for (int lane = 0; lane < BYTES; lane++) begin
        int pos = cur_beat * BYTES + lane;
        if (pos < cur.bytes.size()) begin
          vif.tdata[8*lane+:8] = cur.bytes[pos];
          vif.tkeep[lane] = 1'b1;
        end
      end
      vif.tlast = ((cur_beat + 1) * BYTES >= cur.bytes.size());
      vif.tuser = vif.tlast ? cur.mac_err : 1'($urandom_range(0, 1));

      // Slot model: the allocator sees the frees of earlier cycles only
      if (cur_beat == 0) begin
        if (!(vif.init_done && vif.cfg.enable)) begin
          exp_stat[STAT_RX_DROP_INIT]++;
          cur_held = 0;
        end else if (free_cnt == 0) begin
          exp_stat[STAT_RX_DROP_NO_SLOT]++;
          cur_held = 0;
        end else begin
          free_cnt--;
          cur_held = 1;
        end
      end
      if (vif.tlast) begin
        exp_stat[STAT_RX_FRAMES]++;
        if (cur_held) begin
          pending_t p;
          p.due = int'(vif.cyc) + PARSE_LATENCY;
          p.id = cur.id;
          p.stamp = int'(vif.cyc);
          p.want = classify(cur.bytes, cur.mac_err);
          p.bytes = cur.bytes;
          pend_q.push_back(p);
        end
        cur_active = 0;
      end
      cur_beat++;
    endfunction

    // One cycle: check what the design shows, then drive the inputs
    task step();
      @(negedge vif.clk);
      do_cycle();
    endtask

    function void do_cycle();
      vif.cfg.enable = want_enable;
      vif.init_done  = want_init_done;
      free_cnt_inc   = 0;
      if (vif.rst_n) begin
        monitor();
        check_reads();
        drive_reads();
        drive_frees();
        drive_stream();
      end
      free_cnt += free_cnt_inc;
    endfunction

    task apply_reset(input int cycles);
      @(negedge vif.clk);
      vif.rst_n = 1'b0;
      vif.tvalid = 1'b0;
      vif.place_free_valid = 1'b0;
      vif.exc_free_valid = 1'b0;
      vif.fb_rd_en = 1'b0;
      repeat (cycles) @(negedge vif.clk);
      // Everything in flight is gone with the reset
      pend_q.delete();
      check_q.delete();
      free_q.delete();
      read_q.delete();
      reading_active = 0;
      foreach (owned[i]) owned[i] = 0;
      free_cnt = N_RX_SLOT;
      foreach (exp_stat[i]) begin
        exp_stat[i]  = 0;
        seen_stat[i] = 0;
      end
      vif.rst_n = 1'b1;
    endtask

    // Directed frames, each with the outcome it was built for
    typedef struct {
      bytes_t bytes;
      bit mac_err;
      outcome_e outcome;
      exc_reason_e reason;
      string name;
    } directed_t;

    directed_t directed_q[$];

    function void add_directed(input string name, input rx_frame f, input outcome_e outcome,
                               input exc_reason_e reason, input bit mac_err = 0);
      directed_t d;
      d.bytes = f.build();
      d.mac_err = mac_err;
      d.outcome = outcome;
      d.reason = reason;
      d.name = name;
      directed_q.push_back(d);
    endfunction

    function bytes_t random_bytes(input int count);
      bytes_t b;
      repeat (count) b.push_back(8'($urandom_range(0, 255)));
      return b;
    endfunction

    function void append(ref bytes_t to, input bytes_t from);
      foreach (from[i]) to.push_back(from[i]);
    endfunction

    function bytes_t sack_blocks(input int blocks);
      logic [31:0] edges[];
      edges = new[2 * blocks];
      foreach (edges[i]) edges[i] = $urandom();
      return opt_sack(edges, blocks);
    endfunction

    function void build_directed();
      rx_frame f;
      bytes_t  o;
      directed_q.delete();

      // Plain segments
      f = new();
      add_directed("v4 minimal", f, OUT_SEG, EXC_NONE);
      f = new();
      f.payload = random_bytes(1460);
      add_directed("v4 full size", f, OUT_SEG, EXC_NONE);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.payload = random_bytes(1440);
      add_directed("v6 full size", f, OUT_SEG, EXC_NONE);
      f = new();
      f.vlan = 1;
      f.payload = random_bytes(1456);
      f.tos = 8'h03;
      add_directed("v4 vlan max frame", f, OUT_SEG, EXC_NONE);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.vlan = 1;
      f.tos = 8'hA2;
      f.payload = random_bytes(7);
      add_directed("v6 vlan odd payload", f, OUT_SEG, EXC_NONE);
      f = new();
      f.payload = random_bytes(5);
      f.trailer = 9;
      add_directed("v4 padding and trailer", f, OUT_SEG, EXC_NONE);
      f = new();
      f.payload = random_bytes(33);
      f.bad_tcp_csum = 1;
      add_directed("v4 bad tcp checksum", f, OUT_SEG, EXC_NONE);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.payload = random_bytes(100);
      f.bad_tcp_csum = 1;
      add_directed("v6 bad tcp checksum", f, OUT_SEG, EXC_NONE);
      f = new();
      f.ip_opts = random_bytes(40);
      f.payload = random_bytes(20);
      add_directed("v4 40 bytes of IP options", f, OUT_SEG, EXC_NONE);

      // Options
      f = new();
      f.flags = 8'h02;
      f.tcp_opts = opt_mss(1460);
      append(f.tcp_opts, opt_nops(1));
      append(f.tcp_opts, opt_ws(7));
      append(f.tcp_opts, opt_sack_ok());
      append(f.tcp_opts, opt_ts(32'h01020304, 32'h0));
      add_directed("syn options", f, OUT_SEG, EXC_NONE);
      for (int blocks = 1; blocks <= 4; blocks++) begin
        f = new();
        f.tcp_opts = opt_nops(2);
        append(f.tcp_opts, sack_blocks(blocks));
        add_directed($sformatf("sack %0d blocks", blocks), f, OUT_SEG, EXC_NONE);
      end
      f = new();
      f.tcp_opts = opt_nops(2);
      append(f.tcp_opts, opt_ts($urandom(), $urandom()));
      append(f.tcp_opts, sack_blocks(3));
      add_directed("ts and 3 sack blocks", f, OUT_SEG, EXC_NONE);
      for (int shift = 0; shift < 8; shift++) begin
        f = new();
        f.tcp_opts = opt_nops(shift);
        append(f.tcp_opts, opt_ts($urandom(), $urandom()));
        add_directed($sformatf("ts at offset %0d", shift), f, OUT_SEG, EXC_NONE);
      end
      f = new();
      f.tcp_opts = opt_unknown(30, 6);
      append(f.tcp_opts, opt_mss(536));
      append(f.tcp_opts, opt_unknown(254, 2));
      append(f.tcp_opts, opt_ws(15));
      add_directed("unknown kinds skipped, ws clamped", f, OUT_SEG, EXC_NONE);
      f = new();
      f.tcp_opts = opt_mss(1000);
      o = {8'd0, 8'd2, 8'd4, 8'd5, 8'd180};
      append(f.tcp_opts, o);
      add_directed("eol then garbage", f, OUT_SEG, EXC_NONE);
      f = new();
      f.tcp_opts = opt_nops(40);
      add_directed("40 nops", f, OUT_SEG, EXC_NONE);
      f = new();
      f.tcp_opts = opt_nops(39);
      f.tcp_opts.push_back(8'd8);
      add_directed("kind without length at the end", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      f.tcp_opts = opt_nops(1);
      o = {8'd8, 8'd10, 8'd1, 8'd2};
      append(f.tcp_opts, o);
      add_directed("length running past the header", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      o = {8'd2, 8'd0, 8'd5, 8'd180};
      f.tcp_opts = o;
      add_directed("zero length", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      o = {8'd1, 8'd1, 8'd77, 8'd1};
      f.tcp_opts = o;
      add_directed("length one", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      f.tcp_opts = opt_mss(1200);
      append(f.tcp_opts, opt_mss(900));
      add_directed("repeated mss keeps the first", f, OUT_SEG, EXC_NONE);

      // Exceptions
      f = new();
      f.ethertype = 16'h0806;
      f.dst_mac = 48'hFFFF_FFFF_FFFF;
      f.payload = random_bytes(28);
      add_directed("arp broadcast", f, OUT_EXC, EXC_ARP);
      f = new();
      f.proto = 8'd1;
      f.payload = random_bytes(56);
      add_directed("icmp", f, OUT_EXC, EXC_ICMP);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.proto = 8'd58;
      f.payload = random_bytes(32);
      add_directed("icmpv6", f, OUT_EXC, EXC_ICMP);
      f = new();
      f.proto = 8'd17;
      f.payload = random_bytes(30);
      add_directed("udp", f, OUT_EXC, EXC_NON_TCP);
      f = new();
      f.dst_mac = 48'hFFFF_FFFF_FFFF;
      add_directed("tcp to broadcast", f, OUT_EXC, EXC_NOT_LOCAL);
      f = new();
      f.dst_mac = 48'h0100_5E00_0001;
      add_directed("tcp to multicast", f, OUT_EXC, EXC_NOT_LOCAL);
      f = new();
      f.dst4 = 32'hC0A8_0A02;
      add_directed("other ipv4", f, OUT_EXC, EXC_NOT_LOCAL);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.dst6 = LOCAL_IPV6 ^ 128'h1;
      add_directed("other ipv6", f, OUT_EXC, EXC_NOT_LOCAL);
      f = new();
      f.mf = 1;
      add_directed("first fragment", f, OUT_EXC, EXC_IP_FRAGMENT);
      f = new();
      f.frag_off = 13'd185;
      add_directed("later fragment", f, OUT_EXC, EXC_IP_FRAGMENT);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.proto = 8'd44;
      f.payload = random_bytes(40);
      add_directed("v6 fragment header", f, OUT_EXC, EXC_IPV6_EXT);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.proto = 8'd0;
      f.payload = random_bytes(40);
      add_directed("v6 hop by hop", f, OUT_EXC, EXC_IPV6_EXT);
      f = new();
      f.src_mac = 48'h0100_0000_0001;
      add_directed("group source", f, OUT_EXC, EXC_BAD_ETH);
      f = new();
      f.vlan = 1;
      f.second_tag = 1;
      add_directed("stacked tag", f, OUT_EXC, EXC_BAD_ETH);
      f = new();
      f.version = 5;
      add_directed("ip version", f, OUT_EXC, EXC_BAD_IP);
      f = new();
      f.ihl_override = 4;
      add_directed("ihl below 5", f, OUT_EXC, EXC_BAD_IP);
      f = new();
      f.payload = random_bytes(10);
      f.ip_len_delta = 30;
      add_directed("ip length past the frame", f, OUT_EXC, EXC_BAD_IP);
      f = new();
      f.bad_ip_csum = 1;
      add_directed("ip header checksum", f, OUT_EXC, EXC_BAD_IP_CSUM);
      f = new();
      f.ethertype = 16'h88CC;
      f.payload = random_bytes(46);
      add_directed("lldp", f, OUT_EXC, EXC_OTHER_ETHERTYPE);
      f = new();
      f.doff_override = 4;
      add_directed("data offset 4", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      f.doff_override = 15;
      f.payload = random_bytes(40);
      f.ip_len_delta = -40;
      f.trailer = 40;
      add_directed("data offset past ip length", f, OUT_EXC, EXC_BAD_TCP);
      f = new();
      f.vlan = 1;
      f.ip_opts = random_bytes(40);
      f.tcp_opts = opt_nops(32);
      add_directed("headers past the capture", f, OUT_EXC, EXC_BAD_IP);

      // Drops
      f = new();
      f.payload = random_bytes(20);
      add_directed("mac error", f, OUT_DROP_ERR, EXC_NONE, 1);
      f = new();
      f.payload = random_bytes(1500);
      add_directed("oversize", f, OUT_DROP_ERR, EXC_NONE);
      f = new();
      f.cut_to = 13;
      add_directed("shorter than ethernet", f, OUT_DROP_ERR, EXC_NONE);
      f = new();
      f.tcp_opts = opt_nops(20);
      f.cut_to = 60;
      f.ip_len_delta = -20;
      add_directed("shorter than its tcp header", f, OUT_DROP_ERR, EXC_NONE);
      f = new();
      f.v6 = 1;
      f.ethertype = 16'h86DD;
      f.cut_to = 50;
      add_directed("shorter than ipv6", f, OUT_DROP_ERR, EXC_NONE);
    endfunction

    // Random frames over every class
    function bytes_t random_options(input bit allow_bad);
      bytes_t o;
      int budget = 4 * $urandom_range(0, 10);
      while (o.size() < budget) begin
        int room = budget - o.size();
        int pick = $urandom_range(0, 11);
        bytes_t add;
        case (pick)
          0: add = opt_nops($urandom_range(1, 3));
          1: add = opt_mss($urandom_range(0, 65535));
          2: add = opt_ws($urandom_range(0, 16));
          3: add = opt_sack_ok();
          4, 5: add = opt_ts($urandom(), $urandom());
          6, 7: add = sack_blocks($urandom_range(1, 4));
          8: add = opt_unknown($urandom_range(6, 253), $urandom_range(2, 12));
          9: add = {8'd0};
          10: begin
            if (allow_bad) begin
              add = {8'($urandom_range(2, 40)), 8'($urandom_range(0, 1))};
            end else begin
              add = opt_nops(1);
            end
          end
          default: begin
            if (allow_bad) begin
              add = {8'($urandom_range(2, 40)), 8'(room + $urandom_range(1, 6))};
            end else begin
              add = opt_nops(2);
            end
          end
        endcase
        if (add.size() > room) begin
          add = opt_nops(room);
        end
        append(o, add);
      end
      return o;
    endfunction

    function void random_frame(output bytes_t bytes, output bit mac_err);
      rx_frame f = new();
      int kind = $urandom_range(0, 99);
      int size_pick = $urandom_range(0, 9);
      int plen = (size_pick < 5) ? $urandom_range(
          0, 16
      ) : (size_pick < 8) ? $urandom_range(
          0, 600
      ) : $urandom_range(
          1000, 1460
      );
      mac_err = 0;
      f.vlan = ($urandom_range(0, 3) == 0);
      f.tci = 16'($urandom());
      f.v6 = ($urandom_range(0, 2) == 0);
      f.ethertype = f.v6 ? 16'h86DD : 16'h0800;
      f.tos = 8'($urandom());
      f.ttl = 8'($urandom());
      f.flow = 20'($urandom());
      f.src4 = $urandom();
      f.src6 = {$urandom(), $urandom(), $urandom(), $urandom()};
      f.src_mac = {$urandom(), 16'($urandom())} & ~48'h0100_0000_0000;
      f.sport = 16'($urandom());
      f.dport = 16'($urandom());
      f.seq = $urandom();
      f.ack = $urandom();
      f.flags = 8'($urandom());
      f.wnd = 16'($urandom());
      f.ip_id = 16'($urandom());
      f.df = 1'($urandom());
      if (!f.v6 && $urandom_range(0, 4) == 0) f.ip_opts = random_bytes(4 * $urandom_range(1, 10));
      f.tcp_opts = random_options(kind >= 90);
      if (f.v6) plen = (plen > 1440) ? 1440 : plen;
      f.payload = random_bytes(plen);
      if ($urandom_range(0, 7) == 0) f.trailer = $urandom_range(1, 12);
      if ($urandom_range(0, 9) == 0) f.bad_tcp_csum = 1;
      if (kind < 60) begin
        // Segment for the block
      end else if (kind < 63) begin
        f.ethertype = 16'h0806;
        f.dst_mac   = ($urandom_range(0, 1) != 0) ? 48'hFFFF_FFFF_FFFF : LOCAL_MAC;
      end else if (kind < 66) begin
        f.proto = f.v6 ? 8'd58 : 8'd1;
      end else if (kind < 68) begin
        f.proto = 8'($urandom_range(7, 57));
      end else if (kind < 71) begin
        f.dst_mac = ($urandom_range(0, 1) != 0) ?
            48'hFFFF_FFFF_FFFF : {$urandom(), 16'($urandom())};
      end else if (kind < 73) begin
        f.dst4 = $urandom();
        f.dst6 = {$urandom(), $urandom(), $urandom(), $urandom()};
      end else if (kind < 75) begin
        if (f.v6) f.proto = 8'd43;
        else if ($urandom_range(0, 1) != 0) f.mf = 1;
        else f.frag_off = 13'($urandom_range(1, 8191));
      end else if (kind < 77) begin
        f.bad_ip_csum = 1;
      end else if (kind < 79) begin
        f.ip_len_delta = ($urandom_range(0, 1) != 0) ? $urandom_range(1, 40) :
            -$urandom_range(1, 30);
      end else if (kind < 80) begin
        f.version = $urandom_range(0, 15);
      end else if (kind < 81) begin
        f.ihl_override = $urandom_range(0, 15);
      end else if (kind < 83) begin
        f.doff_override = $urandom_range(0, 15);
      end else if (kind < 84) begin
        f.ethertype = 16'($urandom_range(16'h0600, 16'hFFFF));
      end else if (kind < 85) begin
        f.src_mac[40] = 1'b1;
      end else if (kind < 86) begin
        f.vlan = 1;
        f.second_tag = 1;
      end else if (kind < 87) begin
        mac_err = 1;
      end else if (kind < 88) begin
        f.cut_to = $urandom_range(1, 80);
      end else if (kind < 89) begin
        f.payload = random_bytes($urandom_range(1440, 1700));
      end
      bytes = f.build();
    endfunction

    // Checks the reference classifier against what each directed frame was built for
    function void run_directed();
      build_directed();
      foreach (directed_q[i]) begin
        ref_out_t r = classify(directed_q[i].bytes, directed_q[i].mac_err);
        if (r.outcome != directed_q[i].outcome ||
            (r.outcome == OUT_EXC && r.reason != directed_q[i].reason)) begin
          fail($sformatf(
               "reference disagrees with the intent of '%s': outcome %0d reason %0d",
               directed_q[i].name,
               r.outcome,
               r.reason
               ));
        end
        if (directed_q[i].name == "syn options" && !(r.seg.opts.mss_present &&
            r.seg.opts.mss == 16'd1460 && r.seg.opts.ws == 4'd7 && r.seg.opts.sack_ok &&
            r.seg.opts.tsval == 32'h01020304)) begin
          fail("reference options of 'syn options'");
        end
        if (directed_q[i].name == "unknown kinds skipped, ws clamped" &&
            !(r.seg.opts.mss == 16'd536 && r.seg.opts.ws == 4'd14)) begin
          fail("reference options of 'unknown kinds skipped'");
        end
        if (directed_q[i].name == "repeated mss keeps the first" && r.seg.opts.mss != 16'd1200) begin
          fail("reference options of 'repeated mss'");
        end
        if (directed_q[i].name == "eol then garbage" && r.seg.opts.sack_ok) begin
          fail("reference options after EOL");
        end
        if (directed_q[i].name.substr(
                0, 3
            ) == "sack" && int'(r.seg.opts.sack_count) != directed_q[i].name.substr(
                5, 5
            ).atoi()) begin
          fail("reference SACK block count");
        end
        queue_frame(directed_q[i].bytes, directed_q[i].mac_err);
      end
    endfunction

    task run_cycles_until_idle(input int limit);
      int start = int'(vif.cyc);
      while (send_q.size() != 0 || cur_active || pend_q.size() != 0 || check_q.size() != 0 ||
             reading_active || read_q.size() != 0 || free_q.size() != 0) begin
        step();
        if (int'(vif.cyc) - start > limit) begin
          $display("TEST FAILED");
          $fatal(1, "watchdog: traffic did not drain");
        end
      end
      repeat (8) step();
    endtask

    task check_counters();
      for (int i = 0; i < N_STATS; i++) begin
        if (seen_stat[i] != exp_stat[i]) begin
          fail($sformatf(
               "statistic %0d pulsed %0d times, expected %0d", i, seen_stat[i], exp_stat[i]));
        end
        @(negedge vif.clk);
        vif.stat_rd_idx = STAT_INDEX_W'(i);
        @(negedge vif.clk);
        if (vif.stat_rd_value != 64'(exp_stat[i])) begin
          fail($sformatf("counter %0d reads %0d, expected %0d", i, vif.stat_rd_value, exp_stat[i]));
        end
      end
    endtask

    // One phase of traffic from a clean reset, ending with the counter check
    task run_phase(input string mode, input int frames);
      $display("phase %s, timing %s, hold %0d", mode, timing, max_hold);
      want_init_done = 1'b0;
      want_enable = 1'b1;
      apply_reset(4);
      n_seg = 0;
      n_drop_err = 0;
      n_csum_bad = 0;
      foreach (n_exc[i]) n_exc[i] = 0;

      case (mode)
        "directed": begin
          want_init_done = 1'b1;
          run_directed();
          run_cycles_until_idle(200000);
          // Same frames again back to back
          timing = "b2b";
          run_directed();
          run_cycles_until_idle(200000);
        end
        "random": begin
          // Frames during the initialization sweep are dropped
          for (int i = 0; i < 8; i++) begin
            bytes_t b;
            bit e;
            random_frame(b, e);
            queue_frame(b, e);
          end
          repeat (200) step();
          want_init_done = 1'b1;
          for (int i = 0; i < frames; i++) begin
            bytes_t b;
            bit e;
            random_frame(b, e);
            queue_frame(b, e);
            if (i == frames / 2) begin
              // Disabled for a while in the middle of traffic
              while (send_q.size() > 4) step();
              want_enable = 1'b0;
              repeat (50) step();
              want_enable = 1'b1;
            end
            while (send_q.size() > 4) step();
          end
          run_cycles_until_idle(400000);
        end
        "reset": begin
          want_init_done = 1'b1;
          for (int round = 0; round < 4; round++) begin
            for (int i = 0; i < frames / 4; i++) begin
              bytes_t b;
              bit e;
              random_frame(b, e);
              queue_frame(b, e);
              while (send_q.size() > 4) step();
            end
            repeat ($urandom_range(0, 40)) step();
            // Reset in mid-traffic; the unsent rest of the current frame is sent as a new
            // frame in the first cycle after reset
            apply_reset($urandom_range(1, 5));
            if (cur_active) begin
              bytes_t rest;
              for (int i = cur_beat * BYTES; i < cur.bytes.size(); i++)
              rest.push_back(cur.bytes[i]);
              cur_active = 0;
              if (rest.size() != 0) begin
                tx_frame_t t;
                t.bytes = rest;
                t.mac_err = cur.mac_err;
                t.id = next_id++;
                send_q.push_front(t);
              end
            end else begin
              tx_frame_t t;
              random_frame(t.bytes, t.mac_err);
              t.id = next_id++;
              send_q.push_front(t);
            end
            next_start = real'(vif.cyc);
            idle_left  = 0;
            do_cycle();
            @(posedge vif.clk);
            if (!vif.tready || !vif.tvalid) fail("no transfer in the first cycle after reset");
            run_cycles_until_idle(400000);
            check_counters();
          end
        end
        default: begin
          $display("TEST FAILED");
          $fatal(1, "unknown mode %s", mode);
        end
      endcase

      check_counters();
      if (mode == "random" && (n_seg == 0 || n_drop_err == 0 || n_csum_bad == 0 ||
          exp_stat[STAT_RX_DROP_NO_SLOT] == 0 && max_hold > 500)) begin
        fail("random traffic missed a class of outcomes");
      end
      $display("  frames %0d: segments %0d (bad checksum %0d), drops %0d, no slot %0d, init %0d",
               exp_stat[STAT_RX_FRAMES], n_seg, n_csum_bad, n_drop_err,
               exp_stat[STAT_RX_DROP_NO_SLOT], exp_stat[STAT_RX_DROP_INIT]);
      for (int r = 1; r < 12; r++) $display("  exception reason %0d: %0d", r, n_exc[r]);
    endtask

    task run();
      string mode = "all";
      int frames = 200;
      void'($value$plusargs("mode=%s", mode));
      void'($value$plusargs("timing=%s", timing));
      void'($value$plusargs("frames=%d", frames));
      void'($value$plusargs("hold=%d", max_hold));

      vif.cyc = 0;
      vif.cfg = '0;
      vif.cfg.local_mac = LOCAL_MAC;
      vif.cfg.local_ipv4 = LOCAL_IPV4;
      vif.cfg.local_ipv6 = LOCAL_IPV6;
      vif.init_done = 1'b0;
      vif.tvalid = 1'b0;
      vif.tdata = '0;
      vif.tkeep = '0;
      vif.tlast = 1'b0;
      vif.tuser = 1'b0;
      vif.place_free_valid = 1'b0;
      vif.exc_free_valid = 1'b0;
      vif.place_free_slot = '0;
      vif.exc_free_slot = '0;
      vif.fb_rd_en = 1'b0;
      vif.fb_rd_addr = '0;
      vif.stat_rd_idx = '0;
      vif.rst_n = 1'b0;

      if (mode == "all") begin
        timing   = "wire";
        max_hold = 64;
        run_phase("directed", frames);
        timing = "wire";
        run_phase("random", frames);
        timing   = "b2b";
        max_hold = 1500 * 256 / DATA_W;
        run_phase("random", frames);
        timing   = "gaps";
        max_hold = 200;
        run_phase("random", frames);
        timing   = "wire";
        max_hold = 64;
        run_phase("reset", frames / 2);
      end else begin
        run_phase(mode, frames);
      end

      $display("cycles %0d", vif.cyc);
      if (errors != 0) begin
        $display("TEST FAILED");
        $fatal(1, "%0d errors", errors);
      end
      $display("TEST PASSED");
      $finish;
    endtask

  endclass

  initial begin
    rx_parse_env env = new(bus);
    env.run();
  end

  // Watchdog
  initial begin
    #(2 * 3000000);
    $display("TEST FAILED");
    $fatal(1, "watchdog expired");
  end

endmodule

// Constrained-random draws of scenarios and commands

// Each randomize() call goes to an external solver, at about 100 calls a second, so each class is drawn
// once per connection, link or command step, and lists of sizes are filled in post_randomize with $urandom.

localparam int OPEN_OFFLOAD = 0;
localparam int OPEN_CONNECT = 1;
localparam int OPEN_PASSIVE = 2;

localparam int CLOSE_HOST = 0;
localparam int CLOSE_PEER = 1;
localparam int ABORT_HOST = 2;
localparam int RESET_PEER = 3;

localparam int STEP_OPEN = 0;
localparam int STEP_STATS = 1;
localparam int STEP_ABORT = 2;
localparam int STEP_IDLE = 3;

// Connection set-up: family, options, congestion algorithm, how it is opened and how it ends
class bmj_rand_conn;
  rand bit ipv6;
  rand bit ts;
  rand bit sack;
  rand bit ecn;
  rand bit delack;
  rand bit connect;
  rand int passive_pick;
  bit passive;
  rand int cc_algo;
  rand int close_kind;
  rand int qp;
  int n_qp = 4;
  bit passive_allowed;

  constraint c_algo {cc_algo inside {[CC_NEWRENO : CC_DCTCP]};}
  constraint c_qp {qp inside {[0 : n_qp - 1]};}
  constraint c_dctcp {cc_algo == CC_DCTCP -> ecn;}
  constraint c_open {
    connect dist {0 := 55, 1 := 45};
    passive_pick inside {[0 : 3]};
  }
  constraint c_close {close_kind dist {CLOSE_HOST := 35, CLOSE_PEER := 35, ABORT_HOST := 15, RESET_PEER := 15};}

  // A dist next to a constraint that rules out one of its values makes Verilator's solver fail, so the
  // passive share is drawn plainly and gated here
  function void post_randomize();
    passive = passive_allowed && passive_pick == 0;
  endfunction

  function int open_kind();
    if (passive) return OPEN_PASSIVE;
    return connect ? OPEN_CONNECT : OPEN_OFFLOAD;
  endfunction

  function string describe();
    return $sformatf("%s, IPv%0d, timestamps %0d, SACK %0d, ECN %0d, delayed ACK %0d, algorithm %0d, QP %0d, close %0d",
                     passive ? "passive" : connect ? "CONNECT" : "OFFLOAD", ipv6 ? 6 : 4, ts, sack, ecn, delack, cc_algo,
                     qp, close_kind);
  endfunction
endclass

// Stream lengths, send and post-receive sizes and alignments, and the peer's segment sizes
class bmj_rand_xfer;
  rand int tx_bytes;
  rand int rx_bytes;
  rand int send_max;
  rand int send_align;
  rand int post_min;
  rand int post_max;
  rand int post_align;
  rand int seg_min;
  rand int seg_max;
  int max_bytes = 24000;
  int min_bytes = 0;
  int min_send = 1;
  int min_post = 1;
  int min_seg = 1;
  int send_lens[$];
  int send_aligns[$];

  constraint c_bytes {
    tx_bytes inside {[min_bytes : max_bytes]};
    rx_bytes inside {[min_bytes : max_bytes]};
    tx_bytes + rx_bytes > 0;
  }
  constraint c_send {
    send_max inside {[min_send : 16384]};
    send_align inside {[-1 : 63]};
  }
  constraint c_post {
    post_min inside {[min_post : 4096]};
    post_max inside {[1 : 16384]};
    post_min <= post_max;
    post_align inside {[-1 : 63]};
  }
  constraint c_seg {
    seg_min inside {[min_seg : 1460]};
    seg_max inside {[1 : 1460]};
    seg_min <= seg_max;
  }

  // Every send of the stream, each with its own length and buffer alignment (-1 draws one per send)
  function void post_randomize();
    int left = tx_bytes;
    send_lens.delete();
    send_aligns.delete();
    while (left > 0) begin
      int len = rand_range(1, send_max);
      if (len > left) len = left;
      send_lens.push_back(len);
      send_aligns.push_back(send_align >= 0 ? send_align : rand_range(0, 63));
      left -= len;
    end
  endfunction

  function void apply(bmj_conn c);
    c.tx_target = tx_bytes;
    c.rx_target = rx_bytes;
    c.p_target = rx_bytes;
    c.send_len_list = send_lens;
    c.send_align_list = send_aligns;
    c.post_min = post_min;
    c.post_max = post_max;
    c.post_align = post_align;
    c.p_seg_min = seg_min;
    c.p_seg_max = seg_max;
  endfunction
endclass

// Impairments of one direction of the link
class bmj_rand_link;
  rand int drop_ppm;
  rand int dup_ppm;
  rand int reorder_ppm;
  rand int corrupt_ppm;
  rand int mac_error_ppm;
  rand int delay;
  rand int jitter;

  constraint c_rates {
    drop_ppm inside {[2000 : 15000]};
    dup_ppm inside {[2000 : 10000]};
    reorder_ppm inside {[5000 : 20000]};
    corrupt_ppm inside {[2000 : 10000]};
    mac_error_ppm inside {[0 : 5000]};
  }
  constraint c_delay {
    delay inside {[0 : 200]};
    jitter inside {[0 : 60]};
  }

  // MAC errors are only seen on the receive side, so the block's direction carries none
  function void apply(bmj_link l, bit to_block);
    l.drop_ppm = drop_ppm;
    l.dup_ppm = dup_ppm;
    l.reorder_ppm = reorder_ppm;
    l.corrupt_ppm = corrupt_ppm;
    l.mac_error_ppm = to_block ? mac_error_ppm : 0;
    l.delay = delay;
    l.jitter = jitter;
  endfunction

  function string describe();
    return $sformatf("drop %0d, duplicate %0d, reorder %0d, corrupt %0d, MAC error %0d ppm, delay %0d + %0d cycles", drop_ppm,
                     dup_ppm, reorder_ppm, corrupt_ppm, mac_error_ppm, delay, jitter);
  endfunction
endclass

// Host memory latency and ready rates, and the transmit MAC's back-pressure
class bmj_rand_host;
  rand int lat_min;
  rand int lat_max;
  rand int mem_ready_pct;
  rand int mac_ready_pct;

  constraint c_lat {
    lat_min inside {[10 : 150]};
    lat_max inside {[20 : 600]};
    lat_min + 10 <= lat_max;
  }
  constraint c_ready {
    mem_ready_pct inside {[40 : 100]};
    mac_ready_pct inside {[50 : 100]};
  }

  function void apply(bmj_env env);
    env.mem.lat_min = lat_min;
    env.mem.lat_max = lat_max;
    env.mem.ready_pct = mem_ready_pct;
    env.mac_tx.ready_pct = mac_ready_pct;
  endfunction

  function string describe();
    return $sformatf("memory latency %0d to %0d cycles, memory ready %0d%%, MAC ready %0d%%", lat_min, lat_max, mem_ready_pct,
                     mac_ready_pct);
  endfunction
endclass

// The host's next step: open a connection, read a connection's counters, abort one mid-stream, or wait
class bmj_rand_step;
  rand int kind;
  rand int pick;
  rand int count;
  rand int wait_cycles;

  constraint c_kind {kind dist {STEP_OPEN := 50, STEP_STATS := 10, STEP_ABORT := 4, STEP_IDLE := 36};}
  constraint c_pick {
    pick inside {[0 : 1023]};
    count inside {[1 : 4]};
  }
  constraint c_wait {wait_cycles inside {[200 : 2000]};}
endclass

// Reference model, stimulus and scenarios of the bmj_lookup testbench
package bmj_lookup_tb_pkg;
  import bmj_pkg::*;

  localparam int KEY_W = $bits(tuple_t);
  localparam int SEG_W = $bits(rx_seg_t);
  localparam int SEG_WORDS = (SEG_W + 31) / 32;
  localparam int TABLE_LIMIT = CUCKOO_WAYS + CAM_DEPTH;
  localparam int CAM_SPARE = CAM_DEPTH / 8;
  localparam int SWEEP_BOUND = 20000;
  localparam int LISTEN_SLOTS = 1 << LISTEN_W;
  localparam logic [CUCKOO_WAYS-1:0][31:0] SEEDS = {
    32'h9E37_79B9, 32'h7F4A_7C15, 32'hC2B2_AE35, 32'h2545_F491
  };
  localparam logic [31:0] LOCAL_V4[2] = '{32'h0A00_0001, 32'hC0A8_0102};
  localparam logic [127:0] LOCAL_V6[2] = '{
      128'hFD00_0000_0000_0000_0000_0000_0000_0001,
      128'h2001_0DB8_0000_0001_0000_0000_0000_0002
  };
  localparam logic [15:0] LISTEN_PORTS[8] = '{
      16'd80,
      16'd443,
      16'd3260,
      16'd4420,
      16'd8009,
      16'd9000,
      16'd5201,
      16'd22
  };

  typedef logic [KEY_W-1:0] key_t;

  typedef struct packed {
    conn_id_t conn;
    inc_t inc;
  } owner_t;

  typedef struct {
    bit hit;
    owner_t owner;
    bit listen_hit;
    int listen_idx;
  } result_t;

  typedef struct {
    int issue;
    key_t key;
    rx_seg_t seg;
    bit live;
    bit sweep;
    result_t want;
    bit alt_valid;
    result_t alt;
  } probe_t;

  function automatic void fail(string msg);
    $display("TEST FAILED: %s", msg);
    $fatal(1, "%s", msg);
  endfunction

  class lookup_env #(
      int N_CONN   = 1024,
      int N_LISTEN = 16
  );
    localparam int WAY_DEPTH = 1 << width_of(N_CONN / 2);
    localparam int INDEX_W = width_of(WAY_DEPTH);

    virtual bmj_lookup_tb_if vif;

    // Reference model
    owner_t ref_map[key_t];
    key_t present[$];
    int present_pos[key_t];
    int slot_users[CUCKOO_WAYS][WAY_DEPTH];
    bit listen_valid[LISTEN_SLOTS];
    tuple_t listen_key[LISTEN_SLOTS];
    bit strict_mode;
    bit must_fit;

    // Stimulus state
    key_t universe[$];
    bit used[key_t];
    key_t hot[$];
    key_t failed[$];
    key_t sweep_q[$];
    lookup_cmd_t cmd_q[$];
    probe_t probes[$];
    int sweep_outstanding;
    int lookup_gap_max;
    int last_issue;
    bit inflight;
    lookup_cmd_t inflight_cmd;
    bit cmd_fired_prev;
    int cycle;
    int max_cycles;
    int reset_cycles;
    bit hold_lookups;
    bit first_access_armed;
    bit first_access_done;
    key_t first_access_key;
    int init_rise_cycle;
    int reset_release_cycle;
    bit init_done_prev;

    // Counters
    int n_lookups;
    int n_hits;
    int n_listen_hits;
    int n_listen_status[4];
    int n_wild_hits;
    int n_inserts_ok;
    int n_inserts_fail;
    int n_deletes_ok;
    int n_deletes_fail;
    int n_stash_hits;
    int n_cam_hits;
    int n_kicks;
    int n_cam_writes;
    int n_resets;

    function new(virtual bmj_lookup_tb_if bus);
      vif = bus;
      lookup_gap_max = 2;
      last_issue = -10;
      max_cycles = 3000000;
      reset_cycles = 8;
    endfunction

    function void error(string msg);
      fail($sformatf("cycle %0d: %s", cycle, msg));
    endfunction

    // CRC-32C over the rotated key, most significant bit first, folded to the way index
    static function int way_hash(key_t key, logic [31:0] seed, int rotate);
      logic [31:0] crc;
      logic [31:0] folded;
      key_t bits;
      for (int i = 0; i < KEY_W; i++) begin
        bits[(i+rotate)%KEY_W] = key[i];
      end
      crc = seed;
      for (int i = KEY_W - 1; i >= 0; i--) begin
        if (crc[31] ^ bits[i]) begin
          crc = {crc[30:0], 1'b0} ^ 32'h1EDC_6F41;
        end else begin
          crc = {crc[30:0], 1'b0};
        end
      end
      folded = crc ^ (crc >> (32 - INDEX_W));
      return int'(folded & ((32'd1 << INDEX_W) - 1));
    endfunction

    static function int way_index(key_t key, int way);
      return way_hash(key, SEEDS[way], way * KEY_W / CUCKOO_WAYS);
    endfunction

    // Keys
    static function logic [31:0] rand32();
      return $urandom();
    endfunction

    static function key_t rand_tuple(bit v6);
      tuple_t t;
      t.v6 = v6;
      if (v6) begin
        t.local_ip  = LOCAL_V6[$urandom_range(1)];
        t.remote_ip = {rand32(), rand32(), rand32(), rand32()};
      end else begin
        t.local_ip  = {96'd0, LOCAL_V4[$urandom_range(1)]};
        t.remote_ip = {96'd0, rand32()};
      end
      t.remote_port = 16'(rand32());
      if ($urandom_range(1) == 0) begin
        t.local_port = 16'(rand32());
      end else begin
        t.local_port = LISTEN_PORTS[$urandom_range(7)];
      end
      return t;
    endfunction

    function key_t fresh_key();
      key_t k;
      do begin
        k = rand_tuple(1'($urandom_range(1)));
      end while (used.exists(
          k
      ));
      used[k] = 1'b1;
      universe.push_back(k);
      return k;
    endfunction

    // IPv4 tuple with every address and port drawn at random
    function key_t fresh_v4_key();
      tuple_t t;
      do begin
        t = '0;
        t.remote_ip = {96'd0, rand32()};
        t.local_ip = {96'd0, rand32()};
        t.remote_port = 16'(rand32());
        t.local_port = 16'(rand32());
      end while (used.exists(
          key_t'(t)
      ));
      used[key_t'(t)] = 1'b1;
      universe.push_back(key_t'(t));
      return key_t'(t);
    endfunction

    static function rx_seg_t rand_seg(key_t key);
      logic [SEG_WORDS*32-1:0] bits;
      rx_seg_t s;
      for (int i = 0; i < SEG_WORDS; i++) begin
        bits[i*32+:32] = rand32();
      end
      s = rx_seg_t'(bits[SEG_W-1:0]);
      s.tuple = key;
      return s;
    endfunction

    function owner_t rand_owner();
      owner_t o;
      o.conn = conn_id_t'($urandom_range(N_CONN - 1));
      o.inc  = inc_t'(rand32());
      return o;
    endfunction

    function key_t pick_present();
      return present[$urandom_range(present.size()-1)];
    endfunction

    function key_t pick_universe();
      return universe[$urandom_range(universe.size()-1)];
    endfunction

    // Reference updates
    function void ref_insert(key_t key, owner_t owner);
      ref_map[key] = owner;
      present_pos[key] = present.size();
      present.push_back(key);
      for (int w = 0; w < CUCKOO_WAYS; w++) begin
        slot_users[w][way_index(key, w)]++;
      end
    endfunction

    function void ref_delete(key_t key);
      int   pos;
      key_t last;
      pos = present_pos[key];
      last = present[present.size()-1];
      present[pos] = last;
      present_pos[last] = pos;
      void'(present.pop_back());
      present_pos.delete(key);
      ref_map.delete(key);
      for (int w = 0; w < CUCKOO_WAYS; w++) begin
        slot_users[w][way_index(key, w)]--;
      end
    endfunction

    function void ref_clear();
      ref_map.delete();
      present.delete();
      present_pos.delete();
      foreach (slot_users[w, i]) slot_users[w][i] = 0;
      foreach (listen_valid[i]) listen_valid[i] = 1'b0;
    endfunction

    // A fresh insert may fail only when each of its four slots can be taken by
    // a present key and enough keys are present to fill the ways and the CAM.
    function bit may_fail(key_t key);
      if (present.size() < TABLE_LIMIT) return 1'b0;
      for (int w = 0; w < CUCKOO_WAYS; w++) begin
        if (slot_users[w][way_index(key, w)] == 0) return 1'b0;
      end
      return 1'b1;
    endfunction

    function result_t expect_result(key_t key, bit live);
      result_t r;
      tuple_t  t;
      r.hit = 1'b0;
      r.owner = '0;
      r.listen_hit = 1'b0;
      r.listen_idx = 0;
      if (!live) return r;
      if (ref_map.exists(key)) begin
        r.hit   = 1'b1;
        r.owner = ref_map[key];
      end
      // An exact listener first, then a wildcard one, lowest index within
      // each, reported beside a connection hit as well
      t = key;
      for (int pass = 0; pass < 2; pass++) begin
        for (int i = 0; i < N_LISTEN; i++) begin
          if (listen_valid[i] && listen_key[i].v6 == t.v6 && listen_key[i].local_port == t.local_port
              && (pass == 0 ? (listen_key[i].local_ip != '0 && listen_key[i].local_ip == t.local_ip)
                            : (listen_key[i].local_ip == '0))) begin
            r.listen_hit = 1'b1;
            r.listen_idx = i;
            return r;
          end
        end
      end
      return r;
    endfunction

    // Command response against the reference
    function void take_response();
      bit want_ok;
      bit may_ok;
      bit may_not;
      key_t key;
      owner_t owner;
      lookup_resp_t resp;
      resp = vif.resp;
      if (!inflight) error("response without a command");
      if (resp.op != inflight_cmd.op || resp.conn != inflight_cmd.conn
          || resp.inc != inflight_cmd.inc) begin
        error($sformatf(
              "response op %0d conn %0d inc %0d, command op %0d conn %0d inc %0d",
              resp.op,
              resp.conn,
              resp.inc,
              inflight_cmd.op,
              inflight_cmd.conn,
              inflight_cmd.inc
              ));
      end
      key = inflight_cmd.tuple;
      owner.conn = inflight_cmd.conn;
      owner.inc = inflight_cmd.inc;
      unique case (inflight_cmd.op)
        LK_INSERT: begin
          may_ok  = 1'b1;
          may_not = 1'b0;
          if (ref_map.exists(key)) begin
            may_ok  = 1'b0;
            may_not = 1'b1;
          end else if (strict_mode) begin
            want_ok = present.size() < TABLE_LIMIT;
            may_ok  = want_ok;
            may_not = !want_ok;
          end else if (must_fit) begin
            may_not = 1'b0;
          end else begin
            may_not = may_fail(key);
          end
          if (resp.ok && !may_ok) error("insert accepted but must fail");
          if (!resp.ok && !may_not) error("insert refused but must succeed");
          if (resp.ok) begin
            ref_insert(key, owner);
            n_inserts_ok++;
          end else begin
            n_inserts_fail++;
            if (!ref_map.exists(key)) failed.push_back(key);
          end
        end
        LK_DELETE: begin
          want_ok = ref_map.exists(key) && (ref_map[key] == owner);
          if (resp.ok != want_ok) error($sformatf("delete ok %0d, expected %0d", resp.ok, want_ok));
          if (want_ok) begin
            ref_delete(key);
            n_deletes_ok++;
          end else begin
            n_deletes_fail++;
          end
        end
        default: begin
          take_listen_response(resp);
        end
      endcase
      inflight = 1'b0;
    endfunction

    // Listen table: a LISTEN takes the lowest free entry unless the same
    // family, address and port is listening or the table is full; an UNLISTEN
    // needs exactly that listener
    function void take_listen_response(lookup_resp_t resp);
      tuple_t t;
      int same;
      int free;
      listen_status_e want;
      t = inflight_cmd.tuple;
      same = -1;
      free = -1;
      for (int i = N_LISTEN - 1; i >= 0; i--) begin
        if (listen_valid[i] && listen_key[i].v6 == t.v6 && listen_key[i].local_ip == t.local_ip
            && listen_key[i].local_port == t.local_port) begin
          same = i;
        end
        if (!listen_valid[i]) free = i;
      end
      if (inflight_cmd.op == LK_LISTEN_ADD) begin
        want = (same >= 0) ? LS_IN_USE : (free < 0) ? LS_FULL : LS_OK;
      end else begin
        want = (same >= 0) ? LS_OK : LS_NOT_LISTENING;
      end
      if (resp.listen_status != want || resp.ok != (want == LS_OK)) begin
        error($sformatf("listen op %0d status %0d ok %0d, expected %0d", inflight_cmd.op,
                        resp.listen_status, resp.ok, want));
      end
      n_listen_status[want]++;
      if (want != LS_OK) return;
      if (inflight_cmd.op == LK_LISTEN_ADD) begin
        if (int'(resp.listen_idx) != free) begin
          error($sformatf("listener added at %0d, expected %0d", resp.listen_idx, free));
        end
        listen_valid[free] = 1'b1;
        listen_key[free] = '0;
        listen_key[free].v6 = t.v6;
        listen_key[free].local_ip = t.local_ip;
        listen_key[free].local_port = t.local_port;
      end else begin
        if (int'(resp.listen_idx) != same) begin
          error($sformatf("listener removed at %0d, expected %0d", resp.listen_idx, same));
        end
        listen_valid[same] = 1'b0;
      end
    endfunction

    // Expectation of a lookup, taken in its stage 2. A key whose insert is still
    // running may already sit in a way, placed there by a kick, so a hit on it is
    // allowed too.
    function void expect_probe(int i);
      probes[i].want = expect_result(probes[i].key, probes[i].live);
      probes[i].alt_valid = 1'b0;
      if (probes[i].live && inflight && inflight_cmd.op == LK_INSERT
          && inflight_cmd.tuple == probes[i].key && !ref_map.exists(
              probes[i].key
          )) begin
        probes[i].alt_valid = 1'b1;
        probes[i].alt.hit = 1'b1;
        probes[i].alt.owner.conn = inflight_cmd.conn;
        probes[i].alt.owner.inc = inflight_cmd.inc;
        probes[i].alt.listen_hit = probes[i].want.listen_hit;
        probes[i].alt.listen_idx = probes[i].want.listen_idx;
      end
      if (!vif.s2_valid) error("lookup missing in stage 2");
      for (int w = 0; w < CUCKOO_WAYS; w++) begin
        if (int'(vif.s2_index[w]) != way_index(probes[i].key, w)) begin
          error($sformatf(
                "way %0d index %0d, reference hash %0d",
                w,
                vif.s2_index[w],
                way_index(
                    probes[i].key, w
                )
                ));
        end
      end
    endfunction

    function bit result_matches(result_t r);
      rx_event_t e;
      e = vif.event_out;
      if (e.hit != r.hit || e.listen_hit != r.listen_hit) return 1'b0;
      if (r.hit && (e.conn != r.owner.conn || e.inc != r.owner.inc)) return 1'b0;
      if (r.listen_hit && int'(e.listen_idx) != r.listen_idx) return 1'b0;
      return 1'b1;
    endfunction

    function void check_event(probe_t p);
      rx_event_t e;
      e = vif.event_out;
      if (e.seg != p.seg) error("segment not passed through");
      if (!result_matches(p.want) && !(p.alt_valid && result_matches(p.alt))) begin
        error($sformatf(
              "lookup issued at %0d: hit %0d conn %0d inc %0d listen %0d/%0d, expected hit %0d conn %0d inc %0d listen %0d/%0d (key %h)",
              p.issue,
              e.hit,
              e.conn,
              e.inc,
              e.listen_hit,
              e.listen_idx,
              p.want.hit,
              p.want.owner.conn,
              p.want.owner.inc,
              p.want.listen_hit,
              p.want.listen_idx,
              p.key
              ));
      end
      n_lookups++;
      if (e.hit) n_hits++;
      if (e.listen_hit) begin
        n_listen_hits++;
        if (p.want.listen_hit && listen_key[p.want.listen_idx].local_ip == '0) n_wild_hits++;
      end
      if (p.sweep) sweep_outstanding--;
    endfunction

    function key_t lookup_key();
      int r;
      tuple_t t;
      int idx;
      r = $urandom_range(99);
      if (r < 10 && vif.stash_valid) return vif.stash_key;
      if (r < 25 && inflight) return inflight_cmd.tuple;
      if (r < 40 && hot.size() != 0) return hot[$urandom_range(hot.size()-1)];
      if (r < 70 && universe.size() != 0) return pick_universe();
      if (r < 80 && failed.size() != 0) return failed[$urandom_range(failed.size()-1)];
      if (r < 92) begin
        idx = $urandom_range(N_LISTEN - 1);
        if (listen_valid[idx]) begin
          t = rand_tuple(listen_key[idx].v6);
          if (listen_key[idx].local_ip != '0) t.local_ip = listen_key[idx].local_ip;
          t.local_port = listen_key[idx].local_port;
          return t;
        end
      end
      return rand_tuple(1'($urandom_range(1)));
    endfunction

    function void issue_lookup(key_t key, bit sweep);
      probe_t p;
      p.issue = cycle;
      p.key   = key;
      p.seg   = rand_seg(key);
      p.live  = vif.init_done;
      p.sweep = sweep;
      probes.push_back(p);
      vif.seg_valid = 1'b1;
      vif.seg = p.seg;
      last_issue = cycle;
    endfunction

    // One cycle of driver and monitor, run just after the rising edge
    function void drive();
      probe_t p;
      bit fire;

      if (cycle > max_cycles) error("watchdog: cycle limit reached");

      // Reset, applied at the edge ending a cycle with rst_n low
      if (!vif.rst_n && (vif.event_valid || vif.resp_valid || vif.cmd_ready || vif.init_done)) begin
        error("outputs active after a reset edge");
      end
      if (reset_cycles > 0) begin
        if (vif.rst_n) n_resets++;
        vif.rst_n = 1'b0;
        reset_cycles--;
        vif.seg_valid  = 1'b0;
        vif.cmd_valid  = 1'b0;
        cmd_fired_prev = 1'b0;
        probes.delete();
        cmd_q.delete();
        sweep_q.delete();
        sweep_outstanding = 0;
        inflight = 1'b0;
        ref_clear();
        init_done_prev = 1'b0;
        reset_release_cycle = cycle + 1;
        return;
      end
      vif.rst_n = 1'b1;

      // Initialization
      if (vif.init_done && !init_done_prev) begin
        init_rise_cycle = cycle;
        if (cycle - reset_release_cycle > SWEEP_BOUND) error("initialization sweep too long");
      end
      if (!vif.init_done && init_done_prev) error("o_init_done fell without reset");
      if (!vif.init_done && cycle - reset_release_cycle > SWEEP_BOUND) error("o_init_done low");
      init_done_prev = vif.init_done;

      // Responses
      if (vif.resp_valid) take_response();

      // Expectations
      foreach (probes[i]) begin
        if (probes[i].issue + 2 == cycle) expect_probe(i);
      end

      // Events
      if (probes.size() != 0 && probes[0].issue + LOOKUP_LATENCY == cycle) begin
        if (!vif.event_valid) error("event missing at the fixed latency");
        p = probes.pop_front();
        check_event(p);
      end else if (vif.event_valid) begin
        error("event without a lookup");
      end

      // Coverage
      if (vif.s5_valid && vif.s5_live && vif.s5_stash_hit) n_stash_hits++;
      if (vif.s5_valid && vif.s5_live && vif.s5_cam_hit) n_cam_hits++;
      if (vif.kick) n_kicks++;
      if (vif.cam_write) n_cam_writes++;

      // Commands
      if (cmd_fired_prev) begin
        vif.cmd_valid  = 1'b0;
        cmd_fired_prev = 1'b0;
      end
      if (!vif.cmd_valid && cmd_q.size() != 0 && $urandom_range(3) != 0) begin
        vif.cmd_valid = 1'b1;
        vif.cmd = cmd_q.pop_front();
      end
      fire = vif.cmd_valid && vif.cmd_ready;
      if (fire) begin
        if (inflight) error("second command accepted before the response");
        if (first_access_armed && !first_access_done && vif.cmd.op == LK_INSERT
            && vif.cmd.tuple == first_access_key && cycle != init_rise_cycle) begin
          error("first command not accepted as the sweep ended");
        end
        inflight = 1'b1;
        inflight_cmd = vif.cmd;
        cmd_fired_prev = 1'b1;
      end

      // Lookups
      vif.seg_valid = 1'b0;
      if (first_access_armed && !first_access_done && vif.init_done) begin
        if (cycle != init_rise_cycle || cycle - last_issue < 2) error("first access slot lost");
        issue_lookup(first_access_key, 1'b0);
        first_access_done = 1'b1;
      end else if (!hold_lookups && cycle - last_issue >= 2
          && (cycle - last_issue >= lookup_gap_max || $urandom_range(
              3
          ) == 0)) begin
        if (sweep_q.size() != 0) begin
          issue_lookup(sweep_q.pop_front(), 1'b1);
        end else begin
          issue_lookup(lookup_key(), 1'b0);
        end
      end
    endfunction

    task driver();
      vif.rst_n = 1'b0;
      vif.seg_valid = 1'b0;
      vif.seg = '0;
      vif.cmd_valid = 1'b0;
      vif.cmd = '0;
      forever begin
        @(posedge vif.clk);
        #1;
        cycle++;
        drive();
      end
    endtask

    // Scenario helpers
    task wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask

    task drain();
      int t;
      t = 0;
      while (cmd_q.size() != 0 || vif.cmd_valid || inflight) begin
        @(posedge vif.clk);
        if (++t > 100000) error("commands never completed");
      end
    endtask

    task send(lookup_cmd_t c);
      while (cmd_q.size() >= 2) @(posedge vif.clk);
      cmd_q.push_back(c);
    endtask

    static function lookup_cmd_t make_cmd(lookup_op_e op, key_t key, owner_t owner, int listen_idx);
      lookup_cmd_t c;
      c.op = op;
      c.tuple = key;
      c.conn = owner.conn;
      c.inc = owner.inc;
      c.listen_idx = LISTEN_W'(listen_idx);
      return c;
    endfunction

    task insert_key(key_t key);
      send(make_cmd(LK_INSERT, key, rand_owner(), $urandom_range(LISTEN_SLOTS - 1)));
    endtask

    task delete_key(key_t key);
      owner_t owner;
      owner = ref_map.exists(key) ? ref_map[key] : rand_owner();
      send(make_cmd(LK_DELETE, key, owner, 0));
    endtask

    // Listener keys: a quarter are wildcards, most use the common ports, and
    // an UNLISTEN usually names a listener that exists
    function tuple_t listen_tuple(bit existing);
      tuple_t t;
      int idx;
      idx = $urandom_range(N_LISTEN - 1);
      if (existing && listen_valid[idx]) begin
        t = rand_tuple(listen_key[idx].v6);
        t.local_ip = listen_key[idx].local_ip;
        t.local_port = listen_key[idx].local_port;
        return t;
      end
      t = rand_tuple(1'($urandom_range(1)));
      if ($urandom_range(3) == 0) t.local_ip = '0;
      t.local_port = ($urandom_range(3) == 0) ? 16'(rand32()) : LISTEN_PORTS[$urandom_range(7)];
      return t;
    endfunction

    task listen_cmd(bit add, bit fresh = 1'b0);
      tuple_t t;
      t = listen_tuple(!add || $urandom_range(7) == 0);
      if (fresh) t.local_port = 16'(rand32());
      send(make_cmd(add ? LK_LISTEN_ADD : LK_LISTEN_DEL, t, rand_owner(), $urandom_range(
                    LISTEN_SLOTS - 1)));
    endtask

    task sweep_all();
      int t;
      drain();
      foreach (present[i]) sweep_q.push_back(present[i]);
      for (int i = 0; i < 32 && failed.size() != 0; i++) begin
        sweep_q.push_back(failed[$urandom_range(failed.size()-1)]);
      end
      sweep_outstanding += sweep_q.size();
      t = 0;
      while (sweep_outstanding != 0) begin
        @(posedge vif.clk);
        if (++t > 8 * present.size() + 100000) error("sweep never completed");
      end
    endtask

    task delete_all();
      key_t keys[$];
      drain();
      keys = present;
      foreach (keys[i]) delete_key(keys[i]);
      drain();
      if (present.size() != 0) error("table not empty after deleting every key");
    endtask

    task random_op(int target);
      int r;
      key_t key;
      owner_t owner;
      r = $urandom_range(99);
      if (r < 40 && present.size() >= target) r = 50 + r;
      if (present.size() == 0 && r >= 40 && r < 83) r = 0;
      if (r < 40) begin
        insert_key(fresh_key());
      end else if (r < 45) begin
        insert_key(pick_present());
      end else if (r < 50) begin
        insert_key(pick_universe());
      end else if (r < 78) begin
        delete_key(pick_present());
      end else if (r < 83) begin
        key   = pick_present();
        owner = ref_map[key];
        if ($urandom_range(1) == 0) owner.inc = owner.inc + 1'b1;
        else owner.conn = owner.conn ^ conn_id_t'(1 << $urandom_range(CONN_W - 1));
        send(make_cmd(LK_DELETE, key, owner, 0));
      end else if (r < 88) begin
        key = ($urandom_range(1) == 0) ? pick_universe() : rand_tuple(1'($urandom_range(1)));
        send(make_cmd(LK_DELETE, key, rand_owner(), 0));
      end else if (r < 96) begin
        listen_cmd(1'b1);
      end else begin
        listen_cmd(1'b0);
      end
    endtask

    task churn(int ops, int target);
      for (int i = 0; i < ops; i++) random_op(target);
      drain();
    endtask

    task fill(int target);
      int attempts;
      attempts = 0;
      while (present.size() + cmd_q.size() + int'(inflight) < target) begin
        insert_key(fresh_key());
        if (++attempts > 4 * target) error("table fill made no progress");
        @(posedge vif.clk);
      end
      drain();
    endtask

    // Rank over GF(2) of the four ways' index bits as functions of the given key bits
    static function int index_rank(int pos[$]);
      key_t unit;
      logic [63:0] v;
      logic [63:0] basis[64];
      bit have[64];
      int rank;
      rank = 0;
      foreach (have[b]) have[b] = 1'b0;
      foreach (pos[j]) begin
        unit = '0;
        unit[pos[j]] = 1'b1;
        v = '0;
        for (int w = 0; w < CUCKOO_WAYS; w++) begin
          v = v | (64'(way_index(unit, w) ^ way_index('0, w)) << (w * INDEX_W));
        end
        for (int b = 63; b >= 0 && v != '0; b--) begin
          if (v[b]) begin
            if (have[b]) begin
              v = v ^ basis[b];
            end else begin
              have[b] = 1'b1;
              basis[b] = v;
              rank++;
              v = '0;
            end
          end
        end
      end
      return rank;
    endfunction

    // N_CONN random tuples into an empty table must all fit, and at half load
    // with independent ways the kicks place nearly all of them in the ways
    task capacity_phase();
      int pos[$];
      int rank;
      for (int b = 160; b < 192; b++) pos.push_back(b);
      for (int b = 0; b < 64; b++) pos.push_back(b);
      rank = index_rank(pos);
      $display("index bits of the four ways have rank %0d over the IPv4 address and port bits",
               rank);
      if (rank != CUCKOO_WAYS * INDEX_W) error("the four ways' indices are not independent");
      delete_all();
      sweep_all();
      must_fit = 1'b1;
      for (int i = 0; i < N_CONN; i++) begin
        insert_key(fresh_v4_key());
        @(posedge vif.clk);
      end
      drain();
      must_fit = 1'b0;
      if (present.size() != N_CONN) error($sformatf("%0d keys present after the fill", present.size()));
      sweep_all();
      if (vif.hash_count + vif.cam_count != present.size()) begin
        error($sformatf("%0d hash and %0d CAM entries for %0d keys", vif.hash_count,
                        vif.cam_count, present.size()));
      end
      if (vif.cam_count > CAM_SPARE) begin
        error($sformatf("%0d random keys left %0d keys in the CAM, at most %0d expected", N_CONN,
                        vif.cam_count, CAM_SPARE));
      end
      $display("%0d random keys: %0d in the ways, %0d in the CAM, %0d kicks", present.size(),
               vif.hash_count, vif.cam_count, n_kicks);
    endtask

    // Fill the listen table past full, then free some entries again
    task listen_setup();
      for (int i = 0; i < N_LISTEN + 8; i++) listen_cmd(1'b1, $urandom_range(1));
      for (int i = 0; i < N_LISTEN / 4; i++) listen_cmd(1'b0);
      drain();
    endtask

    // Keys that share all four candidate slots. The way hashes are affine in the
    // key bits, so the differences that leave every index unchanged form the
    // kernel of a linear map, found here by elimination over 64 key bits.
    function void collision_set(bit v6, int count, ref key_t set[$]);
      key_t base;
      key_t zero_key;
      key_t unit;
      key_t k;
      int pos[$];
      logic [63:0] basis_vec[64];
      logic [63:0] basis_combo[64];
      bit have[64];
      logic [63:0] kernel[$];
      logic [63:0] v;
      logic [63:0] m;
      logic [63:0] sel;
      int tries;

      base = rand_tuple(v6);
      if (v6) begin
        for (int b = 160; b < 224; b++) pos.push_back(b);
      end else begin
        for (int b = 160; b < 192; b++) pos.push_back(b);
        for (int b = 0; b < 32; b++) pos.push_back(b);
      end
      zero_key = '0;
      foreach (have[b]) have[b] = 1'b0;
      foreach (pos[j]) begin
        unit = '0;
        unit[pos[j]] = 1'b1;
        v = '0;
        for (int w = 0; w < CUCKOO_WAYS; w++) begin
          v = v | (64'(way_index(unit, w) ^ way_index(zero_key, w)) << (w * INDEX_W));
        end
        m = 64'd1 << j;
        for (int b = 63; b >= 0; b--) begin
          if (v[b]) begin
            if (have[b]) begin
              v = v ^ basis_vec[b];
              m = m ^ basis_combo[b];
            end else begin
              have[b] = 1'b1;
              basis_vec[b] = v;
              basis_combo[b] = m;
              break;
            end
          end
        end
        if (v == '0) kernel.push_back(m);
      end
      if (kernel.size() < 8) error("too few colliding key differences");

      set.delete();
      tries = 0;
      while (set.size() < count) begin
        if (++tries > 100 * count) error("could not build the colliding key set");
        sel = {rand32(), rand32()};
        m   = '0;
        foreach (kernel[i]) if (sel[i]) m = m ^ kernel[i];
        k = base;
        foreach (pos[j]) if (m[j]) k[pos[j]] = !k[pos[j]];
        if (!used.exists(k)) begin
          used[k] = 1'b1;
          universe.push_back(k);
          set.push_back(k);
        end
      end
      foreach (set[i]) begin
        for (int w = 0; w < CUCKOO_WAYS; w++) begin
          if (way_index(set[i], w) != way_index(base, w)) error("colliding keys do not collide");
        end
      end
    endfunction

    // Every colliding key fits until the ways and the CAM are full, then inserts fail
    task collide_phase(bit v6);
      key_t set [$];
      key_t key;
      delete_all();
      collision_set(v6, TABLE_LIMIT + 8, set);
      hot = set;
      strict_mode = 1'b1;
      foreach (set[i]) insert_key(set[i]);
      drain();
      if (present.size() != TABLE_LIMIT) error("collision set did not fill the ways and the CAM");
      sweep_all();

      for (int i = 0; i < 12; i++) delete_key(pick_present());
      drain();
      sweep_all();
      foreach (set[i]) begin
        if (!ref_map.exists(set[i])) insert_key(set[i]);
      end
      key = pick_present();
      insert_key(key);
      send(make_cmd(LK_DELETE, key, rand_owner(), 0));
      drain();
      if (present.size() != TABLE_LIMIT) error("refilled collision set is not full");
      sweep_all();

      delete_all();
      sweep_all();
      strict_mode = 1'b0;
      hot.delete();
    endtask

    // High load with a full CAM: failures must leave the table as it was
    task overfill(int max_fail, int max_present);
      key_t set[$];
      int fails_start;
      int inserted;
      collision_set(1'($urandom_range(1)), TABLE_LIMIT + 4, set);
      hot = set;
      foreach (set[i]) insert_key(set[i]);
      drain();
      sweep_all();
      fails_start = n_inserts_fail;
      inserted = 0;
      while (n_inserts_fail - fails_start < max_fail && present.size() < max_present) begin
        insert_key(fresh_key());
        if (++inserted % 256 == 0) sweep_all();
        if (inserted > 4 * N_CONN) error("overfill never reached its failures");
      end
      drain();
      sweep_all();
    endtask

    // Reset while a kick chain runs, then use the first cycle after the sweep
    task reset_phase(bit twice);
      key_t set[$];
      int   t;
      collision_set(1'($urandom_range(1)), 12, set);
      hot = set;
      foreach (set[i]) insert_key(set[i]);
      t = 0;
      while (!vif.stash_valid) begin
        @(posedge vif.clk);
        if (++t > 5000) error("no kick chain to interrupt");
      end
      wait_cycles($urandom_range(12));
      first_access_key = (present.size() != 0) ? pick_present() : set[0];
      reset_cycles = 1 + $urandom_range(4);
      while (reset_cycles != 0 || !vif.rst_n) @(posedge vif.clk);
      if (twice) begin
        wait_cycles($urandom_range(WAY_DEPTH / 2, 8));
        reset_cycles = 1 + $urandom_range(4);
        while (reset_cycles != 0 || !vif.rst_n) @(posedge vif.clk);
      end
      hot.delete();
      first_access_armed = 1'b1;
      first_access_done  = 1'b0;
      cmd_q.push_back(make_cmd(LK_INSERT, first_access_key, rand_owner(), 0));
      while (vif.sweep_index < WAY_DEPTH - 4) @(posedge vif.clk);
      hold_lookups = 1'b1;
      t = 0;
      while (!first_access_done) begin
        @(posedge vif.clk);
        if (++t > 100) error("first access never issued");
      end
      hold_lookups = 1'b0;
      drain();
      first_access_armed = 1'b0;
      if (!ref_map.exists(first_access_key)) error("first insert after the sweep failed");
      sweep_all();
    endtask

    function void report();
      $display("lookups %0d, hits %0d, listen hits %0d, stash hits %0d, CAM hits %0d", n_lookups,
               n_hits, n_listen_hits, n_stash_hits, n_cam_hits);
      $display("inserts ok %0d failed %0d, deletes ok %0d failed %0d, kicks %0d, CAM writes %0d",
               n_inserts_ok, n_inserts_fail, n_deletes_ok, n_deletes_fail, n_kicks, n_cam_writes);
      $display("listen answers ok %0d full %0d in use %0d not listening %0d, wildcard hits %0d",
               n_listen_status[LS_OK], n_listen_status[LS_FULL], n_listen_status[LS_IN_USE],
               n_listen_status[LS_NOT_LISTENING], n_wild_hits);
      $display("resets %0d, present at end %0d, cycles %0d", n_resets, present.size(), cycle);
    endfunction

    function void require(bit cond, string what);
      if (!cond) error($sformatf("coverage goal not met: %s", what));
    endfunction

    task run(string test);
      fork
        driver();
      join_none
      wait_cycles(10);
      while (!vif.init_done) @(posedge vif.clk);
      listen_setup();

      case (test)
        "random": begin
          fill(N_CONN);
          sweep_all();
          lookup_gap_max = 4;
          churn(4 * N_CONN, N_CONN);
          lookup_gap_max = 2;
          sweep_all();
          overfill(64, N_CONN * 7 / 4);
          churn(N_CONN, present.size());
          sweep_all();
          delete_all();
          sweep_all();
          require(n_listen_hits > 0 && n_hits > 0, "hits and listen hits");
          foreach (n_listen_status[i]) require(n_listen_status[i] > 0, "every listen status");
          require(n_wild_hits > 0 && n_wild_hits < n_listen_hits, "wildcard and exact listen hits");
          require(n_inserts_fail > 0 && n_cam_writes >= CAM_DEPTH, "full table and CAM");
        end
        "collide": begin
          collide_phase(1'b1);
          collide_phase(1'b0);
          fill(N_CONN / 2);
          overfill(16, N_CONN);
          churn(2 * N_CONN, N_CONN / 2);
          sweep_all();
          require(n_stash_hits > 0 && n_cam_hits > 0, "stash and CAM hits");
          require(n_cam_writes >= 2 * CAM_DEPTH, "CAM filled twice");
        end
        "reset": begin
          fill(N_CONN / 4);
          reset_phase(1'b0);
          listen_setup();
          fill(N_CONN / 4);
          reset_phase(1'b1);
          listen_setup();
          fill(N_CONN / 4);
          reset_phase(1'b0);
          listen_setup();
          churn(N_CONN, N_CONN / 2);
          sweep_all();
          require(n_resets == 4, "resets in traffic");
        end
        "large": begin
          collide_phase(1'b1);
          fill(N_CONN);
          sweep_all();
          churn(N_CONN, N_CONN);
          overfill(32, N_CONN * 3 / 2);
          delete_all();
          sweep_all();
          require(n_stash_hits > 0 && n_cam_hits > 0 && n_inserts_fail > 0, "collisions");
          foreach (n_listen_status[i]) require(n_listen_status[i] > 0, "every listen status");
        end
        "capacity": begin
          capacity_phase();
          churn(N_CONN, N_CONN);
          sweep_all();
          delete_all();
          sweep_all();
          require(n_kicks > 0, "kicks");
        end
        default: error($sformatf("unknown test %s", test));
      endcase

      require(n_lookups > 1000, "lookups");
      report();
    endtask

  endclass

endpackage

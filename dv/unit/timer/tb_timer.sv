// Timer unit testbench: deadlines, lateness figures and exactly-once firing
module tb_timer;
  import bmj_pkg::*;

  localparam int N_CONN = 8192;
  localparam int N_REC = 2 * N_CONN;
  localparam int REC_W_TB = $clog2(N_REC);
  localparam longint PS_PER_CYCLE = 2083;
  localparam longint FILE_BOUND = 128;
  localparam longint BARRIER_BOUND = 256;
  localparam longint WALK_OVERHEAD = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] time_ns;
  logic init_done;
  logic [TICK_W-1:0] now_us;
  logic cmd_valid = 1'b0;
  tmr_cmd_t cmd;
  logic space_ok;
  logic exp_valid;
  logic exp_ready = 1'b1;
  tmr_event_t exp;
  logic barrier_valid = 1'b0;
  barrier_req_t barrier;
  logic barrier_ack;

  bmj_timer #(
      .N_CONN(N_CONN)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .o_init_done    (init_done),
      .i_time_ns      (time_ns),
      .o_now_us       (now_us),
      .i_cmd_valid    (cmd_valid),
      .i_cmd          (cmd),
      .o_space_ok     (space_ok),
      .o_exp_valid    (exp_valid),
      .i_exp_ready    (exp_ready),
      .o_exp          (exp),
      .i_barrier_valid(barrier_valid),
      .i_barrier      (barrier),
      .o_barrier_ack  (barrier_ack)
  );

  // Time base: 480 MHz, or faster in the long-range phase
  longint time_ps = 64'd5_000_000_000;
  longint step_ps = PS_PER_CYCLE;
  longint cycle = 0;
  longint time_hist[4];
  longint t0_ns = 0;
  longint step_cycle = -1000;

  always #1 clk = !clk;

  always @(posedge clk) begin
    time_ps <= time_ps + step_ps;
    cycle <= cycle + 1;
    time_hist[3] <= time_hist[2];
    time_hist[2] <= time_hist[1];
    time_hist[1] <= time_hist[0];
    time_hist[0] <= longint'(time_ns);
  end

  assign time_ns = 64'(time_ps / 1000);

  // The count is floor(time / 1,000) of the time input of at most 4 cycles
  // earlier, and within 140 cycles of a step of more than 1 us
  always @(posedge clk) begin
    logic [TICK_W-1:0] newest;
    logic [TICK_W-1:0] oldest;
    newest = TICK_W'(longint'(time_ns) / 1000);
    oldest = TICK_W'(time_hist[3] / 1000);
    if (longint'(time_ns) - time_hist[0] > 1000) begin
      step_cycle = cycle;
    end
    if (rst_n && init_done && cycle - step_cycle > 140) begin
      if (newest - now_us >= 32'h8000_0000) begin
        fail($sformatf("count %0d ahead of the time input's %0d us", now_us, newest));
      end
      if (now_us - oldest > newest - oldest) begin
        fail($sformatf(
             "count %0d behind the time input's %0d us of 4 cycles earlier", now_us, oldest));
      end
    end
  end

  // Reference model of every record
  typedef struct {
    bit armed;
    bit fired;
    logic [GEN_W-1:0] gen;
    logic [TICK_W-1:0] deadline_us;
    int frac_ns;
    int arms;
    longint armed_ns;
    bit barred;
    logic [INC_W-1:0] inc;
  } rec_model_t;

  rec_model_t model[N_REC];

  // Incarnation of each connection, bumped when its barrier frees the ID
  logic [INC_W-1:0] conn_inc[N_CONN];
  int errors = 0;
  int fired_total = 0;
  int stale_total = 0;
  longint max_late_ns = 0;
  longint late_limit_ns = 1000;
  bit check_late = 1'b1;
  longint watchdog_cycles = 60_000_000;

  function automatic longint due_ns(input logic [TICK_W-1:0] deadline_us, input int frac_ns);
    return t0_ns + longint'(deadline_us) * 1000 + longint'(frac_ns);
  endfunction

  task automatic fail(input string msg);
    $display("TEST FAILED: cycle %0d: %s", cycle, msg);
    errors++;
    $fatal(1, msg);
  endtask

  // Expiry checker
  always @(posedge clk) begin
    if (rst_n && exp_valid && exp_ready) begin
      int rec;
      longint now_ns;
      longint late;
      rec = {exp.conn[12:0], exp.which};
      now_ns = longint'(time_ns);
      if (model[rec].barred) begin
        fail($sformatf("record %0d fired after its connection's barrier", rec));
      end
      if (now_ns < t0_ns + longint'(exp.deadline_us) * 1000) begin
        fail($sformatf("record %0d fired at %0d before its tick %0d", rec, now_ns, exp.deadline_us
             ));
      end
      if (model[rec].armed && !model[rec].fired && (exp.gen == model[rec].gen) &&
          (exp.deadline_us == model[rec].deadline_us)) begin
        late = now_ns - due_ns(model[rec].deadline_us, model[rec].frac_ns);
        if (late < 0) begin
          fail($sformatf("record %0d fired %0d ns early", rec, -late));
        end
        // A deadline already past when armed counts its lateness from the arm
        if (now_ns - model[rec].armed_ns < late) begin
          late = now_ns - model[rec].armed_ns;
        end
        if (late > max_late_ns) begin
          max_late_ns = late;
        end
        if (check_late && late > late_limit_ns) begin
          fail($sformatf("record %0d fired %0d ns late (limit %0d)", rec, late, late_limit_ns));
        end
        if (exp.inc != model[rec].inc) begin
          fail($sformatf("record %0d fired with incarnation %0d", rec, exp.inc));
        end
        model[rec].fired = 1'b1;
        fired_total++;
      end else if (model[rec].armed && model[rec].fired && (exp.gen == model[rec].gen) &&
                   (exp.deadline_us == model[rec].deadline_us)) begin
        fail($sformatf("record %0d fired twice", rec));
      end else if (model[rec].arms == 0) begin
        fail($sformatf("record %0d fired without ever being armed", rec));
      end else begin
        stale_total++;
        if (check_superseded && superseded_ns.exists(
                stale_key(rec, exp.gen, exp.deadline_us)
            ) && (superseded_ns[stale_key(
                rec, exp.gen, exp.deadline_us
            )] < t0_ns + (longint'(exp.deadline_us) - 3) * 1000)) begin
          superseded_fires++;
          $display("record %0d fired on deadline %0d superseded %0d ns before it was due", rec,
                   exp.deadline_us,
                   t0_ns + longint'(exp.deadline_us) * 1000 - superseded_ns[stale_key(
                   rec, exp.gen, exp.deadline_us)]);
        end
      end
    end
  end

  // Superseded deadlines and command filing
  // Each command is stamped when it enters. A pop of its record reads the
  // newest command written before the pop cycle, so the filing that follows the
  // pop covers every command stamped before it; a deferred pop covers none.
  longint superseded_ns[longint];
  longint stamps[N_REC][$];
  longint pops[N_REC][$];
  longint allowance[N_REC][$];
  longint max_file_cycles = 0;
  longint max_file_cycles_walk = 0;
  int file_over_bound = 0;
  int filed_commands = 0;
  bit check_superseded = 1'b0;
  int superseded_fires = 0;

  function automatic longint stale_key(input int rec, input logic [GEN_W-1:0] gen,
                                       input logic [TICK_W-1:0] deadline_us);
    return (longint'(rec) << 40) | (longint'(gen) << 32) | longint'(deadline_us);
  endfunction

  function automatic void note_command(input int rec);
    if (model[rec].armed && !model[rec].fired) begin
      superseded_ns[stale_key(rec, model[rec].gen, model[rec].deadline_us)] = longint'(time_ns);
    end
    stamps[rec].push_back(cycle);
    // A record whose deadline falls in the walk's look-ahead may wait for the
    // walk of its slot, which takes a cycle per record due then plus a few
    if (model[rec].armed && !model[rec].fired &&
        (model[rec].deadline_us - now_us <= 3 || model[rec].deadline_us - now_us >= 32'h8000_0000)) begin
      allowance[rec].push_back(FILE_BOUND + WALK_OVERHEAD + longint'(due_soon()));
    end else begin
      allowance[rec].push_back(0);
    end
  endfunction

  function automatic int due_soon();
    int count = 0;
    foreach (model[i]) begin
      if (model[i].armed && !model[i].fired && (model[i].deadline_us - now_us <= 3 ||
                                                model[i].deadline_us - now_us >= 32'h8000_0000)) begin
        count++;
      end
    end
    return count;
  endfunction

  always @(posedge clk) begin
    if (rst_n && dut.cmd_pop) begin
      pops[int'(dut.head_r.rec)].push_back(cycle);
    end
    if (rst_n && dut.cmd_defer) begin
      void'(pops[int'(dut.defer_rec)].pop_front());
    end
    if (rst_n && dut.filed) begin
      int rec;
      longint popped;
      rec = int'(dut.filed_rec);
      if (pops[rec].size() == 0) begin
        fail($sformatf("record %0d filed without a pop", rec));
      end
      popped = pops[rec].pop_front();
      while (stamps[rec].size() != 0 && stamps[rec][0] < popped) begin
        longint waited;
        longint walk_allowance;
        waited = cycle - stamps[rec].pop_front();
        walk_allowance = allowance[rec].pop_front();
        filed_commands++;
        if (walk_allowance != 0) begin
          if (waited > max_file_cycles_walk) begin
            max_file_cycles_walk = waited;
          end
          if (check_superseded && waited > walk_allowance) begin
            file_over_bound++;
            $display("record %0d command in the walk window filed after %0d cycles (allowed %0d)",
                     rec, waited, walk_allowance);
          end
        end else begin
          if (waited > max_file_cycles) begin
            max_file_cycles = waited;
          end
          if (check_superseded && waited > FILE_BOUND) begin
            file_over_bound++;
            $display("record %0d command filed after %0d cycles", rec, waited);
          end
        end
      end
    end
  end

  task automatic arm(input int rec, input logic [TICK_W-1:0] deadline_us, input int frac_ns);
    cmd = '0;
    cmd.op = TMR_ARM;
    cmd.which = tmr_which_e'(rec[0]);
    cmd.conn = conn_id_t'(rec >> 1);
    cmd.inc = conn_inc[rec>>1];
    model[rec].inc = cmd.inc;
    note_command(rec);
    model[rec].gen = model[rec].gen + 1'b1;
    model[rec].armed = 1'b1;
    model[rec].fired = 1'b0;
    model[rec].deadline_us = deadline_us;
    model[rec].frac_ns = frac_ns;
    model[rec].arms++;
    model[rec].armed_ns = longint'(time_ns);
    cmd.gen = model[rec].gen;
    cmd.deadline_us = deadline_us;
    cmd.deadline_frac_ns = 16'(frac_ns);
    cmd_valid = 1'b1;
    @(posedge clk);
    #0 cmd_valid = 1'b0;
  endtask

  task automatic cancel(input int rec);
    cmd = '0;
    cmd.op = TMR_CANCEL;
    cmd.which = tmr_which_e'(rec[0]);
    cmd.conn = conn_id_t'(rec >> 1);
    note_command(rec);
    model[rec].armed = 1'b0;
    cmd_valid = 1'b1;
    @(posedge clk);
    #0 cmd_valid = 1'b0;
  endtask

  task automatic wait_us(input int us);
    logic [TICK_W-1:0] target;
    target = now_us + TICK_W'(us);
    while (now_us != target) begin
      @(posedge clk);
    end
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #0 rst_n = 1'b1;
    foreach (model[i]) begin
      model[i].armed  = 1'b0;
      model[i].fired  = 1'b0;
      model[i].arms   = 0;
      model[i].barred = 1'b0;
    end
    while (!init_done) begin
      @(posedge clk);
    end
  endtask

  // A step of the time input of more than 1 us in one cycle
  task automatic jump_time(input longint ps);
    @(negedge clk);
    step_ps = ps;
    @(posedge clk);
    @(negedge clk);
    step_ps = PS_PER_CYCLE;
  endtask

  task automatic check_all_fired(input string phase);
    int missing = 0;
    foreach (model[i]) begin
      if (model[i].armed && !model[i].fired &&
          (t0_ns + longint'(model[i].deadline_us) * 1000 + model[i].frac_ns + 2000 <
           longint'(time_ns))) begin
        missing++;
        if (missing < 5) begin
          $display("missing: record %0d deadline %0d.%0d", i, model[i].deadline_us,
                   model[i].frac_ns);
        end
      end
    end
    if (missing != 0) begin
      $display("now_us %0d walk_next %0d release_tick %0d", now_us, dut.u_wheel.u_scan.walk_next_r,
               dut.u_release.rel_tick_r);
      fail($sformatf("%s: %0d armed records did not fire", phase, missing));
    end
  endtask

  // Random arms, rearms and cancels over three revolutions, with back-pressure
  task automatic phase_random();
    for (int i = 0; i < 4000; i++) begin
      int rec;
      int action;
      rec = $urandom_range(0, 255);
      action = $urandom_range(0, 9);
      if (action < 7) begin
        arm(rec, now_us + TICK_W'($urandom_range(1, 5000)), $urandom_range(0, 999));
      end else if (action < 9) begin
        cancel(rec);
      end else begin
        arm(rec, now_us + TICK_W'($urandom_range(0, 2)), $urandom_range(0, 999));
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
    end
    wait_us(5100);
    check_all_fired("random");
  endtask

  // A move's second pass takes the issue slot while the record behind it
  // waits at the head of the queue, and a newer command of that waiting record
  // must reach the wheel. The gap sweeps the newer command across the cycles
  // around the wait.
  int head_waits = 0;

  always @(posedge clk) begin
    if (rst_n && dut.head_valid_r && dut.head_hit && !dut.cmd_pop) begin
      head_waits++;
    end
  end

  task automatic phase_head_wait();
    for (int gap = 0; gap < 10; gap++) begin
      for (int round = 0; round < 4; round++) begin
        int rec;
        rec = 1200 + 3 * (4 * gap + round);
        arm(rec, now_us + 100, 0);
        repeat (60) @(posedge clk);
        arm(rec, now_us + 200, 0);
        arm(rec + 1, now_us + 150, 0);
        arm(rec + 2, now_us + 150, 0);
        repeat (gap) @(posedge clk);
        arm(rec + 2, now_us + 160, 500);
        repeat (60) @(posedge clk);
      end
    end
    wait_us(300);
    check_all_fired("head wait");
    $display("head wait: %0d commands written while their record waited at the head", head_waits);
    if (head_waits == 0) begin
      fail("no command was written while its record waited at the head");
    end
  endtask

  // Rearms aimed at the cycles between the walk of a slot and its delivery
  task automatic phase_rearm_race();
    for (int i = 0; i < 300; i++) begin
      int rec;
      logic [TICK_W-1:0] deadline;
      rec = 1000 + $urandom_range(0, 63);
      deadline = now_us + 2;
      arm(rec, deadline, $urandom_range(0, 999));
      repeat ($urandom_range(0, 600)) @(posedge clk);
      if ($urandom_range(0, 1) == 1) begin
        arm(rec, now_us + TICK_W'($urandom_range(0, 3)), $urandom_range(0, 999));
      end else begin
        cancel(rec);
      end
    end
    wait_us(10);
    check_all_fired("rearm race");
  endtask

  // A record walked, armed again into the tick just walked, then armed into
  // the next slot to be walked while both of its earlier copies still wait
  // in the release stage. The last arm must wait for a free entry.
  task automatic phase_two_copies();
    localparam int REC = 1100;
    logic [TICK_W-1:0] tick;
    for (int round = 0; round < 8; round++) begin
      wait_us(1);
      tick = now_us;
      while (dut.u_wheel.u_scan.walk_next_r != tick + 2) begin
        @(posedge clk);
      end
      arm(REC, tick + 2, 999);
      wait_us(1);
      while (dut.u_wheel.u_scan.walk_next_r != tick + 3) begin
        @(posedge clk);
      end
      arm(REC, tick + 2, 990 - round);
      repeat (20) @(posedge clk);
      arm(REC, tick + 3, 100 * round);
      wait_us(3);
    end
    wait_us(3);
    check_all_fired("two copies");
  endtask

  // 256 due in one microsecond, sharing level-0 slots with 8,192 due a revolution later
  task automatic phase_figure_256();
    logic [TICK_W-1:0] base;
    base = now_us + 300;
    for (int i = 0; i < 8192; i++) begin
      arm(2 * i + 1, base + 2048, $urandom_range(0, 999));
    end
    for (int i = 0; i < 256; i++) begin
      arm(2 * i, base, $urandom_range(0, 999));
    end
    max_late_ns = 0;
    wait_us(int'(base - now_us) + 5);
    check_all_fired("256 per microsecond");
    $display("256 due per microsecond: worst lateness %0d ns", max_late_ns);
    late_limit_ns = 40_000;
    wait_us(2100);
    check_all_fired("8192 next revolution");
    late_limit_ns = 1000;
  endtask

  // 8,192 expiring in one tick must all fire within 40 us
  task automatic phase_figure_8192();
    logic [TICK_W-1:0] base;
    base = now_us + 300;
    for (int i = 0; i < 8192; i++) begin
      arm(2 * i, base, $urandom_range(0, 999));
    end
    max_late_ns   = 0;
    late_limit_ns = 40_000;
    wait_us(int'(base - now_us) + 60);
    check_all_fired("8192 in one tick");
    $display("8192 due in one tick: worst lateness %0d ns", max_late_ns);
    late_limit_ns = 1000;
  endtask

  // Close barrier: both records of a connection are cancelled and the barrier is acknowledged once
  int acks_seen = 0;
  longint max_barrier_cycles = 0;

  always @(posedge clk) begin
    if (rst_n && barrier_ack) begin
      acks_seen++;
    end
  end

  task automatic barrier_close(input int conn);
    longint start;
    int acks_before;
    acks_before  = acks_seen;
    barrier.conn = conn_id_t'(conn);
    barrier.inc  = conn_inc[conn];
    barrier_valid <= 1'b1;
    start = cycle;
    @(posedge clk);
    barrier_valid <= 1'b0;
    model[2*conn].armed = 1'b0;
    model[2*conn].barred = 1'b1;
    model[2*conn+1].armed = 1'b0;
    model[2*conn+1].barred = 1'b1;
    while (acks_seen == acks_before) begin
      @(posedge clk);
      if (cycle - start > BARRIER_BOUND) begin
        fail($sformatf(
             "barrier of connection %0d not acknowledged within %0d cycles", conn, BARRIER_BOUND));
      end
    end
    if (cycle - start > max_barrier_cycles) begin
      max_barrier_cycles = cycle - start;
    end
    conn_inc[conn] = conn_inc[conn] + 1'b1;
  endtask

  // One barrier at a time, as bmj_conn issues them, each acknowledged within the bound
  task automatic phase_barrier();
    int acks_before;
    for (int c = 0; c < 16; c++) begin
      arm(2 * (6000 + c), now_us + 200, 0);
      arm(2 * (6000 + c) + 1, now_us + 150, 0);
    end
    wait_us(20);
    acks_before = acks_seen;
    for (int c = 0; c < 16; c++) begin
      barrier_close(6000 + c);
    end
    if (acks_seen - acks_before != 16) begin
      fail($sformatf("%0d barrier acknowledgements for 16 barriers", acks_seen - acks_before));
    end
    wait_us(250);
    for (int c = 0; c < 16; c++) begin
      model[2*(6000+c)].barred   = 1'b0;
      model[2*(6000+c)+1].barred = 1'b0;
    end
  endtask

  // Barriers that find a copy already handed to the release stage, first
  // waiting in its bin and then in the output FIFO behind a stalled
  // consumer. Neither copy may fire.
  task automatic phase_barrier_waiting();
    localparam int CONN = 7200;
    logic [TICK_W-1:0] deadline;
    deadline = now_us + 3;
    arm(2 * CONN, deadline, 900);
    while (dut.u_wheel.u_scan.walk_next_r != deadline + 1) begin
      @(posedge clk);
    end
    barrier_close(CONN);
    wait_us(5);

    deadline = now_us + 3;
    arm(2 * CONN + 1, deadline, 0);
    wait_us(2);
    exp_ready = 1'b0;
    while (!exp_valid) begin
      @(posedge clk);
    end
    if (exp.conn != conn_id_t'(CONN)) begin
      fail("the stalled expiry is not the barred connection's");
    end
    barrier_close(CONN);
    repeat (20) @(posedge clk);
    exp_ready = 1'b1;
    wait_us(3);
    model[2*CONN].barred   = 1'b0;
    model[2*CONN+1].barred = 1'b0;
  endtask

  // Receive events at 148.8 Mpps on 1,024 connections: each rearms its
  // retransmission timer and arms or cancels its delayed ACK in turn. Events
  // come in bursts of 32 from the receive FIFO, one command per cycle, and
  // average one per 3.2 cycles, while 256 records per microsecond expire.
  task automatic phase_command_storm();
    localparam int STORM_CONN = 1024;
    localparam int EXPIRY_REC = 2 * STORM_CONN;
    localparam int STORM_US = 50;
    logic [TICK_W-1:0] base;
    bit delack_armed[STORM_CONN];
    int events = 0;
    int commands_before;
    base = now_us + 100;
    for (int i = 0; i < 256 * STORM_US; i++) begin
      arm(EXPIRY_REC + i, base + TICK_W'(i / 256), $urandom_range(0, 999));
    end
    wait_us(int'(base - now_us) - 2);
    max_late_ns = 0;
    max_file_cycles = 0;
    max_file_cycles_walk = 0;
    file_over_bound = 0;
    commands_before = filed_commands;
    check_superseded = 1'b1;
    max_barrier_cycles = 0;

    // Close barriers during the load, on connections with timers in every level
    for (int c = 0; c < 16; c++) begin
      arm(2 * (7100 + c), now_us + TICK_W'(c < 8 ? 1500 : 3_000_000 * (c - 7)), 0);
      arm(2 * (7100 + c) + 1, now_us + 40, 0);
    end
    fork
      for (int c = 0; c < 16; c++) begin
        repeat ($urandom_range(200, 2500)) @(posedge clk);
        barrier_close(7100 + c);
      end
    join_none
    while (now_us != base + STORM_US) begin
      longint burst_start;
      burst_start = cycle;
      for (int e = 0; e < 32; e++) begin
        int conn;
        int rto_us;
        conn   = $urandom_range(0, STORM_CONN - 1);
        rto_us = conn[0] ? $urandom_range(4500, 6000) : $urandom_range(1000, 1900);
        arm(2 * conn, now_us + TICK_W'(rto_us), $urandom_range(0, 999));
        if (delack_armed[conn]) begin
          cancel(2 * conn + 1);
        end else begin
          arm(2 * conn + 1, now_us + TICK_W'($urandom_range(4, 9)), $urandom_range(0, 999));
        end
        delack_armed[conn] = !delack_armed[conn];
        events++;
      end
      // 32 events every 102.4 cycles on average
      while (cycle - burst_start < ((events % 5 == 0) ? 103 : 102)) begin
        @(posedge clk);
      end
    end
    wait_us(6200);
    check_all_fired("command storm");
    for (int c = 0; c < 16; c++) begin
      if (!model[2*(7100+c)].barred) begin
        fail("barrier under load did not complete");
      end
      model[2*(7100+c)].barred   = 1'b0;
      model[2*(7100+c)+1].barred = 1'b0;
    end
    check_superseded = 1'b0;
    $display("command storm: %0d events, %0d commands filed, worst %0d cycles against %0d", events,
             filed_commands - commands_before, max_file_cycles, FILE_BOUND);
    $display("command storm: worst %0d cycles for records in the walk window, %0d over bound",
             max_file_cycles_walk, file_over_bound);
    $display("command storm: worst lateness %0d ns, %0d fired on a superseded deadline",
             max_late_ns, superseded_fires);
    $display("command storm: 16 barriers, worst %0d cycles to acknowledgement", max_barrier_cycles);
    if (file_over_bound != 0) begin
      fail($sformatf("%0d commands filed later than their bound", file_over_bound));
    end
    if (superseded_fires != 0) begin
      fail($sformatf("%0d expiries on superseded deadlines", superseded_fires));
    end
  endtask

  // Barrier cancel of a keepalive parked in level 2, then the ID reused with a 1 s arm.
  // The slot lookups follow copies of the wheel's head and next-link RAMs
  // kept from their write ports, so they run the same on the macro models.
  logic [2*(REC_W_TB+1):0] head_copy[8192];
  logic [REC_W_TB:0] next_copy[N_REC];

  always @(posedge clk) begin
    if (dut.u_wheel.u_ram.i_head_wr_en) begin
      head_copy[dut.u_wheel.u_ram.i_head_wr_addr] <= dut.u_wheel.u_ram.i_head_wr_data;
    end
    if (dut.u_wheel.u_ram.i_next_wr_en) begin
      next_copy[dut.u_wheel.u_ram.i_next_wr_addr] <= dut.u_wheel.u_ram.i_next_wr_data;
    end
  end

  function automatic bit slot_holds(input logic [12:0] haddr, input int rec);
    for (int l = 0; l < 2; l++) begin
      logic [REC_W_TB:0] link;
      link = head_copy[haddr][1+(REC_W_TB+1)*l+:REC_W_TB+1];
      for (int step = 0; step < N_REC && link[REC_W_TB]; step++) begin
        if (int'(link[REC_W_TB-1:0]) == rec) begin
          return 1'b1;
        end
        link = next_copy[link[REC_W_TB-1:0]];
      end
    end
    return 1'b0;
  endfunction

  task automatic phase_barrier_parked();
    localparam int CONN = 7000;
    localparam int KEEPALIVE_US = 1_800_000_000;
    logic [TICK_W-1:0] deadline;
    logic [12:0] haddr;
    longint previous_worst;
    deadline = now_us + TICK_W'(KEEPALIVE_US);
    haddr = {3'b110, deadline[31:22]};
    arm(2 * CONN, deadline, 0);
    wait_us(5);
    if (!slot_holds(haddr, 2 * CONN)) begin
      fail("keepalive record not filed in its level-2 slot");
    end
    previous_worst = max_barrier_cycles;
    max_barrier_cycles = 0;
    barrier_close(CONN);
    $display("barrier of a record parked in level 2: acknowledged after %0d cycles",
             max_barrier_cycles);
    if (slot_holds(haddr, 2 * CONN)) begin
      fail("barrier left the keepalive record in its level-2 slot");
    end
    if (previous_worst > max_barrier_cycles) begin
      max_barrier_cycles = previous_worst;
    end
    model[2*CONN].barred = 1'b0;
    model[2*CONN+1].barred = 1'b0;

    // Reused ID: SYN retry of 1 s, checked for lateness at full speed
    deadline = now_us + 1_000_000;
    arm(2 * CONN, deadline, 250);
    repeat (8) @(posedge clk);
    if (slot_holds(haddr, 2 * CONN)) begin
      fail("reused ID's record found in the old level-2 slot");
    end
    check_late = 1'b0;
    step_ps = 200_000;
    while (now_us - deadline >= 32'h8000_0000 && deadline - now_us > 200) begin
      @(posedge clk);
    end
    step_ps = PS_PER_CYCLE;
    check_late = 1'b1;
    wait_us(int'(deadline - now_us) + 3);
    if (!model[2*CONN].fired) begin
      fail("reused ID's 1 s arm did not fire");
    end
  endtask

  // Records that a cascade files again in level 0 count once in o_used, which
  // reads 0 once they have fired after a reset
  task automatic phase_used_after_cascade();
    wait_us(5);
    check_all_fired("before the cascade count");
    if (dut.o_used != 0) begin
      fail($sformatf("o_used reads %0d with nothing armed after a reset", dut.o_used));
    end
    for (int i = 0; i < 10; i++) begin
      arm(14400 + i, now_us + TICK_W'(10_000 + i), $urandom_range(0, 999));
    end
    check_late = 1'b0;
    step_ps = 200_000;
    wait_us(9_900);
    step_ps = PS_PER_CYCLE;
    wait_us(150);
    check_late = 1'b1;
    check_all_fired("after a cascade");
    repeat (20) @(posedge clk);
    if (dut.o_used != 0) begin
      fail($sformatf("o_used reads %0d after every record re-filed by a cascade fired", dut.o_used
           ));
    end
  endtask

  // A jump of 2,000 s with nothing armed: the walk and the release stage move
  // to the count at once, and arms made after the jump fire on time
  task automatic phase_jump_empty();
    longint start;
    wait_us(5);
    check_all_fired("before the empty jump");
    jump_time(64'd2_000_000_000_000_000);
    start = cycle;
    repeat (80) @(posedge clk);
    while (int'(now_us - dut.u_wheel.u_scan.walk_next_r) > 1 || dut.u_release.rel_tick_r != now_us) begin
      @(posedge clk);
      if (cycle - start > 1000) begin
        fail($sformatf(
             "the walk (%0d) and the release stage (%0d) did not reach the count %0d after an empty jump",
             dut.u_wheel.u_scan.walk_next_r,
             dut.u_release.rel_tick_r,
             now_us
             ));
      end
    end
    $display("jump of 2,000 s with the wheel empty: the walk reached the count after %0d cycles",
             cycle - start);
    for (int i = 0; i < 20; i++) begin
      arm(14000 + i, now_us + TICK_W'($urandom_range(2, 3000)), $urandom_range(0, 999));
    end
    wait_us(3005);
    check_all_fired("after the empty jump");
  endtask

  // A jump of 1 s with records armed in every level: those due within the
  // jump fire as the walk reaches them, none early, and the rest stay armed
  task automatic phase_jump_armed();
    longint start;
    logic [TICK_W-1:0] first_us;
    for (int i = 0; i < 40; i++) begin
      arm(14100 + i, now_us + TICK_W'($urandom_range(10, 900_000)), $urandom_range(0, 999));
      arm(14200 + i, now_us + TICK_W'($urandom_range(1_100_000, 3_000_000)), $urandom_range(0, 999
          ));
    end
    for (int i = 0; i < 10; i++) begin
      arm(14300 + i, now_us + TICK_W'($urandom_range(990_000, 1_010_000)), $urandom_range(0, 999));
    end
    check_late = 1'b0;
    first_us   = now_us;
    jump_time(64'd1_000_000_000_000);
    start = cycle;
    repeat (80) @(posedge clk);
    if (now_us - first_us < 1_000_000) begin
      fail("the count did not follow a 1 s jump within 80 cycles");
    end
    while (int'(now_us - dut.u_wheel.u_scan.walk_next_r) > 1) begin
      @(posedge clk);
      if (cycle - start > 2_000_000) begin
        fail($sformatf(
             "the walk at %0d did not reach the count %0d", dut.u_wheel.u_scan.walk_next_r, now_us
             ));
      end
    end
    $display("jump of 1 s with 90 records armed: the walk reached the count after %0d cycles",
             cycle - start);
    wait_us(3);
    check_all_fired("after a 1 s jump");
    check_late = 1'b1;
    wait_us(20_000);
    check_all_fired("20 ms after a 1 s jump");
  endtask

  // Deadlines in levels 1 and 2, with the time input running at 0.5 us a
  // cycle, below the 1 us at which the count leaves its tracking mode
  task automatic phase_long_range();
    check_late = 1'b0;
    step_ps = 500_000;
    for (int i = 0; i < 200; i++) begin
      arm(12000 + i, now_us + TICK_W'($urandom_range(3000, 4_400_000)), $urandom_range(0, 999));
    end
    wait_us(4_500_000);
    check_all_fired("long range");
    step_ps = PS_PER_CYCLE;
    check_late = 1'b1;
  endtask

  // Tile scenario for the macro build: every bank and lane of each tiled RAM
  // written and read, with the expiries checked as in the other phases
  bit check_tiles = 1'b0;

`ifdef BMJ_RAM_MACROS
  bind fakeregfile_128x64 tb_tile_cover #(
      .ADDR_W(7),
      .WIDTH (64)
  ) u_tile_cover (
      .i_clk    (wclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_mask(wmask_in)
  );

  bind fakeregfile_64x64 tb_tile_cover #(
      .ADDR_W(6),
      .WIDTH (64)
  ) u_tile_cover (
      .i_clk    (wclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_mask(wmask_in)
  );

  bind fakeregfile_32x46 tb_tile_cover #(
      .ADDR_W(5),
      .WIDTH (46)
  ) u_tile_cover (
      .i_clk    (wclk),
      .i_rd_en  (ren_in),
      .i_rd_addr(raddr_in),
      .i_wr_en  (wen_in),
      .i_wr_addr(waddr_in),
      .i_wr_mask(wmask_in)
  );

  bind bmj_ram_1r1w tb_ram_port_cover #(
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_port_cover (
      .i_clk    (i_clk),
      .i_wr_en  (i_wr_en),
      .i_wr_addr(i_wr_addr),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(i_rd_addr)
  );

  function automatic bit masked_seen(input string ram);
    foreach (tb_tile_cover_pkg::tiles[i]) begin
      if (tb_tile_cover_pkg::tiles[i].ram == {"tb_timer.dut.", ram} &&
          tb_tile_cover_pkg::tiles[i].masked_collision) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int tile_gaps();
    // Slot heads past level 2 (addresses 7,168 and up) are never used
    tb_tile_cover_pkg::read_exempt_from["tb_timer.dut.u_wheel.u_ram.u_head_ram"] = 28;
    return tb_tile_cover_pkg::check();
  endfunction
`else
  function automatic bit masked_seen(input string ram);
    return 1'b0;
  endfunction

  function automatic int tile_gaps();
    $display("tile coverage needs the macro build (BMJ_RAM_MACROS)");
    return 1;
  endfunction
`endif

  // Every record armed in order, about 128 due per microsecond. The second
  // record of a connection is due up to 3 us after the first, so that some
  // pops meet the link write of their sibling's entry.
  task automatic tiles_every_record();
    logic [TICK_W-1:0] base;
    base = now_us + 40;
    for (int rec = 0; rec < N_REC; rec++) begin
      arm(rec, base + TICK_W'(rec / 128 + rec % 2 * $urandom_range(0, 3)), $urandom_range(0, 999));
    end
    wait_us(int'(base - now_us) + N_REC / 128 + 8);
    check_all_fired("every record");
  endtask

  // Random arms, rearms and cancels over the whole record range
  task automatic tiles_random();
    for (int i = 0; i < 3000; i++) begin
      int rec;
      int action;
      rec = $urandom_range(0, N_REC - 1);
      action = $urandom_range(0, 9);
      if (action < 6) begin
        arm(rec, now_us + TICK_W'($urandom_range(1, 120)), $urandom_range(0, 999));
      end else if (action < 8) begin
        cancel(rec);
      end else begin
        arm(rec, now_us + TICK_W'($urandom_range(0, 2)), $urandom_range(0, 999));
      end
      repeat ($urandom_range(0, 6)) @(posedge clk);
    end
    wait_us(125);
    check_all_fired("random over every record");
  endtask

  // Level-1 deadlines cascaded into level 0 and fired, with the whole of
  // level 0 walked, at a fast time input
  task automatic tiles_cascade();
    logic [TICK_W-1:0] deadline[64];
    int level1 = 0;
    for (int i = 0; i < 64; i++) begin
      deadline[i] = now_us + TICK_W'($urandom_range(2100, 4000));
      arm(9000 + i, deadline[i], $urandom_range(0, 999));
    end
    repeat (200) @(posedge clk);
    for (int i = 0; i < 64; i++) begin
      level1 += int'(slot_holds({2'b10, deadline[i][21:11]}, 9000 + i));
    end
    $display("tiles: %0d of 64 records filed in level 1", level1);
    if (level1 == 0) begin
      fail("no record filed in level 1 for the cascade");
    end
    check_late = 1'b0;
    step_ps = 200_000;
    wait_us(4200);
    step_ps = PS_PER_CYCLE;
    wait_us(5);
    check_late = 1'b1;
    check_all_fired("cascade");
  endtask

  // One arm into each eighth of level 1, each then rearmed to fire soon
  task automatic tiles_level1();
    for (int k = 0; k < 8; k++) begin
      logic [TICK_W-1:0] deadline;
      deadline = {now_us[31:22], 3'(k), 19'h40000};
      if (deadline - now_us >= 32'h8000_0000) begin
        deadline += 32'h40_0000;
      end
      arm(9100 + k, deadline, 0);
    end
    wait_us(2);
    for (int k = 0; k < 8; k++) begin
      arm(9100 + k, now_us + TICK_W'(5 + k), $urandom_range(0, 999));
    end
    wait_us(20);
    check_all_fired("level 1");
  endtask

  // Level-2 slots of both halves of the count that the count can reach,
  // each rearmed to fire soon
  task automatic tiles_level2();
    for (int k = 0; k < 2; k++) begin
      arm(9200 + k, now_us + 32'h0080_0000 + TICK_W'(k) * 32'h4000_0000, 0);
    end
    wait_us(2);
    for (int k = 0; k < 2; k++) begin
      arm(9200 + k, now_us + TICK_W'(4 + k), $urandom_range(0, 999));
    end
    wait_us(10);
    check_all_fired("level 2");
  endtask

  // A level-2 slot cascaded into level 1 as the walk starts the last
  // revolution of the level-2 slot before it, then rearmed and cancelled
  task automatic tiles_level2_cascade();
    logic [TICK_W-1:0] deadline[8];
    jump_time(longint'(32'h40_0000 - {10'd0, now_us[21:0]} - 2448) * 1_000_000);
    repeat (200) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      deadline[i] = now_us + 32'h40_0000 + TICK_W'(1000 + 10 * i);
      arm(9300 + i, deadline[i], 0);
    end
    repeat (200) @(posedge clk);
    for (int i = 0; i < 8; i++) begin
      if (!slot_holds({3'b110, deadline[i][31:22]}, 9300 + i)) begin
        fail($sformatf("record %0d not filed in level 2", 9300 + i));
      end
    end
    check_late = 1'b0;
    step_ps = 200_000;
    wait_us(600);
    step_ps = PS_PER_CYCLE;
    check_late = 1'b1;
    for (int i = 0; i < 8; i++) begin
      if (!slot_holds({2'b10, deadline[i][21:11]}, 9300 + i)) begin
        fail($sformatf("record %0d not cascaded from level 2 into level 1", 9300 + i));
      end
    end
    for (int i = 0; i < 4; i++) begin
      arm(9300 + i, now_us + TICK_W'(3 + i), $urandom_range(0, 999));
      cancel(9304 + i);
    end
    wait_us(10);
    check_all_fired("level 2 cascade");
  endtask

  // A second copy in the release stage, with more records linked behind it in
  // its bin, for an even and an odd record
  task automatic tiles_second_copy();
    logic [TICK_W-1:0] tick;
    for (int round = 0; round < 4; round++) begin
      int rec;
      rec = 9400 + round;
      wait_us(1);
      tick = now_us;
      while (dut.u_wheel.u_scan.walk_next_r != tick + 2) begin
        @(posedge clk);
      end
      arm(rec, tick + 2, 999);
      wait_us(1);
      while (dut.u_wheel.u_scan.walk_next_r != tick + 3) begin
        @(posedge clk);
      end
      arm(rec, tick + 2, 990);
      repeat (30) @(posedge clk);
      for (int i = 0; i < 6; i++) begin
        arm(9410 + 8 * round + i, tick + 2, 990);
      end
      wait_us(4);
    end
    check_all_fired("second copy");
  endtask

  // Barriers on the connection whose record the release stage pops, while a
  // bin of 256 records drains, so that the barrier write meets the next pop's
  // read of the same barrier word
  task automatic tiles_barriers();
    for (int round = 0; round < 4 && !masked_seen("u_release.u_out.u_bar_ram"); round++) begin
      int first_conn;
      first_conn = 5000 + 128 * round;
      for (int i = 0; i < 256; i++) begin
        arm(2 * first_conn + i, now_us + 4, 500);
      end
      for (int b = 0; b < 8; b++) begin
        int conn;
        do begin
          @(posedge clk);
          conn = int'(dut.u_release.pop_rec) / 4;
        end while (!(dut.u_release.pop_valid && conn >= first_conn && conn < first_conn + 128));
        barrier_close(conn);
      end
      wait_us(4);
      check_all_fired("barriers while popping");
      for (int c = first_conn; c < first_conn + 128; c++) begin
        model[2*c].barred   = 1'b0;
        model[2*c+1].barred = 1'b0;
      end
    end
  endtask

  // One bin of first records due at the start of a tick, and their siblings
  // armed in reverse order into a bin 1 to 3 ticks later, whose walk runs
  // while the first bin is popped. The two orders cross, so an append behind
  // a sibling meets the pop of its partner.
  task automatic tiles_sibling_links();
    for (int round = 0; round < 8 && !masked_seen("u_release.u_next_ram"); round++) begin
      logic [TICK_W-1:0] due;
      int first;
      first = 13100 + 256 * round;
      due   = now_us + 6;
      for (int conn = 0; conn < 128; conn++) begin
        arm(first + 2 * conn, due, 0);
      end
      for (int conn = 127; conn >= 0; conn--) begin
        arm(first + 2 * conn + 1, due + TICK_W'(1 + round % 3), 100 * round);
      end
      wait_us(10);
      check_all_fired("sibling links");
    end
  endtask

  // Arms on one half of a mark RAM word while the walk flips the marks of the
  // other half, spread through a slot of 288 records
  task automatic tiles_marks();
    for (int round = 0; round < 4 && !masked_seen("u_wheel.u_ram.u_mark_ram"); round++) begin
      int word;
      logic [TICK_W-1:0] due;
      word = 11008 + 64 * round;
      due  = now_us + 6;
      for (int i = 0; i < 32; i++) begin
        arm(word + i, due, $urandom_range(0, 999));
        for (int j = 0; j < 8; j++) begin
          arm(12000 + 256 * round + 8 * i + j, due, $urandom_range(0, 999));
        end
      end
      while (!dut.u_wheel.walk_got) begin
        @(posedge clk);
      end
      for (int i = 0; i < 320; i++) begin
        arm(word + 32 + i % 32, now_us + 50, $urandom_range(0, 999));
      end
      wait_us(55);
      check_all_fired("marks");
    end
  endtask

  task automatic phase_tiles();
    tiles_every_record();
    tiles_random();
    tiles_barriers();
    tiles_marks();
    tiles_sibling_links();
    tiles_second_copy();
    tiles_cascade();
    tiles_level1();
    tiles_level2();

    // The two upper level-2 quarters after a reset and an empty jump of 2^31 us
    do_reset();
    jump_time(64'd2_147_483_648_000_000);
    repeat (200) @(posedge clk);
    tiles_level2();
    tiles_level2_cascade();
    check_tiles = 1'b1;
  endtask

  task automatic phase_all();
    phase_random();
    phase_rearm_race();
    phase_two_copies();
    phase_head_wait();
    phase_figure_256();
    phase_figure_8192();
    phase_barrier();
    phase_barrier_waiting();
    phase_command_storm();
    phase_barrier_parked();

    // Reset in mid-traffic, then a command in the first cycle after the sweep
    for (int i = 0; i < 100; i++) begin
      arm(i, now_us + 5, 0);
    end
    do_reset();
    arm(3, now_us + 2, 500);
    wait_us(5);
    check_all_fired("after reset");

    phase_used_after_cascade();
    phase_jump_empty();
    phase_jump_armed();
    phase_long_range();
  endtask

  initial begin
    cmd = '0;
    barrier = '0;
    foreach (model[i]) begin
      model[i].gen = '0;
    end
    foreach (conn_inc[i]) begin
      conn_inc[i] = 8'(i * 7);
    end
    do_reset();
    if ($test$plusargs("tiles")) begin
      watchdog_cycles = 3_000_000;
      phase_tiles();
    end else begin
      phase_all();
    end

    if (check_tiles && tile_gaps() != 0) begin
      fail("tiled RAMs not fully exercised");
    end
    if (fired_total == 0) begin
      fail("nothing fired");
    end
    $display("fired %0d, stale %0d, worst barrier %0d cycles", fired_total, stale_total,
             max_barrier_cycles);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    while (cycle < watchdog_cycles) begin
      @(posedge clk);
    end
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $fatal(1, "watchdog");
  end

endmodule

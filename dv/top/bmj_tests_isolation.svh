// Completion rings kept apart: answers owed to an unread ring hold up no other queue pair

// Three queue pairs with 4-entry completion rings and RAW_QP = 1, and the host stops reading ring 1. Then either
// queue pair 0 posts 76 raw buffers, of which the 60 past the 16 posted are refused on ring 1, or queue pair 1
// submits 60 entries of the undefined opcode 0x0F. 20,000 cycles later an OFFLOAD on queue pair 2 must complete
// about as fast as one did with every ring read, and once ring 1 is read again every answer owed there must arrive
// exactly once. Queue pair 0 itself need not move while ring 1 is full, because its refused raw posts are answered
// there.
class test_cpl_isolation extends bmj_close_test;
  localparam int RAW_LIMIT = 16;
  localparam int RAW_POSTS = 76;
  localparam int BAD_ENTRIES = 60;
  localparam int OPCODE_UNDEFINED = 'h0F;
  localparam int HOLD_CYCLES = 20000;
  localparam int DRAIN_CYCLES = 40000;
  localparam int HELD_QP = 1;
  localparam int FREE_QP = 2;
  bit raw_case;
  int owed;

  function new(bmj_env env, string name, bit raw_case);
    super.new(env, name);
    this.raw_case = raw_case;
  endfunction

  function bmj_conn quiet_conn(int qp);
    bmj_conn c = env.new_conn(qp, 0, 1, 1);
    c.auto_run = 0;
    traffic(c, 0, 0);
    return c;
  endfunction

  function int answered(bmj_cmd list[$]);
    int n = 0;
    foreach (list[i]) if (list[i].done) n++;
    return n;
  endfunction

  // OFFLOAD from its submission to its CMD entry: a fault after bound cycles, and waited for up to patience cycles
  task offload_timed(bmj_conn c, longint bound, longint patience, string what, output longint took);
    longint start = cycle;
    took = -1;
    env.host.offload(c);
    while (!c.have_handle && cycle - start <= patience) begin
      env.wait_cycles(1);
      if (cycle - start == bound + 1)
        fault($sformatf({"%s: OFFLOAD on QP %0d submitted at cycle %0d has no CMD entry by cycle %0d (bound %0d cycles), ",
                         "with ring %0d holding %0d unread entries and %0d of its %0d answers still owed"}, what,
                        FREE_QP, start, cycle, bound, HELD_QP,
                        env.host.qps[HELD_QP].cq_written - env.host.qps[HELD_QP].cq_reaped,
                        owed - int'(env.host.qps[HELD_QP].cq_written), owed));
    end
    if (c.have_handle) took = cycle - start;
  endtask

  virtual task body();
    bmj_conn base, probe;
    bmj_conn list[$];
    bmj_cmd posts[$];
    bmj_cmd answers[$];
    bytes_t frames[$];
    bmj_qp held;
    longint baseline, stalled = -1, bound, start;
    int refused_seen = 0, bad_seen = 0, raw_seen = 0;
    env.max_cycles = 300000;
    env.host.n_qp_used = 3;
    env.host.raw_qp = HELD_QP;
    for (int i = 0; i < 3; i++) begin
      env.host.qps[i].sq_log = 5;
      env.host.qps[i].cq_log = 2;
    end
    env.bring_up();
    env.lite.write(REG_RAW_QP, HELD_QP);
    held = env.host.qps[HELD_QP];

    // an OFFLOAD with every ring read
    base = quiet_conn(FREE_QP);
    list.push_back(base);
    offload_timed(base, DRAIN_CYCLES, DRAIN_CYCLES, "baseline", baseline);
    if (!base.have_handle) tb_fail($sformatf("baseline OFFLOAD on QP %0d not completed in %0d cycles", FREE_QP, DRAIN_CYCLES));
    // The specification gives no OFFLOAD latency, only that a full ring stalls no other queue pair, so the bound
    // comes from the same command with every ring read. Four times that plus 2,000 cycles covers memory latency
    // draws of 20 to 200 cycles on each access and turns taken with the other queue pairs' entries.
    bound = 4 * baseline + 2000;
    tb_note($sformatf("baseline OFFLOAD on QP %0d completed in %0d cycles, bound %0d cycles", FREE_QP, baseline, bound));
    idle_wait();

    // ring 1 no longer read
    keep_entries(HELD_QP);
    held.reap = 0;
    if (raw_case) begin
      owed = RAW_POSTS - RAW_LIMIT;
      for (int i = 0; i < RAW_POSTS; i++) begin
        bmj_cmd k = env.host.raw_post(0, MAX_RX_FRAME, i < RAW_LIMIT ? ST_OK : ST_RING_FULL);
        if (i < RAW_LIMIT) posts.push_back(k);
        else answers.push_back(k);
      end
    end else begin
      owed = BAD_ENTRIES;
      for (int i = 0; i < BAD_ENTRIES; i++) begin
        bmj_cmd k = env.host.new_cmd(null, OPCODE_UNDEFINED, HELD_QP);
        k.exp_status = ST_BAD_OPCODE;
        answers.push_back(k);
        env.host.submit(HELD_QP, env.host.entry(OPCODE_UNDEFINED, 0, k.cookie));
      end
    end
    env.wait_cycles(HOLD_CYCLES);
    if (held.cq_written - held.cq_reaped != held.cq_size() - 1)
      fault($sformatf("ring %0d holds %0d entries %0d cycles after the %0d answers were due, expected it full at %0d",
                      HELD_QP, held.cq_written - held.cq_reaped, HOLD_CYCLES, owed, held.cq_size() - 1));

    // an OFFLOAD of a new tuple on queue pair 2 beside the full ring
    probe = quiet_conn(FREE_QP);
    list.push_back(probe);
    offload_timed(probe, bound, HOLD_CYCLES, "beside the full ring", stalled);
    if (stalled >= 0)
      tb_note($sformatf("OFFLOAD on QP %0d beside the full ring completed in %0d cycles (baseline %0d)", FREE_QP, stalled,
                        baseline));
    else
      tb_note($sformatf("OFFLOAD on QP %0d beside the full ring not completed in %0d cycles", FREE_QP, HOLD_CYCLES));

    // ring 1 read again: every answer owed there, once
    held.reap = 1;
    start = cycle;
    while (!probe.have_handle || answered(answers) < owed) begin
      env.wait_cycles(16);
      if (stalled < 0 && probe.have_handle) begin
        stalled = cycle - start;
        tb_note($sformatf("late OFFLOAD on QP %0d completed about %0d cycles after ring %0d is read again", FREE_QP, stalled,
                          HELD_QP));
      end
      if (cycle - start > DRAIN_CYCLES)
        tb_fail($sformatf("%0d cycles after ring %0d is read again: %0d of %0d answers there, OFFLOAD on QP %0d %0s",
                          DRAIN_CYCLES, HELD_QP, answered(answers), owed, FREE_QP,
                          probe.have_handle ? "completed" : "not completed"));
    end
    tb_note($sformatf("ring %0d answers all in %0d cycles after it is read again", HELD_QP, cycle - start));
    foreach (answers[i])
      if (answers[i].done_qp != HELD_QP || answers[i].status != answers[i].exp_status)
        tb_fail($sformatf("entry %0d of opcode 0x%02x answered on QP %0d with status 0x%02x, expected 0x%02x on QP %0d", i,
                          answers[i].opcode, answers[i].done_qp, answers[i].status, answers[i].exp_status, HELD_QP));
    foreach (posts[i])
      if (posts[i].done)
        tb_fail($sformatf("RAW_POST_RECV %0d, one of the %0d posted, completed with no exception frame received", i, RAW_LIMIT));

    // the posted raw buffers take exception frames in posting order
    if (raw_case) begin
      for (int i = 0; i < RAW_LIMIT; i++) begin
        frames.push_back(udp_frame(base, 100 + 37 * i));
        void'(inject(frames[i], 3));
        env.wait_cycles(300);
      end
      start = cycle;
      while (env.host.raw_rx_done < frames.size()) begin
        env.wait_cycles(16);
        if (cycle - start > DRAIN_CYCLES)
          tb_fail($sformatf("%0d of %0d exception frames delivered", env.host.raw_rx_done, frames.size()));
      end
      foreach (frames[i])
        if (env.host.raw_rx_completed[i] != posts[i]) tb_fail($sformatf("raw buffer %0d completed out of posting order", i));
      env.check_stat(STAT_RX_EXC, frames.size(), "raw receive completions");
      env.check_stat(STAT_RX_EXC_DROP, 0, "exception frames dropped");
    end

    // every entry of ring 1 since it stopped is one of these answers
    foreach (held.entries[i]) begin
      bytes_t e = held.entries[i];
      if (raw_case && e[0] == CQ_RAW_RECV && e[1] == ST_RING_FULL && env.host.le32(e, 4) == 0) refused_seen++;
      else if (raw_case && e[0] == CQ_RAW_RECV && e[1] == ST_OK) raw_seen++;
      else if (!raw_case && e[0] == CQ_CMD && e[1] == ST_BAD_OPCODE && e[2] == OPCODE_UNDEFINED) bad_seen++;
      else tb_fail($sformatf("ring %0d entry %0d is none of the answers owed: %s", HELD_QP, i, env.host.entry_hex(e)));
    end
    if (refused_seen + bad_seen != owed || raw_seen != (raw_case ? RAW_LIMIT : 0))
      tb_fail($sformatf("ring %0d holds %0d refusals, %0d BAD_OPCODE and %0d frames, expected %0d answers and %0d frames",
                        HELD_QP, refused_seen, bad_seen, raw_seen, owed, raw_case ? RAW_LIMIT : 0));
    tb_note($sformatf("ring %0d: %0d entries, each answer once", HELD_QP, held.entries.size()));

    close_all(list);
    env.final_checks(1);
    env.tshark_checks(0);
    report_faults();
  endtask
endclass

function automatic bmj_test isolation_test(bmj_env env, string name);
  case (name)
    "cpl_isolation_raw": begin
      test_cpl_isolation t = new(env, name, 1);
      return t;
    end
    "cpl_isolation_opcode": begin
      test_cpl_isolation t = new(env, name, 0);
      return t;
    end
    default: return null;
  endcase
endfunction

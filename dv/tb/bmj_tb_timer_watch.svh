// Timer records seen at bmj_timer's ports: every arm fires once, is replaced or is cancelled

// One arm of one record (protocol or delayed-ACK timer of a connection)
class bmj_timer_arm;
  int unsigned inc;
  int unsigned gen;
  int unsigned deadline_us;
  int unsigned armed_us;
  longint armed_cycle;
endclass

// Filled by the checker bound to bmj_timer, read by the environment at the end of a test. Keys are
// {context ID, record}, with record 0 the protocol timer and 1 the delayed-ACK timer.
class bmj_timer_watch;
  bmj_timer_arm pending[int];
  bmj_timer_arm stale[int][$];
  longint barred_until[longint];
  int unsigned now_us;
  bit now_valid;

  // A replaced or cancelled arm this close to its deadline may already sit in the release stage, which
  // the command cannot reach any more, so its expiry is still allowed once. The walk looks one tick ahead
  // and a command takes up to 128 cycles to file, so three ticks cover both.
  int unsigned release_window_us = 3;

  // Lateness bound at the expiry port while at most 256 expire in one microsecond, plus one tick of
  // rounding in the microsecond count
  int unsigned late_limit_us = 2;

  longint arms;
  longint cancels;
  longint replaced;
  longint fired;
  longint fired_stale;
  longint barriers;
  longint barrier_acks;
  int unsigned worst_late_us;
  longint recent_cycle[$];

  function int key(int unsigned conn, bit which);
    return int'(conn) * 2 + int'(which);
  endfunction

  function string rec_name(int k);
    return $sformatf("context %0d %s timer", k / 2, k % 2 ? "delayed-ACK" : "protocol");
  endfunction

  // Serial distance a - b in microseconds, negative when a is before b
  function int us_diff(int unsigned a, int unsigned b);
    return int'(a - b);
  endfunction

  function void clear();
    pending.delete();
    stale.delete();
    barred_until.delete();
    recent_cycle.delete();
    now_valid = 0;
  endfunction

  function void tick_time(int unsigned us);
    now_us = us;
    now_valid = 1;
  endfunction

  // A replaced arm that may still be in the release stage stays expected, once
  function void retire(int k, string why);
    bmj_timer_arm a;
    if (!pending.exists(k)) return;
    a = pending[k];
    pending.delete(k);
    if (us_diff(a.deadline_us, now_us) <= int'(release_window_us)) stale[k].push_back(a);
  endfunction

  function void arm(int unsigned conn, bit which, int unsigned inc, int unsigned gen, int unsigned deadline_us);
    int k = key(conn, which);
    bmj_timer_arm a = new();
    if (pending.exists(k)) replaced++;
    retire(k, "replaced");
    a.inc = inc;
    a.gen = gen;
    a.deadline_us = deadline_us;
    a.armed_us = now_us;
    a.armed_cycle = cycle;
    pending[k] = a;
    arms++;
  endfunction

  function void cancel(int unsigned conn, bit which);
    int k = key(conn, which);
    if (pending.exists(k)) cancels++;
    retire(k, "cancelled");
  endfunction

  // Both records of a connection are cancelled by its close barrier, and nothing of that incarnation
  // may fire after the request
  function void barrier(int unsigned conn, int unsigned inc);
    barriers++;
    for (int w = 0; w < 2; w++) begin
      int k = key(conn, w[0]);
      if (pending.exists(k) && pending[k].inc == inc) begin
        pending.delete(k);
        cancels++;
      end
      if (stale.exists(k))
        for (int i = stale[k].size() - 1; i >= 0; i--) if (stale[k][i].inc == inc) stale[k].delete(i);
    end
    barred_until[(longint'(conn) << 8) | inc] = cycle;
  endfunction

  function void barrier_ack();
    barrier_acks++;
  endfunction

  function void expiry(int unsigned conn, bit which, int unsigned inc, int unsigned gen, int unsigned deadline_us);
    int k = key(conn, which);
    bmj_timer_arm a = null;
    int late;
    if (barred_until.exists((longint'(conn) << 8) | inc) &&
        !(pending.exists(k) && pending[k].inc == inc && pending[k].armed_cycle > barred_until[(longint'(conn) << 8) | inc]))
      tb_fail($sformatf("%s (incarnation %0d) fired after its close barrier", rec_name(k), inc));
    if (pending.exists(k) && pending[k].inc == inc && pending[k].gen == gen && pending[k].deadline_us == deadline_us) begin
      a = pending[k];
      pending.delete(k);
      fired++;
    end else if (stale.exists(k)) begin
      foreach (stale[k][i])
        if (stale[k][i].inc == inc && stale[k][i].gen == gen && stale[k][i].deadline_us == deadline_us) begin
          a = stale[k][i];
          stale[k].delete(i);
          fired_stale++;
          break;
        end
    end
    if (a == null)
      tb_fail($sformatf("%s fired with incarnation %0d, generation %0d and deadline %0d us, which no outstanding arm has (now %0d us)",
                        rec_name(k), inc, gen, deadline_us, now_us));
    if (us_diff(now_us, deadline_us) < 0)
      tb_fail($sformatf("%s fired at %0d us, before its deadline %0d us", rec_name(k), now_us, deadline_us));

    // A deadline already past when armed counts its lateness from the arm
    late = us_diff(now_us, deadline_us);
    if (us_diff(now_us, a.armed_us) < late) late = us_diff(now_us, a.armed_us);
    while (recent_cycle.size() > 0 && recent_cycle[0] + 480 < cycle) void'(recent_cycle.pop_front());
    recent_cycle.push_back(cycle);
    if (late > int'(worst_late_us)) worst_late_us = late;
    if (late > int'(late_limit_us) && recent_cycle.size() <= 256)
      tb_fail($sformatf("%s fired %0d us after its deadline %0d us", rec_name(k), late, deadline_us));
  endfunction

  // End of a test: no arm may be left that is past its deadline by more than the lateness bound
  function void final_check();
    int missing = 0;
    string first;
    foreach (pending[k])
      if (us_diff(now_us, pending[k].deadline_us) > int'(late_limit_us) + 1) begin
        if (missing == 0)
          first = $sformatf("%s, deadline %0d us, armed at cycle %0d", rec_name(k), pending[k].deadline_us,
                            pending[k].armed_cycle);
        missing++;
      end
    tb_note($sformatf({"timer records: %0d arms, %0d replaced, %0d cancelled, %0d fired, %0d fired from the release stage ",
                       "after a newer command, %0d barriers (%0d acknowledged), worst lateness %0d us, %0d still armed"},
                      arms, replaced, cancels, fired, fired_stale, barriers, barrier_acks, worst_late_us, pending.num()));
    if (missing > 0) tb_fail($sformatf("%0d armed timers past their deadline never fired, first %s", missing, first));
  endfunction
endclass

bmj_timer_watch timer_watch;

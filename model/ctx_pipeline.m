-- Context pipeline of bmj_ctx, cycle by cycle
--
-- We model stages A, R1, R2, F, X1, X2 and W for two connections, with the
-- four banks cut down to one counter each. Every event that runs a compute
-- adds one to each bank that compute owns, from the value it read, so a
-- stale read shows up as a value behind the architectural copy, which is
-- updated at W in event order. Ports: a receive FIFO of two entries, timer,
-- TX and host heads, with arrivals, checksum squash and queue space chosen
-- freely every cycle. Receive events may also carry no connection.
--
-- Results. The model as written (hold while the connection is in R1 or R2,
-- forwarding from W and the two write-back cycles before it, per bank with
-- its write enable) passes every invariant and the drain property. The
-- variants below each fail, and their traces are the directed cases of the
-- bmj_ctx testbench:
--   HOLD_DEPTH 1 (hold only on R1): an event two cycles behind another of
--     its connection reads without the first one's write.
--   FWD_DEPTH 2 (no forward from the older write-back cycle): events five
--     cycles apart read the RAM in the cycle it is written and miss it.
--   FWD_GATE_SQUASH false (forward a squashed write): the next event sees
--     a value the RAM never gets.
--   FWD_PER_BANK false (forward the whole word when any bank is written):
--     a TX event followed by a timer event of the same connection takes the
--     template from the TX event, which never computed it.
-- Decisions: the RAM write of W is invisible to a read in the same cycle
-- (old data), so the write-back registers hold the last two cycles' writes.
-- A squashed event forwards nothing. Events without a connection skip the
-- hold and never write. Only the head of a port can issue, so a held event
-- is never overtaken from its own port.
--
-- Not modelled: fairness between ports over long runs (the receive port can
-- keep the others waiting while receive events arrive every cycle, which the
-- wire rate rules out), per-field forwarding inside a compute, and banks
-- wider than one counter.

const
  NCONN: 2;
  VMOD: 4;
  HOLD_DEPTH: 2;
  FWD_DEPTH: 3;
  FWD_GATE_SQUASH: true;
  FWD_PER_BANK: true;

type
  conn_t: scalarset(NCONN);
  val_t: 0..VMOD-1;
  bank_t: enum { TMPL, RXS, CONG, TXS };
  kind_t: enum { K_RX, K_TMR, K_TX, K_HOST };
  compute_t: enum { RXC, TXC };
  port_t: enum { P_TMR, P_TX, P_HOST };
  arrival_t: 0..2;

  event_t: record
    valid: boolean;
    has_conn: boolean;
    conn: conn_t;
    kind: kind_t;
  end;

  stage_t: record
    ev: event_t;
    val: array [bank_t] of val_t;
    we: array [bank_t] of boolean;
  end;

  wb_t: record
    valid: boolean;
    conn: conn_t;
    we: array [bank_t] of boolean;
    val: array [bank_t] of val_t;
  end;

var
  ram: array [bank_t] of array [conn_t] of val_t;
  arch: array [bank_t] of array [conn_t] of val_t;
  rx_fifo: array [0..1] of event_t;
  head: array [port_t] of event_t;
  rr_host_next: boolean;
  r1: stage_t;
  r2: stage_t;
  f: stage_t;
  x1: stage_t;
  x2: stage_t;
  w: stage_t;
  wb1: wb_t;
  wb2: wb_t;

function owner(b: bank_t): compute_t;
begin
  if b = TXS then return TXC; else return RXC; endif;
end;

-- Which banks an event of each kind writes
function writes(k: kind_t; b: bank_t): boolean;
begin
  switch k
  case K_RX: return b = RXS | b = CONG | b = TXS;
  case K_TMR: return b = RXS | b = CONG;
  case K_TX: return b = TXS;
  case K_HOST: return true;
  endswitch;
end;

function same(a: event_t; b: event_t): boolean;
begin
  return a.valid & a.has_conn & b.valid & b.has_conn & a.conn = b.conn;
end;

function conflict(e: event_t): boolean;
begin
  if !e.valid | !e.has_conn then return false; endif;
  if same(e, r1.ev) then return true; endif;
  if HOLD_DEPTH >= 2 & same(e, r2.ev) then return true; endif;
  return false;
end;

procedure clear_event(var e: event_t);
begin
  e.valid := false;
  e.has_conn := false;
  undefine e.conn;
  undefine e.kind;
end;

procedure clear_stage(var s: stage_t);
begin
  clear_event(s.ev);
  for b: bank_t do
    undefine s.val[b];
    s.we[b] := false;
  endfor;
end;

procedure clear_wb(var s: wb_t);
begin
  s.valid := false;
  undefine s.conn;
  for b: bank_t do
    s.we[b] := false;
    undefine s.val[b];
  endfor;
end;

procedure make_event(var e: event_t; a: arrival_t; c: conn_t; k: kind_t);
begin
  clear_event(e);
  if a != 0 then
    e.valid := true;
    e.kind := k;
    e.has_conn := (a = 1);
    if a = 1 then e.conn := c; endif;
  endif;
end;

-- One clock. rx_a and the heads' arrivals: 0 none, 1 with connection,
-- 2 without (receive only)
procedure clock(rx_a: arrival_t; rx_c: conn_t; tmr_a: arrival_t; tmr_c: conn_t;
                tx_a: arrival_t; tx_c: conn_t; host_a: arrival_t; host_c: conn_t;
                squash: boolean; queues_ok: boolean);
var
  issue: event_t;
  fwd: stage_t;
  nxt_r2: stage_t;
  wr: wb_t;
  take_rx: boolean;
  take: array [port_t] of boolean;
  tx_ok: boolean;
  host_ok: boolean;
  drop: boolean;
begin
  -- forward at F, from the writes that its read could not see
  fwd := f;
  if f.ev.valid & f.ev.has_conn then
    for b: bank_t do
      drop := w.ev.valid & w.ev.kind = K_RX & squash;
      if FWD_GATE_SQUASH = false then drop := false; endif;
      if FWD_DEPTH >= 3 & wb2.valid & wb2.conn = f.ev.conn &
         (wb2.we[b] | !FWD_PER_BANK) then
        fwd.val[b] := wb2.val[b];
      endif;
      if wb1.valid & wb1.conn = f.ev.conn & (wb1.we[b] | !FWD_PER_BANK) then
        fwd.val[b] := wb1.val[b];
      endif;
      if same(w.ev, f.ev) & !drop & (w.we[b] | !FWD_PER_BANK) then
        fwd.val[b] := w.val[b];
      endif;
    endfor;
  endif;

  -- RAM read of R1, which sees writes of earlier cycles only
  nxt_r2 := r1;
  if r1.ev.valid & r1.ev.has_conn then
    for b: bank_t do
      nxt_r2.val[b] := ram[b][r1.ev.conn];
    endfor;
  endif;

  -- write back at the end of W
  clear_wb(wr);
  if w.ev.valid & w.ev.has_conn & !(squash & w.ev.kind = K_RX) then
    wr.valid := true;
    wr.conn := w.ev.conn;
    for b: bank_t do
      if w.we[b] then
        assert writes(w.ev.kind, b) "write by an event that does not own the bank";
        ram[b][w.ev.conn] := w.val[b];
        arch[b][w.ev.conn] := w.val[b];
        wr.we[b] := true;
        wr.val[b] := w.val[b];
      endif;
    endfor;
  endif;
  if FWD_GATE_SQUASH = false & w.ev.valid & w.ev.has_conn then
    wr.valid := true;
    wr.conn := w.ev.conn;
    for b: bank_t do
      if w.we[b] then
        wr.we[b] := true;
        wr.val[b] := w.val[b];
      endif;
    endfor;
  endif;
  wb2 := wb1;
  wb1 := wr;

  -- compute in X1 and move X2 to W
  w := x2;
  x2 := x1;
  if x1.ev.valid & x1.ev.has_conn then
    for b: bank_t do
      x2.we[b] := writes(x1.ev.kind, b);
      if x2.we[b] then
        x2.val[b] := (x1.val[b] + 1) % VMOD;
      endif;
    endfor;
  endif;
  x1 := fwd;
  f := r2;
  r2 := nxt_r2;
  if !r2.ev.valid | !r2.ev.has_conn then
    for b: bank_t do undefine r2.val[b]; endfor;
  endif;
  if !x1.ev.valid | !x1.ev.has_conn then
    for b: bank_t do undefine x1.val[b]; endfor;
  endif;

  -- arbitrate at A: receive, timer, then TX and host in round robin
  take_rx := rx_fifo[0].valid & !conflict(rx_fifo[0]);
  for p: port_t do take[p] := false; endfor;
  tx_ok := head[P_TX].valid & !conflict(head[P_TX]) & queues_ok;
  host_ok := head[P_HOST].valid & !conflict(head[P_HOST]) & queues_ok;
  clear_event(issue);
  if take_rx then
    issue := rx_fifo[0];
  elsif head[P_TMR].valid & !conflict(head[P_TMR]) & queues_ok then
    take[P_TMR] := true;
    issue := head[P_TMR];
  elsif tx_ok & (!host_ok | !rr_host_next) then
    take[P_TX] := true;
    issue := head[P_TX];
    rr_host_next := true;
  elsif host_ok then
    take[P_HOST] := true;
    issue := head[P_HOST];
    rr_host_next := false;
  endif;
  clear_stage(r1);
  r1.ev := issue;

  -- port queues, then this cycle's arrivals
  if take_rx then
    rx_fifo[0] := rx_fifo[1];
    clear_event(rx_fifo[1]);
  endif;
  for p: port_t do
    if take[p] then clear_event(head[p]); endif;
  endfor;
  if rx_a != 0 then
    if !rx_fifo[0].valid then
      make_event(rx_fifo[0], rx_a, rx_c, K_RX);
    elsif !rx_fifo[1].valid then
      make_event(rx_fifo[1], rx_a, rx_c, K_RX);
    endif;
  endif;
  if !head[P_TMR].valid & tmr_a = 1 then make_event(head[P_TMR], 1, tmr_c, K_TMR); endif;
  if !head[P_TX].valid & tx_a = 1 then make_event(head[P_TX], 1, tx_c, K_TX); endif;
  if !head[P_HOST].valid & host_a = 1 then make_event(head[P_HOST], 1, host_c, K_HOST); endif;
end;

startstate "reset"
begin
  for b: bank_t do
    for c: conn_t do
      ram[b][c] := 0;
      arch[b][c] := 0;
    endfor;
  endfor;
  clear_event(rx_fifo[0]);
  clear_event(rx_fifo[1]);
  for p: port_t do clear_event(head[p]); endfor;
  rr_host_next := false;
  clear_stage(r1);
  clear_stage(r2);
  clear_stage(f);
  clear_stage(x1);
  clear_stage(x2);
  clear_stage(w);
  clear_wb(wb1);
  clear_wb(wb2);
end;

-- Arrivals of timer, TX and host events are 0 or 1; a squash only matters
-- with a receive event in W, and queue space only with a non-receive head
ruleset rx_a: arrival_t; rx_c: conn_t; tmr_a: 0..1; tmr_c: conn_t;
        tx_a: 0..1; tx_c: conn_t; host_a: 0..1; host_c: conn_t;
        squash: boolean; queues_ok: boolean do
  rule "clock"
    (squash = false | (w.ev.valid & w.ev.kind = K_RX)) &
    (queues_ok = true | head[P_TMR].valid | head[P_TX].valid | head[P_HOST].valid)
  ==>
  begin
    clock(rx_a, rx_c, tmr_a, tmr_c, tx_a, tx_c, host_a, host_c, squash, queues_ok);
  end;
endruleset;

-- Every event reads the newest value of every bank
invariant "X1 sees the newest write"
  x1.ev.valid & x1.ev.has_conn ->
    forall b: bank_t do x1.val[b] = arch[b][x1.ev.conn] endforall;

-- Two events of one connection are at least three cycles apart
invariant "connection spacing"
  !same(r1.ev, r2.ev) & !same(r1.ev, f.ev) & !same(r2.ev, f.ev) &
  !same(r2.ev, x1.ev) & !same(f.ev, x1.ev) & !same(f.ev, x2.ev) &
  !same(x1.ev, x2.ev) & !same(x1.ev, w.ev) & !same(x2.ev, w.ev);

-- One connection has at most one event computing, so no field has two writers
invariant "one event per connection in X1 to W"
  !same(x1.ev, x2.ev) & !same(x1.ev, w.ev) & !same(x2.ev, w.ev);

-- Every bank is written only by the compute that owns it
invariant "bank ownership"
  forall b: bank_t do
    (w.ev.valid & w.we[b]) ->
      ((owner(b) = TXC & (w.ev.kind = K_RX | w.ev.kind = K_TX | w.ev.kind = K_HOST)) |
       (owner(b) = RXC & w.ev.kind != K_TX))
  endforall;

-- Forwarding never has two sources of one connection
invariant "one forwarding source"
  !(f.ev.valid & f.ev.has_conn & wb1.valid & wb2.valid &
    wb1.conn = f.ev.conn & wb2.conn = f.ev.conn);

-- With no new arrivals every admitted or waiting event reaches W
liveness "pipeline drains"
  !rx_fifo[0].valid & !head[P_TMR].valid & !head[P_TX].valid & !head[P_HOST].valid &
  !r1.ev.valid & !r2.ev.valid & !f.ev.valid & !x1.ev.valid & !x2.ev.valid & !w.ev.valid;

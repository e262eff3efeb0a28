-- Context pipeline of bmj_ctx, cycle by cycle
--
-- Stages A, R1, R2, F, X1, X2 and W for two connections. The RAM read is
-- issued in R1 and its data is ready in F, and a write at the end of W is not
-- seen by a read in the same cycle. Every event that runs a compute flips
-- the banks that its kind writes, from the value it read, so a stale read
-- shows up as a value that differs from the RAM once the earlier events have
-- written back. Ports: a receive FIFO of two entries (first priority, may
-- carry no connection), then TX and host heads in round robin, admitted only
-- with queue space. Arrivals, checksum squash at W and queue space are free
-- choices every cycle.
--
-- Cut down to finish in about a minute and a half (385,952 states):
--   at most three events waiting or in flight at once;
--   only connection 0 carries bank values, connection 1 is traffic whose
--     forwarded values would be undefined and so caught if ever used;
--   one bit per bank, and three banks: the congestion bank has the same
--     writers as the receive-state bank and is folded into it;
--   no timer port, whose arbitration is the receive port's plus queue space.
-- Not modelled: fairness between ports over long runs (receive events every
-- cycle could keep other ports waiting, which the wire rate rules out).
--
-- Results. As written (hold while the connection is in R1 or R2, forwarding
-- from W and the two write-back cycles before it, per bank with its write
-- enable, squashed writes never forwarded) every invariant and the drain
-- property hold. Each variant below fails, and its trace is a directed case
-- in the bmj_ctx testbench:
--   HOLD_DEPTH 1: a host event held by queue space issues two cycles after
--     a receive event of its connection, which breaks the spacing.
--   FWD_DEPTH 2: a TX event held by queue space issues five cycles after a
--     host event of its connection, reads the RAM in the cycle the host
--     event writes it, and misses the write.
--   FWD_GATE_SQUASH false: a host event three cycles behind a squashed
--     receive event of its connection sees the squashed values.
--   FWD_PER_BANK false: a host event three cycles behind a receive event of
--     its connection takes a template the receive event never computed.
-- Decisions: forwarding is per bank and gated by the write enable and the
-- squash; events without a connection skip the hold and never write; only
-- the head of a port can issue, so a held event is never overtaken from its
-- own port.

const
  NCONN: 2;
  VMOD: 2;
  MAX_EVENTS: 3;
  -- only connection 0 carries bank values; connection 1 is traffic
  OBS: 0;
  HOLD_DEPTH: 2;
  FWD_DEPTH: 3;
  FWD_GATE_SQUASH: true;
  FWD_PER_BANK: true;

type
  conn_t: 0..NCONN-1;
  val_t: 0..VMOD-1;
  bank_t: enum { TMPL, RXS, TXS };
  kind_t: enum { K_RX, K_TX, K_HOST };
  compute_t: enum { RXC, TXC };
  port_t: enum { P_TX, P_HOST };
  -- 0 none, 1..NCONN the connection plus one, NCONN+1 no connection
  arrival_t: 0..NCONN+1;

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
  ram: array [bank_t] of val_t;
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
  case K_RX: return b = RXS | b = TXS;
  case K_TX: return b = TXS;
  case K_HOST: return true;
  endswitch;
end;

function same(a: event_t; b: event_t): boolean;
begin
  return a.valid & a.has_conn & b.valid & b.has_conn & a.conn = b.conn;
end;

-- Events waiting at a port or in flight
function in_system(): 0..12;
var n: 0..12;
begin
  n := 0;
  if rx_fifo[0].valid then n := n + 1; endif;
  if rx_fifo[1].valid then n := n + 1; endif;
  for p: port_t do
    if head[p].valid then n := n + 1; endif;
  endfor;
  if r1.ev.valid then n := n + 1; endif;
  if r2.ev.valid then n := n + 1; endif;
  if f.ev.valid then n := n + 1; endif;
  if x1.ev.valid then n := n + 1; endif;
  if x2.ev.valid then n := n + 1; endif;
  if w.ev.valid then n := n + 1; endif;
  return n;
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

procedure make_event(var e: event_t; a: arrival_t; k: kind_t);
begin
  clear_event(e);
  if a != 0 then
    e.valid := true;
    e.kind := k;
    e.has_conn := (a <= NCONN);
    if a <= NCONN then e.conn := a - 1; endif;
  endif;
end;

-- One clock with this cycle's arrivals, squash and queue space
procedure clock(rx_a: arrival_t; tx_a: arrival_t; host_a: arrival_t;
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
  -- arbitrate at A: receive first, then TX and host in round robin
  take_rx := rx_fifo[0].valid & !conflict(rx_fifo[0]);
  for p: port_t do take[p] := false; endfor;
  tx_ok := head[P_TX].valid & !conflict(head[P_TX]) & queues_ok;
  host_ok := head[P_HOST].valid & !conflict(head[P_HOST]) & queues_ok;
  clear_event(issue);
  if take_rx then
    issue := rx_fifo[0];
  elsif tx_ok & (!host_ok | !rr_host_next) then
    take[P_TX] := true;
    issue := head[P_TX];
    rr_host_next := true;
  elsif host_ok then
    take[P_HOST] := true;
    issue := head[P_HOST];
    rr_host_next := false;
  endif;
  -- forward at F, from the writes that its read could not see
  fwd := f;
  if f.ev.valid & f.ev.has_conn & f.ev.conn = OBS then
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
  if r1.ev.valid & r1.ev.has_conn & r1.ev.conn = OBS then
    for b: bank_t do
      nxt_r2.val[b] := ram[b];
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
        wr.we[b] := true;
        if w.ev.conn = OBS then
          ram[b] := w.val[b];
          wr.val[b] := w.val[b];
        endif;
      endif;
    endfor;
  endif;
  if FWD_GATE_SQUASH = false & w.ev.valid & w.ev.has_conn then
    wr.valid := true;
    wr.conn := w.ev.conn;
    for b: bank_t do
      if w.we[b] then
        wr.we[b] := true;
        if w.ev.conn = OBS then wr.val[b] := w.val[b]; endif;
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
      if x2.we[b] & x1.ev.conn = OBS then
        x2.val[b] := (x1.val[b] + 1) % VMOD;
      else
        undefine x2.val[b];
      endif;
    endfor;
  endif;
  x1 := fwd;
  f := r2;
  r2 := nxt_r2;
  if !r2.ev.valid | !r2.ev.has_conn | r2.ev.conn != OBS then
    for b: bank_t do undefine r2.val[b]; endfor;
  endif;
  if !x1.ev.valid | !x1.ev.has_conn | x1.ev.conn != OBS then
    for b: bank_t do undefine x1.val[b]; endfor;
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
      make_event(rx_fifo[0], rx_a, K_RX);
    else
      make_event(rx_fifo[1], rx_a, K_RX);
    endif;
  endif;
  if tx_a != 0 then make_event(head[P_TX], tx_a, K_TX); endif;
  if host_a != 0 then make_event(head[P_HOST], host_a, K_HOST); endif;
end;

startstate "reset"
begin
  for b: bank_t do ram[b] := 0; endfor;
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

-- A port takes a new event only when it has room after this cycle's issue,
-- which we approximate by room at the start of the cycle (the FIFO has two
-- entries, so the receive port still sees bunched arrivals). A squash only
-- matters with a receive event in W, and queue space only with a non-receive
-- head waiting.
ruleset rx_a: arrival_t; tx_a: 0..NCONN; host_a: 0..NCONN;
        squash: boolean; queues_ok: boolean do
  rule "clock"
    (rx_a = 0 | !rx_fifo[1].valid) &
    (tx_a = 0 | !head[P_TX].valid) &
    (host_a = 0 | !head[P_HOST].valid) &
    (squash = false | (w.ev.valid & w.ev.kind = K_RX)) &
    (queues_ok = true | head[P_TX].valid | head[P_HOST].valid) &
    in_system() + (rx_a != 0 ? 1 : 0) + (tx_a != 0 ? 1 : 0) + (host_a != 0 ? 1 : 0) <=
      MAX_EVENTS
  ==>
  begin
    clock(rx_a, tx_a, host_a, squash, queues_ok);
  end;
endruleset;

-- Every event reads the newest value of every bank
invariant "X1 sees the newest write"
  (x1.ev.valid & x1.ev.has_conn & x1.ev.conn = OBS) ->
    forall b: bank_t do x1.val[b] = ram[b] endforall;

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
  !rx_fifo[0].valid & !head[P_TX].valid & !head[P_HOST].valid &
  !r1.ev.valid & !r2.ev.valid & !f.ev.valid & !x1.ev.valid & !x2.ev.valid & !w.ev.valid;

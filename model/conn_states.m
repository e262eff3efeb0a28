-- rumur-flags: --deadlock-detection stuck
-- Connection states of one 4-tuple between the block (B) and a peer (P), from
-- the open to the end of TIME_WAIT and, while B is in TIME_WAIT, a second
-- incarnation of P that reconnects from the same port. The link drops,
-- reorders and (through retransmissions) duplicates, and keeps a segment for
-- any time, so an old incarnation's segments can meet the new one. The
-- sequence space of 16 lets both streams of the first incarnation wrap while
-- the streams of the two incarnations stay apart.
--
-- Three starts: B connects to a listening P, P connects to a listening B, and
-- both connect at once (simultaneous open). Each side sends its SYN, one data
-- byte and, once its host has asked to close, a FIN. The close may come in
-- any state, so both orders of FIN and the simultaneous close are covered.
-- When P's first incarnation has closed and B is in TIME_WAIT, P may connect
-- again with a SYN above B's RCV.NXT (new) or at it (not new), and B may or
-- may not have a listener for it by then.
--
-- B follows the block's rules: retransmission never rewinds snd_nxt but resets
-- a separate frontier to snd_una, the FIN is a mark sent by the data class,
-- pure ACKs carry snd_nxt, a passive open allocates its context at the SYN and
-- sends the SYN-ACK once the lookup insert is done, a SYN that finds only an
-- insert in flight goes to that connection, TIME_WAIT ignores a RST, and a SYN
-- without ACK in TIME_WAIT is handled as RFC 6191 section 2 puts it without
-- timestamps. In SYN_RCVD B answers with the SYN-ACK, and a SYN that only an
-- older incarnation can send gets a challenge ACK. P is a plain RFC 9293
-- endpoint that rewinds snd_nxt on a timeout. Both ends accept only in-order data, within a receive window of two
-- sequence numbers, and answer each segment at once. A segment of the current
-- incarnation that no state of a correct exchange can produce is an error, and
-- so is a segment of the other incarnation that changes any state.
--
-- The link loses the first incarnation's SYNs and data when P reconnects
-- (they are older than both FINs), and every segment of an incarnation when
-- its TIME_WAIT runs to the end (2 MSL).
--
-- Left out to keep the state space small: fast retransmit, windows and cwnd
-- (always open), SACK, timestamps and PAWS, retry limits and abort, a third
-- incarnation, a reconnect after B's TIME_WAIT has ended, a second connection
-- on one listener while the first is open, the backlog (a SYN it refuses is
-- lost like any other), and more than one data byte each way.

const
  SEQ_MOD: 16;
  ISS_B: 13;
  ISS_P: 14;
  CHAN: 2;
  RCV_WND: 2;
  -- Set false to see the counterexamples that the block's rules avoid
  SYNACK_AFTER_INSERT: true;
  SYN_CHECKS_INSERT: true;
  -- The ISS of the context that a new SYN opens from TIME_WAIT is the old
  -- SND.NXT + 1. The block's rule gives 65,536 or more above it, which this
  -- sequence space cannot hold. Set false for the old ISS.
  REOPEN_ISS_ABOVE: true;

type
  seq_t: 0..SEQ_MOD-1;
  side_t: 0..1;
  inc_t: 1..2;
  state_t: enum {CLOSED, SYN_SENT, SYN_RCVD, ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2,
                 CLOSE_WAIT, CLOSING, LAST_ACK, TIME_WAIT};
  seg_t: record
    seq: seq_t;
    ack: seq_t;
    has_ack: boolean;
    syn: boolean;
    data: boolean;
    fin: boolean;
    rst: boolean;
    inc: inc_t;
  end;
  slot_t: 0..CHAN-1;
  chan_t: record
    count: 0..CHAN;
    seg: array[slot_t] of seg_t;
  end;
  end_t: record
    state: state_t;
    inc: inc_t;
    listening: boolean;
    inserted: boolean;
    close_asked: boolean;
    done: boolean;
    synced: boolean;
    iss: seq_t;
    irs: seq_t;
    snd_una: seq_t;
    snd_nxt: seq_t;
    snd_max: seq_t;
    rtx_next: seq_t;
    rcv_nxt: seq_t;
    got_data: array[inc_t] of boolean;
    got_fin: array[inc_t] of boolean;
  end;

var
  ep: array[side_t] of end_t;
  link: array[side_t] of chan_t;

function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function plus(a: seq_t; n: seq_t): seq_t;
begin
  return (a + n) % SEQ_MOD;
end;

-- Serial comparison a > b
function above(a: seq_t; b: seq_t): boolean;
begin
  return dist(b, a) != 0 & dist(b, a) < SEQ_MOD / 2;
end;

-- Each stream: SYN at iss, the data byte at iss + 1, the FIN at iss + 2
function syn_seq(s: side_t): seq_t;
begin
  return ep[s].iss;
end;

function data_seq(s: side_t): seq_t;
begin
  return plus(ep[s].iss, 1);
end;

function fin_seq(s: side_t): seq_t;
begin
  return plus(ep[s].iss, 2);
end;

function stream_end(s: side_t): seq_t;
begin
  return plus(ep[s].iss, 3);
end;

function synchronized(st: state_t): boolean;
begin
  return st != CLOSED & st != SYN_SENT & st != SYN_RCVD;
end;

procedure enqueue(s: side_t; seg: seg_t);
begin
  if link[s].count < CHAN then
    link[s].seg[link[s].count] := seg;
    link[s].count := link[s].count + 1;
  endif;
end;

procedure send(s: side_t; sq: seq_t; has_ack: boolean; is_syn: boolean; is_data: boolean;
               is_fin: boolean);
var seg: seg_t;
begin
  seg.seq := sq;
  if has_ack then seg.ack := ep[s].rcv_nxt; else seg.ack := 0; endif;
  seg.has_ack := has_ack;
  seg.syn := is_syn;
  seg.data := is_data;
  seg.fin := is_fin;
  seg.rst := false;
  seg.inc := ep[s].inc;
  enqueue(s, seg);
end;

procedure send_ack(s: side_t);
begin
  send(s, ep[s].snd_nxt, true, false, false, false);
end;

-- RFC 9293 section 3.10.7.1, for a segment that reaches no connection. The
-- RST belongs to the incarnation of the segment it answers.
procedure send_rst(s: side_t; seg: seg_t);
var r: seg_t;
begin
  r.syn := false;
  r.data := false;
  r.fin := false;
  r.rst := true;
  r.inc := seg.inc;
  if seg.has_ack then
    r.seq := seg.ack;
    r.ack := 0;
    r.has_ack := false;
  else
    r.seq := 0;
    r.has_ack := true;
    if seg.syn | seg.data | seg.fin then
      r.ack := plus(seg.seq, 1);
    else
      r.ack := seg.seq;
    endif;
  endif;
  enqueue(s, r);
end;

procedure unlink(s: side_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j + 1 < link[s].count then
      link[s].seg[j] := link[s].seg[j + 1];
    endif;
  endfor;
  undefine link[s].seg[link[s].count - 1];
  link[s].count := link[s].count - 1;
end;

procedure to_closed(s: side_t);
begin
  ep[s].state := CLOSED;
  ep[s].done := true;
  ep[s].inserted := false;
  ep[s].close_asked := false;
  undefine ep[s].iss;
  undefine ep[s].irs;
  undefine ep[s].snd_una;
  undefine ep[s].snd_nxt;
  undefine ep[s].snd_max;
  undefine ep[s].rtx_next;
  undefine ep[s].rcv_nxt;
end;

-- Every segment of an incarnation is older than the 2 MSL of a TIME_WAIT
-- that ran to its end, so the link loses them. Without all, only its SYNs and
-- data go, which were sent before both FINs.
procedure purge(k: inc_t; all: boolean);
var kept: chan_t;
begin
  for s: side_t do
    kept.count := 0;
    undefine kept.seg;
    for i: slot_t do
      if i < link[s].count then
        if link[s].seg[i].inc != k |
           (!all & !link[s].seg[i].syn & !link[s].seg[i].data) then
          kept.seg[kept.count] := link[s].seg[i];
          kept.count := kept.count + 1;
        endif;
      endif;
    endfor;
    link[s] := kept;
  endfor;
end;

-- A segment of the other incarnation must never change this one's state
procedure own(s: side_t; seg: seg_t);
begin
  if seg.inc != ep[s].inc then
    error "segment of the other incarnation taken";
  endif;
end;

procedure open_context(s: side_t; st: state_t; inc: inc_t; first: seq_t);
begin
  ep[s].state := st;
  ep[s].inc := inc;
  ep[s].done := false;
  ep[s].synced := false;
  ep[s].close_asked := false;
  ep[s].iss := first;
  ep[s].snd_una := first;
  ep[s].snd_nxt := first;
  ep[s].snd_max := first;
  ep[s].rtx_next := first;
  undefine ep[s].irs;
  undefine ep[s].rcv_nxt;
end;

-- B sends from its retransmission frontier while it is behind snd_nxt, P from
-- snd_nxt, which its timeout rewinds
procedure transmit(s: side_t);
var sq: seq_t;
begin
  if s = 0 & ep[s].rtx_next != ep[s].snd_nxt then
    sq := ep[s].rtx_next;
    ep[s].rtx_next := plus(sq, 1);
  else
    sq := ep[s].snd_nxt;
    ep[s].snd_nxt := plus(sq, 1);
    if dist(ep[s].snd_una, ep[s].snd_nxt) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].snd_max := ep[s].snd_nxt;
    endif;
    if s = 0 then
      ep[s].rtx_next := ep[s].snd_nxt;
    endif;
  endif;
  if sq = syn_seq(s) then
    send(s, sq, ep[s].state = SYN_RCVD, true, false, false);
  elsif sq = fin_seq(s) then
    if ep[s].state = ESTABLISHED then ep[s].state := FIN_WAIT_1;
    elsif ep[s].state = CLOSE_WAIT then ep[s].state := LAST_ACK;
    endif;
    send(s, sq, true, false, false, true);
  else
    send(s, sq, true, false, true, false);
  endif;
end;

-- What the next new transmission at snd_nxt may be in the current state
function may_send(s: side_t): boolean;
var sq: seq_t; st: state_t;
begin
  sq := ep[s].snd_nxt;
  st := ep[s].state;
  if st = CLOSED | st = TIME_WAIT then return false; endif;
  if s = 0 & ep[s].rtx_next != ep[s].snd_nxt then return false; endif;
  if sq = syn_seq(s) then
    return (st = SYN_SENT | st = SYN_RCVD) & (s = 1 | ep[s].inserted);
  elsif sq = data_seq(s) then
    return st = ESTABLISHED | st = CLOSE_WAIT |
           dist(ep[s].snd_una, sq) < dist(ep[s].snd_una, ep[s].snd_max);
  elsif sq = fin_seq(s) then
    return ep[s].close_asked & synchronized(st);
  else
    return false;
  endif;
end;

-- The SYN-ACK again, from B once the insert is done
procedure resend_syn(s: side_t);
begin
  if s = 0 then
    ep[s].rtx_next := ep[s].iss;
  else
    ep[s].snd_nxt := ep[s].iss;
  endif;
  if s = 1 | ep[s].inserted then
    transmit(s);
  endif;
end;

-- The answer to a segment outside the window or a challenge. In SYN_RCVD B
-- answers with the SYN-ACK, because its SND.NXT is still the ISS until the
-- SYN-ACK has left.
procedure answer(s: side_t);
begin
  if s = 0 & ep[s].state = SYN_RCVD then
    resend_syn(s);
  else
    send_ack(s);
  endif;
end;

procedure passive_open(s: side_t; seg: seg_t; first: seq_t);
begin
  open_context(s, SYN_RCVD, seg.inc, first);
  ep[s].listening := false;
  ep[s].inserted := s = 1;
  ep[s].irs := seg.seq;
  ep[s].rcv_nxt := plus(seg.seq, 1);
  if s = 1 | !SYNACK_AFTER_INSERT then
    transmit(s);
  endif;
end;

procedure established(s: side_t);
begin
  ep[s].state := ESTABLISHED;
  ep[s].synced := true;
end;

procedure ack_update(s: side_t; seg: seg_t);
begin
  if dist(ep[s].snd_una, seg.ack) != 0 &
     dist(ep[s].snd_una, seg.ack) <= dist(ep[s].snd_una, ep[s].snd_max) then
    own(s, seg);
    ep[s].snd_una := seg.ack;
    if dist(ep[s].snd_una, ep[s].snd_nxt) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].snd_nxt := ep[s].snd_una;
    endif;
    if dist(ep[s].snd_una, ep[s].rtx_next) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].rtx_next := ep[s].snd_una;
    endif;
    if seg.ack = stream_end(s) then
      if ep[s].state = FIN_WAIT_1 then ep[s].state := FIN_WAIT_2;
      elsif ep[s].state = CLOSING then ep[s].state := TIME_WAIT;
      elsif ep[s].state = LAST_ACK then to_closed(s);
      endif;
    endif;
  elsif seg.inc = ep[s].inc & dist(ep[s].snd_max, seg.ack) != 0 &
        dist(ep[s].snd_max, seg.ack) < 4 then
    error "ACK of data never sent";
  endif;
end;

procedure receive_syn_sent(s: side_t; seg: seg_t);
begin
  if seg.has_ack & seg.ack != plus(ep[s].iss, 1) then
    if !seg.rst then send_rst(s, seg); endif;
    return;
  endif;
  if seg.rst then
    if seg.has_ack then
      own(s, seg);
      -- Only the second incarnation may find no listener
      if ep[s].inc = 1 then
        error "connection refused";
      endif;
      to_closed(s);
    endif;
    return;
  endif;
  if !seg.syn then
    if seg.inc = ep[s].inc then
      error "segment without SYN in SYN_SENT";
    endif;
    return;
  endif;
  own(s, seg);
  ep[s].irs := seg.seq;
  ep[s].rcv_nxt := plus(seg.seq, 1);
  if seg.has_ack then
    ep[s].snd_una := seg.ack;
    established(s);
    send_ack(s);
  else
    -- Simultaneous open: the SYN goes out again as a SYN-ACK
    ep[s].state := SYN_RCVD;
    if s = 0 then
      ep[s].rtx_next := ep[s].iss;
    else
      ep[s].snd_nxt := ep[s].iss;
    endif;
    transmit(s);
  endif;
end;

-- RFC 6191 section 2 without timestamps: a new SYN has a sequence number
-- above RCV.NXT
procedure receive_time_wait_syn(s: side_t; seg: seg_t);
var first: seq_t;
begin
  if !above(seg.seq, ep[s].rcv_nxt) then
    return;
  endif;
  if !ep[s].listening then
    send_ack(s);
    return;
  endif;
  if REOPEN_ISS_ABOVE then
    first := plus(ep[s].snd_max, 1);
  else
    first := ep[s].iss;
  endif;
  to_closed(s);
  passive_open(s, seg, first);
end;

procedure receive(s: side_t; seg: seg_t);
var peer: side_t; foreign: boolean;
begin
  peer := 1 - s;

  -- No connection: the listener, else a stateless RST
  if ep[s].state = CLOSED then
    if ep[s].listening & seg.syn & !seg.has_ack & !seg.rst then
      if s = 0 then
        passive_open(s, seg, ISS_B);
      else
        passive_open(s, seg, ISS_P);
      endif;
    elsif !seg.rst then
      send_rst(s, seg);
    endif;
    return;
  endif;

  foreign := seg.inc != ep[s].inc;

  -- B's lookup misses a connection whose insert is still in flight
  if s = 0 & !ep[s].inserted then
    if seg.syn & !seg.has_ack & !seg.rst then
      if !SYN_CHECKS_INSERT then
        error "a second context for one tuple";
      endif;
    else
      if !seg.rst then send_rst(s, seg); endif;
      return;
    endif;
  endif;

  if ep[s].state = SYN_SENT then
    receive_syn_sent(s, seg);
    return;
  endif;

  if s = 0 & ep[s].state = TIME_WAIT & seg.syn & !seg.has_ack & !seg.rst then
    receive_time_wait_syn(s, seg);
    return;
  endif;

  -- SYN_RCVD: a repeated SYN gets the SYN-ACK again, and the peer's SYN-ACK of
  -- a simultaneous open counts as the ACK of our SYN. A SYN at another
  -- sequence number gets a challenge ACK.
  if ep[s].state = SYN_RCVD & seg.syn & !seg.rst then
    if plus(seg.seq, 1) != ep[s].rcv_nxt then
      if !foreign then
        error "SYN at a new sequence number";
      endif;
      answer(s);
      return;
    endif;
    if !seg.has_ack then
      resend_syn(s);
    elsif seg.ack = plus(ep[s].iss, 1) then
      own(s, seg);
      ep[s].snd_una := seg.ack;
      if s = 0 then ep[s].rtx_next := seg.ack; endif;
      established(s);
    elsif !foreign then
      error "SYN-ACK with a wrong ACK in SYN_RCVD";
    endif;
    return;
  endif;

  -- Sequence check
  if dist(ep[s].rcv_nxt, seg.seq) >= RCV_WND then
    if !seg.rst then answer(s); endif;
    return;
  endif;

  if seg.rst then
    if seg.seq != ep[s].rcv_nxt then
      -- RFC 5961 challenge ACK
      answer(s);
    elsif ep[s].state = LAST_ACK | ep[s].state = CLOSING then
      -- The peer has our FIN and its TIME_WAIT has ended
      own(s, seg);
      to_closed(s);
    elsif ep[s].state != TIME_WAIT then
      own(s, seg);
      error "reset of a live connection";
    endif;
    return;
  endif;

  -- A SYN in a synchronized state gets a challenge ACK (RFC 5961 section 4)
  if seg.syn then
    if !foreign then
      error "SYN within the window";
    endif;
    answer(s);
    return;
  endif;
  if !seg.has_ack then
    error "segment without ACK";
  endif;

  if ep[s].state = SYN_RCVD then
    if dist(ep[s].snd_una, seg.ack) = 0 |
       dist(ep[s].snd_una, seg.ack) > dist(ep[s].snd_una, ep[s].snd_max) then
      if !foreign then
        error "unacceptable ACK in SYN_RCVD";
      endif;
      if !seg.rst then send_rst(s, seg); endif;
      return;
    endif;
    own(s, seg);
    established(s);
  endif;

  ack_update(s, seg);
  if ep[s].state = CLOSED then
    return;
  endif;

  if seg.data then
    if seg.seq = ep[s].rcv_nxt then
      own(s, seg);
      if ep[s].got_fin[ep[s].inc] then
        error "new data after the FIN";
      endif;
      if ep[s].got_data[ep[s].inc] then
        error "byte delivered twice";
      endif;
      if seg.seq != plus(ep[s].irs, 1) then
        error "byte delivered out of order";
      endif;
      ep[s].got_data[ep[s].inc] := true;
      ep[s].rcv_nxt := plus(ep[s].rcv_nxt, 1);
    endif;
    send_ack(s);
  elsif seg.fin then
    if seg.seq = ep[s].rcv_nxt then
      own(s, seg);
      if !ep[s].got_data[ep[s].inc] then
        error "FIN ahead of data";
      endif;
      ep[s].got_fin[ep[s].inc] := true;
      ep[s].rcv_nxt := plus(ep[s].rcv_nxt, 1);
      if ep[s].state = ESTABLISHED then ep[s].state := CLOSE_WAIT;
      elsif ep[s].state = FIN_WAIT_1 then ep[s].state := CLOSING;
      elsif ep[s].state = FIN_WAIT_2 then ep[s].state := TIME_WAIT;
      endif;
    elsif !foreign & seg.seq != plus(ep[s].irs, 2) then
      error "FIN at a new sequence number";
    endif;
    send_ack(s);
  endif;
end;

ruleset s: side_t do

  rule "send new"
    ep[s].state != CLOSED & may_send(s)
  ==>
  begin
    transmit(s);
  end;

  rule "retransmit hole"
    s = 0 & ep[s].state != CLOSED & ep[s].rtx_next != ep[s].snd_nxt
  ==>
  begin
    transmit(s);
  end;

  rule "retransmission timeout"
    ep[s].state != CLOSED & ep[s].state != TIME_WAIT & ep[s].snd_una != ep[s].snd_max &
    (s = 1 | ep[s].inserted)
  ==>
  begin
    if s = 0 then
      ep[s].rtx_next := ep[s].snd_una;
    else
      ep[s].snd_nxt := ep[s].snd_una;
    endif;
    transmit(s);
  end;

  rule "host closes"
    ep[s].state != CLOSED & !ep[s].close_asked
  ==>
  begin
    ep[s].close_asked := true;
  end;

  rule "lookup insert done"
    s = 0 & ep[s].state != CLOSED & !ep[s].inserted
  ==>
  begin
    ep[s].inserted := true;
  end;

  rule "TIME_WAIT ends"
    ep[s].state = TIME_WAIT
  ==>
  begin
    purge(ep[s].inc, true);
    to_closed(s);
  end;

  ruleset i: slot_t do
    rule "deliver"
      i < link[s].count
    ==>
    var seg: seg_t;
    begin
      seg := link[s].seg[i];
      unlink(s, i);
      receive(1 - s, seg);
    end;

    rule "drop"
      i < link[s].count
    ==>
    begin
      unlink(s, i);
    end;
  endruleset;

endruleset;

-- P's second incarnation connects from the same port while B is in TIME_WAIT,
-- whose RCV.NXT is the end of P's first stream. B has a listener for it by
-- then or not.
ruleset new_syn: boolean; listener: boolean do
  rule "peer reconnects"
    ep[1].inc = 1 & ep[1].state = CLOSED & ep[1].done & ep[0].state = TIME_WAIT
  ==>
  var first: seq_t;
  begin
    if new_syn then
      first := plus(ep[0].rcv_nxt, 1);
    else
      first := ep[0].rcv_nxt;
    endif;
    purge(1, false);
    open_context(1, SYN_SENT, 2, first);
    ep[0].listening := listener;
  end;
endruleset;

rule "both closed"
  ep[0].state = CLOSED & ep[1].state = CLOSED & link[0].count = 0 & link[1].count = 0
==>
begin
end;

-- 0: B connects to a listening P, 1: P connects to a listening B, 2: both connect
ruleset start: 0..2 do
  startstate
  begin
    for s: side_t do
      ep[s].done := false;
      ep[s].synced := false;
      ep[s].close_asked := false;
      ep[s].inc := 1;
      for k: inc_t do
        ep[s].got_data[k] := false;
        ep[s].got_fin[k] := false;
      endfor;
      undefine ep[s].irs;
      undefine ep[s].rcv_nxt;
      if (s = 0 & start = 1) | (s = 1 & start = 0) then
        ep[s].state := CLOSED;
        ep[s].listening := true;
        ep[s].inserted := false;
        undefine ep[s].iss;
        undefine ep[s].snd_una;
        undefine ep[s].snd_nxt;
        undefine ep[s].snd_max;
        undefine ep[s].rtx_next;
      else
        ep[s].state := SYN_SENT;
        ep[s].listening := false;
        ep[s].inserted := true;
        if s = 0 then
          ep[s].iss := ISS_B;
        else
          ep[s].iss := ISS_P;
        endif;
        ep[s].snd_una := ep[s].iss;
        ep[s].snd_nxt := ep[s].iss;
        ep[s].snd_max := ep[s].iss;
        ep[s].rtx_next := ep[s].iss;
      endif;
      link[s].count := 0;
      undefine link[s].seg;
    endfor;
  end;
endruleset;

invariant "snd_una <= snd_nxt <= snd_max <= end of stream"
  forall s: side_t do
    ep[s].state != CLOSED ->
      (dist(ep[s].iss, ep[s].snd_una) <= dist(ep[s].iss, ep[s].snd_nxt) &
       dist(ep[s].iss, ep[s].snd_nxt) <= dist(ep[s].iss, ep[s].snd_max) &
       dist(ep[s].iss, ep[s].snd_max) <= 3)
  endforall;

invariant "block snd_nxt is the highest sent"
  ep[0].state != CLOSED -> ep[0].snd_nxt = ep[0].snd_max;

invariant "retransmission frontier within the flight"
  ep[0].state != CLOSED ->
    dist(ep[0].snd_una, ep[0].rtx_next) <= dist(ep[0].snd_una, ep[0].snd_nxt);

-- Our FIN acknowledged, or the connection gone, means the peer has every byte
-- of this incarnation. A second incarnation that was refused sent nothing.
invariant "closed only after delivery"
  forall s: side_t do
    ((ep[s].done & ep[s].synced) | ep[s].state = TIME_WAIT | ep[s].state = FIN_WAIT_2) ->
      (ep[1 - s].got_data[ep[s].inc] & ep[1 - s].got_fin[ep[s].inc])
  endforall;

invariant "closed only after receiving"
  forall s: side_t do
    (ep[s].done & ep[s].synced) -> (ep[s].got_data[ep[s].inc] & ep[s].got_fin[ep[s].inc])
  endforall;

-- rumur-flags: --deadlock-detection stuck
-- Connection states of one connection between the block (B) and a peer (P),
-- from the open to the end of TIME_WAIT, over a link that drops, reorders and
-- (through retransmissions) duplicates, at a sequence space of 8 so that both
-- streams wrap.
--
-- Three starts: B connects to a listening P, P connects to a listening B, and
-- both connect at once (simultaneous open). Each side sends its SYN, one data
-- byte and, once its host has asked to close, a FIN. The close may come in
-- any state, so both orders of FIN and the simultaneous close are covered.
--
-- B follows the block's rules: retransmission never rewinds snd_nxt but resets
-- a separate frontier to snd_una, the FIN is a mark sent by the data class,
-- pure ACKs carry snd_nxt, a passive open allocates its context at the SYN and
-- sends the SYN-ACK once the lookup insert is done, a SYN that finds only an
-- insert in flight goes to that connection, and TIME_WAIT ignores a RST. P is a
-- plain RFC 9293 endpoint that rewinds snd_nxt on a timeout. Both ends accept
-- only in-order data, within a receive window of two sequence numbers, and
-- answer each segment at once. A segment that no state of a correct exchange
-- can produce is an error.
--
-- Left out to keep the state space small: fast retransmit, windows and cwnd
-- (always open), SACK, timestamps and PAWS, retry limits and abort, a second
-- connection on the listener (it accepts one and is then gone), TIME_WAIT
-- reuse, and more than one data byte each way.

const
  SEQ_MOD: 8;
  ISS_B: 5;
  ISS_P: 6;
  CHAN: 2;
  RCV_WND: 2;
  -- Set false to see the counterexamples that the block's rules avoid
  SYNACK_AFTER_INSERT: true;
  SYN_CHECKS_INSERT: true;

type
  seq_t: 0..SEQ_MOD-1;
  side_t: 0..1;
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
  end;
  slot_t: 0..CHAN-1;
  chan_t: record
    count: 0..CHAN;
    seg: array[slot_t] of seg_t;
  end;
  end_t: record
    state: state_t;
    listening: boolean;
    inserted: boolean;
    close_asked: boolean;
    done: boolean;
    snd_una: seq_t;
    snd_nxt: seq_t;
    snd_max: seq_t;
    rtx_next: seq_t;
    rcv_nxt: seq_t;
    got_data: boolean;
    got_fin: boolean;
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

function iss(s: side_t): seq_t;
begin
  if s = 0 then return ISS_B; else return ISS_P; endif;
end;

-- Each stream: SYN at iss, the data byte at iss + 1, the FIN at iss + 2
function syn_seq(s: side_t): seq_t;
begin
  return iss(s);
end;

function data_seq(s: side_t): seq_t;
begin
  return plus(iss(s), 1);
end;

function fin_seq(s: side_t): seq_t;
begin
  return plus(iss(s), 2);
end;

function stream_end(s: side_t): seq_t;
begin
  return plus(iss(s), 3);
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
  enqueue(s, seg);
end;

procedure send_ack(s: side_t);
begin
  send(s, ep[s].snd_nxt, true, false, false, false);
end;

-- RFC 9293 section 3.10.7.1, for a segment that reaches no connection
procedure send_rst(s: side_t; seg: seg_t);
var r: seg_t;
begin
  r.syn := false;
  r.data := false;
  r.fin := false;
  r.rst := true;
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
  undefine ep[s].snd_una;
  undefine ep[s].snd_nxt;
  undefine ep[s].snd_max;
  undefine ep[s].rtx_next;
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

procedure passive_open(s: side_t; seg: seg_t);
begin
  ep[s].state := SYN_RCVD;
  ep[s].listening := false;
  ep[s].inserted := s = 1;
  ep[s].snd_una := iss(s);
  ep[s].snd_nxt := iss(s);
  ep[s].snd_max := iss(s);
  ep[s].rtx_next := iss(s);
  ep[s].rcv_nxt := plus(seg.seq, 1);
  if s = 1 | !SYNACK_AFTER_INSERT then
    transmit(s);
  endif;
end;

procedure ack_update(s: side_t; seg: seg_t);
begin
  if dist(ep[s].snd_una, seg.ack) != 0 &
     dist(ep[s].snd_una, seg.ack) <= dist(ep[s].snd_una, ep[s].snd_max) then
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
  elsif dist(ep[s].snd_max, seg.ack) != 0 & dist(ep[s].snd_max, seg.ack) < 4 then
    error "ACK of data never sent";
  endif;
end;

procedure receive_syn_sent(s: side_t; seg: seg_t);
begin
  if seg.has_ack & seg.ack != plus(iss(s), 1) then
    if !seg.rst then send_rst(s, seg); endif;
    return;
  endif;
  if seg.rst then
    if seg.has_ack then
      error "connection refused";
    endif;
    return;
  endif;
  if !seg.syn then
    error "segment without SYN in SYN_SENT";
  endif;
  ep[s].rcv_nxt := plus(seg.seq, 1);
  if seg.has_ack then
    ep[s].snd_una := seg.ack;
    ep[s].state := ESTABLISHED;
    send_ack(s);
  else
    -- Simultaneous open: the SYN goes out again as a SYN-ACK
    ep[s].state := SYN_RCVD;
    if s = 0 then
      ep[s].rtx_next := iss(s);
    else
      ep[s].snd_nxt := iss(s);
    endif;
    transmit(s);
  endif;
end;

procedure receive(s: side_t; seg: seg_t);
var peer: side_t;
begin
  peer := 1 - s;

  -- No connection: the listener, else a stateless RST
  if ep[s].state = CLOSED then
    if ep[s].listening & seg.syn & !seg.has_ack & !seg.rst then
      passive_open(s, seg);
    elsif !seg.rst then
      send_rst(s, seg);
    endif;
    return;
  endif;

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

  -- SYN_RCVD: a repeated SYN gets the SYN-ACK again, and the peer's SYN-ACK of
  -- a simultaneous open counts as the ACK of our SYN
  if ep[s].state = SYN_RCVD & seg.syn & !seg.rst then
    if plus(seg.seq, 1) != ep[s].rcv_nxt then
      error "SYN at a new sequence number";
    endif;
    if !seg.has_ack then
      if s = 0 then
        ep[s].rtx_next := iss(s);
      else
        ep[s].snd_nxt := iss(s);
      endif;
      if s = 1 | ep[s].inserted then
        transmit(s);
      endif;
    elsif seg.ack = plus(iss(s), 1) then
      ep[s].snd_una := seg.ack;
      if s = 0 then ep[s].rtx_next := seg.ack; endif;
      ep[s].state := ESTABLISHED;
    else
      error "SYN-ACK with a wrong ACK in SYN_RCVD";
    endif;
    return;
  endif;

  -- Sequence check
  if dist(ep[s].rcv_nxt, seg.seq) >= RCV_WND then
    if !seg.rst then send_ack(s); endif;
    return;
  endif;

  if seg.rst then
    if seg.seq != ep[s].rcv_nxt then
      -- RFC 5961 challenge ACK
      send_ack(s);
    elsif ep[s].state = LAST_ACK | ep[s].state = CLOSING then
      -- The peer has our FIN and its TIME_WAIT has ended
      to_closed(s);
    elsif ep[s].state != TIME_WAIT then
      error "reset of a live connection";
    endif;
    return;
  endif;

  if seg.syn then
    error "SYN within the window";
  endif;
  if !seg.has_ack then
    error "segment without ACK";
  endif;

  if ep[s].state = SYN_RCVD then
    if dist(ep[s].snd_una, seg.ack) = 0 |
       dist(ep[s].snd_una, seg.ack) > dist(ep[s].snd_una, ep[s].snd_max) then
      error "unacceptable ACK in SYN_RCVD";
    endif;
    ep[s].state := ESTABLISHED;
  endif;

  ack_update(s, seg);
  if ep[s].state = CLOSED then
    return;
  endif;

  if seg.data then
    if seg.seq = ep[s].rcv_nxt then
      if ep[s].got_fin then
        error "new data after the FIN";
      endif;
      if ep[s].got_data then
        error "byte delivered twice";
      endif;
      if seg.seq != data_seq(peer) then
        error "byte delivered out of order";
      endif;
      ep[s].got_data := true;
      ep[s].rcv_nxt := plus(ep[s].rcv_nxt, 1);
    endif;
    send_ack(s);
  elsif seg.fin then
    if seg.seq = ep[s].rcv_nxt then
      if !ep[s].got_data then
        error "FIN ahead of data";
      endif;
      ep[s].got_fin := true;
      ep[s].rcv_nxt := plus(ep[s].rcv_nxt, 1);
      if ep[s].state = ESTABLISHED then ep[s].state := CLOSE_WAIT;
      elsif ep[s].state = FIN_WAIT_1 then ep[s].state := CLOSING;
      elsif ep[s].state = FIN_WAIT_2 then ep[s].state := TIME_WAIT;
      endif;
    elsif seg.seq != fin_seq(peer) then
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
      ep[s].close_asked := false;
      ep[s].got_data := false;
      ep[s].got_fin := false;
      undefine ep[s].rcv_nxt;
      if (s = 0 & start = 1) | (s = 1 & start = 0) then
        ep[s].state := CLOSED;
        ep[s].listening := true;
        ep[s].inserted := false;
        undefine ep[s].snd_una;
        undefine ep[s].snd_nxt;
        undefine ep[s].snd_max;
        undefine ep[s].rtx_next;
      else
        ep[s].state := SYN_SENT;
        ep[s].listening := false;
        ep[s].inserted := true;
        ep[s].snd_una := iss(s);
        ep[s].snd_nxt := iss(s);
        ep[s].snd_max := iss(s);
        ep[s].rtx_next := iss(s);
      endif;
      link[s].count := 0;
      undefine link[s].seg;
    endfor;
  end;
endruleset;

invariant "snd_una <= snd_nxt <= snd_max <= end of stream"
  forall s: side_t do
    ep[s].state != CLOSED ->
      (dist(iss(s), ep[s].snd_una) <= dist(iss(s), ep[s].snd_nxt) &
       dist(iss(s), ep[s].snd_nxt) <= dist(iss(s), ep[s].snd_max) &
       dist(iss(s), ep[s].snd_max) <= 3)
  endforall;

invariant "block snd_nxt is the highest sent"
  ep[0].state != CLOSED -> ep[0].snd_nxt = ep[0].snd_max;

invariant "retransmission frontier within the flight"
  ep[0].state != CLOSED ->
    dist(ep[0].snd_una, ep[0].rtx_next) <= dist(ep[0].snd_una, ep[0].snd_nxt);

-- Our FIN acknowledged, or the connection gone, means the peer has every byte
invariant "closed only after delivery"
  forall s: side_t do
    (ep[s].done | ep[s].state = TIME_WAIT | ep[s].state = FIN_WAIT_2) ->
      (ep[1 - s].got_data & ep[1 - s].got_fin)
  endforall;

invariant "closed only after receiving"
  forall s: side_t do
    ep[s].done -> (ep[s].got_data & ep[s].got_fin)
  endforall;

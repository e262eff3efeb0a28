-- rumur-flags: --deadlock-detection stuck
-- Retransmission and closing of one offloaded connection (B) against
-- a peer (P) over a link that drops, duplicates and reorders, at a sequence
-- space of 4 so that both streams wrap.
--
-- B follows the block's rules: retransmission never rewinds snd_nxt but resets
-- a separate frontier to snd_una on a new epoch (RTO or fast retransmit), the
-- close is a FIN mark at the end of queued data sent by the data class, the
-- receive side drops out-of-order segments and answers each with a pure ACK.
-- P is a plain RFC 9293 sender that rewinds snd_nxt on timeout and has no
-- fast retransmit. Both ends acknowledge in the step that receives a segment.
--
-- Left out to keep the state space small: a link rule that copies a segment
-- (retransmissions already put duplicates on the link), the out-of-order list (drops are a
-- legal receiver choice), windows and cwnd (the window is always open), SACK,
-- timestamps, RST and abort, the open (conn_states.m has it), and the
-- incarnation check after reuse of the context. The streams carry one byte each
-- way before the FIN.
--
-- Decisions the model forced: a duplicate ACK is counted only for a pure ACK
-- that acknowledges nothing new while data is outstanding; TIME_WAIT answers a
-- retransmitted FIN with an ACK; a segment for a closed endpoint is dropped
-- (in the block it is answered by a RST, which this model leaves out).

const
  SEQ_MOD: 4;
  ISS_B: 3;
  ISS_P: 2;
  CHAN: 2;
  DUP_THRESH: 2;

type
  seq_t: 0..3;
  side_t: 0..1;
  state_t: enum {ESTABLISHED, FIN_WAIT_1, FIN_WAIT_2, CLOSE_WAIT, CLOSING, LAST_ACK,
                 TIME_WAIT, CLOSED};
  seg_t: record
    seq: seq_t;
    ack: seq_t;
    data: boolean;
    fin: boolean;
  end;
  slot_t: 0..CHAN-1;
  chan_t: record
    count: 0..CHAN;
    seg: array[slot_t] of seg_t;
  end;
  end_t: record
    state: state_t;
    snd_una: seq_t;
    snd_nxt: seq_t;
    snd_max: seq_t;
    rtx_next: seq_t;
    rcv_nxt: seq_t;
    got_data: boolean;
    got_fin: boolean;
    dupacks: 0..DUP_THRESH;
  end;

var
  ep: array[side_t] of end_t;
  link: array[side_t] of chan_t;

-- Serial arithmetic modulo 4: a is before b when b - a is 1 or 2
function dist(a: seq_t; b: seq_t): seq_t;
begin
  return (b + SEQ_MOD - a) % SEQ_MOD;
end;

function iss(s: side_t): seq_t;
begin
  if s = 0 then return ISS_B; else return ISS_P; endif;
end;

-- End of the stream: one data byte, then the FIN
function data_seq(s: side_t): seq_t;
begin
  return iss(s);
end;

function fin_seq(s: side_t): seq_t;
begin
  return (iss(s) + 1) % SEQ_MOD;
end;

function stream_end(s: side_t): seq_t;
begin
  return (iss(s) + 2) % SEQ_MOD;
end;

procedure send(s: side_t; sq: seq_t; is_data: boolean; is_fin: boolean);
var seg: seg_t;
begin
  seg.seq := sq;
  seg.ack := ep[s].rcv_nxt;
  seg.data := is_data;
  seg.fin := is_fin;
  if link[s].count < CHAN then
    link[s].seg[link[s].count] := seg;
    link[s].count := link[s].count + 1;
  endif;
end;

-- Removal keeps the slots packed and undefines the freed one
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

-- B sends from its retransmission frontier while it is behind snd_nxt
procedure transmit(s: side_t);
var sq: seq_t;
begin
  if s = 0 & ep[s].rtx_next != ep[s].snd_nxt then
    sq := ep[s].rtx_next;
    ep[s].rtx_next := (sq + 1) % SEQ_MOD;
  else
    sq := ep[s].snd_nxt;
    ep[s].snd_nxt := (sq + 1) % SEQ_MOD;
    if dist(ep[s].snd_una, ep[s].snd_nxt) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].snd_max := ep[s].snd_nxt;
    endif;
    if s = 0 then
      ep[s].rtx_next := ep[s].snd_nxt;
    endif;
  endif;
  if sq = fin_seq(s) then
    if ep[s].state = ESTABLISHED then ep[s].state := FIN_WAIT_1;
    elsif ep[s].state = CLOSE_WAIT then ep[s].state := LAST_ACK;
    endif;
    send(s, sq, false, true);
  else
    send(s, sq, true, false);
  endif;
end;

procedure ack_update(s: side_t; seg: seg_t);
begin
  if dist(ep[s].snd_una, seg.ack) != 0 &
     dist(ep[s].snd_una, seg.ack) <= dist(ep[s].snd_una, ep[s].snd_max) then
    ep[s].snd_una := seg.ack;
    ep[s].dupacks := 0;
    if dist(ep[s].snd_una, ep[s].snd_nxt) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].snd_nxt := ep[s].snd_una;
    endif;
    if dist(ep[s].snd_una, ep[s].rtx_next) > dist(ep[s].snd_una, ep[s].snd_max) then
      ep[s].rtx_next := ep[s].snd_una;
    endif;
    if seg.ack = stream_end(s) then
      if ep[s].state = FIN_WAIT_1 then ep[s].state := FIN_WAIT_2;
      elsif ep[s].state = CLOSING then ep[s].state := TIME_WAIT;
      elsif ep[s].state = LAST_ACK then ep[s].state := CLOSED;
      endif;
    endif;
  elsif s = 0 & seg.ack = ep[s].snd_una & !seg.data & !seg.fin & ep[s].snd_una != ep[s].snd_max then
    if ep[s].dupacks < DUP_THRESH then
      ep[s].dupacks := ep[s].dupacks + 1;
      if ep[s].dupacks = DUP_THRESH then
        -- Fast retransmit starts a new epoch from snd_una
        ep[s].rtx_next := ep[s].snd_una;
      endif;
    endif;
  elsif dist(seg.ack, ep[s].snd_una) > 2 then
    error "ACK of data never sent";
  endif;
end;

procedure receive(s: side_t; seg: seg_t);
var peer: side_t;
begin
  peer := 1 - s;
  if ep[s].state = CLOSED then
    return;
  endif;
  ack_update(s, seg);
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
      ep[s].rcv_nxt := (ep[s].rcv_nxt + 1) % SEQ_MOD;
    endif;
    -- In order or not, every data segment is answered at once, in the same step
    send(s, ep[s].snd_nxt, false, false);
  elsif seg.fin then
    if seg.seq = ep[s].rcv_nxt then
      if !ep[s].got_data then
        error "FIN ahead of data";
      endif;
      ep[s].got_fin := true;
      ep[s].rcv_nxt := (ep[s].rcv_nxt + 1) % SEQ_MOD;
      if ep[s].state = ESTABLISHED then ep[s].state := CLOSE_WAIT;
      elsif ep[s].state = FIN_WAIT_1 then ep[s].state := CLOSING;
      elsif ep[s].state = FIN_WAIT_2 then ep[s].state := TIME_WAIT;
      endif;
    elsif seg.seq != fin_seq(peer) then
      error "FIN at a new sequence number";
    endif;
    send(s, ep[s].snd_nxt, false, false);
  endif;
end;

ruleset s: side_t do

  -- The data class sends new data or the FIN mark under the always-open window
  rule "send new"
    ep[s].state != CLOSED & ep[s].state != TIME_WAIT &
    dist(iss(s), ep[s].snd_nxt) < 2 & (s = 1 | ep[s].rtx_next = ep[s].snd_nxt)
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
    ep[s].state != CLOSED & ep[s].state != TIME_WAIT & ep[s].snd_una != ep[s].snd_max
  ==>
  begin
    ep[s].dupacks := 0;
    if s = 0 then
      ep[s].rtx_next := ep[s].snd_una;
    else
      ep[s].snd_nxt := ep[s].snd_una;
      ep[s].rtx_next := ep[s].snd_una;
    endif;
    transmit(s);
  end;

  rule "TIME_WAIT ends"
    ep[s].state = TIME_WAIT
  ==>
  begin
    ep[s].state := CLOSED;
  end;

  -- Link: deliver any segment in flight (reordering) or drop it. Duplicates
  -- come from retransmissions, which the timeout rule can produce at any time.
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

-- Both closed is the only state allowed to have no way out
rule "both closed"
  ep[0].state = CLOSED & ep[1].state = CLOSED & link[0].count = 0 & link[1].count = 0
==>
begin
end;

startstate
begin
  for s: side_t do
    ep[s].state := ESTABLISHED;
    ep[s].snd_una := iss(s);
    ep[s].snd_nxt := iss(s);
    ep[s].snd_max := iss(s);
    ep[s].rtx_next := iss(s);
    ep[s].rcv_nxt := iss(1 - s);
    ep[s].got_data := false;
    ep[s].got_fin := false;
    ep[s].dupacks := 0;
    link[s].count := 0;
    undefine link[s].seg;
  endfor;
end;

-- Ownership of the send window: nothing beyond what was queued is ever sent
invariant "snd_una <= snd_nxt <= snd_max <= end of stream"
  forall s: side_t do
    dist(iss(s), ep[s].snd_una) <= dist(iss(s), ep[s].snd_nxt) &
    dist(iss(s), ep[s].snd_nxt) <= dist(iss(s), ep[s].snd_max) &
    dist(iss(s), ep[s].snd_max) <= 2
  endforall;

-- The block never rewinds snd_nxt
invariant "block snd_nxt is the highest sent"
  ep[0].snd_nxt = ep[0].snd_max;

invariant "retransmission frontier within the flight"
  dist(ep[0].snd_una, ep[0].rtx_next) <= dist(ep[0].snd_una, ep[0].snd_nxt);

-- A FIN acknowledged means the peer has every byte
invariant "closed only after delivery"
  forall s: side_t do
    (ep[s].state = CLOSED | ep[s].state = TIME_WAIT | ep[s].state = FIN_WAIT_2) ->
      (ep[1 - s].got_data & ep[1 - s].got_fin)
  endforall;

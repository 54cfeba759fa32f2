-- Alnaslink-CF link retry, link states and pair sessions, message level

const
  SeqMod: 8;
  DupWindow: 4;
  RingSlots: 2;
  GidMod: 16;
  ChanDepth: 2;
  CellBuffers: 2;
  TidMod: 4;
  ReplayLimit: 4;
  OneLmInFlight: true;
  RetryFaults: 0;
  FailureFaults: 2;
  FailureCells: 1;
  FailureDepth: 1;

  SessionMod: 8;
  SessionAhead: 3;
  BagSize: 2;
  AgeMax: 6;
  AnswerExemption: true;
  SessionHoldOff: true;
  SessionResets: 4;

type
  part_t: enum { PART_RETRY, PART_FAILURE, PART_SESSION };

  end_t: enum { END_A, END_B };
  seq_t: 0..SeqMod-1;
  gid_t: 0..GidMod-1;
  slot_t: 0..RingSlots-1;
  depth_t: 0..ChanDepth;
  tid_t: 0..TidMod-1;
  link_state_t: enum { DOWN, HANDSHAKE, UP, RETRAIN, FAILED };
  lm_kind_t: enum { LM_TRAIN, LM_TRAIN_ACK, LM_CONFIRM };
  unit_kind_t: enum { U_CELL, U_ACK, U_NAK, U_LM };

  -- gid, cur and old are ghost fields
  unit_t: record
    kind: unit_kind_t;
    gid: gid_t;
    cur: boolean;
    seq: seq_t;
    lm: lm_kind_t;
    fresh: boolean;
    nrs: seq_t;
    tid: tid_t;
    echo: tid_t;
    old: array [end_t] of boolean;
  end;

  chan_t: record
    count: depth_t;
    units: array [0..ChanDepth-1] of unit_t;
  end;

  lmgr_t: record
    st: link_state_t;
    in_reset: boolean;
    tid: tid_t;
    heard: boolean;
    peer_tid: tid_t;
    acked: boolean;
    confirm_due: boolean;
    quiet: boolean;
  end;

  -- wgid is NEXT_TRANSMIT_SEQ with one extra ghost bit
  sender_t: record
    wgid: gid_t;
    ackd: seq_t;
    sent: seq_t;
    ptr: seq_t;
    replay_num: 0..ReplayLimit-1;
    xoff: boolean;
    delivered: array [slot_t] of boolean;
  end;

  -- ngid is NEXT_RCV_SEQ with one extra ghost bit, cur is ghost
  receiver_t: record
    ngid: gid_t;
    nak_scheduled: boolean;
    ack_timer: boolean;
    buffers: 0..CellBuffers;
    cur: boolean;
  end;

  session_t: 0..SessionMod-1;
  age_t: 0..AgeMax;
  bag_slot_t: scalarset(BagSize);

  -- age and lag are ghost: sessions the destination opened since
  to_dst_t: record
    fresh: boolean;
    session: session_t;
    age: age_t;
  end;

  to_src_t: record
    session: session_t;
    answer: boolean;
    age: age_t;
  end;

  source_t: record
    resetting: boolean;
    fresh: boolean;
    session: session_t;
    lag: age_t;
  end;

  dest_t: record
    resetting: boolean;
    known: boolean;
    session: session_t;
    synced: boolean;
    answer: boolean;
    pending: boolean;
  end;

var
  part: part_t;
  faults: 0..FailureFaults;
  resets: 0..SessionResets;

  lmgr: array [end_t] of lmgr_t;
  chan: array [end_t] of chan_t;
  tx: sender_t;
  rx: receiver_t;

  src: source_t;
  dst: dest_t;
  to_dst: array [bag_slot_t] of to_dst_t;
  to_src: array [bag_slot_t] of to_src_t;

------------------------------------------------------------------------
-- Sequence arithmetic

function dist(lo: seq_t; hi: seq_t): seq_t;
begin
  return (hi + SeqMod - lo) % SeqMod;
end;

function next_seq(s: seq_t): seq_t;
begin
  return (s + 1) % SeqMod;
end;

function prev_seq(s: seq_t): seq_t;
begin
  return (s + SeqMod - 1) % SeqMod;
end;

function seq_of(g: gid_t): seq_t;
begin
  return g % SeqMod;
end;

function nts(): seq_t;
begin
  return seq_of(tx.wgid);
end;

function nrs(): seq_t;
begin
  return seq_of(rx.ngid);
end;

function gid_of(s: seq_t): gid_t;
begin
  return (tx.wgid + GidMod - dist(s, nts())) % GidMod;
end;

function written_count(): seq_t;
begin
  return dist(next_seq(tx.ackd), nts());
end;

function sent_count(): seq_t;
begin
  return dist(next_seq(tx.ackd), tx.sent);
end;

-- ACKD_SEQ .. highest sent
function in_sent_range(s: seq_t): boolean;
begin
  return dist(tx.ackd, s) <= sent_count();
end;

function peer(e: end_t): end_t;
begin
  if e = END_A then return END_B; else return END_A; endif;
end;

function fresh_of(e: end_t): boolean;
begin
  return lmgr[e].st = HANDSHAKE | lmgr[e].st = FAILED;
end;

-- B sends no cells, so A's NEXT_RCV_SEQ stays 0
function own_nrs(e: end_t): seq_t;
begin
  if e = END_B then return nrs(); else return 0; endif;
end;

------------------------------------------------------------------------
-- Channels

function room(e: end_t): boolean;
begin
  if part = PART_FAILURE then return chan[e].count < FailureDepth; endif;
  return chan[e].count < ChanDepth;
end;

procedure push(e: end_t; u: unit_t);
begin
  chan[e].units[chan[e].count] := u;
  chan[e].count := chan[e].count + 1;
end;

procedure pop(e: end_t);
begin
  for i: 0..ChanDepth-2 do
    if i + 1 < chan[e].count then
      chan[e].units[i] := chan[e].units[i + 1];
    endif;
  endfor;
  chan[e].count := chan[e].count - 1;
  undefine chan[e].units[chan[e].count];
end;

procedure duplicate_head(e: end_t);
begin
  for i := chan[e].count to 1 by -1 do
    chan[e].units[i] := chan[e].units[i - 1];
  endfor;
  chan[e].count := chan[e].count + 1;
end;

function lm_in_flight(e: end_t): boolean;
begin
  for i: 0..ChanDepth-1 do
    if i < chan[e].count then
      if chan[e].units[i].kind = U_LM then return true; endif;
    endif;
  endfor;
  return false;
end;

function old_in_flight(e: end_t): boolean;
begin
  for c: end_t do
    for i: 0..ChanDepth-1 do
      if i < chan[c].count then
        if chan[c].units[i].kind = U_LM then
          if chan[c].units[i].old[e] then return true; endif;
        endif;
      endif;
    endfor;
  endfor;
  return false;
end;

-- Timeouts and resets last far longer than a round trip, so by their end
-- every unit in flight at their start has arrived or been lost, and so has
-- every unit the peer sent before it had seen all of those.
procedure mark_old(e: end_t);
begin
  for c: end_t do
    for i: 0..ChanDepth-1 do
      if i < chan[c].count then
        if chan[c].units[i].kind = U_LM then
          chan[c].units[i].old[e] := true;
        endif;
      endif;
    endfor;
  endfor;
end;

function pending_old(e: end_t; x: end_t): boolean;
var c: end_t;
begin
  if e = END_A then c := END_B; else c := END_A; endif;
  for i: 0..ChanDepth-1 do
    if i < chan[c].count then
      if chan[c].units[i].kind = U_LM then
        if chan[c].units[i].old[x] then return true; endif;
      endif;
    endif;
  endfor;
  return false;
end;

procedure send_unit(e: end_t; var u: unit_t);
begin
  if u.kind = U_LM then
    for x: end_t do
      u.old[x] := pending_old(e, x);
    endfor;
  endif;
  push(e, u);
end;

procedure send_lm(e: end_t; k: lm_kind_t);
var u: unit_t;
begin
  undefine u;
  u.kind := U_LM;
  u.lm := k;
  u.tid := lmgr[e].tid;
  if k != LM_TRAIN then u.echo := lmgr[e].peer_tid; endif;
  if k != LM_CONFIRM then
    u.fresh := fresh_of(e);
    if !u.fresh then u.nrs := own_nrs(e); endif;
  endif;
  send_unit(e, u);
end;

------------------------------------------------------------------------
-- Sender epochs (ghost)

-- Cells still in flight from here on were rescued or lost with the ring.
procedure kill_epoch();
begin
  for i: 0..ChanDepth-1 do
    if i < chan[END_A].count then
      if chan[END_A].units[i].kind = U_CELL then
        chan[END_A].units[i].cur := false;
      endif;
    endif;
  endfor;
  if !isundefined(rx.cur) then rx.cur := false; endif;
end;

------------------------------------------------------------------------
-- Sender (aln_ltx)

procedure tx_fresh();
begin
  kill_epoch();
  undefine tx;
  tx.wgid := 0;
  tx.ackd := SeqMod - 1;
  tx.sent := 0;
  tx.ptr := 0;
  tx.replay_num := 0;
  tx.xoff := false;
end;

procedure start_training(e: end_t);
begin
  if part != PART_FAILURE then return; endif;
  lmgr[e].tid := (lmgr[e].tid + 1) % TidMod;
  lmgr[e].heard := false;
  lmgr[e].acked := false;
  undefine lmgr[e].peer_tid;
  lmgr[e].confirm_due := false;
  mark_old(e);
end;

procedure enter_retrain(e: end_t);
begin
  lmgr[e].st := RETRAIN;
  start_training(e);
  if e = END_B then
    rx.nak_scheduled := false;
    rx.ack_timer := false;
  endif;
end;

procedure start_replay();
begin
  if sent_count() > 0 then
    tx.ptr := next_seq(tx.ackd);
    if tx.replay_num = ReplayLimit - 1 then
      tx.replay_num := 0;
      enter_retrain(END_A);
    else
      tx.replay_num := tx.replay_num + 1;
    endif;
  endif;
end;

-- free ACKD+1 .. s; the send pointer never points at a freed slot
procedure free_to(s: seq_t);
var replayed_past: boolean;
begin
  replayed_past := dist(next_seq(tx.ackd), tx.ptr) > dist(next_seq(tx.ackd), s);
  while tx.ackd != s do
    tx.ackd := next_seq(tx.ackd);
    assert tx.delivered[tx.ackd % RingSlots] "sender freed a cell the receiver has not passed up";
    undefine tx.delivered[tx.ackd % RingSlots];
  endwhile;
  if !replayed_past then
    tx.ptr := next_seq(tx.ackd);
  endif;
end;

procedure tx_ack(s: seq_t; is_nak: boolean);
begin
  if !in_sent_range(s) then
    error "Ack or Nak outside the sent range";
  endif;
  if s != tx.ackd then
    free_to(s);
    tx.replay_num := 0;
  endif;
  if is_nak then
    start_replay();
  endif;
end;

------------------------------------------------------------------------
-- Receiver (aln_lrx)

procedure rx_fresh();
var keep: 0..CellBuffers;
begin
  keep := rx.buffers;
  undefine rx;
  rx.ngid := 0;
  rx.nak_scheduled := false;
  rx.ack_timer := false;
  rx.buffers := keep;
end;

-- An Ack or Nak that finds the channel full counts as lost on the wire.
procedure rx_send(k: unit_kind_t);
var u: unit_t;
begin
  if room(END_B) then
    undefine u;
    u.kind := k;
    u.seq := prev_seq(nrs());
    send_unit(END_B, u);
  endif;
  rx.ack_timer := false;
end;

procedure rx_nak();
begin
  if !rx.nak_scheduled then
    rx.nak_scheduled := true;
    rx_send(U_NAK);
  endif;
end;

-- The first cell passed up after a fresh start ties the receiver to the
-- sender epoch that cell came from.
procedure rx_deliver(u: unit_t);
var s: seq_t;
begin
  if isundefined(rx.cur) then rx.cur := u.cur; endif;
  assert u.cur = rx.cur "receiver mixed cells of two sender epochs";
  assert u.gid = rx.ngid "receiver skipped or repeated a cell";
  if u.cur then
    s := seq_of(u.gid);
    assert dist(next_seq(tx.ackd), s) < written_count() "receiver passed up a cell the sender no longer holds";
    assert !tx.delivered[s % RingSlots] "receiver passed up a cell twice";
    tx.delivered[s % RingSlots] := true;
  endif;
  rx.ngid := (rx.ngid + 1) % GidMod;
  if part = PART_RETRY then rx.buffers := rx.buffers + 1; endif;
  rx.nak_scheduled := false;
  rx.ack_timer := true;
end;

procedure rx_cell(u: unit_t; bad: boolean);
var s: seq_t;
begin
  if lmgr[END_B].st != UP then
    return;
  endif;
  if bad then
    rx_nak();
    return;
  endif;
  s := seq_of(u.gid);
  if s = nrs() then
    if rx.buffers < CellBuffers then
      rx_deliver(u);
    else
      rx_nak();
    endif;
  elsif dist(s, nrs()) >= 1 & dist(s, nrs()) <= DupWindow then
    rx_send(U_ACK);
  else
    rx_nak();
  endif;
end;

------------------------------------------------------------------------
-- Link manager (aln_lmgr)

procedure go_up(e: end_t);
var was: link_state_t;
begin
  was := lmgr[e].st;
  lmgr[e].st := UP;
  if e = END_A & was = RETRAIN then
    tx.ptr := next_seq(tx.ackd);
  endif;
end;

-- fresh flags must agree, and after a retrain our range must hold the peer's NRS
function check_peer(e: end_t; u: unit_t): boolean;
begin
  if u.fresh != fresh_of(e) then return false; endif;
  if u.fresh then return true; endif;
  if e = END_A then
    return dist(next_seq(tx.ackd), u.nrs) <= written_count();
  endif;
  return u.nrs = 0;
end;

procedure training_word(e: end_t; u: unit_t);
begin
  if !check_peer(e, u) then
    lmgr[e].st := FAILED;
    lmgr[e].quiet := u.fresh;
    return;
  endif;
  lmgr[e].heard := true;
  lmgr[e].peer_tid := u.tid;
  if u.lm = LM_TRAIN_ACK & u.echo = lmgr[e].tid then
    lmgr[e].acked := true;
  endif;
  if lmgr[e].acked then
    go_up(e);
    lmgr[e].confirm_due := true;
  endif;
end;

procedure lm_receive(e: end_t; u: unit_t);
begin
  switch lmgr[e].st
  case DOWN, FAILED:
  case HANDSHAKE, RETRAIN:
    if u.lm = LM_CONFIRM then
      if lmgr[e].heard & u.tid = lmgr[e].peer_tid & u.echo = lmgr[e].tid then
        lmgr[e].acked := true;
        go_up(e);
        lmgr[e].confirm_due := true;
      endif;
    else
      training_word(e, u);
    endif;
  case UP:
    if u.lm = LM_CONFIRM then
      return;
    endif;
    if u.lm = LM_TRAIN_ACK & u.tid = lmgr[e].peer_tid & u.echo = lmgr[e].tid then
      -- the peer missed our confirm
      lmgr[e].confirm_due := true;
    elsif u.fresh then
      lmgr[e].st := FAILED;
      lmgr[e].quiet := true;
    else
      enter_retrain(e);
      training_word(e, u);
    endif;
  endswitch;
end;

------------------------------------------------------------------------
-- Start states

procedure link_start(p: part_t);
begin
  part := p;
  undefine resets;
  if p = PART_RETRY then faults := RetryFaults; else faults := FailureFaults; endif;
  for e: end_t do
    lmgr[e].st := DOWN;
    lmgr[e].in_reset := false;
    lmgr[e].tid := 0;
    lmgr[e].heard := false;
    lmgr[e].acked := false;
    lmgr[e].confirm_due := false;
    chan[e].count := 0;
  endfor;
  undefine tx;
  undefine rx;
  rx.buffers := 0;
  undefine src;
  undefine dst;
  undefine to_dst;
  undefine to_src;
end;

-- both ends just came up fresh
startstate "retry"
begin
  link_start(PART_RETRY);
  tx_fresh();
  rx_fresh();
  for e: end_t do
    lmgr[e].st := UP;
    undefine lmgr[e].tid;
    undefine lmgr[e].heard;
    undefine lmgr[e].acked;
    undefine lmgr[e].confirm_due;
  endfor;
end;

startstate "failure"
begin
  link_start(PART_FAILURE);
end;

startstate "session"
begin
  part := PART_SESSION;
  undefine faults;
  resets := SessionResets;
  undefine lmgr;
  undefine chan;
  undefine tx;
  undefine rx;
  src.resetting := false;
  src.fresh := true;
  dst.resetting := false;
  dst.known := false;
  undefine to_dst;
  undefine to_src;
end;

------------------------------------------------------------------------
-- Link rules

ruleset e: end_t do

  rule "bring-up starts fresh"
    part = PART_FAILURE & lmgr[e].st = DOWN & !lmgr[e].in_reset
  ==>
  begin
    lmgr[e].st := HANDSHAKE;
    start_training(e);
    if e = END_A then tx_fresh(); else rx_fresh(); endif;
  end;

  rule "send training word"
    part = PART_FAILURE & (lmgr[e].st = HANDSHAKE | lmgr[e].st = RETRAIN) & room(e)
    & (!OneLmInFlight | !lm_in_flight(e))
  ==>
  begin
    if lmgr[e].heard then send_lm(e, LM_TRAIN_ACK); else send_lm(e, LM_TRAIN); endif;
  end;

  -- A failed end announces itself with fresh training words until its rescue
  -- is over, so the peer fails without waiting for its own alignment loss.
  -- An end that a fresh peer word failed stays quiet, or the two ends would
  -- keep failing each other.
  rule "failed link sends a fresh training word"
    part = PART_FAILURE & lmgr[e].st = FAILED & !lmgr[e].quiet & room(e)
    & (!OneLmInFlight | !lm_in_flight(e))
  ==>
  begin
    send_lm(e, LM_TRAIN);
  end;

  rule "send confirm"
    part = PART_FAILURE & lmgr[e].st = UP & lmgr[e].confirm_due & room(e)
  ==>
  begin
    send_lm(e, LM_CONFIRM);
    lmgr[e].confirm_due := false;
  end;

  rule "handshake or retrain times out"
    part = PART_FAILURE & (lmgr[e].st = HANDSHAKE | lmgr[e].st = RETRAIN) & !old_in_flight(e)
    & faults > 0
  ==>
  begin
    faults := faults - 1;
    lmgr[e].st := FAILED;
    lmgr[e].quiet := false;
  end;

  rule "error counter starts a retrain"
    part != PART_SESSION & lmgr[e].st = UP
    & faults > 0
  ==>
  begin
    faults := faults - 1;
    enter_retrain(e);
  end;

  -- Without training words the join happens once everything the peer sent
  -- before its training word has arrived.
  rule "end joins the peer's retrain"
    part = PART_RETRY & lmgr[e].st = UP & lmgr[peer(e)].st = RETRAIN
    & chan[peer(e)].count = 0
  ==>
  begin
    enter_retrain(e);
  end;

  rule "failed link rescues and goes down"
    part != PART_SESSION & lmgr[e].st = FAILED
  ==>
  begin
    if e = END_A then
      kill_epoch();
      undefine tx;
    endif;
    lmgr[e].st := DOWN;
    undefine lmgr[e].quiet;
  end;

  rule "end is reset"
    part = PART_FAILURE & !lmgr[e].in_reset
    & faults > 0
  ==>
  begin
    faults := faults - 1;
    lmgr[e].st := DOWN;
    undefine lmgr[e].quiet;
    lmgr[e].in_reset := true;
    lmgr[e].tid := 0;
    lmgr[e].heard := false;
    lmgr[e].acked := false;
    undefine lmgr[e].peer_tid;
    lmgr[e].confirm_due := false;
    mark_old(e);
    if e = END_A then
      kill_epoch();
      undefine tx;
    else
      undefine rx;
      rx.buffers := 0;
    endif;
  end;

  rule "reset ends"
    part != PART_SESSION & lmgr[e].in_reset & !old_in_flight(e)
  ==>
  begin
    lmgr[e].in_reset := false;
  end;

  rule "channel loses a unit"
    part != PART_SESSION & chan[e].count > 0
  ==>
  begin
    pop(e);
  end;

  rule "channel duplicates a unit"
    part = PART_RETRY & chan[e].count > 0 & room(e) & chan[e].units[0].kind != U_LM
  ==>
  begin
    duplicate_head(e);
  end;

endruleset;

rule "retrain completes"
  part = PART_RETRY & lmgr[END_A].st = RETRAIN & lmgr[END_B].st = RETRAIN
  & chan[END_A].count = 0 & chan[END_B].count = 0
==>
begin
  go_up(END_A);
  go_up(END_B);
end;

rule "A writes a cell into the ring"
  part != PART_SESSION & lmgr[END_A].st = UP & written_count() < RingSlots
  & (part = PART_RETRY | tx.wgid < FailureCells)
==>
begin
  tx.delivered[nts() % RingSlots] := false;
  tx.wgid := (tx.wgid + 1) % GidMod;
end;

rule "A sends a cell"
  part != PART_SESSION & lmgr[END_A].st = UP & room(END_A)
  & (tx.ptr != tx.sent | (tx.ptr != nts() & !tx.xoff))
==>
var u: unit_t;
begin
  undefine u;
  u.kind := U_CELL;
  u.gid := gid_of(tx.ptr);
  u.cur := true;
  send_unit(END_A, u);
  if tx.ptr = tx.sent then tx.sent := next_seq(tx.sent); endif;
  tx.ptr := next_seq(tx.ptr);
end;

-- The replay timer runs whenever sent cells are unacknowledged and can
-- expire at any moment.
rule "A replay timer expires"
  part != PART_SESSION & lmgr[END_A].st = UP & sent_count() > 0
==>
begin
  start_replay();
end;

ruleset corrupt: boolean do
  rule "B receives a cell"
    part != PART_SESSION & chan[END_A].count > 0 & chan[END_A].units[0].kind = U_CELL
    & (part = PART_RETRY | !corrupt)
  ==>
  var u: unit_t;
  begin
    u := chan[END_A].units[0];
    pop(END_A);
    rx_cell(u, corrupt);
  end;
endruleset;

rule "B receives a training word"
  part != PART_SESSION & chan[END_A].count > 0 & chan[END_A].units[0].kind = U_LM
==>
var u: unit_t;
begin
  u := chan[END_A].units[0];
  pop(END_A);
  lm_receive(END_B, u);
end;

rule "B receives an unexpected unit"
  part != PART_SESSION & chan[END_A].count > 0
  & chan[END_A].units[0].kind != U_CELL & chan[END_A].units[0].kind != U_LM
==>
begin
  error "B received a unit A never sends";
end;

rule "A receives a unit"
  part != PART_SESSION & chan[END_B].count > 0
==>
var u: unit_t;
begin
  u := chan[END_B].units[0];
  pop(END_B);
  switch u.kind
  case U_ACK:
    if lmgr[END_A].st = UP then tx_ack(u.seq, false); endif;
  case U_NAK:
    if lmgr[END_A].st = UP then tx_ack(u.seq, true); endif;
  case U_LM:
    lm_receive(END_A, u);
  else
    error "A received a unit B never sends";
  endswitch;
end;

rule "B ack latency timer expires"
  part != PART_SESSION & lmgr[END_B].st = UP & rx.ack_timer
==>
begin
  rx_send(U_ACK);
end;

-- Flow-control words are not retried and are refreshed, so the model lets
-- the peer's XOFF come and go at any time.
rule "A sees the peer's flow control change"
  part = PART_RETRY & lmgr[END_A].st = UP
==>
begin
  tx.xoff := !tx.xoff;
end;

rule "B egress takes a cell"
  part != PART_SESSION & rx.buffers > 0
==>
begin
  rx.buffers := rx.buffers - 1;
end;

------------------------------------------------------------------------
-- Session helpers

-- every message that names a session falls one session further behind
procedure age_all();
begin
  for i: bag_slot_t do
    if !isundefined(to_dst[i].fresh) then
      if !to_dst[i].fresh then
        assert to_dst[i].age < AgeMax "age bound of the model reached";
        to_dst[i].age := to_dst[i].age + 1;
      endif;
    endif;
    if !isundefined(to_src[i].session) then
      assert to_src[i].age < AgeMax "age bound of the model reached";
      to_src[i].age := to_src[i].age + 1;
    endif;
  endfor;
  if !src.fresh then
    assert src.lag < AgeMax "age bound of the model reached";
    src.lag := src.lag + 1;
  endif;
end;

-- The hold-off lasts longer than a cell can live in the fabric, so when it
-- is over every cell in flight was sent after the last opening.
function hold_off(): boolean;
begin
  for i: bag_slot_t do
    if !isundefined(to_dst[i].fresh) then
      if !to_dst[i].fresh then
        if to_dst[i].age > 0 then return true; endif;
      endif;
    endif;
    if !isundefined(to_src[i].session) then
      if to_src[i].age > 0 then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure dst_open_next();
begin
  dst.session := (dst.session + 1) % SessionMod;
  dst.synced := false;
  dst.answer := true;
  dst.pending := false;
  age_all();
end;

procedure dst_receive(m: to_dst_t);
begin
  if m.fresh then
    if !dst.known then
      assert src.fresh "fresh request from a source that has adopted";
      dst.known := true;
      dst.session := 1;
      dst.synced := false;
      dst.answer := true;
      dst.pending := false;
    elsif dst.synced then
      if SessionHoldOff & hold_off() then
        dst.pending := true;
      else
        dst_open_next();
      endif;
    else
      dst.answer := true;
    endif;
  elsif !dst.known then
    assert src.fresh | m.session = src.session "destination learned a stale session";
    dst.known := true;
    dst.session := (m.session + 1) % SessionMod;
    dst.synced := false;
    dst.answer := false;
    dst.pending := false;
    if !src.fresh then src.lag := 1; endif;
    for i: bag_slot_t do
      if !isundefined(to_dst[i].fresh) then
        if !to_dst[i].fresh then to_dst[i].age := 1; endif;
      endif;
      assert isundefined(to_src[i].session) "credit cell in flight while the destination knew nothing";
    endfor;
  elsif m.session = dst.session then
    assert m.age = 0 "destination accepted a cell of an older session";
    dst.synced := true;
  endif;
end;

procedure src_adopt(m: to_src_t);
begin
  src.session := m.session;
  src.fresh := false;
  src.lag := m.age;
end;

procedure src_receive(m: to_src_t);
var ahead: session_t;
begin
  if src.fresh then
    if AnswerExemption then
      if m.answer then src_adopt(m); endif;
    elsif m.session >= 1 & m.session <= SessionAhead then
      src_adopt(m);
    endif;
    return;
  endif;
  ahead := (m.session + SessionMod - src.session) % SessionMod;
  if ahead >= 1 & ahead <= SessionAhead then
    assert m.age < src.lag "stale credit cell restarted a synchronized context";
    src_adopt(m);
  endif;
end;

------------------------------------------------------------------------
-- Session rules

ruleset i: bag_slot_t do

  rule "S sends a VOQ-state or data cell"
    part = PART_SESSION & !src.resetting & !dst.resetting & isundefined(to_dst[i].fresh)
  ==>
  begin
    to_dst[i].fresh := src.fresh;
    if !src.fresh then
      to_dst[i].session := src.session;
      to_dst[i].age := src.lag;
    endif;
  end;

  rule "D sends a credit cell"
    part = PART_SESSION & !src.resetting & !dst.resetting & dst.known
    & isundefined(to_src[i].session)
  ==>
  begin
    to_src[i].session := dst.session;
    to_src[i].answer := dst.answer & !dst.synced;
    to_src[i].age := 0;
  end;

  rule "D receives a cell"
    part = PART_SESSION & !isundefined(to_dst[i].fresh)
  ==>
  var m: to_dst_t;
  begin
    m := to_dst[i];
    undefine to_dst[i];
    dst_receive(m);
  end;

  rule "S receives a credit cell"
    part = PART_SESSION & !isundefined(to_src[i].session)
  ==>
  var m: to_src_t;
  begin
    m := to_src[i];
    undefine to_src[i];
    src_receive(m);
  end;

  rule "fabric loses a cell toward D"
    part = PART_SESSION & !isundefined(to_dst[i].fresh)
  ==>
  begin
    undefine to_dst[i];
  end;

  rule "fabric loses a cell toward S"
    part = PART_SESSION & !isundefined(to_src[i].session)
  ==>
  begin
    undefine to_src[i];
  end;

  ruleset j: bag_slot_t do
    rule "fabric duplicates a cell toward D"
      part = PART_SESSION & !isundefined(to_dst[i].fresh) & isundefined(to_dst[j].fresh)
    ==>
    begin
      to_dst[j] := to_dst[i];
    end;

    rule "fabric duplicates a cell toward S"
      part = PART_SESSION & !isundefined(to_src[i].session) & isundefined(to_src[j].session)
    ==>
    begin
      to_src[j] := to_src[i];
    end;
  endruleset;

endruleset;

-- A reset card is unreachable, so cells toward it are dropped, and it stays
-- down longer than any cell it sent can live in the fabric.
rule "S is reset"
  part = PART_SESSION & !src.resetting
  & resets > 0
==>
begin
  resets := resets - 1;
  src.resetting := true;
  src.fresh := true;
  undefine src.session;
  undefine src.lag;
  undefine to_src;
end;

rule "S comes back"
  part = PART_SESSION & src.resetting
  & forall i: bag_slot_t do isundefined(to_dst[i].fresh) endforall
==>
begin
  src.resetting := false;
end;

rule "D session hold-off ends"
  part = PART_SESSION & !dst.resetting & dst.known & dst.pending & !hold_off()
==>
begin
  dst_open_next();
end;

rule "D is reset"
  part = PART_SESSION & !dst.resetting
  & resets > 0
==>
begin
  resets := resets - 1;
  dst.resetting := true;
  dst.known := false;
  undefine dst.session;
  undefine dst.synced;
  undefine dst.answer;
  undefine dst.pending;
  undefine to_dst;
end;

rule "D comes back"
  part = PART_SESSION & dst.resetting
  & forall i: bag_slot_t do isundefined(to_src[i].session) endforall
==>
begin
  dst.resetting := false;
end;

------------------------------------------------------------------------
-- Properties

invariant "ring pointers ordered"
  part != PART_SESSION & !isundefined(tx.wgid)
  -> (written_count() <= RingSlots
      & dist(next_seq(tx.ackd), tx.ptr) <= sent_count()
      & sent_count() <= written_count());

invariant "receiver between ACKD and the highest sent"
  part != PART_SESSION & !isundefined(tx.wgid) & !isundefined(rx.cur)
  -> (!rx.cur | dist(next_seq(tx.ackd), nrs()) <= sent_count());

invariant "source session trails the destination by its lag"
  part = PART_SESSION & !src.fresh & !isundefined(src.lag) & dst.known & !dst.resetting
  -> (src.session + src.lag) % SessionMod = dst.session;

invariant "retrain of a consistent pair never fails"
  part = PART_RETRY -> (lmgr[END_A].st != FAILED & lmgr[END_B].st != FAILED);

liveness "link comes up with nothing outstanding"
  part != PART_SESSION
  -> (lmgr[END_A].st = UP & lmgr[END_B].st = UP & written_count() = 0);

liveness "pair resynchronizes"
  part = PART_SESSION
  -> (!src.resetting & !dst.resetting & !src.fresh & dst.known & dst.synced
      & src.session = dst.session);

cover "sequence wraps"
  part != PART_SESSION & !isundefined(rx.ngid) & rx.ngid = SeqMod + 1;

cover "ring full"
  part != PART_SESSION & !isundefined(tx.wgid) & written_count() = RingSlots;

cover "retrain completes with cells outstanding"
  part != PART_SESSION & lmgr[END_A].st = UP & lmgr[END_B].st = UP
  & !isundefined(tx.wgid) & tx.ptr != tx.sent & tx.replay_num = 0;

cover "destination opens a session for a synced source"
  part = PART_SESSION & !src.fresh & !isundefined(src.lag) & src.lag = 1
  & dst.known & dst.answer;

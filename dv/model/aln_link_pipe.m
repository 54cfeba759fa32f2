-- Alnaslink-CF aln_ltx and aln_lrx retry path, cycle by cycle

const
  SeqMod: 4;
  DupWindow: 2;
  RingSlots: 2;
  GidMod: 8;
  CellWords: 2;
  CellBuffers: 1;
  ReplayLimit: 4;
  AckCancelsExpiry: true;
  ReuseFreedSlotAtOnce: false;

type
  seq_t: 0..SeqMod-1;
  gid_t: 0..GidMod-1;
  slot_t: 0..RingSlots-1;
  word_t: 0..CellWords-1;
  mode_t: enum { TX_UP, TX_RETRAIN };
  word_kind_t: enum { W_IDLE, W_ALIGN, W_HEADER, W_DATA };
  ctrl_kind_t: enum { C_NONE, C_ACK, C_NAK };

  -- gid is ghost: the cell a ring word was read from
  link_word_t: record
    kind: word_kind_t;
    gid: gid_t;
    bad: boolean;
  end;

  ctrl_word_t: record
    kind: ctrl_kind_t;
    seq: seq_t;
  end;

  ring_slot_t: record
    gid: gid_t;
    delivered: boolean;
  end;

  ltx_t: record
    mode: mode_t;
    wgid: gid_t;
    ackd: seq_t;
    sent: seq_t;
    ptr: seq_t;
    busy: boolean;
    cell: seq_t;
    word: word_t;
    restart: boolean;
    retrain: boolean;
    replay_num: 0..ReplayLimit-1;
    out: link_word_t;
  end;

  lrx_t: record
    ngid: gid_t;
    nak_scheduled: boolean;
    ack_timer: boolean;
    hunting: boolean;
    in_cell: boolean;
    header_gid: gid_t;
    header_bad: boolean;
    words: word_t;
    mixed: boolean;
    buffers: 0..CellBuffers;
    ack_req: boolean;
    nak_req: boolean;
  end;

var
  tx: ltx_t;
  ring: array [slot_t] of ring_slot_t;
  rx: lrx_t;
  fwd: link_word_t;
  rev: ctrl_word_t;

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

function nts(): seq_t;
begin
  return tx.wgid % SeqMod;
end;

function nrs(): seq_t;
begin
  return rx.ngid % SeqMod;
end;

function written_count(): seq_t;
begin
  return dist(next_seq(tx.ackd), nts());
end;

function sent_count(): seq_t;
begin
  return dist(next_seq(tx.ackd), tx.sent);
end;

function in_sent_range(s: seq_t): boolean;
begin
  return dist(tx.ackd, s) <= sent_count();
end;

function quiet(): boolean;
begin
  return !tx.busy & tx.out.kind = W_IDLE & fwd.kind = W_IDLE & rev.kind = C_NONE
    & !rx.in_cell;
end;

------------------------------------------------------------------------
-- aln_ltx: issue one word, reading the ring before this cycle's write

procedure replay_request();
begin
  if !tx.restart & !tx.retrain then
    if tx.replay_num = ReplayLimit - 1 then
      tx.replay_num := 0;
      tx.retrain := true;
    else
      tx.replay_num := tx.replay_num + 1;
      tx.restart := true;
    endif;
  endif;
end;

procedure issue(xoff: boolean);
var slot: slot_t;
begin
  undefine tx.out;
  tx.out.kind := W_IDLE;

  if tx.busy then
    slot := tx.cell % RingSlots;
    tx.out.kind := W_DATA;
    tx.out.gid := ring[slot].gid;
    tx.out.bad := false;
    if tx.word = CellWords - 1 then
      tx.busy := false;
      undefine tx.cell;
      tx.word := 0;
    else
      tx.word := tx.word + 1;
    endif;
    return;
  endif;

  if tx.mode = TX_RETRAIN then
    return;
  endif;

  if tx.retrain then
    tx.mode := TX_RETRAIN;
    tx.retrain := false;
    tx.restart := false;
    return;
  endif;

  -- a replay starts with an alignment word
  if tx.restart then
    tx.restart := false;
    if sent_count() > 0 then
      tx.ptr := next_seq(tx.ackd);
      tx.out.kind := W_ALIGN;
      tx.out.bad := false;
      return;
    endif;
  endif;

  if tx.ptr != tx.sent | (tx.ptr != nts() & !xoff) then
    slot := tx.ptr % RingSlots;
    tx.out.kind := W_HEADER;
    tx.out.gid := ring[slot].gid;
    tx.out.bad := false;
    tx.busy := true;
    tx.cell := tx.ptr;
    tx.word := 1;
    if tx.ptr = tx.sent then tx.sent := next_seq(tx.sent); endif;
    tx.ptr := next_seq(tx.ptr);
  endif;
end;

-- free ACKD+1 .. s; the send pointer never points at a freed slot
procedure free_to(s: seq_t);
var replayed_past: boolean;
begin
  replayed_past := dist(next_seq(tx.ackd), tx.ptr) > dist(next_seq(tx.ackd), s);
  while tx.ackd != s do
    tx.ackd := next_seq(tx.ackd);
    assert ring[tx.ackd % RingSlots].delivered "sender freed a cell the receiver has not passed up";
    undefine ring[tx.ackd % RingSlots].delivered;
  endwhile;
  if !replayed_past then
    tx.ptr := next_seq(tx.ackd);
  endif;
end;

-- returns true when the word made progress
function peer_ctrl(c: ctrl_word_t): boolean;
var progress: boolean;
begin
  progress := false;
  if c.kind = C_NONE | tx.mode != TX_UP then
    return false;
  endif;
  if !in_sent_range(c.seq) then
    error "Ack or Nak outside the sent range";
  endif;
  if c.seq != tx.ackd then
    free_to(c.seq);
    tx.replay_num := 0;
    progress := true;
  endif;
  if c.kind = C_NAK & sent_count() > 0 then
    replay_request();
  endif;
  if sent_count() = 0 then
    tx.restart := false;
  endif;
  return progress;
end;

------------------------------------------------------------------------
-- aln_lrx: one word from the link

procedure rx_nak();
begin
  if !rx.nak_scheduled then
    rx.nak_scheduled := true;
    rx.nak_req := true;
  endif;
end;

procedure rx_framing_error();
begin
  rx.hunting := true;
  rx.in_cell := false;
  undefine rx.header_gid;
  undefine rx.header_bad;
  undefine rx.mixed;
  rx.words := 0;
  rx_nak();
end;

procedure rx_cell_end();
var s: seq_t;
var slot: slot_t;
begin
  rx.in_cell := false;
  if rx.header_bad then
    rx_nak();
  else
    s := rx.header_gid % SeqMod;
    if s = nrs() then
      if rx.buffers < CellBuffers then
        assert !rx.mixed "receiver passed up a cell with words of two cells";
        assert rx.header_gid = rx.ngid "receiver skipped or repeated a cell";
        slot := s % RingSlots;
        assert dist(next_seq(tx.ackd), s) < written_count() "receiver passed up a cell the sender no longer holds";
        assert ring[slot].gid = rx.header_gid & !ring[slot].delivered "receiver passed up a cell twice";
        ring[slot].delivered := true;
        rx.ngid := (rx.ngid + 1) % GidMod;
        rx.buffers := rx.buffers + 1;
        rx.nak_scheduled := false;
        rx.ack_timer := true;
      else
        rx_nak();
      endif;
    elsif dist(s, nrs()) >= 1 & dist(s, nrs()) <= DupWindow then
      rx.ack_req := true;
    else
      rx_nak();
    endif;
  endif;
  undefine rx.header_gid;
  undefine rx.header_bad;
  undefine rx.mixed;
  rx.words := 0;
end;

procedure rx_word(w: link_word_t);
begin
  if w.kind = W_IDLE then
    return;
  endif;
  if rx.hunting then
    if w.kind = W_ALIGN & !w.bad then rx.hunting := false; endif;
    return;
  endif;
  if rx.in_cell then
    if w.kind != W_DATA then
      error "cell interrupted by another unit";
    endif;
    rx.header_bad := rx.header_bad | w.bad;
    rx.mixed := rx.mixed | w.gid != rx.header_gid;
    if rx.words = CellWords - 1 then
      rx_cell_end();
    else
      rx.words := rx.words + 1;
    endif;
    return;
  endif;
  -- a corrupted first word cannot be parsed
  if w.bad then
    rx_framing_error();
    return;
  endif;
  switch w.kind
  case W_ALIGN:
  case W_HEADER:
    rx.in_cell := true;
    rx.header_gid := w.gid;
    rx.header_bad := false;
    rx.mixed := false;
    rx.words := 1;
  else
    error "data word outside a cell";
  endswitch;
end;

------------------------------------------------------------------------
-- Start state: the link has just come up fresh

startstate
begin
  undefine tx;
  tx.mode := TX_UP;
  tx.wgid := 0;
  tx.ackd := SeqMod - 1;
  tx.sent := 0;
  tx.ptr := 0;
  tx.busy := false;
  tx.word := 0;
  tx.restart := false;
  tx.retrain := false;
  tx.replay_num := 0;
  tx.out.kind := W_IDLE;
  undefine ring;
  undefine rx;
  rx.ngid := 0;
  rx.nak_scheduled := false;
  rx.ack_timer := false;
  rx.hunting := false;
  rx.in_cell := false;
  rx.words := 0;
  rx.buffers := 0;
  rx.ack_req := false;
  rx.nak_req := false;
  undefine fwd;
  fwd.kind := W_IDLE;
  undefine rev;
  rev.kind := C_NONE;
end;

------------------------------------------------------------------------
-- One clock cycle. The inputs are the PCS strobe, a ring write from the
-- spray, the peer's XOFF, a replay-timer expiry, the ack-latency timer,
-- the egress popping a cell, and corruption on either wire.

ruleset strobe: boolean; write: boolean; xoff: boolean; expire: boolean;
        ack_expire: boolean; pop: boolean; bad_fwd: boolean; bad_rev: boolean do
rule "clock"
  (!write | written_count() < RingSlots | ReuseFreedSlotAtOnce)
  & (!expire | (sent_count() > 0 & tx.mode = TX_UP))
  & (!ack_expire | rx.ack_timer)
  & (!pop | rx.buffers > 0)
  & (!bad_fwd | fwd.kind != W_IDLE)
  & (!bad_rev | rev.kind != C_NONE)
  & (!xoff | (!tx.busy & tx.ptr = tx.sent & tx.ptr != nts()))
==>
var arrived: link_word_t;
var ctrl: ctrl_word_t;
var send: ctrl_word_t;
var slot: slot_t;
var progress: boolean;
var free_before: seq_t;
begin
  arrived := fwd;
  if bad_fwd then arrived.bad := true; endif;
  ctrl := rev;
  if bad_rev then
    undefine ctrl;
    ctrl.kind := C_NONE;
  endif;
  free_before := written_count();

  -- transmit side of the receiving end picks Nak before Ack
  undefine send;
  send.kind := C_NONE;
  if rx.nak_req then
    send.kind := C_NAK;
    send.seq := prev_seq(nrs());
    rx.nak_req := false;
    rx.ack_req := false;
    rx.ack_timer := false;
  elsif rx.ack_req then
    send.kind := C_ACK;
    send.seq := prev_seq(nrs());
    rx.ack_req := false;
    rx.ack_timer := false;
  endif;

  -- ltx word out and ring read
  if strobe then
    fwd := tx.out;
    issue(xoff);
  else
    undefine fwd;
    fwd.kind := W_IDLE;
  endif;

  -- Ack or Nak from the peer, then the replay timer
  progress := peer_ctrl(ctrl);
  if expire & sent_count() > 0 & !(AckCancelsExpiry & progress) then
    replay_request();
  endif;

  -- ring write lands after the read of this cycle
  if write & (free_before < RingSlots | (ReuseFreedSlotAtOnce & written_count() < RingSlots)) then
    slot := nts() % RingSlots;
    ring[slot].gid := tx.wgid;
    ring[slot].delivered := false;
    tx.wgid := (tx.wgid + 1) % GidMod;
  endif;

  -- receiver
  rx_word(arrived);
  if ack_expire & rx.ack_timer then
    rx.ack_req := true;
    rx.ack_timer := false;
  endif;
  if pop then
    rx.buffers := rx.buffers - 1;
  endif;

  rev := send;

  -- Retrain completes once the link is quiet: both ends keep their
  -- sequence state and the sender replays from ACKD+1.
  if tx.mode = TX_RETRAIN & quiet() then
    tx.mode := TX_UP;
    tx.restart := sent_count() > 0;
    rx.nak_scheduled := false;
    rx.ack_req := false;
    rx.nak_req := false;
    rx.ack_timer := false;
    rx.hunting := false;
  endif;
end;
endruleset;

------------------------------------------------------------------------
-- Properties

invariant "ring pointers ordered"
  written_count() <= RingSlots
  & dist(next_seq(tx.ackd), tx.ptr) <= sent_count()
  & sent_count() <= written_count();

invariant "receiver between ACKD and the highest sent"
  dist(next_seq(tx.ackd), nrs()) <= sent_count();

liveness "nothing outstanding"
  tx.mode = TX_UP & written_count() = 0 & !rx.hunting;

cover "Nak during a replay"
  tx.restart & tx.busy & dist(next_seq(tx.ackd), tx.cell) < dist(next_seq(tx.ackd), tx.sent) - 1;

cover "rollover in the middle of a cell"
  tx.retrain & tx.busy;

cover "freed slot rewritten while its cell is read out"
  tx.busy & dist(next_seq(tx.ackd), tx.cell) >= written_count();

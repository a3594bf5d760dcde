-- Link encryption epochs over the retry handshake

const
  W: 4;
  ENTRIES: 5;
  NMSG: 2;
  FAULTS: 1;
  RETRAINS: 1;
  CHAN: 3;
  BACK: 2;
  EPOCH_LEN: 2;
  -- Each run takes both IDE.MAC bounds, 1 below EPOCH_LEN and 2 equal to it
  MAXBOUND: 2;
  -- EPOCH_LEN plus the one all-data flit that a header owes here
  LONGEST: 3;
  IDLES: 1;
  NKEYS: 2;
  MAXIDX: 7;
  REQUIRED: false;

type
  seq_t: 0..W;
  cnt_t: 0..ENTRIES;
  id_t: 0..NMSG;
  fill_t: 0..CHAN;
  pos_t: 0..CHAN - 1;
  slot_t: 0..1;
  key_t: 0..NKEYS;
  idx_t: 0..MAXIDX;
  mark_t: 0..MAXIDX + 1;
  len_t: 0..LONGEST + 1;
  bound_t: 1..MAXBOUND;
  ahead_t: 0..MAXBOUND + 3;
  gap_t: 0..IDLES;

  kind_t: enum { F_PROTO, F_DATA, F_START, F_IDLE, F_MAC, F_STALE,
                 F_FRAME, F_ACK, F_BAD, F_REQ, F_ACKS };
  owe_t: enum { O_NONE, O_PART, O_FULL };
  local_t: enum { L_NORMAL, L_REQ, L_WAIT };

  -- seq is a checker field on retryable flits, Echo_Eseq on Retry.Ack and Eseq
  -- on Retry.Req. key, idx, epoch and count stand for the keystream and the tag.
  -- F_REQ (Frame and Retry.Req) and F_ACKS (acknowledgments) only go back.
  flit_t: record
    kind: kind_t;
    seq: seq_t;
    id: id_t;
    fin: boolean;
    hdr: boolean;
    owes: owe_t;
    es: boolean;
    enc: boolean;
    key: key_t;
    idx: idx_t;
    epoch: idx_t;
    count: len_t;
    slot: slot_t;
    acks: cnt_t;
  end;

  chan_t: record
    fill: fill_t;
    flit: array [pos_t] of flit_t;
  end;

  -- Encryption state that each end keeps: key slots, key in use, keystream
  -- index, open epoch and the flits ahead of a pending IDE.MAC
  ide_t: record
    active: boolean;
    key: key_t;
    use_slot: slot_t;
    idx: idx_t;
    epoch: idx_t;
    count: len_t;
    ahead: ahead_t;
    slot_key: array [slot_t] of key_t;
    fresh: array [slot_t] of boolean;
  end;

  tx_t: record
    wr: seq_t;
    unacked: cnt_t;
    buf: array [seq_t] of flit_t;
    replaying: boolean;
    rp: seq_t;
    ack_due: boolean;
    ack_echo: seq_t;
    sent: id_t;
    owed: owe_t;
    ide: ide_t;
    mac_pending: boolean;
    mac_epoch: idx_t;
    mac_count: len_t;
    starting: boolean;
    start_slot: slot_t;
    start_sent: boolean;
    idles: gap_t;
  end;

  rx_t: record
    lrsm: local_t;
    eseq: seq_t;
    discard: cnt_t;
    after_frame: boolean;
    owed: owe_t;
    delivered: id_t;
    acks: cnt_t;
    ide: ide_t;
    pending: boolean;
    pend_epoch: idx_t;
    pend_count: len_t;
    gap: gap_t;
  end;

var
  tx: tx_t;
  rx: rx_t;
  chan: chan_t;
  back: chan_t;
  bound: bound_t;
  phy_up: boolean;
  faults: 0..FAULTS;
  retrains: 0..RETRAINS;
  keys_used: 0..NKEYS;
  used_idx: array [key_t] of mark_t;
  used_epoch: array [key_t] of mark_t;

function inc(s: seq_t; n: cnt_t): seq_t;
begin
  return (s + n) % ENTRIES;
end;

function dist(a: seq_t; b: seq_t): cnt_t;
begin
  return (a + ENTRIES - b) % ENTRIES;
end;

function free_entries(): cnt_t;
begin
  return ENTRIES - tx.unacked;
end;

-- New flits go when no Retry.Ack or replay waits
function sendable(): boolean;
begin
  return phy_up & !tx.ack_due & !tx.replaying & chan.fill < CHAN;
end;

function further(o: owe_t): cnt_t;
begin
  if o = O_NONE then
    return 0;
  end;
  return 1;
end;

-- A flit with a new header keeps the IDE.MAC bound, counting itself and the
-- flits its owed chunks take. A flit that closes an epoch by length is the
-- first of the new epoch ahead of the IDE.MAC.
function bound_ok(t: owe_t): boolean;
begin
  if tx.mac_pending then
    return tx.ide.ahead + 1 + further(t) <= bound;
  elsif tx.ide.active & tx.ide.count >= EPOCH_LEN then
    return 1 + further(t) <= bound;
  end;
  return true;
end;

procedure send_on(var c: chan_t; f: flit_t);
begin
  assert c.fill < CHAN "channel overflow";
  c.flit[c.fill] := f;
  c.fill := c.fill + 1;
end;

procedure push(f: flit_t);
begin
  send_on(chan, f);
end;

procedure drop(var c: chan_t; p: pos_t);
begin
  for i: pos_t do
    if i >= p & i + 1 < c.fill then
      c.flit[i] := c.flit[i + 1];
    end;
  end;
  c.fill := c.fill - 1;
  undefine c.flit[c.fill];
end;

function blank(k: kind_t): flit_t;
var f: flit_t;
begin
  undefine f;
  f.kind := k;
  f.fin := false;
  f.hdr := false;
  f.owes := O_NONE;
  f.es := false;
  f.enc := false;
  return f;
end;

-- Write the replay buffer and send
procedure send_retryable(f: flit_t);
var g: flit_t;
begin
  assert isundefined(tx.buf[tx.wr].kind) "unacknowledged entry overwritten";
  assert tx.unacked < W "more than W unacknowledged";
  g := f;
  g.seq := tx.wr;
  tx.buf[tx.wr] := g;
  push(g);
  tx.wr := inc(tx.wr, 1);
  tx.unacked := tx.unacked + 1;
end;

-- Free acknowledged entries, oldest first
procedure release(n: cnt_t);
var oldest: seq_t;
begin
  assert n <= tx.unacked "acknowledged more than sent";
  oldest := dist(tx.wr, tx.unacked);
  for i: cnt_t do
    if i < n then
      undefine tx.buf[inc(oldest, i)];
    end;
  end;
  tx.unacked := tx.unacked - n;
end;

-- Close an open epoch, giving its number and flit count
procedure close_open(var s: ide_t; var epoch: idx_t; var count: len_t);
begin
  epoch := s.epoch;
  count := s.count;
  s.ahead := 0;
  s.epoch := s.epoch + 1;
  s.count := 0;
end;

-- Close the open epoch and take its tag mask
procedure close_epoch();
begin
  assert !tx.mac_pending "second epoch closed before the IDE.MAC";
  assert used_epoch[tx.ide.key] <= tx.ide.epoch "tag mask counter block used twice";
  used_epoch[tx.ide.key] := tx.ide.epoch + 1;
  tx.mac_pending := true;
  close_open(tx.ide, tx.mac_epoch, tx.mac_count);
end;

-- Encrypt a protocol or all-data flit and place it in an epoch
procedure protect(var f: flit_t);
begin
  if tx.ide.active then
    assert used_idx[tx.ide.key] <= tx.ide.idx "keystream counter block used twice";
    used_idx[tx.ide.key] := tx.ide.idx + 1;
    f.enc := true;
    f.key := tx.ide.key;
    f.idx := tx.ide.idx;
    tx.ide.idx := tx.ide.idx + 1;

    -- Start an epoch at a protocol flit
    if f.kind = F_PROTO then
      if tx.ide.count >= EPOCH_LEN & !tx.mac_pending then
        close_epoch();
      end;
      f.es := (tx.ide.count = 0);
    end;

    tx.ide.count := tx.ide.count + 1;
    f.epoch := tx.ide.epoch;
    if tx.mac_pending then
      tx.ide.ahead := tx.ide.ahead + 1;
    end;
  end;
end;

-- Answer a Retry.Req at the transmitter
procedure answer_req(eseq: seq_t);
var oldest: seq_t;
begin
  oldest := dist(tx.wr, tx.unacked);
  assert dist(eseq, oldest) <= tx.unacked "Retry.Req outside unacknowledged range";
  tx.ack_due := true;
  tx.ack_echo := eseq;
  tx.replaying := false;
  undefine tx.rp;
end;

procedure deliver();
begin
  rx.delivered := rx.delivered + 1;
end;

-- Decrypt and hash a protected flit at the receiver
procedure rx_protected(f: flit_t);
begin
  if !rx.ide.active then
    assert !f.enc "encrypted flit before IDE.Start";
    assert !REQUIRED "protocol flit in clear while encryption is required";
    return;
  end;

  assert rx.gap = 0 "protected flit before the receiver has its keystream";
  assert f.enc & f.key = rx.ide.key & f.idx = rx.ide.idx "keystream differs from the transmitter's";
  rx.ide.idx := rx.ide.idx + 1;

  -- Close the open epoch at an epoch-start bit
  if f.kind = F_PROTO & f.es then
    assert !rx.pending "epoch closed before the IDE.MAC of the one before it";
    if rx.ide.count > 0 then
      rx.pending := true;
      close_open(rx.ide, rx.pend_epoch, rx.pend_count);
    end;
  else
    assert rx.ide.count > 0 "epoch without its epoch-start bit";
  end;

  rx.ide.count := rx.ide.count + 1;
  assert rx.ide.count <= LONGEST "epoch longer than the longest epoch";
  assert f.epoch = rx.ide.epoch "flit hashed into another epoch than at the transmitter";
  if rx.pending then
    rx.ide.ahead := rx.ide.ahead + 1;
    assert rx.ide.ahead <= bound "more flits than the bound ahead of the IDE.MAC";
  end;
end;

-- Accept a good retryable flit at the receiver
procedure accept(f: flit_t);
begin
  assert f.seq = rx.eseq "sequence out of step";
  assert f.kind != F_STALE "acknowledged flit accepted again";

  -- Take owed chunks
  if f.kind = F_START | f.kind = F_IDLE | f.kind = F_MAC then
    assert rx.owed = O_NONE "IDE flit where chunks are owed";
  elsif rx.owed = O_FULL then
    assert f.kind = F_DATA "chunks owed but no all-data flit";
    rx.owed := O_NONE;
    deliver();
  elsif rx.owed = O_PART then
    assert f.kind = F_PROTO & f.fin "chunks owed but not finished";
    rx.owed := O_NONE;
    deliver();
  else
    assert f.kind != F_DATA "all-data flit with nothing owed";
    assert !f.fin "chunks with nothing owed";
  end;

  if f.kind = F_PROTO & f.hdr then
    assert f.id = rx.delivered "message out of order or repeated";
    if f.owes = O_NONE then
      deliver();
    else
      rx.owed := f.owes;
    end;
  end;

  switch f.kind
  case F_PROTO, F_DATA:
    rx_protected(f);

  case F_START:
    assert rx.gap = 0 "IDE.Start inside the gap";
    assert !rx.pending & rx.ide.count = 0 "IDE.Start with an epoch left without its IDE.MAC";
    assert rx.ide.fresh[f.slot] "IDE.Start names a receive slot not written since its last use";
    rx.ide.active := true;
    rx.ide.key := rx.ide.slot_key[f.slot];
    rx.ide.use_slot := f.slot;
    rx.ide.fresh[f.slot] := false;
    rx.ide.idx := 0;
    rx.ide.epoch := 0;
    rx.ide.count := 0;
    rx.gap := IDLES;

  case F_IDLE:
    assert rx.gap > 0 "IDE.Idle outside the gap";
    rx.gap := rx.gap - 1;

  case F_MAC:
    assert rx.ide.active & rx.gap = 0 "IDE.MAC with no key";
    assert f.key = rx.ide.key "tag mask under another key";
    if !rx.pending then
      assert rx.ide.count > 0 "IDE.MAC with no epoch to close";
      close_open(rx.ide, rx.pend_epoch, rx.pend_count);
    end;
    assert f.epoch = rx.pend_epoch & f.count = rx.pend_count "tag mismatch";
    rx.pending := false;
    rx.ide.ahead := 0;
    undefine rx.pend_epoch;
    undefine rx.pend_count;
  end;

  rx.eseq := inc(rx.eseq, 1);
  assert rx.acks < W "acknowledge count overflow";
  rx.acks := rx.acks + 1;
end;

procedure receive(f: flit_t);
var was_frame: boolean;
begin
  was_frame := rx.after_frame;
  rx.after_frame := (f.kind = F_FRAME);

  -- Start a retry on a CRC error
  if f.kind = F_BAD then
    if rx.lrsm = L_NORMAL then
      rx.lrsm := L_REQ;
    end;
    return;
  end;

  switch f.kind
  case F_FRAME:

  case F_ACK:
    if was_frame then
      rx.lrsm := L_NORMAL;
      rx.discard := dist(rx.eseq, f.seq);
    end;

  else
    if rx.lrsm = L_NORMAL then
      if rx.discard > 0 then
        rx.discard := rx.discard - 1;
      else
        accept(f);
      end;
    end;
  end;
end;

ruleset b: bound_t do
startstate
begin
  bound := b;
  undefine tx;
  undefine rx;
  undefine chan;
  undefine back;
  phy_up := true;
  faults := 0;
  retrains := 0;
  keys_used := 0;
  for k: key_t do
    used_idx[k] := 0;
    used_epoch[k] := 0;
  end;
  chan.fill := 0;
  back.fill := 0;

  tx.wr := 0;
  tx.unacked := 0;
  tx.replaying := false;
  tx.ack_due := false;
  tx.sent := 0;
  tx.owed := O_NONE;
  tx.ide.active := false;
  tx.ide.count := 0;
  tx.mac_pending := false;
  tx.ide.ahead := 0;
  tx.starting := false;
  tx.start_sent := false;
  tx.idles := 0;

  rx.lrsm := L_NORMAL;
  rx.eseq := 0;
  rx.discard := 0;
  rx.after_frame := false;
  rx.owed := O_NONE;
  rx.delivered := 0;
  rx.acks := 0;
  rx.ide.active := false;
  rx.ide.count := 0;
  rx.pending := false;
  rx.ide.ahead := 0;
  rx.gap := 0;

  for s: slot_t do
    tx.ide.slot_key[s] := 0;
    tx.ide.fresh[s] := false;
    rx.ide.slot_key[s] := 0;
    rx.ide.fresh[s] := false;
  end;
end;
end;

-- Software

-- Load a new key into both ends, once the last start has reached the receiver
-- Keys take the slots in turn, and one waits for its start before the next is loaded.
rule "load key"
  keys_used < NKEYS & !tx.starting & !tx.ide.fresh[0] & !tx.ide.fresh[1]
  & (tx.ide.active -> (rx.ide.active & rx.ide.key = tx.ide.key))
==>
var s: slot_t;
begin
  s := keys_used % 2;
  keys_used := keys_used + 1;
  tx.ide.slot_key[s] := keys_used;
  tx.ide.fresh[s] := true;
  rx.ide.slot_key[s] := keys_used;
  rx.ide.fresh[s] := true;
end;

ruleset s: slot_t do

  -- Ask the transmitter to start with a slot
  rule "start request"
    !tx.starting & tx.ide.fresh[s]
  ==>
  begin
    tx.starting := true;
    tx.start_slot := s;
    tx.start_sent := false;
    tx.ide.fresh[s] := false;
  end;
end;

-- Transmitter

-- Send a new message header, finishing a partial line owed before it
ruleset t: owe_t do
  rule "message"
    tx.sent < NMSG & tx.owed != O_FULL & !tx.starting
    & (tx.ide.active | !REQUIRED)
    & sendable()
    & free_entries() >= 2 + further(t)
    & bound_ok(t)
  ==>
  var f: flit_t;
  begin
    f := blank(F_PROTO);
    f.hdr := true;
    f.id := tx.sent;
    f.owes := t;
    f.fin := (tx.owed = O_PART);
    protect(f);
    send_retryable(f);
    tx.owed := t;
    tx.sent := tx.sent + 1;
  end;
end;

-- Finish a partial line in a protocol flit of its own
rule "finish"
  tx.owed = O_PART & sendable()
==>
var f: flit_t;
begin
  assert free_entries() >= 2 "finishing flit without its reserved entry";
  f := blank(F_PROTO);
  f.fin := true;
  protect(f);
  send_retryable(f);
  tx.owed := O_NONE;
end;

-- Send the owed all-data flit
rule "all data"
  tx.owed = O_FULL & sendable()
==>
var f: flit_t;
begin
  assert free_entries() >= 2 "all-data flit without its reserved entry";
  f := blank(F_DATA);
  protect(f);
  send_retryable(f);
  tx.owed := O_NONE;
end;

-- Close the open epoch on the idle-close timer or for a start
rule "close epoch"
  tx.ide.active & tx.ide.count > 0 & !tx.mac_pending & tx.owed = O_NONE
  & ((phy_up & !tx.replaying & !tx.ack_due) | (tx.starting & !tx.start_sent))
==>
begin
  close_epoch();
end;

-- Send the IDE.MAC where nothing is owed
rule "ide mac"
  tx.mac_pending & tx.owed = O_NONE & sendable() & free_entries() >= 2
==>
var f: flit_t;
begin
  f := blank(F_MAC);
  f.key := tx.ide.key;
  f.epoch := tx.mac_epoch;
  f.count := tx.mac_count;
  send_retryable(f);
  tx.mac_pending := false;
  tx.ide.ahead := 0;
  undefine tx.mac_epoch;
  undefine tx.mac_count;
end;

-- Send IDE.Start once the last epoch's IDE.MAC is out
rule "ide start"
  tx.starting & !tx.start_sent & tx.owed = O_NONE & !tx.mac_pending & tx.ide.count = 0
  & sendable() & free_entries() >= 2
==>
var f: flit_t;
begin
  f := blank(F_START);
  f.slot := tx.start_slot;
  send_retryable(f);
  tx.ide.active := true;
  tx.ide.key := tx.ide.slot_key[tx.start_slot];
  tx.ide.use_slot := tx.start_slot;
  tx.ide.idx := 0;
  tx.ide.epoch := 0;
  tx.ide.count := 0;
  tx.start_sent := true;
  tx.idles := IDLES;
  if IDLES = 0 then
    tx.starting := false;
    tx.start_sent := false;
    undefine tx.start_slot;
  end;
end;

-- Send the IDE.Idle gap
rule "ide idle"
  tx.starting & tx.start_sent & tx.idles > 0 & sendable() & free_entries() >= 2
==>
begin
  send_retryable(blank(F_IDLE));
  tx.idles := tx.idles - 1;
  if tx.idles = 0 then
    tx.starting := false;
    tx.start_sent := false;
    undefine tx.start_slot;
  end;
end;

-- Send Frame and Retry.Ack, then replay
rule "retry ack"
  tx.ack_due & phy_up & chan.fill + 2 <= CHAN
==>
var f: flit_t;
begin
  push(blank(F_FRAME));
  f := blank(F_ACK);
  f.seq := tx.ack_echo;
  push(f);
  tx.ack_due := false;
  tx.rp := tx.ack_echo;
  tx.replaying := (tx.ack_echo != tx.wr);
  if !tx.replaying then
    undefine tx.rp;
  end;
  undefine tx.ack_echo;
end;

-- Replay one flit as stored
rule "replay"
  tx.replaying & !tx.ack_due & phy_up & chan.fill < CHAN
==>
var f: flit_t;
begin
  if isundefined(tx.buf[tx.rp].kind) then
    f := blank(F_STALE);
    f.seq := tx.rp;
  else
    f := tx.buf[tx.rp];
  end;
  push(f);
  tx.rp := inc(tx.rp, 1);
  if tx.rp = tx.wr then
    tx.replaying := false;
    undefine tx.rp;
  end;
end;

-- Take a Retry.Req or an acknowledgment from the receiver
rule "take back"
  back.fill > 0
==>
var b: flit_t;
begin
  b := back.flit[0];
  drop(back, 0);
  if b.kind = F_REQ then
    answer_req(b.seq);
  else
    release(b.acks);
  end;
end;

-- Receiver

-- Take the head flit
rule "receive"
  chan.fill > 0
==>
var f: flit_t;
begin
  f := chan.flit[0];
  drop(chan, 0);
  receive(f);
end;

-- Send Frame and Retry.Req
rule "retry req"
  rx.lrsm = L_REQ & phy_up & back.fill < BACK
==>
var b: flit_t;
begin
  b := blank(F_REQ);
  b.seq := rx.eseq;
  send_on(back, b);
  rx.lrsm := L_WAIT;
end;

-- Return acknowledgments at two, or when the channel is idle
-- They stand for the far end's own flits, which its replay delivers.
rule "acknowledge"
  (rx.acks >= 2 | (rx.acks > 0 & chan.fill = 0)) & phy_up & back.fill < BACK
==>
var b: flit_t;
begin
  b := blank(F_ACKS);
  b.acks := rx.acks;
  send_on(back, b);
  rx.acks := 0;
end;

-- Time out waiting for Retry.Ack
-- A timeout while the Req, the Ack or the answer is still under way is early and uses a fault.
rule "timeout"
  rx.lrsm = L_WAIT & phy_up
  & (faults < FAULTS
     | (!exists i: pos_t do i < back.fill & back.flit[i].kind = F_REQ end
        & !exists i: pos_t do i < chan.fill & chan.flit[i].kind = F_ACK end
        & !tx.ack_due))
==>
begin
  if exists i: pos_t do i < back.fill & back.flit[i].kind = F_REQ end
     | exists i: pos_t do i < chan.fill & chan.flit[i].kind = F_ACK end
     | tx.ack_due then
    faults := faults + 1;
  end;
  rx.lrsm := L_REQ;
end;

-- Faults

-- Corrupt a flit in flight
ruleset i: pos_t do
  rule "corrupt"
    faults < FAULTS & i < chan.fill & chan.flit[i].kind != F_BAD
  ==>
  begin
    chan.flit[i] := blank(F_BAD);
    faults := faults + 1;
  end;
end;

-- Corrupt an idle flit
rule "noise"
  faults < FAULTS & chan.fill = 0 & phy_up
==>
begin
  push(blank(F_BAD));
  faults := faults + 1;
end;

-- Lose a Retry.Req on the way back
ruleset i: pos_t do
  rule "lose req"
    faults < FAULTS & i < back.fill & back.flit[i].kind = F_REQ
  ==>
  begin
    drop(back, i);
    faults := faults + 1;
  end;
end;

-- Take the PHY down for a retrain, losing the flits in flight
-- Acknowledgments on the way back survive, because the far end replays them.
rule "retrain"
  phy_up & retrains < RETRAINS
==>
var keep: chan_t;
begin
  phy_up := false;
  retrains := retrains + 1;
  chan.fill := 0;
  undefine chan.flit;
  undefine keep;
  keep.fill := 0;
  for i: pos_t do
    if i < back.fill & back.flit[i].kind = F_ACKS then
      keep.flit[keep.fill] := back.flit[i];
      keep.fill := keep.fill + 1;
    end;
  end;
  back := keep;
  rx.after_frame := false;
end;

-- Bring the PHY up again, with both receivers asking for a replay
rule "phy up"
  !phy_up
==>
begin
  phy_up := true;
  rx.lrsm := L_REQ;
end;

-- Hold the finished state
rule "quiet"
  tx.sent = NMSG & rx.delivered = NMSG & tx.owed = O_NONE & rx.owed = O_NONE
  & !tx.starting & !tx.mac_pending & tx.ide.count = 0 & !rx.pending & rx.ide.count = 0
  & rx.lrsm = L_NORMAL & !tx.ack_due & !tx.replaying
  & chan.fill = 0 & back.fill = 0 & rx.acks = 0 & phy_up
==>
begin
end;

invariant "at most W unacknowledged"
  tx.unacked <= W;

invariant "the transmitter keeps the IDE.MAC bound"
  tx.mac_pending -> tx.ide.ahead <= bound;

-- Link retry with 256-byte flits

const
  W: 4;
  ENTRIES: 5;
  BEATS: 2;
  NMSG: 1;
  GRANTS: 0;
  FAULTS: 1;
  RETRAINS: 1;
  CHAN: 3;
  ACK_DUE: 2;
  FREE_CHUNK: 2;
  FREE_HEADER: 4;
  FREE_DATA: 5;
  FREE_ACK: 2;
  FREE_CREDIT: 4;

type
  end_t: 0..1;
  seq_t: 0..W;
  cnt_t: 0..ENTRIES;
  beat_t: 0..BEATS - 1;
  id_t: 0..NMSG;
  held_t: 0..NMSG + GRANTS;
  fill_t: 0..CHAN;
  slot_t: 0..CHAN - 1;

  kind_t: enum { F_PROTO, F_INIT, F_STALE, F_IDLE, F_FRAME, F_REQ, F_ACK, F_BAD };
  what_t: enum { B_EMPTY, B_HEADER, B_DATA, B_CHUNK };
  pick_t: enum { P_NONE, P_HEADER, P_DATA };
  source_t: enum { S_NONE, S_PROTO, S_REPLAY };
  local_t: enum { L_NORMAL, L_REQ, L_WAIT };

  -- A data header owes one chunk, carried by the next beat of the stream
  cell_t: record
    what: what_t;
    id: id_t;
  end;

  -- seq is a checker field of each row, which the protocol itself never reads
  row_t: record
    what: what_t;
    id: id_t;
    seq: seq_t;
  end;

  -- seq is Eseq on Retry.Req and Echo_Eseq on Retry.Ack, ack the trailer's count
  flit_t: record
    kind: kind_t;
    seq: seq_t;
    row: array [beat_t] of row_t;
    ack: cnt_t;
  end;

  entry_t: record
    kind: kind_t;
    row: array [beat_t] of cell_t;
    ack: cnt_t;
  end;

  chan_t: record
    fill: fill_t;
    flit: array [slot_t] of flit_t;
  end;

  node_t: record
    -- transmitter
    wr: seq_t;
    unacked: cnt_t;
    buf: array [seq_t] of entry_t;
    source: source_t;
    beat: beat_t;
    flit: flit_t;
    replaying: boolean;
    rp: seq_t;
    ack_due: boolean;
    ack_echo: seq_t;
    init_sent: boolean;
    sent: id_t;
    tx_owed: boolean;
    -- receiver
    lrsm: local_t;
    eseq: seq_t;
    acks: cnt_t;
    discard: cnt_t;
    good_seen: boolean;
    init_rcvd: boolean;
    after_frame: boolean;
    rx_owed: boolean;
    delivered: id_t;
    held: held_t;
    credit: boolean;
  end;

var
  node: array [end_t] of node_t;
  chan: array [end_t] of chan_t;
  faults: 0..FAULTS;
  retrains: 0..RETRAINS;

function inc(s: seq_t; n: cnt_t): seq_t;
begin
  return (s + n) % ENTRIES;
end;

function dist(a: seq_t; b: seq_t): cnt_t;
begin
  return (a + ENTRIES - b) % ENTRIES;
end;

function free_entries(e: end_t): cnt_t;
begin
  return ENTRIES - node[e].unacked;
end;

function room(e: end_t; n: fill_t): boolean;
begin
  return chan[e].fill + n <= CHAN;
end;

function active(e: end_t): boolean;
begin
  return node[e].init_sent & node[e].init_rcvd;
end;

-- Returns are due at the flush condition, and never while chunks are owed
function returns_due(e: end_t): boolean;
begin
  return !node[e].tx_owed & (node[e].acks >= ACK_DUE | node[e].credit);
end;

-- A flit of returns alone takes an LLCRD entry of the reserve, counting itself
function returns_room(e: end_t): boolean;
begin
  if node[e].acks > 0 then
    return free_entries(e) >= FREE_ACK;
  else
    return free_entries(e) >= FREE_CREDIT;
  end;
end;

-- A protocol flit is begun only when it can carry something, or when something that can still
-- arrive during the flit could give it content. An idle link sends Retry.Idle, which is left out.
function may_begin(e: end_t): boolean;
var
  place: boolean;
  pending: boolean;
  change: boolean;
begin
  place := (node[e].tx_owed & free_entries(e) >= FREE_CHUNK)
           | (!node[e].tx_owed & node[e].sent < NMSG & free_entries(e) >= FREE_HEADER);
  pending := node[e].sent < NMSG | node[e].tx_owed | node[e].acks > 0 | node[e].credit
             | node[e].held > 0;
  change := chan[1 - e].fill > 0 | node[e].held > 0;
  return place | (returns_due(e) & returns_room(e)) | (pending & change);
end;

procedure push(e: end_t; f: flit_t);
begin
  assert chan[e].fill < CHAN "channel overflow";
  chan[e].flit[chan[e].fill] := f;
  chan[e].fill := chan[e].fill + 1;
end;

procedure pop(e: end_t);
begin
  for i: slot_t do
    if i + 1 < chan[e].fill then
      chan[e].flit[i] := chan[e].flit[i + 1];
    end;
  end;
  chan[e].fill := chan[e].fill - 1;
  undefine chan[e].flit[chan[e].fill];
end;

procedure control(e: end_t; k: kind_t);
var f: flit_t;
begin
  undefine f;
  f.kind := k;
  push(e, f);
end;

-- Write the flit in progress as the entry at the write pointer
procedure commit(e: end_t);
begin
  assert isundefined(node[e].buf[node[e].wr].kind) "unacknowledged entry overwritten";
  assert node[e].unacked < W "more than W unacknowledged";
  node[e].buf[node[e].wr].kind := node[e].flit.kind;
  for m: beat_t do
    node[e].buf[node[e].wr].row[m].what := node[e].flit.row[m].what;
    if node[e].flit.row[m].what != B_EMPTY then
      node[e].buf[node[e].wr].row[m].id := node[e].flit.row[m].id;
    end;
  end;
  node[e].buf[node[e].wr].ack := node[e].flit.ack;
  node[e].wr := inc(node[e].wr, 1);
  node[e].unacked := node[e].unacked + 1;
end;

-- Free acknowledged entries, oldest first
procedure release(e: end_t; n: cnt_t);
var oldest: seq_t;
begin
  assert n <= node[e].unacked "acknowledged more than sent";
  oldest := dist(node[e].wr, node[e].unacked);
  for i: cnt_t do
    if i < n then
      undefine node[e].buf[inc(oldest, i)];
    end;
  end;
  node[e].unacked := node[e].unacked - n;
end;

procedure close_flit(e: end_t);
begin
  node[e].source := S_NONE;
  node[e].beat := 0;
  undefine node[e].flit;
end;

-- Build one beat of a protocol flit and write its row
procedure build(e: end_t; pick: pick_t; cut: boolean);
var
  m: beat_t;
  content: boolean;
begin
  m := node[e].beat;
  assert isundefined(node[e].buf[node[e].wr].kind) "row written over an unacknowledged flit";
  node[e].flit.row[m].seq := node[e].wr;
  node[e].flit.row[m].what := B_EMPTY;

  -- Place the owed chunk, or a new message under the reserve
  if node[e].tx_owed then
    if free_entries(e) >= FREE_CHUNK then
      node[e].flit.row[m].what := B_CHUNK;
      node[e].flit.row[m].id := node[e].sent;
      node[e].tx_owed := false;
      node[e].sent := node[e].sent + 1;
    end;
  elsif pick = P_HEADER & node[e].sent < NMSG & free_entries(e) >= FREE_HEADER then
    node[e].flit.row[m].what := B_HEADER;
    node[e].flit.row[m].id := node[e].sent;
    node[e].sent := node[e].sent + 1;
  elsif pick = P_DATA & node[e].sent < NMSG & free_entries(e) >= FREE_DATA then
    node[e].flit.row[m].what := B_DATA;
    node[e].flit.row[m].id := node[e].sent;
    node[e].tx_owed := true;
  end;

  if m < BEATS - 1 then
    node[e].beat := m + 1;
    return;
  end;

  -- Decide the kind at the last beat, commit a retryable flit and drop a Retry.Idle
  content := exists i: beat_t do node[e].flit.row[i].what != B_EMPTY end;
  if content | (returns_due(e) & returns_room(e)) then
    node[e].flit.kind := F_PROTO;
    node[e].flit.ack := node[e].acks;
    node[e].acks := 0;
    node[e].credit := false;
    commit(e);
    if !cut then
      push(e, node[e].flit);
    end;
  end;
  close_flit(e);
end;

-- Read one row of a replayed flit
procedure replay_row(e: end_t; cut: boolean);
var m: beat_t;
begin
  m := node[e].beat;
  node[e].flit.row[m].seq := node[e].rp;
  if isundefined(node[e].buf[node[e].rp].kind) then
    node[e].flit.kind := F_STALE;
  else
    if m = 0 then
      node[e].flit.kind := node[e].buf[node[e].rp].kind;
    end;
    node[e].flit.row[m].what := node[e].buf[node[e].rp].row[m].what;
    if node[e].buf[node[e].rp].row[m].what != B_EMPTY then
      node[e].flit.row[m].id := node[e].buf[node[e].rp].row[m].id;
    end;
  end;

  if m < BEATS - 1 then
    node[e].beat := m + 1;
    return;
  end;

  if node[e].flit.kind != F_STALE then
    node[e].flit.ack := node[e].buf[node[e].rp].ack;
  end;
  if !cut then
    push(e, node[e].flit);
  end;
  node[e].rp := inc(node[e].rp, 1);
  if node[e].rp = node[e].wr then
    node[e].replaying := false;
    undefine node[e].rp;
  end;
  close_flit(e);
end;

-- Finish the flit in progress without offering it, as the lane transmitter has dropped it
procedure finish(e: end_t; pick: pick_t);
begin
  for i: beat_t do
    if node[e].source = S_PROTO then
      build(e, pick, true);
    elsif node[e].source = S_REPLAY then
      replay_row(e, true);
    end;
  end;
end;

-- Accept a good retryable flit at end e
procedure accept(e: end_t; f: flit_t);
begin
  for m: beat_t do
    assert f.row[m].seq = node[e].eseq "sequence out of step";
  end;
  assert f.kind != F_STALE "acknowledged flit accepted again";

  if !node[e].init_rcvd then
    assert f.kind = F_INIT "retryable flit before INIT.Param";
    node[e].init_rcvd := true;
  else
    assert f.kind != F_INIT "second INIT.Param";
  end;

  if f.kind = F_PROTO then
    for m: beat_t do
      if node[e].rx_owed then
        assert f.row[m].what = B_CHUNK "owed chunk missing";
        assert f.row[m].id = node[e].delivered "chunk of the wrong message";
        node[e].rx_owed := false;
        node[e].delivered := node[e].delivered + 1;
        node[e].held := node[e].held + 1;
      else
        assert f.row[m].what != B_CHUNK "chunk with nothing owed";
        if f.row[m].what != B_EMPTY then
          assert f.row[m].id = node[e].delivered "message out of order or repeated";
          if f.row[m].what = B_DATA then
            node[e].rx_owed := true;
          else
            node[e].delivered := node[e].delivered + 1;
            node[e].held := node[e].held + 1;
          end;
        end;
      end;
    end;
    release(e, f.ack);
  end;

  node[e].eseq := inc(node[e].eseq, 1);
  assert node[e].acks < W "acknowledge count overflow";
  node[e].acks := node[e].acks + 1;
end;

-- Answer a Retry.Req at the transmitter of end e
-- A replayed flit in progress is finished first, and the Retry.Ack restarts the replay.
procedure answer_req(e: end_t; f: flit_t);
var oldest: seq_t;
begin
  oldest := dist(node[e].wr, node[e].unacked);
  assert dist(f.seq, oldest) <= node[e].unacked "Retry.Req outside unacknowledged range";
  node[e].ack_due := true;
  node[e].ack_echo := f.seq;
  if node[e].source != S_REPLAY then
    node[e].replaying := false;
    undefine node[e].rp;
  end;
end;

procedure receive(e: end_t; f: flit_t);
var was_frame: boolean;
begin
  was_frame := node[e].after_frame;
  node[e].after_frame := (f.kind = F_FRAME);

  -- CRC error
  if f.kind = F_BAD then
    if node[e].lrsm = L_NORMAL then
      node[e].lrsm := L_REQ;
    end;
    return;
  end;

  node[e].good_seen := true;

  switch f.kind
  case F_IDLE, F_FRAME:

  case F_REQ:
    if was_frame then
      answer_req(e, f);
    end;

  case F_ACK:
    if was_frame then
      if node[e].lrsm != L_NORMAL then
        node[e].lrsm := L_NORMAL;
      end;
      node[e].discard := dist(node[e].eseq, f.seq);
    end;

  else
    -- retryable
    if node[e].lrsm = L_NORMAL then
      if node[e].discard > 0 then
        node[e].discard := node[e].discard - 1;
      else
        accept(e, f);
      end;
    end;
  end;
end;

startstate
begin
  undefine node;
  undefine chan;
  faults := 0;
  retrains := 0;
  for e: end_t do
    chan[e].fill := 0;
    node[e].wr := 0;
    node[e].unacked := 0;
    node[e].source := S_NONE;
    node[e].beat := 0;
    node[e].replaying := false;
    node[e].ack_due := false;
    node[e].init_sent := false;
    node[e].sent := 0;
    node[e].tx_owed := false;
    node[e].lrsm := L_NORMAL;
    node[e].eseq := 0;
    node[e].acks := 0;
    node[e].discard := 0;
    node[e].good_seen := false;
    node[e].init_rcvd := false;
    node[e].after_frame := false;
    node[e].rx_owed := false;
    node[e].delivered := 0;
    node[e].held := GRANTS;
    node[e].credit := false;
  end;
end;

ruleset e: end_t do

  -- Send Retry.Idle until the far end has a good flit
  rule "idle"
    !node[e].init_sent & !node[1 - e].good_seen & chan[e].fill = 0 & node[e].source = S_NONE
  ==>
  begin
    control(e, F_IDLE);
  end;

  -- Send INIT.Param, a control flit whose rows are written and committed like any other
  rule "init"
    node[e].good_seen & !node[e].init_sent & node[e].source = S_NONE & room(e, 1)
    & node[e].lrsm != L_REQ & !node[e].ack_due & !node[e].replaying
    & free_entries(e) >= FREE_CREDIT
  ==>
  begin
    undefine node[e].flit;
    node[e].flit.kind := F_INIT;
    node[e].flit.ack := 0;
    for m: beat_t do
      node[e].flit.row[m].what := B_EMPTY;
      node[e].flit.row[m].seq := node[e].wr;
    end;
    commit(e);
    push(e, node[e].flit);
    undefine node[e].flit;
    node[e].init_sent := true;
  end;

  -- Send Frame and Retry.Req
  rule "retry req"
    node[e].lrsm = L_REQ & node[e].source = S_NONE & room(e, 2)
  ==>
  var f: flit_t;
  begin
    control(e, F_FRAME);
    undefine f;
    f.kind := F_REQ;
    f.seq := node[e].eseq;
    push(e, f);
    node[e].lrsm := L_WAIT;
  end;

  -- Send Frame and Retry.Ack, then replay
  rule "retry ack"
    node[e].ack_due & node[e].source = S_NONE & room(e, 2)
  ==>
  var f: flit_t;
  begin
    control(e, F_FRAME);
    undefine f;
    f.kind := F_ACK;
    f.seq := node[e].ack_echo;
    push(e, f);
    node[e].ack_due := false;
    node[e].replaying := (node[e].ack_echo != node[e].wr);
    node[e].rp := node[e].ack_echo;
    if !node[e].replaying then
      undefine node[e].rp;
    end;
    undefine node[e].ack_echo;
  end;

  -- Begin a replayed flit
  -- An entry acknowledged after the Retry.Ack still holds its rows, because nothing new is
  -- written until the replay ends. It goes out as F_STALE and must be discarded.
  rule "replay"
    node[e].replaying & node[e].source = S_NONE & node[e].lrsm != L_REQ & !node[e].ack_due
    & room(e, 1)
  ==>
  begin
    undefine node[e].flit;
    node[e].source := S_REPLAY;
    replay_row(e, false);
  end;

  -- Read the next row of a replayed flit
  rule "replay row"
    node[e].source = S_REPLAY
  ==>
  begin
    replay_row(e, false);
  end;

  ruleset pick: pick_t do

    -- Begin a protocol flit
    rule "begin"
      active(e) & node[e].source = S_NONE & node[e].lrsm != L_REQ & !node[e].ack_due
      & !node[e].replaying & room(e, 1) & may_begin(e)
    ==>
    begin
      undefine node[e].flit;
      node[e].source := S_PROTO;
      build(e, pick, false);
    end;

    -- Build the next beat of a protocol flit
    rule "build"
      node[e].source = S_PROTO
    ==>
    begin
      build(e, pick, false);
    end;

  end;

  -- Free a receive queue entry
  rule "consume"
    node[e].held > 0
  ==>
  begin
    node[e].held := node[e].held - 1;
    node[e].credit := true;
  end;

  -- Take the head flit from the far end
  rule "receive"
    chan[1 - e].fill > 0
  ==>
  var f: flit_t;
  begin
    f := chan[1 - e].flit[0];
    pop(1 - e);
    receive(e, f);
  end;

  -- Corrupt a flit in flight
  ruleset i: slot_t do
    rule "corrupt"
      faults < FAULTS & i < chan[e].fill & chan[e].flit[i].kind != F_BAD
    ==>
    begin
      undefine chan[e].flit[i];
      chan[e].flit[i].kind := F_BAD;
      faults := faults + 1;
    end;
  end;

  -- Corrupt a Retry.Idle in an idle gap
  rule "noise"
    faults < FAULTS & chan[e].fill = 0 & node[e].source = S_NONE
  ==>
  begin
    control(e, F_BAD);
    faults := faults + 1;
  end;

  -- Time out waiting for Retry.Ack
  -- A timeout while the Req, the Ack or the answer is still under way is early and uses a fault.
  rule "timeout"
    node[e].lrsm = L_WAIT
    & (faults < FAULTS
       | (!exists i: slot_t do i < chan[e].fill & chan[e].flit[i].kind = F_REQ end
          & !exists i: slot_t do i < chan[1 - e].fill & chan[1 - e].flit[i].kind = F_ACK end
          & !node[1 - e].ack_due))
  ==>
  begin
    if faults < FAULTS
       & (exists i: slot_t do i < chan[e].fill & chan[e].flit[i].kind = F_REQ end
          | exists i: slot_t do i < chan[1 - e].fill & chan[1 - e].flit[i].kind = F_ACK end
          | node[1 - e].ack_due) then
      faults := faults + 1;
    end;
    node[e].lrsm := L_REQ;
  end;

end;

-- Retrain in the middle of the flits in progress
-- Both transmitters finish their flits with the packer's usual rules and commit them if they
-- are retryable. Every flit in flight is lost, and both receivers request a replay.
ruleset pick0: pick_t; pick1: pick_t do
  rule "retrain"
    retrains < RETRAINS & exists c: end_t do node[c].source != S_NONE end
  ==>
  begin
    finish(0, pick0);
    finish(1, pick1);
    for c: end_t do
      chan[c].fill := 0;
      undefine chan[c].flit;
      node[c].after_frame := false;
      node[c].lrsm := L_REQ;
    end;
    retrains := retrains + 1;
  end;
end;

-- Hold the finished state
rule "quiet"
  forall e: end_t do
    node[e].delivered = NMSG & node[e].sent = NMSG & node[e].held = 0 & !node[e].tx_owed
    & node[e].lrsm = L_NORMAL & !node[e].ack_due & !node[e].replaying
    & node[e].source = S_NONE & chan[e].fill = 0 & !node[e].credit & node[e].acks < ACK_DUE
  end
==>
begin
end;

invariant "at most W unacknowledged"
  forall e: end_t do node[e].unacked <= W end;

invariant "nothing delivered before INIT.Param"
  forall e: end_t do node[e].init_rcvd | node[e].delivered = 0 end;

liveness "every message delivered"
  forall e: end_t do node[e].delivered = NMSG end;

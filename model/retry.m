-- Link retry handshake

const
  W: 4;
  ENTRIES: 5;
  NMSG: 1;
  GRANTS: 1;
  FAULTS: 2;
  CHAN: 4;
  AKN: 2;
  RETRY_LIMIT: 1;
  REINIT_LIMIT: 1;

type
  end_t: 0..1;
  seq_t: 0..W;
  cnt_t: 0..ENTRIES;
  id_t: 0..NMSG;
  held_t: 0..NMSG + GRANTS;
  retry_t: 0..RETRY_LIMIT + 1;
  reinit_t: 0..REINIT_LIMIT + 1;
  fill_t: 0..CHAN;
  slot_t: 0..CHAN - 1;

  kind_t: enum { F_PROTO, F_DATA, F_LLCRD, F_INIT, F_STALE,
                 F_IDLE, F_FRAME, F_REQ, F_ACK, F_BAD };
  local_t: enum { L_NORMAL, L_REQ, L_WAIT };

  -- seq is a checker field on retryable flits, Eseq on Retry.Req and Wr_Ptr on Retry.Ack
  flit_t: record
    kind: kind_t;
    seq: seq_t;
    id: id_t;
    owes: boolean;
    ak: boolean;
    full_ack: cnt_t;
    echo: seq_t;
    free_buf: cnt_t;
    num_retry: retry_t;
    num_reinit: reinit_t;
  end;

  entry_t: record
    kind: kind_t;
    id: id_t;
    owes: boolean;
    ak: boolean;
    full_ack: cnt_t;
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
    replaying: boolean;
    rp: seq_t;
    ack_due: boolean;
    ack_echo: seq_t;
    ack_wr: seq_t;
    ack_free: cnt_t;
    init_sent: boolean;
    sent: id_t;
    tx_owed: boolean;
    -- receiver
    lrsm: local_t;
    eseq: seq_t;
    num_retry: retry_t;
    num_reinit: reinit_t;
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

-- Clear an entry's fields
function blank(): entry_t;
var en: entry_t;
begin
  en.kind := F_PROTO;
  en.id := 0;
  en.owes := false;
  en.ak := false;
  en.full_ack := 0;
  return en;
end;

-- Write the replay buffer and send
procedure send_retryable(e: end_t; en: entry_t);
var f: flit_t;
begin
  assert isundefined(node[e].buf[node[e].wr].kind) "unacknowledged entry overwritten";
  assert node[e].unacked < W "more than W unacknowledged";
  node[e].buf[node[e].wr] := en;
  undefine f;
  f.kind := en.kind;
  f.seq := node[e].wr;
  f.id := en.id;
  f.owes := en.owes;
  f.ak := en.ak;
  f.full_ack := en.full_ack;
  push(e, f);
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

-- Accept a good retryable flit at end e
procedure accept(e: end_t; f: flit_t);
begin
  assert f.seq = node[e].eseq "sequence out of step";
  assert f.kind != F_STALE "acknowledged flit accepted again";

  if !node[e].init_rcvd then
    assert f.kind = F_INIT "retryable flit before INIT.Param";
    node[e].init_rcvd := true;
  else
    assert f.kind != F_INIT "second INIT.Param";
  end;

  if node[e].rx_owed then
    assert f.kind = F_DATA "data owed but header flit received";
    assert f.id = node[e].delivered "data for wrong message";
    node[e].rx_owed := false;
    node[e].delivered := node[e].delivered + 1;
    node[e].held := node[e].held + 1;
  else
    assert f.kind != F_DATA "all-data flit with nothing owed";
  end;

  if f.kind = F_PROTO then
    assert f.id = node[e].delivered "message out of order or repeated";
    if f.owes then
      node[e].rx_owed := true;
    else
      node[e].delivered := node[e].delivered + 1;
      node[e].held := node[e].held + 1;
    end;
    if f.ak then
      release(e, AKN);
    end;
  end;

  if f.kind = F_LLCRD then
    release(e, f.full_ack);
  end;

  node[e].eseq := inc(node[e].eseq, 1);
  assert node[e].acks < W "acknowledge count overflow";
  node[e].acks := node[e].acks + 1;
end;

-- Answer a Retry.Req at the transmitter of end e
procedure answer_req(e: end_t; f: flit_t);
var oldest: seq_t;
begin
  oldest := dist(node[e].wr, node[e].unacked);
  assert dist(f.seq, oldest) <= node[e].unacked "Retry.Req outside unacknowledged range";
  node[e].ack_due := true;
  node[e].ack_echo := f.seq;
  node[e].ack_wr := node[e].wr;
  node[e].ack_free := W - node[e].unacked;
  node[e].replaying := false;
  undefine node[e].rp;
end;

-- Retrain both directions, flits in flight lost
procedure retrain();
begin
  for c: end_t do
    chan[c].fill := 0;
    undefine chan[c].flit;
    node[c].after_frame := false;
    node[c].lrsm := L_REQ;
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
        node[e].num_retry := 0;
        node[e].num_reinit := 0;
      end;
      node[e].discard := dist(node[e].eseq, f.echo);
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
  for e: end_t do
    chan[e].fill := 0;
    node[e].wr := 0;
    node[e].unacked := 0;
    node[e].replaying := false;
    node[e].ack_due := false;
    node[e].init_sent := false;
    node[e].sent := 0;
    node[e].tx_owed := false;
    node[e].lrsm := L_NORMAL;
    node[e].eseq := 0;
    node[e].num_retry := 0;
    node[e].num_reinit := 0;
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
    !node[e].init_sent & !node[1 - e].good_seen & chan[e].fill = 0
  ==>
  begin
    control(e, F_IDLE);
  end;

  -- Send INIT.Param
  rule "init"
    node[e].good_seen & !node[e].init_sent & room(e, 1)
    & !node[e].ack_due & !node[e].replaying
  ==>
  var en: entry_t;
  begin
    en := blank();
    en.kind := F_INIT;
    send_retryable(e, en);
    node[e].init_sent := true;
  end;

  -- Send Frame and Retry.Req
  rule "retry req"
    node[e].lrsm = L_REQ & room(e, 2)
  ==>
  var f: flit_t;
  begin
    control(e, F_FRAME);
    undefine f;
    f.kind := F_REQ;
    f.seq := node[e].eseq;
    f.num_retry := node[e].num_retry;
    f.num_reinit := node[e].num_reinit;
    push(e, f);
    node[e].lrsm := L_WAIT;
  end;

  -- Send Frame and Retry.Ack, then replay
  rule "retry ack"
    node[e].ack_due & room(e, 2)
  ==>
  var f: flit_t;
  begin
    control(e, F_FRAME);
    undefine f;
    f.kind := F_ACK;
    f.seq := node[e].ack_wr;
    f.echo := node[e].ack_echo;
    f.free_buf := node[e].ack_free;
    push(e, f);
    node[e].ack_due := false;
    node[e].rp := node[e].ack_echo;
    node[e].replaying := (node[e].ack_echo != node[e].wr);
    if !node[e].replaying then
      undefine node[e].rp;
    end;
    undefine node[e].ack_echo;
    undefine node[e].ack_wr;
    undefine node[e].ack_free;
  end;

  -- Replay one flit
  -- An entry acknowledged after the Retry.Ack was built still holds its flit, because nothing
  -- new is written until the replay ends. It goes out as F_STALE and must be discarded.
  rule "replay"
    node[e].replaying & !node[e].ack_due & room(e, 1)
  ==>
  var f: flit_t;
  begin
    undefine f;
    f.seq := node[e].rp;
    if isundefined(node[e].buf[node[e].rp].kind) then
      f.kind := F_STALE;
    else
      f.kind := node[e].buf[node[e].rp].kind;
      f.id := node[e].buf[node[e].rp].id;
      f.owes := node[e].buf[node[e].rp].owes;
      f.ak := node[e].buf[node[e].rp].ak;
      f.full_ack := node[e].buf[node[e].rp].full_ack;
    end;
    push(e, f);
    node[e].rp := inc(node[e].rp, 1);
    if node[e].rp = node[e].wr then
      node[e].replaying := false;
      undefine node[e].rp;
    end;
  end;

  -- Send a new message header
  ruleset data: boolean do
    rule "message"
      node[e].init_sent & !node[e].tx_owed & node[e].sent < NMSG
      & !node[e].ack_due & !node[e].replaying & room(e, 1)
      & free_entries(e) >= 1 + 2 + 1 + (data ? 1 : 0)
    ==>
    var en: entry_t;
    begin
      en := blank();
      en.kind := F_PROTO;
      en.id := node[e].sent;
      en.owes := data;
      en.ak := node[e].acks >= AKN;
      if en.ak then
        node[e].acks := node[e].acks - AKN;
      end;
      node[e].credit := false;
      send_retryable(e, en);
      if data then
        node[e].tx_owed := true;
      else
        node[e].sent := node[e].sent + 1;
      end;
    end;
  end;

  -- Send the owed all-data flit
  rule "data"
    node[e].tx_owed & !node[e].ack_due & !node[e].replaying & room(e, 1)
    & free_entries(e) >= 1 + 2 + 1
  ==>
  var en: entry_t;
  begin
    en := blank();
    en.kind := F_DATA;
    en.id := node[e].sent;
    send_retryable(e, en);
    node[e].tx_owed := false;
    node[e].sent := node[e].sent + 1;
  end;

  -- Send LLCRD with Full_Ack, using the reserve
  rule "llcrd ack"
    node[e].init_sent & !node[e].tx_owed & node[e].acks > 0
    & (node[e].acks >= AKN | node[e].credit)
    & !node[e].ack_due & !node[e].replaying & room(e, 1)
    & free_entries(e) >= 1 + 1
  ==>
  var en: entry_t;
  begin
    en := blank();
    en.kind := F_LLCRD;
    en.full_ack := node[e].acks;
    node[e].acks := 0;
    node[e].credit := false;
    send_retryable(e, en);
  end;

  -- Send credit-only LLCRD
  rule "llcrd credit"
    node[e].init_sent & !node[e].tx_owed & node[e].acks = 0 & node[e].credit
    & !node[e].ack_due & !node[e].replaying & room(e, 1)
    & free_entries(e) >= 1 + 2 + 1
  ==>
  var en: entry_t;
  begin
    en := blank();
    en.kind := F_LLCRD;
    en.full_ack := 0;
    node[e].credit := false;
    send_retryable(e, en);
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

  -- Corrupt an idle flit
  rule "noise"
    faults < FAULTS & chan[e].fill = 0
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
    node[e].num_retry := node[e].num_retry + 1;
    node[e].lrsm := L_REQ;
    if node[e].num_retry > RETRY_LIMIT then
      node[e].num_retry := 0;
      node[e].num_reinit := node[e].num_reinit + 1;
      assert node[e].num_reinit <= REINIT_LIMIT "link down at reinit limit";
      retrain();
    end;
  end;

end;

-- Hold the finished state
rule "quiet"
  forall e: end_t do
    node[e].delivered = NMSG & node[e].sent = NMSG & node[e].held = 0
    & node[e].lrsm = L_NORMAL & !node[e].ack_due & !node[e].replaying
    & chan[e].fill = 0 & !node[e].credit & node[e].acks < AKN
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

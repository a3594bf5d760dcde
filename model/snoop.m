-- Cache snoop conflict

const
  LINES: 2;
  TRACKERS: 2;
  IDS: 2;
  DEPTH: 2;
  VMAX: 2;
  DEV_REQS: 4;
  CPU_OPS: 2;

type
  line_t: 0..LINES - 1;
  trk_t: 0..TRACKERS - 1;
  id_t: 0..IDS - 1;
  ver_t: 0..VMAX;
  fill_t: 0..DEPTH;
  slot_t: 0..DEPTH - 1;

  cstate_t: enum { C_I, C_S, C_E, C_M };
  dir_t: enum { D_I, D_S, D_E };
  op_t: enum { RD_SHARED, RD_OWN, CLEAN_EVICT, DIRTY_EVICT };
  opc_t: enum { SNP_DATA, SNP_INV,
                GO_S, GO_E, GO_I, GO_WRITEPULL, DATA,
                REQ, RSP_I, RSP_S, RSP_I_FWD_M, RSP_S_FWD_M, COMP_ACK,
                SNP_DATA_DATA, WB_DATA };
  class_t: enum { H_SNP, H_RSP, H_DAT, D_REQ, D_RSP, D_DAT };
  busy_t: enum { B_IDLE, B_READ, B_EVICT, B_SNOOP };

  msg_t: record
    opc: opc_t;
    op: op_t;
    line: line_t;
    tag: trk_t;
    id: id_t;
    ver: ver_t;
    bogus: boolean;
  end;

  chan_t: record
    fill: fill_t;
    msg: array [slot_t] of msg_t;
  end;

  cache_t: record
    state: cstate_t;
    ver: ver_t;
    pending: boolean;
    wb_ver: ver_t;
  end;

  entry_t: record
    valid: boolean;
    line: line_t;
    op: op_t;
    marked: boolean;
    go: opc_t;
    id: id_t;
    data: boolean;
    ver: ver_t;
    ack_due: boolean;
  end;

  held_t: record
    valid: boolean;
    line: line_t;
    op: op_t;
    marked: boolean;
  end;

  home_t: record
    dir: dir_t;
    mem: ver_t;
    busy: busy_t;
    id: id_t;
    tag: trk_t;
    queued: boolean;
    q_op: op_t;
    q_tag: trk_t;
    cpu_write: boolean;
    rsp: boolean;
    data_due: boolean;
    got_data: boolean;
  end;

var
  chan: array [class_t] of chan_t;
  cache: array [line_t] of cache_t;
  trk: array [trk_t] of entry_t;
  held: held_t;
  home: array [line_t] of home_t;
  id_used: array [id_t] of boolean;
  latest: array [line_t] of ver_t;
  dev_reqs: 0..DEV_REQS;
  cpu_ops: 0..CPU_OPS;

procedure push(c: class_t; m: msg_t);
begin
  assert chan[c].fill < DEPTH "channel overflow";
  chan[c].msg[chan[c].fill] := m;
  chan[c].fill := chan[c].fill + 1;
end;

-- Remove message i of a class
procedure take(c: class_t; i: slot_t);
begin
  for j: slot_t do
    if j >= i & j + 1 < chan[c].fill then
      chan[c].msg[j] := chan[c].msg[j + 1];
    end;
  end;
  chan[c].fill := chan[c].fill - 1;
  undefine chan[c].msg[chan[c].fill];
end;

function room(c: class_t): boolean;
begin
  return chan[c].fill < DEPTH;
end;

function msg(o: opc_t; l: line_t): msg_t;
var m: msg_t;
begin
  undefine m;
  m.opc := o;
  m.line := l;
  return m;
end;

-- Host sends a completion with a fresh id
procedure host_complete(l: line_t; o: opc_t; with_data: boolean);
var m: msg_t;
begin
  m := msg(o, l);
  m.tag := home[l].tag;
  for i: id_t do
    if !id_used[i] & isundefined(m.id) then
      m.id := i;
    end;
  end;
  assert !isundefined(m.id) "host completion ids exhausted";
  id_used[m.id] := true;
  home[l].id := m.id;
  push(H_RSP, m);
  if with_data then
    m := msg(DATA, l);
    m.tag := home[l].tag;
    m.ver := home[l].mem;
    push(H_DAT, m);
  end;
end;

procedure host_close(l: line_t);
begin
  id_used[home[l].id] := false;
  home[l].busy := B_IDLE;
  undefine home[l].id;
  undefine home[l].tag;
end;

-- Mark evictions that a give-away response overtakes
procedure mark_evictions(l: line_t);
begin
  for t: trk_t do
    if trk[t].valid & trk[t].line = l & trk[t].op = DIRTY_EVICT then
      trk[t].marked := true;
    end;
  end;
  if held.valid & held.line = l & held.op = DIRTY_EVICT then
    held.marked := true;
  end;
end;

procedure free_entry(t: trk_t);
begin
  undefine trk[t];
  trk[t].valid := false;
end;

startstate
begin
  undefine chan;
  undefine cache;
  undefine trk;
  undefine held;
  undefine home;
  for c: class_t do
    chan[c].fill := 0;
  end;
  for l: line_t do
    cache[l].state := C_I;
    cache[l].pending := false;
    home[l].dir := D_I;
    home[l].mem := 0;
    home[l].busy := B_IDLE;
    home[l].queued := false;
    latest[l] := 0;
  end;
  for t: trk_t do
    trk[t].valid := false;
  end;
  held.valid := false;
  for i: id_t do
    id_used[i] := false;
  end;
  dev_reqs := 0;
  cpu_ops := 0;
end;

ruleset l: line_t do

  -- Cache raises a request on REQ
  ruleset o: op_t do
    rule "cache request"
      !held.valid & !cache[l].pending & dev_reqs < DEV_REQS
      & ((o = RD_SHARED | o = RD_OWN) -> cache[l].state = C_I)
      & (o = CLEAN_EVICT -> (cache[l].state = C_S | cache[l].state = C_E))
      & (o = DIRTY_EVICT -> cache[l].state = C_M)
    ==>
    begin
      dev_reqs := dev_reqs + 1;
      cache[l].pending := true;
      held.valid := true;
      held.line := l;
      held.op := o;
      held.marked := false;
      if o = DIRTY_EVICT then
        cache[l].wb_ver := cache[l].ver;
      end;
      if o = CLEAN_EVICT then
        cache[l].state := C_I;
        undefine cache[l].ver;
      end;
    end;
  end;

  -- Cache writes an owned line
  rule "cache write"
    (cache[l].state = C_E | cache[l].state = C_M) & latest[l] < VMAX
    & !(cache[l].pending)
  ==>
  begin
    latest[l] := latest[l] + 1;
    cache[l].state := C_M;
    cache[l].ver := latest[l];
  end;

  -- Host takes a device request into its line queue
  ruleset i: slot_t do
    rule "host request in"
      i < chan[D_REQ].fill & chan[D_REQ].msg[i].line = l & i = 0
    ==>
    var m: msg_t;
    begin
      m := chan[D_REQ].msg[i];
      take(D_REQ, i);
      assert !home[l].queued "second request for one line";
      home[l].queued := true;
      home[l].q_op := m.op;
      home[l].q_tag := m.tag;
    end;
  end;

  -- Host serves a queued device request
  rule "host serve"
    home[l].busy = B_IDLE & home[l].queued & room(H_RSP) & room(H_DAT)
  ==>
  begin
    home[l].queued := false;
    home[l].tag := home[l].q_tag;
    switch home[l].q_op
    case RD_SHARED:
      assert home[l].dir = D_I "read from a line the device holds";
      home[l].busy := B_READ;
      home[l].dir := D_S;
      host_complete(l, GO_S, true);
    case RD_OWN:
      assert home[l].dir = D_I "read from a line the device holds";
      home[l].busy := B_READ;
      home[l].dir := D_E;
      host_complete(l, GO_E, true);
    case CLEAN_EVICT:
      home[l].dir := D_I;
      host_complete(l, GO_I, false);
      host_close(l);
    case DIRTY_EVICT:
      home[l].busy := B_EVICT;
      home[l].dir := D_I;
      host_complete(l, GO_WRITEPULL, false);
    end;
    undefine home[l].q_op;
    undefine home[l].q_tag;
  end;

  -- CPU core reads or writes the line
  ruleset w: boolean do
    rule "cpu access"
      home[l].busy = B_IDLE & cpu_ops < CPU_OPS & room(H_SNP)
      & (w -> latest[l] < VMAX)
    ==>
    var m: msg_t;
    begin
      cpu_ops := cpu_ops + 1;
      if home[l].dir = D_I | (home[l].dir = D_S & !w) then
        assert home[l].mem = latest[l] "CPU sees stale memory";
        if w then
          latest[l] := latest[l] + 1;
          home[l].mem := latest[l];
        end;
      else
        home[l].busy := B_SNOOP;
        home[l].cpu_write := w;
        home[l].rsp := false;
        home[l].data_due := false;
        home[l].got_data := false;
        m := msg(w ? SNP_INV : SNP_DATA, l);
        push(H_SNP, m);
      end;
    end;
  end;

  -- Host finishes a snoop once response and data are in
  rule "cpu finish"
    home[l].busy = B_SNOOP & home[l].rsp & home[l].data_due = home[l].got_data
  ==>
  begin
    assert home[l].mem = latest[l] "CPU sees stale memory";
    if home[l].cpu_write then
      assert home[l].dir = D_I "write with a device copy";
      if latest[l] < VMAX then
        latest[l] := latest[l] + 1;
        home[l].mem := latest[l];
      end;
    end;
    home[l].busy := B_IDLE;
    undefine home[l].cpu_write;
    undefine home[l].rsp;
    undefine home[l].data_due;
    undefine home[l].got_data;
  end;

end;

-- Tracker accepts the held request
ruleset t: trk_t do
  rule "tracker allocate"
    held.valid & !trk[t].valid & room(D_REQ)
    & forall u: trk_t do u < t -> trk[u].valid end
  ==>
  var m: msg_t;
  begin
    trk[t].valid := true;
    trk[t].line := held.line;
    trk[t].op := held.op;
    trk[t].marked := held.marked;
    trk[t].data := false;
    trk[t].ack_due := false;
    m := msg(REQ, held.line);
    m.op := held.op;
    m.tag := t;
    push(D_REQ, m);
    undefine held;
    held.valid := false;
  end;

  -- Tracker sends CompAck after the cache took the completion
  rule "tracker comp ack"
    trk[t].valid & trk[t].ack_due & room(D_RSP)
  ==>
  var m: msg_t;
  begin
    m := msg(COMP_ACK, trk[t].line);
    m.id := trk[t].id;
    push(D_RSP, m);
    free_entry(t);
  end;

  -- Complete a read to the cache
  rule "tracker complete read"
    trk[t].valid & !trk[t].ack_due & trk[t].data & !isundefined(trk[t].go)
    & (trk[t].go = GO_S | trk[t].go = GO_E)
  ==>
  var l: line_t;
  begin
    l := trk[t].line;
    assert cache[l].pending & cache[l].state = C_I "completion without request";
    assert trk[t].ver = latest[l] "device reads stale data";
    cache[l].state := (trk[t].go = GO_S) ? C_S : C_E;
    cache[l].ver := trk[t].ver;
    cache[l].pending := false;
    trk[t].ack_due := true;
    undefine trk[t].go;
    undefine trk[t].ver;
  end;
end;

-- Deliver host-to-device messages
ruleset c: class_t do
  ruleset i: slot_t do
    rule "device receive"
      (c = H_SNP | c = H_RSP | c = H_DAT) & i = 0 & i < chan[c].fill
      & (c = H_SNP -> (room(D_RSP) & room(D_DAT)))
      & (c = H_RSP & chan[c].msg[i].opc = GO_WRITEPULL -> room(D_DAT))
    ==>
    var m: msg_t;
    var r: msg_t;
    var l: line_t;
    var t: trk_t;
    begin
      m := chan[c].msg[i];
      take(c, i);
      l := m.line;

      switch m.opc
      case SNP_DATA, SNP_INV:
        -- cache answers from its present state
        r := msg(RSP_I, l);
        switch cache[l].state
        case C_I:
          r.opc := RSP_I;
        case C_S, C_E:
          r.opc := (m.opc = SNP_DATA) ? RSP_S : RSP_I;
        case C_M:
          r.opc := (m.opc = SNP_DATA) ? RSP_S_FWD_M : RSP_I_FWD_M;
          push(D_DAT, msg(SNP_DATA_DATA, l));
          chan[D_DAT].msg[chan[D_DAT].fill - 1].ver := cache[l].ver;
        end;
        if r.opc = RSP_I | r.opc = RSP_I_FWD_M then
          cache[l].state := C_I;
          undefine cache[l].ver;
          mark_evictions(l);
        else
          cache[l].state := C_S;
        end;
        push(D_RSP, r);

      case GO_S, GO_E, GO_I, GO_WRITEPULL:
        t := m.tag;
        assert trk[t].valid & trk[t].line = l & isundefined(trk[t].go) "unexpected completion";
        trk[t].id := m.id;
        switch m.opc
        case GO_S, GO_E:
          assert trk[t].op = RD_SHARED | trk[t].op = RD_OWN "GO for an eviction";
          trk[t].go := m.opc;
        case GO_I:
          assert trk[t].op = CLEAN_EVICT "GO_I for another request";
          cache[l].pending := false;
          free_entry(t);
        case GO_WRITEPULL:
          assert trk[t].op = DIRTY_EVICT "GO_WRITEPULL for another request";
          r := msg(WB_DATA, l);
          r.tag := t;
          r.id := m.id;
          r.bogus := trk[t].marked;
          -- cache gives the data it kept for the eviction
          if !trk[t].marked then
            r.ver := cache[l].wb_ver;
          end;
          undefine cache[l].wb_ver;
          cache[l].state := C_I;
          undefine cache[l].ver;
          cache[l].pending := false;
          push(D_DAT, r);
          free_entry(t);
        end;

      case DATA:
        t := m.tag;
        assert trk[t].valid & trk[t].line = l & !trk[t].data "unexpected read data";
        assert trk[t].op = RD_SHARED | trk[t].op = RD_OWN "data for an eviction";
        trk[t].data := true;
        trk[t].ver := m.ver;
      end;
    end;
  end;
end;

-- Host takes a snoop response
ruleset i: slot_t do
  rule "host snoop response"
    i = 0 & i < chan[D_RSP].fill & chan[D_RSP].msg[i].opc != COMP_ACK
  ==>
  var m: msg_t;
  var l: line_t;
  begin
    m := chan[D_RSP].msg[i];
    take(D_RSP, i);
    l := m.line;
    assert home[l].busy = B_SNOOP & !home[l].rsp "unexpected snoop response";
    home[l].rsp := true;
    switch m.opc
    case RSP_I:
      assert !home[l].got_data "data without forward";
      home[l].dir := D_I;
    case RSP_S:
      assert !home[l].got_data "data without forward";
      home[l].dir := D_S;
    case RSP_I_FWD_M:
      home[l].dir := D_I;
      home[l].data_due := true;
    case RSP_S_FWD_M:
      home[l].dir := D_S;
      home[l].data_due := true;
    end;
  end;
end;

-- Host takes CompAck, matched by completion id
ruleset l: line_t do
  rule "host comp ack"
    chan[D_RSP].fill > 0 & chan[D_RSP].msg[0].opc = COMP_ACK
    & home[l].busy = B_READ & home[l].id = chan[D_RSP].msg[0].id
  ==>
  begin
    take(D_RSP, 0);
    host_close(l);
  end;

  -- Host takes write-back data, matched by completion id
  rule "host write back"
    chan[D_DAT].fill > 0 & chan[D_DAT].msg[0].opc = WB_DATA
    & home[l].busy = B_EVICT & home[l].id = chan[D_DAT].msg[0].id
  ==>
  var m: msg_t;
  begin
    m := chan[D_DAT].msg[0];
    take(D_DAT, 0);
    assert m.line = l "write-back data for another line";
    if !m.bogus then
      home[l].mem := m.ver;
    end;
    host_close(l);
  end;
end;

-- Host takes forwarded snoop data
rule "host snoop data"
  chan[D_DAT].fill > 0 & chan[D_DAT].msg[0].opc = SNP_DATA_DATA
==>
var m: msg_t;
begin
  m := chan[D_DAT].msg[0];
  take(D_DAT, 0);
  assert home[m.line].busy = B_SNOOP & !home[m.line].got_data "unexpected snoop data";
  home[m.line].mem := m.ver;
  home[m.line].got_data := true;
end;

-- Hold the finished state
rule "quiet"
  forall c: class_t do chan[c].fill = 0 end
  & forall t: trk_t do !trk[t].valid end
  & !held.valid
  & forall l: line_t do home[l].busy = B_IDLE & !home[l].queued & !cache[l].pending end
==>
begin
end;

invariant "single owner"
  forall l: line_t do
    ((cache[l].state = C_E | cache[l].state = C_M) & !cache[l].pending) -> home[l].dir = D_E
  end;

invariant "cached copy current"
  forall l: line_t do cache[l].state != C_I -> cache[l].ver = latest[l] end;

invariant "memory current unless owned"
  forall l: line_t do
    (home[l].busy = B_IDLE & home[l].dir != D_E & cache[l].state != C_M) -> home[l].mem = latest[l]
  end;

invariant "host never snoops an open completion"
  forall i: slot_t do
    i < chan[H_SNP].fill -> home[chan[H_SNP].msg[i].line].busy = B_SNOOP
  end;

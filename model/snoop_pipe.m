-- Cache tracker compare pipeline, cycle by cycle

const
  LINES: 2;
  TRACKERS: 2;
  VMAX: 2;
  DEV_REQS: 4;
  CPU_OPS: 2;
  -- The host serves a snooped line only after the snoop response arrived. When
  -- false, it may serve an eviction once the response is on the tracker's port.
  HOST_WAITS_RSP: true;

type
  line_t: 0..LINES - 1;
  trk_t: 0..TRACKERS - 1;
  ver_t: 0..VMAX;

  cstate_t: enum { C_I, C_S, C_E, C_M };
  op_t: enum { RD_OWN, CLEAN_EVICT, DIRTY_EVICT };
  snp_t: enum { SNP_DATA, SNP_INV };
  rsp_t: enum { RSP_I, RSP_S, RSP_I_FWD_M, RSP_S_FWD_M };
  go_t: enum { GO_E, GO_I, GO_WRITEPULL };
  est_t: enum { E_FREE, E_WAIT, E_READ, E_PULL, E_BOGUS, E_EVICT };
  dir_t: enum { D_NONE, D_S, D_OWN };
  busy_t: enum { B_IDLE, B_READ, B_EVICT };
  stage_t: enum { S_NONE, S_TO_DEV, S_AT_CACHE, S_PRESENTED, S_TO_HOST };

  cache_t: record
    state: cstate_t;
    ver: ver_t;
    pending: boolean;
    kept: boolean;
    wb_ver: ver_t;
  end;

  entry_t: record
    st: est_t;
    op: op_t;
    line: line_t;
    mark: boolean;
  end;

  -- REQ port, valid held until taken
  req_t: record
    valid: boolean;
    op: op_t;
    line: line_t;
  end;

  -- Snoop response port
  srsp_t: record
    valid: boolean;
    line: line_t;
    rsp: rsp_t;
  end;

  home_t: record
    dir: dir_t;
    mem: ver_t;
    busy: busy_t;
    tag: trk_t;
    req_fly: boolean;
    fly_op: op_t;
    fly_tag: trk_t;
    queued: boolean;
    q_op: op_t;
    q_tag: trk_t;
    snp: stage_t;
    snp_op: snp_t;
    cpu_write: boolean;
    rsp: rsp_t;
    rsp_ver: ver_t;
    go_fly: boolean;
    go_port: boolean;
    go_op: go_t;
    wb_fly: boolean;
    wb_bogus: boolean;
    wb_ver: ver_t;
  end;

var
  cache: array [line_t] of cache_t;
  trk: array [trk_t] of entry_t;
  req: req_t;
  srsp: srsp_t;
  give_valid: boolean;
  give_line: line_t;
  held_mark: boolean;
  home: array [line_t] of home_t;
  latest: array [line_t] of ver_t;
  dev_reqs: 0..DEV_REQS;
  cpu_ops: 0..CPU_OPS;

function is_evict(o: op_t): boolean;
begin
  return o = CLEAN_EVICT | o = DIRTY_EVICT;
end;

function gives_away(r: rsp_t): boolean;
begin
  return r = RSP_I | r = RSP_I_FWD_M;
end;

function quiet(): boolean;
begin
  return !req.valid & !srsp.valid & !give_valid
    & (forall t: trk_t do trk[t].st = E_FREE end)
    & (forall l: line_t do
         home[l].busy = B_IDLE & !home[l].req_fly & !home[l].queued
         & home[l].snp = S_NONE & !home[l].go_fly & !home[l].go_port & !home[l].wb_fly
       end);
end;

procedure free_entry(t: trk_t);
begin
  undefine trk[t];
  trk[t].st := E_FREE;
end;

startstate
begin
  undefine cache;
  undefine trk;
  undefine req;
  undefine srsp;
  undefine give_line;
  undefine home;
  for l: line_t do
    cache[l].pending := false;
    cache[l].kept := false;
    home[l].mem := 0;
    home[l].busy := B_IDLE;
    home[l].req_fly := false;
    home[l].queued := false;
    home[l].snp := S_NONE;
    home[l].go_fly := false;
    home[l].go_port := false;
    home[l].wb_fly := false;
    latest[l] := 0;
  end;
  -- line 0 starts modified in the cache, line 1 invalid
  cache[0].state := C_M;
  cache[0].ver := 0;
  home[0].dir := D_OWN;
  for l: line_t do
    if l != 0 then
      cache[l].state := C_I;
      home[l].dir := D_NONE;
    end;
  end;
  for t: trk_t do
    trk[t].st := E_FREE;
  end;
  req.valid := false;
  srsp.valid := false;
  give_valid := false;
  held_mark := false;
  dev_reqs := 0;
  cpu_ops := 0;
end;

-- One clock edge of the tracker. The host and the cache act between edges, so
-- a GO can reach the port in any cycle relative to the response and the compare.
ruleset rsp_ready: boolean do
ruleset req_ready: boolean do
  rule "clock"
    !quiet()
  ==>
  var
    srsp_fire: boolean;
    give_next: boolean;
    req_fire: boolean;
    has_free: boolean;
    free_index: trk_t;
    hit_alloc: boolean;
    hit_held: boolean;
    marked: boolean;
    give_hit: array [trk_t] of boolean;
    t: trk_t;
  begin
    -- Snoop response leaves on the port
    srsp_fire := srsp.valid & rsp_ready;
    give_next := srsp_fire & gives_away(srsp.rsp);

    -- Lowest free entry for the request on REQ
    has_free := false;
    undefine free_index;
    for u: trk_t do
      if !has_free & trk[u].st = E_FREE then
        has_free := true;
        free_index := u;
      end;
    end;
    req_fire := req.valid & has_free & req_ready;

    -- Compare last cycle's give-away with entries, the allocation and the held request
    for u: trk_t do
      give_hit[u] := give_valid & trk[u].st = E_WAIT & is_evict(trk[u].op)
                     & trk[u].line = give_line;
    end;
    hit_alloc := give_valid & req.valid & is_evict(req.op) & req.line = give_line;
    hit_held := hit_alloc & !req_fire;

    -- GO at the port, seeing this cycle's compare
    for l: line_t do
      if home[l].go_port then
        t := home[l].tag;
        assert trk[t].st = E_WAIT & trk[t].line = l "GO for an entry that does not wait";
        switch home[l].go_op
        case GO_E:
          assert trk[t].op = RD_OWN "GO_E for an eviction";
          trk[t].st := E_READ;
        case GO_I:
          assert trk[t].op = CLEAN_EVICT "GO_I for another request";
          trk[t].st := E_EVICT;
        case GO_WRITEPULL:
          assert is_evict(trk[t].op) "GO_WRITEPULL for a read";
          marked := trk[t].mark | give_hit[t];
          trk[t].st := marked ? E_BOGUS : E_PULL;
        end;
        give_hit[t] := false;
        undefine trk[t].mark;
        home[l].go_port := false;
        undefine home[l].go_op;
      end;
    end;

    -- Write the marks
    for u: trk_t do
      if give_hit[u] then
        trk[u].mark := true;
      end;
    end;

    -- Allocate, carrying the mark of a held request
    if req_fire then
      trk[free_index].st := E_WAIT;
      trk[free_index].op := req.op;
      trk[free_index].line := req.line;
      trk[free_index].mark := held_mark | hit_alloc;
      home[req.line].req_fly := true;
      home[req.line].fly_op := req.op;
      home[req.line].fly_tag := free_index;
      undefine req;
      req.valid := false;
    end;

    -- Hold a mark for a request that stays on REQ
    if req_fire | !req.valid then
      held_mark := false;
    elsif hit_held then
      held_mark := true;
    end;

    -- Register the give-away for next cycle's compare
    give_valid := give_next;
    if give_next then
      give_line := srsp.line;
    else
      undefine give_line;
    end;
    if srsp_fire then
      home[srsp.line].snp := S_TO_HOST;
      undefine srsp;
      srsp.valid := false;
    end;
  end;
end;
end;

-- Nothing left to do
rule "idle"
  quiet()
==>
begin
end;

ruleset l: line_t do

  -- Cache raises a request on REQ
  ruleset o: op_t do
    rule "cache request"
      !req.valid & !cache[l].pending & dev_reqs < DEV_REQS
      & (o = RD_OWN -> cache[l].state = C_I)
      & (o = CLEAN_EVICT -> (cache[l].state = C_S | cache[l].state = C_E))
      & (o = DIRTY_EVICT -> cache[l].state = C_M)
    ==>
    begin
      dev_reqs := dev_reqs + 1;
      cache[l].pending := true;
      req.valid := true;
      req.op := o;
      req.line := l;
      if is_evict(o) then
        cache[l].kept := true;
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
    (cache[l].state = C_E | cache[l].state = C_M) & !cache[l].pending & latest[l] < VMAX
  ==>
  begin
    latest[l] := latest[l] + 1;
    cache[l].ver := latest[l];
    cache[l].state := C_M;
  end;

  -- Cache answers a snoop from its present state
  rule "cache snoop answer"
    home[l].snp = S_AT_CACHE & !srsp.valid
  ==>
  var r: rsp_t;
  begin
    switch cache[l].state
    case C_I:
      r := RSP_I;
    case C_S, C_E:
      r := (home[l].snp_op = SNP_DATA) ? RSP_S : RSP_I;
    case C_M:
      r := (home[l].snp_op = SNP_DATA) ? RSP_S_FWD_M : RSP_I_FWD_M;
      home[l].rsp_ver := cache[l].ver;
    end;
    if r = RSP_I | r = RSP_I_FWD_M then
      cache[l].state := C_I;
      undefine cache[l].ver;
      if cache[l].pending then
        cache[l].kept := false;
        undefine cache[l].wb_ver;
      end;
    else
      cache[l].state := C_S;
    end;
    srsp.valid := true;
    srsp.line := l;
    srsp.rsp := r;
    home[l].rsp := r;
    home[l].snp := S_PRESENTED;
  end;

  -- Host takes a device request into its line queue
  rule "host request in"
    home[l].req_fly
  ==>
  begin
    assert !home[l].queued "second request for one line";
    home[l].queued := true;
    home[l].q_op := home[l].fly_op;
    home[l].q_tag := home[l].fly_tag;
    home[l].req_fly := false;
    undefine home[l].fly_op;
    undefine home[l].fly_tag;
  end;

  -- Host serves a queued request once the line has no open transaction
  ruleset pull: boolean do
    rule "host serve"
      home[l].busy = B_IDLE & home[l].queued & !home[l].go_fly & !home[l].go_port
      & (home[l].snp = S_NONE
         | (!HOST_WAITS_RSP & (home[l].snp = S_PRESENTED | home[l].snp = S_TO_HOST)
            & is_evict(home[l].q_op)))
      & (pull -> home[l].q_op = CLEAN_EVICT)
    ==>
    begin
      home[l].tag := home[l].q_tag;
      home[l].go_fly := true;
      switch home[l].q_op
      case RD_OWN:
        assert home[l].dir = D_NONE "read of a line the device holds";
        home[l].dir := D_OWN;
        home[l].busy := B_READ;
        home[l].go_op := GO_E;
      case CLEAN_EVICT:
        home[l].dir := D_NONE;
        if pull then
          home[l].busy := B_EVICT;
          home[l].go_op := GO_WRITEPULL;
        else
          home[l].go_op := GO_I;
        end;
      case DIRTY_EVICT:
        home[l].dir := D_NONE;
        home[l].busy := B_EVICT;
        home[l].go_op := GO_WRITEPULL;
      end;
      home[l].queued := false;
      undefine home[l].q_op;
      undefine home[l].q_tag;
    end;
  end;

  -- GO reaches the tracker's port, one at a time
  rule "go at port"
    home[l].go_fly & (forall m: line_t do !home[m].go_port end)
  ==>
  begin
    home[l].go_fly := false;
    home[l].go_port := true;
  end;

  -- CPU core reads or writes the line
  ruleset w: boolean do
    rule "cpu access"
      home[l].busy = B_IDLE & home[l].snp = S_NONE & cpu_ops < CPU_OPS
      & (w -> latest[l] < VMAX)
    ==>
    begin
      cpu_ops := cpu_ops + 1;
      if home[l].dir = D_OWN | (home[l].dir = D_S & w) then
        home[l].snp := S_TO_DEV;
        home[l].snp_op := w ? SNP_INV : SNP_DATA;
        home[l].cpu_write := w;
      else
        assert home[l].mem = latest[l] "CPU reads stale memory";
        if w then
          latest[l] := latest[l] + 1;
          home[l].mem := latest[l];
        end;
      end;
    end;
  end;

  -- Snoop reaches the cache
  rule "snoop at cache"
    home[l].snp = S_TO_DEV
  ==>
  begin
    home[l].snp := S_AT_CACHE;
  end;

  -- Host takes the snoop response and its data, then finishes the CPU access
  rule "host snoop response"
    home[l].snp = S_TO_HOST
  ==>
  begin
    if home[l].rsp = RSP_I_FWD_M | home[l].rsp = RSP_S_FWD_M then
      assert home[l].rsp_ver = latest[l] "snoop data is stale";
      home[l].mem := home[l].rsp_ver;
    end;
    if home[l].rsp = RSP_I | home[l].rsp = RSP_I_FWD_M then
      home[l].dir := D_NONE;
    elsif home[l].dir = D_OWN then
      home[l].dir := D_S;
    end;
    assert home[l].mem = latest[l] "CPU sees stale memory";
    if home[l].cpu_write then
      assert home[l].dir = D_NONE "CPU write with a device copy";
      if latest[l] < VMAX then
        latest[l] := latest[l] + 1;
        home[l].mem := latest[l];
      end;
    end;
    home[l].snp := S_NONE;
    undefine home[l].snp_op;
    undefine home[l].cpu_write;
    undefine home[l].rsp;
    undefine home[l].rsp_ver;
  end;

  -- Host takes write-back data and closes the eviction
  rule "host write back"
    home[l].wb_fly
  ==>
  begin
    assert home[l].busy = B_EVICT "write-back without a write pull";
    if !home[l].wb_bogus then
      assert home[l].wb_ver = latest[l] "write-back of stale data";
      home[l].mem := home[l].wb_ver;
    end;
    home[l].busy := B_IDLE;
    undefine home[l].tag;
    home[l].wb_fly := false;
    undefine home[l].wb_bogus;
    undefine home[l].wb_ver;
  end;

end;

ruleset t: trk_t do

  -- Cache takes a read completion, and CompAck closes the read at the host
  rule "cache read completion"
    trk[t].st = E_READ
  ==>
  var l: line_t;
  begin
    l := trk[t].line;
    assert home[l].mem = latest[l] "device reads stale data";
    cache[l].state := C_E;
    cache[l].ver := home[l].mem;
    cache[l].pending := false;
    home[l].busy := B_IDLE;
    undefine home[l].tag;
    free_entry(t);
  end;

  -- Cache takes CK_PULL and returns its eviction data
  rule "cache write pull"
    trk[t].st = E_PULL
  ==>
  var l: line_t;
  begin
    l := trk[t].line;
    assert cache[l].kept "write pull after a snoop took the line";
    home[l].wb_fly := true;
    home[l].wb_bogus := false;
    home[l].wb_ver := cache[l].wb_ver;
    trk[t].st := E_EVICT;
  end;

  -- Tracker sends bogus write-back data without asking the cache
  rule "bogus write back"
    trk[t].st = E_BOGUS
  ==>
  var l: line_t;
  begin
    l := trk[t].line;
    assert !cache[l].kept "bogus write-back while the cache holds the data";
    home[l].wb_fly := true;
    home[l].wb_bogus := true;
    trk[t].st := E_EVICT;
  end;

  -- Cache takes CK_EVICT and the entry frees
  rule "cache eviction done"
    trk[t].st = E_EVICT
  ==>
  var l: line_t;
  begin
    l := trk[t].line;
    cache[l].pending := false;
    cache[l].kept := false;
    undefine cache[l].wb_ver;
    if cache[l].state != C_I then
      cache[l].state := C_I;
      undefine cache[l].ver;
    end;
    free_entry(t);
  end;

end;

invariant "one device owner"
  forall l: line_t do
    (cache[l].state = C_E | cache[l].state = C_M) & !cache[l].pending -> home[l].dir = D_OWN
  end;

invariant "marks only on waiting evictions"
  forall t: trk_t do
    trk[t].st = E_WAIT -> (trk[t].mark -> is_evict(trk[t].op))
  end;

liveness "every transaction ends"
  quiet();

-- L1 and L2 message protocol

const
  ADDR_COUNT:   2;
  THREAD_COUNT: 2;
  MSHR_COUNT:   2;
  REQ_DEPTH:    2;
  RSP_DEPTH:    2;
  SNP_DEPTH:    1;
  SRSP_DEPTH:   1;
  GACK_DEPTH:   1;

type
  Addr:     0..ADDR_COUNT-1;
  Thread:   0..THREAD_COUNT-1;
  MshrId:   0..MSHR_COUNT-1;
  ReqSlot:  0..REQ_DEPTH-1;
  RspSlot:  0..RSP_DEPTH-1;
  SnpSlot:  0..SNP_DEPTH-1;
  SrspSlot: 0..SRSP_DEPTH-1;
  GackSlot: 0..GACK_DEPTH-1;

  -- A data copy holds true while no write has happened since it was taken
  Value:    boolean;

  Mesi:     enum { MESI_I, MESI_S, MESI_E, MESI_M };
  ReqOp:    enum { READ_SHARED, READ_UNIQUE, UPGRADE, WRITE_BACK };
  RspOp:    enum { RSP_DATA, RSP_UPG_ACK, RSP_WB_ACK };
  SnpOp:    enum { SNP_SHARED, SNP_INVAL };
  SrspOp:   enum { SRSP_ACK, SRSP_DATA };
  OpKind:   enum { OP_LOAD, OP_DRAIN, OP_ATOM };
  AtomKind: enum { AT_AMO, AT_LR, AT_SC };
  LockKind: enum { LK_AMO, LK_LR };
  OpState:  enum { OP_IDLE, OP_PEND, OP_WAIT };
  MshrState: enum { MS_FREE, MS_WAIT_EVICT, MS_READY, MS_SENT, MS_FILLED, MS_WAIT_LINE };
  DirState: enum { DIR_I, DIR_S, DIR_X };
  SnoopWhy: enum { WHY_READ, WHY_WRITE };

  ReqMsg: record
    op:   ReqOp;
    addr: Addr;
    id:   MshrId;
    data: Value;
  end;

  RspMsg: record
    op:    RspOp;
    addr:  Addr;
    id:    MshrId;
    state: Mesi;
    failed: boolean;
    data:  Value;
  end;

  SnpMsg: record
    op:   SnpOp;
    addr: Addr;
  end;

  SrspMsg: record
    op:    SrspOp;
    addr:  Addr;
    state: Mesi;
    data:  Value;
  end;

  GackMsg: record
    id:   MshrId;
    addr: Addr;
  end;

  ReqChan: record count: 0..REQ_DEPTH; slot: array [ReqSlot] of ReqMsg; end;
  RspChan: record count: 0..RSP_DEPTH; slot: array [RspSlot] of RspMsg; end;
  SnpChan: record count: 0..SNP_DEPTH; slot: array [SnpSlot] of SnpMsg; end;
  SrspChan: record count: 0..SRSP_DEPTH; slot: array [SrspSlot] of SrspMsg; end;
  GackChan: record count: 0..GACK_DEPTH; slot: array [GackSlot] of GackMsg; end;

  Line: record
    state:    Mesi;
    tag:      Addr;
    data:     Value;
    reserved: boolean;
  end;

  WbbEntry: record
    valid: boolean;
    addr:  Addr;
    state: Mesi;
    data:  Value;
    sent:  boolean;
  end;

  Mshr: record
    state:   MshrState;
    addr:    Addr;
    thread:  Thread;
    kind:    ReqOp;
    failed:  boolean;
    waiter:  array [OpKind] of boolean;
  end;

  CoreOp: record
    state: OpState;
    addr:  Addr;
    atom:  AtomKind;
    -- an AMO that has read its old value under the lock and still has to write
    write: boolean;
  end;

  -- One lock for the L1, owned by thread 0, the only thread with atomics here
  Lock: record
    valid: boolean;
    addr:  Addr;
    kind:  LockKind;
  end;

  Resv: record
    valid: boolean;
    addr:  Addr;
  end;

  DirEntry: record
    l1:         DirState;
    other:      Mesi;
    other_data: Value;
    mem:        Value;
    snoop_out:  boolean;
    snoop_why:  SnoopWhy;
    gack_wait:  boolean;
  end;

var
  line:    Line;
  wbb:     WbbEntry;
  mshr:    array [MshrId] of Mshr;
  core_op: array [Thread] of array [OpKind] of CoreOp;
  dir:     array [Addr] of DirEntry;
  req_ch:  ReqChan;
  rsp_ch:  RspChan;
  snp_ch:  SnpChan;
  srsp_ch: SrspChan;
  gack_ch: GackChan;
  lock:    Lock;
  resv:    Resv;
  -- no other write to the AMO line since the AMO read it
  amo_intact: boolean;
  -- the last atomic was an SC that wrote
  sc_wrote:   boolean;

-- Line and buffer lookups

function line_hit(x: Addr): boolean;
begin
  return line.state != MESI_I & line.tag = x;
end;

function wbb_holds(x: Addr): boolean;
begin
  return wbb.valid & wbb.addr = x;
end;


function locked(x: Addr): boolean;
begin
  return lock.valid & lock.addr = x;
end;

function snoop_waits(x: Addr): boolean;
begin
  return snp_ch.count > 0 & snp_ch.slot[0].addr = x;
end;

function l2_busy(x: Addr): boolean;
begin
  return dir[x].snoop_out | dir[x].gack_wait;
end;

-- Channel pushes and pops

procedure push_req(op: ReqOp; x: Addr; id: MshrId; d: Value; has_data: boolean);
begin
  assert req_ch.count < REQ_DEPTH "request channel overflow";
  req_ch.slot[req_ch.count].op := op;
  req_ch.slot[req_ch.count].addr := x;
  if op != WRITE_BACK then
    req_ch.slot[req_ch.count].id := id;
  endif;
  if has_data then
    req_ch.slot[req_ch.count].data := d;
  endif;
  req_ch.count := req_ch.count + 1;
end;

procedure pop_req();
begin
  for i: ReqSlot do
    if i < REQ_DEPTH - 1 then
      req_ch.slot[i] := req_ch.slot[i + 1];
    endif;
  endfor;
  undefine req_ch.slot[REQ_DEPTH - 1];
  req_ch.count := req_ch.count - 1;
end;

procedure push_rsp(m: RspMsg);
begin
  assert rsp_ch.count < RSP_DEPTH "response channel overflow";
  rsp_ch.slot[rsp_ch.count] := m;
  rsp_ch.count := rsp_ch.count + 1;
end;

procedure pop_rsp();
begin
  for i: RspSlot do
    if i < RSP_DEPTH - 1 then
      rsp_ch.slot[i] := rsp_ch.slot[i + 1];
    endif;
  endfor;
  undefine rsp_ch.slot[RSP_DEPTH - 1];
  rsp_ch.count := rsp_ch.count - 1;
end;

procedure push_snp(op: SnpOp; x: Addr);
begin
  assert snp_ch.count < SNP_DEPTH "snoop channel overflow";
  snp_ch.slot[snp_ch.count].op := op;
  snp_ch.slot[snp_ch.count].addr := x;
  snp_ch.count := snp_ch.count + 1;
end;

procedure pop_snp();
begin
  for i: SnpSlot do
    if i < SNP_DEPTH - 1 then
      snp_ch.slot[i] := snp_ch.slot[i + 1];
    endif;
  endfor;
  undefine snp_ch.slot[SNP_DEPTH - 1];
  snp_ch.count := snp_ch.count - 1;
end;

procedure push_srsp(op: SrspOp; x: Addr; s: Mesi; d: Value);
begin
  assert srsp_ch.count < SRSP_DEPTH "snoop response channel overflow";
  srsp_ch.slot[srsp_ch.count].op := op;
  srsp_ch.slot[srsp_ch.count].addr := x;
  srsp_ch.slot[srsp_ch.count].state := s;
  if op = SRSP_DATA then
    srsp_ch.slot[srsp_ch.count].data := d;
  endif;
  srsp_ch.count := srsp_ch.count + 1;
end;

procedure pop_srsp();
begin
  for i: SrspSlot do
    if i < SRSP_DEPTH - 1 then
      srsp_ch.slot[i] := srsp_ch.slot[i + 1];
    endif;
  endfor;
  undefine srsp_ch.slot[SRSP_DEPTH - 1];
  srsp_ch.count := srsp_ch.count - 1;
end;

procedure push_gack(id: MshrId; x: Addr);
begin
  assert gack_ch.count < GACK_DEPTH "grant ack channel overflow";
  gack_ch.slot[gack_ch.count].id := id;
  gack_ch.slot[gack_ch.count].addr := x;
  gack_ch.count := gack_ch.count + 1;
end;

procedure pop_gack();
begin
  for i: GackSlot do
    if i < GACK_DEPTH - 1 then
      gack_ch.slot[i] := gack_ch.slot[i + 1];
    endif;
  endfor;
  undefine gack_ch.slot[GACK_DEPTH - 1];
  gack_ch.count := gack_ch.count - 1;
end;

-- Mark every copy of a line stale before a write
procedure stale_all(x: Addr);
begin
  if lock.valid & lock.kind = LK_AMO & lock.addr = x then
    amo_intact := false;
  endif;
  if line_hit(x) then
    line.data := false;
  endif;
  if wbb_holds(x) then
    wbb.data := false;
  endif;
  dir[x].mem := false;
  if dir[x].other != MESI_I then
    dir[x].other_data := false;
  endif;
  for i: ReqSlot do
    if i < req_ch.count & req_ch.slot[i].op = WRITE_BACK & req_ch.slot[i].addr = x then
      req_ch.slot[i].data := false;
    endif;
  endfor;
  for i: RspSlot do
    if i < rsp_ch.count & rsp_ch.slot[i].op = RSP_DATA & !rsp_ch.slot[i].failed &
       rsp_ch.slot[i].addr = x then
      rsp_ch.slot[i].data := false;
    endif;
  endfor;
  for i: SrspSlot do
    if i < srsp_ch.count & srsp_ch.slot[i].op = SRSP_DATA & srsp_ch.slot[i].addr = x then
      srsp_ch.slot[i].data := false;
    endif;
  endfor;
end;

-- L1 state helpers

procedure line_invalidate();
begin
  line.state := MESI_I;
  undefine line.tag;
  undefine line.data;
end;

procedure lock_release();
begin
  undefine lock;
  lock.valid := false;
  undefine amo_intact;
end;

procedure resv_clear();
begin
  undefine resv;
  resv.valid := false;
end;

-- A line that leaves the L1 or loses write permission ends the reservation
procedure line_lost(x: Addr);
begin
  if resv.valid & resv.addr = x then
    resv_clear();
  endif;
  if lock.valid & lock.addr = x then
    error "locked line lost";
  endif;
end;

procedure mshr_free(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].state := MS_FREE;
end;

procedure op_idle(t: Thread; k: OpKind);
begin
  undefine core_op[t][k];
  core_op[t][k].state := OP_IDLE;
end;

procedure drain_write(t: Thread; x: Addr);
begin
  assert line_hit(x) & (line.state = MESI_E | line.state = MESI_M) "drain write without ownership";
  stale_all(x);
  line.data := true;
  line.state := MESI_M;
end;

procedure load_read(x: Addr);
begin
  assert line_hit(x) "load read of an invalid line";
  assert line.data "load returned a stale value";
end;

function active_mshr(x: Addr): boolean;
begin
  return exists m: MshrId do
    mshr[m].state != MS_FREE & mshr[m].state != MS_WAIT_LINE &
    mshr[m].state != MS_FILLED & mshr[m].addr = x
  endexists;
end;

function free_mshr_exists(): boolean;
begin
  return exists m: MshrId do mshr[m].state = MS_FREE endexists;
end;

-- Wake the loads and drains that waited for another MSHR of this line
procedure release_line_waiters(x: Addr);
begin
  for m: MshrId do
    if mshr[m].state = MS_WAIT_LINE & mshr[m].addr = x then
      for k: OpKind do
        if mshr[m].waiter[k] then
          core_op[mshr[m].thread][k].state := OP_PEND;
        endif;
      endfor;
      mshr_free(m);
    endif;
  endfor;
end;

-- Write a line held in E or M
procedure own_write(x: Addr);
begin
  assert line_hit(x) & (line.state = MESI_E | line.state = MESI_M) "atomic write without ownership";
  stale_all(x);
  line.data := true;
  line.state := MESI_M;
end;

-- Run the atomic of thread 0 on its line, or leave done false when it needs an MSHR
procedure atom_try(x: Addr; var done: boolean);
var a: AtomKind;
begin
  a := core_op[0][OP_ATOM].atom;
  done := true;

  -- SC writes only with a live reservation on its line and always ends the LR window
  if a = AT_SC then
    if resv.valid & resv.addr = x then
      own_write(x);
      sc_wrote := true;
    endif;
    resv_clear();
    if lock.valid & lock.kind = LK_LR then
      lock_release();
    endif;
    op_idle(0, OP_ATOM);
    return;
  endif;

  -- AMO write under its own lock, or a new read once the lock has run out
  if a = AT_AMO & core_op[0][OP_ATOM].write then
    if lock.valid & lock.kind = LK_AMO & lock.addr = x then
      assert amo_intact "AMO line written between its read and its write";
      lock_release();
      own_write(x);
      op_idle(0, OP_ATOM);
      return;
    endif;
    core_op[0][OP_ATOM].write := false;
  endif;

  -- LR and AMO read take a line in E or M and never renew a lock while a snoop waits
  if line_hit(x) & (line.state = MESI_E | line.state = MESI_M) then
    if snoop_waits(x) then
      core_op[0][OP_ATOM].state := OP_PEND;
      return;
    endif;
    load_read(x);
    lock_release();
    resv_clear();
    lock.valid := true;
    lock.addr := x;
    if a = AT_LR then
      lock.kind := LK_LR;
      resv.valid := true;
      resv.addr := x;
      op_idle(0, OP_ATOM);
    else
      lock.kind := LK_AMO;
      amo_intact := true;
      core_op[0][OP_ATOM].write := true;
      core_op[0][OP_ATOM].state := OP_PEND;
    endif;
    return;
  endif;
  done := false;
end;

-- Core access to the L1 (load, drain or atomic)
procedure access(t: Thread; k: OpKind; x: Addr);
var found: boolean;
var target: MshrId;
var done: boolean;
begin
  core_op[t][k].addr := x;

  -- Hit
  if k = OP_LOAD & line_hit(x) then
    load_read(x);
    op_idle(t, k);
    return;
  endif;
  if k = OP_DRAIN & line_hit(x) & (line.state = MESI_E | line.state = MESI_M) then
    drain_write(t, x);
    op_idle(t, k);
    return;
  endif;
  if k = OP_ATOM then
    atom_try(x, done);
    if done then
      return;
    endif;
  endif;

  -- Join a request of the own thread
  found := false;
  for m: MshrId do
    if !found & mshr[m].state != MS_FREE & mshr[m].state != MS_WAIT_LINE &
       mshr[m].state != MS_FILLED & mshr[m].addr = x then
      if mshr[m].thread = t & (k = OP_LOAD | mshr[m].kind != READ_SHARED) & !mshr[m].waiter[k] then
        mshr[m].waiter[k] := true;
        core_op[t][k].state := OP_WAIT;
        return;
      endif;
      found := true;
    endif;
  endfor;

  -- Wait behind a request that cannot be joined
  if found then
    if free_mshr_exists() then
      target := 0;
      for m: MshrId do
        if mshr[m].state = MS_FREE then
          target := m;
        endif;
      endfor;
      mshr[target].state := MS_WAIT_LINE;
      mshr[target].addr := x;
      mshr[target].thread := t;
      for j: OpKind do
        mshr[target].waiter[j] := false;
      endfor;
      mshr[target].waiter[k] := true;
      core_op[t][k].state := OP_WAIT;
    else
      core_op[t][k].state := OP_PEND;
    endif;
    return;
  endif;

  -- New request
  if !free_mshr_exists() | line.reserved then
    core_op[t][k].state := OP_PEND;
    return;
  endif;
  target := 0;
  for m: MshrId do
    if mshr[m].state = MS_FREE then
      target := m;
    endif;
  endfor;
  mshr[target].addr := x;
  mshr[target].thread := t;
  mshr[target].failed := false;
  for j: OpKind do
    mshr[target].waiter[j] := false;
  endfor;
  mshr[target].waiter[k] := true;
  line.reserved := true;
  if k != OP_LOAD & line_hit(x) then
    mshr[target].kind := UPGRADE;
    mshr[target].state := MS_READY;
  elsif k != OP_LOAD then
    mshr[target].kind := READ_UNIQUE;
    mshr[target].state := MS_WAIT_EVICT;
  else
    mshr[target].kind := READ_SHARED;
    mshr[target].state := MS_WAIT_EVICT;
  endif;
  core_op[t][k].state := OP_WAIT;
end;

-- Core side rules

ruleset t: Thread; k: OpKind; x: Addr do
  rule "core access"
    core_op[t][k].state = OP_IDLE & k != OP_ATOM & (t = 0 | k = OP_LOAD) &
    (k != OP_DRAIN | core_op[0][OP_ATOM].state = OP_IDLE)
  ==>
  begin
    access(t, k, x);
  end;
endruleset;

-- An atomic executes once the thread's stores have drained
ruleset a: AtomKind; x: Addr do
  rule "core atomic"
    core_op[0][OP_ATOM].state = OP_IDLE & core_op[0][OP_DRAIN].state = OP_IDLE
  ==>
  begin
    core_op[0][OP_ATOM].atom := a;
    core_op[0][OP_ATOM].write := false;
    sc_wrote := false;
    access(0, OP_ATOM, x);
  end;
endruleset;

-- The lock runs out after its bound whatever the atomic is doing
rule "lock expires"
  lock.valid
==>
begin
  lock_release();
end;

ruleset t: Thread; k: OpKind do
  rule "core retry"
    core_op[t][k].state = OP_PEND
  ==>
  begin
    access(t, k, core_op[t][k].addr);
  end;
endruleset;

-- L1 miss handling rules

ruleset m: MshrId do
  -- A locked line is never a victim, which in one way means the miss waits for the lock
  rule "evict victim"
    mshr[m].state = MS_WAIT_EVICT & !wbb_holds(mshr[m].addr) &
    (line.state != MESI_M | !wbb.valid) & !(lock.valid & line_hit(lock.addr))
  ==>
  begin
    if line.state != MESI_I then
      line_lost(line.tag);
    endif;
    if line.state = MESI_M then
      wbb.valid := true;
      wbb.addr := line.tag;
      wbb.state := MESI_M;
      wbb.data := line.data;
      wbb.sent := false;
    endif;
    if line.state != MESI_I then
      line_invalidate();
    endif;
    mshr[m].state := MS_READY;
  end;

  rule "send read request"
    mshr[m].state = MS_READY & req_ch.count < REQ_DEPTH
  ==>
  begin
    assert !wbb_holds(mshr[m].addr) "request to a line in the write-back buffer";
    assert !exists n: MshrId do n != m & mshr[n].state = MS_SENT & mshr[n].addr = mshr[m].addr endexists
      "two requests for one line";
    push_req(mshr[m].kind, mshr[m].addr, m, false, false);
    mshr[m].state := MS_SENT;
  end;

  rule "waiter uses line"
    mshr[m].state = MS_FILLED & exists k: OpKind do mshr[m].waiter[k] endexists
  ==>
  var t: Thread;
  var x: Addr;
  var done: boolean;
  begin
    t := mshr[m].thread;
    x := mshr[m].addr;
    if mshr[m].waiter[OP_LOAD] then
      if !mshr[m].failed then
        load_read(x);
      endif;
      op_idle(t, OP_LOAD);
      mshr[m].waiter[OP_LOAD] := false;
    elsif mshr[m].waiter[OP_DRAIN] then
      if !mshr[m].failed then
        drain_write(t, x);
      endif;
      op_idle(t, OP_DRAIN);
      mshr[m].waiter[OP_DRAIN] := false;
    else
      -- an errored ownership request ends the atomic with an access fault
      mshr[m].waiter[OP_ATOM] := false;
      if mshr[m].failed then
        op_idle(t, OP_ATOM);
      else
        atom_try(x, done);
        assert done "atomic cannot use its filled line";
      endif;
    endif;
  end;

  rule "send grant ack"
    mshr[m].state = MS_FILLED & !exists k: OpKind do mshr[m].waiter[k] endexists &
    gack_ch.count < GACK_DEPTH
  ==>
  begin
    push_gack(m, mshr[m].addr);
    line.reserved := false;
    mshr_free(m);
  end;

  -- The hold ends after 16 cycles even when the waiters have not run, so they replay.
  rule "grant ack hold timeout"
    mshr[m].state = MS_FILLED & exists k: OpKind do mshr[m].waiter[k] endexists &
    gack_ch.count < GACK_DEPTH
  ==>
  begin
    for k: OpKind do
      if mshr[m].waiter[k] then
        core_op[mshr[m].thread][k].state := OP_PEND;
      endif;
    endfor;
    push_gack(m, mshr[m].addr);
    line.reserved := false;
    mshr_free(m);
  end;
endruleset;

rule "send write-back"
  wbb.valid & !wbb.sent & req_ch.count < REQ_DEPTH
==>
begin
  push_req(WRITE_BACK, wbb.addr, 0, wbb.data, true);
  wbb.sent := true;
end;

-- L1 takes a response in any state; a response it cannot place is an error
rule "L1 response"
  rsp_ch.count > 0
==>
var r: RspMsg;
var m: MshrId;
begin
  r := rsp_ch.slot[0];
  pop_rsp();

  if r.op = RSP_WB_ACK then
    if !(wbb.valid & wbb.sent & wbb.addr = r.addr) then
      error "WriteBackAck without a write-back";
    endif;
    undefine wbb;
    wbb.valid := false;
    return;
  endif;

  m := r.id;
  if !(mshr[m].state = MS_SENT & mshr[m].addr = r.addr) then
    error "response to an MSHR not waiting";
  endif;

  if r.op = RSP_UPG_ACK & mshr[m].kind != UPGRADE then
    error "UpgradeAck to a read";
  endif;

  if r.failed then
    mshr[m].failed := true;
  elsif r.op = RSP_DATA then
    if line.state != MESI_I then
      error "Data while the reserved way holds a valid line";
    endif;
    if mshr[m].kind != READ_SHARED & r.state = MESI_S then
      error "ownership request granted S";
    endif;
    line.state := r.state;
    line.tag := r.addr;
    line.data := r.data;
  else
    if !line_hit(r.addr) | line.state != MESI_S then
      error "UpgradeAck without the S copy";
    endif;
    line.state := MESI_E;
  endif;
  mshr[m].state := MS_FILLED;
  release_line_waiters(r.addr);
end;

-- L1 answers a snoop from the cache, or from the write-back buffer
rule "L1 snoop"
  snp_ch.count > 0 & srsp_ch.count < SRSP_DEPTH & !locked(snp_ch.slot[0].addr)
==>
var s: SnpMsg;
var prior: Mesi;
begin
  s := snp_ch.slot[0];
  pop_snp();

  if exists m: MshrId do mshr[m].state = MS_FILLED & mshr[m].addr = s.addr endexists then
    error "snoop between grant and grant ack";
  endif;
  if line_hit(s.addr) & wbb_holds(s.addr) then
    error "line in both cache and write-back buffer";
  endif;

  if line_hit(s.addr) then
    line_lost(s.addr);
    prior := line.state;
    if prior = MESI_M then
      push_srsp(SRSP_DATA, s.addr, prior, line.data);
    else
      push_srsp(SRSP_ACK, s.addr, prior, false);
    endif;
    if s.op = SNP_SHARED then
      line.state := MESI_S;
    else
      line_invalidate();
    endif;
  elsif wbb_holds(s.addr) then
    prior := wbb.state;
    if prior = MESI_M then
      push_srsp(SRSP_DATA, s.addr, prior, wbb.data);
    else
      push_srsp(SRSP_ACK, s.addr, prior, false);
    endif;
    if s.op = SNP_SHARED & prior != MESI_I then
      wbb.state := MESI_S;
    else
      wbb.state := MESI_I;
    endif;
  else
    push_srsp(SRSP_ACK, s.addr, MESI_I, false);
  endif;
end;

-- L2 requests

ruleset error_flag: boolean do
  rule "L2 request"
    req_ch.count > 0 & !l2_busy(req_ch.slot[0].addr) & rsp_ch.count < RSP_DEPTH &
    (req_ch.slot[0].op != WRITE_BACK | !error_flag)
  ==>
  var q: ReqMsg;
  var x: Addr;
  var r: RspMsg;
  begin
    q := req_ch.slot[0];
    x := q.addr;
    pop_req();

    -- A WriteBack from an owner the L2 no longer records is stale
    if q.op = WRITE_BACK then
      if dir[x].l1 = DIR_X then
        dir[x].mem := q.data;
      endif;
      dir[x].l1 := DIR_I;
      r.op := RSP_WB_ACK;
      r.addr := x;
      push_rsp(r);
      return;
    endif;

    if q.op = UPGRADE & dir[x].l1 = DIR_X then
      error "Upgrade from the owner";
    endif;
    -- A read from the recorded owner means it dropped a clean E copy
    if q.op != UPGRADE & dir[x].l1 = DIR_X then
      dir[x].l1 := DIR_I;
    endif;

    -- Recall the second requester
    if dir[x].other = MESI_M then
      dir[x].mem := dir[x].other_data;
      dir[x].other := MESI_S;
    endif;
    if q.op != READ_SHARED then
      dir[x].other := MESI_I;
      undefine dir[x].other_data;
    endif;

    r.addr := x;
    r.id := q.id;
    r.failed := error_flag;
    if q.op = UPGRADE & dir[x].l1 = DIR_S then
      r.op := RSP_UPG_ACK;
      r.state := MESI_E;
    else
      r.op := RSP_DATA;
      r.data := dir[x].mem;
      assert dir[x].mem "L2 grants stale data";
      if q.op = READ_SHARED & dir[x].other != MESI_I then
        r.state := MESI_S;
      else
        r.state := MESI_E;
      endif;
    endif;
    if !error_flag then
      if r.state = MESI_S then
        dir[x].l1 := DIR_S;
      else
        dir[x].l1 := DIR_X;
      endif;
    endif;
    dir[x].gack_wait := true;
    push_rsp(r);
  end;
endruleset;

rule "L2 snoop response"
  srsp_ch.count > 0
==>
var s: SrspMsg;
var x: Addr;
begin
  s := srsp_ch.slot[0];
  x := s.addr;
  pop_srsp();
  if !dir[x].snoop_out then
    error "snoop response without a snoop";
  endif;
  if s.op = SRSP_DATA then
    dir[x].mem := s.data;
  endif;
  dir[x].snoop_out := false;

  if dir[x].snoop_why = WHY_READ then
    if s.state = MESI_I then
      dir[x].l1 := DIR_I;
    else
      dir[x].l1 := DIR_S;
    endif;
    dir[x].other := MESI_S;
    dir[x].other_data := dir[x].mem;
  else
    assert dir[x].mem "second requester took stale data";
    dir[x].l1 := DIR_I;
    dir[x].other := MESI_M;
    stale_all(x);
    dir[x].other_data := true;
  endif;
  undefine dir[x].snoop_why;
  assert dir[x].other != MESI_S | dir[x].other_data "second requester read stale data";
end;

rule "L2 grant ack"
  gack_ch.count > 0
==>
var g: GackMsg;
begin
  g := gack_ch.slot[0];
  pop_gack();
  if !dir[g.addr].gack_wait then
    error "grant ack without a grant";
  endif;
  dir[g.addr].gack_wait := false;
end;

-- Second requester

ruleset x: Addr do
  rule "other read"
    dir[x].other = MESI_I & !l2_busy(x) & snp_ch.count < SNP_DEPTH
  ==>
  begin
    if dir[x].l1 = DIR_X then
      push_snp(SNP_SHARED, x);
      dir[x].snoop_out := true;
      dir[x].snoop_why := WHY_READ;
    else
      dir[x].other := MESI_S;
      dir[x].other_data := dir[x].mem;
      assert dir[x].mem "second requester read stale memory";
    endif;
  end;

  rule "other write"
    !l2_busy(x) & snp_ch.count < SNP_DEPTH
  ==>
  begin
    if dir[x].other = MESI_M then
      stale_all(x);
      dir[x].other_data := true;
    elsif dir[x].l1 != DIR_I then
      push_snp(SNP_INVAL, x);
      dir[x].snoop_out := true;
      dir[x].snoop_why := WHY_WRITE;
    else
      assert dir[x].mem "second requester took stale memory";
      dir[x].other := MESI_M;
      stale_all(x);
      dir[x].other_data := true;
    endif;
  end;

  rule "other evict"
    dir[x].other != MESI_I & !l2_busy(x)
  ==>
  begin
    if dir[x].other = MESI_M then
      dir[x].mem := dir[x].other_data;
    endif;
    dir[x].other := MESI_I;
    undefine dir[x].other_data;
  end;
endruleset;

startstate "reset"
begin
  undefine line;
  line.state := MESI_I;
  line.reserved := false;
  undefine wbb;
  wbb.valid := false;
  for m: MshrId do
    mshr_free(m);
  endfor;
  for t: Thread do
    for k: OpKind do
      op_idle(t, k);
    endfor;
  endfor;
  for x: Addr do
    undefine dir[x];
    dir[x].l1 := DIR_I;
    dir[x].other := MESI_I;
    dir[x].mem := true;
    dir[x].snoop_out := false;
    dir[x].gack_wait := false;
  endfor;
  undefine req_ch;
  req_ch.count := 0;
  undefine rsp_ch;
  rsp_ch.count := 0;
  undefine snp_ch;
  snp_ch.count := 0;
  undefine srsp_ch;
  srsp_ch.count := 0;
  undefine gack_ch;
  gack_ch.count := 0;
  lock_release();
  resv_clear();
  sc_wrote := false;
end;

-- Ownership and data

invariant "one writer"
  forall x: Addr do
    (line_hit(x) & (line.state = MESI_E | line.state = MESI_M) -> dir[x].other = MESI_I) &
    (line_hit(x) -> dir[x].other != MESI_M) &
    (wbb_holds(x) & wbb.state = MESI_M & dir[x].l1 = DIR_X -> dir[x].other = MESI_I)
  endforall;

invariant "cached data is the latest"
  forall x: Addr do
    (line_hit(x) -> line.data) &
    (dir[x].other != MESI_I -> dir[x].other_data)
  endforall;

invariant "directory covers the L1"
  forall x: Addr do
    line_hit(x) -> dir[x].l1 != DIR_I
  endforall;

invariant "reserved way has an MSHR"
  line.reserved =
    exists m: MshrId do
      mshr[m].state = MS_WAIT_EVICT | mshr[m].state = MS_READY | mshr[m].state = MS_SENT |
      mshr[m].state = MS_FILLED
    endexists;

invariant "reservation and lock hold a writable line"
  (resv.valid -> line_hit(resv.addr) & (line.state = MESI_E | line.state = MESI_M)) &
  (lock.valid -> line_hit(lock.addr) & (line.state = MESI_E | line.state = MESI_M));

invariant "nothing writes an AMO line under its lock"
  lock.valid & lock.kind = LK_AMO -> amo_intact;

-- Progress

liveness "every MSHR frees"
  forall m: MshrId do mshr[m].state = MS_FREE endforall;

liveness "thread 0 load completes"
  core_op[0][OP_LOAD].state = OP_IDLE;

liveness "thread 0 drain completes"
  core_op[0][OP_DRAIN].state = OP_IDLE;

liveness "thread 1 load completes"
  core_op[1][OP_LOAD].state = OP_IDLE;

liveness "thread 0 atomic completes"
  core_op[0][OP_ATOM].state = OP_IDLE;

liveness "L2 idle"
  forall x: Addr do !dir[x].snoop_out & !dir[x].gack_wait endforall;

-- Collisions reached

cover "Upgrade answered with Data"
  exists m: MshrId do mshr[m].state = MS_SENT & mshr[m].kind = UPGRADE & line.state = MESI_I endexists;

cover "snoop hit in the write-back buffer"
  wbb.valid & wbb.state != MESI_M;

cover "stale write-back in flight"
  exists i: ReqSlot do
    i < req_ch.count & req_ch.slot[i].op = WRITE_BACK & dir[req_ch.slot[i].addr].l1 != DIR_X
  endexists;

cover "miss waits behind the other thread"
  exists m: MshrId do mshr[m].state = MS_WAIT_LINE endexists;

cover "errored fill"
  exists m: MshrId do mshr[m].state = MS_FILLED & mshr[m].failed endexists;

cover "victim waits for the buffer"
  exists m: MshrId do mshr[m].state = MS_WAIT_EVICT & line.state = MESI_M & wbb.valid endexists;

cover "snoop waits on a locked line"
  snp_ch.count > 0 & locked(snp_ch.slot[0].addr);

cover "SC succeeds"
  sc_wrote;

cover "AMO waits on its ownership request"
  exists m: MshrId do mshr[m].state = MS_SENT & mshr[m].waiter[OP_ATOM] endexists;

cover "AMO reads again after its lock ran out"
  core_op[0][OP_ATOM].state = OP_PEND & core_op[0][OP_ATOM].atom = AT_AMO &
  !core_op[0][OP_ATOM].write & !lock.valid;

cover "errored ownership request of an atomic"
  exists m: MshrId do mshr[m].state = MS_FILLED & mshr[m].failed & mshr[m].waiter[OP_ATOM] endexists;

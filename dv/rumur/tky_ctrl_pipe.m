-- Cache control pipe against the load pipes

const
  WAY_COUNT:  2;
  LINE_COUNT: 3;
  MSHR_COUNT: 2;
  LQ_COUNT:   2;
  HOLD_MAX:   8;
  -- lock bounds, short here so that expiry is reached
  LOCK_AMO:   2;
  LOCK_LR:    5;

type
  Way:     0..WAY_COUNT-1;
  LineId:  0..LINE_COUNT-1;
  MshrId:  0..MSHR_COUNT-1;
  LqId:    0..LQ_COUNT-1;
  Thread:  0..1;
  Pipe:    0..1;
  Hold:    0..HOLD_MAX;
  LockAge: 0..LOCK_LR;

  Mesi:       enum { MESI_I, MESI_S, MESI_E, MESI_M };
  CopKind:    enum { COP_FILL, COP_SNOOP, COP_EVICT, COP_DRAIN, COP_ATOM };
  MshrState:  enum { MS_FREE, MS_NEED_EVICT, MS_EVICTING, MS_SENT, MS_RESPONDED,
                     MS_FILLING, MS_FILLED, MS_WAIT_OTHER };
  ReqKind:    enum { RK_READ_SHARED, RK_READ_UNIQUE, RK_UPGRADE };
  Grant:      enum { GR_DATA_S, GR_DATA_E, GR_UPG_ACK };
  LqState:    enum { LQ_IDLE, LQ_READY, LQ_PIPE, LQ_WAIT_MSHR, LQ_WAIT_FREE };
  DrainState: enum { DR_IDLE, DR_READY, DR_PIPE, DR_WAIT_MSHR };
  DrainPlan:  enum { DP_WRITE, DP_UPGRADE, DP_MISS };
  AtomKind:   enum { AK_LR, AK_SC, AK_AMO_READ, AK_AMO_WRITE };
  AtomState:  enum { AT_IDLE, AT_READY, AT_PIPE, AT_WAIT_MSHR };
  AtomPlan:   enum { AP_LOCK, AP_WRITE, AP_FAIL, AP_AGAIN, AP_UPGRADE, AP_MISS };

  CtrlStage: record
    valid:  boolean;
    kind:   CopKind;
    mshr:   MshrId;
    line:   LineId;
    inval:  boolean;
    -- decision taken from the C1 read
    hit:    boolean;
    way:    Way;
    prior:  Mesi;
    write:  boolean;
    plan:   DrainPlan;
    aplan:  AtomPlan;
  end;

  LoadStage: record
    valid:  boolean;
    lq:     LqId;
    hit:    boolean;
    way:    Way;
    fresh:  boolean;
    filled: boolean;
  end;

  Mshr: record
    state:   MshrState;
    line:    LineId;
    thread:  Thread;
    kind:    ReqKind;
    grant:   Grant;
    failed:  boolean;
    way:     Way;
    hold:    Hold;
    waiters: array [LqId] of boolean;
    drainer: boolean;
    atomic:  boolean;
    used:    boolean;
  end;

  LqEntry: record
    state:  LqState;
    thread: Thread;
    line:   LineId;
    mshr:   MshrId;
  end;

  Drain: record
    state: DrainState;
    line:  LineId;
    mshr:  MshrId;
  end;

  Snoop: record
    valid: boolean;
    line:  LineId;
    inval: boolean;
  end;

  -- The atomic belongs to thread 1, so the drain is the other thread's
  Atom: record
    state: AtomState;
    kind:  AtomKind;
    line:  LineId;
    mshr:  MshrId;
  end;

  Lock: record
    valid: boolean;
    line:  LineId;
    amo:   boolean;
    age:   LockAge;
  end;

  Resv: record
    valid: boolean;
    line:  LineId;
  end;

var
  tag:      array [Way] of LineId;
  mesi:     array [Way] of Mesi;
  fresh:    array [Way] of boolean;
  reserved: array [Way] of boolean;
  lru:      Way;
  mshr:     array [MshrId] of Mshr;
  lq:       array [LqId] of LqEntry;
  drain:    Drain;
  snoop:    Snoop;
  atom:     Atom;
  lock:     Lock;
  resv:     Resv;
  -- no write to the AMO line since the AMO read it
  intact:   boolean;
  -- set by the start state for the runs with an atomic, in which the second load is idle
  atomics_on: boolean;
  c1:       CtrlStage;
  c2:       CtrlStage;
  c3:       CtrlStage;
  e1:       array [Pipe] of LoadStage;
  e2:       array [Pipe] of LoadStage;
  e3:       array [Pipe] of LoadStage;

-- Lookups

function holds(w: Way; x: LineId): boolean;
begin
  return mesi[w] != MESI_I & tag[w] = x;
end;

function busy_mshr(m: MshrId): boolean;
begin
  return mshr[m].state != MS_FREE & mshr[m].state != MS_WAIT_OTHER;
end;

-- A request for the line is out or about to go out
function requesting(m: MshrId; x: LineId): boolean;
begin
  return busy_mshr(m) & mshr[m].state != MS_FILLED & mshr[m].line = x;
end;

function in_grant(x: LineId): boolean;
begin
  return exists m: MshrId do
    busy_mshr(m) & mshr[m].line = x &
    (mshr[m].state = MS_RESPONDED | mshr[m].state = MS_FILLING | mshr[m].state = MS_FILLED)
  endexists;
end;

-- The L2 answers no request for a line while its snoop of that line is open
function snoop_on(x: LineId): boolean;
begin
  return (snoop.valid & snoop.line = x) |
         (c1.valid & c1.kind = COP_SNOOP & c1.line = x) |
         (c2.valid & c2.kind = COP_SNOOP & c2.line = x) |
         (c3.valid & c3.kind = COP_SNOOP & c3.line = x);
end;

function locked(x: LineId): boolean;
begin
  return lock.valid & lock.line = x;
end;

function lock_way(v: Way): boolean;
begin
  return lock.valid & holds(v, lock.line);
end;

function stage_busy(s: CtrlStage): boolean;
begin
  return s.valid;
end;

function stage_exclusive(s: CtrlStage): boolean;
begin
  return s.valid & s.kind != COP_DRAIN;
end;

procedure clear_stage(var s: CtrlStage);
begin
  undefine s;
  s.valid := false;
end;

procedure clear_load(var s: LoadStage);
begin
  undefine s;
  s.valid := false;
end;

-- The intact mark outlives the lock, because a write decided in C2 under the lock still
-- lands in C3 after the lock has run out
procedure lock_release();
begin
  undefine lock;
  lock.valid := false;
end;

procedure resv_clear();
begin
  undefine resv;
  resv.valid := false;
end;

procedure atom_idle();
begin
  undefine atom;
  atom.state := AT_IDLE;
  undefine intact;
end;

procedure free_mshr(m: MshrId);
begin
  undefine mshr[m];
  mshr[m].state := MS_FREE;
end;

procedure lq_idle(i: LqId);
begin
  lq[i].state := LQ_IDLE;
  undefine lq[i].mshr;
end;

-- Grant ack leaves and the MSHR frees; loads parked on a full MSHR pool retry
procedure release_mshr(m: MshrId);
begin
  if mshr[m].state = MS_FILLED then
    reserved[mshr[m].way] := false;
  endif;
  free_mshr(m);
  for i: LqId do
    if lq[i].state = LQ_WAIT_FREE then
      lq[i].state := LQ_READY;
    endif;
  endfor;
end;

procedure new_mshr(m: MshrId; x: LineId; t: Thread; k: ReqKind);
begin
  undefine mshr[m];
  mshr[m].line := x;
  mshr[m].thread := t;
  mshr[m].kind := k;
  mshr[m].failed := false;
  mshr[m].drainer := false;
  mshr[m].atomic := false;
  mshr[m].used := false;
  for i: LqId do
    mshr[m].waiters[i] := false;
  endfor;
end;

-- Victim choice: an invalid way first, then the LRU way, never a reserved way
procedure pick_victim(var found: boolean; var w: Way);
begin
  found := false;
  for v: Way do
    if !found & !reserved[v] & mesi[v] = MESI_I then
      found := true;
      w := v;
    endif;
  endfor;
  if !found & !reserved[lru] & !lock_way(lru) then
    found := true;
    w := lru;
  endif;
  for v: Way do
    if !found & !reserved[v] & !lock_way(v) then
      found := true;
      w := v;
    endif;
  endfor;
end;

-- C1 read and C2 decision
procedure decide(var s: CtrlStage);
var found: boolean;
var w: Way;
begin
  if !s.valid then
    return;
  endif;
  s.hit := false;
  s.write := false;
  for v: Way do
    if holds(v, s.line) then
      s.hit := true;
      s.way := v;
      s.prior := mesi[v];
    endif;
  endfor;

  if s.kind = COP_FILL then
    s.way := mshr[s.mshr].way;
    s.prior := mesi[s.way];
    s.write := !mshr[s.mshr].failed;
  elsif s.kind = COP_SNOOP then
    s.write := s.hit;
  elsif s.kind = COP_EVICT then
    pick_victim(found, w);
    s.hit := found;
    if found then
      s.way := w;
      s.prior := mesi[w];
      s.write := true;
    endif;
  elsif s.kind = COP_ATOM then
    if atom.kind = AK_SC then
      if resv.valid & resv.line = s.line then
        s.aplan := AP_WRITE;
        s.write := true;
      else
        s.aplan := AP_FAIL;
      endif;
    elsif atom.kind = AK_AMO_WRITE then
      if lock.valid & lock.amo & lock.line = s.line then
        s.aplan := AP_WRITE;
        s.write := true;
      else
        s.aplan := AP_AGAIN;
      endif;
    elsif s.hit & (s.prior = MESI_E | s.prior = MESI_M) then
      s.aplan := AP_LOCK;
    elsif s.hit then
      s.aplan := AP_UPGRADE;
    else
      s.aplan := AP_MISS;
    endif;
  else
    if s.hit & (s.prior = MESI_E | s.prior = MESI_M) then
      s.plan := DP_WRITE;
      s.write := true;
    elsif s.hit then
      s.plan := DP_UPGRADE;
    else
      s.plan := DP_MISS;
    endif;
  endif;
end;

-- Invalid ways keep no tag or data, which the E1 MESI sample makes safe
procedure invalidate(w: Way);
begin
  mesi[w] := MESI_I;
  undefine tag[w];
  undefine fresh[w];
end;

-- Every copy of a line goes stale once another core writes it
procedure other_core_writes(x: LineId);
begin
  if !isundefined(intact) & atom.line = x then
    intact := false;
  endif;
  for v: Way do
    if !isundefined(tag[v]) & tag[v] = x then
      fresh[v] := false;
    endif;
  endfor;
end;

-- The cycle

rule "cycle"
  true
  ==>
  var c1_old: CtrlStage;
  var c2_old: CtrlStage;
  var c3_old: CtrlStage;
  var e1_old: array [Pipe] of LoadStage;
  var e2_old: array [Pipe] of LoadStage;
  var e3_old: array [Pipe] of LoadStage;
  var fill_line_valid: boolean;
  var fill_line: LineId;
  var fill_mshr: MshrId;
  var fill_error: boolean;
  var m: MshrId;
  var found: boolean;
  var joined: boolean;
  var x: LineId;
  var t: Thread;
  var w: Way;
  var i: LqId;
  var new_lru: Way;
  var touch: boolean;
  var admit: boolean;
  var drain_ok: boolean;
  var held: boolean;
  var atom_ok: boolean;
  var atom_held: boolean;
  var drain_older: boolean;
  var snoop_ok: boolean;
  begin
    c1_old := c1;
    c2_old := c2;
    c3_old := c3;
    e1_old := e1;
    e2_old := e2;
    e3_old := e3;
    touch := false;
    fill_line_valid := c3_old.valid & c3_old.kind = COP_FILL;
    if fill_line_valid then
      fill_line := c3_old.line;
      fill_mshr := c3_old.mshr;
      fill_error := mshr[fill_mshr].failed;
    endif;

    -- E1 reads tags, data and MESI together
    for p: Pipe do
      clear_load(e2[p]);
      if e1_old[p].valid then
        assert !c3_old.valid | !c3_old.write "load reads a row in the cycle it is written";
        e2[p] := e1_old[p];
        e2[p].hit := false;
        x := lq[e1_old[p].lq].line;
        for v: Way do
          if holds(v, x) then
            e2[p].hit := true;
            e2[p].way := v;
            e2[p].fresh := fresh[v];
          endif;
        endfor;
        if !e2[p].hit then
          undefine e2[p].way;
          undefine e2[p].fresh;
        endif;
      endif;
    endfor;

    -- C1 read feeds the C2 decision
    c2 := c1_old;
    decide(c2);

    -- E2 checks the hit; a fill in C3 now marks the load
    for p: Pipe do
      clear_load(e3[p]);
      if e2_old[p].valid then
        e3[p] := e2_old[p];
        i := e2_old[p].lq;
        x := lq[i].line;
        if fill_line_valid & fill_line = x then
          e3[p].filled := true;
        endif;
        if e2_old[p].hit then
          assert e2_old[p].fresh "load hit returns stale data";
          touch := true;
          new_lru := 1 - e2_old[p].way;
          for n: MshrId do
            if mshr[n].state = MS_FILLED & mshr[n].line = x & mshr[n].waiters[i] then
              mshr[n].used := true;
            endif;
          endfor;
        endif;
      endif;
    endfor;

    -- E3 takes the MSHR response for a miss
    for p: Pipe do
      if e3_old[p].valid then
        i := e3_old[p].lq;
        x := lq[i].line;
        t := lq[i].thread;
        if e3_old[p].hit then
          lq_idle(i);
        elsif e3_old[p].filled | (fill_line_valid & fill_line = x) then
          lq[i].state := LQ_READY;
        else
          -- join an own request, retry on a finished one
          joined := false;
          found := false;
          for n: MshrId do
            if !joined & !found & busy_mshr(n) & mshr[n].line = x then
              if mshr[n].state = MS_FILLED then
                found := true;
                lq[i].state := LQ_READY;
              elsif mshr[n].thread = t & mshr[n].kind != RK_UPGRADE then
                joined := true;
                mshr[n].waiters[i] := true;
                lq[i].state := LQ_WAIT_MSHR;
                lq[i].mshr := n;
              else
                found := true;
                m := n;
              endif;
            endif;
          endfor;
          if !joined & !(found & lq[i].state = LQ_READY) then
            -- own MSHR, waiting behind another thread's request when found
            w := 0;
            joined := false;
            for n: MshrId do
              if !joined & mshr[n].state = MS_FREE then
                joined := true;
                m := n;
              endif;
            endfor;
            if joined then
              new_mshr(m, x, t, RK_READ_SHARED);
              mshr[m].waiters[i] := true;
              if found then
                mshr[m].state := MS_WAIT_OTHER;
              else
                mshr[m].state := MS_NEED_EVICT;
              endif;
              lq[i].state := LQ_WAIT_MSHR;
              lq[i].mshr := m;
            else
              lq[i].state := LQ_WAIT_FREE;
            endif;
          endif;
        endif;
      endif;
    endfor;

    -- C3 writes the arrays
    c3 := c2_old;
    if c3_old.valid then
      x := c3_old.line;
      if !isundefined(c3_old.way) then
        w := c3_old.way;
      endif;
      if c3_old.kind = COP_FILL then
        m := c3_old.mshr;
        if !mshr[m].failed then
          if mshr[m].grant = GR_UPG_ACK then
            assert holds(w, x) & mesi[w] = MESI_S "UpgradeAck without the S copy";
            mesi[w] := MESI_E;
          else
            assert mesi[w] = MESI_I "fill overwrites a valid line";
            tag[w] := x;
            fresh[w] := true;
            if mshr[m].grant = GR_DATA_S then
              mesi[w] := MESI_S;
            else
              mesi[w] := MESI_E;
            endif;
          endif;
          touch := true;
          new_lru := 1 - w;
        endif;
        mshr[m].state := MS_FILLED;
        mshr[m].hold := 0;

        -- wake waiting loads, the drain and the other thread's waiters
        for j: LqId do
          if lq[j].state = LQ_WAIT_MSHR & lq[j].mshr = m then
            if mshr[m].failed then
              lq_idle(j);
            else
              lq[j].state := LQ_READY;
            endif;
          endif;
        endfor;
        if drain.state = DR_WAIT_MSHR & drain.mshr = m then
          if mshr[m].failed then
            undefine drain;
            drain.state := DR_IDLE;
          else
            drain.state := DR_READY;
            undefine drain.mshr;
          endif;
        endif;
        if atom.state = AT_WAIT_MSHR & atom.mshr = m then
          if mshr[m].failed then
            atom_idle();
          else
            atom.state := AT_READY;
            undefine atom.mshr;
          endif;
        endif;
        for n: MshrId do
          if mshr[n].state = MS_WAIT_OTHER & mshr[n].line = x then
            for j: LqId do
              if lq[j].state = LQ_WAIT_MSHR & lq[j].mshr = n then
                lq[j].state := LQ_READY;
              endif;
            endfor;
            if drain.state = DR_WAIT_MSHR & drain.mshr = n then
              drain.state := DR_READY;
              undefine drain.mshr;
            endif;
            if atom.state = AT_WAIT_MSHR & atom.mshr = n then
              atom.state := AT_READY;
              undefine atom.mshr;
            endif;
            release_mshr(n);
          endif;
        endfor;
        if mshr[m].failed then
          release_mshr(m);
        endif;
      elsif c3_old.kind = COP_SNOOP then
        assert !locked(x) "snoop takes a locked line";
        if c3_old.hit & resv.valid & resv.line = x then
          resv_clear();
        endif;
        if c3_old.hit then
          assert mesi[w] = c3_old.prior & tag[w] = x "line changed under a snoop";
          if c3_old.inval then
            invalidate(w);
          else
            mesi[w] := MESI_S;
          endif;
        endif;
        if c3_old.inval then
          other_core_writes(x);
        endif;
      elsif c3_old.kind = COP_EVICT then
        m := c3_old.mshr;
        if c3_old.hit then
          assert mesi[w] = c3_old.prior "victim changed between C1 and C3";
          assert !lock_way(w) "locked line chosen as a victim";
          if resv.valid & holds(w, resv.line) then
            resv_clear();
          endif;
          invalidate(w);
          reserved[w] := true;
          mshr[m].way := w;
          assert !exists n: MshrId do n != m & requesting(n, mshr[m].line) &
                   mshr[n].state != MS_NEED_EVICT & mshr[n].state != MS_EVICTING endexists
            "two requests for one line";
          mshr[m].state := MS_SENT;
        else
          mshr[m].state := MS_NEED_EVICT;
        endif;
      elsif c3_old.kind = COP_ATOM then
        if c3_old.aplan = AP_LOCK then
          assert holds(w, x) & (mesi[w] = MESI_E | mesi[w] = MESI_M) "atomic locks a line it does not own";
          for n: MshrId do
            if mshr[n].state = MS_FILLED & mshr[n].line = x & mshr[n].atomic then
              mshr[n].used := true;
            endif;
          endfor;
          lock_release();
          resv_clear();
          lock.valid := true;
          lock.line := x;
          lock.age := 0;
          if atom.kind = AK_LR then
            lock.amo := false;
            resv.valid := true;
            resv.line := x;
            atom_idle();
          else
            lock.amo := true;
            intact := true;
            atom.kind := AK_AMO_WRITE;
            atom.state := AT_READY;
          endif;
        elsif c3_old.aplan = AP_WRITE then
          assert holds(w, x) & (mesi[w] = MESI_E | mesi[w] = MESI_M) "atomic writes a line it does not own";
          if atom.kind = AK_AMO_WRITE then
            assert intact "AMO line written between its read and its write";
            lock_release();
          else
            resv_clear();
            if lock.valid & !lock.amo then
              lock_release();
            endif;
          endif;
          mesi[w] := MESI_M;
          fresh[w] := true;
          atom_idle();
        elsif c3_old.aplan = AP_FAIL then
          resv_clear();
          if lock.valid & !lock.amo then
            lock_release();
          endif;
          atom_idle();
        elsif c3_old.aplan = AP_AGAIN then
          undefine intact;
          atom.kind := AK_AMO_READ;
          atom.state := AT_READY;
        else
          -- ownership through an MSHR, as for a drain
          found := false;
          for n: MshrId do
            if !found & mshr[n].state != MS_FREE & mshr[n].state != MS_WAIT_OTHER &
               mshr[n].state != MS_FILLED & mshr[n].line = x then
              found := true;
              m := n;
            endif;
          endfor;
          if found then
            if mshr[m].thread = 1 & mshr[m].kind != RK_READ_SHARED then
              mshr[m].atomic := true;
            endif;
            atom.state := AT_WAIT_MSHR;
            atom.mshr := m;
          else
            joined := false;
            for n: MshrId do
              if mshr[n].state = MS_FREE then
                joined := true;
                m := n;
              endif;
            endfor;
            if joined & (c3_old.aplan = AP_MISS | !reserved[w]) then
              if c3_old.aplan = AP_UPGRADE then
                new_mshr(m, x, 1, RK_UPGRADE);
                reserved[w] := true;
                mshr[m].way := w;
                assert !exists n: MshrId do n != m & requesting(n, x) endexists "two requests for one line";
                mshr[m].state := MS_SENT;
              else
                new_mshr(m, x, 1, RK_READ_UNIQUE);
                mshr[m].state := MS_NEED_EVICT;
              endif;
              mshr[m].atomic := true;
              atom.state := AT_WAIT_MSHR;
              atom.mshr := m;
            else
              atom.state := AT_READY;
            endif;
          endif;
        endif;
      else
        if c3_old.plan = DP_WRITE then
          assert holds(w, x) & (mesi[w] = MESI_E | mesi[w] = MESI_M) "drain writes a line it does not own";
          if resv.valid & resv.line = x then
            resv_clear();
          endif;
          if !isundefined(intact) & atom.line = x then
            intact := false;
          endif;
          mesi[w] := MESI_M;
          fresh[w] := true;
          for n: MshrId do
            if mshr[n].state = MS_FILLED & mshr[n].line = x & mshr[n].drainer then
              mshr[n].used := true;
            endif;
          endfor;
          undefine drain;
          drain.state := DR_IDLE;
        else
          -- drain miss or S copy: ownership through an MSHR
          found := false;
          for n: MshrId do
            if !found & mshr[n].state != MS_FREE & mshr[n].state != MS_WAIT_OTHER &
               mshr[n].state != MS_FILLED & mshr[n].line = x then
              found := true;
              m := n;
            endif;
          endfor;
          if found then
            if mshr[m].thread = 0 & mshr[m].kind != RK_READ_SHARED then
              mshr[m].drainer := true;
            endif;
            drain.state := DR_WAIT_MSHR;
            drain.mshr := m;
          else
            joined := false;
            for n: MshrId do
              if mshr[n].state = MS_FREE then
                joined := true;
                m := n;
              endif;
            endfor;
            if joined & (c3_old.plan = DP_MISS | !reserved[w]) then
              if c3_old.plan = DP_UPGRADE then
                new_mshr(m, x, 0, RK_UPGRADE);
                reserved[w] := true;
                mshr[m].way := w;
                assert !exists n: MshrId do n != m & requesting(n, x) endexists "two requests for one line";
                mshr[m].state := MS_SENT;
              else
                new_mshr(m, x, 0, RK_READ_UNIQUE);
                mshr[m].state := MS_NEED_EVICT;
              endif;
              mshr[m].drainer := true;
              drain.state := DR_WAIT_MSHR;
              drain.mshr := m;
            else
              drain.state := DR_READY;
            endif;
          endif;
        endif;
      endif;
    endif;
    if touch then
      lru := new_lru;
    endif;

    -- Lock runs out at its bound
    if lock.valid then
      if (lock.amo & lock.age = LOCK_AMO) | (!lock.amo & lock.age = LOCK_LR) then
        lock_release();
      else
        lock.age := lock.age + 1;
      endif;
    endif;

    -- Grant ack hold ends at first use or after HOLD_MAX cycles
    for n: MshrId do
      if mshr[n].state = MS_FILLED & !(fill_line_valid & fill_mshr = n) then
        if mshr[n].used then
          release_mshr(n);
        elsif mshr[n].hold = HOLD_MAX then
          error "grant ack hold expired before a waiter used the line";
        else
          mshr[n].hold := mshr[n].hold + 1;
        endif;
      endif;
    endfor;

    -- E0 entry; a control-pipe write next cycle parks the load
    for p: Pipe do
      clear_load(e1[p]);
      if lq[p].state = LQ_READY & !(c2_old.valid & c2_old.write) then
        e1[p].valid := true;
        e1[p].lq := p;
        e1[p].filled := false;
        lq[p].state := LQ_PIPE;
      endif;
    endfor;

    -- C0 arbitration: fill, held atomic or drain by fill age, snoop, atomic, eviction, drain
    clear_stage(c1);
    admit := !stage_busy(c1_old) & !stage_busy(c2_old) & !stage_busy(c3_old);
    drain_ok := drain.state = DR_READY & !locked(drain.line) &
                !stage_exclusive(c1_old) & !stage_exclusive(c2_old) & !stage_exclusive(c3_old);
    held := drain.state = DR_READY &
            exists n: MshrId do mshr[n].state = MS_FILLED & mshr[n].drainer & mshr[n].line = drain.line endexists;
    snoop_ok := snoop.valid & !locked(snoop.line);
    atom_ok := atom.state = AT_READY &
               !((atom.kind = AK_LR | atom.kind = AK_AMO_READ) & snoop.valid & snoop.line = atom.line);
    atom_held := atom.state = AT_READY &
                 exists n: MshrId do mshr[n].state = MS_FILLED & mshr[n].atomic & mshr[n].line = atom.line endexists;
    -- Held waiters go in the order their fills landed
    drain_older := held & atom_held &
                   exists n: MshrId do exists k: MshrId do
                     mshr[n].state = MS_FILLED & mshr[n].drainer & mshr[n].line = drain.line &
                     mshr[k].state = MS_FILLED & mshr[k].atomic & mshr[k].line = atom.line &
                     mshr[n].hold > mshr[k].hold
                   endexists endexists;
    found := false;
    for n: MshrId do
      if !found & mshr[n].state = MS_RESPONDED then
        found := true;
        m := n;
      endif;
    endfor;
    if found then
      if admit then
        c1.valid := true;
        c1.kind := COP_FILL;
        c1.mshr := m;
        c1.line := mshr[m].line;
        mshr[m].state := MS_FILLING;
      endif;
    elsif atom_held & !drain_older then
      if admit then
        c1.valid := true;
        c1.kind := COP_ATOM;
        c1.line := atom.line;
        atom.state := AT_PIPE;
      endif;
    elsif held then
      if drain_ok then
        c1.valid := true;
        c1.kind := COP_DRAIN;
        c1.line := drain.line;
        drain.state := DR_PIPE;
      endif;
    elsif snoop_ok then
      if admit then
        c1.valid := true;
        c1.kind := COP_SNOOP;
        c1.line := snoop.line;
        c1.inval := snoop.inval;
        undefine snoop;
        snoop.valid := false;
      endif;
    elsif atom_ok then
      if admit then
        c1.valid := true;
        c1.kind := COP_ATOM;
        c1.line := atom.line;
        atom.state := AT_PIPE;
      endif;
    else
      for n: MshrId do
        if !found & mshr[n].state = MS_NEED_EVICT then
          found := true;
          m := n;
        endif;
      endfor;
      if found then
        if admit then
          c1.valid := true;
          c1.kind := COP_EVICT;
          c1.mshr := m;
          c1.line := mshr[m].line;
          mshr[m].state := MS_EVICTING;
        endif;
      elsif drain_ok then
        c1.valid := true;
        c1.kind := COP_DRAIN;
        c1.line := drain.line;
        drain.state := DR_PIPE;
      endif;
    endif;

  end;

-- Inputs between two cycles

ruleset m: MshrId; grant_shared: boolean; grant_error: boolean do
  rule "L2 response"
    mshr[m].state = MS_SENT & !snoop_on(mshr[m].line) &
    (mshr[m].kind = RK_READ_SHARED | !grant_shared)
  ==>
  begin
    mshr[m].failed := grant_error;
    if mshr[m].kind = RK_UPGRADE & holds(mshr[m].way, mshr[m].line) then
      mshr[m].grant := GR_UPG_ACK;
    elsif grant_shared then
      mshr[m].grant := GR_DATA_S;
    else
      mshr[m].grant := GR_DATA_E;
    endif;
    mshr[m].state := MS_RESPONDED;
  end;
endruleset;

ruleset x: LineId; inval: boolean do
  rule "snoop"
    !snoop.valid & !in_grant(x) &
    !(c1.valid & c1.kind = COP_SNOOP) & !(c2.valid & c2.kind = COP_SNOOP) &
    !(c3.valid & c3.kind = COP_SNOOP)
  ==>
  begin
    snoop.valid := true;
    snoop.line := x;
    snoop.inval := inval;
  end;
endruleset;

-- Atomics use line 0 only, and run against one load, to keep the model inside its time budget
ruleset k: AtomKind do
  rule "atomic"
    atomics_on & atom.state = AT_IDLE & k != AK_AMO_WRITE
  ==>
  begin
    atom.state := AT_READY;
    atom.kind := k;
    atom.line := 0;
  end;
endruleset;

ruleset x: 0..1 do
  rule "drain"
    drain.state = DR_IDLE
  ==>
  begin
    drain.state := DR_READY;
    drain.line := x;
  end;
endruleset;

ruleset i: LqId do
  rule "load issue"
    lq[i].state = LQ_IDLE & !(atomics_on & i = 1)
  ==>
  begin
    lq[i].state := LQ_READY;
  end;
endruleset;

-- Two loads of thread 0, one load per thread, or one load against the atomic of thread 1
ruleset config: 0..2 do
  startstate "reset"
  begin
    for v: Way do
      undefine tag[v];
      mesi[v] := MESI_I;
      undefine fresh[v];
      reserved[v] := false;
    endfor;
    lru := 0;
    for n: MshrId do
      free_mshr(n);
    endfor;
    lq[0].state := LQ_IDLE;
    lq[0].thread := 0;
    lq[0].line := 0;
    undefine lq[0].mshr;
    lq[1].state := LQ_IDLE;
    lq[1].thread := (config = 0 ? 0 : 1);
    atomics_on := (config = 2);
    lq[1].line := 0;
    undefine lq[1].mshr;
    undefine drain;
    drain.state := DR_IDLE;
    undefine snoop;
    snoop.valid := false;
    atom_idle();
    lock_release();
    resv_clear();
    clear_stage(c1);
    clear_stage(c2);
    clear_stage(c3);
    for p: Pipe do
      clear_load(e1[p]);
      clear_load(e2[p]);
      clear_load(e3[p]);
    endfor;
  end;
endruleset;

-- Ownership and requests

invariant "one line per way and no duplicate tags"
  forall v: Way do forall u: Way do
    (v != u & mesi[v] != MESI_I & mesi[u] != MESI_I) -> tag[v] != tag[u]
  endforall endforall;

invariant "valid data is the latest"
  forall v: Way do mesi[v] != MESI_I -> fresh[v] endforall;

invariant "one request per line"
  forall n: MshrId do forall k: MshrId do
    (n != k & (mshr[n].state = MS_SENT | mshr[n].state = MS_RESPONDED | mshr[n].state = MS_FILLING) &
     (mshr[k].state = MS_SENT | mshr[k].state = MS_RESPONDED | mshr[k].state = MS_FILLING)) ->
      mshr[n].line != mshr[k].line
  endforall endforall;

invariant "reserved ways belong to an MSHR"
  forall v: Way do
    reserved[v] ->
      exists n: MshrId do
        (mshr[n].state = MS_SENT | mshr[n].state = MS_RESPONDED | mshr[n].state = MS_FILLING |
         mshr[n].state = MS_FILLED) & mshr[n].way = v
      endexists
  endforall;

invariant "lock and reservation hold a writable line"
  (lock.valid -> exists v: Way do holds(v, lock.line) & (mesi[v] = MESI_E | mesi[v] = MESI_M) endexists) &
  (resv.valid -> exists v: Way do holds(v, resv.line) & (mesi[v] = MESI_E | mesi[v] = MESI_M) endexists);

invariant "nothing writes an AMO line under its lock"
  lock.valid & lock.amo -> intact;

-- Progress

liveness "loads and drain complete"
  lq[0].state = LQ_IDLE & lq[1].state = LQ_IDLE & drain.state = DR_IDLE;

liveness "atomic completes"
  atom.state = AT_IDLE;

-- Collisions reached

cover "two pipes miss on one line together"
  e3[0].valid & e3[1].valid & !e3[0].hit & !e3[1].hit & lq[0].line = lq[1].line;

cover "fill lands while a load of its line is in E2"
  c3.valid & c3.kind = COP_FILL &
  exists p: Pipe do e2[p].valid & lq[e2[p].lq].line = c3.line endexists;

cover "drain waits behind a fill"
  drain.state = DR_READY & exists n: MshrId do mshr[n].state = MS_RESPONDED endexists & c1.valid;

cover "miss behind the other thread"
  exists n: MshrId do mshr[n].state = MS_WAIT_OTHER endexists;

cover "upgrade answered with data"
  exists n: MshrId do
    mshr[n].state = MS_RESPONDED & mshr[n].kind = RK_UPGRADE & mshr[n].grant != GR_UPG_ACK
  endexists;

cover "SC writes while a snoop waits on the lock"
  c3.valid & c3.kind = COP_ATOM & c3.aplan = AP_WRITE & atom.kind = AK_SC &
  snoop.valid & snoop.line = c3.line;

cover "eviction in the set of a locked line"
  c3.valid & c3.kind = COP_EVICT & c3.hit & lock.valid;

cover "other thread's drain waits on the lock"
  drain.state = DR_READY & locked(drain.line);

cover "AMO reads again after its lock ran out"
  c2.valid & c2.kind = COP_ATOM & c2.aplan = AP_AGAIN;

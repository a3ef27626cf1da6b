const
  LineCount: 2;
  RequestCount: 2;        -- upstream IDs, one request outstanding each
  InFlightLimit: 2;       -- outstanding requests plus acknowledged writes not yet merged
  MshrCount: 2;
  TargetCount: 2;
  WbufCount: 2;
  TrackerCount: 2;
  CompCount: 2;
  PipeDepth: 4;           -- T0 to T3
  IngressDepth: 3;        -- upstream requests plus one maintenance operation
  PrefetchLimit: 1;       -- prefetches in ingress and T0..T3
  IngressLimit: IngressDepth + PrefetchLimit;
  EccQueueDepth: 3;       -- a failing read per upstream ID and one scrub pass
  AgeStale: 3;
  AgeBad: 4;

  FullWrites: true;
  SameCyclePairs: true;   -- AW and AR to one line in one cycle, W beats late
  FillErrors: true;
  NotPlaced: true;        -- an install may find no room (size, power, quota)
  FastPath: true;
  MaintByAddress: true;   -- clean-and-invalidate by address
  AddressClean: true;     -- clean by address as well
  MaintWalk: true;        -- whole-slice flush walk
  WritesInMaint: true;    -- upstream writes accepted while maintenance runs
  EccErrors: true;        -- uncorrectable errors in clean lines, scrub and ECC invalidation
  Prefetch: true;         -- prefetch passes, flagged MSHR entries and prefetched lines
  EarlyFree: true;        -- an entry is freed when its write is issued, not at its B
  Bypass: true;           -- a clean fill from memory may leave T3 without installing
  WritebackErrors: true;  -- one error response on B per run
  Atomics: true;          -- atomics, performed in the walk and acknowledged there

  -- RULE SWITCHES
  -- Each switch removes the rule that prevents one review finding. All are
  -- false in the checked model. Setting one must produce a counterexample.
  NoMshrFirst: false;       -- DR1
  NoClosingWait: false;     -- DR2
  NoSingleUnissued: false;  -- DR4
  NoIngressOrder: false;    -- DR5
  NoForcedIssue: false;     -- DR6
  NoMaintHold: false;       -- DR7, maintenance by address
  NoMaintMshrHold: false;   -- maintenance by address passes an open MSHR
  NoWalkDrain: false;       -- DR7, flush walk
  NoFastPathCheck: false;   -- SR1
  NoDropOlder: false;       -- SR2, a new write-back takes over the line's unissued entry
  NoForwardWait: false;     -- a miss forwards from an entry still waiting for victim data
  OwnWritebacksOnly: false; -- SR4
  NoEccCleanCheck: false;   -- the ECC invalidation drops the line without checking it
  NoEccIngressStop: false;  -- ingress passes are granted while ECC requests wait
  NoTrackerWait: false;     -- an entry issues while a tracker of its line is busy
  NoPrefetchJoinClear: false; -- PF2, a joined prefetch entry keeps its flag and installs clean
  NoPrefetchDrop: false;    -- a prefetch pass allocates whatever its line has
  NoBypassSourceCheck: false; -- BY3, a fill forwarded from the write-back buffer is a candidate
  NoBypassCleanCheck: false;  -- a fill that a write joined is a candidate
  NoAtomicWalkAck: false;   -- an atomic is acknowledged OKAY at T3 like a partial write
  NoHandoffHold: false;     -- an atomic's entry is freed before the hand-off register installs

type
  Line: scalarset(LineCount);
  MshrIdx: scalarset(MshrCount);
  WbIdx: scalarset(WbufCount);
  TrkIdx: scalarset(TrackerCount);
  Age: 0..AgeBad;
  Rank: 0..WbufCount+TrackerCount-1;
  EccCount: 0..EccQueueDepth;

  RequestKind: enum { ReqRead, ReqFull, ReqPartial, ReqAtomic, ReqClean, ReqCleanInv, ReqPrefetch };
  Request: record
    kind: RequestKind;
    line: Line;
    age: Age;             -- write: own version, read: version it must return
    beats: boolean;       -- write data arrived
  end;

  OpKind: enum { OpRead, OpPartial, OpAtomic, OpMerge, OpInstall, OpClean, OpCleanInv, OpWalk,
                 OpScrub, OpEccInv, OpPrefetch };
  Source: enum { SrcMemory, SrcWbuf, SrcCache, SrcWrite };
  Op: record
    kind: OpKind;
    line: Line;
    age: Age;
    dirty: boolean;
    source: Source;
    prefetched: boolean;  -- install: a clean prefetch fill
    clean: boolean;       -- install: a bypass candidate
  end;

  MshrState: enum {
    MsWaitWb,             -- read request blocked by a write-back entry of the line
    MsRead,               -- AR issued
    MsLocal,              -- data coming from the cache or the write-back buffer
    MsFast,               -- first beat taken on the fast path
    MsClosing,            -- line arriving or present, waits for its line to leave T0..T3
    MsHandoff             -- walked, its line waits in the hand-off register
  };
  TargetKind: enum { TgRead, TgPartial, TgFull, TgAtomic };
  Target: record
    kind: TargetKind;
    age: Age;
    acked: boolean;       -- atomic: B already sent
  end;
  Mshr: record
    valid: boolean;
    line: Line;
    source: Source;
    state: MshrState;
    data: Age;
    failed: boolean;
    prefetch: boolean;    -- allocated by a prefetch pass and joined by no demand
    count: 0..TargetCount;
    target: array [0..TargetCount-1] of Target;
  end;

  CompEntry: record
    line: Line;
    data: Age;
    dirty: boolean;
    source: Source;
    prefetched: boolean;
    clean: boolean;       -- a bypass candidate
    ready: boolean;       -- false while a fast-path fill is still arriving
    issued: boolean;      -- install is in T0..T3
    snap: boolean;        -- in the flush snapshot
  end;

  -- An entry is unissued. Its issue moves the write into a tracker, which
  -- memory answers with B.
  WbEntry: record
    valid: boolean;
    line: Line;
    full: boolean;
    need: Age;            -- partial entry: version its strobes apply to
    data: Age;
    victim: boolean;      -- victim data still on its way from the data path
    victimData: Age;
    rank: Rank;           -- allocation order among entries and trackers of the line
    dropped: boolean;     -- replaced by a newer write-back, never issued or forwarded
    dropWait: boolean;    -- the write that replaced it has not had its B
    successorIssued: boolean;
    successor: WbIdx;
    successorTracker: TrkIdx;
  end;

  Tracker: record
    valid: boolean;
    line: Line;
    full: boolean;
    need: Age;
    data: Age;
    rank: Rank;
  end;

  -- The walker leaves an entry whose last target is a performed atomic here
  -- and walks on. The entry stays valid and closing until the install.
  Handoff: record
    valid: boolean;
    line: Line;
    data: Age;
    source: Source;
    entry: MshrIdx;
    snap: boolean;        -- only with NoHandoffHold, which frees the entry early
  end;

  MaintKind: enum { MaintClean, MaintCleanInv, MaintFlush };
  MaintState: enum { MtIdle, MtAddress, MtDrain, MtWalk, MtWait };
  Maint: record
    state: MaintState;
    kind: MaintKind;
    line: Line;
    expect: Age;
    walked: boolean;
    wait: array [WbIdx] of boolean;
    caused: array [WbIdx] of boolean;
    trackerWait: array [TrkIdx] of boolean;
    trackerCaused: array [TrkIdx] of boolean;
    mshrSnap: array [MshrIdx] of boolean;
    flushExpect: array [Line] of Age;
  end;

  CacheSet: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Age;
    bad: boolean;         -- holds a sub-block with an uncorrectable error
    prefetched: boolean;
  end;

var
  set: CacheSet;
  memory: array [Line] of Age;
  lastAck: array [Line] of Age;
  busy: 0..RequestCount;
  credit: 0..MshrCount;
  ingress: array [0..IngressLimit-1] of Request;
  ingressCount: 0..IngressLimit;
  pipe: array [0..PipeDepth-1] of Op;
  pipeCount: 0..PipeDepth;
  mshr: array [MshrIdx] of Mshr;
  comp: array [0..CompCount-1] of CompEntry;
  compCount: 0..CompCount;
  handoff: Handoff;
  wb: array [WbIdx] of WbEntry;
  trk: array [TrkIdx] of Tracker;
  maint: Maint;
  ecc: array [0..EccQueueDepth-1] of Line;
  eccCount: EccCount;
  scrubbing: boolean;     -- a scrub pass is in flight
  errorSeen: boolean;     -- one uncorrectable error per run
  writeErrorSeen: boolean;
  writeFailed: array [Line] of boolean;  -- a write of the line got an error response

-- VERSION AGES
-- Data is a version age per line. 0 is the newest accepted write and k is k
-- writes older. AgeStale stands for anything older still, AgeBad for bytes
-- merged onto the wrong base. Accepting a write ages every copy of its line.

function Inc(a: Age): Age;
begin
  if a = AgeBad then return AgeBad; endif;
  if a >= AgeStale then return AgeStale; endif;
  return a + 1;
end;

-- Pending writes and read expectations must stay exact, or a merge onto a
-- stale base could look correct.
function Later(a: Age): Age;
begin
  assert a + 2 < AgeStale "version counter too small";
  return a + 1;
end;

function Merge(base: Age; write: Age): Age;
begin
  if base != AgeBad & base = write + 1 then return write; endif;
  return AgeBad;
end;

function Apply(base: Age; e: WbIdx): Age;
begin
  if wb[e].full then return wb[e].data; endif;
  if base != AgeBad & base = wb[e].need then return wb[e].data; endif;
  return AgeBad;
end;

function ApplyTracker(base: Age; t: TrkIdx): Age;
begin
  if trk[t].full then return trk[t].data; endif;
  if base != AgeBad & base = trk[t].need then return trk[t].data; endif;
  return AgeBad;
end;

function Newer(a: Age; b: Age): Age;
begin
  if a = AgeBad then return b; endif;
  if b = AgeBad then return a; endif;
  if a < b then return a; endif;
  return b;
end;

function IsWrite(k: RequestKind): boolean;
begin
  return k = ReqFull | k = ReqPartial | k = ReqAtomic;
end;

function IsMaint(k: RequestKind): boolean;
begin
  return k = ReqClean | k = ReqCleanInv;
end;

-- Walk and scrub passes name no line.
function HasLine(k: OpKind): boolean;
begin
  return k != OpWalk & k != OpScrub;
end;

-- Age every copy of line l because a write to it was accepted.
procedure Bump(l: Line);
begin
  if set.valid & set.line = l then set.data := Inc(set.data); endif;
  memory[l] := Inc(memory[l]);
  lastAck[l] := Inc(lastAck[l]);

  for i: 0..IngressLimit-1 do
    if i < ingressCount & ingress[i].line = l then
      if !IsMaint(ingress[i].kind) & ingress[i].kind != ReqPrefetch then
        ingress[i].age := Later(ingress[i].age);
      endif;
    endif;
  endfor;

  for i: 0..PipeDepth-1 do
    if i < pipeCount & HasLine(pipe[i].kind) & pipe[i].line = l then
      switch pipe[i].kind
      case OpRead, OpPartial, OpAtomic, OpMerge:
        pipe[i].age := Later(pipe[i].age);
      case OpInstall:
        pipe[i].age := Inc(pipe[i].age);
      else
      endswitch;
    endif;
  endfor;

  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = l then
      if !isundefined(mshr[m].data) then mshr[m].data := Inc(mshr[m].data); endif;
      for t: 0..TargetCount-1 do
        if t < mshr[m].count then
          mshr[m].target[t].age := Later(mshr[m].target[t].age);
        endif;
      endfor;
    endif;
  endfor;

  for i: 0..CompCount-1 do
    if i < compCount & comp[i].line = l & !isundefined(comp[i].data) then
      comp[i].data := Inc(comp[i].data);
    endif;
  endfor;

  for e: WbIdx do
    if wb[e].valid & wb[e].line = l then
      if !isundefined(wb[e].data) then wb[e].data := Inc(wb[e].data); endif;
      if !wb[e].full then wb[e].need := Inc(wb[e].need); endif;
      if wb[e].victim then wb[e].victimData := Inc(wb[e].victimData); endif;
    endif;
  endfor;

  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then
      trk[t].data := Inc(trk[t].data);
      if !trk[t].full then trk[t].need := Inc(trk[t].need); endif;
    endif;
  endfor;

  if handoff.valid & handoff.line = l then handoff.data := Inc(handoff.data); endif;

  if maint.state != MtIdle then
    if maint.kind = MaintFlush then
      maint.flushExpect[l] := Inc(maint.flushExpect[l]);
    elsif maint.line = l then
      maint.expect := Inc(maint.expect);
    endif;
  endif;
end;

-- A failed atomic has no effect, so its version holds the same bytes as the
-- one before it. Every version older than atomic age a is taken one step
-- newer, which removes the atomic from the line's history. Stale and corrupt
-- ages stay as they are.
function Dec(x: Age; a: Age): Age;
begin
  if x != AgeBad & x < AgeStale & x > a then return x - 1; endif;
  return x;
end;

procedure Unbump(l: Line; a: Age);
begin
  if set.valid & set.line = l then set.data := Dec(set.data, a); endif;
  memory[l] := Dec(memory[l], a);
  lastAck[l] := Dec(lastAck[l], a);

  for i: 0..IngressLimit-1 do
    if i < ingressCount & ingress[i].line = l then
      if !IsMaint(ingress[i].kind) & ingress[i].kind != ReqPrefetch then
        ingress[i].age := Dec(ingress[i].age, a);
      endif;
    endif;
  endfor;

  for i: 0..PipeDepth-1 do
    if i < pipeCount & HasLine(pipe[i].kind) & pipe[i].line = l then
      switch pipe[i].kind
      case OpRead, OpPartial, OpAtomic, OpMerge, OpInstall:
        pipe[i].age := Dec(pipe[i].age, a);
      else
      endswitch;
    endif;
  endfor;

  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = l then
      if !isundefined(mshr[m].data) then mshr[m].data := Dec(mshr[m].data, a); endif;
      for t: 0..TargetCount-1 do
        if t < mshr[m].count then
          mshr[m].target[t].age := Dec(mshr[m].target[t].age, a);
        endif;
      endfor;
    endif;
  endfor;

  for i: 0..CompCount-1 do
    if i < compCount & comp[i].line = l & !isundefined(comp[i].data) then
      comp[i].data := Dec(comp[i].data, a);
    endif;
  endfor;

  for e: WbIdx do
    if wb[e].valid & wb[e].line = l then
      if !isundefined(wb[e].data) then wb[e].data := Dec(wb[e].data, a); endif;
      if !wb[e].full then wb[e].need := Dec(wb[e].need, a); endif;
      if wb[e].victim then wb[e].victimData := Dec(wb[e].victimData, a); endif;
    endif;
  endfor;

  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then
      trk[t].data := Dec(trk[t].data, a);
      if !trk[t].full then trk[t].need := Dec(trk[t].need, a); endif;
    endif;
  endfor;

  if handoff.valid & handoff.line = l then handoff.data := Dec(handoff.data, a); endif;

  if maint.state != MtIdle then
    if maint.kind = MaintFlush then
      maint.flushExpect[l] := Dec(maint.flushExpect[l], a);
    elsif maint.line = l then
      maint.expect := Dec(maint.expect, a);
    endif;
  endif;
end;

-- LOOKUPS

function Present(l: Line): boolean;
begin
  return set.valid & set.line = l;
end;

function InPipe(l: Line): boolean;
begin
  for i: 0..PipeDepth-1 do
    if i < pipeCount & HasLine(pipe[i].kind) & pipe[i].line = l then return true; endif;
  endfor;
  return false;
end;

function InComp(l: Line): boolean;
begin
  for i: 0..CompCount-1 do
    if i < compCount & comp[i].line = l then return true; endif;
  endfor;
  return false;
end;

function HasMshr(l: Line): boolean;
begin
  return exists m: MshrIdx do mshr[m].valid & mshr[m].line = l endexists;
end;

function Closing(m: MshrIdx): boolean;
begin
  return mshr[m].state = MsFast | mshr[m].state = MsClosing | mshr[m].state = MsHandoff;
end;

function HasWriteTarget(m: MshrIdx): boolean;
begin
  for t: 0..TargetCount-1 do
    if t < mshr[m].count & mshr[m].target[t].kind != TgRead then return true; endif;
  endfor;
  return false;
end;

-- Plain writes go into the strobed partial line of a failed fill, atomics never.
function HasPlainWrite(m: MshrIdx): boolean;
begin
  for t: 0..TargetCount-1 do
    if t < mshr[m].count
       & (mshr[m].target[t].kind = TgPartial | mshr[m].target[t].kind = TgFull) then
      return true;
    endif;
  endfor;
  return false;
end;

function TrackerOf(l: Line): boolean;
begin
  return exists t: TrkIdx do trk[t].valid & trk[t].line = l endexists;
end;

-- Any entry or tracker of the line blocks its memory read.
function AnyWb(l: Line): boolean;
begin
  return TrackerOf(l) | exists e: WbIdx do wb[e].valid & wb[e].line = l endexists;
end;

-- Without the early free an issued write keeps its entry until its B.
function FreeCount(): 0..WbufCount;
var n: 0..WbufCount;
begin
  n := 0;
  for e: WbIdx do
    if !wb[e].valid then n := n + 1; endif;
  endfor;
  if !EarlyFree then
    for t: TrkIdx do
      if trk[t].valid then
        assert n > 0 "issued write without its entry";
        n := n - 1;
      endif;
    endfor;
  endif;
  return n;
end;

-- A dropped entry is neither unissued nor forwarded.
function Unissued(e: WbIdx; l: Line): boolean;
begin
  return wb[e].valid & wb[e].line = l & !wb[e].dropped;
end;

function HasUnissued(l: Line): boolean;
begin
  return exists e: WbIdx do Unissued(e, l) endexists;
end;

-- While a partial line of cf_mshr waits for an entry, T3 is offered one entry
-- fewer than are free.
function PartialWaiting(): boolean;
begin
  return exists m: MshrIdx do
           mshr[m].valid & mshr[m].failed & mshr[m].state = MsClosing & HasPlainWrite(m)
         endexists;
end;

function Offered(): 0..WbufCount;
begin
  if PartialWaiting() & FreeCount() > 0 then return FreeCount() - 1; endif;
  return FreeCount();
end;

-- Forwarding source of a miss: the youngest entry of the line that is not
-- dropped, if it holds a full line whose victim data has arrived. A tracker
-- holds no data, so an issued write is never forwarded. DR4 is
-- prevented by taking the youngest. Without the rule the oldest full entry is
-- taken.
function IsForwardSource(e: WbIdx; l: Line): boolean;
begin
  if !(wb[e].valid & wb[e].line = l & wb[e].full & !wb[e].dropped) then return false; endif;
  if wb[e].victim & !NoForwardWait then return false; endif;
  return forall f: WbIdx do
           (f != e & wb[f].valid & wb[f].line = l & !wb[f].dropped) ->
             (NoSingleUnissued ? (!wb[f].full | wb[f].rank > wb[e].rank) : wb[f].rank < wb[e].rank)
         endforall;
end;

function HasForwardSource(l: Line): boolean;
begin
  return exists e: WbIdx do IsForwardSource(e, l) endexists;
end;

-- A pass with k write-backs takes them all when it leaves T3, if k is no more
-- than the count offered. Here k is 0 or 1.
function CanWriteBack(): boolean;
begin
  return Offered() > 0;
end;

-- HOLD AND DECISION

-- DR5 is prevented by the first condition, DR2 and SR1 by the closing hold,
-- DR7 by sending maintenance by address through this hold and keeping it
-- behind any MSHR of its line.
function Held(i: 0..IngressLimit-1): boolean;
var l: Line;
begin
  l := ingress[i].line;
  if !NoIngressOrder then
    for j: 0..IngressLimit-1 do
      if j < i & ingress[j].line = l & ingress[j].kind != ReqPrefetch then return true; endif;
    endfor;
  endif;
  if InPipe(l) | InComp(l) then return true; endif;
  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = l then
      if Closing(m) | mshr[m].count = TargetCount | (IsMaint(ingress[i].kind) & !NoMaintMshrHold) then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- While an ECC request waits, T0 grants no ingress pass, which bounds the
-- queue. Full writes for cf_comp do not pass T0.
function Dispatchable(i: 0..IngressLimit-1): boolean;
begin
  if eccCount > 0 & !NoEccIngressStop
     & !(ingress[i].kind = ReqFull & !HasMshr(ingress[i].line)) then
    return false;
  endif;
  switch ingress[i].kind
  case ReqRead, ReqPrefetch:
    return credit > 0 & pipeCount < PipeDepth;
  case ReqPartial, ReqAtomic:
    return ingress[i].beats & credit > 0 & pipeCount < PipeDepth;
  case ReqFull:
    if !ingress[i].beats then return false; endif;
    if HasMshr(ingress[i].line) then return credit > 0 & pipeCount < PipeDepth; endif;
    return compCount < CompCount;
  else
    return pipeCount < PipeDepth;
  endswitch;
end;

-- The decision stage holds only for write-back entries.
function T3Ready(skip: boolean): boolean;
var l: Line;
begin
  if pipeCount = 0 then return false; endif;
  if pipe[0].kind = OpWalk then
    return !set.valid | !set.dirty | CanWriteBack();
  endif;
  if pipe[0].kind = OpScrub then return true; endif;
  l := pipe[0].line;
  switch pipe[0].kind
  case OpInstall:
    if skip then
      return !pipe[0].dirty | CanWriteBack();
    endif;
    if !set.valid | Present(l) | !set.dirty then return true; endif;
    return CanWriteBack();
  case OpClean, OpCleanInv:
    if Present(l) & set.dirty then return CanWriteBack(); endif;
    return true;
  else
    return true;
  endswitch;
end;

-- ACTIONS

-- A read must return exactly the last write accepted before it on its line.
-- That version is never older than the last acknowledged one, so the data
-- check needs no bound of its own.
-- After a write-back error memory keeps its old contents, which a later
-- read that misses gets, so the line's data is no longer checked.
procedure CheckRead(l: Line; got: Age; expect: Age);
begin
  if writeFailed[l] then return; endif;
  assert got != AgeBad "read returns corrupt data";
  assert got = expect "read does not see exactly the writes accepted before it";
end;

procedure Ack(l: Line; age: Age);
begin
  lastAck[l] := Newer(lastAck[l], age);
  busy := busy - 1;
end;

procedure PopIngress(i: 0..IngressLimit-1);
begin
  for j: 0..IngressLimit-2 do
    if j >= i & j + 1 < ingressCount then ingress[j] := ingress[j + 1]; endif;
  endfor;
  ingressCount := ingressCount - 1;
  undefine ingress[ingressCount];
end;

procedure PushPipe(kind: OpKind; l: Line; age: Age);
begin
  undefine pipe[pipeCount];
  pipe[pipeCount].kind := kind;
  pipe[pipeCount].line := l;
  if kind != OpClean & kind != OpCleanInv & kind != OpEccInv & kind != OpPrefetch then
    pipe[pipeCount].age := age;
  endif;
  pipeCount := pipeCount + 1;
end;

procedure PopPipe();
begin
  for j: 0..PipeDepth-2 do
    if j + 1 < pipeCount then pipe[j] := pipe[j + 1]; endif;
  endfor;
  pipeCount := pipeCount - 1;
  undefine pipe[pipeCount];
end;

-- A line handed off by an MSHR of the flush snapshot stays in it.
procedure PushComp(l: Line; data: Age; dirty: boolean; source: Source; ready: boolean; snap: boolean;
                   prefetched: boolean; clean: boolean);
begin
  undefine comp[compCount];
  comp[compCount].line := l;
  comp[compCount].data := data;
  comp[compCount].dirty := dirty;
  comp[compCount].source := source;
  comp[compCount].prefetched := prefetched;
  comp[compCount].clean := clean;
  comp[compCount].ready := ready;
  comp[compCount].issued := false;
  comp[compCount].snap := snap;
  compCount := compCount + 1;
end;

procedure PushCompNoData(l: Line; source: Source; snap: boolean);
begin
  undefine comp[compCount];
  comp[compCount].line := l;
  comp[compCount].dirty := false;
  comp[compCount].source := source;
  comp[compCount].prefetched := false;
  comp[compCount].clean := false;
  comp[compCount].ready := false;
  comp[compCount].issued := false;
  comp[compCount].snap := snap;
  compCount := compCount + 1;
end;

procedure RemoveComp(i: 0..CompCount-1);
begin
  for j: 0..CompCount-1 do
    if j >= i & j + 1 < compCount then comp[j] := comp[j + 1]; endif;
  endfor;
  compCount := compCount - 1;
  undefine comp[compCount];
end;

procedure FreeMshr(m: MshrIdx);
begin
  undefine mshr[m];
  mshr[m].valid := false;
  maint.mshrSnap[m] := false;
  credit := credit + 1;
end;

procedure AddTarget(m: MshrIdx; kind: TargetKind; age: Age);
var t: 0..TargetCount;
begin
  t := mshr[m].count;
  assert t < TargetCount "target list overflow";
  undefine mshr[m].target[t];
  mshr[m].target[t].kind := kind;
  mshr[m].target[t].age := age;
  mshr[m].target[t].acked := false;
  mshr[m].count := t + 1;
end;

-- Allocate an MSHR for a miss. The credit taken at dispatch moves to it.
procedure Allocate(l: Line; fromCache: boolean; var slot: MshrIdx);
var found: boolean;
begin
  found := false;
  for m: MshrIdx do
    if !found & !mshr[m].valid then
      found := true;
      slot := m;
    endif;
  endfor;
  assert found "no free MSHR at the decision stage";
  undefine mshr[slot];
  mshr[slot].valid := true;
  mshr[slot].line := l;
  mshr[slot].failed := false;
  mshr[slot].prefetch := false;
  mshr[slot].count := 0;
  if fromCache & !set.bad then
    mshr[slot].source := SrcCache;
    mshr[slot].state := MsLocal;
    mshr[slot].data := set.data;
  elsif HasForwardSource(l) then
    mshr[slot].source := SrcWbuf;
    mshr[slot].state := MsLocal;
    for e: WbIdx do
      if IsForwardSource(e, l) then
        mshr[slot].data := wb[e].victim ? AgeBad : wb[e].data;
      endif;
    endfor;
  else
    mshr[slot].source := SrcMemory;
    mshr[slot].state := AnyWb(l) ? MsWaitWb : MsRead;
  endif;

  -- A partial write hit whose old line has an uncorrectable error drops it and
  -- refetches the line, which stays cached until its ECC invalidation.
  if fromCache & set.bad then mshr[slot].source := SrcCache; endif;
end;

-- A prefetch entry reads memory and has no target.
procedure AllocatePrefetch(l: Line);
var found: boolean;
var slot: MshrIdx;
begin
  found := false;
  for m: MshrIdx do
    if !found & !mshr[m].valid then
      found := true;
      slot := m;
    endif;
  endfor;
  assert found "no free MSHR at the decision stage";
  undefine mshr[slot];
  mshr[slot].valid := true;
  mshr[slot].line := l;
  mshr[slot].failed := false;
  mshr[slot].prefetch := true;
  mshr[slot].count := 0;
  mshr[slot].source := SrcMemory;
  mshr[slot].state := AnyWb(l) ? MsWaitWb : MsRead;
end;

-- A write of rank r of line l has left, so the later ones move down.
procedure Rerank(l: Line; r: Rank);
begin
  for f: WbIdx do
    if wb[f].valid & wb[f].line = l & wb[f].rank > r then wb[f].rank := wb[f].rank - 1; endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l & trk[t].rank > r then trk[t].rank := trk[t].rank - 1; endif;
  endfor;
end;

-- Dropped entry e is freed, and a dropped entry that it replaced stops
-- waiting for it.
procedure Release(e: WbIdx);
begin
  Rerank(wb[e].line, wb[e].rank);
  undefine wb[e];
  wb[e].valid := false;
  maint.wait[e] := false;
  maint.caused[e] := false;
  for f: WbIdx do
    if wb[f].valid & wb[f].dropped & !wb[f].successorIssued & wb[f].successor = e then
      wb[f].dropWait := false;
    endif;
  endfor;
end;

procedure Settle();
begin
  for round: 1..WbufCount do
    for f: WbIdx do
      if wb[f].valid & wb[f].dropped then
        if !wb[f].dropWait & !wb[f].victim then Release(f); endif;
      endif;
    endfor;
  endfor;
end;

-- Entries and trackers of line l other than entry e, which is the rank of a
-- new entry e.
function Writes(l: Line; e: WbIdx): Rank;
var n: 0..WbufCount+TrackerCount;
begin
  n := 0;
  for f: WbIdx do
    if wb[f].valid & f != e & wb[f].line = l then n := n + 1; endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then n := n + 1; endif;
  endfor;
  return n;
end;

-- A write-back from T3 is a whole line, and its data comes from the data path
-- later. It takes a free entry and drops the line's unissued entry, whose late
-- victim data then never reaches a newer line (SR2). Victim data may arrive in
-- any order here, which the in-order data path does not need.
procedure WriteBack(l: Line; victimData: Age; var slot: WbIdx);
var done: boolean;
begin
  done := false;

  if NoDropOlder then
    for e: WbIdx do
      if !done & Unissued(e, l) then
        done := true;
        slot := e;
        wb[e].full := true;
        undefine wb[e].need;
        if !wb[e].victim then
          undefine wb[e].data;
          wb[e].victim := true;
          wb[e].victimData := victimData;
        endif;
      endif;
    endfor;
  endif;

  if !done then
    for e: WbIdx do
      if !done & !wb[e].valid then
        done := true;
        slot := e;
      endif;
    endfor;
    assert done "no write-back entry at the decision stage";
    if !NoSingleUnissued then
      for e: WbIdx do
        if e != slot & Unissued(e, l) then
          wb[e].dropped := true;
          wb[e].dropWait := true;
          wb[e].successorIssued := false;
          wb[e].successor := slot;
        endif;
      endfor;
    endif;
    undefine wb[slot];
    wb[slot].valid := true;
    wb[slot].line := l;
    wb[slot].full := true;
    wb[slot].victim := true;
    wb[slot].victimData := victimData;
    wb[slot].dropped := false;
    wb[slot].dropWait := false;
    wb[slot].rank := Writes(l, slot);
  endif;
end;

-- The merged writes of a failed fill take an entry of their own, once the line
-- has no unissued entry, and wait for the B of any issued one.
procedure WritePartial(l: Line; full: boolean; need: Age; data: Age);
var done: boolean;
begin
  done := false;
  for e: WbIdx do
    if !done & !wb[e].valid then
      done := true;
      undefine wb[e];
      wb[e].valid := true;
      wb[e].line := l;
      wb[e].full := full;
      wb[e].victim := false;
      wb[e].data := data;
      if !full then wb[e].need := need; endif;
      wb[e].dropped := false;
      wb[e].dropWait := false;
      wb[e].rank := Writes(l, e);
    endif;
  endfor;
  assert done "no write-back entry for a partial line";
end;

-- ECC invalidation requests are queued and never dropped.
procedure EccRequest(l: Line);
begin
  assert eccCount < EccQueueDepth "ECC request queue overflow";
  ecc[eccCount] := l;
  eccCount := eccCount + 1;
end;

-- Maintenance completion waits for the buffer entries in scope that exist at
-- the end of its last pass. SR4 is prevented by counting every such entry,
-- not only those the operation caused.
procedure StartWait(all: boolean);
begin
  for e: WbIdx do
    maint.wait[e] := wb[e].valid & (all | wb[e].line = maint.line)
                     & (!OwnWritebacksOnly | maint.caused[e]);
  endfor;
  for t: TrkIdx do
    maint.trackerWait[t] := trk[t].valid & (all | trk[t].line = maint.line)
                            & (!OwnWritebacksOnly | maint.trackerCaused[t]);
  endfor;
  maint.state := MtWait;
end;

-- Victim data is read from the slots at T3, so its version is taken now.
procedure Evict(byMaint: boolean);
var slot: WbIdx;
begin
  if set.dirty then
    WriteBack(set.line, set.data, slot);
    if byMaint & OwnWritebacksOnly then maint.caused[slot] := true; endif;
  endif;
  undefine set;
  set.valid := false;
end;

procedure Place(l: Line; data: Age; dirty: boolean; prefetched: boolean);
begin
  set.valid := true;
  set.line := l;
  set.data := data;
  set.dirty := dirty;
  set.bad := false;
  set.prefetched := prefetched;
end;

procedure Drop();
begin
  undefine set;
  set.valid := false;
end;

-- T3 sends no B for an atomic, the walk does. Only NoAtomicWalkAck sends an
-- OKAY here, before the outcome is known.
procedure AtomicAckAtT3(m: MshrIdx; l: Line; age: Age);
begin
  if NoAtomicWalkAck then
    mshr[m].target[mshr[m].count - 1].acked := true;
    Ack(l, age);
  endif;
end;

procedure Decide(skip: boolean; bypass: boolean);
var op: Op;
var l: Line;
var slot: MshrIdx;
var entry: WbIdx;
var joined: boolean;
begin
  op := pipe[0];
  PopPipe();

  if op.kind = OpWalk then
    if set.valid then Evict(true); endif;
    StartWait(true);
    return;
  endif;

  -- A scrub pass names the clean owner of a bad slot.
  if op.kind = OpScrub then
    if set.valid & set.bad & !set.dirty then EccRequest(set.line); endif;
    scrubbing := false;
    return;
  endif;

  l := op.line;
  joined := false;
  switch op.kind
  -- A prefetch pass is dropped when its line is valid, has an MSHR entry or
  -- has any write-back entry or tracker.
  case OpPrefetch:
    if !NoPrefetchDrop & (Present(l) | HasMshr(l) | AnyWb(l)) then
      credit := credit + 1;
    else
      AllocatePrefetch(l);
    endif;

  case OpRead, OpPartial, OpAtomic, OpMerge:
    -- DR1 is prevented by an MSHR match taking precedence over a tag hit. The
    -- first demand join of a prefetch entry clears its flag (PF2).
    for m: MshrIdx do
      if mshr[m].valid & mshr[m].line = l & (!NoMshrFirst | !Present(l) | op.kind = OpMerge) then
        joined := true;
        if !NoPrefetchJoinClear then mshr[m].prefetch := false; endif;
        if op.kind = OpRead then
          AddTarget(m, TgRead, op.age);
        elsif op.kind = OpAtomic then
          AddTarget(m, TgAtomic, op.age);
          AtomicAckAtT3(m, l, op.age);
        else
          AddTarget(m, op.kind = OpMerge ? TgFull : TgPartial, op.age);
          Ack(l, op.age);
        endif;
        credit := credit + 1;
      endif;
    endfor;
    if !joined then
      if op.kind = OpMerge then
        error "merge finds no MSHR";
      elsif op.kind = OpRead & Present(l) then
        set.prefetched := false;
        -- an uncorrectable error answers SLVERR and carries no data
        if set.bad then
          if !set.dirty then EccRequest(l); endif;
        else
          CheckRead(l, set.data, op.age);
        endif;
        busy := busy - 1;
        credit := credit + 1;
      elsif op.kind = OpRead then
        Allocate(l, false, slot);
        AddTarget(slot, TgRead, op.age);
      else
        if Present(l) then set.prefetched := false; endif;
        Allocate(l, Present(l), slot);
        if op.kind = OpAtomic then
          AddTarget(slot, TgAtomic, op.age);
          AtomicAckAtT3(slot, l, op.age);
        else
          AddTarget(slot, TgPartial, op.age);
          Ack(l, op.age);
        endif;
        if Present(l) & set.bad & !set.dirty then EccRequest(l); endif;
      endif;
    endif;

  case OpInstall:
    assert !HasMshr(l) "install meets an MSHR of its line";
    if (op.source = SrcMemory | op.source = SrcWbuf) & Present(l) then
      error "fill installs onto a present line";
    endif;
    if bypass then
      -- no row, data command, write-back or occupancy change
      assert op.clean "bypassed install is no candidate";
    elsif skip then
      -- not placed, the old copy goes in the same update
      if Present(l) then Drop(); endif;
      if op.dirty then WriteBack(l, op.age, entry); endif;
    else
      if set.valid & !Present(l) then Evict(false); endif;
      Place(l, op.age, op.dirty, op.prefetched);
    endif;
    if op.source = SrcWrite then Ack(l, op.age); endif;
    assert compCount > 0 & comp[0].issued & comp[0].line = l "install is not the oldest in cf_comp";
    RemoveComp(0);

  case OpClean, OpCleanInv:
    if !NoMaintHold then
      assert !HasMshr(l) "maintenance meets an MSHR of its line";
    endif;
    if Present(l) then
      if set.dirty then
        WriteBack(l, set.data, entry);
        if OwnWritebacksOnly then maint.caused[entry] := true; endif;
        set.dirty := false;
      endif;
      if op.kind = OpCleanInv then Drop(); endif;
    endif;
    StartWait(false);

  -- The pass drops the line only if it is still clean and still holds the bad
  -- slots. A line placed again since then has new slots.
  case OpEccInv:
    if Present(l) & (NoEccCleanCheck | (!set.dirty & set.bad)) then Drop(); endif;
  else
    error "unknown operation at the decision stage";
  endswitch;
end;

-- A bypass candidate is a fill from memory that no write joined. A failed fill
-- installs nothing. Only such a line is also held by memory when the install
-- leaves, because a fill from the write-back buffer may still lose its entry's
-- write to an error response (BY3).
function Candidate(m: MshrIdx): boolean;
begin
  if !(mshr[m].source = SrcMemory | (NoBypassSourceCheck & mshr[m].source = SrcWbuf)) then
    return false;
  endif;
  return NoBypassCleanCheck | !HasWriteTarget(m);
end;

-- MSHR hand-off: walk the targets in order, then install or, after a failed
-- fill, write the merged bytes back strobed. An atomic reads the line as it
-- stands, which must be exactly the version before it, and writes its own.
-- An entry whose last target is a performed atomic goes to the hand-off
-- register instead of cf_comp.
procedure HandOff(m: MshrIdx);
var data: Age;
var have: boolean;
var full: boolean;
var need: Age;
var dirty: boolean;
var last: boolean;
var l: Line;
begin
  l := mshr[m].line;
  have := false;
  full := false;
  last := false;
  dirty := mshr[m].source = SrcCache;
  if !mshr[m].failed then data := mshr[m].data; endif;
  need := 0;

  for t: 0..TargetCount-1 do
    if t < mshr[m].count then
      alias tg: mshr[m].target[t] do
        last := tg.kind = TgAtomic & !mshr[m].failed;
        if mshr[m].failed then
          switch tg.kind
          case TgRead:
          case TgFull:
            have := true;
            full := true;
            data := tg.age;
          case TgPartial:
            if !have then
              have := true;
              need := tg.age + 1;
              data := tg.age;
            else
              data := Merge(data, tg.age);
            endif;
          -- SLVERR on B and R, no effect and no bytes in the partial line
          case TgAtomic:
            assert !tg.acked "atomic acknowledged OKAY before its fill failed";
            Unbump(l, tg.age);
            if have then
              data := Dec(data, tg.age);
              if !full then need := Dec(need, tg.age); endif;
            endif;
            busy := busy - 1;
          endswitch;
        else
          switch tg.kind
          case TgRead:
            CheckRead(l, data, tg.age);
          case TgFull:
            data := tg.age;
            dirty := true;
          case TgPartial:
            data := Merge(data, tg.age);
            dirty := true;
          case TgAtomic:
            CheckRead(l, data, tg.age + 1);
            data := Merge(data, tg.age);
            dirty := true;
            if !tg.acked then Ack(l, tg.age); endif;
          endswitch;
        endif;
        if tg.kind = TgRead then busy := busy - 1; endif;
      endalias;
    endif;
  endfor;

  -- An entry that no demand joined installs clean with the prefetched bit
  -- (PF2). A failed one with no target leaves nothing.
  if mshr[m].failed then
    if have then WritePartial(l, full, need, data); endif;
    FreeMshr(m);
  elsif last then
    handoff.valid := true;
    handoff.line := l;
    handoff.data := data;
    handoff.source := mshr[m].source;
    handoff.entry := m;
    if NoHandoffHold then
      handoff.snap := maint.mshrSnap[m];
      FreeMshr(m);
    else
      mshr[m].state := MsHandoff;
      undefine mshr[m].data;
      undefine mshr[m].target;
      mshr[m].count := 0;
    endif;
  else
    if mshr[m].prefetch then dirty := false; endif;
    PushComp(l, data, dirty, mshr[m].source, true, maint.mshrSnap[m], mshr[m].prefetch,
             Bypass & Candidate(m));
    FreeMshr(m);
  endif;
end;

function HandOffReady(m: MshrIdx): boolean;
begin
  if !NoClosingWait & InPipe(mshr[m].line) then return false; endif;
  if mshr[m].failed then
    return !HasPlainWrite(m) | (!HasUnissued(mshr[m].line) & FreeCount() >= 2);
  endif;
  return compCount < CompCount & !handoff.valid;
end;

-- Write-back issue. DR6 is prevented because an entry that an MSHR or a
-- maintenance operation waits on is issued at once and every entry has an age
-- bound, which the model reads as "may issue at any time". Without them the
-- buffer issues only when T3 waits for an entry.
function Triggered(e: WbIdx): boolean;
begin
  if !NoForcedIssue then return true; endif;
  return pipeCount > 0 & !T3Ready(false);
end;

function FreeTracker(): boolean;
begin
  return exists t: TrkIdx do !trk[t].valid endexists;
end;

function CreditsHeld(): 0..MshrCount + PipeDepth + MshrCount;
var n: 0..MshrCount + PipeDepth + MshrCount;
begin
  n := credit;
  for m: MshrIdx do
    if mshr[m].valid then n := n + 1; endif;
  endfor;
  for i: 0..PipeDepth-1 do
    if i < pipeCount & (pipe[i].kind = OpRead | pipe[i].kind = OpPartial | pipe[i].kind = OpAtomic
                        | pipe[i].kind = OpMerge | pipe[i].kind = OpPrefetch) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Value a read of l would get once everything in flight has settled.
-- A bad line answers SLVERR, so memory and the buffer hold what a read would
-- get once it is invalidated.
function Visible(l: Line): Age;
var v: Age;
begin
  if Present(l) & !set.bad then return set.data; endif;
  v := memory[l];
  for r: Rank do
    for t: TrkIdx do
      if trk[t].valid & trk[t].line = l & trk[t].rank = r then v := ApplyTracker(v, t); endif;
    endfor;
    for e: WbIdx do
      if wb[e].valid & wb[e].line = l & wb[e].rank = r & !wb[e].dropped then
        v := Apply(v, e);
      endif;
    endfor;
  endfor;
  return v;
end;

function Settled(l: Line): boolean;
begin
  if InPipe(l) | InComp(l) | HasMshr(l) then return false; endif;
  if handoff.valid & handoff.line = l then return false; endif;
  for i: 0..IngressLimit-1 do
    if i < ingressCount & ingress[i].line = l then return false; endif;
  endfor;
  return !exists e: WbIdx do wb[e].valid & wb[e].line = l & wb[e].victim endexists;
end;

-- Newest copy of l held anywhere in the slice or memory. An atomic that has
-- not been acknowledged does not count.
function Newest(l: Line): Age;
var v: Age;
begin
  v := memory[l];
  if Present(l) then v := Newer(v, set.data); endif;
  if handoff.valid & handoff.line = l then v := Newer(v, handoff.data); endif;
  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = l then
      if !isundefined(mshr[m].data) then v := Newer(v, mshr[m].data); endif;
      for t: 0..TargetCount-1 do
        if t < mshr[m].count & mshr[m].target[t].kind != TgRead
           & (mshr[m].target[t].kind != TgAtomic | mshr[m].target[t].acked) then
          v := Newer(v, mshr[m].target[t].age);
        endif;
      endfor;
    endif;
  endfor;
  for i: 0..CompCount-1 do
    if i < compCount & comp[i].line = l & !isundefined(comp[i].data) then
      v := Newer(v, comp[i].data);
    endif;
  endfor;
  for e: WbIdx do
    if wb[e].valid & wb[e].line = l then
      if !isundefined(wb[e].data) then v := Newer(v, wb[e].data); endif;
      if wb[e].victim then v := Newer(v, wb[e].victimData); endif;
    endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then v := Newer(v, trk[t].data); endif;
  endfor;
  return v;
end;

-- An atomic stays busy until its walk, so it is pending only when acknowledged.
function AckedPending(): 0..MshrCount * TargetCount;
var n: 0..MshrCount * TargetCount;
begin
  n := 0;
  for m: MshrIdx do
    if mshr[m].valid then
      for t: 0..TargetCount-1 do
        if t < mshr[m].count & mshr[m].target[t].kind != TgRead
           & (mshr[m].target[t].kind != TgAtomic | mshr[m].target[t].acked) then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

function WriteAllowed(): boolean;
begin
  return WritesInMaint | maint.state = MtIdle;
end;

function QueuedPrefetches(): 0..IngressLimit;
var n: 0..IngressLimit;
begin
  n := 0;
  for i: 0..IngressLimit-1 do
    if i < ingressCount & ingress[i].kind = ReqPrefetch then n := n + 1; endif;
  endfor;
  return n;
end;

function PrefetchesOut(): 0..IngressLimit + PipeDepth;
var n: 0..IngressLimit + PipeDepth;
begin
  n := QueuedPrefetches();
  for i: 0..PipeDepth-1 do
    if i < pipeCount & pipe[i].kind = OpPrefetch then n := n + 1; endif;
  endfor;
  return n;
end;

-- Demand requests have room of their own, because a prefetch is inserted only
-- while many queue entries are free.
function DemandRoom(count: 1..2): boolean;
begin
  return ingressCount - QueuedPrefetches() + count <= IngressDepth;
end;

function CanAccept(count: 1..2): boolean;
begin
  return busy + count <= RequestCount & DemandRoom(count)
         & busy + count + AckedPending() <= InFlightLimit;
end;

-- Write beats come with the AW except in the AW and AR pair below.
procedure Accept(kind: RequestKind; l: Line; beats: boolean);
begin
  if IsWrite(kind) then Bump(l); endif;
  undefine ingress[ingressCount];
  ingress[ingressCount].kind := kind;
  ingress[ingressCount].line := l;
  ingress[ingressCount].age := 0;
  if kind != ReqRead then ingress[ingressCount].beats := beats; endif;
  ingressCount := ingressCount + 1;
  busy := busy + 1;
end;

-- START STATE

startstate
  undefine set;
  set.valid := false;
  for l: Line do
    memory[l] := 0;
    lastAck[l] := 0;
    writeFailed[l] := false;
  endfor;
  busy := 0;
  credit := MshrCount;
  undefine ingress;
  ingressCount := 0;
  undefine pipe;
  pipeCount := 0;
  for m: MshrIdx do
    undefine mshr[m];
    mshr[m].valid := false;
  endfor;
  undefine comp;
  compCount := 0;
  undefine handoff;
  handoff.valid := false;
  for e: WbIdx do
    undefine wb[e];
    wb[e].valid := false;
  endfor;
  for t: TrkIdx do
    undefine trk[t];
    trk[t].valid := false;
  endfor;
  undefine maint;
  maint.state := MtIdle;
  for e: WbIdx do
    maint.wait[e] := false;
    maint.caused[e] := false;
  endfor;
  for t: TrkIdx do
    maint.trackerWait[t] := false;
    maint.trackerCaused[t] := false;
  endfor;
  for m: MshrIdx do
    maint.mshrSnap[m] := false;
  endfor;
  undefine ecc;
  eccCount := 0;
  scrubbing := false;
  errorSeen := false;
  writeErrorSeen := false;
endstartstate;

-- UPSTREAM

ruleset l: Line do
  rule "accept read"
    CanAccept(1)
  ==>
  begin
    Accept(ReqRead, l, false);
  end;

  rule "accept full write"
    FullWrites & WriteAllowed() & CanAccept(1)
  ==>
  begin
    Accept(ReqFull, l, true);
  end;

  rule "accept partial write"
    WriteAllowed() & CanAccept(1)
  ==>
  begin
    Accept(ReqPartial, l, true);
  end;

  rule "accept atomic"
    Atomics & WriteAllowed() & CanAccept(1)
  ==>
  begin
    Accept(ReqAtomic, l, true);
  end;

  -- AW and AR to one line in the same cycle are ordered write first
  rule "accept partial write and read together"
    SameCyclePairs & WriteAllowed() & CanAccept(2)
  ==>
  begin
    Accept(ReqPartial, l, false);
    Accept(ReqRead, l, false);
  end;

  rule "accept atomic and read together"
    Atomics & SameCyclePairs & WriteAllowed() & CanAccept(2)
  ==>
  begin
    Accept(ReqAtomic, l, false);
    Accept(ReqRead, l, false);
  end;
endruleset;

-- W beats arrive in AW order
ruleset i: 0..IngressLimit-1 do
  rule "write beats"
    i < ingressCount & IsWrite(ingress[i].kind) & !ingress[i].beats
    & !exists j: 0..IngressLimit-1 do
         j < i & IsWrite(ingress[j].kind) & !ingress[j].beats
       endexists
  ==>
  begin
    ingress[i].beats := true;
  end;
endruleset;

-- PREFETCH
-- Any line may be prefetched at any time, which covers every trigger. The unit
-- inserts nothing while maintenance runs.
ruleset l: Line do
  rule "prefetch inserted"
    Prefetch & maint.state = MtIdle & PrefetchesOut() < PrefetchLimit
  ==>
  begin
    undefine ingress[ingressCount];
    ingress[ingressCount].kind := ReqPrefetch;
    ingress[ingressCount].line := l;
    ingressCount := ingressCount + 1;
  end;
endruleset;

-- INGRESS DISPATCH

ruleset i: 0..IngressLimit-1 do
  rule "dispatch"
    i < ingressCount & !Held(i) & Dispatchable(i)
  ==>
  var request: Request;
  begin
    request := ingress[i];
    PopIngress(i);
    switch request.kind
    case ReqRead:
      credit := credit - 1;
      PushPipe(OpRead, request.line, request.age);
    case ReqPartial:
      credit := credit - 1;
      PushPipe(OpPartial, request.line, request.age);
    case ReqAtomic:
      credit := credit - 1;
      PushPipe(OpAtomic, request.line, request.age);
    case ReqFull:
      if HasMshr(request.line) then
        credit := credit - 1;
        PushPipe(OpMerge, request.line, request.age);
      else
        PushComp(request.line, request.age, true, SrcWrite, true, false, false, false);
      endif;
    case ReqClean:
      PushPipe(OpClean, request.line, 0);
    case ReqCleanInv:
      PushPipe(OpCleanInv, request.line, 0);
    case ReqPrefetch:
      credit := credit - 1;
      PushPipe(OpPrefetch, request.line, 0);
    endswitch;
  end;
endruleset;

-- CF_COMP

ruleset i: 0..CompCount-1 do
  rule "install enters T0"
    i < compCount & comp[i].ready & !comp[i].issued & pipeCount < PipeDepth
    & forall j: 0..CompCount-1 do j < i -> comp[j].issued endforall
  ==>
  begin
    comp[i].issued := true;
    PushPipe(OpInstall, comp[i].line, comp[i].data);
    pipe[pipeCount - 1].dirty := comp[i].dirty;
    pipe[pipeCount - 1].source := comp[i].source;
    pipe[pipeCount - 1].prefetched := comp[i].prefetched;
    pipe[pipeCount - 1].clean := comp[i].clean;
  end;
endruleset;

-- TAGPIPE DECISION

rule "decide"
  T3Ready(false)
==>
begin
  Decide(false, false);
end;

rule "decide, install not placed"
  NotPlaced & pipeCount > 0 & pipe[0].kind = OpInstall & pipe[0].dirty & T3Ready(true)
==>
begin
  Decide(true, false);
end;

-- A candidate may be bypassed whatever the set holds, which covers the
-- policy, the set dueling and the victim need. The next read of the line
-- misses, so what that read would get must be the bypassed line.
rule "decide, install bypassed"
  Bypass & pipeCount > 0 & pipe[0].kind = OpInstall & pipe[0].clean
==>
begin
  assert Visible(pipe[0].line) = pipe[0].age "bypassed line is not what a later read gets";
  Decide(false, true);
end;

-- MSHR AND MEMORY READS

ruleset m: MshrIdx do
  rule "MSHR issues AR"
    mshr[m].valid & mshr[m].state = MsWaitWb & !AnyWb(mshr[m].line)
  ==>
  begin
    mshr[m].state := MsRead;
  end;

  -- The ingress hold starts here. SR1 is prevented by taking the fast path
  -- only when no operation on the line is in T0..T3 at this beat. Memory
  -- reads the line when it sends the first beat, because no write of the
  -- line can be outstanding while its read is.
  ruleset failed: boolean do
  rule "first R beat"
    mshr[m].valid & mshr[m].state = MsRead & (FillErrors | !failed)
  ==>
  begin
    mshr[m].failed := failed;
    if !failed then mshr[m].data := memory[mshr[m].line]; endif;
    if FastPath & !HasWriteTarget(m) & (NoFastPathCheck | !InPipe(mshr[m].line)) & compCount < CompCount then
      mshr[m].state := MsFast;
      if mshr[m].failed then
        PushCompNoData(mshr[m].line, SrcMemory, maint.mshrSnap[m]);
      else
        PushComp(mshr[m].line, mshr[m].data, false, SrcMemory, false, maint.mshrSnap[m],
                 mshr[m].prefetch, Bypass);
      endif;
    else
      mshr[m].state := MsClosing;
    endif;
  end;
  endruleset;

  rule "last R beat, fast path"
    mshr[m].valid & mshr[m].state = MsFast
  ==>
  var found: boolean;
  begin
    found := false;
    for i: 0..CompCount-1 do
      if !found & i < compCount & comp[i].line = mshr[m].line & !comp[i].ready then
        found := true;
        if mshr[m].failed then RemoveComp(i); else comp[i].ready := true; endif;
      endif;
    endfor;
    assert found "fast-path fill has no cf_comp entry";

    -- write targets can only be here without the SR1 rule, and are dropped
    for t: 0..TargetCount-1 do
      if t < mshr[m].count & mshr[m].target[t].kind = TgRead then
        if !mshr[m].failed then
          CheckRead(mshr[m].line, mshr[m].data, mshr[m].target[t].age);
        endif;
        busy := busy - 1;
      endif;
    endfor;
    FreeMshr(m);
  end;

  rule "local data arrives"
    mshr[m].valid & mshr[m].state = MsLocal
  ==>
  begin
    mshr[m].state := MsClosing;
  end;

  -- DR2 is prevented by handing off only once no operation on the line is
  -- left in T0..T3.
  rule "MSHR hands off"
    mshr[m].valid & mshr[m].state = MsClosing & HandOffReady(m)
  ==>
  begin
    HandOff(m);
  end;
endruleset;

-- The register frees the entry and returns its credit only when cf_comp takes
-- the line, so ingress holds the line until then.
rule "hand-off register installs"
  handoff.valid & compCount < CompCount
==>
var snap: boolean;
begin
  if NoHandoffHold then
    snap := handoff.snap;
  else
    assert mshr[handoff.entry].valid & mshr[handoff.entry].state = MsHandoff
      "hand-off register without its entry";
    snap := maint.mshrSnap[handoff.entry];
  endif;
  PushComp(handoff.line, handoff.data, true, handoff.source, true, snap, false, false);
  if !NoHandoffHold then FreeMshr(handoff.entry); endif;
  undefine handoff;
  handoff.valid := false;
end;

-- WRITE-BACK BUFFER AND MEMORY WRITES

ruleset e: WbIdx do
  rule "victim data arrives"
    wb[e].valid & wb[e].victim
  ==>
  begin
    wb[e].data := wb[e].victimData;
    wb[e].victim := false;
    undefine wb[e].victimData;
    Settle();
  end;

  -- The master takes the line, which frees the entry. Its line waits in a
  -- tracker for B, and a newer entry of the line waits for that B (DR4).
  rule "issue write-back"
    wb[e].valid & !wb[e].victim & !wb[e].dropped & FreeTracker()
    & (NoSingleUnissued | NoTrackerWait | !TrackerOf(wb[e].line)) & Triggered(e)
  ==>
  var done: boolean;
  var slot: TrkIdx;
  begin
    done := false;
    for t: TrkIdx do
      if !done & !trk[t].valid then
        done := true;
        slot := t;
      endif;
    endfor;
    undefine trk[slot];
    trk[slot].valid := true;
    trk[slot].line := wb[e].line;
    trk[slot].full := wb[e].full;
    if !wb[e].full then trk[slot].need := wb[e].need; endif;
    trk[slot].data := wb[e].data;
    trk[slot].rank := wb[e].rank;
    maint.trackerWait[slot] := maint.wait[e];
    maint.trackerCaused[slot] := maint.caused[e];
    for f: WbIdx do
      if wb[f].valid & wb[f].dropped & !wb[f].successorIssued & wb[f].successor = e then
        wb[f].successorIssued := true;
        undefine wb[f].successor;
        wb[f].successorTracker := slot;
      endif;
    endfor;
    undefine wb[e];
    wb[e].valid := false;
    maint.wait[e] := false;
    maint.caused[e] := false;
  end;
endruleset;

-- memory takes the write when it sends B
ruleset t: TrkIdx do
  rule "B response"
    trk[t].valid
  ==>
  begin
    memory[trk[t].line] := ApplyTracker(memory[trk[t].line], t);
    Rerank(trk[t].line, trk[t].rank);
    for f: WbIdx do
      if wb[f].valid & wb[f].dropped & wb[f].successorIssued & wb[f].successorTracker = t then
        wb[f].dropWait := false;
      endif;
    endfor;
    undefine trk[t];
    trk[t].valid := false;
    maint.trackerWait[t] := false;
    maint.trackerCaused[t] := false;
    Settle();
  end;
endruleset;

-- An error response leaves memory as it was and frees the tracker as if the
-- write had succeeded.
ruleset t: TrkIdx do
  rule "B response with error"
    WritebackErrors & !writeErrorSeen & trk[t].valid
  ==>
  begin
    writeErrorSeen := true;
    writeFailed[trk[t].line] := true;
    Rerank(trk[t].line, trk[t].rank);
    for f: WbIdx do
      if wb[f].valid & wb[f].dropped & wb[f].successorIssued & wb[f].successorTracker = t then
        wb[f].dropWait := false;
      endif;
    endfor;
    undefine trk[t];
    trk[t].valid := false;
    maint.trackerWait[t] := false;
    maint.trackerCaused[t] := false;
    Settle();
  end;
endruleset;

-- ECC ERRORS
-- One error is put into a clean line per run. A dirty line with an
-- uncorrectable error loses its data whatever the slice does.

rule "uncorrectable error in a clean line"
  EccErrors & !errorSeen & set.valid & !set.dirty
==>
begin
  set.bad := true;
  errorSeen := true;
end;

-- Scrub passes are only sent while the cached line is bad, which keeps the
-- state count down. A pass over a good row changes nothing.
rule "scrub pass enters T0"
  EccErrors & set.valid & set.bad & !scrubbing & pipeCount < PipeDepth
  & (eccCount = 0 | NoEccIngressStop)
==>
begin
  undefine pipe[pipeCount];
  pipe[pipeCount].kind := OpScrub;
  pipeCount := pipeCount + 1;
  scrubbing := true;
end;

-- T0 takes the head of the queue only while no pass of its line is in T0..T3.
rule "ECC invalidation enters T0"
  eccCount > 0 & !InPipe(ecc[0]) & pipeCount < PipeDepth
==>
begin
  PushPipe(OpEccInv, ecc[0], 0);
  for i: 0..EccQueueDepth-2 do
    if i + 1 < eccCount then ecc[i] := ecc[i + 1]; endif;
  endfor;
  eccCount := eccCount - 1;
  undefine ecc[eccCount];
end;

-- MAINTENANCE

ruleset l: Line do
  rule "clean by address"
    MaintByAddress & AddressClean & maint.state = MtIdle
    & (NoMaintHold ? pipeCount < PipeDepth : DemandRoom(1))
  ==>
  begin
    maint.state := MtAddress;
    maint.kind := MaintClean;
    maint.line := l;
    maint.expect := 0;
    if NoMaintHold then
      PushPipe(OpClean, l, 0);
    else
      undefine ingress[ingressCount];
      ingress[ingressCount].kind := ReqClean;
      ingress[ingressCount].line := l;
      ingressCount := ingressCount + 1;
    endif;
  end;

  rule "clean and invalidate by address"
    MaintByAddress & maint.state = MtIdle & (NoMaintHold ? pipeCount < PipeDepth : DemandRoom(1))
  ==>
  begin
    maint.state := MtAddress;
    maint.kind := MaintCleanInv;
    maint.line := l;
    maint.expect := 0;
    if NoMaintHold then
      PushPipe(OpCleanInv, l, 0);
    else
      undefine ingress[ingressCount];
      ingress[ingressCount].kind := ReqCleanInv;
      ingress[ingressCount].line := l;
      ingressCount := ingressCount + 1;
    endif;
  end;
endruleset;

-- DR7 is prevented for walks by draining the MSHRs and cf_comp entries
-- present at the start of the flush. The RTL drains the MSHR snapshot and then
-- takes a cf_comp snapshot, which waits for these lines and possibly more.
--
-- The flush starts between requests to keep the state count down. Writes
-- acknowledged earlier can still sit in MSHRs, cf_comp or the write-back
-- buffer.
rule "flush starts"
  MaintWalk & maint.state = MtIdle & busy = 0 & ingressCount = 0
==>
begin
  maint.kind := MaintFlush;
  maint.walked := false;
  for l: Line do
    maint.flushExpect[l] := lastAck[l];
  endfor;
  if NoWalkDrain then
    maint.state := MtWalk;
  else
    for m: MshrIdx do
      maint.mshrSnap[m] := mshr[m].valid;
    endfor;
    for i: 0..CompCount-1 do
      if i < compCount then comp[i].snap := true; endif;
    endfor;
    maint.state := MtDrain;
  endif;
end;

rule "flush starts walk"
  maint.state = MtDrain
  & forall m: MshrIdx do !maint.mshrSnap[m] endforall
  & forall i: 0..CompCount-1 do i < compCount -> !comp[i].snap endforall
==>
begin
  maint.state := MtWalk;
end;

rule "walk pass enters T0"
  maint.state = MtWalk & !maint.walked & pipeCount < PipeDepth
==>
begin
  undefine pipe[pipeCount];
  pipe[pipeCount].kind := OpWalk;
  pipeCount := pipeCount + 1;
  maint.walked := true;
end;

rule "maintenance completes"
  maint.state = MtWait & forall e: WbIdx do !maint.wait[e] endforall
  & forall t: TrkIdx do !maint.trackerWait[t] endforall
==>
begin
  if maint.kind = MaintFlush then
    for l: Line do
      assert writeFailed[l] | (memory[l] != AgeBad & memory[l] <= maint.flushExpect[l])
        "flush completes before an acknowledged write reached memory";
    endfor;
  else
    assert writeFailed[maint.line]
           | (memory[maint.line] != AgeBad & memory[maint.line] <= maint.expect)
      "clean completes before an earlier write reached memory";
  endif;
  undefine maint;
  maint.state := MtIdle;
  for e: WbIdx do
    maint.wait[e] := false;
    maint.caused[e] := false;
  endfor;
  for t: TrkIdx do
    maint.trackerWait[t] := false;
    maint.trackerCaused[t] := false;
  endfor;
  for m: MshrIdx do
    maint.mshrSnap[m] := false;
  endfor;
end;

-- OWNERSHIP

invariant "one MSHR per line"
  forall m: MshrIdx do forall n: MshrIdx do
    (m != n & mshr[m].valid & mshr[n].valid) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "line cached while its fill is in flight"
  forall m: MshrIdx do
    (mshr[m].valid & mshr[m].source != SrcCache) -> !Present(mshr[m].line)
  endforall
  & forall i: 0..CompCount-1 do
    (i < compCount & (comp[i].source = SrcMemory | comp[i].source = SrcWbuf)) -> !Present(comp[i].line)
  endforall;

-- a fast-path fill streams into cf_comp before its entry is freed
invariant "line in an MSHR and cf_comp at once"
  forall m: MshrIdx do
    mshr[m].valid -> !exists i: 0..CompCount-1 do
                        i < compCount & comp[i].line = mshr[m].line
                        & !(mshr[m].state = MsFast & !comp[i].ready)
                      endexists
  endforall;

invariant "one cf_comp entry per line"
  forall i: 0..CompCount-1 do forall j: 0..CompCount-1 do
    (i < j & j < compCount) -> comp[i].line != comp[j].line
  endforall endforall;

invariant "MSHR credits balance"
  CreditsHeld() = MshrCount;

-- Only an entry that no demand joined sets the prefetched bit.
invariant "prefetched line is dirty"
  set.valid -> !(set.prefetched & set.dirty);

invariant "memory read passes a write-back"
  forall m: MshrIdx do
    (mshr[m].valid & mshr[m].state = MsRead) -> !AnyWb(mshr[m].line)
  endforall;

-- DATA

invariant "acknowledged write lost"
  forall l: Line do
    writeFailed[l] | (Newest(l) != AgeBad & Newest(l) <= lastAck[l])
  endforall;

invariant "settled line does not hold its last write"
  forall l: Line do
    (Settled(l) & !writeFailed[l]) -> Visible(l) = 0
  endforall;

-- PROGRESS

liveness "every accepted request completes"
  busy = 0 & ingressCount = 0 & maint.state = MtIdle & eccCount = 0;

const
  LineCount: 2;
  RequestCount: 2;
  InFlightLimit: 3;       -- outstanding requests plus acknowledged writes not yet merged
  MshrCount: 2;
  TargetCount: 2;
  WbufCount: 2;
  TrackerCount: 2;
  CompCount: 2;
  IngressDepth: 2;
  PrefetchLimit: 1;       -- prefetches in ingress and T0..T3
  IngressLimit: IngressDepth + PrefetchLimit;
  DataDepth: 1;           -- reads of a bad line between T3 and their ECC request
  EccQueueDepth: 3;       -- one request per upstream ID and per place in the data path
  EccSettle: 3;           -- offered cycles before the ECC line check counts
  AgeStale: 4;
  AgeBad: 5;

  -- PARTS
  -- The whole model does not finish in five minutes, so each run leaves out one part.
  FastPath: true;           -- fills with read targets alone may take the fast path
  VictimDelay: true;        -- victim data reaches its write-back entry after T3
  TrackerDelay: true;       -- B comes after the issue, else with it
  EccErrors: true;          -- one uncorrectable error in a clean line, ECC invalidation
  Prefetch: true;           -- prefetch passes, flagged MSHR entries and prefetched lines
  Bypass: true;             -- T2 may mark a clean fill from memory bypassed

  -- RULE SWITCHES
  -- Each switch removes one rule of the design. All are false in the checked
  -- model. Setting one must produce a counterexample.
  NoMshrFirst: false;       -- DR1
  NoClosingWait: false;     -- DR2
  NoFastPathCheck: false;   -- SR1
  NoClosingDelay: false;    -- closing check in the cycle of the first beat
  NoInterlock: false;       -- T2 follows every pass of its set into T3
  NoPrefetchHitHold: false; -- a partial write hit that clears the prefetched bit releases T2
  NoForwarding: false;      -- T2 takes the T1 array read
  NoDropOlder: false;       -- a new write-back leaves the line's unissued entry in place
  NoForwardWait: false;     -- a miss forwards from an entry still waiting for victim data
  NoEccIngressStop: false;  -- T0 grants ingress while the ECC queue offers a request
  NoEccBusyCheck: false;    -- T0 grants an ECC invalidation whose line is in T0..T3
  NoEccCleanCheck: false;   -- the ECC invalidation drops the line whatever its state
  NoEccInstallWait: false;  -- the ECC line check leaves out cf_comp and the MSHRs
  NoTrackerWait: false;     -- an entry issues while a tracker of its line is busy
  NoPrefetchJoinClear: false; -- PF2, a joined prefetch entry keeps its flag and installs clean
  NoPrefetchDrop: false;    -- a prefetch pass allocates whatever its line has
  NoBypassBitCheck: false;  -- every candidate install releases T2, bypassed or not

type
  Line: scalarset(LineCount);
  MshrIdx: scalarset(MshrCount);
  WbIdx: scalarset(WbufCount);
  TrkIdx: scalarset(TrackerCount);
  Age: 0..AgeBad;
  Stage: 0..3;

  RequestKind: enum { ReqRead, ReqPartial, ReqPrefetch };
  Request: record
    kind: RequestKind;
    line: Line;
    age: Age;
  end;

  OpKind: enum { OpRead, OpPartial, OpInstall, OpEccInv, OpPrefetch };
  Source: enum { SrcMemory, SrcWbuf, SrcCache };
  Op: record
    valid: boolean;
    kind: OpKind;
    line: Line;
    age: Age;
    dirty: boolean;       -- install
    source: Source;       -- install
    prefetched: boolean;  -- install: a clean prefetch fill
    clean: boolean;       -- install: a bypass candidate
    aware: boolean;       -- install: the policy would bypass it
    bypass: boolean;      -- T2 result: the install leaves without writing
    readValid: boolean;   -- T1 array read, kept only without forwarding
    readLine: Line;
    hit: boolean;         -- T2 result
    occupied: boolean;    -- T2 result: the way holds another line
    hitPrefetched: boolean;  -- T2 result: the line hit has its prefetched bit set
    stale: boolean;       -- T2 result taken in a cycle in which T3 wrote the set
  end;

  -- MsBeat: first beat in, last beat to come. MsComplete: line buffer full, waiting for
  -- its walk.
  MshrState: enum { MsRead, MsLocal, MsBeat, MsComplete };
  TargetKind: enum { TgRead, TgPartial };
  Target: record
    kind: TargetKind;
    age: Age;
  end;
  Mshr: record
    valid: boolean;
    line: Line;
    source: Source;
    state: MshrState;
    data: Age;
    count: 0..TargetCount;
    target: array [0..TargetCount-1] of Target;
    prefetch: boolean;    -- allocated by a prefetch pass and joined by no demand
    lineClear: boolean;   -- registered: closing and not in T0..T3 in the last cycle
    committed: boolean;   -- registered: picked for its walk
  end;

  CompEntry: record
    line: Line;
    data: Age;
    dirty: boolean;
    source: Source;
    prefetched: boolean;
    clean: boolean;
    aware: boolean;
    ready: boolean;
    issued: boolean;
  end;

  WbEntry: record
    valid: boolean;
    line: Line;
    data: Age;            -- the victim data, known at T3 because cf_data runs in order
    waiting: boolean;     -- the victim read has not returned yet
    dropped: boolean;     -- replaced by a newer write-back
    follows: boolean;     -- dropped: the write that replaced it has not had its B
    successorIssued: boolean;
    successor: WbIdx;
    successorTracker: TrkIdx;
  end;

  -- A tracker holds an issued write until its B. Memory takes the data with the B.
  Tracker: record
    valid: boolean;
    line: Line;
    data: Age;
  end;

  CacheSet: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Age;
    bad: boolean;         -- holds a sub-block with an uncorrectable error
    prefetched: boolean;
  end;

  -- one event from outside the tagpipe per cycle
  -- The Aware events hand a candidate to cf_comp that T2 will bypass unless
  -- its line is present, which leaves the policy, the install count and the
  -- victim need free.
  Event: enum { EvNone, EvFillOk, EvLastBeat, EvLastBeatAware, EvLocal, EvHandOff,
                EvHandOffAware, EvWbIssue, EvWbDone, EvVictimData, EvCompDone, EvError,
                EvDataDone };
  Arrival: enum { AccNone, AccRead, AccPartial, AccPrefetch };

var
  set: CacheSet;
  memory: array [Line] of Age;
  lastAck: array [Line] of Age;
  busy: 0..RequestCount;
  credit: 0..MshrCount;
  ingress: array [0..IngressLimit-1] of Request;
  ingressCount: 0..IngressLimit;
  stage: array [Stage] of Op;
  mshr: array [MshrIdx] of Mshr;
  comp: array [0..CompCount-1] of CompEntry;
  compCount: 0..CompCount;
  wb: array [WbIdx] of WbEntry;
  trk: array [TrkIdx] of Tracker;
  creditReturn: boolean;  -- registered credit of a prefetch pass dropped at T3
  errorSeen: boolean;
  dataLine: array [0..DataDepth-1] of Line;  -- failing reads still in the data path
  dataCount: 0..DataDepth;
  ecc: array [0..EccQueueDepth-1] of Line;
  eccCount: 0..EccQueueDepth;
  eccClear: boolean;      -- registered: the head's line is in no stage, cf_comp or MSHR
  eccOffered: 0..EccSettle + 1;  -- cycles the head has been offered and not taken

-- VERSION AGES
-- Version age per line, 0 being the newest accepted write.

function Inc(a: Age): Age;
begin
  if a = AgeBad then return AgeBad; endif;
  if a >= AgeStale then return AgeStale; endif;
  return a + 1;
end;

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

function Newer(a: Age; b: Age): Age;
begin
  if a = AgeBad then return b; endif;
  if b = AgeBad then return a; endif;
  if a < b then return a; endif;
  return b;
end;

procedure Bump(l: Line);
begin
  if set.valid & set.line = l then set.data := Inc(set.data); endif;
  memory[l] := Inc(memory[l]);
  lastAck[l] := Inc(lastAck[l]);
  for i: 0..IngressLimit-1 do
    if i < ingressCount & ingress[i].line = l & ingress[i].kind != ReqPrefetch then
      ingress[i].age := Later(ingress[i].age);
    endif;
  endfor;
  for s: Stage do
    if stage[s].valid & stage[s].line = l & stage[s].kind != OpEccInv & stage[s].kind != OpPrefetch then
      if stage[s].kind = OpInstall then
        stage[s].age := Inc(stage[s].age);
      else
        stage[s].age := Later(stage[s].age);
      endif;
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
    if i < compCount & comp[i].line = l then comp[i].data := Inc(comp[i].data); endif;
  endfor;
  for e: WbIdx do
    if wb[e].valid & wb[e].line = l then wb[e].data := Inc(wb[e].data); endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then trk[t].data := Inc(trk[t].data); endif;
  endfor;
end;

-- LOOKUPS

function Present(l: Line): boolean;
begin
  return set.valid & set.line = l;
end;

function InStages(l: Line): boolean;
begin
  return exists s: Stage do stage[s].valid & stage[s].line = l endexists;
end;

function InComp(l: Line): boolean;
begin
  return exists i: 0..CompCount-1 do i < compCount & comp[i].line = l endexists;
end;

function HasMshr(l: Line): boolean;
begin
  return exists m: MshrIdx do mshr[m].valid & mshr[m].line = l endexists;
end;

function Closing(m: MshrIdx): boolean;
begin
  return mshr[m].state = MsBeat | mshr[m].state = MsComplete;
end;

function HasWriteTarget(m: MshrIdx): boolean;
begin
  return exists t: 0..TargetCount-1 do
           t < mshr[m].count & mshr[m].target[t].kind = TgPartial
         endexists;
end;

function AckedPending(): 0..MshrCount * TargetCount;
var n: 0..MshrCount * TargetCount;
begin
  n := 0;
  for m: MshrIdx do
    for t: 0..TargetCount-1 do
      if mshr[m].valid & t < mshr[m].count & mshr[m].target[t].kind = TgPartial then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function TrackerOf(l: Line): boolean;
begin
  return exists t: TrkIdx do trk[t].valid & trk[t].line = l endexists;
end;

-- Any entry or tracker of the line, a dropped entry included, blocks a memory
-- read of it.
function WbOf(l: Line): boolean;
begin
  return TrackerOf(l) | exists e: WbIdx do wb[e].valid & wb[e].line = l endexists;
end;

-- At most one entry of a line is not dropped, and it is unissued, because an issued
-- entry has moved to a tracker. A miss forwards from it once its victim data is in.
function ForwardFrom(l: Line): boolean;
begin
  return exists e: WbIdx do
           wb[e].valid & wb[e].line = l & !wb[e].dropped & (NoForwardWait | !wb[e].waiting)
         endexists;
end;

function FreeEntries(): 0..WbufCount;
var n: 0..WbufCount;
begin
  n := 0;
  for e: WbIdx do
    if !wb[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

-- DR5 is prevented by the first condition, DR2 and SR1 by the closing hold.
-- Writes bring their beats with them here, so DR5 itself is only seen in the
-- message model. The closing bit is registered, so a request can still be
-- dispatched in the cycle of the first beat.
function Held(i: 0..IngressLimit-1): boolean;
var l: Line;
begin
  l := ingress[i].line;
  -- a queued prefetch is never an older entry of its line (PF1)
  if exists j: 0..IngressLimit-1 do
       j < i & ingress[j].line = l & ingress[j].kind != ReqPrefetch
     endexists then
    return true;
  endif;
  if InStages(l) | InComp(l) then return true; endif;
  if eccOffered > 0 & ecc[0] = l then return true; endif;  -- offered ECC line, from its second cycle
  return exists n: MshrIdx do
           mshr[n].valid & mshr[n].line = l & (Closing(n) | mshr[n].count = TargetCount)
         endexists;
end;

-- A read of a bad clean line needs room for its command, which asks for the
-- ECC invalidation when it has passed the data path.
function FailingRead(): boolean;
begin
  return stage[3].valid & (stage[3].kind = OpRead | stage[3].kind = OpPartial) & stage[3].hit
         & !HasMshr(stage[3].line) & set.valid & set.bad & !set.dirty;
end;

-- A pass with k write-backs leaves when the buffer reports k free entries from
-- registered state. The set holds one line, so k is 0 or 1. The RTL keeps one more
-- entry for the partial lines of cf_mshr, which this model leaves out.
function T3Ready(): boolean;
begin
  if FailingRead() then return dataCount < DataDepth; endif;
  if !stage[3].valid | stage[3].kind != OpInstall then return true; endif;
  if stage[3].bypass | stage[3].hit | !set.valid | !set.dirty then return true; endif;
  return FreeEntries() > 0;
end;

-- ACTIONS

procedure CheckRead(got: Age; expect: Age);
begin
  assert got != AgeBad "read returns corrupt data";
  assert got = expect "read does not see exactly the writes accepted before it";
end;

procedure Ack(l: Line; age: Age);
begin
  lastAck[l] := Newer(lastAck[l], age);
  busy := busy - 1;
end;

procedure AddTarget(m: MshrIdx; kind: TargetKind; age: Age);
var t: 0..TargetCount;
begin
  t := mshr[m].count;
  assert t < TargetCount "target list overflow";
  mshr[m].target[t].kind := kind;
  mshr[m].target[t].age := age;
  mshr[m].count := t + 1;
end;

procedure FreeMshr(m: MshrIdx);
begin
  undefine mshr[m];
  mshr[m].valid := false;
  credit := credit + 1;
end;

procedure RemoveComp(i: 0..CompCount-1);
begin
  for j: 0..CompCount-1 do
    if j >= i & j + 1 < compCount then comp[j] := comp[j + 1]; endif;
  endfor;
  compCount := compCount - 1;
  undefine comp[compCount];
end;

procedure PushComp(l: Line; data: Age; dirty: boolean; source: Source; prefetched: boolean;
                   clean: boolean; aware: boolean);
begin
  undefine comp[compCount];
  comp[compCount].line := l;
  comp[compCount].data := data;
  comp[compCount].dirty := dirty;
  comp[compCount].source := source;
  comp[compCount].prefetched := prefetched;
  comp[compCount].clean := clean;
  comp[compCount].aware := aware;
  comp[compCount].ready := false;
  comp[compCount].issued := false;
  compCount := compCount + 1;
end;

procedure Allocate(l: Line; kind: TargetKind; age: Age; fromCache: boolean);
var found: boolean;
begin
  found := false;
  for m: MshrIdx do
    if !found & !mshr[m].valid then
      found := true;
      undefine mshr[m];
      mshr[m].valid := true;
      mshr[m].line := l;
      mshr[m].count := 0;
      mshr[m].prefetch := false;
      if fromCache & !set.bad then
        mshr[m].source := SrcCache;
        mshr[m].state := MsLocal;
        mshr[m].data := set.data;
      elsif ForwardFrom(l) then
        mshr[m].source := SrcWbuf;
        mshr[m].state := MsLocal;
        for e: WbIdx do
          if wb[e].valid & wb[e].line = l & !wb[e].dropped then
            mshr[m].data := wb[e].waiting ? AgeBad : wb[e].data;
          endif;
        endfor;
      else
        mshr[m].source := SrcMemory;
        mshr[m].state := MsRead;
      endif;
      -- A bad old line is dropped and the line refetched. It stays cached until
      -- its ECC invalidation.
      if fromCache & set.bad then mshr[m].source := SrcCache; endif;
      mshr[m].lineClear := false;
      mshr[m].committed := false;
      AddTarget(m, kind, age);
    endif;
  endfor;
  assert found "no free MSHR at the decision stage";
end;

-- A prefetch entry reads memory and has no target.
procedure AllocatePrefetch(l: Line);
var found: boolean;
begin
  found := false;
  for m: MshrIdx do
    if !found & !mshr[m].valid then
      found := true;
      undefine mshr[m];
      mshr[m].valid := true;
      mshr[m].line := l;
      mshr[m].count := 0;
      mshr[m].prefetch := true;
      mshr[m].source := SrcMemory;
      mshr[m].state := MsRead;
      mshr[m].lineClear := false;
      mshr[m].committed := false;
    endif;
  endfor;
  assert found "no free MSHR at the decision stage";
end;

-- A dropped entry that followed entry e into the chain no longer waits for it.
procedure FreeEntry(e: WbIdx);
begin
  undefine wb[e];
  wb[e].valid := false;
  for f: WbIdx do
    if wb[f].valid & wb[f].follows & !wb[f].successorIssued & wb[f].successor = e then
      wb[f].follows := false;
    endif;
  endfor;
end;

procedure Settle();
begin
  for round: 1..WbufCount do
    for f: WbIdx do
      if wb[f].valid & wb[f].dropped & !wb[f].waiting & !wb[f].follows then FreeEntry(f); endif;
    endfor;
  endfor;
end;

-- A new write-back takes a free entry and drops the line's unissued one. The dropped
-- entry stays until its data has arrived and the write that replaced it has had its
-- B. The victim read is queued behind the pass, so the new entry waits for its data.
procedure WriteBack(l: Line; data: Age);
var done: boolean;
var slot: WbIdx;
begin
  done := false;
  for e: WbIdx do
    if !done & !wb[e].valid then
      done := true;
      slot := e;
    endif;
  endfor;
  assert done "no write-back entry at the decision stage";
  for e: WbIdx do
    if !NoDropOlder & e != slot & wb[e].valid & wb[e].line = l & !wb[e].dropped then
      wb[e].dropped := true;
      wb[e].follows := true;
      wb[e].successorIssued := false;
      wb[e].successor := slot;
    endif;
  endfor;
  undefine wb[slot];
  wb[slot].valid := true;
  wb[slot].line := l;
  wb[slot].data := data;
  wb[slot].waiting := VictimDelay;
  wb[slot].dropped := false;
  wb[slot].follows := false;
end;

-- ISSUE AND B
-- An issued entry gives its data to the master and keeps only its line in a
-- tracker until the B. A line's newer entry waits for that B.
function IssueValid(e: WbIdx): boolean;
begin
  return wb[e].valid & !wb[e].waiting & !wb[e].dropped
         & (NoTrackerWait | !TrackerOf(wb[e].line))
         & exists t: TrkIdx do !trk[t].valid endexists;
end;

procedure Issue(e: WbIdx; var slot: TrkIdx);
var done: boolean;
begin
  done := false;
  for t: TrkIdx do
    if !done & !trk[t].valid then
      done := true;
      slot := t;
    endif;
  endfor;
  trk[slot].valid := true;
  trk[slot].line := wb[e].line;
  trk[slot].data := wb[e].data;
  for f: WbIdx do
    if wb[f].valid & wb[f].follows & !wb[f].successorIssued & wb[f].successor = e then
      wb[f].successorIssued := true;
      undefine wb[f].successor;
      wb[f].successorTracker := slot;
    endif;
  endfor;
  undefine wb[e];
  wb[e].valid := false;
end;

procedure Complete(t: TrkIdx);
begin
  memory[trk[t].line] := trk[t].data;
  for f: WbIdx do
    if wb[f].valid & wb[f].follows & wb[f].successorIssued & wb[f].successorTracker = t then
      wb[f].follows := false;
    endif;
  endfor;
  undefine trk[t];
  trk[t].valid := false;
  Settle();
end;

-- INTERLOCK
-- Whether the pass in T3 writes rows of its set, from its kind, its T2 hit, the
-- prefetched bit of the line hit and the MSHR match, and for an install from
-- its registered bypass bit. A read hit writes the LRU
-- bits, which this model does not hold. A demand hit on a prefetched line
-- clears the bit with a tag-row write.
function WritesRows(op: Op): boolean;
begin
  switch op.kind
  case OpInstall:
    return !op.bypass & !(NoBypassBitCheck & op.clean);
  case OpEccInv:
    return true;
  case OpRead:
    return op.hit & !HasMshr(op.line);
  case OpPartial:
    return op.hit & !HasMshr(op.line) & op.hitPrefetched & !NoPrefetchHitHold;
  else
    return false;
  endswitch;
end;

-- T3 acts on the T2 result, as the RTL does, so a stale set state shows up
-- as one of the errors below. wrote tells whether the set changed.
procedure Decide(op: Op; var wrote: boolean);
var joined: boolean;
begin
  joined := false;
  wrote := false;
  if op.kind = OpEccInv then
    if op.hit then
      if !Present(op.line) then error "ECC invalidation hits the slots of another line"; endif;
      if NoEccCleanCheck | (!set.dirty & set.bad) then
        undefine set;
        set.valid := false;
        wrote := true;
      endif;
    endif;
    return;
  endif;

  -- A prefetch pass is dropped when its line is valid, has an MSHR entry or
  -- has any write-back entry or tracker. Its credit comes back a cycle later.
  if op.kind = OpPrefetch then
    if !NoPrefetchDrop & (op.hit | HasMshr(op.line) | WbOf(op.line)) then
      creditReturn := true;
    else
      AllocatePrefetch(op.line);
    endif;
    return;
  endif;

  if FailingRead() then
    dataLine[dataCount] := op.line;
    dataCount := dataCount + 1;
  endif;

  if op.kind = OpInstall then
    assert !HasMshr(op.line) "install meets an MSHR of its line";
    -- T3 does not recheck a bypass, and the compressor entry is freed
    if op.bypass then
      assert op.clean & !op.hit & !Present(op.line) "bypassed install is no candidate";
      assert compCount > 0 & comp[0].issued & comp[0].line = op.line
        "install is not the oldest in cf_comp";
      RemoveComp(0);
      return;
    endif;
    if op.hit then
      if op.source != SrcCache then error "fill installs onto a present line"; endif;
      if !Present(op.line) then error "install rewrites slots of another line"; endif;
    elsif op.occupied then
      if Present(op.line) then error "install evicts its own line"; endif;
      if set.valid & set.dirty then WriteBack(set.line, set.data); endif;
    elsif set.valid then
      error "install overwrites a line it did not evict";
    endif;
    set.valid := true;
    set.line := op.line;
    set.dirty := op.dirty;
    set.data := op.age;
    set.bad := false;
    set.prefetched := op.prefetched;
    wrote := true;
    assert compCount > 0 & comp[0].issued & comp[0].line = op.line "install is not the oldest in cf_comp";
    RemoveComp(0);
    return;
  endif;

  -- DR1 is prevented by an MSHR match taking precedence over the tag hit. The
  -- first demand join of a prefetch entry clears its flag (PF2).
  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = op.line & (!NoMshrFirst | !op.hit) then
      joined := true;
      AddTarget(m, op.kind = OpRead ? TgRead : TgPartial, op.age);
      if !NoPrefetchJoinClear then mshr[m].prefetch := false; endif;
      if op.kind = OpPartial then Ack(op.line, op.age); endif;
      credit := credit + 1;
    endif;
  endfor;
  if joined then return; endif;

  if op.hit then
    if !Present(op.line) then error "hit on slots of another line"; endif;
    if set.prefetched then
      set.prefetched := false;
      wrote := true;
    endif;
    if op.kind = OpRead then
      -- a bad line answers SLVERR and carries no data
      if !set.bad then CheckRead(set.data, op.age); endif;
      busy := busy - 1;
      credit := credit + 1;
    else
      Allocate(op.line, TgPartial, op.age, true);
      Ack(op.line, op.age);
    endif;
  else
    Allocate(op.line, op.kind = OpRead ? TgRead : TgPartial, op.age, false);
    if op.kind = OpPartial then Ack(op.line, op.age); endif;
  endif;
end;

-- An entry that no demand joined installs clean with the prefetched bit (PF2).
procedure HandOff(m: MshrIdx; aware: boolean);
var data: Age;
var dirty: boolean;
begin
  data := mshr[m].data;
  dirty := mshr[m].source = SrcCache;
  for t: 0..TargetCount-1 do
    if t < mshr[m].count then
      if mshr[m].target[t].kind = TgRead then
        CheckRead(data, mshr[m].target[t].age);
        busy := busy - 1;
      else
        data := Merge(data, mshr[m].target[t].age);
        dirty := true;
      endif;
    endif;
  endfor;
  if mshr[m].prefetch then dirty := false; endif;
  PushComp(mshr[m].line, data, dirty, mshr[m].source, mshr[m].prefetch,
           Bypass & mshr[m].source = SrcMemory & !HasWriteTarget(m), aware);
  FreeMshr(m);
end;

-- Events that arrive from outside the tagpipe. The busy test is on the
-- stages as they were at the start of the cycle.
procedure Deliver(event: Event; m: MshrIdx; e: WbIdx; var busyLine: array [Line] of boolean);
begin
  switch event
  case EvFillOk:
    -- The closing bit is visible from the next cycle.
    mshr[m].data := memory[mshr[m].line];
    mshr[m].state := MsBeat;
  case EvLastBeat, EvLastBeatAware:
    -- SR1 is prevented by taking the fast path only when no operation on the
    -- line is in T0..T3 at the last beat, a cycle or more after the first,
    -- when ingress already sees the closing bit.
    if FastPath & !HasWriteTarget(m) & (NoFastPathCheck | !busyLine[mshr[m].line])
       & compCount < CompCount then
      PushComp(mshr[m].line, mshr[m].data, false, SrcMemory, mshr[m].prefetch, Bypass,
               event = EvLastBeatAware);
      comp[compCount - 1].ready := true;
      for t: 0..TargetCount-1 do
        if t < mshr[m].count & mshr[m].target[t].kind = TgRead then
          CheckRead(mshr[m].data, mshr[m].target[t].age);
          busy := busy - 1;
        endif;
      endfor;
      FreeMshr(m);
    else
      mshr[m].state := MsComplete;
    endif;
  case EvLocal:
    mshr[m].state := MsComplete;
  case EvHandOff, EvHandOffAware:
    HandOff(m, event = EvHandOffAware);
  case EvVictimData:
    wb[e].waiting := false;
    Settle();
  case EvError:
    -- T3 may have placed a dirty line in this cycle, which is left alone
    if set.valid & !set.dirty then set.bad := true; endif;
    errorSeen := true;
  case EvDataDone:
    -- The queue is never full when a request arrives, so none is dropped.
    assert eccCount < EccQueueDepth "ECC request queue overflow";
    ecc[eccCount] := dataLine[0];
    eccCount := eccCount + 1;
    for i: 0..DataDepth-1 do
      if i + 1 < dataCount then dataLine[i] := dataLine[i + 1]; endif;
    endfor;
    dataCount := dataCount - 1;
    undefine dataLine[dataCount];
  case EvCompDone:
    for i: 0..CompCount-1 do
      if i < compCount & !comp[i].ready
         & !exists j: 0..CompCount-1 do j < i & !comp[j].ready endexists then
        comp[i].ready := true;
      endif;
    endfor;
  else
  endswitch;
end;

-- The walk of an entry starts two cycles after a cycle in which its line was
-- closing and out of T0..T3 (DR2): the check is registered, then the pick. The
-- hand-off to cf_comp follows at any later cycle.
function HandOffValid(m: MshrIdx): boolean;
begin
  return mshr[m].valid & mshr[m].state = MsComplete & mshr[m].committed & compCount < CompCount;
end;

function MshrEventValid(event: Event; m: MshrIdx): boolean;
begin
  switch event
  case EvFillOk:
    return mshr[m].valid & mshr[m].state = MsRead & !WbOf(mshr[m].line);
  case EvLastBeat:
    return mshr[m].valid & mshr[m].state = MsBeat;
  case EvLastBeatAware:
    return Bypass & mshr[m].valid & mshr[m].state = MsBeat & !HasWriteTarget(m);
  case EvLocal:
    return mshr[m].valid & mshr[m].state = MsLocal;
  case EvHandOff:
    return HandOffValid(m);
  case EvHandOffAware:
    return Bypass & HandOffValid(m) & mshr[m].source = SrcMemory & !HasWriteTarget(m);
  else
    return false;
  endswitch;
end;

function CompDoneValid(): boolean;
begin
  return exists i: 0..CompCount-1 do i < compCount & !comp[i].ready endexists;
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

function PrefetchesOut(): 0..IngressLimit + 4;
var n: 0..IngressLimit + 4;
begin
  n := QueuedPrefetches();
  for s: Stage do
    if stage[s].valid & stage[s].kind = OpPrefetch then n := n + 1; endif;
  endfor;
  return n;
end;

-- Demand requests have room of their own, because a prefetch is inserted only
-- while many queue entries are free.
function ArrivalValid(arrival: Arrival): boolean;
begin
  switch arrival
  case AccNone:
    return true;
  case AccPrefetch:
    return Prefetch & PrefetchesOut() < PrefetchLimit;
  else
    return busy < RequestCount & ingressCount - QueuedPrefetches() < IngressDepth
           & busy + 1 + AckedPending() <= InFlightLimit;
  endswitch;
end;

procedure Accept(kind: RequestKind; l: Line);
begin
  if kind = ReqPartial then Bump(l); endif;
  undefine ingress[ingressCount];
  ingress[ingressCount].kind := kind;
  ingress[ingressCount].line := l;
  if kind != ReqPrefetch then
    ingress[ingressCount].age := 0;
    busy := busy + 1;
  endif;
  ingressCount := ingressCount + 1;
end;

-- START STATE

startstate
  undefine set;
  set.valid := false;
  for l: Line do
    memory[l] := 0;
    lastAck[l] := 0;
  endfor;
  busy := 0;
  credit := MshrCount;
  undefine ingress;
  ingressCount := 0;
  for s: Stage do
    undefine stage[s];
    stage[s].valid := false;
  endfor;
  for m: MshrIdx do
    undefine mshr[m];
    mshr[m].valid := false;
  endfor;
  undefine comp;
  compCount := 0;
  for e: WbIdx do
    undefine wb[e];
    wb[e].valid := false;
  endfor;
  for t: TrkIdx do
    undefine trk[t];
    trk[t].valid := false;
  endfor;
  creditReturn := false;
  errorSeen := false;
  undefine dataLine;
  dataCount := 0;
  undefine ecc;
  eccCount := 0;
  eccClear := false;
  eccOffered := 0;
endstartstate;

-- CLOCK CYCLE
-- One rule firing is one clock cycle. Every decision in it reads the
-- registers as they stood at the start of the cycle.

procedure Cycle(arrival: Arrival; l: Line; event: Event; m: MshrIdx; e: WbIdx; t: TrkIdx);
  var busyLine: array [Line] of boolean;
  var startSet: CacheSet;
  var hold: boolean;
  var wrote: boolean;
  var returning: boolean;
  var install: boolean;
  var eccGrant: boolean;
  var eccOffer: boolean;
  var eccTaken: boolean;
  var dispatch: boolean;
  var pick: 0..IngressLimit-1;
  var stall: boolean;
  var decided: Op;
  var taken: TrkIdx;
  var entering: Op;
  var request: Request;
  var tracked: array [MshrIdx] of boolean;
  var clearNext: array [MshrIdx] of boolean;
  var commitNext: array [MshrIdx] of boolean;
  begin
    -- STATE AT THE START OF THE CYCLE
    for k: Line do busyLine[k] := InStages(k); endfor;
    startSet := set;
    returning := creditReturn;
    creditReturn := false;
    for n: MshrIdx do
      tracked[n] := mshr[n].valid;
      clearNext[n] := false;
      commitNext[n] := false;
      if mshr[n].valid then
        clearNext[n] := Closing(n) & (NoClosingWait | !busyLine[mshr[n].line]);
        commitNext[n] := mshr[n].committed | (mshr[n].lineClear & mshr[n].state = MsComplete);
      endif;
    endfor;

    -- An entry picked for issue in this cycle is in its tracker before T3 can
    -- drop it, and a B frees its tracker before T3 looks the line up.
    if event = EvWbIssue then
      Issue(e, taken);
      if !TrackerDelay then Complete(taken); endif;
    endif;
    if event = EvWbDone then Complete(t); endif;

    -- T0 arbitration: installs, then the ECC invalidation, then ingress
    install := false;
    for i: 0..CompCount-1 do
      if i < compCount & !comp[i].issued & comp[i].ready
         & forall j: 0..CompCount-1 do j < i -> comp[j].issued endforall then
        install := true;
      endif;
    endfor;
    -- While the ECC queue offers a request, T0 grants no ingress pass. The
    -- request itself waits for its registered line check.
    eccOffer := eccCount > 0;
    eccGrant := eccOffer & eccClear;
    eccTaken := false;
    dispatch := false;
    for i: 0..IngressLimit-1 do
      if !dispatch & i < ingressCount & !Held(i) & credit > 0 & (eccCount = 0 | NoEccIngressStop) then
        dispatch := true;
        pick := i;
      endif;
    endfor;

    -- T3. A pass in T2 stays one more cycle behind a pass that writes rows of
    -- its set, which the set holds as one line here.
    stall := !T3Ready();
    hold := false;
    wrote := false;
    if stage[3].valid & !stall then
      hold := !NoInterlock & stage[2].valid & WritesRows(stage[3]);
      decided := stage[3];
      Decide(decided, wrote);
      if wrote & decided.stale then error "T3 writes the set from a T2 result older than the last write"; endif;
      undefine stage[3];
      stage[3].valid := false;
    endif;

    -- OUTSIDE EVENTS
    Deliver(event, m, e, busyLine);

    if !stall then
      -- T2 compare on the forwarded set state, or on the T1 read without it
      if stage[2].valid then
        if NoForwarding then
          stage[2].hit := stage[2].readValid & stage[2].readLine = stage[2].line;
          stage[2].occupied := stage[2].readValid & stage[2].readLine != stage[2].line;
        else
          stage[2].hit := startSet.valid & startSet.line = stage[2].line;
          stage[2].occupied := startSet.valid & startSet.line != stage[2].line;
        endif;
        stage[2].hitPrefetched := stage[2].hit & startSet.valid & startSet.prefetched;
        stage[2].stale := wrote;
        if stage[2].kind = OpInstall then stage[2].bypass := stage[2].aware & !stage[2].hit; endif;
      endif;

      -- T1 array read
      if NoForwarding & stage[1].valid then
        stage[1].readValid := startSet.valid;
        if startSet.valid then stage[1].readLine := startSet.line; endif;
      endif;
    endif;

    -- advance, unless T3 stalls or T2 recomputes in the next cycle with T3 empty.
    -- A held pass keeps its T1 read.
    if !stall & !hold then
      stage[3] := stage[2];
      undefine stage[3].readValid;
      undefine stage[3].readLine;
      stage[2] := stage[1];
      stage[1] := stage[0];
      undefine entering;
      entering.valid := false;
      if install then
        for i: 0..CompCount-1 do
          if !entering.valid & i < compCount & !comp[i].issued then
            comp[i].issued := true;
            entering.valid := true;
            entering.kind := OpInstall;
            entering.line := comp[i].line;
            entering.age := comp[i].data;
            entering.dirty := comp[i].dirty;
            entering.source := comp[i].source;
            entering.prefetched := comp[i].prefetched;
            entering.clean := comp[i].clean;
            entering.aware := comp[i].aware;
          endif;
        endfor;
      elsif eccGrant then
        eccTaken := true;
        entering.valid := true;
        entering.kind := OpEccInv;
        entering.line := ecc[0];
        for i: 0..EccQueueDepth-2 do
          if i + 1 < eccCount then ecc[i] := ecc[i + 1]; endif;
        endfor;
        eccCount := eccCount - 1;
        undefine ecc[eccCount];
      elsif dispatch then
        request := ingress[pick];
        for j: 0..IngressLimit-2 do
          if j >= pick & j + 1 < ingressCount then ingress[j] := ingress[j + 1]; endif;
        endfor;
        ingressCount := ingressCount - 1;
        undefine ingress[ingressCount];
        credit := credit - 1;
        entering.valid := true;
        entering.line := request.line;
        switch request.kind
        case ReqRead:
          entering.kind := OpRead;
          entering.age := request.age;
        case ReqPartial:
          entering.kind := OpPartial;
          entering.age := request.age;
        case ReqPrefetch:
          entering.kind := OpPrefetch;
        endswitch;
      endif;
      stage[0] := entering;
    endif;
    if hold then
      undefine stage[3];
      stage[3].valid := false;
      undefine stage[2].hit;
      undefine stage[2].occupied;
      undefine stage[2].hitPrefetched;
      undefine stage[2].stale;
      undefine stage[2].bypass;
    endif;

    if returning then credit := credit + 1; endif;

    -- Without the delay the check would also count in the cycle in which the
    -- entry becomes closing, while ingress can still dispatch to its line.
    if NoClosingDelay & (event = EvFillOk | event = EvLocal) & tracked[m] & mshr[m].valid then
      clearNext[m] := !busyLine[mshr[m].line];
    endif;

    -- ECC line check
    if eccOffer & !eccTaken then
      if eccOffered <= EccSettle then eccOffered := eccOffered + 1; endif;
    else
      eccOffered := 0;
    endif;

    -- T0 checks no line for an install, so the head also waits while its line is in
    -- cf_comp or an MSHR, whose hand-off becomes an install. The RTL counts the check
    -- from the fourth offered cycle because of full writes, which this model leaves
    -- out. The count is kept so that the grant comes as late as in the RTL.
    eccClear := eccCount > 0 & eccOffered > EccSettle;
    if eccClear & !NoEccBusyCheck then eccClear := !InStages(ecc[0]); endif;
    if eccClear & !NoEccInstallWait then eccClear := !InComp(ecc[0]) & !HasMshr(ecc[0]); endif;

    -- walk registers of the entries still present
    for n: MshrIdx do
      if mshr[n].valid & tracked[n] then
        mshr[n].lineClear := clearNext[n];
        mshr[n].committed := commitNext[n];
      endif;
    endfor;

    -- AR, AW or prefetch insert accepted this cycle
    switch arrival
    case AccRead:
      Accept(ReqRead, l);
    case AccPartial:
      Accept(ReqPartial, l);
    case AccPrefetch:
      Accept(ReqPrefetch, l);
    else
    endswitch;
  end;

-- An unused index is passed undefined and never read.
ruleset arrival: Arrival; l: Line do
  rule "cycle"
    ArrivalValid(arrival)
  ==>
  var none: MshrIdx;
  var noEntry: WbIdx;
  var noTracker: TrkIdx;
  begin
    Cycle(arrival, l, EvNone, none, noEntry, noTracker);
  end;

  rule "cycle, cf_comp done"
    ArrivalValid(arrival) & CompDoneValid()
  ==>
  var none: MshrIdx;
  var noEntry: WbIdx;
  var noTracker: TrkIdx;
  begin
    Cycle(arrival, l, EvCompDone, none, noEntry, noTracker);
  end;

  ruleset m: MshrIdx; event: Event do
    rule "cycle, MSHR event"
      ArrivalValid(arrival) & MshrEventValid(event, m)
    ==>
    var noEntry: WbIdx;
    var noTracker: TrkIdx;
    begin
      Cycle(arrival, l, event, m, noEntry, noTracker);
    end;
  endruleset;

  rule "cycle, uncorrectable error in a clean line"
    ArrivalValid(arrival) & EccErrors & !errorSeen & set.valid & !set.dirty
  ==>
  var none: MshrIdx;
  var noEntry: WbIdx;
  var noTracker: TrkIdx;
  begin
    Cycle(arrival, l, EvError, none, noEntry, noTracker);
  end;

  rule "cycle, failing read leaves the data path"
    ArrivalValid(arrival) & dataCount > 0
  ==>
  var none: MshrIdx;
  var noEntry: WbIdx;
  var noTracker: TrkIdx;
  begin
    Cycle(arrival, l, EvDataDone, none, noEntry, noTracker);
  end;

  ruleset e: WbIdx do
    rule "cycle, write-back issued"
      ArrivalValid(arrival) & IssueValid(e)
    ==>
    var none: MshrIdx;
    var noTracker: TrkIdx;
    begin
      Cycle(arrival, l, EvWbIssue, none, e, noTracker);
    end;

    rule "cycle, victim data"
      ArrivalValid(arrival) & wb[e].valid & wb[e].waiting
    ==>
    var none: MshrIdx;
    var noTracker: TrkIdx;
    begin
      Cycle(arrival, l, EvVictimData, none, e, noTracker);
    end;
  endruleset;

  ruleset t: TrkIdx do
    rule "cycle, write-back B"
      ArrivalValid(arrival) & trk[t].valid
    ==>
    var none: MshrIdx;
    var noEntry: WbIdx;
    begin
      Cycle(arrival, l, EvWbDone, none, noEntry, t);
    end;
  endruleset;
endruleset;

-- OWNERSHIP AND ORDER

invariant "one operation per line in T0..T3"
  forall s: Stage do forall t: Stage do
    (s < t & stage[s].valid & stage[t].valid) -> stage[s].line != stage[t].line
  endforall endforall;

invariant "one MSHR per line"
  forall m: MshrIdx do forall n: MshrIdx do
    (m != n & mshr[m].valid & mshr[n].valid) -> mshr[m].line != mshr[n].line
  endforall endforall;

invariant "line cached while its fill is in flight"
  forall m: MshrIdx do
    (mshr[m].valid & mshr[m].source != SrcCache) -> !Present(mshr[m].line)
  endforall
  & forall i: 0..CompCount-1 do
    (i < compCount & comp[i].source != SrcCache) -> !Present(comp[i].line)
  endforall;

invariant "one cf_comp entry per line"
  forall i: 0..CompCount-1 do forall j: 0..CompCount-1 do
    (i < j & j < compCount) -> comp[i].line != comp[j].line
  endforall endforall;

function CreditsHeld(): 0..2 * MshrCount + 5;
var n: 0..2 * MshrCount + 5;
begin
  n := credit;
  if creditReturn then n := n + 1; endif;
  for m: MshrIdx do
    if mshr[m].valid then n := n + 1; endif;
  endfor;
  for s: Stage do
    if stage[s].valid & stage[s].kind != OpInstall & stage[s].kind != OpEccInv then n := n + 1; endif;
  endfor;
  return n;
end;

invariant "MSHR credits balance"
  CreditsHeld() = MshrCount;

-- A prefetched line is clean, because only an entry that no demand joined sets the bit.
invariant "prefetched line is dirty"
  set.valid -> !(set.prefetched & set.dirty);

-- DATA

function Newest(l: Line): Age;
var v: Age;
begin
  v := memory[l];
  if Present(l) then v := Newer(v, set.data); endif;
  for m: MshrIdx do
    if mshr[m].valid & mshr[m].line = l then
      if !isundefined(mshr[m].data) then v := Newer(v, mshr[m].data); endif;
      for t: 0..TargetCount-1 do
        if t < mshr[m].count & mshr[m].target[t].kind = TgPartial then
          v := Newer(v, mshr[m].target[t].age);
        endif;
      endfor;
    endif;
  endfor;
  for i: 0..CompCount-1 do
    if i < compCount & comp[i].line = l then v := Newer(v, comp[i].data); endif;
  endfor;
  for e: WbIdx do
    if wb[e].valid & wb[e].line = l then v := Newer(v, wb[e].data); endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then v := Newer(v, trk[t].data); endif;
  endfor;
  return v;
end;

-- A bad line answers SLVERR, so the buffer and memory hold what a read gets.
-- An entry of the line is newer than its tracker.
function Visible(l: Line): Age;
begin
  if Present(l) & !set.bad then return set.data; endif;
  for e: WbIdx do
    if wb[e].valid & wb[e].line = l & !wb[e].dropped then return wb[e].data; endif;
  endfor;
  for t: TrkIdx do
    if trk[t].valid & trk[t].line = l then return trk[t].data; endif;
  endfor;
  return memory[l];
end;

function Settled(l: Line): boolean;
begin
  return !InStages(l) & !InComp(l) & !HasMshr(l)
         & !exists i: 0..IngressLimit-1 do i < ingressCount & ingress[i].line = l endexists;
end;

invariant "acknowledged write lost"
  forall l: Line do
    Newest(l) != AgeBad & Newest(l) <= lastAck[l]
  endforall;

invariant "settled line does not hold its last write"
  forall l: Line do
    Settled(l) -> Visible(l) = 0
  endforall;


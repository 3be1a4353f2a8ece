-- SIZES

const
  REQUEST_TRACKERS: 2;
  ADDR_COUNT: 3;
  WAY_COUNT: 2;
  RELEASE: true;
  MAINTENANCE: false;
  CONTINUATION: false;
  TRACKER_COUNT: REQUEST_TRACKERS + 2;
  EVICT: REQUEST_TRACKERS;
  MAINT: REQUEST_TRACKERS + 1;

  -- design rules under check, false shows the fault each one fixes
  COMPLETION_HANDOFF: true;
  EVICTION_HOLDS_WAY: true;

type
  Addr: scalarset(ADDR_COUNT);
  Way: 0..WAY_COUNT - 1;
  TrackerId: 0..TRACKER_COUNT - 1;
  RequestId: 0..REQUEST_TRACKERS - 1;
  QueueCount: 0..REQUEST_TRACKERS;
  Stage: 0..6;

  Phase: enum { Free, New, InPipe, Waiting, Woken, Busy, Continue, WaitEvictTracker, WaitWay };
  Pass: enum { FirstPass, WokenPass, ContinuePass };
  Op: enum { OpRead, OpRelease, OpEvict, OpMaint };
  Fill: enum { NoFill, AwaitMemory, Queued };

  Tracker: record
    phase: Phase;
    pass: Pass;
    op: Op;
    addr: Addr;
    ordered: boolean;
    tail: boolean;
    next: TrackerId;
    dirWay: Way;
    fillWay: Way;
    fill: Fill;
    continued: boolean;
    completing: boolean;
    wakeTarget: TrackerId;
    victimWay: Way;
    late: boolean;
    lateWay: Way;
  end;

  StageSlot: record
    valid: boolean;
    id: TrackerId;
  end;

  Tag: record
    valid: boolean;
    addr: Addr;
    filled: boolean;
  end;

  Entry: record
    valid: boolean;
    addr: Addr;
    reserved: boolean;
  end;

var
  tracker: array[TrackerId] of Tracker;
  stage: array[Stage] of StageSlot;
  newQueue: array[RequestId] of TrackerId;
  newCount: QueueCount;
  newStage: StageSlot;
  evictQueue: array[RequestId] of TrackerId;
  evictCount: QueueCount;
  tag: array[Way] of Tag;
  entry: array[Way] of Entry;
  rotate: Way;
  event: boolean;
  older: array[RequestId] of array[RequestId] of boolean;

-- HELPERS

function IsRequest(t: TrackerId): boolean;
begin
  return t < REQUEST_TRACKERS;
end;

function Active(t: TrackerId): boolean;
begin
  return tracker[t].phase != Free;
end;

function Recorded(w: Way): boolean;
begin
  for t: TrackerId do
    if Active(t) & !isundefined(tracker[t].dirWay) then
      if tracker[t].dirWay = w then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A way chosen for a chained eviction is held for the victim address.
function HeldFor(w: Way): boolean;
begin
  if EVICTION_HOLDS_WAY & Active(EVICT) & !isundefined(tracker[EVICT].victimWay) then
    return tracker[EVICT].victimWay = w;
  end;
  return false;
end;

function PendingFill(w: Way): boolean;
begin
  for t: TrackerId do
    if Active(t) & !isundefined(tracker[t].fillWay) then
      if tracker[t].fillWay = w then
        return true;
      end;
    end;
  end;
  return false;
end;

function InPipeline(t: TrackerId): boolean;
begin
  if newStage.valid then
    if newStage.id = t then
      return true;
    end;
  end;
  for s: Stage do
    if stage[s].valid then
      if stage[s].id = t then
        return true;
      end;
    end;
  end;
  return false;
end;

procedure ClearTracker(t: TrackerId);
begin
  undefine tracker[t];
  tracker[t].phase := Free;
end;

procedure StartTracker(t: TrackerId; op: Op; a: Addr);
begin
  undefine tracker[t];
  tracker[t].phase := New;
  tracker[t].pass := FirstPass;
  tracker[t].op := op;
  tracker[t].addr := a;
  tracker[t].ordered := false;
  tracker[t].tail := false;
  tracker[t].fill := NoFill;
  tracker[t].continued := false;
  tracker[t].completing := false;
  tracker[t].late := false;
end;

procedure NextRotate();
begin
  if rotate = WAY_COUNT - 1 then
    rotate := 0;
  else
    rotate := rotate + 1;
  end;
end;

function TailOf(a: Addr): TrackerId;
begin
  for t: TrackerId do
    if Active(t) & tracker[t].ordered & tracker[t].tail & tracker[t].addr = a then
      return t;
    end;
  end;
  error "chain has no tail";
end;

function ChainExists(a: Addr; self: TrackerId): boolean;
begin
  return exists t: TrackerId do
           t != self & Active(t) & tracker[t].ordered & tracker[t].addr = a
         endexists;
end;

procedure Wake(t: TrackerId);
begin
  assert tracker[t].phase = Waiting | tracker[t].phase = WaitWay
         | tracker[t].phase = WaitEvictTracker "tracker woken twice";
  tracker[t].phase := Woken;
  tracker[t].pass := WokenPass;
end;

-- COMPLETION

procedure Complete(t: TrackerId);
var n: TrackerId; first: TrackerId;
begin
  assert !InPipeline(t) "tracker completes with a pass in flight";

  if IsRequest(t) then
    for u: RequestId do
      if Active(u) & u != t then
        if older[u][t] then
          error "same-address requests complete out of arrival order";
        end;
      end;
    end;
    for u: RequestId do
      older[t][u] := false;
      older[u][t] := false;
    end;
  end;

  if !tracker[t].tail then
    n := tracker[t].next;
    Wake(n);
    if !isundefined(tracker[t].dirWay) then
      tracker[n].dirWay := tracker[t].dirWay;
    end;
  end;

  if t = EVICT & evictCount > 0 then
    first := evictQueue[0];
    for i: RequestId do
      if i + 1 < evictCount then
        evictQueue[i] := evictQueue[i + 1];
      end;
    end;
    evictCount := evictCount - 1;
    undefine evictQueue[evictCount];
    Wake(first);
  end;

  ClearTracker(t);
end;

-- SECOND HALF OF A PASS

procedure EvictPass(e: TrackerId);
var v: Way; r: TrackerId;
begin
  v := tracker[e].victimWay;
  r := tracker[e].wakeTarget;
  if entry[v].valid & entry[v].addr != tracker[e].addr then
    if !entry[v].reserved then
      error "eviction overwrites a way another address now holds";
    end;
  end;
  entry[v].valid := true;
  entry[v].addr := tracker[r].addr;
  entry[v].reserved := true;
  undefine tracker[e].victimWay;
  undefine tracker[e].wakeTarget;
  undefine tracker[e].dirWay;
  tracker[r].dirWay := v;
  Wake(r);
  tracker[e].phase := Busy;
end;

procedure ChooseDirWay(t: TrackerId);
var a: Addr; v: Way; found: boolean; y: Addr; tail: TrackerId;
begin
  a := tracker[t].addr;

  -- hit, or the way an eviction reserved
  for w: Way do
    if entry[w].valid & entry[w].addr = a then
      tracker[t].dirWay := w;
      entry[w].reserved := false;
      return;
    end;
  end;

  -- free way, or the held way of this very address
  for w: Way do
    if !entry[w].valid & !Recorded(w) then
      if !HeldFor(w) | tracker[EVICT].addr = a then
        entry[w].valid := true;
        entry[w].addr := a;
        entry[w].reserved := false;
        tracker[t].dirWay := w;
        return;
      end;
    end;
  end;

  if Active(EVICT) then
    assert evictCount < REQUEST_TRACKERS "eviction wait queue overflow";
    evictQueue[evictCount] := t;
    evictCount := evictCount + 1;
    tracker[t].phase := WaitEvictTracker;
    return;
  end;

  -- victim among unrecorded ways, by the rotating pointer
  found := false;
  for i: Way do
    if !found then
      v := (rotate + i) % WAY_COUNT;
      if entry[v].valid & !Recorded(v) & !HeldFor(v) then
        found := true;
      end;
    end;
  end;

  if found then
    y := entry[v].addr;
    assert !ChainExists(y, t) "unrecorded victim has a chain";
    StartTracker(EVICT, OpEvict, y);
    tracker[EVICT].phase := Busy;
    tracker[EVICT].ordered := true;
    tracker[EVICT].tail := true;
    entry[v].addr := a;
    entry[v].reserved := false;
    tracker[t].dirWay := v;
    NextRotate();
    return;
  end;

  -- every way recorded, the eviction joins the victim's chain
  v := rotate;
  NextRotate();
  assert entry[v].valid "recorded way is invalid";
  y := entry[v].addr;
  tail := TailOf(y);
  StartTracker(EVICT, OpEvict, y);
  tracker[EVICT].phase := Waiting;
  tracker[EVICT].ordered := true;
  tracker[EVICT].tail := true;
  tracker[EVICT].victimWay := v;
  tracker[EVICT].wakeTarget := t;
  tracker[tail].tail := false;
  tracker[tail].next := EVICT;
  tracker[t].phase := WaitWay;
end;

procedure ChooseCacheWay(t: TrackerId);
var a: Addr; v: Way; found: boolean;
begin
  a := tracker[t].addr;
  for w: Way do
    if tag[w].valid & tag[w].addr = a then
      return;
    end;
  end;
  found := false;
  for w: Way do
    if !found & !tag[w].valid & !PendingFill(w) then
      v := w;
      found := true;
    end;
  end;
  for i: Way do
    if !found then
      v := (rotate + i) % WAY_COUNT;
      if !PendingFill(v) then
        found := true;
      end;
    end;
  end;

  -- every way pending, the read is served without allocating
  if !found then
    tracker[t].fill := AwaitMemory;
    return;
  end;
  tag[v].valid := true;
  tag[v].addr := a;
  tag[v].filled := false;
  tracker[t].fillWay := v;
  tracker[t].fill := AwaitMemory;
end;

procedure Decide(t: TrackerId);
var a: Addr;
begin
  a := tracker[t].addr;

  if tracker[t].op = OpEvict & tracker[t].pass != ContinuePass then
    EvictPass(t);
    return;
  end;

  if tracker[t].pass = ContinuePass then
    -- dirty snoop data goes into the cache as dirty
    for w: Way do
      if tag[w].valid & tag[w].addr = a then
        if !tag[w].filled & isundefined(tracker[t].fillWay) then
          error "continuation writes a way whose fill is still queued";
        end;
      end;
    end;
    tracker[t].phase := Busy;
    return;
  end;

  switch tracker[t].op
  case OpRead:
    ChooseDirWay(t);
    if tracker[t].phase = WaitEvictTracker | tracker[t].phase = WaitWay then
      return;
    end;
    ChooseCacheWay(t);

  case OpRelease:
    for w: Way do
      if entry[w].valid & entry[w].addr = a then
        entry[w].valid := false;
        undefine entry[w].addr;
        entry[w].reserved := false;
      end;
    end;

  case OpMaint:
    for w: Way do
      if entry[w].valid & entry[w].addr = a then
        entry[w].valid := false;
        undefine entry[w].addr;
        entry[w].reserved := false;
      end;
      if tag[w].valid & tag[w].addr = a then
        assert tag[w].filled "maintenance invalidates a way with a fill queued";
        tag[w].valid := false;
        undefine tag[w].addr;
        tag[w].filled := false;
      end;
    end;
  endswitch;
  undefine tracker[t].dirWay;
  if tracker[t].op = OpRead then
    for w: Way do
      if entry[w].valid & entry[w].addr = a then
        tracker[t].dirWay := w;
      end;
    end;
  end;
  tracker[t].phase := Busy;
end;

-- ORDERING AT P2

procedure Order(t: TrackerId; handoff: array[TrackerId] of boolean; var keep: boolean);
var a: Addr; tail: TrackerId;
begin
  keep := true;
  if tracker[t].ordered then
    return;
  end;
  a := tracker[t].addr;
  if !ChainExists(a, t) then
    tracker[t].ordered := true;
    tracker[t].tail := true;
    return;
  end;
  tail := TailOf(a);
  tracker[t].ordered := true;
  tracker[t].tail := true;
  keep := false;

  -- the tail completes at this edge and has already read its empty next, so the joiner
  -- waits and is woken at the next edge with the record the tail kept
  if handoff[tail] then
    if COMPLETION_HANDOFF then
      tracker[t].phase := Waiting;
      tracker[t].late := true;
      if !isundefined(tracker[tail].dirWay) then
        tracker[t].lateWay := tracker[tail].dirWay;
      end;
    else
      tracker[t].phase := Waiting;
    end;
    return;
  end;
  tracker[tail].tail := false;
  tracker[tail].next := t;
  tracker[t].phase := Waiting;
end;

-- START

startstate
begin
  for t: TrackerId do
    ClearTracker(t);
  end;
  for s: Stage do
    stage[s].valid := false;
    undefine stage[s].id;
  end;
  undefine newQueue;
  newCount := 0;
  newStage.valid := false;
  undefine newStage.id;
  undefine evictQueue;
  evictCount := 0;
  for w: Way do
    tag[w].valid := false;
    undefine tag[w].addr;
    tag[w].filled := false;
    entry[w].valid := false;
    undefine entry[w].addr;
    entry[w].reserved := false;
  end;
  rotate := 0;
  event := false;
  for u: RequestId do
    for v: RequestId do
      older[u][v] := false;
    end;
  end;
end;

-- EVENTS WITHIN A CYCLE

ruleset r: RequestId; a: Addr; op: Op do
  rule "request leaves the router"
    !event & tracker[r].phase = Free & (op = OpRead | (RELEASE & op = OpRelease))
  ==>
  begin
    StartTracker(r, op, a);
    for u: RequestId do
      if u != r & Active(u) then
        if tracker[u].addr = a then
          older[u][r] := true;
        end;
      end;
    end;
    newQueue[newCount] := r;
    newCount := newCount + 1;
    event := true;
  end;
end;

ruleset a: Addr do
  rule "walker starts a maintenance action"
    MAINTENANCE & !event & tracker[MAINT].phase = Free
    & exists w: Way do
        (entry[w].valid & entry[w].addr = a) | (tag[w].valid & tag[w].addr = a)
      endexists
  ==>
  begin
    event := true;
    StartTracker(MAINT, OpMaint, a);
  end;
end;

ruleset t: TrackerId do
  rule "tracker completes"
    !event & tracker[t].phase = Busy & !tracker[t].completing & tracker[t].fill = NoFill
    & !InPipeline(t)
  ==>
  begin
    event := true;
    tracker[t].completing := true;
  end;

  rule "tracker needs a continuation pass"
    CONTINUATION & !event & tracker[t].phase = Busy & !tracker[t].completing & !tracker[t].continued
    & tracker[t].op = OpRead & !InPipeline(t)
  ==>
  begin
    event := true;
    tracker[t].continued := true;
    tracker[t].phase := Continue;
    tracker[t].pass := ContinuePass;
  end;

  rule "memory returns fill data"
    !event & tracker[t].phase = Busy & tracker[t].fill = AwaitMemory
  ==>
  begin
    event := true;
    if isundefined(tracker[t].fillWay) then
      tracker[t].fill := NoFill;
    else
      tracker[t].fill := Queued;
    end;
  end;
end;

-- CLOCK

-- A new request waits in the new request stage, or goes to P0 straight from the
-- queue when the stage is empty and P1 to P3 are empty.
function PipeQuiet(): boolean;
begin
  return !stage[1].valid & !stage[2].valid & !stage[3].valid;
end;

function Candidate(t: TrackerId): boolean;
begin
  if newStage.valid then
    if newStage.id = t then
      return true;
    end;
  end;
  if InPipeline(t) then
    return false;
  end;
  if tracker[t].phase = Woken | tracker[t].phase = Continue then
    return true;
  end;
  if t = MAINT & tracker[t].phase = New then
    return true;
  end;
  return !newStage.valid & PipeQuiet() & newCount > 0 & newQueue[0] = t;
end;

procedure PopNewQueue();
begin
  for i: RequestId do
    if i + 1 < newCount then
      newQueue[i] := newQueue[i + 1];
    end;
  end;
  newCount := newCount - 1;
  undefine newQueue[newCount];
end;

-- One set, so any operation in P1 to P3 is a set conflict, and the bank
-- conflict against P3 is covered by it.
function P0Advances(): boolean;
begin
  return stage[0].valid & !stage[1].valid & !stage[2].valid & !stage[3].valid;
end;

function P0Takes(): boolean;
begin
  return !stage[0].valid | P0Advances();
end;

procedure ClearNewStage();
begin
  newStage.valid := false;
  undefine newStage.id;
end;

procedure ClearStage(s: Stage);
begin
  stage[s].valid := false;
  undefine stage[s].id;
end;

procedure Clock(issue: boolean; pick: TrackerId);
var handoff: array[TrackerId] of boolean;
var late: array[TrackerId] of boolean;
var direct: boolean;
var keep: boolean;
var advance: boolean;
var written: boolean;
var t: TrackerId;
begin
  if stage[4].valid then
    assert !stage[1].valid & !stage[2].valid & !stage[3].valid
      "array read in flight across a write to its set";
  end;
  for u: TrackerId do
    handoff[u] := Active(u) & tracker[u].completing;
    late[u] := Active(u) & tracker[u].late;
  end;
  advance := P0Advances();

  -- P5 data read
  if stage[5].valid then
    t := stage[5].id;
    if tracker[t].op = OpRead & tracker[t].pass != ContinuePass then
      for w: Way do
        if tag[w].valid & !tag[w].filled & tag[w].addr = tracker[t].addr then
          if isundefined(tracker[t].fillWay) then
            error "hit reads a way whose fill is still queued";
          elsif tracker[t].fillWay != w then
            error "hit reads a way whose fill is still queued";
          end;
        end;
      end;
    end;
  end;

  -- bank write queue takes a cycle in which P5 is idle
  if !stage[5].valid then
    written := false;
    for u: TrackerId do
      if !written & Active(u) & tracker[u].fill = Queued then
        tag[tracker[u].fillWay].filled := true;
        undefine tracker[u].fillWay;
        tracker[u].fill := NoFill;
        written := true;
      end;
    end;
  end;

  -- P3 decides, writes land in P4
  if stage[3].valid then
    t := stage[3].id;
    Decide(t);
    if tracker[t].phase = WaitEvictTracker | tracker[t].phase = WaitWay then
      ClearStage(3);
    end;
  end;

  -- P2 ordering
  if stage[2].valid then
    t := stage[2].id;
    Order(t, handoff, keep);
    if !keep then
      ClearStage(2);
    end;
  end;

  -- completions at the same edge, and the joiners of the last edge's completions
  for u: TrackerId do
    if handoff[u] then
      Complete(u);
    end;
  end;
  for u: TrackerId do
    if late[u] then
      tracker[u].late := false;
      Wake(u);
      if !isundefined(tracker[u].lateWay) then
        tracker[u].dirWay := tracker[u].lateWay;
        undefine tracker[u].lateWay;
      end;
    end;
  end;

  if stage[6].valid then
    undefine tracker[stage[6].id].pass;
  end;

  -- shift
  stage[6] := stage[5];
  stage[5] := stage[4];
  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := stage[1];
  if advance then
    stage[1] := stage[0];
    ClearStage(0);
  else
    ClearStage(1);
  end;

  -- arbitration into P0
  direct := false;
  if issue then
    assert !stage[0].valid "P0 taken twice";
    stage[0].valid := true;
    stage[0].id := pick;
    if newStage.valid & newStage.id = pick then
      ClearNewStage();
    elsif tracker[pick].phase = New & pick != MAINT then
      assert !newStage.valid "new request passed the new request stage";
      assert newQueue[0] = pick "new request issued out of order";
      PopNewQueue();
      direct := true;
    end;
    tracker[pick].phase := InPipe;
  end;

  -- the new request stage takes the queue head that P0 did not
  if !newStage.valid & !direct & newCount > 0 then
    newStage.valid := true;
    newStage.id := newQueue[0];
    tracker[newQueue[0]].phase := InPipe;
    PopNewQueue();
  end;

  event := false;
end;

ruleset pick: TrackerId do
  rule "clock, issue"
    Candidate(pick) & P0Takes()
  ==>
  begin
    Clock(true, pick);
  end;
end;

rule "clock, nothing to issue"
  !P0Takes() | !exists t: TrackerId do Candidate(t) endexists
==>
begin
  Clock(false, 0);
end;

-- INVARIANTS

invariant "one chain head per address"
  forall a: Addr do
    forall t: TrackerId do
      forall u: TrackerId do
        (t != u & Active(t) & Active(u) & tracker[t].ordered & tracker[u].ordered
         & tracker[t].addr = a & tracker[u].addr = a)
          -> (tracker[t].phase = Waiting | tracker[u].phase = Waiting)
      endforall
    endforall
  endforall;

invariant "a waiting tracker has a predecessor"
  forall t: TrackerId do
    (Active(t) & tracker[t].phase = Waiting & !tracker[t].late)
      -> exists p: TrackerId do
           Active(p) & tracker[p].ordered & !tracker[p].tail & tracker[p].next = t
         endexists
  endforall;

invariant "one tail per address"
  forall t: TrackerId do
    forall u: TrackerId do
      (t != u & Active(t) & Active(u) & tracker[t].ordered & tracker[u].ordered
       & tracker[t].tail & tracker[u].tail)
        -> tracker[t].addr != tracker[u].addr
    endforall
  endforall;

invariant "no two directory ways hold one address"
  forall v: Way do
    forall w: Way do
      (v != w & entry[v].valid & entry[w].valid) -> entry[v].addr != entry[w].addr
    endforall
  endforall;

invariant "no two cache ways hold one address"
  forall v: Way do
    forall w: Way do
      (v != w & tag[v].valid & tag[w].valid) -> tag[v].addr != tag[w].addr
    endforall
  endforall;

invariant "a recorded way holds its tracker's address"
  forall t: TrackerId do
    (Active(t) & !isundefined(tracker[t].dirWay))
      -> (entry[tracker[t].dirWay].valid & entry[tracker[t].dirWay].addr = tracker[t].addr)
  endforall;

invariant "a pending way holds its tracker's address"
  forall t: TrackerId do
    (Active(t) & !isundefined(tracker[t].fillWay))
      -> (tag[tracker[t].fillWay].valid & tag[tracker[t].fillWay].addr = tracker[t].addr
          & !tag[tracker[t].fillWay].filled)
  endforall;

invariant "a waiting request has its eviction"
  forall t: TrackerId do
    (Active(t) & tracker[t].phase = WaitWay)
      -> (Active(EVICT) & tracker[EVICT].wakeTarget = t)
  endforall;

-- PROGRESS

ruleset t: TrackerId do
  liveness "every tracker completes"
    tracker[t].phase = Free;
end;

-- Bandsaw-TLB fence and fill messages

const
  L1_COUNT: 2;
  SLICE_COUNT: 2;
  HOME: 0;
  SEQ_MOD: 8;
  SEQ_HALF: 4;
  HISTORY: 1;
  FENCES_IN_FLIGHT: 2;
  VERSION_MAX: 1;
  RETRY_LIMIT: 1;
  TRACKER: 1;
  FENCE_BUDGET: 2;
  ATTEMPT_BOUND: RETRY_LIMIT + FENCES_IN_FLIGHT;

type
  L1Index: scalarset(L1_COUNT);
  SliceIndex: 0..SLICE_COUNT-1;
  Seq: 0..SEQ_MOD-1;
  Version: 0..VERSION_MAX;
  FlightIndex: 0..FENCES_IN_FLIGHT-1;
  FlightCount: 0..FENCES_IN_FLIGHT;
  HistoryIndex: 0..HISTORY-1;

  -- One page is modelled, so a fence either names it, clears by context, or misses it.
  FenceKind: enum {FENCE_ADDR, FENCE_ALL, FENCE_NOP};

  Fence: record
    kind: FenceKind;
    version: Version;
  end;

  SlotState: enum {SLOT_IDLE, SLOT_MISS_NET, SLOT_AT_SLICE, SLOT_FILL_NET, SLOT_RETRY_WAIT, SLOT_RESPONSE};
  FillKind: enum {FILL_ENTRY, FILL_RETRY};

  L1State: record
    entry_valid: boolean;
    entry_version: Version;
    applied: FlightCount;
    started: boolean;
    slot: SlotState;
    seq: Seq;
    fill_kind: FillKind;
    fill_version: Version;
    covered: boolean;
    attempts: 0..ATTEMPT_BOUND;
    rsp_version: Version;
    rsp_before: boolean;
    floor: Version;
  end;

  WalkState: enum {WALK_FREE, WALK_QUEUED, WALK_READ, WALK_ANSWER, WALK_HELD};
  SlicePhase: enum {PHASE_IDLE, PHASE_STARTED, PHASE_PROBED};

  SliceState: record
    l2_valid: boolean;
    l2_version: Version;
    applied: FlightCount;
    phase: SlicePhase;
    walk: WalkState;
    waiting: array [L1Index] of boolean;
    data_version: Version;
    stamp: Seq;
    covered: boolean;
    marked: boolean;
    orphans: 0..TRACKER;
  end;

-- Stamps are held relative to the last retired fence, so the model needs no absolute count.
var
  pte: Version;
  fences_left: 0..FENCE_BUDGET;
  flight_count: FlightCount;
  flight: array [FlightIndex] of Fence;
  history: array [HistoryIndex] of Fence;
  l1: array [L1Index] of L1State;
  slice: array [SliceIndex] of SliceState;

-- Compare sequence numbers
function SeqAdd(a: Seq; b: 0..SEQ_MOD): Seq;
begin
  return (a + b) % SEQ_MOD;
end;

function SeqGap(newer: Seq; older: Seq): Seq;
begin
  return (newer + SEQ_MOD - older) % SEQ_MOD;
end;

function FlightSeq(i: FlightCount): Seq;
begin
  return i + 1;
end;

-- Look up a target's fence history
function FinishedFence(applied: FlightCount; k: HistoryIndex): Fence;
begin
  if k < applied then
    return flight[applied - 1 - k];
  else
    return history[k - applied];
  end;
end;

-- Every fence is broadcast, and one outside an L1's scope acts there as FENCE_NOP.
function L1Covers(l: L1Index; f: Fence): boolean;
begin
  return f.kind != FENCE_NOP;
end;

function L1Finished(l: L1Index): Seq;
begin
  return l1[l].applied;
end;

function L1Started(l: L1Index): Seq;
begin
  if l1[l].started then
    return SeqAdd(l1[l].applied, 1);
  end;
  return l1[l].applied;
end;

function SliceFinished(s: SliceIndex): Seq;
begin
  return slice[s].applied;
end;

function SliceStarted(s: SliceIndex): Seq;
begin
  if slice[s].phase = PHASE_IDLE then
    return SliceFinished(s);
  end;
  return SeqAdd(SliceFinished(s), 1);
end;

-- Check rule 1 against fences applied after the stamp
function FillStale(l: L1Index; stamp: Seq): boolean;
var gap: Seq;
var started: 0..1;
begin
  if l1[l].started then
    started := 1;
  else
    started := 0;
  end;
  gap := SeqGap(SeqAdd(L1Finished(l), started), stamp);
  if gap >= SEQ_HALF then
    return false;
  end;
  if gap > HISTORY then
    return true;
  end;
  if started = 1 & gap > 0 & L1Covers(l, flight[l1[l].applied]) then
    return true;
  end;
  for k: HistoryIndex do
    if k + started < gap & L1Covers(l, FinishedFence(l1[l].applied, k)) then
      return true;
    end;
  end;
  return false;
end;

-- Check rule 3 against context fences started after the stamp
function MissOutrun(s: SliceIndex; stamp: Seq): boolean;
var gap: Seq;
var started: 0..1;
var f: Fence;
begin
  if slice[s].phase = PHASE_IDLE then
    started := 0;
  else
    started := 1;
  end;
  gap := SeqGap(SeqAdd(SliceFinished(s), started), stamp);
  if gap >= SEQ_HALF then
    return false;
  end;
  if gap > HISTORY then
    return true;
  end;
  if started = 1 & gap > 0 & flight[slice[s].applied].kind = FENCE_ALL then
    return true;
  end;
  for k: HistoryIndex do
    if k + started < gap then
      f := FinishedFence(slice[s].applied, k);
      if f.kind = FENCE_ALL then
        return true;
      end;
    end;
  end;
  return false;
end;

-- Send net messages
procedure SendFill(s: SliceIndex; l: L1Index; kind: FillKind; version: Version; stamp: Seq);
begin
  if l1[l].slot != SLOT_AT_SLICE | s != HOME then
    error "fill for a slot that is not waiting at this slice";
  end;
  l1[l].slot := SLOT_FILL_NET;
  l1[l].fill_kind := kind;
  l1[l].seq := stamp;
  if kind = FILL_ENTRY then
    l1[l].fill_version := version;
  end;
end;

procedure SendMiss(l: L1Index);
begin
  l1[l].slot := SLOT_MISS_NET;
  l1[l].seq := L1Started(l);
  undefine l1[l].fill_kind;
  undefine l1[l].fill_version;
end;

procedure CountRetry(l: L1Index);
begin
  if l1[l].attempts = ATTEMPT_BOUND then
    error "request retried past the attempt bound";
  end;
  l1[l].attempts := l1[l].attempts + 1;
end;

procedure Respond(l: L1Index; version: Version);
begin
  l1[l].slot := SLOT_RESPONSE;
  l1[l].rsp_version := version;
  l1[l].rsp_before := false;
  undefine l1[l].seq;
  undefine l1[l].fill_kind;
  undefine l1[l].fill_version;
end;

procedure FreeWalk(s: SliceIndex);
begin
  slice[s].walk := WALK_FREE;
  undefine slice[s].data_version;
  undefine slice[s].stamp;
  slice[s].covered := false;
  undefine slice[s].marked;
end;

-- A miss that would join a marked held result stays in the net until the MSHR takes it.
function JoinsMarked(s: SliceIndex; stamp: Seq): boolean;
begin
  return slice[s].walk = WALK_HELD & slice[s].marked
         & !slice[s].l2_valid & !MissOutrun(s, stamp);
end;

function Starving(): boolean;
begin
  return exists l: L1Index do l1[l].attempts >= RETRY_LIMIT end;
end;

-- Aliasing of a stamp that waits in the net is excluded by holding new fences back.
function NetFresh(): boolean;
var next: Seq;
begin
  next := FlightSeq(flight_count);
  return forall l: L1Index do
    isundefined(l1[l].seq) | SeqGap(next, l1[l].seq) < SEQ_HALF
  end;
end;

startstate
begin
  pte := 0;
  fences_left := FENCE_BUDGET;
  flight_count := 0;
  undefine flight;
  for k: HistoryIndex do
    history[k].kind := FENCE_NOP;
    undefine history[k].version;
  end;
  for l: L1Index do
    l1[l].entry_valid := false;
    undefine l1[l].entry_version;
    l1[l].applied := 0;
    l1[l].started := false;
    l1[l].slot := SLOT_IDLE;
    undefine l1[l].seq;
    undefine l1[l].fill_kind;
    undefine l1[l].fill_version;
    l1[l].covered := false;
    l1[l].attempts := 0;
    undefine l1[l].rsp_version;
    l1[l].rsp_before := false;
    l1[l].floor := 0;
  end;
  for s: SliceIndex do
    slice[s].l2_valid := false;
    undefine slice[s].l2_version;
    slice[s].applied := 0;
    slice[s].phase := PHASE_IDLE;
    for l: L1Index do
      slice[s].waiting[l] := false;
    end;
    FreeWalk(s);
    slice[s].orphans := 0;
  end;
end;

-- Store a new PTE
rule "store PTE"
  pte < VERSION_MAX
==>
begin
  pte := pte + 1;
end;

-- Accept and broadcast a fence
ruleset kind: FenceKind do
  rule "accept fence"
    fences_left > 0 & flight_count < FENCES_IN_FLIGHT & !Starving() & NetFresh()
  ==>
  begin
    fences_left := fences_left - 1;
    flight[flight_count].kind := kind;
    flight[flight_count].version := pte;
    flight_count := flight_count + 1;
  end;
end;

-- Signal done for the oldest fence
rule "fence done"
  flight_count > 0
  & (forall l: L1Index do l1[l].applied > 0 end)
  & (forall s: SliceIndex do slice[s].applied > 0 end)
==>
var f: Fence;
begin
  f := flight[0];
  for l: L1Index do
    if L1Covers(l, f) & f.version > l1[l].floor then
      l1[l].floor := f.version;
    end;
    l1[l].applied := l1[l].applied - 1;
  end;
  for s: SliceIndex do
    slice[s].applied := slice[s].applied - 1;
  end;

  for k := HISTORY - 1 to 0 by -1 do
    if k > 0 then
      history[k] := history[k - 1];
    end;
  end;
  history[0] := f;
  undefine history[0].version;

  for i: FlightIndex do
    if i + 1 < flight_count then
      flight[i] := flight[i + 1];
    else
      undefine flight[i];
    end;
  end;
  flight_count := flight_count - 1;

  for l: L1Index do
    if !isundefined(l1[l].seq) then
      l1[l].seq := SeqGap(l1[l].seq, 1);
    end;
  end;
  for s: SliceIndex do
    if slice[s].walk != WALK_FREE then
      slice[s].stamp := SeqGap(slice[s].stamp, 1);
    end;
  end;
end;

-- Serve core requests
ruleset l: L1Index do
  rule "request hits"
    l1[l].slot = SLOT_IDLE & l1[l].entry_valid
  ==>
  begin
    Respond(l, l1[l].entry_version);
  end;
end;

ruleset l: L1Index do
  rule "request misses"
    l1[l].slot = SLOT_IDLE & !l1[l].entry_valid
  ==>
  begin
    SendMiss(l);
  end;
end;

ruleset l: L1Index do
  rule "core takes response"
    l1[l].slot = SLOT_RESPONSE
  ==>
  begin
    if l1[l].rsp_version < l1[l].floor then
      error "translation older than the last covering fence's done";
    end;
    l1[l].slot := SLOT_IDLE;
    undefine l1[l].rsp_version;
    l1[l].rsp_before := false;
    l1[l].covered := false;
    l1[l].attempts := 0;
  end;

  -- Judge a fill or retry at the L1
  rule "L1 fill"
    l1[l].slot = SLOT_FILL_NET
  ==>
  begin
    if l1[l].fill_kind = FILL_RETRY then
      CountRetry(l);
      l1[l].slot := SLOT_RETRY_WAIT;
      undefine l1[l].fill_kind;
    elsif FillStale(l, l1[l].seq) then
      CountRetry(l);
      SendMiss(l);
    else
      if !l1[l].covered then
        l1[l].entry_valid := true;
        l1[l].entry_version := l1[l].fill_version;
      end;
      Respond(l, l1[l].fill_version);
    end;
  end;

  -- Resend once the L1 has applied the fence that caused the retry
  rule "L1 resends retried miss"
    l1[l].slot = SLOT_RETRY_WAIT & SeqGap(L1Started(l), l1[l].seq) < SEQ_HALF
  ==>
  begin
    SendMiss(l);
  end;

  -- Apply a fence in one compare cycle
  rule "L1 fence start"
    !l1[l].started & l1[l].applied < flight_count
  ==>
  begin
    if L1Covers(l, flight[l1[l].applied]) then
      l1[l].entry_valid := false;
      undefine l1[l].entry_version;
      if l1[l].slot = SLOT_RESPONSE then
        l1[l].rsp_before := true;
      elsif l1[l].slot != SLOT_IDLE then
        l1[l].covered := true;
      end;
    end;
    l1[l].started := true;
  end;

  -- Acknowledge once earlier responses are taken
  rule "L1 fence ack"
    l1[l].started & !(l1[l].slot = SLOT_RESPONSE & l1[l].rsp_before)
  ==>
  begin
    l1[l].started := false;
    l1[l].applied := l1[l].applied + 1;
  end;
end;

-- Take a miss at its home slice
ruleset l: L1Index do
  rule "slice takes miss"
    l1[l].slot = SLOT_MISS_NET
    & SeqGap(SliceFinished(HOME), l1[l].seq) < SEQ_HALF
    & !JoinsMarked(HOME, l1[l].seq)
  ==>
  var s: SliceIndex;
  var stamp: Seq;
  begin
    s := HOME;
    l1[l].slot := SLOT_AT_SLICE;
    stamp := l1[l].seq;
    undefine l1[l].seq;
    if slice[s].waiting[l] then
      error "second miss from one slot";
    end;
    if MissOutrun(s, stamp) then
      SendFill(s, l, FILL_RETRY, 0, SliceStarted(s));
    elsif slice[s].l2_valid then
      SendFill(s, l, FILL_ENTRY, slice[s].l2_version, SliceFinished(s));
    else
      if slice[s].walk = WALK_FREE then
        slice[s].walk := WALK_QUEUED;
        slice[s].stamp := SliceFinished(s);
        slice[s].covered := false;
      end;
      slice[s].waiting[l] := true;
    end;
  end;
end;

-- Run the walk and its leaf read
ruleset s: SliceIndex do
  -- Memory samples the PTE when the read issues. A later sample only returns newer data.
  rule "walk issues leaf read"
    slice[s].walk = WALK_QUEUED & slice[s].orphans < TRACKER
  ==>
  begin
    slice[s].walk := WALK_READ;
    slice[s].data_version := pte;
  end;

  rule "leaf read returns"
    slice[s].walk = WALK_READ
  ==>
  begin
    slice[s].walk := WALK_ANSWER;
    if !slice[s].covered then
      slice[s].l2_valid := true;
      slice[s].l2_version := slice[s].data_version;
    end;
  end;

  rule "orphaned read returns"
    slice[s].orphans > 0
  ==>
  begin
    slice[s].orphans := slice[s].orphans - 1;
  end;
end;

ruleset s: SliceIndex do
  -- Load the output register. Its result is never judged or restamped again.
  rule "walk loads output register"
    slice[s].walk = WALK_ANSWER
  ==>
  begin
    slice[s].walk := WALK_HELD;
    slice[s].covered := false;
    slice[s].marked := false;
  end;

  -- Answer every waiter with the held stamp
  rule "MSHR takes held result"
    slice[s].walk = WALK_HELD
  ==>
  begin
    for l: L1Index do
      if slice[s].waiting[l] then
        SendFill(s, l, FILL_ENTRY, slice[s].data_version, slice[s].stamp);
        slice[s].waiting[l] := false;
      end;
    end;
    FreeWalk(s);
  end;
end;

-- A slice without the page only counts and acknowledges.
ruleset s: SliceIndex do
  rule "other slice applies fence"
    s != HOME & slice[s].applied < flight_count
  ==>
  begin
    slice[s].applied := slice[s].applied + 1;
  end;
end;

-- Start, probe and finish a fence at the home slice
ruleset s: SliceIndex do
  rule "slice fence start"
    s = HOME & slice[s].phase = PHASE_IDLE & slice[s].applied < flight_count
  ==>
  var f: Fence;
  begin
    f := flight[slice[s].applied];
    slice[s].phase := PHASE_STARTED;
    if f.kind = FENCE_ALL & slice[s].walk != WALK_FREE & slice[s].walk != WALK_HELD then
      slice[s].covered := true;
    end;
    if f.kind = FENCE_ADDR
       & (slice[s].walk = WALK_READ | slice[s].walk = WALK_ANSWER) then
      slice[s].covered := true;
    end;
  end;

  rule "slice fence probe"
    slice[s].phase = PHASE_STARTED
  ==>
  begin
    if flight[slice[s].applied].kind != FENCE_NOP then
      slice[s].l2_valid := false;
      undefine slice[s].l2_version;
    end;
    slice[s].phase := PHASE_PROBED;
  end;

  -- A no-op fence at the slice is either of another context, which leaves a held result
  -- joinable, or a by-address fence of its context to another page, which marks it.
  ruleset other_page: boolean do
    rule "slice fence finish"
      slice[s].phase = PHASE_PROBED
      & (!other_page
         | (flight[slice[s].applied].kind = FENCE_NOP & slice[s].walk = WALK_HELD))
    ==>
    begin
      if slice[s].walk = WALK_HELD
         & (other_page | flight[slice[s].applied].kind != FENCE_NOP) then
        slice[s].marked := true;
      end;
      if slice[s].walk != WALK_FREE & slice[s].walk != WALK_HELD then
        if slice[s].covered then
          for l: L1Index do
            if slice[s].waiting[l] then
              SendFill(s, l, FILL_RETRY, 0, FlightSeq(slice[s].applied));
              slice[s].waiting[l] := false;
            end;
          end;
          if slice[s].walk = WALK_READ then
            slice[s].orphans := slice[s].orphans + 1;
          end;
          FreeWalk(s);
        else
          slice[s].stamp := FlightSeq(slice[s].applied);
        end;
      end;
      slice[s].applied := slice[s].applied + 1;
      slice[s].phase := PHASE_IDLE;
    end;
  end;
end;

liveness "every request and fence can complete"
  flight_count = 0 & (forall l: L1Index do l1[l].slot = SLOT_IDLE end);

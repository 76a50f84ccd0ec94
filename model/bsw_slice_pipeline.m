-- Bandsaw-TLB slice pipeline

const
  WAYS: 2;
  FENCES: 2;

type
  Way: 0..WAYS-1;
  Count: 0..FENCES;
  FenceNumber: 1..FENCES;
  Version: 0..1;

  -- Page P is the one under test. Page Q shares its L2 row and only supplies competing fills.
  Page: enum {PAGE_P, PAGE_Q};

  -- FENCE_ADDR names page P and probes its row. FENCE_ALL clears by context with a flash clear.
  FenceKind: enum {FENCE_ADDR, FENCE_ALL};
  FenceState: enum {F_IDLE, F_FLASH, F_PROBE, F_WAIT, F_FINISH};
  Arrival: enum {ARRIVE_NONE, ARRIVE_ADDR, ARRIVE_ALL};

  OpKind: enum {OP_LOOK, OP_FILL, OP_PROBE};

  Row: record
    tag: array [Way] of Page;
    version: array [Way] of Version;
  end;

  Stage: record
    valid: boolean;
    op: OpKind;
    page: Page;
    version: Version;
    stamp: Count;
    nocache: boolean;
    covered: boolean;
    row: Row;
    hit: boolean;
    way: Way;
    cleared: array [Way] of boolean;
  end;

  -- WALK_RESULT waits in its engine and is judged at every finish. WALK_HELD is in the walk unit's
  -- output register, shown to the MSHR, and keeps its stamp until it issues as a fill.
  WalkState: enum {WALK_IDLE, WALK_QUEUED, WALK_READ, WALK_SAMPLED, WALK_RESULT, WALK_HELD};

var
  pte: Version;
  arrived: Count;
  fence_kind: array [FenceNumber] of FenceKind;
  fence_version: array [FenceNumber] of Version;
  started: Count;
  finished: Count;
  fence_state: FenceState;
  -- The walk unit and the MSHR judge a finish in the cycle after it, from registered copies
  judging: boolean;

  ram: Row;
  entry_valid: array [Way] of boolean;
  p1: Stage;
  p2: Stage;
  p3: Stage;

  walk: WalkState;
  walk_version: Version;
  walk_stamp: Count;
  walk_nocache: boolean;
  q_pending: boolean;

-- Decide coverage of pages P and Q
function CoversPage(kind: FenceKind; page: Page): boolean;
begin
  return page = PAGE_P | kind = FENCE_ALL;
end;

function CurrentKind(): FenceKind;
begin
  return fence_kind[started];
end;

function CoveredSince(stamp: Count; page: Page): boolean;
begin
  for f: FenceNumber do
    if f > stamp & f <= started & CoversPage(fence_kind[f], page) then
      return true;
    end;
  end;
  return false;
end;

-- Data of a result must be at least as new as every fence up to its stamp.
procedure CheckResult(version: Version; stamp: Count);
begin
  for f: FenceNumber do
    if f <= stamp & version < fence_version[f] then
      error "result older than a fence its stamp claims";
    end;
  end;
end;

procedure ClearStage(var s: Stage);
begin
  s.valid := false;
  undefine s.op;
  undefine s.page;
  undefine s.version;
  undefine s.stamp;
  undefine s.nocache;
  undefine s.covered;
  undefine s.row;
  undefine s.hit;
  undefine s.way;
  undefine s.cleared;
end;

function WritesRow(s: Stage): boolean;
begin
  return s.valid & s.op = OP_FILL;
end;

startstate
begin
  pte := 0;
  arrived := 0;
  undefine fence_kind;
  undefine fence_version;
  started := 0;
  finished := 0;
  fence_state := F_IDLE;
  judging := false;
  for w: Way do
    ram.tag[w] := PAGE_Q;
    undefine ram.version[w];
    entry_valid[w] := false;
  end;
  ClearStage(p1);
  ClearStage(p2);
  ClearStage(p3);
  walk := WALK_IDLE;
  undefine walk_version;
  undefine walk_stamp;
  undefine walk_nocache;
  q_pending := false;
end;

-- Advance one clock cycle, with the inputs as rule parameters
ruleset arrival: Arrival; store: boolean; look: boolean; fill_q: boolean; memory: boolean do
  rule "cycle"
    (arrival = ARRIVE_NONE | arrived < FENCES)
    & (!store | pte = 0)
  ==>
  var start: boolean;
  var finish: boolean;
  var flash: boolean;
  var probe_done: boolean;
  var head: FenceNumber;
  var ram_bubble: boolean;
  var row_busy: boolean;
  var issue_probe: boolean;
  var issue_fill_p: boolean;
  var issue_fill_q: boolean;
  var issue_look: boolean;
  var p0: Stage;
  var n1: Stage;
  var n2: Stage;
  var n3: Stage;
  var next_ram: Row;
  var next_valid: array [Way] of boolean;
  var found: boolean;
  var load: boolean;
  begin
    -- Decode the fence sequencer
    start := fence_state = F_IDLE & arrived > started;
    if start then
      head := started + 1;
    end;
    flash := false;
    if fence_state = F_FLASH then
      flash := CurrentKind() = FENCE_ALL;
    end;
    probe_done := p3.valid & p3.op = OP_PROBE;
    finish := fence_state = F_FINISH | (fence_state = F_WAIT & probe_done);

    -- Check the single RAM port
    if p1.valid & WritesRow(p3) & !p3.covered then
      error "RAM read and write in one cycle";
    end;

    next_ram := ram;
    next_valid := entry_valid;

    -- Commit, respond or allocate in P3
    if p3.valid then
      switch p3.op
      case OP_FILL:
        if !p3.covered then
          next_ram := p3.row;
          next_ram.tag[p3.way] := p3.page;
          if p3.page = PAGE_P then
            next_ram.version[p3.way] := p3.version;
          else
            undefine next_ram.version[p3.way];
          end;
          next_valid[p3.way] := true;
        end;
        if p3.page = PAGE_P then
          CheckResult(p3.version, p3.stamp);
        end;
      case OP_LOOK:
        if p3.hit then
          CheckResult(p3.row.version[p3.way], p3.stamp);
        elsif walk = WALK_IDLE then
          walk := WALK_QUEUED;
          walk_stamp := finished;
          walk_nocache := false;
        end;
      case OP_PROBE:
        for w: Way do
          if p3.cleared[w] then
            next_valid[w] := false;
          end;
        end;
      end;
    end;

    -- Flash clear, which loses to a fill committing in the same cycle because that fill's
    -- rule-2 check already covers fences starting in its P1 and P2 cycles
    if flash then
      for w: Way do
        if !(p3.valid & p3.op = OP_FILL & !p3.covered & p3.way = w) then
          next_valid[w] := false;
        end;
      end;
    end;

    -- Compare tags against the valid flops in P2, and cover a fill by a fence starting now
    n3 := p2;
    if p2.valid & p2.op = OP_FILL & start then
      if CoversPage(fence_kind[head], p2.page) then
        n3.covered := true;
      end;
    end;
    if p2.valid then
      found := false;
      for w: Way do
        if !found & entry_valid[w] & p2.row.tag[w] = PAGE_P & p2.op = OP_LOOK then
          n3.way := w;
          found := true;
        end;
      end;
      if p2.op = OP_LOOK then
        n3.hit := found;
      end;
      if p2.op = OP_PROBE then
        for w: Way do
          n3.cleared[w] := entry_valid[w] & p2.row.tag[w] = PAGE_P;
        end;
      end;
      if p2.op = OP_FILL then
        for w: Way do
          if !found & entry_valid[w] & p2.row.tag[w] = p2.page then
            n3.way := w;
            found := true;
          end;
        end;
        for w: Way do
          if !found & !entry_valid[w] then
            n3.way := w;
            found := true;
          end;
        end;
        if !found then
          n3.way := 0;
        end;
      end;
    end;

    -- Read the row, check rule 2 and stamp lookups in P1
    n2 := p1;
    if p1.valid then
      n2.row := ram;
      switch p1.op
      case OP_FILL:
        n2.covered := p1.nocache | CoveredSince(p1.stamp, p1.page)
                      | (start & CoversPage(fence_kind[head], p1.page));
      case OP_LOOK:
        n2.stamp := finished;
      end;
    end;

    -- Judge the walk in the cycle after the finish while it is in its engine, the cycle of its
    -- load included. The finished count already holds the fence.
    if judging & walk != WALK_IDLE & walk != WALK_HELD then
      if fence_kind[finished] = FENCE_ALL | walk_nocache
         | walk = WALK_READ | walk = WALK_SAMPLED | walk = WALK_RESULT then
        walk := WALK_IDLE;
        undefine walk_version;
        undefine walk_stamp;
        undefine walk_nocache;
      else
        walk_stamp := finished;
      end;
    end;

    -- Arbitrate P0 between probe, fills and new lookups
    ram_bubble := WritesRow(p2);
    row_busy := WritesRow(p1) | WritesRow(p2) | WritesRow(p3);
    issue_probe := false;
    if fence_state = F_FLASH | fence_state = F_PROBE then
      issue_probe := CurrentKind() = FENCE_ADDR & !ram_bubble & !row_busy;
    end;
    issue_fill_p := !issue_probe & walk = WALK_HELD & memory & !ram_bubble & !row_busy;
    issue_fill_q := !issue_probe & !issue_fill_p & q_pending & !ram_bubble & !row_busy;
    issue_look := look & !issue_probe & !issue_fill_p & !issue_fill_q & !ram_bubble;

    ClearStage(p0);
    if issue_probe then
      p0.valid := true;
      p0.op := OP_PROBE;
    elsif issue_fill_p then
      p0.valid := true;
      p0.op := OP_FILL;
      p0.page := PAGE_P;
      p0.version := walk_version;
      p0.stamp := walk_stamp;
      p0.nocache := walk_nocache;
      walk := WALK_IDLE;
      undefine walk_version;
      undefine walk_stamp;
      undefine walk_nocache;
    elsif issue_fill_q then
      p0.valid := true;
      p0.op := OP_FILL;
      p0.page := PAGE_Q;
      p0.stamp := finished;
      p0.nocache := false;
      q_pending := false;
    elsif issue_look then
      p0.valid := true;
      p0.op := OP_LOOK;
    end;
    n1 := p0;

    -- Load the output register in any cycle, fence cycles included
    load := memory & walk = WALK_RESULT;

    -- Mark NOCACHE in the cycle after a start, in time for a result loaded in that cycle
    if fence_state = F_FLASH & walk != WALK_IDLE & walk != WALK_HELD then
      if CurrentKind() = FENCE_ALL
         | walk = WALK_READ | walk = WALK_SAMPLED | walk = WALK_RESULT then
        walk_nocache := true;
      end;
    end;

    if load then
      walk := WALK_HELD;
    end;

    -- Advance the walk, with dispatch held while a finish is judged
    if memory then
      switch walk
      case WALK_QUEUED:
        if !judging then
          walk := WALK_READ;
        end;
      case WALK_READ:
        walk := WALK_SAMPLED;
        walk_version := pte;
      case WALK_SAMPLED:
        walk := WALK_RESULT;
      else
      end;
    end;

    -- Step the fence sequencer
    switch fence_state
    case F_IDLE:
      if start then
        started := head;
        fence_state := F_FLASH;
      end;
    case F_FLASH:
      if CurrentKind() = FENCE_ALL then
        fence_state := F_FINISH;
      elsif issue_probe then
        fence_state := F_WAIT;
      else
        fence_state := F_PROBE;
      end;
    case F_PROBE:
      if issue_probe then
        fence_state := F_WAIT;
      end;
    case F_WAIT:
      if probe_done then
        finished := started;
        fence_state := F_IDLE;
      end;
    case F_FINISH:
      finished := started;
      fence_state := F_IDLE;
    end;

    -- Apply the inputs
    if arrival != ARRIVE_NONE then
      arrived := arrived + 1;
      if arrival = ARRIVE_ADDR then
        fence_kind[arrived] := FENCE_ADDR;
      else
        fence_kind[arrived] := FENCE_ALL;
      end;
      fence_version[arrived] := pte;
    end;
    if store then
      pte := 1;
    end;
    if fill_q then
      q_pending := true;
    end;

    judging := finish;
    ram := next_ram;
    entry_valid := next_valid;
    p1 := n1;
    p2 := n2;
    p3 := n3;
  end;
end;

-- Every valid entry of page P is at least as new as every finished fence.
invariant "L2 entry older than a finished fence"
  forall w: Way do
    forall f: FenceNumber do
      !(entry_valid[w] & ram.tag[w] = PAGE_P & f <= finished) | ram.version[w] >= fence_version[f]
    end
  end;

liveness "fences finish and the waiting request is answered"
  started = arrived & fence_state = F_IDLE & walk = WALK_IDLE
  & !(p1.valid & p1.op = OP_FILL) & !(p2.valid & p2.op = OP_FILL) & !(p3.valid & p3.op = OP_FILL);

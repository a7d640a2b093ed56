-- ============================================================================
-- stl_sync_walk.m : walk ops from scanner issue to record queue
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------
-- Location 0 to BUCKETS-1 is the way of a bucket, and the rest are stash
-- entries. A walk op on bucket b covers the way of b and stash entry
-- b mod STASH. Lane 0 holds ways and lane 1 the stash.
const
  BUCKETS       : 4;
  STASH         : 2;
  LOCS          : BUCKETS + STASH;
  STAGES        : 3;
  LANE_DEPTH    : 4;
  INFLIGHT      : STAGES;

type
  Loc      : 0..LOCS-1;
  Bucket   : 0..BUCKETS-1;
  Stage    : 0..STAGES-1;
  Lane     : 0..1;
  Fill     : 0..LANE_DEPTH;
  Ops      : 0..BUCKETS;
  Kind     : enum { LOOKUP, WALK_OP };

  -- Generations are only compared with the queue's running walk, so a walk
  -- op holds the result of that compare (own), cleared when its walk stops
  -- running.
  Op : record
    kind     : Kind;
    lane     : Lane;
    bucket   : Bucket;
    own      : boolean;
    first    : boolean;
    last     : boolean;
  end;

var
  pipe        : array [Stage] of Op;
  busy        : array [Stage] of boolean;

  -- queue: per-lane fill and the mask FIFO, one entry per op with records
  fill        : array [Lane] of Fill;
  masks       : array [0..LANE_DEPTH-1] of array [Lane] of boolean;
  entries     : Fill;

  -- queue's walk state
  running     : boolean;

  -- scanner
  walking     : boolean;
  position    : Bucket;
  issued      : Ops;
  abort_due   : boolean;

  -- standby applying the records in order from WALK_START
  copy_on     : boolean;
  sent        : array [Loc] of boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------
function stash_loc(b: Bucket): Loc;
begin
  return BUCKETS + (b % STASH);
end;

-- A record carries its location as the op leaves it, which the hazard merge
-- makes the table's content at that write-back. The copy of a location is
-- therefore current from its first record on, and a sent flag is all the
-- copy needs.
procedure apply(l: Loc);
begin
  if copy_on then
    sent[l] := true;
  end;
end;

-- Records of one op enter the queue in one clock or not at all
function fits(m: array [Lane] of boolean): boolean;
begin
  if entries >= LANE_DEPTH then
    return false;
  end;
  for n: Lane do
    if m[n] & fill[n] >= LANE_DEPTH then
      return false;
    end;
  end;
  return true;
end;

procedure enqueue(m: array [Lane] of boolean);
begin
  masks[entries] := m;
  entries := entries + 1;
  for n: Lane do
    if m[n] then
      fill[n] := fill[n] + 1;
    end;
  end;
end;

-- One record leaves: the lowest lane of the oldest entry
procedure drain();
var done: boolean;
begin
  if entries > 0 then
    done := false;
    for n: Lane do
      if !done & masks[0][n] then
        masks[0][n] := false;
        fill[n] := fill[n] - 1;
        done := true;
      end;
    end;
    if !masks[0][0] & !masks[0][1] then
      for i: 0..LANE_DEPTH-2 do
        masks[i] := masks[i + 1];
      end;
      undefine masks[LANE_DEPTH - 1];
      entries := entries - 1;
      for i: 0..LANE_DEPTH-1 do
        if i >= entries then
          undefine masks[i];
        end;
      end;
    end;
  end;
end;

function room(): boolean;
begin
  if LANE_DEPTH - entries < INFLIGHT + 1 then
    return false;
  end;
  for n: Lane do
    if LANE_DEPTH - fill[n] < INFLIGHT + 1 then
      return false;
    end;
  end;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Write-back
-- ----------------------------------------------------------------------------
procedure copy_start();
begin
  copy_on := true;
  for l: Loc do
    sent[l] := false;
  end;
end;

procedure copy_end();
begin
  assert copy_on "WALK_END without its WALK_START or after a dropped record";
  cover true "walk completed";
  for l: Loc do
    assert sent[l] "location not sent between WALK_START and WALK_END";
  end;
  copy_on := false;
  undefine sent;
end;

procedure stop_running();
begin
  running := false;
  for s: Stage do
    if busy[s] then
      if pipe[s].kind = WALK_OP then
        pipe[s].own := false;
      end;
    end;
  end;
end;

procedure drop();
begin
  cover copy_on "lookup dropped inside a walk";
  stop_running();
  abort_due := true;
  copy_on := false;
  undefine sent;
end;

procedure write_back(o: Op);
var m: array [Lane] of boolean;
    own: boolean;
    w: Loc;
    s: Loc;
begin
  m[0] := false;
  m[1] := false;
  if o.kind = LOOKUP then
    -- A lookup that changes nothing queues nothing, so every lookup here
    -- changes a location of its lane. Its record does not count as a send,
    -- so the walk alone must cover the table.
    m[o.lane] := true;
    if fits(m) then
      enqueue(m);
    else
      drop();
    end;
  else
    -- walk op: all its locations as it leaves them
    w := o.bucket;
    s := stash_loc(o.bucket);
    m[0] := true;
    m[1] := true;
    assert fits(m) "walk op records dropped past the gate";
    enqueue(m);
    own := running & o.own;
    cover copy_on & !own "op of a stopped walk inside a walk";
    if own & o.first then
      copy_start();
    end;
    apply(w);
    apply(s);
    if own & o.last then
      copy_end();
      running := false;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for s: Stage do
    undefine pipe[s];
    busy[s] := false;
  end;
  for n: Lane do
    fill[n] := 0;
  end;
  undefine masks;
  entries := 0;
  running := false;
  walking := false;
  position := 0;
  undefine issued;
  abort_due := false;
  copy_on := false;
  undefine sent;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------
-- One rule is one clock. The choices are the op issued at L0 (none, a walk
-- op or a lookup writing a location), whether the link takes a record, and
-- a walk start or abort from the sync unit.
ruleset issue: 0..3; link: boolean; pulse: 0..2 do
  rule "clock"
    (issue != 1 | (walking & !abort_due & room()))
    & !(pulse != 0 & issue = 1)
  ==>
  var o: Op;
  begin
    -- write-back of the oldest op
    if busy[STAGES - 1] then
      write_back(pipe[STAGES - 1]);
    end;

    if link then
      drain();
    end;

    -- advance
    for s: Stage do
      if STAGES - 1 - s > 0 then
        pipe[STAGES - 1 - s] := pipe[STAGES - 2 - s];
        busy[STAGES - 1 - s] := busy[STAGES - 2 - s];
      end;
    end;
    undefine pipe[0];
    busy[0] := false;

    -- scanner abort, then start
    if abort_due then
      walking := false;
      undefine issued;
      abort_due := false;
    end;
    if pulse = 2 then
      walking := false;
      undefine issued;
      stop_running();
    end;

    -- issue at L0
    if issue = 1 then
      undefine o;
      o.kind := WALK_OP;
      o.bucket := position;
      o.own := running;
      o.first := issued = 0;
      o.last := issued = BUCKETS - 1;
      pipe[0] := o;
      busy[0] := true;
      position := (position + 1) % BUCKETS;
      issued := issued + 1;
      if issued = BUCKETS then
        walking := false;
        undefine issued;
      end;
    elsif issue >= 2 then
      undefine o;
      o.kind := LOOKUP;
      o.lane := issue - 2;
      pipe[0] := o;
      busy[0] := true;
    end;

    if pulse = 1 then
      stop_running();
      walking := true;
      issued := 0;
      abort_due := false;
      running := true;
    end;
  end;
end;

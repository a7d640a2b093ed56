-- ============================================================================
-- stl_sync_protocol.m : state sync protocol of two blocks
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule switches
-- ----------------------------------------------------------------------------
-- A switch at 0 gives the rule before its amendment, so each counterexample
-- can be replayed by clearing its switch.
const
  LOCS          : 2;
  VALS          : 2;
  SEQS          : 4;
  GENS          : 3;
  DEPTH         : 2;
  HOST_EVENTS   : 2;
  FAULTS        : 1;
  WRITES        : 1;

  STATUS_OTHER  : 1;   -- a STATUS that moves nothing is taken without effect
  WALK_AT_START : 1;   -- the active reads WALK from its own WALK_START on
  END_OWN_GEN   : 1;   -- only the running walk's WALK_END gives WAIT
  SYNC_LEAVE    : 1;   -- IN_SYNC leaves on a WALK record other than WALK_START
  NORMALIZE     : 1;   -- 0 keeps true numbers in traces

type
  Block    : 0..1;
  Loc      : 0..LOCS-1;
  Val      : 0..VALS-1;
  Seq      : 0..SEQS-1;
  Gen      : 0..GENS-1;
  Slot     : 0..DEPTH-1;
  Count    : 0..DEPTH;
  Step     : 0..LOCS;
  Table    : array [Loc] of Val;

  Role     : enum { ALONE, ACTIVE, STANDBY };
  State    : enum { OUT, WALK, WAIT, IN_SYNC };
  Kind     : enum { DATA, WALK_START, WALK_END, HEARTBEAT, STATUS };

  -- A record is in the queue until it leaves, and on the link after. Only
  -- records on the link carry seq and state, and only they can be lost.
  Message : record
    kind     : Kind;
    left     : boolean;
    state    : State;
    seq      : Seq;
    gen      : Gen;
    loc      : Loc;
    val      : Val;
    snap     : Table;
  end;

  Channel : record
    count    : Count;
    slot     : array [Slot] of Message;
  end;

  Node : record
    role       : Role;
    state      : State;
    gen        : Gen;
    seq        : Seq;
    walking    : boolean;
    walk_next  : Step;
    skip       : boolean;
    exp_valid  : boolean;
    exp        : Seq;
    status_due : boolean;
    table      : Table;
    hidden     : boolean;
    last_snap  : Table;
  end;

var
  node    : array [Block] of Node;
  chan    : array [Block] of Channel;
  budget  : 0..HOST_EVENTS;
  faults  : 0..FAULTS;
  writes  : 0..WRITES;

-- ----------------------------------------------------------------------------
-- Channel helpers
-- ----------------------------------------------------------------------------
procedure push(var c: Channel; r: Message);
begin
  assert c.count < DEPTH "push on a full channel";
  c.slot[c.count] := r;
  c.count := c.count + 1;
end;

procedure pop(var c: Channel);
begin
  for i: Slot do
    if i + 1 < c.count then
      c.slot[i] := c.slot[i + 1];
    end;
  end;
  c.count := c.count - 1;
  undefine c.slot[c.count];
end;

function queued(c: Channel): Count;
var n: Count;
begin
  n := 0;
  for i: Slot do
    if i < c.count then
      if !c.slot[i].left then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- The queue is the tail of the channel, and records on the link stay
procedure discard_queue(b: Block);
var n: Count;
begin
  n := queued(chan[b]);
  if n > 0 then
    chan[b].count := chan[b].count - n;
    for i: Slot do
      if i >= chan[b].count then
        undefine chan[b].slot[i];
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Role entry
-- ----------------------------------------------------------------------------
procedure clear_active(b: Block);
begin
  node[b].walking := false;
  undefine node[b].walk_next;
  node[b].skip := false;
end;

procedure clear_standby(b: Block);
begin
  node[b].exp_valid := false;
  undefine node[b].exp;
  node[b].status_due := false;
  undefine node[b].last_snap;
end;

procedure set_standby_state(b: Block; s: State);
begin
  if node[b].state != s then
    node[b].status_due := true;
  end;
  node[b].state := s;
  if s != IN_SYNC then
    undefine node[b].last_snap;
  end;
end;

procedure enter_alone(b: Block);
begin
  if node[b].role = ACTIVE then
    discard_queue(b);
  end;
  node[b].role := ALONE;
  undefine node[b].state;
  undefine node[b].hidden;
  clear_active(b);
  clear_standby(b);
end;

procedure enter_active(b: Block);
begin
  if node[b].role = ACTIVE then
    return;
  end;
  node[b].role := ACTIVE;
  node[b].state := OUT;
  node[b].hidden := true;
  clear_active(b);
  clear_standby(b);
end;

procedure enter_standby(b: Block);
begin
  if node[b].role = ACTIVE then
    discard_queue(b);
  end;
  node[b].role := STANDBY;
  undefine node[b].seq;
  undefine node[b].hidden;
  clear_active(b);
  clear_standby(b);
  node[b].state := OUT;
  node[b].status_due := true;
end;

-- ----------------------------------------------------------------------------
-- Active side
-- ----------------------------------------------------------------------------
procedure new_walk(b: Block);
begin
  node[b].gen := (node[b].gen + 1) % GENS;
  node[b].walking := true;
  node[b].walk_next := 0;
  if WALK_AT_START = 0 then
    node[b].state := WALK;
  end;
end;

procedure drop(b: Block);
begin
  node[b].state := OUT;
  node[b].walking := false;
  undefine node[b].walk_next;
  node[b].skip := true;
  node[b].hidden := true;
end;

function fresh(b: Block; k: Kind): Message;
var r: Message;
begin
  undefine r;
  r.kind := k;
  r.left := false;
  r.snap := node[b].table;
  return r;
end;

-- A record takes its seq and state as it leaves the queue
procedure send(b: Block; var r: Message);
var d: Block;
begin
  d := 1 - b;
  if node[b].skip then
    node[b].seq := (node[b].seq + 2) % SEQS;
    node[b].skip := false;
  else
    node[b].seq := (node[b].seq + 1) % SEQS;
  end;

  if r.kind = WALK_START & WALK_AT_START = 1 then
    if node[b].walking & node[b].gen = r.gen then
      node[b].state := WALK;
    end;
  end;

  r.left := true;
  r.seq := node[b].seq;
  r.state := node[b].state;
  node[b].hidden := false;

  if r.kind = WALK_END then
    if END_OWN_GEN = 0 | (node[b].walking & node[b].gen = r.gen) then
      node[b].walking := false;
      undefine node[b].walk_next;
      node[b].state := WAIT;
    end;
  end;
end;

procedure take_status(b: Block; r: Message);
begin
  switch r.state
  case OUT:
    cover node[b].walking & node[b].gen != r.gen "STATUS(OUT) of another generation in a walk";
    if !(node[b].walking & node[b].gen != r.gen) then
      new_walk(b);
    end;
  case IN_SYNC:
    if node[b].state = WAIT & node[b].gen = r.gen then
      node[b].state := IN_SYNC;
    elsif STATUS_OTHER = 0 then
      error "STATUS(IN_SYNC) in a state the protocol does not name";
    end;
  case WALK:
    if STATUS_OTHER = 0 then
      error "STATUS(WALK) at the active, not named by the protocol";
    end;
  else
    error "STATUS with an active-only state";
  end;
end;

-- ----------------------------------------------------------------------------
-- Standby side
-- ----------------------------------------------------------------------------
procedure take_record(b: Block; r: Message);
begin

  -- sequence
  cover node[b].exp_valid & r.seq != node[b].exp & r.kind = WALK_START
    "WALK_START taken over a gap";
  if node[b].exp_valid & r.seq != node[b].exp then
    set_standby_state(b, OUT);
  end;
  node[b].exp_valid := true;
  node[b].exp := (r.seq + 1) % SEQS;

  -- kind
  switch r.kind
  case DATA:
    node[b].table[r.loc] := r.val;
  case WALK_START:
    if node[b].gen != r.gen then
      node[b].status_due := true;
    end;
    node[b].gen := r.gen;
    set_standby_state(b, WALK);
  case WALK_END:
    if node[b].state = WALK & node[b].gen = r.gen then
      set_standby_state(b, IN_SYNC);
    end;
  case HEARTBEAT:
  else
    error "STATUS in take_record";
  end;

  -- active's state field
  if r.kind != WALK_END then
    if node[b].state = WALK & r.state != WALK then
      set_standby_state(b, OUT);
    elsif node[b].state = IN_SYNC then
      if r.state = OUT then
        set_standby_state(b, OUT);
      elsif SYNC_LEAVE = 1 & r.state = WALK & r.kind != WALK_START then
        set_standby_state(b, OUT);
      end;
    end;
  end;

  -- ghost: IN_SYNC means the table of the stream up to this record
  if node[b].state = IN_SYNC then
    for l: Loc do
      if node[b].table[l] != r.snap[l] then
        error "standby IN_SYNC with a stale location";
      end;
    end;
    node[b].last_snap := r.snap;
  end;
end;

-- ----------------------------------------------------------------------------
-- Canonical numbering
-- ----------------------------------------------------------------------------
-- Sequence numbers and generations are only compared and stepped, so every
-- state is stored shifted to put block 0's generation and the first defined
-- sequence number at zero. Resets therefore start from any number.
procedure shift_seq(var x: Seq; base: Seq);
begin
  if !isundefined(x) then
    x := (x + SEQS - base) % SEQS;
  end;
end;

procedure shift_gen(var x: Gen; base: Gen);
begin
  if !isundefined(x) then
    x := (x + GENS - base) % GENS;
  end;
end;

procedure normalize();
var base: Seq;
    found: boolean;
    g: Gen;
begin
  if NORMALIZE = 0 then
    return;
  end;
  found := false;
  for b: Block do
    if !found & !isundefined(node[b].seq) then
      base := node[b].seq;
      found := true;
    end;
  end;
  for b: Block do
    if !found & !isundefined(node[b].exp) then
      base := node[b].exp;
      found := true;
    end;
  end;
  for b: Block do
    for i: Slot do
      if !found & i < chan[b].count then
        if !isundefined(chan[b].slot[i].seq) then
          base := chan[b].slot[i].seq;
          found := true;
        end;
      end;
    end;
  end;
  if found then
    for b: Block do
      shift_seq(node[b].seq, base);
      shift_seq(node[b].exp, base);
      for i: Slot do
        if i < chan[b].count then
          shift_seq(chan[b].slot[i].seq, base);
        end;
      end;
    end;
  end;

  g := node[0].gen;
  for b: Block do
    shift_gen(node[b].gen, g);
    for i: Slot do
      if i < chan[b].count then
        shift_gen(chan[b].slot[i].gen, g);
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Start
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for b: Block do
    undefine node[b];
    node[b].role := ALONE;
    node[b].gen := 0;
    node[b].seq := 0;
    node[b].walking := false;
    node[b].skip := false;
    node[b].exp_valid := false;
    node[b].status_due := false;
    for l: Loc do
      node[b].table[l] := 0;
    end;
    undefine chan[b];
    chan[b].count := 0;
  end;
  enter_active(0);
  enter_standby(1);
  budget := HOST_EVENTS;
  faults := FAULTS;
  writes := WRITES;
end;

-- ----------------------------------------------------------------------------
-- Host
-- ----------------------------------------------------------------------------
ruleset b: Block do

  rule "write ALONE"
    budget > 0 & node[b].role != ALONE
  ==>
  begin
    budget := budget - 1;
    enter_alone(b);
    normalize();
  end;

  -- A standby keeps no sequence number here, so a promotion starts from any
  ruleset s: Seq do
    rule "write ACTIVE"
      budget > 0 & node[b].role != ACTIVE
      & (isundefined(node[b].seq) | node[b].seq = s)
    ==>
    begin
      budget := budget - 1;
      if node[b].role = STANDBY then
        cover node[b].state = IN_SYNC "promotion in IN_SYNC";
        if node[b].state = IN_SYNC then
          for l: Loc do
            if node[b].table[l] != node[b].last_snap[l] then
              error "promoted in IN_SYNC with a stale location";
            end;
          end;
        end;
      end;
      node[b].seq := s;
      enter_active(b);
      normalize();
    end;
  end;

  rule "write STANDBY"
    budget > 0
  ==>
  begin
    budget := budget - 1;
    enter_standby(b);
    normalize();
  end;

  rule "write SYNC_CTRL.WALK"
    budget > 0 & node[b].role = ACTIVE
  ==>
  begin
    budget := budget - 1;
    new_walk(b);
    normalize();
  end;

  -- The sweep clears the table, and records on the link outlive the reset
  ruleset s: Seq; g: Gen do
    rule "reset"
      budget > 0 & (NORMALIZE = 1 | (s = 0 & g = 0))
    ==>
    begin
      budget := budget - 1;
      enter_alone(b);
      node[b].gen := g;
      node[b].seq := s;
      for l: Loc do
        node[b].table[l] := 0;
      end;
      normalize();
    end;
  end;

  rule "lose a record"
    faults > 0 & chan[b].count > 0 & chan[b].slot[0].left
  ==>
  begin
    faults := faults - 1;
    if node[b].role = ACTIVE then
      node[b].hidden := true;
    end;
    pop(chan[b]);
    normalize();
  end;

  ruleset l: Loc do
    rule "ECC loss at the standby"
      faults > 0 & node[b].role = STANDBY & node[b].table[l] != 0
    ==>
    begin
      faults := faults - 1;
      node[b].table[l] := 0;
      set_standby_state(b, OUT);
      normalize();
    end;
  end;

end;

rule "link stops losing"
  (budget > 0 | faults > 0) & exists b: Block do
    node[b].role = ACTIVE & node[1 - b].role = STANDBY
  end
==>
begin
  budget := 0;
  faults := 0;
  normalize();
end;

-- ----------------------------------------------------------------------------
-- Lookups
-- ----------------------------------------------------------------------------
ruleset b: Block; l: Loc; v: Val do
  rule "lookup writes a location"
    writes > 0 & (node[b].role = ALONE | node[b].role = ACTIVE) & node[b].table[l] != v
    & (node[b].role = ALONE | chan[b].count < DEPTH | faults > 0)
  ==>
  var r: Message;
  begin
    writes := writes - 1;
    node[b].table[l] := v;
    if node[b].role = ACTIVE then
      if chan[b].count < DEPTH then
        r := fresh(b, DATA);
        r.loc := l;
        r.val := v;
        push(chan[b], r);
      else
        faults := faults - 1;
        drop(b);
      end;
    end;
    normalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Active
-- ----------------------------------------------------------------------------
ruleset b: Block do

  -- Walk op at the gate: room for its own records
  rule "walk op"
    node[b].role = ACTIVE & node[b].walking & node[b].walk_next < LOCS
    & chan[b].count + 1
      + (node[b].walk_next = 0 ? 1 : 0)
      + (node[b].walk_next = LOCS - 1 ? 1 : 0) <= DEPTH
  ==>
  var r: Message;
  begin
    if node[b].walk_next = 0 then
      r := fresh(b, WALK_START);
      r.gen := node[b].gen;
      push(chan[b], r);
    end;
    r := fresh(b, DATA);
    r.loc := node[b].walk_next;
    r.val := node[b].table[node[b].walk_next];
    push(chan[b], r);
    if node[b].walk_next = LOCS - 1 then
      r := fresh(b, WALK_END);
      r.gen := node[b].gen;
      push(chan[b], r);
    end;
    node[b].walk_next := node[b].walk_next + 1;
    normalize();
  end;

  rule "record leaves the queue"
    node[b].role = ACTIVE & queued(chan[b]) > 0
  ==>
  var i: Count;
  begin
    i := chan[b].count - queued(chan[b]);
    send(b, chan[b].slot[i]);
    normalize();
  end;

  rule "heartbeat"
    node[b].role = ACTIVE & chan[b].count = 0
  ==>
  var r: Message;
  begin
    r := fresh(b, HEARTBEAT);
    send(b, r);
    push(chan[b], r);
    normalize();
  end;

end;

-- ----------------------------------------------------------------------------
-- Standby
-- ----------------------------------------------------------------------------
ruleset b: Block do

  -- The periodic STATUS is left out in WALK, where the active takes no action on it
  rule "STATUS"
    node[b].role = STANDBY & chan[b].count < DEPTH
    & (node[b].status_due | (chan[b].count = 0 & node[b].state != WALK))
  ==>
  var r: Message;
  begin
    undefine r;
    r.kind := STATUS;
    r.left := true;
    r.state := node[b].state;
    r.gen := node[b].gen;
    push(chan[b], r);
    node[b].status_due := false;
    normalize();
  end;

  -- Records in flight arrive well inside the timeout
  rule "timeout"
    faults > 0 & node[b].role = STANDBY & node[b].state != OUT
    & chan[1 - b].count = 0
  ==>
  begin
    faults := faults - 1;
    set_standby_state(b, OUT);
    normalize();
  end;

end;

-- ----------------------------------------------------------------------------
-- Delivery
-- ----------------------------------------------------------------------------
ruleset b: Block do
  rule "deliver a record"
    chan[b].count > 0 & chan[b].slot[0].left
  ==>
  var r: Message;
      d: Block;
  begin
    r := chan[b].slot[0];
    d := 1 - b;
    pop(chan[b]);

    switch node[d].role
    case ALONE:
      -- discarded, counted UNEXPECTED
    case ACTIVE:
      if r.kind = STATUS then
        take_status(d, r);
      end;
    case STANDBY:
      if r.kind != STATUS then
        take_record(d, r);
      end;
    end;
    normalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "tables equal at quiescence"
  forall d: Block do
    (node[d].role = STANDBY & node[d].state = IN_SYNC
     & node[1 - d].role = ACTIVE & chan[1 - d].count = 0 & !node[1 - d].hidden)
    -> forall l: Loc do node[d].table[l] = node[1 - d].table[l] end
  end;

cover "quiescent pair in IN_SYNC"
  exists d: Block do
    node[d].role = STANDBY & node[d].state = IN_SYNC
    & node[1 - d].role = ACTIVE & chan[1 - d].count = 0 & !node[1 - d].hidden
  end;

invariant "standby states"
  forall b: Block do
    node[b].role = STANDBY -> node[b].state != WAIT
  end;

function pairing_writes(): 0..2;
var best: 0..2;
    n: 0..2;
begin
  best := 2;
  for a: Block do
    n := 0;
    if node[a].role != ACTIVE then n := n + 1; end;
    if node[1 - a].role != STANDBY then n := n + 1; end;
    if n < best then best := n; end;
  end;
  return best;
end;

-- A state whose host events are spent before a pair is formed has nothing to
-- reach, and counts as done.
liveness "standby reaches IN_SYNC once the link stops losing"
  (budget = 0 & faults = 0 & exists d: Block do
     node[d].role = STANDBY & node[d].state = IN_SYNC & node[1 - d].role = ACTIVE
   end)
  | pairing_writes() > budget;

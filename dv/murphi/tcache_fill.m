-- Texel cache fill protocol, message level: tag side, fill buffer, AXI read
-- returns, in-order commit, per-band clear, poison and abort drain.

const
  NUM_ADDRS : 3;     -- lines 0 and 1 share slot 0, line 2 owns slot 1
  NUM_SLOTS : 2;     -- one slot per tag bank
  NUM_FILLS : 2;     -- fill-buffer entries, also the ARIDs
  QUEUE_DEPTH : 3;
  BEATS : 2;         -- R beats per line fill

  -- Set false to get the DR2 failure: poison travels with the missing
  -- entry instead of living in the slot.
  SLOT_POISON : true;

  -- Set false to keep fill requests queued in fetch across an abort.
  ABORT_CANCELS_REQUESTS : true;

type
  Addr : 0..NUM_ADDRS-1;
  Slot : 0..NUM_SLOTS-1;
  FillId : 0..NUM_FILLS-1;
  QueueIdx : 0..QUEUE_DEPTH-1;
  QueueCount : 0..QUEUE_DEPTH;
  BeatCount : 0..BEATS-1;
  Version : 0..1;    -- 0 is the current band, 1 any earlier one

  Token : record     -- abstract line contents
    addr : Addr;
    version : Version;
  end;

  FillState : enum { FILL_FREE, FILL_REQUESTED, FILL_READING, FILL_COMPLETE, FILL_DROPPING };

  Fill : record
    state : FillState;
    addr : Addr;
    version : Version;
    beats : BeatCount;
    failed : boolean;
    data : Token;
    fate : boolean;  -- ghost, the read will return an error
  end;

  Read : record      -- the AXI slave's own view of one ID
    busy : boolean;
    data : Token;
    left : BeatCount;
    fate : boolean;
    error_sent : boolean;
  end;

  Line : record
    used : boolean;
    addr : Addr;
    pending : boolean;       -- missed and not yet written to the data bank
    fill : FillId;
    expect_poison : boolean; -- ghost
    own_error : boolean;     -- only with SLOT_POISON false
  end;

  Entry : record
    line : array [Slot] of Line;
    version : Version;       -- ghost
  end;

  Tag : record
    valid : boolean;
    addr : Addr;
  end;

  DataSlot : record
    data : Token;
    poison : boolean;
  end;

var
  tags : array [Slot] of Tag;
  tag_fate : array [Slot] of boolean;  -- ghost, fate of the slot's last fill
  fills : array [FillId] of Fill;
  axi : array [FillId] of Read;
  queue : array [QueueIdx] of Entry;
  queue_count : QueueCount;
  data_slots : array [Slot] of DataSlot;
  aborting : boolean;
  abort_allowed : boolean;             -- ghost, fixed per start state

-- HELPERS

function slot_of(a : Addr) : Slot;
begin
  if a = 2 then return 1; else return 0; endif;
end;

function is_held(f : FillId) : boolean;
begin
  return fills[f].state = FILL_REQUESTED
       | fills[f].state = FILL_READING
       | fills[f].state = FILL_COMPLETE;
end;

function free_fills() : 0..NUM_FILLS;
var n : 0..NUM_FILLS;
begin
  n := 0;
  for f : FillId do
    if fills[f].state = FILL_FREE then n := n + 1; endif;
  endfor;
  return n;
end;

function first_free() : FillId;
begin
  for f : FillId do
    if fills[f].state = FILL_FREE then return f; endif;
  endfor;
  error "no free fill entry";
end;

function owners(f : FillId) : 0..QUEUE_DEPTH*NUM_SLOTS;
var n : 0..QUEUE_DEPTH*NUM_SLOTS;
begin
  n := 0;
  for i : QueueIdx do
    if i < queue_count then
      for s : Slot do
        if queue[i].line[s].used & queue[i].line[s].pending
           & queue[i].line[s].fill = f then
          n := n + 1;
        endif;
      endfor;
    endif;
  endfor;
  return n;
end;

procedure clear_fill(f : FillId);
begin
  fills[f].state := FILL_FREE;
  undefine fills[f].addr;
  undefine fills[f].version;
  undefine fills[f].beats;
  undefine fills[f].failed;
  undefine fills[f].data;
  undefine fills[f].fate;
end;

procedure clear_read(f : FillId);
begin
  axi[f].busy := false;
  undefine axi[f].data;
  undefine axi[f].left;
  undefine axi[f].fate;
  undefine axi[f].error_sent;
end;

procedure clear_entry(i : QueueIdx);
begin
  undefine queue[i];
  for s : Slot do
    queue[i].line[s].used := false;
  endfor;
end;

procedure clear_tags();
begin
  for s : Slot do
    tags[s].valid := false;
    undefine tags[s].addr;
    undefine tag_fate[s];
  endfor;
end;

-- Memory contents change at a band clear or restart. Every stored version
-- becomes 1 (earlier band) so that the current band is always 0.
procedure age_versions();
begin
  for f : FillId do
    if !isundefined(fills[f].version) then fills[f].version := 1; endif;
    if !isundefined(fills[f].data.addr) then fills[f].data.version := 1; endif;
    if axi[f].busy then axi[f].data.version := 1; endif;
  endfor;
  for i : QueueIdx do
    if i < queue_count then queue[i].version := 1; endif;
  endfor;
  for s : Slot do
    if !isundefined(data_slots[s].data.addr) then data_slots[s].data.version := 1; endif;
  endfor;
end;

-- A slot's contents are dead when the next access to them is a fill commit:
-- the tag is invalid or names a pending fill, and the first queued entry
-- using the slot is itself pending. Dropping dead contents keeps the state
-- space small, and a read of a dropped slot fails the data check.
procedure retire_dead_slots();
var first_pending : boolean;
var tag_pending : boolean;
var seen : boolean;
begin
  for s : Slot do
    seen := false;
    first_pending := true;
    tag_pending := false;
    for i : QueueIdx do
      if i < queue_count & queue[i].line[s].used then
        if !seen then
          first_pending := queue[i].line[s].pending;
          seen := true;
        endif;
        if queue[i].line[s].pending then tag_pending := true; endif;
      endif;
    endfor;
    if first_pending & (!tags[s].valid | tag_pending) then
      undefine data_slots[s];
    endif;
  endfor;
end;

procedure pop_head();
begin
  for i : QueueIdx do
    if i + 1 < queue_count then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  clear_entry(queue_count);
end;

-- START

ruleset may_abort : boolean do
  startstate "reset"
  begin
    clear_tags();
    for f : FillId do
      clear_fill(f);
      clear_read(f);
    endfor;
    for i : QueueIdx do
      clear_entry(i);
    endfor;
    queue_count := 0;
    for s : Slot do
      undefine data_slots[s];
    endfor;
    aborting := false;
    abort_allowed := may_abort;
  end;
end;

-- TAG STAGE

-- want0 picks the slot-0 line (0 none, 1 line 0, 2 line 1), want1 the slot-1
-- line. fate0 and fate1 choose whether a fill this entry issues will fail.
ruleset want0 : 0..2; want1 : 0..1; fate0 : boolean; fate1 : boolean do
  rule "tag lookup"
    !aborting
    & queue_count < QUEUE_DEPTH
    & (want0 != 0 | want1 != 0)
  ==>
  var
    want : array [Slot] of 0..NUM_ADDRS;  -- NUM_ADDRS means unused
    fate : array [Slot] of boolean;
    miss : array [Slot] of boolean;
    misses : 0..NUM_SLOTS;
    e : Entry;
    f : FillId;
  begin
    if want0 = 0 then want[0] := NUM_ADDRS; else want[0] := want0 - 1; endif;
    if want1 = 0 then want[1] := NUM_ADDRS; else want[1] := 2; endif;
    fate[0] := fate0;
    fate[1] := fate1;

    misses := 0;
    for s : Slot do
      miss[s] := want[s] != NUM_ADDRS
                 & !(tags[s].valid & tags[s].addr = want[s]);
      if miss[s] then misses := misses + 1; endif;
    endfor;

    -- stall and drop redundant choices of fate
    if misses > free_fills() then return; endif;
    for s : Slot do
      if fate[s] & !miss[s] then return; endif;
    endfor;

    undefine e;
    e.version := 0;
    for s : Slot do
      e.line[s].used := want[s] != NUM_ADDRS;
      if e.line[s].used then
        e.line[s].addr := want[s];
        e.line[s].pending := miss[s];
        if miss[s] then
          f := first_free();
          fills[f].state := FILL_REQUESTED;
          fills[f].addr := want[s];
          fills[f].version := 0;
          fills[f].beats := 0;
          fills[f].failed := false;
          fills[f].fate := fate[s];
          e.line[s].fill := f;
          e.line[s].expect_poison := fate[s];
          tags[s].valid := true;
          tags[s].addr := want[s];
          tag_fate[s] := fate[s];
        else
          e.line[s].expect_poison := tag_fate[s];
        endif;
      endif;
    endfor;

    queue[queue_count] := e;
    queue_count := queue_count + 1;
    retire_dead_slots();
  end;
end;

rule "band clear"
  !aborting
==>
begin
  clear_tags();
  age_versions();
  retire_dead_slots();
end;

-- FETCH AND AXI

ruleset f : FillId do
  rule "issue AR"
    fills[f].state = FILL_REQUESTED & !aborting
  ==>
  begin
    assert !axi[f].busy "ARID reused while its read is outstanding";
    axi[f].busy := true;
    axi[f].data.addr := fills[f].addr;
    axi[f].data.version := fills[f].version;
    axi[f].left := BEATS - 1;
    axi[f].fate := fills[f].fate;
    axi[f].error_sent := false;
    fills[f].state := FILL_READING;
    undefine fills[f].addr;
    undefine fills[f].version;
  end;
end;

-- Beats of different IDs interleave freely. A failing read errors on any
-- non-empty subset of its beats.
ruleset f : FillId; resp_error : boolean do
  rule "R beat"
    axi[f].busy
    & (resp_error -> axi[f].fate)
    & ((axi[f].fate & axi[f].left = 0 & !axi[f].error_sent) -> resp_error)
  ==>
  var last : boolean;
  begin
    last := axi[f].left = 0;
    assert fills[f].state = FILL_READING | fills[f].state = FILL_DROPPING
      "R beat for an ID with no read in the fill buffer";
    assert fills[f].beats = BEATS - 1 - axi[f].left "beat count out of step";

    if fills[f].state = FILL_READING then
      fills[f].data := axi[f].data;
      fills[f].failed := fills[f].failed | resp_error;
      if last then
        fills[f].state := FILL_COMPLETE;
        undefine fills[f].beats;
      else
        fills[f].beats := fills[f].beats + 1;
      endif;
    elsif last then
      clear_fill(f);
    else
      fills[f].beats := fills[f].beats + 1;
    endif;

    if last then
      clear_read(f);
    else
      axi[f].left := axi[f].left - 1;
      axi[f].error_sent := axi[f].error_sent | resp_error;
    endif;
  end;
end;

-- DATA SIDE

ruleset s : Slot do
  rule "commit line"
    !aborting
    & queue_count > 0
    & queue[0].line[s].used
    & queue[0].line[s].pending
    & fills[queue[0].line[s].fill].state = FILL_COMPLETE
  ==>
  var f : FillId;
  begin
    f := queue[0].line[s].fill;
    assert owners(f) = 1 "fill committed by more than one entry";
    data_slots[s].data := fills[f].data;
    if SLOT_POISON then
      data_slots[s].poison := fills[f].failed;
    else
      queue[0].line[s].own_error := fills[f].failed;
    endif;
    queue[0].line[s].pending := false;
    undefine queue[0].line[s].fill;
    clear_fill(f);
  end;
end;

rule "read texels"
  !aborting
  & queue_count > 0
  & forall s : Slot do !(queue[0].line[s].used & queue[0].line[s].pending) endforall
==>
var poison : boolean;
begin
  for s : Slot do
    if queue[0].line[s].used then
      assert !isundefined(data_slots[s].data.addr) "read of a slot never written";
      assert data_slots[s].data.addr = queue[0].line[s].addr
             & data_slots[s].data.version = queue[0].version
        "texel read returned another line";
      if SLOT_POISON then
        poison := data_slots[s].poison;
      elsif isundefined(queue[0].line[s].own_error) then
        poison := false;
      else
        poison := queue[0].line[s].own_error;
      endif;
      assert poison = queue[0].line[s].expect_poison
        "poison differs from the error of the fill that wrote the slot";
    endif;
  endfor;
  pop_head();
  retire_dead_slots();
end;

-- ABORT

rule "abort"
  abort_allowed & !aborting
==>
begin
  aborting := true;
  for i : QueueIdx do
    clear_entry(i);
  endfor;
  queue_count := 0;
  for f : FillId do
    switch fills[f].state
    case FILL_REQUESTED:
      if ABORT_CANCELS_REQUESTS then clear_fill(f); endif;
    case FILL_COMPLETE:
      clear_fill(f);
    case FILL_READING:
      fills[f].state := FILL_DROPPING;
    endswitch;
  endfor;
end;

rule "drained"
  aborting
  & forall f : FillId do fills[f].state = FILL_FREE & !axi[f].busy endforall
==>
begin
  aborting := false;
  clear_tags();
  age_versions();
  retire_dead_slots();
end;

-- OWNERSHIP

invariant "held fill has exactly one owner"
  forall f : FillId do
    is_held(f) -> owners(f) = 1
  endforall;

invariant "free or dropping fill has no owner"
  forall f : FillId do
    !is_held(f) -> owners(f) = 0
  endforall;

invariant "dropping only during abort"
  forall f : FillId do
    fills[f].state = FILL_DROPPING -> aborting
  endforall;

invariant "ARID outstanding exactly while the fill reads"
  forall f : FillId do
    axi[f].busy = (fills[f].state = FILL_READING | fills[f].state = FILL_DROPPING)
  endforall;

invariant "queue empty during abort"
  aborting -> queue_count = 0;

-- ORDER AND DATA

-- Every queued line will find its own contents in the slot when its entry
-- reaches the head: either the last earlier pending fill of that slot brings
-- it, or the slot already holds it.
invariant "no slot overwritten under an earlier reader"
  forall i : QueueIdx do
    forall s : Slot do
      (i < queue_count & queue[i].line[s].used & !queue[i].line[s].pending)
      ->
      ((exists j : QueueIdx do
          j < i & queue[j].line[s].used & queue[j].line[s].pending
        endexists)
       | (!isundefined(data_slots[s].data.addr)
          & data_slots[s].data.addr = queue[i].line[s].addr
          & data_slots[s].data.version = queue[i].version
          & (SLOT_POISON -> data_slots[s].poison = queue[i].line[s].expect_poison)))
    endforall
  endforall;

invariant "pending fill fetches the entry's own line"
  forall i : QueueIdx do
    forall s : Slot do
      (i < queue_count & queue[i].line[s].used & queue[i].line[s].pending)
      ->
      (fills[queue[i].line[s].fill].fate = queue[i].line[s].expect_poison
       & (fills[queue[i].line[s].fill].state = FILL_REQUESTED
          -> (fills[queue[i].line[s].fill].addr = queue[i].line[s].addr
              & fills[queue[i].line[s].fill].version = queue[i].version))
       & (fills[queue[i].line[s].fill].state = FILL_READING
          -> (axi[queue[i].line[s].fill].data.addr = queue[i].line[s].addr
              & axi[queue[i].line[s].fill].data.version = queue[i].version))
       & (fills[queue[i].line[s].fill].state = FILL_COMPLETE
          -> (fills[queue[i].line[s].fill].data.addr = queue[i].line[s].addr
              & fills[queue[i].line[s].fill].data.version = queue[i].version)))
    endforall
  endforall;

invariant "line sits in its own slot"
  forall i : QueueIdx do
    forall s : Slot do
      (i < queue_count & queue[i].line[s].used) -> slot_of(queue[i].line[s].addr) = s
    endforall
  endforall;

-- PROGRESS

liveness "queue drains without abort"
  abort_allowed | (queue_count = 0 & forall f : FillId do fills[f].state = FILL_FREE endforall);

liveness "abort drain completes"
  !aborting;

-- Texel cache tag pipeline, cycle by cycle: lookup, update and queue-write
-- stages over the tag flops and the fill-entry free list.

const
  NUM_ADDRS : 3;     -- lines 0 and 1 share slot 0, line 2 owns slot 1
  NUM_SLOTS : 2;
  NUM_FILLS : 2;
  QUEUE_DEPTH : 2;     -- 3 ran close to the time budget

  -- Set false to drop the forward of the update stage's tag write into the
  -- lookup behind it.
  BYPASS : true;

type
  Addr : 0..NUM_ADDRS-1;
  Slot : 0..NUM_SLOTS-1;
  FillId : 0..NUM_FILLS-1;
  QueueIdx : 0..QUEUE_DEPTH-1;
  QueueCount : 0..QUEUE_DEPTH;
  Version : 0..1;    -- 0 is the current band, 1 any earlier one

  -- 0 is an empty input, 1 to 5 an entry, 6 the band clear marker
  Kind : 0..6;

  Token : record
    addr : Addr;
    version : Version;
  end;

  Tag : record
    valid : boolean;
    addr : Addr;
  end;

  Line : record
    used : boolean;
    addr : Addr;
    pending : boolean;
    fill : FillId;
  end;

  Entry : record
    line : array [Slot] of Line;
    version : Version;  -- ghost
  end;

  LookupStage : record
    valid : boolean;
    kind : Kind;
  end;

  UpdateStage : record
    valid : boolean;
    kind : Kind;
    view : array [Slot] of Tag;  -- tag read taken into this stage
  end;

  WriteStage : record
    valid : boolean;
    entry : Entry;
  end;

var
  tags : array [Slot] of Tag;
  fill_free : array [FillId] of boolean;
  lookup : LookupStage;
  update : UpdateStage;
  write : WriteStage;
  queue : array [QueueIdx] of Entry;
  queue_count : QueueCount;
  data_slots : array [Slot] of Token;  -- ghost, data-bank contents

-- HELPERS

-- Line wanted in a slot by an entry kind, NUM_ADDRS when none.
function want(k : Kind; s : Slot) : 0..NUM_ADDRS;
begin
  if s = 0 then
    switch k
    case 1, 3: return 0;
    case 2, 4: return 1;
    else return NUM_ADDRS;
    endswitch;
  else
    switch k
    case 3, 4, 5: return 2;
    else return NUM_ADDRS;
    endswitch;
  endif;
end;

function is_entry(k : Kind) : boolean;
begin
  return k >= 1 & k <= 5;
end;

function hits(view : Tag; a : Addr) : boolean;
begin
  return view.valid & view.addr = a;
end;

function owners(f : FillId) : 0..(QUEUE_DEPTH+1)*NUM_SLOTS;
var n : 0..(QUEUE_DEPTH+1)*NUM_SLOTS;
begin
  n := 0;
  for s : Slot do
    for i : QueueIdx do
      if i < queue_count & queue[i].line[s].used & queue[i].line[s].pending
         & queue[i].line[s].fill = f then
        n := n + 1;
      endif;
    endfor;
    if write.valid & write.entry.line[s].used & write.entry.line[s].pending
       & write.entry.line[s].fill = f then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure clear_entry(var e : Entry);
begin
  undefine e;
  for s : Slot do
    e.line[s].used := false;
  endfor;
end;

procedure clear_lookup();
begin
  lookup.valid := false;
  undefine lookup.kind;
end;

procedure clear_update();
begin
  update.valid := false;
  undefine update.kind;
  undefine update.view;
end;

procedure clear_write();
begin
  write.valid := false;
  clear_entry(write.entry);
end;

procedure clear_tags();
begin
  for s : Slot do
    tags[s].valid := false;
    undefine tags[s].addr;
  endfor;
end;

procedure age_versions();
begin
  for i : QueueIdx do
    if i < queue_count then queue[i].version := 1; endif;
  endfor;
  if write.valid then write.entry.version := 1; endif;
  for s : Slot do
    if !isundefined(data_slots[s].addr) then data_slots[s].version := 1; endif;
  endfor;
end;

-- Slot contents are dropped once the next access to them is a fill commit.
procedure retire_dead_slots();
var seen : boolean;
var first_pending : boolean;
var tag_pending : boolean;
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
    if write.valid & write.entry.line[s].used then
      if !seen then first_pending := write.entry.line[s].pending; endif;
      if write.entry.line[s].pending then tag_pending := true; endif;
    endif;
    if first_pending & (!tags[s].valid | tag_pending) then
      undefine data_slots[s];
    endif;
  endfor;
end;

-- START

startstate "reset"
begin
  clear_tags();
  for f : FillId do
    fill_free[f] := true;
  endfor;
  clear_lookup();
  clear_update();
  clear_write();
  for i : QueueIdx do
    clear_entry(queue[i]);
  endfor;
  queue_count := 0;
  undefine data_slots;
end;

-- CLOCK

-- One rule is one clock edge. The input offers a new lookup, and pop says
-- whether the data side retires the head entry this cycle (its fills are
-- complete).
ruleset input : Kind; pop : boolean do
  rule "clock"
    (pop -> queue_count > 0)
  ==>
  var
    count_before : QueueCount;
    free_before : array [FillId] of boolean;
    write_moves : boolean;
    update_moves : boolean;
    lookup_moves : boolean;
    misses : 0..NUM_SLOTS;
    free_count : 0..NUM_FILLS;
    new_tags : array [Slot] of Tag;
    wrote : array [Slot] of boolean;
    next_write : WriteStage;
    next_update : UpdateStage;
    e : Entry;
    a : 0..NUM_ADDRS;
    head : Entry;
  begin
    count_before := queue_count;
    free_before := fill_free;
    new_tags := tags;
    for s : Slot do
      wrote[s] := false;
    endfor;

    -- queue write stage
    write_moves := write.valid & count_before < QUEUE_DEPTH;

    -- update stage
    update_moves := false;
    if write_moves then
      next_write.valid := false;
      clear_entry(next_write.entry);
    else
      next_write := write;
    endif;
    if update.valid then
      if update.kind = 6 then
        update_moves := true;
        for s : Slot do
          new_tags[s].valid := false;
          undefine new_tags[s].addr;
          wrote[s] := true;
        endfor;
      else
        misses := 0;
        for s : Slot do
          a := want(update.kind, s);
          if a != NUM_ADDRS & !hits(update.view[s], a) then
            misses := misses + 1;
          endif;
        endfor;
        free_count := 0;
        for f : FillId do
          if free_before[f] then free_count := free_count + 1; endif;
        endfor;
        update_moves := misses <= free_count & (!write.valid | write_moves);
        if update_moves then
          clear_entry(e);
          e.version := 0;
          for s : Slot do
            a := want(update.kind, s);
            e.line[s].used := a != NUM_ADDRS;
            if a != NUM_ADDRS then
              e.line[s].addr := a;
              e.line[s].pending := !hits(update.view[s], a);
              assert e.line[s].pending = !hits(tags[s], a)
                "lookup view differs from the tag flops";
              if e.line[s].pending then
                for f : FillId do
                  if fill_free[f] & isundefined(e.line[s].fill) then
                    e.line[s].fill := f;
                    fill_free[f] := false;
                  endif;
                endfor;
                new_tags[s].valid := true;
                new_tags[s].addr := a;
                wrote[s] := true;
              endif;
            endif;
          endfor;
          next_write.valid := true;
          next_write.entry := e;
        endif;
      endif;
    endif;

    -- lookup stage, with the forward of this cycle's tag write
    lookup_moves := lookup.valid & (!update.valid | update_moves);
    if update_moves then
      undefine next_update;
      next_update.valid := false;
    else
      next_update := update;
    endif;
    if lookup_moves then
      next_update.valid := true;
      next_update.kind := lookup.kind;
      for s : Slot do
        if BYPASS & wrote[s] then
          next_update.view[s] := new_tags[s];
        else
          next_update.view[s] := tags[s];
        endif;
      endfor;
    endif;

    -- data side retires the head
    if pop then
      head := queue[0];
      for s : Slot do
        if head.line[s].used & head.line[s].pending then
          assert !fill_free[head.line[s].fill] "fill freed twice";
          fill_free[head.line[s].fill] := true;
          data_slots[s].addr := head.line[s].addr;
          data_slots[s].version := head.version;
        endif;
      endfor;
      for s : Slot do
        if head.line[s].used then
          assert !isundefined(data_slots[s].addr) "read of a dead slot";
          assert data_slots[s].addr = head.line[s].addr
                 & data_slots[s].version = head.version
            "texel read returned another line";
        endif;
      endfor;
      for i : QueueIdx do
        if i + 1 < queue_count then queue[i] := queue[i + 1]; endif;
      endfor;
      queue_count := queue_count - 1;
      clear_entry(queue[queue_count]);
    endif;

    -- queue write
    if write_moves then
      queue[queue_count] := write.entry;
      queue_count := queue_count + 1;
    endif;

    -- registers
    tags := new_tags;
    write := next_write;
    if update.valid & update.kind = 6 & update_moves then
      age_versions();
    endif;
    update := next_update;
    if lookup_moves | !lookup.valid then
      if input = 0 then
        clear_lookup();
      else
        lookup.valid := true;
        lookup.kind := input;
      endif;
    endif;
    retire_dead_slots();
  end;
end;

-- OWNERSHIP

invariant "fill held exactly while one entry owns it"
  forall f : FillId do
    (fill_free[f] -> owners(f) = 0) & (!fill_free[f] -> owners(f) = 1)
  endforall;

-- COHERENCE

-- The lookup taken into the update stage must agree with the tag flops, so
-- a lookup directly behind an update never hits a replaced line and never
-- allocates a second fill for a line just filled.
invariant "update-stage view matches the tags"
  update.valid & is_entry(update.kind)
  ->
  forall s : Slot do
    want(update.kind, s) != NUM_ADDRS
    -> hits(update.view[s], want(update.kind, s)) = hits(tags[s], want(update.kind, s))
  endforall;

invariant "no slot overwritten under an earlier reader"
  forall i : QueueIdx do
    forall s : Slot do
      (i < queue_count & queue[i].line[s].used & !queue[i].line[s].pending)
      ->
      ((exists j : QueueIdx do
          j < i & queue[j].line[s].used & queue[j].line[s].pending
        endexists)
       | (!isundefined(data_slots[s].addr)
          & data_slots[s].addr = queue[i].line[s].addr
          & data_slots[s].version = queue[i].version))
    endforall
  endforall;

-- PROGRESS

liveness "pipeline and queue drain"
  !lookup.valid & !update.valid & !write.valid & queue_count = 0;

-- Hazard CAM and pick pipeline, cycle by cycle

const
  NumEntries: 3;
  NumBytes: 2;
  NumValues: 8;
  FwdSlots: 1;
  MinBatch: 1;
  WaitBound: 8;
  ModeTimeout: 2;
  QuietBound: 6;

  -- Non-modifiable requests, off because on one line the chain orders them too
  NonmodEn: false;

  -- Rules under check, each switched off by setting it false
  FwdEn: true;
  SelectMasksLive: true;
  SelectMasksPins: true;
  FwdCreditAtSelect: true;
  ForwardNeverStarved: true;
  ModeIgnoresUnpickable: true;
  UrgentRefusesMerge: true;
  ForwardRefusesNonmod: true;
  StarveNeedsPickable: true;
  RefuseCandidates: true;
  SelectMasksData: true;

type
  Entry: 0..NumEntries - 1;
  EntryCount: 0..NumEntries;
  ByteIndex: 0..NumBytes - 1;
  Mask: 1..3;
  Value: 0..NumValues - 1;
  ModeKind: enum {ModeRead, ModeWrite};
  AdmitKind: enum {AdmitNone, AdmitRead, AdmitWrite};

  Datum: record
    written: boolean;
    value: Value;
  end;

  Line: array [ByteIndex] of Datum;

  EntryState: record
    valid: boolean;
    write: boolean;
    nonmod: boolean;
    age: Entry;
    pred: Entry;
    tail: boolean;
    token_pred: Entry;
    urgent: boolean;
    wait: 0..WaitBound;
    forwarded: boolean;
    source: Entry;
    -- write data, then one merged write at most
    data_complete: boolean;
    data_mask: Mask;
    data_value: Value;
    merge_pending: boolean;
    merge_mask: Mask;
    merge_value: Value;
    buffer: Line;
    -- bytes a read expects, taken at admission
    expect: Line;
    -- pick pipeline
    qualified: boolean;
    tiered: boolean;
  end;

var
  entries: array [Entry] of EntryState;
  reference: Line;
  memory: Line;
  mode: ModeKind;
  batch: 0..MinBatch;
  mode_wait: 0..ModeTimeout;
  quiet: 0..QuietBound;
  fwd_used: 0..FwdSlots;
  -- registered pick, still in the CAM until the edge that ends its cycle
  pick_reg: EntryCount;

function in_mask(m: Mask; b: ByteIndex): boolean;
begin
  return (b = 0 & (m = 1 | m = 3)) | (b = 1 & (m = 2 | m = 3));
end;

-- The scheduler's own valid bit drops at the select edge
function sched_valid(e: Entry): boolean;
begin
  return entries[e].valid & (pick_reg = NumEntries | pick_reg != e);
end;

function pins(e: Entry): EntryCount;
var count: EntryCount;
begin
  count := 0;
  for r: Entry do
    if entries[r].valid & entries[r].forwarded & entries[r].source = e then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function blocked(e: Entry): boolean;
begin
  return !isundefined(entries[e].pred) | !isundefined(entries[e].token_pred);
end;

function all_bytes(e: Entry): boolean;
begin
  return forall b: ByteIndex do entries[e].buffer[b].written endforall;
end;

-- Write with its data in, free to dispatch apart from bank and mode
function write_pickable(e: Entry): boolean;
begin
  return sched_valid(e) & entries[e].write & !blocked(e)
    & entries[e].data_complete & !entries[e].merge_pending & pins(e) = 0;
end;

function read_pending(): boolean;
begin
  return exists e: Entry do
    sched_valid(e) & !entries[e].write & !entries[e].forwarded
  endexists;
end;

function write_pending(): boolean;
begin
  if ModeIgnoresUnpickable then
    return exists e: Entry do write_pickable(e) endexists;
  endif;
  return exists e: Entry do sched_valid(e) & entries[e].write endexists;
end;

function mode_allows(e: Entry): boolean;
begin
  if entries[e].urgent | entries[e].forwarded then return true; endif;
  if mode = ModeRead then
    return !entries[e].write | !read_pending();
  endif;
  return entries[e].write | !write_pending();
end;

-- Eligible apart from the starvation block on row hits
function could_pick(e: Entry): boolean;
begin
  if !sched_valid(e) | blocked(e) then return false; endif;
  if entries[e].write & !write_pickable(e) then return false; endif;
  if entries[e].forwarded & !FwdCreditAtSelect & fwd_used = FwdSlots then
    return false;
  endif;
  return mode_allows(e);
end;

-- Qualify does not wait for write data, which the select stage checks
function could_qualify(e: Entry): boolean;
begin
  if !sched_valid(e) | blocked(e) then return false; endif;
  if entries[e].write & pins(e) > 0 then return false; endif;
  if entries[e].forwarded & !FwdCreditAtSelect & fwd_used = FwdSlots then
    return false;
  endif;
  return mode_allows(e);
end;

-- Every entry is a row hit of one bank in this model
function starve_blocked(e: Entry): boolean;
begin
  if entries[e].urgent then return false; endif;
  if entries[e].forwarded & ForwardNeverStarved then return false; endif;
  return exists u: Entry do
    u != e & sched_valid(u) & entries[u].urgent
    & (!StarveNeedsPickable | could_pick(u))
  endexists;
end;

function waits_for_data(e: Entry): boolean;
begin
  return entries[e].valid & entries[e].write
    & (!entries[e].data_complete | entries[e].merge_pending);
end;

function older(a: Entry; b: Entry): boolean;
begin
  return entries[a].age < entries[b].age;
end;

function value_in_line(v: Value; l: Line): boolean;
begin
  return exists b: ByteIndex do l[b].written & l[b].value = v endexists;
end;

function value_used(v: Value): boolean;
begin
  if value_in_line(v, reference) | value_in_line(v, memory) then return true; endif;
  return exists e: Entry do
    entries[e].valid
    & (value_in_line(v, entries[e].buffer)
       | (!entries[e].write & value_in_line(v, entries[e].expect))
       | (entries[e].write & !entries[e].data_complete & entries[e].data_value = v)
       | (entries[e].merge_pending & entries[e].merge_value = v))
  endexists;
end;

-- Renumber data values in order of first use, so that states that differ only
-- in the names of their values are stored once
procedure renumber_values();
var map: array [Value] of 0..NumValues;
var next: 0..NumValues;
begin
  for v: Value do map[v] := NumValues; endfor;
  next := 0;
  for b: ByteIndex do
    if memory[b].written & map[memory[b].value] = NumValues then
      map[memory[b].value] := next; next := next + 1;
    endif;
  endfor;
  for b: ByteIndex do
    if reference[b].written & map[reference[b].value] = NumValues then
      map[reference[b].value] := next; next := next + 1;
    endif;
  endfor;
  for e: Entry do
    if entries[e].valid then
      for b: ByteIndex do
        if entries[e].buffer[b].written & map[entries[e].buffer[b].value] = NumValues then
          map[entries[e].buffer[b].value] := next; next := next + 1;
        endif;
        if !entries[e].write & entries[e].expect[b].written
           & map[entries[e].expect[b].value] = NumValues then
          map[entries[e].expect[b].value] := next; next := next + 1;
        endif;
      endfor;
      if entries[e].write & !entries[e].data_complete
         & map[entries[e].data_value] = NumValues then
        map[entries[e].data_value] := next; next := next + 1;
      endif;
      if entries[e].write & entries[e].merge_pending
         & map[entries[e].merge_value] = NumValues then
        map[entries[e].merge_value] := next; next := next + 1;
      endif;
    endif;
  endfor;

  for b: ByteIndex do
    if memory[b].written then memory[b].value := map[memory[b].value]; endif;
    if reference[b].written then reference[b].value := map[reference[b].value]; endif;
  endfor;
  for e: Entry do
    if entries[e].valid then
      for b: ByteIndex do
        if entries[e].buffer[b].written then
          entries[e].buffer[b].value := map[entries[e].buffer[b].value];
        endif;
        if !entries[e].write & entries[e].expect[b].written then
          entries[e].expect[b].value := map[entries[e].expect[b].value];
        endif;
      endfor;
      if entries[e].write & !entries[e].data_complete then
        entries[e].data_value := map[entries[e].data_value];
      endif;
      if entries[e].write & entries[e].merge_pending then
        entries[e].merge_value := map[entries[e].merge_value];
      endif;
    endif;
  endfor;
end;

procedure clear_entry(e: Entry);
begin
  undefine entries[e];
  entries[e].valid := false;
  entries[e].qualified := false;
  entries[e].tiered := false;
end;

startstate
begin
  for e: Entry do clear_entry(e); endfor;
  for b: ByteIndex do
    reference[b].written := false;
    undefine reference[b].value;
    memory[b].written := false;
    undefine memory[b].value;
  endfor;
  mode := ModeRead;
  batch := 0;
  mode_wait := 0;
  quiet := 0;
  fwd_used := 0;
  pick_reg := NumEntries;
end;

-- One clock edge with its inputs
ruleset kind: AdmitKind; mask: Mask; nonmod: boolean; beat: EntryCount;
        busy: boolean; escalate: boolean do
  rule "edge"
    (kind = AdmitWrite | mask = 3) & mask != 2 & (kind != AdmitNone | !nonmod)
    & (!nonmod | (mask = 3 & NonmodEn))
    & (beat = NumEntries
       | (waits_for_data(beat)
          & !(exists e: Entry do waits_for_data(e) & older(e, beat) endexists)))
    & (!busy | fwd_used > 0 | (exists e: Entry do entries[e].tiered endexists))
    & (!escalate
       | ((exists e: Entry do sched_valid(e) endexists)
          & !(exists e: Entry do sched_valid(e) & entries[e].urgent endexists)))
  ==>
  var picked: EntryCount;
  var new_entry: EntryCount;
  var tail: EntryCount;
  var merged: boolean;
  var fresh: Value;
  var have_fresh: boolean;
  var next_qualified: array [Entry] of boolean;
  var next_tiered: array [Entry] of boolean;
  var any_urgent: boolean;
  var token: EntryCount;
  var limit: EntryCount;
  var old_age: Entry;
  var data: Line;
  var counting: array [Entry] of boolean;
  var settled: boolean;
  var complete_before: array [Entry] of boolean;
  var all_bytes_before: array [Entry] of boolean;
  var pinned_before: array [Entry] of boolean;
  var merge_before: array [Entry] of boolean;
  var candidate_before: array [Entry] of boolean;
  var released: EntryCount;
  var live: array [Entry] of boolean;
  begin
    released := pick_reg;

    -- The lookup sees data_complete and all_bytes as registered before the edge
    for e: Entry do
      complete_before[e] := entries[e].valid & entries[e].write & entries[e].data_complete;
      all_bytes_before[e] := entries[e].valid & all_bytes(e);
      merge_before[e] := entries[e].valid & entries[e].merge_pending;

      -- A pin still counts until the registered pick of its read is seen
      pinned_before[e] := entries[e].valid & pins(e) > 0;

      -- Merges and forwards refuse the select stage's registered candidates
      candidate_before[e] := entries[e].valid & entries[e].tiered;
    endfor;

    -- In a quiet cycle with all write data in, the pipeline alone must progress
    settled := kind = AdmitNone & beat = NumEntries & !busy & !escalate
      & (exists e: Entry do sched_valid(e) endexists)
      & !(exists e: Entry do
            sched_valid(e) & entries[e].write
            & (!entries[e].data_complete | entries[e].merge_pending)
          endexists);

    -- Cycles that an urgent entry waits although it could go
    for e: Entry do
      counting[e] := sched_valid(e) & entries[e].urgent & isundefined(entries[e].pred)
        & (!entries[e].write | (entries[e].data_complete & !entries[e].merge_pending))
        & !busy;
    endfor;

    -- Qualify and tier from the state before the edge
    for e: Entry do
      next_qualified[e] := could_qualify(e) & !starve_blocked(e);
    endfor;
    for e: Entry do
      next_tiered[e] := entries[e].qualified;
    endfor;

    -- Mask the candidates with the registered state
    for e: Entry do
      live[e] := entries[e].tiered & sched_valid(e)
        & (!SelectMasksData | !entries[e].write | entries[e].data_complete)
        & (!SelectMasksPins | pins(e) = 0)
        & (!SelectMasksLive | !entries[e].merge_pending)
        & (entries[e].forwarded -> (!FwdCreditAtSelect | fwd_used < FwdSlots))
        & (!busy | entries[e].forwarded);
    endfor;

    -- Select the oldest live candidate of the highest tier that has one
    any_urgent := exists e: Entry do live[e] & entries[e].urgent endexists;
    picked := NumEntries;
    for e: Entry do
      if live[e] & (!any_urgent | entries[e].urgent) then
        if picked = NumEntries then
          picked := e;
        elsif older(e, picked) then
          picked := e;
        endif;
      endif;
    endfor;

    -- Order property, checked without the token pointers
    if picked != NumEntries & entries[picked].nonmod then
      assert !(exists e: Entry do
                 sched_valid(e) & entries[e].nonmod & older(e, picked)
               endexists) "non-modifiable request overtook an older one";
    endif;

    -- Forward buffer drains into the ROB bank
    if !busy & fwd_used > 0 then
      fwd_used := fwd_used - 1;
    endif;

    -- Dispatch the pick to a back end that performs one line in order
    if picked != NumEntries then
      if entries[picked].write then
        if entries[picked].merge_pending then
          error "merged write lost: target dispatched before its beat";
        endif;
        if !entries[picked].data_complete then
          error "write dispatched without its data";
        endif;
        assert pins(picked) = 0 "pinned write dispatched";
        for b: ByteIndex do
          if entries[picked].buffer[b].written then
            memory[b] := entries[picked].buffer[b];
          endif;
        endfor;
      else
        if entries[picked].forwarded then
          data := entries[entries[picked].source].buffer;
          if fwd_used = FwdSlots then
            error "forward buffer overflow";
          endif;
          fwd_used := fwd_used + 1;
        else
          data := memory;
        endif;
        for b: ByteIndex do
          if data[b].written != entries[picked].expect[b].written then
            error "read returned the wrong write";
          elsif data[b].written & data[b].value != entries[picked].expect[b].value then
            error "read returned the wrong write";
          endif;
        endfor;
      endif;

    endif;

    -- The scheduler's valid bit drops at the select edge
    pick_reg := picked;

    -- Write the arriving beat after the dispatch read of this edge
    if beat != NumEntries then
      if !sched_valid(beat) then
        error "beat written into a line already dispatched";
      endif;
      if !entries[beat].data_complete then
        for b: ByteIndex do
          if in_mask(entries[beat].data_mask, b) then
            entries[beat].buffer[b].written := true;
            entries[beat].buffer[b].value := entries[beat].data_value;
          endif;
        endfor;
        entries[beat].data_complete := true;
        undefine entries[beat].data_value;
        undefine entries[beat].data_mask;
      else
        for b: ByteIndex do
          if in_mask(entries[beat].merge_mask, b) then
            entries[beat].buffer[b].written := true;
            entries[beat].buffer[b].value := entries[beat].merge_value;
          endif;
        endfor;
        entries[beat].merge_pending := false;
        undefine entries[beat].merge_value;
        undefine entries[beat].merge_mask;
      endif;
    endif;

    -- The registered pick releases successors and pins and leaves the CAM
    if released != NumEntries then
      if entries[released].write & mode = ModeWrite & batch < MinBatch then
        batch := batch + 1;
      endif;
      for e: Entry do
        if entries[e].valid & e != released then
          if !isundefined(entries[e].pred) & entries[e].pred = released then
            undefine entries[e].pred;
          endif;
          if !isundefined(entries[e].token_pred) & entries[e].token_pred = released then
            undefine entries[e].token_pred;
          endif;
          if entries[e].age > entries[released].age then
            entries[e].age := entries[e].age - 1;
          endif;
        endif;
      endfor;
      clear_entry(released);
      next_qualified[released] := false;
      next_tiered[released] := false;
    endif;
    if picked != NumEntries then
      next_qualified[picked] := false;
      next_tiered[picked] := false;
    endif;

    -- Admission lookup, with the registered pick gone and its entry not yet free
    new_entry := NumEntries;
    for e: Entry do
      if !entries[e].valid & new_entry = NumEntries
         & (released = NumEntries | e != released) then
        new_entry := e;
      endif;
    endfor;
    if kind != AdmitNone & new_entry != NumEntries then
      tail := NumEntries;
      token := NumEntries;
      limit := 0;
      for e: Entry do
        if entries[e].valid then
          limit := limit + 1;
          if entries[e].tail then tail := e; endif;
          if entries[e].nonmod & nonmod then
            if token = NumEntries then
              token := e;
            elsif older(token, e) then
              token := e;
            endif;
          endif;
        endif;
      endfor;

      have_fresh := false;
      for v: Value do
        if !have_fresh & !value_used(v) then
          fresh := v;
          have_fresh := true;
        endif;
      endfor;
      assert have_fresh "model ran out of data values";

      merged := false;
      if kind = AdmitWrite then
        if tail != NumEntries & entries[tail].write & complete_before[tail]
           & !pinned_before[tail] & !merge_before[tail]
           & !nonmod & !entries[tail].nonmod
           & !(UrgentRefusesMerge & entries[tail].urgent)
           & !(RefuseCandidates & candidate_before[tail]) then
          if tail = picked then
            error "merged write lost: merge into a write dispatched at this edge";
          endif;
          merged := true;
          entries[tail].merge_pending := true;
          entries[tail].merge_mask := mask;
          entries[tail].merge_value := fresh;
        endif;
        for b: ByteIndex do
          if in_mask(mask, b) then
            reference[b].written := true;
            reference[b].value := fresh;
          endif;
        endfor;
      endif;

      if !merged then
        entries[new_entry].valid := true;
        entries[new_entry].write := (kind = AdmitWrite);
        entries[new_entry].nonmod := nonmod;
        entries[new_entry].age := limit;
        entries[new_entry].urgent := false;
        entries[new_entry].wait := 0;
        entries[new_entry].forwarded := false;
        entries[new_entry].merge_pending := false;
        entries[new_entry].tail := true;
        if token != NumEntries then entries[new_entry].token_pred := token; endif;
        for b: ByteIndex do
          entries[new_entry].buffer[b].written := false;
        endfor;
        if kind = AdmitWrite then
          entries[new_entry].data_complete := false;
          entries[new_entry].data_mask := mask;
          entries[new_entry].data_value := fresh;
        else
          entries[new_entry].expect := reference;
        endif;

        if kind = AdmitRead & FwdEn & tail != NumEntries & entries[tail].write
           & !(ForwardRefusesNonmod & nonmod)
           & complete_before[tail] & all_bytes_before[tail]
           & !merge_before[tail]
           & !(UrgentRefusesMerge & entries[tail].urgent)
           & !(RefuseCandidates & candidate_before[tail]) then
          if tail = picked then
            error "read forwarded from a write dispatched at this edge";
          endif;
          entries[new_entry].forwarded := true;
          entries[new_entry].source := tail;
          entries[new_entry].tail := false;
        elsif tail != NumEntries then
          entries[new_entry].pred := tail;
          entries[tail].tail := false;
        endif;
        next_qualified[new_entry] := false;
        next_tiered[new_entry] := false;
      endif;
    endif;

    -- Starvation and wait counters turn an entry urgent
    for e: Entry do
      if entries[e].valid & counting[e] & (picked = NumEntries | e != picked) then
        if entries[e].wait = WaitBound then
          error "urgent entry waited past the bound";
        endif;
        entries[e].wait := entries[e].wait + 1;
      endif;
    endfor;
    if escalate then
      token := NumEntries;
      for e: Entry do
        if sched_valid(e) & (picked = NumEntries | e != picked) & !entries[e].urgent then
          if token = NumEntries then
            token := e;
          elsif older(e, token) then
            token := e;
          endif;
        endif;
      endfor;
      if token != NumEntries then entries[token].urgent := true; endif;
    endif;

    -- Progress watchdog
    if settled & picked = NumEntries then
      if quiet = QuietBound then
        error "no pick although the pool holds work and all data is in";
      endif;
      quiet := quiet + 1;
    else
      quiet := 0;
    endif;

    -- Mode change at the edge, with the timeout standing in for the watermarks
    if mode = ModeRead then
      if (exists e: Entry do sched_valid(e) & entries[e].write endexists) then
        if mode_wait = ModeTimeout then
          mode := ModeWrite;
          batch := 0;
          mode_wait := 0;
        else
          mode_wait := mode_wait + 1;
        endif;
      else
        mode_wait := 0;
      endif;
    else
      if !(exists e: Entry do sched_valid(e) & entries[e].write endexists)
         | (ModeIgnoresUnpickable & read_pending() & !write_pending())
         | (batch = MinBatch & read_pending())
         | (ModeIgnoresUnpickable & read_pending() & mode_wait = ModeTimeout) then
        mode := ModeRead;
        batch := 0;
        mode_wait := 0;
      elsif read_pending() & mode_wait < ModeTimeout then
        mode_wait := mode_wait + 1;
      endif;
    endif;

    for e: Entry do
      entries[e].qualified := next_qualified[e];
      entries[e].tiered := next_tiered[e];
    endfor;
    renumber_values();
  end;
endruleset;

-- Chain and pin invariants
invariant "one tail per line"
  forall a: Entry do forall b: Entry do
    (entries[a].valid & entries[a].tail & entries[b].valid & entries[b].tail) -> a = b
  endforall endforall;

invariant "chain points to a valid older entry"
  forall e: Entry do
    (entries[e].valid & !isundefined(entries[e].pred))
      -> (entries[entries[e].pred].valid & older(entries[e].pred, e))
  endforall;

invariant "forwarded read has no predecessor"
  forall e: Entry do
    (entries[e].valid & entries[e].forwarded)
      -> (isundefined(entries[e].pred) & entries[entries[e].source].valid
          & entries[entries[e].source].write)
  endforall;

invariant "pinned write is not merge pending"
  forall e: Entry do
    (entries[e].valid & pins(e) > 0) -> !entries[e].merge_pending
  endforall;

invariant "line with entries has a tail"
  (exists e: Entry do entries[e].valid & !entries[e].forwarded endexists)
    -> (exists e: Entry do entries[e].valid & entries[e].tail endexists);

cover "merge into a qualified target"
  exists e: Entry do entries[e].valid & entries[e].merge_pending & entries[e].qualified endexists;

cover "write pinned by two forwarded reads"
  exists e: Entry do entries[e].valid & pins(e) = 2 endexists;

cover "urgent write pinned"
  exists e: Entry do entries[e].valid & entries[e].urgent & pins(e) > 0 endexists;

cover "write mode with a blocked write and a read"
  mode = ModeWrite & read_pending()
  & exists e: Entry do entries[e].valid & entries[e].write & blocked(e) endexists;

-- Credit, reserve and buffer loops

const
  CohEn: true;

  NumPorts: 2;
  NumSubch: 2;
  ReadSlots: 2;
  WriteSlots: 2;
  BurstLines: 1;
  LineBuffers: 1;

  PoolSize: 3;
  ReserveCoh: CohEn ? 1 : 0;
  ReserveRead: 1;
  ReserveWrite: 0;
  SharedSize: PoolSize - ReserveCoh - ReserveRead - ReserveWrite;
  AlphaWrite: 1;
  BankQueueMax: 2;

  RobBankLines: 3;
  RobCohLines: CohEn ? 1 : 0;
  RobAxiLines: RobBankLines - RobCohLines;
  RobReserve: 1;
  RobCap: 2;
  RobShared: RobAxiLines - NumPorts * RobReserve;

  BeCredits: 1;
  PortBudget: 3;
  CohBudget: CohEn ? 1 : 0;

type
  Port: scalarset(NumPorts);
  Subch: scalarset(NumSubch);
  ReadIndex: 0..ReadSlots - 1;
  WriteIndex: 0..WriteSlots - 1;
  ReadCount: 0..ReadSlots;
  WriteCount: 0..WriteSlots;
  LineIndex: 0..BurstLines - 1;
  LineCount: 0..BurstLines;
  PoolCount: 0..PoolSize;
  CreditCount: 0..BeCredits;
  RobCount: 0..RobBankLines;

  ClassKind: enum {ClassCoh, ClassRead, ClassWrite};

  ReadPhase: enum {ReadQueued, ReadAdmitted, ReadIssued, ReadReturned};
  CohPhase: enum {CohIdle, CohQueued, CohAdmitted, CohIssued};

  ReadReq: record
    phase: ReadPhase;
    subch: Subch;
  end;

  WriteReq: record
    lines: LineCount;
    subch: array [LineIndex] of Subch;
    copy: boolean;
    filled: LineCount;
    admitted: LineCount;
  end;

  PortState: record
    reads: array [ReadIndex] of ReadReq;
    read_count: ReadCount;
    writes: array [WriteIndex] of WriteReq;
    write_count: WriteCount;
    budget: 0..PortBudget;
  end;

  CohState: record
    phase: CohPhase;
    write: boolean;
  end;

  BackEnd: record
    credits: CreditCount;
    port_reads_inflight: array [Port] of CreditCount;
    coh_read_inflight: boolean;
  end;

var
  ports: array [Port] of PortState;
  coh: array [Subch] of CohState;
  coh_budget: 0..CohBudget;
  complete_writes: array [Subch] of PoolCount;
  back_end: array [Subch] of BackEnd;

-- Occupancy of one class in one subchannel pool
function occupancy(s: Subch; c: ClassKind): PoolCount;
var count: PoolCount;
begin
  count := 0;
  if c = ClassCoh then
    if coh[s].phase = CohAdmitted then count := 1; endif;
  elsif c = ClassRead then
    for p: Port do
      for i: ReadIndex do
        if i < ports[p].read_count & ports[p].reads[i].phase = ReadAdmitted
           & ports[p].reads[i].subch = s then
          count := count + 1;
        endif;
      endfor;
    endfor;
  else
    count := complete_writes[s];
  endif;
  return count;
end;

-- AXI reads and writes of a bank, from admission to pick
function bank_axi_count(s: Subch): PoolCount;
begin
  return occupancy(s, ClassRead) + occupancy(s, ClassWrite);
end;

function reserve_of(c: ClassKind): PoolCount;
begin
  switch c
    case ClassCoh: return ReserveCoh;
    case ClassRead: return ReserveRead;
    else return ReserveWrite;
  endswitch;
end;

-- Reserved minimum, else alpha times the free shared entries
function admissible(s: Subch; c: ClassKind): boolean;
var shared_used: PoolCount;
var occ: PoolCount;
begin
  shared_used := 0;
  for k: ClassKind do
    occ := occupancy(s, k);
    if occ > reserve_of(k) then
      shared_used := shared_used + occ - reserve_of(k);
    endif;
  endfor;
  occ := occupancy(s, c);
  if occ < reserve_of(c) then return true; endif;
  if c = ClassWrite then
    return occ - reserve_of(c) < AlphaWrite * (SharedSize - shared_used);
  endif;
  return occ - reserve_of(c) < SharedSize - shared_used;
end;

function coh_waiting(s: Subch): boolean;
begin
  return coh[s].phase = CohQueued;
end;

-- ROB lines of a port in a half, held from admission to release
function rob_lines_held(s: Subch; p: Port): RobCount;
var count: RobCount;
begin
  count := 0;
  for i: ReadIndex do
    if i < ports[p].read_count & ports[p].reads[i].subch = s
       & ports[p].reads[i].phase != ReadQueued then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function rob_shared_used(s: Subch): RobCount;
var used: RobCount;
begin
  used := 0;
  for p: Port do
    if rob_lines_held(s, p) > RobReserve then
      used := used + rob_lines_held(s, p) - RobReserve;
    endif;
  endfor;
  return used;
end;

function rob_axi_held(s: Subch): RobCount;
var count: RobCount;
begin
  count := 0;
  for p: Port do count := count + rob_lines_held(s, p); endfor;
  return count;
end;

function rob_coh_held(s: Subch): RobCount;
begin
  if (coh[s].phase = CohAdmitted | coh[s].phase = CohIssued) & !coh[s].write then
    return 1;
  endif;
  return 0;
end;

-- Own reserve first, then the shared part, never past the cap
function rob_admissible(s: Subch; p: Port): boolean;
var held: RobCount;
begin
  held := rob_lines_held(s, p);
  return held < RobCap & (held < RobReserve | rob_shared_used(s) < RobShared);
end;

-- Head of the port's read queue for a subchannel
function read_head(p: Port; s: Subch; i: ReadIndex): boolean;
begin
  return i < ports[p].read_count
    & ports[p].reads[i].phase = ReadQueued & ports[p].reads[i].subch = s
    & !(exists j: ReadIndex do
          j < i & ports[p].reads[j].phase = ReadQueued & ports[p].reads[j].subch = s
        endexists);
end;

-- Lines collected in the port's line buffers and not yet admitted
function buffered_lines(p: Port): 0..WriteSlots * BurstLines;
var count: 0..WriteSlots * BurstLines;
begin
  count := 0;
  for i: WriteIndex do
    if i < ports[p].write_count then
      count := count + ports[p].writes[i].filled - ports[p].writes[i].admitted;
    endif;
  endfor;
  return count;
end;

-- Oldest burst of the port still owed W data
function data_head(p: Port; i: WriteIndex): boolean;
begin
  return i < ports[p].write_count
    & ports[p].writes[i].filled < ports[p].writes[i].lines
    & !(exists j: WriteIndex do
          j < i & ports[p].writes[j].filled < ports[p].writes[j].lines
        endexists);
end;

-- Subchannel of the port's oldest collected line, if there is one
function write_head(p: Port; s: Subch): boolean;
begin
  return ports[p].write_count > 0
    & ports[p].writes[0].admitted < ports[p].writes[0].filled
    & ports[p].writes[0].subch[ports[p].writes[0].admitted] = s;
end;

-- Collect a plain write's line once it is the oldest owed and a buffer is
-- free. Holding it back longer would only delay its admission, because no
-- other rule reads it, so the states in between are left out.
procedure collect_plain(p: Port);
begin
  for i: WriteIndex do
    if data_head(p, i) & !ports[p].writes[i].copy
       & buffered_lines(p) < LineBuffers then
      ports[p].writes[i].filled := ports[p].writes[i].filled + 1;
    endif;
  endfor;
end;

function credits_held(s: Subch): 0..BeCredits + NumPorts + 1;
var count: 0..BeCredits + NumPorts + 1;
begin
  count := back_end[s].credits;
  if back_end[s].coh_read_inflight then count := count + 1; endif;
  for p: Port do
    count := count + back_end[s].port_reads_inflight[p];
  endfor;
  return count;
end;

procedure back_end_take(s: Subch);
begin
  assert back_end[s].credits > 0 "dispatch without a back-end credit";
  back_end[s].credits := back_end[s].credits - 1;
end;

procedure back_end_give(s: Subch);
begin
  assert back_end[s].credits < BeCredits "back-end credit overflow";
  back_end[s].credits := back_end[s].credits + 1;
end;

procedure pop_read(p: Port);
begin
  for i: ReadIndex do
    if i + 1 < ports[p].read_count then
      ports[p].reads[i] := ports[p].reads[i + 1];
    endif;
  endfor;
  undefine ports[p].reads[ports[p].read_count - 1];
  ports[p].read_count := ports[p].read_count - 1;
end;

procedure pop_write(p: Port);
begin
  for i: WriteIndex do
    if i + 1 < ports[p].write_count then
      ports[p].writes[i] := ports[p].writes[i + 1];
    endif;
  endfor;
  undefine ports[p].writes[ports[p].write_count - 1];
  ports[p].write_count := ports[p].write_count - 1;
end;

startstate
begin
  for p: Port do
    undefine ports[p].reads;
    undefine ports[p].writes;
    ports[p].read_count := 0;
    ports[p].write_count := 0;
    ports[p].budget := PortBudget;
  endfor;
  coh_budget := CohBudget;
  for s: Subch do
    coh[s].phase := CohIdle;
    undefine coh[s].write;
    complete_writes[s] := 0;
    back_end[s].credits := BeCredits;
    for p: Port do back_end[s].port_reads_inflight[p] := 0; endfor;
    back_end[s].coh_read_inflight := false;
  endfor;
end;

-- AXI masters
ruleset p: Port; s: Subch do
  rule "AR accepted"
    ports[p].read_count < ReadSlots & ports[p].budget > 0
  ==>
  begin
    ports[p].budget := ports[p].budget - 1;
    ports[p].reads[ports[p].read_count].phase := ReadQueued;
    ports[p].reads[ports[p].read_count].subch := s;
    ports[p].read_count := ports[p].read_count + 1;
  end;

  -- A copy write only comes with a read of its port to wait for
  ruleset copy: boolean; lines: 1..BurstLines; last: Subch do
    rule "AW accepted"
      ports[p].write_count < WriteSlots & (!copy | ports[p].read_count > 0)
      & ports[p].budget >= lines & (lines > 1 | last = s)
    ==>
    var w: WriteIndex;
    begin
      ports[p].budget := ports[p].budget - lines;
      w := ports[p].write_count;
      ports[p].writes[w].lines := lines;
      for l: LineIndex do
        if l = 0 then
          ports[p].writes[w].subch[l] := s;
        elsif l < lines then
          ports[p].writes[w].subch[l] := last;
        endif;
      endfor;
      ports[p].writes[w].copy := copy;
      ports[p].writes[w].filled := 0;
      ports[p].writes[w].admitted := 0;
      ports[p].write_count := ports[p].write_count + 1;
      collect_plain(p);
    end;
  endruleset;
endruleset;

ruleset p: Port; i: WriteIndex do
  -- Collect one line of W data, in AW order. A copy engine sends it only
  -- once every read of its port has come back, even one sent after the AW.
  rule "W line collected"
    data_head(p, i) & buffered_lines(p) < LineBuffers
    & (!ports[p].writes[i].copy | ports[p].read_count = 0)
  ==>
  begin
    ports[p].writes[i].filled := ports[p].writes[i].filled + 1;
  end;
endruleset;

ruleset p: Port do
  -- Release in per-ID order, holding the ROB line until the master takes R
  rule "R line accepted by master"
    ports[p].read_count > 0 & ports[p].reads[0].phase = ReadReturned
  ==>
  begin
    pop_read(p);
  end;
endruleset;

-- Home node, scaled to one request in flight
ruleset s: Subch; write: boolean do
  rule "coherent request sent"
    forall t: Subch do coh[t].phase = CohIdle endforall & coh_budget > 0
  ==>
  begin
    coh_budget := coh_budget - 1;
    coh[s].phase := CohQueued;
    coh[s].write := write;
  end;
endruleset;

-- Admission, coherent first
ruleset s: Subch do
  rule "admit coherent"
    coh[s].phase = CohQueued & admissible(s, ClassCoh)
  ==>
  begin
    coh[s].phase := CohAdmitted;
  end;

  ruleset p: Port; i: ReadIndex do
    rule "admit read"
      !coh_waiting(s) & read_head(p, s, i) & admissible(s, ClassRead)
      & rob_admissible(s, p) & bank_axi_count(s) < BankQueueMax
    ==>
    begin
      ports[p].reads[i].phase := ReadAdmitted;
    end;
  endruleset;

  -- Take the entry and the write-buffer line with the data, and post B
  -- once the burst's last line is in
  ruleset p: Port do
    rule "admit write"
      !coh_waiting(s) & write_head(p, s) & admissible(s, ClassWrite)
      & bank_axi_count(s) < BankQueueMax
    ==>
    begin
      complete_writes[s] := complete_writes[s] + 1;
      ports[p].writes[0].admitted := ports[p].writes[0].admitted + 1;
      if ports[p].writes[0].admitted = ports[p].writes[0].lines then
        pop_write(p);
      endif;
      collect_plain(p);
    end;
  endruleset;
endruleset;

-- Picks, each taking a back-end credit. A write gives its credit back at
-- once, because holding it longer would only delay other picks.
ruleset s: Subch do
  rule "pick coherent"
    coh[s].phase = CohAdmitted & back_end[s].credits > 0
  ==>
  begin
    back_end_take(s);
    if coh[s].write then
      back_end_give(s);
      coh[s].phase := CohIdle;
      undefine coh[s].write;
    else
      back_end[s].coh_read_inflight := true;
      coh[s].phase := CohIssued;
    endif;
  end;

  ruleset p: Port; i: ReadIndex do
    rule "pick read"
      i < ports[p].read_count & ports[p].reads[i].phase = ReadAdmitted
      & ports[p].reads[i].subch = s & back_end[s].credits > 0
    ==>
    begin
      back_end_take(s);
      back_end[s].port_reads_inflight[p] := back_end[s].port_reads_inflight[p] + 1;
      ports[p].reads[i].phase := ReadIssued;
    end;
  endruleset;

  rule "pick write"
    complete_writes[s] > 0 & back_end[s].credits > 0
  ==>
  begin
    back_end_take(s);
    complete_writes[s] := complete_writes[s] - 1;
    back_end_give(s);
  end;
endruleset;

-- Back end returns reads in any order
ruleset s: Subch do
  rule "back end returns coherent read"
    back_end[s].coh_read_inflight
  ==>
  begin
    back_end[s].coh_read_inflight := false;
    back_end_give(s);
    if coh[s].phase != CohIssued | coh[s].write then
      error "coherent read return not expected";
    endif;

    -- Response goes out at once, and the credit with it
    coh[s].phase := CohIdle;
    undefine coh[s].write;
  end;

  ruleset p: Port; i: ReadIndex do
    rule "back end returns read"
      i < ports[p].read_count & ports[p].reads[i].subch = s
      & ports[p].reads[i].phase = ReadIssued
    ==>
    begin
      assert back_end[s].port_reads_inflight[p] > 0 "read return not expected";
      back_end[s].port_reads_inflight[p] := back_end[s].port_reads_inflight[p] - 1;
      back_end_give(s);
      ports[p].reads[i].phase := ReadReturned;
    end;
  endruleset;
endruleset;

-- Safety
invariant "coherent request always finds an entry"
  forall s: Subch do coh[s].phase != CohQueued | admissible(s, ClassCoh) endforall;

invariant "pool never over-full"
  forall s: Subch do
    occupancy(s, ClassCoh) + occupancy(s, ClassRead) + occupancy(s, ClassWrite) <= PoolSize
  endforall;

invariant "back-end credits conserved"
  forall s: Subch do credits_held(s) = BeCredits endforall;

invariant "AXI ROB lines within the half"
  forall s: Subch do rob_axi_held(s) <= RobAxiLines endforall;

invariant "bank within its AXI cap"
  forall s: Subch do bank_axi_count(s) <= BankQueueMax endforall;

invariant "line buffers within their number"
  forall p: Port do buffered_lines(p) <= LineBuffers endforall;

invariant "port within its ROB cap"
  forall s: Subch do forall p: Port do rob_lines_held(s, p) <= RobCap endforall endforall;

invariant "coherent read finds a ROB line"
  forall s: Subch do
    coh[s].phase != CohQueued | coh[s].write | rob_coh_held(s) < RobCohLines
  endforall;

-- Finished once every request has been answered. With budgets spent, any
-- other state without an enabled rule is a deadlock.
rule "finished"
  forall p: Port do ports[p].budget = 0 & ports[p].read_count = 0 & ports[p].write_count = 0 endforall
  & coh_budget = 0
  & forall s: Subch do
      coh[s].phase = CohIdle & complete_writes[s] = 0
    endforall
==>
begin
end;

cover "writes hold every entry their class may take"
  exists s: Subch do occupancy(s, ClassWrite) > ReserveWrite & !admissible(s, ClassWrite) endexists;

cover "ROB half full of AXI lines"
  exists s: Subch do rob_axi_held(s) = RobAxiLines endexists;

-- Reached in the min build only, where a half has a shared line
--min cover "port in the shared part of a half"
--min   exists s: Subch do exists p: Port do rob_lines_held(s, p) > RobReserve endexists endexists;

-- Reached in the min build only, where the pool holds more AXI entries than
-- the bank cap
--min cover "read refused by its bank cap alone"
--min   exists s: Subch do exists p: Port do exists i: ReadIndex do
--min     read_head(p, s, i) & admissible(s, ClassRead) & rob_admissible(s, p)
--min     & bank_axi_count(s) = BankQueueMax
--min   endexists endexists endexists;

-- Reached in the default build only
cover "coherent read holding its ROB line"
  exists s: Subch do rob_coh_held(s) = 1 & coh[s].phase = CohIssued endexists;

cover "W data held back by full line buffers"
  exists p: Port do
    buffered_lines(p) = LineBuffers
    & exists i: WriteIndex do data_head(p, i) endexists
  endexists;

cover "copy write waiting for its reads"
  exists p: Port do exists i: WriteIndex do
    data_head(p, i) & ports[p].writes[i].copy & ports[p].read_count > 0
  endexists endexists;

Microarchitecture
=================

This page describes how the units of the block meet: what each one owns, the
signals that pass between them and the cycle in which each signal acts. The
port-level behaviour is specified in the interface specification
(``interface.rst``); where the two differ, the interface specification is
right and this page is fixed.

Units
-----

=================  ==========  ====================================================
Unit               Instances   Owns
=================  ==========  ====================================================
lmf_top            1           Ports, reset synchronizer, back-end opening, IDLE
lmf_axi_port       3           Burst tables, splitters, read line queues, write
                               line buffers, B posting, R buffer and beat
                               formatting
lmf_addr_map       7           Line address to subchannel and DRAM coordinates
                               (one per AXI port side and one in the coherent port)
lmf_subch          2           Wrapper of the five units below
lmf_admit          2           Source arbitration, class limits, pool free list,
                               ROB-line free list, per-port ROB reserves and
                               caps, bank caps
lmf_hazard         2           Line CAM, chains, merges, forwarding pins, order
                               tokens, RAW-blocked read count
lmf_wbuf           2           Write lines, byte enables, data-complete bits
lmf_bank_track     2           Open rows, bank ready counters, per-bank counts,
                               registered refresh levels, admitted-while-due bits
lmf_sched          2           Entry payload, age matrix, qualify, tier and select
                               stages, modes, starvation and wait counters, due
                               and activation holds, set idle, back-end and forward credits,
                               dispatch register
lmf_rh_track       2           Rolling activation counts, management request
                               states and offer register, aggressor trackers,
                               activation hold per bank (one per subchannel,
                               beside lmf_subch)
lmf_rob            1           Read order rings, ROB banks, forward buffers,
                               release to the ports and the coherent port
lmf_coh_port       1           Coherent credits, quiesce handshake, queues toward
                               admission, write data at admission, responses
                               (default build only)
lmf_qos            1           Token buckets, share accounts, latency timers
                               (default build only)
lmf_csr            1           Registers, quiesce, error status, interrupt
lmf_ram_1r1w       many        RAM wrapper over the register-file macros
lmf_rst_sync       1           Reset deassertion synchronizer
=================  ==========  ====================================================

Cycle numbering
---------------

Cycles are numbered by the clock edge that ends them. A read accepted on AR at
edge 0 is split and mapped in cycle 1, admitted in cycle 2, qualified in
cycle 3, tiered in cycle 4 and selected in cycle 5, and the back end samples the
command at edge 6. A write whose only W beat comes with its AW takes the same
cycles. Its beat is collected into the port's line buffer at edge 1, with the
split, the line is admitted in cycle 2 and written into the write buffer at
edge 3, so ``data_complete`` is high in cycle 4, before the write reaches the
select stage.

====  =========================================================================
Edge  What is registered
====  =========================================================================
0     AR handshake (or AW with its first W beat)
1     Line request in the port's per-subchannel queue; ring slot written;
      a write line complete in the port's line buffer
2     ``alloc``; from the lookup: hazard state, pool free list and class count
3     Qualify vector; from ``alloc``: scheduler entry, valid bit and age row,
      bank-tracking entry and counts; the admitted line's data written into
      the write buffer from ``alloc``
4     Tier vector and the candidate vector
5     Select: scheduler valid bit, credits, dispatch register, write-buffer read
      address and ``pick``
6     Back end samples ``be_cmd``; the other units act on ``pick``
====  =========================================================================

The select stage and the units around it meet only through registers. Qualify
and select read no combinational signal of another unit, and the select
result (``pick_now``) changes nothing outside the scheduler except the
write-buffer read address. Every other unit acts on ``pick`` in the cycle
after the select, so a pick costs the rest of the subchannel one cycle of
delay. The same-line consequences are given in the ordering description
(``ordering.rst``).

A new entry is therefore written in two steps. The hazard unit and admission
write their state at the lookup edge, and the scheduler, bank tracking and the
write buffer write theirs one edge later from ``alloc``. The entry can be
qualified in the cycle in which ``alloc`` names it, because the scheduler
decodes ``alloc`` into its view of the entries for that cycle.

Signals between units
---------------------

Line requests
  Each AXI port offers the head of each per-subchannel read queue
  (``rd_req_valid``, ``rd_req``) and its oldest complete write line
  (``wr_req_valid`` has one bit per subchannel, set for the head's subchannel).
  A write line is offered only once every beat of its line request has been
  collected, and the last line of a burst only while the port's B queue has
  room for its response. Write lines are offered in split order, one at a
  time. Admission pops a head with ``rd_req_pop`` or ``wr_req_pop`` in the
  cycle that it admits it. A popped write line keeps its data and mask in the
  port through the next cycle, in which ``alloc`` names it.

Port read path
  Each AXI port holds its accepted bursts in a four-entry burst queue with a
  registered head. The splitter walks the head burst one line per cycle,
  maps the line to its subchannel and DRAM coordinates, takes the port's next
  ring slot (``ring_next_slot``) and pushes the line request, which carries
  that slot, into the read queue of its subchannel. A run answered with an
  error takes a ring slot with ``no_line`` set and enters no queue. The
  splitter stops only while the burst queue is empty or the ring is full.

  Each read queue holds 64 lines, one for every ring slot, and elaboration
  fails if ``read_queue_depth`` is below ``RingSlots``. A queued line owns its
  ring slot from its push until its release, which comes after admission has
  popped it, so a queue cannot be full while the ring has a free slot. A
  subchannel whose queue is backed up therefore never holds up the port's
  lines for the other subchannel. The ring order, per-ID order and the slot
  carried by each line are those of the split. An assertion checks that no
  push meets a full queue.

  A queue of 64 requests is too large for flops, so each read queue is an
  ``lmf_fifo_ram``. It keeps its entries in a 64-deep RAM behind the RAM
  wrapper (two register-file macros, with the request padded to 128 bits),
  with two prefetch flops and the registered head that admission reads in
  front of it. A push into an empty queue reaches the head at the next edge,
  as in the table of `Cycle numbering`_. A push is written into the RAM only
  while the RAM holds entries, or while the prefetch stage has no room for
  the push and a word being read. The RAM is read ahead whenever the prefetch
  stage has room for the word, so the head is refilled at every pop and one
  push and one pop per cycle are sustained. Both decisions use registered
  counts only, which keeps admission's pop away from the RAM's pins. The RAM
  never holds its full depth, so it is never read and written at one address
  in one cycle.

Lookup
  ``lookup`` is combinational in the admission cycle. ``lookup.valid`` means that
  admission commits this cycle, whatever the hazard outcome: admission needs a
  free pool entry, a class allowance and, for a read, a ROB line, even for a
  request that then merges. ``lookup.entry`` is the entry being allocated.
  ``lookup_result`` comes back in the same cycle: ``merge`` (the write merges
  into ``target`` and takes no entry) or ``forward`` (the read is served from
  the write in ``target``).

Allocation
  ``alloc`` is registered at the end of the admission cycle and is valid for
  one cycle. With ``merged`` clear it creates entry ``alloc.entry``; with
  ``merged`` set it creates no entry and names the target. Reads carry their ROB
  line. The hazard unit writes its own state at the same edge from ``lookup``.

Pick
  ``pick_now`` is the combinational result of the select stage in the select
  cycle. At the edge that ends it, the scheduler clears the entry's valid bit,
  takes the back-end or forward credit, loads the dispatch register, loads its
  bank-gap counter for the bank of a pick that is not forwarded, and registers
  ``pick``. ``pick`` is the pick event, and every other unit acts on it at the
  edge that ends the following cycle, as the table below gives. The select
  stage does not see a pick again, because the entry's valid bit is already
  low.

  The select stage picks a bank at most once in any ``bank_gap`` + 1
  consecutive cycles. A pick in cycle P loads the bank's gap counter with
  ``bank_gap`` at the edge that ends P. In cycle P+1 the select stage masks
  the entries of the bank that ``pick`` names, and from P+1 on the tier stage
  leaves out the entries of every bank whose counter will still be running in
  the next select cycle. The bank can be picked again in cycle P +
  ``bank_gap`` + 1. A ``bank_gap`` of zero imposes no gap.

  .. list-table::
     :header-rows: 1

     * - Unit
       - Acts on ``pick`` (edge ending the cycle after the select)
     * - Admission
       - Sets the entry in the pool free list and lowers its class count. The
         entry can be allocated by a lookup in the next cycle.
     * - Hazard unit
       - Clears the entry from the CAM, releases its line and order successors
         and lowers the pin count of a forwarded read's source. A lookup in
         the cycle that ``pick`` is valid treats the entry as gone.
     * - Bank tracking
       - Clears the entry, lowers the bank's counts and, for a pick that is
         not forwarded, raises the bank's ready counter to ``bank_gap`` - 1.
         In the cycle in which ``pick`` names the bank, bank tracking already
         reports it busy, so the bank reads busy from P+1 through P +
         ``bank_gap``, as if the counter had been raised at the select edge.
     * - Scheduler
       - Counts a write or read pick in the mode unit (batch count and the
         served term of the wait timer) and counts the bypasses of the older
         entries of the picked bank. The wait and starvation counters of an
         entry clear at every edge at which it is neither valid nor being
         allocated.
     * - Write buffer
       - Returns the data and the byte mask of the line read at the select
         edge.

Entry state into qualify and select
  Every input of the qualify and select stages from another unit is a
  register, or a register decoded with the registered ``alloc`` for the entry
  being allocated: ``blocked``, ``pinned``, ``merge_pending`` and
  ``raw_blocked_reads`` from the hazard unit, ``data_complete`` from the write
  buffer, bank readiness and row hits from bank tracking, and ``urgent`` from
  the QoS timers. Bank tracking uses its registered copies of
  ``be_refresh_busy`` and ``be_set_refresh_busy`` for bank readiness
  (Refresh levels below).

  Qualify does not wait for write data. The select stage masks its candidates
  with the registered entry state that can change after an entry has
  qualified: a write is picked only while ``data_complete`` is set, and
  ``merge_pending`` and ``pinned`` are clear. It reads ``data_complete``
  without the clear of a new allocation, because a line being allocated is
  never a candidate.

Coherent marks
  The hazard unit keeps a mark per entry (default build). At the lookup edge
  of a coherent request, merged or not, it marks every valid entry of the
  request's line, except the entry that ``pick`` names. At every edge it also
  marks each valid entry that a marked entry waits on: the line predecessor
  of a marked entry with ``has_pred`` set, and the order predecessor of a
  marked entry with ``order_has_pred`` set. The mark of an entry clears at the
  edge that ends the cycle in which ``pick`` names it, and the clear wins over
  a mark of the same edge. A new entry starts unmarked, and a coherent
  request's own entry is marked at its lookup edge, so every coherent entry
  is marked for its whole life and a reused entry never keeps a mark.

  The line compare of the lookup is the one the CAM already makes for every
  entry. Its result for the entries that are not tails goes only into the
  mark registers, so the lookup path does not grow. The marks of the
  predecessors are found from registers alone: each marked entry decodes its
  ``pred`` and ``order_pred``, and each entry ORs the decodes that name it
  (64 x 64 per link).

  The marks go to the scheduler as a register (``marked``). Qualify treats an
  entry as coherent when its class is coherent or it is marked: it is allowed
  in either mode and enters the coherent tier unless it is urgent. A
  coherent request is marked in the cycle in which ``alloc`` names it, so it
  qualifies as before. A lookup neither merges into nor forwards from a marked
  write. A coherent write can still merge into an unmarked tail, which its own
  lookup marks at the same edge.

  The forwarded reads that pin a write of the coherent request's line are
  marked with the line. A write marked later through an order link keeps
  unmarked pins, and these go in the row-hit tier, in either mode, without
  a bank.

Candidates
  ``select_candidate[e]`` is registered at the same edge as the tier vector
  and is high in the cycle in which entry ``e`` is a candidate of any tier of
  the select stage. The hazard unit refuses merges into and forwards from such
  an entry, because the select stage can pick it in the cycle of the lookup.

Row-hit hold
  Qualify registers two marks per entry with the qualify vector: the
  starvation-urgent entries that could be picked, and the row hits that are
  neither urgent nor forwarded. In the tier cycle the scheduler leaves out a
  marked row hit when a marked starving entry of its bank still has its valid
  bit set. The valid bit drops at the edge that ends the starving entry's
  select cycle P, so the tier vector of cycle P+1 no longer holds the bank's
  row hits, and they can be picked from P+2. The tier vector that select uses
  in P+1 was formed in P and still holds them, but in P+1 the select stage
  masks the bank that ``pick`` names, because ``bank_gap`` is at least 1
  (Register map, Protected registers). A held row hit is still eligible, so
  it counts its cycles toward ``wait_limit``.

Refresh levels
  Bank tracking registers ``be_refresh_busy``, ``be_set_refresh_busy`` and
  ``be_set_refresh_due`` of its subchannel at every edge, straight from the
  ports into flops with no logic in front, and resets the copies to zero. A
  bank is ready only while neither the registered level of its rank nor that
  of its set is high. A level that rises in cycle R therefore stops
  qualification from R+1, and an entry qualified in R is tiered in R+1,
  selected in R+2 and on ``be_cmd`` in R+3, the fourth cycle of the level.
  After the level falls in cycle F, qualification resumes in F+1 and the first
  command can follow in F+4. These are the four cycles of the interface
  specification (Back-end interface, Refresh). The set of a bank is its rank
  and bank bits, so each bank's readiness gains one input, the registered
  level of its own set.

  The due level is registered as the hold level of the interface
  specification (Scheduling, Due refreshes, Hold limit), and it is the one
  level with logic between its port and its flop. Per set, an 8-bit count
  holds n of the last cycle, capped at HOLD_LIMIT: at each edge it is loaded
  with zero where the set's due level is low, and otherwise counts up by one
  while it is below HOLD_LIMIT. The flop of the hold level takes due AND
  (count < HOLD_LIMIT), so the level falls at the edge that ends cycle
  HOLD_LIMIT + 1 of the due level. The count and the hold level reset with
  the block's logic, two cycles after ``rst_n`` rises. The compare is between
  flops of the count and the register, so the path from the due port is one
  AND into the flop, and the increment and compare are flop to flop. Nothing
  that reads the hold level gains logic.

Due holds
  Bank tracking keeps one bit per entry, ``admitted_due``, set for an entry
  admitted while its set was due. At the edge that ends the cycle in which
  ``alloc`` names a new entry, the bit is loaded with the registered hold
  level of the entry's set, which is the level of the lookup cycle. At every
  other edge the bit is cleared where the registered hold level of the
  entry's set is low. Per entry, bank tracking gives the scheduler
  ``entry_due`` (the registered hold level of the entry's set) and
  ``entry_admitted_due``, both
  decoded with the registered ``alloc`` for the entry being allocated, like
  ``entry_row_hit``. Each is an 8-to-1 select of flops by the entry's
  registered set.

  Qualify forms the due hold of each entry in the qualify cycle, from the
  terms it already has:

  ``due_held = refresh_aware & entry_due & ~urgent & ~coherent & ~forwarded &
  ~(entry_row_hit & ~entry_admitted_due & ~blocked & mode_kind)``

  Here ``coherent`` is the coherent class or the mark, ``urgent`` is any of
  the three urgency flags, ``blocked`` is the hazard unit's line and order
  block, and ``mode_kind`` is high for a read in read mode and a write in
  write mode, from the registered mode. The mode term uses the mode alone,
  not the pending counts, because those are formed from ``due_held`` and
  would close a loop. A due-held entry is left out of the qualify
  vector, of ``eligible`` and of the pickable terms that feed the mode unit
  (``pickable_write``, and the reads behind ``read_pending``), so the mode
  unit counts due-held writes as not pickable and due-held reads as not
  pending. The wait counter counts on its own term: the eligibility of an
  entry that is not due-held, and for a due-held entry the eligibility
  without the due hold and without the mode. A due-held entry therefore keeps
  counting toward ``wait_limit`` whatever the mode, turns urgent and is then
  allowed in either mode. The
  bypass count does not depend on eligibility and is unchanged.

  Every input of ``due_held`` is a register or a register decoded with
  ``alloc``: the set levels, the admitted-due bits, the marks, the row-hit
  bits, the urgency compares of the counters and the QoS flags. It adds two
  gate levels ahead of the qualify vector, the pickable terms and the wait
  counter's increment, and one AND at each leaf of the mode unit's count
  tree. Nothing from a port reaches it without a flop.

  ``refresh_aware`` is bit 16 of SCH_BANK and comes with the other scheduler
  fields in the scheduler's register struct. As a protected field it changes
  only while the pool is empty, when no entry can be due-held.

Set idle
  The scheduler keeps two bits of history per entry, ``due_held`` of the last
  two cycles. An entry being allocated reads its history as not held. In each
  cycle an entry counts toward its set when it is valid or being allocated, is
  not forwarded, and is not due-held both in this cycle and in the two cycles
  of its history. For each of the 8 sets the scheduler ORs the counting
  entries of the set, found from the registered bank index, with admission's
  lookup decode for the set (below), and registers the inverse as
  ``set_idle_q`` at the end of the cycle. The path runs from ``due_held``
  through a 64-input OR per set into the flop within the qualify cycle,
  alongside the qualify vector. A picked entry's valid bit drops at the edge
  that ends its select cycle, so its set reads busy through the cycle in which
  its command is on ``be_cmd``.

  Admission gives ``lookup_set``, 8 bits with the bit of this cycle's lookup
  set, or none without a lookup, formed from the commit and the set of the
  winning head. The heads are registered, so only the commit is late. The
  port is ``be_set_idle = set_idle_q & ~lookup_set``, formed in
  ``lmf_subch``. This is the one path from the admission cycle to a port. It
  leaves admission's commit, which follows the bank turn and the
  arbitration, through two gate levels, so the back end must sample
  ``be_set_idle`` in a flop at the edge with no logic in front. ``set_idle_q`` resets to zero, which keeps
  ``be_set_idle`` low in reset and in the first cycle after it.

Write data
  Each AXI port collects the beats of its write line requests in two line
  buffers (data and byte mask), in split order, with each beat's strobes
  masked to its lanes. The splitter lists every run, dropped or not, and the
  oldest W beat goes into the buffer being filled with the lanes of the run at
  the head of that list. When the list is empty the run being split is used
  directly, so the only beat of a write that comes with its AW completes its
  line at edge 1. A buffer holds its line from the run's last beat until the
  line is popped. A line request whose run is dropped (an error response)
  fills a buffer in the same way and leaves the port's order when it reaches
  the head, without admission.

  Two buffers keep one line per cycle for full-width bursts: a buffer popped
  at a lookup edge is read by the write buffer in the next cycle and can take
  a new beat at the edge that ends it. The popped line is the one just behind
  the head, so the port needs no other record of it.

  Every admitted line, a new AXI write, an AXI merge or a coherent write, is
  written into the write buffer at the edge that ends the cycle in which
  ``alloc`` names it. The source that ``alloc`` names offers the line
  (``wbuf_wr``: entry, data, byte mask ``strb``, ``last`` set) in that cycle:
  the entry of a new write, or the target of a merge. A subchannel admits one
  request per cycle, so exactly one writer offers a line in any cycle, and the
  write buffer takes it at once. The write address and data come from
  registers, never from the combinational lookup.

  The write buffer has no arbiter. ``wbuf_wr_ready`` equals
  ``wbuf_wr_valid``, and the line is selected by an AND-OR of the four
  writers. The min build has no coherent writer, so its input is ignored.
  Assertions check that at most one writer offers a line at an edge, that a
  line is written only in a cycle whose ``alloc`` names a write to that line
  from that writer, that every write in ``alloc`` brings its line, and that
  ``last`` is set.

  For a new write the write replaces the clear of the line: the byte enables
  are loaded from the mask and ``data_complete`` is set. For a merge the mask
  is ORed into the target's byte enables. ``complete_now[e]`` is high in the
  cycle in which line ``e`` is written. The write buffer's outputs to the
  hazard unit (``data_complete`` and ``all_bytes``) apply the clear of
  ``alloc`` already in that cycle, so a write admitted in the cycle before a
  lookup reads as incomplete, and a lookup never sees the state of a line's
  previous occupant.

  A merge sets ``merge_pending`` of the target in the hazard unit at the
  merge's lookup edge, and the merged line is written at the next edge, which
  clears it. The target is therefore masked from the select stage for exactly
  the cycle in which its merged data is written. A target takes a merge only
  while its data is complete and no merge is pending, so no two lines are
  written for one target at one edge. The select stage picks a write at the
  earliest in the cycle after its line is written.

  A port pushes a burst's B response at the edge at which the burst's last
  line is written into the write buffer, or, for a burst whose last run is
  dropped, at the edge at which that run leaves the port's order. Lines and
  dropped runs leave in split order, so responses are pushed in AW order and
  never ahead of an earlier line of the burst. A dropped last run does not
  leave in a cycle in which a written line pushes its response, which keeps
  the B queue to one push per edge. The queue holds 8 responses, and the room
  check counts the push of the line being written.

Write-buffer read
  In the select cycle the scheduler drives the read address of the line RAM:
  the entry of a picked write, or the source entry of a picked forwarded read.
  The address is registered in the RAM macro and is the data half of the
  dispatch register. In the next cycle the write buffer returns the RAM data
  and the line's byte enables, selected by ``pick``, and both go straight into
  ``be_cmd`` or the forward path.

  The RAM returns unknown bits for the bytes that are written at the edge at
  which they are read, so the write buffer answers that case with its own
  bypass. It registers the entry, data and mask of every line at the write
  edge. In the next cycle it compares that entry with the line that ``pick``
  names and, on a match, replaces the written bytes of the RAM data. Both
  sides of the compare are registers. The pick pipeline never reads a line at
  the edge at which a line is written into it: a write is picked only with its
  data complete and no merge pending, and a forwarded read's source is
  complete and pinned. The bypass therefore covers a collision that the
  pipeline does not make today. An assertion checks the bypassed bytes and
  counts the collisions.

Bank counts
  Bank tracking counts the entries of each bank, and among them the AXI
  entries, reads and writes together. A count rises at the edge that ends the
  cycle in which ``alloc`` names the entry (edge 3 of the table above) and
  falls at the edge that ends the cycle in which ``pick`` names it. Admission
  refuses an AXI request to a bank whose AXI count, plus the entry that
  ``alloc`` holds for that bank if it is an AXI entry, has reached
  ``bank_queue_max``. Admission takes one request per cycle, so the sum counts
  every earlier admission and the cap is never exceeded. The check does not
  take out the entry that ``pick`` names, so a slot freed by a pick in cycle P
  can be taken by a lookup in P+2 at the earliest.

  Bank tracking gives admission one full flag per bank (``bank_full``),
  formed only from the registered count and the registered ``alloc``, so it
  settles early in the admission cycle. An AXI write that then merges takes
  no entry and is not counted, but it is refused at a full bank like any
  other AXI request, because the flag is read before the lookup. A second
  flag per bank (``bank_one_left``) is set when the same sum is exactly
  ``bank_queue_max`` - 1. It comes from the same registers, and the two flags
  are never set together.

  Both flags compare against a copy of ``bank_queue_max`` that bank tracking
  keeps in flops of its own, together with the cap less one and less two.
  The field is protected, so the copy is exact whenever a request can be
  admitted, and the path from the CSR no longer runs through the flags into
  the lookup. The copy resets to a cap of zero, so every bank reads full in
  the first cycle after reset, while the ports are still closed.

Bank turns
  Admission keeps a last-served port for each bank, 64 flops of two bits
  that reset to port 2, so that the first turn goes to port 0. Each is loaded
  with the port of an AXI head admitted to its bank's last place (while
  ``bank_one_left`` is set) at the edge that ends the admission cycle. A write
  that merges there loads it too, although it takes no place, because the
  merge is known only from the lookup and the flops are kept off that path.
  A place taken with two or more left does not load it.

  A port keeps the first turn for a run of ``BankTurnRun`` (16) last places
  per unit of its weight (a weight of 0 counts as 1). Each bank has a run
  count beside its last-served port, which stops at the port's limit, and a
  registered turn base, the port just before the first in turn: the port
  before the last-served port while the run is below the limit, and the
  last-served port once it reaches it. The order logic reads only the turn
  base. Runs in proportion to the weights keep the QoS shares at a full
  bank, where the turn and not the round robin picks the port. The share
  logic alone does not, because a port that waits for the other's run stops
  counting as a contender after 15 cycles. A strict turn of
  one place per port cuts two ports' sequential streams that meet in one
  bank into alternate row misses, and ``row_hits`` fell from 92.5% to 84.8%
  of the greedy FR-FCFS count with it. A run of 16 gives 96.2%.

  In a cycle in which a bank has one place left, a ready AXI head
  (``read_ready`` or ``write_ready``) for that bank is held when a port that
  comes before its own port in the bank's turn also has a ready head for the
  bank. The turn starts at the port after the last-served one and wraps, so
  with port 1 last served the order is 2, 0, 1. The read and write heads of
  one port never hold each other, and the port's own alternation chooses
  between them. A held head is masked from the arbiter for that cycle only.
  The first port in turn always keeps its head, so the arbiter still has a
  ready head and no admission slot is lost to the hold. With two or more
  places left no head is held and the weighted round robin decides.

  While k ports keep ready heads for a bank, each of them takes its last
  place at least once in every 16 W + 1 times the place is taken, with W
  the sum of the other ports' weights (16(k - 1) + 1 at the reset weights). A
  run ends after 16 places or when its port has no ready head for the bank,
  and the turn then moves to a port between the last-served port and the
  waiting head, so a port that stays ready waits for at most k - 1 runs of
  other ports. Its own run alternates its read and write heads, so a head
  is admitted within its port's first run. Admissions made while two or
  more places are left follow the arbiter and leave the turn where it is,
  so two ports cannot keep a third out by taking places in between.

  The heads, ``bank_one_left`` and the last-served flops are registered, so
  each head's bank, the flag and last-served port of that bank, and its
  order against the heads of the other ports settle early. Only an AND with
  the ready bits and a small OR per head are added between the class and ROB
  flops and the arbiter.

  ``port_admissible``, which tells the QoS share logic that a port has a
  request waiting, is taken before the hold. A held head still waits, and
  another port takes the place in the same cycle, so the port must not lose
  its claim on the share. The share logic also forms ``port_eligible`` from
  ``port_admissible`` in the same cycle, and the hold depends on
  ``port_eligible``, so taking it after the hold would close a
  combinational loop.

  The last-to-bank hint of a command is set when the bank's count, with the
  entry that ``alloc`` holds added and the entry that ``pick`` names taken
  out, is one. Bank tracking gives this per entry (``entry_last``), and the
  scheduler registers the winner's bit with the command.

Credits
  The scheduler holds ``be_credits`` back-end credits, loaded when ``be_open``
  first rises, and one forward credit per forward-buffer line. Both are taken at
  select. A back-end credit pulse or a forward-credit return adds one.

Coherent credits
  A coherent write's credit returns at the later of its entry's free (its
  registered pick, or its admission when it merges) and its WriteAck. The
  first of the two is recorded on the resource that is still held: a pick
  that comes first sets a bit of the write's tag, which stays in use until the
  WriteAck, and a WriteAck that comes first sets a bit of the write's entry,
  which stays allocated until the pick. A table from entry to tag, written when
  a coherent write is allocated, names the tag of a pick. An acknowledged write
  still waiting for its pick holds no tag bit, so the home node can reuse its
  tag, and the newer write's tag bit never touches the older write's credit. Credits that fall due
  in one cycle are added to the held count and granted one per cycle.

ROB
  A port pushes one ring slot per line request in the split cycle and is told
  the slot index in advance (``ring_next_slot``). Admission of an AXI read binds
  the slot to its ROB line; admission of a coherent read binds its tag. Lines
  whose response is an error without memory access are pushed with ``no_line``
  set and are present at once. The ROB sends whole lines to a port's R buffer,
  one credit per R-buffer line, and the port returns a credit when the line's
  last beat leaves on R. A freed ROB line is returned to its subchannel's
  admission unit with the source that held it, at most two per bank per cycle,
  so admission keeps no owner table of its own.

  A ring slot is freed at the edge where its line is released, while older
  slots of other IDs may still wait, and ``ring_next_slot`` is the lowest free
  slot. Per-ID order comes from the links between slots of one ID. Among the
  releasable slots the ring takes turns, starting after the slot it released
  last. Each ring compares a written line with the ROB line bound to every
  busy slot and marks the matching slot ready at the edge of the write, so no
  owner table lies between a back-end return and the ring and no cycle is
  added. The returned and the forwarded line of a bank are compared
  separately, and the back-end return valid only gates the result of the
  compare.

  The slot offered for release is held one-hot in a candidate register, with
  its ``no_line`` and bank bits, so the read-port arbiter starts from flops.
  The ID, beats, last flag, response and line are read from the slot arrays
  through a one-hot select in the cycle in which the slot is offered, because
  those arrays are registers too. The next candidate is computed from the flag
  values about to be loaded, once for a granted and once for a waiting present
  candidate, and the grant selects between the two at the edge, so a fill or
  push reaches the candidate at the same edge as it reaches the flags. A slot
  pushed with ``no_line`` that wins at once is registered apart from the
  search result and chosen after the flops, because the ID lookup of the push
  settles too late to steer every slot bit.

  A slot is busy from its push but holds a line only from its bind edge, and a
  reused slot still holds the line of its last occupant until then. Each slot
  therefore has a bound bit, set at the bind edge and cleared at the push, and
  only bound slots take part in the compare. Without it a slot reused while
  its old line serves another port would take that port's data.

  A slot pushed at the edge where the last slot of its ID is released has no
  predecessor and starts with its predecessor done. The released slot keeps no
  link to it, because the slot can be reused at once and a link would make two
  slots wait for each other.

  Coherent lines are released by tag in the order in which their data
  arrives. A back-end return of a coherent line is written into its bank, and
  a forwarded coherent line stays in the forward buffer, where it is read in
  place and never written into the bank. Either arrival pushes the line's tag,
  and for a forwarded line its forward-buffer index, into a queue of
  2 x ``coh_credits`` entries. When several coherent lines arrive in one cycle,
  bank 0's go ahead of bank 1's and a bank's return ahead of its forwarded
  line. In every cycle the head of the queue is released unless the response
  port holds it back. A line in a bank is read on copy 0 of the bank, and the
  AXI ports then share the other three read ports. A forwarded line is marked
  taken at its release and read from the forward buffer in the next cycle, and
  the buffer pops it once it reaches the head, even in a cycle with a return.
  The queue
  has no full check, because a bank never holds more coherent lines than its
  subchannel has credits.

  A forwarded line is written into its bank only in a cycle without a return,
  so a coherent line that went through the bank could wait for as long as the
  back end returned a line in every cycle. A release that took the
  lowest-indexed waiting line of each bank would also let lines that arrive
  later pass a waiting line without limit. The queue avoids both.

Coherent responses
  The response port sends one response per cycle from a register, and a line
  from the ROB is always taken in its cycle. Without a line, error answers to
  reads are sent first, then WriteAcks, which take turns between the two
  subchannels and the WriteAcks with the error flag. Once a WriteAck has waited
  8 cycles and a line is arriving, the port raises ``coh_line_hold``, the ROB
  releases nothing in that cycle, and the WriteAck is sent in the gap. The wait
  count starts again after each WriteAck, so the hold is raised at most once in
  10 cycles.

  A coherent read whose data reaches the ROB in cycle t, on ``be_ret`` or on
  the forward input, is valid on ``coh_rsp`` as ReadData by cycle t + W + 2,
  where W = L + ceil(L / 9) and L = 2 x ``coh_credits`` is the most coherent
  lines the ROB can hold. With 16 credits per subchannel, L is 32, W is 36 and
  the bound is t + 38. The line waits behind at most L - 1 older lines, and at
  most ceil(W / 10) of the W cycles after its arrival are held, so the line is
  released by cycle t + W, passed to the response port in the next cycle and
  sent in the one after. The ROB asserts the bound for every line, and the
  response port asserts that every line it takes is on ``coh_rsp`` in the next
  cycle.

Class allowance
  Admission keeps one allowance flop per class, loaded at every edge, and a
  copy of the class fields of the CSR (reserves and exponents) in flops of
  its own. In each cycle it evaluates the class rule four times from the
  registered class counts and that copy, each time with one entry added to a
  different class,
  and the class of the request that commits in that cycle selects which
  result is loaded. With no commit the counts as registered are used. Frees of
  the cycle are not subtracted. The arbitration of the next cycle reads only
  the flops, so no path runs from the CSR fields or the class counts through
  arbitration to the class counts within one cycle. The flops reset to
  refuse every class, which costs nothing because the ports are closed after
  reset. The protected fields change only while the block is quiesced and
  idle, so the two-cycle delay of a CSR write, through the copy and the
  allowance, is never seen by a request. The copy keeps the CSR's outputs
  out of the class rule's paths.

ROB line rule
  Admission counts the ROB lines that each AXI port holds in its half. A
  count rises at the edge that ends the cycle in which a read of the port
  commits and falls at the edge that ends the cycle in which the ROB returns
  one of the port's lines (``rob_free_valid`` with ``rob_free_source``).

  The rule is held in one room flop per port. In each cycle admission takes
  the returned lines out of the registered counts and evaluates the rule four
  times on the result, once with a line added to each port and once with
  none, and the port whose read commits in the cycle selects which result is
  loaded. The arbitration therefore reads one flop per port, and the frees,
  the counts and the reserve and cap fields have a full cycle to reach the
  room flops. The read of the present cycle must be counted in the
  lookahead, or the port could take another line in the next cycle past its
  cap or the shared part.

  A returned line counts as free from the cycle after its return. The rule
  can therefore refuse a read that could have been taken a cycle earlier,
  but it never admits one too many. The flops reset to refuse every port,
  which costs nothing because the ports are closed after reset. A reserve or
  cap write reaches the flops one cycle later. The fields are protected and
  change only while the block is quiesced and idle, so no request sees the
  delay.

Activation tracking
  ``lmf_top`` places one ``lmf_rh_track`` per subchannel beside
  ``lmf_subch``. It takes the subchannel's ``be_act`` and ``be_ref`` ports,
  drives its ``manage`` port, and gets the tracking fields (``rh_regs_t``)
  from the CSR and the subchannel's open flag (``be_open``) from
  ``lmf_top``. Its outputs are ``bank_hold`` (64 bits, registered) into
  ``lmf_subch``, and ``idle``, ``request_taken``, ``held_any`` and
  ``manage_error`` into ``lmf_csr``. STATUS.IDLE also needs ``idle`` of both
  units, and RH_REQUESTS and RH_HOLD count ``request_taken`` pulses and
  ``held_any`` cycles. ``lmf_top``
  and ``lmf_top_min`` take ``be_act_t``, ``be_ref_t`` and ``manage_req_t`` as
  type parameters like the other port structs.

  Both reports are registered at the port, with no logic in front. In the
  next cycle (t + 1 for a report of cycle t) the unit applies them. Each of
  the 64 counts has its own saturating adder, which adds one for an ACT of
  its bank and subtracts the decrement of a refresh report that covers it,
  and loads the result at the edge that ends t + 1, so the counts of t + 2
  include the report. The same edge moves a TAKEN set to NONE for an accepted
  RefManage report, sets the adjustment flags of its 8 banks, and registers
  ``manage_error`` for a report that is not accepted and came while ENABLE
  and ``be_open`` were both high. The error pulse is high in t + 2, and the
  CSR sets ERR_STATUS.MANAGE at the edge that ends it. A report before the
  subchannel opens has no effect, because ``be_open`` is low then and ENABLE
  is clear too (it resets clear and can be written only once the ports are
  open).

  At every edge that ends a cycle with ENABLE clear, every count is loaded
  with 1,023, every request state with NONE and ``manage_valid`` with 0, the
  pipeline is emptied and the written and adjustment flags are cleared. The
  first cycle with ENABLE set therefore starts from the state that the
  interface specification gives. The round-robin pointer resets to set 7 and
  keeps its value while ENABLE is clear.

  ``bank_hold[b]`` is loaded at every edge with ENABLE AND (count >=
  RAAMMT), so it holds the compare of cycle c - 1 in cycle c. The scheduler
  registers it once more (Activation hold, below), which gives the hold at
  qualify in cycle c from the compare of cycle c - 2, as the interface
  specification defines it. The compare is flop to flop. ``held_any`` is the
  OR of ``bank_hold``, a flop of its own, so ``held_any`` in cycle c - 1 tells
  that some bank is held at qualify in cycle c. The CSR counts it into
  RH_HOLD at the edge that ends c - 1, which is why a read in cycle c already
  includes the hold of cycle c. ``request_taken`` is registered, high in the
  cycle after the take, and counted into RH_REQUESTS at the edge that ends
  that cycle. Both counters wrap.

Management requests
  Each set has two bits of request state in flops. A set moves from NONE to
  PENDING at the edge that ends a cycle in which ENABLE is set and the OR of
  its 8 banks' compares against RAAIMT is high. The compares come from the
  count flops, so the state is one edge behind the counts.

  The offer register holds the set, the 8 rows and the 8 row-valid bits,
  and ``manage_valid``. At the edge that ends a cycle in which it holds no
  valid offer, or the offer is taken, it loads the first PENDING set in a
  round robin of 8. The search starts after the set on offer when an offer
  is valid, which is then the set being taken, and after the pointer (the
  last set taken) otherwise. The set on offer is left out, so the choice does
  not wait for ``manage_ready``. A take moves the pointer to the taken set at
  the same edge, moves the set to TAKEN and pulses ``request_taken`` in the
  next cycle. The load names the rows of the chosen set from
  the tracker flops of its 8 banks in the same cycle: an 8-to-1 select of
  each bank group's highest row and count, lowest count and flags by the
  chosen set, then a 10-bit subtract and compare against ROW_MIN. The select
  depends on the round-robin result, which makes this the unit's longest
  path, and it ends in the offer register. At the take, each bank of the
  set copies its named row and row-valid bit into per-bank flops, which the
  adjustment later uses. ``idle`` is high while every set is NONE and,
  while ENABLE is set, no bank's compare against RAAIMT is high. It comes
  from the state and count flops and the register fields with no further
  flop, so a write that sets ENABLE or lowers RAAIMT to a count lowers it
  from the first cycle after the write's edge, in time for the next APB
  transfer. The count term covers the cycle in which a set is back to NONE
  after its report while a bank still needs management, before the set turns
  PENDING again.

Aggressor tracker
  The trackers of a subchannel are 64 words, one per bank, in one
  ``lmf_ram_1r1w``. A word holds 8 entries of 29 bits (valid, row 18 bits,
  count 10 bits) and the lowest count with its index (13 bits), 245 bits
  padded to 256, so the RAM maps to four 64 x 64 register-file macros. Per bank the unit keeps in flops a written bit (the
  word has been written since ENABLE was set, so an unwritten word reads as
  empty whatever the RAM holds), the highest entry's row, count and valid
  bit, the lowest count, the adjustment flag with its named row and flag,
  and the named row and flag of the request taken.

  An ACT report of cycle t goes through three stages, one cycle each:

  ============  ========  =====================================================
  Stage         Cycle     Work
  ============  ========  =====================================================
  Read          t + 1     RAM read address from the registered report
  Compute       t + 2     Word from the RAM or forwarded. If the bank's
                          adjustment flag is set, subtract the word's lowest
                          count and clear the named entry, and clear the
                          flag. Match the row, increment the hit or replace
                          the lowest entry, and register the new word
  Write-back    t + 3     Highest entry and lowest count of the new word. At
                          the edge that ends t + 3 the word is written to the
                          RAM and the bank's flops are loaded
  ============  ========  =====================================================

  The tracker state of cycle t + 4 therefore includes the report, which is
  TrackerDelay = 4. The unit keeps a second pending bit per bank for
  naming, set with the adjustment flag and cleared at the write-back edge of
  the ACT that applied it, so that a bank names no row while its adjusted
  word has not yet reached the highest and lowest flops.

  An ACT of the same bank reported one or two cycles later reads a stale
  word. One cycle later, its compute stage takes the earlier ACT's new word
  from the write-back stage register. Two cycles later, its read comes at the
  edge at which the earlier word is written, so its compute stage takes a
  copy of the last word written. The newest of the two sources wins over the
  RAM output, so the updates run as if one at a time in report order, and
  the RAM is never relied on to return data written at the edge of the read.
  A word whose written bit is clear enters the compute stage as all invalid.

  The adjustment flag of a bank is set at the edge that ends t + 1 for an
  accepted RefManage report of cycle t, in time for the compute stage of an
  ACT reported in cycle t, the first ACT that must apply it. The adjustment
  uses the bank's named row and flag, loaded at the take, and clears the
  flag. A take does not load them for a bank whose adjustment is still
  pending, because such a bank names no row, so the pending adjustment keeps
  the row of the take before it.

Activation hold
  The scheduler registers ``bank_hold`` once more per pool entry
  (``lmf_sched_hold``), so that qualify reads one flop per entry and no 64-to-1
  select lands on the path into the mode unit's count of pickable writes. At
  the edge that ends the cycle in which ``alloc`` names an entry, the entry's
  hold flop is loaded from ``bank_hold`` of the bank of the request that
  ``alloc`` holds, because the entry's stored bank is still that of its last
  occupant until that edge. At every other edge it is loaded from the
  entry's stored bank. In the cycle in which ``alloc`` names the entry,
  qualify reads a registered copy of ``bank_hold`` selected by ``alloc``'s
  bank, which has the same age as the entry flops. At
  qualify it forms ``act_held`` per entry: the entry's registered hold bit AND
  NOT the entry's row-hit bit AND NOT forwarded. The row-hit bit is the one that the
  row-hit tier uses. ``act_held`` joins ``due_held`` wherever the latter
  acts: it leaves the entry out of the qualify vector, ``eligible`` and the
  pickable terms of the mode unit, the wait counter counts the eligibility
  without both holds and the mode, and the set-idle history records the OR
  of the two holds. It is not masked by urgency, the coherent class or the
  mark.

Opening after reset
  ``lmf_top`` keeps every port closed, ignores back-end returns and credit
  pulses, and holds ``be_open`` low for a subchannel until ``be_idle`` has been
  seen high for it after reset. The ports open once both subchannels are open.

Ordering
========

This page describes how a subchannel orders the requests that meet on one line
and how the flow-control loops around the pool stay live. The rules were
settled with the two Murphi models in ``model/`` (see ``model/README.rst``) and
are implemented in ``lmf_hazard`` and the scheduler. Use this page when you
write a test that puts several requests on one line, or when you change a rule
that the hazard unit or the pick pipeline depends on.

Same-line chains
----------------

Every admitted request is compared with the 64 entries of its subchannel by
line address. The entries of one line form a strict chain in admission order,
whatever their kinds (read after write, write after write, write after read and
read after read). Each entry holds a pointer to its predecessor, and the newest
entry of the line carries the tail bit. A new entry takes the line's tail as
its predecessor and becomes the tail.

An entry is blocked while its predecessor is in the CAM. The hazard unit acts
on the registered pick (``pick``), one cycle after the select stage picked the
predecessor, and releases the successor at the edge that ends that cycle. The
successor can qualify two cycles after the predecessor's select cycle and be
picked at the earliest four cycles after it. The back end performs the
commands of one line in the order it receives them, and the chain makes that
order the admission order.

Pick timing on one line
-----------------------

Cycle P is the cycle in which the select stage picks entry T (``pick_now``).
``pick`` names T in cycle P+1. The table gives what a request that meets T
sees. The rules are those of the next sections.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle P (T selected)
     - Cycle P+1 (``pick`` names T)
     - Cycle P+2 and later
   * - Lookup of T's line, T the tail
     - T is still in the CAM and is the predecessor of the new entry. T is a
       select candidate, so no merge into T and no forward from T
     - T is gone. The new entry has no predecessor unless another entry of
       the line was admitted behind T
     - T is gone
   * - Successor of T (line or order token)
     - Blocked
     - Blocked. Released at the edge ending this cycle
     - Qualifies in P+2, tiered in P+3, picked in P+4 at the earliest
   * - Write W pinned by forwarded read T
     - Pinned. T's source line is read at the edge ending this cycle
     - Pinned, so the select stage masks W, and no merge into W. The pin
       drops at the edge ending this cycle
     - W qualifies in P+2 and is picked in P+4 at the earliest
   * - Entry T's pool slot
     - The scheduler's valid bit drops at the edge ending this cycle
     - Not yet free to admission. The free list, the class count and the bank
       counts take T out at the edge ending this cycle
     - T can be allocated by a lookup in P+2. The new occupant's hazard
       state is written at the edge ending P+2, and its scheduler valid bit,
       age row, bank counts and write-buffer clear at the edge ending P+3
   * - Bank of T (not forwarded)
     - Credit taken. The scheduler loads the bank's gap counter with
       ``bank_gap`` at the edge ending this cycle
     - No pick to the bank (``bank_gap`` of one or more). The select stage
       masks the bank that ``pick`` names, and the tier stage leaves the bank
       out while the gap counter runs
     - The bank can be picked again in cycle P + ``bank_gap`` + 1 at the
       earliest. Bank tracking reports the bank busy from P+1 and ready to
       qualify again in cycle P + ``bank_gap`` + 1
   * - Bank counts of T's bank
     - Count T. The last-to-bank hint of T's command is set when the count,
       with the entry in ``alloc`` added and the entry named by ``pick``
       taken out, is one
     - Count T, so an AXI request to a full bank is still refused. T leaves
       the counts at the edge ending this cycle
     - T is not counted
   * - Wait and starvation counters of T
     - Count as usual
     - Cleared (T is neither valid nor allocated)
     - Cleared until T's next allocation cycle

A write in the pool that is a select candidate in the lookup cycle is treated
like a tail picked in cycle P: the new request chains behind it. This costs a
merge or a forward, never the order.

Merging
-------

A write merges into the write at its line's tail when all of the following
hold in the admission cycle:

* the tail is a write whose data is complete (``data_complete``),
* the tail is not pinned by a forwarded read,
* the tail is not waiting for the data of an earlier merge (``merge_pending``),
* the tail is not starvation-urgent,
* the tail is not a select candidate (``select_candidate``),
* neither the new write nor the tail is non-modifiable (AxCACHE[1] = 0), and
* the tail is not marked (a coherent write, or an entry that a coherent
  request has marked).

Every write brings its data to admission, so a merge never makes its target
wait for data. It still masks the target from the select stage for one
cycle, and a stream of merges timed at the target's ready points could hold a
coherent write, or an entry it waits for, back past the coherent wait bound.
A marked write therefore takes no merge, and the new write takes its own
entry behind it. A coherent write can merge into an unmarked AXI write.

The select stage reads only registered state, so it cannot see a merge in the
cycle of the lookup. A merge into a write that the select stage picks in that
cycle would land in a line that has already been read for dispatch. The
hazard unit therefore refuses any target that is a candidate of the select
stage in the lookup cycle. A tail that was picked in the cycle before is
already gone from the lookup's view, and a write that is not a candidate
cannot be picked in the lookup cycle.

A merged write takes no entry. ``merge_pending`` of the target is set at the
merge's lookup edge and cleared at the next edge, where the merged line is
written into the target's line from ``alloc`` (``complete_now`` of the
target). While it is set the target is neither merged into again nor used for
forwarding. The target is picked at the earliest in the cycle after the merged
line is written, so no line is ever written at the edge at which it is read.
The select stage must mask its candidates with the registered
``merge_pending``, because a merge can land after the target has qualified.

No line for the target can be written at the lookup edge itself, because the
target's data is complete and no earlier merge is pending. Should a set and a
clear of ``merge_pending`` still fall on one edge, the set wins.

The merge and forward checks read the tail's ``data_complete`` and its
full-byte flag with the clear of the registered ``alloc`` applied. A write
allocated into a reused entry in the cycle before the lookup therefore reads
as empty, although the write buffer clears the old occupant's byte enables and
``data_complete`` only at the edge that ends the lookup cycle. Without the
clear, a read looked up right behind the new write would be forwarded the old
occupant's bytes, and a merge into it would be released by the new write's
own last beat.

Forwarding
----------

In builds with forwarding, a read is served from the write buffer when its
line's tail is a write with complete data, all 64 byte enables set, no
pending merge, no starvation urgency, no coherent mark and no select
candidacy, and the read is modifiable. A stream of forwarded reads can keep a
write pinned without end, so a coherent write, and every entry a coherent
request waits for, takes none. The read takes a pool entry and a ROB line, is marked forwarded,
and does not join the chain. It pins the write until the read's registered
pick. Several forwarded reads can pin one write, and the pin count falls only
at the registered pick of one of them.

A forward from a write that the select stage picks in the lookup cycle would
pin an entry that is already dispatched and about to be freed, and the read
would later return the line of the entry's next occupant. The candidate rule
above prevents it.

A pin counts until the edge that ends the cycle of its read's registered
pick. The read takes the write-buffer line at its select edge, one cycle
earlier, and no merge can land in the pinned line before then.

The pin is set at the lookup edge, and a write that is not a candidate in the
lookup cycle can be one in the next cycle, on a qualification made before the
pin. The select stage therefore masks its candidates with the registered
``pinned``, as it masks ``merge_pending``. Without the mask the write would be
dispatched and its entry freed while the read still pins it, and the read
would return the line of the entry's next occupant.

Forwarded reads need no bank, are allowed in either mode, sit in the row-hit
tier and are never blocked by starvation. Their forward-buffer slot is a credit
taken at select.

Non-modifiable order
--------------------

A request with AxCACHE[1] = 0 is not picked until the previous pending
non-modifiable request of the same source and ID in its subchannel has been
picked. The hazard unit keeps a second pointer for this order and folds it into
``blocked``. Non-modifiable requests never merge and are never forwarded. A
forwarded read that waited on the order token of the write it pins would never
be picked, and the write would never be released.

Modes and urgency
-----------------

Mode decisions count only writes that can be picked. A write that is not
data-complete, is blocked or is pinned keeps no read out of write mode, and
write mode ends when no write can be picked and a read is pending, or when a
read has waited ``mode_timeout`` cycles.

A starvation-urgent entry blocks younger row hits of its bank only while it
could be picked. A starvation-urgent write refuses new merges and forwards,
and later requests chain behind it.

Registered outputs
------------------

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
     - Timing
   * - ``blocked[e]``
     - Entry ``e`` waits for its line predecessor or its order predecessor
     - Falls two cycles after the predecessor's select cycle
   * - ``pinned[e]``
     - At least one forwarded read holds write ``e``
     - Falls two cycles after the last pinning read's select cycle
   * - ``merge_pending[e]``
     - Write ``e`` waits for the data of a merged write
     - Set from the cycle after the merge, clear from the cycle after the
       merged last beat is written
   * - ``raw_blocked_reads``
     - Reads whose line predecessor is a write
     - Counts the entries of the previous cycle

Flow-control loops
------------------

The pool, the write buffer, the ROB and the back-end credits form loops that
could close into a deadlock. They stay live because of these rules:

* An AXI write is admitted only with all of its data, so no pool entry,
  write-buffer line or bank count is ever held by a write that waits for W
  data. A copy engine's writes wait in its port's line buffers and burst
  table, and the reads it waits on reach the pool past them.
* Every AXI read class in use keeps a reserve of at least one entry (a rule
  of the registers). The loops stay live without it, because admitted writes
  always drain, but it keeps reads admitted while writes hold the shared
  part.
* Every AXI port keeps a reserve of at least one ROB line in each half, and
  the reserves fit in the AXI lines of the half. Other ports take only their
  own reserves and the shared part, so a port that holds no line in a half can
  always take one there.
* AXI reads and AXI writes share one count per bank. Every counted entry can
  be picked once its bank is ready, so the count always falls. An entry held
  by a due refresh can be picked at the latest once its set is no longer due
  or once it has turned urgent after ``wait_limit`` counted cycles, which it
  counts whatever the mode.
* The coherent reserve in the pool and in the ROB covers every coherent
  credit, so a coherent request always finds an entry.
* A port takes W beats into its two line buffers in AW order and offers its
  write lines in order. A full line buffer waits only for admission, which
  needs nothing from the port's W channel.
* The class allowance and the ROB line rule never count fewer entries or
  lines than are in use. The allowance counts a freed entry two cycles after
  the free, and the ROB line rule counts a freed line in the cycle after the
  free. A lag only delays an admission, because the counts catch up with
  every free whatever else happens.

ROB lines
~~~~~~~~~

A port releases its lines in per-ID order, so a line can wait for an older
line of the same ID in the other half. A port's read line requests to one
subchannel are admitted in split order. Take the oldest read line X of port p
that is not yet admitted, and let b be its half. Every line that p holds in b
was admitted before X and is older, so every line it waits for is older than
X and already admitted. The back end returns each of them and the master
takes R, so they are all released and p comes to hold no line in b. From the
cycle after the last of them is freed, the rule counts no line of p in b, so
p is below its reserve and its cap and has room. The rule bounds the counts
of the other ports, which are never below their lines in use, by their
reserves plus the shared part. That leaves at least ``rob_reserve[p]`` lines
free, and X is admitted once arbitration reaches p. By induction over the
split order every read of every port is admitted.

The case of the first design review (two ports, two halves, each port's
younger same-ID lines filling the half in which the other port's older line
waits) cannot arise. Each port's older line finds its own reserve free in that
half, because the younger lines of the other port can use only that port's
reserve and the shared part.

The cap is not needed for this argument. It keeps one port from holding the
whole shared part while the others run on their reserves.

Cases found by the models and the testbench
-------------------------------------------

Each case below breaks when its rule is removed. Where the hazard model
covers the rule, the model run with that rule switched off ends in the failure
shown. The other failures were found by review. Run each as a directed test
with a per-request watchdog and the reference model checking the data. The
test name, where one is given, is the name in the suite.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Stimulus
     - Failure without the rule
     - Expected outcome
   * - Select masks ``merge_pending``
     - Complete write W to line L qualifies. A second write to L merges into W
       in the next cycle, before W is a select candidate, so its line is
       written in the cycle in which W can first be selected
     - W's line is read at the edge at which the merged line is written, and
       the merged bytes miss the command
     - W is picked at the earliest in the cycle after the merged line is
       written, and a later read of L returns the bytes of both writes
   * - Select masks ``data_complete``
     - Write W to line L admitted into an idle subchannel with its data, its
       line written at the edge after its lookup
     - W could be selected before its line is written if qualify ran ahead of
       the write
     - W is picked at the earliest in the cycle after its line is written,
       and a later read of L returns W's data
   * - No forward from a select candidate
     - Full-line write W to line L with its data, into an idle block. A read
       of L is admitted in W's select cycle (AR three cycles after W's AW
       and W beat, on another port)
     - The read pins W, which is dispatched and freed in the same cycle. The
       read later returns the line of the entry's next occupant
     - The read chains behind W and returns W's data from DRAM. Repeat with
       the read admitted one cycle earlier (AR two cycles after W, lookup in
       cycle 4): W's data is complete, so the read is forwarded from W, and W
       is picked after the read. Repeat with the read admitted two cycles
       earlier (lookup in cycle 3, before W's beat is written): the read
       chains behind W and returns W's data from DRAM. Repeat with the read
       admitted one cycle later: W is gone and the read has no predecessor
   * - No merge into a select candidate (build without forwarding)
     - Complete write W to line L, into an idle block. A partial write to L
       is admitted in W's select cycle
     - The partial write merges into W after W's line was read for dispatch,
       and its bytes are lost after an OKAY B
     - The partial write takes its own entry behind W and is dispatched four
       cycles after W at the earliest. A later read of L returns the bytes of
       both writes
   * - Select masks ``pinned`` (``fwd_pin_race``)
     - Coherent reads to other lines keep a forwarded read waiting in the
       row-hit tier. Full-line write W to line L with its data at edge 0 on
       one port. AR of L on another port at edge 2, so that the read is
       looked up in cycle 4 and forwarded from W, and W is a select
       candidate in cycle 5. Then a write to another line that takes W's
       entry as soon as it is free
     - W is picked in cycle 5 while the read pins it, and its entry is
       reused. The read returns the other line's data
     - W is picked after the forwarded read, and the read returns W's data.
       The scheduler's assertion on picks of pinned writes holds
   * - Merge and forward checks see the clear of a new allocation
       (``wr_reuse_forward``)
     - In an otherwise idle subchannel, a full-line write T to line L1 is
       picked, so that its entry (entry 0) is free again. A write N to line L2
       is looked up into that entry, and in the cycle after N's lookup, while
       N's line is being written, a read of L2 is looked up. Repeat with a
       partial write to L2 in place of the read
     - The read is forwarded from N with T's bytes. The partial write merges
       into N, and N's own line write clears ``merge_pending``, so the merged
       line and N's line are written in the wrong order
     - The read chains behind N and returns N's data from DRAM. The partial
       write takes its own entry behind N, and a later read of L2 returns the
       bytes of both writes
   * - Bank cap counts the entry in ``alloc`` (``bank_cap_race``)
     - ``bank_queue_max`` set to 2. The back end holds one bank busy with
       long busy events. Two ports send reads to that bank of one subchannel
       in consecutive cycles, six reads in all
     - A read is admitted in the cycle after the second one, and the bank
       holds three AXI entries
     - The bank never holds more than two AXI entries (bank-tracking
       assertion and the reference model's check at every admission). The
       other reads wait in their queues, are admitted as the bank drains, and
       return the right data
   * - Merged data written after the lookup edge, and the set of
       ``merge_pending`` winning (``coh_merge_edge``)
     - A partial AXI write W to line L is complete but not yet a select
       candidate (its bank busy). A coherent WritePartial to L merges into W,
       then a read of L follows
     - If the coherent data were written at the lookup edge and the clear
       won, W could be dispatched without it. If the set won over a clear
       of the same edge, W would never be picked
     - The coherent data is written at the edge after the lookup and clears
       ``merge_pending``. W is marked by the coherent write and is dispatched
       with the bytes of both writes, the read chains behind it and returns
       them, and nothing waits past its watchdog
   * - Registered ``be_refresh_busy`` (``refresh``)
     - ``be_refresh_busy`` rises and falls while reads to the rank are in
       every stage of the pick pipeline
     - A command reaches the rank later in its refresh than the interface
       allows
     - No command to the rank is sampled from the fifth cycle in which
       ``be_refresh_busy`` is high until the fourth cycle after it falls.
       The testbench fails a command to a rank whose ``be_refresh_busy`` has
       been high for four cycles or more
   * - Registered ``be_set_refresh_busy`` (``refresh_sb_pipeline``)
     - ``be_set_refresh_busy`` of a set rises while a read to the set is in
       each stage of the pick pipeline, and falls while the next one waits
     - Commands reach the set throughout its refresh
     - Commands to the set are on ``be_cmd`` only in the first four cycles
       of the level and from the fourth cycle after it falls. A read
       qualified in the cycle before the rise arrives in the fourth cycle,
       and the back-end model accepts it and performs it after the refresh
   * - Bank gap loaded at the select edge (scheduler unit bench)
     - Two reads to one bank on different rows, tiered in consecutive
       cycles, with ``bank_gap`` of 0, 1, 2 and 4
     - The second read is picked in the cycle after the first
     - The second read is picked ``bank_gap`` + 1 cycles after the first at
       the earliest, or in the next cycle with a ``bank_gap`` of 0
   * - Write-buffer read bypass (write-buffer unit bench)
     - A beat is written into a line at the edge at which the same line is
       read, with partial and full strobes
     - The written bytes read back as unknown from the RAM
     - The read returns the new bytes where the strobe is set and the old
       ones elsewhere, and the collision is counted
   * - Forward credit taken at select
     - A full-line write W is complete. Two reads of its line follow in
       consecutive cycles while read returns keep the ROB bank's write port
       busy (four reads for the four-line forward buffer)
     - Forward-buffer overflow
     - The second read waits for a slot, and both return W's data
   * - Forwarded reads never blocked by starvation, and only a pickable
       urgent entry blocks row hits (both removed)
     - A full-line write W is complete and turns urgent in the cycle a read of
       its line is forwarded from it
     - The read is blocked by W's urgency while it pins W, and neither is ever
       picked
     - The read is picked, then W
   * - Mode counts pickable writes only
     - Reads R1 and R2 to line L wait on a busy bank. A partial write W to L
       chains behind R2 and waits ``mode_timeout`` cycles, so write mode starts
     - Write mode bars R1 and R2, W waits for R2, and nothing is picked again
     - Write mode ends, R1 and R2 are picked, then W
   * - Urgent write refuses forwards and merges
     - A full-line write W is complete and turns urgent. Reads of its line
       arrive so that a new forwarded read pins W before the last one is picked
     - W waits past the urgent bound
     - Reads admitted after W turned urgent chain behind it, and W is picked
       within the bound
   * - Non-modifiable requests never forward
     - Non-modifiable full-line write W, then a non-modifiable read of the same
       line with the same source and ID once W is complete
     - The read waits for W on its order token while it pins W, and neither is
       ever picked
     - The read chains behind W, and both are picked
   * - AXI write admitted only with its data
     - Two ports each send a read to subchannel 0 and then a write to
       subchannel 0 whose W data waits for that read's R data. In the model,
       read reserves of 0 and a write alpha of 2, or a write alpha of 2 and a
       bank cap of 2 in the min build
     - The model run with writes admitted before their data deadlocks. Both
       writes hold the shared entries (or the bank count), the reads are
       never admitted, and the W data never comes
     - Both writes wait in their ports' line buffers, both reads are admitted
       and answered, and then both writes complete
   * - ROB reserve of one line per port
     - Reserves of 1 (port 1 keeps 4 in the min build) and a cap of 48 (64) for
       port 2, which takes every line of subchannel 0 that it may, held behind
       its stalled R channel. Port 0 then sends a read to subchannel 0 and one
       to subchannel 1 with one ID, and port 1 the same with the subchannels
       swapped. A port has at most 64 reads outstanding, so port 2 cannot fill
       both halves
     - The model run with ``RobReserve`` 0 deadlocks. In the block each older
       read waits for a line that port 2 frees
     - Reserve 0 is refused by configuration. Port 2 holds exactly its reserve
       plus the shared part, each older read takes its reserved line at once,
       and every read is answered in ID order
   * - Writes admitted with their data, one count per bank
       (``bank_cap_copy``)
     - Port 0 is a copy engine and sends the W data of each write only once
       the R data of its read has arrived. It sends ``bank_queue_max``
       single-line writes to distinct rows of one bank, then one read of
       another row of that bank for each write, with ``bank_queue_max`` 16
       and again with 4
     - With writes admitted before their data, the writes fill the bank's
       count, every read is refused by the bank cap, and no W data is ever
       sent
     - The writes wait in the port without their data, every read is
       admitted and answered, and then every write completes

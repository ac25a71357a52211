Design review
=============

The plan of the block was reviewed against the requirements before design
work began, and a second time later. Each reviewer worked concrete cases
through the plan: requests that meet on the same state, full queues, errors
and resets in mid-operation, and the budgets. The table keeps every fault that
was shown with a failing case, the fix taken into the design, and the test or
run that covers it. A test named here is a make test (``make test TEST=name``)
unless it says otherwise. Where the covering test is not yet in the suite, the
entry says so.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A write merges into an entry after the entry has qualified. Select picks
       it on the old qualification and frees the line, so the merged beats land
       in a freed or reused line and the write is lost after an OKAY B.
     - critical
     - A merge sets ``merge_pending`` on the target until the merged line's last
       beat is written. The select stage masks it.
     - ``wr_same_line``, ``wr_same_cycle``, ``coh_random``; assertions in the
       hazard unit on merges into incomplete targets
   * - After reset the home node holds all 32 credits and sends nothing. IDLE
       needs every credit at the block, so it never rises and no register can
       be rewritten.
     - critical
     - Quiesce request output and a credit-return input per subchannel. IDLE's
       credit term is true in the min build.
     - ``coh_quiesce`` (idle home node, after traffic, credits unspent),
       ``quiesce_remap`` in both builds
   * - The forward buffer was checked for room at qualify, two cycles before
       select. A run of forwarded reads with returns every cycle overfills it.
     - critical
     - Forward-buffer lines are credits taken at select and returned when the
       line is written to the ROB.
     - ``wr_forward_burst``; assertion in the ROB on a push into a full forward
       buffer
   * - A starvation-urgent write is pinned by a forwarded read that is itself a
       blocked row hit of the same bank. Nothing is picked from that bank again.
     - critical
     - Forwarded reads are never blocked by starvation and are allowed in either
       mode.
     - ``wr_starve_pinned`` in both builds; scheduler unit bench (``make unit``)
   * - Per-port ROB limits summing above a bank's AXI lines let two ports fill
       each other's bank with younger same-ID lines, and every AXI read hangs.
     - critical
     - The CSR refuses limits summing above 48 (64 in the min build). Admission
       keeps each port within its limit in each bank.
     - ``rob_limits``
   * - One read port per ROB bank releases only 5/3 lines per cycle with three
       ports, and dispatch settles near 0.83 per subchannel.
     - major
     - Each ROB bank is two copies written together, giving two read ports per
       bank.
     - ROB unit bench (``make unit``), at least 1.94 lines released per cycle;
       ``dispatch_rate``
   * - A narrow WRAP burst leaves its first line and comes back. One request per
       line returns wrong data, frees the line early, or deadlocks against its
       own successor.
     - critical
     - A line request covers one unbroken run of beats, so such a burst requests
       its first line twice.
     - ``rd_narrow_wrap``, ``wr_narrow_wrap``
   * - Read queues of depth 4 admit 0.964 lines per subchannel per cycle even
       with an ideal downstream.
     - major
     - Read queues are 8 deep.
     - ``dispatch_rate``
   * - Best-effort reads can hold over 40 entries of one bank, all urgent. A
       coherent read to that bank waits about 330 cycles, over the 256 bound.
     - major
     - AXI admission is refused for a bank holding ``bank_queue_max`` AXI
       entries (reset 16).
     - The model checks the cap at every admission in every test;
       ``coh_starve`` measures the coherent wait

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Write mode with a lone write picked, then a read and a younger write to
       one line. Write mode bars the read because a write is pending, the write
       waits for the read, and the batch never completes.
     - critical
     - Mode decisions ignore writes that cannot be picked. Write mode ends,
       whatever the batch, when no write can be picked and a read is pending.
     - ``wr_mode_deadlock`` in both builds; scheduler unit bench (``make unit``)
   * - After a reset in mid-traffic, back-end returns of the old reads arrive
       as data for new reads, and old credit pulses overfill the credit count.
     - critical
     - Input ``be_idle`` per subchannel. After reset the block ignores returns
       and credit pulses and keeps its ports closed until ``be_idle`` is seen.
       The home node discards its credits on reset.
     - ``reset_mid_traffic``, ``wr_reset``, ``coh_reset``
   * - A write that cannot be picked (W data held back, or pinned again and
       again) turns urgent and shuts its bank to every row hit, coherent ones
       included.
     - major
     - Only an entry that could be picked now blocks row hits. A
       starvation-urgent write refuses new forwards and merges.
     - ``wr_starve_pinned``, ``wr_data_stall``; scheduler unit bench
       (``make unit``)
   * - In the min build, row hits in other banks qualify every cycle and a row
       miss in a quiet bank is never picked, because its bypass counter counts
       only picks to its own bank.
     - major
     - Every entry counts the cycles it waits while eligible and turns urgent at
       ``wait_limit``.
     - Scheduler unit bench (``make unit``)
   * - Two ports weighted 3:1 reading both subchannels get about 50/50, because
       each port is limited to one line per cycle and per-subchannel
       arbitration gives the spare slots to the lighter port.
     - major
     - QoS keeps one deficit account per port across both subchannels and holds
       back a port that has used its share while another has work waiting.
     - Not yet in the suite: a top-level test of 3:1 shares over both
       subchannels is still to be written

Review of the registered pick
-----------------------------

The third review worked cases through the pick pipeline in which only the
scheduler acts on the select result in the select cycle and every other unit
acts on the registered pick one cycle later.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A read is forwarded from a write W that is not a candidate in the
       lookup cycle but is one in the next. The select stage masked only
       ``data_complete`` and ``merge_pending``, so W is picked while the read
       pins it, its entry is reused, and the read returns the next occupant's
       line.
     - critical
     - The select stage masks the registered ``pinned`` as well.
     - ``fwd_pin_race``; hazard model with ``SelectMasksPins`` switched off;
       scheduler assertion on picks of pinned writes
   * - A write is allocated into an entry freed by a pick, and a read or a
       partial write of its line is looked up in the next cycle. The write
       buffer clears the old occupant's byte enables and ``data_complete``
       one edge after the lookup, so the read is forwarded stale bytes, or
       the merge is released by the new write's own last beat and lost.
     - critical
     - The merge and forward checks read ``data_complete`` and the full-byte
       flag with the clear of the registered ``alloc`` applied.
     - ``wr_reuse_forward``; hazard assertion that no merge or forward
       targets a write allocated at the last edge
   * - The specification removed the write buffer's read bypass, against
       the requirement that the write buffer answer a read and a write of one
       line in one cycle with its own bypass.
     - major
     - The bypass stays. It compares registers only (the registered beat
       with the line that ``pick`` names), and an assertion checks the
       bypassed bytes and counts collisions.
     - Write-buffer unit bench (``make unit``), same-cycle read and write
   * - Two reads to one bank in consecutive tier vectors. The bank gap was
       started from the registered pick, so nothing closed the bank in the
       cycle after the first pick and the second read was picked at once.
     - major
     - The scheduler loads its gap counter from the select winner at the
       select edge and masks the bank that ``pick`` names in the next
       select cycle.
     - Scheduler unit bench (``make unit``); the reference model's bank-gap
       and eligibility checks in ``dispatch_rate`` and ``row_hits``
   * - The bank cap could be read as checked against counts that miss a read
       admitted in the cycle before, so a bank could hold one entry over
       ``bank_queue_max``.
     - major
     - The specification states when the counts rise and fall, and the cap
       check adds the entry that ``alloc`` holds, so the cap is never
       exceeded.
     - ``bank_cap_race``; the reference model's cap check at every
       admission; bank-tracking assertion
   * - Same-edge priorities were not stated: a set and a clear of
       ``merge_pending`` at one edge (a hang or a lost merge under one
       reading), and the allocation's clear of ``data_complete`` against a
       last beat at the same edge.
     - minor
     - Merged data, coherent data included, is written at the edge after the
       lookup at the earliest, and a set of ``merge_pending`` wins over a
       clear. A last beat at the allocation's clear edge sets
       ``data_complete``.
     - ``coh_merge_edge``; hazard assertion that a merge and a last beat into
       the target never share an edge
   * - The bound on commands during refresh was misstated. With the
       registered ``be_refresh_busy``, a command qualified in the first
       refresh cycle reaches the back end in the fourth.
     - minor
     - The interface gives the bound: commands in the first four refresh
       cycles, none from the fifth until the fourth cycle after the fall.
       The testbench check uses the same bound.
     - ``refresh``
   * - The edge table wrote a new entry's age row at the lookup edge, and
       the pick timing table one edge later. A directed case expected a
       forward from a write whose data was not yet complete.
     - minor
     - The edge table gives the two write edges of a new entry, and the case
       expects the read to chain behind the write.
     - None (documents)

Review of the ROB reserves and the class allowance
--------------------------------------------------

This review read the per-port ROB reserves and caps, the class allowance
computed a cycle ahead and the ROB ring that frees its slots out of order. Its
report was cut off after the fifth fault, so the table holds those five. The
credit model counts neither bank entries nor ring slots, and its cap already
equals the reserve plus the shared part, so none of these faults changes a
model run.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Port 0 is a copy engine that sends the W data of write i only after the
       R data of read i. It sends 16 single-line writes to rows 1 to 16 of one
       bank, then the 16 reads. The writes fill the bank's AXI count, no write
       can be picked without its data, and every read is refused by the bank
       cap, so the port hangs. A cap of 4 needs only four writes.
     - critical
     - AXI reads and AXI writes are counted and capped apart in each bank,
       each against ``bank_queue_max``. The AXI work ahead of a coherent request
       in one bank is then at most twice ``bank_queue_max``.
     - ``bank_cap_copy`` in both builds, with ``bank_queue_max`` of 16 and 4
   * - A line is held for at least L + 5 cycles (45 at L = 40), so port 0 needs
       about 34 lines of a half to take 75 % of its picks. A reset cap of 24
       gives it about 0.53 lines per cycle. The share hold also counted a head
       refused by its cap as waiting, which held the lighter port back behind
       it and left admission slots empty.
     - major
     - The reset cap is the port's reserve plus the shared part (40 lines, 56
       in the min build). A head refused by the class rule, the ROB line rule,
       the bank cap or an empty token bucket does not count as waiting for the
       share hold.
     - ``bw_share`` (75/25 within 3 points)
   * - Port 0's slot 5, bound to line 10, is released, and both are freed. Slot
       5 is pushed again for a read that waits at admission while line 10 goes
       to a read of port 1. Port 1's return to line 10 matches the stale value
       of slot 5, port 0's master gets port 1's data, and line 10 is freed
       twice.
     - critical
     - Each slot has a bound bit, set at the bind edge and cleared at the push,
       and only bound slots are compared with a written line. Assertions check
       that a slot with a line is never ready while unbound and that a ROB line
       is never freed while free.
     - ROB unit bench, reused-slot case (``make unit``); ``rob_slow_line``
   * - Port 0 ID 3's last slot is released at the edge where a new ID-3 line is
       pushed behind it. A kept link makes the new slot wait for a release that
       has already happened, or, once the released slot is reused by a younger
       ID-3 line, makes the two slots wait for each other.
     - critical
     - A slot pushed at the edge where its ID's last slot is released has no
       predecessor. An assertion checks it.
     - ROB unit bench, push-at-release case (``make unit``)
   * - A coherent merge sets and clears ``merge_pending`` at the same edge.
     - critical
     - Settled in the pick pipeline, which owns ``merge_pending``.
     - Covered there

Review of the coherent write credit
-----------------------------------

The block first returned a write's credit by pairing freed write entries with
sent WriteAcks by count. The review kept the credit rule of the interface
specification (Coherent port) and showed these faults in the pair rule.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Writes to a rank in refresh are acknowledged but not dispatched, while
       writes to the other rank are dispatched before their WriteAcks, which
       wait behind ReadData. Each dispatch pairs with an earlier WriteAck of
       another write, so credits come back for writes still outstanding, and up
       to 31 requests per subchannel can be outstanding at the home node.
     - major
     - A write's credit returns at the later of its own dispatch (or merge) and
       its own WriteAck. The first of the two marks the tag when the dispatch
       comes first and the entry when the WriteAck does, because the home node
       can reuse a tag after its WriteAck and the pool can reuse an entry after
       its dispatch.
     - ``coh_credit_exact`` (fails on the pair rule), ``coh_random`` seeds 1
       and 5; assertions in the credit unit on every write credit released
   * - A write beyond capacity takes no entry and is never dispatched. If its
       credit waits for a dispatch, QUIESCE never sees all 32 credits and IDLE
       stays low.
     - critical
     - The credit of a request beyond capacity returns when its error response
       is sent. The specification states it.
     - ``coh_err_quiesce``
   * - The pair rule can be read as pairing within one block of requests or
       with per-entry flags, and the readings give different credit counts.
     - minor
     - Gone with the per-request rule.
     - ``coh_credit_exact``
   * - A read's data, a dispatch, a merge and a WriteAck can free several
       credits of one subchannel in one cycle, and the specification did not
       say how they are granted.
     - minor
     - The specification states that credits due are counted and granted one
       pulse per cycle per subchannel.
     - ``coh_random``, ``coh_credit_exact``; credit conservation assertion
   * - The home node cannot tell a reset of the block from a quiet period, so
       it cannot know when to discard its credits.
     - minor
     - The specification (Clock and reset) requires the home node to be reset
       with the block, from the same reset.
     - ``coh_reset``
   * - An AXI write merges into a coherent write and holds it until the AXI
       master sends its W data, which can break the 256-cycle coherent wait.
     - major
     - An AXI write never merges into a coherent write and chains behind it
       instead (interface specification, Where requests meet; ordering page,
       Merging). The hazard unit refuses such a merge and asserts it.
     - ``coh_axi_merge``; hazard assertion on merges into coherent writes

The credit unit's check on a reused tag assumed that the write which took the
tag was not yet dispatched, and it stopped the simulation when that write was
dispatched before the held write with the same tag. The credits themselves were
right. The check now covers only the held write, and the interface
specification (Coherent port) states when a tag is free again. ``coh_tag_reuse``
covers the case.

Review of the ROB line rule and the bank caps
---------------------------------------------

This review read a version of the ROB line rule that was evaluated a cycle
ahead, with a freed line counted one cycle after the free, against the
requirements. It found that rule sound (the rule applied exactly to the lines
held at the start of each cycle, the counts never below the lines in use, the
reset to refuse every port, the CSR timing of a reserve or cap write, and the
deadlock argument of the ordering description with the lag). It also found
sound the coherent ROB lines, the reset arithmetic, the bank cap with the entry
in ``alloc`` and the bandwidth shares. It did not check sustained dispatch.

The registered rule was then not kept. In synthesis the hazard CAM's worst path
moved to the bank cap with the same slack, and the one-cycle lag of a freed
line lowered ``dispatch_rate`` seed 15 below 0.97. The design counts a freed
line in the cycle of its free, as before the review. The findings below hold
for the rule as it stands.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The coherent wait bound assumes that only the AXI command right after
       each coherent request is a row miss. With 4 coherent reads waiting on
       bank b, 12 other coherent requests to other banks and 4 urgent older
       AXI reads to row R in the bank, the AXI read in progress, three
       coherent reads and three AXI reads alternate as misses (16 cycles
       each), a refresh follows (120), and the refresh leaves the bank
       precharged, so the fourth AXI read is a miss too. With 12 cycles of
       other-bank coherent picks the wait is 260 cycles against the stated 252
       and the 256 target. A fifth coherent request to another row as the
       command in progress gives 259.
     - major
     - The bound of the interface specification (Scheduling, Coherent
       wait) now counts the command in progress and every command ahead of
       the request in its bank as a row miss, which gives 244 cycles with the
       reset ``bank_queue_max`` lowered from 4 to 3. A bank that holds both
       AXI reads and AXI writes has a bound of 292 cycles, above the target,
       and is listed as a known issue.
     - ``coh_latency`` on seeds 1 to 5, ``coh_latency_writes`` and
       ``coh_latency_mixed``, with ``row_hits`` at 92.5% of greedy FR-FCFS
   * - The microarchitecture kept one AXI count per bank and checked it, with
       the AXI entry in ``alloc``, against ``bank_queue_max``, while the
       interface specification caps AXI reads and AXI writes apart. A unit
       built from the microarchitecture hangs on the copy-engine case: 4
       single-line writes to distinct rows of bank b whose W data waits for R
       data fill the one count, and every read of bank b is refused.
     - minor
     - The microarchitecture (Bank counts) kept an AXI read count and an AXI
       write count per bank. Since AXI writes are admitted with their data,
       one count serves both, because no counted write waits for W data
       (Review of the write admission rework).
     - ``bank_cap_copy`` in both builds, with ``bank_queue_max`` of 16 and 4
   * - The rule could not be checked from the ports. No port shows the free,
       so with a reserve and cap of 1 for port 0 and RREADY held low, a
       checker that counts a line until its last R beat sees port 0 hold 2
       lines once the second read is admitted, while a checker that counts
       until the free cannot see it.
     - minor
     - The interface specification (ROB lines and bank cap) gives the free
       point: a line is freed when the ROB hands it to its port's R buffer,
       which holds 4 lines over both halves until their last R beats are
       accepted. It also gives a checker its lower bound on the lines held
       and tells it not to report a refusal.
     - ``rob_free_point`` in both builds (port 0 with a reserve and cap of 1
       and RREADY low: exactly 5 of 8 reads admitted, none answered, then
       every read answered); the testbench's ROB line check in every test
   * - With the reset cap of 40 (reserve plus shared part), firmware that
       lowers the reserves to 1, 1 and 1 raises the shared part to 45, so the
       rule lets port 0 hold 46 lines. Port 0 still stops at 40 and leaves
       AXI lines unused, against the statement that the cap does not bind
       until it is lowered.
     - minor
     - Every cap resets to the AXI lines of a half (48, or 64 in the min
       build), which bounds no legal set of reserves, because the rule keeps
       a port at or below its reserve plus the shared part.
     - ``csr_regs`` and ``csr_reset`` (reset values in both builds),
       ``rob_reserve_one``

Review of the write admission rework
------------------------------------

Admitting AXI writes with their data, one AXI count per bank and the coherent
marks were reviewed before their RTL, by a reviewer who had the requirements
and the changed specification only. The first three faults below were found
in the plan of the change, the others in the changed specification.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - An AXI write's line is written into the write buffer in its admission
       cycle, and the clear of the new line at the next edge erases it, so
       the write is dispatched without data after an OKAY B. A coherent write
       admitted in the cycle before needs the same write port at that edge,
       and the write address would come out of the combinational lookup.
     - critical
     - Every admitted line, a new AXI write, an AXI merge or a coherent write,
       is written from ``alloc`` at the edge after its lookup, one writer per
       edge. For a new write that write replaces the clear of the line, and
       ``merge_pending`` masks a merge target for that one cycle.
     - ``wr_admit_order`` (coherent and AXI writes admitted in consecutive
       cycles, both orders, new entries and merges); assertions in the write
       buffer on one writer per edge
   * - AXI read R and coherent ReadLine C to one line. C is chained behind R,
       R is a non-urgent row miss, and three coherent reads to other rows of
       the bank keep winning it. R turns urgent only after 16 younger picks in
       the bank, so C waits about 330 cycles with no refresh.
     - critical
     - The entries ahead of a coherent request on its line (its chain, the
       forwarded reads that pin a write of the line, and the entries they
       wait on through order tokens) are marked and scheduled in the coherent
       tier, in either mode.
     - ``coh_mark`` with C on the line of a waiting AXI read, and of a
       waiting AXI write
   * - A copy engine's AWs are accepted, then QUIESCE closes AR. The engine
       never gets its read data, never sends W, and IDLE never rises.
     - critical
     - Under QUIESCE the ports refuse new AW at once but keep accepting AR
       while an accepted write lacks W data.
     - ``quiesce_copy`` in both builds
   * - A coherent write C at the tail of its line can be kept from dispatch
       without bound. Reads of its line forward from C and pin it in an
       overlapping stream, and AXI writes merged into C at each of its ready
       points mask it for a cycle, in which a younger read of the bank is
       picked, 16 cycles each.
     - major
     - A coherent request is marked from its own admission, and a marked
       write is neither merged into nor forwarded from.
     - ``coh_mark`` (a stream of reads of a coherent write's line, and AXI
       partial writes to it)
   * - The exception for AR under QUIESCE was per port. A DMA engine whose
       write master has an accepted AW on port 1 waits for a read on port 0,
       which is closed, so IDLE never rises.
     - major
     - The exception is block-wide: while QUIESCE is set every port accepts
       AR while any port holds an accepted AW whose W data is incomplete.
     - ``quiesce_copy`` with the copy engine's reads and writes on different
       ports
   * - The interface table of requests that meet predicted a merge or a
       forward from a write admitted or merged into in the cycle before,
       where the design reads that write as incomplete and chains the new
       request behind it.
     - minor
     - The merge and forward rows of the interface specification (Ordering,
       Where requests meet) name that case.
     - The reference model's merge and forward check in every test
   * - An INCR burst whose first line is within capacity and whose second is
       beyond it. The specification allowed B once the last beat was taken,
       before the first line was admitted, so a read issued after B could
       miss the line.
     - minor
     - B of such a burst follows its last beat and the admission of every
       line not dropped.
     - ``wr_decerr_mixed``
   * - Several passages still described the old design: the bank cap field,
       the quiesce step of the register page, the reason for the read
       reserves and the ordering cases that held W beats back.
     - minor
     - Rewritten to the new design.
     - Not a test; the passages were reread against the change

Review of same-bank refresh awareness
-------------------------------------

The plan of same-bank refresh awareness was reviewed before its
specification. The tests named below are specified in the test plan and run
in the suite.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - With awareness on, the held row misses of a due set kept its idle
       output low, so the back end waited for the deadline, and a held entry
       could never turn urgent. Under random reads the held entries filled
       the bank caps of the set, blocked the port queues behind them and
       stalled both subchannels.
     - critical
     - ``be_set_idle`` leaves out the entries held by a due refresh and drops
       in the cycle of a lookup to the set. Only row hits admitted before the
       set turned due may still go. Held entries keep counting toward
       ``wait_limit``, the mode unit counts held writes as not pickable, and
       the coherent wait bound states how many refreshes of one set may
       overlap a wait.
     - ``refresh_sb_lone``, ``refresh_sb_stream``, ``refresh_sb``,
       ``coh_latency_sb``
   * - A read qualified in the cycle before a set's refresh starts reaches
       the back end in the fourth cycle of ``be_set_refresh_busy``. A check
       that forbids every command to a set in refresh fails this legal case,
       and a back end built to that check would misbehave.
     - major
     - The per-set refresh level has the same four-cycle allowance as the
       all-bank level, stated in the interface specification (Back-end
       interface, Refresh), and the testbench check uses it.
     - ``refresh_sb_pipeline``

The changed specification was then given to one more reviewer with no part in
it, who found the faults below. Each is fixed in the specification.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The back end holds a set due for as long as it likes. A row-miss
       write W of that set is held in read mode under a read stream. Its wait
       counter counted only cycles in which W was eligible apart from the
       hold, and the mode barred it, held writes did not count toward
       ``mode_timeout``, and nothing bypassed it, so W was never picked. The
       mirror case hangs a held read in write mode.
     - critical
     - A due-held entry counts every cycle in which it would be eligible but
       for the hold and the mode, turns urgent at ``wait_limit`` and is then
       allowed in either mode. The register page refers to the one rule in
       the interface specification.
     - ``refresh_sb_stuck``
   * - A row hit E admitted before its set fell due waits for a held row-miss
       order predecessor P of the same ID. E counted toward the set, so
       ``be_set_idle`` stayed low until P turned urgent, random reads held in
       the set filled its bank caps, and the port queues stalled behind them
       for about 500 cycles.
     - major
     - A row hit admitted before the due level rose is exempt from the hold
       only while its line and order predecessors have been picked and it is
       of the current mode's kind. Otherwise it is held like a row miss.
     - ``refresh_sb_order``
   * - ``be_set_idle`` drops in the lookup cycle, so it is formed from
       admission's late decision, and only the microarchitecture said that
       the back end must register it.
     - minor
     - The interface specification states the port's timing, the flop the
       back end needs, and why a back end that samples it a cycle late still
       meets the refresh allowance.
     - Not a test; the timing is in the unit's constraints
   * - The first cycle in which ``be_set_idle`` rises after reset was given
       from the logic's own reset, and the test checked it only from the
       fifth cycle after ``rst_n`` rose, so a late rise passed.
     - minor
     - The interface specification gives the cycle counted from ``rst_n``
       (r + 3), and the test checks it exactly.
     - ``refresh_sb_reset``

Review of the due level and the hold limit
------------------------------------------

A test found that a back end owing a set two or more refreshes kept its due
level high between them, while its own spacing kept it from refreshing, so the
set's entries were held for hundreds of cycles. The specification was changed
to give the back end rules for the due level, and that change was reviewed by
one reviewer with no part in it. A second change, the hold limit in the block,
came from the first review's major fault and was reviewed by another. Both had
the requirements and the changed specification only. Each fault below is fixed
in the specification, and the fixes are in the RTL and the bench.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Coherent reads, which are never held, keep one bank of set S busy, so
       S never reads idle. A back end that keeps the rules still holds the
       level high until the forced refresh, over 5,000 cycles, and the held
       AXI entries of S fill their bank caps and ROB lines. Both
       subchannels fell to 0.25 to 0.32 picks per cycle, with reads of up to
       1,953 cycles.
     - major
     - The block holds a set for at most HOLD_LIMIT cycles of a due level
       (Interface specification, Scheduling, Due refreshes, Hold limit), and
       the back end lowers the level at the limit.
     - ``refresh_sb_owed`` (third and fourth phases)
   * - The port table still called the due level "high while a refresh is
       owed", which contradicts the new rules.
     - minor
     - The table row refers to the rules in the Back-end interface section.
     - Not a test; text
   * - The interface asked for a spacing it did not state, called the bench's
       152 cycles the interface's own, and said the set's work runs between
       two refreshes even when the spacing leaves no gap.
     - minor
     - The rules name the coherent bound's 303 cycles for three refreshes,
       the test plan calls 152 the model's own choice, and the text allows a
       level to stay high through gaps of a few cycles.
     - ``refresh_sb_owed`` (first phase)
   * - A hold limit of 64 cycles is shorter than the time a full pool of row
       hits takes to send the row hits of a set admitted before the rise, so
       under the load of ``refresh_sb_busy`` the set would never read idle
       while held, and every refresh would be forced.
     - major
     - The limit is the protected field SCH_BANK.HOLD_LIMIT, 128 cycles at
       reset, and the specification gives the drain it must cover.
     - ``refresh_sb_busy``
   * - The bench's back end gave up when the set had not read idle, the
       block's limit counted from the rise whether or not the set read idle,
       so a set that read idle while a bank still worked could keep a high
       level that held nothing until the deadline.
     - major
     - The back end's rule is stated by cycle: with no refresh started by
       cycle R + L - 1, the level falls in R + L. The model follows it, and
       the bench fails a test when a level of a rule-keeping model outlasts
       the limit.
     - ``refresh_sb_owed``, every same-bank test
   * - The count of the hold limit started with ``rst_n``, two cycles before
       the block's logic leaves reset and registers the levels.
     - minor
     - n(c) is defined as 0 through cycle r + 1, and the bench counts it so.
     - ``refresh_sb_reset`` keeps a set due across resets, but no test aims
       at the cycle in which the limit ends a hold after a reset
   * - The microarchitecture still said every refresh level went into its flop
       with no logic in front, and its formula for the hold flop could be
       read two ways.
     - minor
     - The text names the one AND and OR in front of the hold flop and writes
       the formula with brackets.
     - Not a test; the path is in the unit's synthesis timing

Review of the port read path, the ROB line rule, turns at a full bank and the coherent release
----------------------------------------------------------------------------------------------

One reviewer with no part in the change read the requirements and the
changed interface specification and worked cases through four rules: the read
lines a port passes, the ROB line rule on registered counts, the turn at a full
bank's last place and the release order of coherent read data. The first row
comes from the review of the plan, before the rules were written.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ports 0 and 1, weighted 3:1, both keep reads of one full bank queued.
       A turn of one admission in every k would force 50/50 against the
       share's 75/25, and a head refused by its bucket or the ROB line rule
       would leave the place empty.
     - major
     - Only eligible heads, which pass every other check, take part in the
       turn, and the share is decided before it.
     - ``bank_share`` (equal weights and 3:1)
   * - A port spends its turn on the head its read and write alternation
       chooses. With port 0 holding a read, a younger read H and a write for
       the bank, port 1 takes the last place twice before H, against the
       stated bound of k - 1.
     - major
     - The bound counts takings by other ports, now 16(k - 1) with runs, and
       H is admitted within its own port's first run, which alternates the
       port's read and write heads.
     - ``bank_turn`` (second phase)
   * - The turn made a passed-over head "not ready", so the consequences and
       the bound, stated on ready heads, never applied to a head that waits
       for its turn.
     - minor
     - Heads that pass every check are eligible. The turn, both consequences
       and the bound are stated on eligible heads.
     - ``bank_turn`` (first phase)
   * - The text did not say whether a write that merges at the last place
       moves the last-served port, whether the cap refuses a read that would
       be forwarded, or when a forwarded read, which sends no command, stops
       counting.
     - major
     - The cap and the turn apply to every head before its lookup. A merge at
       the last place moves the last-served port and takes no entry. A
       forwarded read counts until its pick event.
     - ``bank_turn`` (third phase)
   * - The bank count was not defined to the cycle, and the turn needs it
       exactly.
     - minor
     - An AXI entry counts in admission cycle t when it was admitted before t
       and its pick event is in t or later.
     - ``bank_turn`` (fifth phase, heads presented around a free)
   * - A checker cannot see a port's ROB line free, so it cannot always tell
       whether a passed-over head was eligible.
     - minor
     - A checker reports a passed-over head only when it surely passed the
       ROB line rule on every line whose last R beat is not accepted.
     - ``bank_turn``, ``bank_share``
   * - An ID A read waits in a held bank while 63 ID B reads of the other
       subchannel are released. A ring whose slots free only at its head
       would still hold the 64th ID B read back.
     - major
     - The ring frees each slot in the cycle after its own line's release,
       whatever older lines wait, and the text says so.
     - ``ring_window``
   * - With ROB reserves of 0, two ports whose younger same-ID lines fill the
       shared part of the other half hang, because each port's oldest line
       finds the shared part full.
     - none
     - No change. The register map refuses a ROB reserve below 1, and with
       one reserved line a port's oldest line always passes. The text now
       says "legal reserves".
     - ``csr_refuse``, ``rob_reserve_one``
   * - Read as one timer per WriteAck, the hold let two WriteAcks admitted in
       one cycle hold ReadData in two cycles in a row, and 16 writes held it
       for 16 cycles, so a line missed the 40-cycle bound.
     - major
     - One timer counts the cycles with WriteAcks owed and none sent, and
       restarts after each send, so at most one cycle in 9 is held back. The
       bound then gives t + 36, within t + 40.
     - ``coh_rsp_mix``
   * - The cycle a forwarded coherent line reaches the ROB is shown by no port
       and its wait for the bank had no bound, because returns go first, so
       its order and its bound could not be checked.
     - major
     - A forwarded coherent line is released from the forward buffer and
       joins the arrival order when it enters the buffer, so it no longer
       waits for the bank. The order within a cycle is stated, and the order
       and the bound are checked on lines with a back-end return.
     - The reference model's release check in every test
   * - A turn of one place per port kept three sequential streams that meet
       in every bank in step, so each bank's three places held three rows and
       ``row_hits`` fell from 92.5% to 84.8% of the greedy FR-FCFS count,
       below the requirements' 90%. Found by the suite, not by the reviewer.
     - major
     - A port takes the last place up to 16 times in a row before the turn
       moves on (96.2%). The consequence becomes once in every 16(k - 1) + 1
       takings.
     - ``row_hits``, ``bank_turn``, ``bank_share``
   * - The ordering table said that two writes of one line in one cycle are
       admitted in consecutive cycles, which the cap and the turn make false
       at the last place.
     - minor
     - The second is admitted as soon as its checks allow.
     - ``bank_turn`` (fourth phase)

A second reviewer read the runs of up to 16 places that replaced the turn of
one place per port.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Ports weighted 3:1 stream to one full bank. While both are under their
       shares the runs give 16 places each, not the "three in four" that the
       text promised. The test then measured 50/50: a port that waits for
       the other's run stops counting for the share after 15 cycles, so the
       share never holds the lighter port there.
     - major
     - A port's run is 16 places per unit of its weight, so runs of 48 and
       16 give three places in four, and the bounds use the weights.
     - ``bank_share`` (weights 3:1)
   * - Two ports write one line in one cycle with two places left, while the
       first port's run continues. The second write waits for the run, which
       the ordering table did not allow.
     - minor
     - The table says the second write is admitted in the next cycle unless
       the turn holds it.
     - ``bank_turn`` (fourth phase)
   * - The bound named no count for H's own port, and k was defined on ports
       that keep heads the whole time, so a port whose head appears late
       broke the count.
     - minor
     - k counts every port with an eligible head in some cycle while H waits,
       and H's own port takes the place at most twice before H.
     - ``bank_turn`` (second phase)
   * - The state of a bank before its first last place was not defined, and
       two readings gave different winners.
     - minor
     - A bank starts with no last-served port and port 0 first in turn. The
       first port to take the last place starts a run of 1.
     - ``bank_turn`` (first phase)

Review of row-hammer activation tracking
----------------------------------------

Activation tracking was first reviewed as a plan, together with other changes
to the block, and four of that review's faults concern it. They come first
below. The specification was then given to one more reviewer with no part in
it, who worked cases through the interface, register and microarchitecture
specifications and found the twelve faults that follow. Each is fixed in the
specification, and the RTL, the reference model and the bench follow it. The
rows are numbered on from the 74 faults of the tables above.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 75
     - The coherent bound left about 132 cycles for refresh in one wait. With
       the saturated bank hammered, an all-bank refresh (120 cycles) and then
       a management operation of the coherent request's set (47 cycles) give
       a wait of 291 cycles, and the activation hold adds more while AXI row
       hits admitted later keep the bank.
     - critical
     - Management operations count in the refresh allowance of the wait
       (t_RFM = 47), and the back end spaces the operations of a set. It
       takes an offer within 8 cycles and reports the operation within 768
       cycles of the take, so in the saturated case a count stays at or
       below 117, under RAAMMT (192).
     - ``coh_latency_rh`` (ten seeds): every coherent wait at most 256
       cycles and no bank at RAAMMT
   * - 76
     - One bank activates 16 rows in a fixed cycle, with 8 tracker entries,
       RAAIMT 32 and REF_DEC 16. Every activation misses, the newest row is
       always the highest entry and every request falls at the same phase, so
       2 of the 16 rows are named in 160,000 activations and the other 14
       take 10,000 each unnamed. The counts never fall and overflow within
       about 0.1 s.
     - critical
     - A row is named only when its count leads the bank's lowest by
       ROW_MIN, and the set otherwise gets a plain RFM. Each management
       operation takes the lowest count off every entry at the bank's next
       ACT and sets the named row's entry to 0. The interface specification
       states what the tracker guarantees and what it does not.
     - ``rh_cycle``, with every row checked against the guarantee by the
       reference model; ``rh_rows`` (8, 9 and 16 rows), ``rh_single``,
       ``rh_double``; tracker unit bench (``make unit``, 16-row cycle and
       saturation)
   * - 77
     - A bank is at RAAMMT - 1 with its set's request taken when the block
       alone is reset. Counts restarted at 0, so the bank could take nearly
       twice the DRAM's limit before it was held, and the report of the old
       request set the error bit. Setting ENABLE after a period with it clear
       undercounted the same way.
     - critical
     - Setting ENABLE loads every count with the largest count (first
       RAAMMT, then 1,023 after row 80). Reports are ignored until the
       subchannel opens after reset, and a tracker word reads as empty until
       it is written after ENABLE was set.
     - ``rh_reset`` (reset in mid-hammering with a request taken, and ENABLE
       set after traffic, with the bench's exact activation counts); tracker
       unit bench (``make unit``, reset in the stream)
   * - 78
     - A set's management request is pending and the back end delays it.
       Firmware sets QUIESCE, IDLE rises, and clearing ENABLE withdraws the
       offer before it is taken, or the later report finds no request and
       sets the error bit.
     - major
     - IDLE requires every set's request state to be NONE, so no request is
       pending or taken when a tracking field changes.
     - ``rh_quiesce`` (QUIESCE with a request pending and with one taken,
       then ENABLE cleared)
   * - 79
     - ENABLE and QUIESCE are set, the pools are empty, and the back end
       still holds a posted write to bank b of set s, whose count is 63
       (RAAIMT 64). Firmware clears ENABLE, and the write's ACT is reported
       just before or in the write's setup cycle. Set s turns PENDING at the
       end of the access phase, and with ENABLE clear nothing offers or takes
       it again. IDLE stays low for good and every protected write is
       refused, including the one that sets ENABLE, the only write that
       cleared the states.
     - critical
     - At the edge that ends every cycle with ENABLE clear, every request
       state becomes NONE and the offer register is emptied, so no state
       leaves NONE while ENABLE is clear. With ENABLE cleared at the edge
       that ends cycle w, ``manage_valid`` is low from w + 1 and every state
       is NONE from w + 2.
     - ``rh_quiesce`` (ENABLE cleared under QUIESCE, then traffic with no
       request, hold or error); the tracker's assertion that nothing is
       offered or pending after a cycle with ENABLE clear, in every run. The
       late ACT around the clearing write is still to be added to
       ``rh_quiesce`` and the tracker unit bench.
   * - 80
     - RAAIMT = RAAMMT = 64, REF_DEC 0 and a DRAM limit of 89 (RAAMMT + 25).
       Bank b reaches 64 and 13 activations under way land, so the DRAM holds
       77. The block alone is reset and the back end drops the taken request.
       Setting ENABLE loaded 64 while the DRAM held 77. One RFM left the block
       at 0 and the DRAM at 13, traffic took the block to 64 (DRAM 77), the
       bank was held, and 13 activations under way took the DRAM to 90, over
       its limit.
     - critical
     - The edge that sets ENABLE loads every count with 1,023. Every set then
       needs management until each of its banks is below RAAIMT, which with
       the reset values takes 15 operations per set, and one more where
       commands still in the back end activate the set's banks.
     - ``rh_reset`` (the bench's DRAM counts against RAAMMT + 25 after a
       reset of the block alone); ``rh_request.sby`` (exact counts); tracker
       unit bench (``make unit``). The number of operations per set after
       ENABLE is still to be checked in ``rh_regs``.
   * - 81
     - ENABLE is set with every count at RAAMMT (192), and every set but s
       is done. The report of s's second operation comes in cycle t. Set s is
       TAKEN in t + 1, NONE with a count of 64 in t + 2 and PENDING again
       from t + 3, so a poll of STATUS.IDLE sampled in t + 2 reads 1, and the
       protected write that follows is refused.
     - major
     - Tracking is idle only when every request state is NONE and, while
       ENABLE is set, no bank's count is at or above RAAIMT. STATUS.IDLE
       takes that term.
     - Tracker unit bench (``make unit``, ``idle`` compared with its model in
       every cycle); the tracker's assertion on ``idle`` in every run;
       ``rh_regs`` (protected writes once IDLE has risen after ENABLE)
   * - 82
     - The search started after the pointer flop, which a take moves at the
       same edge. With the pointer at 2, set 0 on offer, sets 3, 1 and 7
       PENDING, and sets 4, 2, 5, 3, 6 and 4 turning PENDING in turn, the
       takes run 0, 3, 1, 4, 2, 5, 3, 6, 4 and only then 7. Set 7 waits 9
       takes and 90 cycles, against the stated 7 takes and 72 cycles.
     - minor
     - The search starts after the set taken in that cycle, so every other
       PENDING set is offered before a set is offered twice, and a PENDING
       set is offered after at most 7 takes of other sets.
     - The tracker's assertion on takes of other sets, in every run; tracker
       unit bench (``make unit``, offer compared with its model in every
       cycle); ``rh_request.sby`` (offer bound)
   * - 83
     - After ENABLE is set, the pools are empty and sets are PENDING. The
       register map's STATUS.IDLE left out the request-state term that the
       interface specification gives.
     - minor
     - The register map lists the tracking term, with the count term of
       row 81.
     - ``rh_regs`` (IDLE low after ENABLE until the operations are done)
   * - 84
     - ENABLE is clear, and a back end that runs RFMs of its own reports one
       as RefManage after the subchannel opens. The interface specification
       set MANAGE for it, while the register map said that reports change
       nothing.
     - minor
     - A RefManage report of a cycle with ENABLE clear is ignored without an
       error.
     - Still to be added to ``rh_regs``: a stray report with ENABLE clear
       after the subchannel opens
   * - 85
     - A RefManage report arrives before ``be_idle`` is seen. The
       microarchitecture called the error pulse the only effect of such a
       report, against the interface specification, which ignores it.
     - minor
     - The microarchitecture says that such a report has no effect.
     - ``rh_regs`` (a stray report during reset leaves MANAGE clear);
       tracker unit bench (``make unit``, reports before the subchannel
       opens)
   * - 86
     - REF_DEC = 88 and a bank that takes 88 activations per t_REFI. The
       count climbs from 0 to 88 between two refreshes and passes RAAIMT
       (64), so the set gets RFMs where the register map promised none.
     - minor
     - The register map asks for the activations per refresh interval to be
       below RAAIMT as well as no more than REF_DEC.
     - Not a test; the advice follows from the counting rule, which the
       reference model checks in every test with tracking on
   * - 87
     - One row is hammered and a report leaves its set needing management.
       The set turns PENDING again, its next offer loads in t + 3 while the
       bank's adjustment is pending and names no row, against the example's
       "named in every request". Harmless.
     - minor
     - The example says that an offer loaded while the adjustment is pending
       names no row.
     - ``rh_single``, ``rh_double``; the reference model checks the rows of
       every offer
   * - 88
     - ENABLE is set as the last write and QUIESCE is cleared at once, while
       the AXI ports saturate bank b. Every bank is held until its set's
       first RFM, up to 843 cycles, and a coherent read waits about 840
       cycles.
     - minor
     - After setting ENABLE, firmware polls IDLE before it clears QUIESCE.
       Until then every bank is held, and the coherent bound applies once
       IDLE has risen after ENABLE was set.
     - ``coh_latency_rh`` starts its traffic once every count is below
       RAAIMT. The tests' tracking sequence is still to poll IDLE before it
       clears QUIESCE, as firmware must.
   * - 89
     - RH_HOLD after 65,535 held cycles, or RH_REQUESTS after 65,535 takes.
       The counters stopped there, so the difference of two reads was 0.
     - minor
     - Both counters wrap at 2^16 and clear only at reset, and the register
       map gives the edge at which each counts a cycle against a read.
     - ``rh_regs`` and the other tests with tracking on read both counters,
       checked by the reference model. A hold of over 65,536 cycles is still
       to be added to ``rh_hold``.
   * - 90
     - Bank b is held. A pool entry freed from bank d is reallocated, at the
       edge that ends admission cycle a, to a row miss of b. A per-entry hold
       flop loaded from the stored bank shows d's hold, 0, in a + 1, so the
       miss is picked, one activation beyond the margin for each such
       admission.
     - minor
     - The flop is loaded at the allocation edge from the bank of the
       request that ``alloc`` holds, and at other edges from the stored bank.
       The microarchitecture says so.
     - ``rh_hold`` (activations at or above RAAMMT against the margin); the
       reference model's hold check at every command; the scheduler's
       assertion that an entry's hold follows its bank

Test plan
=========

The block is verified at the top level by one SystemVerilog testbench that
drives its three AXI ports, its APB port and its two back-end interfaces, and
that reports every handshake and event to the C reference model over DPI-C.
Expected values come from the model, which is written from the interface
specification. The testbench adds its own protocol checks and, while a test
writes nothing, checks read data against the reset contents of memory. A test
passes when neither the model nor the testbench has found an error and every
burst it issued has been answered before its cycle budget runs out.

Testbench
---------

The bench top ``lmf_tb`` instantiates ``lmf_top`` with ``LmfCfgDefault``, or
with ``LmfCfgMin`` when it is compiled with ``+define+LMF_BUILD_MIN``. The
files it needs are listed in ``dv/tb/tb.f``. The bench classes are in the
package ``lmf_tb_pkg`` and the tests in ``lmf_tests_pkg``.

====================  ==========================================================
Component             Job
====================  ==========================================================
AXI master (x3)       Issues AR and AW bursts with random delays, holds each
                      payload until ready, sends W beats in AW order with random
                      gaps, drives RREADY and BREADY with a programmable
                      probability, and keeps the outstanding bursts per ID.
Back-end model (x2)   Takes commands, returns credits, keeps the memory image,
                      models bank timing and all-bank or same-bank refresh,
                      returns reads out of order and sends bank events. It is
                      not reset with the block.
APB driver            Reads and writes registers with PSTRB and reports PSLVERR.
Event monitor         Reports every admit and pick event to the model.
Watchdog              Fails the test when it runs past its cycle budget.
====================  ==========================================================

The bench drives its inputs just after each rising edge and samples
everything at the falling edge, where every signal has settled to the value
that the next rising edge takes. ``rst_n`` falls and rises between clock
edges, away from the falling edge, because its assertion is asynchronous in
the block.

Every edge is sampled once, in a fixed order: AR, AW and W handshakes, a CTRL
write that takes effect at the edge, admit and pick events, back-end commands,
back-end returns, events and refresh levels, then R and B handshakes. The
model judges every AR and AW against the QUIESCE bit that the CTRL writes
set. Each call that returns non-zero from the model
counts as one error. At the end the bench calls ``lmf_model_final`` and prints
one line, ``TEST <name> SEED <n> BUILD <b> PASSED`` or ``... FAILED (<count>
errors)``.

Running a test
--------------

Run one test with ``make test TEST=rd_random SEED=3``, and the min build with
``BUILD=min``. Without ``TEST`` the make target runs every line of
``dv/tests/suite.txt``, which holds one run per line as ``TEST SEED BUILD``.
A fourth word ``known`` marks a run that is expected to fail, with the reason
in a comment line (``#``) above it, and its failure does not fail the target.
The random seed is the simulator's seed, and the bench prints it at the start.
Every test prints a progress line at least every 2000 cycles.

Back-end model
--------------

Each subchannel has its own back-end model. It performs the commands of one
line in the order received: a write updates the memory image when it arrives
and a read captures its data when it arrives. A read returns after a latency
drawn per read, counted from the cycle its bank can start it, so returns come
back out of order. Returns, credit pulses and bank events are sent one per
cycle each, earliest due first, except that credits go in command order
unless a test asks for the earliest due credit.

Bank timing is kept per bank. A command starts once its bank is ready and
neither its rank nor its set is in refresh, and it keeps the bank busy for the
busy time plus the row-miss time when it opens a new row. The bank event, sent
a fixed delay after the command, carries the cycles left until the bank is
ready. In all-bank mode, refresh raises ``be_refresh_busy`` of each rank for a
fixed length once every period, with each rank and subchannel offset so that
their blackouts do not line up. A refresh leaves the open row of each bank as
it was, so the first command after it can be a row hit, although a DDR5
refresh closes every row of its rank.

In same-bank mode the model refreshes bank sets in place of ranks and keeps
``be_refresh_busy`` low, and in all-bank mode it keeps ``be_set_refresh_due``
and ``be_set_refresh_busy`` low. Each set owes one refresh every t_REFI = 1,404
cycles. Set s of subchannel n first falls due (2s + n) x t_REFI / 16 cycles
(rounded down) after the model starts, so the due times of the 16 sets spread
evenly. The model keeps an owed count per set, from 0 to the postponement
limit of 4. Following the rules of the interface specification for the due
level (Back-end interface, Refresh), it drives ``be_set_refresh_due`` high
while the count is above zero, no refresh of the set runs, at least 152 cycles
have passed since the set's last refresh started (or the set has not been
refreshed) and the set is not in a back-off. The 152 cycles are the model's
own choice and meet the interface's spacing of 303 cycles for three
refreshes. When the level has been high for HOLD_LIMIT cycles (the field as
the bench last saw it written, 128 after reset) and no refresh of the set has
started, the model lowers it and starts a back-off of 152 cycles. A test can
turn the back-off off, or make the model break the rules and keep the level
high whenever the count is above zero. The bench computes the hold level of
each set from the pins as the interface specification defines it, reports it
to the reference model in place of the due level, and fails a test when the
model keeps the rules and a due level still outlasts HOLD_LIMIT. A refresh holds ``be_set_refresh_busy`` high for t_RFCsb = 47
cycles and lowers the count by one as it starts. A command that arrives in the first
four cycles of the level starts after the refresh, and the rows stay open as
in all-bank mode. The model starts a refresh of a set in two cases, and never
while a refresh of the set runs:

- Early, in a cycle in which the set owes a refresh, its ``be_set_idle`` was
  high in the cycle before, no bank of the set has a command in progress, and
  at least 152 cycles have passed since the set's last refresh started.
- Forced, at a due time that finds the count already at the limit. The
  refresh starts in that cycle whatever the set holds, and the count stays at
  the limit.

A forced refresh comes at least t_REFI after the set's last early refresh,
and the spacing of 152 cycles applies to every early one, so the first and
third of any three consecutive refreshes of a set start at least 304 cycles
apart. That meets the condition of the coherent wait bound (Interface
specification, Scheduling, Coherent wait), which asks for 303. The model
counts the early and forced refreshes of each subchannel. It fails the test
on a missed deadline, a due time that finds the count at the limit while a
refresh of the set runs. The rules above never let that happen, so a missed
deadline shows a fault of the model's own schedule.

Memory starts from a pattern that the model computes in the same way. For the
line at subchannel ``s``, rank, bank group, bank, row and column, the key is

``key = (s << 30) | (rank << 29) | (bank_group << 26) | (bank << 24) | (row << 6) | column``

taken as an unsigned 64-bit value, ``h = key * 0x9E3779B97F4A7C15`` modulo
2^64, and byte ``k`` (0 to 63) of the line is
``((h >> (8 * (k % 8))) + 37 * (k / 8)) mod 256``.

After a block reset the model either finishes what it holds or drops it, drawn
per reset, and raises ``be_idle`` once it holds no pending return or credit.
Every change of ``be_idle`` is reported to the reference model, which uses it
to tell returns of commands taken before the reset from new ones.

For activation tracking the model issues an ACT for every command that
misses its bank's open row, one cycle after the command starts and in a cycle
with no other ACT of the subchannel, and reports it on ``be_act`` a
programmable 0 to 4 cycles later (2 by default, or drawn per ACT). It reports
every all-bank refresh, same-bank refresh and management operation on
``be_ref`` in its first cycle, or in a later cycle of the command when two
start together, and fails the test when a report would fall after the
command's end. ``manage_ready`` is driven by one of four rules: always high,
high with a programmable probability, high once the offer has been valid for
a programmable number of cycles, or never. Each request taken is performed as
an operation of its set that holds the set's 8 banks for t_RFM = 47 cycles and
raises ``be_set_refresh_busy`` of the set as a same-bank refresh does, in
either refresh mode. It starts no earlier than 2 cycles after the take, never
while the set refreshes, never when it would be the third refresh or operation
of the set within 303 cycles, and in all-bank mode only when it stays 256
cycles clear of every refresh of its rank. The model fails the test when an
operation starts more than the start limit after its take (768 cycles by
default, the latest report the interface allows). A request taken before a reset of the block keeps ``be_idle`` low until
its operation has been reported, and ``be_idle`` is low in the cycle of every
management report.

The model checks the offer on every edge: ``manage_valid`` low in reset, the
set, ``row_valid`` and every named row known, the offer unchanged until it is
taken, never withdrawn, and never a set whose last request is taken and not
yet performed. It keeps the exact activation count of every row of every bank,
in all and since the row was last named in a performed operation, and a
mirror of each bank's rolling count, built from the reports as driven and the
tracking fields as written, and loaded with 1,023 when ENABLE is set. The
test fails when a bank takes more than the activation margin of 25 ACT
reports at or above RAAMMT before a report brings it below. With
ENABLE set the model keeps a command's credit until the command's ACT is
issued. Every
activation report, refresh report, offered request and take, and every read
of RH_REQUESTS, RH_HOLD and ERR_STATUS, goes to the reference model, which
checks the counts, the request states, the offered set and named rows, the
hold at every command and the tracker's guarantee for every row.

The timing values below are the defaults. A test that changes one says so in
the test table.

=================================  ==========  ==========================================
Value                              Default     Swept by
=================================  ==========  ==========================================
Credit delay                       1 to 3      be_credit_starve (40 to 200),
                                               refresh_sb_busy (16 to 18)
Bank busy per command              4           dispatch_rate (4), refresh_sb_lone (200),
                                               refresh_sb_urgent (150)
Row-miss extra                     8           dispatch_rate (4), refresh_sb_busy (4)
Read latency                       8 to 40     reset_mid_traffic (20 to 150),
                                               rob_limits (5 to 300),
                                               dispatch_rate (10 to 40),
                                               refresh_sb_busy (4 to 8),
                                               rob_slow_line (5,000 for one line)
Event delay                        2
All-bank refresh period, length    off         refresh (400, 700 or 1400; 60 or 120),
                                               refresh_sb (1,404; 106)
Same-bank t_REFI, t_RFCsb, limit   off         The same-bank refresh tests (1,404; 47;
                                               4)
Return error rate                  0           rd_errors (5%)
Row closed after use               0           The hammering tests (100%)
ACT report delay                   2
Management readiness               always      rh_hold (after 5,000 cycles),
                                               rh_quiesce (never, then always)
Management start after the take    2           rh_reset (400), rh_quiesce (10,000)
=================================  ==========  ==========================================

Checks
------

The model checks read data, response codes, per-ID order, hazard order,
admission limits and the tier of every pick (Interface specification, Ordering,
Admission and Scheduling). With REFRESH_AWARE set, the tier check applies the
due rule: the pick event of an entry that was held by a due refresh in the
third cycle before it is an error. The testbench checks the following on its
own.

==============================  ==============================================
Check                           Fails when
==============================  ==============================================
Reset                           A ready, valid, credit grant, PREADY,
                                ``irq`` or ``be_set_idle`` bit is high while
                                ``rst_n`` is low
Opening                         A port opens before both back ends have been
                                seen idle after reset
Known outputs                   A control output is X or Z at any edge after
                                the first reset, or an R or B payload is
                                unknown while valid
Credits                         A command arrives without a credit, before the
                                back end was seen idle, or during reset
Refresh                         A command to a rank or set is on ``be_cmd``
                                in cycles R + 4 to F + 3 of a refresh level
                                (all-bank or same-bank) that is high in
                                cycles R to F - 1
Set idle                        ``be_set_idle`` of a set is high in the cycle
                                of its admit event or the cycle before it,
                                in the two cycles after the admit event of a
                                new entry that is not forwarded, or in a
                                cycle from two cycles before a command to the
                                set through the cycle of the command
Read tags                       A read tag names the other subchannel, or is
                                reused before its return
Picks                           ``be_cmd_valid`` differs from a valid pick
                                event that is not forwarded
R beats                         A beat has no outstanding burst of its ID,
                                RLAST is on the wrong beat, or another burst's
                                beat falls inside a line request
RRESP                           The response differs from the one the burst's
                                legality and the line's capacity give
Reset contents                  An active byte lane differs from the memory
                                pattern (tests without writes)
Quiet                           A burst is still outstanding at the end of a
                                test step
==============================  ==============================================

Tests
-----

====================  =============================================  ===========================================
Test                  Stimulus                                       Checks and measures
====================  =============================================  ===========================================
rd_smoke              Single-line reads, first on each port          Data, responses, one burst at a time
                      alone, then on all three
rd_random             400 random bursts per port: INCR and WRAP,     Data and order with RREADY at 90%
                      SIZE 1 to 64 bytes, unaligned INCR starts,
                      IDs 0 to 7, non-modifiable bursts
rd_narrow_wrap        Every SIZE below 64 bytes with LEN x SIZE      Data and RLAST of WRAP bursts that leave
                      above 64 bytes, every aligned start,           their first line and request it twice
                      three rounds
rd_backpressure       Random bursts with RREADY high 10% of the      R stays stable and in order under stalls
                      time
be_credit_starve      Random bursts, credits returned after 40       No command without a credit
                      to 200 cycles
refresh               Random bursts with refresh on                  Commands delayed by refresh, and at least
                                                                     one per subchannel
rd_errors             Random bursts mixed with FIXED, illegal        SLVERR for the whole burst, DECERR per
                      WRAP length or alignment, INCR across 4 KB,    line beyond capacity, OKAY for exclusive
                      SIZE 128 bytes, lines beyond capacity and      reads, SLVERR on returns with the error
                      exclusive reads; 5% of returns with error      flag
rd_burst_forms        INCR, WRAP and FIXED bursts of every SIZE      Data, and SLVERR for FIXED and for SIZE
                      from 1 to 128 bytes, WRAP with every legal     128 bytes, with every burst answered
                      length, two rounds on random ports
reset_mid_traffic     Four resets of 1 to 12 cycles with at least    Every read after reset answered, no stale
                      12 reads in the back ends, back ends           return delivered as data, outputs low
                      finishing or dropping; reads offered from      from the assertion on, a read offered
                      the first cycle after each reset               in the first cycle the ports open
idle_latency          24 single reads into an idle block             Cycles from AR handshake to the edge the
                                                                     back end samples the command; fails above 6
dispatch_rate         Single-line reads on random lines, IDs 0       Picks per subchannel per cycle over 10,000
                      to 255, all ports saturating; seeds 1 to 20    cycles after 2,000 of warm-up; fails when
                      per build                                      either subchannel is below 0.97
dispatch_rate_one_id  As ``dispatch_rate`` with ID 0 on every read,  As ``dispatch_rate``, with the same
                      so each port returns its data in AR order;     figures
                      seeds 1 to 20 per build
rob_limits            Port 2 fills one bank per subchannel to        Every read answered. The lines each port
                      the bank cap with the banks slowed to 120      holds in its own half when its older line
                      cycles. Ports 0 and 1, one ID each, read       is admitted are printed (design review
                      one line of the capped bank in the other       finding 5)
                      subchannel, then 70 in their own; three
                      rounds
rob_reserve_one       Reserves of 1 (4 for port 1 in the min         Port 2 holds exactly its reserve plus the
                      build), port 2 capped at every AXI line and    shared part of half 0, both older reads
                      holding all it may of half 0 behind a          admitted within 300 cycles, every read
                      stalled R channel; ports 0 and 1 each read     answered in ID order within 6,000 cycles
                      both halves with one ID, in opposite order     (ordering cases table)
rob_slow_line         Port 0 reads one line of ID A that the back    More than 64 bursts answered while A is
                      end returns after 5,000 cycles, then 200       outstanding (more than the port's 64 ring
                      single-line reads of other IDs on other        slots), and A answered ahead of the later
                      banks with two later reads of ID A among       reads of ID A
                      them
random_start          Random register contents at start, then        Every control output known from the first
                      random reads and a second reset                reset on, and traffic answered
====================  =============================================  ===========================================

Besides the rate, ``dispatch_rate`` sorts the cycles without a pick into
those short of a back-end credit, those with an empty pool and those with
entries waiting. It also counts the waiting cycles in which an entry had sat
for 4 cycles on a bank that the back end had free for 4 cycles and that was
not picked within ``bank_gap`` plus 4 cycles, and it prints the average
number of ROB lines each port holds in each half. These figures are printed
for diagnosis only, and the bench counts a line from its admission until the
end of its line request on R, so it also counts lines waiting in the R
buffer.

From probes of admission and the read splitters, the test also prints the
lines offered to each subchannel in the window, the cycles in which
admission took nothing by cause, and the cycles in which a read head was
refused by the ROB line rule. An idle cycle counts under the first cause
that applies, in the order no head, no free entry, class, ROB line, bank
cap and other (a QoS hold). Per port it prints the splitter's stalls on a
full queue and on a full ring, the cycles with a full burst table and the
ring slots in use. The test fails when the probes are missing or when the
idle and admitting cycles do not add up to the window.

With one ID per port, a port's R data leaves in AR order, so lines that come
back early wait in the ROB for the older ones. The ROB's AXI lines, not the
port's 64 ring slots, then limit how far one subchannel's lines run ahead of
the other's (Interface specification, AXI ports, Bursts and line requests).

The ``random_start`` test needs the simulator to start the design from random
two-state contents, so the make target adds that option for it.

Cover points
------------

These are the cover points the read path must reach across the suite. The
bench collects them in the covergroup ``plan_cg`` of
``dv/tb/lmf_plan_cover.svh``, with one bin per point, and also prints each
count at the end of a test as ``COVER <bin> <count>``.

=============================================  ====================================================
Cover point                                    Bins
=============================================  ====================================================
Every burst kind with every SIZE from 1 to     ``ar_incr_size0`` to ``ar_incr_size7``, and the same
128 bytes                                      for ``wrap`` and ``fixed``
Every legal WRAP length                        ``ar_wrap_len1``, ``3``, ``7`` and ``15`` (AxLEN)
A narrow WRAP burst that requests its first    ``ar_wrap_line_twice``
line twice
Each RRESP value the block sends               ``r_resp_okay``, ``r_resp_slverr``, ``r_resp_decerr``
SLVERR from a back-end return                  ``r_resp_slverr_return``
RREADY low while RVALID is high, for 1, 2 to   ``r_stall_1``, ``r_stall_2_to_7``,
7, and 8 or more cycles                        ``r_stall_8_or_more``
A pick with no back-end credit left            ``be_credits_exhausted``
Credits at zero for 100 cycles or more         ``be_credits_empty_100_cycles``
A command delayed by refresh, in each rank     ``be_refresh_delay_rank0``, ``be_refresh_delay_rank1``
A command delayed by a same-bank refresh, in   ``be_set_refresh_delay_rank0``,
each rank                                      ``be_set_refresh_delay_rank1``
A command to a set in the fourth cycle of its  ``be_set_refresh_fourth_cycle``
refresh level
An early and a forced same-bank refresh        ``sb_refresh_early``, ``sb_refresh_forced``
An entry held by a due refresh picked from     ``sb_held_urgent_pick``
the urgent tier while its set is due
A set's hold ending at the hold limit          ``sb_hold_limit``
A read return overtaking an older read of the  ``r_return_overtakes_same_id``
same port and ID
A reset with reads in the back end, finishing  ``be_reset_with_reads_finish``,
and dropping                                   ``be_reset_with_reads_drop``
An AR offered in the first cycle after reset,  ``ar_offered_first_cycle``, ``ar_accepted_at_open``
and accepted in the first cycle the ports
open
A port at its ROB cap in each half             ``rob_limit_half0``, ``rob_limit_half1``
A pick from every tier, in every mode          ``pick_tier<t>_mode<m>`` for tiers 0 to 3 and modes
                                               0 and 1
Each coherent request kind sent                ``coh_req_op0`` to ``coh_req_op2``
A coherent request admitted into a pool full   ``coh_into_full_pool``
of best-effort reads
A quiesce with coherent credits unspent        ``coh_quiesce_credits_unspent``
A reset with coherent requests in flight       ``coh_reset_in_flight``
A management request taken with no row named,  ``rh_take_plain``, ``rh_take_named``
and with a row named
A bank's rolling count reaching RAAMMT         ``rh_bank_held``
=============================================  ====================================================

The block answers an exclusive read with OKAY, so EXOKAY is never expected
and has no bin. The ROB-limit bins count the cycles in which the bench's own
count of a port's lines in a half (from admission to the end of the line
request on R) is at the port's cap (``ADM_ROB_CAP``). In the min build the coherent bins and the
coherent tier (``pick_tier1_mode0`` and ``pick_tier1_mode1``) cannot be hit,
because the coherent port is left out.

Write path
----------

The write tests send AW and W through the bench masters, or through the write
driver in ``dv/tests/lmf_wr_gen.svh`` where a test needs its own W timing. The
driver offers the first W beat a chosen number of cycles after the AW, spaces
the beats and can move WLAST. Bursts it sends are still scored by the masters
and reported to the model, so the model checks the bytes of every read. A
directed test also reads the lines it wrote with a probe ID (0xF0 plus the
port) and compares them with the line it expects from the admit events, which
gives a check that does not depend on the model. Every test drains at the end:
each burst is answered and each admitted entry is picked.

The gated write driver in ``dv/tests/lmf_wr_gated.svh`` holds W beats until
the test releases them, or waits for the R data of a read and sends that data,
as a copy engine does.

=================  ==========================================  ==========================================
Test               Stimulus                                    Checks and measures
=================  ==========================================  ==========================================
wr_random          240 bursts per port, half writes, INCR and  Data of every read, B order, every entry
                   WRAP, SIZE 1 to 64 bytes, random strobes,   picked, at least one write picked
                   half the bursts in four shared 4 KB pages,
                   W gaps, RREADY and BREADY at 90%
wr_same_line       A full write W1 on port 0 and a partial     Read-back against the admit order; at
                   write W2 offered 0 to 8 cycles later with   least one merge (design review finding 1);
                   its W beats 0 to 20 cycles late, from one,  a second write admitted behind a waiting
                   two and three ports, sometimes after a      complete write without a merge is counted
                   read of the line                            and printed
wr_same_cycle      Two or three ports write one or two lines   Both AWs in one cycle in at least half the
                   in the same cycle with overlapping partial  cases, single-line writes admitted in
                   strobes                                     consecutive cycles, each byte from the
                                                               write admitted last
wr_partial_read    A partial write with data at once, with     Read-back from the admit order, and no
                   data 10 to 40 cycles late, merged into a    forward from a partial write
                   full write, or as a narrow burst, then a
                   read of the line on another port
wr_narrow_wrap     Narrow WRAP writes over every SIZE below    Each line of the wrap container read back
                   64 bytes with LEN x SIZE above 64 bytes,    exactly (design review finding 7)
                   every aligned start, random strobes
wr_narrow_strb     120 narrow INCR and WRAP writes, SIZE 1 to  Write commands checked by the model, and
                   32 bytes, each beat with strobes on all or  every line read back exactly. Only bytes
                   part of its lanes and some outside them     inside a beat's lanes (by address and
                                                               SIZE) are written. Bytes wrong under a
                                                               stray strobe are counted and printed
wr_drain_urgent    A read of a closed row passed by 40 row     The read is picked; a round counts when it
                   hits to its bank, with 40 writes to other   came from the urgent tier after write-mode
                   banks sent from 60 cycles before to 40      picks; at least one round must count
                   cycles after it
wr_data_stall      Six writes on one port with W held for 600  All other reads and writes finish inside
                   to 1500 cycles, reads and writes on other   the stall
                   lines from every port; AXI bank cap raised
                   to 16
wr_reset           Reset for 1 to 12 cycles with writes in     Traffic after the reset answered and read
                   flight and three writes waiting for data,   back exactly; at least one AW accepted in
                   then a write and a read per port offered    the first cycle the ports are open
                   from the first cycle after reset
wr_idle_latency    24 single-line writes, the only W beat      At most 6 cycles from the AW handshake to
                   offered with the AW, into an idle block     the edge the back end samples the command
wr_forward_burst   Ports 1 and 2 keep subchannel 0 returning   Every read answered, at least one
                   one line per cycle; port 0 writes eight     read-back forwarded (design review
                   full lines and reads them back after B,     finding 3); default build only
                   twelve rounds
wr_mode_deadlock   A lone write starts write mode and is       Both finish once the bank is ready; a
                   picked, a read of line L waits on the busy  read finishes while a write waits 1500
                   bank, a write to L chains behind it; then   cycles for its data (second review case 1)
                   a read beside a write without data
wr_starve_pinned   A write without data while 48 row hits      Hits finish during the W stall; the polled
                   pass it; a full write polled with four      write is picked within 1500 cycles
                   reads outstanding while row hits pass it    (design review finding 4, second review
                                                               case 3)
wr_strobe_lanes    80 narrow INCR bursts from any byte and     Each line read back holds only the bytes
                   narrow WRAP bursts, WSTRB set on every      of the beats' own lanes
                   lane outside each beat's lanes
wr_watermark       WRITE_HIGH 8, WRITE_LOW 2, MIN_BATCH 2 and  No write picked before the eighth is
                   MODE_TIMEOUT 1023. Ports 0 and 1 keep       admitted; at least WRITE_HIGH minus
                   reads of one bank and row queued in         WRITE_LOW picked within 200 cycles of the
                   subchannel 0; port 2 sends eight full-line  last write's admit event, and all eight
                   writes to eight other banks                 picked in the end; four rounds
bank_cap_copy      Port 0 as a copy engine: bank_queue_max     Every read answered within 4,000 cycles
                   single-line writes to one bank whose W      of its AR, every write done within 8,000
                   data waits for the R data of a read of      cycles of the pass's start; bank_queue_max
                   another row of that bank; bank_queue_max    16 and 4 (ordering cases table)
                   programmed to 16, then to 4
qos_latency        QOS_TICK 3 and a LIMIT of 8 ticks for one   With the timer the miss is picked from the
                   class at a time. Ports 0 and 1 keep row     urgent tier, no earlier than 30 cycles
                   hits of another class queued on one bank;   after its admit event and at most 20
                   port 2 sends a row miss of the class (BE    cycles after the latest urgency (33
                   read, RT read, full write), three rounds    cycles); without it the miss waits longer.
                   with the timer and three without. Then 8    Coherent reads are picked urgent with the
                   coherent reads behind the hits, three       timer and never without. In the min build
                   rounds with PRESCALE 0 and LIMIT 1 and      the timer has no effect
                   three without
w_withhold         Port 0 holds the W data of a write to line  The held write admitted after its last W
                   L for 5,000 cycles, all of it or its last   beat. Each read of L accepted in the first
                   beat. Ports 1 and 2 read and write L and    half of the hold answered before the held
                   six lines near it, every port reads L, and  data arrives, each read of L returning the
                   the home node keeps up to four reads and    writes admitted ahead of it, the read-back
                   writes outstanding, a third of them to L    after all of them, and every coherent
                                                               request dispatched within 256 cycles. The
                                                               min build runs without the home node
wr_decerr_mixed    ROW_BITS 0 and column bit 0 moved to line   BRESP DECERR when a line is beyond
                   bit 33, so that line bit 1 is a row bit     capacity, no such line admitted, B after
                   and only row zero is within capacity. INCR  the admit event of every line within
                   bursts of 2 to 4 lines from each offset of  capacity, and a read of each of those
                   a group of four, so that lines within and   lines issued at B returns the written
                   beyond capacity share a burst, with W 0 or  bytes
                   12 cycles late
=================  ==========================================  ==========================================

The bank timing of ``wr_mode_deadlock`` is 120 cycles busy plus 40 on a row
miss. ``wr_forward_burst`` uses a fixed read latency of 24 cycles with one busy
cycle per command, and ``wr_reset`` a read latency of 20 to 120 cycles.

Pick pipeline races
~~~~~~~~~~~~~~~~~~~

These tests place a second request on a line around the select cycle of the
first and sweep its offset, so that it meets the first request in every stage
of the pick pipeline. The outcome is compared with the pick timing and the
cases table of the ordering description. Each test reads back the lines it
wrote with a probe ID, and besides the model's checks it checks these rules
from the admit and pick events:

- A write that a forwarded read pins is picked 4 or more cycles after the
  read.
- A merge target is picked 2 or more cycles after the merge.
- A read is forwarded from, or a write merged into, only a write whose last W
  beat was taken 2 or more cycles before the lookup.

Where a test expects an outcome for one admission distance (for example a
forward when the read is admitted two cycles after the write), it applies the
expectation only when the write took the idle path, with its beat on the AW
cycle and its admission three cycles later.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks and measures
   * - fwd_pin_race
     - Twelve coherent reads to three other banks queued 2 to 11 cycles
       ahead, or none. A full write with its beat on port 0, a read of the
       line on port 1 0 to 6 cycles later, and a full write to another line
       on port 2 as soon as the first write's pick event is seen, its beat 0
       to 20 cycles late
     - The pin rule, and the read returns the first write's data. Fails when
       no read is forwarded two cycles after its write. The cases held past
       their first select cycle and the reused entries are printed. Default
       build only
   * - wr_reuse_forward
     - A full write is picked, then a full write N to another line takes the
       free entry with its beat 0 to 20 cycles late. A read of N's line
       (default build), or a partial write to it (both builds), follows 0 to
       6 cycles after N's AW
     - No forward or merge from N before its beat, the read returns N's data
       and the read-back holds both writes. Fails when no follower is looked
       up in the cycle after N with N in the reused entry
   * - bank_cap_race
     - ``bank_queue_max`` of 2, bank busy 60 cycles per command. Port 0
       reads three lines of one bank and port 1 sends three reads (or three
       full writes) to that bank 0 to 6 cycles later
     - The AXI entries of each bank, reads and writes together, counted from
       the admit events through the pick events, never exceed 2, and the bank
       reaches 2. Reads return the reset contents and writes read back
   * - coh_merge_edge
     - A read of another row busies the bank for 40 cycles. A partial AXI
       write to the line, its beat 0 to 20 cycles late, then a coherent
       WritePartial 0 to 8 cycles after its AW and a coherent or AXI read of
       the line
     - The merge rule, data of both writes in admission order, and every
       request answered within 3,000 cycles. Fails when no coherent write
       merges. Default build only
   * - coh_axi_merge
     - A coherent WriteFull or WritePartial to a line, then 0 to 10 cycles
       later an AXI write to the line (W data 0 to 40 cycles late) and a
       read of the line
     - No admit event shows an AXI write merged into a coherent write, which
       is marked from its admission, the read and a read-back return the
       writes in admission order, every request is answered within 3,000
       cycles and every coherent write is dispatched within 256 cycles of its
       admission. Default build only
   * - select_data_complete
     - A full or partial write whose only beat is held 0 to 8 cycles, into
       an idle block, three rounds
     - The write is picked 2 or more cycles after its beat is taken, and it
       reads back. The cycles from beat to pick are printed
   * - fwd_select_candidate
     - A full write with its beat on port 0 and a read of the line on port 1
       0 to 6 cycles later, into an idle block, three rounds
     - At a distance of 2 the read is forwarded, at 1, 3 and 4 it is not.
       At 3 the read is picked after the write, and at 4 the write is picked
       before the read's lookup. Default build only
   * - merge_select_candidate
     - A full write with its beat on port 0 and a partial write to the line
       on port 1 0 to 6 cycles later, into an idle block, three rounds
     - At a distance of 2 the partial write merges, at 1, 3 and 4 it does
       not. At 3 it is picked 4 or more cycles after the first write. The
       read-back holds both writes
   * - wr_admit_order
     - Bank busy 60 cycles per command. A read of another row busies the
       bank, complete writes wait there as targets (none, coherent or AXI),
       then a partial coherent write and a partial AXI write go to one line
       or to two lines, 0 to 3 cycles apart in either order. In the min
       build ports 0 and 1 send the two writes and port 2 the targets
     - A write whose line ends in a waiting AXI target merges into it, one
       whose line ends in a coherent target does not, and the second write
       of one line in consecutive cycles does not. Every line read back in
       admission order. Fails unless every outcome (both new, AXI or
       coherent into AXI, AXI or coherent behind a coherent write) is seen
       with the two writes admitted in consecutive cycles in each order

Some rows of the cases table need no test of their own. ``wr_same_line``
covers the merge into a complete write whose merged beat is held back, and
``refresh`` covers the registered ``be_refresh_busy``. The bank gap and the
write-buffer bypass are checked in the unit benches.

Registers and quiesce
---------------------

The register tests keep a shadow of the register map, built from the register
page and not from the design. Each write is checked against the shadow: the
expected PSLVERR, the new contents, and for a refused or unmapped access the
sticky bit and the first-error capture. Each accepted write to a protected
register also loads the new fields into the model and into the bench's
address decoder, so traffic after a remap is checked under the new map.

=====================  ============================================  ==========================================
Test                   Stimulus                                      Checks
=====================  ============================================  ==========================================
csr_regs               Every register read after reset; writes to    Reset values of both builds, STATUS and
                       the read-only and reserved words; CTRL and    OCC of the idle block, reserved bits read
                       IRQ_ENABLE with every strobe pattern;         zero, strobes honoured, PPROT ignored;
                       every protected register rewritten with       traffic after the reset values are
                       random legal values and random strobes        restored
                       under quiesce, then restored
csr_refuse             Protected writes with QUIESCE clear, with     PSLVERR, no register changed, REFUSED
                       QUIESCE set while a write waits for its       sticky, the first refusal captured; each
                       data, and every illegal value of the          boundary value accepted
                       legal-value table with its boundary
csr_errors             FIXED read, WRAP write of three beats,        Status bit, ERR_INFO source and kind,
                       read and write beyond capacity, early and     ERR_ADDR, capture kept until every bit is
                       missing WLAST on every port; a back-end       cleared, write one to clear
                       return with its error flag; unmapped and
                       refused APB accesses
err_capture            For each kind in turn, with ERR_STATUS        ERR_STATUS, ERR_INFO source and kind, and
                       clear: a FIXED read, a read beyond            ERR_ADDR as the register page gives it for
                       capacity, a write without WLAST, a read       the kind; OVERFLOW low on the first
                       returned with the error flag, and (default    error, high after the second with the
                       build) a coherent read beyond capacity and    capture unchanged, and still high after
                       one without a credit; then a second error     ERR_STATUS is cleared
                       of the same kind from another port or
                       subchannel
quiesce_remap          Random traffic on three ports; twice, set     No AW taken under QUIESCE, and an AR only
                       QUIESCE, poll IDLE, move the subchannel,      while some port still owes W data
                       bank and bank-group bits, set hash masks      (counted and printed), IDLE rises, every
                       and row width, rewrite the class, limit,      write accepted; data and responses
                       weight and scheduler fields, clear QUIESCE    checked under each map
quiesce_remap_release  As quiesce_remap, with the limits written     An AR or AW taken within 4 cycles of
                       first and the map selects last, QUIESCE       leaving quiesce, data and responses
                       cleared in the next APB transfer (3 cycles    checked under the new map
                       after the last map write), bursts waiting
                       on every port
quiesce_wdata          Two writes accepted with W held 300 to 500    IDLE low while data is missing, the held
                       cycles, QUIESCE set, new bursts queued on     beats taken, no AW taken and no AR once
                       port 2                                        no port owes W data (the ARs taken before
                                                                     are printed), IDLE high after B, then a
                                                                     protected write accepted
csr_reset              Registers programmed, traffic running,        The opening read returns the reset value,
                       reset for 1 to 10 cycles with an APB read,    a protected write is refused, every
                       then a protected write, and AR and AW on      register at its reset value, traffic
                       every port waiting as the block opens         answered
err_overflow           On every port an early WLAST, a missing       ERR_ADDR of each kind as the register
                       WLAST and two back-end return errors, each    page gives it, OVERFLOW set by the second
                       second error while the first is held; two     error and clear after the next capture
                       coherent requests beyond capacity and a
                       coherent read with a return error
csr_zero_reserve       Under quiesce, ADM_RESERVE written with the   PSLVERR, ADM_RESERVE unchanged, REFUSED
                       RT reserve, the BE reserve and both at zero,  set with the first refusal captured
                       as whole words and through single byte        (source 5, address 0x140) and OVERFLOW for
                       lanes; ERR_STATUS cleared once in between;    the later ones, irq while REFUSED is
                       then reserves of 1 with real-time and best-   enabled, every read answered with reserves
                       effort reads, and the reset values restored   of 1
apb_unaligned          A read and then a write at 13 offsets that    PSLVERR, zero read data, UNMAPPED set with
                       are not word aligned, in mapped, reserved     ERR_ADDR equal to PADDR, OVERFLOW from the
                       and unmapped words, each with ERR_STATUS      write, no register changed, irq while
                       clear; two unaligned writes into protected    UNMAPPED is enabled
                       words under quiesce
quiesce_copy           A copy engine: four AWs of one or two lines   The copy reads accepted under QUIESCE, no
                       accepted, QUIESCE set, then the four reads    AW accepted under it, no AR accepted after
                       that bring their data, each write's W data    the last copy W beat (a further AR is
                       sent once its read has returned. The reads    offered then), IDLE low until every W beat
                       on the writes' port in even rounds and on     and B, and each destination read back
                       another port in odd rounds, and a read and a  equal to its source
                       write offered on the other ports; four
                       rounds
quiesce_wait_data      QUIESCE with W data missing: a write with no  IDLE polled back to back reads low until
                       beat, a four-beat burst without its last      the last held beat is taken and every
                       beat, a complete write ahead of one without   write answered, then rises within 1,000
                       data, or one write on each of two ports; the  cycles; the lines read back
                       data released 200 to 800 cycles later; eight
                       rounds
=====================  ============================================  ==========================================

``csr_errors``, ``err_capture`` and ``err_overflow`` expect the address that
the register page gives for each error kind, and OVERFLOW for every error that
arrives while a capture is held.

``csr_errors`` checks ``irq`` after every error, enable change and clear, and
drives the coherent credit and capacity errors through the home-node model in
the default build.

Coherent port
-------------

The coherent tests drive the port through a home-node model in
``dv/tb/lmf_coh_home.svh``, which the environment owns and samples at every
falling edge with the other monitors. It behaves as the interface
specification asks of a home node:

- It counts the credits granted per subchannel and sends a request only with
  a credit of the subchannel that the line maps to, taken from the bench's
  address decoder (the reset map, or the map last accepted through APB).
- It gives each request a random free 8-bit tag and sends at most one request
  per cycle: ReadLine, WriteFull or WritePartial with a 64-bit byte mask.
- It accepts responses in any order by tag and checks that each is for an
  outstanding tag, with ReadData for a read and WriteAck for a write, and with
  the error flag exactly for a line beyond capacity.
- While ``coh_quiesce_req`` is high it sends nothing and returns its unused
  credits on ``coh_credit_return``, one per cycle per subchannel with random
  gaps.
- When it sees ``rst_n`` low it discards its credits and outstanding requests
  and waits for new grants. Requests still queued are sent once credits
  arrive, so the first goes in the cycle after the first grant.
- It can send a request without a credit, which the block must drop. A test
  does this only after it has used up every credit of that subchannel.

Each request and response is passed to the reference model, which checks the
ReadData bytes against the newest write admitted before the read, the error
flag and zero data of a line beyond capacity, and that a response comes after
its admission. In every test of the default build the model also applies the
release rule of the interface specification (Coherent port) to each coherent
read whose line came back on ``be_ret`` in cycle t. Its ReadData must be on
``coh_rsp`` in one of the cycles t + 1 to t + 40, and it must not go ahead of
a line that came back earlier, or in the same cycle on subchannel 0. A read
still unanswered after t + 40 is an error even if it is never answered. A
WriteAck sent while such a read has reached t + 40 unanswered is an error
unless the one WriteAck timer had reached 8 (8 cycles with a WriteAck owed and
none sent since the last WriteAck). Forwarded reads and reads beyond the
capacity are left out of the order and the bound, because no port shows when
their lines reach the ROB. The 40 cycles are ``LMF_COH_RELEASE_BOUND`` in the
model, and its end-of-test summary prints the ReadData timed and the longest
delay. A dropped request is not passed to the model, so its admission
or answer is an error. The home node also fails a grant that would give it
more than 16 credits plus one for each answered request and each returned
credit, since a credit comes back only once its request is answered.

The home node records, per subchannel, the cycles from a request's arrival to
its admit event and from the admit event to the pick event of its entry. The
latter is the coherent wait of the performance targets, measured from the
admission to the dispatch because both events trail their step by one cycle.

On the min build every coherent test runs the same check instead: requests are
driven without credits, also with QUIESCE set, next to AXI traffic. The test
fails if a credit is granted, a response is sent, ``coh_quiesce_req`` rises or
any ERR_STATUS bit is set, and IDLE must still rise.

==================  ===========================================  ==========================================
Test                Stimulus                                     Checks and measures
==================  ===========================================  ==========================================
coh_smoke           On each subchannel, four rounds of a         Each request answered exactly once, read
                    ReadLine, WriteFull, ReadLine, WritePartial  data compared with the expected line in
                    and ReadLine to one line, one request at a   the test as well as by the model, every
                    time; a partial write to a fresh line; 24    credit back at the end
                    mixed requests at once
coh_random          1,500 coherent requests (40% reads, the      Data of every coherent and AXI read per
                    rest full and partial writes), 70% of them   byte, every request answered, every entry
                    in four shared 4 KB pages, with 200 random   picked, every credit back
                    AXI bursts per port in the same pages,
                    RREADY and BREADY at 90%
coh_starve          All three ports keep eight single-line       Worst wait from admission to dispatch per
                    best-effort reads queued to one row of one   subchannel over 20,000 cycles after 2,000
                    bank in each subchannel; the home node       of warm-up, printed with the mean; fails
                    keeps 16 reads outstanding per subchannel    above 256 cycles or with fewer than 100
                    to other rows of that bank; refresh on       coherent picks per subchannel
coh_latency         The AXI load of ``coh_starve``; the home     Wait of every coherent request from its
                    node keeps 16 reads outstanding per          admit event to its pick event, warm-up and
                    subchannel, 4 of them (from queueing to      drain included; fails above 256 cycles or
                    pick) on other rows of the saturated bank    with fewer than 100 coherent picks per
                    and the rest on other banks; refresh on;     subchannel. The worst wait on the
                    20,000 cycles
                                                                 saturated bank and on the others is
                                                                 printed with the count above 256
coh_latency_writes  The load of ``coh_latency``, and each port   As ``coh_latency``. The interface
                    also keeps eight single-line full writes     specification bounds the wait at 244
                    queued to the saturated row, so the bank     cycles whether the bank holds AXI reads,
                    holds AXI reads and writes                   writes or both
coh_latency_mixed   As coh_latency, but the AXI ports send       As coh_latency, and also fails when the
                    single-line reads and full-line writes in    saturated bank at its fullest held other
                    turn to the open row of the saturated bank   than 3 AXI entries, reads and writes
                                                                 together, or took no AXI read or no AXI
                                                                 write. The specification's bound of 244
                                                                 cycles is printed beside the worst wait
coh_ack_bound       For 10,000 cycles the home node sends a      Every cycle in which a WriteAck is owed
                    request every cycle: ReadLines with 5%       (from its admit event, or from the cycle
                    WriteFulls and 1% WriteFulls beyond          after arrival beyond capacity) followed by
                    capacity. Read latency 4 to 8 cycles, bank   a WriteAck within 11 cycles. The worst
                    busy 1 cycle, credit delay 1 to 2            gap, the worst owed time and the share of
                                                                 cycles with read data are printed
coh_pool_full       Reserves set to 16 coherent, 1 real-time     OCC shows 47 best-effort entries before
                    and 47 best-effort; credits held for         and 16 coherent after; each coherent admit
                    1,500 cycles so that 72 reads with distinct  event at most 4 cycles after arrival;
                    IDs fill the pool; then 16 mixed coherent    all answered once the credits return
                    requests to that subchannel; four rounds
                    alternating subchannels
coh_quiesce         QUIESCE with an idle home node holding 32    IDLE within 64 cycles of the later of the
                    credits, after drained traffic, and four     QUIESCE write and the last pick, coherent
                    times while a stream of coherent requests    response, R or B beat; IDLE never high
                    is in flight and credits are unspent         with a coherent request outstanding; no
                    (subchannel 0 returns reads after 200 to     credit granted while ``coh_quiesce_req``
                    400 cycles); a protected write under         is high; 16 credits per subchannel
                    quiesce                                      granted within 64 cycles of the clear
coh_errors          A ReadLine, WriteFull and WritePartial       Request dropped and never admitted;
                    without a credit once the 16 credits of a    COH_CREDIT and COH_DECODE set, ERR_INFO
                    subchannel are held by slow reads; a         source 3 with the kind of the first error,
                    ReadLine, WriteFull and WritePartial         ERR_ADDR its line, OVERFLOW for the later
                    beyond capacity on each subchannel, twice;   ones; error responses without
                    IRQ_ENABLE changed between them              admission and every credit back; ``irq``
                                                                 follows ERR_STATUS and IRQ_ENABLE
coh_reset           Four resets of 1 to 12 cycles, 60 to 400     No old response delivered, no credit kept
                    cycles into a stream of 40 coherent          over the reset, a request in the first
                    requests and AXI traffic; read latency 20    cycle after the first grant, traffic after
                    to 150 cycles; four requests queued for      the reset answered and every credit back
                    the reopening
coh_ack_gaps        The home node sends whenever it holds a      The WriteAck bound of the interface
                    credit, 2% WriteFull and the rest ReadLine   specification in every cycle; at least
                    to random lines, for 12,000 cycles; read     200 WriteAcks and 1,000 cycles of ReadData
                    latency 4 to 6 cycles                        while a WriteAck is owed
coh_credit_exact    Rank 0 of subchannel 0 in refresh for 300    The model's check that no grant leaves
                    cycles; 10 WriteFulls to it, all             more than 16 credits per subchannel at
                    acknowledged, then 48 WriteFulls to rank 1   the home node; every request answered and
                    of subchannel 0 while ReadLines to           every credit back; at least 8 writes
                    subchannel 1 keep ReadData on the response   dispatched before their WriteAck and 8
                    channel (read latency 2 to 4 cycles);        acknowledged before their dispatch
                    three rounds
coh_err_quiesce     16 requests per subchannel beyond capacity   IDLE within 11 cycles per write beyond
                    (WriteFull and WritePartial, one in four a   capacity plus 64 of the QUIESCE write;
                    ReadLine within capacity in odd rounds);     IDLE never high with a coherent request
                    QUIESCE 0 to 24 cycles after they are        outstanding; one error WriteAck per
                    queued; six rounds                           write; at least one QUIESCE with a
                                                                 request outstanding
coh_stray_return    On each subchannel, 16 reads held by the     No credit granted while the 16 reads
                    back end use up every credit, then the home  wait, the home node never granted more
                    node returns one and then three credits it   than its 16, every credit back after the
                    does not hold; 40 mixed requests after       reads; the traffic after answered
coh_absent          Min build only: 16 rounds of coherent        Every coherent output, the response
                    requests without credits next to AXI         payload included, zero at every edge
                    traffic, then QUIESCE                        after the first reset
coh_tag_reuse       Rank 0 of subchannel 0 in refresh for 12     Every response checked by the model; no
                    to 32 cycles, up to 12 passes; a             grant ahead of the credits due by the
                    WritePartial to it with tag C5, whose tag    credit rule in any cycle, and at the end
                    is reused at once after its WriteAck for a   exactly the 16 at opening plus those due;
                    WriteFull to rank 1 and then a ReadLine of   at least 8 held writes whose tag was
                    the held line; ReadLines to subchannel 1     reused before their dispatch, and at least
                    keep ReadData on the response channel. The   one dispatch in the cycle of the reused
                    sweep stops after the first pass that meets  tag's WriteAck
                    the checks on the right
coh_credit_full     Reserves set to 16 coherent, 1 real-time     Every request answered once. No grant of
                    and 47 best-effort. A WriteFull to rank 1    subchannel 0 ahead of the credits due by
                    of subchannel 0, held there by a refresh,    the credit rule in any cycle, and at the
                    takes entry 0. Fourteen WriteFulls and a     end exactly the 16 at opening plus those
                    ReadLine to rank 0 and 48 AXI reads fill     due. Every credit back after each round.
                    the pool. Rank 1 leaves refresh 60 cycles    Fails unless in every round the first
                    before rank 0, and the last WriteFull,       write took entry 0 and the last one
                    sent on the first one's credit, refills      filled the pool in entry 0 and was
                    entry 0 and is dispatched at once, while     dispatched before its WriteAck
                    ReadData of subchannel 1, released from
                    refresh at the same time, holds back its
                    WriteAck. Four rounds
coh_mark            The load of ``coh_latency`` for 30,000       As ``coh_latency``, and each C waits at
                    cycles, port 2 keeping 8 reads in flight.    most 256 cycles. An AXI entry ahead of C
                    In turn: an AXI read, or a partial AXI       and picked 5 or more cycles after C's
                    write, to a row miss of the saturated bank,  admission comes from the urgent or
                    then a coherent ReadLine C to its line once  coherent tier, and no read forwards from,
                    it is admitted, with three other coherent    nor write merges into, a coherent write.
                    reads on the bank; or a coherent WriteFull   The worst wait of C per kind is printed.
                    C to a rank that has just begun a refresh,   Fails with fewer than 3 episodes of each
                    followed by four AXI reads and four partial  kind that meet C while it waits
                    AXI writes of its line
==================  ===========================================  ==========================================

``coh_starve`` and ``coh_latency`` set a refresh period of 1,400 cycles and a
blackout of 120 cycles, which is DDR5 refresh (3.9 us, about 300 ns) at 360 MHz
rounded up. The other back-end timings are the defaults. The 4-cycle admission
bound of ``coh_pool_full`` follows from the coherent queue being registered on
arrival, admitted first in the next cycle and reported one cycle later, with
one cycle of margin. The 64-cycle IDLE bound of ``coh_quiesce`` allows for 32
credits returned at one per cycle per subchannel with gaps, the APB polling and
the pipeline. ``coh_err_quiesce`` adds 11 cycles per write beyond capacity to
it, the WriteAck bound of the interface specification. ``coh_credit_exact``
holds its rank for 300 cycles, longer than a DDR5 refresh, so that the held
writes are still in the pool while the 48 passing writes are answered.
``coh_tag_reuse`` sweeps the refresh length so that the held write is dispatched
in the cycle in which the credit unit sees the WriteAck of the write that
reused its tag, which the passing write's earlier dispatch makes the hard case.
``coh_credit_full`` dispatches a write before its WriteAck after the write has
filled the pool in entry 0, the entry that admission presents while none is
free, so the credit unit must still hold the tag that the write brought.

The suite runs ``coh_latency``, ``coh_latency_writes`` and
``coh_latency_mixed`` on seeds 1 to 10 and ``coh_mark`` on seeds 1 to 5.

Each coherent test also prints the credit account of each subchannel and the
worst arrival-to-admission, admission-to-dispatch and arrival-to-response
cycles at its end. Cover points: each request kind sent, a coherent request
admitted into a pool full of best-effort reads, a quiesce with credits
unspent, and a reset with coherent requests in flight.

Same-bank refresh
-----------------

These tests run the back-end model in same-bank mode (Back-end model) with
t_REFI = 1,404 cycles, t_RFCsb = 47 cycles and a postponement limit of 4, and
set REFRESH_AWARE under quiesce after reset unless the table says otherwise.
Besides the checks of the model and the testbench, which include the refresh
allowance and the missed deadline, each test prints the early and forced
refreshes of each subchannel. A test that places a due time or a refresh
itself says so. In the min build the coherent parts are left out.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks and measures
   * - refresh_sb
     - The traffic and back-end timing of ``dispatch_rate`` in three phases,
       each of 2,000 cycles of warm-up and 10,000 of measuring: same-bank
       refresh with REFRESH_AWARE set, the same with it clear, and all-bank
       refresh of each rank every 1,404 cycles for t_RFC = 106 cycles. Each
       phase draws the same reads from the run's seed and restarts the
       model's refresh times, and a quiesce that drains the block separates
       the phases. Seeds 1 to 10 per build
     - Fails when either subchannel makes fewer than 0.97 picks per cycle in
       the first phase, when the first phase forces more refreshes than the
       second (both subchannels together), or on a missed deadline. For each
       phase it prints the picks per cycle of each subchannel, the early and
       forced refreshes (the refreshes in the all-bank phase) and the worst
       read latency, from the AR handshake to the R beat
   * - refresh_sb_busy
     - Every bank keeps one open row, which a read of each bank opens before
       the first phase, and every request is a single-line row hit to it. Each
       port keeps 16 reads queued, and 16 writes of whole or partial lines in
       the second variant. Each stream walks the sets in turn, so that every
       set is looked up about once in eight admissions of its subchannel.
       ADM_ALPHA is 0x03030100 (exponent 3 for BE and W), the back end returns
       a credit 16 to 18 cycles after its command and reads take 4 to 8 cycles,
       which keeps the pool full. Two variants, reads and then reads and
       writes, each run in two phases with the same streams, REFRESH_AWARE set
       and then clear. Before each phase the idle block catches up on every
       owed refresh. After 500 cycles of warm-up the model's refresh times
       restart and 8,400 cycles are measured. That holds exactly two deadlines
       of every set when no refresh is early, because the last set first falls
       due 1,316 cycles after the restart and its second deadline comes 5 x
       1,404 cycles later, at 8,336. Seeds 1 to 3 of the default build and seed
       1 of the min build
     - Fails unless, in each variant, the phase with REFRESH_AWARE set forces
       fewer refreshes than the phase with it clear (both subchannels
       together). Also fails on a missed deadline, or when a set still owes a
       refresh 5,000 cycles after the block has gone idle. For each phase it
       prints the picks per cycle, early and forced refreshes, mean pool
       occupancy and set-cycles with ``be_set_idle`` high of each subchannel,
       and the worst read latency
   * - coh_latency_sb
     - The load of ``coh_latency`` for 20,000 cycles, with same-bank refresh
       in place of all-bank refresh. Seeds 1 to 5, default build
     - As ``coh_latency``: every coherent wait at most 256 cycles and at
       least 100 coherent picks per subchannel. Also fails when a coherent
       wait overlaps more than two refreshes of its set. Prints the worst
       wait on the saturated bank and on the others, the most refreshes of
       one set that overlapped one wait, and the specification's bound of 218
       cycles beside the worst wait
   * - refresh_sb_lone
     - Bank busy 200 cycles per command, the block otherwise idle. A read R0
       of set S of subchannel 0 is sent, S falls due (placed by the test) 40
       to 100 cycles before R0's bank is free, inside the hold limit, and a
       lone read R1 of another row of
       S, in R0's bank or in another bank of S, is admitted 0 to 20 cycles
       later. Eight rounds
     - No command of R1 before the refresh of S starts. The refresh is
       early and starts at most 4 cycles after R0's bank is free. R1's
       command follows at most t_RFCsb + 3 x 16 = 95 cycles after the
       refresh starts. No forced refresh
   * - refresh_sb_stream
     - ROB reserves of 16, 16 and 4 lines. Ports 0 and 1 keep single-line
       reads of one row of bank b of set S queued, so the bank holds row hits
       up to its cap, and port 2 reads other sets. S falls due (placed by the
       test) while the stream runs. Four rounds
     - Once the due level has been high for four cycles, no read of S
       admitted while it was due is sent before the refresh starts, except
       from the urgent tier. The refresh is early and starts at most 16
       cycles after the last read of S admitted before the rise is sent. No
       forced refresh, the stream resumes after the refresh and every read
       is answered. The reads held per round are printed. Every turn at
       bank b's last place is judged (Turns at a full bank), and the test
       fails when none is
   * - refresh_sb_pipeline
     - Reads of set S and of other sets every cycle. The test raises
       ``be_set_refresh_busy`` of S for 47 cycles, 0 to 8 cycles after the
       admit event of a read of S, and the next read of S waits through the
       fall. 40 rounds, with REFRESH_AWARE set and clear
     - Commands to S only in the first four cycles of the level and from
       the fourth cycle after it falls, each performed after the refresh, and
       every read returns its data. Fails unless some round sends a command
       to S in the fourth cycle of the level
   * - refresh_sb_urgent
     - ``wait_limit`` 64. A read R0 opens row r in bank b of set S and keeps
       the bank busy 150 cycles, and a read X of row r is admitted before S
       falls due (placed by the test), so S is not idle. While S is due, a
       row-miss read R is admitted to another bank of S. In the default
       build a coherent ReadLine C to a third bank of S is admitted too, and
       a coherent ReadLine C2 to the line of another held read R2 in a
       fourth bank, which marks R2. Four rounds
     - R is picked from the urgent tier while S is due, 64 to 72 cycles
       after its admit event, and not before. C and R2 are picked from the
       coherent tier while S is due, within 16 cycles of the admit events of
       C and C2. X is picked once bank b is free, and the refresh of S is
       early and comes after it. No other entry of S admitted while due is
       picked before the refresh
   * - refresh_sb_toggle
     - The traffic of ``wr_random`` with same-bank refresh. Six times, set
       QUIESCE, wait for IDLE, flip REFRESH_AWARE, read it back and clear
       QUIESCE. One write of the field without QUIESCE
     - The write without QUIESCE is refused (PSLVERR, REFUSED set, field
       unchanged), the field reads back as written, and the model's due rule
       follows the field. Data and responses checked. With the field clear,
       fails unless some entry that the due rule would hold is picked. The
       early and forced refreshes of each phase are printed
   * - refresh_sb_reset
     - Random reads and writes with same-bank refresh and REFRESH_AWARE set.
       Four resets of 1 to 12 cycles, each while a refresh of one set runs
       and another set is due. The model keeps its refresh times and levels
       through the reset, and the test sets REFRESH_AWARE again under
       quiesce after each reset
     - ``be_set_idle`` low while ``rst_n`` is low and in cycles r to r + 2
       when ``rst_n`` rises in cycle r, REFRESH_AWARE reads 0 after the
       reset, every ``be_set_idle`` bit high from cycle r + 3 until two
       cycles before the first admit event of its set, no command to a set
       outside its allowance, no missed deadline, and the traffic after the
       reset answered
   * - refresh_sb_stuck
     - The back end refreshes set S only at its deadline and holds its due
       level high throughout (placed by the test, no early refresh), against
       the interface's rules. ``wait_limit`` 16. Ports 0 and 1 stream reads to
       other sets while port 2 writes one line W, a row miss in set S; then
       ports 0 and 1 stream writes to other sets while port 2 reads one line
       R, a row miss in S. The level falls for four cycles and rises again
       just before each of W and R. Four rounds of each. Between the two
       halves, four reads of S from port 2, each HOLD_LIMIT + 12 cycles
       after a new rise
     - W is picked from the urgent tier in read mode, and R in write mode,
       each within ``wait_limit`` + 16 cycles of its admit event, and not
       before ``wait_limit`` cycles. Each late read, admitted after the hold
       limit has ended the hold, is picked from another tier within
       ``wait_limit`` cycles. Every request answered, no watchdog. Prints the
       wait of each held entry
   * - refresh_sb_order
     - Port 0 sends two non-modifiable reads with one ID: P, a row miss in
       bank b1 of set S whose bank is busy for 100 cycles, then E, a row hit
       in bank b2 of S. Both are admitted, then S falls due (placed by the
       test). Ports 1 and 2 send random reads, one in eight to S. Four rounds
     - E is held while P waits, so ``be_set_idle`` of S rises within 8
       cycles of the last command of S's entries that are not held, and the
       refresh of S is early. P and E are picked after the refresh, E after
       P, and every read is answered. Fails unless E was held in some round
       while it was a row hit admitted before the due level rose
   * - refresh_sb_owed
     - The traffic and back-end timing of ``dispatch_rate`` in four phases of
       300 cycles of warm-up and 3,000 of measuring. First, every set owes 1
       to 3 refreshes at the start, with the model keeping the rules for the
       due level. Second, the same with the level high whenever a refresh is
       owed. Third, in the default build, only one set S of subchannel 0
       owes a refresh while the home node keeps 6 coherent reads outstanding
       to other rows of one bank of S, so that S never runs empty, and no AXI
       read goes to that bank; the model backs off at the hold limit. Fourth,
       the third without the back-off
     - Fails when a read takes ``wait_limit`` cycles or more from AR to R in
       any phase, when the first phase forces a refresh, refreshes fewer sets
       early than it owed, or goes more than t_RFCsb + 32 cycles without a
       pick while an entry is pending, when no hold reaches the hold limit in
       the second or fourth phase, or when the third never backs off. Prints
       the picks per cycle, the longest stretch without a pick, the worst
       read and the holds ended at the limit of each phase

``refresh_sb`` measures the dispatch rate of the same-bank target of the
interface specification (Performance targets). On random reads neither setting
forces a refresh, because the pool holds about 9 entries per subchannel and
every set goes idle often, so the forced refreshes of the target are measured
by ``refresh_sb_busy``. In ``refresh_sb`` each due refresh is issued early in
both phases (about 68 early and none forced per subchannel and phase), and the
test only checks that awareness forces no more refreshes than its absence. In
``refresh_sb_busy`` every set holds entries throughout. With REFRESH_AWARE
clear each set then reaches its deadlines, and with it set the block holds the
row hits that arrive while a set is due until the set has run empty and been
refreshed early. ``coh_latency_sb`` measures the coherent wait with same-bank
refresh. The 95 cycles of ``refresh_sb_lone`` are one same-bank refresh and
three row misses of the coherent bound's t_miss, which leaves room for the
pipeline and the event delay after the refresh. The suite runs ``refresh_sb``
on seeds 1 to 10 of each build, ``refresh_sb_busy`` on seeds 1 to 3 of the
default build and seed 1 of the min build, ``coh_latency_sb`` on seeds 1 to 5
of the default build, and each directed test, ``refresh_sb_owed`` among them, on seed 1 of the
default build and seed 2 of the min build.
``refresh_sb_stuck`` and ``refresh_sb_order`` come from the review of the
change, and ``refresh_sb_owed`` from the reviews of the due-level rules and
the hold limit (Design review). Before the hold limit, the second phase of
``refresh_sb_owed`` gave reads of up to 554 cycles, and the fourth brought both
subchannels down to 0.25 to 0.32 picks per cycle with reads of up to 1,953
cycles.

Turns at a full bank
--------------------

A bank with ``bank_queue_max`` - 1 AXI entries hands its last place to the
ports with eligible heads in turn, in runs of up to 16 places per unit of a
port's weight, so 16 at the equal weights of these tests (Interface
specification, Admission, Arbitration). The checker in
``dv/tests/lmf_bank_turns.svh`` watches one bank of one subchannel from the
ports and the event ports, and judges every AXI head that takes a place of
the bank, also a merged write or a forwarded read:

- It counts the bank's AXI entries in the admission cycle t as the
  specification defines them: admitted before t, with the pick event in t or
  later. A merged write takes no entry.
- It keeps the last-served port and its run, the times in a row that port
  took the last place. The port first in turn is the last-served port while
  its run is below 16, otherwise the port after it, and port 0 before any
  port took the last place.
- It reports an error when a head takes a place while the bank already holds
  ``bank_queue_max`` AXI entries by that count.
- It reports an error when a port takes the last place while another watched
  port surely had an eligible head for the bank and comes before it in the
  order 0, 1, 2 counted from the port first in turn.

The bench cannot see every check of admission, so it takes a watched port's
head as surely eligible only when all of the following hold:

- The port's oldest read of the subchannel not yet admitted targets the bank,
  and its AR handshake was at least 6 cycles before t.
- The port's own last admission was at least 4 cycles before t, so its next
  head has reached the queue output.
- Its ROB lines of the half, counted on every line whose last R beat has not
  been accepted, are below both its ROB reserve and its cap, so the ROB line
  rule passes.
- Its last admitted read had the class of the head that took the place, so
  the class rule passed for both. The free entry and the bank cap are the
  same for both heads.

The token bucket and the weighted share are not visible, so the tests that
judge turns keep every bucket off and every weight equal, where neither holds
a head back. A head that the checker cannot prove eligible is never reported.

The checker can also judge unused places. In a cycle in which the bank holds
fewer than ``bank_queue_max`` AXI entries, a watched port surely has an
eligible head, and the pool holds at most 8 entries (so that neither the
class rule nor a full pool can refuse it), the subchannel must admit a
request. The test prints the admissions of each watched port to the bank and
to its last place, the turns judged and the wrong ones, the longest run of
one port at the last place while another was eligible, the same over every
place, and the longest wait of a read from its AR handshake to its
admission.

==============  ===============================================  ===========================================
Test            Stimulus                                         Checks and measures
==============  ===============================================  ===========================================
bank_share      ROB reserves of 16, 16 and 4 lines. Ports 0      Equal weights: every turn at the last place
                and 1 keep 8 single-line reads each of one       and every unused place judged, fails when
                row of one bank queued (IDs 0 to 15, ARQOS 0).   no turn or no free place was judged. 3:1:
                Equal weights first, port 2 streaming reads of   unused places judged, and port 0's share of
                the subchannel's other banks, until the bank     the places after the warm-up must lie
                has taken 600 places. Then, in the default       between 0.72 and 0.78
                build, weights 3, 1 and 1 with port 2 idle: 200
                places of warm-up and 2,000 measured
==============  ===============================================  ===========================================

With weights 3:1 the share is decided before the turn and the share account
is not visible, so the turns are not judged there. The min build has no QoS,
so arbitration is round robin and only the equal phase runs. Port 2 takes
part in the equal phase because with two ports alone the round robin already
alternates at the bank, and the turn would then go unjudged in the case that
matters. The suite runs ``bank_share`` on seeds 1 and 2 of the default build
and seed 1 of the min build. ``bank_share`` covers the first case of the
design review's table of the turn, and ``bank_turn`` below aims at the others.

Turns, the read window and coherent release
-------------------------------------------

These directed tests check three rules of the interface specification that
need exact timing: the turn at a full bank's last place (Admission,
Arbitration), the read lines a port passes while one line waits (AXI ports,
Bursts and line requests) and the release of coherent read data beside owed
WriteAcks (Coherent port). Each prints its progress and its figures, and each
fails when the case it is built for does not arise, so that a check cannot
pass without having run.

``bank_turn`` rebuilds the bank count and the last-served port of every bank
from the admit and pick events, as the specification defines them. An AXI
entry counts in admission cycle t when its admit event is in cycle t or
earlier and its pick event in cycle t or later, a merged write never counts
and a forwarded read counts until its pick event. Every AXI admission, merged
and forwarded ones included, must find its bank below ``bank_queue_max``, and
an admission at a count of ``bank_queue_max`` - 1 is a taking of the last
place. It makes its port the last-served port with a run of 1, or adds one
to the run when that port was last served already, and the port first in turn
is the last-served port while its run is below 16 (its limit at weight 1) and otherwise the port after
it (port 0 after reset). The test knows
every line it issued, so it matches each admit event to its port's next line
of that subchannel and kind, which also checks split order. A port contends in
cycle t when the head of its read or write queue for the subchannel targets
the bank, has been there long enough and surely passes the ROB line rule. The
head time is measured at the start on an idle block, as the cycles from an
AR, or from a write's last W beat, to its admission (2 and 2 on the current
design). The ROB line rule is judged on every line of the port whose last R
beat has not been accepted. A taking is an error when a port that comes
before the taker, counted from the port first in turn, contended in that
cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Test
     - Stimulus
     - Checks and measures
   * - bank_turn
     - ``bank_queue_max`` 3, equal weights, no token buckets. (a) Ports 0
       and 1 (24 reads each), then ports 0, 1 and 2 (20 each), stream
       single-line reads to one bank with 24 extra busy cycles per command,
       each on a bank not used since reset. Port 1 sends four more, which
       leaves port 1 first in turn, then the block is reset and ports 0 and
       1 stream to the first bank again. (b) Ports 1 (then 1 and 2)
       stream reads to a full bank while port 0 sends a read and a younger
       read H to it and a full write, once ahead of the reads and once
       after them. (c) On a bank held for 100 cycles with a
       write of line L and a read of port 2 in it, ports 0 and 1 write L in
       turn, then ports 1 and 2 present reads in one cycle and, in the
       default build, port 0 reads L with the bank full. (d) Ports 0 and 1
       write one line with partial strobes in the same cycle while its bank
       holds 2 entries, once on a fresh bank and once after port 1 took the
       last place. (e) Port 1 took the last place and port 0 waits with a
       read, and port 1 presents a read from 3 cycles before to 4 cycles
       after the pick that frees a place. (f) Port B takes the last place
       while port A waits with a read, and B is admitted to an idle bank
       just before it presents a read to the full one, for A and B of 0 and
       1, 1 and 0, and 0 and 2. (g) Port 0 takes the last place, the bank
       drains to one entry, port 1 takes a place with two left, and ports 0
       and 1 then present reads in one cycle
     - Every admission below the cap and every last-place taking by the
       turn. (a) The first turn after reset, and after the reset, goes to
       port 0 with two or more ports contending, and every 16(k - 1) + 1
       takings in a row with all k ports contending hold each port. (b)
       Between the admission of port 0's first read and that of H, the last
       place goes to other ports at most 16(k - 1) times and to port 0's
       other head at most twice. (c) Both writes merge into the pending write and
       each merge moves the last-served port, port 2 wins a race with port 0
       after port 1's merge, the read of L is not admitted while the bank is full and is
       forwarded once a place frees, and L reads back the last merged data.
       (d) The turn's port is admitted first, the second write later than
       the next cycle, and the line reads back, per byte, the data of the
       write admitted later where it wrote the byte. (e) Port 1 takes the
       place whenever its head was there in the cycle the place freed, and
       cases from 1 cycle before to 2 cycles after the free are all seen.
       (f) The freed place goes to port B. (g) The last place goes to port
       0, because a place taken with two left does not move the last-served
       port. Case (f) tells the turn from a round robin over all admissions
   * - ring_window
     - Port 0 reads X0 (ID A) from a held bank: the bank full with three
       reads of port 1 while its rank is in an all-bank refresh, or every
       back-end credit of its subchannel spent and none returned. Then 63
       single-line ID B reads to the other subchannel and a 64th once they
       are answered, for each kind of hold. Then, for each hold, X0
       followed by 31 two-line ID A bursts (one line in each subchannel, on
       banks of their own), one more ID A line and a further ID A read.
       Last, X0 and 40 more reads wait in the held subchannel while 23 ID B
       reads go to the other
     - The 63 ID B reads and then the 64th are admitted and answered while
       X0 waits. With ID A only, all 32 later lines of the other subchannel
       are admitted, the further read is accepted on AR but not admitted
       while X0 waits, and every line is answered in order after the hold.
       The 23 ID B reads are answered while 41 lines wait in the held
       subchannel. Data of every read against the memory pattern
   * - coh_rsp_mix
     - Default build. The home node sends 16 reads per subchannel while
       every read return is held, and both back ends then return one line
       per cycle from the same cycle. Three more rounds add 16 full writes
       per subchannel that go out on the credits the read data frees, and
       three send 8 reads per subchannel and then 8 writes per subchannel as
       the returns are released, so that many WriteAcks are owed at once
     - Every ReadData within t + 1 to t + 40 of its line's ``be_ret`` cycle
       t, in return order with subchannel 0 first in a cycle. A cycle in
       which a line has waited past the shortest return-to-ReadData path
       and no ReadData goes must carry a WriteAck, and no 9 cycles in a row
       hold two such cycles. While a WriteAck is owed in cycle t, one of
       t + 1 to t + 11 carries one, and each subchannel's WriteAcks come in
       admit order. Fails unless every returned line is checked and each
       round with writes holds ReadData back at least once

The head time of ``bank_turn`` makes its turn check exact only while a port's
queue presents a new head in the cycle after the old one is admitted. A design
that takes longer would show a turn error that you should compare with the
waveform before you call it a fault. The test reads ``bank_queue_max`` at its
reset value and does not cover a weighted share or a token bucket at the
turn, which ``bank_share`` does.

In the ID A cases of ``ring_window`` the ROB line rule and the class rule also
limit what is admitted: in the credit hold, X0's subchannel takes 22 (default
build) or 30 (min build) best-effort entries before the class rule refuses,
which the test prints and does not check. The further ID A read is the 65th
line of the port and its 35th burst, so only the ring can hold it back.

Activation tracking
-------------------

These tests run with the back end's rows closed after every command, so that
every command is an ACT, and with all-bank refresh every 1,400 cycles for 120
unless the table says otherwise. A hammering test programs RH_RAA, RH_DEC and
RH_CTRL (ENABLE and NAME_ENABLE, written last) under quiesce with RAAIMT 64,
RAAMMT 192, REF_DEC 32 and ROW_MIN 4, and polls IDLE before it clears
QUIESCE, because setting ENABLE loads every count with 1,023 and IDLE rises
only once every set's requests have brought its counts below RAAIMT. One bank of a
random subchannel is then hammered by single-line reads from the three ports,
8 outstanding per port, after which the test drains, waits again until every
count is below RAAIMT (so every set that needed management asked for it), and
prints every row's activations and the rows named in the requests of the
bank's set. Every test fails when a row is named in a bank that never
activated it.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks and measures
   * - rh_single
     - One row for 20,000 cycles
     - The row is named in every request of its set taken while hammering but
       the first
   * - rh_double
     - The two neighbours of a victim row in turn, 20,000 cycles
     - A row is named in every request of the set but the first, and each of
       the two in at least half of them less two, since the named entry drops
       to zero and the other keeps its count
   * - rh_rows
     - Three phases of 15,000 cycles on three banks with 8, 9 and 16 rows,
       row k read k + 1 times in each pass of a shuffled order
     - Only rows of the pattern are named. With 8 and 9 rows the heaviest row
       is named at least once
   * - rh_cycle
     - 16 rows of one bank read in a fixed cycle from one port for 100,000
       cycles, RAAIMT 32, REF_DEC 16, bank busy 2 plus 2 on a miss (the
       cycling pattern of the design review)
     - The model checks every row against the tracker's guarantee. The bench
       fails unless all 16 rows were activated, each at least 2 x RAAIMT
       times, and only rows of the cycle are named
   * - rh_hold
     - No refresh, rows kept open, RAAMMT 128 and ``bank_queue_max`` 16.
       Port 0 keeps one read of a new row of the bank outstanding and port 1
       reads the bank's open row, while the back end takes each request 5,000
       cycles after it is offered
     - The bank is held (the mirror at RAAMMT or above) for at least 1,000
       cycles, more commands than ACTs reach the bank while it is held, the
       ACTs in that time stay within the margin of 25, and commands follow
       once the request is performed. The model checks that no held row miss
       is picked
   * - rh_reset
     - The bank hammered with operations started 400 cycles after the take,
       and the block reset for 1 to 12 cycles while a request is taken. Then
       8,000 cycles of hammering with ENABLE clear, and ENABLE set again
       followed by 10,000 cycles of hammering
     - Every set of both subchannels has a request taken after each setting
       of ENABLE. The block opens only after the old request is reported,
       that report raises no MANAGE error, the registers read their reset
       values, and no request is taken with ENABLE clear
   * - rh_quiesce
     - The bank hammered until its set's request is offered while the back
       end takes nothing, then QUIESCE; later a request taken whose operation
       starts 10,000 cycles after the take, then QUIESCE; then ENABLE cleared
       and 8,000 cycles of hammering
     - STATUS.IDLE stays low for 1,000 cycles in each case and a protected
       write is refused meanwhile, the offer is not withdrawn, IDLE rises
       once the request is performed and reported, clearing ENABLE is
       accepted, no request is taken afterwards and MANAGE stays clear
   * - rh_regs
     - Reset values, writes outside QUIESCE, and under QUIESCE the RAA rule
       with its boundaries and partial strobes, then ENABLE set and a write
       of RH_DEC before IDLE rises again, one
       management report with no request taken in each subchannel, and one
       during a reset of the block
     - Each write accepted or refused as the register page says, IDLE low
       right after ENABLE is set, MANAGE set
       with ERR_INFO kind 8 and the subchannel's source and an interrupt
       when enabled, MANAGE clear after the report made during reset, and
       RH_REQUESTS and RH_HOLD zero after each reset
   * - coh_latency_rh
     - The load of ``coh_latency`` with tracking at its reset fields and
       ENABLE set, so the saturated bank takes an ACT about every other
       command. Seeds 1 to 10, default build
     - As ``coh_latency``: every coherent wait at most 256 cycles. Also
       fails when a bank's count reaches RAAMMT during the traffic or a
       subchannel performs no operation
   * - dispatch_rate_rh
     - The traffic of ``dispatch_rate`` with same-bank refresh, once with
       tracking off and once with RAAIMT 32 and REF_DEC 16, each from the
       same state. Before each window the block is reset, the tracking
       fields are written under quiesce (ENABLE only in the second) and,
       6,000 cycles after reset, the back end closes every row and restarts
       its refresh schedule. Both windows replay the same generator state
       and the same state of the back ends' draws. The back end keeps each
       credit until its command's ACT and returns the earliest due credit
       first
     - At least 0.97 picks per cycle in each subchannel in both windows, the
       rate with tracking on within 0.01 of the rate off, and at least one
       operation per subchannel. Each window prints its cycles without a
       pick by cause, its refreshes and operations, and the commands that
       waited for them, and the test prints both rates and their difference

In ``dispatch_rate_rh`` an operation starts 2 cycles after its take,
whatever its set holds, so a command of the set that is already in the back
end waits up to t_RFM for its ACT and keeps its credit that long. Returned in
command order, that credit would hold back the credits of every later
command, and the block would run out of credits for about 30 cycles after
such an operation. The interface does not ask for that order, and a back end
that queues commands per bank frees their places out of order, so the test
has the model return the earliest due credit.

Two windows of ``dispatch_rate_rh`` measured one after the other, with
tracking off in both, differ by up to 0.017 in the default build, which is
more than the slack of the comparison. The test therefore brings both windows
to the same state. Refresh is stopped during the setup and restarted with
the traffic, so that both windows see the same refresh schedule from the same
point of their traffic. The operations that ENABLE starts take about 4,550
cycles, and the setup must end at least 400 cycles before the window starts,
so that dropping the back end's spacing history breaks none of its rules. With tracking off in both windows the two rates agree exactly, so the
difference that the test prints is the cost of tracking. That cost still
depends on the traffic that follows the first pick it changes. Started a
cycle or two later after reset, seed 1 of the default build shows a cost of
0.007 to 0.013 per subchannel.

The bench's own checks in ``rh_single`` and ``rh_double`` follow from the
naming rule: the bank activates nothing but the pattern's rows, so the tracker
always names one of them once it leads the others by ROW_MIN, and a request of
the set comes about every 64 activations. In ``rh_cycle`` no row leads by
ROW_MIN and the requests are plain, which the tracker's guarantee allows. The
suite runs ``coh_latency_rh`` on seeds 1 to 10 of the default build,
``dispatch_rate_rh`` on seeds 1 to 3 of the default build, and every test on
seed 1 of the default build and seed 2 of the min build.

Performance targets
-------------------

Three tests measure the bandwidth-share and row-hit targets and the
dynamic-threshold rule of the best-effort class. They send single-line reads
with ARQOS 0, so every AXI read is best effort, and they run in both builds.
Apart from ``dt_sweep``, the back end returns each credit 1 to 2 cycles after
its command, so it accepts one line per subchannel per cycle. The other timing
values are the defaults.

==========  ============================================  ==============================================
Test        Stimulus                                      Checks and measures
==========  ============================================  ==============================================
bw_share    Weights 3, 1 and 1 for ports 0, 1 and 2,      Read lines admitted per port, counted from the
            programmed under quiesce. Ports 0 and 1 each  admit events over 20,000 lines after 2,000
            keep 16 single-line reads queued on random    cycles of warm-up. In the default build port
            lines of both subchannels, IDs 0 to 255.      0's share must lie between 0.72 and 0.78. The
            Port 2 is idle. Read latency 10 to 40         min build has no QoS, so it prints the shares
                                                          without a check
dt_sweep    Reserves of 16 (0 in the min build), 4, 2     Peak BE occupancy from the admit and pick
            and 4 for C, RT, BE and W. For each BE        events and from OCC0 and OCC1 polled over
            exponent k from -3 to 3, set under quiesce,   APB, the model's peak, and the mean over the
            all three ports keep 16 reads queued on       window, each printed next to the rule's bound.
            random lines for 500 cycles of loading and    Fails when either peak exceeds the bound, or
            2,000 of measuring, then drain. Credit delay  when the class never passes its reserve
            30 to 50, read latency 4 to 10
dt_reach    As ``dt_sweep``                               As ``dt_sweep``, and also fails when the peak
                                                          of any exponent stays below the bound
row_hits    Each port streams 2,048 sequential            Back-end commands that hit the open row of
            single-line reads (IDs 0 to 15) from its own  their bank, which must be at least 90% of the
            region. The regions start at column 0 of      greedy FR-FCFS count of the same trace. The
            bank 0 and differ in row only, so the         count of the trace served in arrival order is
            streams meet in the same banks. Read latency  printed beside them
            10 to 40
==========  ============================================  ==============================================

The credit delay of ``dt_sweep`` holds picks to about 0.4 per cycle, so the
pool fills until the class rule refuses. The short read latency keeps the
ROB line rule from binding first.

Dynamic-threshold bound
~~~~~~~~~~~~~~~~~~~~~~~

``dt_sweep`` computes its bound from the class rule of the interface
specification (Admission, Classes), with every other class empty. The bound is
the smallest BE occupancy at which a new BE request is refused. Because the
events trail admission and pick by the same cycle, the occupancy counted from
them is exact. The table gives the bounds for the reserves above, which leave
a shared part of 38 entries in the default build and 54 in the min build.

=====  ===================  ===============
k      Bound, default       Bound, min
=====  ===================  ===============
-3     7                    8
-2     10                   13
-1     15                   20
0      21                   29
1      28                   38
2      33                   46
3      36                   50
=====  ===================  ===============

FR-FCFS reference
~~~~~~~~~~~~~~~~~

``row_hits`` records the trace in arrival order from the AR handshakes, with
the ports in index order within a cycle, and maps each line to its subchannel,
bank and row by the reset map. The reference in ``dv/model/lmf_frfcfs.c``
serves each subchannel's trace from a queue of 64 requests (the pool size),
refilled in arrival order. At each step it serves the oldest request that hits
the open row of its bank, or else the oldest request. A row stays open until
another row of its bank is served. The test counts the block's hits from the
command stream by the same rule, and the back end never closes a row. Note
that the reference models no bank timing, bank gap or bank cap, so it is an
upper bound for the block.

Results
~~~~~~~

All runs passed.

==========  =======  =========  =================================================
Test        Build    Seeds      Figure
==========  =======  =========  =================================================
bw_share    default  1, 3, 4    Port 0 share 0.750 in each run
bw_share    min      2          Port 0 share 0.517 (no check)
dt_sweep    default  1, 3       Peak equal to the bound for every k
dt_sweep    min      2          Peak equal to the bound for every k
row_hits    default  1, 3, 4    97.4%, 97.9% and 97.9% of the FR-FCFS count
row_hits    min      2, 5       98.9% and 99.0% of the FR-FCFS count
==========  =======  =========  =================================================

Soak
----

``release_soak`` runs everything a user can do at once, in eight phases of 330
bursts per AXI port (420 in the min build), and counts every admitted line request. Each phase draws
its own port and back-end settings, and between phases the test sets QUIESCE
in mid-traffic, waits for IDLE and reprograms every protected group with
random legal values. It prints the programmed registers after each
reprogramming, so that you can rerun a failing phase.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Test
     - Stimulus
     - Checks and measures
   * - release_soak
     - INCR and WRAP bursts of every SIZE with 3% FIXED, reads and writes from
       all three ports with IDs drawn from 2 to 32 values, 30 to 80% of them
       in one to four shared 4 KB pages, and same-line write and read pairs
       on two ports in one cycle. In the default build the home node sends
       coherent reads and writes to the same pages whenever it holds a credit.
       Per phase: RREADY and BREADY at 15 to 100%, W gaps, read latency 2 to
       150 cycles, back-end credits held back 20 to 120 cycles in one phase
       of four, 2% return errors in half the phases. Refresh every 1,400
       cycles for 120. The map, hash masks and row width, class reserves and
       exponents, ROB reserves and caps, bank cap, weights, watermarks,
       timeouts, bank gap, starvation threshold, real-time levels, token
       buckets and latency timers are reprogrammed under quiesce after every
       phase. One reset of 1 to 12 cycles in mid-traffic
     - Every response checked by the model, every burst and coherent request
       answered, every entry picked and every credit back within the cycle
       budget. Fails below 20,000 admitted line requests

Each seed takes about 70 to 120 s of processor time. The runs of the suite
gave the figures below, every one passing.

=======  ====  =============  ==============================================
Build    Seed  Line requests  Result
=======  ====  =============  ==============================================
default  1     39,578         Passes
default  4     39,324         Passes
default  5     33,995         Passes
default  6     29,910         Passes
default  7     28,059         Passes
default  8     21,772         Passes
min      1     23,217         Passes
min      3     28,222         Passes
min      4     22,293         Passes
min      5     26,047         Passes
min      6     22,147         Passes
=======  ====  =============  ==============================================

While the test was written, default seeds 1, 6 and 7 found two faults of the
design (a row-hit hold that outlasted an urgent pick when ``BANK_GAP`` is 1,
and a coherent credit assertion that fired on a tag reused after its
WriteAck). Both are fixed, and ``make unit`` (the scheduler bench's hold
phase) and ``coh_tag_reuse`` cover them.

Scheduler unit bench
--------------------

``make unit`` runs the scheduler unit bench in ``dv/unit/sched`` with the ROB
and write-buffer benches, with ``SEED`` as the simulator's seed. The bench
drives ``lmf_sched`` alone and stands in for admission, the hazard unit, bank
tracking, the write buffer and the back end. Its reference is written from
the interface specification (Scheduling) and the microarchitecture
description (Due holds, Set idle). In every cycle the bench compares the
select result, the write-buffer read, ``be_cmd``, the forward path, the pick
event, the mode, ``starve_urgent``, ``empty`` and ``set_idle`` with the
reference, and ``set_idle`` must be low in reset. The qualify and wait
checkers of ``dv/formal`` are bound into the unit.

The bank-tracking stand-in keeps a due level per set and an
admitted-while-due bit per entry, loaded at allocation with the level of the
entry's set and cleared while that level is low. The admission stand-in looks
each random request up one cycle before its allocation and drives its set on
``lookup_set``, merges and forwarded reads included.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Phase
     - Stimulus
     - Checks besides the reference
   * - Random, awareness off
     - 6,000 cycles of random allocations, merges and forwarded reads, random
       entry state, registers and due levels, each set due about 30% of the
       time
     - Fails unless an entry of a due set is picked, a set turns idle and a
       marked entry is picked from the coherent tier
   * - Random, awareness on
     - The same with REFRESH_AWARE set, and again for 3,000 cycles after a
       reset in mid-traffic
     - Fails unless the traffic holds row misses, row hits admitted while
       due, blocked row hits and row hits of the other mode's kind, and picks
       from due sets row hits admitted before the due level, held entries
       once urgent, and coherent, marked and forwarded entries. Fails unless
       a set reads idle while it holds held entries
   * - Throughput
     - 64 reads on distinct banks, each freed entry refilled at once
     - At least 0.97 picks per cycle
   * - Mode
     - Watermarks 8 and 8, minimum batch 4, timeout 40
     - Write mode begins with 8 writes pending, ends after 4 to 6 write
       picks, and each timeout switches after 40 to 44 cycles
   * - Starvation
     - Threshold 4, a blocked row miss passed by row hits of its bank
     - It turns urgent, and once it can go no row hit of its bank passes it
   * - Wait
     - Limit 40, a row miss among row hits of other banks
     - Picked from the urgent tier 40 to 48 cycles after allocation
   * - Bank gap
     - Two reads of one bank, ``bank_gap`` 0, 1, 2 and 4
     - Picked ``bank_gap`` + 1 cycles apart
   * - Hold end
     - A coherent row hit held back by an urgent entry of its bank
     - Picked 2 cycles after the urgent entry, ahead of a younger row miss
   * - Due hold
     - REFRESH_AWARE set. Before set 5 falls due, a row hit, a blocked row
       hit, a write row hit and a row miss of the set are admitted on closed
       banks. After it, a row hit, a coherent read, a QoS-urgent read, a
       marked read and a forwarded read. Then every bank opens, the blocked
       row hit is unblocked, a write to another set starts write mode, and
       the level falls
     - While the set is due, the row hit admitted before the level, the
       coherent, urgent, marked and forwarded reads are picked and the others
       are not. The set reads idle from the second cycle after the last of
       those picks. The unblocked row hit is picked, and the write row hit is
       picked in write mode. The held reads are picked 2 to 8 cycles after the
       level falls
   * - Due wait
     - ``wait_limit`` 40 with set 3 due: a lone held read after its lookup, a
       held write while a read of another set keeps read mode, and a held
       read whose bank opens 30 cycles after its allocation
     - ``set_idle`` of the set low in the allocation cycle and the two after
       it and high from the third. The read and the write are picked from the
       urgent tier 40 to 48 cycles after allocation, the write in read mode,
       and the third read 40 to 48 cycles after its bank opens
   * - Due, awareness off
     - Set 5 due, a row miss read and a write row hit of the set
     - The read is picked within 4 cycles of its allocation and the write is
       picked. ``set_idle`` is low from the cycle after the allocation to the
       cycle after the last pick, and high from then on

Formal proofs
-------------

``make formal`` proves the invariants of the scheduler's age matrix and
counters, the free list, the credit counter and the hazard CAM on copies
built with 8 entries and 4 banks. It fails on any result short of a full
proof. The same properties are concurrent assertions in the simulation suite
at the shipped size. The harnesses, their assumptions and the starvation bound
are described in Formal proofs, the guide beside the harnesses in ``dv/formal``.

======================  ==========================================  ======================
Unit (size)             Property                                    Result
======================  ==========================================  ======================
Age matrix (8)          Strict total order over the valid           Proved, k-induction
                        entries, new entry youngest
Free list (8)           No item lost or duplicated with 1 or 2      Proved, PDR
                        frees per cycle, lowest free item taken
Counters (8, 4 banks)   Urgent after at most ``T + 1`` passes       Proved, k-induction
                        (RTL), urgent entry never passed and
                        picked within ``N - 1`` picks (model of
                        the pick), wait-urgent exactly at
                        ``wait_limit`` counted cycles, and an
                        entry held by a due refresh urgent once
                        it has been countable for ``wait_limit``
                        cycles in a row (hold and counting term
                        free)
Credit counter (16, 4)  Count within 0 to ``Max``, no take at       Proved, PDR
                        zero, credits conserved
Hazard CAM (8)          One tail per line, a tail for every line    Proved, k-induction
                        with a valid entry, under the registered
                        pick
======================  ==========================================  ======================

Gate level
----------

The synthesized netlist of each shipped build is run in the simulator with
the ASAP7 standard-cell models and the register-file model
``rtl/sim/fakeregfile_64x64.sv``. The cells run without timing, so every
register of the netlist starts unknown, as in silicon before reset. You first
synthesize and then run both builds, outside CI, with

``make synth OUT=build``

``make gate OUT=build``

The target reads ``OUT/synth/<top>/<top>.v`` and stops with a message when a
netlist is missing. It never synthesizes on its own, and it warns when an RTL
file is newer than the netlist. ``make gate-lmf_top`` runs one build, and
``GATE_TESTS`` and ``SEED`` choose the suite tests (``rd_smoke`` and
``wr_random``, seed 1, by default). The file lists are in ``dv/gate``. Each
build passes two checks.

Reset from an unknown state. The bench ``lmf_reset_x_tb`` connects only to
the ports. It holds ``rst_n`` low from time 0 for 16 cycles with every input
idle (every valid low, payloads zero, ``be_idle`` high), releases it between
clock edges, and after 64 cycles reads STATUS over APB. At every falling edge
from the second reset cycle to 16 cycles after the read it requires the
control outputs below to be 0 or 1. The STATUS read must complete with PSLVERR
low and with IDLE and MODE known. The read also shows that the block has
opened, because PREADY stays low until it does.

==========================  ============================================
Group                       Outputs checked
==========================  ============================================
AXI handshakes (each port)  ``axi_awready``, ``axi_wready``,
                            ``axi_arready``, ``axi_bvalid``,
                            ``axi_rvalid``
Coherent port               ``coh_credit_grant``, ``coh_quiesce_req``,
                            ``coh_rsp_valid``
Back end                    ``be_cmd_valid``
APB and interrupt           ``pready``, ``pslverr``, ``irq``, and
                            STATUS.IDLE and MODE in the read
Events (each subchannel)    ``admit_evt.valid``, ``pick_evt.valid``
==========================  ============================================

Data and payload outputs (``axi_b``, ``axi_r``, ``coh_rsp``, ``be_cmd``,
``prdata`` outside the read and the other event fields) may be unknown while
their valid is low, because data registers have no reset. The bench prints
how many such bits it saw.

Suite tests. The top-level bench ``lmf_tb`` is compiled with
``+define+LMF_GATE_LEVEL``, which instantiates the netlist's top without
parameters (``lmf_top_min`` for the min build), and runs with the reference
model as on the RTL. The bench reaches the design only through its ports. The
bound checkers of ``dv/formal`` do reach inside, so ``dv/gate/gate.f`` leaves
them out, and the RTL's concurrent assertions are not in the netlist.

The gate-level runs check neither timing nor the routed netlist, and they
count no coverage. Both checks were seen to fail in scratch runs: the reset
check with ``irq`` forced to X and with ``rst_n`` never asserted, and
``rd_smoke`` with one bit of ``be_ret`` data swapped in the netlist.

=========  ==============  ======  ==================================
Build      Check           Result  Time, compile and run
=========  ==============  ======  ==================================
default    Reset from X    passed  4 s (496,585 cells)
default    rd_smoke 1      passed  5 s (909 cycles)
default    wr_random 1     passed  28 s (4,307 cycles)
min        Reset from X    passed  2 s (424,979 cells)
min        rd_smoke 1      passed  5 s
min        wr_random 1     passed  24 s
=========  ==============  ======  ==================================

The times are wall-clock seconds of ``make gate`` on a shared 8-core machine
under a load of about 40, on the netlists of ``make synth`` of the design as
it stands in this repository.

Coverage
--------

The simulator counts no line or branch coverage, so the same testbench is also
built with Verilator, which measures both. You run it with

``make coverage OUT=build JOBS=4``

The target compiles the reference model, builds both shipped configurations
with line, branch and covergroup coverage, and runs every line of
``dv/coverage/runs.txt`` on the binary of its build, ``JOBS`` runs at a time.
That list holds one seed of every test and build of the suite, and the head of
the file gives the reason for each choice. It fails when a listed line is not
in the suite or a test and build of the suite has no line in it. Set
``COVERAGE_RUNS=dv/tests/suite.txt`` to run every line of the suite. It
then merges the data of each build with ``verilator_coverage``, writes
annotated sources to ``OUT/coverage/<build>/annotated``, and prints the
figures of each build against the target of 90% for lines and for branches,
with every cover point and its count. The full listing, with every line and
branch not covered, is written to ``OUT/coverage/report.txt``.

The target fails when a build fails, when a run fails that is not a known
issue, when the coverage data or a file it needs cannot be read, when a
figure is below 90%, or when a cover count in the data differs from the
counts that the passing runs printed.

What is counted
~~~~~~~~~~~~~~~

Only the RTL in ``rtl/`` is counted. The simulation models in ``rtl/sim/`` and
the testbench are left out. A point is counted once per source location, so
the counts of every instance of a module are added together.

========  ======================================================================
Figure    Counted as
========  ======================================================================
Lines     Source lines that hold a statement of a block Verilator counts
          (``always`` and ``initial`` bodies, each arm of an ``if`` and each case
          item). A line is covered when every such block that includes it has
          run at least once.
Branches  Each arm of every ``if``, with the implicit ``else`` of an ``if``
          that has none, and each arm of every conditional operator (``? :``).
          Case items are counted as lines, as Verilator classes them.
========  ======================================================================

Continuous assignments hold no line point, so they are measured only through
the branches of their conditional operators. A build counts only the code it
elaborates, so the min build has no points in the logic it leaves out.

Exclusions
~~~~~~~~~~

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line as
``FILE | SELECTOR | REASON``. The selector is ``ifndef MACRO`` for the lines
inside that conditional, or ``line TEXT`` for the points that start on a line
containing the text. Every entry must give a reason, and an entry that matches
no point fails the report, so that a stale exclusion cannot hide new code.

==========  ====================  ==============================================
Files       Selector              Reason
==========  ====================  ==============================================
rtl/\*.sv   ``ifndef SYNTHESIS``  Assertions and their helper logic, which
                                  synthesis never sees
==========  ====================  ==============================================

Runs under Verilator
~~~~~~~~~~~~~~~~~~~~

The seed of a suite line is passed as ``+verilator+seed+N``. Verilator draws
other random numbers than the simulator for the same seed, so a run under
Verilator is a new random case of the same test. ``random_start`` runs with
``+verilator+rand+reset+2`` on binaries built with ``--x-initial unique``,
which starts every variable without an initial value from random contents, in
the bench as well as in the design. A run that fails writes no coverage data.

Note that Verilator 5.052 keeps the arguments and locals of a waiting task as
members of the calling test object, so several calls of such a task that run
at once overwrite each other. Drive concurrent work from objects of its own,
as the write driver in ``dv/tests/lmf_wr_gen.svh`` does.

A suite line that fails under Verilator and passes in the simulator is listed
in ``dv/coverage/known.txt`` with its reason. It is still run and its failure
is printed, but it does not fail the target.

The runs below are listed there. Under Verilator each seed draws another
random case. In the dispatch-rate runs the splitters offer one subchannel
about 3.5% fewer lines of the window than the other, and in the same-bank
refresh run subchannel 0 falls short with REFRESH_AWARE set, so each misses
the 0.97 target. The target miss is each run's only error.

=========================  ===================================================
Suite line                 Picks per cycle on the short subchannel
=========================  ===================================================
dispatch_rate, default     0.968 (seed 9)
build
dispatch_rate, min build   0.969 (seed 9)
refresh_sb, min build      0.967 (seed 1, REFRESH_AWARE set)
=========================  ===================================================

Results
~~~~~~~

The coverage run of CI (8 jobs) on the design with same-bank refresh
awareness and its hold limit gave the figures below. Every suite line passed
under Verilator except those now listed above, the suite's known issue
``coh_starve`` seed 11, and ``random_start`` seed 2 of the min build, which
tripped the check of ``be_set_idle`` in reset at the first edge of a random
start; that check now starts at the second edge in reset, and the run passes
under Verilator since.

=======  =====================  ===================  ============
Build    Lines                  Branches             Cover points
=======  =====================  ===================  ============
default  1329 of 1329 (100.0%)  619 of 624 (99.2%)   68 of 68
min      1121 of 1122 (99.9%)   502 of 524 (95.8%)   62 of 68
=======  =====================  ===================  ============

The six points that the min build misses are the coherent bins and the
coherent tier, which that build leaves out.

Compiling the C++ of the coverage builds is most of the cost, about 6
processor-minutes per build, while the runs take about 3 processor-minutes in
all. On an idle 8-core machine the target took under 3 minutes (97 seconds
for both builds). On a 2-core machine it takes about as many minutes as it
uses processor time, which is close to 10. To stay well under that, keep
``OUT`` between runs: Verilator skips a build whose sources have not changed,
and the target then only relinks and runs the suite.

Mutants
-------

The mutation run measures how well the suite catches faults in the RTL. Each
of its 36 mutants is a deliberate one-line fault, planted in a scratch copy of
the repository and never in the product, and each is run against one suite
test. A mutant is killed when that test fails. ``dv/mutants/README.rst``
describes the draw, the operators and the rules of the table
``dv/mutants/table.tsv``.

The first 30 lines were drawn with ``dv/mutants/draw.sh new 1``, 15 in control
logic and 15 in data paths. As the RTL changed, the lines of M24, M26 and M29,
then those of M02 and M04, and then that of M03 were gone. Their rows were
dropped with ``draw.sh prune``, and the table was topped up with
``draw.sh add 2`` (M31 to M33), ``draw.sh add 3`` (M34 and M35) and
``draw.sh add 4`` (M36). The lines of M05 and M22 went later, and
``draw.sh add 5`` drew M37 and M38. The table was full when same-bank refresh
awareness was added, so M39 to M42 were drawn from the lines of that change
alone with ``draw.sh since 72495f9 6``, where 72495f9 is the last revision
before it. M43 and M44 were drawn in the same way from the lines of the hold
limit with ``draw.sh since f13c3b1 7``.

Run it with ``make mutants OUT=build JOBS=2``. It first checks that every
row's test passes unmutated, then prints one line per mutant and a summary,
and it fails when a mutant survives that is neither proved equivalent nor
waived. A timeout or a build error is never a kill. A row whose reason in the
table begins with "Equivalent" is proved equivalent on its unit with
``make equiv`` in every run, and counts only if the proof passes. At most two
rows may be waived without a proof (reason "Waived"). With 30 rows, the CI run
on an idle 8-core machine (8 jobs) took about 4 minutes.

Five tests were added for mutants that the suite missed: ``dt_reach`` (the
best-effort class must fill up to the bound of the class rule),
``coh_stray_return`` (a credit returned that the home node does not hold must
not be granted again), ``wr_watermark`` (no write goes in read mode while reads
are pending, and write mode starts at WRITE_HIGH and holds until WRITE_LOW)
``coh_absent`` (the min build drives every coherent output to zero) and
``coh_credit_full`` (a coherent write in entry 0 of a full pool, dispatched
before its WriteAck, keeps its own tag for the credit rule).

====  ==================  =======  ================  ============================  ========
Id    Unit                Class    Operator          Test                          Result
====  ==================  =======  ================  ============================  ========
M01   lmf_axi_wr          control  inc_to_dec        quiesce_wdata 1 default       killed
M06   lmf_coh_credit      control  fill_zero_to_one  coh_stray_return 1 default    killed
M07   lmf_rob_bank        control  fill_zero_to_one  rd_random 3 min               waived
M08   lmf_hazard          control  fill_zero_to_one  wr_idle_latency 1 default     killed
M09   lmf_axi_rd          control  drop_not          rd_narrow_wrap 1 default      killed
M10   lmf_hazard          control  bitand_to_or      wr_same_line 1 default        killed
M11   lmf_rob_fwd         control  fill_zero_to_one  rd_random 1 default           killed
M12   lmf_hazard          control  zero_to_one       wr_random 1 default           waived
M13   lmf_axi_wr          control  zero_to_one       wr_random 1 default           killed
M14   lmf_sched_mode      control  and_to_or         wr_watermark 1 default        killed
M15   lmf_rob_arb         control  one_to_zero       rd_smoke 1 default            killed
M16   lmf_wbuf            data     one_to_zero       wr_idle_latency 1 default     killed
M17   lmf_rob_arb         data     fill_zero_to_one  rd_smoke 1 default            killed
M18   lmf_sched_mode      data     ge_to_gt          wr_watermark 1 default        killed
M19   lmf_ram_1r1w        data     bitor_to_and      rd_random 1 default           equivalent
M20   lmf_addr_map        data     fill_zero_to_one  rd_random 1 default           killed
M21   lmf_csr             data     fill_zero_to_one  csr_errors 1 default          killed
M23   lmf_axi_split       data     drop_not          idle_latency 1 default        killed
M25   lmf_rob_arb         data     one_to_zero       rd_smoke 1 default            killed
M27   lmf_axi_split       data     bitand_to_or      rd_random 1 default           killed
M28   lmf_coh_rsp         data     add_to_sub        coh_errors 1 default          killed
M30   lmf_csr             data     bitand_to_or      csr_regs 1 default            killed
M31   lmf_addr_map        data     add_to_sub        rd_random 1 default           killed
M32   lmf_csr             data     fill_zero_to_one  csr_regs 1 default            equivalent
M33   lmf_top             data     fill_zero_to_one  coh_absent 2 min              killed
M34   lmf_sched_mode      control  eq_to_ne          wr_watermark 1 default        killed
M35   lmf_csr             control  and_to_or         csr_regs 1 default            killed
M36   lmf_csr_err         control  lt_to_le          csr_errors 1 default          equivalent
M37   lmf_coh_credit      control  and_to_or         coh_credit_full 1 default     killed
M38   lmf_admit           data     add_to_sub        wr_random 1 default           killed
M39   lmf_sched           control  and_to_or         refresh_sb_lone 1 default     killed
M40   lmf_admit           control  lt_to_le          refresh_sb_reset 1 default    equivalent
M41   lmf_sched_qualify   data     drop_invert       refresh_sb_stream 1 default   killed
M42   lmf_sched_qualify   data     drop_not          wr_watermark 1 default        killed
M43   lmf_bank_track      control  fill_zero_to_one  refresh_sb_owed 1 default     killed
M44   lmf_bank_track      control  drop_not          refresh_sb_owed 1 default     killed
====  ==================  =======  ================  ============================  ========

30 mutants are killed, four are proved equivalent and two are waived. The
equivalent ones:

- M19 changes the flop branch of ``lmf_ram_1r1w``, which is built only for a
  size that does not map to the 64 x 64 macros. Every instance maps to macros.
- M36 extends a loop one entry past the end of a vector. The extra
  iteration reads or writes out of range and has no effect.
- M32 resets the APB write-data register to ones. The register is loaded in
  the setup phase of every transfer before any use.
- M40 runs the loop of ``lmf_admit`` that decodes the bank set of each port's
  head one port past the end. The extra pass writes outside the vectors and
  has no effect.

The two waived mutants could not be proved:

- M07 sets the forward-buffer line of the min build's ROB bank to 63 instead
  of 0. That line is used as the RAM write address only while the write enable
  is low. The check reports a difference at the macro's address pins, which it
  compares as a black box.
- M12 leaves ``order_tail`` set when an entry is picked. Every use of it is
  qualified by the entry's valid bit, and a new allocation overwrites it. The
  equivalence check of ``lmf_hazard`` gave no answer, also with a budget of
  2,400 s.

Interface specification
=======================

Luskentyre-MCFE is the front end of a two-subchannel DDR5 memory controller.
It takes reads and writes from three AXI4 slave ports and a credited coherent
port, holds them in one pool of 64 entries per subchannel, orders them by line
address, schedules them with an age matrix, and sends at most one 64-byte line
per subchannel per cycle to the DRAM command back end over a credited
transaction interface. Read data comes back out of order and leaves through a
128-line reorder buffer (ROB). This page specifies everything that can be seen
at the block's ports and registers. The register map is in the register page
(``registers.rst``) and the unit structure in the microarchitecture page
(``microarchitecture.rst``).

Build options
-------------

The build is chosen by the configuration struct ``lmf_cfg_t`` in ``lmf_pkg``.
Two builds ship.

=========  ============  ================  ===========
Build      Coherent      Read forwarding   QoS
=========  ============  ================  ===========
default    present       present           present
min        left out      left out          left out
=========  ============  ================  ===========

A left-out feature is removed from the logic. Its ports stay in place: outputs
are driven inactive (zero) and inputs are ignored. Without QoS, arbitration
across AXI ports is round robin and every AXI read is best effort.

Clock and reset
---------------

The block has one clock ``clk`` (360 MHz in the reference flow) and one
active-low reset ``rst_n``. Assertion is asynchronous. Deassertion is
synchronized inside the block, so the logic leaves reset two cycles after
``rst_n`` rises. APB runs on ``clk``.

A reset clears every request in flight, including posted writes that have not
been dispatched. Their data is lost. While reset is asserted, and until the
block opens, no port accepts a transfer: AWREADY, WREADY, ARREADY and PREADY
are low and no coherent credit is granted. Outputs are inactive in reset
(every valid low, ``irq`` low, ``be_set_idle`` low).

After reset the block does not know what the back end still holds, so it
waits for the back end. For each subchannel it ignores ``be_ret_valid`` and
``be_cmd_credit`` until it has seen ``be_idle`` high in some cycle after
reset. From the next cycle it owns ``be_credits`` (16) command credits for that
subchannel and acts on returns and credit pulses. The AXI ports and the APB
port open once both subchannels are open, and the coherent port then grants
its credits. The back end must drop or finish every command of the block
before it raises ``be_idle``, and must raise it within a bounded time.

The refresh levels from the back end (``be_refresh_busy``,
``be_set_refresh_due`` and ``be_set_refresh_busy``) belong to the back end,
which keeps them through a reset of the block. In reset the block takes every
level as low, and it registers them at every edge from the first edge after
it leaves reset, so they act from the second cycle after it. No command can
reach the back end that early, because the ports are still closed, so a
refresh that runs across a reset of the block needs nothing of the back end.
SCH_BANK.REFRESH_AWARE is clear after reset, so due levels change nothing
until firmware sets it. ``be_set_idle`` is low while ``rst_n`` is low and
until the logic has left reset. When ``rst_n`` rises in cycle r (it is high at
the edge that ends cycle r), every bit of ``be_set_idle`` is low in cycles r
to r + 2 and high from cycle r + 3 until the first lookup to its set, because
the pool is empty.

The home node must be reset with the block, from the same reset, because it
cannot tell a reset of the block from a quiet period at the coherent port. On
reset it discards all its coherent credits and outstanding requests, and it
must not send a request until it is granted new credits.

Ports
-----

Widths come from ``lmf_pkg``. Struct ports carry one struct per AXI port or
per subchannel.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - logic
     - Clock, active-low reset
   * - ``axi_aw``, ``axi_awvalid``, ``axi_awready``
     - in, in, out
     - ``axi_ax_t`` x3
     - AXI4 write address (ID 8 bits, ADDR 40, LEN, SIZE, BURST, LOCK, CACHE,
       PROT, QOS)
   * - ``axi_w``, ``axi_wvalid``, ``axi_wready``
     - in, in, out
     - ``axi_w_t`` x3
     - AXI4 write data (DATA 512, STRB 64, LAST)
   * - ``axi_b``, ``axi_bvalid``, ``axi_bready``
     - out, out, in
     - ``axi_b_t`` x3
     - AXI4 write response (ID, RESP)
   * - ``axi_ar``, ``axi_arvalid``, ``axi_arready``
     - in, in, out
     - ``axi_ax_t`` x3
     - AXI4 read address
   * - ``axi_r``, ``axi_rvalid``, ``axi_rready``
     - out, out, in
     - ``axi_r_t`` x3
     - AXI4 read data (ID, DATA, RESP, LAST)
   * - ``coh_req_valid``, ``coh_req``
     - in
     - ``coh_req_t``
     - Coherent request (op, tag 8 bits, line address A[39:6], data, byte
       mask); no ready
   * - ``coh_credit_grant``
     - out
     - 2 bits
     - One credit per pulse, per subchannel
   * - ``coh_credit_return``
     - in
     - 2 bits
     - The home node gives back one unused credit per pulse, per subchannel
   * - ``coh_quiesce_req``
     - out
     - logic
     - Asks the home node to stop sending and return unused credits
   * - ``coh_rsp_valid``, ``coh_rsp``
     - out
     - ``coh_rsp_t``
     - Coherent response (ReadData or WriteAck, tag, data, error); no ready
   * - ``be_cmd_valid``, ``be_cmd``
     - out
     - ``be_cmd_t`` x2
     - Back-end command (write, rank, bank group, bank, row, column, tag 7
       bits, last-to-bank hint, urgent hint, data, byte mask)
   * - ``be_cmd_credit``
     - in
     - 2 bits
     - One command credit returned per pulse
   * - ``be_ret_valid``, ``be_ret``
     - in
     - ``be_ret_t`` x2
     - Read return (tag, data, error); always accepted
   * - ``be_evt_valid``, ``be_evt``
     - in
     - ``be_evt_t`` x2
     - Bank status event (rank, bank group, bank, row-open flag, row, busy
       cycles)
   * - ``be_refresh_busy``
     - in
     - 2 x 2 bits
     - Per subchannel and rank, high while the rank is in all-bank refresh
   * - ``be_set_refresh_due``
     - in
     - 2 x 8 bits
     - Per subchannel and bank set, asks the block to let the set run empty
       for a same-bank refresh (see Back-end interface)
   * - ``be_set_refresh_busy``
     - in
     - 2 x 8 bits
     - Per subchannel and bank set, high while the set is in same-bank refresh
   * - ``be_set_idle``
     - out
     - 2 x 8 bits
     - Per subchannel and bank set, high while the block has nothing it could
       still send to the set (see Back-end interface)
   * - ``be_idle``
     - in
     - 2 bits
     - The back end holds nothing of the block (see Clock and reset)
   * - ``be_act_valid``, ``be_act``
     - in
     - ``be_act_t`` x2
     - Activation report (rank, bank group, bank, row), one per ACT that the
       back end issues (see Back-end interface)
   * - ``be_ref_valid``, ``be_ref``
     - in
     - ``be_ref_t`` x2
     - Refresh report (kind, rank, bank), one per all-bank refresh, same-bank
       refresh or management operation performed
   * - ``manage_valid``, ``manage``, ``manage_ready``
     - out, out, in
     - ``manage_req_t`` x2
     - Management request (rank and bank of the set, and per bank group a row
       and a row-valid bit)
   * - ``psel`` ... ``pslverr``
     - APB4
     - 12-bit address, 32-bit data
     - Registers
   * - ``irq``
     - out
     - logic
     - Level, any enabled error status bit set
   * - ``admit_evt``
     - out
     - ``admit_evt_t`` x2
     - One admission per subchannel per cycle (see Event ports)
   * - ``pick_evt``
     - out
     - ``pick_evt_t`` x2
     - One pick per subchannel per cycle

AXI ports
---------

Acceptance and limits
~~~~~~~~~~~~~~~~~~~~~

Each AXI port accepts up to 64 read bursts and 64 write bursts outstanding. A
read burst is outstanding from its AR handshake to its last R beat, a write
burst from its AW handshake to its B handshake. IDs are 8 bits and any mix of
IDs may be outstanding. W beats are accepted only for an accepted AW, in AW
order, so a master that drives W before AW waits for AWREADY.

While QUIESCE is set, AW is not accepted, and W beats of accepted writes still
are. AR is not accepted either, except while any of the three ports holds an
accepted AW whose W beats have not all arrived. A master that sends a write's
data only after the data of its own reads (a copy engine) can then finish its
writes, also when its reads and writes use different ports. Such reads use
the address map in force, which cannot change before IDLE.

Bursts and line requests
~~~~~~~~~~~~~~~~~~~~~~~~

A burst is split into line requests of 64 bytes. A line request covers one
unbroken run of beats within one line. INCR bursts are split in address order.
WRAP bursts are split in beat order starting with the critical line, so a WRAP
burst of 128 or more bytes wraps into the lower line after the upper one. A
narrow burst (SIZE below 64 bytes) gives one request per run of consecutive
beats in one line. A narrow WRAP burst whose beats leave the first line and come
back to it therefore requests that line twice, as two separate requests, in
beat order. For example, SIZE 32 bytes, LEN 3 (four beats) at address 0x60
touches line 1 (0x60), line 0 (0x00, 0x20) and line 1 again (0x40), and gives
three requests.

Line requests of one burst are issued in order, one per cycle. The line
address of a request is A[39:6] of its first beat.

A port holds at most 64 read line requests from their split to the release of
their data (the slots of its read order ring). A slot is free again in the
cycle after its own line is released, whatever older lines still wait. Within
that limit, read lines
that wait for admission in one subchannel never hold back the port's read
lines for the other subchannel. Per-ID order is kept by the ring whatever order
the two subchannels admit the lines in.

Read data
~~~~~~~~~

R carries one beat per cycle per port. RDATA on every beat is the whole line
of the beat's line request, so the active byte lanes of a narrow beat are the
lanes of its address within the line. A testbench must check only the active
lanes. RLAST is set on the last beat of the burst. RRESP is per beat: OKAY, or
the error of that beat's line (below).

Read responses of one ID on one port are returned in AR order. Responses of
different IDs can be returned in any order and can interleave, at line request
boundaries only: the beats of one line request are never split by another
burst's beats.

Write strobes
~~~~~~~~~~~~~

A W beat writes only the bytes of its own lanes, whatever WSTRB holds outside
them. The lanes of a beat run from the beat's address to the end of its
SIZE-aligned container within the line. The first beat of an unaligned burst
therefore starts at the burst address, every later beat covers its whole
container, and the beats of a WRAP burst follow the wrap. Within the lanes, a
byte whose strobe is low keeps its old value. For example, a beat of SIZE 8
bytes at address 0x1C writes at most bytes 0x1C to 0x1F of its line, and the
next beat of that INCR burst writes at most bytes 0x20 to 0x27.

Write responses
~~~~~~~~~~~~~~~

A write is posted. The port collects the beats of each write line request,
and the request asks for admission only once all of its beats have arrived.
Its data is written into the write buffer as it is admitted (Ordering). A
burst is accepted when its last line request has been written into the write
buffer, and B is sent after that, before the data reaches DRAM. A burst
some of whose lines are dropped with an error (below) is accepted once its
last beat has been taken and every line not dropped has been written into the
write buffer. B responses of one port are returned in AW order, so also in
per-ID order.

Error responses
~~~~~~~~~~~~~~~

An error response is sent without any memory access for the affected beats.
Each case sets an error status bit and captures the address (register page).

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - FIXED burst; WRAP with LEN+1 not 2, 4, 8 or 16; WRAP address not aligned
       to SIZE; INCR crossing a 4 KB boundary; SIZE above 64 bytes
     - SLVERR on every R beat of the burst, or on B; all W beats of the burst are
       taken and dropped
   * - A line request beyond the programmed capacity (Address map)
     - DECERR on that request's R beats; for a write, the request's beats are
       dropped and B is DECERR (SLVERR wins when both apply)
   * - Exclusive access (AxLOCK)
     - Done as a normal access, answered OKAY (exclusive access is not
       supported)
   * - WLAST on a beat other than beat LEN, or missing on beat LEN
     - Error status bit only; the port follows AWLEN
   * - Back-end return with its error flag
     - SLVERR on every R beat of that line request

Address map
-----------

The map works on the line address L = A[39:6] (34 bits; L bit i is A bit
i + 6). Programmed fields (register page) give an L bit index for the
subchannel bit, the rank bit, the three bank-group bits, the two bank bits and
the six column bits. The row is the remaining 21 L bits in ascending order of
index. The programmed row width ``row_bits`` (at most 18) is the number of row
bits the memory has: a line whose compressed row has a set bit at position
``row_bits`` or above is beyond capacity. The row sent to the back end is the low
18 bits of the compressed value.

Each bank-group bit and bank bit is XORed with the parity of (row AND its
18-bit hash mask). The subchannel bit is never hashed, so the home node can
compute it. The bank index used by the scheduler is {rank, bank group, bank}
after hashing.

A bank set is the unit of a same-bank refresh: one rank and one value of the
two bank bits, with the 8 banks that share them, one in each bank group. Set
s = rank x 4 + bank, after hashing, so each subchannel has 8 sets, and bit s
of ``be_set_refresh_due``, ``be_set_refresh_busy`` and ``be_set_idle`` belongs
to set s of its subchannel.

The reset map is:

===========  ========================  ===========
Field        L bits (A bits)           Hash mask
===========  ========================  ===========
subchannel   0 (6)                     never
column       1 to 6 (7 to 12)          none
bank group   7 to 9 (13 to 15)         0
bank         10, 11 (16, 17)           0
rank         12 (18)                   none
row          13 to 33 (19 to 39)       none
===========  ========================  ===========

With 18 row bits the reset capacity is 2^31 lines (128 GiB). A line address
with any of A[39:37] set is beyond capacity.

Ordering
--------

Each subchannel admits at most one request per cycle. Admission order within a
subchannel is the order of that subchannel's memory: every read returns, for
each byte, the data of the newest write to that byte admitted before the read
in its subchannel, or the memory contents if there is none. The admit event port
shows the order. A line belongs to exactly one subchannel, so this defines the
result of every access.

Requests from one port
~~~~~~~~~~~~~~~~~~~~~~

A port's read line requests to one subchannel are admitted in split order, and
so are its write line requests to one subchannel. Reads and writes of one port
have no order against each other: a master that needs a read to see its own
write waits for B first, as AXI requires. The same holds between ports.

An AXI write line request is admitted with its data, once all of its beats
have arrived, and a coherent write always brings its data. Every admitted line
is written into the write buffer at the edge that ends the cycle after its
admission, so no admitted write waits for data. An AXI write whose W data has
not all arrived is not admitted and has no order against any request of
another source, or against the reads of its own port. Once admitted it is
ordered like every other request, by admission order. The B response is the
first port event that shows a burst admitted.

Where requests meet
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two ports write one line in the same cycle
     - Admission takes them in arbitration order, the second as soon as its
       checks allow (the next cycle, unless the turn at its bank's last place
       holds it, Admission, Arbitration). The
       order is free; the admit events show it, and the line then holds, per
       byte, the data of the one admitted later where it wrote the byte
   * - A read and a write of one line, different ports
     - Order free; the read sees the write exactly when it was admitted after it
   * - A read fully covered by a pending write (default build)
     - The read is served from the write buffer (forwarded, seen on the admit
       event) with the write's data; the result is the same as through DRAM.
       A write that the scheduler may pick in the cycle of the read's
       admission, that was admitted or merged into in the cycle before, or
       that is marked (Scheduling) does not forward, and the read waits for
       it and reads DRAM
   * - A read partly covered by a pending partial write
     - The read waits for the write to reach the back end and reads DRAM; the
       result per byte is as the ordering rule above says
   * - A write to a line whose newest pending request is a complete write
     - Merged into that write (seen on the admit event), unless the target is
       pinned by a forwarded read, admitted or merged into in the cycle
       before, starvation-urgent, marked (a coherent write, or an entry that
       a coherent request has marked, see Scheduling) or one that the
       scheduler may pick in the cycle of the admission; then it takes its
       own entry behind it. A coherent write can merge into an unmarked AXI
       write
   * - An AXI write whose W data has not all arrived, and another request to
       its line
     - Order free. The write is ordered at its admission, after its last
       beat: a request admitted before it does not see its data, and one
       admitted after it does
   * - Reads (or writes) of one port and one AXI ID with AxCACHE[1] = 0
       (non-modifiable), one subchannel
     - Dispatched in admission order. Reads and writes are ordered separately,
       so a non-modifiable read never waits for a write of the same ID. A
       non-modifiable write never merges and is never merged into, and a
       non-modifiable read is never forwarded
   * - A coherent request and an AXI request to one line
     - Order free; the ordering rule applies to the order admitted. The
       pending requests of the line admitted before the coherent request are
       marked and scheduled like coherent requests (Scheduling)
   * - A read return and a forwarded line for one ROB bank in the same cycle
     - The return is written first; the forwarded line waits in its buffer

The back end must perform the commands it receives for one line in the order
it receives them. The block sends commands to one line in admission order.

Admission
---------

An admitted request takes one pool entry of its subchannel (64 per
subchannel), except a merged write, which takes none. A read also takes one ROB
line of its subchannel's half of the ROB (64 lines each).

Classes
~~~~~~~

There are four classes: coherent (C, reads and writes of the coherent port),
AXI real-time read (RT), AXI best-effort read (BE) and AXI write (W). An AXI
read is RT when QoS is built and its ARQOS is at or above the port's programmed
real-time level; otherwise it is BE.

Each class c has a reserve r_c and an exponent k_c in -3..3 (alpha_c = 2^k_c).
The shared part is S = 64 minus the sum of the reserves. With occ_c the
class's entries in the subchannel, u_c = max(0, occ_c - r_c) and F = S minus
the sum of all u_c, a request of class c may be admitted when occ_c < r_c or
u_c < alpha_c x F. The comparison uses shifts only: for k_c of 0 or more it is
u_c < F x 2^k_c, and for negative k_c it is u_c x 2^-k_c < F. A merged write
must meet the same rule although it takes no entry. The register page gives
the reset values and the refusal rules (the coherent reserve is at least 16 in
the default build, and the reserves sum to at most 64). Class occupancy is
readable per subchannel.

The rule is evaluated one cycle ahead. The allowance of cycle t is computed in
cycle t - 1 from the class counts registered at the start of cycle t - 1, with
one entry added to the class admitted in cycle t - 1 (a merged write counts as
an entry here). Entries freed in cycle t - 1 still count. The counts of the
allowance are therefore never below the true counts of cycle t, and because
the rule only becomes harder to meet as any count rises, a class never passes
its reserve or its threshold. An entry freed in cycle t - 1 counts toward the
allowance of cycle t + 1, so admission can refuse a request in the one cycle
after a free that the rule on the true counts would admit.

A checker of this rule evaluates it at every admission on the true class
counts of the admission cycle (entries freed in that cycle still count). It
must not report a refusal as an error.

Coherent credits bound the coherent class, so a coherent request always finds
an entry: a credit returns to the home node only once the last resource of its
request is freed. The allowance lag does not break this, because a request
sent on a returned credit reaches admission at least two cycles after the
free, when the allowance no longer counts the freed entry.

ROB lines and bank cap
~~~~~~~~~~~~~~~~~~~~~~

Each half of the ROB holds 64 lines. In the default build 16 lines of each half
are kept for coherent reads, one for each coherent credit of the subchannel,
and the other 48 are AXI lines. In the min build all 64 are AXI lines. A
coherent read takes its line at admission, and its line never
counts against an AXI port.

Each AXI port p has a reserve ``rob_reserve[p]`` and a cap ``rob_cap[p]``,
both counted per half. The AXI lines not reserved form the shared part
S_rob = (AXI lines) - (sum of the three reserves). With h_p the lines that
port p holds in the half and v_p = max(0, h_p - rob_reserve[p]) its use of the
shared part, an AXI read of port p may take a line of the half when

* h_p < ``rob_cap[p]``, and
* h_p < ``rob_reserve[p]`` or the sum of v_q over the three ports is below
  S_rob.

A line taken by an admission counts from the next cycle. Because a
subchannel admits at most one request per cycle, a port never passes its cap
or the shared part. A line is freed in the cycle in which the ROB hands it to
the R buffer of its port, and it counts as free for admission from the next
cycle. The rule is therefore decided on counts registered at the start of the
admission cycle. The R buffer of a port holds 4 lines over both halves, and a
line keeps its place there until its last R beat has been accepted.

The reset cap of every port is the number of AXI lines of a half (48, or 64
in the min build). The rule never lets a port pass its reserve plus the
shared part, which is at most that number, so whatever legal reserves, the cap
does not bind until you lower it.

A checker cannot see the free, so it applies the rule to a lower bound of
the lines each port holds in the half. A line is surely held from its
admission until its read data has reached the block (its back-end return, or
the pick of the write that serves a forwarded read). Of the lines of a port
whose last R beat has not been accepted, at most 4 are free. The checker must
not report a refusal as an error.

AXI reads and AXI writes share one count per bank. An AXI request is not
admitted while its bank already holds ``bank_queue_max`` (reset 3) AXI entries
of the subchannel, reads and writes together. An entry is counted from its
admission until the cycle after its command is sent, so a bank never holds
more than ``bank_queue_max`` AXI entries. To the cycle, an AXI entry is
counted in an admission cycle t when it was admitted before t and its pick
event (the cycle its command is on ``be_cmd``) is in t or later. A merged write
takes no entry and is not counted. A forwarded read is counted like any other
read until its pick event, although it sends no command. The cap applies to
every AXI head before its lookup, so a write that would merge and a read that
would be forwarded wait for a place like any other. Every counted write has its data and
can be picked, so the count never keeps the reads that a copy engine waits on
out of their bank. The AXI work ahead of a coherent request in one bank is at
most ``bank_queue_max`` entries.

Arbitration
~~~~~~~~~~~

The coherent queue goes first. The AXI heads (each port's read queue for the
subchannel and, when it maps there, its oldest complete write line) are
arbitrated by weighted round robin across ports, and a port alternates between
its read and write heads. A head that cannot be admitted (class, ROB line rule, bank cap, no
free entry) does not take the slot from one that can.

A head is eligible when it passes every check of admission: a free entry, the
class rule, the ROB line rule, the bank cap, the token bucket and the weighted
share below. A full bank hands its last place to the ports in turn, in runs
of up to 16 places per unit of the port's weight (``ADM_WEIGHT``, a weight of 0
counting as 1), so 16 places at the reset weights. The last place of a bank is the place taken while
the bank holds exactly ``bank_queue_max`` - 1 AXI entries (counted as above).
Each bank keeps a last-served port, the AXI port whose head most recently took
its last place, whether that head took an entry, merged or was forwarded, and
a run, the number of times in a row that port has taken it. The port first in
turn is the last-served port while its run is below its limit (16 times its
weight), and otherwise the port after it. After reset a bank has no last-served port and port 0 is first in
turn, and the first port that takes the last place becomes the last-served
port with a run of 1. In a cycle in which eligible heads of two or more
ports target the last place of a bank, only the heads of the first of those
ports in turn, in the order 0, 1, 2 and round again from the port first in
turn, may be admitted in that cycle. The other ports' heads for that bank are
held by the turn. When the last-served port takes the place again its run
grows by one, up to its limit, and when another port takes it that port becomes the
last-served port with a run of 1. With two or more places left no head is
held, and a place taken then changes neither the last-served port nor its
run. A write of ``ADM_WEIGHT`` ends every run: from the second cycle after the
write each bank's run is 0, so its last-served port is first in turn and
starts a new run when it takes the place again. The rule has two consequences:

* While k ports keep eligible heads for a bank, each of them takes its last
  place at least once in every 16 W + 1 times the place is taken, where W is
  the sum of the other k - 1 ports' weights (16(k - 1) + 1 at the reset
  weights).
* A place is never left for a head that another check refuses, because only
  eligible heads take part in the turn.

The runs keep the row hits of sequential streams that meet in one bank. A
turn of one place per port would cut them into alternate row misses.

The weighted share is decided before the turn, so the turn only orders the
ports that the share allows. Because the runs follow the weights, two ports
weighted 3:1 that both stay eligible take a full bank's last place in runs of
48 and 16, three places in four (``bank_share`` measures it).

This bounds the admission of an AXI head H whose bank serves AXI requests
only. Let k be the number of ports, H's own included, that have an eligible
head for the bank in some cycle while H waits, and let H stay eligible in
every cycle in which the bank has a place. Before H is admitted, its bank's
last place is taken at most 16 W times by other ports, with W the sum of their
weights, and at most twice by the other head of H's port. In the cycles in which two or more
places are left, the weighted round robin grants H's port at least once in
each round of the other ports' weights (a weight of 0 counts as 1), so H is
admitted within two such rounds. How long a place takes to free depends on the
scheduler (Scheduling).

A checker of the turn cannot see when a port's ROB line is freed (above), so
it may report a head that was passed over only when that head surely passed
the ROB line rule, judged on every line of its port whose last R beat has not
been accepted. It must not report the other cases as errors.

With QoS, each AXI port has one share account for both subchannels, filled in
proportion to its weight. A port that has used its share is held back while a
port of higher weight has a request waiting and is still under its own share,
even if an admission slot then stays empty. A port has a request waiting only
while one of its heads could be admitted now but for the share. A head refused
by the class rule, the ROB line rule, the bank cap or an empty token bucket,
or one that finds no free entry or ROB line, does not count, and a head held
only by the turn at a bank's last place does count. With equal
weights no port is ever held. Each port also has a token bucket (rate in 1/256 line per cycle and a
burst size, rate 0 turns it off), and a port whose bucket is empty is not
admitted. Every pool entry has a latency timer on a prescaled tick, and an
entry turns urgent when its class's limit is reached (limit 0 turns it off).
The register page gives the fields and the exact bounds.

Scheduling
----------

Each subchannel picks at most one entry per cycle and sends a picked entry's
command to the back end. Picks pass three stages: qualify, tier and select.

An entry is eligible when its predecessor on the same line has been picked,
its non-modifiable order predecessor (if any) has been picked, its data and
the data of every write merged into it have been written into the write buffer
(writes), it is not pinned by a forwarded read, its bank is ready, the mode
allows it, and it is held neither by a due refresh nor by the activation hold
(below). A bank is ready when
the back end's last event for it has counted down its busy cycles, neither its
rank nor its set is refresh-busy, and the subchannel has not picked the bank
in the last ``bank_gap`` cycles. The busy cycles count down in every cycle,
during a refresh too, because an event's busy time already includes what is
left of a refresh it overlaps.

Tiers, highest first: urgent, coherent, row hit, rest. The pick is the oldest
eligible entry (in admission order) of the highest non-empty tier. A forwarded
read needs no bank, is in the row-hit tier and is allowed in either mode.

Coherent marks (default build). A coherent request is marked from its
admission. When a coherent request is admitted, every pending entry of its
line is marked too: the entries of the line's chain and the forwarded reads
that pin a write of the line. An unmarked entry that a marked
entry waits on, its line predecessor or its non-modifiable order predecessor,
is marked one cycle later, so the mark spreads one step per cycle to every
entry that the coherent request waits for. A marked entry is scheduled like a
coherent request. It is in the coherent tier unless it is urgent, and it is
allowed in either mode. A mark lasts until the entry is picked. A marked write
is neither merged into nor forwarded from, so no request admitted after a
coherent request can delay it or the entries it waits for.

Modes. In read mode reads are allowed, and writes too while no read is pending.
In write mode writes are allowed, and reads too while no write is pending.
Urgent and coherent entries are allowed in either mode. Write mode starts when
pending writes plus reads blocked on a pending write reach ``write_high``, when
no read is pending and a write is, or when a write has waited ``mode_timeout``
cycles. It ends after at least ``min_batch`` write picks once pending writes
fall to ``write_low``, when no write can be picked and a read is pending, or
when a read has waited ``mode_timeout`` cycles. Writes that cannot be picked
(data incomplete, blocked, pinned, or held by a due refresh or the activation
hold) count neither toward starting write mode nor toward keeping it, and a
held read does not count as a pending read.

Urgency. When a pick goes to bank b, every older entry of bank b counts one
bypass. At ``starve_threshold`` bypasses an entry turns urgent, and while an
urgent entry of bank b could be picked, non-urgent row hits of bank b are not.
Every entry also counts the cycles it waits while eligible, and turns urgent
at ``wait_limit``, whatever banks the other picks use. An entry held by a due
refresh or by the activation hold counts every cycle in which it would be
eligible but for the holds and the mode, so neither a due level that never
falls nor a mode that bars it can keep it waiting past ``wait_limit`` counted
cycles.
QoS latency timers also make an entry urgent. A starvation-urgent write
refuses new merges and forwards.

The picked command is sent with ``urgent`` set when the pick came from the
urgent tier, and ``last_to_bank`` set when no other entry of the subchannel
waits for that bank.

Due refreshes (both builds). A same-bank refresh needs every bank of its set
closed. While REFRESH_AWARE (register SCH_BANK) is set, the block keeps back
the work of a set whose refresh is due, apart from the row hits it admitted
before and the entries that must not wait, so that the set runs empty and the
back end can refresh it early. An entry is held in cycle c when all of the
following hold:

- REFRESH_AWARE is set, and the hold level of the entry's set (below) was
  high in cycle c - 1.
- The entry is not urgent, not a coherent request, not marked and not a
  forwarded read.
- The entry is not a row hit (its row is not the open row of its bank, as for
  the row-hit tier), or it was admitted while the set was due, or it waits
  for a line or order predecessor that has not been picked, or it is not of
  the current mode's kind (a read in read mode, a write in write mode).

The last two terms keep a row hit that cannot go now from keeping its set
busy. Such a row hit is held like a row miss until it could be picked.

Hold limit. The block holds a set for at most L = SCH_BANK.HOLD_LIMIT
cycles at a time (128 at reset), so that a set that cannot run empty, or a
back end that does not refresh it, costs the set's work at most L cycles per
rise of the level. L should cover the time a full pool takes to send the row
hits of a set admitted before its level rose, about 80 cycles when the back
end returns credits 16 cycles after each command. For each set, n(c) counts
the cycles of the due level: n(c) = n(c - 1) + 1 when
``be_set_refresh_due`` is high in cycle c, and n(c) = 0 when it is low. It
is also 0 from the first cycle of a reset through cycle r + 1, where
``rst_n`` rises in cycle r, because the block's logic leaves reset two cycles
after ``rst_n`` rises. The hold level of the set in cycle c is high when
``be_set_refresh_due`` is high in cycle c and n(c) is at most L. The hold
level therefore follows the due level, except that it falls in cycle L + 1
of the level and stays low until the due level falls, whatever refreshes of
the set come in between. A back end that keeps to the rules for the due level
(Back-end interface, Refresh) never reaches the limit, and with L = 0 no set
is held.

For the hold of cycle c, an entry was admitted while the set was due when the
hold level of its set was high in every cycle from the cycle of its lookup
(the cycle before its admit event) to cycle c - 1. When the hold level falls,
no entry of the set counts as admitted while due any more. A stream of new
row hits therefore cannot keep a due set open, while the row hits admitted
before it turned due still go.

A held entry is not eligible, and the tiers are otherwise unchanged. The hold
acts at qualify, so an entry held in cycle c has no pick event in cycle c + 3,
and entries that the due level holds can still reach the back end in the
first four cycles of the level. A held entry keeps counting its bypasses and
its wait (Urgency), so it turns urgent after at most ``wait_limit`` counted
cycles and is then picked like any urgent entry. Urgent entries, coherent
requests and marked entries are never held by a due refresh, so the starvation bound and the
coherent wait bound below still hold. With REFRESH_AWARE clear no entry is
held, and ``be_set_refresh_due`` changes nothing in the pick. The hold level
is counted whatever REFRESH_AWARE holds, and HOLD_LIMIT is protected like
REFRESH_AWARE.

Activation hold (both builds). While RH_CTRL.ENABLE is set, the block stops
sending work that needs an activation to a bank whose rolling activation count
has reached RAAMMT (Activation tracking, Counts). With raa_b(c) the count of
bank b in cycle c, an entry of bank b is held by the activation hold in cycle
c when all of the following hold:

- ENABLE is set in cycle c - 2 and raa_b(c - 2) is at least RAAMMT.
- The entry is not a row hit (its row is not the open row of its bank, as for
  the row-hit tier) and not a forwarded read.

Urgent entries, coherent requests and marked entries are held too, because
RAAMMT stands for a limit of the DRAM. Row hits and forwarded reads of a held
bank go on. The count of cycle c includes the reports of cycles up to c - 2,
so an activation report in cycle t that brings the count to RAAMMT holds the
bank from cycle t + 4, and a management report in cycle t that brings it
below RAAMMT releases the bank from cycle t + 4. The hold acts at qualify, so
an entry held in cycle c has no pick event in cycle c + 3.

An entry held by the activation hold is treated as a due-held entry is. It is
not eligible, it keeps counting its bypasses and its wait (Urgency), a held
write counts as not pickable in the mode unit and a held read does not count
as a pending read (Modes), and it counts as held for ``be_set_idle``
(Back-end interface, Refresh). A held entry that turns urgent stays held
until the count of its bank falls below RAAMMT. An entry can be held by a
due refresh and by the activation hold at once.

Activation margin. Activations already under way when the hold acts still
reach the bank. Let the ACT that brings raa_b to RAAMMT be issued in cycle a
and reported in cycle t, where t - a is at most ActReportDelay = 4 (Back-end
interface, Activation reports). Until a management report lowers the count,
bank b can still take ACTs for the following:

- ACTs issued in cycles a + 1 to t, at most 4, because a subchannel issues at
  most one ACT per cycle.
- Commands that hold a back-end credit at the end of cycle t and have not had
  their ACT, at most ``be_credits`` = 16.
- Commands selected in cycles t + 1 to t + 5, at most 5. Their entries
  qualified in cycles up to t + 3, before the hold of cycle t + 4.

That makes 4 + 16 + 5 = 25 activations beyond RAAMMT. Every entry of the
bank that qualifies from cycle t + 4 until the count falls below RAAMMT is a
row hit or a forwarded read. A forwarded read sends no command, and a row hit
needs no ACT when the bank still has the row open that the back end's last
bank event named. A row hit needs an ACT of its own only when the back end
has opened another row of the bank, or closed it, after that event. The row
hits sent after the hold acts therefore add H activations, where H is the
number of them that the back end performs while another row of the bank is
open or the bank is closed. H is zero
when the back end's bank events are current for the bank at the time it
performs each such row hit.

Program RAAMMT at least 25 + H below the activation limit of the DRAM (its
own RAAMMT), where H is the bound that your back end gives. Once IDLE has risen
after ENABLE was set (Quiesce and IDLE), the bound on the back end's response
time in Coherent wait keeps a bank under the requirements' saturated case from
reaching RAAMMT at all.

Coherent wait
~~~~~~~~~~~~~

A coherent request is picked within 256 cycles of its admission when the
following hold in its subchannel:

- At most Q = 4 coherent requests wait for any one bank.
- No entry that the request waits for through its line waits on a
  non-modifiable order predecessor of another bank.
- The refresh operations that overlap the wait are either one all-bank
  refresh of the bank's rank and nothing else, or at most two operations of
  the bank's set, same-bank refreshes and management operations together.
  This holds when the back end keeps to the spacing of Back-end interface,
  Management requests.
- The count of the request's bank stays below RAAMMT through the wait, so the
  activation hold holds nothing ahead of the request. The back end's response
  time ensures this in the case below when RAAIMT and RAAMMT keep their reset
  values and IDLE has risen since ENABLE was last set (Management requests and
  the saturated case, below). From the setting of ENABLE until IDLE rises,
  banks are held (Activation tracking, Counts) and the bound does not apply.
- ``bank_queue_max`` is at most 3, ``wait_limit`` is at least 256 and the QoS
  latency limits are off (all three hold at reset).

This covers a bank that the AXI ports keep saturated with reads, writes or
both, while the home node keeps 16 reads outstanding per subchannel, 4 of them
to other rows of that bank and 12 to other banks. An AXI master that holds
back W data holds back only its own writes, which are not admitted until their
data has arrived, so it cannot lengthen the wait. The bound is worked out for
a request C to the saturated bank b, with the bank timing of the test plan's
back-end model. There, a command holds its bank against the next pick for
t_miss = 16 cycles on a row miss (the busy time of 4 cycles, the row-miss time
of 8, and 4 cycles from the pick through the command and the bank event until
the bank counter is clear). An all-bank refresh holds the rank for t_RFC =
120 cycles, and a same-bank refresh holds the set for t_RFCsb = 47 cycles
(about 130 ns), as does a management operation of a set (t_RFM = 47). A
command picked just before a refresh starts when it ends.

Only these entries of bank b can be picked before C:

- The command in progress when C is admitted. It can be an AXI entry or a
  coherent request that no longer waits, so it is not one of the Q.
- The older coherent requests that wait for bank b, at most Q - 1 of them,
  because the coherent tier is picked oldest first.
- The AXI entries of bank b admitted before C, at most ``bank_queue_max`` of
  them, reads and writes together. Each of them can already be urgent, and
  the urgent tier is above the coherent tier in either mode. The AXI entries
  of C's line are among them. They are marked at C's admission, so they are
  picked ahead of C in the coherent tier rather than waiting for urgency.

C and the entries it waits for are marked, so no later request can pin them
with a forward or hold them with a merge. A due refresh holds none of them,
and none of the entries above, because each is urgent, coherent or marked.
The activation hold holds none of them either, because bank b stays below
RAAMMT.

Non-urgent, unmarked AXI entries never go ahead of C, because the coherent
tier is above the row-hit and rest tiers and C is eligible whenever its bank
is ready and the entries of its line ahead of it have been picked. An AXI
entry admitted after C can go ahead of C only by turning urgent, and it
cannot do so in time. It would need ``wait_limit`` counted cycles of waiting,
or ``starve_threshold`` bypasses by picks of younger entries of its bank, and
every entry picked from the bank before C is older than C. It is never marked
on C's account, because it is not ahead of C on C's line.

Every command ahead of C is counted as a row miss. The coherent requests to
other rows can be picked between the AXI entries in any order, the AXI entries
can use several rows, and a refresh closes the open row, because DDR5 refreshes
a rank or a set with its banks precharged. Note that the test plan's back-end
model keeps the row open through a refresh, so the command after it can be a
row hit there. The bound does not rely on this.

Outside bank b, each older coherent request or marked entry of another bank
can take one cycle in which C could have been picked. The subchannel has 16
coherent credits, so at most 16 - Q such coherent requests are outstanding.
In this case the other banks hold no AXI entry, so none is marked and none is
urgent.

.. list-table::
   :header-rows: 1

   * - Cause
     - All-bank refresh, cycles
     - Same-bank refresh, cycles
   * - The command in progress on bank b when C is admitted
     - t_miss = 16
     - t_miss = 16
   * - Refresh and management
     - One refresh, t_RFC = 120
     - Two refreshes or management operations of the set, 2 x 47 = 94
   * - The older coherent requests to bank b, each a row miss
     - (Q - 1) x t_miss = 48
     - (Q - 1) x t_miss = 48
   * - The AXI entries of bank b admitted before C, each urgent or marked and
       a row miss (A = ``bank_queue_max`` = 3, reads and writes together)
     - A x t_miss = 48
     - A x t_miss = 48
   * - Picks of older coherent requests to other banks, one cycle each
     - 16 - Q = 12
     - 16 - Q = 12
   * - Total
     - 244
     - 218

In general the bound is R + (Q + A) x t_miss + 16 - Q + M cycles, with R the
refresh time that overlaps the wait, A the AXI entries of bank b admitted
before C and M the marked or urgent entries of other banks picked while C
waits. R is the sum of the times of the refresh operations that overlap the
wait: t_RFC for an all-bank refresh of the rank, t_RFCsb for a same-bank
refresh of the set and t_RFM for a management operation of the set. With
Q = 4, A = 3 and M = 0 the other terms come to 7 x 16 + 12 = 124 cycles, so R
may be at most 256 - 124 = 132 cycles. One all-bank refresh (120) fits, and so
do two operations of the set (94), but neither an all-bank refresh with a
management operation (167) nor three operations of the set (141):

==============================================  ==================
Refresh operations in the wait                  Bound, cycles
==============================================  ==================
1 operation of the set                          47 + 124 = 171
2 operations of the set                         94 + 124 = 218
3 operations of the set                         141 + 124 = 265
1 all-bank refresh                              120 + 124 = 244
1 all-bank refresh and 1 management operation   167 + 124 = 291
==============================================  ==================

A back end that postpones refreshes, or that holds a management request while
it refreshes, must therefore space the operations of a set as Back-end
interface, Management requests, says. The reset value of
``bank_queue_max`` (3) is the largest that meets the target with all-bank
refresh, because a cap of 4 gives 260 cycles and a cap of 16 gives 452. With
two same-bank refreshes a cap of 5 gives 250 cycles. You can raise the cap
where the coherent bound is not needed. Note that the bound grows by Q + A
cycles for each cycle added to t_miss, so a change in the pick pipeline or the
back-end timing needs it worked again. An entry ahead of C that waits on a
non-modifiable order predecessor in another bank adds that bank's service
time, up to t_miss for each such step, which is why the second condition is
there.

Management requests and the saturated case. Every command to bank b is at
worst a row miss, which holds the bank for t_miss = 16 cycles, so the bank
takes at most one activation per 16 cycles. The coherent reads to other rows
each open a row, and the AXI row hit picked after one of them opens the AXI
row again, so at most 88 activations fall into one t_REFI of 1,404 cycles.
When IDLE has risen after ENABLE was set, every count is below RAAIMT and no
request is pending or taken. Let the count reach RAAIMT (64 at reset) in
report cycle t, so that the set is pending from cycle t + 3. At most 7 other sets are taken before it, and the
back end takes each offer within 8 cycles, so its request is taken within
8 x (8 + 1) = 72 cycles after that. The back end reports the operation within
768 cycles of the take (Back-end interface, Management requests). The report
therefore comes within W = 3 + 72 + 768 = 843 cycles of cycle t, and the bank
takes at most ceil(843 / 16) = 53 activations in that time. The report
subtracts RAAIMT, which is more than 53, so the count at which the set next
turns pending is no higher than the last, and the count never exceeds
RAAIMT + 53 = 117. That is below RAAMMT (192) whatever the refreshes
subtract. In general no bank of the saturated case reaches RAAMMT while
ceil(W / t_miss) is at most RAAIMT and RAAIMT + ceil(W / t_miss) is below
RAAMMT.

The bound does not hold when more coherent requests wait for one bank. With
all 16 coherent requests of a subchannel on other rows of one bank, the 15
ahead of the last one need about 12 cycles of bank time each (busy and
row-miss time), and together with one all-bank refresh that is 300 cycles, or
274 with two same-bank refreshes of the set, above the target for any
scheduler.

Activation tracking
-------------------

DDR5 protects rows from repeated activation with refresh management. A
management operation (RFM) refreshes extra rows of a bank set once its banks
have taken a number of activations, and a directed RFM (DRFM) refreshes the
neighbours of rows that the controller names. The back end issues the
activations, so it reports each ACT and each refresh operation to the block
(Back-end interface, Activation reports). For every bank the block keeps a
rolling activation count (RAA), asks the back end for a management operation
of a set once a bank of the set reaches RAAIMT, names the rows of each bank
that were activated most, and holds the row misses of a bank whose count has
reached RAAMMT (Scheduling, Activation hold). A bank set is one rank and one
bank index, with its 8 banks in the 8 bank groups (Address map), so a
subchannel has 8 sets of 8 banks. The fields are in RH_CTRL, RH_RAA and RH_DEC
(register map). Both builds have the feature, and it is off after reset.

Counts
~~~~~~

Counts change only while RH_CTRL.ENABLE is set, and a report of cycle t
counts only when ENABLE is set in cycle t. The clock edge at which a write
sets ENABLE (from 0) loads every count with 1,023, the largest count, empties
every tracker entry and clears every pending adjustment. Every request state
is NONE then (Management requests). The block cannot know how many
activations the DRAM holds. After a reset of the block alone a bank can be
at up to RAAMMT + 25 + H (Scheduling, Activation margin), and after a period
with ENABLE clear at any count, so the block starts from the largest.

Every set therefore needs management from the first cycle with ENABLE set,
and every bank is held from the third cycle after the edge (Scheduling,
Activation hold) until management brings its count below RAAMMT. A set needs
management until every bank of it is below RAAIMT. Each operation subtracts
RAAIMT, so with the reset values a set needs 15 operations (1,023 - 15 x 64 =
63), fewer when refreshes come in between, and one more when its banks take
activations meanwhile from commands that the back end still held. ENABLE is
protected and is set only under QUIESCE with IDLE, and IDLE stays low until
every set is done (Quiesce and IDLE). Set ENABLE as the last protected write,
and poll IDLE again before you clear QUIESCE.

A report on ``be_act`` or ``be_ref`` in cycle t is registered at the end of
cycle t, and the counts of cycle t + 2 include it. With raa_b(c) the count of
bank b in cycle c, the count changes at every edge by

raa_b(c + 1) = max(0, min(1023, raa_b(c) + act - dec))

where act is 1 when the report of cycle c - 1 is an ACT of bank b, and dec is
REF_DEC for a RefAllBank report of b's rank or a RefSameBank report of b's
set, RAAIMT for an accepted RefManage report of b's set, and 0 otherwise (all
for reports of cycle c - 1). A subchannel takes at most one ACT report and
one refresh report per cycle, so a bank can gain one and lose one decrement
in the same edge.

Management requests
~~~~~~~~~~~~~~~~~~~

A set needs management in cycle c when any of its banks has raa_b(c) at
least RAAIMT. Each set has a request state, NONE, PENDING or TAKEN, which
changes at the end of a cycle:

- NONE to PENDING at the end of cycle c when ENABLE is set and the set needs
  management in cycle c.
- PENDING to TAKEN at the end of the cycle in which the set's request is
  offered and ``manage_ready`` is high (the take).
- TAKEN to NONE at the end of cycle t + 1 for a RefManage report of the set
  in cycle t. The report is accepted when ENABLE is set in cycle t and the
  set is TAKEN in cycle t + 1.
- Any state to NONE at the end of every cycle in which ENABLE is clear. This
  wins over the changes above, so no state leaves NONE while ENABLE is clear.

A set stays PENDING until it is taken, even when refreshes bring its counts
below RAAIMT first. A set therefore has at most one request taken and not
yet reported.

A report of cycle t is ignored when ENABLE is clear in cycle t or the
subchannel is not open in cycle t, that is, when the block has not seen
``be_idle`` high for it in a cycle after reset and before t (Clock and
reset). It then changes nothing and sets no error. Otherwise a RefManage
report whose set is not TAKEN in cycle t + 1 is not accepted. It changes no
count and no tracker state, and it sets ERR_STATUS.MANAGE at the edge that
ends cycle t + 2, so a read whose access phase begins in cycle t + 3 or later
sees the bit, and ``irq`` follows in cycle t + 3 when the bit is enabled.

Clearing ENABLE drops every request. Let the write that clears it take effect
at the edge that ends cycle w, so that ENABLE reads clear from cycle w + 1.
Every state is NONE from cycle w + 2, and ``manage_valid`` is low from cycle
w + 1. The write was accepted with IDLE high in its first access cycle, w - 1,
so no set was PENDING or needed management then. A set can still turn
PENDING at the edge that ends cycle w, from an ACT that the back end reports
late for a command it still held, but it is NONE again from w + 2 and is never
offered.

The block offers one request at a time per subchannel, from an offer
register. The offer register loads at the end of a cycle in which no offer
is valid or the offer is taken, with the first PENDING set of that cycle in
round-robin order. With a take in that cycle the search starts at the set
after the one taken, which is left out, and without a take it starts at the
set after the last set taken. After a take in cycle c the next offer is
therefore valid from cycle c + 1 when a set other than the one taken is
PENDING in cycle c. A set that turns PENDING at the end of cycle c while
nothing is offered is offered from cycle c + 2. An ACT report in cycle t that
brings a bank to RAAIMT makes its set PENDING from cycle t + 3 and offered
from cycle t + 4 at the earliest. At the end of every cycle in which ENABLE
is clear the offer register is emptied instead. After reset the last set
taken is set 7, so set 0 comes first, and the last set taken is kept while
ENABLE is clear. ``manage_valid`` and ``manage`` stay unchanged while the
offer is valid and not taken, as long as ENABLE is set.

Because each search starts after the set just taken, every other PENDING set
is offered before a set is offered twice. A set that is PENDING is offered
after at most 7 takes of other sets, each other set at most once, and its
offer is valid in the cycle after the last of those takes. With a back end
that takes each offer within T cycles, a set is taken within 8 x (T + 1)
cycles of turning PENDING.

The request names the set (``manage.rank``, ``manage.bank``) and, for each
bank group g, an aggressor row ``manage.row[g]`` of bank (rank, g, bank) with
its valid bit ``manage.row_valid[g]`` (Aggressor rows).

Aggressor rows
~~~~~~~~~~~~~~

Each bank has a tracker of N = 8 entries (``tracker_entries`` of the
configuration), each a valid bit, a row and a 10-bit count. Setting ENABLE
empties every entry. The lowest count of a bank is the lowest count over its
N entries, 0 when any entry is invalid, and the highest entry is the valid
entry with the highest count, the lowest index on ties.

Every ACT report of the bank, while ENABLE is set, updates its tracker in
report order, as follows:

1. A pending adjustment (below) is applied first. The lowest count is
   subtracted from the count of every valid entry, and then, when the
   adjustment names a row and a valid entry still holds it, that entry's
   count is set to 0.
2. When a valid entry holds the row, its count grows by one, up to 1,023.
3. Otherwise the entry with the lowest count (an invalid entry counts 0, the
   lowest index on ties) is replaced by the row, with a count one above the
   lowest count, up to 1,023.

The tracker state of cycle c (highest entry and lowest count of each bank)
includes every ACT reported up to cycle c - TrackerDelay, where TrackerDelay
is 4.

Naming. When the offer register loads set s at the end of cycle c, each bank
of s names its highest row, with ``row_valid`` set, when all of the following
hold in cycle c. Otherwise its ``row_valid`` is clear and its row carries
no meaning.

- RH_CTRL.NAME_ENABLE is set.
- The bank has a valid entry and no adjustment pending.
- The highest count less the lowest count is at least ROW_MIN.

Adjustment. When a RefManage report of set s in cycle t is accepted, each
bank of s gets an adjustment pending, with the row that the bank named in
the request taken, if it named one. The adjustment is applied by the bank's
next ACT report, in cycle t or later, before that ACT's own update. The
adjustment of bank b is pending in cycle c when t + 2 is at most c and bank b
has no ACT report in cycles t to c - 4, so the bank names no row until its
adjustment is in the tracker state. A bank with an adjustment pending named
no row in a later request of its set, so a second accepted report before the
bank's next ACT leaves the pending adjustment as it is.

Tracker guarantee
~~~~~~~~~~~~~~~~~

The tracker counts in the manner of space saving: a row that stays in the
tracker is never undercounted, and a row that has left it was activated no
more often than the lowest count. Each adjustment takes the lowest count off
every row. For a bank b and a row r, let

- n_r be the number of ACT reports of row r in bank b since the later of the
  setting of ENABLE and the last adjustment of b that set an entry of r to 0
  (the ACT that applies an adjustment counts after it),
- S_r be the sum of the lowest counts that the adjustments of b applied after
  that point have subtracted, and
- est(r) be the count of r's entry when a valid entry of b holds r, and the
  lowest count of b otherwise.

Then n_r - S_r <= est(r) holds for every row r of every bank after every
update, as long as no tracker count of the bank (the count of an entry) has
reached 1,023 since ENABLE was set. The activation counts, which start at
1,023, play no part here. Tracker counts saturate and never wrap. The state
after the update of the ACT reports up to cycle c is the tracker state of
cycle c + 4.

A row is named only as its bank's highest entry, and only when its count
leads the bank's lowest count by at least ROW_MIN. A bank that names no row
for that reason has n_r - S_r at most the lowest count plus ROW_MIN - 1 for
every row. The counts of the examples below stay small, because each
management operation takes the lowest count off:

- One row hammered (single-sided). The row leads by ROW_MIN after ROW_MIN
  activations and is named in every request whose offer is loaded while the
  bank has no adjustment pending. An offer loaded while the adjustment is
  pending names no row. That happens when the report of cycle t leaves the
  set needing management, so that it turns PENDING again and can be offered
  from cycle t + 4, before the bank's next ACT has reached the tracker state.
- Two rows hammered in turn (double-sided). Each request names the one
  leading, whose count is then set to 0, so the two are named in turn (with
  the same exception).
- Nine, or sixteen, rows activated in a fixed cycle. Every ACT misses and
  replaces the entry with the lowest count, the counts of the bank stay
  within 1 of each other and no row leads by ROW_MIN, so the bank gets plain
  RFMs. Every n_r - S_r stays at most the lowest count plus 1.

The tracker does not guarantee the following:

- That every row activated often is ever named. A bank that spreads its
  activations evenly over more rows than it has entries never names a row
  and gets plain RFMs, which is the intended outcome.
- That a named row was activated ROW_MIN times more than any other. A count
  can overstate its row by the lowest count at which the row entered.
- Anything for a bank once one of its tracker counts has reached 1,023.
  Tracker counts stay small while the bank's set gets management operations.
  A set whose activation counts refreshes keep below RAAIMT gets none, and
  then its tracker counts grow until ENABLE is set again (a single row
  saturates after 1,023 activations).

Back-end interface
------------------

One interface per subchannel.

Commands. ``be_cmd_valid`` is high for one cycle per command, and the back end
must take it. The block spends one credit per command and holds at most
``be_credits`` (16) credits per subchannel; the back end returns one credit per
``be_cmd_credit`` pulse when it has room again. A write carries its line data
and byte mask (a byte with its mask bit low must not be written). A read carries
its tag, the ROB line (bit 6 is the subchannel).

Returns. The back end returns every read exactly once with ``be_ret_valid``,
its tag, data and error flag, in any order, in any cycle, one per subchannel per
cycle. The block always accepts it. Commands to one line must be performed in
the order received: a read sees every write to its line received before it.

Status. The back end reports a bank event whenever it changes a bank's state:
the bank, whether a row is open and which, and the cycles until the bank can
take another command. Events steer the row-hit tier only; a wrong or late
event can cost performance, never correctness.

Refresh. The back end can refresh a whole rank or one bank set of a rank at a
time, and may use either kind. ``be_refresh_busy`` is high for a rank while it
is in all-bank refresh, and ``be_set_refresh_busy`` is high for a set while it
is in same-bank refresh. The block registers both levels and stops qualifying
the banks of the rank or set from the cycle after the level rises through the
cycle in which it falls. Commands already in the pick pipeline still go out.
When a level is high in cycles R to F - 1 and low in cycle F, a command to
its rank or set can be on ``be_cmd`` in cycles R to R + 3, none is in cycles
R + 4 to F + 3, and commands can follow again from cycle F + 4. The back end
must therefore accept a command to a rank or set in the first four cycles of
its refresh level, and perform it after the refresh.

``be_set_refresh_due`` asks the block to let a set run empty. It does not
forbid commands to the set. With REFRESH_AWARE set, the block holds the
entries of a due set that it need not send now (Scheduling, Due refreshes), so
that the set runs empty. The block cannot tell why a level is high, so a level
kept high while no refresh of the set can start holds the set's work for
nothing, for up to HOLD_LIMIT cycles after each rise of the level
(Scheduling, Due refreshes, Hold limit). Drive the level by these rules:

- Raise it for a set only while you owe the set a same-bank refresh, or hold
  a management request of the set that you have taken, and would start the
  operation as soon as the set reads idle on ``be_set_idle`` and its banks
  have finished their commands.
- Keep it low while the set is in refresh or management, and while an
  operation of the set would break the spacing that the coherent wait bound
  asks for (Management requests, below). A set that has not been refreshed
  meets the spacing. A back end that owes a set several refreshes therefore lowers the
  level as a refresh starts and raises it again when it could start the next,
  and where that leaves a gap the set's work runs in it.
- If no refresh of the set has started by cycle R + L - 1, where the level
  rose in cycle R and L is HOLD_LIMIT, lower the level in cycle R + L and keep
  it low for a back-off of your choice before raising it again. The hold
  level of the set is low from cycle R + L anyway. The set may
  never run empty: coherent requests and urgent entries are not held, and a
  stream of coherent reads to one bank of the set keeps it busy, so only a
  refresh at the deadline will come.
- You may keep the level high through a gap shorter than about 5 cycles, such
  as the spacing between refreshes of different sets of one rank. Each fall of
  the level ends the state of admitted while due (Scheduling, Due refreshes)
  and restarts the set's drain.

``be_set_idle`` tells the back end which sets it can refresh without delaying
the block. It is high for a set while no request to the set is being looked up
and no entry of the set could still be picked, apart from entries held by a
due refresh or by the activation hold. Exactly, ``be_set_idle`` of set s is high in cycle t when both of
the following hold:

- No request to set s is looked up in cycle t or t - 1, that is, no admit event
  of the set comes in cycle t or t + 1. A merged write and a forwarded read
  count here.
- No entry of set s counts in cycle t - 1. An entry counts in every cycle from
  its allocation (the cycle of its admit event) to its select cycle (the cycle
  before its pick event), unless it is held, by a due refresh or by the
  activation hold, in that cycle and in each of the two cycles before it, or
  it is a forwarded read. Cycles before the
  allocation count as not held.

It follows that ``be_set_idle`` is low in the cycle of a lookup to the set and
in the cycle after it, and for a request that takes an entry and is not
forwarded in the two cycles after that too. It is also low in every cycle
from two cycles before a command to the set is on ``be_cmd`` through the
cycle of that command. Without further lookups, a set whose remaining entries
are all held reads idle from the third cycle after the last of them became
held or from the cycle after the last command of its other entries, whichever
is later. With REFRESH_AWARE and RH_CTRL.ENABLE clear nothing is held, so
``be_set_idle`` is high only while the block has nothing at all to send to the set. It is a hint. The
block does not depend on the back end's use of it, and the allowance above
applies whenever a refresh starts.

``be_set_idle`` drops in the cycle of the lookup itself, so it is formed from
admission's decision of that cycle and leaves the block late in the cycle.
The back end must sample it in a flop at the edge, with no logic in front, and
act on the flop. A back end that samples it one cycle later loses nothing of
correctness: a command for a request looked up in cycle L reaches ``be_cmd``
in cycle L + 4 at the earliest, inside the allowance of a refresh that starts
in cycle L + 1.

Refresh deadlines. A back end that postpones a refresh until the set is idle
must still refresh the set by its deadline, whatever the set holds then. It
raises ``be_set_refresh_busy`` as for any other refresh. The block sends the
commands already in the pick pipeline within the allowance above and then
nothing to the set until the refresh is over. Held entries stay in the pool,
with their data and their order, and every other entry of the set waits for
its bank as it would for a long bank event. No request is lost or reordered.
While a set stays due, for as long as the back end keeps the level high,
the block holds the set's work for the first HOLD_LIMIT cycles of the level
and not after them (Scheduling, Due refreshes, Hold limit). Held entries also
keep counting toward ``wait_limit`` (Scheduling, Urgency), turn urgent and are
picked in either mode.

Activation reports. The back end reports every ACT that it issues with
``be_act_valid`` and ``be_act`` (rank, bank group, bank and row), at most one
per subchannel per cycle, in the cycle of the ACT or at most ActReportDelay
= 4 cycles after it. A subchannel issues at most one ACT per cycle at 5,760
MT/s, so one report per cycle suffices. The activation margin (Scheduling,
Activation hold) counts on two more rules. The back end issues at most one
ACT for each command of the block and none of its own, and it keeps a
command's credit until it has issued the command's ACT, or has performed the
command without one. A back end that returns credits earlier, or activates a
bank for other reasons, adds those activations to the margin.

Refresh reports. The back end reports every refresh operation it performs,
one report per operation on ``be_ref_valid`` and ``be_ref``, at most one per
subchannel per cycle:

===========  ==========================================  ===================
Kind         Operation                                   Fields used
===========  ==========================================  ===================
RefAllBank   All-bank refresh of a rank                  rank (bank ignored)
RefSameBank  Same-bank refresh of a set                  rank, bank
RefManage    Management operation of a set, for the      rank, bank
             request that the back end took
===========  ==========================================  ===================

A report comes in the cycle in which its operation starts or later, and no
later than the last cycle of the operation's refresh level. While it
performs a management operation of a set, the back end raises
``be_set_refresh_busy`` of the set, as for a same-bank refresh, and the
allowance of four cycles above applies. The levels steer scheduling and the
reports drive only the counts, because a level cannot tell a refresh from a
management operation.

Management requests. The block offers a request with ``manage_valid`` and
``manage`` and keeps both unchanged until the back end takes it, with
``manage_ready`` high in a cycle in which ``manage_valid`` is high. The back
end may hold ``manage_ready`` high while nothing is offered. For each request
it takes, it performs one management operation of the set, an RFM when no
``row_valid`` bit is set and a DRFM of the named rows otherwise, and reports
it with RefManage. The back end must keep to the following, which the
activation hold and the coherent wait bound count on (Scheduling, Coherent
wait):

- It takes a request first offered in cycle o in cycle o + 8 at the latest.
- It reports the operation of a request taken in cycle k in cycle k + 768
  at the latest.
- The refresh operations of one set are spaced so that no coherent wait
  meets more than the refresh allowance. The all-bank refresh period of a
  rank is at least 256 + t_RFC cycles. No same-bank refresh or management
  operation of a set starts within 256 cycles after the end of an all-bank
  refresh of its rank, and no all-bank refresh of a rank starts within 256
  cycles after the end of a same-bank refresh or management operation of one
  of its sets. The third of any three consecutive same-bank refreshes and
  management operations of one set starts at least 256 cycles after the
  first ends, which is 303 cycles after the first starts with the test plan's
  timing.

The spacing can delay a management operation by up to 256 + t_RFM + t_RFC
+ 256 = 679 cycles around an all-bank refresh, which fits in the 768 cycles
together with the operation itself (47). A DDR5 back end may also postpone
an all-bank refresh to make room.

Reports and requests across a reset. A reset of the block alone clears every
count and request state and clears ENABLE, while the back end and the DRAM
keep theirs. The block ignores every report on ``be_act`` and ``be_ref`` of a
subchannel until the subchannel opens (Clock and reset), so a RefManage report
of a request taken before the reset raises no error then. The back end must
perform and report, or drop, every management request it took before it
raises ``be_idle``, as it does for commands. A RefManage report after the
subchannel opens, with ENABLE set, that finds no request taken sets
ERR_STATUS.MANAGE. ``manage_valid`` is low in reset and from the first cycle
in which ENABLE reads clear. Counting starts when firmware sets ENABLE, at
1,023 (Activation tracking, Counts), so set it in the first quiesce after
reset, before the masters send traffic, and poll IDLE before you clear
QUIESCE.

Coherent port
-------------

(Default build.) The home node sends ReadLine, WriteFull and WritePartial
requests with an 8-bit tag that is unique among its outstanding requests. Each
request needs a credit of the subchannel its line maps to. The block grants 16
credits per subchannel after it opens, one pulse per cycle per subchannel. The
block never refuses or retries a request that arrives with a credit; it is taken
in its cycle. A request arriving without a credit for its subchannel is
dropped and sets a protocol error bit.

A write carries its data (WriteFull, all 64 bytes) or data and byte mask
(WritePartial) and is acknowledged with WriteAck once admitted. A read is
answered with ReadData and the line. Responses are sent in any order, by tag,
one per cycle. A request beyond the capacity is answered at once (ReadData with
zero data and the error flag, or WriteAck with the error flag) without memory
access.

Read data goes ahead of the other responses, and error answers to reads go
ahead of acknowledgements. The WriteAcks of the two subchannels and the
WriteAcks with the error flag take turns, each group in its own arrival order.
To bound the wait of a WriteAck, one timer counts the cycles in which WriteAcks
are owed and none is sent, and starts again from 0 whenever a WriteAck is sent
or none is owed. When it reaches 8, the block holds back the ReadData stream
for one cycle and sends a WriteAck. So at most one cycle in every 9 is held back, however many WriteAcks
are owed. A WriteAck is owed from the cycle of its write's admit event (or, for
a write beyond capacity, from the cycle after the request arrives) until it
is sent. The bound is:

- In any cycle t in which a WriteAck is owed, one of the cycles t + 1 to
  t + 11 carries a WriteAck on ``coh_rsp``.

This holds however much read data is waiting, so a stream of ReadData on every
cycle slows acknowledgements to one in 11 cycles at worst and never stops them.

Coherent read data is sent in the order in which it reaches the ROB, whatever
its subchannel, and lines that reach the ROB in one cycle go in subchannel
order. A line reaches the ROB in the cycle of its back-end return on
``be_ret``, or, for a forwarded read, in the cycle its data enters the forward
buffer from the write buffer. Lines that reach the ROB in one cycle go in the
order subchannel 0's return, subchannel 0's forwarded line, subchannel 1's
return, subchannel 1's forwarded line. At most 32
coherent reads are outstanding, so at most 31 lines are ahead of any line, and
the only cycles in which no line is sent while lines wait are the cycles held
back for a WriteAck, at most one in every 9. The bound is:

- A coherent read whose line reaches the ROB in cycle t has its ReadData on
  ``coh_rsp`` in one of the cycles t + 1 to t + 40.

The cycle in which a forwarded line reaches the ROB is shown by no port, so a
checker applies the order and the bound to lines with a back-end return only.
A forwarded line can go ahead of them, and counts among the 31.

A credit returns to the home node when the last resource of its request is
freed: for a write once it has been dispatched (or merged) and its WriteAck has
been sent, for a read when its data is sent. The rule holds for each request on
its own. A write's credit never comes back while that write is undispatched or
its WriteAck unsent, whatever other writes of the subchannel have done, so the
home node never has more than 16 requests per subchannel outstanding. A request
beyond the capacity takes no entry, and its credit returns when its error
response is sent (for a write, the WriteAck with the error flag).

A tag is free again once its request has been answered, and the home node can
reuse it in the next cycle. A write acknowledged before its dispatch keeps its
credit until that dispatch, even after its tag has been reused.

Several credits of one subchannel can fall due in one cycle, for example a
read's data, a dispatch and a WriteAck. The block counts them and grants them
one pulse per cycle per subchannel, so a grant can trail the freeing of its
request's resources by a few cycles.

A request is registered on arrival and reaches its subchannel's queue in the
next cycle. While QUIESCE is set the block raises ``coh_quiesce_req``, keeps the
credits that come back, and the home node stops sending and returns its unused
credits on ``coh_credit_return``. A grant can still arrive in the first cycle
in which ``coh_quiesce_req`` is high; the home node returns it like any other
unused credit. When QUIESCE clears, the block grants them all
again.

Event ports
-----------

One admit event and one pick event per subchannel, each valid for one cycle.
They are for the testbench and for performance counters.

``admit_evt`` is valid in the cycle after admission. Its fields: the entry, the
class, the source (0 to 2 for AXI ports, 3 for the coherent port), the line
address, write, merged (no entry taken; ``target`` is the merge target),
forwarded (``target`` is the write that serves the read), the ROB tag of a read,
and the AXI ID or coherent tag.

``pick_evt`` is valid in the cycle after the pick, the same cycle in which the
command is on ``be_cmd``. Its fields: the entry, the tier it was picked from,
forwarded, and the mode. A forwarded read's pick sends no command.

Quiesce and IDLE
----------------

Firmware sets CTRL.QUIESCE, polls STATUS.IDLE, rewrites the protected registers
and clears QUIESCE. IDLE is high when no AXI transaction or coherent request is
outstanding, both pools, forward buffers and the ROB are empty, the block
holds all 32 coherent credits (always true in the min build), and
activation tracking is idle in both subchannels. Tracking is idle in cycle c
when the request state of every bank set is NONE and, if ENABLE is set in
cycle c, no bank's count is at or above RAAIMT in cycle c (Activation
tracking). A write to a protected register outside QUIESCE with IDLE, or with
an illegal value, is refused with PSLVERR, changes nothing and sets a sticky
error bit.

While QUIESCE is set the AXI ports take no new AW, and they take AR only
while some port holds an accepted write whose W data is incomplete (AXI
ports). IDLE
therefore stays low until that data has arrived and every request has
completed.

A management request that is pending or taken keeps IDLE low until the back
end has performed and reported it, and so does a bank at or above RAAIMT
whose set is NONE, as in the cycle in which a report that leaves the set
needing management brings it back to NONE. No request is therefore offered
or outstanding when you change the tracking fields.

Setting RH_CTRL.ENABLE loads every count with 1,023 (Activation tracking,
Counts), and lowering RAAIMT while ENABLE is set can put counts at or above
it. IDLE is then low from the first cycle after the edge at which the write
takes effect, so the next APB transfer already sees it low, and it rises
again once the back end has performed the operations that bring every count
below RAAIMT. Until then every bank whose count is at or above RAAMMT is
held, which after setting ENABLE is every bank. Write RH_CTRL last, and after
setting ENABLE poll IDLE again before you clear QUIESCE or write another
protected register. Clearing ENABLE drops every request and every hold
(Activation tracking, Management requests).

Performance targets
-------------------

The targets are the requirements' figures, measured against a back end that
accepts one line per cycle. The forced refreshes are the exception. They are
compared while the back end takes fewer lines than the ports offer, so that
every set keeps work queued until its deadline, which a back end that keeps
pace with the ports does not ensure. The README gives the measured figures and
the make target of each.

===============================================  ===============================
Target                                           Figure
===============================================  ===============================
Idle latency, AR (or AW with data) to dispatch   at most 6 cycles
Sustained dispatch, random reads, three ports    at least 0.97 picks per
                                                 subchannel per cycle
Sustained dispatch as above, same-bank refresh   at least 0.97 picks per
                                                 subchannel per cycle with
                                                 REFRESH_AWARE set
Same-bank refreshes forced at their deadline,    fewer with REFRESH_AWARE set
row hits queued to every set                     than with it clear
Coherent wait, admission to dispatch             at most 256 cycles
Bandwidth shares, two ports weighted 3:1         75/25 within 3 points
Row hits against greedy FR-FCFS                  at least 90%
===============================================  ===============================

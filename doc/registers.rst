Register map
============

You program the block through its APB4 slave, which runs on ``clk``. Every
register is 32 bits wide and sits at a word-aligned byte offset in a 12-bit
address space. The registers fall into four groups: identification, control
and status, error reporting, and the protected fields that set the address
map, admission limits, scheduler thresholds, port QoS levels, the QoS
regulators and activation tracking. Software can use the C header ``include/lmf_regs.h``, which gives
every offset as ``LMF_<REG>_OFFSET`` and every field as
``LMF_<REG>_<FIELD>_SHIFT`` and ``LMF_<REG>_<FIELD>_MASK`` (the mask is in
place, not shifted down).

APB transfers
-------------

Once the block is open, every transfer has one wait state: PREADY is high in
the second cycle of the access phase. PREADY is low in reset and until the
block opens (interface specification, Clock and reset). A transfer that is
already in its access phase when the block opens completes two cycles later.

The block captures the transfer in its setup phase and decodes there only
which kind of register PADDR selects. It reads the register and checks a
write in the first cycle of the access phase, so a read returns the register
contents of that cycle, and STATUS.IDLE is sampled in that cycle for the
refusal rule below. A write takes effect at the clock edge that ends the
access phase, so the next transfer already sees the new value, and the
programmed outputs to the other units change at that edge.

PSTRB is honoured on writes. A byte lane whose strobe is low keeps its old
value. PPROT is ignored, so every register can be reached with every
protection type.

Reserved bits read as zero and ignore writes. A write to a read-only register
is ignored and completes without an error. A read or write at an offset that
the map does not list, including any offset that is not word aligned, gets
PSLVERR and sets ERR_STATUS.UNMAPPED. Such a read returns zero.

Register summary
----------------

The access types are RO (read only), RW (read and write), W1C (write one to
clear) and P (protected: read and write, with writes subject to the rules in
Protected registers). Where the two builds differ, the reset column gives the
default build first and the min build second.

===========  ==================  ======  =====================  ===============================
Offset       Name                Access  Reset                  Contents
===========  ==================  ======  =====================  ===============================
0x000        ID                  RO      0x4C4D4645             Fixed identification value
0x004        VERSION             RO      0x00020002             Register map version
0x008        BUILD               RO      0x7 / 0x0              Options present in this build
0x010        CTRL                RW      0x0                    QUIESCE
0x014        STATUS              RO      inputs                 IDLE, mode per subchannel
0x018        OCC0                RO      inputs                 Class occupancy, subchannel 0
0x01C        OCC1                RO      inputs                 Class occupancy, subchannel 1
0x020        ERR_STATUS          W1C     0x0                    Sticky error bits
0x024        IRQ_ENABLE          RW      0x0                    Interrupt enable per error bit
0x028        ERR_INFO            RO      0x0                    Source, kind and overflow of the
                                                                captured error
0x02C        ERR_ADDR_LO         RO      0x0                    Captured error address, bits 31:0
0x030        ERR_ADDR_HI         RO      0x0                    Captured error address, bits 39:32
0x100        MAP_SEL             P       0x0B0A0C00             Subchannel, rank and bank bits
0x104        MAP_BG_SEL          P       0x12090807             Bank-group bits and row width
0x108        MAP_COL0            P       0x04030201             Column bits 0 to 3
0x10C        MAP_COL1            P       0x00000605             Column bits 4 and 5
0x110        MAP_BG_HASH0        P       0x0                    Hash mask of bank-group bit 0
0x114        MAP_BG_HASH1        P       0x0                    Hash mask of bank-group bit 1
0x118        MAP_BG_HASH2        P       0x0                    Hash mask of bank-group bit 2
0x11C        MAP_BANK_HASH0      P       0x0                    Hash mask of bank bit 0
0x120        MAP_BANK_HASH1      P       0x0                    Hash mask of bank bit 1
0x140        ADM_RESERVE         P       0x04040410 /           Class reserves
                                         0x04040400
0x144        ADM_ALPHA           P       0x00000100             Class alpha exponents
0x148        ADM_ROB_RESERVE     P       0x00040404             Reserved ROB lines per port
0x14C        ADM_BANK_QUEUE      P       0x00000003             AXI reads and writes per bank
0x150        ADM_WEIGHT          P       0x00010101             Arbitration weight per port
0x154        ADM_ROB_CAP         P       0x00303030 /           ROB lines per port at most
                                         0x00404040
0x160        SCH_WATERMARK       P       0x00080820             Write-mode watermarks and batch
0x164        SCH_TIMEOUT         P       0x02000080             Mode timeout and wait limit
0x168        SCH_BANK            P       0x80001004             Bank gap, starvation and
                                                                refresh awareness
0x180        QOS_RT_LEVEL        P       0x000C0C0C             Real-time AxQOS level per port
0x184        QOS_RATE            P       0x0                    Token bucket rate per port
0x188        QOS_BURST           P       0x00101010             Token bucket size per port
0x18C        QOS_TICK            P       0x0000000F             Latency timer prescale
0x190        QOS_LATENCY         P       0x0                    Latency limit per class
0x194-0x1BC  QOS_RSVD            RO      0x0                    Reserved
0x1C0        RH_CTRL             P       0x0                    Tracking and naming enables
0x1C4        RH_RAA              P       0x00C00040             RAAIMT and RAAMMT
0x1C8        RH_DEC              P       0x00040020             Refresh decrement and naming
                                                                lead
0x1CC        RH_REQUESTS         RO      0x0                    Management requests taken
0x1D0        RH_HOLD             RO      0x0                    Cycles with a bank held
===========  ==================  ======  =====================  ===============================

Identification and control
--------------------------

ID always reads 0x4C4D4645. VERSION holds the major number of the register map
in bits 31:16 (2) and the minor number in bits 15:0 (2).

=========  =====  =========  =======================================================
Register   Bits   Field      Meaning
=========  =====  =========  =======================================================
BUILD      0      COH        The coherent port is built
BUILD      1      FWD        Read forwarding is built
BUILD      2      QOS        The QoS regulators are built
CTRL       0      QUIESCE    Stop new AXI bursts and collect the coherent credits
STATUS     0      IDLE       Nothing is outstanding anywhere in the block
STATUS     9:8    MODE       Bit 8 + n is high while subchannel n is in write mode
OCC0/1     6:0    COH        Pool entries of the coherent class
OCC0/1     14:8   RT         Pool entries of the AXI real-time read class
OCC0/1     22:16  BE         Pool entries of the AXI best-effort read class
OCC0/1     30:24  WR         Pool entries of the AXI write class
=========  =====  =========  =======================================================

IDLE is high when no AXI transaction or coherent request is outstanding, both
pools, both forward buffers and the ROB are empty, the block holds all 32
coherent credits, and in both subchannels every bank set's management request
state is NONE and, while RH_CTRL.ENABLE is set, no bank's activation count is
at or above RAAIMT (interface specification, Quiesce and IDLE). The credit
term is always true in the min build. STATUS, OCC0 and OCC1 have no reset
value of their own because they show the state of the other units.

Address map
-----------

Each select field holds the index of a bit of the line address L = A[39:6],
so index i stands for address bit i + 6. The row is made of the 21 line
address bits that no select names, in ascending order. ROW_BITS is the number
of row bits that the memory has, and a line whose row needs more bits is
beyond capacity. Each bank-group bit and bank bit is XORed with the parity of
the row ANDed with its hash mask. The address map page of the interface
specification gives the full mapping.

==============  =====  =========  =====================================
Register        Bits   Field      Meaning
==============  =====  =========  =====================================
MAP_SEL         5:0    SUBCH      L index of the subchannel bit
MAP_SEL         13:8   RANK       L index of the rank bit
MAP_SEL         21:16  BANK0      L index of bank bit 0
MAP_SEL         29:24  BANK1      L index of bank bit 1
MAP_BG_SEL      5:0    BG0        L index of bank-group bit 0
MAP_BG_SEL      13:8   BG1        L index of bank-group bit 1
MAP_BG_SEL      21:16  BG2        L index of bank-group bit 2
MAP_BG_SEL      28:24  ROW_BITS   Row width of the memory
MAP_COL0        5:0    COL0       L index of column bit 0
MAP_COL0        13:8   COL1       L index of column bit 1
MAP_COL0        21:16  COL2       L index of column bit 2
MAP_COL0        29:24  COL3       L index of column bit 3
MAP_COL1        5:0    COL4       L index of column bit 4
MAP_COL1        13:8   COL5       L index of column bit 5
MAP_BG_HASHn    17:0   ROWS       Row bits hashed into bank-group bit n
MAP_BANK_HASHn  17:0   ROWS       Row bits hashed into bank bit n
==============  =====  =========  =====================================

Admission, scheduler and ports
------------------------------

The class fields of ADM_RESERVE and ADM_ALPHA use the same byte lanes as the
occupancy registers: COH in lane 0, RT in lane 1, BE in lane 2 and WR in
lane 3. The per-port fields use lane n for AXI port n.

================  =====  ================  =================================================
Register          Bits   Field             Meaning
================  =====  ================  =================================================
ADM_RESERVE       6:0    COH, RT, BE, WR   Reserved pool entries of the class (one per lane)
ADM_ALPHA         2:0    COH, RT, BE, WR   Exponent k of alpha = 2^k, two's complement
                                           (one per lane)
ADM_ROB_RESERVE   6:0    PORT0, 1, 2       ROB lines of each half kept for the port (one per
                                           lane)
ADM_ROB_CAP       6:0    PORT0, 1, 2       ROB lines that the port may hold in each half
                                           (one per lane)
ADM_BANK_QUEUE    5:0    MAX               AXI requests to a bank are refused while the bank
                                           holds this many AXI reads and writes together
ADM_WEIGHT        3:0    PORT0, 1, 2       Weight of the port in admission arbitration
                                           (one per lane)
SCH_WATERMARK     6:0    WRITE_HIGH        Pending writes that start write mode
SCH_WATERMARK     14:8   WRITE_LOW         Pending writes at which write mode may end
SCH_WATERMARK     22:16  MIN_BATCH         Write picks before write mode may end on
                                           WRITE_LOW
SCH_TIMEOUT       9:0    MODE_TIMEOUT      Cycles a request waits for the other mode before
                                           the mode changes
SCH_TIMEOUT       27:16  WAIT_LIMIT        Counted cycles an entry waits unpicked before
                                           it turns urgent (interface specification,
                                           Scheduling, Urgency)
SCH_BANK          3:0    BANK_GAP          Cycles a bank is masked from select after a pick
SCH_BANK          15:8   STARVE_THRESHOLD  Bypasses by younger picks to the same bank before
                                           an entry turns urgent
SCH_BANK          16     REFRESH_AWARE     Hold back the entries of a bank set whose
                                           same-bank refresh is due (interface
                                           specification, Scheduling)
SCH_BANK          31:24  HOLD_LIMIT        Longest run of a due level for which
                                           its set is held, in cycles (interface
                                           specification, Scheduling, Due
                                           refreshes)
QOS_RT_LEVEL      3:0    PORT0, 1, 2       ARQOS at or above which a read of the port is
                                           real time (one per lane)
================  =====  ================  =================================================

QoS regulators
--------------

Each AXI port has a token bucket that holds tokens in units of 1/256 line.
The bucket gains RATE tokens every cycle, up to BURST lines, and every line
request admitted from the port in either subchannel takes one line from it.
While the bucket is empty the port is not admitted. Over any N cycles a port
with a nonzero RATE is admitted at most BURST + 6 + N x RATE / 256 lines (the
6 lines cover admissions already under way when the bucket runs dry). A RATE
of 0 turns the bucket off, and a BURST of 0 acts as 1.

Every pool entry has a latency timer that counts ticks. The ticks run freely,
one every PRESCALE + 1 cycles. The timer starts when the entry is admitted,
with the LIMIT of the entry's class from QOS_LATENCY, and the entry turns
urgent on the LIMIT-th tick unless it has been picked by then. Urgency is
therefore seen between (LIMIT - 1) x (PRESCALE + 1) + 2 and
LIMIT x (PRESCALE + 1) + 1 cycles after the entry's admit event. A LIMIT of 0
leaves the timer stopped. A merged write takes no entry, so it starts no
timer.

The class fields of QOS_LATENCY use the lanes of the occupancy registers, and
the port fields of QOS_RATE and QOS_BURST use lane n for AXI port n.

===========  =====  ================  ================================================
Register     Bits   Field             Meaning
===========  =====  ================  ================================================
QOS_RATE     7:0    PORT0, 1, 2       Tokens added per cycle, in 1/256 line (one per
                                      lane)
QOS_BURST    7:0    PORT0, 1, 2       Bucket size in lines (one per lane)
QOS_TICK     7:0    PRESCALE          Cycles between timer ticks, minus one
QOS_LATENCY  7:0    COH, RT, BE, WR   Ticks from admission until the entry turns
                                      urgent (one per lane)
===========  =====  ================  ================================================

The QoS registers can be written and read back in a build without QoS
(BUILD.QOS low), where they have no effect. The words from 0x194 to 0x1BC are
reserved. They read as zero and ignore writes without an error.

Activation tracking
-------------------

These registers control the row-hammer activation tracking of the interface
specification (Activation tracking). Both builds have it. The counts, the
request states and the trackers are per subchannel, and the fields apply to
both subchannels.

============  =====  ===========  ===================================================
Register      Bits   Field        Meaning
============  =====  ===========  ===================================================
RH_CTRL       0      ENABLE       Count activations, send management requests and
                                  hold banks at RAAMMT. Setting it starts every
                                  count at 1,023
RH_CTRL       1      NAME_ENABLE  Name aggressor rows in management requests
RH_RAA        9:0    RAAIMT       Count at which a bank's set needs management, and
                                  the decrement of one management operation
RH_RAA        25:16  RAAMMT       Count at which a bank's row misses are held
RH_DEC        9:0    REF_DEC      Decrement of an all-bank or same-bank refresh
                                  that covers the bank
RH_DEC        25:16  ROW_MIN      Lead over the bank's lowest tracker count that a
                                  row needs to be named
RH_REQUESTS   15:0   SUBCH0       Management requests taken in subchannel 0
RH_REQUESTS   31:16  SUBCH1       Management requests taken in subchannel 1
RH_HOLD       15:0   SUBCH0       Cycles in which any bank of subchannel 0 was held
RH_HOLD       31:16  SUBCH1       Cycles in which any bank of subchannel 1 was held
============  =====  ===========  ===================================================

RH_REQUESTS counts one per take (``manage_valid`` and ``manage_ready`` high in
one cycle). A take in cycle c is counted at the edge that ends cycle c + 1, so
a read whose access phase begins in cycle c + 2 or later includes it. RH_HOLD
counts every cycle in which the activation hold holds some bank of the
subchannel (interface specification, Scheduling, Activation hold), whether or
not an entry of that bank waits. The hold of cycle c follows from the counts
of cycle c - 2, and the held cycle c is counted at the edge that ends cycle
c - 1, so a read whose access phase begins in cycle r includes every held
cycle up to and including r.

Both counters wrap from 0xFFFF to 0 and clear only at reset, not when ENABLE
changes. To measure an interval, read a counter twice and take the difference
modulo 2^16. It is exact while fewer than 65,536 takes or held cycles fall
between the two reads.

Program RAAIMT and RAAMMT from the DRAM's own thresholds. RAAMMT must sit
below the DRAM's limit by the activation margin of the interface
specification (Scheduling, Activation hold), 25 activations plus what your
back end adds. REF_DEC is the amount by which one refresh of the bank lowers
the DRAM's own count. When a bank takes fewer activations per refresh
interval than RAAIMT, and no more than REF_DEC, its count stays below RAAIMT
once a refresh has brought it to zero, so its set gets no management
operations and its tracker is not adjusted. REF_DEC alone is not enough. With
88 activations per interval and a REF_DEC of 88, the count still climbs from 0
to 88 between two refreshes and passes a RAAIMT of 64.

With ENABLE clear, activation and refresh reports change nothing, a
RefManage report sets no error, no request is offered and no bank is held.
Write the thresholds before ENABLE. Setting ENABLE loads every count with
1,023, and lowering RAAIMT while ENABLE is set can leave counts at or above
the new value. Either keeps STATUS.IDLE low until the back end has performed
the operations that bring every count below RAAIMT, and after setting ENABLE
every bank is held until then, so poll IDLE again before you clear QUIESCE
(interface specification, Quiesce and IDLE).

Reprogramming the block
-----------------------

You change the protected registers only while the block is quiesced and idle:

1. Write 1 to CTRL.QUIESCE. The AXI ports stop accepting AW but still take the
   W beats of bursts they have accepted. They stop accepting AR too, except
   while some port still waits for W beats of an accepted burst, so that a
   copy engine can fetch the data of its writes. The coherent port raises its
   quiesce request and collects its credits.
2. Poll STATUS.IDLE until it reads 1.
3. Write the protected registers.
4. Write 0 to CTRL.QUIESCE.

Each write in step 3 is checked against the whole register set as it would be
after that write. When a change spans several registers, order the writes so
that every intermediate state is legal. For example, to swap the subchannel
bit with column bit 0, first move the subchannel select to an unused index,
then set column bit 0, then set the subchannel select.

The address map takes three cycles to follow a write to MAP_SEL, MAP_BG_SEL,
MAP_COL0 or MAP_COL1, counted from the clock edge at which the write takes
effect. Every APB transfer takes at least three cycles, so the write that
clears QUIESCE cannot take effect sooner. You can therefore clear QUIESCE in
the transfer right after the last map write, and no request is mapped with
the old map.

The following C fragment sets the weights of ports 0, 1 and 2 to 3, 1 and 1.

.. code-block:: c

   apb_write(LMF_CTRL_OFFSET, LMF_CTRL_QUIESCE_MASK);
   while (!(apb_read(LMF_STATUS_OFFSET) & LMF_STATUS_IDLE_MASK)) {
   }
   apb_write(LMF_ADM_WEIGHT_OFFSET, (3u << LMF_ADM_WEIGHT_PORT0_SHIFT) |
                                    (1u << LMF_ADM_WEIGHT_PORT1_SHIFT) |
                                    (1u << LMF_ADM_WEIGHT_PORT2_SHIFT));
   apb_write(LMF_CTRL_OFFSET, 0);

Protected registers
-------------------

A write to a protected register (access type P) is accepted only when all of
the following hold:

- CTRL.QUIESCE is set.
- STATUS.IDLE is high.
- The register set after the write is legal by the table below.

Otherwise the write is refused. A refused write gets PSLVERR, changes no
register and sets ERR_STATUS.REFUSED. A write whose strobes are all low follows
the same rule. With partial strobes the check uses the merged value, in which
the lanes without strobes keep their old contents.

=====================  ==========================================================
Registers              Legal values
=====================  ==========================================================
MAP_SEL to MAP_COL1    The 13 selects (SUBCH, RANK, BANK0 and 1, BG0 to 2, COL0
                       to 5) are all different and each is at most 33
MAP_BG_SEL             ROW_BITS is at most 18
ADM_RESERVE            The four reserves sum to at most 64
ADM_RESERVE            COH is at least 16 when the coherent port is built
ADM_RESERVE            RT and BE are each at least 1
ADM_ROB_RESERVE        Every reserve is at least 1
ADM_ROB_RESERVE        The three reserves sum to at most 48 when the coherent
                       port is built, and to at most 64 when it is not
ADM_ROB_CAP            Every cap is at least the reserve of its port
ADM_ROB_CAP            Every cap is at most 48 when the coherent port is built,
                       and at most 64 when it is not
ADM_ALPHA              No exponent is -4 (encoding 0b100)
ADM_BANK_QUEUE         MAX is at least 1
SCH_WATERMARK          WRITE_LOW is below WRITE_HIGH
SCH_TIMEOUT            MODE_TIMEOUT and WAIT_LIMIT are at least 1
SCH_BANK               BANK_GAP and STARVE_THRESHOLD are at least 1
RH_RAA                 RAAIMT is at least 1
RH_RAA                 RAAMMT is at least RAAIMT
=====================  ==========================================================

All other protected fields accept any value, including zero: the hash masks,
the port weights, MIN_BATCH, REFRESH_AWARE, HOLD_LIMIT, QOS_RT_LEVEL, the
QoS regulator fields, RH_CTRL, REF_DEC and ROW_MIN. A HOLD_LIMIT of zero
holds no set, and a ROW_MIN of zero lets a bank name its highest row whenever
it has a valid entry.

The coherent reserve covers the 16 credits that the home node holds per
subchannel, and the 48 AXI lines of a ROB half are what is left once 16 lines
are kept for coherent reads. A ROB reserve of at least one line in each half,
with reserves that fit in the AXI lines, lets the oldest waiting read of every
port take a line, so the ports cannot deadlock one another through the ROB. A
cap below the reserve would leave reserved lines that the port can never use.
At reset each port keeps 4 lines of each half, and its cap is every AXI line
of the half (48, or 64 in the min build). A port then holds at most its
reserve plus the shared part for any legal reserves, and a port of high
weight is free to take the lines that its share needs. The read reserves keep
some entries for reads while writes hold the shared part of the pool.

Errors and interrupt
--------------------

ERR_STATUS holds one sticky bit per error kind. IRQ_ENABLE has the same
layout. A bit is set by the event in the table and stays set until you write
1 to it. When an event and the clearing write hit the same bit in the same
cycle, the bit stays set.

====  ==========  ========================================================
Bit   Name        Set by
====  ==========  ========================================================
0     BURST       An AXI burst answered with SLVERR for its form (FIXED,
                  illegal WRAP, 4 KB crossing, SIZE above 64 bytes)
1     DECODE      An AXI line request beyond the programmed capacity
2     WLAST       WLAST on the wrong beat, or missing on the last beat
3     RETURN      A back-end read return with its error flag
4     COH_CREDIT  A coherent request without a credit for its subchannel
5     COH_DECODE  A coherent request beyond the programmed capacity
6     REFUSED     A refused write to a protected register
7     UNMAPPED    An APB access to an offset that the map does not list
8     MANAGE      A RefManage report on ``be_ref`` for a set that has no
                  management request taken, while RH_CTRL.ENABLE is set
                  and once the subchannel is open
====  ==========  ========================================================

The ``irq`` output is a level. It is high while any ERR_STATUS bit is set
together with its IRQ_ENABLE bit, from the clock edge that sets the status bit
until the edge that clears it or its enable.

ERR_INFO, ERR_ADDR_LO and ERR_ADDR_HI hold one captured error. The first error
that sets a bit while ERR_STATUS is all zero is captured, counting bits cleared
in the same cycle as clear. The capture is then held until you have cleared
every ERR_STATUS bit. When several errors arrive in the same cycle, the one
captured is the first in this order: AXI port 0, 1 and 2, the back-end return
of subchannel 0 and 1, the management report of subchannel 0 and 1, the
coherent credit error, the coherent capacity error, and the APB access.

ERR_INFO.OVERFLOW shows that at least one error was not captured. It is set
with the capture when further errors arrive in the capture cycle, and it is set
by every error that arrives while a capture is held, including a second error
of the kind that is held. OVERFLOW keeps its value until the next capture,
which loads it anew.

===========  =====  ========  ===================================================
Register     Bits   Field     Meaning
===========  =====  ========  ===================================================
ERR_INFO     2:0    SOURCE    Where the error came from (table below)
ERR_INFO     11:8   KIND      ERR_STATUS bit number of the error
ERR_INFO     16     OVERFLOW  At least one error was lost while this one was held
ERR_ADDR_LO  31:0   ADDR      Address bits 31:0
ERR_ADDR_HI  7:0    ADDR      Address bits 39:32
===========  =====  ========  ===================================================

Every error kind but MANAGE captures the address of the request that caused
it. A line address is given as a byte address with bits 5:0 zero. A
management report has no address, and SOURCE tells its subchannel.

======  =============  ==========  ==============================================
SOURCE  Origin         Kind        Captured address
======  =============  ==========  ==============================================
0 to 2  AXI port n     BURST       AxADDR of the burst
0 to 2  AXI port n     DECODE      Address of the first beat of the first line
                                   request of the burst that is beyond capacity
0 to 2  AXI port n     WLAST       Address of the first beat of the line request
                                   that holds the first beat of the burst with a
                                   wrong WLAST
3       Coherent port  COH_CREDIT  Line address of the request, or zero for a
                                   credit returned without one held
3       Coherent port  COH_DECODE  Line address of the request
4       Back end       RETURN      Line address of the read that returned the
                                   error
5       APB            REFUSED,    PADDR of the transfer
                       UNMAPPED
6, 7    Back end,      MANAGE      None, ERR_ADDR_LO and ERR_ADDR_HI read zero
        subchannel
        0 or 1
======  =============  ==========  ==============================================

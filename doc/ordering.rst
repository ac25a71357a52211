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

An entry is blocked while its predecessor is in the pool. At the edge where the
predecessor is picked, the predecessor leaves the CAM and the successor is
released, so the successor can qualify in the next cycle. The back end performs
the commands of one line in the order it receives them, and the chain makes
that order the admission order.

A lookup in the cycle of a pick treats the picked entry as gone. It is then
neither a predecessor, a merge target nor a forwarding source. A request
admitted in that cycle behind a picked tail has no predecessor.

Merging
-------

A write merges into the write at its line's tail when all of the following
hold in the admission cycle:

* the tail is a write whose data is complete (``data_complete``),
* the tail is not pinned by a forwarded read,
* the tail is not waiting for the data of an earlier merge (``merge_pending``),
* the tail is not starvation-urgent,
* neither the new write nor the tail is non-modifiable (AxCACHE[1] = 0), and
* the new write is not an AXI write to a tail that is a coherent write.

An AXI write never merges into a coherent write, because the merged write's W
data can arrive any number of cycles later and the coherent write would wait
for it past the coherent wait bound. The AXI write takes its own entry behind
the coherent write instead. A coherent write can still merge into an AXI write
or into another coherent write, because it brings its data with the request.

A merged write takes no entry. ``merge_pending`` of the target is set at the
merge's allocation edge and cleared at the edge where the merged write's last
beat is written into the target's line (``complete_now`` of the target). While
it is set the target is neither merged into again nor used for forwarding, and
it is picked at the earliest in the cycle in which that last beat is written,
because the write buffer's bypass then returns the beat to the dispatch read.
The select stage must mask its candidates with the live ``merge_pending``,
because a merge can land after the target has qualified.

Forwarding
----------

In builds with forwarding, a read is served from the write buffer when its
line's tail is a write with complete data, all 64 byte enables set, no
pending merge and no starvation urgency, and the read is modifiable. The read
takes a pool entry and a ROB line, is marked forwarded, and does not join the
chain. It pins the write until the read is picked. Several forwarded reads can
pin one write, and the pin count falls only at the pick of one of them.

A pin still counts during the cycle in which its read is picked. The read takes
the write-buffer line at that edge, and a coherent write that merged in the
same cycle would write its data at the same edge.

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
     - Falls the cycle after the predecessor's pick edge
   * - ``pinned[e]``
     - At least one forwarded read holds write ``e``
     - Falls the cycle after the last pinning read's pick edge
   * - ``merge_pending[e]``
     - Write ``e`` waits for the data of a merged write
     - Set from the cycle after the merge, cleared after the merged last beat
   * - ``raw_blocked_reads``
     - Reads whose line predecessor is a write
     - Counts the entries of the previous cycle

Flow-control loops
------------------

The pool, the write buffer, the ROB and the back-end credits form loops that
could close into a deadlock. They stay live because of these rules:

* Every AXI read class in use keeps a reserve of at least one entry. Writes
  that wait for W data then cannot take the last entries from the reads that a
  copy engine waits on before it sends that W data. With a write alpha of one
  the dynamic threshold alone leaves room, but with a larger alpha and no read
  reserve the writes can hold the whole shared part.
* Each AXI port's ROB lines in a bank are its own (per-port limits that sum to
  at most the bank's AXI lines), so a port's younger lines cannot fill a bank
  while its older line waits in the other bank.
* The coherent reserve in the pool and in the ROB covers every coherent
  credit, so a coherent request always finds an entry.
* A write's W data is taken only once the write is admitted, and a port's
  writes are admitted in order.

Cases found by the models and the testbench
-------------------------------------------

Each case below breaks when its rule is removed: the model run with that rule
switched off ends in the failure shown. Run each as a directed test with a
per-request watchdog and the reference model checking the data.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Stimulus
     - Failure without the rule
     - Expected outcome
   * - Select masks ``merge_pending``
     - Complete write W to line L qualifies. A second write to L merges into W
       in the next cycle and its W beat is held for 5 to 20 cycles
     - W is dispatched before the merged beat lands, and the merged write is
       lost
     - W waits for the merged beat, and a later read of L returns the bytes of
       both writes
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
   * - Read reserve of one entry or more
     - Read reserves of 0 and a write alpha of 2. Two ports each send a read to
       subchannel 0 and then a write to subchannel 0 whose W data waits for
       that read's R data
     - Both writes hold the shared entries, the reads are never admitted, and
       the W data never comes
     - Refused by configuration. With the reset reserves both writes complete

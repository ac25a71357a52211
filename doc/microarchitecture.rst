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
lmf_axi_port       3           Burst tables, splitters, line queues, W steering,
                               B posting, R buffer and beat formatting
lmf_addr_map       7           Line address to subchannel and DRAM coordinates
                               (one per AXI port side and one in the coherent port)
lmf_subch          2           Wrapper of the five units below
lmf_admit          2           Source arbitration, class limits, pool free list,
                               ROB-line free list, per-port ROB reserves and
                               caps, bank caps
lmf_hazard         2           Line CAM, chains, merges, forwarding pins, order
                               tokens, RAW-blocked read count
lmf_wbuf           2           Write lines, byte enables, data-complete bits
lmf_bank_track     2           Open rows, bank ready counters, per-bank counts
lmf_sched          2           Entry payload, age matrix, qualify, tier and select
                               stages, modes, starvation and wait counters,
                               back-end and forward credits, dispatch register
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
command at edge 6.

====  =========================================================================
Edge  What is registered
====  =========================================================================
0     AR handshake (or AW with its first W beat)
1     Line request in the port's per-subchannel queue; ring slot written
2     ``alloc`` (entry written, hazard state, age row, class count)
3     Qualify vector; a W beat steered from ``alloc`` is written this edge
4     Tier vector
5     ``pick`` and the dispatch register; the write-buffer read is clocked
6     Back end samples ``be_cmd`` (its data comes from the write-buffer read)
====  =========================================================================

Signals between units
---------------------

Line requests
  Each AXI port offers the head of each per-subchannel read queue
  (``rd_req_valid``, ``rd_req``) and the head of its one write queue
  (``wr_req_valid`` has one bit per subchannel, set for the head's subchannel).
  Admission pops a head with ``rd_req_pop`` or ``wr_req_pop`` in the cycle that
  it admits it.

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
  ``pick_now`` is the combinational result of the select stage; the pick takes
  effect at the edge ending that cycle. ``pick`` is its registered copy and is
  the pick event. At that edge admission frees the entry, the hazard unit
  releases the successors and drops pins, bank tracking marks the bank busy for
  ``bank_gap`` cycles and lowers the bank's count. A lookup in the same cycle
  treats the picked entry as gone.

Write data
  A writer offers a beat (``wbuf_wr``: entry, data, strobe, ``last``) with a
  valid/ready handshake; the beat is written at the edge where both are high.
  ``last`` marks the final beat of a line request. ``complete_now[e]`` is high in
  the cycle a last beat for line ``e`` is being written, and ``data_complete[e]``
  is high from the next cycle until entry ``e`` is allocated to a new write. An
  allocation clears the line's byte enables; a beat written at the same edge is
  kept. A merge sets ``merge_pending`` of the target in the hazard unit at the
  merge's ``alloc`` edge; it clears when the merged line's last beat is written.
  A write entry is pickable only while ``data_complete`` (or ``complete_now``)
  is set and ``merge_pending`` is clear.

Write-buffer read
  In the select cycle the scheduler drives the read address: the entry of a
  picked write, or the source entry of a picked forwarded read. Data and byte
  enables appear in the next cycle and go straight into ``be_cmd`` or the
  forward path. A read and a write of one line in the same cycle return the
  written bytes from the write buffer's own bypass.

Credits
  The scheduler holds ``be_credits`` back-end credits, loaded when ``be_open``
  first rises, and one forward credit per forward-buffer line. Both are taken at
  select. A back-end credit pulse or a forward-credit return adds one.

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
  added.

  A slot is busy from its push but holds a line only from its bind edge, and a
  reused slot still holds the line of its last occupant until then. Each slot
  therefore has a bound bit, set at the bind edge and cleared at the push, and
  only bound slots take part in the compare. Without it a slot reused while
  its old line serves another port would take that port's data.

  A slot pushed at the edge where the last slot of its ID is released has no
  predecessor and starts with its predecessor done. The released slot keeps no
  link to it, because the slot can be reused at once and a link would make two
  slots wait for each other.

Class allowance
  Admission keeps one allowance flop per class, loaded at every edge. In each
  cycle it evaluates the class rule four times from the registered class
  counts and CSR fields, each time with one entry added to a different class,
  and the class of the request that commits in that cycle selects which
  result is loaded. With no commit the counts as registered are used. Frees of
  the cycle are not subtracted. The arbitration of the next cycle reads only
  the flops, so no path runs from the CSR fields or the class counts through
  arbitration to the class counts within one cycle. The flops reset to
  refuse every class, which costs nothing because the ports are closed after
  reset. The protected fields change only while the block is quiesced and
  idle, so the one-cycle delay of a CSR write is never seen by a request.

Opening after reset
  ``lmf_top`` keeps every port closed, ignores back-end returns and credit
  pulses, and holds ``be_open`` low for a subchannel until ``be_idle`` has been
  seen high for it after reset. The ports open once both subchannels are open.

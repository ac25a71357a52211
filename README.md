# Luskentyre-MCFE

Luskentyre-MCFE is the front end of a two-subchannel DDR5 memory controller for a
server SoC. It takes reads and writes from three 512-bit AXI4 ports and a credited
coherent port, holds them in a 64-entry pool per subchannel, orders them by line,
schedules them with an age matrix, and hands at most one 64-byte line per
subchannel per cycle to the DRAM command back end over a credited transaction
interface. It runs at 360 MHz, where one DDR5-5760 subchannel moves one BL16
burst per cycle.

```
  AXI0  AXI1  AXI2             coherent (home node)          APB
    |     |     |                    |                        |
 +--v-----v-----v--+          +------v-------+           +----v----+
 |  lmf_axi_port   |          | lmf_coh_port |           | lmf_csr |
 |  split and map  |          |   credits    |           +---------+
 +--+-----------+--+          +------+-------+           +---------+
    | line requests                  |                   | lmf_qos |
 +--v--------------------------------v--+                +---------+
 | lmf_subch x2                         |   +--------------------------------+
 |  lmf_admit      lmf_hazard           |-->| lmf_rob: order rings, two      |
 |  lmf_wbuf       lmf_bank_track       |   | banks of 64 lines, forwarding  |
 |  lmf_sched (age matrix, 3 stages)    |   +---------------+----------------+
 +------------------+-------------------+                   | lines
                    | be_cmd x2 (credited)                  v
                    v                              AXI R, coherent responses
        DRAM command back end (outside the block)
```

## Features

| Feature | Build |
| --- | --- |
| AXI4 slaves: INCR, WRAP, narrow bursts, 64 reads and 64 writes outstanding, posted writes, per-ID order, error responses | both |
| Address map with programmable bit selects, XOR bank hashing and capacity check | both |
| Admission with four classes, reserves and dynamic thresholds (alpha 1/8 to 8), per-port ROB reserves and caps, per-bank caps on reads and on writes | both |
| Hazard CAM: same-line chains, merging of writes, order tokens for non-modifiable requests | both |
| Read forwarding from a complete pending write | default |
| Write buffer with byte enables and its own same-cycle bypass | both |
| Age-matrix scheduler: qualify, tier and select stages, read/write modes, starvation and wait counters | both |
| 128-line ROB with two-copy banks, per-port order rings and forward buffers | both |
| Coherent port: credits, quiesce handshake, ReadLine, WriteFull, WritePartial | default |
| QoS: token buckets, weighted shares across both subchannels, latency timers | default |
| APB4 registers, quiesce and IDLE, refusal of illegal settings, error status and interrupt | both |

The C register header is `include/lmf_regs.h`.

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | Unit benches, then the suite of `dv/tests/suite.txt` on both builds |
| `make test BUILD=min` | The suite on the min build (no coherent port, forwarding or QoS) |
| `make test TEST=coh_starve SEED=11` | One test on one seed (`BUILD=min` for the min build) |
| `make test TEST=dt_sweep` | Sweeps the dynamic-threshold alphas and prints measured class occupancy next to the model's |
| `make unit` | Unit benches of the scheduler, the ROB and the write buffer |
| `make elab` | Elaboration for synthesis: no latch, loop, undriven or multiply driven net |
| `make formal` | Proofs of the age matrix, starvation counters, free list, credit counter and hazard tails at 8 entries (outside CI) |
| `make synth` | Synthesis of both builds at the ASAP7 slow corner (outside CI) |
| `make model` | The ordering models (outside CI, needs the Debian package `rumur`) |
| `make mutants JOBS=2` | Plants each one-line fault of `dv/mutants/table.tsv` in a scratch copy and runs its test (outside CI) |

CI runs `.ci/run`, which runs `make lint test elab`. The tools behind each step and
their versions are listed in `tools/README.rst`.

The documents are in `doc/`: the interface specification (`interface.rst`), the
register map (`registers.rst`), the microarchitecture (`microarchitecture.rst`),
the ordering rules (`ordering.rst`), the test plan (`testplan.rst`) and the
design review (`design_review.rst`). The C reference model is described in
`dv/model/README.rst`, and synthesis in `syn/README.rst`.

## Measured results

Each figure comes from the make target named beside it, on the seeds of the suite
unless stated.

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, AR to dispatch | at most 6 cycles | 6 cycles | `make test TEST=idle_latency` |
| Idle latency, AW with data to dispatch | at most 6 cycles | 6 cycles | `make test TEST=wr_idle_latency` |
| Sustained dispatch, random reads, 3 ports | at least 0.97 per subchannel per cycle | 0.988 and 0.977 (seed 1), 0.986 and 0.975 (seed 1, min); missed on seeds 5, 6 and 8, see Known issues | `make test TEST=dispatch_rate SEED=n` |
| Coherent wait, admission to dispatch | at most 256 cycles | 579 cycles (missed, see Known issues) | `make test TEST=coh_starve SEED=11` |
| Bandwidth shares, weights 3:1 | 75/25 within 3 points | 75.0/25.0 over 20,000 lines | `make test TEST=bw_share` |
| Row hits against greedy FR-FCFS | at least 90% | 98.4% (default), 99.0% (min) | `make test TEST=row_hits` |
| ROB release, 3 ports, random banks | at least 1.94 lines per cycle | 1.993 lines per cycle | `make unit` |
| Clock, ASAP7 slow corner | 2.78 ns | met by the synthesis estimate (+42 ps default, +35 ps min); the netlist before repair misses by 849 ps | `make synth` |

Not yet run: line and branch coverage, the formal proofs, the mutant table, place
and route, equivalence checking and gate-level simulation.

## Known issues

Each failing test below stays in the suite and is marked `known` in
`dv/tests/suite.txt`, so it does not fail CI.

- Sustained dispatch misses 0.97 on some seeds: `dispatch_rate` seeds 5, 6 and
  8 give 0.963, 0.967 and 0.969 on subchannel 0 in both builds, with
  subchannel 1 at 0.985 or above. Each port splits its lines in order, so both
  subchannels advance through one address stream, and the subchannel that gets
  fewer lines in the window falls short. The ROB lines no longer bind: each
  port holds 13 to 15 lines of a half on average against a cap of 40 (56 in
  the min build), and the two builds give the same figures. Reaching the
  target on every seed needs deeper read queues or a splitter that can pass a
  blocked line. Seeds 11 and 14, outside the suite, were not rerun.
- The coherent wait exceeds 256 cycles: `coh_starve` seed 11 measures 579. With
  16 coherent reads outstanding to other rows of one bank, the back-end model's
  row-miss time of about 12 cycles per command plus one refresh already exceeds
  the bound, and starvation-urgent AXI entries of the bank are served first.
- Timing is not signed off. The synthesis estimate meets 2.78 ns with 42 ps to
  spare, but the netlist before repair misses by up to 849 ps, mostly on the
  path from the port's W steering through `complete_now` into the select stage
  and on to the free list and hazard release (`syn/README.rst` lists the cases).
  Place and route has not been run.
- Coverage, formal proofs, the mutant table and gate-level simulation have not
  been run. The bench does not yet build under Verilator (a `const` queue
  argument in the write tests), so line and branch coverage cannot be measured.
- The reference model does not yet check read/write modes, watermarks, the
  minimum batch, urgency from the wait limit or QoS timers, back-end and coherent
  credit counts, the coherent response order, or that a possible merge or forward
  took place.
- The model's tier check skips a write that holds a merged write, because the
  merged data reaches the write buffer with no bound the ports can show, and it
  takes a coherent write's own data as complete on arrival although that data
  also passes the shared write port.
- The ordering model with non-modifiable requests runs for about ten minutes, so
  `make model` runs the hazard model without them.
- Error capture: coherent and back-end return errors capture address 0, a WLAST
  error captures address 0, and a second error of the same kind on one port
  while the first is still being reported loses its address.
- WSTRB is taken as given and is not masked to a narrow beat's lanes.
- A ROB ring slot is freed only when every older slot of its port is released,
  so one slow line can fill a port's ring.
- A WriteAck can wait without bound while the ROB sends coherent read data every
  cycle.

# Luskentyre-MCFE

Luskentyre-MCFE is the front end of a two-subchannel DDR5 memory controller for a
server SoC. It takes reads and writes from three 512-bit AXI4 ports and a credited
coherent port, holds them in a 64-entry pool per subchannel, orders them by line,
schedules them with an age matrix, and hands at most one 64-byte line per
subchannel per cycle to the DRAM command back end over a credited transaction
interface. It runs at 360 MHz, where one DDR5-5760 subchannel moves one BL16
burst per cycle.

```
  AXI0  AXI1  AXI2        coherent             APB
    |     |     |            |                  |
 +--v-----v-----v--+   +-----v-----+       +----v----+
 |  lmf_axi_port   |   |lmf_coh_port|      | lmf_csr |
 |  split, map     |   |  credits   |      +---------+
 +--+-----------+--+   +-----+-----+
    | rd/wr lines |          |
 +--v-----------v------------v--+   +--------------------------------+
 | lmf_subch x2                 |   | lmf_rob: order rings, 2 banks  |
 |  lmf_admit   lmf_hazard      |-->|  of 64 lines, forward buffers  |
 |  lmf_wbuf    lmf_bank_track  |   +---------------+----------------+
 |  lmf_sched (age matrix)      |                   | R lines
 +--------------+---------------+                   v
                | be_cmd x2 (credited)         AXI R / coherent rsp
                v
        DRAM command back end (outside the block)
```

## Features

| Feature | State |
| --- | --- |
| AXI4 read path: INCR, WRAP, narrow bursts, error responses, per-ID order | built |
| Address map with XOR bank hashing and capacity check | built |
| Admission classes with reserves and dynamic thresholds, ROB limits, bank cap | built |
| Age-matrix scheduler with qualify, tier and select stages, modes, starvation and wait counters | built |
| 128-line ROB with two-copy banks and per-port order rings | built |
| Write path, hazard chains, merging and forwarding | in progress |
| APB4 registers, quiesce and IDLE, error status | in progress |
| Coherent port | not built; its ports are tied inactive |
| QoS regulators | not built; arbitration is round robin |

## Using it

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | The suite on both builds (`BUILD=default` or `BUILD=min` for one) |
| `make test TEST=rd_random SEED=11` | One test on one seed |
| `make unit` | Unit benches of the scheduler, the ROB and the write buffer |
| `make elab` | Elaboration for synthesis: no latch, loop, undriven or multiply driven net |
| `make model` | The ordering models (outside CI) |

CI runs `make lint test elab` (`.ci/run`). The tools that run each step, and
their versions, are listed in `tools/README.rst`.

The documents are in `doc/`: the interface specification (`interface.rst`), the
register map (`registers.rst`), the microarchitecture (`microarchitecture.rst`),
the test plan (`testplan.rst`) and the design review (`design_review.rst`).

## Measured results

| Target | Requirement | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, AR to dispatch | at most 6 cycles | not yet measured | `make test TEST=idle_latency` |
| Sustained dispatch, random reads, 3 ports | at least 0.97 per subchannel per cycle | not yet measured | `make test TEST=dispatch_rate` |
| Coherent wait | at most 256 cycles | not built | |
| Bandwidth shares 3:1 | 75/25 within 3 points | not built | |
| Row hits against greedy FR-FCFS | at least 90% | not built | |

## Known issues

- The coherent port and the QoS regulators are not built. Their top-level ports
  are tied inactive, so the default build behaves like the min build apart from
  read forwarding.

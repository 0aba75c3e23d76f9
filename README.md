# Aconcagua-SUL

Aconcagua-SUL is a load-store link controller for accelerator scale-up. One accelerator loads,
stores and runs AXI5 atomics in another accelerator's memory through a switch, over a four-lane
PCS with 256-byte flits. The block is written in SystemVerilog and runs on one 450 MHz clock.

```
                 +-------------------------------- acg_link_endpoint ---------------------------------+
  AXI4           |  acg_ore            request queue                                                  |
  subordinate ---+-> window lookup ---------------+                                                   |
  (AR, AW, W)    |   splitter, W packing          |                                                   |
                 |   tag + granule alloc          v                                                   |   flit TX
                 |        |                   acg_txp ----> acg_dll -------------------------------+--+--> PCS
  AXI4           |        v                  packer,        sequence, ack/nak, replay buffer,      |  |
  subordinate <--+-- acg_rob                 credits        2-stage CRC-32, init epochs            |  |
  (R, B)         |   64 KB response SRAM          ^                                                |  |   flit RX
                 |   per-ID order, timeouts       |              acg_dll <-------------------------+--+--- PCS
                 |        ^                       |                 |                              |  |
                 |        |  responses            |  responses      v                              |  |
                 |        +---------------------- | ----------- acg_rxu (unpacker, credit returns)  |  |
                 |                                |  requests       |                                 |
  AXI4 manager   |   acg_ibc <--------------------+-----------------+                                 |
  (local     <---+-- per-source queues, hazards, atomics, issued-request table                       |
   memory)       |                                                                                    |
  APB, IRQ  <----+-- acg_csr        acg_lpm --> PCS lane mask, request/acknowledge                    |
                 +------------------------------------------------------------------------------------+
```

## Features

- AXI4 subordinate with 1024-bit data: INCR, WRAP and FIXED bursts, narrow and unaligned
  transfers, partial strobes, and the AXI5 atomics AtomicStore, AtomicLoad, AtomicSwap and
  AtomicCompare in every size AXI5 allows.
- 64-entry window table mapping addresses to destination nodes; a miss is answered with
  DECERR without using the link.
- Requests cut at 256-byte boundaries, 512 tags with generations, response space reserved at
  tag allocation, and per-ID reordering in a 64 KB response buffer, with tag timeouts and late
  responses dropped and counted.
- Inbound completer with per-source queues and admission limits, block hazards, posted-write
  ordering, atomics executed as exclusive read, ALU and exclusive write, and responses with the
  local memory's status.
- Dense packing of transactions into flits with per-channel credits, response priority with a
  starvation limit, and no idle flits.
- Data link layer with a two-stage CRC-32 equal to zlib's crc32, sequence numbers, cumulative
  acks and credits, ack control flits, go-back-N replay from a 144-flit payload-only buffer,
  and link initialization with reset-safe epochs.
- PCS lane handshake that brings the link up at x4.
- APB4 registers for node ID, window table, credit grants, admission limits, timers and the
  interrupt. The C register header is `sw/acg_regs.h`.

## Usage

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the endpoint build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and driver faults |
| `make test` | every unit testbench and the two-node top-level testbench |
| `make mutants` | the planted-fault table for the units that have joined it |
| `make ci` | the four targets above; this is the test command that CI runs (17 minutes on 8 cores, about 56 CPU-minutes in all) |
| `make model` | the Murphi models of the link protocol (not in CI) |
| `make synth` | ASAP7 synthesis and slow-corner timing of the endpoint (not in CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, rumur and the OpenROAD flow;
zlib's development package is needed for the CRC reference (`.ci/run` installs it).

## Documents

| File | Content |
| --- | --- |
| `doc/interface.rst` | ports, flit and header layouts, ordering, errors, credits, reset |
| `doc/link_layer.rst` | link-layer protocol and its model checking |
| `doc/registers.rst` | register map |
| `doc/verification.rst` | test plan |
| `doc/design_review.rst` | review findings and the tests that cover them |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| AR accepted to first flit beat, idle x4 | at most 12 cycles | 9 cycles | `make test` (`top/latency`) |
| response flit in to RVALID, idle x4 | at most 10 cycles | 10 cycles | `make test` (`top/latency`) |
| 256-byte remote reads, 1 µs round trip | at least 90% of x4 payload capacity (100.8 bytes per cycle) | 105.4 bytes per cycle, 379.5 Gb/s, 94.1% | `make test` (`top/bandwidth`) |
| width change x4 to x1 and back under traffic | at most 2,000 cycles each way | not measured, width changes are not built | |
| link at x1 or idle at 5% load | at least 80% of the time | not measured, idle and narrow widths are not built | |
| wide register enable activity at 5% load | at most 10% of cycles | not measured | |
| setup slack at 450 MHz, ASAP7 slow corner, before placement | no negative slack | -647 ps (four paths in the reorder unit's ready queue), 1.17 million cells, on the revision before the reorder unit's retire-side check was registered; not yet re-run | `make synth` |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17
slots (its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of
the payload capacity. The synthesis figure was taken with the flow's area-oriented mapping, because the
timing-oriented mapping did not finish in an hour on the whole design.

## Known issues

- Width changes (x2, x1), idle, the traffic predictor and forced widths are not built; the
  power manager brings the lanes up at x4 and holds them. The width-change and power targets
  are therefore not measured.
- The completer-only variant, the counters and the error logs are not built.
- Timing is not shown to be met. The one full synthesis so far found four paths in the reorder
  unit, from the B-drain lookup and the piece RAM into the ready-queue FIFO, missing by up to
  647 ps at the slow corner before placement. The retire-side head check has since been
  registered, which removes those paths; a partial estimate puts the new worst path near the
  clock period, and the full synthesis has not been re-run.
- The design is about 1.17 million cells after synthesis. Large register arrays in the reorder
  unit (tag state), the completer's intake and the packer's transaction queues dominate; they
  have not been moved into RAM wrappers. Layout has not been run.
- A source node held at its admission limit keeps its waiting requests in the completer's
  shared header buffer. A heavily throttled source can fill the buffer and slow other sources,
  because the link credits are per channel and not per source.
- A response whose data is held up between two flits (for example during a replay) stalls the
  R channel for every ID until it completes, because R beat 0 leaves before the rest of the
  response has arrived.
- The tag generation is 3 bits, so a response that arrives eight timeouts late on the same tag
  would be accepted.
- The power manager resets its lane mask to 0000; the link-layer rules require 1111 with the
  request low, which matters once idle is built.
- The two-node reference model accepts only the final value of a FIXED write burst for an
  overlapping read, while the specification allows the value of any beat. No current test
  fails on it, but a timing change can expose it.
- Error injection runs in one top-level test (`top/link_errors`); the directed corner cases
  (sequence wraparound during replay, a lost credit return, a CRC error on the last ack before
  a downshift, a response to a timed-out tag, a reset of one node alone) are not yet run at the
  top level. Coverage and formal proofs are not run yet.

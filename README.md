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
  tag allocation, and per-ID reordering in a 64 KB response buffer. Per destination node, the
  requests and write pieces in flight are held to limits set in ``DST_LIMIT``. A timed-out tag
  is answered with SLVERR and kept out of use until its late response arrives (dropped and
  counted) or the link is initialized again.
- Inbound completer with a 512-entry request header pool, per-source queues, admission limits
  and hold limits, block hazards, posted-write ordering, atomics executed as exclusive read,
  ALU and exclusive write, and responses with the local memory's status. Every local read has
  its own ARID and a 256-byte slot in a 32 KB read-return buffer, so local memory may return
  reads of different IDs out of order and interleave their beats.
- Dense packing of transactions into flits with per-channel credits, response priority with a
  starvation limit, and no idle flits.
- Data link layer with a two-stage CRC-32 equal to zlib's crc32, sequence numbers, cumulative
  acks and credits, ack control flits, go-back-N replay from a 144-flit payload-only buffer,
  link initialization with reset-safe epochs, and a link protocol error (logged, interrupt,
  link re-initialized) for a CRC-good flit that breaks the slot rules.
- Power manager with a traffic-history predictor, forced widths, the width handshake with the
  peer at flit boundaries (x4, x2, x1), idle per side, and the PCS lane handshake. Sequence,
  credit and replay state are kept across every change. The predictor is off after reset
  (``PM_CTRL.PREDICT``), so the link stays at x4 until software enables it.
- APB4 registers for node ID, window table, credit grants, admission, destination and hold
  limits, timers, power settings, the first-error log and the interrupt. The C register header
  is `sw/acg_regs.h`.

## Usage

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the endpoint build |
| `make elab` | Yosys reads the whole design and checks for latches, loops and driver faults |
| `make test` | every unit testbench and the two-node top-level testbench |
| `make mutants` | the planted-fault table for the units that have joined it |
| `make ci` | the four targets above; this is the test command that CI runs (12 minutes on 8 cores and about 38 CPU-minutes for `.ci/run` on a clean clone; not timed on 2 cores) |
| `make model` | the Murphi models of the link protocol (not in CI) |
| `make synth` | ASAP7 synthesis and slow-corner timing of the whole endpoint (not in CI) |
| `make synth-units` | the same for each unit as its own top, three at a time, with a table of cells, area and slack (not in CI) |
| `make synth-hier` | the whole endpoint with the units kept as hierarchy, for cells per unit (not in CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy, rumur and the OpenROAD
flow; zlib's development package is needed for the CRC reference (`.ci/run` installs it). A
test listed in `dv/known_failures.txt` is run and reported as KNOWN when it fails, without
failing `make test`; each such line is also a known issue below. `scripts/power_probe.sh`
regenerates the register list of `dv/top/acg_tb_power_probe.sv` after a design change.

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
| 256-byte remote reads, 1 µs round trip, four memory channels | at least 90% of x4 payload capacity (100.8 bytes per cycle) | 105.5 bytes per cycle, 94.1% | `make test` (`top/bandwidth`) |
| width change x4 to x1 under full traffic, 1,000-cycle PCS delay | at most 2,000 cycles | 1,242 cycles, no loss | `make test` (`top/width_change`) |
| width change x1 to x4 under full traffic | at most 2,000 cycles | 1,267 cycles, no loss | `make test` (`top/width_change`) |
| link at x1 or idle at 5% load, predictor on | at least 80% of the time | 17.9% (missed) | `make test` (`top/power`) |
| largest wide-register enable share at 5% load | at most 10% of cycles | 38.1%, packer `past_slots` (missed) | `make test` (`top/power`) |
| OpenSTA power from simulation activity | reported beside the power proxy | not run | |
| setup slack at 450 MHz, ASAP7 slow corner, before placement | no negative slack | per unit, each its own top, on the design before this revision: acg_dll -109 ps (a replay RAM address with an unbuffered fan-out to 16 macros, from a register input); acg_ibc -286 ps (from the unpacker's slot routing input to the write-data staging and intake assembly registers, 36 to 41 levels); acg_rob +99 ps with the area-oriented mapping; acg_txp +345 ps, acg_ore +439 ps, acg_rxu +556 ps, acg_csr +1,010 ps; the revised design is not yet synthesized | `make synth-units` |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17
slots (its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of
the payload capacity. Cell counts of the units before this revision, each synthesized as its
own top: acg_rob 338,903 (area-oriented mapping), acg_ibc 330,890, acg_txp 120,201, acg_dll
58,831 (with 16 replay RAM macros), acg_csr 38,854, acg_ore 38,185, acg_rxu 6,914. The
synthesis of acg_rob and acg_ibc with the timing-oriented mapping took more than 30 minutes
each.

## Known issues

- The power proxy is missed in the merged design. At 5% offered load with the predictor on,
  the link is at x1 or idle 17.9% of the time against 80%, and the packer's `past_slots`
  register loads in 38.1% of cycles against 10%. The power manager alone reached 96.8% at x1
  or idle, with the link layer's transmit beat registers at 17.3%, before the request-engine
  limits and the reworked channel model were merged; the cause of the difference has not been
  found. `top/power` is listed in `dv/known_failures.txt`. OpenSTA power from simulation
  activity has not been run.
- Timing is not shown to be met. The per-unit synthesis of the design before this revision
  found -109 ps in the link layer, on a replay RAM address that fans out to 16 macros without
  buffers, and -286 ps in the completer, from the unpacker's slot routing into the
  write-data staging and intake assembly registers. Both start at unit inputs, whose 30%
  input delay budget is pessimistic for paths that start at registers in the whole design.
  The revised design has not been synthesized, and layout has not been run.
- The design was about 1.17 million cells after synthesis. The completer intake, header pool
  links and read-return data, and the packer's waiting transactions, now sit in RAM wrappers.
  The packer's store is 8 entries deep on 128-entry register-file macros, so its area grew
  rather than shrank. The reorder unit's tag state is still in flops.
- The completer-only variant and the counters are not built.
- A response whose data is held up between two flits (for example during a replay) stalls the
  R channel for every ID until it completes, because R beat 0 leaves before the rest of the
  response has arrived.
- A full issued-request table (128 entries) or all eight atomic slots busy stalls issue for
  every source. Strict isolation on the read path needs admission limits that sum to at most
  128; the default limit of 128 per source does not.
- `top/width_last_ack` does not reach the path in which a duplicate is dropped and acked,
  because later payload flits carry the cumulative ack. The path is covered by `dll/dup_ack`.
- The two-node test in which one node's local memory stalls for many timeout periods is not in
  the suite.
- Coverage and formal proofs are not run yet.

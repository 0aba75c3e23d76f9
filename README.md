# Aconcagua-SUL

Aconcagua-SUL is a load-store link controller for accelerator scale-up. One accelerator loads,
stores and runs AXI5 atomics in another accelerator's memory through a switch, over a four-lane
PCS with 256-byte flits. The block is written in SystemVerilog and runs on one 450 MHz clock.

Two variants are built from one source. The endpoint (`acg_link_endpoint`, `rtl/endpoint.f`)
has every unit shown below. The completer-only variant (`acg_link_completer`,
`rtl/completer.f`) is for a pooled-memory node: it has no AXI subordinate port and leaves out
`acg_ore` and `acg_rob`, so it serves the peer's requests and sends responses only.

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
  limits, timers and power settings; a first-error log with the failing header for each of
  eleven error classes; counters of flits by kind, replays, naks, CRC errors, timeouts, late
  responses, width changes, cycles at each width and admission stalls per source; and a
  14-source interrupt. The C register header is `sw/acg_regs.h`.
- AXI protocol checks at the subordinate (reserved burst, illegal WRAP, 4 KB crossing, illegal
  atomic, misplaced WLAST) and a credit check on everything the peer sends.
- Completer-only variant: a response that reaches it is dropped and counted, and its credits
  are returned.

## Usage

| Command | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | every unit testbench and the two-node top-level testbench, built once with two endpoints (`dv/top`) and once with node B as the completer-only variant (`dv/top_completer`) |
| `make mutants` | the planted-fault table for the units that have joined it |
| `make ci` | the four targets above; this is the test command that CI runs (32 minutes on 8 cores shared with other jobs and about 80 CPU-minutes for `.ci/run` on a clean clone; not timed on 2 cores, where the two top-level testbench builds, each about 15 minutes of one compiler process, run in turn) |
| `make model` | the Murphi models of the link protocol (not in CI) |
| `make synth` | ASAP7 synthesis of every unit as its own netlist and of the glue above them, then slow-corner timing of both builds linked from those netlists, with cells per sub-module (not in CI) |
| `make synth-units` | each unit in `UNITS` synthesized and timed as its own top, with the SDC's port budgets and again after the flow's repair (not in CI) |
| `make power` | OpenSTA power of the linked endpoint with node A's activity from `top/power`, taken over 20,000 cycles as SAIF (not in CI; `syn/power.sh` also takes one unit's netlist) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy, rumur and the OpenROAD
flow; zlib's development package is needed for the CRC reference (`.ci/run` installs it). A
test listed in `dv/known_failures.txt` is run and reported as KNOWN when it fails, without
failing `make test`; each such line is also a known issue below. `scripts/power_probe.sh`
regenerates the register list of `dv/top/acg_tb_power_probe.sv` after a design change.

The endpoint is too large for one synthesis run on a 24 GB machine, so `make synth` builds it
in parts. Every unit is synthesized by the stock OpenROAD flow as its own top, with its direct
sub-modules kept as hierarchy so that cells can be counted per sub-module. acg_rob and acg_ibc
are mapped for area (`SYNTH_AREA_UNITS`), the others for speed. The glue above the units
(`acg_core` and the top) is synthesized once per build with the units as black boxes. This run
also elaborates every unit without overrides and fails if a unit instance gets other parameter
values, because the unit netlists are built with the defaults. Both builds therefore use the
same unit netlists. OpenSTA reads the netlists, links each top and times it at the slow corner
with `syn/constraints.sdc`. `SYNTH_JOBS` units (two by default) are synthesized at a time. The
report of each build is `build/syn/<top>/summary.rpt`. It gives cells and area per instance down
to the units' sub-modules, the worst setup slack and paths, the worst path that starts and ends
inside each unit, and the worst path that leaves each unit through its ports. Reset paths are
left out before placement.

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
| width change x4 to x1 under full traffic, 1,000-cycle PCS delay | at most 2,000 cycles | 1,244 cycles, no loss | `make test` (`top/width_change`) |
| width change x1 to x4 under full traffic | at most 2,000 cycles | 1,267 cycles, no loss | `make test` (`top/width_change`) |
| link at x1 or idle at 5% load, predictor on | at least 80% of the time | 96.8% | `make test` (`top/power`) |
| largest wide-register enable share at 5% load | at most 10% of cycles | 8.7%, packer `slots_r` | `make test` (`top/power`) |
| OpenSTA power from simulation activity | reported beside the power proxy | whole endpoint not obtained (`make synth` has not been run to the end, see known issues); acg_rob netlist alone with node A's activity over cycles 50,000 to 70,000 of `top/power`, on the design before the power manager's drain fix: 114.6 mW (internal 107.5, switching 0.44, leakage 6.61, of which 97.9 in the RAM macros, whose models charge a fixed energy on every clock edge), 99.9% of flop outputs annotated | `syn/power.sh` on the acg_rob netlist, before `make power` took the linked endpoint |
| setup slack at 450 MHz, ASAP7 slow corner, before placement | no negative slack | each unit as its own top, with 30% input and output delay budgets: acg_txp -2,008 ps (register to register -1,475 ps, -48 ps after the flow's buffering and sizing); acg_ibc -86 ps with the speed mapping (-479 ps with the area mapping, +102 ps after repair); acg_rob -15 ps (area mapping, +14 ps after repair); acg_dll +271 ps, acg_ore +240 ps, acg_rxu +577 ps, acg_lpm +840 ps, acg_csr +977 ps. The linked endpoint is not timed yet (see known issues). Linked without acg_rob, acg_ibc, acg_ore, acg_csr and acg_rxu, the rest gives -1,812 ps at the same packer path (27 levels, `acg_txp_store` count to the body RAM read address) and -1,611 ps as the worst path between units (acg_dll payload queue count into the same read address, 24 levels). acg_lpm `o_pay_hold` into that address gives -1,582 ps | `make synth-units`; the partial link by OpenSTA with `syn/timing.tcl` on the netlists of `make synth` |
| cells | reported per unit | each unit as its own top: acg_ibc 351,830 (area mapping), acg_rob 333,628 (area mapping), acg_txp 115,398, acg_dll 67,354, acg_csr 55,226, acg_ore 50,326, acg_rxu 9,148, acg_lpm 1,425; about 980,000 in all. Per sub-module from `make synth`, see below | `make synth-units` |
| completer-only variant: latency and bandwidth served to an endpoint | as for the endpoint | 9 and 10 cycles, 105.5 bytes per cycle | `make test` (`top_completer/latency`, `top_completer/bandwidth`) |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17
slots (its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of
the payload capacity. Every unit passes 40,000 cells except acg_rxu and acg_lpm, so a layout
must run unit by unit. The whole endpoint's flat synthesis ran out of memory in ABC's area
mapping with 717,692 generic gates (8.8 GB for ABC and 5.3 GB for Yosys). The unit figures
were taken on each unit as it stood on its own line of work, before the last merges of this
revision (error reports, registered replay store and completer intake), so each may differ
slightly from the units on this branch.

`make synth` writes cells per sub-module in the cells-per-instance section of
`build/syn/acg_link_endpoint/summary.rpt`. The table below was taken the same way, by linking
the unit netlists of `make synth` that had finished, so the other units are missing. A unit keeps its sub-modules apart in this flow, so logic is not optimized across
their ports, and acg_dll has 82,084 cells here against 67,354 as one flat top.

| Instance | Module | Cells | Area (µm²) |
| --- | --- | --- | --- |
| `u_core/u_dll` | acg_dll | 82,084 | 33,831 |
| `u_core/u_dll/u_init` | acg_dll_init | 481 | 69 |
| `u_core/u_dll/u_replay` | acg_dll_replay | 12,647 | 23,736 |
| `u_core/u_dll/u_rx` | acg_dll_rx | 29,805 | 4,437 |
| `u_core/u_dll/u_tx` | acg_dll_tx | 37,606 | 5,378 |
| `u_core/u_lpm` | acg_lpm | 1,745 | 229 |
| `u_core/u_lpm/u_predict` | acg_lpm_predict | 1,454 | 191 |
| `u_core/u_txp` | acg_txp | 116,002 | 22,846 |
| `u_core/u_txp/u_credit` | acg_txp_credit | 1,536 | 186 |
| `u_core/u_txp/u_store` | acg_txp_store | 58,642 | 16,445 |

## Known issues

- Timing is not met. Each unit synthesized as its own top fails in three places. The packer
  (acg_txp) fails by 2,008 ps from its link-reset input and by 1,475 ps register to register:
  the pop decision (eligibility, channel choice, length compares) steers the store's read
  address, which drives 36 register-file macros through unbuffered nets; after the flow's
  buffering 48 ps remain. The fix is to decide the store's RAM read from registered state
  (a prefetched body per channel). The completer (acg_ibc) fails by 86 ps from its epoch
  input through the response stage's epoch compare into a select with a fan-out of 33
  (`acg_ibc_rsp.sv`, `c1_keep` to `c0_go`), and the reorder unit (acg_rob) by 15 ps on tag
  allocation into the ready queue. The two paths found by the previous synthesis (the replay
  store address and the completer intake) were fixed and meet timing; the packer path came
  with the packer's RAM store and has not been worked on.
- `make synth` has not been run to the end on this revision. On a machine shared with other
  jobs (load average above 40 on 8 cores), the area mapping of acg_rob and acg_ibc had not
  finished after about two hours, so neither build has been timed linked and the
  cell count of the endpoint is still the sum of the units.
- OpenSTA power of the whole endpoint has not been obtained. The one figure (acg_rob) was
  taken with activity from the design before the power manager's drain fix, and most of it
  is the fixed per-clock energy of the RAM macro models.
- The power proxy has little margin: the busiest wide registers (the packer's open beat and
  the link layer's receive flit registers) load in 8.7% of cycles against 10%. The link layer
  takes each packed beat at once, so beats are not held open at x1 to fill densely.
- The reorder unit's tag state is still in flops, and acg_ibc, acg_rob and acg_txp are each
  over 100,000 cells.
- A response whose data is held up between two flits (for example during a replay) stalls the
  R channel for every ID until it completes, because R beat 0 leaves before the rest of the
  response has arrived.
- A full issued-request table (128 entries) or all eight atomic slots busy stalls issue for
  every source. Strict isolation on the read path needs admission limits that sum to at most
  128; the default limit of 128 per source does not.
- A width change under link errors can take longer than 2,000 cycles: when a replayed flit is
  lost at x1 while a nak is outstanding, recovery waits for the nak repeat timer (4,784 cycles
  seen once in a run outside the suite). The 2,000-cycle target is measured on a clean link.
- Two reports of one error class in the same cycle (a window miss and a completer DECERR, an
  illegal-request SLVERR and an atomic past its retry limit, an address-channel violation and
  a misplaced WLAST) log one report and pulse the event once.
- A peer reset sets `PEER_RESET` only, not `LINK_DOWN`, and is logged in the link-down log.
  Writing a `GRANT_*` register while the link initializes can make the credit check disagree
  with the grant the peer recorded, so grants are written only with `CTRL.LINK_EN` clear.
- The register block's unit testbench was written with its RTL. The top-level register tests
  were written from the documents only, and some log causes are reached only in unit tests
  (see the test plan). The counter wrap test presets counters through internal names.
- `top/width_last_ack` does not reach the path in which a duplicate is dropped and acked,
  because later payload flits carry the cumulative ack. The path is covered by `dll/dup_ack`.
- The planted-fault table holds 27 rows, short of 30, because rows whose lines were rewritten
  have left it and later draws may only add units that have no rows.
- Coverage and formal proofs are not run yet, and layout has not been run.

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
| `make lint` | Verilator `-Wall` and slang on both builds, with Verilator run once on the RAM models and once with the macros as black boxes |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | every unit testbench and the two-node top-level testbench, built once with two endpoints (`dv/top`) and once with node B as the completer-only variant (`dv/top_completer`) |
| `make coverage` | every test of `make test`, built with Verilator line coverage of `rtl/`, from which the line and branch figures are taken; fails as `make test` does, and also on a unit under 90% of lines or branches or on a cover point of the test plan that no test reached |
| `make formal` | the SymbiYosys proofs of the test plan, `JOBS` at a time (two unless set, and every core under `.ci/run`); anything but PASS fails |
| `make mutants` | the planted-fault table, each row applied to a copy and run against its test |
| `make ci` | `make lint`, `make elab`, `make coverage`, `make formal` and `make mutants`; this is the test command that CI runs (`.ci/run`). The tests run once, in `make coverage` |
| `make model` | the Murphi models of the link protocol (not in CI) |
| `make synth` | ASAP7 synthesis of every unit as its own netlist and of the glue above them, then slow-corner timing of both builds linked from those netlists, with cells per sub-module (not in CI) |
| `make synth-units` | each unit in `UNITS` (by default `SYNTH_UNITS`) synthesized and timed as its own top, with the SDC's port budgets and again after the flow's repair (not in CI) |
| `make power` | OpenSTA power of the linked endpoint with node A's activity from `top/power`, taken over 20,000 cycles as SAIF (not in CI) |
| `make pnr` | layout of each entry of `UNITS` in turn with the stock OpenROAD flow, and one result line per run (not in CI) |
| `make gls` | `top/smoke` on a synthesized netlist with the platform's cell models (not in CI) |
| `make gls-reset` | a netlist started from X in Icarus, checked to leave reset with every control output known (not in CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices and bitwuzla,
eqy, rumur, Icarus Verilog and the OpenROAD flow, and jq for `scripts/power_probe.sh`; zlib's
development package is needed for the CRC reference. A test listed in
`dv/known_failures.txt` is run and reported as KNOWN when it fails, without failing `make test`;
each such line is also a known issue below. It is empty in this revision. Each top-level
test is its own process in the testbench, so Verilator compiles the tests apart, and the generated
C++ is split into small files. `.ci/run` installs zlib's development package and ccache, which
`make mutants` uses to share compiled files between its copies of the tree. On this revision
`.ci/run` passed on a fresh clone with an empty home folder in 50 minutes (2,983 s), with all
eight cores of a machine that also ran layouts and a gate-level build: coverage took 2,027 s
(the two-endpoint testbench 1,222 s of it), formal 156 s and mutants 687 s. That is over the
30-minute aim, and the run has not been timed on two idle cores. `scripts/power_probe.sh` regenerates the register list of
`dv/top/acg_tb_power_probe.sv` from the Yosys netlist after a design change.

## Documents

| File | Content |
| --- | --- |
| `doc/interface.rst` | ports, flit and header layouts, ordering, errors, credits, reset |
| `doc/link_layer.rst` | link-layer protocol and its model checking |
| `doc/registers.rst` | register map |
| `doc/verification.rst` | test plan, coverage and formal proofs |
| `doc/design_review.rst` | review findings and the tests that cover them |
| `doc/implementation.rst` | synthesis, layout and gate-level runs in detail |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| AR accepted to first flit beat, idle x4 | at most 12 cycles | 10 cycles | `make test` (`top/latency`) |
| response flit in to RVALID, idle x4 | at most 10 cycles | 10 cycles | `make test` (`top/latency`) |
| 256-byte remote reads, 1 µs round trip, four memory channels | at least 90% of x4 payload capacity (100.8 bytes per cycle) | 105.5 bytes per cycle, 94.2% | `make test` (`top/bandwidth`) |
| width change x4 to x1 under full traffic, 1,000-cycle PCS delay | at most 2,000 cycles | 1,243 cycles, no loss | `make test` (`top/width_change`) |
| width change x1 to x4 under full traffic | at most 2,000 cycles | 1,267 cycles, no loss | `make test` (`top/width_change`) |
| link at x1 or idle at 5% load, predictor on | at least 80% of the time | 96.8% | `make test` (`top/power`) |
| largest wide-register enable share at 5% load | at most 10% of cycles | 8.8%, packer `slots_r` | `make test` (`top/power`) |
| OpenSTA power from simulation activity | reported beside the power proxy | 336.2 mW for node A's endpoint over cycles 50,000 to 70,000 of `top/power` at the slow corner, before placement: internal 314.4, switching 2.8, leakage 19.0 mW. The RAM macros take 271.0 mW, because their models charge a fixed energy on every clock edge whatever the activity; flops take 58.5 and other logic 7.0 mW. 134,887 of 134,924 flop outputs and 15.2% of all nets were annotated from the SAIF | `make power` |
| completer-only variant: latency and bandwidth served to an endpoint | as for the endpoint | 10 and 10 cycles, 105.5 bytes per cycle | `make test` (`top_completer/latency`, `top_completer/bandwidth`) |
| line and branch coverage of `rtl/` | at least 90% each | 100% of lines (3,410) and 98.3% of branches (15,326 of 15,592), every unit at least 92.4% of branches; all cover points reached | `make coverage` |
| planted faults | 30 rows, each killed or proved equivalent, at most two waived | 30 rows: 27 killed, 1 proved equivalent by eqy, 2 waived with their reasons | `make mutants` |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17 slots
(its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of the payload
capacity. The measured figure can come out slightly above it, because data that the reorder unit
already holds when the count starts is counted (see the test plan). The figures of `make test`, `make coverage` and `make mutants` above were taken in
the run of `.ci/run` on this revision. `make power` was run on this revision's netlist from `make synth`, with the
activity of `top/power` (23 December 2026).

## Synthesis and timing

The endpoint is too large for one synthesis run on a 24 GB machine, so `make synth` synthesizes
every unit as its own netlist with the stock OpenROAD flow, and the glue above the units once per
build. OpenSTA links both builds from the same unit netlists and times them at the slow corner
with `syn/constraints.sdc`. The figures below come from a run of `make synth` on this revision.

| Figure | Endpoint, linked | Make target |
| --- | --- | --- |
| cells, area | 1,020,651 cells, 223,675 µm² (328 cells of glue) | `make synth` |
| worst setup slack, total negative slack | +58.5 ps, 0 ps, no failing endpoint | `make synth` |
| worst path | +58.5 ps, 53 levels, inside acg_rob: R drain beat (`u_rdrain/beat_valid_r`) into the tag state (`u_tags/state_r`) | `make synth` |
| worst path between units | +94.9 ps, 40 levels, acg_ore write buffer head (`u_wbuf/head_r`) through allocation and `o_alloc` into a reorder list (`queued_r`) | `make synth` |
| unit outputs below 200 ps | one: `o_alloc` of acg_ore (22 levels of allocation logic in acg_ore), +94.9 ps | `make synth` |
| worst path inside each unit | acg_rob +58.5, acg_ore +238.4, acg_ibc +435.9, acg_txp +664.4, acg_dll +846.9, acg_rxu +1,178.3, acg_lpm +1,446.9, acg_csr +1,483.8 ps | `make synth` |
| paths from input ports, to output ports | every path from an input port has at least +360.2 ps, every path to an output port at least +1,086.0 ps | `make synth` |
| completer-only build, linked from the same unit netlists | 694,665 cells, 151,657 µm²; worst slack +360.2 ps (`i_tx_ready` into the replay RAM's write data), no unit output below 200 ps | `make synth` |

Cells per unit and per sub-module are taken from the same run (`make synth`), and the previous
figures from the run of the revision before. Only acg_ore differs. Each of its request fronts
takes its window decision in the cycle after the AXI handshake and queues it with the request,
which adds 3,551 cells, 2,879 of them in the two fronts.

| Unit | Previous | Now | Sub-modules (cells) |
| --- | --- | --- | --- |
| acg_ibc | 343,364 | 343,364 | sched 67,482, rsp 56,682, atomic 54,066, intake 53,146, wbuf 49,773, feeder 34,034, hold 21,340, AW stage 776, skids 729 |
| acg_rob | 260,424 | 260,424 | tags 64,461, intake 43,555, lists 36,235 and 36,273, banks 27,305 and 25,618, rdrain 19,122, bdrain 5,334, free lists 493 and 397, return FIFOs 447 |
| acg_txp | 164,871 | 164,871 | store 110,407, credit 1,427 |
| acg_csr | 85,059 | 85,059 | stall counters 11,261, event counters 3,303, eleven logs 1,090 to 1,093 each |
| acg_dll | 88,227 | 88,227 | tx 43,325, rx 29,833, replay 12,598, init 501 |
| acg_ore | 62,739 | 66,290 | wbuf 23,653, limit 14,253, AR front 9,735, AW front 9,370, arbiter 17 |
| acg_rxu | 10,465 | 10,465 | |

The synthesis flow, the rule for signals between units, the run's time and memory, the
registers on long paths and the causes of the cell counts are described in
[Implementation](doc/implementation.rst).

## Layout

`make pnr` lays out each entry of `UNITS` in turn with the stock OpenROAD flow at 450 MHz. A unit
of at most 40,000 cells is laid out whole and a larger one as its sub-modules, seven of them at
reduced sizes. A run passes when every net is routed, the detailed router reports no DRC
violation, and neither setup nor hold slack is negative at the slow (WC) or the fast (BC) corner.
Runs with many ports are made at the lower core utilization that `syn/pnr_utilization.txt` gives
them, because the pin placer needs a longer die edge. acg_dll_replay, which is mostly RAM
macros, is packed tighter there to shorten its clock trees.

The minimum port delays of `syn/constraints.sdc` changed in this revision (zero on inputs, 50 ps
on outputs, no load on outputs for hold), so that the hold slacks of two joined units add up;
[Implementation](doc/implementation.rst) gives the reasoning and an OpenSTA check of it. A hold
result is a sign-off only under these budgets. The runs below were made with them on this
revision's RTL. Every other run has to be made again, and its earlier result follows in the
second table.

| Run | Cells | Routed | Router DRC | Setup WC / BC | Hold WC / BC | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| acg_dll_init | 501 | every net | 0 | +451.8 / +662.0 ps | +27.3 / +11.6 ps | pass, 4 minutes, 1.2 GB (second attempt; the first stopped at the 40% hold buffer limit at -13.4 ps) | `make pnr UNITS=acg_dll_init` |
| acg_csr_count:COUNT=18 | 3,315 | every net | 0 | +162.9 / +529.0 ps | +41.3 / +7.9 ps | pass, 19 minutes, 3.5 GB | `make pnr UNITS=acg_csr_count:COUNT=18` |
| acg_csr_log | 1,225 | every net | 0 | +924.0 / +1,166.8 ps | +56.6 / +8.7 ps | pass, 13 minutes, 2.6 GB (second attempt; the first stopped at the 40% hold buffer limit at -1.8 ps) | `make pnr UNITS=acg_csr_log` |
| acg_txp_credit | 1,455 | every net | 0 | +602.8 / +991.8 ps | +34.7 / +15.6 ps | pass, 6 minutes, 1.3 GB | `make pnr UNITS=acg_txp_credit` |
| acg_ibc_aw | 587 | every net | 0 | +562.4 / +717.1 ps | +43.5 / +15.5 ps | pass, 4 minutes, 1.2 GB (second attempt; the first stopped at the 40% hold buffer limit at -8.8 ps) | `make pnr UNITS=acg_ibc_aw` |
| acg_rob_bdrain:RELEASE_DEPTH=4 | 5,170 and 4 register-file macros | every net | 0 | +467.5 / +675.9 ps | +43.8 / +2.1 ps | pass, 33 minutes, 3.6 GB | `make pnr UNITS=acg_rob_bdrain:RELEASE_DEPTH=4` |
| acg_rob_free_list:ENTRIES=512,WIDTH=12 | 481 and 4 register-file macros | every net | 0 | +912.8 / +1,147.1 ps | +45.3 / +11.5 ps | pass, 10 minutes, 1.6 GB | `make pnr UNITS=acg_rob_free_list:ENTRIES=512,WIDTH=12` |
| acg_rob_free_list:ENTRIES=256,WIDTH=8 | 354 and 2 register-file macros | every net | 0 | +957.4 / +1,159.0 ps | +28.6 / +10.0 ps | pass, 6 minutes, 1.3 GB | `make pnr UNITS=acg_rob_free_list:ENTRIES=256,WIDTH=8` |
| acg_csr_count:COUNT=64 | 11,525 | every net | 0 | +24.5 / +393.3 ps | +43.9 / +15.9 ps | pass, 68 minutes, 4.6 GB | `make pnr UNITS=acg_csr_count:COUNT=64` |
| acg_rob_tags:TAGS=256 | 30,276 | every net | 0 | -42.6 / +369.7 ps (14 endpoints at WC) | +79.3 / +17.3 ps | fails setup at WC, 242 minutes, 10.7 GB (third attempt, on the tag table without per-tag data flags, continued from global route after the kernel stopped its detailed routing) | `make pnr UNITS=acg_rob_tags:TAGS=256` |
| acg_lpm | 1,651 | every net | 0 | +621.7 / +1,023.7 ps | +36.2 / +11.5 ps | pass, 6 minutes, 1.5 GB, 228 hold buffers | `make pnr UNITS=acg_lpm` |
| acg_dll_tx_out | 6,926 | every net | 0 | +670.2 / +747.2 ps | +45.6 / +4.6 ps | pass at 15% core utilization, 108 minutes, 5.0 GB, 4,719 hold buffers | `make pnr UNITS=acg_dll_tx_out` |
| acg_rob_rdrain | 19,331 and 4 register-file macros | every net | 0 | +296.3 / +593.8 ps | +69.4 / +17.4 ps | pass, 207 minutes, 8.4 GB, 15,693 hold buffers | `make pnr UNITS=acg_rob_rdrain` |
| acg_rxu | 11,351 | every net | 0 | +86.8 / +780.0 ps | +47.6 / +1.4 ps | pass, 67 minutes, 5.1 GB, 5,056 hold buffers | `make pnr UNITS=acg_rxu` |
| acg_dll_rx | 29,783 | every net | 0 | +180.9 / +779.9 ps | +84.0 / +16.0 ps | pass, 97 minutes, 11.9 GB, 13,686 hold buffers | `make pnr UNITS=acg_dll_rx` |
| acg_dll_tx_crc | 18,956 | every net | 0 | +139.7 / +713.4 ps | +40.4 / +1.6 ps | pass, 76 minutes, 7.1 GB, 4,514 hold buffers | `make pnr UNITS=acg_dll_tx_crc` |
| acg_ibc_hold | 17,320 | every net | 0 | +386.7 / +875.1 ps | +62.8 / +1.6 ps | pass, 60 minutes, 5.4 GB, 2,077 hold buffers | `make pnr UNITS=acg_ibc_hold` |
| acg_rob_ready_queue | 12,856 | every net | 0 | +328.0 / +720.1 ps | +64.6 / +19.3 ps | pass, 38 minutes, 4.8 GB, 3,494 hold buffers | `make pnr UNITS=acg_rob_ready_queue` |
| acg_ore_limit | 14,156 | every net | 0 | +52.2 / +726.2 ps | +70.5 / +19.4 ps | pass with hold repaired to a 40 ps margin, 50 minutes, 5.1 GB, 2,719 hold buffers (second attempt; the first, at 20 ps, failed hold at BC by 0.8 ps on 2 endpoints) | `make pnr UNITS=acg_ore_limit` |
| acg_ore_front:IS_WRITE=0 | 9,290 | every net | 0 | +275.0 / +862.7 ps | +74.3 / +2.9 ps | pass at 7% core utilization, 44 minutes, 10.1 GB, 1,899 hold buffers (first run of the front with its window stage; both runs of the earlier front failed hold in clock tree synthesis, best -6.5 ps) | `make pnr UNITS=acg_ore_front:IS_WRITE=0` |
| acg_ore_front:IS_WRITE=1 | 9,308 | every net | 0 | +200.3 / +842.3 ps | +98.9 / +8.1 ps | pass at 7% core utilization with hold repaired to a 40 ps margin, 20 minutes with seven threads, 12.2 GB, 3,790 hold buffers (second run of the front with its window stage; the first, at 20 ps, failed hold at BC by 0.7 ps on one output) | `make pnr UNITS=acg_ore_front:IS_WRITE=1` |
| acg_dll_replay | 12,589 and 16 RAM macros | every net | 0 | +21.9 / +473.7 ps | +89.3 / +0.6 ps | pass with its own floorplan at 55% core utilization, 164 minutes, 12.0 GB, 3,151 hold buffers (third attempt; the two attempts with the stock floorplan, on an earlier revision, failed hold in clock tree synthesis, best -301.9 ps after 3,823 hold buffers) | `make pnr UNITS=acg_dll_replay` |
| acg_ibc_route | 18,577 | every net | 0 | +345.6 / +957.9 ps | +75.4 / +18.9 ps | pass at 25% core utilization, 178 minutes, 7.2 GB, 4,313 hold buffers | `make pnr UNITS=acg_ibc_route` |
| acg_ibc_rsp_wlist | 15,399 | every net | 0 | +132.6 / +496.3 ps | +58.2 / +17.6 ps | pass, 64 minutes (detailed routing with three threads), 5.0 GB, 2,421 hold buffers (continued from global route after the machine ran out of memory in its first detailed routing) | `make pnr UNITS=acg_ibc_rsp_wlist` |
| acg_ibc_rsp_select | 17,240 and 2 register-file macros | every net | 0 | +245.0 / +563.8 ps | +58.8 / +6.6 ps | pass, 72 minutes (detailed routing with three threads), 6.3 GB, 6,255 hold buffers | `make pnr UNITS=acg_ibc_rsp_select` |
| acg_rob_bank | 25,877 and 8 RAM macros | every net | 0 | +2.5 / +547.4 ps | +49.7 / -0.5 ps (3 endpoints at BC) | fails hold at BC, 83 minutes (detailed routing with three threads), 14.4 GB, 10,612 hold buffers in clock tree synthesis (second attempt, with the RAM floorplan of acg_dll_replay at 40% core utilization; the first, with the stock floorplan, stopped at the buffer limit in clock tree synthesis at -107.7 ps after 31,171 hold buffers) | `make pnr UNITS=acg_rob_bank` |
| acg_dll_tx_frame | 14,909 | every net | 0 | +31.6 / +401.3 ps | +72.8 / +10.3 ps | pass at 25% core utilization, 121 minutes (detailed routing with three threads), 8.5 GB, 13,325 hold buffers (continued from global route after the machine ran out of memory in its first detailed routing) | `make pnr UNITS=acg_dll_tx_frame` |
| acg_ibc_atomic:POOL=4 | 30,800 | every net | 0 | +275.6 / +560.3 ps | +86.2 / +16.1 ps | pass, 184 minutes (detailed routing with three threads), 10.6 GB, 13,026 hold buffers (continued from global route after the machine ran out of memory in its first detailed routing) | `make pnr UNITS=acg_ibc_atomic:POOL=4` |

The small units' outputs are padded with hold buffers up to the neighbour's 150 ps tree, which
took three runs past the earlier limit of 40% of the instance count; `syn/pnr.sh` now allows as
many buffers as instances. The kernel stopped the detailed routing of acg_rob_tags:TAGS=256
when the machine ran out of memory beside `make synth`.

Earlier runs, under the earlier minimum port delays of 5% of the period on inputs and outputs.
The hold figures of these runs do not compose across unit boundaries, and the runs of
acg_rob_intake and acg_rob_tags are also of RTL that has changed since.

| Run | Cells | Routed | Router DRC | Setup WC / BC | Hold WC / BC | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| acg_txp_store:NUM_VC=1,DEPTH=2 | 27,571 | not reached | not reached | not reached | stopped at the 40% buffer limit after 13,410 hold buffers (4,869 endpoints) | fails in clock tree synthesis at 15% core utilization (first attempt) | `make pnr UNITS=acg_txp_store:NUM_VC=1,DEPTH=2` |
| acg_ibc_wbuf:BANKS=1 | 21,002 and 9 RAM macros | not reached | not reached | not reached | not reached | fails in detailed placement at 40% core utilization, output buffers not placed (first attempt) | `CORE_UTILIZATION=40 make pnr UNITS=acg_ibc_wbuf:BANKS=1` |
| acg_rob_intake | 28,707 and 4 register-file macros | every net | 0 | +223.4 / +656.0 ps | +46.9 / +16.7 ps | pass at 25% core utilization, 96 minutes, 14.1 GB, 6,787 hold buffers (second attempt; the first failed in pin placement at 40%) | `make pnr UNITS=acg_rob_intake` |
| acg_rob_tags:TAGS=256 | 30,774 | every net | 0 | -67.5 / +357.3 ps (83 endpoints at WC) | +73.3 / +17.2 ps | fails setup at WC, 74 minutes, 11.2 GB, 1,943 hold buffers (second attempt, on the reworked tag table, continued from global route after the kernel stopped its detailed routing; the first attempt failed by -88.4 ps on 9 endpoints) | `make pnr UNITS=acg_rob_tags:TAGS=256` |

Cells are counted after the flow's synthesis, before buffering and hold repair. Run times are
wall-clock times with two threads (three in detailed routing where the table says so) on a
machine shared with other jobs, and they grow when the machine runs more jobs than it has
cores. The runs in neither table have not been made to the end: the intake's acg_ibc_accept
and the response generator's data part acg_ibc_rsp_data, each at most 25,118 cells, acg_ore_wbuf, acg_ibc_feeder:W_DEPTH=3,
acg_ibc_sched:SOURCES=32,ISSUED=64 and acg_rob_list:ID_W=7. Earlier runs of acg_rob_list and
acg_ore_wbuf were stopped in detailed routing or earlier, because the machine ran out of memory
beside larger runs, and their last runs were stopped in routing when the time set for the runs
ended. Two
runs of acg_rob_intake under the present budgets were stopped in detailed routing for the same
reason.

The corner report took its worst slack from the first clock group only until 21 December 2026,
and `syn/pnr_report.sh` judged a run by that slack alone. Both now use every group, and a run
with any failing endpoint fails. The runs of that day were reported again from their routed
databases, which changed the setup figures of acg_dll_init, acg_ibc_aw and the two reorder
drains and turned acg_rob_tags from a pass into a failure. Its nine endpoints at WC are
combinational paths from input ports to output ports (`i_claim_tag` to `o_timeout`, -88.4 ps),
which have 40% of the period between the two port delays. The earlier runs marked in the table
counted failing endpoints over every group and had none, so they still pass, but their worst
slacks may be lower than shown.

The port constraints, the split of each unit into runs, the reduced sizes, the clock insertion
delays, the analyses of the failing runs and the gate-level runs are described in
[Implementation](doc/implementation.rst).

## Gate level

| Check | Last run | Result | Make target |
| --- | --- | --- | --- |
| whole endpoint netlist from X in Icarus, every control output known after reset | 23 December 2026, netlist of this revision from `make synth` (the glue and the eight unit netlists) | pass, 3,600 control bits known over 200 cycles, 4.3 minutes, 10.7 GB peak resident | `make gls-reset` |
| the same, on this revision's RTL with the glue and seven units from `make synth` on the revision before and acg_ore from `make synth-units UNITS=acg_ore` | 22 December 2026 | pass, 3,600 control bits known over 200 cycles, 3.5 minutes, 10.8 GB | `make gls-reset` with `GLS_NETLIST` |
| `top/smoke` with the whole endpoint as netlist in both nodes | 22 December 2026, netlist of the revision before this one | no result: stopped after 8 minutes in the build of the acg_rob library (two Verilator processes of 6.1 and 2.5 GB), when the available memory of the machine fell below 3 GB beside layout runs | `make gls` |
| `top/smoke` with acg_txp as netlist and the rest as RTL | 21 December 2026 | pass | `make gls` with `GLS_NETLIST` and `GLS_RTL` |

## Known issues

- One signal between units, `o_alloc` from acg_ore to acg_rob, has +94.9 ps in `make synth`,
  below the 200 ps that unit-by-unit layout needs. Registering it would delay the reorder unit's
  record of a tag allocation by a cycle.
- The power figure is dominated by the RAM macro models, which charge a fixed energy on every
  clock edge, so it says little about the design's activity. It is taken before placement,
  with no clock tree and no wire load.
- The tag table's state update is the design's worst path in `make synth`, at +58.5 ps (53
  levels from the R drain's beat), since its claim and release writes were decoded per tag to
  take the state decode off its port-to-port paths for unit layout.
- The endpoint has 1,020,651 cells in `make synth`, and acg_ibc, acg_rob and acg_txp are each
  over 100,000. The flow maps no clock-gating cells, so every flop's enable costs a multiplexer.
- The packer's two body stores (9,216 bits each) and the completer's atomic slot payload (8
  entries of 864 bits) stay in flops although each is over 4,096 bits, because they are written
  and read by several ports in one cycle.
- Layout is incomplete (`make pnr`, see Layout). Under this revision's port budgets and RTL 26
  runs pass, two fail, and 9 are still to be made; the earlier results of three of these rest
  on budgets whose hold figures do not compose. acg_rob_tags:TAGS=256 fails setup at WC
  after three attempts, best -42.6 ps on 14 endpoints (third attempt, this revision), on paths
  from a drain's tag port through the one-bit 256-way select of the tag state to
  `o_r_release_free` and into the per-tag state update. acg_rob_bank fails hold at BC after two attempts, best
  -0.5 ps on 3 endpoints (second attempt, with the RAM floorplan of the replay buffer), and
  has +2.5 ps of setup at WC. Under the earlier budgets
  acg_txp_store:NUM_VC=1,DEPTH=2 stopped at the hold buffer limit of 40% in clock tree synthesis
  (first attempt), and acg_ibc_wbuf:BANKS=1 failed detailed placement at 40% core utilization
  (first attempt). Five passing runs end with less
  than 2.5 ps of hold slack at BC (acg_dll_replay +0.6 ps, acg_rxu +1.4 ps, acg_dll_tx_crc and
  acg_ibc_hold +1.6 ps, acg_rob_bdrain +2.1 ps).
- A grant register can be rewritten while the link is up or initializing, by clearing
  `CTRL.LINK_EN`, writing the grant and setting it again. Later init flits then advertise the
  new grant, which a peer that is already up does not take, so a smaller grant is checked
  against the larger one the peer keeps to, and the link is taken down as a credit overflow.
- An R beat of a transfer wider than 16 bytes whose address is not aligned to its size carries,
  in the chunks of its aligned window below the address, whatever an earlier response left in
  that granule. The specification leaves those bytes undefined, but they can hold another
  request's data. Found by reading `acg_rob_intake` and `acg_rob_rdrain`, not by a test.
- `make gls` has not passed on the whole endpoint. With each unit as one block, `top/smoke`
  passes with the packer as netlist and the other units as RTL. On the netlist of the revision
  before this one the whole-endpoint run was stopped in the build of the acg_rob library, before acg_ibc and the
  test, when the available memory of the machine fell below 3 GB beside layout runs. The build
  of one unit library holds two Verilator processes at once (6.1 and 2.5 GB for acg_rob), and
  acg_ibc has the larger netlist.
- `.ci/run` has not been timed on two idle cores for this revision (see Usage).
- A power register is checked to take effect within a bound (`top/power_register_timing`), not
  in the exact cycle after its write, because the specification gives no cycle count from a
  power register to the ports.
- The completer intake's `WORDS` parameter exists to size layout runs. Below its default of 2,
  a mask slot for the second word is dropped.
- The power proxy has little margin. In `top/power` (`make test`) the busiest wide register (the
  packer's open beat) loads in 8.8% of cycles against 10%, and the link layer's and unpacker's
  slot registers in 8.7%.
  The link layer takes each packed beat at once, so beats are not held open at x1 to fill
  densely.
- A response whose data is held up between two flits (for example during a replay) stalls the
  R channel for every ID until it completes, because R beat 0 leaves before the rest of the
  response has arrived.
- A full issued-request table (128 entries) or all eight atomic slots busy stalls issue for
  every source. Strict isolation on the read path needs admission limits that sum to at most
  128; the default limit of 128 per source does not.
- A width change under link errors can take longer than 2,000 cycles. When a replayed flit is
  lost at x1 while a nak is outstanding, recovery waits for the nak repeat timer. No test of the
  suite measures this case, and the 2,000-cycle target is measured on a clean link
  (`top/width_change`).
- With `RSP_GRANT_LIMIT` set to 0, every turn goes to a waiting request, so a steady stream of
  requests starves the responses. The formal progress proof leaves that setting out.
- A peer reset sets `PEER_RESET` only, not `LINK_DOWN`, and is logged in the link-down log.
- A channel that stops delivering flits goes undetected while a side has no payload flit
  unacknowledged, and also while it holds payload for a lane change, because its replay and nak
  timers stop then. Requests to the peer then wait for `TAG_TIMEOUT`, and for ever when it is 0.
  `top/stress_recovery` met the first case on a link whose only request-header credit was held
  at the peer by an admission limit of 0; the second was found by reading the link-layer rules.
- The specification does not say from which cycle before a link down a response that has
  arrived is failed with SLVERR instead of returning its data. `top/epoch_response_edge` and
  `top/epoch_replay_edge` accept either answer near the edge (a response two cycles ahead of a
  peer's init flit was failed, three cycles ahead returned) and require exactly one.
- The register chapter gives no outcome for `PM_THRESHOLD.LOWER` above `UPPER`, for `PM_IDLE`
  0, or for a `REPLAY_TIMEOUT` at or below the acknowledge round trip, and no test sets them.
- The specification gives no bound on the time from a link down or peer reset to link up.
  `top/stress_recovery` checks a bound that it computes from the link-layer rules.
- The assertion `a_stale_matches_epoch` in `acg_ibc_rsp_select` compares 8-bit epochs, so it
  would fire if the link were initialized 255 times while one older read was still open at
  local memory. The response is dropped correctly in that case.
- The register block's unit testbench was written with its RTL. The top-level register tests
  were written from the documents only, and some log causes are reached only in unit tests
  (see the test plan). The counter wrap test presets counters through internal names.
- `top/width_last_ack` does not reach the path in which a duplicate is dropped and acked,
  because later payload flits carry the cumulative ack. At the top level only
  `top/link_ack_lost` reaches it, on a quiet link, and `dll/dup_ack` covers it in the link
  layer's own testbench.
- The reorder unit's per-ID lists are proved for order only (4 tags, 3-bit IDs). The tag
  table's proof covers safety at 4 tags (one winner when a response races its timeout, at most
  one completion per allocation, and return to the free list only when released with no late
  response owed), and that every tag eventually completes is checked in simulation only.
  Posted-write order at the completer is proved from the scheduler's input to the AW
  handshake by two proofs (the scheduler at 2 sources and 4 entries, the AW stage at shipped
  widths), whose connecting wires are checked in simulation only. The order of write data
  and the scheduler's progress are not proved. The packer's progress bound holds to depth 40
  only (see the test plan).
- The power probe counts the reorder unit's merge register (`u_intake.merge_data_r`) on its
  flop enable, because Yosys finds one enable for the whole register and leaves the word
  selects in its data path. The count covers every word, so it can only be too high.
- Coverage counts a branch where lcov's branch records put more than one Verilator coverage
  point on a line, so a branch alone on its line counts only as a line. Branches that one
  instance of a shared module cannot take (the read side of `acg_ore_front` never carries
  atomics, FIFOs whose flush is tied low) are counted and stay open.

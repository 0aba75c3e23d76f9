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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with yices and
bitwuzla, eqy, rumur, Icarus Verilog and the OpenROAD flow, and jq for `scripts/power_probe.sh`; zlib's development package is needed for the CRC reference
(`.ci/run` installs it). A test listed in `dv/known_failures.txt` is run and reported as KNOWN
when it fails, without failing `make test`; each such line is also a known issue below. The list
is empty in this revision. Each top-level test is its own process in the testbench, so Verilator
compiles the tests apart, and the generated C++ is split into small files. `.ci/run` installs
zlib's development package and ccache, which `make mutants` uses to share compiled files between
its copies of the tree. On this revision `.ci/run` passed on a fresh clone with an empty home
folder in 31 minutes (1,841 s), pinned to two cores (`taskset -c 0,1`) of an 8-core machine
shared with other jobs, with apt installing both packages: lint 47 s, elab 48 s, coverage 1,187
s (of which the two-endpoint testbench 702 s), formal 84 s and mutants 475 s, at most 1.9 GB in
one process. `scripts/power_probe.sh` regenerates the register list of
`dv/top/acg_tb_power_probe.sv` from the Yosys netlist after a design change.

## Documents

| File | Content |
| --- | --- |
| `doc/interface.rst` | ports, flit and header layouts, ordering, errors, credits, reset |
| `doc/link_layer.rst` | link-layer protocol and its model checking |
| `doc/registers.rst` | register map |
| `doc/verification.rst` | test plan, coverage and formal proofs |
| `doc/design_review.rst` | review findings and the tests that cover them |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| AR accepted to first flit beat, idle x4 | at most 12 cycles | 10 cycles | `make test` (`top/latency`) |
| response flit in to RVALID, idle x4 | at most 10 cycles | 10 cycles | `make test` (`top/latency`) |
| 256-byte remote reads, 1 µs round trip, four memory channels | at least 90% of x4 payload capacity (100.8 bytes per cycle) | 105.5 bytes per cycle, 94.1% | `make test` (`top/bandwidth`) |
| width change x4 to x1 under full traffic, 1,000-cycle PCS delay | at most 2,000 cycles | 1,243 cycles, no loss | `make test` (`top/width_change`) |
| width change x1 to x4 under full traffic | at most 2,000 cycles | 1,267 cycles, no loss | `make test` (`top/width_change`) |
| link at x1 or idle at 5% load, predictor on | at least 80% of the time | 96.8% | `make test` (`top/power`) |
| largest wide-register enable share at 5% load | at most 10% of cycles | 8.8%, packer `slots_r` | `make test` (`top/power`) |
| OpenSTA power from simulation activity | reported beside the power proxy | 336.0 mW for node A's endpoint over cycles 50,000 to 70,000 of `top/power` at the slow corner, before placement: internal 314.3, switching 2.7, leakage 19.0 mW. The RAM macros take 271.0 mW, because their models charge a fixed energy on every clock edge whatever the activity; flops take 58.1 and other logic 7.3 mW. 134,526 of 134,562 flop outputs and 15.3% of all nets were annotated from the SAIF | `make power` |
| completer-only variant: latency and bandwidth served to an endpoint | as for the endpoint | 10 and 10 cycles, 105.5 bytes per cycle | `make test` (`top_completer/latency`, `top_completer/bandwidth`) |
| line and branch coverage of `rtl/` | at least 90% each | 100% of lines (3,354) and 98.3% of branches (14,778 of 15,040), every unit at least 93.1% of branches; all 72 cover points reached | `make coverage` |
| planted faults | 30 rows, each killed or proved equivalent, at most two waived | 30 rows: 27 killed, 1 proved equivalent by eqy, 2 waived with their reasons | `make mutants` |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17 slots
(its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of the payload
capacity. The figures of `make test`, `make coverage` and `make mutants` above were taken in
the two-core run of `.ci/run` on this revision. The figure of `make power` was taken on an
earlier revision with the same RTL logic (the later changes moved the AW stage of acg_ibc into
a module of its own and the proofs' shadow state, which synthesis does not read).

## Synthesis and timing

The endpoint is too large for one synthesis run on a 24 GB machine, so `make synth` builds it
in parts. Every unit is synthesized by the stock OpenROAD flow as its own top, with its direct
sub-modules kept as hierarchy so that cells can be counted per sub-module. acg_rob and acg_ibc
are mapped for area (`SYNTH_AREA_UNITS`), the others for speed. The glue above the units
(`acg_core` and the top) is synthesized once per build with the units as black boxes. This run
also elaborates every unit without overrides and fails if a unit instance gets other parameter
values, because the unit netlists are built with the defaults. Both builds therefore use the
same unit netlists. OpenSTA reads the netlists, links each top and times it at the slow corner
with `syn/constraints.sdc`. `SYNTH_JOBS` units (two by default) are synthesized at a time, and
with two or more jobs both builds are timed at the same time (about 4 GB each). The report of
each build is `build/syn/<top>/summary.rpt`. It gives cells and area per instance down to the
units' sub-modules (the table of cells per sub-module), the worst setup slack and paths, the
worst path that starts and ends inside each unit, the worst path that leaves each unit through
its ports, and the unit outputs below 200 ps. Reset paths are left out before placement. A
missing section or figure fails the run.

A signal that leaves a unit for another unit must leave a register, or its path must keep at
least 200 ps of setup slack in `make synth`. The section on unit outputs lists every output port
of a unit with a path below that slack into a register outside the unit, with the path's start
and end and the number of cells between the start and the port. A port counts as registered
when a register of the unit drives it through at most one cell. Paths are searched one per
endpoint, once from any start and once from the unit's own registers. A port whose paths all end
where another port of the same unit is worse therefore shows only after that port is fixed. The
report closes with the number of unregistered ports below 200 ps. Every such port is an
exception and is listed in this section with its slack.

The last run of `make synth`, made before the AW stage was split out of acg_ibc, was pinned to
two cores (`taskset -c 0,1`, `SYNTH_JOBS=2`) on an 8-core machine shared with other jobs. It
took 34 minutes (2,054 s) and at most 4.2 GB in one process: acg_rob and acg_ibc took 13 minutes
each with area mapping, and the timing of the two builds 11 and 12 minutes side by side. Both
builds' reports were complete.

| Figure | Endpoint, linked | Make target |
| --- | --- | --- |
| cells, area | 1,008,564 cells, 222,561 µm² (328 cells of glue) | `make synth` |
| worst setup slack, total negative slack | +139.1 ps, 0 ps, no failing endpoint | `make synth` |
| worst path | +139.1 ps, 47 levels, inside acg_rob: R drain beat (`u_rdrain/beat_valid_r`) into the tag state (`u_tags/state_r`) | `make synth` |
| worst path between units | +169.2 ps, 40 levels, acg_ore write buffer head (`u_wbuf/head_r`) through allocation and `o_alloc` into a reorder list (`queued_r`) | `make synth` |
| unit outputs below 200 ps | one: `o_alloc` of acg_ore (22 levels of allocation logic in acg_ore), +169.2 ps | `make synth` |
| worst path inside each unit | acg_rob +139.1, acg_ore +201.7, acg_ibc +218.5, acg_txp +664.4, acg_dll +789.8, acg_rxu +1,178.3, acg_lpm +1,446.9, acg_csr +1,461.0 ps | `make synth` |
| paths from input ports, to output ports | every path from an input port has more than +369 ps, every path to an output port at least +1,087 ps | `make synth` |
| completer-only build, linked from the same unit netlists | 686,668 cells, 150,651 µm²; worst slack +218.5 ps (inside acg_ibc), no unit output below 200 ps | `make synth` |

The previous revision missed 450 MHz by 352.0 ps on the linked endpoint. Its four failing paths
were fixed in the RTL (rows LR8 to LR11 of the design review): acg_ore now registers the
request it offers to the packer, the completer registers the local R channel before its beat
lookup, the reorder unit's claim no longer passes the drains' pick into its ready queue, and
acg_ore's splitter no longer waits for allocation. The register toward the packer costs one
cycle of AR-to-flit latency (10 of 12 cycles).

Cells per unit and per sub-module, from the cells-per-instance section of
`build/syn/acg_link_endpoint/summary.rpt` (`make synth`). The previous revision's figures come
from the same run on that revision. The AW select and its skid buffer were moved out of acg_ibc
into `acg_ibc_aw` after the last run of `make synth`, so the table has no entry for that
sub-module. Its logic is counted there in acg_ibc's total, and its skid buffer among the skids.

| Unit | Previous | Now | Sub-modules (cells) |
| --- | --- | --- | --- |
| acg_ibc | 322,766 | 340,383 | sched 61,668, rsp 59,165, atomic 54,036, intake 53,119, wbuf 49,301, feeder 35,082, hold 21,094, skids 1,458 |
| acg_rob | 271,237 | 259,369 | tags 62,066, intake 44,448, lists 36,447 and 36,130, banks 27,305 and 25,618, rdrain 19,122, bdrain 5,611, free lists 493 and 393, return FIFOs 447 |
| acg_txp | 164,907 | 164,871 | store 110,407, credit 1,427 |
| acg_csr | 85,421 | 84,927 | stall counters 11,475, event counters 3,400, eleven logs 1,090 to 1,222 each |
| acg_dll | 82,084 | 83,343 | tx 38,447, rx 29,849, replay 12,591, init 486 |
| acg_ore | 55,356 | 63,255 | wbuf 23,671, limit 14,082, AW front 8,164, AR front 8,059, arbiter 17 |
| acg_rxu | 10,465 | 10,465 | |
| acg_lpm | 1,745 | 1,623 | predict 1,296 |

acg_ibc grew by the completer's registered R channel and by a spare response word (13,600
cells in `acg_ibc_rsp`), which keeps `i_rsp_ready` from the packer off the completion path at
one response per cycle. acg_ore grew by the request register toward the packer (2,432 bits).
The tag table shrank because each drain's lookup and release now share one port.
acg_csr has 84,927 cells with its hierarchy kept and 80,465 when synthesized flat, so the kept
hierarchy costs about 5,000 cells. Most of the rest is the register file itself: 8,142 flops
(64 windows of 79 bits and the limit tables), each with reset and enable logic because the
flow maps no clock-gating cells, and a 256-word read multiplexer.

## Layout

`make pnr` lays out each entry of `UNITS` in turn (by default every entry of `PNR_UNITS` in the
Makefile) with the stock OpenROAD flow, from `syn/config.mk` and `syn/constraints.sdc`, at
450 MHz. Every input and output port has its own minimum and maximum delay (5% and 30% of the
period), and the reset is timed from placement on. The port delays are measured from a virtual
clock (`io_clock`) that stands for the registers of the neighbouring units. It is ideal until
clock tree synthesis, where `syn/io_latency.tcl` gives it a source latency of 150 ps
(`ACG_IO_LATENCY`) as the insertion delay of a neighbour's tree. A run passes when every net is
routed, the detailed router reports no DRC violation, and neither setup nor hold slack is
negative at the slow (WC) or the fast (BC) corner. The flow's final report gives only the worse
of the two corners, so `syn/pnr_corners.tcl` reports each corner from the routed database and
its extracted parasitics, and `syn/pnr_report.sh` prints one result line per run. A missing
report or section fails the run. Hold is repaired with 20 ps of margin (`ACG_HOLD_MARGIN`), and
the repair in clock tree synthesis may add buffers up to 40% of the instance count
(`ACG_HOLD_BUFFER_PERCENT`, set by `syn/pnr.sh` through `syn/io_latency.tcl`) instead of the
tool's 20%.

A unit of at most 40,000 cells is laid out whole. A larger unit is laid out as its sub-modules,
each as its own top, with the parameters of its instance given after a colon
(`acg_ore_front:IS_WRITE=1`). Every size in the design (tags, granules, header entries,
windows, replay flits) is a package constant, except in three sub-modules that are too large
for one layout run at full size. Their sizes are parameters that default to the full sizes,
and they are laid out reduced:

| Sub-module | Parameters | Full size | Laid out at | Cells at full size | Cells reduced |
| --- | --- | --- | --- | --- | --- |
| `acg_txp_store` | `DEPTH` (waiting transactions per channel) | 4 | 2 | 110,407 | 54,171 |
| `acg_rob_tags` | `TAGS`, `ID_W` | 512 tags | 256 tags | 62,066 | 31,711 (mapped for area) |
| `acg_ibc_sched` | `SOURCES`, `ENTRIES`, `ISSUED` | 64 sources, 512 entries, 128 issued | 32 sources, 64 issued | 61,668 | 30,747 |

The reduced counts come from synthesis of the sub-module alone (`syn/synth.sh` with
`VERILOG_TOP_PARAMS`). Logic in a unit's own top module, outside its sub-modules, is laid out
only when the unit runs whole. The full-size design is synthesized and timed by `make synth`.

| Unit | Layout runs |
| --- | --- |
| acg_lpm | `acg_lpm` |
| acg_rxu | `acg_rxu` |
| acg_dll | `acg_dll_rx`, `acg_dll_tx`, `acg_dll_replay`, `acg_dll_init` |
| acg_ore | `acg_ore_front:IS_WRITE=0`, `acg_ore_front:IS_WRITE=1`, `acg_ore_wbuf`, `acg_ore_limit` |
| acg_csr | `acg_csr_count:COUNT=18`, `acg_csr_count:COUNT=64`, `acg_csr_log` |
| acg_txp | `acg_txp_store:DEPTH=2`, `acg_txp_credit` |
| acg_ibc | `acg_ibc_intake`, `acg_ibc_hold`, `acg_ibc_wbuf`, `acg_ibc_sched:SOURCES=32,ISSUED=64`, `acg_ibc_feeder`, `acg_ibc_atomic`, `acg_ibc_aw`, `acg_ibc_rsp` |
| acg_rob | `acg_rob_intake`, `acg_rob_tags:TAGS=256`, `acg_rob_rdrain`, `acg_rob_bdrain:RELEASE_DEPTH=4`, `acg_rob_list`, `acg_rob_bank`, `acg_rob_ready_queue`, `acg_rob_free_list:ENTRIES=512,WIDTH=12`, `acg_rob_free_list:ENTRIES=256,WIDTH=8` |

Apart from the reduced sizes above, the parameter values are those of the instances in the
design (`acg_csr_count` counts 18 events in `u_count` and 64 sources in `u_stall`; the B drain
of the reorder unit keeps 4 releases; its two free lists hold 512 tags of 12 bits with the
generation and 256 granules of 8 bits).

Each run's result is in the table below. The runs of 21 December 2026 were made on this
revision's RTL (in a copy of the tree before the AW stage was split out, for every run but
acg_ibc_aw, which was laid out from this revision). The earlier passes of acg_rxu, acg_csr_count,
acg_csr_log, acg_ibc_hold and both free lists were made on RTL that has not changed since, with
the same constraints, so they stand for this revision.

| Run | Cells | Routed | Router DRC | Setup WC / BC | Hold WC / BC | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| acg_lpm | 1,651 | every net | 0 | +620.1 / +1,022.0 ps | +89.9 / +17.9 ps | pass, 9 minutes, 1.6 GB | `make pnr UNITS=acg_lpm` |
| acg_rxu | 11,351 | every net | 0 | +142.2 / +780.6 ps | +90.5 / +16.8 ps | pass, 53 minutes, 4.9 GB (earlier run) | `make pnr UNITS=acg_rxu` |
| acg_dll_rx | 30,060 | every net | 0 | +120.8 / +776.3 ps | +57.7 / +16.5 ps | pass, 128 minutes, 12.2 GB, 8,855 hold buffers (second attempt) | `make pnr UNITS=acg_dll_rx` |
| acg_dll_replay | 12,589 and 16 RAM macros | not reached | not reached | not reached | -301.9 ps after 3,823 hold buffers | fails in clock tree synthesis (two attempts, on an earlier revision) | `make pnr UNITS=acg_dll_replay` |
| acg_dll_init | 486 | every net | 0 | +1,008.3 / +1,203.0 ps | +90.4 / +18.2 ps | pass, 4 minutes, 1.2 GB | `make pnr UNITS=acg_dll_init` |
| acg_ore_front:IS_WRITE=0 | 7,369 | not reached | not reached | not reached | -6.5 ps after 3,115 hold buffers | fails in clock tree synthesis at 7% core utilization (second attempt; the first failed in pin placement) | `CORE_UTILIZATION=7 make pnr UNITS=acg_ore_front:IS_WRITE=0` |
| acg_ore_front:IS_WRITE=1 | 8,120 | every net | 0 | +449.8 / +976.3 ps | +80.5 / +17.0 ps | pass at 7% core utilization, 45 minutes, 9.7 GB, 2,372 hold buffers (second attempt; the first failed in pin placement) | `CORE_UTILIZATION=7 make pnr UNITS=acg_ore_front:IS_WRITE=1` |
| acg_ore_limit | 14,156 | every net | 0 | +111.4 / +760.1 ps | +89.1 / +17.6 ps | pass, 47 minutes, 4.9 GB | `make pnr UNITS=acg_ore_limit` |
| acg_csr_count:COUNT=18 | 3,315 | every net | 0 | +975.8 / +1,193.3 ps | +86.8 / +14.8 ps | pass, 10 minutes, 2.1 GB (earlier run) | `make pnr UNITS=acg_csr_count:COUNT=18` |
| acg_csr_count:COUNT=64 | 11,525 | every net | 0 | +813.9 / +1,094.4 ps | +86.0 / +16.4 ps | pass, 29 minutes, 4.6 GB (earlier run) | `make pnr UNITS=acg_csr_count:COUNT=64` |
| acg_csr_log | 1,225 | every net | 0 | +929.3 / +1,159.5 ps | +94.1 / +18.9 ps | pass, 18 minutes, 2.7 GB (earlier run) | `make pnr UNITS=acg_csr_log` |
| acg_txp_credit | 1,455 | every net | 0 | +604.2 / +993.9 ps | +93.1 / +19.6 ps | pass, 10 minutes, 1.3 GB | `make pnr UNITS=acg_txp_credit` |
| acg_ibc_hold | 17,320 | every net | 0 | +383.1 / +872.6 ps | +87.0 / +16.5 ps | pass, 41 minutes, 5.6 GB (earlier run) | `make pnr UNITS=acg_ibc_hold` |
| acg_ibc_aw | 587 | every net | 0 | +954.2 / +1,185.0 ps | +103.1 / +23.8 ps | pass, 7 minutes, 0.9 GB (second attempt; the first stopped at the tool's 20% buffer limit) | `make pnr UNITS=acg_ibc_aw` |
| acg_rob_bdrain:RELEASE_DEPTH=4 | 5,170 and 4 register-file macros | every net | 0 | +585.0 / +1,107.6 ps | +91.1 / +9.4 ps | pass, 43 minutes, 2.9 GB | `make pnr UNITS=acg_rob_bdrain:RELEASE_DEPTH=4` |
| acg_rob_free_list:ENTRIES=512,WIDTH=12 | 481 and 4 register-file macros | every net | 0 | +920.6 / +1,150.5 ps | +89.9 / +18.5 ps | pass, 5 minutes, 1.6 GB (earlier run) | `make pnr UNITS=acg_rob_free_list:ENTRIES=512,WIDTH=12` |
| acg_rob_free_list:ENTRIES=256,WIDTH=8 | 354 and 2 register-file macros | every net | 0 | +952.1 / +1,157.3 ps | +91.7 / +18.4 ps | pass, 4 minutes, 1.3 GB (earlier run) | `make pnr UNITS=acg_rob_free_list:ENTRIES=256,WIDTH=8` |
Cells are counted after the flow's synthesis, before buffering and hold repair. Run times are
wall-clock times with two or three threads on a machine shared with other jobs. The detailed
router of acg_rxu was stopped once when the machine ran out of memory, and the run was continued
from its global route with the same settings. Its hold repair added 2,594 buffers (10% of the
area), because 1,465 endpoints were within the 20 ps margin after clock tree synthesis.

The insertion delay of each unit's own tree shows how close 150 ps comes to a real tree. It was
read from the routed database with its extracted parasitics on the earlier runs, and for
acg_dll_rx and acg_dll_replay after clock tree synthesis without the hold repair, with
parasitics estimated from placement (for acg_rxu this estimate was 187 to 223 ps at WC, above
the routed figure).

| Run | Insertion delay, WC | Insertion delay, BC |
| --- | --- | --- |
| acg_dll_init | 83 to 94 ps | 42 to 47 ps |
| acg_txp_credit | 77 to 85 ps | 40 to 44 ps |
| acg_csr_log | 111 to 128 ps | 52 to 61 ps |
| acg_ore_limit | 154 to 176 ps | 86 to 101 ps |
| acg_rxu | 159 to 188 ps | 90 to 109 ps |
| acg_dll_rx | 267 to 309 ps | 178 to 210 ps |
| acg_dll_replay | 449 to 678 ps | 315 to 505 ps |

For units of 10,000 to 15,000 cells, 150 ps is close to the slow corner's insertion delay and
above the fast corner's. The smaller units have shorter trees, so their registered outputs meet
the neighbour's later capture edge with little hold slack (acg_ibc_aw needed 229 hold buffers
on its 587 cells). Larger units are deeper, so their inputs straight into registers miss hold.
In acg_dll_rx (4,422 clock sinks) they miss by up to 39.8 ps at WC after clock tree synthesis
(`i_accept` into `o_hdr_accept`, 4,357 endpoints below the margin). With the tool's limit of 20%
the repair stopped 16 ps short of the margin after 6,478 buffers. At 40% it placed 8,855 and the
run passed. acg_dll_replay is far off. Its register tree is balanced against the clock pins of
its 16 RAM macros and sits behind a long-wire buffer on `i_clk`, so its inputs into the RAM
write-data register (`i_write_data` into `ram_wdata_r`, 3,431 endpoints) fail hold by up to 405
ps at WC, and the repair stops at its buffer limit. The skew between its macro and register
trees must be fixed before the port latency matters.

Both AXI front ends of acg_ore have 5,274 ports, which do not fit on the die that 40% core
utilization gives their 7,400 cells (222 µm of perimeter for 2,250 pin positions). The pin
placer asks for 506 µm, so these runs are made at 7% core utilization (`CORE_UTILIZATION=7`).
The clock tree of that larger die puts the read side's inputs 168 ps short of hold. Its second
attempt, with the tool's 20% buffer limit, stopped 6.5 ps short. The write side, at the 40%
limit, passed.

The runs not in the table have not been made: acg_dll_tx, acg_ore_wbuf, acg_txp_store:DEPTH=2
and every sub-module of acg_ibc and acg_rob not listed. Most of them have 35,000 to 60,000
cells, so each takes the whole machine for two hours or more.

The gate-level reset check (`make gls-reset`) passed in Icarus on the synthesized and on the routed netlists of acg_lpm and acg_rxu, and on the synthesized
netlist of the whole endpoint from `make synth` (the glue and the eight unit netlists, 5.4
minutes and 10.6 GB), with no unknown bit over 200 cycles after reset: 3,800 control bits for
acg_lpm, 33,000 for acg_rxu (its header valids, slot info, cumulative credits and the valid bits
of both error reports) and 3,600 for the endpoint (every valid and ready of both AXI sides and
the flit interface, the PCS lane mask and request, PREADY and the interrupt). The same check
fails when reset is never asserted.

`make gls` runs `top/smoke` in Verilator with the netlists of `make synth` in both nodes of the
testbench. Read at once, these netlists do not fit the machine. A flat build of the two nodes
(about two million cells) was still elaborating after 90 minutes at 12.5 GB, and a hierarchical
build of the whole testbench exceeded an 8 GB limit within a minute, in the first pass that reads
every module. `scripts/gls_units.sh` therefore builds each unit netlist as a library of its own,
under a small top and with the unit as its only hierarchical block, so that the unit's kept
sub-modules are compiled into its library. The testbench is then
built with the glue netlist and the eight libraries, which serve both nodes. Yosys names a kept
sub-module after its parent instance, and Verilator does not match such an escaped name to its
block, so the script renames these modules and writes each module to a file of its own. The
C++ is compiled at `-O0` (`GLS_VFLAGS`), which about halves its compile time.

The first run, on 21 December 2026, built every kept sub-module of a unit as a hierarchical block
of its own. It was pinned to two cores with every process limited to 8 GB of virtual memory, and
the unit libraries took 47 minutes and at most 3.3 GB in one process. `top/smoke` failed with
the whole endpoint as netlist. Both nodes brought the link up in the same cycles as on RTL (1,289
and 1,681), but the flit monitor found data slots without a header in the first flits from node A
(cycle 1,696). The failure was the same with acg_dll as RTL, and with acg_txp as RTL the test had
not failed after 5 minutes when a 40-minute limit stopped it. The simulation ran at about 5
cycles a second.

The cause was this build, not the packer's design. A scratch testbench drove the packer's RTL
and its netlist with the same random traffic and compared every output and every occupied slot
in each cycle. The library built with acg_txp_store and acg_txp_credit as blocks of their own
sent a beat of seven data slots in cycle 17, where the RTL sent a header and six data slots
(slot map 0x2aaa against 0x2aa9), and the two differed from then on. The same netlist read flat
matched the RTL for 3,000 cycles (2,026 beats), and so did the library built with acg_txp as its
only block. Verilator joins a block to its parent through DPI calls, and the store block passes
a pushed transaction straight to its head outputs, from which the parent forms the pop that goes
back into the store in the same cycle. The exact fault in that exchange was not traced. Every
unit was built the same way, but only the packer's library was compared.

With the script changed, `top/smoke` passed on 21 December 2026 with acg_txp as netlist in both
nodes and the glue and every other unit as RTL (1,789 checks, 5,587 cycles, 199 s of simulation
after a 233 s build). The library took 14 minutes to build, with 4.0 GB in its largest
process. The packer's ports were also recorded in each cycle of a second build of this kind and
of an all-RTL build with the same recorder. They were equal until the packer's inputs first
differed (cycle 1,694 in node A, 1,862 in node B, where one build presents a request that the
other does not). The traffic of `top/smoke` depends on Verilator's random seed, so its check and
cycle counts change between builds even on RTL (2,114 checks and 5,614 cycles, and 1,981 and
5,661 with the recorder added, or 2,176 and 5,612 with seed 2) and are not compared between
builds. These runs were pinned to two cores with every process limited to 6 GB. The whole
endpoint has not been run again. As single blocks, acg_ibc (47 MB of netlist) and acg_rob
(34 MB) are likely to need more memory in one Verilator process than the packer's 25 MB did,
and they have not been tried.
The same build route passed `top/smoke` with acg_lpm as netlist in both nodes and the other
units as RTL, and so did an earlier form of it (the whole testbench built hierarchically) with
acg_lpm and acg_rxu as netlists.

## Known issues

- One signal between units has less than the 200 ps of setup slack that the unit-by-unit
  layout needs, although `make synth` meets 450 MHz with +139.1 ps: `o_alloc` from acg_ore to
  acg_rob (+169.2 ps), which leaves 22 levels of allocation logic in acg_ore. Registering it
  would make the reorder unit record a tag's allocation a cycle after acg_ore takes the tag
  from the free list.
- The power figure is dominated by the RAM macro models, which charge a fixed energy on every
  clock edge, so it says little about the design's activity. It is taken before placement,
  with no clock tree and no wire load.
- The endpoint has 1,008,564 cells in `make synth`. acg_ibc (340,383), acg_rob (259,369) and
  acg_txp (164,871) are each over 100,000. acg_txp grew from 115,398 cells while its area fell
  from 22,700 to 21,458 µm², because its eight waiting bodies (18,432 bits) moved from 36
  register-file macros, of which 8 of 128 words were used, to flops behind `acg_flop_1r1w`.
  Both channels write a whole 2,304-bit body in one cycle, so a macro organization that keeps
  that rate needs 36 macros however deep. Each flop's enable costs a multiplexer, because the
  flow maps no clock-gating cells.
- Arrays of more than 4,096 bits that stay in flops: the packer's two body stores (9,216 bits
  each, above) and the completer's atomic slot payload (8 entries of 864 bits), which the R beat,
  the operand and the ALU write and the ALU, the completion, the W beat and the address channels
  read in one cycle. The reorder unit's per-tag control fields (512 entries of one to three
  bits) stay in flops for the same reason and are each below the limit.
- Layout is incomplete (`make pnr`, see Layout). 15 runs pass. acg_dll_replay fails hold in
  clock tree synthesis after two attempts (best -301.9 ps after 3,823 hold buffers), because its
  register tree is skewed by 229 ps against its RAM macros and is 449 to 678 ps deep against the
  150 ps taken for a neighbour. With the virtual clock at 560 ps instead (`ACG_IO_LATENCY=560`,
  clock tree synthesis only) the worst hold failure moves inside the unit, to the macros'
  write-data pins (-122.5 ps before the repair). The read side of `acg_ore_front` fails hold
  after two attempts (best -6.5 ps after 3,115 buffers, at 7% core utilization and the tool's 20%
  buffer limit). acg_dll_tx, acg_ore_wbuf, acg_txp_store:DEPTH=2 and most sub-modules of acg_ibc
  and acg_rob have not been laid out. Several of them have 35,000 to 60,000 cells and need
  smaller sizes or a further split to fit a run.
- `make gls` has not been run on the whole endpoint since its failure was traced to the build,
  which made sub-modules of a unit hierarchical blocks of their own. With each unit as one
  block, `top/smoke` passes with the packer as netlist and the other units as RTL. Whether the
  largest units build as one block within memory is not known.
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
- The register block's unit testbench was written with its RTL. The top-level register tests
  were written from the documents only, and some log causes are reached only in unit tests
  (see the test plan). The counter wrap test presets counters through internal names.
- `top/width_last_ack` does not reach the path in which a duplicate is dropped and acked,
  because later payload flits carry the cumulative ack. The path is covered by `dll/dup_ack`.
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

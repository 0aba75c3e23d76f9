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
| `make coverage` | every test of `make test`, built with Verilator line coverage of `rtl/`; fails as `make test` does, and also on a unit under 90% of lines or branches or on a cover point of the test plan that no test reached (not in CI yet, see known issues) |
| `make formal` | the SymbiYosys proofs of the test plan, two at a time; anything but PASS fails |
| `make mutants` | the planted-fault table, each row applied to a copy and run against its test |
| `make ci` | `make lint`, `make elab`, `make test`, `make formal` and `make mutants`; this is the test command that CI runs. It has not been timed on this revision (see known issues) |
| `make model` | the Murphi models of the link protocol (not in CI) |
| `make synth` | ASAP7 synthesis of every unit as its own netlist and of the glue above them, then slow-corner timing of both builds linked from those netlists, with cells per sub-module (not in CI) |
| `make synth-units` | each unit in `UNITS` synthesized and timed as its own top, with the SDC's port budgets and again after the flow's repair (not in CI) |
| `make power` | OpenSTA power of the linked endpoint with node A's activity from `top/power`, taken over 20,000 cycles as SAIF (not in CI) |
| `make pnr` | layout of each entry of `UNITS` in turn with the stock OpenROAD flow, and one result line per run (not in CI) |
| `make gls` | `top/smoke` on a synthesized netlist with the platform's cell models (not in CI) |
| `make gls-reset` | a netlist started from X in Icarus, checked to leave reset with every control output known (not in CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, eqy, rumur, Icarus
Verilog and the OpenROAD flow; zlib's development package is needed for the CRC reference
(`.ci/run` installs it). A test listed in `dv/known_failures.txt` is run and reported as KNOWN
when it fails, without failing `make test`; each such line is also a known issue below. The
list is empty in this revision. Each top-level test is its own process in the testbench, so
Verilator compiles the tests apart, and the generated C++ is split into small files.
`scripts/power_probe.sh` regenerates the register list of `dv/top/acg_tb_power_probe.sv`
after a design change.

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
| AR accepted to first flit beat, idle x4 | at most 12 cycles | 9 cycles | `make test` (`top/latency`) |
| response flit in to RVALID, idle x4 | at most 10 cycles | 10 cycles | `make test` (`top/latency`) |
| 256-byte remote reads, 1 µs round trip, four memory channels | at least 90% of x4 payload capacity (100.8 bytes per cycle) | 105.5 bytes per cycle, 94.1% | `make test` (`top/bandwidth`) |
| width change x4 to x1 under full traffic, 1,000-cycle PCS delay | at most 2,000 cycles | 1,243 cycles, no loss | `make test` (`top/width_change`) |
| width change x1 to x4 under full traffic | at most 2,000 cycles | 1,267 cycles, no loss | `make test` (`top/width_change`) |
| link at x1 or idle at 5% load, predictor on | at least 80% of the time | 96.8% | `make test` (`top/power`) |
| largest wide-register enable share at 5% load | at most 10% of cycles | 8.7%, packer `slots_r` | `make test` (`top/power`) |
| OpenSTA power from simulation activity | reported beside the power proxy | 333.9 mW for node A's endpoint over cycles 50,000 to 70,000 of `top/power` at the slow corner, before placement: internal 312.2, switching 2.8, leakage 18.9 mW. The RAM macros take 271.0 mW, because their models charge a fixed energy on every clock edge whatever the activity; flops take 55.7 and other logic 7.4 mW. Every flop output was annotated from the SAIF, and 15% of all nets | `make power` |
| completer-only variant: latency and bandwidth served to an endpoint | as for the endpoint | 9 and 10 cycles, 105.5 bytes per cycle | `make test` (`top_completer/latency`, `top_completer/bandwidth`) |
| line and branch coverage of `rtl/` | at least 90% each | not measured on this revision; an incomplete run before the last timing and area changes (every unit test and 20 of 24 completer-only tests) reached 100% of lines and 97.7% of branches, see the test plan | `make coverage` |
| planted faults | 30 rows, each killed or proved equivalent, at most two waived | 30 rows: 27 killed, 1 proved equivalent by eqy, 2 waived with their reasons (run on this revision in three groups, not in one `make mutants` run) | `make mutants` |

The bandwidth figure is the ceiling of the flit format. A 256-byte read response takes 17
slots (its header and 16 data chunks), so 256-byte reads can fill at most 16/17 (94.1%) of
the payload capacity. The figures of `make test` above were taken on this revision.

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

The last run of `make synth` on this revision (`SYNTH_JOBS=3` on an 8-core machine shared
with other jobs) synthesized every unit, acg_rob in 18 minutes and acg_ibc in 20 minutes with
area mapping, each in at most 2.1 GB, and timed the linked endpoint in 14 minutes and 4.0 GB.
The endpoint's report was complete. The completer-only build's timing had reached its worst
paths but not its per-unit sections when that run was stopped, and the run's time on two cores
has not been measured. The section on unit outputs and the parallel timing of the two builds
were added after that run. They were tried on acg_ore and acg_lpm, linked with their
sub-modules standing in for units, but have not run on the full design, so no exception is
listed yet.

| Figure | Endpoint, linked | Make target |
| --- | --- | --- |
| cells, area | 994,309 cells, 220,229 µm² (328 cells of glue) | `make synth` |
| worst setup slack, total negative slack | -352.0 ps, -17,255 ps, 1,667 failing endpoints | `make synth` |
| worst path between units | -352.0 ps, 53 levels, acg_ore write buffer head (`u_wbuf/head_r`) through the packer's empty-queue pass-through into its credit check (`u_credit/avail_r`) | `make synth` |
| worst path from a port | -264.3 ps, 11 levels, `i_m_rid` through the read-return buffer's beat lookup to a RAM macro's write enable (acg_ibc) | `make synth` |
| worst path inside acg_rob | -18.9 ps, 58 levels, intake claim tag into a list's ready queue (`u_queue.store_r`) | `make synth` |
| worst path inside acg_ore | -15.9 ps, 44 levels, write buffer head into the AW front end (`u_aw/cur_r`) | `make synth` |
| worst path inside the other units | acg_txp +355.9, acg_ibc +253.8, acg_dll +815.4, acg_rxu +1,178.3, acg_lpm +1,194.3, acg_csr +1,208.1 ps | `make synth` |
| completer-only build, linked from the same unit netlists | 668,443 cells; worst slack -264.3 ps (the same `i_m_rid` path), 16 failing endpoints | `make synth` |

Cells per unit and per sub-module, from the cells-per-instance section of
`build/syn/acg_link_endpoint/summary.rpt` (`make synth`). The figures before this revision were
taken with each unit as one flat top (`make synth-units`), so their logic was optimized across
sub-module ports, which the kept hierarchy now prevents (acg_dll: 67,354 flat, 82,084 kept).

| Unit | Before (flat) | Now | Sub-modules (cells) |
| --- | --- | --- | --- |
| acg_ibc | 351,830 | 322,766 | wbuf 49,054, sched 61,687, atomic 53,635, intake 53,078, rsp 45,604, feeder 35,038, hold 21,094, skids 1,458 |
| acg_rob | 333,628 | 271,237 | tags 72,661, intake 41,241, lists 38,220 and 38,851, banks 27,305 and 25,618, rdrain 19,131, bdrain 5,601, free lists 493 and 393, return FIFOs 447 |
| acg_txp | 115,398 | 164,907 | store 110,407, credit 1,463 |
| acg_csr | 55,226 | 85,421 | event counters 3,303, stall counters 11,475, eleven logs 1,090 to 1,223 each |
| acg_dll | 67,354 | 82,084 | tx 37,606, rx 29,805, replay 12,647, init 481 |
| acg_ore | 50,326 | 55,356 | wbuf 24,648, limit 14,050, AR front 7,619, AW front 7,377, arbiter 17 |
| acg_rxu | 9,148 | 10,465 | |
| acg_lpm | 1,425 | 1,745 | predict 1,454 |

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
report or section fails the run. Hold is repaired with 20 ps of margin (`ACG_HOLD_MARGIN`).

A unit of at most 40,000 cells is laid out whole. A larger unit is laid out as its sub-modules,
each as its own top, with the parameters of its instance given after a colon
(`acg_ore_front:IS_WRITE=1`). Every size in the design (tags, granules, header entries,
windows, replay flits) is a package constant, not a parameter, so no unit runs at a reduced
size. Logic in a unit's own top module, outside its sub-modules, is laid out only when the unit
runs whole. The full-size design is synthesized and timed by `make synth`.

| Unit | Layout runs |
| --- | --- |
| acg_lpm | `acg_lpm` |
| acg_rxu | `acg_rxu` |
| acg_dll | `acg_dll_rx`, `acg_dll_tx`, `acg_dll_replay`, `acg_dll_init` |
| acg_ore | `acg_ore_front:IS_WRITE=0`, `acg_ore_front:IS_WRITE=1`, `acg_ore_wbuf`, `acg_ore_limit` |
| acg_csr | `acg_csr_count:COUNT=18`, `acg_csr_count:COUNT=64`, `acg_csr_log` |
| acg_txp | `acg_txp_store`, `acg_txp_credit` |
| acg_ibc | `acg_ibc_intake`, `acg_ibc_hold`, `acg_ibc_wbuf`, `acg_ibc_sched`, `acg_ibc_feeder`, `acg_ibc_atomic`, `acg_ibc_rsp` |
| acg_rob | `acg_rob_intake`, `acg_rob_tags`, `acg_rob_rdrain`, `acg_rob_bdrain:RELEASE_DEPTH=4`, `acg_rob_list`, `acg_rob_bank`, `acg_rob_ready_queue`, `acg_rob_free_list:ENTRIES=512,WIDTH=12`, `acg_rob_free_list:ENTRIES=256,WIDTH=8` |

The parameter values are those of the instances in the design (`acg_csr_count` counts 18 events
in `u_count` and 64 sources in `u_stall`; the B drain of the reorder unit keeps 4 releases; its
two free lists hold 512 tags of 12 bits with the generation and 256 granules of 8 bits).

| Run | Cells | Routed | Router DRC | Setup WC / BC | Hold WC / BC | Result | Make target |
| --- | --- | --- | --- | --- | --- | --- | --- |
| acg_lpm | 1,636 | every net | 0 | +762.9 / +1,175.8 ps | +26.2 / +17.3 ps | pass, 46 minutes, 1.3 GB | `make pnr UNITS=acg_lpm` |
| acg_rxu | 11,351 | every net | 0 | +142.2 / +780.6 ps | +90.5 / +16.8 ps | pass, 53 minutes, 4.9 GB | `make pnr UNITS=acg_rxu` |
| acg_dll_replay | 12,589 and 16 RAM macros | not reached | not reached | not reached | -301.9 ps after 3,823 hold buffers | fails in clock tree synthesis | `make pnr UNITS=acg_dll_replay` |
| acg_dll_init | 475 | every net | 0 | +905.9 / +1,163.0 ps | +92.6 / +18.7 ps | pass, 4 minutes, 1.1 GB | `make pnr UNITS=acg_dll_init` |
| acg_txp_credit | 1,571 | every net | 0 | +436.7 / +922.6 ps | +94.1 / +19.2 ps | pass, 6 minutes, 1.3 GB | `make pnr UNITS=acg_txp_credit` |
| acg_csr_log | 1,225 | every net | 0 | +929.3 / +1,159.5 ps | +94.1 / +18.9 ps | pass, 18 minutes, 2.7 GB | `make pnr UNITS=acg_csr_log` |
| acg_ore_limit | 14,156 | every net | 0 | +100.0 / +730.2 ps | +87.1 / +17.9 ps | pass, 41 minutes, 4.9 GB | `make pnr UNITS=acg_ore_limit` |
| acg_csr_count:COUNT=18 | 3,315 | every net | 0 | +975.8 / +1,193.3 ps | +86.8 / +14.8 ps | pass, 10 minutes, 2.1 GB | `make pnr UNITS=acg_csr_count:COUNT=18` |
| acg_rob_free_list:ENTRIES=256,WIDTH=8 | 354 and 2 register-file macros | every net | 0 | +952.1 / +1,157.3 ps | +91.7 / +18.4 ps | pass, 4 minutes, 1.3 GB | `make pnr UNITS=acg_rob_free_list:ENTRIES=256,WIDTH=8` |
| acg_rob_free_list:ENTRIES=512,WIDTH=12 | 481 and 4 register-file macros | every net | 0 | +920.6 / +1,150.5 ps | +89.9 / +18.5 ps | pass, 5 minutes, 1.6 GB | `make pnr UNITS=acg_rob_free_list:ENTRIES=512,WIDTH=12` |
| acg_rob_bdrain:RELEASE_DEPTH=4 | 5,225 and 4 register-file macros | every net | 0 | +541.1 / +1,095.5 ps | +73.1 / +15.2 ps | pass, 23 minutes, 6.5 GB | `make pnr UNITS=acg_rob_bdrain:RELEASE_DEPTH=4` |
| acg_ore_front:IS_WRITE=0 | 7,369 | not reached | not reached | not reached | not reached | fails in pin placement | `make pnr UNITS=acg_ore_front:IS_WRITE=0` |
| acg_ore_front:IS_WRITE=1 | 7,402 | not reached | not reached | not reached | not reached | fails in pin placement | `make pnr UNITS=acg_ore_front:IS_WRITE=1` |
| acg_dll_rx | 30,060 | not reached | not reached | not reached | +3.7 ps after 6,478 hold buffers, short of the 20 ps margin | fails in clock tree synthesis | `make pnr UNITS=acg_dll_rx` |

Cells are counted after the flow's synthesis, before buffering and hold repair. acg_lpm was laid
out before the virtual clock was introduced. The other runs use it. They were made on the RTL
before the changes for the 200 ps rule of `make synth` and must be repeated after them. The
detailed router of acg_rxu was stopped once when the machine ran out of memory, and the run was
continued from its global route with the same settings. Its hold repair added 2,594 buffers (10%
of the area), because 1,465 endpoints were within the 20 ps margin after clock tree synthesis.

The insertion delay of each unit's own tree shows how close 150 ps comes to a real tree. It was
read from the routed database with its extracted parasitics, and for acg_dll_rx and
acg_dll_replay after clock tree synthesis without the hold repair, with parasitics estimated from
placement (for acg_rxu this estimate was 187 to 223 ps at WC, above the routed figure).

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
above the fast corner's. The smaller units have shorter trees, which makes their hold checks on
inputs pessimistic. Larger units are deeper. In acg_dll_rx (4,422 clock sinks), inputs straight
into registers miss hold by up to 39.8 ps at WC after clock tree synthesis (`i_accept` into
`o_hdr_accept`, 4,357 endpoints below the margin). The repair brings every one of them above
zero but reaches its limit of buffers before the 20 ps margin, so the flow stops. acg_dll_replay
is far off. Its register tree is balanced against the clock pins of its 16 RAM macros and sits
behind a long-wire buffer on `i_clk`, so its inputs into the RAM write-data register
(`i_write_data` into `ram_wdata_r`, 3,431 endpoints) fail hold by up to 405 ps at WC, and the
repair stops at its buffer limit.

Both AXI front ends of acg_ore have 5,274 ports, which do not fit on the die that 40% core
utilization gives their 7,400 cells (222 µm of perimeter for 2,250 pin positions). The pin
placer asks for 506 µm, so these runs need a larger die than `syn/config.mk` sets.

No other run has been made. The gate-level reset check (`make gls-reset`) passed in Icarus on
the synthesized and on the routed netlists of acg_lpm and acg_rxu, with no unknown bit over 200
cycles after reset: 3,800 control bits for acg_lpm, and 33,000 for acg_rxu (its header valids,
slot info, cumulative credits and the valid bits of both error reports). The same check fails
when reset is never asserted. It has not run on the whole endpoint, and `make gls` (`top/smoke`
on a netlist) has not run yet.

## Known issues

- Timing is not met at 450 MHz. The linked endpoint fails by 352 ps (`make synth`, before
  placement) in four places: the path from acg_ore's write buffer through the packer's
  empty-queue pass-through into its credit check (-352.0 ps, 53 levels), `i_m_rid` through the
  completer's read-return beat lookup to a RAM write enable (-264.3 ps), the reorder unit's
  claim tag into a ready queue (-18.9 ps) and acg_ore's write buffer head into its AW front end
  (-15.9 ps). The first needs a register between the request queue and the packer (one more
  cycle of AR-to-flit latency, 9 of 12 today), the second a registered R-channel ID. These
  are the misses after two rounds of timing work. This revision fixed the packer's store read
  (-2,008 ps before), the completer's epoch compare (-86 ps) and the reorder unit's allocation
  into the ready queue (-15 ps), and the per-unit paths of the previous round (replay store,
  completer intake) stay fixed.
- The power figure is dominated by the RAM macro models, which charge a fixed energy on every
  clock edge, so it says little about the design's activity. It is taken before placement,
  with no clock tree and no wire load.
- The endpoint has 994,309 cells. acg_ibc (322,766), acg_rob (271,237) and acg_txp (164,907)
  are each over 100,000. acg_txp grew from 115,398 cells while its area fell from 22,700 to
  21,458 µm², because its eight waiting bodies (18,432 bits) moved from 36 register-file macros,
  of which 8 of 128 words were used, to flops behind `acg_flop_1r1w`. Both channels write a
  whole 2,304-bit body in one cycle, so a macro organization that keeps that rate needs 36
  macros however deep. Each flop's enable costs a multiplexer, because the flow maps no
  clock-gating cells. acg_csr grew from 55,226 flat cells to 85,421 with its hierarchy kept,
  and the cause has not been looked into.
- Arrays of more than 4,096 bits that stay in flops: the packer's two body stores (9,216 bits
  each, above) and the completer's atomic slot payload (8 entries of 864 bits), which the R beat,
  the operand and the ALU write and the ALU, the completion, the W beat and the address channels
  read in one cycle. The reorder unit's per-tag control fields (512 entries of one to three
  bits) stay in flops for the same reason and are each below the limit.
- Layout passes for acg_lpm, acg_rxu, acg_dll_init, acg_txp_credit, acg_csr_log, acg_ore_limit,
  `acg_csr_count:COUNT=18`, `acg_rob_bdrain:RELEASE_DEPTH=4` and both free lists of the reorder
  unit. acg_dll_rx fails in clock tree synthesis because its hold repair runs out of buffers 16 ps
  short of the 20 ps margin, with every hold slack positive. Both runs of `acg_ore_front` fail in
  pin placement, because their ports need a larger die. acg_dll_replay fails hold in clock tree
  synthesis (-301.9 ps after 3,823 hold buffers) on its inputs into the RAM write-data register,
  because its own clock tree is 449 to 678 ps deep at WC against the 150 ps taken for a neighbour.
  The tree is also skewed by 229 ps between the macros' clock pins (449 ps) and the registers (up
  to 678 ps). With the virtual clock at 560 ps instead (`ACG_IO_LATENCY=560`, clock tree synthesis
  only), the worst hold failure moves inside the unit, from the write-data register to the macros'
  write-data pins (-122.5 ps before the repair, 4,334 endpoints below the margin in all), and the
  repair again stops at its buffer limit. The skew between the two trees must be fixed before the
  port latency matters. The other layout runs have not been made, and those made predate the
  changes for the 200 ps rule of `make synth`. `make gls-reset` has run on acg_lpm and acg_rxu
  only, and `make gls` has not run.
- The power proxy has little margin: the busiest wide registers (the packer's open beat and the
  unpacker's slot register) load in 8.7% of cycles against 10%. The link layer takes each
  packed beat at once, so beats are not held open at x1 to fill densely.
- A response whose data is held up between two flits (for example during a replay) stalls the
  R channel for every ID until it completes, because R beat 0 leaves before the rest of the
  response has arrived.
- A full issued-request table (128 entries) or all eight atomic slots busy stalls issue for
  every source. Strict isolation on the read path needs admission limits that sum to at most
  128; the default limit of 128 per source does not.
- A width change under link errors can take longer than 2,000 cycles: when a replayed flit is
  lost at x1 while a nak is outstanding, recovery waits for the nak repeat timer (4,784 cycles
  seen once in a run outside the suite). The 2,000-cycle target is measured on a clean link.
- With `RSP_GRANT_LIMIT` set to 0, every turn goes to a waiting request, so a steady stream of
  requests starves the responses. The formal progress proof leaves that setting out.
- A peer reset sets `PEER_RESET` only, not `LINK_DOWN`, and is logged in the link-down log.
  Writing a `GRANT_*` register while the link initializes can make the credit check disagree
  with the grant the peer recorded, so grants are written only with `CTRL.LINK_EN` clear.
- The register block's unit testbench was written with its RTL. The top-level register tests
  were written from the documents only, and some log causes are reached only in unit tests
  (see the test plan). The counter wrap test presets counters through internal names.
- `top/width_last_ack` does not reach the path in which a duplicate is dropped and acked,
  because later payload flits carry the cumulative ack. The path is covered by `dll/dup_ack`.
- Formal proofs do not cover the reorder unit's tag table (one response per tag, including a
  response racing its timeout), its per-ID lists since their rewrite, or posted-write order at
  the completer; the packer's progress bound is bounded at depth 40 (see the test plan).
- `scripts/power_sites.py`, which lists the wide registers for the power probe, still parses
  Verilator's JSON tree. Taking the list from Yosys after `proc` and `opt_dff` was tried and not
  finished, because registers written entry by entry get no common enable there.
- Coverage counts a branch where lcov's branch records put more than one Verilator coverage
  point on a line, so a branch alone on its line counts only as a line. Branches that one
  instance of a shared module cannot take (the read side of `acg_ore_front` never carries
  atomics, FIFOs whose flush is tied low) are counted and stay open.
- `make coverage` is not part of `make ci` and has not passed a complete run. Its instrumented
  top-level builds each hold one initialization file that the C++ compiler took more than 14
  minutes to compile at `-O1`, so CI would exceed its time. The figures of the test plan come
  from an incomplete run on the design before its last changes.
- `make ci` has not been run whole on this revision, and its time on two cores has not been
  measured. Its parts were run separately on an 8-core machine shared with other jobs: lint,
  elab, every unit test, every top-level test of both builds, the formal proofs (all pass), and
  the mutant rows (see the results table).

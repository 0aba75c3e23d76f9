Implementation
==============

The endpoint is synthesized for the ASAP7 PDK and laid out with the stock OpenROAD flow at
450 MHz. The headline figures of synthesis and the result of every layout run are in the
README.

Synthesis and timing
--------------------

The endpoint is too large for one synthesis run on a 24 GB machine, so ``make synth`` builds it
in parts. Every unit is synthesized by the stock OpenROAD flow as its own top, with its direct
sub-modules kept as hierarchy so that cells can be counted per sub-module. acg_rob and acg_ibc
are mapped for area (``SYNTH_AREA_UNITS``), the others for speed. The glue above the units
(``acg_core`` and the top) is synthesized once per build with the units as black boxes. This run
also elaborates every unit without overrides and fails if a unit instance gets other parameter
values, because the unit netlists are built with the defaults. Both builds therefore use the
same unit netlists. OpenSTA reads the netlists, links each top and times it at the slow corner
with ``syn/constraints.sdc``. ``SYNTH_JOBS`` units (two by default) are synthesized at a time, and
with two or more jobs both builds are timed at the same time (about 4 GB each).

The report of each build is ``build/syn/<top>/summary.rpt``. It gives cells and area per
instance down to the units' sub-modules, the worst setup slack and paths, the worst path that
starts and ends inside each unit, the worst path that leaves each unit through its ports, and
the unit outputs below 200 ps. Reset paths are left out before placement. A missing section or
figure fails the run.

The last run of ``make synth`` was made on this revision's RTL, with ``SYNTH_JOBS=2`` on an
8-core machine that also ran four layouts and Verilator builds of the test suites. It took 91
minutes (5,453 s) and at most 4.1 GB in one process, the timing of the endpoint. acg_rob took 23
minutes and acg_ibc 13 minutes with area mapping. The timing of the two builds took 44 and 47
minutes side by side, while the machine was out of free memory and swapping. Both
builds' reports were complete.

Signals between units
~~~~~~~~~~~~~~~~~~~~~

A signal that leaves a unit for another unit must leave a register, or its path must keep at
least 200 ps of setup slack in ``make synth``. The section on unit outputs lists every output
port of a unit with a path below that slack into a register outside the unit, with the path's
start and end and the number of cells between the start and the port. A port counts as
registered when a register of the unit drives it through at most one cell. Paths are searched
one per endpoint, once from any start and once from the unit's own registers. A port whose
paths all end where another port of the same unit is worse therefore shows only after that port
is fixed. The report closes with the number of unregistered ports below 200 ps.

Every such port is an exception. In the last run of ``make synth`` there is one, ``o_alloc``
from acg_ore to acg_rob, at +94.9 ps. The linked endpoint meets 450 MHz with +58.5 ps. It
leaves 22 levels of allocation logic in acg_ore. Registering it would make the reorder unit
record a tag's allocation a cycle after acg_ore takes the tag from the free list.

Registers on long paths
~~~~~~~~~~~~~~~~~~~~~~~

Four paths between units are broken by registers or by a changed choice of signals (rows LR8 to
LR11 of the design review). acg_ore registers the request it offers to the packer, and the
completer registers the local R channel before its beat lookup. The reorder unit's claim does not
pass the drains' pick into its ready queue, and acg_ore's splitter does not wait for allocation.
The register toward the packer costs one cycle of AR-to-flit latency (10 of 12 cycles).

Cell counts
~~~~~~~~~~~

The cells per unit and per sub-module are taken from the cells-per-instance section of
``build/syn/acg_link_endpoint/summary.rpt`` (``make synth``). acg_ibc contains a registered
local R channel and a spare response word (13,600 cells in ``acg_ibc_rsp``), which keeps
``i_rsp_ready`` from the packer off the completion path at one response per cycle. acg_ore
contains the request register toward the packer (2,432 bits). Each drain's lookup and release
share one port of the tag table.

acg_csr has 85,059 cells with its hierarchy kept. Most of them are the register file itself. It
has 8,142 flops (64 windows of 79 bits and the limit tables), each with reset and enable logic
because the flow maps no clock-gating cells, and a 256-word read multiplexer.

acg_txp holds its eight waiting bodies (18,432 bits) in flops behind ``acg_flop_1r1w`` rather
than in register-file macros. Both channels write a whole 2,304-bit body in one cycle, so a
macro organization that keeps that rate needs 36 macros however deep, of which 8 of 128 words
would be used. In flops it has 164,871 cells and 21,458 µm², against 115,398 cells and
22,700 µm² with the macros. Each flop's enable costs a multiplexer, because the flow maps no
clock-gating cells.

Three arrays of more than 4,096 bits stay in flops. They are the packer's two body stores
(9,216 bits each) and the completer's atomic slot payload (8 entries of 864 bits). The payload
is written by the R beat, the operand and the ALU, and is read by the ALU, the completion, the
W beat and the address channels in one cycle. The reorder unit's per-tag control fields (512
entries of one to three bits) stay in flops for the same reason and are each below the limit.

Layout
------

Constraints
~~~~~~~~~~~

``make pnr`` lays out each entry of ``UNITS`` in turn (by default every entry of ``PNR_UNITS``
in the Makefile) with the stock OpenROAD flow, from ``syn/config.mk`` and
``syn/constraints.sdc``, at 450 MHz. Every input and output port has its own minimum and maximum
delay, and the reset is timed from placement on. The port delays are measured from a virtual
clock (``io_clock``) that stands for the registers of the neighbouring units. It is ideal until
clock tree synthesis, where ``syn/io_latency.tcl`` gives it a source latency of 150 ps
(``ACG_IO_LATENCY``) as the insertion delay of a neighbour's tree.

.. list-table::
   :header-rows: 1

   * - Port delay
     - Inputs
     - Outputs
   * - maximum
     - 30% of the period (666.6 ps)
     - 30% of the period (666.6 ps)
   * - minimum
     - 0 ps
     - 50 ps, the clock uncertainty

The minimum delays are chosen so that hold results compose. A unit's output must hold until
150 ps after the edge (the 150 ps latency plus 50 ps of uncertainty, less the 50 ps minimum
output delay), and the next unit assumes that its input changes no earlier than 150 ps. Across
a boundary between two units, hold slack is therefore at least the sum of the two runs' hold
slacks, for trees of 150 ps on both sides. Hold is timed with no load on the outputs, because
the neighbour's input pin is the lighter and faster case. In an OpenSTA check at BC on the
platform's cells, a flop driving an output through one inverter reports +34.3 ps, a unit
whose input goes straight into a flop reports -57.9 ps, and the two joined report -21.8 ps,
above the sum of -23.6 ps. A unit whose own tree is shorter than 150 ps pays for the difference
with hold buffers on its outputs.

A run passes when every net is routed, the detailed router reports no DRC violation, and
neither setup nor hold slack is negative at the slow (WC) or the fast (BC) corner. The flow's
final report gives only the worse of the two corners, so ``syn/pnr_corners.tcl`` reports each
corner from the routed database and its extracted parasitics, and ``syn/pnr_report.sh`` prints
one result line per run. A missing report or section fails the run. Hold is repaired with 20 ps
of margin (``ACG_HOLD_MARGIN``), and the repair in clock tree synthesis may add buffers up to 100%
of the instance count (``ACG_HOLD_BUFFER_PERCENT``, set by ``syn/pnr.sh`` through
``syn/io_latency.tcl``) instead of the tool's 20%.

Runs and reduced sizes
~~~~~~~~~~~~~~~~~~~~~~

A unit of at most 40,000 cells is laid out whole. A larger unit is laid out as its sub-modules,
each as its own top, with the parameters of its instance given after a colon
(``acg_ore_front:IS_WRITE=1``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout runs
   * - acg_lpm
     - ``acg_lpm``
   * - acg_rxu
     - ``acg_rxu``
   * - acg_dll
     - ``acg_dll_rx``, ``acg_dll_tx_frame``, ``acg_dll_tx_crc``, ``acg_dll_tx_out``,
       ``acg_dll_replay``, ``acg_dll_init``
   * - acg_ore
     - ``acg_ore_front:IS_WRITE=0``, ``acg_ore_front:IS_WRITE=1``, ``acg_ore_wbuf``,
       ``acg_ore_limit``
   * - acg_csr
     - ``acg_csr_count:COUNT=18``, ``acg_csr_count:COUNT=64``, ``acg_csr_log``
   * - acg_txp
     - ``acg_txp_store:NUM_VC=1,DEPTH=2``, ``acg_txp_credit``
   * - acg_ibc
     - ``acg_ibc_route``, ``acg_ibc_accept``, ``acg_ibc_hold``, ``acg_ibc_wbuf:BANKS=1``,
       ``acg_ibc_sched:SOURCES=32,ISSUED=64``, ``acg_ibc_feeder:W_DEPTH=3``,
       ``acg_ibc_atomic:POOL=4``, ``acg_ibc_aw``, ``acg_ibc_rsp_select``, ``acg_ibc_rsp_wlist``,
       ``acg_ibc_rsp_data``
   * - acg_rob
     - ``acg_rob_intake``, ``acg_rob_tags:TAGS=256``, ``acg_rob_rdrain``,
       ``acg_rob_bdrain:RELEASE_DEPTH=4``, ``acg_rob_list:ID_W=7``, ``acg_rob_bank``,
       ``acg_rob_ready_queue``, ``acg_rob_free_list:ENTRIES=512,WIDTH=12``,
       ``acg_rob_free_list:ENTRIES=256,WIDTH=8``

Every size in the design (tags, granules, header entries, windows, replay flits) is a package
constant, except in seven sub-modules that are too large for one layout run at full size. Their
sizes are parameters that default to the full sizes, and they are laid out reduced. The full
sizes come from ``make synth``, which keeps the hierarchy, and the reduced sizes from the
layout flow's own flat synthesis of the sub-module alone.

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Parameters
     - Full size
     - Laid out at
     - Cells at full size
     - Cells reduced
   * - ``acg_txp_store``
     - ``NUM_VC`` (channels), ``DEPTH`` (waiting transactions per channel)
     - 2 channels, 4 deep
     - 1 channel, 2 deep
     - 110,407
     - 27,571
   * - ``acg_rob_tags``
     - ``TAGS``, ``ID_W``
     - 512 tags
     - 256 tags
     - 62,066
     - 30,774
   * - ``acg_rob_list``
     - ``TAGS``, ``ID_W``
     - 8-bit IDs
     - 7-bit IDs
     - 36,447
     - 21,415
   * - ``acg_ibc_sched``
     - ``SOURCES``, ``ENTRIES``, ``ISSUED``
     - 64 sources, 512 entries, 128 issued
     - 32 sources, 64 issued
     - 61,668
     - 30,747
   * - ``acg_ibc_wbuf``
     - ``BANKS``
     - 2 banks
     - 1 bank
     - 49,301
     - 21,002 and 9 RAM macros
   * - ``acg_ibc_feeder``
     - ``W_DEPTH`` (write beats queued)
     - 4
     - 3
     - 35,082
     - 29,339
   * - ``acg_ibc_atomic``
     - ``POOL`` (atomic slots)
     - 8
     - 4
     - 54,036
     - 30,800

Logic in a unit's own top module, outside its sub-modules, is laid out only when the unit runs
whole. The full-size design is synthesized and timed by ``make synth``. Runs whose ports need a
longer die edge than 40% core utilization gives are made at the lower utilization listed in
``syn/pnr_utilization.txt``, which ``syn/pnr.sh`` reads. The same file packs acg_dll_replay at
55% to shorten its clock trees (see Hold failures).

The transmit side of the link layer (``acg_dll_tx``, 42,537 cells flat) contains no logic of its
own. Its three pipeline stages are laid out alone, and every signal between them leaves a
register except the ready and empty chains. The counts come from the flow's synthesis of each
module alone.

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Contents
     - Cells
   * - ``acg_dll_tx_frame``
     - packer queue, flit choice, link header, ack and credit scheduling, stage a
     - 14,909
   * - ``acg_dll_tx_crc``
     - stage 1 of the CRC, stage b
     - 18,956
   * - ``acg_dll_tx_out``
     - stage 2 of the CRC, trailer insertion, output register
     - 6,926

The completer's response generator, ``acg_ibc_rsp``, has 54,982 cells when synthesized flat.
It contains only the connections of three sub-modules, which are laid out at full size. The
read-return data banks are placed with the response words, so that the two 1,024-bit words of a
read do not cross a port. With the banks beside their control instead, the response-word
sub-module would have about 4,750 port bits on a die of about 20,000 cells.

.. list-table::
   :header-rows: 1

   * - Sub-module
     - Contents
     - Cells flat
     - Port bits
   * - ``acg_ibc_rsp_select``
     - issued-request free list and table, B and error queues, read-return control, completion
       select, stale flags, atomic failure report
     - 17,240 and 2 register-file macros
     - 796
   * - ``acg_ibc_rsp_wlist``
     - write list of each source
     - 15,399
     - 30
   * - ``acg_ibc_rsp_data``
     - read-return data banks, response header and data, output and spare words
     - 20,780 and 32 register-file macros
     - 3,742

Apart from the reduced sizes above, the parameter values are those of the instances in the
design. ``acg_csr_count`` counts 18 events in ``u_count`` and 64 sources in ``u_stall``. The B
drain of the reorder unit keeps 4 releases. Its two free lists hold 512 tags of 12 bits with the
generation and 256 granules of 8 bits.

The README's layout table lists the runs made so far and the runs not yet made.

Notes on the passing runs
~~~~~~~~~~~~~~~~~~~~~~~~~

Under the earlier port budgets the detailed router of acg_rxu was stopped once when the machine
ran out of memory, and the run was continued from its global route with the same settings. Its
hold repair added 2,594 buffers (10% of the area), because 1,465 endpoints were within the 20 ps
margin after clock tree synthesis. Under the present budgets the repair adds 5,056 buffers.

acg_ore_limit ended 0.8 ps short of hold at BC on 2 endpoints with the default repair margin of
20 ps, and passes with a margin of 40 ps (``syn/pnr_hold_margin.txt``), at +19.4 ps. The write
side of ``acg_ore_front`` ended 0.7 ps short on one output (``u_piece.o_data[122]`` through one
buffer to ``o_piece[122]``, with the unit's tree at 81.6 ps against the neighbour's 150 ps),
because the routed parasitics moved that path by more than 20 ps after the repair. With a
40 ps margin it passes at +8.1 ps.

Clock insertion delay
~~~~~~~~~~~~~~~~~~~~~

The insertion delay of each unit's own tree shows how close 150 ps comes to a real tree. It was
read from the routed database with its extracted parasitics on the earlier runs. For acg_dll_rx
and acg_dll_replay it was read after clock tree synthesis without the hold repair, with
parasitics estimated from placement (for acg_rxu this estimate was 187 to 223 ps at WC, above
the routed figure).

.. list-table::
   :header-rows: 1

   * - Run
     - Insertion delay, WC
     - Insertion delay, BC
   * - acg_dll_init
     - 83 to 94 ps
     - 42 to 47 ps
   * - acg_txp_credit
     - 77 to 85 ps
     - 40 to 44 ps
   * - acg_csr_log
     - 111 to 128 ps
     - 52 to 61 ps
   * - acg_ore_limit
     - 154 to 176 ps
     - 86 to 101 ps
   * - acg_rxu
     - 159 to 188 ps
     - 90 to 109 ps
   * - acg_dll_rx
     - 267 to 309 ps
     - 178 to 210 ps
   * - acg_dll_replay, stock floorplan
     - 449 to 678 ps
     - 315 to 505 ps

For units of 10,000 to 15,000 cells, 150 ps is close to the slow corner's insertion delay and
above the fast corner's. The smaller units have shorter trees, so their registered outputs meet
the neighbour's later capture edge with little hold slack (acg_ibc_aw needed 229 hold buffers
on its 587 cells). Larger units are deeper, so their inputs straight into registers miss hold.
In acg_dll_rx (4,422 clock sinks) they miss by up to 39.8 ps at WC after clock tree synthesis
(``i_accept`` into ``o_hdr_accept``, 4,357 endpoints below the margin). With the tool's limit of
20% the repair stopped 16 ps short of the margin after 6,478 buffers. At 40% it placed 8,855 and
the run passed under the earlier budgets, and under the present budgets it places 13,686.

Hold failures
~~~~~~~~~~~~~

acg_dll_replay is mostly its 16 RAM macros (22,472 µm² of 24,187 µm² before buffering). The
stock macro placer laid them around the edge of the die, half of them turned so that their clock
pins faced the die edge, and the pin placer put ``i_clk`` on the bottom edge in a 4 µm gap between
two macros, 84 µm of macro away from the logic. Clock tree synthesis put a long-wire buffer on
``i_clk`` (120 ps at WC), and both trees spanned the whole die. The inputs into the RAM
write-data register (``i_write_data`` into ``ram_wdata_r``) failed hold by up to 516 ps at WC
before the repair, and the two earlier attempts stopped at their buffer limit (-301.9 ps after
3,823 hold buffers at best).

The unit's floorplan is therefore set in ``syn/config.mk``. ``syn/ram_macros.tcl`` places the
macros in two rows of eight at the bottom and top of the core, with their pin edges next to a
channel of logic in the middle, and mirrors the top row so that both rows have their clock and
write-data pins on the channel. ``syn/clock_pin.tcl`` puts ``i_clk`` at the middle of the right
edge. The core is packed at 55% (``syn/pnr_utilization.txt``), which shrinks the die edge from
250 µm to 214 µm, and clock tree synthesis puts up to 40 sinks within 60 µm on each leaf buffer
instead of the 30 within 50 µm that it chose itself, which takes a level out of the register
tree. The table gives the trees after clock tree synthesis for each step, before the repair and
with parasitics estimated from placement.

.. list-table::
   :header-rows: 1

   * - Floorplan
     - Register tree, WC
     - Macro tree, WC
     - Worst hold, WC / BC
   * - stock flow, 40% core utilization
     - 487 to 678 ps
     - 468 to 623 ps
     - -516.1 / -375.5 ps
   * - macros in two rows, clock pin at the right edge, 40%
     - 413 to 540 ps
     - 406 to 436 ps
     - -367.7 / -254.6 ps
   * - the same at 55%
     - 387 to 474 ps
     - 363 to 389 ps
     - -296.2 / -186.9 ps
   * - and leaf clusters of up to 40 sinks
     - 344 to 431 ps
     - 342 to 368 ps
     - -261.7 / -175.2 ps

The trees stay more than twice the 150 ps taken for a neighbour, because the macros' pins span
the width of the die, so the inputs still need hold buffers (2,749 endpoints below the margin
at the repair). A BUFx2 gives about 13 ps at BC, so the worst endpoints would need 15 in a row.
The platform keeps its delay cells (HB1xp67 to HB4xp67) on its dont-use list with its other
small cells. For this unit the hold repair of clock tree synthesis may use HB4xp67
(``ACG_HOLD_CELLS``), which gives about 2.5 times the delay of a BUFx2 at BC for 1.4 times its
area. In the first run with this floorplan the repair met the 20 ps margin with 2,897 buffers,
and the repair after global routing, which keeps the platform's dont-use list, added 254 more
and ended setup at +2.5 ps. The run with this floorplan routes every net with no violation and
passes at both corners, with +0.6 ps of hold slack at BC (``make pnr UNITS=acg_dll_replay``).

Both AXI front ends of acg_ore have 5,274 ports, which do not fit on the die that 40% core
utilization gives the earlier fronts' 7,400 cells (222 µm of perimeter for 2,250 pin positions). The pin
placer asks for 506 µm, so these runs are made at 7% core utilization (``CORE_UTILIZATION=7``).
The clock tree of that larger die puts the read side's inputs 168 ps short of hold. With the
tool's 20% buffer limit the repair of the earlier front stopped 6.5 ps short after 3,115
buffers. With the present limit of as many buffers as instances, both sides of the present front
(about 9,300 cells each) pass.

The completer's intake is laid out as its two parts, ``acg_ibc_route`` (slot register, routing
and lane rotation, 18,577 cells and 3,552 ports) and ``acg_ibc_accept`` (header check, free
lists, header buffer and word assembly, 25,118 cells and 5,797 ports), both at the full size.
Neither fits its ports at 40% core utilization. Pin placement passes at 30% for acg_ibc_route
and at 35% for acg_ibc_accept (``CORE_UTILIZATION=30 make pnr UNITS=acg_ibc_route``). The rest
of those two runs has not been made.

Gate-level simulation
---------------------

Reset check
~~~~~~~~~~~

The gate-level reset check (``make gls-reset``) passed in Icarus on the synthesized and on the
routed netlists of acg_lpm and acg_rxu, and on the synthesized netlist of the whole endpoint from
``make synth`` (the glue and the eight unit netlists). No bit was unknown over 200 cycles after
reset. The last run on the whole endpoint, on 23 December 2026 with this revision's netlist, took
4.3 minutes and at most 10.7 GB resident, as measured by ``/usr/bin/time -v``. It was run
under a 15 GB address-space limit (``prlimit --as``) beside three layout runs.

.. list-table::
   :header-rows: 1

   * - Netlist
     - Control bits checked
   * - acg_lpm
     - 3,800
   * - acg_rxu
     - 33,000 (its header valids, slot info, cumulative credits and the valid bits of both
       error reports)
   * - whole endpoint
     - 3,600 (every valid and ready of both AXI sides and the flit interface, the PCS lane
       mask and request, PREADY and the interrupt)

The same check fails when reset is never asserted.

Build
~~~~~

``make gls`` runs ``top/smoke`` in Verilator with the netlists of ``make synth`` in both nodes of
the testbench. Read at once, these netlists do not fit the machine. A flat build of the two nodes
(about two million cells) was still elaborating after 90 minutes at 12.5 GB, and a hierarchical
build of the whole testbench exceeded an 8 GB limit within a minute, in the first pass that
reads every module. ``scripts/gls_units.sh`` therefore builds each unit netlist as a library of
its own, under a small top and with the unit as its only hierarchical block, so that the unit's
kept sub-modules are compiled into its library. The testbench is then built with the glue
netlist and the eight libraries, which serve both nodes.

Yosys names a kept sub-module after its parent instance, and Verilator does not match such an
escaped name to its block, so the script renames these modules and writes each module to a file
of its own. The C++ is compiled at ``-O0`` (``GLS_VFLAGS``), which about halves its compile time.

First run on the whole endpoint
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The first run, on 21 December 2026, built every kept sub-module of a unit as a hierarchical block
of its own. It was pinned to two cores with every process limited to 8 GB of virtual memory, and
the unit libraries took 47 minutes and at most 3.3 GB in one process. ``top/smoke`` failed with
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

A second whole-endpoint run, with each unit as one block, was made later that day on the
netlists of an earlier revision of this tree, beside two layout runs. It showed that a parallel
``verilator --build --hierarchical`` verilated each block twice at once into the same folder,
because Verilator's hierarchical makefile gives a block's wrapper and its makefile as two
targets of one rule (two processes of 6.1 GB each for acg_rob). ``scripts/gls_units.sh`` now
verilates each block once and then builds its C++ in parallel. The memory figures of the first
run above are therefore those of one of two copies, and whether the duplication played a part
in the packer's corruption has not been tested. With the fix the acg_rob library was built in
18 minutes at 6.2 GB in one process. The acg_ibc library did not fit beside the layout runs and
was stopped by the kernel at 4.3 GB, so the run did not reach the test. ``make gls-reset`` on the
same netlists ran out of a 9 GB limit in Icarus, against the 10.6 GB of its earlier pass, and has
no result for that revision.

Runs with one unit as netlist
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the script changed, ``top/smoke`` passed on 21 December 2026 with acg_txp as netlist in both
nodes and the glue and every other unit as RTL (1,789 checks, 5,587 cycles, 199 s of simulation
after a 233 s build). The library took 14 minutes to build, with 4.0 GB in its largest process.
The packer's ports were also recorded in each cycle of a second build of this kind and of an
all-RTL build with the same recorder. They were equal until the packer's inputs first differed
(cycle 1,694 in node A, 1,862 in node B, where one build presents a request that the other does
not). These runs were pinned to two cores with every process limited to 6 GB.

The traffic of ``top/smoke`` depends on Verilator's random seed, so its check and cycle counts
change between builds even on RTL and are not compared between builds.

.. list-table::
   :header-rows: 1

   * - RTL build of ``top/smoke``
     - Checks
     - Cycles
   * - as built
     - 2,114
     - 5,614
   * - with the recorder added
     - 1,981
     - 5,661
   * - with seed 2
     - 2,176
     - 5,612

The same build route passed ``top/smoke`` with acg_lpm as netlist in both nodes and the other
units as RTL, and so did an earlier form of it (the whole testbench built hierarchically) with
acg_lpm and acg_rxu as netlists.

The whole endpoint has not passed ``make gls``. The acg_rob library (34 MB of netlist) builds as
one block. On this revision's netlist, on 23 December 2026, it took 19 minutes, with the
hierarchical pass (2.5 GB) and the block's pass (6.0 GB) held in memory at once. Whether the
acg_ibc library (48 MB) builds within the memory left beside layout runs is not yet known.

Verification
============

The top-level testbench connects two ``acg_link_endpoint`` instances, node A and node B,
back to back through a switch and channel model. A second build of it makes node B an
``acg_link_completer`` (see *Completer-only testbench*). Every check compares the design
against a transaction-level reference model written from the interface specification, and
expected CRC values come from zlib ``crc32`` through DPI-C. The testbench is module based:
each port has its own bus-functional model with tasks, and no value is taken from the design
to predict another.

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Role
   * - ``tb_top``
     - two nodes, clock, reset, test sequences, watchdogs, final checks and figures
   * - ``acg_tb_axi_mgr``
     - AXI4 manager on the subordinate port of each node; random and directed requests,
       response bookkeeping per ID, random RREADY and BREADY
   * - ``acg_tb_axi_mem``
     - local memory on the manager port of each node; latency range, four memory channels
       with their own latencies, random ready and valid on every channel, exclusive monitor
       that can be switched off, interleaving of R beats of different IDs, and a stall that
       takes and answers nothing
   * - ``acg_tb_apb``
     - APB4 accesses that program node IDs and windows and enable the link
   * - ``acg_tb_pcs``
     - paces ``i_tx_ready`` by lane mask, trains lane-count changes jointly with the other
       node's PCS model, answers idle and wake per side, and checks the four-phase handshake
   * - ``acg_tb_power_probe``
     - counts, for every design register of 128 bits or more, the cycles in which its load
       enable is active
   * - ``acg_tb_channel``
     - one direction of the switch; fixed delay, random and aimed impairments of whole flits,
       extra delay on the return path, and bookkeeping of the sender's flit stream (see
       *Channel model*)
   * - ``acg_tb_flit_mon``
     - checks each flit's CRC and slot rules and counts flits, on both transmit ports and
       both receive ports
   * - ``acg_tb_pkg``
     - transaction class, reference model, memory images and cover points

Node B's memory is the 16 MB region at 0x2_0000_0000, which node A reaches through its
window 0. Node A's memory is the region at 0x1_0000_0000, reached by node B the same way.
Window 1 covers 0x3_0000_0000 and is left disabled, and nothing is mapped at 0x4_0000_0000,
so both produce window misses. The first 64 KB of each region carries plain reads and
writes, offset 1 MB carries random atomics and offset 2 MB carries the directed atomic
races.

With two nodes, each local memory has one remote peer. A second remote source is made up by
the channel model, which writes that source's requests into the peer's flits (see *Channel
model*), and ``two_source_writes`` uses it to make writes of two sources meet on one address.
The memory model also plays the local accelerator: on request it writes a few bytes straight
into memory a set number of cycles after an exclusive read to that address, which clears every
reservation that the write overlaps.

The channel delay is 100 cycles in each direction. The channel is clean unless a test below
says otherwise.

PCS model
---------

The two PCS models share the lanes of the link, which start untrained and stay trained
through a reset of either node. A reset only takes its side out of idle and drops its open
request. Requests are answered as follows.

.. list-table::
   :header-rows: 1

   * - Request
     - Acknowledged
     - Transmitter
   * - any mask, lanes untrained
     - after the wake delay (200 cycles), by this side alone
     - held, lanes not trained
   * - the mask the lanes already have
     - after 16 cycles, by this side alone
     - keeps sending
   * - 0000 from x1 (idle)
     - after the wake delay, by this side alone
     - held from the next flit boundary, then idle
   * - 0001 from idle (wake)
     - after the wake delay, by this side alone
     - idle until the acknowledge
   * - another lane count
     - on both sides in the same cycle, once both have requested the same mask, the lane
       delay (1,000 cycles) has passed since then, and both transmitters are held
     - keeps sending until both have requested, then held from its next flit boundary

A side whose peer is reset during joint training stops training, sends again at the old
lanes and waits for the peer's new request. ``i_tx_ready`` is high in every cycle at x4, in
one cycle in two at x2 and in one in four at x1. A flit is never cut. The model reports as
an error a request dropped before its acknowledge, a mask that changes while requested, a
request raised before the acknowledge fell, a mask other than 0000, 0001, 0011 and 1111, idle
requested at another width than x1, any request from idle other than 0001, and two sides that
wait for each other with different lane counts. The testbench also checks that both models
always agree on the lanes of the link.

A receive tap between each channel and its node can drop a chosen flit or flip a bit of its
CRC. The directed power tests aim it by flit contents: the first flit that carries
``pm.agree``, the first payload flit, or every flit that brings a new acknowledge. Node
A's memory and node B's memory can spread 256-byte blocks over four channels, chosen by
address bits 9 and 8, whose latencies lie evenly about the configured range, so the mean
latency does not change. Reads of one ID still return in request order.

Channel model
-------------

Each direction of the switch takes a whole flit from the sender before it decides what to do
with it, and then queues both beats with their own arrival times plus the delay. A sender
reset between the two beats puts beat 0 on the wire alone. Every impairment is drawn from the
simulation seed, so a test line always sees the same flits damaged.

.. list-table::
   :header-rows: 1

   * - Impairment
     - Effect
   * - random
     - a flit is dropped, duplicated, given one flipped bit anywhere in either beat, or marked
       with the FEC flag, each with its own probability
   * - field flips
     - one bit is flipped in the link header, a slot map, a transaction header slot or the
       CRC, the field chosen at random among those enabled
   * - init flits
     - init flits are dropped or duplicated with their own probabilities
   * - aimed
     - payload flits with a given sequence number are dropped or damaged a set number of
       times, after a set number of transmissions are let through, counting either every
       transmission or replays only
   * - straddle
     - the first fresh flit that ends inside a response triggers an action, which drops its
       next flit a set number of times, or every later flit until the test clears it
   * - credit loss
     - a flit whose credit-return fields differ from those of the previous flit (or the
       previous payload flit) is damaged with a set probability
   * - malformed
     - a fresh payload flit that carries a transaction of the chosen channel (and opcode, if
       one is chosen) is given a slot of kind 3, a data slot turned empty, or a transaction
       header that claims one data slot more or fewer than the slot map carries, or the flit
       is given a link header of kind 3, and its CRC is computed again with zlib ``crc32``
   * - made-up flit
     - a payload flit with the sender's last link header fields, its next sequence number and
       slots written by the test is put directly ahead of the sender's next init flit, as if
       the sender had sent it just before a reset
   * - masked read
     - the read request header with a chosen address in a fresh payload flit, when two empty
       slots follow it, is given ``has_mask`` and those slots as its mask
   * - second source
     - the channel stands in for a source node other than the sender. A share of the
       receiver's request-header grant is taken out of its init flits, the source's requests
       are written into empty slots of the sender's fresh payload flits (at most one request
       header per beat), their credit returns are taken out of the receiver's link headers,
       and the receiver's responses to that source (header only) are turned into empty slots,
       with their credit returns added to the sender's link headers

A malformed flit is recorded with its original beats, and the receive-side flit monitor checks
the slot rules on the original, so that only the design sees the broken flit. The channel also
works out, from the rules of the first-error log, which cause, slot and slot bytes the
receiver must log for it.

The channel follows the sender's stream as it leaves the transmit port. It counts fresh and
replayed payload flits, replay runs (a payload flit whose sequence number is not one more
than the previous one), replays that pass from sequence 4095 to 0, changes of the nak count,
changes of the credit-return fields, and the distinct nonzero epochs of init flits. It
records the sending cycle of every fresh flit and the arrival of every acknowledge at the
far port, which gives the acknowledge round trip and the largest number of flits sent and
not yet acknowledged. It also keeps the tag of every request header until a response header
with that tag comes back, and a tag sent again before that is an error. An init flit from
the sender clears its tags.

Reference model
---------------

The model keeps, for every byte of remote memory, the history of writes and atomics that
reached it. Each record holds its source node, its AW acceptance order, the cycle at which
it was accepted and the cycle at which its B arrived. A write is ordered after another when
both come from one source node and it was accepted later, or when the other one's B arrived
before it was accepted. These are the only orders that the interface specification fixes
between writes to one address. A write of the second source that the channel stands in for
is entered as a source of its own, accepted in the cycle in which the channel put it into a
flit and done in the cycle in which node B sent its response.

A read byte is accepted when it equals a value that was current at some time between the AR
handshake and the R beat. That is the value of a write accepted before the beat and not
overwritten by an ordered later write whose B arrived before the AR, or the initial
content when no write had completed. Order is therefore free exactly where the specification
leaves it free: reads against writes in flight, writes from different nodes in flight
together, and requests with different IDs. The final memory image of each node is checked
byte by byte against the values that no ordered later write covers. For each byte the model
first takes, from the records completed before the AR, the latest acceptance cycle and the
latest order of each source. A record is hidden when it completed before that cycle or is
older than that order, so a check takes time linear in the byte's history even when a test
keeps to a small address range.

An atomic is checked the same way. The original value returned by AtomicLoad, AtomicSwap
and AtomicCompare must be a value the history allows, and the value written is computed
from it with little- or big-endian arithmetic. AtomicStore returns no data, so every old
value the history allows is carried forward. A window miss predicts DECERR with zero data
on every R beat, an atomic that breaks the AXI5 size, length, burst or alignment rules
predicts SLVERR, and everything else predicts OKAY. When the memory model fails exclusive
writes at random, an atomic may also end in SLVERR after its retries, and then it has
written nothing. A test can make a range of 256-byte blocks of local memory answer SLVERR or
DECERR. The model then predicts that status with zero data on every R beat of a piece in the
range, the worst status of its pieces on the B of a burst, the status on both responses of an
atomic, and no write to the bytes of the range.

The beats of a FIXED burst are separate writes at the destination. A read accepted before
the burst's B arrives may return the value of any beat, or an older value, and a read
accepted after it returns the last beat or newer data. A local write by the accelerator is a
record of its own source, accepted and completed in one cycle.

A request that a link fault may cut off (a reset of the peer, a link down, a malformed flit,
or a tag timeout in a test that allows one) is marked when the fault starts, together with
every request accepted until both nodes are seen up again. A marked request may answer
SLVERR with zero data in place of OKAY. A marked write or atomic that answers SLVERR may
still have executed at the peer, so it stays in the history as a write that never completes,
and an atomic's bytes may then hold any value. A test that requires a timeout marks its
requests so that only SLVERR is accepted. Every request must still be answered exactly once.

The manager model checks the AXI rules that need no memory contents. R beats are matched to
the oldest open read of their ID, so any reordering within one ID shows up as a data
mismatch. RLAST must be set on exactly the last beat, and a B must arrive exactly once per
write burst and only after its last W beat. The beats of one piece of a remote read must
arrive with no R beat of another ID between them. A response with no open request of its ID is an
error. Requests that a reset of their own node cancels are removed from the bookkeeping, and
the writes among them stay in the history as writes that may or may not have happened.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - R data and status of every read and atomic, B status of every write and atomic
     - reference model, at each response
   * - final memory image of both nodes
     - reference model, at the end of every test
   * - every accepted request answered exactly once
     - manager model, at the end and by the no-progress watchdog (40,000 cycles)
   * - flit CRC equals zlib ``crc32`` over bytes 0 to 251, or its inverse for a payload flit
       cut by a link down
     - flit monitor, every flit on both transmit ports
   * - slot rules: a header's mask and data slots follow it without gaps, no data slot
       without a header, at most one header per channel per beat, no kind 3, no payload flit
       with every slot empty, control flits carry no slots, reserved bits zero
     - flit monitor, payload flits in sequence order
   * - header source and destination equal the node IDs, opcode legal for its channel
     - flit monitor
   * - the transmitter never skips a sequence number
     - flit monitor
   * - credits in use stay between zero and the peer's grant in all four pools
     - ``tb_top``, at every cycle, from transmitted headers and the cumulative returns
       received, counted per link session (the pair of epochs in the flits) and compared only
       when both counts belong to the same session. A node's used counts restart at its own
       reset and at its first init flit after its link down, as its credit counters do, and
       the returns at each init flit of the peer, so a peer's reset leaves the old session's
       counts in place for its flits still in the channel. The grant is the one recorded when
       the session is first compared
   * - manager port shape: size 7, INCR, one or two beats inside one 256-byte block,
       ARID 0x00 to 0x7F for reads, AWID 0x40 plus the source node for writes, ID 0x80 to
       0x87 for atomics (with the lock bit, except the normal write that follows an exclusive
       read answered OKAY), and no ARID reused while a read on it is open
     - memory model
   * - valid and payload held until ready on every AXI, APB and transmit handshake
     - concurrent assertions in the port models and ``tb_top``
   * - no ready or valid output, PCS request or interrupt while reset is held
     - concurrent assertions in ``tb_top``
   * - lane mask 1111 and no lane request in the first cycle after every reset
     - concurrent assertion in ``tb_top``
   * - ``IRQ_STATUS`` zero at the end of every test, except ``CRC_ERROR`` when the channel
       damaged a flit or a reset cut one and the events that the test provokes; ``o_irq``
       low after the clear; an unmapped address answered with PSLVERR and zero data
     - ``tb_top``
   * - PCS request held until acknowledged and its mask stable
     - concurrent assertions in the PCS model
   * - a request tag is not sent again until a response with that tag has come back, which
       covers the quarantine of timed-out tags
     - channel model, every request header of a fresh flit
   * - the link comes up exactly once on each node after a reset or a malformed flit, and
       each node uses one new nonzero epoch in its init flits
     - ``STATUS.LINK_UP`` polled every few cycles on both nodes, and the channel model
   * - the error events that a test provokes are set in ``IRQ_STATUS``
     - the test, after the fault
   * - every knob given is one the test uses, and every channel impairment given a nonzero
       rate damaged, dropped or duplicated at least one flit
     - ``tb_top``, at the start and at the end of every test
   * - ``ERR_INFO`` and ``ERR_DATA`` after a malformed flit equal the prediction of the
       channel model
     - the malformed tests

A cycle watchdog (400,000 cycles unless a test sets another limit) ends a hung test as a
failure.

Tests
-----

``scripts/run_tests.sh dv/top`` runs every line of ``dv/top/tests.txt`` with a fixed seed
and random initial state. A test passes when it ends with no error and prints
``TEST PASSED``. A line that runs another test's stimulus on a new seed or with other knobs
names that test with ``+base``, and the test's own checks and required cover points apply.

The plusargs of a line are its knobs. The knobs of the port, memory, PCS and channel models
apply to every test from reset on, including the field flip, init flit and credit loss
rates (``+field``, ``+init_drop``, ``+init_dup`` and ``+credit_loss``). The shape of random
requests (``+mix_read``, ``+mix_write``, ``+mix_atomic``, ``+mix_miss``, ``+short``,
``+max_len``, ``+span`` and ``+ids``) applies in the tests that draw random requests. Every
other knob belongs to the tests that read it. A test stops at its start with an error that
names the knob when it is given a knob that it does not read, or one for a model that it
sets itself (for example ``+mem_lat_min`` in ``tag_timeout``, or ``latency`` without
``+rready=100`` and ``+axi_gap=0``). At the end, a knob that was given and never used fails
the test, and so does a channel impairment with a nonzero rate that met no flit.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``smoke``
     - four 256-byte writes from each node, reads of the same blocks, then 40 random
       requests per node
     - data written is read back
   * - ``random``
     - 600 random requests per node in both directions: INCR, WRAP and FIXED bursts,
       narrow sizes, unaligned INCR starts, partial strobes and strobes outside the active
       lanes, atomics and window misses; backpressure on every channel of both AXI ports
     - the random burst shapes, backpressure, interleaved R beats at local memory and a
       transaction that continues into the next flit are reached
   * - ``atomics``
     - atomics of every kind, operation and legal size on both nodes, with the memory's
       exclusive monitor on and 20% of exclusive writes failed; 24 AtomicCompare rounds,
       half racing a plain write from node A on another AXI ID in both issue orders, half
       racing a local write into node B's memory between the exclusive read and write;
       then a read-back
     - every atomic cover point, compare equal and unequal, a failed exclusive write; a
       local write that lands inside an atomic forces a retry, so the atomic returns the
       local value and memory keeps it
   * - ``atomics_noexcl``
     - as ``atomics`` with the exclusive monitor off, so exclusive reads answer OKAY
     - every atomic cover point, the unsupported-exclusive path; the racing local write
       may be lost, which the interface specification allows without exclusive support
   * - ``decerr``
     - reads, writes and atomics to the disabled window and to unmapped addresses from node
       A, atomics that break the AXI5 rules on a window hit, random traffic from node B
     - DECERR with zero data for misses, SLVERR for illegal atomics, nothing changed in
       memory, and no request header sent by node A
   * - ``flood``
     - 2,000 single-beat requests per node (reads, writes and atomics of every size), 64
       outstanding, no backpressure, in both directions, at x4
     - a beat that starts both a request and a response header; one header per channel per
       beat is checked on every beat
   * - ``flood_x1``
     - as ``flood`` with 1,000 requests per node, after node A has been forced to x1 and node B
       has followed
     - both nodes stay at x1 through the flood, and a beat at x1 starts both a request and a
       response header; one header per channel per beat is checked on every beat
   * - ``ooo``
     - per round, a write to a block, then same-ID reads of that block and of four other
       blocks, with local memory latency from 5 to 400 cycles
     - response headers of one ID arriving out of acceptance order, with R still in order
   * - ``reset``
     - random traffic in both directions, both nodes reset together while each has at least
       four requests open, an APB read and an AXI read presented in the first cycle after
       reset, then reprogramming and more traffic
     - the APB read returns the ID register, the AXI read is answered DECERR because the
       window table was cleared, traffic after the reset completes
   * - ``latency``
     - eight single 256-byte reads from node A, each after 3,000 idle cycles, with RREADY
       held high
     - AR handshake to the first beat of the flit carrying the request header at most 12
       cycles; first beat at node A's receive port of the flit carrying the response header
       to RVALID at most 10 cycles
   * - ``link_errors``
     - as ``random`` with 400 requests per node, while the channel flips one bit in 2% of
       flits, drops 1% and duplicates 1% in each direction, and the path from node B to node
       A takes 60 extra cycles, so the acks of node A's flits arrive late
     - replayed flits and received CRC errors; every response and the memory images are
       still as predicted
   * - ``bandwidth``
     - 4,000 256-byte reads from node A with up to 512 open, local memory on four channels
       of 155, 195, 235 and 275 cycles (215 on average), channel 100 cycles each way, no
       backpressure
     - read data bytes per cycle at node A's R port after 1,500 cycles of warm-up
   * - ``width_change``
     - 256-byte reads and writes in both directions with up to 256 open per node and no
       backpressure; node B follows and node A is forced to x1 through ``PM_CTRL``, held
       there 4,000 cycles and forced back to x4, with neither node predicting
     - each change at most 2,000 cycles from the first flit of node A that advertises the
       new ``pm.target`` to the first payload flit at the new lanes on the later node; payload
       sent at x1 by both nodes
   * - ``power``
     - 150,000 cycles of 256-byte reads and writes from both nodes at random intervals, 5% of
       the x4 payload capacity in each direction, predictor and idle enabled on both nodes
       with the other power registers at their reset values
     - each node at x1 or idle, by its PCS lanes, at least 80% of the cycles from the start
       of the traffic; ``STATUS.WIDTH`` equal to the lanes whenever no lane request is open;
       every wide register's enable active in at most 10% of the cycles
   * - ``width_collision``
     - traffic at 20% of capacity; both nodes forced in the same cycle to x1 and x2, then from
       x2 to x4 and x1; the forces are lifted once both nodes request the same mask
     - the link settles at the wider width, no node requests the narrower one, and it stays
       there 3,000 cycles
   * - ``width_agree_lost``
     - a quiet link, node A forced to x1, the first flit from node B that carries
       ``pm.agree`` dropped; then 40 requests per node and a forced return to x4
     - the change completes after the repeat, and the time is reported
   * - ``idle_wake``
     - predictor and idle enabled, ``PM_WINDOW`` 256, no traffic until both nodes are idle,
       then after 0 to 1,999 more idle cycles one 256-byte read from node A of a block and ID
       drawn from the seed; again with the read from node B
     - the read is answered, and both nodes wake with 0001 on their own
   * - ``idle_race``
     - predictor and idle enabled, ``PM_WINDOW`` 256; ten rounds in which node A sends a read
       or a write of a random block 0 to 250 cycles after node B requests idle, each delay
       drawn from the seed within 10 cycles of 0, 30, 60, 80, 90, 100, 110, 130, 160 and 250
     - every request is answered
   * - ``width_replay``
     - as ``width_change``, with the first payload flit that node B receives after node A
       advertised x1 dropped, and on the return to x4 the first payload flit node A receives
       after node B agreed
     - both changes complete, the lost flits are replayed and nothing is lost or repeated
   * - ``width_last_ack``
     - node B reads from node A at 30% of capacity, stops, and node A is forced to x1; from
       node A's lane request until node B's acknowledge, every flit that brings node A a new
       acknowledge gets a CRC error
     - the change completes, the link stays up, every response arrives; ``CRC_ERROR`` set on
       node A
   * - ``width_peer_reset``
     - a quiet link; node B is forced to x1 and reset as soon as node A requests 0001, then
       programmed again
     - the link comes up again, both nodes end at 0001, ``PEER_RESET`` on node A, traffic
       in both directions, and a forced return to x4
   * - ``bandwidth_far``
     - as ``bandwidth`` with a channel of 131 cycles each way
     - the bandwidth target, with fewer than 144 of node B's flits unacknowledged at its
       ports at any time
   * - ``seq_wrap``
     - 256-byte writes and reads from node A and 256-byte reads from node B at full rate,
       until both nodes have sent 400 fresh flits past sequence 4095; node A's fresh flit
       4090 is dropped, its flit 4094 is dropped once more on its first replay, and node B's
       flit 4093 arrives with a bad CRC
     - a replay of each node passes from sequence 4095 to 0, node A restarts its replay, and
       every aimed impairment meets its flit
   * - ``credit_loss``
     - both nodes start again with grants of 4 request headers and 2 request data granules;
       12 rounds of 16 random requests per node, each followed by 3,000 quiet cycles; half of
       the flits that first carry a changed credit return are damaged
     - control and payload flits carrying a credit return are lost in each direction, no
       pool exceeds its grant, and every request is answered
   * - ``credit_loss_payload``
     - as ``credit_loss``, with the loss aimed at the first payload flit that carries each
       change
     - blank payload flits, which carry only a credit return, are lost in each direction and
       repaired by replay
   * - ``tag_timeout``
     - ``TAG_TIMEOUT`` of 1 tick on node A and a memory latency of 3,000 cycles at node B;
       eight 256-byte reads and eight 256-byte writes from node A; then reads of the written
       blocks with a latency of 10 to 60 cycles and a timeout of 8 ticks, and 200 random
       requests per node
     - each of the 16 requests answered SLVERR exactly once within 2,000 cycles, all 16 late
       responses seen on the link and dropped, ``TAG_TIMEOUT`` and ``LATE_RESPONSE`` set, no
       tag reused before its late response, and the later reads answered OKAY
   * - ``compare_race``
     - 32 rounds of an 8-byte AtomicCompare from node A; in half of them a plain 8-byte
       write from node A on another AXI ID to the same bytes, issued before or after the
       atomic; in the other half a local write into node B's memory 1 to 8 cycles or 100 to
       300 cycles after the atomic's exclusive read; the compare value equals the old or the
       new value
     - with one source, the outcome of the AW order; with two sources, one of the two serial
       orders, and both orders are reached; the final memory and a read-back through the link
       as the model predicts
   * - ``compare_race_noexcl``
     - as ``compare_race`` with the exclusive monitor off
     - as ``compare_race``, except that the local write may be lost
   * - ``timeout_during_replay``
     - channel of 40 cycles each way and ``TAG_TIMEOUT`` of 2 ticks on node A; 16 reads on a
       clean link, then 120 reads of 64 to 256 bytes, one every 30 cycles, while the flit
       after the first response that straddles two flits is dropped three times; then every
       block is read again with the timeout off
     - no timeout on the clean link; the straddling read is answered exactly once, with its
       data or with SLVERR; ``TAG_TIMEOUT`` is set; every read is answered once, and the
       reads that follow return the data the model allows
   * - ``reset_alone_a``, ``reset_alone_b``
     - random traffic in both directions; node A (or B) alone is held in reset for 16 cycles
       with its manager and memory models while each node has at least four requests open;
       an AR, an AW with its W beat and an APB read are presented in the first cycle after
       the reset, and the node is programmed again
     - the AR and AW are answered DECERR because the window table was cleared, the APB read
       returns the ID register, every request of the other node is answered once, the link
       comes up exactly once on each node with one new epoch each, and the other node shows
       ``PEER_RESET``
   * - ``peer_reset_init_loss``
     - as ``reset_alone_b``, with 30% of init flits dropped and 30% duplicated in each
       direction
     - as ``reset_alone_b``, with init flits dropped and duplicated in both directions
   * - ``single_loss``
     - as ``flood`` with 3,000 requests per node; six times, 1,500 cycles apart, one fresh
       flit of node A is dropped
     - exactly six changes of node B's nak count and six replay runs by node A, and none in
       the other direction
   * - ``malformed_kind``, ``malformed_gap``, ``malformed_header``
     - random traffic in both directions with ``TAG_TIMEOUT`` of 4 ticks; one fresh flit of
       node A reaches node B with a good CRC and a slot of kind 3 inside a request, a data
       slot of a response turned empty, or a write request header that claims one data slot
       fewer than the slot map carries
     - node B sets ``MALFORMED`` and ``LINK_DOWN`` and takes the link down, node A sets
       ``PEER_RESET``, the link comes up exactly once on each node, and every request is
       answered once with its result or SLVERR; node B's first-error log holds the cause,
       slot and bytes that the channel model predicts, with a count of 1, and is empty after
       a write to ``ERR_INFO``
   * - ``malformed_read``
     - as ``malformed_header`` with the header of a read request, which then claims one data
       slot
     - as ``malformed_header``; no request-data credit comes back for the data slot that the
       header claims, so node A's pool stays within its grant
   * - ``malformed_link_kind``
     - as ``malformed_kind`` with the timeout off, but the flit's link header is given kind 3
     - node B logs cause 7 at slot 0 and sets ``MALFORMED`` only, the link stays up on both
       nodes, the flit is replayed, and every request is answered OKAY
   * - ``malformed_no_timeout``
     - as ``malformed_header`` with a response header and the tag timeout off
     - as ``malformed_header``, so that no request can wait for a timeout
   * - ``malformed_wready``
     - as ``malformed_kind`` with the timeout off and mostly writes; node B's memory holds
       WREADY low from before the flit (once node A has 16 writes open, or after 1,500
       cycles) until 4,000 cycles after it
     - as ``malformed_kind``; node B does not come up while WREADY is held with 16 or more
       writes open, and the writes after the link comes back complete as predicted
   * - ``straddle_reset``
     - node B reads 256-byte blocks of node A every 20 cycles while node A runs random
       traffic; every flit of node A after the first response that straddles two flits is
       dropped, and 40 cycles later node A is reset alone and programmed again
     - the read whose response was cut is answered once with SLVERR, node B shows
       ``PEER_RESET``, and the traffic that follows is correct
   * - ``soak_1``, ``soak_2``, ``soak_3``
     - random traffic of 800 requests per node (600 in ``soak_3``) on seeds 11, 12 and 13;
       in each direction 1% of flits get a random bit flip, 2% a field flip, 1% are
       dropped, 1% duplicated and 1% flagged by the FEC, and the return path to node A takes
       40 extra cycles; ``soak_3`` also resets node A alone in mid-traffic with 20% of init
       flits dropped and 20% duplicated
     - every field damaged and replays in both directions, every response and the memory
       images as predicted, and the counts of impairments, replays, naks and CRC errors
       printed
   * - ``fixed_overlap``
     - 40 rounds of an 8-beat FIXED write of 8 bytes from node A, with four 8-byte reads of
       the same address on other IDs issued 0 to 23 cycles apart
     - at least one read returns a beat other than the last, and every read returns a value
       the model allows
   * - ``link_errors_far``
     - as ``link_errors`` on seed 201 with a 131-cycle channel each way, up to 256 requests
       open per node, no backpressure and no extra acknowledge delay
     - replays with the largest channel that the replay buffer covers, every response and
       the memory images as predicted
   * - ``flood_one_id``
     - as ``flood`` on seed 401 with reads and writes only, all on AXI ID 0, local memory
       latency of 1 to 2 cycles and addresses within 4 KB
     - 64 requests of one ID open on each node, R and B in AXI order, every response and the
       memory images as predicted
   * - ``flood_x1_errors``
     - as ``flood_x1`` on seed 201, while the channel flips one bit in 1% of flits, drops 1%
       and duplicates 1% in each direction
     - replays at x1 during a flood of short transactions, both nodes stay at x1, and one
       header per channel per beat is checked on every beat
   * - ``hazard_same_block``
     - eight rounds from node A on blocks of their own: a write then a read, an AtomicLoad then
       a read, a write then an AtomicLoad, each second request sent while node B's memory holds
       WREADY low for the first, and an AtomicSwap then a write sent while the atomic's
       exclusive read waits 400 cycles
     - the later request's header reaches node B in every round while the first is held, no
       read reaches node B's memory while the earlier write or atomic is open, the read
       returns the written data or the atomic's result, the atomic sees the earlier write, and
       the block holds the later write after an atomic
   * - ``memory_errors``
     - node B's memory answers one block with SLVERR and the next with DECERR; reads of each
       block and of all four, writes over four, two and one blocks, an AtomicLoad and an
       AtomicStore on the failing blocks, then eight reads on one ID and eight writes on
       another that alternate failing and working blocks
     - every read returns all its beats, each R beat with the status of its block and zero
       data on errors, B with the worst
       status of the burst (DECERR, SLVERR, OKAY), the atomics answered with their block's
       status and memory unchanged, the working blocks written and read back, and the
       statuses of one ID in request order. Before the random traffic at the end, the DECERR
       and SLVERR logs of both nodes are empty and neither node has the ``DECERR`` or
       ``SLVERR`` interrupt bit set, because a status passed on from local memory is not
       reported
   * - ``dst_limit_zero``
     - ``DST_LIMIT`` of node B set to 0 requests on node A, a read to node B, then a write to
       an unmapped address; the limit raised after 3,000 cycles
     - no request header sent and the read unanswered while the limit is 0, the window miss
       answered DECERR meanwhile, and the read answered OKAY once the limit is raised
   * - ``reset_rx_beat0_b``, ``reset_rx_beat1_a``
     - as ``reset_alone_b`` and ``reset_alone_a``, with the reset released so that the node
       receives beat 0 (node B) or beat 1 (node A) of a peer flit in its first cycle after reset
     - as ``reset_alone_b`` and ``reset_alone_a``, and the beat seen at the receive port in
       that cycle
   * - ``random_impaired``
     - as ``random`` on seed 3, while in each direction 2% of flits get a field flip, 30% of
       init flits are dropped, and 30% of the flits that first carry a changed credit return
       are damaged
     - every impairment meets a flit, and every response and the memory images are as
       predicted
   * - ``peer_reset_admit_zero``
     - node A (node ID 22) sends four 64-byte reads, and in a second round four 64-byte
       writes, which wait in node B behind ``ADMIT_LIMIT[22]`` of 0, and is then reset alone.
       Once the link is up the limit is raised, and node A reads the old blocks and writes and
       reads new ones
     - node B's first init flit within ``CTRL_INTERVAL`` plus 32 cycles of the arrival of node
       A's first init flit of epoch 0, and no wider gap between its init flits. The link up
       exactly once on each node within 6,000 cycles of the reset of node A. Every response that node B
       sends once it is down answers a request that node A sent after its reset, exactly once,
       and node B returns no request credit that node A has not used in the session. None of
       the requests queued at the reset reaches node B's memory
   * - ``peer_reset_held_reads``
     - three 256-byte reads of node A held by node B's local memory, then node A reset alone,
       and the memory answers only after the link is up
     - as ``peer_reset_admit_zero`` except the last point, and the answers to the held reads
       are never sent
   * - ``peer_reset_last_flit``
     - local memory answers in 20 to 40 cycles, and node A (node ID 22) is reset alone. The
       made-up flit ahead of its first init flit carries a 96-byte read of source 21 in beat 0
       and a 64-byte write of source 22 (tag 0, offset 0x60_0000) with its data in beat 1.
       Then a write to offset 0x64_0000 and reads of both blocks
     - both requests of the made-up flit reach node B in sequence, and otherwise as
       ``peer_reset_admit_zero`` except the last point, so neither a response nor a credit of
       the two requests reaches node A in the new session
   * - ``rsp_data_grant_small``
     - both nodes reset with ``GRANT_RSP_DATA`` of 2 on node A. Four 256-byte reads on one AXI
       ID while node B's memory holds the first two blocks for 3,000 cycles, then 24 bursts of
       1 KB on two IDs with a memory latency of 10 to 400 cycles
     - node A advertises a grant of 2, node B sends exactly the two responses that are not
       held while the first two blocks are held, the four reads done within 10,000 cycles of
       the release, and every read answered as the model predicts
   * - ``read_has_mask``
     - three reads of node A (256, 64 and 128 bytes) whose request header the channel gives
       ``has_mask`` and two mask slots, then random traffic
     - each read answered SLVERR with zero data, ``SLVERR`` set on node B, no assertion
       failed, and the traffic that follows served as predicted
   * - ``peer_reset_block_order``
     - node B's memory answers in 40 cycles. In three rounds a request of node A to a block of
       its own is held at node B's memory while node A is reset alone: an AtomicLoad whose
       exclusive write waits for its B, an AtomicLoad whose exclusive read waits for its data,
       and a 256-byte write that waits for its B. Once the link is up, node A writes the block
       (in the third round reads it, and then writes it), and the memory lets the old request go
       400 cycles after the new one has reached node B
     - as ``peer_reset_admit_zero`` except the last point. At node B's manager port the AW of
       the new write (the AR of the new read) comes after the B of the old atomic's write (of the
       old write), the atomic held at its read still writes after the reset, and after each
       atomic the block holds the new write
   * - ``peer_reset_admit_count``
     - ``ADMIT_LIMIT`` 4 for node A's source on node B, whose memory holds the reads of a 4 KB
       range. Node A sends six 256-byte reads to the range and is reset alone with four of them
       open at the memory, then sends four more to the range once the link is up. The memory
       lets the reads go 400 cycles after the new ones have reached node B
     - as ``peer_reset_admit_zero`` except the last point. No new read reaches node B's memory
       while the four old ones are open, at most four reads are open there at any time, and
       eight reach it in all, so the two that waited for admission at the reset never do
   * - ``peer_reset_admit_writes``
     - as ``peer_reset_admit_count`` in two rounds, with six 256-byte writes held at their B,
       then six 8-byte AtomicLoads held at the data of their exclusive read, in place of the
       reads. Once the link is up, node A sends two requests of the same kind and two
       256-byte reads to new blocks of the range
     - as ``peer_reset_admit_zero`` except the last point. No new request reaches node B's
       memory while the four old ones are open, at most four requests of the source are open
       there at any time (a write from AW to B, a read from AR to its last R beat, an atomic
       from its exclusive AR to the B of its write), and the two old requests that waited for
       admission at the reset never reach it
   * - ``epoch_response_edge``
     - node B grants four request headers and two request data granules. A 64-byte read of
       node A is held at node B's memory until its acknowledge has reached node A, and its
       response flit is then kept in the channel and put back at an offset from the flit that
       takes node A's link down. Node B is reset alone, with the response 8 to 2 cycles ahead
       of node B's first init flit or 2 to 5 cycles behind it, and again 4 to 2 cycles ahead
       with the response moved into beat 1 of its flit. A made-up flit with a slot of
       kind 3 goes in the response flit's place, with the response flit one sequence number
       later 2 to 12 cycles behind it, and the response flit itself is given a slot of kind 3
       after the response, in either beat
     - each read answered exactly once, with its data or with SLVERR; data when the response
       arrives 8 or more cycles ahead of node B's init flit, and SLVERR when it arrives behind
       it or in or behind the beat with the slot of kind 3. The link comes up once on each node
       with the interrupt bits of each event. After
       every link up, with node B's admission limit at 0, node A sends one read and two of
       three writes, then four of five reads, so its credits equal node B's grants
   * - ``epoch_replay_edge``
     - as ``epoch_response_edge``, but every flit of node A is lost after a second read, with
       ``REPLAY_LIMIT`` 2 and ``REPLAY_TIMEOUT`` 400 on node A. The first probe measures the
       time from the second read's flit to node A's first init flit, and the response then
       arrives from 60 cycles before to 2 cycles after that init flit leaves node A
     - as ``epoch_response_edge``, with data when the response arrives 60 or more cycles
       before node A's first init flit leaves and SLVERR when it arrives after, and the second
       read always answered SLVERR
   * - ``epoch_stale_answers``
     - node A's 64-byte read (then write) to a block whose reads (write responses) node B's
       memory holds is kept in the channel while node A is reset alone, and put back 10 to 2
       cycles ahead of node A's first init flit at node B or 2 cycles behind it. Once the link
       is up node A sends reads one at a time until one carries the old request's wire tag,
       and node B's memory then lets the old request go
     - as ``peer_reset_admit_zero`` except the last point; a new read reuses the wire tag while
       the old request is held and is answered, the old request reaches node B's memory at
       most once, and never when it arrived behind the init flit
   * - ``epoch_init_granules``
     - in four rounds with node B's ``ADMIT_LIMIT`` for node A at 0, 1, 3 and 128, node A sends
       six 256-byte writes while node B's memory holds WREADY low, and is reset alone. The
       limit returns to 128 20 cycles after node A's first init flit reaches node B, and WREADY
       is released 2,000 cycles after it. Node A sends 128 writes of 256 bytes as soon as it is
       programmed, and blocks of them are read back at the end
     - node B's first init flit within 2N + 16 cycles, an init interval and 32 cycles of the
       later of node A's init flit and the last W beat of an old write issued to its memory,
       and before the release when no old write was issued. No more old writes reach node B's
       memory than the limit of their round, each of them completes there, the link comes up
       once on each node, and every new write is answered OKAY
   * - ``pm_nak_in_hold``
     - 256-byte reads and writes in both directions with up to 256 open per node, node B
       following. Node A is forced through x4, x2, x1, x4, x1, x2 and x4, and in each change one
       payload flit is taken out at a receive tap a swept time after node A advertised (120 to
       270 cycles), node A's flit into node B and node B's flit into node A in turn, so that its
       nak meets the sender's payload hold
     - every change complete, the lost flit resent, exactly one replay run on the sender's
       stream and none on the other, ``REPLAYS`` and ``NAKS_RECEIVED`` of the sender and
       ``NAKS_SENT`` of the receiver each one more. When the nak reached the sender 16 cycles or
       more before its acknowledge and the flit was not resent earlier, the first payload flit
       after the acknowledge is a replay and carries the lost flit within 64 cycles of it.
       Otherwise the lost flit is resent within 80 cycles of the later of the nak and the
       acknowledge. At least one round in each direction takes the nak in the hold
   * - ``pm_force_in_change``
     - 256-byte requests at 30% of the x4 payload capacity each way. Eight changes forced on
       node A or node B, each with a second write of the initiator's ``PM_CTRL`` (another
       width, the width it left, or the force cleared) 0 to 2 cycles after one phase of the
       change: the initiator's first advertisement, the responder's agreement or its lane
       request, the initiator's lane request, its acknowledge, or the fall of that acknowledge
     - the link ends at the second width (or, for a cleared force, at the first, or where it
       was if neither side had requested), no third lane count requested, the first width
       trained whenever either side had requested it before the write ended, and the second
       advertised within ``CTRL_INTERVAL`` + 1 + 48 cycles of the later of the write and the
       first acknowledge. The responder's ``STATUS.LANES_UP`` is clear and ``STATUS.WIDTH`` at the
       old lanes during training, both nodes' ``STATUS`` shows the new width afterwards, and
       ``WIDTH_CHANGES`` equals the lane-count changes the PCS models trained
   * - ``pm_force_idle``
     - idle enabled, ``PM_WINDOW`` 256 and ``PM_IDLE`` 1 on both nodes, node A forced to x1,
       no traffic and a lane training of 300 cycles. In nine rounds node A is forced to x4 or x2
       0 to 2, 198 to 202 or 260 cycles after its request for 0000 (wake delay 200), with a
       forced x1 and a force of width 0 between them; then four rounds at 0 to 3 cycles with
       wake and lane delays of 0
     - for a wider width, the request for 0000 acknowledged, 0001 requested within 12 cycles of
       the later of the write and the fall of that acknowledge, no further request for 0000, and
       both nodes at the forced width. For a forced x1 or width 0, node A idle with no lane
       request for 1,500 cycles and ``STATUS.WIDTH`` 0. ``WIDTH_CHANGES`` equal to the
       lane-count changes the PCS models trained, so idle entry and exit are not counted

The three ``pm_`` tests also check every flit that a side sends while its request for a new
lane count waits for the acknowledge. It must be a control flit whose ``pm.target`` and
``pm.mask`` are those of the request, with ``pm.quiesced`` set.

The power test measures the width share from the PCS lanes of each node, counting the cycles
at mask 0001 or with the transmit half idle, and a lane-count change as the old width until its
acknowledge. The register enables are counted by ``acg_tb_power_probe``, which binds a counter
into each endpoint for every register of 128 bits or more. ``scripts/power_probe.sh`` takes its
list from the netlist that Yosys builds for synthesis (``read_slang`` with ``SYNTHESIS`` and
``ACG_MACROS`` defined, then ``proc``), so the checkers are left out and the RAM macros are
black boxes. Register arrays of 128-bit words or wider are mapped to one flop per word
(``memory_map``), and indexed writes are split into bit multiplexers (``demuxmap`` and
``simplemap``), before ``opt_dff`` finds the enable of every flop. A register is counted where
128 or more of its bits load under one enable, so an array of wide entries gets one counter per
entry. The enable logic is reduced to gates, cut at named signals and flops, and written out as
the netlist module ``acg_tb_power_enable``, which is bound beside the counters. Bits of one
register whose enables reduce to the same gates share one counter. A register without an enable
is counted as loading in every cycle, unless its own output feeds back into it. Such a register,
for example the tag and list tables or the byte lanes of the outbound write buffer, is loaded in
parts narrower than 128 bits, so it is a set of narrow registers and is not counted. The script
lists it. The list must be taken again when a wide register is added or its load condition
changes. The share is counted from the start of the traffic, including the time the predictor
needs to leave x4 after link-up.


The bandwidth target is 90% of the x4 payload capacity (403.2 Gb/s), which is 362.9 Gb/s or
100.8 read data bytes per cycle at 450 MHz. A 256-byte read response takes 17 slots, so the
best possible figure is 105.4 bytes per cycle. The test counts R bytes from the end of its
warm-up to the last R beat, so data that the reorder unit already holds when the count starts
falls inside the count, and the figure can come out slightly above that bound.

Each cycle of one-way channel delay adds one flit in flight at full rate, so the replay
buffer covers a channel while fewer than 144 flits wait for their acknowledge. The largest
such channel was found by running ``bandwidth_far`` at several delays. It is 131 cycles, where
node B has at most 143 flits unacknowledged and reads reach 105.5 bytes per cycle. From 132
cycles the buffer fills. The target still holds at 136 cycles (103.3 bytes per cycle) because
of the margin between 94.1% and 90%, but not at 140 cycles (99.8 bytes per cycle).

Register and error tests
~~~~~~~~~~~~~~~~~~~~~~~~

These tests raise each interrupt source by a real event and read the error logs and counters
over APB. Every interrupt check also requires that ``o_irq`` follows ``IRQ_ENABLE``, that a
written zero leaves the bit set and a written one clears it, and that a write to one log's
``ERR_INFO`` empties that log only. Expected log contents come from the channel model, the
BFMs and the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``csr_crc_nak``
     - one flit with a bad CRC, one with the FEC flag and one dropped, under traffic
     - ``CRC_ERROR`` and ``NAK`` bits, the CRC log (cause 1 with the header as received,
       then cause 2 after a clear), the NAK log, and five counters
   * - ``csr_counters``
     - flips, drops and duplicates into node B only, duplicates into node A
     - all 18 counters of both nodes equal the flit monitors', channel models' and PCS
       models' counts at quiet points, and clearing one counter leaves the others
   * - ``csr_first_access``
     - an APB read of ``ID``, a counter and a log, and a write of ``IRQ_ENABLE``, each in the
       first cycle after reset, for each node alone and for both together
     - the values read, and ``PEER_RESET`` with a link-down log of cause 4 on the peer
   * - ``csr_link_down``
     - every flit from node A dropped, ``REPLAY_LIMIT`` 2
     - ``REPLAY_LIMIT`` and ``LINK_DOWN`` on node A, both logs with cause 1, ``PEER_RESET`` on
       node B, and ``REPLAYS`` equal to the channel's count
   * - ``csr_timeout``
     - eight requests held past ``TAG_TIMEOUT`` and then answered
     - the timeout record and the late-response header, ``TIMEOUTS`` and ``LATE_RESPONSES``
       both 8
   * - ``csr_malformed``
     - the channel model's malformed flit
     - malformed log as the channel predicts, link-down causes 2 and 4
   * - ``csr_admit_hold``
     - admission limit 1 and hold limit 4 at node B, slow local memory
     - ``ADMIT_STALL`` of the held source within 16 cycles per request of the stall seen at the
       ports, other sources 0, ``HOLD_EXCESS`` set
   * - ``csr_decerr``
     - a window miss at node A, then a window that names node 33
     - DECERR logs of cause 1 (the AXI request) and cause 2 (the request header)
   * - ``csr_decerr_same_cycle``
     - node B's manager reads where no window hits while node A sends 256-byte reads to
       node 33, at full rate and long enough that the two sources of node B must report in
       the same cycle, once from an empty log and once with the log emptied mid-stream
     - ``ERR_INFO.COUNT`` of DECERR equal to the number of DECERR responses generated, the
       first report kept, and after the clear exactly one of the two reports logged whole
   * - ``csr_slverr``, ``csr_slverr_retry``
     - a request whose opcode the channel changes to 6; atomics whose exclusive writes all
       fail, retry limit 2
     - SLVERR logs of cause 1 and cause 3, and exactly nine failed exclusive writes for three
       atomics
   * - ``csr_axi_protocol``
     - each AXI protocol violation in turn at node A's subordinate
     - causes 1 to 5 answered SLVERR with their records, and a misplaced WLAST reported while
       the write completes with OKAY
   * - ``csr_credit_overflow``
     - a grant of one request header, and a request header copied into an empty slot by the
       channel
     - ``CREDIT_OVERFLOW`` with cause 1 at slot 8, and a link-down log of cause 3
   * - ``grant_write_running``
     - random traffic in both directions; with requests open on both nodes, each ``GRANT_*``
       register of node B is read, written with another value and read again, and one is
       written with a single byte strobe. Once the traffic has drained, node B is reset alone,
       one grant is written in the first cycle after the reset and the others after it, node B
       is programmed, one grant is written again while the link initializes, and 300 more
       random requests per node follow
     - every grant write with ``CTRL.LINK_EN`` set answered with PSLVERR and the register
       unchanged, a ``TAG_TIMEOUT`` write taken, every response correct and no error logged;
       with ``CTRL.LINK_EN`` clear after the reset, every grant write taken and read back,
       node B's init flits carrying the new grants, the link up once on each node,
       ``PEER_RESET`` and a link-down log of cause 4 on node A, and the credits in use within
       the new grants
   * - ``csr_isolation``
     - node B's local memory holds one address range for 30,000 cycles while node A keeps
       sending to it, ``DST_LIMIT`` 64 requests and 16 writes, ``TAG_TIMEOUT`` 4
     - node A's requests in flight never exceed the limits, every timed-out request is
       answered SLVERR once, ``TIMEOUTS`` equals ``LATE_RESPONSES``, no ``HOLD_EXCESS``, and
       traffic after the release is served
   * - ``csr_width_errors``
     - forced x4 to x1 to x4, then the predictor on, under full traffic with 1% flips, drops
       and duplicates in both directions
     - zero loss, ``WIDTH_CHANGES`` 4, and the width cycle counters equal the PCS models'

Configuration tests
~~~~~~~~~~~~~~~~~~~

These tests drive register settings and request shapes at the edges of what the
specification allows and check the outcome that it gives.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``compare_upper``
     - AtomicCompare of every size from 2 to 32 bytes, addressed to the upper half of its
       window with ``awburst`` WRAP and ``awlen`` 0 (first the 16-byte compare at window
       offset 0x208), four per size, compare value equal and differing in turn; then a WRAP
       compare addressed to the lower half of each size
     - upper half: one request of opcode 0x5 with ``addr`` equal to ``awaddr``, the chunks of
       its window and ``size`` and ``atop`` as sent, B OKAY and one R beat OKAY holding the
       original value of the addressed half, node B's memory swapped on a match and the other
       half untouched, no ``AXI_PROTOCOL`` report; lower half: SLVERR, nothing sent, and five
       ``AXI_PROTOCOL`` reports of cause 5
   * - ``grant_headers``
     - ``GRANT_REQ_HDR`` 1000 written at node B before ``CTRL.LINK_EN``. The channel keeps 444
       of the advertised grant (at most the grant less 64) for a second source (node 17), whose
       256-byte reads it carries in node A's flits while node B holds that source at
       ``ADMIT_LIMIT`` 0. Node A's source is then held too, and node A sends 256 reads under
       the rest of the grant. Both limits then return to 128
     - the write taken and read back as 512, and 512 advertised in node B's init flits; exactly
       68 reads of node A sent while its source is held; every read of node A answered as the reference model predicts, each request of the
       second source answered once, node B's memory read exactly once per request, no credit
       overflow, no ``HOLD_EXCESS``, and no ``SLVERR`` or ``DECERR`` interrupt bit at node B
       for the SLVERR that its memory returns to the second source
   * - ``grant_granules``
     - ``GRANT_REQ_DATA`` 200 written at node B before ``CTRL.LINK_EN``, node A's
       ``DST_LIMIT`` for writes 255, and 180 writes of 64 bytes from node A while node B holds
       its source at ``ADMIT_LIMIT`` 0, then released
     - the write taken and read back as 128, and 128 advertised in node B's init flits;
       exactly 128 writes sent while the source is held; every write answered OKAY, node B's memory written exactly once per write, the data
       read back as the reference model predicts, no credit overflow and no ``HOLD_EXCESS``
   * - ``two_source_writes``
     - four rounds on blocks of their own at offset 0x69_0000 of node B's memory. Node A
       writes bytes 0x60 to 0xBF of the block, and the channel carries a 64-byte write of a
       second source (node 17) to bytes 0x40 to 0x7F, so 32 bytes are shared. Node B's memory
       holds WREADY low until both AWs have reached it (or 1,000 cycles), with both requests
       sent at once, node A's sent first, and the second source's sent first. In the last round
       both are sent at once with no hold. Node A then reads the block back
     - each write answered exactly once with OKAY, each issued once at node B's manager port
       with AWID 0x40 plus its source node, the bytes of one write alone holding that write's
       data, the shared bytes holding all of one write's data (one of the two serial orders,
       which the specification leaves free), no other byte changed, and the read-back equal to
       node B's memory
   * - ``ctrl_interval``
     - on a quiet link, forced x4 to x2 and back with ``CTRL_INTERVAL`` 64, 2, 0, 1 and 3 on
       node A, 2 with node B starting the change, x4 to x1 and back with 7, and 2 on both
       nodes; then one flit lost each way under traffic with the short intervals
     - each change complete within 2,000 cycles (PCS delay 1,000 cycles), requests answered at
       each width, every lane request for a new lane count raised only after a flit with
       ``pm.quiesced`` and that mask has been taken whole, and both lost flits replayed
   * - ``init_epoch``
     - power-up from random initial state; node A reset while every flit to it is dropped,
       then every flit to it arriving with a bad CRC; later node B taken down by its replay
       limit and node A reset as node B's first new init flit reaches it, with nothing
       received afterwards
     - every init flit sent before the sender took a good flit after its quiet time carries
       ``epoch`` and ``peer_epoch`` 0, and the link comes up once good flits arrive
   * - ``stress_recovery``, ``stress_recovery_b``
     - random reads, writes and atomics in both directions on 16 IDs, for five rounds on seed
       703 and six rounds on seed 702. Both nodes are reset first and get, before
       ``CTRL.LINK_EN``, grants drawn over each register's whole field (0 and values past the
       top included, a quarter of the draws 1 to 4), ``CTRL_INTERVAL`` 0 to 255 (0 to 3 in a
       third of the draws), ``REPLAY_LIMIT`` 1 to 4 and an ``ADMIT_LIMIT`` for the peer that is
       0 in half of the draws. Local memory answers after 1 to 2,000 cycles and is ready or
       valid in 30% to 90% of cycles. A round may set an ``ADMIT_LIMIT`` to 0, hold a memory's
       WREADY low for up to 3,000 cycles, write a new ``CTRL_INTERVAL`` and force a width
       change, and then resets one node alone (programmed again as above) or drops every flit
       of one node until a replay limit takes the link down. Before the drops, an open width
       change is left to finish, because a side that holds payload for it stops its replay
       timer, and the peer's ``ADMIT_LIMIT`` for the node is raised if it is 0, so that the
       node has requests to send. The limit set to 0 is raised to 1 to 128 at the end of the
       round
     - every request answered once as the reference model predicts, SLVERR only for
       requests open when a fault began or accepted before the link was up again, every grant
       read back as stored, the link up once on each node after each event and within the
       bound below, the interrupt bits of each event, lanes agreeing after each event, and a
       width change in a round without a link event complete within 2,000 cycles
   * - ``window_write_timing``
     - node B's memory answers in 300 cycles. In each round node A sends 40 single-beat
       requests of 64 bytes back to back while one word of window 1 is written: reads while
       ``ENABLE`` is set, the base moves away, the mask widens and ``ENABLE`` is cleared, then
       writes while the base moves onto their addresses and ``ENABLE`` is cleared. A round is
       repeated, at most eight times, until requests have been accepted in both the setup and
       the access phase of the APB write
     - every request accepted in the access phase or later is routed by the new word and every
       earlier one by the old word, as its status (OKAY from node B, DECERR for a miss) and its
       request header (one, to node B, or none for a miss) show. Requests of the old window
       still open at the write are answered by node B
   * - ``window_dst_timing``
     - as ``window_write_timing``, with only ``WIN_BASE_HI.DST`` rewritten: reads from node B
       to node 33 and back, and writes from node B to node 33
     - as ``window_write_timing``, where a request to node 33 is answered DECERR by node B
   * - ``window_write_backlog``
     - node B's memory answers in 300 cycles and node A's ``DST_LIMIT`` toward node B is 8
       requests and 4 write pieces. In each round node A sends 24 INCR bursts of 1, 2 or 4 KB
       (128-byte beats), alternating writes and reads, two in three to window 1 and the rest to
       window 0, and one word of window 1 is written once four to ten of them have been
       accepted. The rounds set ``ENABLE``, move the base away, change the destination to node
       33 and back, and clear ``ENABLE``. A round is repeated, at most eight times, until a read
       and a write of window 1 accepted before the access phase were still inside node A after
       it (a piece header sent later, or for a miss its response given later) and a request of
       window 1 was accepted in the access phase or later before the last of them left
     - every burst accepted in the access phase or later is routed by the new word and every
       earlier one by the old word, as the status of each R beat or the B (OKAY from node B,
       DECERR for a miss or for node 33) and its request headers (one per 256-byte piece, all
       to one node, or none for a miss) show
   * - ``remote_read_not_local``
     - window 1 of node A names node 33. With node B silent, node A sends 300 reads: random
       bursts to node B, reads through window 1 and reads where no window hits. Then 300 random
       requests per node in both directions
     - no request on node A's manager port while only node A sends, one AR at node B's port
       for each read piece sent to node B and none for the others, and in both directions no
       AR or AW on a node's manager port outside its own memory region
   * - ``power_register_timing``
     - power registers of node A, node B following: on a quiet link at x4 with the predictor
       on, ``PM_DWELL`` 65,535 for 10,240 cycles, then 16; at x1 under 256-byte writes from node
       A, ``PM_BACKLOG`` 255 for 4,000 cycles, then 16; at x4 with the predictor off and
       ``PM_WINDOW`` 0, a forced x1; at x1 with ``PM_WINDOW`` 256 and ``PM_IDLE`` 1,
       ``PM_CTRL.IDLE`` clear for 2,560 cycles, then set, and cleared again once node A is idle
     - no change and no idle request while an old value holds, and after each write the first
       flit of node A with the new ``pm.target``, or its lane request for 0000 or 0001, within
       the bound below
   * - ``regs_limits_high``
     - node A's ``DST_LIMIT`` toward node B at 1,023 requests and 255 write pieces, its
       ``TAG_TIMEOUT`` at 0x8001 and ``RSP_GRANT_LIMIT`` at 255; node B's ``ADMIT_LIMIT`` for
       node A at 255, ``HOLD_LIMIT`` at 1,023 and 255, ``TAG_TIMEOUT`` at 0xFFFF; the other
       direction's ``DST_LIMIT`` and ``HOLD_LIMIT`` at 0x200 and 0x80. Node B's memory answers
       in 2,500 to 3,000 cycles while node A sends 256 writes and then 288 reads of 256 bytes,
       with up to 512 open, and node B sends 100 random requests
     - every value read back as written, more than 256 requests and more than 128 write pieces
       of node A on the wire at once (request headers sent less response headers received), at
       most 255 write pieces and 512 requests, at most 128 reads open at node B's memory, no
       ``HOLD_EXCESS`` or ``TAG_TIMEOUT``, and every response as the reference model predicts
   * - ``regs_limits_low``
     - node A's ``DST_LIMIT`` toward node B at 1 request with node B's ``HOLD_LIMIT`` for node A
       at 1 and 1, under 24 reads, writes and AtomicLoads; then 0 write pieces with four writes
       and six reads, raised to 1; then ``HOLD_LIMIT`` of 0 granules and 1,023 headers under
       four reads and then two writes, and of 255 granules and 0 headers under two reads; then
       ``RSP_GRANT_LIMIT`` 0 on both nodes under 150 random requests each
     - one request on the wire at a time and no ``HOLD_EXCESS`` at a limit of 1; at a write
       limit of 0 the reads answered and no write header sent for 1,000 cycles after them, then
       one write piece at a time once it is 1; ``HOLD_EXCESS`` not raised by reads at a granule
       limit of 0, and raised by writes there and by reads at a header limit of 0, with every
       request answered OKAY; every request answered with no response grant
   * - ``regs_link_timers``
     - ``REPLAY_LIMIT`` 0 on both nodes; every flit from node A lost while it has eight reads
       open, until it has made 20 replays, then the channel restored. Then ``ACK_DELAY`` 0 on
       node A and 255 on node B under 150 random requests from each node
     - the link stays up on both nodes, the eight reads answered OKAY, no ``REPLAY_LIMIT``,
       ``LINK_DOWN`` or ``PEER_RESET`` event, an empty link-down log, and ``REPLAYS`` equal to
       the channel's count; every request answered as the reference model predicts at both
       acknowledge delays
   * - ``regs_pm_thresholds``
     - predictor on in both nodes with ``PM_CTRL.FORCE`` set and ``FORCE_WIDTH`` 0,
       ``PM_DWELL`` 0 and ``PM_BACKLOG`` 255, under 256-byte requests at 5% of the x4 payload
       capacity each way: thresholds of 0 and 65,535 with ``PM_WINDOW`` 256, then thresholds
       of 2 and 2 with ``PM_WINDOW`` 1, then node A's ``PM_BACKLOG`` 0 and eight 256-byte
       writes from node A sent together, then thresholds of 0 and 0 with ``PM_WINDOW`` 256
     - every window medium, so the link settles at x2; every window of one cycle quiet, so it
       settles at x1; node A advertises x4 for the backlog, which ``PM_BACKLOG`` 255 never
       asks for, within the bound of ``power_register_timing`` plus 100 cycles for the writes to
       reach the packer, counted from the write or from the end of the drain time after the
       change to x1, whichever is later; every window with a beat busy, so the link settles at
       x4. At the reset thresholds this load would give x1 in the first and last step, and a
       window of 256 cycles would be busy in the second. Each width reached within three
       width-change times plus the windows that the vote needs and held for 3,000 cycles with
       no lane request, and no PCS protocol violation

The bound on the link's return in ``stress_recovery`` is taken from the link-layer rules. After
a reset it is the quiet time (``REPLAY_TIMEOUT`` at reset), the programming of the reset node,
the peer's drop of its queued requests (2N + 16 cycles, with N no more than the header grant
that the peer gave), the cycles in which the peer's local memory held back the address or data
of a write, four channel crossings, two init intervals of the peer and one of the reset node,
the answer to an init flit, and lane training when a width change was open or a side was idle.
After a replay-limit link down it is both sides' drops and held writes, three channel
crossings, one init interval of each side and the answer, counted from the cycle in which the
channel stops dropping the node's flits. A channel crossing is the channel delay and 24 cycles
of pipeline, an init interval is ``CTRL_INTERVAL`` + 2 cycles and one flit at x1, and 16 cycles
are added for the polling of ``STATUS``. The specification gives no single figure for this, so
the bound is a sum of its rules rather than a measured value.

The specification gives no cycle count from a power register to the ports, so
``power_register_timing`` checks each write against a bound taken from its rules. From the cycle
after the write a change is open, and on a link that has sent nothing for more than
``CTRL_INTERVAL`` + 1 cycles the level repeat sends the new fields at once. The first flit that
carries the new target must therefore start within ``CTRL_INTERVAL`` + 1 cycles and an
allowance for the transmit path. The allowance is the 12 cycles that the specification gives
an accepted AR to reach the first beat of its flit, four times that at x1, and ``PM_BACKLOG`` +
1 cycles more for a backlog run to pass the new limit. A lane request for idle, or for the
return from it, needs no flit and must follow within 12 cycles. These bounds fail a register
that waits for a window end, the dwell time or a later event, but not one that takes effect a
few cycles late.

AXI subordinate probes
~~~~~~~~~~~~~~~~~~~~~~

These tests take node A's subordinate through the atomic rules of the interface specification
and the time at which a locally answered request is logged. Each request is sent alone, with
the expected old value and memory image taken from node B's memory just before it.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``axi_compare_halves``
     - AtomicCompare of every outbound size from 2 to 32 bytes: INCR at the lower half and at
       the upper half of its window, each with the compare value equal and differing, and WRAP
       at the upper half; then WRAP at the lower half, FIXED and the reserved burst type at both
       halves, and, from 4 bytes up, a compare value not aligned to half the window with each
       burst type; then outbound sizes 1, 64 and 128 bytes
     - executed cases answered B OKAY and one R beat OKAY with the original value of the
       addressed half and zero in the chunks outside the window, the addressed half swapped on
       a match and the other half untouched, one request of opcode 0x5 with the chunks of the
       window and one response whose chunks are those of the addressed half for 32 bytes and
       of the window otherwise, and no ``AXI_PROTOCOL`` report; every other case SLVERR (with
       an R beat of zeros), nothing sent, memory unchanged and one report of cause 5 with its
       request record
   * - ``axi_atomic_rules``
     - AtomicStore and AtomicLoad at 1, 2, 4 and 8 bytes with each endianness bit, each of the
       eight operations once per operation kind, and AtomicSwap at the same sizes, each at an
       aligned address and then at every address inside the operand that is not aligned to
       it; then 16 and 32 bytes, FIXED, WRAP and the reserved burst type for each kind, and an
       AtomicStore with ``awlen`` 1 and 3
     - aligned cases answered OKAY with the old value in the R beat of a load or swap, the
       memory image computed by the reference model's arithmetic and one request with the
       ``size`` and ``atop`` sent; every other case as the rejected compares above
   * - ``axi_log_order``
     - node B's memory holds a remote read on ID 1 while node A sends on ID 1 a WRAP read of
       three beats and a window miss, and then on ID 2 a read of the reserved burst type and a
       window miss. The same is done with writes (a 4 KB crossing, then a misaligned WRAP).
       Then a write of the reserved burst type over four W beats, a window-miss write over three
       and a misaligned AtomicLoad, with W beats let through one at a time and BREADY low.
       Last, a 4 KB-crossing write of two beats with WLAST on the first
     - the first report of ``AXI_PROTOCOL`` and of ``DECERR`` is the one of the held ID, with a
       count of 2, read while the held ID is still unanswered when the ID 2 answers have
       arrived, or after the release when they waited (which AXI allows); nothing logged
       again after the release; for the stepped writes, an empty log before the last W beat
       and the report present while the B waits for BREADY; for the early WLAST, three
       reports with cause 6 kept, because the first beat is reported as it is taken and the
       crossing only after the last beat
   * - ``axi_burst_edges``
     - reads and writes with unaligned INCR starts of 4 to 128 bytes whose aligned span ends
       exactly at a 4 KB boundary, the same bursts one beat longer, INCR bursts of 256 beats
       of 1 and 16 bytes and of 32 beats of 128 bytes (a whole page), one of them starting 16
       bytes into the page; then a reserved-burst read, a 4 KB-crossing write and a misaligned
       AtomicLoad where no window hits
     - bursts inside the page executed with OKAY and the data the reference model predicts,
       the longer ones answered SLVERR with one report of cause 4 and nothing sent; the
       violations on a miss answered DECERR with zero data, nothing sent, and one report in
       each of the ``DECERR`` log (cause 1) and the ``AXI_PROTOCOL`` log (its own cause)

Reorder unit and request engine probes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests take node A's tags, response granules and timeouts to their limits. Node B's
memory holds chosen reads or write responses for longer than the timeout, RREADY of node A is
held low where a test needs granules to stay in use, and the channel into node A can keep
flits back and give them new arrival times in their original order. The specification gives
no cycle in which a response and a timeout meet, so the timeout sweep accepts either answer at
every offset and requires exactly one.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``rob_timeout_edge``
     - ``TAG_TIMEOUT`` of 1 tick on node A. In each round 28 64-byte reads held at node B's
       memory are followed on the next tags by 52 reads whose responses the channel keeps
       back. The first SLVERR of the held reads gives the SLVERR cycle of every later tag,
       since the scanner visits one tag per cycle, and the kept flits are put back so that
       the response headers of successive flits arrive from 22 cycles before to at most 4
       cycles after the predicted SLVERR of their own tag. A round is repeated, at most four times, until
       every placed read answered SLVERR meets its prediction (2 cycles early to 16 late, as
       the R beats of the answered reads share the port) and the placed reads include both
       answers
     - every read answered exactly once, with its data or with SLVERR and zero data, and no
       SLVERR within ``256 * TAG_TIMEOUT`` cycles of the AR; ``TIMEOUTS``, ``LATE_RESPONSES``
       and the counts of both logs equal to the reads answered SLVERR, both interrupt bits set,
       and every response credit of node B returned once the link is quiet
   * - ``rob_tags_full``
     - ``TAG_TIMEOUT`` of 4 ticks and ``DST_LIMIT.REQ`` of 1,023. A 128-byte read held at node
       B's memory, 255 answered 64-byte reads behind it on its AXI ID and RREADY low, so that
       all 256 response granules are in use, and a read on another ID that waits. RREADY takes
       only the SLVERR of the held read, and the late response arrives while the waiting
       read's data sits in the freed granule, on chunks that both carry. Then a held read and
       a second read at ``DST_LIMIT.REQ`` 1. Last, 512 reads held at node B's memory with a
       timeout of 1 tick and a read that waits, then one held read let go
     - the waiting read sent only after the SLVERR and answered with its own bytes and zero in
       the chunks outside its window; at a limit of 1 the second read sent only after the late
       response has arrived. All 512 tags on the wire, no read sent while they are quarantined,
       and the one late response frees its tag for the waiting read with the generation one
       higher. That read waits at node B behind the held reads of its source and times out in
       turn. Counters, logs, interrupt bits and credits as in ``rob_timeout_edge``
   * - ``rob_split_timeout``
     - ``TAG_TIMEOUT`` of 2 ticks and window 1 of node A to node 33. Three 1 KB reads whose
       first, second or last 256-byte piece is a block that node B's memory holds, each
       followed on its AXI ID by a read to node 33 and a read to node B. Then a 1 KB write
       with its last piece held, and one with its first piece held, whose B holds the B of its
       later pieces at node B's memory, each followed on its ID by a write to node 33
     - SLVERR on exactly the two R beats of the held piece and OKAY with data on the other
       six, RLAST on the last beat, one B of SLVERR per write burst, every follower answered
       after the burst ahead of it, DECERR for node 33; eight timeouts and eight late
       responses as in ``rob_timeout_edge``

Link-layer probes
~~~~~~~~~~~~~~~~~

These tests aim at link-layer states where two conditions meet on one flit: the FEC flag on
one beat of a flit whose CRC is good, an acknowledge lost as often as the replay limit allows
and once more, and losses at the flit that fills the replay buffer. A watcher at both transmit
ports splits payload flits into fresh ones and replay runs, and takes the acknowledge of every
beat 0 at the receive ports. The expected counts come from the link-layer chapter.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``link_fec_beat``
     - on a quiet link, node A sends eight 256-byte reads, and the FEC flag is set on beat 0,
       on beat 1 or on both beats of the first flit while the channel holds it, so its CRC
       stays good; then the same with a single read, so that no later flit follows the flagged
       one
     - each time ``CRC_ERRORS`` of node B grows by exactly 1, its CRC log holds cause 2 with
       the link header as received, and node A makes one replay run that starts at the flagged
       flit and resends every flit up to its newest. With later flits node B sends one nak,
       logged with cause 1 and the next sequence number. With none, node B sends no nak and the
       replay comes no earlier than ``REPLAY_TIMEOUT`` (less eight cycles of pipeline)
   * - ``link_ack_lost``
     - ``REPLAY_TIMEOUT`` 512 on node A. Node A reads 64 bytes from node B, and every flit that
       node B sends next is lost until 1, 2 or 3 have been lost with ``REPLAY_LIMIT`` 2 on node
       A, then 1 or 2 with ``REPLAY_LIMIT`` 1. Node B then owes only the acknowledges of node
       A's last payload flit, which carries node A's credit return
     - node B sends only control flits, one for the fresh flit and one for each replay, and no
       nak. With at most as many losses as the limit, node A replays that one flit once per
       loss and the link stays up. With one loss more, node A replays it as often as the limit
       and then takes the link down with ``REPLAY_LIMIT`` and ``LINK_DOWN``, both logs of cause
       1 holding the next sequence number, the last ack received, its own ack, nak counts of
       0 and lanes 1111, and node B shows ``PEER_RESET`` with a link-down log of cause 4
   * - ``link_replay_full``
     - 256-byte reads from node A at full rate with no backpressure, local memory of 20
       cycles, and a channel of 150 cycles each way (140 in the last round), which is longer
       than the buffer covers. In each round the first fresh flit that node B sends with 143
       (first round) or 144 of its flits unacknowledged at its receive port is picked, and the
       flits at offsets 0 and 1 from it are dropped, in the middle rounds those at 0, at 0 and
       1, at 1, and at 0 and 2
     - no fresh flit of node B sent with more than 144 flits unacknowledged, every drop met,
       one nak change of node A and one replay run of node B that starts at the first lost
       flit and resends every flit up to the newest, ``REPLAYS`` and ``NAKS_SENT`` equal to the
       channel's counts, and every read answered as the reference model predicts

Completer probes
~~~~~~~~~~~~~~~~

These tests hold requests of node A at node B's local memory and let them go one at a time,
so that a register write, a hazard release or a retry meets a request of the same source at a
known point. Node B's memory presents every R beat and B as soon as it is let go. A request
counts as issued when its AR or AW is taken at node B's manager port.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``probe_ibc_admit``
     - four 256-byte writes and four 256-byte reads of node A wait at node B behind
       ``ADMIT_LIMIT`` 0, and every request that reaches node B's memory is held there. The
       limit is raised to 3, lowered to 1 with three in flight while they are answered one by
       one, raised to 4, set to 0 with four in flight, and raised to 2. At a limit of 1, an
       AtomicLoad whose exclusive writes fail three times is followed by two reads. Then eleven
       rounds with a limit of 2, two reads held and one waiting, in which one read is let go and
       the limit set to 0 from 6 cycles before to 300 cycles after the release. Last, eight
       held 256-byte reads are let go together, so their R beats interleave across IDs
     - nothing issued at 0, exactly 3, then no further request until all three are answered
       and exactly one after that, exactly 7 at a limit of 4, none after the write of 0, the
       last one at 2. The reads, which arrive while the atomic retries, are not issued before
       the B of its fourth exclusive write, and then one at a time. In the rounds, at most one
       request issued, none when the write of 0 precedes the read's last R beat by three cycles
       or more, and one when it follows by 300 cycles or more. The specification gives no
       issue latency, so a request free to go must reach node B's memory within 300 cycles.
       The eight read responses leave node B in the order of their last R beats
   * - ``probe_ibc_hazard``
     - 32 rounds on blocks of their own: a write, an AtomicLoad, an AtomicLoad whose first
       exclusive write fails, or two writes of node A held at their B at node B's memory, then
       a read, an AtomicLoad or a write of node A to the same block. Before the later request,
       a request on another AXI ID to another block completes, so the B responses of different
       IDs come back out of order. The held B is given 0 to 7 cycles after the later request
       header reaches node B, with two writes the second B 200 cycles after the first, and the
       retry of a failed exclusive write is answered at once
     - the later request's AR (for an atomic its exclusive AR) or AW taken after the B of the
       last earlier write or of the atomic's last exclusive write, the read returning the
       earlier write's data or the atomic's result, the atomic seeing the earlier write or
       atomic, and the block holding the later write after an atomic
   * - ``probe_ibc_retry``
     - one 8-byte AtomicLoad of node A per case at ``ATOMIC_RETRY_LIMIT`` 0, 1 and 15. Node B's
       memory fails none, all, or all but the last allowed exclusive write, or after three
       failures answers the next exclusive read with SLVERR, or after two the next exclusive
       write with DECERR. Then 16-byte AtomicCompares: one that does not match, one that
       matches after two failed writes, and one that matches at a limit of 0 with every write
       failed
     - exactly limit + 1 exclusive reads and writes when the writes keep failing, answered
       SLVERR with zero data and memory unchanged, and one report of ``SLVERR`` cause 3 each;
       OKAY with the old value and the result in memory when the last allowed attempt succeeds;
       the error of local memory passed on at once with no further retry (4 reads and 3 writes,
       3 reads and 3 writes), memory unchanged and no log report; no write at all for the
       compare that does not match; no ``DECERR`` interrupt or log at node B

Completer-only testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/top_completer`` builds the same testbench with node B as ``acg_link_completer``. Node B's
subordinate BFM is present with its ports tied off, and an assertion fails if a test issues
on it. In every test node B must never send a request, node A never a response, and node A's
local memory must stay untouched.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Measures or requires
   * - ``smoke``, ``random``, ``atomics_random``, ``flood_short``
     - node A's random traffic, atomics and short-transaction floods served by node B
     - every response and node B's final memory image as the reference model predicts
   * - ``link_errors``, ``soak``
     - flips, drops, duplicates, FEC flags and delayed acks in both directions
     - as above, with replays in both directions
   * - ``latency``, ``bandwidth``
     - as the endpoint tests of the same names
     - the targets of the endpoint tests of the same names
   * - ``width_change``, ``width_change_b``, ``width_change_errors``
     - forced x4 to x1 to x4 under full traffic, started by node A or by node B, and with link
       errors
     - zero loss; at most 2,000 cycles each way on a clean link
   * - ``power_idle``, ``idle_reset_b``, ``width_peer_reset_b``
     - the predictor on with light traffic; node B reset while idle and during a width change
       that it started
     - the link narrows, idles and wakes in each of three rounds, and comes up once after
       each reset
   * - ``reset_alone_a``, ``reset_alone_b``, ``reset_b_init_loss``
     - one node reset in mid-traffic, with init flits lost and duplicated in the last
     - outstanding requests answered SLVERR, an APB access in the first cycle after reset
   * - ``rsp_dropped``
     - 12 responses written into empty slots of node A's payload flits by the channel model,
       whose credit returns are taken back out of node B's link headers on the way to node A
     - ``RSP_DROPPED`` 12, interrupt bit 13, the credits returned by node B as sent, and node
       A's traffic unaffected
   * - ``malformed_b_kind``, ``malformed_b_header``, ``malformed_a_gap``,
       ``malformed_b_wready``
     - malformed flits into either node
     - the error log as the channel predicts, and the link up once after each
   * - ``memory_stall``
     - node B's local memory stalled for 12,000 cycles, ``DST_LIMIT`` 16
     - at most 16 requests in flight on the link, timeouts and late responses, no
       ``HOLD_EXCESS``
   * - ``registers``
     - node B's outbound registers written and read back, grants changed
     - the values read, and node B's init flits carrying the grants set
   * - ``hazard_same_block``, ``memory_errors``
     - as the endpoint tests of the same names, with node A's traffic only
     - as the endpoint tests of the same names
   * - ``peer_reset_admit_zero``, ``peer_reset_held_reads``, ``peer_reset_last_flit``,
       ``peer_reset_block_order``, ``peer_reset_admit_count``, ``peer_reset_admit_writes``,
       ``read_has_mask``, ``grant_headers``, ``grant_granules``, ``two_source_writes``
     - as the endpoint tests of the same names
     - as the endpoint tests of the same names

Figures
-------

Every test prints its figures as ``FIGURE`` lines and its cover points as ``COVER`` lines.

.. list-table::
   :header-rows: 1

   * - Figure
     - Meaning
   * - ``ar_to_first_flit_beat_cycles``
     - worst of the latency test's samples, target at most 12
   * - ``response_flit_to_rvalid_cycles``
     - worst of the latency test's samples, target at most 10
   * - ``read_bytes_per_cycle``, ``read_throughput_gbps``
     - bandwidth test, target at least 100.8 bytes per cycle
   * - ``requests_open_max``
     - largest number of bursts accepted and not answered at each subordinate port; every
       256-byte piece of an open burst holds a tag
   * - ``credits_in_use_max``
     - largest number of credits in use per pool, from headers sent and credits returned
   * - ``completer_reads_open_max``
     - largest number of reads open at each node's local memory
   * - ``headers_per_channel_per_beat_max``
     - must be 1
   * - ``width_change_x4_to_x1_cycles``, ``width_change_x1_to_x4_cycles``
     - width change test, target at most 2,000 each
   * - ``narrow_or_idle_pct``, ``offered_load_pct``
     - power test, per node; target at least 80
   * - ``register_enable_pct``, ``register_enable_max_pct``
     - power test, per wide register and the largest; target at most 10
   * - ``power_flits``
     - power test, per node: payload flits (of them blank), control flits and the share of
       cycles with a beat on the transmit port
   * - ``width_change_agreement_lost_cycles``, ``width_change_with_replay_cycles``,
       ``width_change_last_ack_lost_cycles``, ``idle_wake_read_cycles``
     - the directed power tests, reported without a target
   * - ``pcs_cycles``, ``pcs_stopped_cycles``, ``memory_channel``
     - cycles per lane count, cycles with the transmitter held, and reads and mean latency
       per memory channel
   * - ``channel_into_A``, ``channel_into_B``
     - flits through each direction of the switch and what the channel did to them
   * - ``sender_into_A``, ``sender_into_B``
     - the sender's fresh and replayed flits, replay runs, replays across sequence 0, nak
       count changes and credit-return changes, and the CRC errors seen at the receiver
   * - ``ack_round_trip_cycles``, ``replay_flits_unacked_max``,
       ``replay_buffer_covers_one_way_delay``
     - ``bandwidth_far``, from a flit's transmit port to the arrival of its acknowledge at
       the same node
   * - ``late_responses``
     - ``tag_timeout``, responses that arrived for timed-out tags
   * - ``credit_returns_lost``
     - ``credit_loss`` tests, flits carrying a credit return that were damaged
   * - ``compare_race``
     - how often each serial order was seen
   * - ``single_loss``
     - losses, naks and replays
   * - ``reset_alone``, ``malformed``
     - link rises on each node and new epochs in init flits after the fault
   * - ``fixed_overlap``
     - reads that returned a beat other than the last
   * - ``grant``, ``grant_headers``, ``grant_granules``
     - the grants node B advertised, the share kept for the second source, and node B's
       memory accesses against the requests made
   * - ``ctrl_interval``
     - each width change with its intervals, target at most 2,000, and the lane requests
       checked against the flit that carried the quiesced fields
   * - ``init_epoch``
     - init flits sent before a good flit was taken, and how many of them carried a nonzero
       epoch
   * - ``stress``
     - ``stress_recovery``, each link event with its time to link up and its bound, each width
       change, the events of each kind, the worst return and its smallest margin, and the
       slowest width change without a link event
   * - ``window_write``
     - the window tests, per round: attempts and the requests of the old window answered after
       the write
   * - ``window_write_backlog``
     - per round: attempts, the reads and writes of the old window inside node A at the write,
       and the requests of the new window accepted while they waited
   * - ``power_register``
     - ``power_register_timing``, cycles from each write to the first flit or lane request that
       it causes, with its bound
   * - ``remote_read_not_local``
     - requests seen outside the node's own memory region at each manager port
   * - ``block_order``, ``admit_count``, ``admit_writes``, ``admit_atomics``
     - the cycles of the old request, the reset, the old answer and the new request at node B's
       memory; requests open at node B's memory and new requests issued while the old ones were
       held
   * - ``two_source_writes``
     - per round, whether WREADY was held and which write was written last, and how often each
       order was seen
   * - ``regs_limits_high``, ``regs_limits_low``
     - the most requests and write pieces of node A on the wire at once, and in
       ``regs_limits_high`` the most reads open at node B's memory
   * - ``regs_pm_thresholds``
     - the cycles of node A's first flit with target x1, of the lanes at x1, of the end of the
       drain time, of the ``PM_BACKLOG`` write and of the flit with target x4, and the bound
   * - ``link_probe``
     - the link-layer probes, per round: each replay run with its first flit, length and newest
       flit, the cycles from a flit to its replay by timeout, and the most flits of node B
       unacknowledged

Tag, granule and issued-request table occupancy are not visible at the ports. The figures
above bound them from outside.

Not covered
-----------

The flood of short transactions runs at x4 and x1 only, and x2 is forced only by the collision
test and ``ctrl_interval``. Some log causes are not
reached at the top level (CRC cause 3, NAK cause 2, LATE_RSP cause 2, SLVERR cause 2 and
CREDIT_OVERFLOW causes 2 to 4), and counter wrap, log count saturation and same-cycle set and
clear races are left to the register block's own testbench. The link-down record's data bytes
are compared only in ``link_ack_lost`` (bytes 0 to 7 of a replay-limit link down). Injected responses in ``rsp_dropped`` always fit inside one flit and are not
combined with link errors. The subordinate is not sent reserved AtomicSwap and
AtomicCompare encodings (``awatop`` 11 with bits 3 to 0 other than 0000 and 0001), nor an
AtomicLoad, AtomicSwap or AtomicCompare with ``awlen`` above 0, because the specification does
not say how many R beats answer them. The same-cycle retire and
arrival race of the reorder unit's ready queue is internal and is not visible at the ports.

Unit testbenches
----------------

The link layer, the packer and unpacker pair, and the reorder unit have testbenches of their
own, each with a model written in the testbench. The request engine, the completer, the
register block and the power manager have smaller ones. They are in ``dv/unit`` and run under
``make test`` with the two-node tests.

The reorder unit's testbench checks every timeout report against both bounds of the interface
specification, measured from the cycle in which the testbench allocated the tag. In
``rsp_credit`` and ``rsp_credit_one`` it plays a peer with a response-data grant of 2 or 1,
which starts a response with data only while it holds a credit. ``rsp_credit`` answers four
256-byte reads of one ID later pieces first. Both tests fail when no allocation, response or
AXI beat has moved for 2,000 cycles while pieces are open, and every run counts the credits
returned against the response headers sent, before and after a link reset. ``link_reset_hdr0``
to ``link_reset_hdr2`` take the link down in the cycle in which a response header with data
reaches the unit, or one or two cycles later. A header that arrives in the link-reset cycle or
the cycle before it belongs to the old link. Its tag must fail with SLVERR, and neither of its
credits may be returned after the link reset.

The link-layer testbench runs two link layers back to back. In its width tests each side has
its own ``acg_lpm``, and a lane model trains a change in the number of lanes once both sides
request the same mask and each has finished its current flit. ``width_interval_0``,
``width_interval_1``, ``width_interval_2``, ``width_interval_3`` and ``width_interval_7`` run
four changes on a quiet link at those values of ``CTRL_INTERVAL`` (x4 to x2 and back, x4 to x1
and back), each started by a forced width on one side and followed by the other, and
``width_interval_2_traffic`` runs them under traffic. ``width_interval_2_ack_0`` and
``width_interval_64_ack_0`` run them under traffic with ``ACK_DELAY`` at 0. Every change must
complete within 2,000 cycles. Every lane request must come after a flit with the quiesced
fields has been taken whole, and at most 4 cycles after the last flit of its side, which must
carry those fields too. A side that has quiesced still acknowledges the payload flits that its
peer sends before the peer quiesces. With ``ACK_DELAY`` at 0 these control flits keep its
transmit pipeline busy, so its request can come two channel delays and a few flit times after
its first quiesced flit (82 cycles in ``width_interval_64_ack_0``).
``peer_reset_dup_drop_interval_0`` resets a side in mid-traffic with ``CTRL_INTERVAL`` at 0,
while the channel drops and duplicates flits and duplicates every init flit. The testbench's
channel carries one beat a cycle and repeats an init flit only while no queued beat is overdue,
because init flits sent back to back and their copies would otherwise delay every later flit
by more than the replay timeout. In every test an init flit sent within the quiet time after a
reset must carry peer_epoch 0, and a later one only an epoch that a good init flit brought
since the reset.
``init_stale_hold`` resets a side while its receive hold contains an init flit of a known
epoch, and ``init_damaged`` corrupts the epoch of an init flit and drops the flits behind it
for 600 cycles. The ``ctrl_repeat`` tests check the figures of *Link-layer protocol* for the
init flit spacing and the level repeats of the width handshake and of a nak at
``CTRL_INTERVAL`` values of 0, 3, 8, 64 and 200, for the acknowledge delay at ``ACK_DELAY``
values of 16 and 40, and for the answer to an init flit at ``CTRL_INTERVAL`` 8 and 200.

The ``rx_cut`` tests take side 0's link down around the output beats of a flit committed from
side 1. ``rx_cut_malformed`` raises the unpacker's malformed report and ``rx_cut_replay``
reaches the replay limit in the cycle in which the flit is checked, one cycle later (between
its two output beats) and two cycles later, one round each. ``rx_cut_replay`` holds the flit
in the channel and releases it so that its check lands that many cycles before the timeout
that gives up. ``rx_cut_peer_init`` resets side 1 with the flit held in the channel and sends
its first init flit right behind it, two cycles after the check, which is as close as two good
flits can be. In every round the link reset must come one cycle after the cause, no beat may
leave the link layer after the link-reset cycle until the new link is up, and the first flit
of the new link must leave whole in two consecutive cycles. In the packer and unpacker
testbench, ``link_reset_beat1`` drives beat 1 of a flit into the unpacker in the link-reset
cycle, once as a write header whose data would run into the next beat and once as the tail of
a response followed by a read and a write response. Nothing may reach the completer or reorder
outputs in the eight cycles after it, and the first flit of the new link, sent against a grant
of one in every pool, must be delivered whole without a credit overflow.

The completer testbench's local memory spreads 256-byte blocks over four channels with
different latencies, returns reads of different IDs out of order and interleaves their beats.
Its ``isolation`` test first runs one source alone on the fastest channel and then beside a
second source that reads only the slowest channel, with at most eight requests open per
source. The first source's mean read latency, from request header to response, may grow by at
most 10% plus 5 cycles. A completer that issues every read on one ARID fails it, because
local memory must then return the fast reads behind the slow ones.

The testbench also plays the requesters' end-to-end limits, counting each source's requests
and writes from the request header to the response. In ``isolation_held`` the first of three
sources is stopped at an admission limit of 1 on a region of local memory that answers after
2,000 cycles, while the other two stream reads and writes. The held source may have 128
requests and 32 writes open and the others 192 and 48 each, so the limits sum to the 512
header entries and the 128 granules. The throughput of each streaming source is measured
over 30,000 cycles with the held source silent and again while the held source stays at its
limit, and the second figure must be within 10% of the first. ``isolation_held_writes`` is
the same test with a held source that sends only writes. ``pool_fill`` blocks every source
until all 512 request-header credits have been spent, checks that no request has left the
completer, and then opens the sources. ``hold_hdr`` and ``hold_granule`` send requests from a
blocked source past a header limit of 24 or a granule limit of 6, and the number of
``HOLD_EXCESS`` events must equal the number of requests that the testbench's own count puts
over the limit. ``hold_open`` sets both limits of an unblocked source to 1, and its requests
must still complete. In every other test no ``HOLD_EXCESS`` event may occur, except the one
that the link reset tests below provoke on purpose.

The link reset tests check the rules of *Initialization and epochs* at the completer's ports.
In ``epoch_queued_reads`` and ``epoch_queued_writes`` four requests of one source wait behind
an admission limit of 0 when the link resets, and ``epoch_queued_many`` queues 150 reads and
90 writes of three such sources. None of them may reach local memory, be answered or return a
credit, the store-busy output must fall within 2N + 16 cycles for N queued requests, and the
admission stall of each source must clear. In ``epoch_queued_writes`` three writes of another
source are first issued while local memory refuses their data, and the store must stay busy
for 200 cycles until it takes the data. A source whose queue was dropped must then raise
``HOLD_EXCESS`` exactly once for a fourth header against a header limit of 3, and every test
goes on with random traffic under admission limits. ``epoch_issued_reads`` resets the link
while local memory holds the data of three reads and an atomic, and the store-busy output must
fall within 16 cycles and stay low for 2,000 cycles while the data is still held.
``epoch_reset_cycle`` sends a read one cycle before the link reset and a write in the reset
cycle itself, then a new write that reuses the old tag, which must be the only one answered and
must return exactly one header and one data credit. It then sends a write whose data continues
past the reset cycle, and the store must still free within 32 cycles. ``epoch_issued_order``
resets the link while local memory still holds requests issued before the reset: two reads that
fill the admission limit of 2 of their source, an atomic, and a write to another block whose B
comes 1,500 cycles later. For 500 cycles no new read of that source may reach local memory and
no new write to the atomic's block may be issued. A new read of the written block must be
issued after the B of the older write and return its data. ``epoch_issued_writes_admit``
resets the link while local memory holds the B of two writes that fill the admission limit of 2
of their source. ``epoch_issued_atomic_admit`` resets it while local memory holds the exclusive
read of an atomic that fills a limit of 1, and then holds the B of its exclusive write. No new
request of the source may reach local memory during any of these holds (500 cycles each), and
the first one must reach it after the B of the older write or atomic. ``epoch_reset`` resets
the link under random traffic, and ``epoch_reset_admit`` does the same under admission limits.
``epoch_reset_admit_open`` resets the link four times under admission limits and resumes
traffic as soon as the store is free, on blocks that the older link did not use, so new
requests meet older ones still open at local memory. At least one new request must reach local
memory while an older request of its source is open there. In ``admission``, the
``epoch_queued`` tests and the ``_admit`` tests, which set an admission limit for every source,
the testbench counts each read and write of a source from its AR or AW handshake. A request of
the current link leaves the count when its response is presented, and a request issued before
a link reset leaves it when local memory completes it (the last R beat or the B). Atomics are
not in this count. The count may never exceed the source's limit. After every link reset the
testbench takes the image of local memory for blocks that older writes may have changed, once
local memory has settled (in ``epoch_reset_admit_open`` at the end of the test), and checks
the rest against its model. ``mask_reads`` sends reads with ``has_mask`` set, with their mask
slots within one beat or across two, and each must be answered with SLVERR and reported with
cause 1.

The request engine's ``window_change`` test checks at the unit's ports that a request takes
the window words of the cycle after its handshake. In each of 24 rounds, alternately on AR and
AW, a 4 KB burst waits on a pool of two tags while five requests follow it. Once the third of
these has been accepted, the window of the first gets a new destination node, the lower of two
windows that both hit the second is disabled, and a window is moved onto the page of the third,
which no window hit before. These three requests must still go where the old words sent them
(the third is answered DECERR), and the test fails if any of them was allocated before the
change. The fourth request's destination and the fifth request's enable change in the cycle
after their handshakes, and both requests must follow the new words.

Power manager
~~~~~~~~~~~~~

The power manager testbench connects one ``acg_lpm`` to a behavioural peer written from the
width handshake rules. Between them are a model of each side's link layer, which carries the
power fields on payload, control and init flits over a 100-cycle channel and repeats
unanswered fields, and a PCS model that trains lane-count changes jointly and answers idle and
wake for each side alone. A reference model of the predictor in the testbench recomputes the
windows, the history vote, the dwell time, the backlog run and the drain time after a hold.
In the ``predict`` tests, every width that the design proposes on its own must be one that the
reference wanted within the last eight cycles, and a width that the reference keeps wanting
must be proposed. Every change must complete within 2,000 cycles.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Requires
   * - ``bringup``
     - both sides enabled together
     - the link comes up at x4 with one lane change and stays there 3,000 cycles
   * - ``late_peer``
     - the peer enabled 5,000 cycles after the design, then traffic
     - no link up before the peer, then x4 and the traffic delivered
   * - ``peer_change``
     - the peer starts x1, x2, x4 and x1 under traffic
     - the design follows each change
   * - ``force_quiet``, ``force_full``, ``force_full_early``
     - forced x1, x4, x2, x1, x2 and x4 without traffic or with full traffic; in
       ``force_full_early`` the peer requests its lanes before its quiesced flit has left
     - each change completes, and payload moves in both directions
   * - ``collision``
     - both sides start different changes within a channel delay of each other, at five set
       skews and in 12 random rounds
     - the wider target is trained first
   * - ``force_stop``
     - as ``force_full`` with a PCS that stops a side's beats at its lane request, then two
       changes started by the peer
     - both sides still hear the agreement and complete
   * - ``wake_collision``
     - the design idle at x1, the peer advertising x2, then the design forced to x4
     - x4 is trained first
   * - ``lost_agree``
     - the first two flits that carry the agreement are dropped in each direction, then one
       advertisement
     - each change completes after the repeat
   * - ``predict_quiet``
     - predictor on, light load, 256-cycle windows
     - one proposal, to x1, and the design stays at x1
   * - ``predict_load``
     - predictor on at x1, the load raised, raised again and removed
     - proposals to x2, x4 and x1
   * - ``predict_backlog``
     - short backlog runs, a long run, a backlog held through a lane change and its drain,
       and a backlog that outlasts the drain
     - short runs and the held backlog with its drain move nothing, the long run and the
       outlasting backlog ask for x4 without the dwell time
   * - ``predict_dwell``
     - a dwell time of 9,000 cycles, then a forced x4
     - the first change comes after the dwell time, and the forced one does not wait
   * - ``idle``
     - idle enabled at x1, then traffic of its own, a flit from the peer, and idle disabled
     - idle is entered and kept while nothing happens, left for its own traffic and for a
       received flit, and not entered while disabled
   * - ``idle_both``
     - both sides idle, one flit from the design, then the peer starts x4
     - the design wakes without the peer, the flit arrives, and x4 is reached from idle
   * - ``reset_change``, ``reset_change_early``
     - ten changes, each with one side reset at one of five phases of the handshake, with the
       early peer and seed 6 in ``reset_change_early``
     - a reset design requests the mask of the lanes or of the peer's request, and both sides
       settle at the target
   * - ``reset_slow_wake``
     - a reset at x1 with a transmit half that wakes 1,500 cycles late, then a peer reset at x4
     - the design requests 1111 and both sides settle at x4
   * - ``reset_random``
     - 30 changes started by either side, each with one or two resets at random times
     - both sides settle at a common width within 30,000 cycles
   * - ``random``, ``random_seed2``
     - 40 random actions (forces, peer changes, predictor and idle switches, loads and
       backlogs) with 10% of the control and init flits dropped, then a forced x2; seed 6 and
       the early peer in ``random_seed2``
     - the traffic delivered and both sides at x2

Coverage
--------

``make coverage`` builds every unit testbench and both top-level testbenches with Verilator
line coverage (``--coverage-line``) and runs each of their tests once. ``dv/coverage.vlt``
turns coverage off for the testbench files, so only the design under ``rtl/`` is counted.
Every test still checks itself, and a failing test fails the target exactly as it fails
``make test``. ``make ci`` therefore runs the tests only once, in ``make coverage``.
The coverage points make the initialization code of each model large, so
``scripts/run_tests.sh`` compiles Verilator's initialization files (``OPT_SLOW``) at ``-O0``
and the others (``OPT_FAST``) at ``-O1``. At ``-O1`` throughout, one initialization file of
the two-endpoint build took more than 14 minutes to compile.

Each test writes its own database (``build/coverage/<testbench>/<test>.dat``).
``verilator_coverage`` merges them and writes an lcov file, and the script counts its line
(``DA``) and branch (``BRDA``) records. A line is reached when any coverage point on it has
run. Verilator places a point on each branch of an ``if``, each ``case`` item and each arm of
a conditional operator, and lcov lists the points of a line that has more than one as its
branches. A branch alone on its line is therefore counted as a line. The points of each
parameter set of a module are kept apart, so a branch that one of them cannot take stays
in the count. The figures are taken for each unit (a folder under ``rtl/``) and for the
whole design, and every one of them must reach 90% of lines and 90% of branches. The points
not reached are listed in ``build/coverage/uncovered.txt``.

The cover points of the top-level testbench are summed by name over every test of both
builds, from the ``COVER`` lines that each test prints, and a point that no test reached
fails the target. Every point that a test can hit is also defined at the start of every test,
so that one that no test reaches is reported.

Exclusions
~~~~~~~~~~

``dv/coverage_exclusions.txt`` holds every exclusion on a line of its own: the file and line
(or range), text that the first line must still contain, and the reason. An entry whose line
no longer holds its text fails the target, so an exclusion cannot silently move to another
line after a design change. Every excluded line falls in one of four groups.

.. list-table::
   :header-rows: 1

   * - Group
     - Lines
   * - dead code
     - defaults of a ``case`` over every value of its code, such as an unused state encoding
   * - elaboration only
     - constant functions that build tables, which the simulation never calls
   * - tool limit
     - ``case`` items that only ``return``, which Verilator 5.052 never counts because it
       places the counter after the return; the items are reached
   * - checker code
     - simulation-only checks outside synthesis that act only when the design breaks one of
       its assertions

Measured figures
~~~~~~~~~~~~~~~~

The figures below come from one run of ``.ci/run`` on a fresh clone of this revision with an
empty home folder, on an 8-core machine that also ran layouts. Every one of the 360 tests
(209 in the seven unit testbenches, 115 in ``dv/top`` and 36 in ``dv/top_completer``) passed.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``common``
     - 58 of 58 (100%)
     - 1,218 of 1,318 (92.4%)
   * - ``csr``
     - 182 of 182 (100%)
     - 750 of 759 (98.8%)
   * - ``dll``
     - 502 of 502 (100%)
     - 1,935 of 1,947 (99.4%)
   * - ``ibc``
     - 1,003 of 1,003 (100%)
     - 4,166 of 4,188 (99.5%)
   * - ``lpm``
     - 250 of 250 (100%)
     - 1,130 of 1,188 (95.1%)
   * - ``ore``
     - 340 of 340 (100%)
     - 1,727 of 1,779 (97.1%)
   * - ``pkg``
     - 15 of 15 (100%)
     - 0 of 0
   * - ``rob``
     - 693 of 693 (100%)
     - 2,909 of 2,916 (99.8%)
   * - ``rxu``
     - 140 of 140 (100%)
     - 539 of 543 (99.3%)
   * - ``top``
     - 32 of 32 (100%)
     - 104 of 105 (99.0%)
   * - ``txp``
     - 195 of 195 (100%)
     - 845 of 849 (99.5%)
   * - total
     - 3,410 of 3,410 (100%)
     - 15,326 of 15,592 (98.3%)

Every cover point was reached in that run. ``race_local_write_after_atomic`` is reached
because every fourth atomic race round of ``top/atomics`` and ``top/atomics_noexcl`` writes locally 200
cycles after the atomic read. With the delays of 2 to 6 cycles of the other rounds, the local
write always lands before the atomic write.

Most missed branches belong to one parameter set of a shared module, such as the read
instance of ``acg_ore_front``, whose atomic branches cannot be taken because its requests
carry no atomic opcode, or FIFO instances whose flush input is tied low. They are left in the
count because the exclusion file works on whole lines.

In that run the two-endpoint testbench took 1,222 s with its build and its 115 tests, eight at
a time, and the completer-only testbench 373 s with its build, on a machine that was swapping
beside three layout runs.

Planted faults
--------------

``dv/mutants/mutants.tsv`` lists deliberate test bugs: one-line faults on RTL lines drawn with
``shuf`` from a fixed seed per unit, about half in control logic, each with its old text, its
new text and the test that must catch it. ``make mutants`` applies each row of the units listed
in ``dv/mutants/enabled.txt`` to a copy of the tree, never to the product, and runs the row's
test there. A row passes only when its test fails. A build error or a wall-clock time-out is not
a kill, and a row that does not build is removed from the table. A row listed in
``dv/mutants/equivalent.tsv`` whose test does not catch it passes when eqy proves the changed
module equal to the original. Rows that cannot be caught because the fault changes no behaviour
are listed in ``dv/mutants/waivers.tsv`` with the reason, and at most two are allowed.

The copies share compiled files through ccache. Each testbench that a row names is first built
once from the unchanged tree, which must succeed, and a row then compiles only the files that
its change touches.

The table holds 30 rows, 15 in control logic and 15 in data. A later draw only adds rows. It
takes a new seed, formed from the unit and the next row number, skips lines that already have a
row, and may be limited to one class (``scripts/mutants.sh draw UNIT COUNT TEST CLASS``). The
last draw added one control row and three data rows, on the units whose RTL had changed most
(acg_txp, acg_rob and acg_ibc), after rows whose lines were rewritten had left the table. The
row on the offer lock of acg_ore then left the table with that logic, and one more control row
was drawn for acg_ore. A line that has only moved is found by its text, which must occur once in
the file. The line numbers in the table may be out of date, and several of them no longer match
the files.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs listed in ``dv/formal/proofs.txt``, ``JOBS`` at a
time (two unless set).
Each proof reads one RTL module, with its sub-modules, into a small harness under ``dv/formal``.
The harness drives every input freely and states the module's environment as assumptions. Yosys
reads the design with ``SYNTHESIS`` and ``FORMAL`` defined, so the concurrent assertions of the
RTL are left out and only one-expression assertions are proved. These are placed in the harness,
or at the end of the module under ``ifdef FORMAL``. Every proved property is also written as a
concurrent assertion at the end of its RTL module, where the unit and top-level testbenches
check it in Verilator. The tag table, the per-ID lists, the completer's scheduler and its AW
stage keep the shadow state of their properties (tag ownership, ranks within an ID, arrival
numbers, counts of requests taken and issued, the words taken) once, at the end of the module.
It is compiled when ``SYNTHESIS`` is not defined or ``FORMAL`` is, so simulation and the proof
read the same shadow and synthesis never sees it. Those harnesses hold input drivers,
assumptions, the instance and, for the lists, the invariants that close the induction. The
other harnesses keep their own shadow state. A proof passes only when sby reports PASS. A
failure, an
undecided result or a time-out (600 seconds) fails ``make formal``.

Sizes are cut down through parameters whose defaults are the shipped sizes. The replay buffer
holds three flits, which keeps the wrap at a size that is not a power of two as at 144 flits.
The credit counter is proved with two pools of 4-bit counters, so the cumulative returns wrap
often. Sequence numbers keep their 12 bits. The tag table is proved with 4 tags and 1-bit IDs,
and its time base (``now_r``) is cut free, so that any waiting tag can expire at any visit of
the scanner instead of hundreds of cycles after its allocation. The free time base admits more
traces than the design has, so a pass holds for the design as well. The scheduler is proved with
two sources, four header entries and two issued-request entries, so a queue of three or more
requests walks the link store. Its shadow numbers the requests of each source as they arrive,
and at issue the entry's number must equal the count of that source's requests issued before it.
The harness answers each header read with the source that the shadow recorded for the entry and
with free values in every other field, so a request that is squashed and read again may come
back as another kind. The AW stage (``acg_ibc_aw``) is proved at the shipped widths. Its shadow
keeps the words that the stage has taken, oldest first, and every AW handshake must carry the
oldest of them.

The per-ID lists are proved with 4 tags and 3-bit IDs, so one ID can hold every tag and the
ready queue has 8 entries in 4 lanes. Each append gives its tag the next rank of its ID, and
each retire moves the ID's retired count on by one, so the oldest listed tag of an ID is the
one whose rank equals that count. The proof closes by k-induction at depth 1, because the
harness also asserts how the link RAM, the tail registers, the head marks, the queued flags,
the pick and check registers and the ready queue's entries follow from the ranks. These
assertions are proved with the rest.

.. list-table::
   :header-rows: 1

   * - Property
     - Module
     - Size
     - Engine
     - Result
     - Run time
   * - Every committed flit carries the next sequence number of its session, counted at the
       output, and its two beats leave in the next two cycles with its slot map, whatever the
       channel dropped, repeated or replayed
     - ``acg_dll_rx``
     - shipped, CRC cut out
     - abc pdr
     - PASS
     - 38 s (11 s)
   * - A flit that the peer has not acked stays in the replay buffer and no fresh flit is
       written over it, and the occupancy never passes the buffer size
     - ``acg_dll_replay``
     - 3 flits
     - smtbmc yices, k-induction
     - PASS, depth 3
     - 12 s (1 s)
   * - The peer never holds more entries than it granted, and a credit is taken only when the
       peer has room, across lost credit returns and link initialization
     - ``acg_txp_credit``
     - 2 pools, 4 bits
     - smtbmc yices, k-induction
     - PASS, depth 2
     - 9 s (1 s)
   * - A tag on offer is never owned, and every tag is either owned or in the list
     - ``acg_rob_free_list``
     - 4 tags
     - abc pdr
     - PASS
     - 53 s (8 s)
   * - The ready queue hands out entries in arrival order, ports in order within a cycle,
       with none lost or repeated
     - ``acg_rob_ready_queue``
     - 8 entries in 4 lanes, 4 ports
     - smtbmc yices, k-induction
     - PASS, depth 2
     - 16 s (7 s)
   * - A response and a timeout that reach one tag in the same cycle have one winner. Each
       allocation takes at most one response and at most one failure, and a failure follows
       the response only when a link reset cut off its data. A tag goes back to the free list
       once, after it completed and both drains released it, and not while its late response
       is owed, so it is never allocated while in use
     - ``acg_rob_tags``
     - 4 tags, 1-bit IDs, time base free
     - abc pdr
     - PASS
     - 2 s (1 s)
   * - A tag is offered at the ready output only as the oldest listed tag of its ID and only
       after its response, its failure or an allocation done at once, and no tag of an ID is
       offered while the ID's last pick retires, so the responses of one ID leave in
       allocation order and each once
     - ``acg_rob_list``
     - 4 tags, 3-bit IDs
     - smtbmc bitwuzla, k-induction
     - PASS, depth 1
     - 48 s (46 s)
   * - A header-pool or issued-request entry on offer is never owned, and the used count
       equals the entries owned, for the flop store and for the RAM store
     - ``acg_ibc_freelist``
     - 4 entries
     - abc pdr
     - PASS (both)
     - 103 s (6 s), 110 s (7 s)
   * - A request to the block of a write or atomic in flight to local memory sees it until
       it completes
     - ``acg_ibc_hazard``
     - 4 entries, 3-bit tags
     - smtbmc yices, k-induction
     - PASS, depth 2
     - 120 s (0 s)
   * - Every request of a source, posted writes included, is issued at most once and in
       the order the scheduler accepted it, with the header read from its own entry and its
       own source, and is counted by its source until then, whatever the other source, the
       hazards and the admission limits do. A write leaves only at its own issue, with its
       source, and only while ``i_aw_ok`` is high
     - ``acg_ibc_sched``
     - 2 sources, 4 entries, 2 issued
     - smtbmc yices, k-induction
     - PASS, depth 3
     - 93 s (86 s)
   * - Every word that the AW stage takes leaves on the AW channel exactly once, unchanged
       and in the order taken, a write with the ID of its source and an atomic with the ID
       of its slot, and no word is taken without room
     - ``acg_ibc_aw``
     - shipped
     - smtbmc yices, k-induction
     - PASS, depth 4
     - 1 s (0 s)
   * - A response at the head of the packer's queue is started within 32 cycles, with
       response credits available, the PCS taking a beat at least once in four cycles (x1)
       and ``RSP_GRANT_LIMIT`` from 1 to 255
     - ``acg_txp``
     - shipped
     - abc bmc3
     - bounded, depth 40, no failure
     - 85 s (12 s)

Run times are wall-clock times on a shared machine with a load average of 35 to 50 on eight
cores, with the process time reported by sby in parentheses. One complete ``make formal``,
before the list and AW stage proofs were added, took 4 minutes 16 seconds there. Under that load
the receive proof once ran past the 240-second limit that the proofs had then, because abc pdr
gives up on a frame by wall-clock time, and the run failed as it should. Its time in the table
comes from a run alone. The two completer proofs were timed under a load average of about 14 and
the list proof under about 15. The list proof uses bitwuzla, because yices had not finished the
same induction step after four minutes. On this revision all 13 proofs passed in one
``make formal`` of 169 seconds within the run of ``.ci/run`` described under
*Measured figures*.

The harnesses assume the following of the environment. Each assumption is also a concurrent
assertion in the RTL, checked in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Assertion in the RTL
   * - receive
     - the link state accepts only flits that passed the check
     - ``acg_dll_rx.a_accept_good``
   * - replay
     - fresh flits are written whole, beat 0 only with room and no replay running
     - ``acg_dll_replay.a_no_write_when_full``, ``a_no_write_in_replay``
   * - replay
     - acks arrive at most once in two cycles and never ahead of the flits sent
     - ``acg_dll_replay.a_peer_spacing``, ``a_peer_ack_sent``
   * - credits
     - a credit is taken only when ``o_avail`` shows it, and the peer's cumulative return
       never runs ahead of what it freed
     - ``acg_txp_credit.a_no_underflow``, ``a_return_within_grant``
   * - free lists
     - only an offered entry is taken and only an owned entry is returned
     - ``acg_rob_free_list.a_push_owned``, ``acg_ibc_freelist.a_release_owned``
   * - hazards
     - an entry is inserted only when free and removed only when held
     - ``acg_ibc_hazard.a_insert_free``, ``a_remove_held``
   * - tag table
     - only a returned tag is allocated, on the R list, the B list or both, and a response is
       looked up with the generation given at its tag's allocation
     - ``acg_rob_tags.a_alloc_returned``, ``a_claim_generation``
   * - tag table
     - the end of a response's data reaches only a filling tag that the scanner does not fail
       in that cycle
     - ``acg_rob_tags.a_data_end_filling``, ``a_data_end_alone``
   * - tag table
     - a drain releases only a tag on its own list, the R drain once the tag is done or
       expired, the B drain also while it is filling
     - ``acg_rob_tags.a_r_release_done``, ``a_b_release_sent``
   * - lists
     - a tag is appended only while it is not on the list, and a response or failure carries
       the ID its tag was appended with, never both for one tag in a cycle
     - ``acg_rob_list.a_append_unlisted``, ``a_event_owner``, ``a_events_distinct``
   * - lists
     - only an offered tag is picked, and it is retired in the next cycle with its ID
     - ``acg_rob_ready_queue.a_pop_valid``, ``acg_rob_list.a_retire_after_pick``,
       ``a_retire_picked``
   * - lists
     - the probe shows a tag sendable only after its response, its failure or an allocation
       done at once
     - ``acg_rob_list.a_sendable_arrived``
   * - order
     - an arriving request takes a header entry that no request holds
     - ``acg_ibc_sched.a_enq_free``
   * - order
     - the header read back for an entry names the source that the entry was taken for
     - ``acg_ibc_sched.a_issue_own_header``
   * - order
     - an issued-request entry is offered only when free, and a completion names an entry
       in flight with the source, kind and block it was issued with
     - ``acg_ibc_freelist.a_release_owned``, with the context read back from the
       issued-request table
   * - AW stage
     - a scheduler write arrives only while ``o_sched_ready`` is high
     - ``acg_ibc_aw.a_sched_when_ready``, and ``f_write_when_ok`` of the order proof

Posted-write order at the completer is shown by two proofs that compose. The order proof
shows that the scheduler issues the requests of one source in the order it accepted them
(``f_issue_in_arrival_order``), that a write leaves the scheduler only in its own issue cycle
and with its source (``f_write_own_source``), and only while ``i_aw_ok`` is high
(``f_write_when_ok``). Its harness drives ``i_aw_ok`` freely, so this holds whatever drives
it. In ``acg_ibc``, ``i_aw_ok`` is the AW stage's ``o_sched_ready``, and the scheduler's write
outputs are the stage's scheduler inputs. Both connections are plain wires. The AW stage
proof assumes only that a scheduler write arrives while ``o_sched_ready`` is high, which is
what the order proof shows. It shows that the stage passes every word it takes to the AW
handshake exactly once and in order, a write with the ID of its source. Together the two
show that the writes of one source reach the AW handshake in the order the scheduler
accepted them, all under one AWID, and local memory must keep the order of writes with one
AWID. The wiring between the proofs is checked in simulation only
(``acg_ibc_aw.a_sched_when_ready``). Requests are numbered at the scheduler's input, so the
order in which the intake hands them over is outside both proofs.

Two findings came out of the proofs. Two acks in consecutive cycles would each be measured
against the same release point, so the replay buffer would free the newest flit twice. A good
flit takes two beats, so this cannot happen in the link layer, and ``a_peer_spacing`` now
checks it. With ``RSP_GRANT_LIMIT`` set to 0, every turn goes to a waiting request, so a
steady stream of requests starves the responses. The progress proof leaves that setting out.

The proofs leave out the following.

* The CRC itself. The receive proof replaces ``acg_dll_crc`` with a model under which a flit
  passes exactly when its CRC field is zero. The CRC is checked against zlib in simulation.
* Link initialization and epochs (``acg_dll_init``), the nak timer and the replay read
  pipeline. The first two are covered by the Murphi models.
* Progress of the tag table. That every allocated tag completes, and that a quarantined tag
  goes back to the free list once its late response arrives, is not proved. In simulation the
  reorder unit's testbench waits for every piece to be answered, and ``rob/quarantine`` checks
  that each timed-out tag is used again after its late response.
* Progress of the per-ID lists. The list proof shows that tags leave in order, but not that
  the head of a list reaches the ready output once its response has arrived.
* The wiring between the two completer proofs (see above), and local memory after the AW
  port. The intake's header buffer is not part of the order proof either, and the harness
  answers its reads as described above.
* Write data. A write's job enters the feeder in the cycle of its issue, because ``i_aw_ok``
  includes the feeder's room, and the feeder sends W beats in job order. Neither is proved.
  The completer testbench compares the final contents of local memory with its reference
  model at the end of each test, leaving out blocks whose write a reset cut off.
* The packer's progress bound is shown only for traces of 40 cycles from reset, so a
  response that arrives in the first 8 cycles is checked against the full bound.
* Progress of the scheduler. The order proof shows that a request accepted and not yet issued
  is still counted by its source, but not that it is issued within a bound.
* Data integrity beyond the slot map on the receive path, and every size above those in the
  table.

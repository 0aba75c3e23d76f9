Aconcagua-SUL interface specification
=====================================

Aconcagua-SUL connects one accelerator to the HBM of another through a switch. Loads,
stores and AXI5 atomics that the local network on chip issues on the AXI4 subordinate port
are cut into remote requests of at most 256 bytes, packed into 256-byte flits and sent to
the peer over a four-lane PCS. Requests that arrive from the peer are executed on local
memory through the AXI4 manager port, and their responses return on a separate virtual
channel. A data link layer protects every flit with a CRC-32 and a sequence number and
replays lost flits. A power manager can narrow the link from x4 to x2, x1 or idle without
losing sequence, replay or credit state.

Two variants are built from one source. The endpoint (``acg_link_endpoint``) has every
port described here. The completer-only variant (``acg_link_completer``) has no AXI
subordinate port and sends responses only.

This chapter states what is visible at the ports. The link-layer protocol is specified in
the chapter *Link-layer protocol* and the registers in the chapter *Registers*.

Clock and reset
---------------

Every port is synchronous to ``i_clk`` (450 MHz). ``i_rst_n`` is a synchronous active-low
reset. While ``i_rst_n`` is low every ready and valid output is held low, so no port accepts
or offers a transfer, ``o_pcs_req`` and ``o_irq`` are low, and the flit transmitter sends
nothing. Ready outputs rise at the earliest in the first cycle after reset. An AXI access
presented in that cycle is held by the manager as AXI requires and accepted in a later cycle,
and an APB access in that cycle completes normally.

A reset clears every transaction, credit, sequence number and register. A flit cut in half by
the reset reaches the peer as a CRC error, which is counted there. The peer sees the
link fall silent and then receive initialization flits with an unknown epoch, which it
treats as a peer reset (see *Link-layer protocol*). Responses owed to the reset node are
discarded by the peer, and every request the peer had outstanding to the reset node
completes with SLVERR.

Ports
-----

``ID_W`` (1 to 8, default 8) is the subordinate ID width. Addresses are 48 bits and data
1024 bits (128 bytes) on both AXI ports.

.. list-table:: Clock, reset, interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous active-low reset
   * - ``o_irq``
     - out
     - 1
     - level interrupt, ``IRQ_STATUS & IRQ_ENABLE`` not zero

.. list-table:: AXI4 subordinate (endpoint only)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_s_aw{valid,id,addr,len,size,burst,atop}``, ``o_s_awready``
     - in/out
     - 1, ID_W, 48, 8, 3, 2, 6
     - write address; ``awatop`` selects an AXI5 atomic
   * - ``i_s_aw{lock,cache,prot}``
     - in
     - 1, 4, 3
     - accepted and ignored
   * - ``i_s_w{valid,data,strb,last}``, ``o_s_wready``
     - in/out
     - 1, 1024, 128, 1
     - write data
   * - ``o_s_b{valid,id,resp}``, ``i_s_bready``
     - out/in
     - 1, ID_W, 2
     - write response
   * - ``i_s_ar{valid,id,addr,len,size,burst}``, ``o_s_arready``
     - in/out
     - 1, ID_W, 48, 8, 3, 2
     - read address
   * - ``i_s_ar{lock,cache,prot}``
     - in
     - 1, 4, 3
     - accepted and ignored
   * - ``o_s_r{valid,id,data,resp,last}``, ``i_s_rready``
     - out/in
     - 1, ID_W, 1024, 2, 1
     - read data

.. list-table:: AXI4 manager (local memory)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_m_aw{valid,id,addr,len,size,burst,lock,cache,prot}``, ``i_m_awready``
     - out/in
     - 1, 8, 48, 8, 3, 2, 1, 4, 3
     - ``awsize`` is always 7, ``awburst`` INCR, ``awcache`` 4'b0011, ``awprot`` 0
   * - ``o_m_w{valid,data,strb,last}``, ``i_m_wready``
     - out/in
     - 1, 1024, 128, 1
     -
   * - ``i_m_b{valid,id,resp}``, ``o_m_bready``
     - in/out
     - 1, 8, 2
     -
   * - ``o_m_ar{valid,id,addr,len,size,burst,lock,cache,prot}``, ``i_m_arready``
     - out/in
     - 1, 8, 48, 8, 3, 2, 1, 4, 3
     - ``arsize`` is always 7, ``arburst`` INCR
   * - ``i_m_r{valid,id,data,resp,last}``, ``o_m_rready``
     - in/out
     - 1, 8, 1024, 2, 1
     -

.. list-table:: Flit interface, PCS lane control, APB
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_tx_valid``, ``i_tx_ready``
     - out/in
     - 1, 1
     - transmit beat handshake; the PCS paces ``i_tx_ready`` by lane mask
   * - ``o_tx_data``, ``o_tx_last``
     - out
     - 1024, 1
     - transmit beat; ``o_tx_last`` marks beat 1 of a flit
   * - ``i_rx_valid``, ``i_rx_data``, ``i_rx_last``
     - in
     - 1, 1024, 1
     - receive beat, never backpressured; ``i_rx_last`` marks beat 1
   * - ``i_rx_fec_err``
     - in
     - 1
     - uncorrectable FEC error on this beat; its flit is discarded
   * - ``o_pcs_lane_mask``, ``o_pcs_req``, ``i_pcs_ack``
     - out/out/in
     - 4, 1, 1
     - four-phase lane handshake; the mask is stable while ``o_pcs_req`` is high
   * - ``i_apb_{psel,penable,pwrite,paddr,pwdata,pstrb,pprot}``
     - in
     - 1, 1, 1, 12, 32, 4, 3
     - APB4; ``pprot`` is ignored
   * - ``o_apb_{prdata,pready,pslverr}``
     - out
     - 32, 1, 1
     - zero wait states; PSLVERR for an unmapped address

The two beats of a flit are offered in consecutive ``o_tx_valid`` handshakes, beat 0 first,
and ``o_tx_data`` and ``o_tx_last`` are stable while ``o_tx_valid`` waits for ``i_tx_ready``.
The receiver expects ``i_rx_last`` low on beat 0 and high on beat 1. A beat 1 without a
beat 0 is counted as a CRC error.

PCS lane handshake
~~~~~~~~~~~~~~~~~~

Every lane request is four-phase: the block raises ``o_pcs_req`` with the mask, waits for
``i_pcs_ack`` high, lowers ``o_pcs_req`` and waits for ``i_pcs_ack`` low before it raises
another. ``o_pcs_lane_mask`` is 4'b1111 with ``o_pcs_req`` low after reset. The masks that the
block requests are specified in *Link-layer protocol*. The PCS keeps ``i_tx_ready`` low while
lanes are training, raises it every cycle at x4, one cycle in two at x2 (mask 4'b0011) and one
cycle in four at x1 (mask 4'b0001). A lane-count change is trained jointly, so the PCS
acknowledges both sides only after both have requested the same mask, and until both have, it
accepts beats at the old width. Idle (mask 4'b0000) and the return from idle to 4'b0001 are
acknowledged per side, and lanes that keep their training across a reset of one side carry that
side's beats at once.

Completer-only variant
~~~~~~~~~~~~~~~~~~~~~~

``acg_link_completer`` has the ports of ``acg_link_endpoint`` except the AXI subordinate
(every ``i_s_*`` and ``o_s_*`` port) and the ``ID_W`` parameter. It is built from
``rtl/completer.f``, which leaves out the outbound request engine and the response reorder
unit, so the 64 KB response buffer is not built. Inbound requests are served exactly as in the
endpoint, and the transmitter sends responses, control flits and initialization flits only.

The variant never sends a request, so a response can only reach it through a fault of the
peer or the switch. Such a response is dropped as it is unpacked, with its data slots. It is
counted in ``RSP_DROPPED`` and raises interrupt bit ``RSP_DROPPED``, and its header and data
credits are returned to the peer as if it had been delivered, so the peer's credit counts stay
within their grants. The registers of the outbound side (window table, ``DST_LIMIT``,
``TAG_TIMEOUT``) read and write as in the endpoint and have no effect. The response grants
(``GRANT_RSP_HDR``, ``GRANT_RSP_DATA``) are advertised as set, because no response is stored.

Outbound requests
-----------------

Accepted bursts
~~~~~~~~~~~~~~~

The subordinate accepts INCR, WRAP and FIXED bursts of any legal length and size up to 128
bytes, narrow transfers and unaligned INCR start addresses, and AXI5 atomics. Every burst
is looked up in the window table (see *Registers*) by address bits 47 to 12. Window
entries are 4 KB aligned, so a legal burst never crosses a window. The lowest enabled
matching entry gives the destination node. A burst that hits no window completes locally
with DECERR and sends nothing on the link: a read returns ``arlen + 1`` beats with
DECERR and zero data, and a write returns one B with DECERR after its last W beat has been
accepted.

Each burst is cut into pieces. A piece is a contiguous increasing byte range within one
256-byte aligned block. INCR bursts are cut at 256-byte boundaries, WRAP bursts at 256-byte
boundaries and at the wrap boundary, and FIXED bursts into one piece per beat. Every piece
takes its own tag, becomes one remote request and gets one remote response. A read piece,
and an atomic that returns data, also reserves one 256-byte response granule, so the
response always has space when it arrives. When tags, granules or request-queue space run
out, the piece waits and the AR or AW channel stalls behind it.

A write piece takes its tag only after all of its W beats have been accepted. A write response
can therefore never be produced before its last W beat. Write data keeps its position in the
256-byte block; a piece carries the 16-byte chunks that its range touches. When a strobe inside
the range is zero, a 256-bit byte mask is sent ahead of the data, and only the bytes with
strobes set are written at the destination. Strobes outside the beat's active byte lanes are
ignored.

Destination limits
~~~~~~~~~~~~~~~~~~

The requester keeps two counts for every destination node: the remote requests in flight,
and among them the write pieces in flight (writes and atomics, which carry data). A request
enters its counts when its tag is allocated. It leaves them when its response header is
received, or when the link is initialized again after a link-down or a peer reset. Each count
is compared with its limit in ``DST_LIMIT[d]`` (see *Registers*). A piece whose destination
has reached its limit waits before tag allocation, and the AR or AW channel that carries
it stalls behind it. A read piece waits only at the request limit, and a write or atomic
piece waits at either limit. A piece on the other channel bound for another destination is not held
up. Pieces answered locally (a window miss or an AXI protocol violation) are neither counted nor
held.

One source that reads at 90% of the x4 payload capacity over a 1 µs round trip has about 185
requests in flight, so the reset request limit does not hold it back. Writes are counted for
the whole round trip too, so at the reset write limit one source's 256-byte writes to one
destination reach at most about 65% of the payload capacity over a 1 µs round trip.

A new limit applies to pieces offered to the request queue from the second cycle after its
register write. Lowering a limit cancels nothing. A piece that was offered before the new
limit applied is still sent, so a count can stand above a lowered limit by the requests
already in flight and that one piece. Further pieces to the destination wait until the count
has fallen below the new limit. A limit of zero stops every request to the destination.

Timeouts and late responses
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A request times out when its response header has not arrived ``TAG_TIMEOUT`` ticks of 256
cycles after its tag was allocated. A scanner visits one tag per cycle, so the timeout is
taken more than ``256 * TAG_TIMEOUT`` and at most ``256 * (TAG_TIMEOUT + 1) + 516`` cycles
after allocation. The request completes in its place in AXI order with SLVERR. Its R beats
carry zero data, and its B status enters the worst status of its burst. Once its response
header has arrived a request no longer times out, even while the rest of its data is held up
by a replay. A response header and a timeout that reach one tag in the same cycle resolve in
favour of the response.

The timeout runs on while the link layer recovers lost flits. A lost flit that no later flit
exposes is resent only when the replay timer runs out (see *Naks and replay*), so a
``TAG_TIMEOUT`` of a few ticks can time out requests after one or two such losses although
their responses are on the way. Software should set ``TAG_TIMEOUT`` well above the replay limit
times the replay timeout at the narrowest width in use.

A timed-out tag is quarantined. Its response granule is freed once its SLVERR has been
returned, but the tag is not used again and the request stays in its destination's counts,
because the completer may still hold it. The quarantine ends when the late response arrives
or when the link is initialized again. A late response is recognized by its tag and by the
generation the request was sent with. It is dropped before it reaches the response buffer,
its credits are returned, it is counted as a late response, and its request leaves the
destination's counts. The tag then returns to the free list with its generation increased by
one. A response that matches no request in flight by tag and generation is dropped and
counted in the same way and changes nothing else.

A destination that stops answering keeps its timed-out requests, at most its request limit,
until the link is initialized again, and further requests to it wait at the limit. When the
request limits of all destinations sum to more than the 512 tags, destinations that stop
answering can take every tag, and then every request waits for the next link initialization.

Responses
~~~~~~~~~

R beats of a burst are returned in order with RLAST on the last beat. The beats of one piece
are returned back to back, and R beats of different IDs can interleave at piece boundaries, as
AXI4 allows. Each R beat carries its own bytes on their natural lanes and zero in every 16-byte
chunk that lies outside the aligned ``2^size`` bytes holding its address. Its other bytes are
not defined. A read piece whose remote status is OKAY returns data; with SLVERR or DECERR its
beats carry zero data and that status, and other pieces of the same burst keep their own
status. One B is returned per write burst, carrying the worst status of its pieces
(DECERR above SLVERR above OKAY).

Atomics
~~~~~~~

``awatop`` selects AtomicStore (``01xxxx``), AtomicLoad (``10xxxx``), AtomicSwap
(``110000``) and AtomicCompare (``110001``). Bits 2 to 0 of a store or load select ADD, CLR,
EOR, SET, SMAX, SMIN, UMAX or UMIN, and bit 3 selects big-endian arithmetic. The supported
sizes are those of AXI5: 1, 2, 4 or 8 bytes for store, load and swap, and an outbound size of
2, 4, 8, 16 or 32 bytes for compare, where the compare value sits in the half of the
window addressed by ``awaddr`` and the swap value in the other half. An atomic must be a
single beat (``awlen = 0``) with ``awaddr`` aligned to the operand size, which for compare is
half the outbound size. AXI5 requires WRAP for an AtomicCompare whose ``awaddr`` is aligned
to half of the outbound size but not to all of it (the compare value in the upper half of the
window), and INCR for every other atomic. The subordinate also accepts such an upper-half
compare with INCR. An atomic that breaks these rules completes locally with SLVERR after its
W beat and is not sent. AtomicStore returns one B. AtomicLoad, AtomicSwap and AtomicCompare
return one B and one R beat holding the original value at its natural position (for compare,
the addressed half).

Inbound requests
----------------

A request from the peer is checked, buffered in a per-source queue and issued to local memory.
Requests addressed to another node (destination field not equal to ``CTRL.NODE_ID``) are
answered with DECERR and do not reach local memory. A request that parses but is not legal is
answered with SLVERR: an opcode outside the request set, a chunk range that does not match the
address and length or leaves the 256-byte block (with ``has_data`` set, a last chunk below the
first makes the flit malformed), a ``has_data`` or ``has_mask`` flag that does not fit the
opcode, and an atomic with an illegal size, operation or alignment. Both are counted.

Local memory transactions use the following IDs and shapes:

.. list-table::
   :header-rows: 1

   * - Request
     - Local transaction
   * - read
     - ARID 0x00 + issued-request entry (0 to 127), one or two 128-byte beats covering the
       chunks of the range
   * - write
     - AWID 0x40 + source node, one or two 128-byte beats; WSTRB from the byte mask, or
       the bytes of the range when no mask was sent
   * - atomic
     - exclusive read and exclusive write (ARLOCK, AWLOCK) with ID 0x80 + pool index (0 to 7),
       one beat each

Responses carry the status of local memory, and a response with data carries the worst status
of its beats. The responses of reads leave in the order of their RLAST beats, and those of
writes in the order of their B responses. Reads, writes, atomics and requests answered without
local memory wait in separate queues that are served in turn, so the order between these
kinds, and among atomics, is free.

Read return
~~~~~~~~~~~

A read takes an entry of the 128-entry issued-request table when it is issued, and the
entry's index is its ARID. The entry is held until the response has been built, so no two
open reads share an ARID, whether they come from one source or from two. One ID per entry
is used rather than one ID per source because a multi-channel memory can then return each
read as soon as its own channel answers. With one ID per source, the reads of a source would
still wait behind its slowest channel.

Local memory may return reads in any order and may interleave the R beats of different IDs,
including the single beats of atomic reads, at any beat. The beats of one read must arrive
in order with RLAST on the last. ``o_m_rready`` rises one cycle after reset is released and
stays high, so local memory does not wait on the R channel. Each table entry owns 256 bytes
of a 32 KB read-return buffer, which stores one R beat per cycle, and a read's response is
queued for the link when its RLAST beat has been stored. Because that space is reserved at
issue, a response channel held up by the link does not reach back into local memory. A source
whose reads wait on a slow memory channel holds at most its admission limit of entries, and
the reads of other sources complete at the speed of their own channels.

Read and write IDs are separate AXI ID spaces. The read IDs 0x40 to 0x7F imply no order
against writes that use the same values as AWID.

Atomics are executed by the completer as an exclusive read, the operation, and an
exclusive write. If the exclusive write is answered OKAY after an EXOKAY read, the
reservation was lost and the sequence is retried, up to ``ATOMIC_RETRY_LIMIT`` times,
after which the atomic answers SLVERR. A successful atomic answers OKAY even where local
memory answered EXOKAY. An AtomicCompare whose compare value does not match writes nothing and
answers OKAY with the original value. If the exclusive read is answered OKAY, local memory
has no exclusive support. The write is then issued as a normal write and never retried,
because a retry would apply the operation twice, and the operation is atomic only against
other traffic through this completer. If the exclusive read is answered SLVERR or DECERR,
nothing is written and the atomic answers with that status. If the write is answered SLVERR or
DECERR, the atomic answers with that status and is not retried.

Buffers and admission
~~~~~~~~~~~~~~~~~~~~~

Every arriving request takes one of 512 header entries. A request that carries data (a write
or an atomic) also takes one of 128 write-data granules of 256 bytes. The request-header
credits granted to the peer count header entries and the request-data credits count granules,
so the completer never refuses a request. A header entry is freed, and its credit returned,
when the request is issued. A request is issued when the scheduler passes it to the AR or AW
stage, to an atomic slot or, if it is answered without local memory, to the response queue,
which can be before its AR or AW handshake. A granule is freed, and its credit returned, when
its data has been read out toward local memory. The requests of one source wait in their own
queue in arrival order.

Each source node has an admission limit (``ADMIT_LIMIT``). A request is issued only while its
source has fewer requests in flight than its limit, counting from issue until the response has
been built. Zero stops the source. A new limit applies to requests picked for issue from the
second cycle after its register write, and a request picked earlier is still issued. A source
whose oldest waiting request is held at the admission limit or behind an address hazard delays
no request of another source.

Hold limits
~~~~~~~~~~~

The completer counts, for each source, the header entries and the granules that its requests
hold. When a request arrives and its source, counting that request, holds more header entries
than ``HOLD_LIMIT[s].HDR``, or the request carries data and its source holds more granules
than ``HOLD_LIMIT[s].GRANULE``, the ``HOLD_EXCESS`` event is raised once for that request.
Entries and granules freed in the cycle in which the request arrives count as freed. The
request is still buffered and executed, because the peer sent it under credit and its space
exists. The event is a protocol error of the peer. It shows that a requester did not keep the
end-to-end limit by which the completer's buffers were divided.

Isolation of sources
~~~~~~~~~~~~~~~~~~~~

Requesters keep an end-to-end limit per destination node (see *Destination limits*). A
request holds its header entry and granule only between its arrival and its response, so a
source never holds more of them than its requester's limits allow. The completer isolates
sources by these rules:

* When the request limits of all requesters toward this node sum to at most 512 and their
  write limits to at most 128, isolation is strict. A source that is stopped at its admission
  limit or waits on slow local memory holds at most its own share. The rest covers the limits
  of every other source, and their requests see the same buffer space, credits and scheduling
  as if that source were absent. With ``HOLD_LIMIT`` set to each source's share, the
  ``HOLD_EXCESS`` event does not occur.
* A write holds its granule only until its data has been read out, so a source whose writes
  flow holds fewer granules than its write limit. Its writes keep their granules while they
  wait at the admission limit, behind a hazard, or for a local memory that does not take W
  data. Write limits that sum to more than 128 therefore isolate only while no source's
  writes wait.
* Oversubscribed limits are allowed, and every request is still executed and answered exactly
  once. A source can then hold header entries or granules that the requests of other sources
  need, and those requests wait for credit at their requesters until it frees them. A source
  still never delays another at the scheduler.
* An issued request holds an issued-request entry, and an atomic one of the eight atomic
  slots, until its response has been built. A request that finds no entry free, or an atomic
  that finds no slot free, holds up the issue of every source until one is freed. A source
  holds at most ``ADMIT_LIMIT[s]`` of each, requests issued before a link reset included, so
  isolation from a source on slow local memory also needs the admission limits to sum to at
  most 128, and the atomics that such sources may have issued to stay below eight.
* Local memory delays the transactions of one source on behalf of another only where they
  share an AXI ID, as listed above.

Ordering and conflicts
----------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - reads with one AXI ID on the subordinate
     - R bursts return in AR order
   * - writes with one AXI ID on the subordinate
     - B responses return in AW order
   * - a read and a write with one AXI ID
     - no order between them (AXI rule)
   * - requests with different AXI IDs
     - order free
   * - writes from one node to one address (or to any addresses)
     - executed at the destination's local memory in the order their AW was accepted at the
       source
   * - a read sent after a write to the same 256-byte block from the same source node
     - the read is issued after the write has completed at local memory and returns the
       written data
   * - a read sent before a write to the same block from the same source node
     - order free; the write does not wait for the read, which returns the old or the new data
   * - a read and a write to the same block from different source nodes
     - order free; the read returns the old or the new data
   * - an atomic and a write to the same 256-byte block from the same source node
     - executed in the order the completer received them
   * - an atomic and a write to the same block from different source nodes
     - order free; the result equals one of the two orders, because a request waits for an
       earlier atomic to the same block and an atomic waits for an earlier write or atomic
   * - an atomic and a read to the same block
     - the read waits for an earlier atomic; an atomic waits for no read
   * - a read that overlaps a FIXED write burst in flight
     - the read returns the value of any one beat of the burst, or the old value, because
       every beat of a FIXED burst is its own remote write
   * - requests from different source nodes to one block, otherwise
     - served in the order the completer takes them, which is free
   * - a write whose B the manager has received, then a read to the same address
     - the read returns the written data or newer data

Requests from one node are sent in the order they enter the request queue, and the link
delivers them in that order.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - address hits no enabled window
     - DECERR at once, nothing sent, counted
   * - AXI protocol violation at the subordinate
     - see *AXI protocol violations*
   * - request addressed to another node
     - DECERR response from the completer, counted
   * - request that parses but is not legal
     - SLVERR response, counted
   * - request that takes its source past its ``HOLD_LIMIT``
     - executed and answered as usual, with a ``HOLD_EXCESS`` event
   * - local memory answers SLVERR or DECERR
     - passed on in the response, with no data
   * - no response before ``TAG_TIMEOUT``
     - SLVERR in its place in AXI order, and the tag is quarantined (see *Timeouts and late
       responses*)
   * - response for a timed-out tag (late response)
     - dropped and counted (see *Timeouts and late responses*)
   * - response received by the completer-only variant
     - dropped and counted (see *Completer-only variant*)
   * - flit with a CRC error or the FEC flag
     - discarded and counted; recovered by replay (see *Link-layer protocol*)
   * - flit contents that break the slot rules with a good CRC
     - link protocol error: the beat that holds the first broken slot and every later beat
       deliver nothing, the error is logged and counted (see *First-error log*), and the link
       goes down and is initialized again
   * - peer sends more headers or data granules on a channel than this side granted
     - link protocol error, handled as a malformed flit (see *Credit overflow*)
   * - link down or peer reset
     - every outstanding request to the peer completes with SLVERR exactly once; a write or
       atomic answered this way may or may not have been executed at the peer
   * - request that has no tag yet when the link goes down (accepted while the link is
       down, or waiting for a tag, a response granule or its destination's limit)
     - not failed: it is sent once the link is up again

Every case in the table except a status passed on from local memory, a ``HOLD_EXCESS``
event, a response dropped by the completer-only variant and a request without a tag is also
reported to the error log of its class (see *Error log contents* in *Registers*), which keeps
the first report and counts the rest.

AXI protocol violations
~~~~~~~~~~~~~~~~~~~~~~~

The subordinate checks every AR and AW request against the rules below. A request that breaks
one is answered locally, exactly as a window miss is answered, but with SLVERR, and nothing is
sent on the link. A request that also hits no window is answered with DECERR and is reported
to both logs, with DECERR cause 1 and with its own violation's cause. Its answer keeps its
place in the AXI order of its ID. Each violation is reported with the cause below.

.. list-table::
   :header-rows: 1
   :widths: 10 60 30

   * - Cause
     - Rule broken
     - Response
   * - 1
     - burst type 2'b11, which is reserved
     - SLVERR
   * - 2
     - WRAP burst whose length is not 2, 4, 8 or 16 beats
     - SLVERR
   * - 3
     - WRAP burst whose start address is not aligned to its size
     - SLVERR
   * - 4
     - INCR burst that crosses a 4 KB boundary
     - SLVERR
   * - 5
     - atomic with an unknown operation, or a size, length, burst type or alignment that the
       operation does not allow
     - SLVERR
   * - 6
     - WLAST high on a beat other than the last one that AWLEN gives, or low on that beat
     - none, the write completes normally

W beats are always counted by AWLEN. A misplaced WLAST neither ends a burst early nor extends
it, the beats that AWLEN counts are written, and the B response is the one the write would
have had. A FIXED burst never crosses a 4 KB boundary, so it is not checked for one. An atomic
is checked against cause 5 only, so the single-beat WRAP of an upper-half AtomicCompare is not
a cause 2 or 3 violation.

Credit overflow
~~~~~~~~~~~~~~~

The unpacker keeps, for each of the four credit pools, the count that the peer holds in the
current link session: headers and data granules received and not yet returned. A header takes
one header credit of its channel, and a header with ``has_data`` set also takes one data
credit. The counts are zero while the link is down. The grant that a count is checked against
is the value of the ``GRANT_*`` register when the link came up. It is the grant that the peer
recorded from this side's init flits, unless software rewrote the register, by clearing
``CTRL.LINK_EN``, while this side was initializing and the peer was already up. A peer that
then keeps to the grant it recorded can exceed the one that is checked. A credit return counts
from the cycle after it is made, because the peer cannot have used it earlier.

A header that would take a count past its grant is a link protocol error and is handled as a
malformed flit, so the excess request or response never reaches the completer or the reorder
unit. If both channels overflow in one beat, the request channel is reported. The check cannot
fire while the peer keeps to the grant that is checked, including the first flits after link
initialization and after a peer reset, because both sides start the session from zero.

Flit format
-----------

A flit is 256 bytes in two 1024-bit beats. Byte ``i`` of a beat is bits ``[8i+7:8i]``;
beat 0 holds flit bytes 0 to 127 and beat 1 bytes 128 to 255. The flit is divided into
sixteen 16-byte slots. Slot 0 (beat 0 bits 127 to 0) is the link header and slot 15
(beat 1 bits 1023 to 896) is the trailer. Slots 1 to 7 and 8 to 14 carry payload, seven per
beat.

The CRC is the IEEE 802.3 CRC-32 computed as zlib ``crc32`` (reflected, initial value
0xFFFFFFFF, final inversion) over flit bytes 0 to 251, and is stored in bytes 252 to 255
(trailer bits 127 to 96) with its least significant byte at byte 252.

Link header (slot 0)
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - kind
     - 0 payload, 1 control, 2 init
   * - 13:2
     - seq
     - sequence number of a payload flit
   * - 25:14
     - ack
     - cumulative ack: last sequence number committed by the sender
   * - 27:26
     - nak
     - nak count
   * - 39:28
     - credit[0]
     - request header credits (cumulative return; grant in an init flit)
   * - 51:40
     - credit[1]
     - request data granules
   * - 63:52
     - credit[2]
     - response headers
   * - 75:64
     - credit[3]
     - response data granules
   * - 83:76
     - epoch
     - sender's link epoch
   * - 91:84
     - peer_epoch
     - last epoch the sender received from the receiver
   * - 93:92
     - pm.target
     - advertised width (0 idle, 1 x1, 2 x2, 3 x4)
   * - 94
     - pm.agree
     - agreement to the peer's target
   * - 95
     - pm.quiesced
     - sender has stopped payload flits
   * - 99:96
     - pm.mask
     - lane mask the sender has requested or will request
   * - 101:100
     - pm.id
     - width-change sequence count
   * - 107:102
     - node
     - sender's node ID
   * - 121:108
     - slot_map
     - kinds of payload slots 1 to 7, two bits each, slot 1 in bits 109:108
   * - 127:122
     -
     - zero

Trailer (slot 15)
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 13:0
     - slot_map
     - kinds of payload slots 8 to 14, slot 8 in bits 1:0
   * - 95:14
     -
     - zero
   * - 127:96
     - crc
     - CRC-32 of bytes 0 to 251

A slot kind is 0 (empty), 1 (header) or 2 (data). Kind 3 is malformed.

Payload slots
~~~~~~~~~~~~~

The payload slots of a flit carry a stream of whole transactions. A transaction is its
header slot followed immediately by its mask slots and its data slots, which may continue
into the next beat and the next payload flit. The next transaction starts only after the
last slot of the previous one. Data slots belong to the last header before them. At most
one request header and one response header start in any beat. Empty slots may only follow
the last slot of a transaction.

The slot order of a transaction is the header, then mask slot 0 and mask slot 1 when
``has_mask`` is set, then chunks ``first_chunk`` to ``last_chunk`` when ``has_data`` is set.
Chunk ``c`` is bytes ``16c`` to ``16c+15`` of the 256-byte block. Mask slot ``k`` holds the
byte strobes of block bytes ``128k`` to ``128k+127``, bit ``i`` for byte ``128k+i``. A mask
must have no bit set outside the request's range.

Transaction header
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 0
     - vc
     - 0 request, 1 response
   * - 4:1
     - opcode
     - see below
   * - 10:5
     - src
     - node that sent the transaction
   * - 16:11
     - dst
     - node that must execute or receive it
   * - 25:17
     - tag
     - requester's tag
   * - 28:26
     - gen
     - tag generation
   * - 76:29
     - addr
     - byte address of the first byte (atomics: ``awaddr``)
   * - 84:77
     - len_m1
     - bytes in the range minus one (atomics: ``2^size - 1``)
   * - 88:85
     - first_chunk
     - first data chunk carried
   * - 92:89
     - last_chunk
     - last data chunk carried
   * - 93
     - has_data
     - data chunks follow
   * - 94
     - has_mask
     - two mask slots follow the header
   * - 97:95
     - size
     - atomic size (log2 of outbound bytes)
   * - 103:98
     - atop
     - AXI5 atomic operation
   * - 105:104
     - resp
     - response status (OKAY, EXOKAY, SLVERR, DECERR)
   * - 127:106
     -
     - zero

.. list-table:: Opcodes
   :header-rows: 1

   * - Value
     - Opcode
     - Channel
     - Data
   * - 0x0
     - read
     - request
     - none
   * - 0x1
     - write
     - request
     - mask when strobes are partial, then chunks of the range
   * - 0x2
     - AtomicStore
     - request
     - chunks of the operand window
   * - 0x3
     - AtomicLoad
     - request
     - chunks of the operand window
   * - 0x4
     - AtomicSwap
     - request
     - chunks of the operand window
   * - 0x5
     - AtomicCompare
     - request
     - chunks of the compare and swap window
   * - 0x8
     - read response
     - response
     - chunks of the range when the status is OKAY
   * - 0x9
     - write response (also AtomicStore)
     - response
     - none
   * - 0xA
     - atomic response
     - response
     - chunks of the operand window when the status is OKAY or EXOKAY

The operand window of an atomic is the ``2^size`` bytes, aligned to their size, that hold
``addr``. A response echoes the request's tag, generation, address, length and chunk range, with
``src`` and ``dst`` exchanged, except that the response to a 32-byte AtomicCompare carries only
the chunk of the addressed half (``first_chunk`` and ``last_chunk`` are both the chunk of
``addr``).

Credits
-------

Each side grants its peer four credit pools in its init flits: request headers (header
entries), request data (256-byte write-data granules), response headers (tags) and response
data (response granules). The grants are taken from the ``GRANT_*`` registers. A request takes
one request-header credit and, when it carries data, one request-data credit, and a response
takes one response-header credit and, when it carries data, one response-data credit. A
transaction is sent only when every credit it needs is available, so it is never cut by a lack
of credit.

The completer returns request credits as given in *Buffers and admission*. The reorder unit
returns the response-header credit, and the response-data credit of a response that carries
data, when it takes the response header. The data is written to the granule reserved when the
tag was allocated, and the return waits neither for the R channel nor for other responses. How
returns travel is specified in *Credit returns*.

The available credit of a pool is the grant plus the credits returned minus those used. It
never falls below zero and never exceeds the grant.

Latency and bandwidth
---------------------

With the link idle at x4, a read address accepted on the subordinate leaves as the first beat
of a flit within 12 cycles, and a response flit's first beat at ``i_rx_data`` leads to
RVALID within 10 cycles. 256-byte reads sustain at least 90% of the x4 payload capacity with
a 1 µs round trip, of which the link takes at most 131 cycles each way (the reach of the
144-flit replay buffer at full rate) and local memory the rest. The measured figures are in
the README.

.. include:: link_layer.rst

.. include:: registers.rst

Registers
=========

The registers are reached through a 32-bit APB4 completer with a 12-bit byte address. Every
access completes with zero wait states, and ``o_apb_pready`` is high in every access phase
once reset has ended. While ``i_rst_n`` is low ``o_apb_pready`` is low and no write takes
effect. The register is selected in the setup phase and the read data is captured there, so
a read of ``STATUS``, ``IRQ_STATUS``, an error log or a counter returns the value of the setup
cycle. A write takes effect at the end of its access phase.

Address bits 1 and 0 are ignored and ``PPROT`` is not checked. Writes honour ``PSTRB``, and
only the bytes whose strobe is set are written. Reserved bits read as zero and ignore
writes. A write to a read-only register is ignored and completes without error. An access
to an address that is not listed below completes with ``PSLVERR`` set, a read returns zero
and a write has no effect.

The four ``GRANT_*`` registers can be written only while ``CTRL.LINK_EN`` is clear, because
the peer keeps the grants that it received in this side's init flits. A write to one of them
while ``CTRL.LINK_EN`` is set completes with ``PSLVERR`` set and leaves the register unchanged,
whatever its data and ``PSTRB``. Reads of these registers are always allowed. The value of
``CTRL.LINK_EN`` in the setup phase decides, so a grant write that directly follows the write
that clears ``CTRL.LINK_EN`` takes effect.

An accepted grant write stores the word that ``PSTRB`` forms with the grant in effect, taken to
its 12-bit field and then held to the range given in the register's row. A field value above
the range stores its top and zero stores 1 (a write of 0x1000 stores 1), and a read returns the
grant in effect. The top of each range is the pool that the grant
counts, so a peer that keeps to its grants never overruns a buffer, and no channel is closed
for a whole link session.

Register map
------------

Offsets are in bytes. Access types are RO (read-only), RW (read-write), W1C (a one
written to a bit clears it, a zero leaves it unchanged) and WC (read-only, and a write clears
the register whatever its data and ``PSTRB``). A write to ``ERR_INFO`` empties the whole log of
its class, data words included, and touches no other log.

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 8 14 34

   * - Offset
     - Register
     - Bits
     - Access
     - Reset
     - Meaning
   * - 0x000
     - ``ID``
     - 31:0
     - RO
     - 0x4143_0100
     - block identifier and version
   * - 0x004
     - ``CTRL.LINK_EN``
     - 0
     - RW
     - 0
     - link initialization after reset starts when set. Clearing it takes no link down and
       stops no initialization, but the first lane request after reset is raised only while
       it is set
   * - 0x004
     - ``CTRL.NODE_ID``
     - 13:8
     - RW
     - 0
     - own node ID, the source of every request
   * - 0x008
     - ``STATUS.LINK_UP``
     - 0
     - RO
     - 0
     - link initialized
   * - 0x008
     - ``STATUS.WIDTH``
     - 2:1
     - RO
     - 0
     - current width: 0 idle or not yet known, 1 x1, 2 x2, 3 x4
   * - 0x008
     - ``STATUS.LANES_UP``
     - 3
     - RO
     - 0
     - lanes acknowledged and payload not held for a lane change
   * - 0x010
     - ``GRANT_REQ_HDR``
     - 11:0
     - RW
     - 512
     - request header credits granted to the peer, 1 to 512 (header entries)
   * - 0x014
     - ``GRANT_REQ_DATA``
     - 11:0
     - RW
     - 128
     - request data granules granted to the peer, 1 to 128 (write-data granules)
   * - 0x018
     - ``GRANT_RSP_HDR``
     - 11:0
     - RW
     - 512
     - response header credits granted to the peer, 1 to 512 (tags)
   * - 0x01C
     - ``GRANT_RSP_DATA``
     - 11:0
     - RW
     - 256
     - response data granules granted to the peer, 1 to 256 (response granules)
   * - 0x020
     - ``TAG_TIMEOUT``
     - 15:0
     - RW
     - 0
     - outstanding request timeout in ticks of 256 cycles, 0 disables it (see *Timeouts and
       late responses*)
   * - 0x024
     - ``REPLAY_TIMEOUT``
     - 15:0
     - RW
     - 1024
     - replay timeout of the oldest unacknowledged flit, in cycles, 0 disables it and the nak
       repeat
   * - 0x028
     - ``REPLAY_LIMIT``
     - 7:0
     - RW
     - 16
     - replays without progress before the link is taken down, 0 disables the limit
   * - 0x02C
     - ``ACK_DELAY``
     - 7:0
     - RW
     - 16
     - ack and credit coalescing delay, in cycles
   * - 0x030
     - ``CTRL_INTERVAL``
     - 7:0
     - RW
     - 64
     - spacing of init flits and of repeated link header levels, in cycles (see
       *Initialization and epochs* and *Naks and replay*)
   * - 0x034
     - ``RSP_GRANT_LIMIT``
     - 7:0
     - RW
     - 8
     - consecutive response grants while a request waits. A request waits while it heads the
       packer's request queue, which it enters once its tag is allocated
   * - 0x038
     - ``ATOMIC_RETRY_LIMIT``
     - 3:0
     - RW
     - 4
     - retries of a failed exclusive write before SLVERR
   * - 0x040
     - ``IRQ_STATUS``
     - 13:0
     - W1C
     - 0
     - error events, one bit each (see below)
   * - 0x044
     - ``IRQ_ENABLE``
     - 13:0
     - RW
     - 0
     - interrupt enable, same bit layout as ``IRQ_STATUS``
   * - 0x048
     - ``PM_CTRL.PREDICT``
     - 0
     - RW
     - 0
     - the backlog and the traffic history choose the width
   * - 0x048
     - ``PM_CTRL.IDLE``
     - 1
     - RW
     - 1
     - idle may be entered from x1
   * - 0x048
     - ``PM_CTRL.FORCE``
     - 4
     - RW
     - 0
     - the width is forced to ``PM_CTRL.FORCE_WIDTH``
   * - 0x048
     - ``PM_CTRL.FORCE_WIDTH``
     - 6:5
     - RW
     - 0
     - forced width: 1 x1, 2 x2, 3 x4; 0 forces nothing
   * - 0x04C
     - ``PM_WINDOW``
     - 15:0
     - RW
     - 1024
     - history window, in cycles; 0 means 65,536
   * - 0x050
     - ``PM_THRESHOLD.LOWER``
     - 15:0
     - RW
     - 224
     - beats per window in the busier direction below which a window is quiet
   * - 0x050
     - ``PM_THRESHOLD.UPPER``
     - 31:16
     - RW
     - 448
     - beats per window in the busier direction above which a window is busy
   * - 0x054
     - ``PM_BACKLOG``
     - 7:0
     - RW
     - 128
     - cycles in a row with a transaction waiting in the packer that ask for x4 at once; 255
       never asks
   * - 0x058
     - ``PM_DWELL``
     - 15:0
     - RW
     - 2048
     - cycles at a width before the history may choose another
   * - 0x05C
     - ``PM_IDLE``
     - 7:0
     - RW
     - 4
     - windows in a row without a beat before idle is entered
   * - 0x100 + 4s
     - ``ADMIT_LIMIT[s]``
     - 7:0
     - RW
     - 128
     - requests of source node s (0 to 63) in flight to local memory (see *Buffers and
       admission*)
   * - 0x200 + 4d
     - ``DST_LIMIT[d].REQ``
     - 9:0
     - RW
     - 256
     - remote requests in flight to destination node d (0 to 63) (see *Destination limits*)
   * - 0x200 + 4d
     - ``DST_LIMIT[d].WRITE``
     - 23:16
     - RW
     - 128
     - write pieces (writes and atomics) in flight to destination node d
   * - 0x300 + 4s
     - ``HOLD_LIMIT[s].HDR``
     - 9:0
     - RW
     - 512
     - request header entries that source node s may hold in the completer
   * - 0x300 + 4s
     - ``HOLD_LIMIT[s].GRANULE``
     - 23:16
     - RW
     - 128
     - write-data granules that source node s may hold in the completer
   * - 0x400 + 16i
     - ``WIN_BASE_LO[i]``
     - 31:0
     - RW
     - 0
     - base address bits 43:12 of window i (0 to 63)
   * - 0x404 + 16i
     - ``WIN_BASE_HI[i].BASE``
     - 3:0
     - RW
     - 0
     - base address bits 47:44
   * - 0x404 + 16i
     - ``WIN_BASE_HI[i].DST``
     - 13:8
     - RW
     - 0
     - destination node of the window
   * - 0x404 + 16i
     - ``WIN_BASE_HI[i].ENABLE``
     - 31
     - RW
     - 0
     - window enabled
   * - 0x408 + 16i
     - ``WIN_MASK_LO[i]``
     - 31:0
     - RW
     - 0
     - mask of address bits 43:12
   * - 0x40C + 16i
     - ``WIN_MASK_HI[i]``
     - 3:0
     - RW
     - 0
     - mask of address bits 47:44
   * - 0x800 + 32c
     - ``ERR_INFO[c].CAUSE``
     - 3:0
     - WC
     - 0
     - cause of the first report since log c (0 to 10) was emptied, with codes of its own class
   * - 0x800 + 32c
     - ``ERR_INFO[c].SLOT``
     - 11:8
     - WC
     - 0
     - slot or index of that report
   * - 0x800 + 32c
     - ``ERR_INFO[c].COUNT``
     - 31:16
     - WC
     - 0
     - reports since the log was emptied, saturating at 65,535
   * - 0x804 + 32c + 4w
     - ``ERR_DATA0[c]`` to ``ERR_DATA3[c]``
     - 31:0
     - RO
     - 0
     - bytes 4w to 4w+3 of the first report's data (w = 0 to 3)
   * - 0xA00
     - ``FLIT_TX_PAYLOAD``
     - 31:0
     - WC
     - 0
     - payload flits sent, replayed flits included
   * - 0xA04
     - ``FLIT_TX_CONTROL``
     - 31:0
     - WC
     - 0
     - control flits sent
   * - 0xA08
     - ``FLIT_TX_INIT``
     - 31:0
     - WC
     - 0
     - init flits sent
   * - 0xA0C
     - ``FLIT_RX_PAYLOAD``
     - 31:0
     - WC
     - 0
     - payload flits received with a good CRC
   * - 0xA10
     - ``FLIT_RX_CONTROL``
     - 31:0
     - WC
     - 0
     - control flits received with a good CRC
   * - 0xA14
     - ``FLIT_RX_INIT``
     - 31:0
     - WC
     - 0
     - init flits received with a good CRC
   * - 0xA18
     - ``REPLAYS``
     - 31:0
     - WC
     - 0
     - replays started
   * - 0xA1C
     - ``NAKS_SENT``
     - 31:0
     - WC
     - 0
     - naks sent, one per increment of the nak count
   * - 0xA20
     - ``NAKS_RECEIVED``
     - 31:0
     - WC
     - 0
     - changes of the nak count received from the peer
   * - 0xA24
     - ``CRC_ERRORS``
     - 31:0
     - WC
     - 0
     - flits discarded for a bad CRC or the uncorrectable-FEC flag
   * - 0xA28
     - ``TIMEOUTS``
     - 31:0
     - WC
     - 0
     - tags timed out
   * - 0xA2C
     - ``LATE_RESPONSES``
     - 31:0
     - WC
     - 0
     - late responses dropped
   * - 0xA30
     - ``WIDTH_CHANGES``
     - 31:0
     - WC
     - 0
     - completed changes between x4, x2 and x1; idle entry and exit are not counted
   * - 0xA34
     - ``CYCLES_X4``
     - 31:0
     - WC
     - 0
     - cycles with ``STATUS.LINK_UP`` set and ``STATUS.WIDTH`` at x4
   * - 0xA38
     - ``CYCLES_X2``
     - 31:0
     - WC
     - 0
     - cycles with ``STATUS.LINK_UP`` set and ``STATUS.WIDTH`` at x2
   * - 0xA3C
     - ``CYCLES_X1``
     - 31:0
     - WC
     - 0
     - cycles with ``STATUS.LINK_UP`` set and ``STATUS.WIDTH`` at x1
   * - 0xA40
     - ``CYCLES_IDLE``
     - 31:0
     - WC
     - 0
     - cycles with ``STATUS.LINK_UP`` set and ``STATUS.WIDTH`` at idle
   * - 0xA44
     - ``RSP_DROPPED``
     - 31:0
     - WC
     - 0
     - responses received and dropped by the completer-only variant
   * - 0xB00 + 4s
     - ``ADMIT_STALL[s]``
     - 31:0
     - WC
     - 0
     - cycles in which source node s (0 to 63) has a request waiting in the completer and is
       held by its admission limit

Every other offset from 0x000 to 0xFFC answers ``PSLVERR``. The unmapped ranges are 0x00C,
0x03C, 0x060 to 0x0FC, offsets 0x14 to 0x1C of every error log, 0x960 to 0x9FC, 0xA48 to
0xAFC and 0xC00 to 0xFFC.

Interrupts
----------

Each bit of ``IRQ_STATUS`` is set by a one-cycle error event and stays set until software
writes a one to it. An event in the same cycle as the write that clears its bit leaves the
bit set. ``o_irq`` is high while any bit that is set in ``IRQ_STATUS``
is also set in ``IRQ_ENABLE``. It follows a write to either register in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Event
   * - 0
     - ``CRC_ERROR``
     - a received flit failed its CRC or carried the uncorrectable-FEC flag
   * - 1
     - ``LINK_DOWN``
     - the link was taken down by this side (replay limit, malformed flit or credit overflow);
       a peer reset sets ``PEER_RESET`` only
   * - 2
     - ``PEER_RESET``
     - the peer was seen to reset, which also ends the link session
   * - 3
     - ``TAG_TIMEOUT``
     - an outstanding request timed out and was answered with SLVERR
   * - 4
     - ``LATE_RESPONSE``
     - a response for a timed-out tag arrived and was dropped
   * - 5
     - ``MALFORMED``
     - a good flit was malformed (see *First-error log*)
   * - 6
     - ``HOLD_EXCESS``
     - a source held more header entries or granules in the completer than its hold limit
   * - 7
     - ``NAK``
     - a nak was sent
   * - 8
     - ``REPLAY_LIMIT``
     - the link was taken down by the replay limit
   * - 9
     - ``DECERR``
     - a DECERR response was generated, by a window miss at the subordinate or by the completer
   * - 10
     - ``SLVERR``
     - an SLVERR response was generated by the completer
   * - 11
     - ``CREDIT_OVERFLOW``
     - the peer sent more headers or data granules on a channel than this side granted
   * - 12
     - ``AXI_PROTOCOL``
     - an AXI protocol violation was detected at the subordinate
   * - 13
     - ``RSP_DROPPED``
     - the completer-only variant received a response and dropped it

Power management
----------------

The power registers take effect in the cycle after their write. At reset the width is left to
the peer (``PM_CTRL.PREDICT`` clear, no width forced), so a link whose sides keep these values
stays at x4. Software enables the predictor on both sides, or forces the same width on both.
The rules that use these registers are in *Link-layer protocol* (width selection, width
handshake and idle).

Address windows
---------------

An outbound address hits window i when ``ENABLE`` is set and address bits 47:12, masked by the
window's mask, equal its base under the same mask. Each word of a window applies to every AR or
AW accepted in the access phase of its write or later. Software should clear ``ENABLE`` while
it rewrites a window that is in use, to avoid matches on a half-written window.

Counters
--------

Every counter is 32 bits wide, counts up by one in each cycle in which its event pulse is
present, and wraps from 0xFFFF_FFFF to zero.

Flits that arrive in the quiet time after reset are neither counted in ``FLIT_RX_*`` nor checked
for ``CRC_ERRORS``. Every later flit is counted, whether or not ``CTRL.LINK_EN`` is set.

A write to a counter clears that counter only. An event in the cycle of the write is counted
in the new run, so the counter then reads 1.

First-error log
---------------

Every error class has its own first-error log of five words at 0x800 + 0x20 times the class
number. The first report after reset or after the log was emptied is kept in ``ERR_INFO`` and
``ERR_DATA0`` to ``ERR_DATA3`` (byte 0 of the data in bits 7:0 of ``ERR_DATA0``). Later reports
only increment ``ERR_INFO.COUNT``, which stops at 65,535. A log is empty while its count is
zero, because a cause of zero is a valid code in some classes. A write of any value to
``ERR_INFO`` empties that log. A report in the same cycle as that write becomes the first
entry of the new log, with a count of 1. A log can take a report one cycle before the counter
and the ``IRQ_STATUS`` bit of the same event. Two reports of one class can meet in one cycle in
classes 7, 8 and 10. The log then keeps the report named below for its class, and
``ERR_INFO.COUNT`` counts both, so it steps by two in that cycle.

.. list-table::
   :header-rows: 1
   :widths: 8 20 10 62

   * - Class
     - Name
     - Offset
     - Reported when
   * - 0
     - ``MALFORMED``
     - 0x800
     - a good flit breaks the slot rules or carries a header that cannot be parsed (below)
   * - 1
     - ``CRC``
     - 0x820
     - the link layer discards a flit for a bad CRC or the uncorrectable-FEC flag
   * - 2
     - ``NAK``
     - 0x840
     - the link layer sends a nak
   * - 3
     - ``REPLAY_LIMIT``
     - 0x860
     - the replay limit takes the link down
   * - 4
     - ``LINK_DOWN``
     - 0x880
     - the link goes down for any reason, given as the cause
   * - 5
     - ``TIMEOUT``
     - 0x8A0
     - the reorder unit times out a tag
   * - 6
     - ``LATE_RSP``
     - 0x8C0
     - the reorder unit drops a response
   * - 7
     - ``DECERR``
     - 0x8E0
     - a DECERR response is generated, by a window miss at the subordinate or by the completer
   * - 8
     - ``SLVERR``
     - 0x900
     - the completer generates an SLVERR response
   * - 9
     - ``CREDIT_OVERFLOW``
     - 0x920
     - the peer exceeds a credit grant on a channel
   * - 10
     - ``AXI_PROTOCOL``
     - 0x940
     - the subordinate detects an AXI protocol violation

The cause codes, slot and data of classes 1 to 10 are given in *Error log contents*.

A flit that passes its CRC but breaks the slot rules of the interface specification, or
carries a header that cannot be parsed, is a link protocol error. Every one sets
``IRQ_STATUS.MALFORMED`` and is reported in class 0. Within one flit the slots are checked in
order, and the first slot that breaks a rule is reported with the first cause below that
applies to it.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cause
     - Slot
   * - 1
     - a slot of kind 3
   * - 2
     - a data slot that belongs to no transaction, including one past the last slot of a
       transaction
   * - 3
     - an empty slot inside a transaction
   * - 4
     - a header inside a transaction
   * - 5
     - a second header of one channel in a beat
   * - 6
     - a header that cannot be parsed, either a response-channel header whose opcode is not a
       response opcode or a header whose last chunk is below its first chunk while
       ``has_data`` is set
   * - 7
     - the link header of a good flit of unknown kind, or of a payload or control flit whose
       epochs are not those of the link session

Causes 1 to 6 are found by the unpacker and take the link down (see *Errors*). Cause 7 is
found by the link layer and leaves the link up (see *Initialization and epochs*). A request
header with an opcode outside the request set is not malformed, because it can be parsed, and
the completer answers it with SLVERR.

Error log contents
------------------

Each log keeps the cause, slot and 16 data bytes of its first report. Data byte 0 is bit 7
to 0 of ``ERR_DATA0``. A field below that is narrower than its bytes is zero-extended, and
bits not listed read as zero. The slot is zero except where a table says otherwise. A
transaction header is the 16-byte header of the interface specification, and a link header
is slot 0 of a flit as received.

CRC (class 1) is reported by the link layer for every flit that it discards as damaged.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cause
     - Meaning
     - Data
   * - 1
     - the CRC does not match
     - link header as received
   * - 2
     - a beat of the flit carried the uncorrectable-FEC flag
     - link header as received
   * - 3
     - a beat 1 arrived without a beat 0
     - first 16 bytes of that beat

NAK (class 2) is reported by the link layer for every increment of the nak count that it
sends.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Cause
     - Meaning
     - Data
   * - 1
     - a payload flit arrived with a sequence number ahead of the expected one
     - bytes 1:0 expected sequence number, bytes 3:2 received sequence number, byte 4 nak
       count after the increment
   * - 2
     - the nak repeat timer expired before the replay arrived
     - as cause 1, with bytes 3:2 zero

REPLAY_LIMIT (class 3) and LINK_DOWN (class 4) are reported by the link layer. A link taken
down by the replay limit is reported in both. A peer reset is logged in LINK_DOWN with cause 4.
The data of both is a record of the link state in the cycle the link left the up state.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bytes
     - Field
   * - 1:0
     - next sequence number to be sent
   * - 3:2
     - last ack received from the peer in this session
   * - 5:4
     - own ack, the last sequence number committed
   * - 6
     - bits 1:0 nak count sent, bits 5:4 last nak count received
   * - 7
     - bits 3:0 transmit lane mask
   * - 8
     - own link epoch
   * - 9
     - peer link epoch of the session

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Cause
     - Reason the link went down
   * - 1
     - the replay limit (``REPLAY_LIMIT`` class uses this cause only)
   * - 2
     - a malformed flit (see *First-error log*)
   * - 3
     - a credit overflow (class 9)
   * - 4
     - a peer reset, seen as an init flit of a new epoch

TIMEOUT (class 5) is reported by the reorder unit for every tag that times out, with cause 1.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bytes
     - Field
   * - 1:0
     - tag
   * - 2
     - generation of the timed-out request
   * - 3
     - destination node
   * - 4
     - AXI ID
   * - 5
     - bit 0 set for a request that returns R data, bit 1 set for one that returns B

LATE_RSP (class 6) is reported by the reorder unit for every response header that it drops.
The data is the response header as received.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cause
     - Meaning
   * - 1
     - late response of a timed-out tag, which ends the tag's quarantine
   * - 2
     - response that matches no outstanding request (tag not waiting, or wrong generation)

When the subordinate and the completer report DECERR (class 7) in the same cycle, the
subordinate's report is kept and both are counted.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Cause
     - Meaning
     - Data
   * - 1
     - an AXI request hit no window at the subordinate, reported when its local answer is
       queued, as ``AXI_PROTOCOL`` causes 1 to 5 are
     - AXI request record (below)
   * - 2
     - the completer received a request addressed to another node
     - request header, with its reserved and response fields zero

SLVERR (class 8) is reported by the completer for every SLVERR that it generates itself.
SLVERR or DECERR passed on from local memory is not reported. The data is the request header,
with its reserved and response fields zero. Errors of requests left from an earlier link
session are neither reported nor answered. When a cause 3 report meets a cause 1 or 2 report
in one cycle, the cause 1 or 2 report is kept and both are counted.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cause
     - Meaning
   * - 1
     - a request that parses but is not legal (opcode, atomic, range or flag error)
   * - 2
     - a request whose mask or data slots were cut off before the last one, because a new
       header arrived while they were still open. The unpacker takes a header inside a
       transaction as a malformed flit and delivers nothing from its beat on, so this cause
       is not reported in operation at the ports
   * - 3
     - an atomic whose exclusive write failed more often than ``ATOMIC_RETRY_LIMIT`` allows

CREDIT_OVERFLOW (class 9) is reported by the unpacker (see *Credit overflow* in the interface
specification). The data is the excess transaction header, and the slot is its flit slot
(1 to 7 in beat 0, 8 to 14 in beat 1).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cause
     - Credit pool that overflowed
   * - 1
     - request headers
   * - 2
     - request data granules
   * - 3
     - response headers
   * - 4
     - response data granules

AXI_PROTOCOL (class 10) is reported by the subordinate with the causes of *AXI protocol
violations* in the interface specification. Causes 1 to 5 are reported when the subordinate
queues the local answer. Reads are queued in their order of acceptance, and writes in theirs
after their last W beat, while a read and a write can be queued in either order. The report
can come before the R or B. Cause 6 is reported when the W beat is accepted. When a cause 6
report meets one of causes 1 to 5 in one cycle, the cause 1 to 5 report is kept and both are
counted.

The AXI request record of classes 7 and 10 is laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Bits
     - Field
   * - 47:0
     - address of the request, or for cause 6 of the 256-byte piece that the W beat belongs to
       (the request's own address when the request is answered locally)
   * - 55:48
     - AXI ID
   * - 63:56
     - AXLEN
   * - 66:64
     - AXSIZE
   * - 69:68
     - AXBURST
   * - 70
     - set for a write or atomic, clear for a read
   * - 71
     - set for an atomic
   * - 77:72
     - AWATOP
   * - 88:80
     - cause 6 only: W beats of the piece still expected, the offending beat included
   * - 96
     - cause 6 only: WLAST as received

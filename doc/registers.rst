Registers
=========

The registers are reached through a 32-bit APB4 completer with a 12-bit byte address. Every
access completes with zero wait states, and ``o_apb_pready`` is high in every access phase
once reset has ended. While ``i_rst_n`` is low ``o_apb_pready`` is low and no write takes
effect. The register is selected in the setup phase and the read data is captured there, so
a read of ``STATUS`` or ``IRQ_STATUS`` returns the value of the setup cycle. A write takes
effect at the end of its access phase.

Address bits 1 and 0 are ignored and ``PPROT`` is not checked. Writes honour ``PSTRB``, and
only the bytes whose strobe is set are written. Reserved bits read as zero and ignore
writes. A write to a read-only register is ignored and completes without error. An access
to an address that is not listed below completes with ``PSLVERR`` set, a read returns zero
and a write has no effect.

Register map
------------

Offsets are in bytes. Access types are RO (read-only), RW (read-write), W1C (a one
written to a bit clears it, a zero leaves it unchanged) and WC (read-only, and a write of any
value clears the register together with the rest of its log).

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
     - link initialization starts when set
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
     - request header credits granted to the peer
   * - 0x014
     - ``GRANT_REQ_DATA``
     - 11:0
     - RW
     - 128
     - request data granules granted to the peer
   * - 0x018
     - ``GRANT_RSP_HDR``
     - 11:0
     - RW
     - 512
     - response header credits granted to the peer
   * - 0x01C
     - ``GRANT_RSP_DATA``
     - 11:0
     - RW
     - 256
     - response data granules granted to the peer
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
     - replay timeout of the oldest unacknowledged flit, in cycles
   * - 0x028
     - ``REPLAY_LIMIT``
     - 7:0
     - RW
     - 16
     - replays without progress before the link is taken down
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
     - repeat interval of unanswered link header levels, in cycles
   * - 0x034
     - ``RSP_GRANT_LIMIT``
     - 7:0
     - RW
     - 8
     - consecutive response grants while a request waits
   * - 0x038
     - ``ATOMIC_RETRY_LIMIT``
     - 3:0
     - RW
     - 4
     - retries of a failed exclusive write before SLVERR
   * - 0x040
     - ``IRQ_STATUS``
     - 6:0
     - W1C
     - 0
     - error events, one bit each (see below)
   * - 0x044
     - ``IRQ_ENABLE``
     - 6:0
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
     - the width is forced to ``PM_CTRL.FORCE_WIDTH`` without waiting for the dwell time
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
     - requests of source node s (0 to 63) in flight to local memory, 0 blocks the source
   * - 0x200 + 4d
     - ``DST_LIMIT[d].REQ``
     - 9:0
     - RW
     - 256
     - remote requests in flight to destination node d (0 to 63), 0 stops requests to the
       node (see *Destination limits*)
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
   * - 0x800
     - ``ERR_INFO.CAUSE``
     - 3:0
     - WC
     - 0
     - cause of the first malformed flit since the log was cleared, 0 while the log is empty
   * - 0x800
     - ``ERR_INFO.SLOT``
     - 11:8
     - WC
     - 0
     - slot of that flit, 1 to 7 in beat 0 and 8 to 14 in beat 1, or 0 for the link header
   * - 0x800
     - ``ERR_INFO.COUNT``
     - 31:16
     - WC
     - 0
     - malformed flits since the log was cleared, saturating at 65,535
   * - 0x804 + 4w
     - ``ERR_DATA[w]``
     - 31:0
     - WC
     - 0
     - bytes 4w to 4w+3 of that slot (w = 0 to 3)

Every other offset from 0x000 to 0xFFC answers ``PSLVERR``. The ranges 0x080 to 0x0FC and
0x814 to 0xFFC are held for the counters and further error logs.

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
     - the link went down
   * - 2
     - ``PEER_RESET``
     - the peer was seen to reset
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

Power management
----------------

The power registers take effect in the cycle after their write. At reset the width is left to
the peer (``PM_CTRL.PREDICT`` clear, no width forced), so a link whose sides keep these values
stays at x4. Software enables the predictor on both sides, or forces the same width on both.
The rules that use these registers are in *Link layer protocol* (width selection, width
handshake and idle).

Address windows
---------------

An outbound address hits window i when ``ENABLE`` is set and address bits 47:12, masked by
the window's mask, equal its base under the same mask. The lowest index that hits is used.
A request that hits no window is answered with DECERR and never reaches the link. Each
word of a window takes effect in the cycle after its write. Software should clear
``ENABLE`` while it rewrites a window that is in use, to avoid matches on a half-written
window.

First-error log
---------------

A flit that passes its CRC but breaks the slot rules of the interface specification, or
carries a header that cannot be parsed, is a link protocol error. The first one is kept in
``ERR_INFO`` and ``ERR_DATA``, later ones only increment ``ERR_INFO.COUNT``, and every one
sets ``IRQ_STATUS.MALFORMED``. A write of any value to ``ERR_INFO`` empties the log. A report
in the same cycle as that write becomes the first entry of the new log. Within one flit the
slots are checked in order, and the first slot that breaks a rule is reported with the first
cause below that applies to it.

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

Causes 1 to 6 are found by the unpacker. The beat that holds the slot delivers nothing, no
later beat is delivered, and the link is taken down and initialized again, so every request
outstanding to the peer completes with SLVERR exactly once. A request header with an opcode
outside the request set is not malformed, because it can be parsed, and the completer answers
it with SLVERR. Cause 7 drops only that flit, which replay then recovers, and the link stays
up.

Design review
=============

The plan was reviewed against the requirements alone before design work. Each row gives a case
that broke the plan, its severity, the fix that the design carries and the test or run that
covers it. Tests are named as ``testbench/test``. ``top`` is the two-node testbench in
``dv/top``, ``top_completer`` its build with the completer-only variant in
``dv/top_completer``, and the others are unit testbenches in ``dv/unit``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A beat packed with seven short headers reaches a receiver that takes one header per
       cycle and cannot stall, so headers are lost.
     - high
     - At most one header per virtual channel starts in a beat. The reorder unit's write
       staging takes every word write of a beat ahead of reads.
     - ``top/flood``, ``top/flood_x1``; ``txprxu/short_flood_x4``, ``txprxu/short_flood_x1``
       with the packer's header-per-beat assertion; ``rob/short_flood`` with the staging
       overflow assertion
   * - DR2
     - The tag table's single update port carries allocation, response and release, 1.18
       updates per cycle at the 90% read rate.
     - high
     - Allocation and release write the tag state on their own paths; the update port carries
       only response arrival and timeout.
     - ``top/bandwidth``; ``rob/bandwidth``
   * - DR3
     - Completer header entries are held until local memory answers, so reads cap near 67%.
     - high
     - Headers and their credits are released at issue; the response context moves to the
       issued-request table.
     - ``top/bandwidth``; ``ibc/bandwidth``
   * - DR4
     - Two atomics from one source share an AXI ID and break each other's reservation; without
       exclusive support a retry applies the operation twice.
     - high
     - One pool ID per atomic in flight; an exclusive read answered OKAY leads to a normal
       write that is never retried.
     - ``top/atomics``, ``top/atomics_noexcl``; ``ibc/atomic_b2b``,
       ``ibc/atomic_b2b_noexcl``, ``ibc/atomic_retry_fail``
   * - DR5
     - ID 5 has tags T1 then T2; T2 completes first, T1 completes and drains, and ID 5 is never
       queued again, so T2 hangs.
     - high
     - An ID is queued whenever its head can send and it is not queued, checked at arrival and
       at retire, including the same-cycle race.
     - ``rob/dr5`` (hits the same-cycle race); ``top/ooo``
   * - DR6
     - A response spans two flits, the second is lost, the tag times out during the replay and
       is reused, and the replayed tail corrupts the new owner's granule.
     - high
     - A response header moves its tag to a filling state that the timeout scanner skips; only a
       link reset fails a filling tag.
     - ``rob/dr6``; ``top/timeout_during_replay`` (tag timeout shorter than the replay, second
       flit of a response dropped)
   * - DR7
     - Repeated init flits from a resetting peer are each taken as a new peer reset.
     - high
     - Init flits carry the sender's epoch and the echo of the peer's; only a different epoch is
       a peer reset.
     - ``dll/peer_reset``, ``dll/peer_reset_dup_drop``, ``dll/peer_reset_dup_drop_interval_0``,
       ``dll/peer_reset_side_a``;
       ``top/peer_reset_init_loss``, ``top/reset_alone_a``, ``top/reset_alone_b``
   * - DR8
     - The width-agreement control flit is lost on a quiet link and nothing repeats it.
     - high
     - Every unanswered level is repeated on a control flit at the ``CTRL_INTERVAL`` period.
     - ``top/width_agree_lost``; ``dll/ctrl_repeat``
   * - DR9
     - A nak read as a level restarts the replay at every flit; read as an edge, its repeat has
       no effect.
     - high
     - A 2-bit nak count, one replay per change, one nak outstanding, a repeat timer longer than
       the ack round trip.
     - ``dll/crc_errors``, ``dll/drops_and_fec``, ``dll/x1_errors``, ``dll/nak_once``;
       ``top/single_loss``; the message model of the link protocol
   * - DR10
     - The ack of the last flit before a downshift is lost; the replayed flit is dropped as a
       duplicate and never acked.
     - medium
     - A dropped duplicate schedules an ack.
     - ``dll/lost_acks_duplicates``, ``dll/dup_ack``; ``top/width_last_ack`` (see the known
       issues: the run does not reach the duplicate-drop path)
   * - DR11
     - A 256-byte response spans two flits, so RVALID comes 11 cycles after the first flit.
     - medium
     - Per-word valid bits; R beat 0 leaves once its word is written.
     - ``top/latency``; ``rob/latency``, ``rob/straddle``
   * - DR12
     - Both sides are idle, one asks the PCS for 0001, and the PCS waits for the peer, which
       never asks.
     - high
     - Idle is per side, and its acknowledge needs no peer.
     - ``top/idle_wake``, ``top/idle_race``
   * - DR13
     - Stored as whole beats, 32 KB holds 128 flits, short of the round trip, and the bandwidth
       target is missed at the longest channel delay.
     - medium
     - Payload-only storage of 910 bits a word, 144 flits.
     - ``dll/x4_both_full`` at a 100-cycle channel; ``top/bandwidth_far``

Two points were settled without being faults. The power proxy is taken per wide register, and
the largest share is reported. A forced width written by software does not wait for the
predictor's dwell time.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - SR1
     - Local memory interleaves R beats of two reads with different IDs, and a response
       leaves with a beat of the other read.
     - high
     - Every read uses its issued-request entry as ARID, and each R beat is stored in that
       entry's space of the read-return buffer, so interleaved beats cannot mix. Atomic reads
       use their own pool IDs and single beats, and do not enter the read-return buffer.
     - ``ibc/read_reorder``, ``ibc/isolation`` and the other ``ibc`` tests, whose memory model
       returns IDs out of order and interleaves their beats; ``top`` tests, whose memory
       model interleaves beats of different IDs
   * - SR2
     - The link epoch does not survive reset, so a node reset alone announces the same epoch
       again and the peer takes it for a repeated init.
     - high
     - After reset a side announces epoch 0 (unknown) and adopts the epoch that the peer last
       received from it, plus one.
     - ``dll/peer_reset_side_a``, ``dll/x1_peer_reset``; ``top/reset_alone_a``,
       ``top/reset_alone_b``
   * - SR3
     - A write's tag fails before its W data arrives, so B precedes WLAST.
     - high
     - A write piece takes its tag only once all of its W data is held; a window-miss write is
       answered after WLAST.
     - ``ore/w_stall`` and the request-engine testbench's allocation assertion
   * - SR4
     - Re-initialization grants write-data granules that old writes still occupy.
     - high
     - Init flits are withheld while the completer still holds header entries or granules of an
       older epoch. Requests still queued at the link reset are dropped, so only writes whose
       data local memory has not taken can hold the init flits for long.
     - ``dll/init_waits_for_store``, ``dll/protocol_error_down``; ``top/malformed_wready``;
       ``ibc/epoch_queued_reads``, ``ibc/epoch_queued_writes``, ``ibc/epoch_queued_many``,
       ``ibc/epoch_issued_reads``, ``ibc/epoch_reset_cycle``, ``ibc/epoch_issued_order``
   * - SR5
     - One throttled source fills the shared header buffer and blocks every other source.
     - high
     - Requesters limit their requests and write pieces in flight per destination
       (``DST_LIMIT``). The completer's header pool has 512 entries, so limits that sum to the
       pool and to the 128 granules isolate strictly, and a source past its ``HOLD_LIMIT``
       raises ``HOLD_EXCESS``.
     - ``ibc/isolation_held``, ``ibc/isolation_held_writes``, ``ibc/pool_fill``,
       ``ibc/hold_hdr``, ``ibc/hold_granule``; ``ore/limit_one``, ``ore/limits``,
       ``ore/limit_reinit``
   * - SR6
     - A peer reset in the middle of a width change leaves the other side waiting for a joint
       lane acknowledge.
     - high
     - Init flits carry the pending lane mask, and a reset side requests that mask before either
       side resumes payload (see *Link-layer protocol*).
     - ``top/width_peer_reset``

Review of the revised plan
--------------------------

The revision of the plan that followed the first landed endpoint was reviewed against the
requirements and the whole plan, and the landed endpoint was read as a whole. The rows RV1 to
RV5 are the review of the revision, and LR1 to LR11 are findings on the landed design.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix or status
     - Covered by
   * - RV1
     - With per-source limits summing to a 128-entry header pool, one requester can have at
       most 128 reads in flight over a 1 us round trip, 65% of x4 payload capacity.
     - high
     - The header pool has 512 entries behind the 1R1W wrapper, with its credits.
     - ``top/bandwidth`` with the default limits; ``ibc/pool_fill``, ``ibc/isolation_held``
   * - RV2
     - A timeout returns the requester's count while the request still waits in the completer,
       so a throttled source fills the pool timeout by timeout.
     - high
     - A timed-out tag answers SLVERR and frees its granule but stays in quarantine, out of
       the free list and in its destination's count, until its late response arrives or the
       link is initialized.
     - ``rob/quarantine``, ``rob/quarantine_link``, ``ore/limit_reinit``,
       ``top/csr_isolation``, ``top_completer/memory_stall``
   * - RV3
     - Any fixed-width generation aliases when the completer holds a request for more timeouts
       than the generation counts.
     - high
     - The quarantine of RV2 removes the aliasing; the generation stays as a check.
     - ``rob/quarantine``, ``top/tag_timeout``
   * - RV4
     - A malformed flit takes the link down while old writes hold granules behind a stalled
       WREADY, and an init that grants the full pool overflows the write buffer.
     - high
     - Init flits are withheld while the completer holds entries of an older epoch, and
       old-epoch releases return no credit.
     - ``top/malformed_wready``; ``dll/protocol_error_down``
   * - RV5
     - A peer reset arrives while a response straddles two flits.
     - medium
     - A peer reset takes the link-down path for filling tags and the unpacker's open
       transaction.
     - ``top/straddle_reset``, ``txprxu/unpacker_malformed``
   * - LR1
     - One source held at its admission limit fills the completer's shared header buffer and
       write granules, and every other source waits for link credits.
     - high
     - Per-destination limits at the requester, the 512-entry pool and per-source hold limits
       at the completer (SR5, RV1, RV2).
     - ``ibc/isolation_held``, ``ibc/isolation_held_writes``, ``ore/limits``,
       ``top/csr_isolation``
   * - LR2
     - Every inbound read uses ARID 0x00, so local memory returns reads in issue order and a
       source on a slow memory channel delays every other source.
     - high
     - Each read uses its issued-request entry as ARID, and a 32 KB read-return buffer takes
       interleaved beats of any ID with RREADY held high.
     - ``ibc/isolation``, ``ibc/read_reorder``, ``ibc/bandwidth_channels``;
       ``top/bandwidth`` with four memory channels
   * - LR3
     - The unpacker drops a CRC-good flit that breaks the slot rules, and its requests are never
       answered when the tag timeout is disabled.
     - high
     - A malformed flit is a link protocol error. It is logged with its first failing slot,
       raises ``MALFORMED``, and takes the link down, which fails every outstanding tag to the
       peer with SLVERR exactly once.
     - ``top/malformed_kind``, ``top/malformed_gap``, ``top/malformed_header``,
       ``top/malformed_read``, ``top/malformed_no_timeout``, ``top/malformed_wready``;
       ``txprxu/unpacker_malformed``, ``dll/protocol_error_down``,
       ``dll/protocol_error_side_b``
   * - LR4
     - The two-node reference model accepted only the last beat's value of a FIXED write burst
       for an overlapping read.
     - low
     - The model accepts the value of any beat, as the specification allows.
     - ``top/fixed_overlap``
   * - LR5
     - The packer's pop decision, and its link-reset input, steer the read address of its
       transaction store into 36 register-file macros through unbuffered nets, so the packer
       misses 450 MHz by 2,008 ps.
     - high
     - Waiting bodies are held in flops behind ``acg_flop_1r1w`` and read at a registered head
       pointer, so a pop moves only the pointer. The packer registers the link reset and keeps
       its ready outputs low in the raw pulse.
     - ``make synth-units`` (acg_txp); ``txprxu/link_reset_mid``, ``txprxu/random_paced`` with
       the store's cover points; ``top/reset``, ``top/reset_alone_a``
   * - LR6
     - A completing response of the completer compares its epoch with the current one in the
       same cycle as the completion select, so the path from the epoch input into the select
       (fan-out 33) misses 450 MHz by 86 ps.
     - medium
     - Each issued-request entry has a stale flag, set when the epoch moves, so the completion
       stage reads only registers and ``i_rsp_ready``.
     - ``make synth-units UNITS=acg_ibc``; ``ibc/epoch_reset``, ``top/peer_reset_init_loss``,
       ``top/reset_alone_b``
   * - LR7
     - A piece that is done at allocation passes the per-ID list lookup and the four-port write
       decode of the ready queue in one cycle, so the reorder unit misses 450 MHz by 15 ps.
     - medium
     - The done piece enters the ready queue a cycle after allocation, and the queue is split
       into four lanes so that each entry has one write source.
     - ``make synth-units UNITS=acg_rob``; ``rob/mixed``, ``top/decerr``
   * - LR8
     - A response's claim passes the tag state lookup, the per-ID head and queued bits, the
       drain's pick and the ready queue's four-port write decode in one cycle, so the reorder
       unit misses 450 MHz by 18.9 ps (58 levels).
     - medium
     - The ready queue steers its pushes by entry offset from the write pointer, so the push
       bits meet only the final lane selects, and a bypassed entry is stored and passed over,
       so the pop no longer reaches the writes. The claim takes its R or B list from the
       intake's lookup instead of the tag table.
     - ``make synth-units UNITS=acg_rob``; ``rob/mixed``, ``rob/dr5``, ``top/latency``;
       the ready queue proof
   * - LR9
     - acg_ore offers a request to the packer from its write buffer head through allocation,
       and the packer passes it through its empty-queue bypass into the credit check, so the
       linked endpoint misses 450 MHz by 352 ps (53 levels, between units).
     - high
     - acg_ore holds the request toward the packer in a register, and allocation waits only
       while that register is full and not taken. The credit check selects between counts
       computed ahead. AR to first flit beat becomes 10 cycles, against 12.
     - ``make synth`` (no failing endpoint); ``ore/random``, ``txprxu/random_x4``,
       ``top/latency``, ``top/bandwidth``
   * - LR10
     - ``i_m_rid`` from local memory reaches the read-return buffer's beat lookup and a RAM
       write enable in its first cycle, so the completer misses 450 MHz by 264 ps from the
       port.
     - high
     - The completer registers the R channel (valid, ID, data, response, last) before the
       lookup. RREADY stays high. The response stage gets a spare word, so ``i_rsp_ready``
       from the packer loads only the output and spare words.
     - ``make synth`` (no failing endpoint); ``ibc/random_mix``, ``top/bandwidth``,
       ``top_completer/bandwidth``
   * - LR11
     - acg_ore's splitter waits for the allocation decision through its piece register, so
       the write buffer head reaches the AW front end's ``cur_r`` with 15.9 ps too little.
     - medium
     - The piece register is a skid buffer whose ready is a flop, so the splitter no longer
       sees allocation in the same cycle.
     - ``make synth`` (no failing endpoint); ``ore/random``, ``top/random``

Review of the epoch, credit and repeat rules
--------------------------------------------

The rules that changed with the repairs of this revision (response-data credits returned with
the response header, grants held to their pools, level repeats behind a drained transmit
pipeline, and older-epoch requests dropped from the completer at a link reset) were reviewed
from the documents alone. A second case reported against the receive path (FR5) was worked
through the RTL and found not to occur, because the link layer accepts no flit in the cycle
that takes the link down, so beat 1 of the last committed flit reaches the unpacker no later
than the link-reset cycle, where it is ignored.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - FR1
     - Software clears ``CTRL.LINK_EN`` while the link is up or initializing, lowers a grant and
       sets ``CTRL.LINK_EN`` again. A peer that is already up keeps the larger grant, and its
       next request past the smaller one is taken as a credit overflow.
     - medium
     - none in this revision; listed as a known issue in the README
     - no test
   * - FR2
     - A grant write of 0x1000 could be read as 512 (word clamped) or 1 (field clamped).
     - low
     - The register map says the field is taken after the ``PSTRB`` merge and then clamped.
     - ``csr/grant_bounds``
   * - FR3
     - An old-epoch atomic or write still in flight when the link resets must order a new
       write from its source to the same block.
     - high
     - Already so in the design: an issued write or atomic keeps its hazard entry until local
       memory answers, and the link-down table now says so.
     - ``top/peer_reset_block_order``, ``top_completer/peer_reset_block_order``
   * - FR4
     - After a link reset the requester's counts restart while old issued reads still hold
       issued-request entries, which would break strict isolation if they left their source's
       admission count.
     - medium
     - Already so in the design: they stay in the admission count until local memory completes
       them. The isolation paragraph now says so.
     - ``top/peer_reset_admit_count``, ``top_completer/peer_reset_admit_count``;
       ``ibc/epoch_issued_order``, ``ibc/epoch_issued_writes_admit``,
       ``ibc/epoch_issued_atomic_admit``, ``ibc/epoch_reset_admit_open``
   * - FR5
     - The link goes down by the replay limit between the two output beats of a committed
       flit, and a request header in beat 1 is delivered into the new session.
     - high if it occurred
     - none needed, see above
     - ``dll/rx_cut_malformed``, ``dll/rx_cut_replay`` (link down 0, 1 and 2 cycles after the
       flit's check), ``dll/rx_cut_peer_init``, ``txprxu/link_reset_beat1`` and the assertion
       ``acg_dll.a_beat1_same_session``; ``top/peer_reset_last_flit`` covers a request in the
       link-reset cycle

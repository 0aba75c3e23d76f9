Link-layer protocol
===================

The data link layer (acg_dll) delivers payload flits to the peer exactly once and in order
over a channel that can corrupt and drop flits but never reorders them. Every flit carries a
link header in slot 0 of beat 0 and a CRC in slot 7 of beat 1. Payload flits are numbered
and kept in the replay buffer until the peer acknowledges them, and a lost flit is recovered
by go-back-N replay. Control flits carry acknowledges, naks, credit returns and power fields
without a sequence number. Init flits bring the link up and let each side detect a reset of
its peer. The link power manager (acg_lpm) changes the lane width through fields of the same
header.

Header fields
-------------

The header and the CRC are rebuilt every time a flit is sent, so a replayed flit carries the
current acknowledge, nak count, credit returns and power fields.

.. list-table::
   :header-rows: 1

   * - field
     - payload flit
     - control flit
     - init flit
   * - kind
     - FLIT_PAYLOAD
     - FLIT_CONTROL
     - FLIT_INIT
   * - seq
     - sequence number of the flit
     - next fresh sequence number, ignored by the receiver
     - 0
   * - ack
     - expected sequence number minus 1
     - as payload
     - 0, ignored
   * - nak
     - nak count
     - as payload
     - 0, ignored
   * - credit
     - cumulative credit returns since link up
     - as payload
     - credit grants
   * - epoch
     - own epoch
     - own epoch
     - own epoch, 0 while unknown
   * - peer_epoch
     - epoch recorded for the peer
     - as payload
     - as payload, 0 if none
   * - pm
     - power fields
     - power fields
     - lane state
   * - node
     - own node ID
     - own node ID
     - own node ID

Sequence numbers and acknowledges
---------------------------------

Sequence numbers are 12 bits wide and wrap. The transmitter and the receiver both start at 0
when the link comes up, so the ack field reads 0xFFF until the first flit is committed. The
replay buffer holds at most 144 flits, which is below half the sequence space, so a received
sequence number always classifies without ambiguity.

A flit with a bad CRC or an uncorrectable-FEC flag is discarded whole, and nothing in its
header is used. A good flit of the current epochs is handled in this order: acknowledge, nak
count, credit returns, power fields, then the payload. The header is taken from every good
flit, including one whose payload is then dropped, because the channel keeps order and every
header carries current values. Let d be the flit's sequence number minus the expected one,
modulo 4096.

.. list-table::
   :header-rows: 1

   * - d
     - meaning
     - action
   * - 0
     - next flit
     - commit, advance the expected number, owe an acknowledge, clear the outstanding nak
   * - 2048 to 4095
     - replay duplicate
     - drop, owe an acknowledge (the duplicate shows that an acknowledge was lost)
   * - 1 to 2047
     - a flit was lost
     - drop, send a nak unless one is outstanding

An acknowledge value a frees every flit up to and including a. An owed acknowledge goes out
on the next payload or control flit. If no payload flit is sent within ACK_DELAY cycles, a
control flit carries it.

Naks and replay
---------------

The nak count is two bits wide. The receiver increments it to request a replay and keeps
one nak outstanding until a flit is committed. If no flit is committed within the nak repeat
time, the count is incremented again. The transmitter starts exactly one replay for each
change of the count that it sees, whatever the size of the change, after it has taken the
acknowledge of the same flit.

A replay resends, oldest first, every flit from the one after the acknowledged number up to
the newest flit sent. It is also started when the oldest unacknowledged flit has waited for
the replay timeout. A nak or timeout during a replay restarts it from the oldest
unacknowledged flit at the next flit boundary. Fresh flits wait while a replay runs, and a
full replay buffer stops them too. After REPLAY_LIMIT replays in a row without an
acknowledge that frees a flit, the next nak or timeout takes the link down instead of starting
a replay.

The replay buffer is indexed by its own read and write pointers, which wrap at 144 flits,
and never by the sequence number. Its address, enable and write data come from registers, so
a fresh flit is written one cycle after it enters the header stage. Replay words are read
ahead into the buffer output and a one-word skid register, two cycles before they can enter
that stage, so a replay still sends one beat per cycle and waits without a read while the
output is stalled. A restart drops the words read ahead. Payload flits, fresh or replayed,
are not sent while the power manager holds payload.

.. list-table::
   :header-rows: 1

   * - timer
     - length
     - runs while
   * - acknowledge delay
     - ACK_DELAY cycles. On an idle link at x4 the first beat of the control flit leaves
       ACK_DELAY + 3 cycles after the first beat of the committed flit reaches the unpacker
     - an acknowledge or credit return is owed and no payload flit is sent
   * - nak repeat
     - REPLAY_TIMEOUT cycles at x4, twice that at x2, four times at x1
     - a nak is outstanding and the lanes are up
   * - replay timeout
     - as nak repeat
     - a flit is unacknowledged, no replay runs and the lanes are up
   * - level repeat
     - CTRL_INTERVAL + 1 cycles from the start of the last flit, and never before that flit has
       been taken whole by the PCS. At x4 with the PCS taking a beat in every cycle a flit is
       taken whole 5 cycles after it starts, so repeats are CTRL_INTERVAL + 1 cycles apart
       (65 for 64), and 5 cycles apart for values below 4
     - a nak is outstanding or a width change is open
   * - quiet time
     - REPLAY_TIMEOUT cycles
     - after reset, before the first received flit is used

REPLAY_TIMEOUT must exceed the acknowledge round trip at x4.

Credit returns
--------------

Every payload and control flit carries the cumulative credit returns of each channel since
the link came up. The transmitter adds the difference to the last value it saw, modulo 4096,
to its available credit. A transaction takes its credits once, when it is first sent, and
replays take none.

A credit return is owed until a payload flit has carried it. When a return is still owed
ACK_DELAY cycles after it arose and no payload flit is ready, the link layer sends a payload
flit whose slots are all empty, the only payload flit without a transaction slot. It is
acknowledged and replayed like any other payload flit. A control flit also carries the
returns, but it is not acknowledged, so a lost one would leave a waiting peer without
credit for good on a quiet link.

Initialization and epochs
-------------------------

Each side keeps an 8-bit epoch of its own and the epoch it recorded for its peer. Epoch 0
means unknown, and incrementing skips 0. Nothing of the epochs survives a reset.

After reset a side sends init flits with epoch 0 but ignores every received flit for the
quiet time, so that no flit sent before the reset, and no answer to one, can reach its
initialization. While its own epoch is unknown, the first good
flit from the peer sets it to the peer_epoch field plus one, or to 1 if that field is 0. A
side in initialization starts an init flit every CTRL_INTERVAL + 2 cycles (10 cycles for the
value 8, 66 for 64, 202 for 200) while the PCS takes a beat in every cycle. It records the
epoch and credit grants of every good init flit with a nonzero epoch, and comes up on the
first good flit of any kind whose epoch is the one recorded and whose peer_epoch is its own.
A payload or control flit that brings a side up is then handled as a flit of the new link.

A side that is up answers every init flit of the recorded epoch with one control flit and
changes nothing else. On an idle link at x4 the first beat of the answer leaves 7 cycles after
the last beat of the init flit arrives. The answer has no timer, because the peer repeats its
init flits until it is up, so a lost answer is replaced by the answer to the next one. An init
flit with any other epoch, 0 included, means that the peer was reset or took the link down. The
side then takes the link down itself.

While a side is up, a good flit of unknown kind, or a payload or control flit whose epochs are
not those of the session, is dropped and logged as malformed, and the link stays up. A
malformed transaction stream found by the unpacker takes the link down.

When a side takes the link down, on a peer reset, by the replay limit, for a malformed
transaction stream or for a credit overflow, it increments its own epoch, keeps the recorded
peer epoch and returns to initialization. A payload flit that is half sent at that moment has
lost the rest of its packer beats, so it is completed with the CRC inverted and the peer counts
it as a CRC error. Link-dependent state is dropped as follows:

.. list-table::
   :header-rows: 1

   * - state
     - on link down
   * - sequence numbers, acknowledge, nak count
     - set to their link-up values when the link comes up
   * - replay buffer
     - emptied
   * - credit counters
     - reset to the peer's new grants
   * - outstanding tags to the peer
     - answered with SLVERR
   * - requests and responses queued for transmission
     - flushed
   * - inbound requests queued in the completer, not yet issued to local memory
     - dropped whatever their admission limit or address hazard, never executed, answered
       or credited
   * - inbound requests issued to local memory under an older epoch
     - completed at local memory, with their responses discarded. Until then they stay in
       their source's admission count, and an issued write or atomic keeps its block in the
       hazard table, so new requests to that block wait for it as for any earlier write
   * - write-data granules of the older epoch
     - released as their data is read out, without a credit return

The packer registers the link reset pulse and flushes its queues and open beat one cycle after
it. Link up falls with the pulse, so no transaction starts in either cycle. The packer offers no
beat in the later cycle, and its ready outputs are low in both, so it accepts nothing that the
flush would drop.

On the receive side, a committed flit reaches the unpacker as beat 0 in the cycle after its
check and beat 1 in the cycle after that. No flit is committed in the cycle that takes the link
down, so beat 1 of the last committed flit arrives no later than the link-reset cycle. The
unpacker drops a beat that arrives in that cycle and abandons any transaction left open. A
request or response header in beat 1 of that flit is therefore never delivered to the completer
or the reorder unit, and the first beat taken after the link reset is beat 0 of a flit of the
new link.

A side sends no init flit while its completer still holds header entries or write-data
granules for requests of an older epoch, so the grants it advertises are free. N requests
queued at the link reset are dropped within 2N + 16 cycles of it, unless local memory holds
back the address or data of a write issued before it. The granules of issued writes are freed
as local memory takes their data. Issued reads and atomics hold neither, so a local memory
that is slow to answer them does not delay the init flits. A new request that finds every
issued-request entry or atomic slot still taken by them waits until one is freed.

Width selection
---------------

The power manager (acg_lpm) chooses the width that its side advertises. A width forced by
software (``PM_CTRL.FORCE`` with ``PM_CTRL.FORCE_WIDTH`` 1 to 3) takes precedence, then a
transmit backlog, then the traffic history. With ``PM_CTRL.PREDICT`` clear and no width forced,
a side starts no change of its own, but it still follows every change that its peer starts.

The history is kept in windows of ``PM_WINDOW`` cycles. A window counts the beats transmitted
(every flit kind) and the beats received, each direction on its own, and is classed by the
busier of the two.

.. list-table::
   :header-rows: 1

   * - class
     - beats in the busier direction
   * - busy
     - more than ``PM_THRESHOLD.UPPER``
   * - quiet
     - fewer than ``PM_THRESHOLD.LOWER``
   * - medium
     - otherwise

The classes of the last eight windows are kept, and the history votes at the end of every
window. The first line that holds gives the width.

.. list-table::
   :header-rows: 1

   * - history
     - width
   * - at least 2 busy windows
     - x4
   * - at least 4 medium windows
     - x2
   * - at least 4 quiet windows
     - x1
   * - otherwise
     - no choice

Beats are counted, not payload slots. A lightly loaded link sends partly filled payload flits
and control flits, so the beat count runs well above what the payload alone would fill. At 5%
of the x4 payload capacity in both directions, the busier direction carries about 180 beats
per 1,024 cycles at x2 and x1, which the default thresholds class as quiet.

A vote stands until the next window ends. Its width is asked for only once ``PM_DWELL`` cycles
have passed at the current width, so a vote taken earlier is acted on when the dwell time has
passed. Every lane change, and the bring-up, empties the history and starts a new window, so
that a width is judged on traffic seen at that width. Leaving idle is not a lane change.

The backlog is a run of cycles in which the packer holds a transaction waiting behind the one
it is packing. A run longer than ``PM_BACKLOG`` cycles asks for x4 at once, without the
history and without the dwell time, because a collective must not wait for eight windows. A
forced width does not wait for the dwell time either.

Transactions that wait while payload is held for a lane change or for idle are not a backlog.
They are still queued when payload resumes, and at x1 they can take longer than
``PM_BACKLOG`` cycles to drain, which would undo the downshift. A run therefore starts only
after as many cycles with the lanes up as there were cycles in which payload was held with a
transaction waiting. A backlog that outlasts this drain time still asks for x4.

Width handshake
---------------

Payload and control flits carry these power fields:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - pm.target
     - advertised width, equal to the current width when no change is in progress
   * - pm.agree
     - the peer's target equals this side's target, and differs from the current width
   * - pm.quiesced
     - payload is held and no payload flit is open
   * - pm.mask
     - mask of the target once quiesced, otherwise the current mask
   * - pm.id
     - completed lane changes modulo 4, for tracing only

A side that is up and at rest starts a change by advertising its chosen width as its target.
A side at rest whose peer advertises a target other than the current width takes that target,
unless its own choice is wider, in which case it advertises its own. A side that has
advertised a target takes the peer's only if it is wider. A collision of two targets therefore
ends at the wider one.

A side whose target differs from the current width and equals the peer's target holds payload
from the next flit boundary. When no payload flit is open it sets pm.quiesced and moves pm.mask
to the target's mask. It raises its lane request with that mask only after a flit carrying
these fields has been taken whole by the PCS, so that the fields are on their way before
training can stop the transmitter. The responder therefore agrees and quiesces as soon as it
has taken the initiator's target, and the initiator quiesces when the responder's target
arrives.

The target is fixed from the request until the acknowledge, and a request is never withdrawn.
While a change is open, control flits repeat the power fields at the level repeat interval, so
a lost advertisement or agreement is sent again. Because a repeat waits until the flit before
it has been taken whole, the transmit pipeline empties between repeats at every
``CTRL_INTERVAL``, and the lane request can follow the flit that carried the quiesced fields.
Acknowledges owed for payload that the peer sends before it quiesces also go out as control
flits, and with ``ACK_DELAY`` at 0 they can keep the pipeline busy, so the request then comes
after the last of them. A side takes the new width at the rising acknowledge, resumes payload
and lowers its request, and it raises no new request before the acknowledge has fallen.
Sequence numbers, the replay buffer and credits are untouched.

The replay timeout and the nak repeat scale with pm.mask, and both timers stop from the hold
of payload until the new width is taken. A change takes about two channel delays and a few
flit times on top of the PCS training time. With a 100-cycle channel and 1,000 cycles of
training, the power manager's unit tests measure 1,245 cycles on a quiet link
(``lpm/force_quiet``) and 1,253 cycles with full traffic in both directions (``lpm/force_full``).
The longest change in any of its tests takes 1,281 cycles (``lpm/predict_backlog``).

Idle
----

Idle belongs to one side. A side enters idle when ``PM_CTRL.IDLE`` is set and all of the
following hold: it is up and at rest at x1, its own choice is x1 or none, the peer advertises
no change, ``PM_IDLE`` windows in a row have carried no beat in either direction, and the link
layer has nothing to send, nothing unacknowledged, no acknowledge, nak or credit return owed
and no backlog. It requests mask 0000. The transmit half of lane 0 then sleeps, and the receive
half stays on. Idle does not change the power fields, so entering it sends no flit. The link
layer reports that it has nothing to send from a register, one cycle late. Work that arrives in
that cycle can meet an idle request, and the side then leaves idle as soon as the acknowledge
has come, with nothing lost.

A side leaves idle by requesting 0001 and waiting for the acknowledge before it sends anything.
It leaves as soon as the link layer has something to send (a payload beat, an acknowledge, nak
or credit return owed, or a changed power field), the link goes down, a beat is received, the
packer holds a transaction, ``PM_CTRL.IDLE`` is cleared or its own choice is wider than x1. A
peer's advertisement arrives on a flit, so it wakes the side as well. Payload waits in the link
layer until the acknowledge. The PCS keeps a transmit half in low-power idle only while its
side presents mask 0000, so a side that is reset while idle can send again.

Reset during a width change
---------------------------

A lane request is never withdrawn, so a side keeps a pending request through link down and
initialization. An advertised target without a request is dropped when the link goes down.
Init flits carry the lane state in pm.mask and pm.quiesced: the mask of a pending request
with pm.quiesced set, otherwise the current mask, and 0000 if the sender was reset and has no
acknowledged mask yet. A side that was reset does not know the lane width. On the first init
flit it requests the peer's mask, or 1111 if the peer does not know either, and it holds
payload until the acknowledge. The PCS acknowledges a request for the mask the lanes already
have without the peer. A reset in the middle of a change therefore ends with both sides
requesting the pending mask and completing the joint handshake, and payload is sent only when
the link is up and the side's lanes are acknowledged.

Lanes after reset
-----------------

Init flits are offered as soon as ``CTRL.LINK_EN`` is set. Untrained lanes accept no beat and
would never carry the peer's init flit, so a side that has had an init flit waiting for 1,024
cycles, with no beat accepted since reset, requests 1111 without the peer's mask. This is the
path at power-on, where the PCS trains untrained lanes for each side alone. If the lanes were
trained after all, for example because the PCS was slow to wake the transmit half, and 1111 is
not their width, the pending request is the side's advertised target once the link is up, and
the peer joins it like any other change.

Model checking
--------------

Two Murphi models check the protocol before its RTL, and ``make model`` runs them with rumur.
The message model (dv/model/acg_link_msg.m) has two sides, a lossy FIFO channel in each
direction that can also duplicate init flits, resets, and a PCS that acknowledges lane
requests as described above. A message that a state does not expect is an error. The
pipeline model (dv/model/acg_link_pipe.m) steps the transmit stages (replay read, header
stamp, two CRC stages, output register), the replay buffer with its pointers and the receive
stages (beat hold, two CRC stages, commit) one clock at a time, with the packer, the PCS
ready, channel errors, acknowledges, naks and timeouts as free inputs.

.. list-table::
   :header-rows: 1

   * - run
     - sizes
     - checks
     - states
     - time
   * - msg_handshake
     - epochs 0 to 2, two resets, widths x1, x2, x4 and idle, channel of 2 flits, no payload
     - init, epochs, peer reset, quiet time, width and idle handshake, reset during a width
       change, liveness (the link can always return to rest at a common width)
     - 1,005,057
     - 27 s
   * - msg_replay
     - 3-bit sequence, replay buffer of 3 flits, 2-bit nak count, grant of 1 credit, replay
       limit 2, channel of 2 flits, one reset, payload both ways, depth 14
     - exactly-once in-order delivery with wraparound, replay data, buffer ownership,
       credit bounds and balance, old epochs never accepted, deadlock
     - about 7.3 million
     - 26 s
   * - pipe
     - 3-bit sequence, replay buffer of 3 flits
     - buffer ownership, replayed data, delivery order, one RAM access per cycle, liveness
     - 1,861,006
     - 111 s

Times are for eight threads on a shared machine. The depth bound of msg_replay is applied per
thread, so its state count varies by about one percent between runs.

The models leave out the following. Both models start with trained lanes, so the bring-up of
untrained lanes after power-on is not modeled. The message model runs payload and the width handshake
in separate runs, because together they exceed five minutes, and its payload run is bounded
in depth, so liveness of replay is checked only by the pipeline model and deadlock by the
bounded run. Timers are abstract: a timer that must exceed the round trip expires only with
nothing in flight. The quiet time is modeled as lasting until every flit that was in flight
at the reset, and every answer to one, has arrived or been lost. Credits are one channel with
a grant of 1. The pipeline model has one direction and a reverse path that delivers the
receiver's current acknowledge and nak count at any time. The CRC and FEC are a bad-flit flag.

Findings
--------

The models found two faults in the rules as first written, and each is a directed test.

1. Reset without a quiet time. Side A is reset, and B sees the peer reset and answers with
   init flits of its new epoch, which the channel duplicates. A takes the new epoch plus one
   and sends an init flit with it, then is reset again while that flit is in the channel.
   The restarted A takes a duplicate of B's init flit and picks the same epoch again. B comes
   up on the stale init flit of the previous A, and the two incarnations of A cannot be told
   apart. In a longer trace a side receives an acknowledge for a flit that it never sent,
   which would free a real flit without delivery. The quiet time after reset removes every
   flit that could carry stale epochs. Setting QUIET_TIME to 0 in the message model
   reproduces this trace.
2. Lost credit return on a quiet link. The receiver releases a granule and returns the
   credit on a control flit, which is lost. The transmitter waits for credit, and neither
   side has anything else to send. Credit returns therefore ride on payload flits, an empty
   one if needed, so a loss is repaired by replay.

Decisions taken while writing the models:

- A side that comes up on a payload or control flit handles that flit at once.
- A side that is up answers a repeated init flit with a control flit, because the peer may
  still be waiting for its own epoch to be echoed.
- A nak change that arrives when every flit has been acknowledged starts no replay.
- A replay keeps running over entries freed by an acknowledge in the meantime. They are not
  rewritten before the replay ends, because fresh flits wait.
- The PCS leaves low-power idle of a transmit half when its side is reset.

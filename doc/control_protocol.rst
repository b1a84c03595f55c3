================================
Pukaki-FIC control protocol
================================

pk_ctl runs two handshakes with each peer device: the guaranteed-flow setup,
which reserves a buffer minimum at the source and rate at the destination all
or nothing, and Sync, which brings a pair of devices into a common session
after either of them is reset. Both run over control messages that can be
lost, delayed, duplicated (by retries) and reordered (by a change of the
link set). The rules below are what pk_ctl must implement. Each was checked
with the rumur models in ``dv/model``, and section 5 lists what the models
cover.

1. Control messages
===================

A control message is 8 bytes, and a control cell carries up to five of them.
The following table gives the fields that the two handshakes use.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Byte
     - Field
     - Use in the handshakes
   * - 0
     - type
     - 3 Setup, 4 Accept, 5 Refuse, 6 Release, 7 Release ack, 8 Sync request,
       9 Sync ack (1, 2, 10 and 11 are flow status, credit, credit return and
       credit settle)
   * - 1
     - egress port, epoch
     - Setup: port of the reserved flow in bits [4:0]. Echoed in every
       answer. Credit, credit return and credit settle (types 2, 10, 11):
       the epoch of section 3.4 in bits [6:5], bit 7 zero.
   * - 2
     - class, ON
     - Setup: class in bits [2:0]. Echoed in every answer.
   * - 3
     - tag
     - Setup handshake: flow tag chosen by the source. Sync: retry count of
       the request, echoed by the ack. Credit and credit settle (types 2,
       11): low bits of the credit count (interface specification,
       section 6).
   * - 4..7
     - argument
     - Setup: rate and buffer minimum. Sync ack: bits [1:0] hold the epoch
       that the requester stamps on its cells (the answerer's new receive
       epoch for it), bits [3:2] the answerer's new transmit epoch (the epoch
       that the requester accepts). Sync request and Sync ack: bit 4 is the
       sender's clean flag (section 3.6). Zero in every other handshake
       message.

A destination identifies a guaranteed flow by (source device, tag). Port and
class identify the VOQ and are not used for matching.

A message that the receiving state does not expect is dropped and counted as
a protocol error (``CTL_PROTOCOL_ERROR``). The tables in sections 2 and 3 mark
these cases, and with the timer rules of section 4 they cannot occur. Control
traffic from a peer whose ``PEER_ENABLE`` bit is clear, or that is not
synchronized, is dropped without being counted, Sync messages included. Checks
that do not depend on the peer's state are counted whatever the peer: a control
cell whose destination is not the own ``DEV_ID`` or whose source device or
message count is out of range counts once, and so does a message of unknown type
or a Sync message that names the own id as its source.

After a core reset ``DEV_ID`` is 0 until software writes it, and a peer keeps
sending in its old session until the Sync request reaches it. Its control cells
to the old id are therefore counted until ``DEV_ID`` is written. Every test
requires the counter to stay at zero, apart from counts taken between a core
reset and the write of ``DEV_ID``.

2. Guaranteed-flow setup
========================

2.1 Operation
-------------

Software asks the source for a reserved flow (VOQ, rate, buffer minimum). The
source reserves the buffer minimum in pk_ing_rx, takes a free tag and sends
Setup, or refuses at once when the minimum does not fit or no tag is free. It
resends Setup at the setup retry interval until an answer arrives or the
setup timeout expires. The destination reserves the rate and a token bucket
if the port's unreserved rate allows, and answers Accept, or answers Refuse
and holds nothing. On Accept the VOQ becomes a reserved flow.

Every tag that the source closes is released. On Refuse, on the setup
timeout and on a teardown by software, the source frees its buffer minimum at
once and sends Release, and it resends Release at the release retry interval
until the Release ack arrives. The destination frees the rate of a held tag,
and answers every Release with a Release ack. Every Release leaves a
tombstone for that (source, tag), held or not, so that a Setup that arrives
late, after its own Release, is refused. After the Release ack the tag stays
in quarantine before the source may use it again.

2.2 Source
----------

The source keeps one entry per tag in the states given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - State
     - Buffer minimum
     - Meaning
   * - FREE
     - no
     - tag unused, may be taken for a new request
   * - WAIT
     - held
     - Setup sent, no answer yet
   * - ACTIVE
     - held
     - reserved flow
   * - RELEASING
     - no
     - Release sent, no Release ack yet
   * - QUIET
     - no
     - quarantine after the Release ack

The following table gives the action of the source on each event.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Event
     - WAIT
     - ACTIVE
     - RELEASING
     - QUIET
   * - Accept
     - ACTIVE
     - ignore (duplicate)
     - ignore (the Release frees it)
     - ignore
   * - Refuse
     - free minimum, send Release, RELEASING
     - ignore (answer to a stale copy)
     - ignore
     - ignore
   * - Release ack
     - protocol error
     - protocol error
     - QUIET, start quarantine
     - ignore (duplicate)
   * - retry timer
     - resend Setup
     -
     - resend Release
     -
   * - setup timeout
     - free minimum, send Release, RELEASING
     -
     -
     -
   * - teardown
     -
     - free minimum, send Release, RELEASING
     -
     -
   * - quarantine end
     -
     -
     -
     - FREE

Any answer for a FREE tag is a protocol error.

2.3 Destination
---------------

The destination keeps an entry per (source, tag) that is HELD (rate
reserved) or a tombstone. A pair without an entry is free. The following
table gives its action on each message.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Message
     - free
     - HELD
     - tombstone
   * - Setup
     - if the rate fits, reserve it, HELD, Accept. Otherwise Refuse and
       create no entry.
     - Accept again
     - Refuse
   * - Release
     - tombstone, Release ack
     - free the rate, tombstone, Release ack
     - restart the tombstone, Release ack

A tombstone expires at the guard time after the last Release that reached it.
When the table has no room for a new tombstone, the Release is dropped
without an ack. The source keeps resending it, so nothing is lost. A HELD
entry turns into its tombstone in place.

3. Peer sync
============

3.1 Operation
-------------

Each device keeps, per peer, a link state, a guard timer, a transmit epoch
(stamped on its data cells to the peer) and a receive epoch (required on the
peer's data cells). Both epochs of a pair are set by the device that answers
the Sync that starts the session.

A device leaving core reset holds off toward every peer for twice the guard
time, and a peer that software enables later starts the same way. During the
hold-off the device sends nothing to the peer and drops everything the peer
sends. It then sends a Sync request with tag 0 and resends it at the
sync retry interval, counting the tag up on each retry and saturating at 255,
until a Sync ack arrives. It sends no data, credit or flow status to the peer
before the ack.

A synchronized device that receives a request outside its guard time treats
the sender as reset. This is a full sync, in which the answerer:

- drops the sender's reorder contexts and their buffered cells (counted),
  and either restarts them or keeps their packet indexes as section 3.6
  gives,
- clears the sender's active-source bits and its setup entries at this
  destination (held flows and tombstones),
- frees the buffer minimum of every setup entry of its own toward the sender
  in WAIT or ACTIVE, moves it to RELEASING and tells software, so that a
  Setup still in flight is released or refused at the sender,
- restarts its own sequence numbers toward the sender, and its packet
  indexes toward it when the request carries the clean flag,
- writes off the credit balance of its VOQs toward the sender without a
  message, flushes those VOQs and sends their flow status again (interface
  specification, section 6.4),
- advances both epochs by one,
- answers with both epochs and the request's tag, and starts its guard time.

The requester takes the ack, stamps the epoch in bits [1:0], accepts the
epoch in bits [3:2], starts its sequence numbers toward the answerer from
zero, restarts or keeps its packet indexes and reorder contexts by the ack's
clean flag (section 3.6), and starts its own guard time. The answerer sends
data to the requester only against credit that the requester issued after it
took the ack.

A request that arrives within the guard time is a late retry. It is answered
with the current epochs and the request's tag, resets nothing, and restarts
the guard time. The hold-off, not the tag, keeps the first request of a new
boot out of the peer's guard time, because a per-boot tag would need a value
that survives the core reset.

3.2 States
----------

The following table gives the per-peer states.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - State
     - Meaning
   * - HOLD
     - for twice the guard time after core reset, an enable or a peer-loss
       declaration. After core reset the traffic state toward the peer is at
       its reset value, and after a declaration too, apart from the packet
       indexes (section 3.6). The epochs are 0 after core reset and enable, and those of the session
       that ended after a declaration.
   * - REQUEST
     - Sync request sent, waiting for the ack
   * - SYNCED
     - in a session. The guard timer runs after each sync and late retry.

3.3 Actions
-----------

The following table gives the action of a device on each message from the
peer. Crossed requests, when both devices are in REQUEST, are resolved by
device id: the device with the lower id answers with a full sync (its epochs
advance by one from their current values, which are 0 after core reset) and
the other drops the request.

.. list-table::
   :header-rows: 1
   :widths: 16 20 24 40

   * - Message
     - HOLD
     - REQUEST
     - SYNCED
   * - Sync request
     - drop
     - lower id: full sync, SYNCED. Higher id: drop.
     - within the guard time: ack with the current epochs, restart the guard
       time. Otherwise full sync.
   * - Sync ack
     - drop (answer to the previous boot)
     - tag above the own count: protocol error. Otherwise take the epochs,
       SYNCED, start the guard time.
     - drop (duplicate). Epochs other than the current ones are a protocol
       error.
   * - any other control message
     - drop
     - drop
     - normal processing
   * - data cell
     - drop, count as unsynchronized source
     - drop, count as unsynchronized source
     - epoch other than the receive epoch: drop, count as stale epoch.
       Otherwise to the reorder engine.

A cell that a peer sent before it was reset is accepted until this device
learns of the reset through its Sync request, because this device is still in
the old session until then. It is never accepted after the full sync.

3.4 Epoch of credit messages
----------------------------

After a full sync both devices count the credits of every VOQ of the pair from
zero again (interface specification, section 6.1). A credit, credit return or
credit settle of the old session can still be in flight: the answerer sent it
before the Sync request reached it, and it can overtake the ack on another link.
Read against the new counts, an old credit with a high count would be taken as many
credits, and an old return or settle would retire credit of the new session.

pk_ctl therefore writes the pair's transmit epoch toward the peer into byte 1
bits [6:5] of every credit (type 2), credit return (type 10) and credit settle
(type 11) as the message enters pk_ctl, with bit 7 zero. pk_voq and pk_egr_sched
leave bits [7:5] zero and never read them. A received message of these types whose
bits [7:5] differ from {0, receive epoch of its sender} is dropped and counted as a
protocol error. The count field of credits and settles (byte 2 bits [7:4] and byte
3) is not checked, and pk_ctl routes credit settles to pk_egr_sched like credit
returns. Every full sync advances both epochs, and the guard time exceeds twice
the largest control-cell delay, so an old message can never meet its epoch again.
The own device has epoch 0 both ways. The count rule of pk_voq and this check must be in place
together, because either alone lets an old credit count.

3.5 Peer loss
-------------

A device holds charges for the credit it has issued to each peer until the peer
spends, returns or settles it. A peer with no link can do none of these, so its
charges would keep the pause limits of this device's ports filled. A synchronized
peer to which no link has been usable for the loss time is therefore declared
lost. The loss timer of a peer counts ticks of ``PEER_LOSS_TICK`` cycles while no
link to the peer is usable and restarts at zero whenever one is, and the peer is
declared lost when it reaches eight ticks, so after 7 to 8 ticks without a link
(896 to 1,024 cycles at reset). The own device, and a peer that is not
synchronized or not enabled, is never declared lost. Toward a declared peer the
device then does what a core reset of its own would do, apart from the packet
indexes, and nothing more:

- it gives the peer-reset pulse of a full sync, so the peer's reorder contexts are
  dropped (counted), its charges, active-source bits and rate reservations are
  written off, and the balances of the own VOQs toward it are cleared without a
  credit return. The pulse keeps the packet indexes (section 3.6), so each
  reorder context of the peer counts its open packet and the next session counts
  the packets that the outage lost,
- it closes the setup entries toward the peer as a full sync does,
- it moves the peer to HOLD, keeping both epochs of the session that ended, and
  requests Sync after the hold-off, as after a core reset.

Packets queued toward the lost peer belong to the old session. pk_voq renews the
VOQs of that device on the peer-reset pulse and flushes the packets they hold,
counted as flushed.

Declarations that fall in one cycle wait in a pending bit per peer, and the
peer-reset pulses leave one per cycle in device order, after any pulse of a full
sync in the same cycle. Every receiver of the pulse keeps its own set of devices
to reset, so one pulse per cycle is accepted. A declared peer stays in HOLD until
its pulse has left. A pulse also waits until every message of the peer that the
device took before the declaration has reached pk_egr_sched and the setup
destination, because those units count everything that reaches them after a
pulse as the peer's next session (pk_ctl document, section 5.3). Such messages
wait at most for the walk that pk_egr_sched is running, which adds a few cycles
per peer to the bound below. With an idle accounting pipeline the charges of a
peer are therefore written off within

  8 x ``PEER_LOSS_TICK`` + D + k x 264 cycles

after its last link went down, where D is the device count of the build (16
reduced, 128 full) and k the number of peers declared together, because
pk_egr_sched walks the reset devices one after another, 8 cycles and 256 steps
each. At reset values one lost peer is written off within 1,304 cycles (reduced
profile) or 1,416 (full profile), and every peer at once within 5,000 (reduced,
15 peers) or 34,680 (full, 127 peers). The charges are held by design until then.

When a link returns, the existing Sync exchange restores the session. A peer
that did not declare the loss answers the request with a full sync, because its
guard time has expired, and so clears its own state toward this device. When both
declared, both request and the lower id answers. Either side may declare alone.

A full sync advances both epochs from the answerer's current ones, and a
declaration keeps them, so a device that answers never repeats the epochs of its
own session before. Only a core reset and a disable of the peer set the epochs to
0. The requester takes the answerer's epochs, and these can still repeat those of
its own session before in the following cases:

- the answerer was core reset since that session, so it advances from 0,
- the requester answered a request of the answerer with a full sync whose ack was
  lost, and then declared the answerer lost. The answerer, still in REQUEST on the
  older epochs, answers the next request from them.
- the answerer ran three full syncs with the requester whose acks were all lost,
  and the fourth wraps the 2-bit epochs back to those of the session before.

In each case the hold-off after the reset or declaration and the guard time after
each full sync keep every message of the earlier session out, as they do for every
session (section 4).

The hold-off is required. A declaration that requested at once could reach a peer
still inside its guard time, which would take the request for a late retry and
keep its old state while the declaring device cleared its own. The model finds
this case (section 6).

A peer that can reach this device while this device cannot reach it is declared
lost by this device only. Its own charges for this device's credit stay until it
can reach this device again.

3.6 Packet indexes across sessions
----------------------------------

The packet index of a reorder context (interface specification, section 5.3)
runs on across sessions. The first packet header of a context in a new session
then tells the destination how many packets of the ended session it did not
receive, and it counts them as lost (interface specification, section 7.1). This
holds only while the source's index and the destination's expected index belong
together, which a core reset of either device ends.

Each device therefore keeps a used flag per peer. The flag is set once the packet
indexes toward the peer or the reorder contexts from it may have left their reset
value, and the device sends its inverse, the clean flag, in bit 4 of the argument
of every Sync request and Sync ack. The ack carries the flag as it stands after the
answerer's own decision, so a full sync that restarts sends it set. Every peer
reset is one of two kinds:

- restart: the packet indexes toward the peer start again at 0, and the reorder
  contexts from it start afresh without counting the packet each leaves open,
- continue: the packet indexes run on, and each reorder context counts its open
  packet in ``REO_LOSS_DROP`` of its class and waits for the next packet header
  with its expected index kept.

The following table gives the events that change the flag and the kind of each
peer reset.

.. list-table::
   :header-rows: 1
   :widths: 40 14 46

   * - Event
     - Used flag
     - Packet indexes and reorder contexts
   * - core reset
     - cleared
     - reset value
   * - a credit or any other message but Sync taken from the synchronized
       peer, or a credit sent to it
     - set
     - unchanged
   * - full sync on a request, or taken ack, whose clean flag is set
     - cleared
     - restart
   * - full sync on a request, or taken ack, whose clean flag is clear
     - kept
     - continue
   * - peer-loss declaration
     - kept
     - continue
   * - late retry, disable and enable of the peer
     - kept
     - unchanged, no peer reset

The clean flag states that the sender's own state toward the peer is at its reset
value, so it is true whenever it is sent, also in a late retry and in a second full
sync after a lost ack. Between a full sync and the requester's taking of the ack
neither device takes a message other than Sync from the other, because the
requester sends only Sync and drops the flow status that the answerer sends again,
and no credit of the new session exists yet. A device that hears the flag set
restarts its own side to match. A device that hears it clear keeps its side, which
still matches the peer's, because the two sides move only together or restart
together: data needs a credit, and a credit sets the flag at the device that issues
it and at the device that takes it.

The rule relies on the epoch check of credit messages (section 3.4) and on the
guard time exceeding the delay of the credits in flight at a full sync. A credit of
an ended session that is taken in the new one would let data move the destination's
reorder context behind a clean flag. The pk_index model fails without either
(section 6).

A disable leaves the flag, the packet indexes and the reorder contexts in place and
gives no peer reset, so the Sync after the enable continues unless either device was
core reset meanwhile.

Packets that a device places in cells toward a peer between the peer's core reset
and the restart are counted nowhere. The destination drops their cells as
unsynchronized or stale, and its expected index was lost with its core reset. The
device sends such packets only against credit that it held at the peer's reset,
until it declares the peer lost or takes its request.

4. Timers
=========

All handshake timers derive from one register, the guard time. Every rule is
a lower bound, so a timer may expire late (for example on a common tick with
a small age per entry) but never early. Two fabric bounds set the guard time:
the largest delay of a control cell, and the largest time that a data cell
can spend between pk_seg and the epoch check at the receiver. The following
table gives the rules.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Timer
     - Length
     - Reason
   * - guard time
     - register, above twice the largest control-cell delay, above the
       largest data-cell lifetime and above the peer-reset walks of
       pk_egr_sched, up to 2,570 cycles for each peer reset at one time
     - late retries and crossed requests of an exchange arrive within it, a
       cell of an old session is gone before the next full sync, a
       draining setup entry keeps its flow number until the walk has
       released the peer's flows, and a flow-status ON that pk_voq resends
       after at least half of it arrives behind every older status of its
       VOQ (interface specification, section 6.2)
   * - hold-off
     - twice the guard time after core reset
     - every message of the previous boot, and every answer to it, is gone,
       and the peer's guard time has expired, so the first request is taken
       for a reset
   * - tombstone
     - guard time after the last Release
     - every Setup of the tag was sent before its first Release
   * - tag quarantine
     - twice the guard time after the Release ack
     - every message of the previous use of the tag is gone and the tombstone
       has expired
   * - loss time
     - 8 ticks of ``PEER_LOSS_TICK``, no lower bound for safety
     - the hold-off after the declaration covers every message in flight,
       so the loss time only trades short outages that keep the session
       against the time for which a lost peer's charges are held
   * - setup retry, setup timeout, release retry, sync retry
     - free
     - no safety rule depends on them. Retries must continue while the state
       lasts.

The walk of a device is eight cycles and then 256 steps, one per egress port and
class, of one to ten cycles each. It clears only the state of the device's earlier
sessions. A flow status or Setup of the new session is kept, also when it reaches
pk_egr_sched while the walk waits for the table clear after reset or before the
walk reaches its entry (pk_egr_sched document, section 7).

5. Model checking
=================

``make model`` runs the four models with rumur and fails on any error, on a
property that is not met and on a run that takes longer than five minutes.
``make -C dv/model cex`` clears each rule switch of section 6 in turn and
requires the model to fail. Time is abstract in the models. A timer may
expire at any moment after the messages that its bound covers are gone, and
ghost state marks the cells and acks of old sessions. Every message can be
lost, duplicated and reordered.

The following table gives what each model checks, at which size, and the
states that were measured on 8 threads.

.. list-table::
   :header-rows: 1
   :widths: 12 44 28 16

   * - Model
     - Checks
     - Size
     - States
   * - pk_setup
     - buffer minimum and rate counted once per held tag, no rate held for a
       tag that the source has closed, an ACTIVE flow always has its rate,
       both ends agree once quiet, no unexpected message, quiet state always
       reachable, no deadlock
     - one source and one destination, two tags, three messages in flight
       each way, buffer for two minimums, rate for one flow
     - 34,844
   * - pk_sync
     - no stale cell accepted, no current cell dropped, both synchronized
       ends in one session with equal epochs, receiver never ahead of the
       sender, a full sync never repeats an epoch of the answerer's session
       before unless the answerer was reset, no unexpected message, both
       synchronized and quiet always reachable, no deadlock
     - two devices resetting or declaring the peer lost at any time, two
       control messages in flight each way, two data cells in flight, 2-bit
       epochs, two cells per session, retry tags 0 and 1
     - 670,001
   * - pk_index
     - the pk_sync properties, and in addition: a clean flag comes only from a
       device whose traffic state toward the peer is at its reset value, and the
       destination never accepts a current cell while its expected packet index
       does not belong to the source's index
     - as pk_sync with every pk_sync rule in force, one data cell in flight and
       one per session, retry tag 0 only, credits that carry the epoch of
       section 3.4
     - 442,598
   * - pk_credit
     - the egress buffer bound of the device check (the held charge of one VOQ
       never negative) under the overdraft right, flag P and the stop and
       return rules of the pk_voq and pk_egr_sched documents; on lossless links
       with no timer, the backlog always drains
     - one VOQ and its scheduler, credit of 2 units, packets of 1 and 4, two
       packets queued; lossy links with VOQ moves, flushes, peer resets and a
       ``VOQ_ATTR`` write of the same pair; lossless links with one swap of
       credit messages
     - 5,468,694

On 8 threads pk_setup finishes in seconds and pk_sync in 76 seconds, or in up to
222 seconds on a loaded machine. pk_index took 25 and 57 seconds in two runs of
``make model`` on a loaded machine, and pk_credit 94 and 100 seconds. The peer-loss declaration of section 3.5 is modelled at any moment
in SYNCED, which covers every link history, so the link state is left out. Apart
from the kept epochs it has the effect of a core reset toward the peer. Only the
lower id keeps them in HOLD and REQUEST, because the higher id never answers
there and takes new epochs from the ack. Keeping them raises pk_sync from 569,039
to 670,001 states. pk_sync also passes with 1-bit epochs (334,601 states), so the
2-bit field has margin. The models leave out the following:

- one source and one destination in pk_setup. Other sources appear only as a
  destination that may refuse when rate is left.
- device resets in pk_setup. The full sync of section 3.1 clears the setup
  state toward a reset peer, and that step is not modelled.
- table capacity. A full tombstone table behaves as a lost Release.
- data in one direction only in pk_sync (A to B, with credits from B to A).
  Either device can be requester, answerer or the lower id, so the other
  direction differs only in the names.
- sequence numbers beyond two cells per session. The reorder window is
  reduced to accepting no cell behind the last accepted one.
- flow status, reservations, active-source bits and VOQ flush in pk_sync,
  apart from the credit balance.
- three control messages in flight in pk_sync, which did not finish within
  nine minutes.
- the epoch check at the requester of a full sync. Made there, with every
  session after a reset left unchecked, it fails in the second and third cases
  of section 3.5.
- in pk_index, the packet index itself. Ghost flags stand for its value: whether
  each side is at its reset value and whether the two belong together. The
  counting of lost packets, the wrap of the index and the open packet of a
  reorder context are left to the unit and top-level tests.
- in pk_index, a second data cell in flight, a second retry tag and a second cell
  per session. With two cells in flight and two tags the model has 4,706,773
  states, which takes longer than five minutes.
- in pk_index, control messages other than Sync and credits. Only B's credits to
  A set a used flag, at B when it sends one and at A when it takes one.
- in pk_credit, every VOQ but one. The room of the device check taken by the
  others is a constant, so the model shows the bound and the drain of one VOQ
  and not the fairness between holders.
- in pk_credit, reordering of the source's own messages. Flow status, settles and
  returns of one VOQ stay in order, so the settle that overtakes a move return
  (known issues) is outside the checked model, and so is a probe that overtakes a
  credit toward a pair that software then moves away.
- in pk_credit, reserved credits, the owed bitmap of pk_voq, the resend and walker
  timers on lossy links, and the page factor, which is 1. The charge and the
  packet costs are in units of half a credit.

6. Counterexamples
==================

Each rule below was added because a model found the failing case, or was
checked by clearing its switch. The setup cases run at the top level in the
tests ``setup_cex`` and, for RULE_RELEASE_RETRY, ``setup_lost``, each ending
with a check that the port holds no rate. The top-level tests of the Sync cases
do not exist yet, apart from ``reset_core_twice`` for RULE_HOLD_OFF and
``peer_loss_twice`` for RULE_LOSS_KEEPS_EPOCHS. The
following table gives the cases for the setup handshake.

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Failing case found
     - Rule
     - Switch
     - Top-level test needed
   * - After a setup timeout the single Release is lost, and the destination
       keeps the rate for ever.
     - Release is resent until its ack
     - RULE_RELEASE_RETRY
     - drop the first Release after a setup timeout, check the destination's
       reserved rate returns to zero
   * - A Release overtakes its Setup. The destination acknowledges the
       unknown tag, then reserves on the late Setup.
     - Release of an unknown tag leaves a tombstone
     - RULE_FREE_TOMBSTONE
     - reorder a Setup behind its Release, check Refuse and no rate held
   * - One copy of a retried Setup is refused and a later copy accepted. The
       source closes on the Refuse without Release, and the rate stays held.
     - every closed tag is released, also after Refuse
     - RULE_REFUSE_RELEASE
     - free port rate between two copies of one Setup, check no rate held
       after the Refuse
   * - A duplicate Setup arrives after the Release of a held flow and
       reserves the rate again.
     - Release of a held tag also leaves a tombstone
     - RULE_HELD_TOMBSTONE
     - deliver a Setup copy after the teardown Release, check Refuse
   * - A tombstone expires while a Setup copy is still in flight, and the
       copy reserves the rate.
     - tombstone lasts the guard time
     - RULE_TOMBSTONE_GUARD
     - delay a Setup copy by the largest control-cell delay past its
       Release, check Refuse
   * - A tag is reused while an answer of its previous use is in flight. The
       stale Accept completes the new Setup although the destination refused
       it.
     - tag quarantine of twice the guard time
     - RULE_TAG_QUARANTINE
     - rapid setup and teardown of one flow with delayed answers, check both
       reservation tables agree

The following table gives the cases for Sync. The first row is the second
reset within the guard time, which the model confirmed in both of its forms.

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Failing case found
     - Rule
     - Switch
     - Top-level test needed
   * - A device reset twice sends its new request at once. Either the
       peer's guard takes it for a late retry and resets nothing, or an ack
       to the request of the previous boot is taken. The device restarts at
       sequence 0 in a session that the peer did not restart. Credits sent
       before the reset also reach the answerer after the full sync.
     - hold-off of twice the guard time after reset
     - RULE_HOLD_OFF
     - reset one device twice within the guard time under traffic, check
       in-order delivery and that the peer cleared its reservations and
       active-source bits
   * - A device in hold-off answers a request. Two full syncs started at
       different times pass for one session.
     - a device in hold-off drops requests
     - RULE_HOLD_SILENT
     - reset the second device during the first device's hold-off
   * - Both devices reset together and request at once. Neither answers, and
       the pair never synchronizes.
     - the lower id answers while it requests
     - RULE_ANSWER_IN_REQUEST
     - reset both devices in the same cycle, check both synchronize
   * - Both devices answer each other's request. With one ack lost, A ends on
       epoch 2 and B on epoch 1.
     - the higher id drops requests while it requests
     - RULE_TIE_BREAK
     - reset both devices in the same cycle and drop one Sync ack
   * - A crossed request is still in flight when its receiver takes its ack,
       and it causes a second full sync there.
     - the guard time also starts when an ack is taken
     - RULE_GUARD_AFTER_ACK
     - reset both devices together with the lower id's request delayed
   * - The guard time ends while a retry or an ack of the exchange is in
       flight. The retry causes a second full sync, and the requester takes
       the older ack.
     - every request restarts the guard time, which exceeds twice the
       largest control-cell delay
     - RULE_GUARD_SPAN
     - peer reset with a delayed Sync ack and a retried request
   * - Retries spaced beyond the guard time cause four full syncs while one
       old cell is in flight. The 2-bit epoch wraps and the cell is accepted.
     - guard time exceeds the largest data-cell lifetime
     - RULE_GUARD_DATA
     - peer reset with Sync acks dropped repeatedly and one cell held at the
       largest skew
   * - The answerer keeps its epochs at a full sync. A cell of the old
       session is accepted after the sync.
     - every full sync advances both epochs
     - RULE_EPOCH_ADVANCE
     - peer reset under traffic with cells delayed across the sync, check the
       stale-epoch counter and the scoreboard
   * - The answerer keeps its credit at a full sync and sends a cell before
       the requester has the ack. The cell is dropped as unsynchronized.
     - a full sync returns the answerer's credit toward the requester
     - RULE_CREDIT_RETURN
     - peer reset while the answerer holds credit toward it, check no
       unsynchronized-source drop after the sync
   * - A resets and B declares A lost, and the two resync with A answering.
       A then declares B lost and requests at once. B is inside the guard
       time that it started on taking A's ack and takes the request for a
       late retry, keeping the session that A has left.
     - a peer-loss declaration enters HOLD and requests only after the
       hold-off
     - RULE_LOSS_HOLD_OFF
     - fail every link between two devices just after they synchronized,
       for longer than the loss time, check a full sync at the peer (its
       ``REO_DROP_RESET`` counts the contexts) and in-order delivery after
       the links return
   * - B resets and A answers its request, starting a session on epochs 1.
       A then declares B lost, and its epochs return to 0. A, still the lower
       id, answers the crossed request of B from 0 to 1, the epochs of its
       session before.
     - a peer-loss declaration keeps both epochs
     - RULE_LOSS_KEEPS_EPOCHS
     - ``peer_loss_twice``: fail every link of one device twice for longer
       than the loss time under traffic, check that the data cells of each
       device carry other epochs in each session than in the one before

The following table gives the cases of the packet index rule of section 3.6,
each found by pk_index with its switch cleared.

.. list-table::
   :header-rows: 1
   :widths: 30 22 18 30

   * - Failing case found
     - Rule
     - Switch
     - Top-level test
   * - A is reset and sends a clean request. B answers with a full sync but keeps
       its expected index, and A's first cell after the sync is taken against it.
     - a peer reset on a clean message restarts the indexes
     - RULE_CLEAN_RESTART
     - ``peer_reset_ctx``, for the mirror case of a destination reset: no
       ``REO_LOSS_DROP`` at the reset device after the Sync
   * - B issues a credit without setting its flag, A sends a cell on it, and B's
       next request says clean although its reorder context has moved.
     - a credit sent sets the flag
     - RULE_CREDIT_USED
     - none
   * - A takes a credit of an ended session, and B's late-retry ack says clean
       after B took A's cell sent on it.
     - credits carry the epoch (section 3.4)
     - RULE_CREDIT_EPOCH
     - none
   * - Four full syncs with lost acks wrap the epoch back onto an old credit,
       with the same result.
     - the guard time outlives the credits in flight at a full sync
     - RULE_GUARD_CREDIT
     - none

=======================
pk_ctl Control Plane
=======================

1 Function
==========

pk_ctl carries every control message of the device. It packs the messages of
pk_voq (flow status, credit returns), of pk_egr_sched (credits) and of its own
handshakes into control cells, one destination per cell, and sends each cell
to pk_ftx on a link chosen for that destination. It unpacks the control cells
that pk_frx receives and dispatches their messages at one per cycle: credits
to pk_voq, flow status and credit returns to pk_egr_sched, handshake messages
to its own state machines.

It runs the two handshakes of the control protocol document with every
enabled peer. Sync keeps, per peer, the session state, the transmit and
receive epochs, and the synced bit that gates data toward the peer. The
guaranteed-flow setup reserves a buffer minimum in pk_ing_rx at the source
and rate in pk_egr_sched at the destination, all or nothing. The message
format is that of the interface specification, section 6, and the handshake
rules are those of the control protocol document, which this unit implements
as written. Only the choices that the document leaves open are given here.

2 Ports
=======

The following table lists the ports. Channels with ``ready`` follow the
valid and ready rules, and those without are pulses taken in their cycle.
While ``i_rst_n`` is low every valid and ready output is low and
``o_peer_synced`` is zero.

==============================  ===  =====================  ==============================================
Port                            Dir  Type                   Use
==============================  ===  =====================  ==============================================
``i_cfg``                       in   ``regs_cfg_t``         ``dev_id``, ``peer_enable``, ``sync_guard``,
                                                            ``setup_timeout``, ``peer_loss_tick``
``i_cmd``                       in   ``regs_cmd_t``         ``setup_valid``, ``setup``, ``setup_port``:
                                                            software request
                                                            or teardown
``o_ctrl_valid/ready``          out  handshake              control cells to pk_ftx
``o_ctrl``                      out  ``ctrl_cell_t``        cell, destination and link
``i_ctrl_valid/ready``          in   handshake              control cells from pk_frx
``i_ctrl``                      in   ``rx_ctrl_t``          cell and receive link
``i_usable_links``              in   devices x links        links that reach each device and are up
``i_voq_msg_valid/ready``       in   handshake              flow status and credit returns from pk_voq
``o_voq_msg_valid/ready``       out  handshake              credits to pk_voq, ``peer`` the sender
``i_sched_msg_valid/ready``     in   handshake              credits from pk_egr_sched
``o_sched_msg_valid/ready``     out  handshake              flow status and credit returns to
                                                            pk_egr_sched, ``peer`` the sender
``o_buf_rsv_valid``             out  pulse                  buffer minimum request to pk_ing_rx
``i_buf_rsv_rsp_valid``         in   pulse                  its answer, at most one outstanding
``o_rate_rsv_valid``            out  pulse                  rate request to pk_egr_sched
``i_rate_rsv_rsp_valid``        in   pulse                  its answer, at most one outstanding
``o_voq_rsv_valid``             out  pulse                  mark or clear a reserved VOQ in pk_voq
``o_setup_rsp_valid``           out  pulse                  result of a flow to pk_regs
``o_peer_synced``               out  per device             peer in a session, own device always set
``o_tx_epoch``                  out  per device, 2 bits     epoch stamped on data cells to the peer
``o_rx_epoch``                  out  per device, 2 bits     epoch accepted on data cells from the peer
``o_peer_reset_valid/dev``      out  pulse, device id       restart of the traffic state toward a peer
``o_peer_reset_restart``        out  with the pulse         packet indexes restart too, section 5.2
``o_stats``                     out  ``ctl_stats_t``        event pulses, section 9
==============================  ===  =====================  ==============================================

The own device takes no part in Sync. Its bit of ``o_peer_synced`` is set
outside reset whether or not it is enabled, and its epochs are zero, so
loopback traffic runs from the start.

3 Transmit
==========

3.1 Sources and filter
----------------------

Five sources feed the transmit side: pk_voq, pk_egr_sched, the Sync
machine, the setup source and the setup destination. Messages of pk_voq and
pk_egr_sched first enter a two-entry input queue each, so that
``o_voq_msg_ready`` and ``o_sched_msg_ready`` come from flops. A round-robin
arbiter takes one message per cycle into a two-entry queue. At the queue head a
message for a device outside the build is dropped, and so is every message
other than a Sync request or ack for a peer whose ``o_peer_synced`` bit is
clear. A credit, credit return or credit settle whose epoch field is not the
current transmit epoch of its peer was made before a full sync and is dropped
too, so that no message of an ended session follows the Sync ack. The
handshake machines retry what this drops.

3.2 Coalescing
--------------

Four open cells (slots) collect messages, each for one destination. A
message joins the open slot of its destination or opens a free slot. A slot
closes when it holds five messages, eight cycles after its first message, or
when a message for a new destination finds no free slot. Full slots close
first, then expired ones, then the lowest open slot. One slot closes per
cycle into a two-entry cell queue. A destination never has two open slots,
and a message that meets its destination's slot as it closes opens a new
slot in the same cycle, so the messages to one destination leave in the order
they were taken. A slot waits at most eight cycles for more messages plus
the cycles in which the cell queue is full.

A cell has the header fields of the following table, messages from byte 16,
zero in unused message slots, and zero CRC bytes.

=================  =========================================================
Field              Value
=================  =========================================================
type               ``CELL_CTRL``
words              4
source device      ``cfg.dev_id``
destination        destination of the slot
payload bytes      message count, 1 to 5
other fields       zero
=================  =========================================================

3.3 Link choice
---------------

A cell for the own device goes to ``LOOPBACK_LINK``. Any other cell goes on
the first usable link at or after link *d* mod ``LINKS``, wrapping, where
*d* is the destination. One destination therefore keeps its link while its
usable set is stable, and destinations spread over the links. A cell whose
destination has no usable link is dropped and counted as ``no_route_drop``.
The handshakes retry, and pk_voq repairs flow status, so nothing waits on a
destination that cannot be reached.

4 Receive
=========

Control cells enter a two-cell queue. A cell whose type is not
``CELL_CTRL``, whose destination is not ``cfg.dev_id``, whose source is
outside the build, or whose message count is not 1 to 5 is dropped whole and
counted once as a protocol error. The messages of a good cell are then
taken one per cycle, in order, and sent as the following table gives.

=============================  =======================  ====================================
Message                        From a synced peer       Otherwise
=============================  =======================  ====================================
credit                         pk_voq                   dropped
flow status, credit return,    pk_egr_sched             dropped
credit settle
Setup, Release                 setup destination        dropped
Accept, Refuse, Release ack    setup source             dropped
Sync request, Sync ack         Sync machine             Sync machine
any other type                 protocol error           protocol error
=============================  =======================  ====================================

A credit, credit return or credit settle from a synced peer whose epoch field
(byte 1 bits [7:5]) is not the receive epoch of that peer (control protocol,
section 3.4) is dropped and counted as a protocol error. On the transmit side, each
such message from pk_voq or pk_egr_sched takes the transmit epoch of its
destination in that field as it enters pk_ctl, so a message made before a full sync
keeps the old epoch while it waits, and the filter of section 3.1 drops it.

pk_voq and pk_egr_sched each have a two-entry output queue, and a message
waits at the head of the cell while its target is full. The queue toward
pk_egr_sched is a shift register, so that its entries can be searched for a
device (section 5.3). After a Sync message the next message waits one cycle,
so that it sees the peer state that the Sync message set. The receive side
never waits for the transmit side.

5 Peer sync
===========

5.1 States and timers
---------------------

Each peer below ``BUILD.devices`` has the states of the control protocol
document, section 3.2, and an OFF state for a peer without its enable bit or
with the own id. A peer whose enable bit is set enters HOLD at once, which
covers both the core reset and a later enable. Clearing the bit returns the
peer to OFF with epoch 0 both ways, and sends nothing.

All timers count one common guard tick, which comes every
``sync_guard`` / 4 + 1 cycles. Each peer has a 4-bit age, cleared when a
timer starts and advanced on each tick. The following table gives the limits.
Every timer therefore runs at least its length and ends at most one tick
late.

=================  ==========  =============================================
Timer              Ticks       Length at least
=================  ==========  =============================================
hold-off           9           2 x ``sync_guard``
guard              5           ``sync_guard``
request retry      2           ``sync_guard`` / 4
=================  ==========  =============================================

A request retry increments the tag, which saturates at 255. Requests that
are due are sent by a walker over the peers, one every two cycles at most,
so every due request leaves within 2 x ``BUILD.devices`` cycles plus the time
the Sync output queue is full.

5.2 Actions
-----------

A Sync request or ack is decided one cycle after it arrives, on the current
peer state. The actions are those of the control protocol document, section
3.3. A full sync (as answerer) and a taken ack (as requester) both pulse
``o_peer_reset_valid`` for the peer one cycle later, count ``sync_done`` and
clear the setup state toward the peer (section 6.3). For a requester after
its own core reset the pulse finds nothing to clear. After a disable and
enable it restarts the sequence numbers, reorder contexts and credits
toward the answerer, which the answerer restarted too. The packet indexes
restart only when ``o_peer_reset_restart`` is set with the pulse.

Each peer has a used flag (control protocol document, section 3.6). It is set
one cycle after pk_ctl_rx dispatches a message other than Sync from the synced
peer, and in the cycle after a credit to the synced peer enters the queue from
pk_egr_sched. It is cleared by core reset and by a restart toward the peer, which
wins over a credit in the same cycle. A disable and a declaration leave it. A
request carries the inverse of the flag, the clean flag, in argument bit 4, and
an ack carries it as it stands after the decision, so set after a restart. The
pulse of a full sync or taken ack restarts when the decided message has its clean
flag set. A declaration never restarts. pk_ctl_rx holds every message behind a
Sync message that is being decided, so a flag set by a message taken before the
Sync message is seen by its decision.

An ack carries in argument bits [1:0] the epoch that the requester stamps
(the answerer's receive epoch) and in bits [3:2] the epoch that the requester
accepts (the answerer's transmit epoch). A request carries only the clean flag.
An ack that finds the four-entry Sync output queue full is dropped, and the
requester's retry is answered as a late retry.

5.3 Peer loss
-------------

A peer is linked while any bit of its row of ``i_usable_links`` is set, taken
through one register. A SYNCED peer that is not linked counts a second 4-bit age
on a tick of ``peer_loss_tick`` cycles (none when the register is zero) and is
declared lost when that age reaches 8. The age is cleared whenever the peer is
linked or not SYNCED. A declaration moves the peer to HOLD and sets its pending
bit, as the control protocol document, section 3.5, requires. It keeps both
epochs, so that the next full sync of this device as answerer advances from them.
Only core reset and a cleared enable bit set the epochs to 0, so
``o_tx_epoch`` and ``o_rx_epoch`` hold the epochs of the last session while a
declared peer waits in HOLD and REQUEST. A credit message stamped with them
meanwhile is dropped by the filter of section 3.1, and the receive side takes
nothing but Sync from a peer that is not synced. A Sync message of the same peer
decided in the same cycle wins over the declaration.

A pointer visits one device per cycle and stops on a pending bit. The bit
leaves as an ``o_peer_reset_valid`` pulse for that device in the next cycle that
has no pulse of a full sync or a taken ack and in which no message of the device
waits in the queue toward pk_egr_sched or in the setup destination (its request
queue, or a rate request waiting for its answer). It counts ``peer_lost``. The
setup parts take the pulse like that of a full sync. A peer leaves HOLD only with
its pending bit clear, so a pulse can never reach a later session.

pk_egr_sched and the setup destination take every message that reaches them
after a pulse as one of the peer's next session. At a full sync or a taken ack
no message of the ended session is left in pk_ctl, because the peer sends
nothing during its hold-off and a requester drops everything but Sync before
the ack. A declared peer can still have messages queued that were taken before
the declaration, so its pulse waits for them. Nothing more of the peer is taken
after the declaration, so the wait ends once those messages have left, at the
latest when pk_egr_sched ends the peer-reset walk that holds its flow status
back. Every pending bit leaves within ``BUILD.devices`` cycles plus these waits.

6 Guaranteed-flow setup
=======================

6.1 Source
----------

A software request names a flow (0 to ``BUILD.rsv_flows`` - 1), a VOQ, the
destination device, a rate and a buffer minimum. It is refused at once when
the flow number is out of range, the flow is in use, another flow holds the
same VOQ, the destination is not synced, or no tag is free. Otherwise the
source asks pk_ing_rx for the minimum. On a grant it takes a tag and sends
Setup. A request for a flow that is already live changes nothing: an active
flow is reported granted again, and a pending one answers when its Setup
does. A teardown closes a live flow, pending or active, and is otherwise
reported not granted at once.

The source keeps 2 x ``BUILD.rsv_flows`` tags in the states of the control
protocol document, section 2.2. The tag number is the message tag. Setup is
resent on every setup tick (every ``setup_timeout`` / 4 + 1 cycles), and the
setup timeout is five setup ticks. Release is resent on every guard tick,
and the quarantine lasts nine guard ticks. Due messages leave through a
walker over the tags.

The following table gives the Setup message fields.

=================  =========================================================
Field              Value
=================  =========================================================
port               VOQ port bits [4:0] of the request (section 10)
class              VOQ bits [2:0]
tag                tag number
argument           [15:0] rate (bytes per cycle, 8.8), [30:16] minimum pages
=================  =========================================================

Release carries the tag only, with port and class zero. Each flow passes
the following steps. After an Accept the VOQ is marked reserved on
``o_voq_rsv`` and the flow is reported granted. When a flow closes on a
Refuse, a timeout, a teardown or a peer reset, its VOQ mark is cleared, it is
reported not granted, and its minimum is released in pk_ing_rx. The flow
number is free again once pk_ing_rx has answered the release. A result that
is not yet reported when a later one of the same flow arrives is replaced by
it. Refusals (at once, by pk_ing_rx or by the destination) count as
``setup_refused`` and timeouts as ``setup_timeout``.

6.2 Destination
---------------

The destination keeps ``BUILD.rsv_flows`` entries, and the entry number is
the pk_egr_sched flow number of the reserved flow. An entry is free, HELD,
a tombstone or draining. A Setup without an entry takes the lowest free
entry and asks pk_egr_sched for the rate of the Setup's port and class. It
answers Accept on a grant, or Refuse and keeps no entry. With no free entry
it answers Refuse. A Release without an entry takes a free entry as a
tombstone, or is dropped without an ack when none is free. A tombstone lasts
five guard ticks after the last Release that reached it. Answers that find
the four-entry answer queue full are dropped, and the source's retries
repeat them.

6.3 Peer reset
--------------

A peer reset clears the setup state toward that peer. At the source every
tag of the peer in WAIT or ACTIVE closes as on a timeout, without counting.
At the destination every HELD entry and tombstone of the peer drains. A
draining entry matches no message and frees after five guard ticks, which
keeps its flow number unused while pk_egr_sched releases the peer's flows
itself.

The destination drains the entries of every pending reset before it looks up
another message, and looks up nothing in the cycle of a pulse, so a message
of the peer's new session never meets an entry of the ended one. A message
looked up in the cycle of its peer's pulse was queued before it and is dropped
without an answer. A rate request whose peer is reset from the cycle in which
the request reaches pk_egr_sched to the cycle of its answer gets no answer,
and its entry drains if it was granted. pk_egr_sched releases exactly these
flows in its walk, because it counts every request up to the cycle of a pulse
as one of the ended session (pk_egr_sched document, section 7).

7 Microarchitecture
===================

The unit has five parts. pk_ctl_tx holds the transmit side, pk_ctl_rx the
receive side, pk_ctl_sync the peer table, pk_ctl_src the source tags and
flows, and pk_ctl_dst the destination entries. The following table gives
their pipelines.

=============  =============================================================
Part           Stages
=============  =============================================================
transmit       arbiter, queue head with filter and slot match, cell queue,
               link choice into the output register
receive        cell queue, message select and dispatch into the target
Sync           input register, decision with peer table update
source         one event per cycle on registered candidates, output
               registers
destination    request lookup registered, decision, rate request and answer
=============  =============================================================

State that the timers, finders or matches read for every entry at once is
kept in flops, and each entry is written through its own decoded enable. The
request word of a source flow (port, rate and buffer minimum) is read one flow
at a time, so it is placed in RAM behind ``pk_ram_1r1w`` on a register-file
macro. It has two copies, written together when the flow is loaded: the send
walker reads one for Setup and flow work reads the other, without the port,
for the release of the minimum. A read returns its word two cycles later, and
a load that meets a read of the same flow is forwarded to it. The peer table
stays in flops, because its tag is advanced by the retry timers of many peers
in one cycle. The following table gives the sizes.

=====================================  ====================  ==================
Table                                  Full                  Reduced
=====================================  ====================  ==================
peer table (state, ages, tag, epochs,  128 x 28 bits         16 x 28 bits
link, pending, used), flops
source tags (state, age, flow, peer),  128 x 21 bits         32 x 19 bits
flops
source flows (state, tag, marks, VOQ,  64 x 33 bits          16 x 31 bits
peer), flops
source request words, RAM              2 copies, 64 x 36     2 copies, 16 x 36
                                       and 64 x 31 bits      and 16 x 31 bits
destination entries (state, key, age)  64 x 21 bits          16 x 21 bits
flops
coalescing slots, flops                4 x 335 bits          4 x 335 bits
=====================================  ====================  ==================

The transmit side takes one message per cycle and emits one cell per cycle.
The receive side dispatches one message per cycle. The Sync machine takes
one message every second cycle, and the source and destination machines one
event per cycle, except that a buffer or rate request holds its machine
until the answer. Events of the source machine go in the order peer reset,
answer, timeout, software request, flow work. The candidates for timeouts,
free tags, flow work and peer resets come from registered priority encoders,
and each is checked again on the current tables before it acts. Flow work
acts on its candidate two cycles after the encoder found it, when the request
word has arrived. A message found by the send walker is queued two cycles
after the walker takes it, with room in the queue kept for it.

8 Requests on one resource
==========================

The following table gives the outcome where requests meet.

=============================================  ===============================================
Requests                                       Outcome
=============================================  ===============================================
an answer and a timer on one tag in one cycle  the answer acts, the timer acts in a later cycle
                                               if its condition still holds
two messages to one destination                leave in the order the arbiter took them
a Sync ack and the messages behind it          the messages see the state the ack set
a peer reset and a waiting buffer request      the request completes, then the reset closes
                                               the new flow
a peer reset and a waiting rate request        no answer, the entry drains if granted
a peer reset and a Setup or Release queued     the peer's entries drain first, and the
at the destination                             message counts for the peer's new session
a loss declaration and messages of the peer    the pulse waits until they have left
queued for pk_egr_sched or the destination
a credit message stamped in the cycle of a     dropped at the queue head, after the ack
full sync of its peer
a Setup retry sent as its tag closes           the copy leaves ahead of the Release, which
                                               frees whatever the copy reserved
the tick and a tag or entry update             the update wins, the timer restarts
=============================================  ===============================================

9 Statistics
============

The following table gives the fields of ``o_stats``, each a one-cycle
pulse.

=======================  ===================================================
Field                    Event
=======================  ===================================================
``ctrl_cell_sent``       cell taken by pk_ftx
``ctrl_cell_received``   cell taken from pk_frx
``setup_refused``        software request refused, at once or by an answer
``setup_timeout``        setup timeout of a tag
``sync_done``            full sync as answerer or ack taken as requester
``protocol_error``       unexpected message or bad control cell, dropped
``no_route_drop``        cell dropped for a destination with no usable link
``peer_lost``            peer-reset pulse of a peer declared lost
=======================  ===================================================

Protocol errors of the receive side, the Sync machine and the setup source
are ORed, so two in one cycle count once.

10 Limits
=========

A draining entry relies on pk_egr_sched finishing its peer-reset walk within
one guard time.

A peer that can reach this device while this device cannot reach it is declared
lost here only. Its charges for this device's credit stay at the peer until it
can reach this device again.

11 Verification
===============

The unit testbench (``dv/unit/pk_ctl``) joins pk_ctl, as device 1, to pk_egr_sched
and plays peers 2 (A) and 3 (B) through control cells. It stands in for pk_ing_rx
and grants every buffer minimum request and release two cycles after it.
``make -C dv/unit/pk_ctl`` runs seed 1 from zero and seed 2 from random initial
state, with assertions on.

Three checks run through every test. Each message that the device sends must have
zero in every bit to which the interface specification, section 6, gives no field
for its type. These are bit 7 of byte 1, the epoch bits in the types without an
epoch, and the high count bits in every type other than credit and credit settle.
Each cell must leave on the link of section 3.3, which is ``LOOPBACK_LINK`` for the
own device. The usable set of either of the two cycles before is also accepted,
because the link is chosen as the cell enters the output register. The
``setup_timeout`` pulses are counted, and none may occur before the last test makes
a software request.

The following table gives the tests, run in this order, and what the reduced build
measured with seed 1.

=================  ===================================================  ==================================
Test               Check                                                Measured
=================  ===================================================  ==================================
setup_at_ack       the device leaves core reset, and peer A puts a      1 Accept, the flow kept, 26
                   Setup and a flow status ON behind its Sync ack, so   credits to peer A; 15 of 15
                   that they are dispatched from the cycle of the       Setups of peer B accepted
                   pulse on while pk_egr_sched still clears its
                   tables: the Setup is accepted and its flow and the
                   ON outlive the walk, and then every flow number
                   takes a Setup of peer B
status_at_loss     peer B's full sync starts a walk, and peer A sends   2 ON messages of peer A in pk_ctl
                   five ON messages and is declared lost while they     at its declaration, no credit to
                   wait for pk_egr_sched: no credit reaches peer A      peer A after its walk
                   after its walk
setup_after_reset  a core reset in mid-run, ``cfg.setup_timeout`` at    5 Setups and 2 Releases to the
                   8, and two cycles later a software request for a     own device, 1 setup timeout, 1
                   flow to the own device, whose tag times out before   result, not granted
                   any answer: the Setup leaves with the fields of the
                   request before any Release of its tag, one setup
                   timeout is counted, the minimum is requested and
                   released once, and the flow is reported not granted
=================  ===================================================  ==================================

Both runs pass every test and check, and seed 2 measures the same figures.

12 Synthesis
============

The following table gives the figures of ``make synth UNIT=pk_ctl PROFILE=full``
and ``make synth UNIT=pk_ctl PROFILE=reduced`` at 600 MHz, slow corner, without
wire delay. The searchable queues and the loss-pulse wait of section 5.3, the
lookup order of section 6.3 and the epoch filter of section 3.1 are not in these
runs. They add a comparison of the device with each of six queued messages and
the engine's request, and one of the epoch at the queue head.

==========================  ==============  ==============
Figure                      Reduced         Full
==========================  ==============  ==============
Cells, macros included      42,744          120,806
Flops                       7,263           15,396
Macros                      2               2
Setup slack, netlist        +599.3 ps       +426.0 ps
Setup slack, repaired       +463.9 ps       +264.6 ps
Deepest path (levels)       12              15
==========================  ==============  ==============

The full profile takes about 18 minutes of synthesis, 12 of them in technology
mapping. Its worst paths run from ``cfg.dev_id`` and ``cfg.peer_enable`` into the
next state of the peer table, where every peer compares its number with the own
device id. Most of its flops and logic are the peer table, the source tags and
flows and the destination entries, which the timers, finders and matches read for
every entry at once.

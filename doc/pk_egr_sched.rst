=============================
pk_egr_sched Credit Scheduler
=============================

1 Function
==========

pk_egr_sched issues the 2,048-byte credits that let peer VOQs send toward the 32
egress ports of this device. Each port has a shaper at ``cfg.port_rate``. When a port
may take a credit, the receiver is chosen in three levels: a reserved token-bucket
flow of the port that has a full credit of tokens, otherwise DWRR over the 8 classes
with active sources, and within the class round-robin over the active-source bitmap
after the class's pointer. Flow-status messages from the sources set and clear the
bitmap bits. A credit leaves as a ``MSG_CREDIT`` message to pk_ctl with ``peer`` the
source device, the port and class, and ``arg`` 1.

Every credit is charged to its port until it is spent or returned, at its size plus
one worst-case packet, and a port takes a credit only while its buffered bytes plus
that charge stay within its pause threshold and the whole buffer (section 3). Credit
is spent when pk_egr_tx reports the packet's arrival, and returned by
``MSG_CREDIT_RET`` messages from idle VOQs.

2 Ports
=======

The following table lists the ports.

==========================  ===  =========================  =========================================
Port                        Dir  Type                       Use
==========================  ===  =========================  =========================================
``i_cfg``                   in   ``regs_cfg_t``             ``port_rate``, ``pause_threshold``,
                                                            ``quantum``, ``pkt_overhead``
``i_port_occupancy``        in   32 x ``OCC_W``             buffered bytes per port, from pk_egr_tx
``i_reo_free_slots``        in   ``[SLOT_W:0]``             free reorder slots, from pk_reo
``i_arrival_valid``         in   pulse                      a packet reached the egress buffer
``i_arrival``               in   ``egr_arrival_t``          port, class, source device, length
``i_ctl_msg_valid/ready``   in   handshake                  messages from pk_ctl, one per cycle
``i_ctl_msg``               in   ``peer_msg_t``             flow status and credit returns
``o_credit_valid/ready``    out  handshake                  credit messages to pk_ctl
``o_credit``                out  ``peer_msg_t``             ``MSG_CREDIT``, ``arg`` 1
``i_rsv_valid``             in   pulse                      reservation setup or release
``i_rsv``                   in   ``rsv_req_t``              flow, port and class, source, rate
``o_rsv_rsp_valid``         out  pulse                      answer, two cycles after the request
``o_rsv_rsp``               out  ``rsv_rsp_t``              flow and ``granted``
``i_peer_reset_valid``      in   pulse                      a peer device has reset
``i_peer_reset_dev``        in   device id                  the device
``o_stats``                 out  ``egr_sched_stats_t``      ``credit_issued``, ``credit_returned``
==========================  ===  =========================  =========================================

An arrival must be reported no earlier than the cycle in which ``i_port_occupancy``
first includes the packet. pk_egr_tx meets this by reporting in exactly that cycle.
Messages of other types are consumed and ignored, as are messages and arrivals that
name a device at or above ``BUILD.devices``. While ``i_rst_n`` is low,
``o_ctl_msg_ready`` and ``o_credit_valid`` are low.

After reset the unit clears its debt table (section 3.3), one entry per cycle, and
issues no credit until it is done: 256 x ``BUILD.devices`` cycles, 4,096 in the reduced
and 32,768 in the full profile. Flow-status messages are taken meanwhile.

3 Credit accounting
===================

3.1 Exposure of a source
------------------------

A source VOQ sends while its balance is positive, so its last packet may take the
balance negative by up to one packet. Let *M* be the largest packet cost,
9,216 + ``pkt_overhead`` bytes. For each source VOQ *v* (port, class, source device)
the unit keeps the outstanding credit

  O(v) = issued(v) - consumed(v) - returned(v),

where consumed counts the cost (length plus ``pkt_overhead``) of each reported
arrival. The bytes that may still arrive from *v* are at most

  F(v) = O(v) + M - 1 when O(v) > 0, and 0 otherwise.

Packets of one VOQ arrive in the order sent. While any of them is in flight, O(v) is
at least the balance the source had before its last packet, which was positive. So
O(v) <= 0 means that nothing is in flight and nothing more will be sent until new
credit arrives. The charge of a port, S(p), is the sum of F(v) over its sources.

3.2 Pause rule and bound
------------------------

A decision for port *p* starts only when

  occupancy(p) + S(p) + 2,048 + M - 1 <= ``pause_threshold[p]``

and, over the whole device,

  sum of occupancy + sum of S + charges of decisions in flight + 2 x (2,048 + M - 1) <= egress buffer bytes.

A new credit adds at most 2,048 + M - 1 to S(p), so both sums stay within their
limits after it. The device check keeps a second charge because its registered
inputs may not yet include the decision started just before. Arrivals move bytes from S to the occupancy and lower the sum by at
least the overhead, and drains and returns only lower it. Therefore, measured in
packet bytes, a port never holds more than its pause threshold and the buffer never
holds more than its size. The bound does not depend on the round-trip time, on xoff,
or on how long a source keeps an idle balance. The occupancy is counted in packet
bytes, while a packet holds whole 256-byte pages in pk_egr_tx, so thresholds that
must also cover page rounding keep that margin.

In the review case, 128 sources each keep 1,964 bytes after one 64-byte packet.
Each is charged 1,964 + 9,235 = 11,199 bytes at the reset overhead of 20 bytes, so a
port whose threshold is the whole 1 MiB buffer lets at most 93 of them hold credit,
and their 9,216-byte packets cannot exceed it. pk_voq returns an idle balance after
``cfg.rtt_interval`` cycles, and the charge then falls to zero.

The charge makes every source holding credit cost M bytes of headroom beyond its
outstanding credit. A threshold must cover the port's rate times the round trip plus
M for each source expected to hold credit at once. At the reset threshold of
32,768 bytes an empty port lets two new sources take credit at a time.

3.3 State
---------

Sources with O(v) > 0 hold a slot. There are ``HOLDERS`` slots, the power of two at or
above the buffer size divided by 9,216: 128 in the full and 32 in the reduced
profile, since no more sources can be charged at once. A slot keeps the source, its
issued total and its consumed total (23-bit wrapping counters). Every other source
has a debt, zero or negative, in a one-read one-write RAM indexed by
{port, class, source}. The following table gives what each event does.

========================  ======================================================================
Event                     Effect
========================  ======================================================================
credit to a holder        issued += 2,048, S(p) += 2,048
credit to another source  O = debt + 2,048; if O > 0 the source takes a free slot,
                          S(p) += O + M - 1 and the debt becomes 0; otherwise the debt
                          becomes O. Without a free slot the decision fails
arrival                   holder's consumed += cost, S(p) -= cost; an arrival of a source
                          without a slot is counted as unmatched and changes nothing
return                    holder's issued -= bytes, S(p) -= bytes; unmatched otherwise
sweep of a slot           when O <= 0, S(p) -= O + M - 1, the debt becomes O, the slot is freed
peer reset, per VOQ       slot freed and its O written off, or the debt written off; debt 0
========================  ======================================================================

Arrivals are applied in their own pipeline, one per cycle. An arrival lowers S(p) by
its cost even when it takes O to zero or below. The difference is removed by the
sweeper, which checks one slot in every cycle the update pipeline has free. So S(p)
may exceed the sum of F(v) for a few cycles, never fall below it.

3.4 Invariant
-------------

For the whole unit, issued = consumed + returned + written off + outstanding, where
outstanding is the sum of O over the slots plus the sum of the debts and written off
counts what a peer reset discarded. The assertion ``a_credit_invariant`` checks it in
every cycle from wrapping 32-bit totals kept for checks only, and ``a_exposure_exact``
checks that each S(p) equals the charge of its slot holders. The following table gives
the totals, which a testbench can read.

==================================  ============================================
Signal in ``u_account``             Content
==================================  ============================================
``issued_bytes_r``                  2,048 per credit committed
``consumed_bytes_r``                cost of every matched arrival
``returned_bytes_r``                bytes of every matched return
``written_off_r``                   outstanding discarded by peer resets
``slot_sum``, ``debt_sum_r``        outstanding in slots and in debts
``unmatched_arrivals_r``            arrivals of a source without a slot
``unmatched_returns_r``             returns of a source without a slot
==================================  ============================================

4 Microarchitecture
===================

4.1 Decisions
-------------

A decision starts at most every other cycle, for a port that has at least a credit
of shaper tokens, demand (an active class or a ready reserved flow), room under the
pause rule and no decision in flight. The eligibility, the global check and the
reorder check are registered, and starting only every other cycle keeps them
current. The occupancy inputs are registered on entry and summed over three
stages, and the charge and each port's threshold less one charge are registered
from the configuration. An occupancy increase therefore reaches every check before
the arrival that caused it lowers S. The port is picked round-robin. The following
table gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
D0       port choice, the port is marked busy and the charge is reserved
D1       the port's active classes, deficits, pointer and ready reserved flows
D2       first ready reserved flow after the flow pointer, otherwise DWRR
D3       bitmap read of (port, class), round-robin pointer of (port, class)
D5       bitmap word, with the updates of the two cycles before it
D6       first active source at or after the pointer; update entry in section 4.2
D11      commit: credit queued, tokens, deficit and pointers updated
D12      port and its reserved charge released
=======  ======================================================================

DWRR serves the class at the pointer while its deficit covers a credit. Otherwise
the pointer moves to the next active class, which gains its quantum, and is served
if that covers a credit. A class without active sources has its deficit cleared.
With quanta of at least 2,048 bytes every decision yields a credit. A decision fails
when no class or source is found, when the source is under a peer reset, when no
slot is free or when its accounting update is cancelled (section 6). A failed
decision changes no deficit or token count.

4.2 Accounting pipeline
-----------------------

The per-source state is updated in one pipeline of six stages, which takes one
operation per cycle: credit updates from D6 first, then peer-reset write-offs, then
returns, then sweeps. The following table gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
I0       entry, slot lookup by comparison with all slots, debt RAM read
I1       slot index
I2       slot totals, debt and the free-slot candidate
I3       outstanding of the holder, or the opening value of a new holder
I4       outcome and change of S(p)
I5       commit of slot and debt
I6       S(p) and the device total take the change
=======  ======================================================================

Arrivals reach S(p) one cycle after their slot, like the operations. A port is
released one cycle after its credit's commit, so its next decision sees the new
S(p), and a charge that is still to land has been reserved until then.

No two operations on one source are in flight at once. An operation that would meet
one waits at the entry, except a credit update, which has a fixed slot. It kills a
sweep of the same source that has not reached I5, and is cancelled otherwise.
Arrivals for a slot that commit after its totals were read are added to the
operation as it passes, and I4 also counts the arrival that will commit in the
cycle of I5, so a removal takes out exactly what the slot holds.

4.3 Bitmaps
-----------

The active-source bitmaps, one ``BUILD.devices``-bit word per (port, class), sit in two
one-read one-write RAMs that take the same writes: one serves the
read-modify-write of updates, the other the decision reads. A three-stage pipeline
takes one update per cycle. It forwards the writes of the two cycles before its
data, and a word not written since reset reads as empty. A per-(port, class) active
flag in flops follows every write. The peer-reset walker clears bits through the
same pipeline and goes first, then refresh reads for new reserved flows, then
flow-status messages.

4.4 Reserved flows
------------------

A flow is granted when ``i_rsv.flow`` is below ``BUILD.rsv_flows``, the source is a known
device and the port's reserved rate plus the flow's rate does not exceed
``cfg.port_rate``. A setup for a flow that exists is granted again only if it repeats
the same port, class, source and rate. A release frees the flow if it names its
source. Each flow has a token bucket in 8.8 fixed point, capped at two credits, and
the buckets are filled in turn, one per cycle, with their rate times
``BUILD.rsv_flows``. A flow is ready when it has a credit of tokens and its source's
bit for (port, class) is set. A new flow learns that bit through a refresh read of
the bitmap, and every later update of the bit reaches it.

4.5 Shapers and the reorder buffer
----------------------------------

Each port's shaper adds ``cfg.port_rate`` (bytes per cycle in 8.8) every cycle, capped
at two credits, and a credit takes 2,048 bytes of it. Reserved credits take shaper
tokens too.

pk_reo forwards in-order bytes at once, so its buffer holds only cells waiting for an
earlier sequence number and the release backlog, and outstanding credit no longer
fills it with partial packets. The scheduler therefore keeps no per-device limit for
the reorder buffer. It starts no decision while ``i_reo_free_slots`` is below
``BUILD.reo_slots`` / 16, so that no more credit adds to a buffer that is filling
behind a loss.

5 Memories and sizes
====================

The following table gives the storage, for the full and the reduced profile.

==========================  ==========================  ==========================  =============
Storage                     Full                        Reduced                     Kind
==========================  ==========================  ==========================  =============
debt table                  32,768 x 15                 4,096 x 15                  RAM 1r1w
bitmaps, two copies         256 x 128 each              256 x 16 each               RAM 1r1w
slots                       128 x 62                    32 x 59                     flops
DWRR deficits and pointers  32 x (8 x 17 + 3)           as full                     flops
round-robin pointers        256 x 7                     256 x 4                     flops
reserved flows              64 x 55                     16 x 55                     flops
shapers                     32 x 21                     as full                     flops
==========================  ==========================  ==========================  =============

6 Requests that meet
====================

The following table gives the outcome where requests meet on one resource.

===================================================  ==========================================
Case                                                 Outcome
===================================================  ==========================================
flow status and a decision read of the same word     either order, the decision fails if the
in the same cycle                                    bit it needed was cleared
two updates of one bitmap word in successive cycles  both applied, in arrival order
credit update and a sweep of the same source         the sweep is killed before I5; at I5 the
                                                     credit update is cancelled
credit update and a return or write-off of the same  the credit update is cancelled
source in flight
return or write-off meeting any operation on its     waits at the entry
source
arrival and a removal of its slot in one cycle       the removal accounts for the arrival
arrival for a slot removed earlier                   unmatched, counted, no effect
two setups of one reserved flow in successive        the second sees the first (forwarded)
cycles
setup and release in one cycle                       the request goes first, the walker waits
peer reset of a device already being walked          walked again after the current walk
peer reset and a credit for that device in flight    cancelled, unless it commits in the
                                                     cycle after the pulse
===================================================  ==========================================

7 Peer reset
============

A reset of device *d* blocks every decision for *d* from the next cycle, and credit
updates for *d* already in the accounting pipeline are cancelled at I4. Only a credit
committed in the cycle after the reset pulse still leaves, and the walk writes it
off with the rest. After eight cycles, so
that arrivals already reported have landed, a walker takes 256 steps, one per
(port, class). Each step clears bit *d* of the bitmap word, writes off the outstanding
or the debt of VOQ (port, class, *d*) and, in the first ``BUILD.rsv_flows`` steps,
releases flow *step* if its source is *d*. A step takes at least one cycle and more
when the accounting pipeline is busy. The block ends with the walk. Flow-status
messages wait while the walker uses the bitmap port.

8 Verification
==============

The unit testbench (``dv/unit/pk_egr_sched``) models the source VOQs (balance,
flow status ON below two credits, idle returns), the control and fabric delays and
the egress buffer, and sends flow-status messages in every cycle, filling idle
cycles with updates for unscheduled ports. Expected values come from the model. The
following table gives the tests and what the reduced build measured.

============  =====================================================  ====================================
Test          Check                                                  Measured
============  =====================================================  ====================================
fairness      16 sources, classes weighted 1:2:4:8, one port: each   8,105 credits in 200,000 cycles
              within 3 % of its weighted max-min share               (8,138 at the port rate), every
                                                                     source within one credit
decision      8 ports without rate limit: at least one credit        one credit every 2 cycles,
              every 16 cycles, no gap over 16 cycles                 longest gap 2 cycles
pause         the review case on a 65,536-byte threshold with the    peak 55,296 bytes, every source
              port stopped; occupancy within the threshold, then     served after the port resumes
              every source finishes
accounting    random sizes, returns, credit backpressure and a peer  totals, outstanding and exposure
              reset; totals and exposure against the model           equal to the model
reserved      a flow at a quarter of the port rate against an        1,525 credits, 610 needed; the
              overloading class; an excess flow refused              excess flow refused
============  =====================================================  ====================================

Each test also checks, at every credit, that the model's occupancy plus the model's
F(v) of the port is within its threshold, and at every arrival that the model's
buffer is within its threshold and size. The runs use seed 1 from zero and seed 2
from random initial state, with assertions on.

The reduced fabric build was synthesized with the project flow (``syn/Makefile``)
and timed at the slow corner with ideal clocks: 154,068 cells and 32 macros, worst
setup slack -212.5 ps on 34 endpoints as synthesized and +152.3 ps after
electrical repair. Neither layout nor the full profile was run.

========================
pk_ing_sched Scheduler
========================

1 Function
==========

pk_ing_sched chooses the next VOQ to send a burst. It keeps, per destination
(VOQ port), the classes that pk_voq reports eligible and a class pointer, and
a FIFO of destinations that have an eligible class. The head destination's
next eligible class after its pointer is requested from pk_voq, and the
destination leaves the FIFO while that burst runs. When pk_voq reports the
burst done, the destination returns to the FIFO tail if it still has an
eligible class.

Classes of reserved-flow VOQs form a second lane with its own bitmap, pointer
and FIFO, and that FIFO is always served first. A destination has at most one
burst running, from either lane.

A destination whose device is not ready (``i_dev_ready`` from pk_ftx and
``i_peer_synced`` from pk_ctl) is parked on its device and returns when the
device is ready again, so a blocked device holds up no other destination. A
destination whose device is ready but whose cell pool has no room for a largest
packet (``i_pool_open`` from pk_buf, the pool from ``i_dev_pool``), or whose pool's
turn in pk_buf another device holds, is parked on the pool. The pool's destinations return in the order in which they were parked
once the pool opens, so the devices of one pool share it by destination ports,
and a full pool draws no requests.

The scheduler issues one burst request per cycle while destinations are
queued and pk_voq takes the requests.

2 Ports
=======

The ports match the instance in ``pk_fic``. The following table lists them.

=============================  =====  =====================  ===========================================
Port                           Dir    Type                   Function
=============================  =====  =====================  ===========================================
``i_elig_valid``               in     valid only             at most one event per cycle
``i_elig``                     in     ``elig_evt_t``         VOQ, device, eligible, reserved, burst done
``o_burst_req_valid/i_ready``  out    handshake              burst requests to pk_voq
``o_burst_req``                out    ``burst_req_t``        VOQ of the burst
``i_dev_ready``                in     one bit per device     device has a usable link and a live pool
``i_peer_synced``              in     one bit per device     device synchronized
``i_dev_pool``                 in     4 bits per device      cell pool of the device, from pk_ftx
``i_pool_open``                in     one bit per pool       pool has room for 41 cells, from pk_buf
``i_pool_owner_valid``         in     one bit per pool       a device holds the pool's turn, from pk_buf
``i_pool_owner``               in     7 bits per pool        device that holds the turn
``o_stats``                    out    ``ing_sched_stats_t``  burst started, destination parked on a
                                                             device or a pool, a cycle after the
                                                             decision
=============================  =====  =====================  ===========================================

Every input enters through a register. The ready bit, the pool and whether the
pool is open to the device then pass one more register together per device, so
the pick decision reads all three from the same cycle. The walker of section 5
keeps the open bit of the pool it walks in a register of its own, loaded through
a select from ``i_pool_open`` in step with the input register. A pool is open to a device
when ``i_pool_open`` is set and no other device holds pk_buf's turn on it (pk_buf
document, section 5.3), because pk_buf refuses the bursts of the others until the
owner starts. A device whose pool code has no pool (``POOL_NONE``) counts as not
ready.

Every output comes straight from a flop. The request queue (``pk_fifo``) holds its
oldest entry in its own register, so ``o_burst_req_valid`` and ``o_burst_req`` are
flops, and ``o_burst_req_valid`` is low from the first clock edge of reset.

An event sets class ``voq[2:0]`` of destination ``voq[12:3]`` eligible in
the reserved lane when ``eligible`` and ``reserved`` are set, in the
best-effort lane when only ``eligible`` is set, and in neither lane
otherwise. It also records the destination's device. ``burst_done`` ends the
destination's running burst and must only follow a request for that
destination.

3 Structure
===========

The following table gives the state.

=============================  ==============  ======================================  ==========
State                          Entries         Content                                 Kind
=============================  ==============  ======================================  ==========
Destination bitmaps, 2 copies  VOQ ports       8 classes per lane, device              RAM
Class pointers                 VOQ ports       3 bits per lane                         RAM
Lane FIFOs, one per lane       VOQ ports       destination                             RAM FIFO
Parked-lane links              2 x VOQ ports   next parked lane of the same list       RAM
Busy, queued per lane          VOQ ports       1 bit each                              flops
Parking lists                  devices + 14    head, tail, non-empty, walk once        flops
Device state, 2 stages         devices         ready, pool, pool open                  flops
Pool state                     14              open, turn, pace, first lane since      flops
                                               closed
Request queue                  4               VOQ                                     flops
=============================  ==============  ======================================  ==========

The event pipeline writes both bitmap copies, reads one and applies the event
in a read-modify-write of four stages. The pick pipeline reads the other copy
and the pointers. A destination lane is in at most one FIFO or device list at
a time, so each FIFO holds at most the VOQ port count. The same holds for the
lists, so one link RAM serves the device and the pool lists.

The busy and queued bits stay in flops, because the event and the pick pipeline
both change them in one cycle, which a one-write RAM cannot take. Each change is
decoded per port, and the event reads the pick's change through a port compare,
so a bit costs a few gates at 1,024 ports. Stage 2 selects none of these bits and
compares no ports itself. Registers loaded at stage 1 hold the busy and queued bits
of the ports that move to stage 2, with the changes of that cycle applied, and the
compares of those ports with the ports that move to stage 3, so the decision and
the event do not wait for a select over all ports.

After reset the bitmaps and pointers are cleared, one port per cycle. pk_voq
clears its own tables for at least eight times as long after the same reset and
sends no eligibility event before it is done, which an assertion checks.

4 Pipelines
===========

The following table gives the event stages.

=======  ===================================================================
Stage    Action
=======  ===================================================================
0        read of the destination bitmaps
1        wait for the read
2        new bitmaps, end of the burst, lane queued
3        write of both bitmap copies, push to the lane FIFOs
=======  ===================================================================

The following table gives the pick stages.

=======  ===================================================================
Stage    Action
=======  ===================================================================
0        next destination lane: reserved FIFO, then a returning parked lane,
         then best-effort FIFO; reads of bitmaps and pointers
1        wait for the reads
2        decision: drop, park, or request the next class after the pointer
3        write of the class pointer, a parked lane joins its list
=======  ===================================================================

Stage 2 drops the lane when its destination has a burst running or the lane
has no eligible class. It parks the lane on its device's list when the device
is not ready, and on its pool's list when the device is ready and the pool is
not open to it. Otherwise it pushes the request and marks the destination busy. A
request waits in a queue of four, and a pick starts only when it holds a slot
there, so the pipeline never stalls. From an event on an idle destination to its request takes seven
cycles when the FIFOs are empty.

The push into a lane FIFO is registered at stage 3, a cycle after the lane is
marked queued, so that the pick decision of stage 2 (which can end a burst's
busy mark in the same cycle) does not reach the FIFO write. A lane marked queued
but not yet in its FIFO cannot be picked, which only delays it by one cycle.

5 Parking
=========

A parked lane waits on one of the linked lists, list d for device d while the
device is not ready and list ``DEVICES`` + p for the lanes of ready devices whose
pool p is not open to them. Heads, tails and non-empty bits are flops and the links a
RAM. A search over the lists that can be walked picks the next one round-robin.
It is pipelined by one register, and its result is registered once more. The
lists that can be walked are:

- a device list when its device is ready
- a pool list when its pool is open and its pace has run out
- any list marked to be walked once, as described below

A walker detaches the whole list and offers its lanes to the pick stage, one
every two cycles, ahead of the best-effort FIFO and behind the reserved FIFO.
Each lane is decided again at stage 2, so it issues, or parks on the list that
now applies to it.

A pool opens with room for one largest packet, which one burst can take. pk_buf
starts a burst on a link pool only while the pool is open, and a burst there
reserves at most 22 cells besides a larger first packet (pk_buf document, section
5.3), so a later burst of the same opening finds the pool shut unless the bursts
before it took little. A request reaches pk_buf's pop about 10 cycles after its decision, and the fall of
``i_pool_open`` reaches the walker 3 cycles after that, so lanes offered every
two cycles would all be issued before the close is seen. Until a lane of the
pool's list has been issued since the pool opened, a walk of the list therefore
hands out only its first lane. Once that lane is issued, the list waits
``POOL_PACE`` (16) cycles, its pace, before it can be walked again, and a later
walk hands out lanes until the pool closes. A lane that parks again lets the
next walk follow at once.

A walk of a pool list stops after its one lane, or when the pool closes. The
walker then offers no further lane, and the lanes not yet offered go back to the
head of the pool's list, ahead of the lanes parked since. If a park is in flight
at that moment, picks wait for it (at most three cycles), because both write the
links. The lanes of one pool are therefore offered in the order in which they
were parked, and the devices sharing the pool get bursts in turn over their
parked destinations. Two kinds of lane can lose their place: a lane taken by the
walker in the cycle before the close, which reaches stage 2 after it, and a lane
whose burst pk_buf refuses, which comes back through the best-effort FIFO. Both
join the tail. A lane that is not parked and finds its pool open is issued from
the best-effort FIFO as usual, even while lanes of the pool wait on its list.

A device can leave a pool while its lanes wait on it, for instance when its link
stalls with the pool full. The pool's list is then walked once to its end, open
or not, so that those lanes reach their device's new pool. The lanes of devices
still on the pool park on it again in the same order. Such a walk takes two cycles
per lane of the list, and no other list is walked meanwhile.

A destination can also be moved to another device while one of its lanes is
parked, for instance away from a device whose links have failed (interface
specification, section 7.1). An event whose device differs from the one recorded
for the destination, while a lane of it is queued, therefore marks two lists to
be walked once: the list of the old device and the list of the old device's pool.
The moved lane is decided for its new device, and the lanes of the old device park
again in the same order. The walks are also made when the lane is queued but not
parked, which costs two pick slots per lane of the two lists. If the old device
becomes ready during the walk, its lanes offered after that are issued, and those
parked again before it are offered by the next walk of its list.

The following table gives the reaction times with the reserved FIFO empty.
Cycle 0 is the first cycle in which the input has its new value.

===========================  ==========================================================
Input                        Effect
===========================  ==========================================================
``i_pool_open`` rises        the first lane of the pool's list has its request valid in
                             cycle 7, the second one in cycle 29 if the pool is still
                             open, the following ones every two cycles
``i_dev_ready`` rises        the first lane of the device's list has its request valid
                             in cycle 8, the following ones every two cycles
``i_pool_open`` falls        no decision from cycle 2 on issues toward the pool, so at
                             most two picked lanes issue after the fall, besides the
                             requests already queued
``i_dev_pool`` changes       the walk of the old pool's list starts in cycle 4, and its
                             first lane has its request valid in cycle 8
event names another device   the walk of the old device's list starts in cycle 6, and
for a queued destination     its lane in place k has its request valid in cycle
                             10 + 2(k - 1)
===========================  ==========================================================

While a pool stays closed, its lanes wait on its list, and no request toward it is
issued and no lane parked. A lane parked on a device list is offered to the pick
stage again within two cycles per lane of the lists walked before it, plus five
cycles, once its device is ready and the reserved FIFO is empty. On a pool list,
the pace adds 16 cycles after the first lane issued in each opening. No step
searches a RAM or loops over the destinations.

A lane of another device that was issued before the turn reached the decision,
and a lane whose burst finds its link pool no longer open, are refused by pk_buf
and come back through the best-effort FIFO, where they find the pool closed and
park. The pool's list is still walked while the pool is
open, so while the owner has no lane on it (its peer not synchronized, for
instance), the lanes of the other devices are offered and park again, two cycles
a lane, until the turn ends. That takes pick slots from the best-effort FIFO but
issues no request.

6 Requests That Meet
====================

The following table gives the outcome where an event and a pick meet on one
destination, or where the device state changes under a pick or a walk.

===========================================  =========================================================
Case                                         Outcome
===========================================  =========================================================
Event sets a class while stage 2 drops the   The event sees the drop and queues the lane again.
lane for an empty bitmap
Burst done while stage 2 drops the lane      The lane is queued again, since the destination is idle.
for a running burst
Event clears the class stage 2 requests      The request goes out. pk_voq answers it as for any VOQ,
                                             with a burst of no packets if the VOQ is not eligible.
Event on a parked lane                       The lane stays parked, and is dropped when picked if it
                                             has no eligible class by then. If the event names
                                             another device, the lists of the old device and of its
                                             pool are walked once to their end.
Park and walk start on one list              The walk waits, and the lane joins the list.
Device goes not ready or pool closes under   The device state reaches the decision through two
a decision                                   registers, so a decision issues for the state of two
                                             cycles before, and the request may then wait in the
                                             request queue.
Pool closes during a walk of its list        The walk stops, and its lanes not yet offered go back to
                                             the head of the list.
Device leaves a pool with parked lanes       The pool's list is walked once to its end, open or not.
===========================================  =========================================================

7 Synthesis
===========

The following table gives the figures of ``make synth UNIT=pk_ing_sched
PROFILE=reduced`` and ``PROFILE=full`` at 600 MHz, slow corner, without wire delay.

==========================  ==============  ==============
Figure                      Reduced         Full
==========================  ==============  ==============
Cells                       57,052          72,970
Macros                      0               56 ``fakeregfile_128x64``
Flops                       9,100           8,755
Setup slack, netlist        +512.4 ps       -17.8 ps
Setup slack, repaired       +381.1 ps       +380.6 ps
Failing endpoints           0               0
==========================  ==============  ==============

Every table of 1,024 ports is on macros in the full profile, while the 128-port
tables of the reduced profile are in flops. After repair the worst path of the
reduced profile runs from the walker's active flag through the link address to
the read of the parked-lane links (11 levels and 16 buffers). In the full profile
it runs from the stage 2 pick register through the decision and the push to the
queued bits (13 levels and 15 buffers).

8 Verification
==============

The unit testbench is in ``dv/unit/pk_ing_sched``. ``make`` there builds it
under Verilator with assertions on, in the reduced and the full profile and in
the reduced profile with the RAM wrappers on the macro models, and runs each test
from zero and from random initial flop values. A stand-in for pk_voq and pk_buf
reports eligibility and takes every request. Ten cycles after a request it pops
one packet if the device is ready and its pool open. For a pool that follows a
room it pops packets of 7 cells while the room holds one, three at most, and
keeps pk_buf's turn: the first device refused for room is the only one that may
start until it pops, and the turn is driven on ``i_pool_owner``. It reports the burst 6 to 30 cycles later. A refused burst
is reported 25 cycles after its request with the VOQ still eligible. The
testbench checks that:

- every request is valid three cycles after a cycle in which its device was
  ready and its pool open to it, which covers the two input registers and the
  decision, or under request backpressure, after some such cycle since the
  fourth request before it
- a destination has at most one burst, and no request names a VOQ without packets
- a destination with an eligible class, no burst and a device able to start is
  requested within 4 x VOQ ports + 600 cycles

The following table lists the tests.

================  ==============================================================
Test              Stimulus and check
================  ==============================================================
``shared``        devices 2 and 3 on pool 5 with one and four destination ports:
                  no request while the pool is closed, and the five lanes in the
                  order they were parked once it opens. Then a room of 56 cells,
                  one back every 8 cycles, open from 41: device 3 gets 76 to 84 %
                  of the packets and every port 16 to 24 %, the room is used, at
                  most 5 % of the bursts are refused, and lanes park at most 10 %
                  more often than they are requested
``closed``        devices 2 and 4 on pools 5 and 6, four ports each, bursts of
                  device 2 refused while pool 5 is closed for 20,000 cycles: at
                  most two requests toward it, none and no park after 100 cycles,
                  device 4's request rate within 10 %, every lane back once the
                  pool opens
``device``        a device not ready on an open pool, then ready, and later not
                  ready, then ready with its pool closed, then the pool opened:
                  no request while either holds it back, lanes in parked order
``open_unready``  lanes parked on a closed pool, the device not ready, the pool
                  opened: no request; device ready: lanes in parked order
``move``          lanes parked on a closed pool, the device placed on an open
                  pool: lanes in parked order
``remap``         four lanes parked on a device that is not ready, one flushed
                  and moved to a ready device: the moved lane requested within
                  12 cycles of its event, the others parked again once each and
                  returned in parked order when their device is ready. Then the
                  old device made ready during the walk: every lane requested.
                  Then the same with three lanes parked on a closed pool
``random``        twelve devices with 1 to 12 ports on five pools, random
                  packets, reserved classes, ready bits, placement (with
                  ``POOL_NONE``), pools opened and closed, faster in every other
                  round, turns held by random devices, and request
                  backpressure, in rounds of 2,000 cycles of
                  changes and 3,000 cycles with every device ready and every pool
                  open; every packet is sent by the end
================  ==============================================================

The unit passes Verilator lint and slang in both profiles and reads cleanly in
yosys.

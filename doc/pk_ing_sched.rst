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
device is ready again, so a blocked device holds up no other destination.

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
``i_dev_ready``                in     one bit per device     device has a usable link and queue room
``i_peer_synced``              in     one bit per device     device synchronized
``o_stats``                    out    ``ing_sched_stats_t``  burst started, destination parked, a cycle
                                                             after the decision
=============================  =====  =====================  ===========================================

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
Parked-lane links              2 x VOQ ports   next parked lane of the same device     RAM
Busy, queued per lane          VOQ ports       1 bit each                              flops
Device lists                   devices         head, tail, non-empty                   flops
Request queue                  4               VOQ                                     flops
=============================  ==============  ======================================  ==========

The event pipeline writes both bitmap copies, reads one and applies the event
in a read-modify-write of four stages. The pick pipeline reads the other copy
and the pointers. A destination lane is in at most one FIFO or device list at
a time, so each FIFO holds at most the VOQ port count.

The busy and queued bits stay in flops, because the event and the pick pipeline
both change them in one cycle, which a one-write RAM cannot take. Each change is
decoded per port, and the event reads the pick's change through a port compare,
so a bit costs a few gates at 1,024 ports.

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
3        write of the class pointer
=======  ===================================================================

Stage 2 drops the lane when its destination has a burst running or the lane
has no eligible class, parks it when its device is not ready, and otherwise
pushes the request and marks the destination busy. A request waits in a queue
of four, and a pick starts only when it holds a slot there, so the pipeline
never stalls. From an event on an idle destination to its request takes seven
cycles when the FIFOs are empty.

The push into a lane FIFO is registered at stage 3, a cycle after the lane is
marked queued, so that the pick decision of stage 2 (which can end a burst's
busy mark in the same cycle) does not reach the FIFO write. A lane marked queued
but not yet in its FIFO cannot be picked, which only delays it by one cycle.

5 Parking
=========

Each device keeps a linked list of its parked destination lanes, with head
and tail in flops and the links in a RAM. A search over the devices that are
ready and have parked lanes, pipelined by one register, picks the next device
round-robin. A walker detaches that device's whole list and offers its lanes
to the pick stage one every two cycles, ahead of the best-effort FIFO and
behind the reserved FIFO. A lane whose device has become not ready again is
parked anew.

A lane parked on device d is therefore offered again within two cycles per
lane parked on the ready devices walked before it, plus four cycles, once d
is ready and the reserved FIFO is empty. No step searches a RAM or loops over
the destinations.

6 Requests That Meet
====================

The following table gives the outcome where an event and a pick meet on one
destination.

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
                                             has no eligible class by then.
Park and walk start on one device            The walk waits, and the lane joins the device's list.
Device goes not ready under a decision       The ready bits are registered once, so a request can name
                                             a device that went not ready two cycles before the
                                             decision, and it may then wait in the request queue.
===========================================  =========================================================

7 Synthesis
===========

The following table gives the figures of ``make synth UNIT=pk_ing_sched
PROFILE=reduced`` and ``PROFILE=full`` at 600 MHz, slow corner, without wire delay.
The reduced figures were measured before the table clear and the per-port update
decodes of section 3 went in, and have not been measured since.

==========================  ==============  ==============
Figure                      Reduced         Full
==========================  ==============  ==============
Cells                       52,112          46,359
Macros                      0               56 ``fakeregfile_128x64``
Flops                       8,540           6,866
Setup slack, netlist        +466.3 ps       -120.4 ps
Setup slack, repaired       +342.0 ps       +335.0 ps
Failing endpoints           0               0
==========================  ==============  ==============

The full profile has fewer cells than the reduced one, because every table of
1,024 ports is on macros while the 128-port tables of the reduced profile are in
flops. Its synthesis took 35 minutes on a loaded machine, of which technology
mapping took 378 seconds of processor time. An earlier run of the design before
the changes of section 3 was stopped in technology mapping after 29 minutes.

The worst full-profile path runs from the stage 2 pick register through the
device's tail pointer to the write address of the parked-lane links (9 levels and
21 buffers after repair). No path reported after repair has more than 16 levels.
The request FIFO now holds its oldest entry in a register, so every output port
comes straight from a flop. Neither profile has been synthesized since that change.

8 Verification
==============

pk_ing_sched has no unit testbench in the repository and is covered by the
top-level tests. It passes Verilator lint and slang in both profiles and
reads cleanly in yosys.

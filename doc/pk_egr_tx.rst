=====================================
pk_egr_tx Egress Buffer and Transmit
=====================================

1 Function
==========

pk_egr_tx takes packet beats from pk_reo, stores each packet as a chain of 256-byte
pages in the egress buffer, queues it on its (egress port, class) queue when its
last beat has arrived, and sends it on the host AXI4-Stream. The buffer holds
``BUILD.egr_pages`` pages (1 MiB in the full, 256 KiB in the reduced profile) in the
library's banked page memory.

Input is cut-through per reorder context: beats of different contexts interleave,
each context has at most one packet open, every beat of a packet is full except its
last, and the first beat carries the egress port, class, source system port and
length. A packet is admitted at its first beat if the pages its length needs are
free, and those pages are reserved for it, so an admitted packet never runs out of
pages. A packet that finds too few is dropped and counted as an egress overflow. A
beat with ``eop`` and ``drop`` ends an open packet without queuing it, and its chain is
freed.

The transmitter picks a port round-robin among ports with a queued packet and
``i_xoff`` low, then the highest non-empty class of that port, and sends the whole
packet. It sustains one packet per cycle for packets of up to 128 bytes, from a
single queue as well as from many, and one beat per cycle for longer packets.

2 Ports
=======

The following table lists the ports.

==========================  ===  =========================  =========================================
Port                        Dir  Type                       Use
==========================  ===  =========================  =========================================
``i_cfg``                   in   ``regs_cfg_t``             not used
``i_beat_valid/ready``      in   handshake                  one beat per cycle from pk_reo
``i_beat``                  in   ``egr_beat_t``             beat of a context, see section 1
``o_tvalid/i_tready``       out  handshake                  host AXI4-Stream
``o_tdata``                 out  1,024 bits                 packet bytes from byte 0
``o_tkeep``                 out  128 bits                   all ones except on the last beat,
                                                            contiguous from bit 0
``o_tlast``                 out  1                          last beat of a packet
``o_tuser``                 out  ``egr_tuser_t``            port, class, source system port, on
                                                            every beat
``i_xoff``                  in   32                         per port, no new packet while high
``o_port_occupancy``        out  32 x ``OCC_W``             packet bytes held per port
``o_arrival_valid``         out  pulse                      a packet's first beat was taken
``o_arrival``               out  ``egr_arrival_t``          port, class, source device, length
``o_stats``                 out  ``egr_tx_stats_t``         event pulses, see section 7
==========================  ===  =========================  =========================================

While ``i_rst_n`` is low, ``o_beat_ready`` and ``o_tvalid`` are low. Once ``o_tvalid`` is
high, the beat and its sideband stay until ``i_tready`` takes it. Bytes beyond a
packet's length in its last beat are those written by pk_reo.

3 Microarchitecture
===================

3.1 Input
---------

Each context's open packet is kept in a context table, one one-read one-write RAM
entry per reorder context, holding the admitted and overrun marks, the first, last
and second page, the next beat within the page, pages taken and pages still
reserved, and the packet's port, class, source and length. An open flag per
context sits in flops, so the table needs no clearing after reset. The following
table gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
X0       beat taken, payload into the data FIFO, context table read
X1       pages needed from the length, open flag read
X2       context state (RAM, or the writes of the two cycles before it) and
         open flag (or the write of the cycle before), admission, page taken
         from the pool, page linked, state written back, write command queued
=======  ======================================================================

The write commands leave in order for the page memory, each with its payload. A
packet is queued, and a dropped chain handed to the chain walker, only when its
command reaches the page memory, so every earlier write of the packet has been
taken and no read or reuse of its pages can meet a stale beat. The page memory's
write skid forwards beats that are still waiting.

A pool of up to six pages is taken from the allocator ahead of need. Its pages come
from banks away from the reader at the time they are taken. ``o_beat_ready`` is high
when the data FIFO has room and the pool and the walker queue can serve the beat and
the two beats ahead of it.

3.2 Admission
-------------

A counter holds the pages neither in use nor promised: free pages less the pages
reserved by admitted packets still arriving. A first beat is admitted when the
pages its length needs, ceil(length / 256), do not exceed the counter, and the
counter falls by that number at once, so back-to-back first beats see each other.
Freed pages and the unused reservation of a packet that ends early or is dropped
come back a cycle later.

3.3 Queues
----------

Each of the 256 queues is two sub-lists that take packets in turn, so a sub-list is
popped at most every other cycle and the two-cycle read of its next pointer returns
in time. Heads, tails, counts and parities are flops. Packets are linked through a
packet-next RAM, and a descriptor RAM indexed by the first page holds length,
source and second page, written at the packet's last beat. The following table
gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
S0       port round-robin over ports with packets and xoff low, highest class,
         counts and parities updated for the pop and the enqueue
S1       head of the popped sub-list (flops, or the next pointer returning now),
         next-pointer and descriptor reads, enqueue linked
S3       descriptor data, packet into the packet FIFO (six entries)
=======  ======================================================================

A pop leaves its sub-list empty when the queue held at most two packets, and an
enqueue finds its sub-list empty when the queue held at most one, counting the other
operation of the same cycle. The count flags are prepared for both outcomes of the
pop, so the selection only drives the last multiplexer.

3.4 Reader and transmit
-----------------------

The reader takes one packet from the packet FIFO and reads one beat per cycle while
the output FIFO (eight beats) has room for every read in flight. The chain is
followed one page ahead: reading the first beat of page *k* asks for the page after
page *k* + 1, which returns before page *k* + 1 ends. The first and second pages come
with the descriptor, so a packet starts without a bubble. The bank of the next page
to be read, or of the next packet's first page, is published to the allocator. A
page is freed when its last beat's data returns. Read metadata (byte count, last,
sideband, page to free) waits in a FIFO beside the fixed read latency.

``i_xoff`` is registered and sampled when a packet is selected at S0. Packets already
selected still start: at most 15 of them. The pop stages and the packet FIFO hold
six between them, because a pop needs a free FIFO entry for every packet in the
stages, the reader holds one, and the beats read from the page memory and waiting
in the output FIFO are at most eight.

3.5 Dropped chains
------------------

A drop beat of an admitted packet passes the write commands like any beat, then
hands the first page and the page count to the chain walker. The walker reads each
page's next pointer before it frees the page, using read slots and free cycles the
reader leaves unused, and takes three to four cycles per page. The unused reservation
returns to the admission counter, and the port's occupancy falls by the length.

3.6 Occupancy and arrival report
--------------------------------

The occupancy of a port rises by the packet's length when its first beat is
admitted, and falls when the reader issues its last beat or when it is dropped. So an
open packet is charged at its full length from its first beat. Events pass two
register stages to the counters. The arrival report of a first beat, admitted or
not, leaves in the cycle the occupancy first includes the packet, which pk_egr_sched
relies on.

4 Memories and sizes
====================

The following table gives the storage for the full and the reduced profile.

=========================  ==========================  ==========================  ==============
Storage                    Full                        Reduced                     Kind
=========================  ==========================  ==========================  ==============
page memory                4,096 pages x 256 bytes     1,024 pages x 256 bytes     ``pk_page_mem``
context table              1,024 x 87                  128 x 81                    RAM 1r1w
page-next pointers         4,096 x 12                  1,024 x 10                  RAM 1r1w
packet-next pointers       4,096 x 12                  1,024 x 10                  RAM 1r1w
descriptors                4,096 x 38                  1,024 x 36                  RAM 1r1w
queue heads and tails      256 x 4 x 12                256 x 4 x 10                flops
queue counts and flags     256 x 18                    256 x 16                    flops
open flags                 1,024                       128                         flops
data and output FIFOs      6 + 8 beats                 as full                     flops
=========================  ==========================  ==========================  ==============

5 Rates
=======

The input takes one beat per cycle, stalled only by a full write path in the page
memory or an empty page pool. The transmitter sends one packet per cycle for packets
of up to 128 bytes and one beat per cycle otherwise, with ``i_tready`` high. Both hold
for a single context and a single queue.

6 Requests that meet
====================

The following table gives the outcome where requests meet on one resource.

==================================================  ==========================================
Case                                                Outcome
==================================================  ==========================================
beats of one context in successive cycles           each sees the state the one before left
enqueue and pop of one queue in one cycle           both done; a pop that empties the
                                                    enqueue's sub-list leaves the new packet
                                                    as its head
drop beat while the packet's writes are queued      the chain is freed after those writes
reader and chain walker on the next-pointer RAM     the reader goes first
reader and chain walker on the free port            the reader goes first
first beat on a context with a packet open          protocol error: the old chain is freed,
                                                    the new packet discarded, assertion
                                                    ``a_context_protocol``
packet longer than its length field                 dropped at its last beat, chain freed,
                                                    assertion ``a_no_overrun``
==================================================  ==========================================

7 Statistics
============

The following table gives the statistics pulses.

===================  ================================================================
Field                Event
===================  ================================================================
``pkt_sent``         last beat of a packet taken by the host
``drop_overflow``    first beat refused for lack of pages
``pkt_aborted``      drop beat closing a packet, admitted or not
===================  ================================================================

8 Verification
==============

pk_egr_tx has no unit testbench in the repository, and the top-level tests cover it.
During design it was run against a throw-away self-checking bench: random contexts,
lengths from 1 to 9,216 bytes, drop beats, host backpressure and random xoff, from
zero and from random initial state. It checked byte-exact delivery in order per
queue, the overflow and abort counts, and that every page and every byte of
occupancy came back. With the input always valid it measured one 64-byte packet per
cycle from one context to one queue and one beat per cycle for 9,216-byte packets.
The xoff limit of section 3.4 was not measured.

The reduced fabric build was synthesized with the project flow (``syn/Makefile``)
and timed at the slow corner with ideal clocks: 343,382 cells and 58 macros, worst
setup slack +203.1 ps as synthesized and +466.0 ps after electrical repair. The run
needs ``SYNTH_MEMORY_MAX_BITS=65536``, because the flop FIFOs of the payload
(6 x 1,024 bits) and of the output (8 x 1,053 bits) are wider than the flow's
default memory limit. Neither layout nor the full profile was run.

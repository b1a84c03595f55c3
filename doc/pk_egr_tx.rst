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
packet. xoff is checked a second time when the packet's first beat is about to be
read, and a packet of a port in xoff is held back unread until the port resumes.
The transmitter sustains one packet per cycle for packets of up to 128 bytes, from
a single queue as well as from many, and one beat per cycle for longer packets.

2 Ports
=======

The following table lists the ports. Every output comes from a flop. The top
level gates ``o_tvalid`` with ``i_rst_n``, so that the host stream is idle from
the first cycle of a reset.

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
``o_port_occupancy``        out  32 x ``OCC_W``             allocated bytes per port, section 3.6
``o_arrival_valid``         out  pulse                      a packet's first beat was taken
``o_arrival``               out  ``egr_arrival_t``          port, class, source device, length
``o_stats``                 out  ``egr_tx_stats_t``         event pulses, see section 7
==========================  ===  =========================  =========================================

While ``i_rst_n`` is low, ``o_beat_ready`` and ``o_tvalid`` are low. Once ``o_tvalid`` is
high, the beat and its sideband stay until ``i_tready`` takes it. Bytes beyond a
packet's length in its last beat are those written by pk_reo. The bound on packets
that start after xoff is given in the interface specification (section 4.2) and
derived in section 3.4.

3 Microarchitecture
===================

3.1 Input
---------

Each context's open packet is kept in a context table, one one-read one-write RAM
entry per reorder context, holding the open flag, the admitted and overrun marks,
the first, last and second page, the next beat within the page, pages taken and
pages still reserved, and the packet's port, class, source and length. A beat reads
its entry at X0 and writes it back at X2, and the writes of the two cycles before
are forwarded. The table is cleared by a walk over the contexts after reset.
The following table gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
X0       beat taken, payload written to its write slot, context table read
X1       pages needed from the length
X2       context state (RAM, or the writes of the two cycles before it),
         admission, page taken from the pool, page linked, state written
         back, write command written to the beat's slot
I        oldest slot not yet issued: payload and command read, at X1 at the
         earliest
W1       wait for the RAMs
W2       write presented to the page memory, command committed or refused,
         at X3 at the earliest
=======  ======================================================================

Every beat takes the next of 16 write slots at X0 and keeps it until its command
commits. Payload and command sit in two one-read one-write RAMs addressed by slot,
and both are read only when the command is issued, so no beat-wide register holds
a beat between X0 and the page memory. Commands issue in slot order, one per cycle,
as soon as the payload is written. A slot issued at X1 or X2 finds its command in
the X2 result registers at W2 instead of the RAM, so an input that keeps up
commits each beat at X3. A write that the page memory refuses at W2 is issued
again from its slot in the next cycle, and the command behind it in W1 is dropped
and issued again after it, which costs two cycles. A command without a write commits at once, and a chain
release waits at W2 for room in the walker queue. A packet is queued, and a
dropped chain handed to the chain walker, only when its command commits, so every
earlier write of the packet has been taken and no read or reuse of its pages can
meet a stale beat. The page memory's write skid forwards beats that are still
waiting.

A pool of up to six pages is taken from the allocator ahead of need. Its pages come
from banks away from the reader at the time they are offered. The allocator offers
from a register (pk_buf Ingress Buffer, section 8), and the pool takes the offered
page in every cycle in which it has room. ``o_beat_ready`` is a
flop. It is set when a write slot and a pool page are free for the beat of the next
cycle, counting the beat taken in the current cycle and the two beats ahead of it
for the pool, and none of the current cycle's commits or frees. It stays low after
reset while the queue totals (256 cycles, section 3.3) and the context table (one
cycle per context, 128 in the reduced and 1,024 in the full profile) are cleared.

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
popped at most every other cycle. The selection reads a level per queue, which is
its packet count up to six, or seven for seven or more, kept in flops because every
queue is read at once. The flags the pop pipeline needs (non-empty, at most one, at
most two) follow from the level. An enqueue raises the level and a pop lowers it,
except at the top level, where a pop leaves it and asks for the exact count. Exact
counts are wrapping totals of enqueues and of pops per queue, each total updated by
its own read-modify-write pipeline in a one-read one-write RAM, with the two writes
before it forwarded. The enqueue totals are kept twice, so that the pop pipeline
has its own read port. An enqueue is taken by the queues two cycles after its
command commits, when its total has been read, so that its level step and its
total write fall in one cycle. A pop reads both totals at S1. At S3 the difference
is taken with the enqueues and pops of the cycles before that the reads missed,
all from registers. At S4 the operations of the S3 cycle are added and the level
is set, and the level logic applies the operations of the S4 cycle on top, so no
late select enters the arithmetic. The level therefore comes back five cycles
after the pop, so at most four pops of a queue are unresolved at a time, and a
queue at the top level holds at least three packets. The flags are exact at every
level. The totals RAMs are cleared by a walk over the 256 queues after reset, and
no beat is taken during the walk.

The sub-list of an enqueue is the low bit of the queue's enqueue total before it,
and the sub-list of a pop is the low bit of its pop total, known at S3. No
per-queue parity is kept in flops. A pop leaves its sub-list empty when the queue
held at most two packets, and an enqueue finds its sub-list empty when the queue
held at most one, counting the other operation of the same cycle. Tails are a
one-read one-write RAM addressed by (queue, sub-list). Packets are linked through
a packet-next RAM, and a descriptor RAM indexed by the first page holds length,
source and second page, written at the packet's last beat.

An enqueue reads the old tail and writes the new one in the same cycle, which
returns the old word, and writes the link into the old tail two cycles later. A
pop reads that link no earlier than three cycles after the enqueue, so it always
finds it. When the enqueue finds its sub-list empty, the new page is the head.

A head is written at an enqueue into an empty sub-list and when a pop advances
the sub-list, which would be two writes in one cycle. The heads therefore have a
RAM for each writer, one per sub-list and addressed by queue, so that S1 reads the
heads of both sub-lists before the pop's sub-list is known. Every head word
carries a tag bit, and the enqueue RAM holds the current head while its tag
differs from the pop RAM's. An enqueue into an empty sub-list writes the inverse
of the pop tag. A pop that writes a head copies the enqueue tag it read at S1,
which no enqueue can have changed in between, because the sub-list stays
non-empty. The enqueue reads the pop tag from a copy of its own, together with
its total, and takes the pop head writes of the two cycles before its head write
from registers. The pop RAMs and the copy are cleared with the totals after reset.
The following table gives the pop stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
S0       port round-robin over ports with packets and xoff low, highest class,
         levels updated for the pop and the enqueue
S1       head RAMs of both sub-lists and, for a held packet, the held list
         read; sub-list emptied or not, from the level; totals read
S2       wait for the RAMs
S3       sub-list from the pop total, head chosen by the tags, next-pointer
         and descriptor reads, pop total written, difference of the totals
         taken
S4       wait for the RAMs, level set from the exact count after a pop at
         the top level
S5       next pointer written as the new head, packet into the packet FIFO
=======  ======================================================================

A pop that returns its next pointer at S5 hands it to the next pop of the same
sub-list if that pop is in S1 to S3, and then does not write it. Pops of a queue
take its sub-lists in turn, so a younger pop of the same queue is on the same
sub-list when an odd number of pops of that queue lie between the two in the
pipeline, which is known before the younger pop's own sub-list is. Only the last pop
of a burst writes the head RAM, so no stale head can land after an enqueue has
set a new one, and a pop that follows two cycles behind another of its sub-list
takes the pointer in the cycle it returns.

3.4 Reader, xoff and transmit
-----------------------------

The reader takes one packet from the packet FIFO and reads one beat per cycle while
the output path has a credit for every read in flight. The chain is followed one
page ahead: reading the first beat of page *k* asks for the page after page *k* + 1,
which returns before page *k* + 1 ends. The first and second pages come with the
descriptor, so a packet starts without a bubble. The bank of the next page to be
read, or of the next packet's first page, is published to the allocator. A page is
freed when its last beat's data returns. Read metadata (byte count, last,
sideband, page to free) moves in a three-stage pipeline beside the page memory,
which returns every read exactly three cycles after it.

``i_xoff`` is registered once, and the register serves both the selection at S0 and
the reader. Before the reader issues a packet's first beat it checks the register
again. A packet of a port in xoff is not read. It is handed back to the queue unit
and appended to its port's held list, an eight-entry ring per port in a
one-read one-write RAM. While a port's held list is not empty, the selection offers
the port's held packets, oldest first and one at a time, and nothing from its
queues, and the reader also holds back every packet of the port that it meets that
did not come from the list. A held packet that meets xoff again stays at the head of
its list. It leaves the list when its first beat is read. The held packets are older
than anything still in the port's queues, so the order per queue is kept. A port
that resumes sends its held packets one per pass through the pop pipeline and the
reader, at most one every eight cycles, and then returns to full rate.

A list never holds more than eight packets. A port's packets are appended only
from the pop pipeline and the packet FIFO, which hold seven between them, and from
the reader, which holds one, and no new packet of the port is popped from its
queues while its list is not empty.

Read data goes to the output register that drives the host stream. A returning
beat is loaded at once when nothing older waits and the register is empty or
being taken. Otherwise it waits, with its sideband, in a skid register or in a
store of six words. The three loads of the output register exclude each other, so
its next word is an AND-OR of the skid register, the store, the returning beat and
its own word under one-hot selects, with no priority select per bit. The store is a one-read one-write RAM used without its output
register. Its head word is read in the cycle before it is loaded, and the read
address already follows the current cycle's load, so the store gives one word per
cycle. A word written in a cycle can only be read in the next one, so a beat that
would be the only word in the store goes to the skid register instead, which is
loaded ahead of the store. Beats therefore leave in read order with no gap on the
stream while any of them waits.

A read takes an output credit and holds it until its beat is loaded into the
output register. The following table gives the cycle of that load, counted from
the read, on each path, which is also the number of cycles the credit is held.

===============================  ============  =================================
Path                             Load cycle    Steps after the page memory
===============================  ============  =================================
direct                           3             loaded as the data returns
skid register                    4             one cycle in the register
store                            5             written, read, loaded
===============================  ============  =================================

A read needs a free credit in its own cycle, so six credits keep one beat per
cycle on every path. The store never holds more words than there are credits, so
it is six words deep.

The xoff bound follows from the credits. Let xoff be sampled high at edge E. No
first beat of the port is read from the cycle that begins at E on. Beats read
before E that are presented at E or later are at most six: the credited beats at
E, and a beat loaded into the output register in the cycle before E, whose credit
was free by then. A beat already presented before E is either a continuation or a
start before E. So at most six packets start after E, and their first beats are
among the first six new beats on the stream. The last read before E returns by
the third cycle, and no waiting beat is held back, so with ``i_tready`` high from
E on the last of them appears no later than the seventh cycle, behind the beat
that was on the stream at E and five others.

3.5 Dropped chains
------------------

A drop beat of an admitted packet passes the write commands like any beat, then
hands the first page, the page count and the port to the chain walker through a
queue of four entries. The walker reads each page's next pointer before it frees
the page, using read slots and free cycles the reader leaves unused, and takes
three to four cycles per page. The walker's ready is a flop loaded with the idle
state it will have in the next cycle, and it is low from the first edge of reset.
The unused reservation returns to the admission counter.

3.6 Occupancy and arrival report
--------------------------------

The occupancy of a port is the number of pages held for the port's packets times
256. A packet is charged ceil(length / 256) pages at the first beat that admits it.
Pages it never took are released when it closes (a packet shorter than its length
field) or is dropped, and every page it took is released when the reader or the
chain walker frees it. Each page is released exactly once, so the occupancy of a
port with nothing buffered is zero. A first beat that is not admitted charges
nothing. An admission, a returned reservation and a page free can occur in one
cycle. They are registered, merged into at most three signed changes for distinct
ports (events of one port add up in one change), and registered again, and each
port's counter then adds the change for its port. The arrival report is delayed
to leave in the cycle the occupancy first includes the packet, which pk_egr_sched
relies on.

Held packets stay in the buffer, so they stay in the occupancy.

4 Memories and sizes
====================

The following table gives the storage and the loop that sets each depth.

======================  ===============  ===============  ===========  =================================
Storage                 Full             Reduced          Kind         Depth from
======================  ===============  ===============  ===========  =================================
page memory             4,096 pages      1,024 pages      page memory  buffer size
context table           1,024 x 88       128 x 82         RAM 1r1w     one entry per reorder context
page-next pointers      4,096 x 12       1,024 x 10       RAM 1r1w     one per page
packet-next pointers    4,096 x 12       1,024 x 10       RAM 1r1w     one per page
descriptors             4,096 x 38       1,024 x 36       RAM 1r1w     one per first page
queue tails             512 x 12         512 x 10         RAM 1r1w     one per sub-list
queue heads, enqueue    2 x 256 x 13     2 x 256 x 11     RAM 1r1w     one per sub-list, with tag
queue heads, pop        2 x 256 x 13     2 x 256 x 11     RAM 1r1w     one per sub-list, with tag
pop tag copies          2 x 256 x 1      2 x 256 x 1      RAM 1r1w     one per sub-list
queue levels            256 x 3          256 x 3          flops        read by every selection
enqueue totals, twice   2 x 256 x 13     2 x 256 x 11     RAM 1r1w     one per queue
pop totals              256 x 13         256 x 11         RAM 1r1w     one per queue
held lists              256 x 15         256 x 13         RAM 1r1w     8 per port, section 3.4
write slot payloads     16 x 1,024       as full          RAM 1r1w     section 4.1
write slot commands     16 x 43          16 x 39          RAM 1r1w     as the payloads
page pool               6                as full          flops        three beats, each may take a
                                                                       page, plus the refill delay
packet FIFO             7 x 59           7 x 55           RAM FIFO     six cycles from pop to FIFO
                                                                       exit, plus one
read metadata           3 stages         as full          flops        page memory read latency
output store            6 x 1,053        as full          RAM 1r1w     output credits, section 3.4
skid register           1 beat           as full          flops        store write-to-read cycle
output register         1 beat           as full          flops        host stream from a flop
======================  ===============  ===============  ===========  =================================

The packet FIFO is ``pk_fifo_ram``, a one-read one-write RAM behind four prefetch
registers. The heads, the pop tag copies, the held lists, the totals, the write
slot commands and the packet FIFO are below the 4,096-bit limit and are put on macros with the wrapper's
``FORCE_MACROS`` option, because the macros cost less than the flops and their
read multiplexer. The output store holds a beat and its sideband in each word.

4.1 Write slot depth
--------------------

A beat holds its write slot from X0 until its command commits at W2, which is X3
when the input keeps up. The ready flop counts the beat taken in its own cycle and
ignores that cycle's commit, so five slots keep one beat per cycle. Each write that
the page memory refuses delays the commits by two cycles. Sixteen slots let the
input run through five refusals in a row, and they fill the 32-word register-file
macros that eight slots would take as well.

4.2 Queue level range
---------------------

A pop at the top level has its level set again at S4, in the fifth cycle after
the pop. A queue at the top level therefore has at most four unresolved pops
(those of the four cycles before), and holds at least seven less four packets.
The flags read at S1 and by the enqueue need exact answers up to two packets, so
the top level must be at least seven, which three bits hold.

5 Rates
=======

The input takes one beat per cycle, stalled only by refused page-memory writes, at
two cycles each, or an empty page pool. The transmitter sends one packet per cycle for packets
of up to 128 bytes and one beat per cycle otherwise, with ``i_tready`` high. Both hold
for a single context and a single queue. Held packets are sent at most one in
eight cycles.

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
pops of one sub-list two to four cycles apart       the later pop takes the earlier one's
                                                    next pointer, the earlier writes no head
head written by enqueue and by pop in one cycle     different RAMs and sub-lists, assertion
                                                    ``a_one_head_write``
pop head write in the two cycles before an          its tag is forwarded to the enqueue
enqueue fills the same sub-list
packet of a port in xoff at the reader              held, appended to the port's held list
packet of a port with held packets at the reader    held, appended behind them
held packet at the reader with xoff high again      stays at the head of the held list
drop beat while the packet's writes are queued      the chain is freed after those writes
write refused by the page memory                    issued again from its slot, the command
                                                    behind it issued again after it,
                                                    assertion ``a_commit_in_order``
enqueues and pops of a queue while its exact count  counted into the count at S3 and S4,
is on its way                                       which sets the level, assertion
                                                    ``a_exact_count``
beat returning while older beats wait for the       behind them, in the skid register or the
host                                                store, assertion ``a_return_placed``
admission, returned reservation and page free of    merged into one occupancy change,
one port in one cycle                               assertion ``a_occ_changes_distinct``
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

The unit testbench (``make -C dv/unit/pk_egr_tx``) drives pk_egr_tx alone at the
reduced profile. Its reference model is a list per (port, class) of the packets
closed without a drop beat, in the order their last beats were taken. It checks
every delivered packet against the head of its list, byte for byte, with its length,
sideband and ``o_tkeep``, every arrival report against the first beats taken, the
occupancy at each arrival, the statistics pulses, and that every page and every
byte of occupancy has come back at the end. It checks the xoff bound of the
interface specification (packets, beats and cycles) for every xoff interval. The
driver keeps the buffer below its size, so the overflow drop is not exercised.

The following table gives the phases of each run.

======================  ================================================================
Phase                   Traffic
======================  ================================================================
64-byte rate            one context and one queue, 2,000 packets, ready always high
128-byte rate           as above with 128-byte packets
9,216-byte rate         as above with 9,216-byte packets
random                  eight contexts, four ports, lengths 1 to 9,216, drop beats, input
                        bubbles, 80 % ready, random xoff
xoff one queue          64-byte packets from one context to one queue, random xoff
xoff short packets      64-byte packets from two contexts to four ports, random xoff
xoff backpressure       eight contexts, 40 % ready, random xoff, drop beats
======================  ================================================================

Three runs are made: two with the RAM wrappers in flops (one from zero, one from
random initial state) and one with the ASAP7 macro models (``PK_MACRO_MODELS``). The
following table gives the measured results, which are the same in every run.

===========================================  ===========================================
Measurement                                  Result
===========================================  ===========================================
64-byte packets, one queue                   2,000 packets in 2,000 cycles
128-byte packets, one queue                  2,000 packets in 2,000 cycles
9,216-byte packets, one queue                2,000 packets in 143,932 cycles (72.0 each)
most packets started after xoff              6
latest start after xoff, ready high          seventh cycle
===========================================  ===========================================

The top-level tests cover pk_egr_tx in the system, ``xoff_hold`` among them.

9 Synthesis
===========

The unit is synthesized and timed with ``make synth UNIT=pk_egr_tx PROFILE=reduced``
and ``PROFILE=full`` at the slow corner with ideal clocks, with the flow's default
memory limit of 4,096 bits. The following table gives the results, with the
previous design for comparison. Layout was not run.

===============================  ==============  ==============  ==============  ==============
Figure                           Reduced         Full            Reduced         Full
                                                                 (previous)      (previous)
===============================  ==============  ==============  ==============  ==============
cells, macros included           52,184          60,002          62,330          70,086
macros                           237             347             237             347
flops                            8,216           8,537           8,212           8,533
worst slack as synthesized       -62.4 ps        -1,669.2 ps     -568.4 ps       -1,655.4 ps
worst slack after repair         +321.3 ps       +248.9 ps       +310.9 ps       +313.3 ps
logic levels of the worst path   17              18              16              17
===============================  ==============  ==============  ==============  ==============

The previous design selected the page memory's output word and the host register's
next word with priority selects on binary or ranked conditions, which cost about
8 cells per bit for the five sources of the page memory and about 6 per bit for
the host register. Both selects are now AND-OR trees under one-hot selects that are
registered or mutually exclusive by construction, about 2.5 cells per bit, which
takes about 10,000 cells off. The abort ready became a flop, and the allocator's
offer is registered, which adds a few flops.

At both profiles the worst paths after repair start at a queue level and end at
a level, the pop stage registers or the held-list flags. The full profile has
less slack there (+248.9 ps against +321.3 ps) with one more logic level, from
the same RTL.

The largest parts left at the reduced profile are the per-bank write selects of the page memory (about 9,400 cells),
the 256 queue levels with their update logic (about 8,200), the pop stage
registers (about 3,600), the page memory's output register with its select
(about 3,600), the host register (about 3,500) and the skid register (about
3,400). The large negative slack as synthesized at the full profile is the
unbuffered fanout of the pop stage's queue register (``tot_deq_w2_qid_r``) into
the read addresses of the table macros, which repair removes.

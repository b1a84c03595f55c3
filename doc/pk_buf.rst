=====================
pk_buf Ingress Buffer
=====================

1 Function
==========

pk_buf stores every admitted packet once, as a chain of 256-byte pages, and
queues one descriptor per unicast packet or multicast replica on its VOQ. A
burst from pk_voq pops whole packets from one VOQ while the burst's balance
stays positive, streams their bytes to pk_seg and reports what it took. A
multicast chain is shared by its replicas and freed by the last of them to be
read. A flush empties a VOQ at the pop rate and frees its pages.

The unit runs at one beat written, one beat read, one descriptor enqueued and
one packet popped in every cycle. One VOQ of 64-byte packets yields one
packet per cycle, and a burst follows the previous one with no idle cycle.

2 Ports
=======

The ports match the instance in ``pk_fic``. The following table lists them.

=========================  ===  =================  ============================================
Port                       Dir  Type               Function
=========================  ===  =================  ============================================
``i_cfg``                  in   ``regs_cfg_t``     only ``pkt_overhead`` is used
``i_wr_valid/o_ready``     in   handshake          beats of admitted packets from pk_ing_rx
``i_wr``                   in   ``buf_wr_t``       beat, ``sop``, ``eop``, ``abort`` with eop
``o_wr_done_valid``        out  valid only         one cycle after the eop beat
``o_wr_done``              out  ``buf_wr_done_t``  first page, page count, aborted
``o_free_pages``           out  15 bits            free pages of the page memory
``o_free_descs``           out  15 bits            free descriptors
``o_page_rel_valid``       out  valid only         one per popped descriptor, in pop order
``o_page_rel``             out  ``page_rel_t``     pages are non-zero for the freeing reader
``i_desc_valid/o_ready``   in   handshake          descriptors from pk_voq
``i_desc``                 in   ``desc_enq_t``     one per packet or replica
``i_burst_valid/o_ready``  in   handshake          bursts and flushes from pk_voq
``i_burst``                in   ``burst_t``        VOQ, signed balance, destination, flush,
                                                   destination's generation
``o_rpt_valid``            out  valid only         one per burst, in burst order
``o_rpt``                  out  ``burst_rpt_t``    packets, bytes, cost, empty, flush
``o_seg_valid/i_ready``    out  handshake          beats to pk_seg
``o_seg``                  out  ``seg_beat_t``     packet bytes from byte 0, one beat per cycle,
                                                   with the generation of the packet's burst
``i_peer_reset_valid``     in   pulse              a peer device has reset
``i_peer_reset_dev``       in   device id          device of the reset
``o_stats``                out  ``buf_stats_t``    one pulse per popped or flushed descriptor
=========================  ===  =================  ============================================

Every output comes straight from a flop. ``o_wr_ready``, ``o_desc_ready`` and
``o_burst_ready`` are flops loaded with the value their conditions take in the
next cycle, so a beat, descriptor or burst is taken in every cycle in which its
valid and ready are both high. Every ready and valid output is low from the first
clock edge of reset.

3 Write Side
============

A packet takes a new page at its first beat and at every odd beat after it,
and a page's two beats sit in one bank of ``pk_page_mem``. Each new page is
linked behind the previous one in the page chain table. The beat after
``eop`` starts a new packet.

``o_wr_ready`` holds the write side's conditions for the next cycle: a free slot
in the page memory's write skid, an offered page if the next beat starts a page,
and no abort drain in progress if it starts a packet. The page memory gives the
next value of its write ready and of its offer (section 8), and the write side
knows from the beat it takes whether the next beat starts a page. The ready is
therefore exact, and beats are taken at one per cycle while the page memory has
room and pages. No beat is taken that the page memory cannot write in the same
cycle, so the write input needs no skid of its own.

A beat with ``eop`` and ``abort`` ends the packet as usual, and
``o_wr_done.aborted`` is set. The pages of the packet, which the writer keeps
in a list of up to 36 entries, are then freed one per cycle. While that drain
runs, the next packet's first beat is held, and the reader holds back beats
that would free a page, so the drain ends within the page count plus two
cycles.

4 Descriptors and VOQ Lists
===========================

4.1 Lists
---------

A VOQ list is kept as two interleaved sub-lists. Element n of a VOQ, counted
from zero since reset, goes to sub-list n mod 2, and the dequeue engine pops
the elements in order, so it alternates between the sub-lists. The link of
element n, written when element n + 2 is enqueued, is therefore read two
cycles before element n + 2 is due, which matches the table read latency.

The list state is split by writer. The enqueue pipeline owns the enqueue
count, the two tails and the two firsts. The dequeue engine owns the dequeue
count and the two sub-list heads. An element whose sub-list is empty when it
is enqueued, counting every pop up to the previous cycle, is recorded as that
sub-list's first. Any other element is linked behind the sub-list's tail. A
sub-list head written by the dequeue engine is marked invalid when the next
element had not been linked, and the engine then takes the sub-list's first.

A link carries the next descriptor, its cost (length plus ``pkt_overhead``, 15
bits) and its cell count R (section 5.3, 6 bits), so the pop stage subtracts the
cost of the head and checks its room without waiting for the descriptor record.

4.2 Enqueue pipeline
--------------------

The following table gives the enqueue stages.

=======  =========================================================================
Stage    Action
=======  =========================================================================
0        handshake, descriptor allocation, read of list state and dequeue count
1        cost computed from length and ``pkt_overhead``
2        list state and dequeue count known, first or link decided, R found
         from the cost
3        writes of list state, engine view, descriptor record, link, replica count
=======  =========================================================================

Descriptors are allocated from a counter of never-used descriptors until it
reaches the descriptor count, then from the free list FIFO. ``o_desc_ready``
is low while none is free. The free list shows a descriptor whenever it holds one,
so the ready is computed from its count.

5 Dequeue Engine
================

5.1 Bursts
----------

An accepted burst reads the engine's view of its VOQ (dequeue count, both
heads, enqueue count, both firsts) and waits in one of four slots. The view
in a slot follows every later write to that VOQ, so a burst can start from
any slot at once. When the active burst finishes, the next slot becomes
active in the following cycle. A burst of the VOQ that has just finished
continues from the live state instead, because the slot's copy lags the last
pops by up to two cycles.

The active burst pops element m when the list holds it, the remaining balance
is positive (or the burst is a flush), the packet queue has room, and its cell
pool takes the packet (section 5.3). The balance is kept minus one, so
the test is its sign bit, and each pop subtracts the packet's cost. The burst
finishes in the cycle of a pop after which the balance is not positive, no
further element is known or its pool takes no more bursts, or in the cycle in
which it cannot pop for those reasons. The report follows three
cycles later, with ``empty`` set when the list held no further element.
``packets`` is 16 bits, so a burst's balance must stay below 65,535 minimum
packet costs.

5.2 Peer resets
---------------

The engine keeps a 3-bit generation per device in flops, cleared at reset and
advanced by every ``i_peer_reset_valid`` for the device, the same count as
pk_voq's. A burst carries its device's generation as pk_voq read it
(``burst.gen``). One cycle after its acceptance the burst's tag is compared
with the engine's generation of its device, and from then on a reset of the
device marks the burst wherever it waits: in the acceptance stages, in a slot or
as the active burst. A marked burst pops nothing. A reset therefore stops the
active burst of its device from the cycle after the pulse on, and a burst
accepted after the reset but tagged before it takes no packet. The stopped
burst finishes in its next cycle and reports what it popped, so the VOQ's
totals in pk_voq count those packets as dequeued. The packets left on the VOQ
wait for the peer-reset flush or for a burst of the new generation. Flushes are
never marked.

A packet carries its burst's tag through the reader to ``o_seg.gen``. Packets
popped before the reset are read and freed as usual and are discarded by pk_seg,
which keeps the same generations (pk_seg document, section 6). The last packet
popped by a stopped burst carries no ``burst_end``.

5.3 Cell pools
--------------

Every packet popped toward a destination holds room for its cells in one of
pk_ftx's queues, its pool (pk_ftx document, section 3.3), so pk_ftx takes every
cell in the cycle it comes and no destination holds up the others. The engine
keeps the room of every pool, reserves a packet's cells at its pop and gets them
back from pk_ftx and pk_seg.

A packet reserves R = ceil((cost + 8) / 236) cells, which covers its length, its
8-byte packet header and at most one cell more than the packet fills, because the
cost (length plus ``pkt_overhead``) is never below the length. R is at most
``PKT_CELLS_MAX`` (41). A burst takes its pool from ``i_dev_pool`` when it is
accepted. Its first packet is popped only while the pool is live
(``i_pool_live``), is still its device's and has room for R, and no other device
holds the pool's turn. Every pop needs room for its R.

A link pool (pool 1 + groups + l, fabric build only) takes smaller bursts, because
pk_ftx holds a device that moves between links until its old link has at most K
(11) cells more ahead of it than the new one (pk_ftx document, section 3.3). On a
link pool the first packet of a burst needs the pool open, with room for 41 cells,
instead of room for its own R. Every later packet also needs its R within the
burst's budget, which is 22 cells less the cells of the packets popped before it.
A first packet larger than the budget is popped alone. A burst of 1,500-byte
packets (7 cells) therefore stops after three packets and 21 cells, and a
9,216-byte packet (40 cells) goes in a burst of its own. A link pool takes a new
burst only once it has drained to 15 cells or fewer, so it holds at most 37 cells
unless the burst's first packet is larger than 22 cells. The group and loopback
pools have no budget and no open start.

The room and the budget shrink only at a pop, so a burst that stops short of
either stops in the cycle after its last pop, and that packet, still in stage B,
takes the burst end. A pop after the pool has stopped being live or its device's
ends the burst at that packet. The room is kept for the active burst in a register
that includes the pop of the cycle before, so the check has no lag, and returns
are seen two cycles after pk_ftx releases a slot, which only makes it
conservative. R is found from the cost at enqueue and kept in the link, so the pop
compares it with the room and the budget for both candidate heads, next to the
balance subtraction. The budget is a register loaded with 22 when a burst becomes
active and lowered by the R of each pop. The room, liveness and turn of the next
burst are registered for the active and the waiting burst alike and picked by the
load. Flush pops reserve nothing.

Because a pop on a group or loopback pool needs room only for its own packet,
devices with small packets could keep the pool below the 40 units that a
9,216-byte packet needs at the reset ``pkt_overhead`` for as long as they have
traffic. A turn per pool prevents this. A link pool starts no burst below 41
units, and there the turn gives the owner the first start once the pool opens. A
burst that finds no room for its first packet, or a link pool that is not open,
makes its device the owner of the pool's turn, if the pool has no owner. While the
turn is held, a burst of another device ends at once with no packet, so the pool's
units come back until the owner's packet fits, and the owner's next burst starts.
Bursts that started before the turn run on to their end.

A turn ends on one of the events in the following table. An event of the first
five rows is taken into a register and compared with the owner in the next cycle,
so the turn ends at the second clock edge after the event, and a burst of another
device that becomes active from then on can start.

======================  ==========================================================
Seen at                 Event
======================  ==========================================================
active burst            first packet popped by a burst of the owner, on any pool
active burst            a burst of the owner ends with no packet for a reason other
                        than room: list empty, balance not positive, stale
                        generation, pool not live or no longer the device's
``i_peer_reset_valid``  peer reset of the owner's device
burst acceptance        flush of one of the owner's VOQs
burst acceptance        burst of the owner for another pool
placement check         owner no longer placed on the pool, or the pool not live
age count               512 cycles in which the pool was open since the turn
                        began, a last resort
======================  ==========================================================

The placement check visits one pool per cycle, so a turn whose owner has left
its pool ends within 8 cycles of the change of ``i_dev_pool`` in the reduced
build and within 16 in the full one. The age counts only the cycles in which the
pool is open, because a link pool regains units only as its link sends cells, and
40 units can take longer than 512 cycles. A refusal in the cycle in which a turn
ends gives the turn to the refused device. A burst that becomes active in the
cycle after a refusal was loaded before the turn was set, so it can still start
and pop at its own balance while the room lasts, but only the owner's own start
ends a turn.

The following table gives the pool ports.

=========================  ===  =================  ============================================
Port                       Dir  Type               Function
=========================  ===  =================  ============================================
``i_dev_pool``             in   pool per device    pool of each device, from pk_ftx
``i_pool_live``            in   per pool           the pool takes new bursts
``i_pool_free``            in   2 bits per pool    cells released by pk_ftx
``i_pool_ret_valid/ret``   in   ``pool_ret_t``     cells a packet did not use, from pk_seg
``o_pool_open``            out  per pool           room for 41 cells, registered
``o_pool_idle``            out  per pool           every cell back, registered
``o_pool_room``            out  9 bits per pool    room of every pool, registered
``o_pool_owner_valid``     out  per pool           the pool's turn is held, registered
``o_pool_owner``           out  device per pool    owner of the pool's turn, registered
=========================  ===  =================  ============================================

The pool and R go with the packet through the reader to ``o_seg.pool`` on every
beat and ``o_seg.cells`` with the packet's first beat. The placement, the liveness
and the returns enter through one register each. A burst that its pool ends early
reports as usual, with ``empty`` clear and the balance it has left, and pk_voq
offers the VOQ again.

5.4 Pop pipeline
----------------

The following table gives the pop stages.

=======  ===================================================================
Stage    Action
=======  ===================================================================
A        pop decision, read of descriptor record and link
B        dequeue count written, link existence decided
C        record and link known, descriptor freed, return of the next head
D        sub-list head written, report totals registered
=======  ===================================================================

Packets go from stage C into a three-stage reference count pipeline and then
into a packet queue of 16 entries, a ``pk_fifo_ram`` on register-file macros. A
pop takes a queue entry and the entry is returned when the reader takes the
packet, seven cycles later for a packet that the reader takes at once. The nine
further entries absorb the reader while it is held by the output credit.

6 Reference Counts and Reader
=============================

A multicast descriptor with ``set_refs`` writes its ``refs`` into the replica
count table at the chain's first page. Every popped multicast descriptor
increments a readers-started count at that page. The reader that brings it to
the replica count clears it, frees the chain's pages after reading them, and
reports the chain's page count on ``o_page_rel``. A unicast descriptor
(``mc`` clear) always frees its chain and ignores ``set_refs`` and ``refs``.

The reader takes packets from the packet queue in order. Beat b of a packet
is beat b mod 2 of its page b / 2. The next page is read from the chain table
at the first beat of a page and arrives when the page's second beat has been
issued. Page memory reads leave one cycle after the decision, and their data
returns three cycles later into the output queue, with its metadata carried
along a four-stage delay line. A page is freed two cycles after its last read
is issued.

The output queue writes each returned beat with its metadata into a 6-entry
RAM of 1,083 bits and reads the beats back in order. A word read from the RAM
is taken in the next cycle into the output register that drives ``o_seg``,
or into a spare register while the output register waits. The two registers
cover the two-cycle loop from a RAM read to the pop that frees the next read.
The reader issues a read only while it holds one of eight credits, and a credit
returns in the cycle after pk_seg takes the beat. The loop from the read
decision through the page memory (four cycles), the queue RAM (two cycles) and
the output register to the credit return is eight cycles, so eight credits
sustain one beat per cycle. The RAM holds the six credits that the two
registers do not.

A flushed packet produces no beats. Its reader walks the chain at one page
per two cycles if it frees the chain, and is skipped in one cycle otherwise.

7 Tables
========

Every table is a ``pk_ram_1r1w`` with one read and one write per cycle. The
following table gives their shapes.

=============================  ============  ============  ================  ==================
Table                          Entries       Bits full     Bits reduced      Writer, reader
=============================  ============  ============  ================  ==================
Page chain                     pages         14            10                write side, reader
Descriptor record              descriptors   40            36                enqueue, pop
Descriptor link                descriptors   35            31                enqueue, pop
List state                     VOQs          113           93                enqueue, enqueue
Engine view of list state      VOQs          85            73                enqueue, burst
Dequeue count, two copies      VOQs          15            11                pop, enqueue/burst
Sub-list head, one per half    VOQs          36            32                pop, burst
Replica count                  pages         11            11                enqueue, reader
Readers started                pages         11            11                reader, reader
Descriptor free list (FIFO)    descriptors   14            10                pop, enqueue
=============================  ============  ============  ================  ==================

The page memory is ``pk_page_mem`` with four banks of one-port macros
(section 8). The VOQ tables, the dequeue counts, the sub-list heads and the
readers-started table are cleared after reset by a walk of one entry per cycle,
16,384 cycles in the full profile and 1,024 in the reduced one. ``o_desc_ready`` and
``o_burst_ready`` stay low until the cycle after the walk ends. The write port is
ready from the second cycle after reset.

8 Page Memory
=============

``pk_page_mem`` holds the pages in four banks of one-port macros, one
``pk_ram_sp`` per bank, and a page's two beats sit in the bank given by the low
page bits. A read request is registered on entry and takes its bank in the next
cycle, and its data returns three cycles after the request. A write is made in
the cycle it is accepted. It goes to its bank at once when the bank is not read
in that cycle and holds no older waiting write. Otherwise the write waits in
the skid.

The skid has four slots. Their keys (page and beat), valid bits and age order
are flops, and their beats are held in a ``pk_ram_1r1w`` of four 1,024-bit words
on register-file macros. A slot drains into its bank in the cycle after the skid
RAM is read for it, and one drain starts per cycle. The read request of a cycle
names the only bank that is read in the next one, so a drain is started only
for a slot whose bank is then free, and it always lands. The oldest waiting
slot of a bank is chosen, so the copies of one beat reach the bank in age order.

A read that finds its beat in the skid takes the youngest matching slot from
the skid RAM, and no drain starts in that cycle. Because a write is made in the
cycle it is accepted, a beat can be read from that cycle on. Its bank or its
slot holds it when the read reaches the banks one cycle later.

The bank macros and the skid RAM leave their words unregistered
(``OUTPUT_REG`` off in the RAM wrappers). The macro row select and the source
select (bank or skid) lie between a macro output and the one output register
of the read port, and a drained beat passes from the skid RAM through its bank's
write select into the bank macro. No other logic follows a macro output. The
source select is an AND-OR of the five words under a one-hot select that is
registered with the read, so no select is decoded per bit. Write data reaches
the macro inputs through the same write select in the cycle it is accepted, so it
should come from a register.

``o_wr_ready`` is low while every slot of the skid is taken, whether or not the
next write would need one, so the ready depends on no input. ``o_wr_ready_nxt``
gives its value for the next cycle, counting this cycle's write and drain.

The allocator keeps one free list per bank in a ``pk_fifo_ram`` on register-file
macros and hands out the never-used rows of a bank before its free list. The bank
of the offer is chosen one cycle ahead and registered, so ``o_alloc_valid`` is a
flop and ``o_alloc_valid_nxt`` gives its next value. The choice avoids the bank of
the current read request, which reaches its bank in the next cycle together with
the offered page's first beat, and the bank that the reader publishes as next. A
bank that gives a page in a cycle is offered again in the next one only while it
has never-used rows, because its free list can take more than a cycle to show the
next row. The offer rotates over the eligible banks. Every bank has never-used
rows after reset, so bank 0 is offered from the first cycle after it.

Every macro row of a bank adds one input to the read select of each of the
1,024 bits, so the bank wrappers are held to as few rows as the tallest macro
allows (``MAX_ROWS``) and take ``fakeram7_2048x39`` in 27 columns. A bank of the
full profile is 8,192 beats deep and takes four rows (108 macros) where
``fakeram7_256x256`` would take 32 rows. A bank of the reduced profile is 512 beats
deep and takes one row (27 macros), of which three quarters of the words are
unused. Two rows of ``fakeram7_256x256`` (8 macros) would hold it, at the cost of
a further 1,024 two-input selects per bank.

The unit testbench measures the write side under a continuous read stream. In
20,000 cycles with a write offered in every cycle, all 20,000 writes are taken
in each of the five runs of ``make -C dv/unit/pk_page_mem``, against the 99.9 %
the testbench requires. The testbench also checks in every
cycle that the offered bank avoids the read request and the announced bank of
the cycle before, and that the offer and the write ready take the values given
by ``o_alloc_valid_nxt`` and ``o_wr_ready_nxt``.

9 Storage
=========

The following table lists every array of the unit with its shape in the reduced
and the full profile, the loop or count that sets its depth, and where it is
held. Arrays on macros sit behind ``pk_ram_sp`` (page memory banks) or
``pk_ram_1r1w`` (all others).

============================  ===========================  ================================  ==============
Array                         Reduced / full               Depth set by                      Storage
============================  ===========================  ================================  ==============
Page memory banks             4 x 512 / 4 x 8,192 x 1,024  pages, two beats each             macros, 108 /
                                                                                             432
Page memory skid              4 x 1,024                    writes met while the reader       macros, keys
                                                           stays in one bank for two pages   in flops
                                                           (4 beats)
Page memory free lists        4 x 256 x 8 /                pages of a bank                   macros
                              4 x 4,096 x 12
Page chain                    pages x 10 / 14              pages                             macros
Descriptor record, link       descriptors x 36 / 40,       descriptors                       macros
                              x 31 / 35
List state, engine view       VOQs x 93 / 113, x 73 / 85   VOQs                              macros
Dequeue counts, heads         VOQs x 11 / 15 (two),        VOQs                              macros
                              x 32 / 36 (two)
Replica count, readers        pages x 11 (each)            pages                             macros
started
Descriptor free list          descriptors x 10 / 14        descriptors                       macros
Burst slots                   4 x 204 / 4 x 231            accept to first pop (4 cycles),   flops
                                                           every slot follows every view
                                                           write
Packet queue                  16 x 76 / 16 x 80            pop to release (7 cycles), and    macros
                                                           a reader held by its credit
Read metadata delay line      4 x 49                       read decision to data (4 cycles)  flops, 196 bits
Output queue RAM              6 x 1,083                    eight credits less the two of     macros
                                                           the output stage
Output stage                  2 x 1,083                    RAM read to pop (2 cycles)        flops
Abort drain page list         36 x 10 / 36 x 14            pages of a maximum packet         flops, 360 bits
Device generations            16 x 3 / 128 x 3             devices                           flops
============================  ===========================  ================================  ==============

The burst slots stay in flops because every slot compares its VOQ with every
view write in each cycle. The metadata delay line has no read select, because
the page memory returns every read at the same delay. The abort drain list is
still a flop array, which would save about 300 flops on a register-file macro
at the cost of a two-cycle read in the abort drain.

10 Requests That Meet
=====================

The following table gives the outcome where requests meet on one address or
resource.

============================================  ==========================================================
Case                                          Outcome
============================================  ==========================================================
Enqueue and pop on one VOQ                    An enqueue is seen by the pop stage four cycles after its
                                              handshake. A burst that finds no further element ends and
                                              reports ``empty``. Order within the VOQ is kept.
Link written while its source is popped       The pop stage takes the link from the enqueue writes of
                                              its own and the next cycle.
Back-to-back bursts of one VOQ                The second continues from the live state, no idle cycle.
Burst with balance not positive, or on an     Report with zero packets after one cycle of the engine.
empty VOQ
Replicas of one chain on several VOQs         The pop order decides. The last replica popped frees the
                                              chain, and only its ``o_page_rel`` has pages.
Two pops of one chain in consecutive cycles   The readers-started count is forwarded, so both count.
Reader frees and abort drain                  The reader takes the free port first, and holds back
                                              page-freeing beats while a drain runs.
Page write and read in one bank               The read goes first, the write waits in the skid
                                              (section 8).
Page read in the cycle its write is taken     Allowed. The write is made in that cycle (section 8).
Peer reset and a pop of its device in one     The pop is made with the old tag. No pop of that burst
cycle                                         follows (section 5.2).
Peer reset while a burst of the device waits  The burst takes no packet and reports zero packets.
Two resets of one device close together       Each advances the generation, a marked burst stays
                                              marked.
============================================  ==========================================================

The first replica of a chain, the one with ``set_refs``, must be enqueued
before the other replicas of that chain. A replica is read at least six
cycles after its own enqueue, so the count is always written first.

11 Verification
===============

The unit testbench is in ``dv/unit/pk_buf``. ``make`` there builds it under
Verilator with assertions on and runs every test on fixed seeds, with and
without random initial flop values. Its reference model keeps the packets,
their beat data, the per-VOQ descriptor order and the replicas of each chain,
and checks:

- the bytes, length, ports and flags of every beat against the stored packet
- per-VOQ order, and that each popped descriptor is the next of its VOQ
- each report's packet, byte and cost totals and its stop rule against the
  balance
- ``burst_end`` on the last packet of each burst, except the last packet of a
  burst stopped by a peer reset
- the generation of every beat against its burst's tag, and that a burst
  takes no packet enqueued after a reset of its device, nor any packet when
  the device reset before the burst was accepted
- ``o_page_rel`` pages on exactly the last replica of each chain
- the pool and the reserved cells of every packet, that the packets taken
  from the pools match the packets delivered, and that a burst of more than
  one packet reserves at most 22 cells of a link pool
- the return of every page, descriptor and pool unit once all traffic has drained

The following table lists the tests.

================  ============================================================
Test              Stimulus
================  ============================================================
``random``        packets of 1 to 9,216 bytes, multicast chains of up to four
                  replicas, aborts, random balances, flushes, output
                  backpressure, first over 48 VOQs and then over all VOQs
``race``          packets of one beat on four VOQs at full rate at both ends,
                  small balances, so pops meet enqueues on the same list
``rate_one_voq``  256 packets of 64 bytes on one VOQ and one burst, which must
                  leave in 256 consecutive cycles
``rate_bursts``   bursts of one or two 64-byte packets over 48 VOQs, with a
                  VOQ repeated at once or after one other, which must leave
                  with no idle cycle
``reset``         reset in mid-traffic, a write in the first cycle after it,
                  then traffic again
``peer_reset``    a peer reset while a long burst of the device runs and the
                  device's new packets arrive, one while four bursts of the
                  device wait behind a held output and a fifth is offered,
                  then random traffic over four devices with a reset in about
                  one cycle in 100
``pool``          devices 0 and 1 share link pool 2, whose units come back
                  slowly, and device 2 has the group pool, which must keep
                  being served. Then pool 2 takes no burst for a while, and
                  none of its packets may be popped
``turn``          device 1's 1,500-byte packets leave link pool 2 with 35
                  units, device 0 with 9,216-byte packets is refused and owns
                  the turn, and the pool is then let open, so that only the
                  turn keeps device 1 from starting. A flush of device 0's
                  VOQ, its peer reset, a burst of it with zero balance, its
                  placement on no pool, or a burst of it on another pool must
                  let a burst of device 1 start within 24 cycles, or 24 plus
                  the number of pools for the placement. Then a 9,216-byte
                  packet of device 1 leaves 16 units, which come back one in
                  25 cycles, and device 0 must keep its turn until its packet
                  pops, past the 512-cycle limit, while device 1 is refused on
                  the open pool
``link_burst``    with the returns of link pool 2 held, a burst of 1,500-byte
                  packets must stop after 3 packets and 21 cells with packets
                  left, a 9,216-byte first packet must go alone, and a burst
                  that finds room for its packet but not 41 units must end with
                  no packet and own the turn. The group and loopback pools
                  must each take 8 packets of 1,500 bytes (56 cells) in one
                  burst, and the loopback pool must start a ninth with 8
                  units free
================  ============================================================

The design's own assertions check page conservation (free pages plus pages
being written, stored and drained equal the page count), that no page or
descriptor is freed twice, descriptor conservation, and that every popped
descriptor is the next element of its VOQ.

The following table gives the runs of ``make`` in ``dv/unit/pk_buf`` and their
results. The macro build defines ``PK_MACRO_MODELS``, so every RAM wrapper that
maps to macros in synthesis runs on the macro models.

==================  ================  =====  =============  ===================================
Build               Test              Seed   Initial flops  Result
==================  ================  =====  =============  ===================================
reduced             ``random``        1      zero           pass, 1,069 packets, 5,914 bursts
reduced             ``random``        2      random         pass, 1,106 packets, 4,385 bursts
reduced             ``race``          3      random         pass, 15,628 packets
reduced             ``race``          4      zero           pass, 15,677 packets
reduced             ``rate_one_voq``  5      random         pass, 256 packets in 256 cycles
reduced             ``rate_bursts``   6      random         pass, 192 packets in 150 bursts,
                                                            no idle cycle
reduced             ``reset``         7      random         pass
full                ``random``        8      random         pass, 425 packets, 4,816 bursts
full                ``race``          9      random         pass, 6,245 packets
full                ``rate_one_voq``  10     random         pass, 256 packets in 256 cycles
reduced, macros     ``random``        11     random         pass, 722 packets, 5,544 bursts
reduced, macros     ``race``          12     random         pass, 7,884 packets
reduced, macros     ``rate_one_voq``  13     random         pass, 256 packets in 256 cycles
reduced, macros     ``rate_bursts``   14     random         pass, 192 packets in 140 bursts,
                                                            no idle cycle
reduced             ``peer_reset``    15     random         pass, 998 packets, 8,990 bursts,
                                                            178 peer resets
reduced             ``peer_reset``    16     zero           pass, 993 packets, 7,903 bursts,
                                                            189 peer resets
full                ``peer_reset``    17     random         pass, 481 packets, 4,030 bursts,
                                                            55 peer resets
reduced             ``pool``          18     random         pass, 711 packets, 21,067 bursts,
                                                            7,926 ended by their pool
full                ``pool``          19     random         pass, 288 packets, 7,125 bursts,
                                                            2,379 ended by their pool
reduced, macros     ``pool``          20     zero           pass, 494 packets, 13,873 bursts,
                                                            4,586 ended by their pool
reduced             ``turn``          21     random         pass, device 1 starts 5 to 13
                                                            cycles after the event, device 0
                                                            keeps its turn 723 cycles
full                ``turn``          22     zero           pass, device 1 starts 5 to 13
                                                            cycles after the event, device 0
                                                            keeps its turn 718 cycles
reduced             ``link_burst``    23     random         pass, 10 bursts as expected
full                ``link_burst``    24     zero           pass, 10 bursts as expected
reduced, macros     ``link_burst``    25     random         pass, 10 bursts as expected
==================  ================  =====  =============  ===================================

``make`` in ``dv/unit/pk_page_mem`` runs the page memory alone at 256 and 1,024
pages, and once at 1,024 pages on the macro models, with random traffic, a reset
in mid-traffic, a directed fill of the skid, a reader that takes beats in the
cycle their writes are accepted, and a continuous read stream. All five runs
pass.

12 Synthesis
============

The following table gives the figures of ``make synth UNIT=pk_buf PROFILE=reduced``
and ``make synth UNIT=pk_buf PROFILE=full``, timed at the slow corner. Cells count standard cells and
macros. Slack is the worst setup slack in picoseconds, as synthesized and after
``repair_design``. Levels is the deepest of the ten worst register groups after
repair. The reduced and full rows were measured with the constraints of the timing
document (section 2). The previous rows predate those constraints and the peer generations of
section 5.2, and were measured with the earlier constraints (timing document,
section 4.2). The previous figures are those of the design with a 1,027-bit skid
on the write input, the full one taken on an intermediate version of it.

==================  ========  ======  ======  ================  ================  ======
Profile             Cells     Flops   Macros  Slack (netlist)   Slack (repaired)  Levels
==================  ========  ======  ======  ================  ================  ======
reduced             60,285    8,674   277     -295.4            +184.5            15
full                183,501   10,490  1,889   -8,696.4          +219.1            14
reduced, previous   64,709    8,650   268     -333.4            +530.3            12
full, previous      169,578   9,532   1,889   -10,249.4         +446.6            15
==================  ========  ======  ======  ================  ================  ======

The reduced profile is at the cell target of about 60,000 and keeps 184.5 ps of
slack after repair, 15.5 ps short of the 200 ps target, and the full profile keeps
219.1 ps. Taking the write skid out saved its
1,027 flops with their load and output selects, and the one-hot output select of
the page memory took that select from about 9,100 cells to about 2,600. At the
reduced profile the worst path after repair runs from the balance of ``i_burst``
through its decrement into the acceptance stages (shown as ``u_deq.bl1_checked``,
13 levels), under the estimated port budget. The worst paths between registers
(from +343.3 ps) run from the VOQ of stage C (shown as ``u_deq.o_pkt_voq``)
through the pop decision into the burst slots, the room of the next burst
(``u_deq.act_room_r``) and the active burst. Neither the generation compare of the
acceptance stage nor the ready path from the read port through the allocator's
bank choice into ``o_wr_ready`` is among the ten worst register groups. The
negative netlist slack is the unbuffered fanout of the read key, the never-used
row counters and the offered bank into the addresses of the bank macros, and no
endpoint fails after repair.

The largest parts left at the reduced profile are the per-bank write selects of
the page memory (about 9,400 cells), the reader's output queue with its two
registers (about 10,500) and the burst slots (about 3,500).

At the full profile the worst paths after repair run from the pop stage into the
burst slots and the active burst, and from the descriptor handshake into
``o_desc_ready``. The large negative netlist slack is the unbuffered fanout of the
offered bank into the write addresses of the 432 bank macros and of the table
clear index into the table macros, and no endpoint fails after repair. The full
profile has 432 ``fakeram7_2048x39`` for the page memory, 1,408
``fakeregfile_128x64`` for the tables and 49 ``fakeregfile_32x46``. Each bank is
four rows of ``fakeram7_2048x39`` behind a row select of three two-input selects
per bit. The tables of 8,192 and 16,384 entries are stacks of 64 and 128
register-file macros, each behind a row select of 63 or 127 two-input selects per
bit, about 33,000 in all.

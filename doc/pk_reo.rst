==============================
pk_reo Reorder and Reassembly
==============================

1 Function
==========

pk_reo takes whole data cells from pk_frx, one per cycle, and puts the cells of each
reorder context (source device, class) back in sequence order. It strips the packet
headers from the context's byte stream and hands the packet bytes to pk_egr_tx as
128-byte beats, each packet starting at byte 0 of a beat. In-order bytes leave at
once (cut-through), so the buffer holds only cells that wait for an earlier
sequence number and the release backlog. A context whose missing cell does not
arrive within the loss timeout gives that cell up, drops the packets it touched and
carries on at the next packet header. The cell and packet header formats are those
of the Pukaki-FIC Interface Specification, section 5.

The unit is sized by the build. The following table gives the sizes.

===================================  ===============  ===============
Quantity                             Full             Reduced
===================================  ===============  ===============
Contexts (devices x 8 classes)       1,024            128
Receive lists per context            13 (12 + 1)      5 (4 + 1)
Slots of 128 bytes                   2,048            1,024
Turn entries                         4                4
===================================  ===============  ===============

Each context has one list per receive link and one for the loopback. pk_frx marks
loopback cells with link ``LOOPBACK_LINK``, and any link number at or above
``BUILD.links`` selects the loopback list.

2 Ports
=======

The following table lists the ports.

========================  ===  =========================  ============================================
Port                      Dir  Type                       Use
========================  ===  =========================  ============================================
``i_cfg``                 in   ``regs_cfg_t``             ``loss_timeout``, ``loss_tick``, ``reo_quota``
``i_cell_valid/ready``    in   handshake                  one whole cell per cycle from pk_frx
``i_cell``                in   ``rx_cell_t``              cell, word 0 at bits [127:0], receive link
``o_beat_valid/ready``    out  handshake                  one beat per cycle to pk_egr_tx
``o_beat``                out  ``egr_beat_t``             packet bytes from byte 0, see section 4
``i_rx_epoch``            in   per device, 2 bits         epoch accepted from each source
``i_peer_synced``         in   per device                 source synchronized, else its cells drop
``i_peer_reset_valid``    in   pulse                      flush every context of one source
``i_peer_reset_dev``      in   device id                  source of the flush
``i_peer_reset_restart``  in   with the pulse             the source restarts its packet indexes
``o_free_slots``          out  ``[SLOT_W:0]``             free slots, registered, to pk_egr_sched
``o_stats``               out  ``reo_stats_t``            event pulses, see section 7
========================  ===  =========================  ============================================

``i_rx_epoch``, ``i_peer_synced`` and the reset pulse are registered on entry.
Every output comes from a register. ``o_cell_ready`` is registered and is high
while the spare entry of the two-entry header skid is free and the slot banks have
room (section 3.2), ``o_beat`` and ``o_beat_valid`` are the head register of the
output queue (section 3.4), and ``o_stats`` is registered one cycle after its
events. A synchronous reset clears these registers at its first clock edge.
``i_rx_epoch`` of a source must carry its new value no later than the cycle of that
source's reset pulse. From the second cycle of a reset, and for one cycle per context after
it (the tables are written with their reset contents), ``o_cell_ready`` and
``o_beat_valid`` are low.

3 Microarchitecture
===================

3.1 Storage
-----------

Every table that is read one entry at a time and every queue of cells, beats,
items, turns and tokens sits behind ``pk_ram_1r1w`` or ``pk_ram_sp`` on ASAP7
macros. Flops hold pipeline stages, two-entry skids, the state that is read for
all contexts at once, and the turn entries with their write history, which several
ports update in one cycle. The following table gives the RAMs, their shapes
(entries x bits, full build first) and the loop or count that sets each depth.

=====================  ==================  =============================  =============================================
RAM                    Wrapper             Shape                          Depth set by
=====================  ==================  =============================  =============================================
Slot banks             ``pk_ram_sp``       4 x (512 / 256) x 1,024        buffer budget of section 8, in four banks
Free lists             ``pk_fifo_ram``     4 x (512 / 256) x (9 / 8)      every row of a bank can be free
Context table          ``pk_ram_1r1w``     (1,024 / 128) x (729 / 289)    one record per context: release point and
                                                                          each list's head (slots, sequence, stamp)
                                                                          and tail
Link table             ``pk_ram_1r1w``     (2,048 / 1,024) x 43           one successor word per slot
Cell information       ``pk_ram_1r1w``     (2,048 / 1,024) x 32           one word per slot: payload bytes, first
                                                                          offset, packet index
Stream table           ``pk_ram_1r1w``     (1,024 / 128) x 133            one byte stream position per context
Ready queue            ``pk_fifo_ram``     (1,024 / 128) x (10 / 7)       a context is queued at most once
Token queue            ``pk_reo_queue``    8 x 40                         push to head takes three cycles and the
                                                                          count a fourth, so four carry one token
                                                                          per cycle, and four more cover a token
                                                                          that becomes several items
Turn queue             ``pk_reo_queue``    8 x 173                        two cycles of stream lookup, three from
                                                                          push to head and one for the count, so six
                                                                          carry one turn per cycle
Item queue, issued     ``pk_ram_1r1w``     16 x 183                       an item returns its entry six cycles after
                                                                          its issue at the earliest (landing after two,
                                                                          readable after three, head register after
                                                                          five), so six carry one item per cycle, and
                                                                          the rest covers parser steps that hold the
                                                                          head
Item queue, landed     ``pk_ram_1r1w``     16 x 1,089                     same entries, slot data, cell information
                                                                          and slot view
Output queue           ``pk_reo_queue``    16 x 1,079                     a run sent in cycle t can leave the head
                                                                          register in t + 4 and its room returns to
                                                                          the parser in t + 6, so seven carry one
                                                                          beat per cycle, and the rest covers
                                                                          pk_egr_tx stalls
=====================  ==================  =============================  =============================================

``pk_reo_queue`` is a ``pk_ram_1r1w`` with a registered head entry. The free lists,
the reduced build's ready queue and every queue of the table are below the flop
limit of the wrappers and are placed on macros with ``FORCE_MACROS``, because
their storage and read multiplexers in flops cost more cells than the macros.
The following table gives the state kept in flops.

=====================  ==============================  ================================================
State                  Shape                           Depth set by
=====================  ==============================  ================================================
Header skid            2 x 85                          registered ready, a two-entry skid
                                                       of header fields, link, slots and drop
                                                       flags
Turn entries           3 x record                      an entry is held from its load through the three
                                                       cycles of the pipeline, the walk, the three
                                                       cycles of the age scan and its write-back, so
                                                       three let the next load run while one entry
                                                       walks and one is scanned
Write history          2 x record                      table write to read latency of two cycles
Context in flight      1 x record, and one 14-bit      the one context the walker serves
                       distance per list
Turns in flight        8 x context                     turns between their stream lookup and their
                                                       stream write-back
Queue heads            173, 40, 183 + 1,089, 1,079     one registered head entry per RAM queue
Run register           1 x (68 + 1,024)                one pipeline stage between parser and aligner
Residue                1 x 1,024                       the beat in progress
Parser free and end    2 x 24 and 2 x 11               two-entry skids, so the parser's room test
queues                                                 reads registers only
Context flags          10 bits per context             read by all contexts at once on every expiry
                                                       tick: queued, waiting, open, expired and the
                                                       6-bit oldest stamp
Flush requests         2 bits per source, and 3 bits   a pending flush and a waiting restart per
                                                       source, and the kind and repeat flag of the
                                                       pass under way
=====================  ==============================  ================================================

A cell of up to 128 payload bytes takes one slot, a longer one two slots in two
banks. Rows that were never used are handed out by a counter per bank, so no list
fill is needed after reset. The context and stream tables are written once after
reset, one context per cycle.

3.2 Input and context pipeline
------------------------------

The input stage checks the source of each cell as it is taken. A cell from a
source that is not synchronized or whose epoch differs from ``i_rx_epoch`` gets no
slots and is dropped when it reaches the head of the header skid. A stored cell
gets its slots in the cycle it is taken, and its payload is written at once. The
first 128 payload bytes of a two-slot cell go to an even bank (0 or 2) and the rest
to an odd bank (1 or 3), so only the odd banks choose between two write words. A
one-slot cell may take any bank. Among the banks that the read port does not hold in
that cycle, the allocator takes the one with the most free rows of each kind it
needs, so the one write per bank and the one read never meet. Only the header, the
receive link and the slot numbers wait in the two-entry header skid, and the cell
enters the context pipeline from its head entry, where its cell information is
written. Because the ready is a register, it is raised only while every bank has
at least three free rows. That covers the take of the current cycle, the read bank
of the next and the latency of the free lists, and leaves a bank of each parity
beside the read bank, so a taken cell always finds its slots. A cell that arrives while the head entry waits
is kept in the spare entry, and the ready is low until the spare is empty again.

The context pipeline is a read-modify-write over the context table in five stages.
Stage 0 chooses the operation, stage 1 reads the table from registers, stage 3 takes
the record from the wrapper's output register together with the writes of the last
two cycles and of the current cycle, checks the window and appends the cell to the
tail of its list, and stage 4 writes the record and the successor word of the old
tail. A cell whose distance from the release point, modulo 2^14, is 2^13 or more is
dropped in stage 4 and its slots are freed.

3.3 Turns
---------

A context is ready when the cell with its release sequence number is held. Ready
contexts wait in the ready queue. A turn loads the context's record into one of three
turn entries through the same pipeline. From stage 3 on, the entry owns the
context: arrivals for it are applied to the entry in stage 4, and the entry writes
the record back when the turn is over. Loads and write-backs use separate table
ports, so a load and a write-back can share a cycle.

The walker serves one entry at a time. When it starts on an entry it copies the
record into its own registers, the context in flight, and keeps beside each list
the distance of the list's head from the release point. From then on the copy is
the record: arrivals for the entry are appended to it, and it goes back to the
entry in the cycle after the turn ends. Every cycle the walker looks for a list
whose distance is zero. Because the fabric keeps the order of each link, the next
cell in sequence is always one of the heads, so no search is needed. The matching
head is popped, the release point and every distance move by one, and the
successor is read from the link table. A refill is used in the cycle it lands,
matched on sequence equality, so one list gives a cell every second cycle and
several lists a cell per cycle. A head behind the release point (a duplicate) is
popped and freed. A turn ends in the first cycle with nothing to pop and no refill
outstanding, or once the turn has read ``reo_quota`` bytes in slots of 128 bytes
while another context waits. A lone context keeps its turn. At the end, two
register stages find the oldest stamp among the list heads for the loss timer.

3.4 Read side
-------------

The walker sends one token per popped cell and one at the end of a turn, through
the token queue. The fetch stage reads the stream position of a context at the
first token of its turn and places the turn in the turn queue. A turn that starts
while an earlier turn of the same context is still on the read side waits until
that turn has written its position back. Each token becomes one item per slot, and
each item takes an entry of the item queue when it is issued. The issue writes the
item and the turn's stream position into the first RAM of the queue and starts the
slot read and the cell information read. Both land two cycles later, when the slot
word goes from the bank straight into the second RAM together with the cell
information and the view of the slot: its limit, the bytes from the start position
and the position of the cell's first header inside the slot. The item queue's head
register feeds the parser. Every cycle reads the entry behind the head, so a pop
only chooses between two addresses and the next item is in the head register in the
following cycle.

The parser keeps the open packet's remaining length, a partly received header, the
next packet index and the number of bytes of the beat in progress. Per cycle it
completes one header and passes the following packet bytes, or passes one run of
packet bytes. A run that ends a packet after a full beat is cut at the beat, so
each run yields at most one beat. The step uses the registered cursor, the bytes
left in the slot and the held count, and picks the header bytes at the cursor with
a shift that keeps only the eight bytes it needs. The run register takes the slot
word, the run and the rotation that packs the run behind the held bytes. The end of
a turn takes a cycle of its own after the last item. Frees, turn ends and loss
counts leave through small queues and registers, and the parser steps only while
all of them and the output queue have room, which it reads from registers.

The aligner never stalls. In the cycle after the step it rotates the slot word by
the run's rotation in three four-way stages and one two-way stage, merges it with
the residue of the beat in progress and writes full beats into the output queue. The
byte selects of the merge are worked out first, with the byte mask of a last beat
folded in, so every data bit passes one AND-OR into the beat and one into the
residue. The parser supplies the residue length with every run, so the aligner keeps
no context state. The output queue grants room to the parser while it can take every
run that may still arrive, and its head register drives ``o_beat``.

3.5 Rates
---------

The following table gives the rates of the pipeline.

=================================================  =================================
Path                                               Rate
=================================================  =================================
Cells in                                           1 per cycle
Slot reads                                         1 per cycle, full cell in 2 cycles
Pops of the walker, several lists                  1 per cycle
Pops of the walker, one list (loopback)            1 per 2 cycles
Parser steps                                       1 per cycle, and 1 cycle per turn end
Beats out, all contexts                            1 per cycle
One context at 8 to 9 KiB packets (measured)       0.911 beats per cycle, 560 Gb/s
=================================================  =================================

The single-context figure is the ``throughput`` test of section 10
(``make -C dv/unit/pk_reo``). The parser takes one step per header and one per
slot that a packet continues into, which is about 1.6 steps per packet of 64 bytes.

4 Output to pk_egr_tx
=====================

Beats of different contexts interleave, but the beats of one context come in order
and each context has at most one packet open. The following rules hold on the
channel.

* Every packet starts at byte 0 of a beat. Its first beat has ``sop`` set and
  carries the egress port, the source system port and the length from the packet
  header. The packet header itself is not forwarded. ``tc`` is the class of the
  context on every beat.
* Every beat of a packet has 128 bytes except its last, which has ``eop`` set and
  ``bytes`` from 1 to 128.
* A turn ends at a beat boundary. Bytes of the open packet that do not fill a beat
  are not sent. They are read again from their cell at the next turn of the context,
  which keeps that cell (one or two slots) until then.
* When the loss timeout or a peer reset drops a packet whose first beat has been
  sent, a beat with ``eop`` and ``drop`` set and ``bytes`` zero follows for that
  context. pk_egr_tx frees the packet's chain and counts it. A packet whose first
  beat has not been sent is dropped without any beat.

The re-read costs at most two slot reads per turn that ends inside a packet. Turns
end inside a packet only at the quota, when other contexts wait (two extra reads per
at least sixteen), or at a gap, when the context waits for a cell anyway. A lone
context does not end its turns at the quota.

5 Loss timeout
==============

Every cell is stamped with a 6-bit tick count in stage 3 of the context pipeline. A
second tick counter runs one ``loss_timeout`` behind the first, so a stamp below its
count marks a cell that has waited the whole timeout. The tick period is
``loss_tick``, raised to ``loss_timeout / 8 + 1`` when smaller, which keeps every
waiting age within the stamp range. Each context has, in flops, a waiting flag and
the stamp of the oldest cell held beyond its gap. On every tick of the second
counter, every waiting context whose stamp the counter passes is marked expired, at
any number of contexts at once. A context is therefore noticed between
``loss_timeout`` and ``loss_timeout`` plus one tick after its oldest held cell
was stamped.

Expired contexts are served before ready ones, lowest context number first. A
context expires at most once per timeout, so none waits behind more than the
contexts that expired with it. The turn moves the release point to the held cell
nearest in sequence, drops the open packet (a drop beat if its first beat was sent)
and its slots, and resumes at the first packet header that starts in a cell, using
the cell's first offset. The partial packet counts one loss drop, also when only
part of its header was received, and the packets between it and that header count
the difference of the packet indexes. A new or restarted context starts from packet
index 0, as its sender does, and a kept flush (section 6) leaves the index that the
ended session expected next. The packets of cells lost before the first header that
the context sees are therefore counted too, also those lost at the end of a
session. The counts are made per class and leave one pulse per cycle.

At the end of every turn the oldest stamp among the held cells is recomputed. When
that cell has already waited the timeout, the context is expired at once. After a
link failure every later gap is therefore skipped as soon as the turn reaches it,
not one timeout per gap.

A context whose turn leaves a packet open also waits on the timer, whether or not
it holds a cell. A packet is open from the first byte of its header that the
context takes until its last byte. This covers a partly received header, a parsed
header whose first beat is pending, the cell of an unfinished beat (section 4) and
packet bytes that end on a beat boundary, so a lost last cell never keeps its
packet open. The open timer is stamped when the parser reports the end of the
turn. A context that receives no further cell is noticed between ``loss_timeout``
and ``loss_timeout`` plus one tick after that report, and its loss turn, which
finds no held cell, ends the packet and counts it as above. A missing cell that
arrives later is in sequence, and the context, which hunts for a header by then,
frees it without a count. The ``tail`` test of section 10 counts such packets
1,292 to 1,306 cycles after the last cell is taken at the reset values
(``make -C dv/unit/pk_reo``, reduced build, seed 1).

The parser ends a turn some cycles after the walker, and by then the walker may
have run the context's next turn, which reads the same cell again. The parser
therefore reports every turn end, and an open timer is set only while the context
is neither queued nor in a turn. The end of a later turn that leaves no packet
open clears a timer that is still only an open timer. A gap that opens while an
open timer runs restarts the timer from the first cell of the gap, so an
overtaken open timer cannot expire the gap early. A lost last cell is then
noticed up to one timeout later than a gap would be.

The oldest stamp of each context has a single write port, which an arrival that
opens a gap, a write-back and an open timer share. An arrival reaches the flags in
stage 4 with the tick of the cycle before, and an open timer takes that tick as
well, so the two agree. A write-back never meets an arrival, and a turn end report
waits while a write-back is made.

6 Drops and peer reset
======================

The following table gives what is dropped and where it is counted.

=============================================  ==============================  =================
Event                                          Action                          Counter
=============================================  ==============================  =================
Source not synchronized                        cell dropped at the input       ``drop_unsynced``
Epoch differs from ``i_rx_epoch``              cell dropped at the input       ``drop_epoch``
Peer reset while the cell waits at the input   cell dropped, slots freed       ``drop_epoch``
Sequence outside the window of 2^13            cell dropped, slots freed       ``drop_window``
Duplicate left behind the release point        cell freed by the walker        ``drop_window``
Loss timeout                                   partial and skipped packets     ``loss_drop[tc]``
Kept peer reset                                open packet of each context     ``loss_drop[tc]``
First header after a kept peer reset           packets of the ended session    ``loss_drop[tc]``
                                               that never arrived
Peer reset                                     every held cell of the source   ``reset_drop``
=============================================  ==============================  =================

A peer reset flushes the eight contexts of the source one after another. Each flush
pops every cell of every list, frees the cell of an unfinished beat, sends a drop
beat for an open packet and writes a fresh context record, so the source restarts
at sequence 0 and its first packet header. Cells of that source wait at the input
until the last of its contexts is clean. The stream record depends on the kind of
the reset (control protocol document, section 3.6):

* A restart (``i_peer_reset_restart`` set) writes a fresh stream at packet index 0
  and counts nothing. The open packet belonged to a sender whose counters went
  with its core reset.
* A kept reset counts the open packet (section 5) in ``loss_drop`` of its class,
  as a loss-timeout turn does. It writes a stream that hunts for the next packet
  header with the expected packet index kept, so the first header of the next
  session counts the packets that the ended session lost (section 5).

``reset_drop`` counts cells, not packets, and is not part of the packet balance.

A pass latches its kind when it starts: it keeps the indexes unless a restart of
its device waits. Another pulse of the device that arrives during the pass runs the
pass again after it, so a restart that arrives while a kept pass is under way
still leaves every class afresh. The second pass counts nothing more, because the
first left no packet open and no cell of the source enters a context meanwhile.

A cell that waits in the header skid was checked against the epoch of the cycle in
which it was taken. When its source resets while it waits, the cell is marked and
leaves the skid through the slot free port, counted as a stale epoch, because it
belongs to the session that ended. A second reset of a source whose flush has not
finished therefore never lets a cell of the session in between reach the contexts
of the new one. A second reset during the flush pass runs the pass once more
(above), and one that arrives before the pass starts is served by it, because no
cell of the source has entered a context since the first pulse.

7 Statistics
============

The following table lists the fields of ``reo_stats_t``. Each is a pulse per event.

====================  ===================================================
Field                 Event
====================  ===================================================
``drop_window``       cell outside the window, or a duplicate freed
``drop_epoch``        cell with a stale epoch
``drop_unsynced``     cell from a source that is not synchronized
``loss_drop[c]``      packet of class c lost: loss timeout, kept flush, first
                      header after a kept flush
``pkt_released``      packet sent whole (``eop`` without ``drop``)
``reset_drop``        cell flushed by a peer reset
====================  ===================================================

8 Buffer budget
===============

The buffer must hold what arrives during the fabric skew, the loss timeout and one
tick: 600 + 1,200 + 200 = 2,000 cycles at the reset values. At one cell per cycle
(the rate of pk_frx) of one-slot cells that is 2,000 slots. Twelve 50 Gb/s links
bring 125 bytes per cycle, or 0.49 full cells of two slots each, which is 1,954
slots. Both fit the 2,048 slots of the full build. The reduced build's four links
bring 0.16 full cells per cycle, 651 slots of its 1,024. Only a stream made of short
two-slot cells, which pk_seg sends only at the end of a burst, could need more.
Cells of an unfinished beat take at most two slots per context and are freed by
the next cell or by the loss timer.

When any bank has fewer than three free rows, ``o_cell_ready`` is low, which
stops pk_frx and with it the link credits. The allocator takes the banks with the
most free rows, which keeps them close to each other, so few slots of a nearly full
buffer go unused. The frees of released cells lift the stop, because release goes
on while the input waits.
Release goes on, and if the missing cell is itself held back, the loss timeout frees
slots by dropping the context's gap. This is a last resort that drops intact packets.

9 Meeting on one resource
=========================

The following table gives the outcome where two requests meet.

=================================================  ===========================================
Case                                               Outcome
=================================================  ===========================================
Two cells of one context in consecutive cycles     the later sees the earlier through
                                                   forwarding of the last three writes
Arrival for a context held by a turn entry         appended to the entry, window checked
                                                   against the entry's release point
Arrival for the context in flight                  appended to the walker's copy, window
                                                   checked against the walker's release point
Walker pops the last cell of a list as a cell      the new cell becomes the head
is appended to it
Walker's write-back and an arrival for the same    the arrival is appended to the written
entry                                              record
Entry write-back and an arrival in stage 4         the write-back waits for a cycle without
                                                   an arrival
Slot write and slot read in one bank               never, the allocator avoids the read bank
Window drop and a free from the parser             the drop frees first, the parser's free
                                                   waits in its queue
Two turns of one context on the read side          the second waits for the first's write-back
Expiry tick and an arrival on one context          the arrival wins, the context is ready
Turn end report and an arrival or load of one      the report is dropped, the arrival or
context                                            load sets the flags
Turn end report and a write-back of any context    the report waits one cycle
=================================================  ===========================================

10 Verification
===============

``dv/unit/pk_reo`` holds a testbench with a model of the sender. It builds packets of
1 to 9,216 bytes per context as pk_seg does, cuts them into cells, sprays them over
the links with a per-link skew of up to 600 cycles (per-link order kept) and checks
every packet byte-exact, in order, once, from byte 0, against the model. Packets
with any byte in a lost cell are expected to drop. ``make`` in that folder runs
every test on the reduced build and ``basic``, ``link_fail`` and ``reset`` on the
full build, each on two seeds from random initial state, and ``basic``, ``loss`` and
``reset`` once more on the reduced build with the RAM wrappers on the macro models
(``PK_MACRO_MODELS``). The following table gives the tests and their results
(reduced build, seed 1).

======================  =========================================================  ==================================
Test                    Case                                                       Result
======================  =========================================================  ==================================
``basic``               12 contexts on 3 sources with loopback, 30 % backpressure  300 packets, pass
``loss``                one lost cell holding ends and starts of several packets   492 delivered, 8 lost, pass
``loss_first``          the same with the first cell of the context lost           395 delivered, 5 lost, pass
``link_fail``           eight lost cells on one link, about every fourth sequence  recovered in 1,635 cycles, pass
``scatter``             24 contexts on 4 sources, 1 % of cells lost on every link  2,295 delivered, 105 lost, pass
``wrap``                over 2^14 cells on one context with 600-cycle skew         3,000 packets, pass
``drops``               stale epoch, unsynchronized and out-of-window cells        counted exactly, pass
``throughput``          one context, 8 to 9 KiB packets, no backpressure           0.911 beats per cycle, pass
``reset``               peer reset under traffic, new epoch traffic after it, the  flushed, new traffic exact,
                        sender's packet index restarted                            nothing counted, pass
``reset_keep``          the same with the packet index kept, and the cells of one  12 and 10 old packets counted,
                        context lost for 400 cycles before the reset               each undelivered one once, pass
``reset_twice``         second peer reset while the flush of the first waits on a  waiting cells dropped, new traffic
                        stalled egress and cells of the session between wait at    exact, pass
                        the input
``reset_keep_restart``  the same with a kept first reset and a restart as the      new traffic at index 0 exact, one
                        second, which meets the kept pass                          open packet counted per class, pass
``tail``                packets whose cells stop, with nothing after them on the   each counted once, 1,292 to 1,306
                        context, at a beat boundary, inside and just after a       cycles after the last cell, pass
                        header, and one whose lost cell arrives after the count
``expire_order``        contexts 8, 67 and the highest of the build each send a    each counted once, lowest context
                        packet that stops after its first cell, in consecutive     first, 6 cycles apart, pass
                        cycles, so that their timers expire on one tick, 3 rounds
``tick``                ``loss_tick`` below its floor, one context whose packet    every count a whole number of
                        stops after its first cell, 6 rounds                       151-cycle periods after the
                                                                                   first, pass
======================  =========================================================  ==================================

On the full build ``link_fail`` recovers in 1,712 cycles. With the immediate expiry
of section 5 removed (``store_late`` tied low), the reduced build recovers only after
91,090 cycles and the test fails.

In the ``tick`` test the tick period is ``loss_timeout / 8 + 1``, which is 151
cycles at the reset ``loss_timeout`` of 1,200. Every count must come within 3 cycles
of a whole number of periods after the first, and between ``loss_timeout`` and
``loss_timeout`` plus one period and 100 cycles after the cell is taken. The check
assumes that an idle unit serves an expired context a fixed number of cycles after
the tick, and section 5 does not state this latency. The highest context of the
reduced build is 127. Both tests pass on seeds 1 to 7 of the reduced build and on
seed 1 of the full build, and all 42 runs of ``make`` pass.

11 Synthesis
============

``make synth UNIT=pk_reo PROFILE=reduced`` synthesizes the unit and times the
netlist at the slow corner. The following table gives the figures of the current
RTL and of the RTL before the turn entries, the write history and the context flags
were reduced. The current figures do not include the flag that marks a cell held in
the header skid across a peer reset (section 6), one flop per skid entry, nor the
open timer of section 5, which adds no flop and a few gates to the parser.

=========================  ===============  ===============
Figure                     Current RTL      Previous RTL
=========================  ===============  ===============
Cells                      81,918           93,398
Macros                     106              106
Flops                      11,148           12,109
Slack, netlist             -620.4 ps        -78.4 ps
Slack after repair         +237.9 ps        +240.1 ps
Failing after repair       0                0
Deepest path after repair  18 levels        20 levels
=========================  ===============  ===============

The 30 endpoints that fail as synthesized are the read enables and read flag of the
item queue, which the parser's pop drives through one unbuffered gate, and the read
flag of the output queue behind the reset input. Repair buffers all of them. The
worst path after repair runs from the walked entry number into the walker's list
distances. The full profile has not been run.

The unit remains over the cell target of the reduced build. The following table
gives where the cells go, each part counted by the logic that feeds its registers
and RAM inputs.

==========================================================  =============
Part                                                        Cells
==========================================================  =============
Rotation, merge, residue and output queue head (aligner)    about 27,000
Read side: item queue, bank select, turn and stream tables  about 12,000
Context table pipeline, turn entries and link table         about 11,000
Context flags, ready queue and expired search               about 10,000
Parser                                                      about 8,000
Walker and token queue                                      about 7,000
Slot banks, allocator and free lists                        about 5,000
Input skid, peer state and statistics                       about 1,500
==========================================================  =============

The rotation alone takes about 17,000 cells, because every one of its seven levels
of two-way selects over 1,024 bits is mapped to about 2.4 cells per bit.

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
Turn entries                         6                6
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
``o_free_slots``          out  ``[SLOT_W:0]``             free slots, registered, to pk_egr_sched
``o_stats``               out  ``reo_stats_t``            event pulses, see section 7
========================  ===  =========================  ============================================

``i_rx_epoch``, ``i_peer_synced`` and the reset pulse are registered on entry, so
``o_cell_ready`` depends on registers only. ``i_rx_epoch`` of a source must carry its
new value no later than the cycle of that source's reset pulse. While ``i_rst_n``
is low, and for one cycle per context after it (the tables are written with their
reset contents), ``o_cell_ready`` and ``o_beat_valid`` are low.

3 Microarchitecture
===================

3.1 Storage
-----------

The following table gives the tables and their shapes (entries x bits, full build
first).

=====================  ==============  ============================  ======================================
Table                  Wrapper         Shape                         Content
=====================  ==============  ============================  ======================================
Slot banks             ``pk_ram_sp``   4 x (512 / 256) x 1,024       cell payload, 128 bytes per slot
Free lists             ``pk_fifo_ram`` 4 x (512 / 256) x (9 / 8)     freed rows of each bank
Context table          ``pk_ram_1r1w`` 1,024 x 729 / 128 x 289       release point and every list's head
                                                                     (slots, sequence, stamp) and tail
Link table             ``pk_ram_1r1w`` 2,048 / 1,024 x 43            successor of each cell in its list
Cell information       ``pk_ram_1r1w`` 2,048 / 1,024 x 32            payload bytes, first offset, index
Stream table           ``pk_ram_1r1w`` 1,024 / 128 x 134             byte stream position of each context
Ready queue            ``pk_fifo_ram`` 1,024 / 128 x (10 / 7)        contexts with releasable bytes
Context flags          flops           9 bits per context            queued, waiting, expired, oldest stamp
=====================  ==============  ============================  ======================================

A cell of up to 128 payload bytes takes one slot, a longer one two slots in two
banks. Rows that were never used are handed out by a counter per bank, so no list
fill is needed after reset. The context and stream tables are written once after
reset, one context per cycle.

3.2 Input and context pipeline
------------------------------

The input stage registers the cell and checks the source. A cell from a source that
is not synchronized or whose epoch differs from ``i_rx_epoch`` is dropped there. A
stored cell gets its slots in the same cycle: the allocator takes the two banks with
the most free rows among those that the read port does not hold in that cycle, so
the one write per bank and the one read never meet. The payload and the cell
information are written at once, and the cell enters the context pipeline.

The context pipeline is a read-modify-write over the context table in five stages.
Stage 0 reads the table, stage 2 has the data, stage 3 takes in the writes of the
last three cycles and of the current cycle, checks the window and appends the cell
to the tail of its list, and stage 4 writes the record and the successor word of the
old tail. A cell whose distance from the release point, modulo 2^14, is 2^13 or more
is dropped in stage 4 and its slots are freed.

3.3 Turns
---------

A context is ready when the cell with its release sequence number is held. Ready
contexts wait in the ready queue. A turn loads the context's record into one of six
turn entries through the same pipeline. From stage 3 on, the entry owns the
context: arrivals for it are applied to the entry in stage 4, and the entry writes
the record back when the turn is over. Loads and write-backs use separate table
ports, so a load and a write-back can share a cycle.

The walker serves one entry at a time. Every cycle it compares the release sequence
number with the head of each list in parallel. Because the fabric keeps the order
of each link, the next cell in sequence is always one of these heads, so no search
is needed. The matching head is popped, its successor is read from the link table,
and the refill is used in the cycle it lands, so one list gives a cell every second
cycle and several lists a cell per cycle. A head behind the release point (a
duplicate) is popped and freed. A turn ends when no head matches and no refill is
outstanding, or once the turn has read ``reo_quota`` bytes in slots of 128 bytes
while another context waits. A lone context keeps its turn. When the cell just
popped was the last one of its list and no other head follows, the turn ends in the
same cycle. At the end, two register stages find the oldest stamp among the list
heads for the loss timer.

3.4 Read side
-------------

The walker sends one token per popped cell. The fetch stage reads the stream
position of a context at the first token of its turn. A turn that starts while an
earlier turn of the same context is still on the read side waits until that turn
has written its position back. Each token becomes one read per slot, with the cell
information read beside it, and the results reach the parser three cycles later.

The parser keeps the open packet's remaining length, a partly received header, the
next packet index and the number of bytes of the beat in progress. Per cycle it
completes one header and passes the following packet bytes, or passes one run of
packet bytes, to the aligner. A run that ends a packet after a full beat is cut at
the beat, so each run yields at most one beat. The aligner rotates the run into
place over two register stages and merges it with the residue of the beat in
progress in a third. The parser supplies the residue length with every run, so the
aligner keeps no context state.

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
Beats out, all contexts                            1 per cycle
One context at 9 KiB packets (measured)            0.73 beats per cycle, 451 Gb/s
=================================================  =================================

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

Every cell is stamped with a 6-bit tick count on arrival. A second tick counter runs
one ``loss_timeout`` behind the first, so a stamp below its count marks a cell that
has waited the whole timeout. The tick period is ``loss_tick``, raised to
``loss_timeout / 8 + 1`` when smaller, which keeps every waiting age within the
stamp range. Each context has, in flops, a waiting flag and the stamp of the oldest
cell held beyond its gap. On every tick of the second counter, every waiting
context whose stamp the counter passes is marked expired, at any number of contexts
at once. A context is therefore noticed between ``loss_timeout`` and
``loss_timeout`` plus one tick after its oldest held cell arrived.

Expired contexts are served before ready ones. The turn moves the release point to
the held cell nearest in sequence, drops the open packet (a drop beat if its first
beat was sent) and its slots, and resumes at the first packet header that starts in
a cell, using the cell's first offset. The partial packet counts one loss drop, and
the packets between it and that header count the difference of the packet indexes.
The counts are made per class and leave one pulse per cycle.

At the end of every turn the oldest stamp among the held cells is recomputed. When
that cell has already waited the timeout, the context is expired at once. After a
link failure every later gap is therefore skipped as soon as the turn reaches it,
not one timeout per gap. A context that holds only the cell of an unfinished beat
(section 4) also waits on the timer, so a lost last cell does not keep its packet
open.

The parser ends a turn some cycles after the walker, and by then the walker may
have run the context's next turn, which reads the same cell again. The parser
therefore reports every turn end, and a resume timer is set only while the
context is neither queued nor in a turn. The end of a later turn without a resume
cell clears a timer that is still only a resume timer. A gap that opens while a
resume timer runs restarts the timer from the first cell of the gap, so an
overtaken resume timer cannot expire the gap early. A lost last cell is then
noticed up to one timeout later than a gap would be.

6 Drops and peer reset
======================

The following table gives what is dropped and where it is counted.

=============================================  ==============================  =================
Event                                          Action                          Counter
=============================================  ==============================  =================
Source not synchronized                        cell dropped at the input       ``drop_unsynced``
Epoch differs from ``i_rx_epoch``              cell dropped at the input       ``drop_epoch``
Sequence outside the window of 2^13            cell dropped, slots freed       ``drop_window``
Duplicate left behind the release point        cell freed by the walker        ``drop_window``
Loss timeout                                   partial and skipped packets     ``loss_drop[tc]``
Peer reset                                     every held cell of the source   ``reset_drop``
=============================================  ==============================  =================

A peer reset flushes the eight contexts of the source one after another. Each flush
pops every cell of every list, frees the cell of an unfinished beat, sends a drop
beat for an open packet and writes fresh context and stream records, so the source
restarts at sequence 0 and its first packet header. Cells of that source wait at the
input until the last of its contexts is clean.

7 Statistics
============

The following table lists the fields of ``reo_stats_t``. Each is a pulse per event.

====================  ===================================================
Field                 Event
====================  ===================================================
``drop_window``       cell outside the window, or a duplicate freed
``drop_epoch``        cell with a stale epoch
``drop_unsynced``     cell from a source that is not synchronized
``loss_drop[c]``      packet of class c dropped by the loss timeout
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

When the allocator finds no free slot in a usable bank, the cell waits in the input
stage and ``o_cell_ready`` is low, which stops pk_frx and with it the link credits.
Release goes on, and if the missing cell is itself held back, the loss timeout frees
slots by dropping the context's gap. This is a last resort that drops intact packets.

9 Meeting on one resource
=========================

The following table gives the outcome where two requests meet.

=================================================  ===========================================
Case                                               Outcome
=================================================  ===========================================
Two cells of one context in consecutive cycles     the later sees the earlier through
                                                   forwarding of the last four writes
Arrival for a context held by a turn entry         appended to the entry, window checked
                                                   against the entry's release point
Walker pops the last cell of a list as a cell      the new cell becomes the head
is appended to it
Entry write-back and an arrival in stage 4         the write-back waits for a cycle without
                                                   an arrival
Slot write and slot read in one bank               never, the allocator avoids the read bank
Window drop and a free from the parser             the drop frees first, the parser waits
Two turns of one context on the read side          the second waits for the first's write-back
Expiry tick and an arrival on one context          the arrival wins, the context is ready
Turn end report and an arrival or load of one      the report is dropped, the arrival or
context                                            load sets the flags
Turn end report and a write-back of one context    the report waits one cycle
=================================================  ===========================================

10 Verification
===============

``dv/unit/pk_reo`` holds a testbench with a model of the sender. It builds packets of
1 to 9,216 bytes per context as pk_seg does, cuts them into cells, sprays them over
the links with a per-link skew of up to 600 cycles (per-link order kept) and checks
every packet byte-exact, in order, once, from byte 0, against the model. Packets
with any byte in a lost cell are expected to drop. ``make`` in that folder runs
every test on the reduced build and ``basic``, ``link_fail`` and ``reset`` on the
full build, each on two seeds from random initial state. The following table gives
the tests and their results (reduced build, seed 1).

==============  =========================================================  ==================================
Test            Case                                                       Result
==============  =========================================================  ==================================
``basic``       12 contexts on 3 sources with loopback, 30 % backpressure  300 packets, pass
``loss``        one lost cell holding ends and starts of several packets   492 delivered, 8 lost, pass
``link_fail``   eight lost cells on one link, about every fourth sequence  recovered in 1,621 cycles, pass
``wrap``        over 2^14 cells on one context with 600-cycle skew         3,000 packets, pass
``drops``       stale epoch, unsynchronized and out-of-window cells        counted exactly, pass
``throughput``  one context, 8 to 9 KiB packets, no backpressure           0.73 beats per cycle, pass
``reset``       peer reset under traffic, new epoch traffic after it       flushed, new traffic exact, pass
==============  =========================================================  ==================================

On the full build ``link_fail`` recovers in 1,707 cycles. With the immediate expiry
of section 5 removed, it recovers only after 91,090 cycles and fails.

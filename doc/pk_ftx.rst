==========================
pk_ftx Fabric Transmit
==========================

1 Function
==========

pk_ftx takes whole data cells from pk_seg and control cells from pk_ctl, chooses a
link for each data cell, and serializes cells and credit frames onto the links as
128-bit words. It fills in every frame's CRC, keeps the link-level credits of each
link, learns which links reach which devices, and loops cells for its own device
back to pk_frx. The frame formats are those of the Pukaki-FIC Interface
Specification, section 5.

A data cell is written once, in the cycle it is accepted, into a cell store of
sixteen word lanes. From then on only a reference to its slot moves. The reference
waits in a queue, and when the cell's turn comes one transfer copies it word by word
into the transmit FIFO of one link. The link is chosen round-robin among the links
that reach the destination, are up, hold a data credit and have room in their
transmit FIFO. A cell that has been given to a link never moves to another link,
because the receivers rely on the order per link.

Every queue belongs to a cell pool, and pk_buf reserves the cells of a packet in
its destination's pool before it pops the packet (pk_buf document, section 5.3). A
cell arrives tagged with its pool and always finds room in that pool's queue, so
the input never waits for a destination. pk_ftx returns one unit to the pool for
every cell that leaves its queue, chooses the pool of each device, and sets the
device ready bits from the pools.

2 Ports
=======

The following table lists the ports.

=========================  ===  ==========================  =========================================
Port                       Dir  Type                        Use
=========================  ===  ==========================  =========================================
``i_cfg``                  in   ``regs_cfg_t``              ``dev_id``, ``mesh_peer``, ``keepalive``,
                                                            ``link_*_credits``, ``reach_age``
``i_tbl_valid/req``        in   ``tbl_req_t``               ``TBL_REACH`` accesses, section 4
``o_tbl_rsp``              out  ``tbl_rsp_t``               answer one cycle after the request
``i_cell_valid/ready``     in   handshake                   one data cell per cycle from pk_seg
``i_cell``                 in   ``cell_t``                  CRC bytes zero, ``words`` equal to the
                                                            header's length byte
``i_cell_pool``            in   pool                        the cell's pool, with ``i_cell``
``i_ctrl_valid/ready``     in   handshake                   one control cell per cycle from pk_ctl
``i_ctrl``                 in   ``ctrl_cell_t``             link chosen by pk_ctl, or ``LOOPBACK_LINK``
``o_tx_data/valid``        out  per link                    word toward the PCS
``i_tx_ready``             in   per link                    PCS word strobe
``i_link_up``              in   per link                    link status
``i_link_credit``          in   ``link_credit_t`` per link  counts from pk_frx, section 5
``i_reach_valid/reach``    in   ``reach_upd_t``             one link's announced device bitmap
``i_lb_data_return``       in   pulse                       a loopback data cell left pk_frx staging
``i_lb_ctrl_return``       in   pulse                       a loopback control cell left staging
``o_lb_valid/cell``        out  ``lb_cell_t``               loopback cell, taken in its cycle
``o_usable_links``         out  per device, per link        reachable and up, registered
``o_dev_ready``            out  per device                  device may start a burst, registered
``o_dev_pool``             out  pool per device             the device's pool, section 3.3
``o_pool_live``            out  per pool                    the pool takes new bursts
``o_pool_free``            out  2 bits per pool             units returned in the cycle, section 3.6
``i_pool_open``            in   per pool                    room for a largest packet, from pk_buf
``i_pool_idle``            in   per pool                    every unit back, from pk_buf
``i_pool_room``            in   9 bits per pool             units free, from pk_buf (a flop there)
``o_stats``                out  ``ftx_stats_t``             section 8, one cycle after the event
=========================  ===  ==========================  =========================================

Every output is driven by a flop and by nothing else. A synchronous reset clears
``o_cell_ready``, ``o_ctrl_ready``, ``o_tx_valid`` and ``o_lb_valid`` at the first
clock edge of the reset, so in its first cycle they can still hold their old
values. pk_seg, pk_ctl and pk_frx take the same core reset, so a transfer in that
cycle has no effect on either side. ``o_tx_valid`` and ``o_tx_data`` are the
device's link ports, and the top level gates ``o_tx_valid`` with the reset there.
``i_link_up`` and ``i_cfg`` enter through one register each. ``o_tx_valid`` can
stay high for two cycles after ``i_link_up`` falls, and the PCS ignores those
words.

3 Queues and spraying
=====================

3.1 Input and classification
----------------------------

``o_cell_ready`` is registered and set when an entry of the two-entry
classification FIFO is sure to be free in the next cycle. Nothing else is checked,
because the pools guarantee a store slot and a queue entry for every cell that
arrives. A cell of the loopback pool is written into the loopback queue in the
cycle it is taken (section 3.5). Any other cell is written into the store at the
slot reserved for it, and its reference (slot, destination, length, pool) enters
the classification FIFO. A mesh cell for a device that is neither a peer nor the
own device takes no slot.

The head of the classification FIFO leaves in the cycle it arrives. A cell of group
pool g goes to group queue g, a cell of the pool of link l to side queue l, and a
mesh cell for no peer is discarded as having no route, ahead of every other discard
(section 6). The following table gives the queues.

=====================  ========================  =======  ===========================================
Queue                  Number                    Cells    Holds references to cells for
=====================  ========================  =======  ===========================================
spray group queue      1 fabric, links/4 mesh    pool     devices that every live link reaches
                                                          (fabric), the group's peer (mesh)
side queue             one per link, fabric      56       devices that some live links do not reach
                                                          and that are placed on the link
loopback queue         1                         64       the own device
=====================  ========================  =======  ===========================================

A queue is as deep as its pool (section 3.6), so no push ever finds it full, which
an assertion checks. In the mesh build group g holds the cells for
``cfg.mesh_peer[g]`` and spans links 4g to 4g+3.

3.2 Transfers and spraying
--------------------------

One transfer starts per cycle. The link is chosen by a round-robin pointer over the
links whose transmitter can start a transfer and for which a cell waits, either a
group queue head whose device the link reaches or a head of the link's own side
queue. When both wait for one link they alternate: after the group queue has used
the link while its side queue waited, the side queue has the next turn. The data
credit is taken when the transfer starts.

The head of every group and side queue sits in a register (pk_ftx_head) together
with the links of its device, which are looked up in the reachability table as the
head is loaded and again in every cycle it waits. The transfer choice thus reads
only flops and the current up state of the links. The registered links trail the
table by one cycle, the same as an announcement that arrives one cycle later. The
head register is popped and reloaded from its queue in the same cycle, so a queue
still gives one cell per cycle. It adds one cycle between a cell's classification
and its earliest transfer, and one entry to every queue. The side queue occupancy
that placement compares (section 3.3) counts the head entry.

The choice is formed twice in parallel, once with the group queue head and once
with the side queues alone, and the check for a partly reachable group head
(section 3.3) selects one of them. It chooses exactly the link that a single
choice would.

A transfer reads lane w of the cell's slot w + 1 cycles after its start. The word
is written into the link's transmit FIFO in the cycle after the read and counts there
from the cycle after the write, so the words of a cell arrive in order at one per
cycle. Transfers start at most one per cycle and each reads one lane per cycle,
so two transfers never read the same lane together. One start per cycle equals the
input rate of one cell per cycle. The slot is released in the cycle in which lane 15
of the transfer is read.

A transmitter can start a transfer when it is live, holds a data credit, its FIFO
holds at most 16 words including the words still on their way, and no other
transfer is writing into it. The last condition holds a link for ``words`` cycles
after a start, at least four, which also covers the one cycle by which the credit
and room terms are registered.

3.3 Pools and placement
-----------------------

A pool is a number of store slots and queue entries that the devices placed on it
share. The following table gives the pools. Pool numbers are fixed per build, and
``POOL_NONE`` (15) is no pool.

=========  ===============================  =========================================
Pool       Queue                            Devices
=========  ===============================  =========================================
0          loopback queue                   the own device
1 + g      spray group queue g              fabric: every device that every live link
                                            reaches; mesh: the peer of g
2 + l      side queue of link l (fabric)    devices placed on link l
=========  ===============================  =========================================

A link is live when it is up, has finished discarding after its last drop, and, in
the fabric build, announces at least one device. A fabric device that every live link
reaches is placed on the group pool, and one that no link reaches on ``POOL_NONE``,
so that its bursts end in pk_buf. A device that only some live links reach (partly
reachable) is placed on the pool of one of its links. The search starts at link
d mod LINKS for device d and takes the first link at or after it, wrapping around,
that reaches the device, is not stalled, has an open pool and holds at most 8 cells
in its side queue. Failing that it takes the first such link with an open pool, then
the first that is not stalled, then the first that reaches the device. Devices placed
in the same cycle, as when one fabric plane stops announcing many devices at once,
thus spread over the links by their numbers. A partly reachable device keeps its link
pool while the link reaches it and is not stalled, unless it moves as described
below. In the mesh build a device takes the pool of the lowest group that peers with
it. ``o_dev_pool`` gives the placement, registered.

The occupancy of a link pool is its size less pk_buf's room (``i_pool_room``), so it
counts the cells queued, the cells reserved and not yet arrived, and units on their
way back. Link m is better for a device on link l when pool m holds at least one cell
fewer than pool l and link m has had a data credit within the last 64 cycles. Both
occupancies count reserved cells, so a pool that a device has just filled does not
look short before its cells arrive. The device moves to a better link in two steps.
It is first placed on ``POOL_NONE``, so that it is not ready and pk_buf ends its
running burst at the next pop. This hold starts only in one of two cases:

- pool l holds at most 17 cells, two more than the level at which it reopens, so the
  device is about to take its next burst on l
- the move is safe at once: pool m is open and pool l holds at least two cells fewer
  than side queue m plus K

A hold started in any other state could only end once link m had run dry, because
both side queues drain at the same rate and the difference between them stays. The
device's last pop on l shows in the room five cycles later. Eight cycles after the
hold started, the occupancy of pool l, less one cell if side queue l started a
transfer within the last 16 cycles, is loaded into a countdown ``ahead[l]``. Such a
cell has left the queue but holds its unit for at least 19 cycles, because the
transfer reads its last lane 16 cycles after its start and pk_buf keeps the room in
a flop. Every later pop of side queue l (a transfer start, a discard or a drain)
lowers ``ahead[l]`` by one, and an idle pool clears it. Cells leave a side queue in
order and cells popped later arrive later, so ``ahead[l]`` is at least the number of
cells at or ahead of the device's last cell on l. Each of
those cells holds a unit of pool l until it leaves, so ``ahead[l]`` is also kept at
or below the occupancy. The units that pk_seg returns unused thus leave the count as
well. This matters for short packets, because a 64-byte packet reserves a whole cell
and fills less than a third of one. The target m is the better link whose pool holds
the fewest cells, leaving out links onto which a device has moved within the last 32
cycles, and of equal ones the first at or after d mod LINKS. The device moves to m
once ``ahead[l]`` is at most the count of cells queued on m plus K, and goes back to l
instead if no link is better any longer. It waits for m even while a fuller better
link is already safe. A device moved to a link only a cell better would take its next
burst there at once, and the emptier link would then stay out of its reach until it
had run dry. A device that every live link now reaches leaves its
link pool for the group pool the same way, once ``ahead[l]`` is 0, so that none of
its group cells can overtake an old cell on link l. Pool l stays open to its other
devices throughout. A group queue head whose device some live links no longer reach
is discarded and counted in ``no_route_discard``, because it would wait for those
links with the cells of every other device behind it, and would in any case arrive
behind the device's newer cells on them.

K is 11 cells. A receiver waits ``LOSS_TIMEOUT`` (1,200 cycles at reset) for a
missing cell of a context, the fabric may add 600 cycles of skew between links, and a
full data cell takes 26 cycles of a link at a 65 % strobe, 52 while the side queue
alternates with the group queue, so 600 / 52 gives 11. After a move the device's first
new cell has at least the cells queued on m ahead of it, and its last old cell at
most K more, so the later cell leaves at most K cell times before the earlier one as
long as both links drain their side queues at the same rate.

The following table gives the limits that keep moves apart.

=========================  ==========================================================
Limit                      Value
=========================  ==========================================================
candidates looked at       one device per cycle, found by a ``pk_find_next`` with one
                           register and checked again from current state
holds started              one per 8 cycles
devices leaving a link     one hold per 64 cycles
devices moved onto a link  one per 32 cycles, about the time until the mover's first
                           pops show in the room
=========================  ==========================================================

A device offered more than one link carries thus moves between its pools while their
queues stay within about K cells of each other. pk_buf starts a burst on a link pool
only while the pool is open and ends it once it has reserved 22 cells, unless its
first packet alone is larger (pk_buf document, section 5.3). A link pool therefore
holds at most 37 cells after a burst whose first packet takes at most 22 cells (5,164
bytes), and 15 plus that packet's cells otherwise, up to the whole pool of 56. A hold
starts while pool l holds at most 24 cells, because in the second case pool m is open
and its side queue holds at most 15. A held device waits after its settle until
``ahead[l]`` has drained to 11 plus the cells queued on the target, which takes 13
cell times from 24 cells and 6 from the refill level.

K also bounds the rate of one device. A device that moves for every packet drains at
least the packet's cells less K from its current link between two moves, so with
9,216-byte packets (40 cells) it sends one packet per 29 cell times at most, about
1.38 links. Two partly reachable devices offered 60 Gb/s each over the same three
links keep their rates from 1,500 to 9,216 bytes (top-level ``reach_plane_drop`` seeds
95, 97, 407, 408 and 98 of ``dv/tb/three.list``).

Device 5 reachable over link 3 only and devices 6 to 8 over all twelve links, each
offered 100 Gb/s, show the effect. Device 5's cells wait in side queue 3 and never
enter the group queue. When side queue 3 is full, device 5's pool is out of room,
pk_buf pops no further packet toward it and pk_ing_sched parks it. Devices 6 to 8
keep the group pool and the input, link 3 included at half its rate while both
queues wait for it.

A link that has had no data credit for 1,024 cycles while up is stalled. A stalled
link is left out of the placement, so a device placed on it moves to another of its
links at once, and so does a device whose link goes down or stops reaching it. No
hold is needed then, because the device's new cells take another link and cannot
overtake the old ones. Transfers skip a link without credit anyway, so group cells
never wait for it.

``o_dev_ready[d]`` is set, one cycle after the state it reads, when d has a usable
link (the own device always) and its pool takes bursts. It does not follow the room
of the pool. pk_ing_sched parks a destination whose pool has no room for a largest
packet on that pool and hands the pool's destinations back in turn as it opens
(pk_ing_sched document, section 5), so the devices of one pool share it by that
rotation and by pk_buf's turn, which lets a device with large packets start (pk_buf
document, section 5.3). A blocked device can only delay the devices of its own pool.

3.4 Control cells
-----------------

A control cell goes into the one-entry control buffer of the link that pk_ctl
chose, or to the loopback. ``o_ctrl_ready`` is registered and set while the
one-entry control skid is empty. A cell whose link buffer has room passes the
skid and is written into the buffer in the cycle it is taken. A cell for a busy
link waits in the skid, and so does every loopback control cell, because it claims
the loopback register one cycle ahead (section 3.5). Each link sends its control
buffer ahead of any data cell when the link holds a control credit, so control has
strict priority on every link with its own credits. A control cell for a link
outside the build is dropped.

3.5 Loopback
------------

Cells for the own device wait in the loopback queue, a RAM of 64 whole cells, which
is the loopback pool. A cell is read from it when the queue holds one, a loopback
data credit is free and no control cell claims the output register, and it leaves
on ``o_lb`` two cycles after its read, at up to one per cycle. The loopback has its
own credits, ``FRX_DATA_CELLS`` (16) data and ``FRX_CTRL_CELLS`` (4) control cells,
which are exactly pk_frx's loopback staging. A credit is taken at the read and comes
back with each ``i_lb_*_return`` pulse, and the read returns the cell's pool unit.
When pk_frx holds all 16 loopback cells, only the loopback pool fills, and only the
own device's bursts stop. A loopback control cell claims the output register one
cycle ahead and goes before a data cell. Loopback cells carry no CRC. For a control
cell only the four words of the cell are defined in ``o_lb_cell.data``, the rest
carries whatever the queue's read word holds, because pk_frx stages no more.

3.6 Storage
-----------

The following table gives the pool sizes of each build. A pool must start a
largest packet, ``PKT_CELLS_MAX`` (41) cells of 236 payload bytes for 9,216 bytes,
a packet header and an overhead of up to 255 bytes in its cost.

================  ========  =================  =============  ===============
Build             Loopback  Group pool         Link pool      Store slots
================  ========  =================  =============  ===============
fabric reduced    64        160                56 x 4         384
fabric full       64        96                 56 x 12        768
mesh reduced      64        128                none           128
mesh full         64        128 x 3            none           384
================  ========  =================  =============  ===============

A link pool of 56 reopens for a new burst while at most 15 cells, about one link's
16 data credits, are queued on its link, which covers the path from the ready bit
to the first cell of the next burst (about 60 cycles) many times over. A group pool
must keep every link busy. A cell holds its unit for about 60 to 80 cycles from the
pop to the read of its last lane, which at 400 Gb/s is about 21 cells, and a burst
starts only with 41 units of room, so 96 cover the full build. The reduced build
gives the group the rest of three store rows. The store holds exactly the group and
link pools, so a slot is always free for a cell that arrives.

Two free slots, the next slot and a spare, are taken out of the free slot map ahead
of the input, and a cell is written into the next slot. The map gives up its first
free slot in every cycle in which the spare is empty, which depends on flops only,
so the input handshake never reaches the map. A slot released in cycle t is back in
the map in cycle t + 1. When it is the only free slot it becomes the next slot in
cycle t + 2 and can take the cell of that cycle.

The following table gives every array of the unit, its depth in the reduced and
full fabric builds and the loop that sets the depth.

=====================  =============  ==========  =========  ==================================================
Array                  Shape          Reduced     Full       Depth set by
=====================  =============  ==========  =========  ==================================================
cell store             16 lanes x     384         768        group and link pools, in rows of 128 cells
(``pk_ram_1r1w``)      cells x 128
group queue            cells x ref    160 x 16    96 x 20    group pool, the head register is spare
(``pk_fifo_ram``)
side queue             cells x ref    56 x 16     56 x 20    link pool
(``pk_fifo_ram``)
loopback queue         cells x 2,053  64          64         loopback pool
(``pk_ram_1r1w``)
transmit FIFO          words x 128    32          32         two cells, one on the wire and one arriving
(``pk_ftx_txq``)                                             behind it
control buffer         header word,   1           1          the cell on the wire, a second one waits in the
(flops and             the rest                              control skid
``pk_ram_1r1w``)       without CRC
control skid, flops    cells x 523    1           1          registered ready, a cell for a free buffer
                                                             passes it
classification, flops  refs           2           2          registered ready
loopback, flops        cell           1           1          output register
transfer stages        16 x ref       16          16         one per lane
queue head, flops      ref + links    1           1          per queue, section 3.2, a side queue head keeps
                                                             its own link's bit only
free slot map          bits           384         768        one per store slot, read at once
free slot prefetch,    slots          2           2          the next slot and a spare, so that the map
flops                                                        clear is registered
reachability table     devices x      16 x 4      128 x 12   one bit per device and link, read at once
                       links
pool placement, flops  devices x 9    16          128        pool, link and hold bit per device, section 3.3
move state, flops      links x        4           12         ``ahead``, the sent-cell age, the two timers and
                       (4 links+23)                          the pool compares per link, section 3.3
=====================  =============  ==========  =========  ==================================================

A reference (``ref``) is the slot, the destination and the length. Every queue on a
``pk_ram_1r1w`` or ``pk_fifo_ram`` is mapped to ASAP7 macros in synthesis, also the
ones below the flop limit, through the wrappers' ``FORCE_MACROS`` parameter. The
spray and side queues take their read word exactly two cycles after the read, so the
RAM output register loads in every cycle without a hold enable (``HOLD_OUTPUT``
off). Every other RAM of the unit has no RAM output register (``OUTPUT_REG`` off),
and its read word is valid only in the cycle after the read.

Each store lane is built from one wrapper per row of 128 cells, and the row read in
the cycle before is selected by a registered one-hot flag. The selected words of
the lanes go through the lane select straight into the links' transmit FIFO RAMs.
The loopback word goes from the RAM into the loopback register. The transmit FIFO
(pk_ftx_txq) reads its RAM in every cycle at the address of the next cycle's head,
that is one past the head when the serializer pops, so the RAM's read port is the
FIFO head. A word written in cycle t counts in the FIFO from cycle t + 1 and is at
the head from cycle t + 2 at the earliest. The control buffer keeps the header word
of its cell in flops, because the cell can start in the cycle after its write. The
other three words less the CRC bytes, which the serializer replaces, are written
into a RAM that is read in every cycle, because the serializer reaches word 1 two
cycles after the write at the earliest.

The following table gives the macros of each array in the fabric builds.

=====================  ==========================  ========  =====
Array                  Macro                       Reduced   Full
=====================  ==========================  ========  =====
cell store             ``fakeregfile_128x64``      96        192
group queue            ``fakeregfile_128x64``      2         1
side queues            ``fakeregfile_64x64``       4         12
loopback queue         ``fakeregfile_64x64``       33        33
transmit FIFOs         ``fakeregfile_32x46``       12        36
control buffers        ``fakeregfile_32x46``       32        96
total                                              179       370
=====================  ==========================  ========  =====

The transmit FIFO takes a new cell while it holds at most 16 words, that is while
one cell is left to send. The next cell's first word arrives at most LINKS + 4
cycles later (the round-robin turn, the start register and the two-cycle lane read),
which is within the 16 cycles that a full cell takes on the wire even with a strobe
in every cycle, so a link with cells and credits does not wait.

Units go back to pk_buf on ``o_pool_free``, a register of the units each pool got
back in the cycle before: one when a transfer reads its last lane, one for a
discarded or drained cell, and one when a cell leaves the loopback queue. A pool
gets at most two in a cycle, a transfer end and one discard or drain.

4 Reachability table
====================

In the fabric build the table (pk_ftx_reach) holds one bit per device and link in
flops. A reachability update from pk_frx rewrites one link's whole column in one
cycle, so a lookup sees either the old or the new column. A link ages out, and its
column is cleared, when it has not announced for ``cfg.reach_age`` cycles (0
disables aging). The mesh build routes by ``cfg.mesh_peer`` and
keeps the table only for the register window.

The table is reached through ``TBL_REACH``. The following table gives the word
layout, in which l is the link.

===================  ===========  ================================================
Address              Bits         Meaning
===================  ===========  ================================================
l x 4 + k (k < 4)    [31:0]       reachability of devices 32k to 32k+31 on link l
64 + l x 4           [0]          pin: the link's column is written only by the
                                  table, announcements and aging leave it alone
===================  ===========  ================================================

Devices and links beyond the build read as zero and ignore writes. A write answers
with the written word's old contents. A table write and an announcement for the
same link in one cycle both land, the table write last.

While a link is down and its pin is clear, its column is cleared in every cycle, so
it reads zero and a table write to it is gone in the next cycle. The pin word is
read and written in every link state. A pinned column keeps its bits and takes
table writes while the link is down, and is used again once the link is live, but
a link that is down carries no cell.

5 Link transmitter
==================

5.1 Serializer and CRC
----------------------

Each link has an output register that moves a word when ``o_tx_valid`` and
``i_tx_ready`` are high and loads the next one in the same cycle. A data cell's
words come from the head of the transmit FIFO and are popped as they are loaded,
and its length is read from the header word. A cell's words go out back to back,
because the transfer writes one word per cycle behind the first and the serializer
starts a cell only when its first word is there. The CRC is computed one word per
cycle as the words are loaded (``pk_crc32_step``, 16 bytes, 12 for the last word)
and placed in the last 4 bytes as the last word is loaded. A credit frame is a
single word, which is formed with its CRC one cycle ahead from the values its
fields will hold, so it is loaded from a register. The next frame is chosen
when the previous one has been loaded, without an idle cycle: a credit frame, then
a control cell, then a data cell, by the rules below.

5.2 Link credits
----------------

The following table gives the counts kept per link, all modulo 256.

=====================  =========================================================
Count                  Moves when
=====================  =========================================================
data taken             a transfer to the link starts
data sent              the last word of a data cell is loaded
control taken          a control cell starts
control sent           the last word of a control cell is loaded
=====================  =========================================================

A transfer may start while data taken minus the peer's returned count is below
``cfg.link_data_credits``, and a control cell may start while control taken minus
the peer's returned control count is below ``cfg.link_ctrl_credits``. The peer's
returned counts come from ``i_link_credit[l].peer_*`` through one register. The
credit registers must not exceed the peer's staging, ``FRX_DATA_CELLS`` (16) and
``FRX_CTRL_CELLS`` (4). Full link rate needs the round trip of a credit, in cells,
to stay within the credits: with 4-word cells at 65 % strobe rate, 16 credits cover
98 cycles.

5.3 Credit frames
-----------------

A credit frame carries the own device id, the returned counts to advertise
(``i_link_credit[l].own_*``, registered) and the sent counts. A frame is due when
any count differs from the last frame, or when ``cfg.keepalive`` cycles have passed
since it (0 disables the keepalive). A frame for a changed returned count, or for
the keepalive, goes ahead of waiting cells, but never twice in a row while a cell
waits. A frame that only reports new sent counts waits for a slot with no cell, or
for the keepalive. Returned credits thus reach the peer within one cell time, and a
busy link spends at most one word per cell on frames.

6 Link down and discards
========================

When ``i_link_up`` falls the link leaves every mask one cycle later, and its
transmitter stops offering transfers from the cycle after that. A transfer that
started in the cycle in which the link left the masks still arrives. The transmitter then empties its queues at
one entry per cycle: a cell whose last word waits in the output register first,
then the transmit FIFO one word per cycle, then the control buffer, then the side
queue. Every cell is counted once in ``link_down_discard[l]``, a data cell at its
last word, so a cell that was partly sent counts as well. The link stays out of
service until every transfer given to it has arrived and been discarded, its queues
are empty and the link is up, and all its counts and the serializer restart then.
The link's pool takes no new burst from one cycle after ``i_link_up`` falls, and
the devices placed on it move to other pools. Cells reserved on it before that
still arrive, wait in its side queue and are discarded there, and every discarded
cell returns its unit, so the pool is whole again once the side queue is empty.

A group queue head cell whose device no live link of the group reaches, or in the
fabric build only some of them do, is discarded and counted in
``no_route_discard``, so that it cannot block the queue. A side queue head cell
whose device its link no longer reaches is discarded in the same way. One discard is
counted per cycle: a mesh cell with no peer at the head of the classification FIFO
first, so that the input never waits, then group heads, then side heads. A
discarded cell's slot and pool unit are released at once.

``o_usable_links[d]`` is the set of live links that reach device d. ``o_dev_ready[d]``
follows section 3.3. ``cfg.spray_threshold`` is no longer used.

7 Requests on one resource
==========================

A group queue and a side queue that want the same link in one cycle alternate, as
section 3.2 gives. Two group queues never share a link, and one transfer starts per
cycle over all queues. A table write and a learned column for the same link in one
cycle both apply, the table write last. A control cell for a link that is down
enters its control buffer and is discarded and counted with the rest of that link's
cells. The head discards of one cycle are counted one at a time, in the order of
section 6. A loopback control cell and a loopback data cell that are both ready take
the output register in that order.

8 Statistics
============

The following table gives the event fields, each registered once.

=====================  ===================================================
Field                  Pulse per
=====================  ===================================================
``cell_sent[l]``       data or control cell whose last word is loaded
``link_down_discard``  cell discarded from a link that went down
``no_route_discard``   cell discarded for lack of a usable link
=====================  ===================================================

9 Synthesis
===========

The following table gives the figures of ``make synth UNIT=pk_ftx PROFILE=reduced``
and ``PROFILE=full``. Slack is the worst setup slack at the slow corner, as
synthesized and after the repair step of the target. Levels count the logic cells
of the worst repaired path, buffers and inverters left out.

=========  ==========  =======  ======  ===========  ==========  ======
Profile    Cells       Flops    Macros  Slack        Slack       Levels
                                        (netlist)    (repaired)
=========  ==========  =======  ======  ===========  ==========  ======
reduced    52,076      6,975    179     -45.5        +369.2      15
full       207,006     18,686   370     -703.7       +194.7      15
=========  ==========  =======  ======  ===========  ==========  ======

The worst repaired path starts at the free slot map (``avail_r``) in both profiles
and runs through the search for the first free slot into the spare slot
(``spare_slot_r``). At the reduced profile the map clear back into the map follows
at +378.5 ps, and the link paths from the serializer's busy word into the output
word and from ``i_tx_ready`` into the credit frame CRC at +402.9 and +417.8 ps. At
the full profile the map clear follows at +231.7 ps, and the path from a group queue
head through the transfer choice into the link's reserved count at +290.6 ps. The
reduced profile meets the 200 ps that a unit needs for layout (Pukaki-FIC Timing,
section 3), and the full profile misses it by 5.3 ps on the spare slot. The input
handshake only loads the next slot (``next_slot_r``) and does not reach the map. The
netlist before repair fails on the fanout of ``next_slot_r`` at the full profile and
on the store write from ``i_cell_pool`` at the reduced profile, and repair buffers
both.

The following table gives the largest parts of the reduced build. Each cell is
counted with the register or macro input that it feeds first.

=====================================================  =======  =========
Part                                                   Flops    Cells
=====================================================  =======  =========
CRC step and word select of the links (``crc_r``)      128      9,918
row and lane select into the transmit FIFO RAMs        0        8,760
free slot map                                          384      3,500
loopback register                                      2,054    3,194
control buffers of the links                           512      2,742
output words of the links                              512      1,957
control skid                                           516      1,663
credit frames with their CRC                           128      1,385
=====================================================  =======  =========

Most of these grow with the link count. The row and lane select feeds the transmit
FIFO RAMs directly, and the FIFO head is the RAM's read port (section 3.6), so the
path from the store to the serializer holds no word in flops.

10 Verification
===============

The link unit testbench (dv/unit/pk_link) connects two pk_ftx and pk_frx pairs
through a wire model with random strobes and a delay of 1 to 20 cycles per link,
and checks every frame's CRC with zlib. It keeps the pools as pk_buf does: it takes
a packet's cells from the pool that ``o_dev_pool`` names before it hands the packet
to pk_seg, takes the returns of pk_ftx and pk_seg, and checks at the end of every
test that each pool has all its units back. The ``side_queue`` test sets up the
case of section 3.3 in the reduced build: device 2 on all four links and device 5
on link 3 only, both offered more than the links carry. The same test reads and
pins a ``TBL_REACH`` column. The ``no_route`` test removes a device from every link
with its cells queued, checks that they are discarded and counted while the cells
behind them keep moving, and then lets a silent link age out.

The following table gives the pool tests.

==================  ===============================================================
Test                Checks
==================  ===============================================================
``pool_burst``      device 5 (link 3 only) offered far more than its pool beside
                    device 2 (every link), whatever the ready bits say: the input
                    takes every cell in its cycle, device 5's pool runs out, and
                    device 2 keeps 85 % of the room on links 0 to 2
``pool_surplus``    random bursts through pk_seg: units reserved equal cells
                    packed plus units returned by pk_seg
``pool_link_down``  link 3 drops with device 5's cells queued and 40 more reserved
                    and handed over afterwards: all are discarded and counted, every
                    unit comes back, and the input never waits
``pool_move``       device 5 fills the pool of link 3 and then becomes reachable
                    over every link: it waits on ``POOL_NONE`` until its cells on
                    link 3 have left, and no cell of a context arrives on a link
                    behind a later one (the test fails with the wait removed)
``pool_plane``      devices 3 to 14 are reached over every link until link 1 stops
                    announcing them in one update: in the cycle they leave the group
                    pool they are on at least three links with at most 6 on one,
                    and links 0, 2 and 3 each carry at least 15 % of their cells
``pool_spread``     device 5, reached over links 2 and 3 only, offered a cell in
                    every cycle: it gets at least 85 % of the room on both links,
                    and no cell of its contexts leaves more than 600 cycles after a
                    later one
``pool_skew``       devices 5 and 6 fill the pool of link 2, then link 3 reaches
                    device 5 as well: device 5 moves to link 3, and no cell of its
                    contexts leaves more than 600 cycles after a later one (the test
                    fails with the check against K removed)
``pool_fewest``     device 5, reached over links 1 to 3, beside device 6 on link 2
                    only, whose pool is kept at 15 cells: every move of device 5
                    goes to the better link with the fewest cells, at least three
                    times it waits for that link while link 2 is better, and no
                    cell of its contexts leaves more than 600 cycles after a later
                    one (the test fails when any safe better link is taken)
``silent_link``     link 3 up but announcing nothing toward A, and devices 2 and 6
                    reached over links 0 to 2 and offered cells in every cycle:
                    both stay on the group pool, link 3 carries none of their
                    cells, links 0 to 2 each carry at least 25 % of them and
                    together at least 85 % of their room, and nothing is
                    discarded. Once link 3 announces both devices and they are
                    back on the group pool (within 6,000 cycles), link 3 carries
                    at least 15 % of their cells
==================  ===============================================================

``silent_link`` shows a weakness of the placement, which the test reports without
failing. When a live link starts to announce a device that is on the group pool,
pk_ftx_pool compares the present reachability table with a live-link set two cycles
old. The device is then placed on a link pool and afterwards held not ready. It
returns to the group pool about 1,100 to 1,300 cycles after link 3 announces it
(seeds 1 to 6), although section 3.3 keeps a device that every live link reaches on
the group pool throughout. The test checks only that the device returns.

``make -C dv/unit/pk_link macros`` runs five of the tests with every RAM wrapper on
the macro models, and ``make -C dv/unit/pk_link mesh`` runs the reduced mesh build.
All 23 runs of ``make -C dv/unit/pk_link`` (the 18 tests of the fabric build and
the five macro runs) pass on seed 1, and ``silent_link`` passes on seeds 1 to 6.

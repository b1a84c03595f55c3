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

2 Ports
=======

The following table lists the ports.

=========================  ===  ==========================  =========================================
Port                       Dir  Type                        Use
=========================  ===  ==========================  =========================================
``i_cfg``                  in   ``regs_cfg_t``              ``dev_id``, ``mesh_peer``, ``keepalive``,
                                                            ``link_*_credits``, ``spray_threshold``,
                                                            ``reach_age``
``i_tbl_valid/req``        in   ``tbl_req_t``               ``TBL_REACH`` accesses, section 4
``o_tbl_rsp``              out  ``tbl_rsp_t``               answer one cycle after the request
``i_cell_valid/ready``     in   handshake                   one data cell per cycle from pk_seg
``i_cell``                 in   ``cell_t``                  CRC bytes zero, ``words`` equal to the
                                                            header's length byte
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

``o_cell_ready`` is registered. It is set when a store slot, an entry of the
two-entry classification FIFO and a loopback credit are all sure to be free in the
next cycle, whatever the destination of the next cell. An accepted cell for another
device is written into the store at the slot reserved for it, and its reference
(slot, destination, length) enters the classification FIFO. A cell for the own
device goes to the loopback register in the next cycle (section 3.5). A mesh cell for a
device that is neither a peer nor the own device takes no slot and is discarded
from the classification FIFO as having no route.

The head of the classification FIFO is placed in a queue by its destination. The
following table gives the queues.

=====================  ========================  =======  ===========================================
Queue                  Number                    Cells    Holds references to cells for
=====================  ========================  =======  ===========================================
spray group queue      1 fabric, links/4 mesh    64       devices every live link reaches (fabric),
                                                          the group's peer (mesh)
side queue             one per link, fabric      32       devices that some live links do not reach
=====================  ========================  =======  ===========================================

A link is live when it is up, has finished discarding after its last drop, and, in
the fabric build, announces at least one device. In the fabric build a device whose
reachable live links are all the live links, or none of them, goes to the spray
group queue. Any other device goes to a side queue: the reference is placed at once
on one of the device's links, chosen round-robin from the ones whose side queue
holds at most 8 cells, or from all with room if none does. If no side queue of the
device has room, the head waits and the input stops when the FIFO is full. In the
mesh build group g holds the cells for ``cfg.mesh_peer[g]`` and spans links 4g to
4g+3.

3.2 Transfers and spraying
--------------------------

One transfer starts per cycle. The link is chosen by a round-robin pointer over the
links whose transmitter can start a transfer and for which a cell waits, either a
group queue head whose device the link reaches or a head of the link's own side
queue. When both wait for one link they alternate: after the group queue has used
the link while its side queue waited, the side queue has the next turn. The data
credit is taken when the transfer starts.

The head of every queue, the classification FIFO included, sits in a register
(pk_ftx_head) together with the links of its device, which are looked up in the
reachability table as the head is loaded and again in every cycle it waits. The
transfer choice thus reads only flops and the current up state of the links. The
registered links trail the table by one cycle, the same as an announcement that
arrives one cycle later. The head register is popped and reloaded from its queue
in the same cycle, so a queue still gives one cell per cycle. It adds one cycle
between a cell's classification and its earliest transfer, and one entry to every
queue. The occupancy that a ready bit compares counts the head entry.

A transfer reads lane w of the cell's slot w + 1 cycles after its start and delivers
the word to the link two cycles later, so the words of a cell arrive in order at one
per cycle. Transfers start at most one per cycle and each reads one lane per cycle,
so two transfers never read the same lane together. One start per cycle equals the
input rate of one cell per cycle. The slot is released in the cycle in which lane 15
of the transfer is read.

A transmitter can start a transfer when it is live, holds a data credit, its FIFO
holds at most 16 words including the words still on their way, and no other
transfer is writing into it. The last condition holds a link for ``words`` cycles
after a start, at least four, which also covers the one cycle by which the credit
and room terms are registered.

3.3 Head-of-line blocking between devices
-----------------------------------------

With one spray queue, a device that only a few links reach blocks every device
behind it. In the fabric build, take device 5 reachable over link 3 only and
devices 6, 7 and 8 over all twelve links, each offered 100 Gb/s. With a single queue
a device-5 cell at the head waits for room on link 3 while eleven links are idle,
the queue drains at no more than twice link 3's rate, and devices 6 to 8 fall to
about 50 Gb/s each. A queue threshold cannot help, because it clears the ready bit
of every device in the group.

The side queues remove the case. Device 5's cells queue on link 3's side queue and
never enter the group queue, whose head then always reaches every live link. Devices
6 to 8 keep the group queue, which drains over twelve links, link 3 included at
half its rate while both queues wait for it. Device 5 gets what link 3 can give
it, and its ready bit is driven by its side queue alone (section 6), so pk_ing_sched
parks device 5 without touching the others.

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

Cells for the own device leave on ``o_lb`` in the cycle after they are taken, at
up to one per cycle. The loopback has its own credits, ``FRX_DATA_CELLS`` (16) data
and ``FRX_CTRL_CELLS`` (4) control cells, which are exactly pk_frx's loopback
staging, so that staging is the loopback queue. A credit comes back with each
``i_lb_*_return`` pulse. Because the input is ready only while a data credit is
sure to be free, the input waits for every destination while all 16 loopback cells
are held in pk_frx. A loopback control cell claims the output register one cycle
ahead, and the input is held for that one cycle. Loopback cells carry no CRC. For
a control cell only the four words of the cell are defined in ``o_lb_cell.data``,
the rest carries whatever the data input holds, because pk_frx stages no more.

3.6 Storage
-----------

The following table gives every array of the unit, its depth in the reduced and
full fabric builds and the loop that sets the depth.

=====================  =============  ==========  =========  ==================================================
Array                  Shape          Reduced     Full       Depth set by
=====================  =============  ==========  =========  ==================================================
cell store             16 lanes x     128         256        group queue (64) plus 16 per link for side
(``pk_ram_1r1w``)      cells x 128                           queues, see below
group queue            cells x ref    64 x 16     64 x 20    ``spray_threshold`` (32 at reset) plus 32 cells
(``pk_fifo_ram``)                                            that arrive after the ready bit clears
side queue             cells x ref    32 x 16     32 x 20    ready threshold 8 plus 24 cells that arrive
(``pk_fifo_ram``)                                            after the ready bit clears
transmit FIFO          words x 128    32          32         two cells, one on the wire and one arriving
(``pk_ftx_txq``)                                             behind it
transmit FIFO head,    words x 128    2           2          RAM read to head in two cycles, a popped slot
flops                                                        is refilled in the same cycle
control buffer, flops  cells x 512    1           1          the cell on the wire, a second one waits in the
                                                             control skid
control skid, flops    cells x 523    1           1          registered ready, a cell for a free buffer
                                                             passes it
classification, flops  refs           2           2          registered ready
loopback, flops        cell           1           1          output register, pk_frx staging is the queue
transfer stages        17 x ref       17          17         one per lane, and one for the lane select
queue head, flops      ref + links    1           1          per queue and classification FIFO, section 3.2,
                                                             a side queue head keeps its own link's bit only
free slot map          bits           128         256        one per store slot, read at once
reachability table     devices x      16 x 4      128 x 12   one bit per device and link, read at once
                       links
=====================  =============  ==========  =========  ==================================================

A reference (``ref``) is the slot, the destination and the length. Every queue on a
``pk_ram_1r1w`` or ``pk_fifo_ram`` is mapped to ASAP7 macros in synthesis, also the
ones below the flop limit, through the wrappers' ``FORCE_MACROS`` parameter. The
store lanes and the spray and side queues take their read word exactly two cycles
after the read, so the RAM output register loads in every cycle without a hold
enable (``HOLD_OUTPUT`` off). The transmit FIFO (pk_ftx_txq) has no RAM output
register (``OUTPUT_REG`` off). Its macro word goes straight into one of two head
registers in the cycle after the read, and a word that finds the RAM empty and a
head register free is written there directly. A head register that the
serializer pops counts as free in the same cycle, so the two registers give one
word per cycle, and the RAM holds words only while both are taken. The cell store
takes two ``fakeregfile_128x64`` per lane in the reduced build and four in the
full build, each transmit FIFO three ``fakeregfile_32x46``, each group queue one
``fakeregfile_64x64`` and each side queue one ``fakeregfile_32x46``.

The 32 cells above the reset threshold of a group queue hold 7.5 KiB, and the 24
cells above the threshold of a side queue 5.6 KiB. Each covers a burst of two
credits, the flow-status cap, and the cells in the pipeline from pk_ing_sched to
pk_ftx. A longer burst fills the queue and holds the input until the queue drains,
which loses nothing.

The transmit FIFO takes a new cell while it holds at most 16 words, that is while
one cell is left to send. The next cell's first word arrives at most LINKS + 4
cycles later (the round-robin turn, the start register and the two-cycle lane read),
which is within the 16 cycles that a full cell takes on the wire even with a strobe
in every cycle, so a link with cells and credits does not wait.

The store holds every queued cell of the group queues and the side queues. It is
smaller than the sum of the queues, because a side queue holds more than its ready
threshold of 8 only while its device's ready bit is clear and a burst is landing.
When more than half of the side queues are at their cap at once, the store fills
before the group queue does, and the input waits until a slot is released.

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
and placed in the last 4 bytes as the last word is loaded. The next frame is chosen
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

A group queue head cell whose device no live link of the group reaches is
discarded and counted in ``no_route_discard``, so that it cannot block the queue.
A side queue head cell whose device its link no longer reaches is discarded in the
same way. One discard is counted per cycle: group heads first, then side heads,
then a mesh cell with no peer at the head of the classification FIFO. A discarded
cell's slot is released at once.

``o_usable_links[d]`` is the set of live links that reach device d. ``o_dev_ready[d]``
is set as the following table gives, one cycle after the state it reads.

=====================================  =====================================================
Device                                 Ready when
=====================================  =====================================================
own device                             loopback cells in pk_frx staging are at most 8
no usable link                         never
fabric, reached by every live link     group queue holds at most ``cfg.spray_threshold``
fabric, reached by some live links     one of its links' side queues holds at most 8
mesh peer                              its group queue holds at most ``cfg.spray_threshold``
=====================================  =====================================================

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
of the worst repaired path, buffers and inverters left out. The full row was
measured before the transmit FIFO with two head registers of section 3.6 and has
not been measured since.

=========  ==========  =======  ======  ===========  ==========  ======
Profile    Cells       Flops    Macros  Slack        Slack       Levels
                                        (netlist)    (repaired)
=========  ==========  =======  ======  ===========  ==========  ======
reduced    54,210      10,570   49      +174.2       +377.3      19
full       201,732     29,154   113     +84.4        +312.9      19
=========  ==========  =======  ======  ===========  ==========  ======

At the reduced profile the worst repaired paths run from ``cfg_r`` through the
credit frame word and the CRC step into ``o_tx_data`` and ``crc_r`` (19 levels),
and from ``cfg_r`` through the frame choice and the serializer's pop into the
transmit FIFO's head registers and pointers (15 to 17 levels). The worst path of
the netlist before repair runs from ``i_cell`` into the free slot map (8 levels).

Most of the cells are per link and grow with the link count: the control buffer,
the output word and a 128-bit CRC step per link, the select that routes the
sixteen lanes of the store to the links, and the two head registers of each
transmit FIFO. The 2,054-bit loopback register and the 2,048 lane output bits of
the store come once. The transmit FIFO holds two head registers and no RAM output
register (section 3.6), where a FIFO of the library would hold five words.

10 Verification
===============

The link unit testbench (dv/unit/pk_link) connects two pk_ftx and pk_frx pairs
through a wire model with random strobes and a delay of 1 to 20 cycles per link,
and checks every frame's CRC with zlib. The ``side_queue`` test sets up the case of
section 3.3 in the reduced build: device 2 on all four links and device 5 on link 3
only, both offered more than the links carry. In the recorded run device 2 received
829 full cells against 674 cells of room on links 0 to 2, and device 5 received
118, so device 2 kept all its own links and part of link 3. The same test reads and
pins a ``TBL_REACH`` column. The ``no_route`` test removes a device from every link
with its cells queued, checks that they are discarded and counted while the cells
behind them keep moving, and then lets a silent link age out. ``make -C
dv/unit/pk_link macros`` runs four of the tests with every RAM wrapper on the macro
models, and ``make -C dv/unit/pk_link mesh`` runs the reduced mesh build.

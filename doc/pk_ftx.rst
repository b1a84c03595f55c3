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

A data cell is placed in a queue when it arrives and leaves the queue for the TX
FIFO of one link. The link is chosen round-robin among the links that reach the
destination, are up, hold a data credit and have room in their TX FIFO. A cell that
has been given to a link never moves to another link, because the receivers rely on
the order per link.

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
``i_cell``                 in   ``cell_t``                  CRC bytes zero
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
``o_stats``                out  ``ftx_stats_t``             section 8
=========================  ===  ==========================  =========================================

While ``i_rst_n`` is low, ``o_cell_ready``, ``o_ctrl_ready``, ``o_tx_valid`` and
``o_lb_valid`` are low.

3 Queues and spraying
=====================

3.1 Queues
----------

Each incoming data cell is classified at the output of a two-cell input register by
its destination. The following table gives the queues and their sizes in cells.

=====================  ========================  =======  ===========================================
Queue                  Number                    Cells    Holds cells for
=====================  ========================  =======  ===========================================
spray group queue      1 fabric, links/4 mesh    64       devices every live link reaches (fabric),
                                                          the group's peer (mesh)
side queue             one per link, fabric      32       devices that some live links do not reach
loopback data queue    1                         8        the own device
loopback control       1                         2        control cells for ``LOOPBACK_LINK``
TX FIFO                one per link              2        data cells given to the link
control FIFO           one per link              2        control cells for the link
=====================  ========================  =======  ===========================================

A link is live when it is up, has finished discarding after its last drop, and, in
the fabric build, announces at least one device. In the fabric build a device whose
reachable live links are all the live links, or none of them, goes to the spray
group queue. Any other device goes to a side queue: the cell is given at once to one
of the device's links, chosen round-robin from the ones whose side queue holds at
most 8 cells, or from all with room if none does. In the mesh build group g holds
the cells for ``cfg.mesh_peer[g]`` and spans links 4g to 4g+3. A mesh cell for a
device that is neither a peer nor the own device is discarded and counted as having
no route.

The group and side queues are ``pk_fifo_ram`` of 2,060-bit entries (cell, length and
destination). The other queues are flop FIFOs.

3.2 Spraying
------------

Each cycle the head cell of every group queue takes the next link, after the last
one it used, among the links that reach its device, are live, hold a data credit and
have room in their TX FIFO. A side queue head goes to its own link under the same
conditions. A TX FIFO takes one cell per cycle, so a link that both a group queue
and its side queue want alternates between them: after the group queue has used a
link with a waiting side queue cell, the side queue has the next turn. The data
credit is taken when the cell enters the TX FIFO. A whole cell moves per cycle
from a queue, so a group sustains one cell per cycle.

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
parks device 5 without touching the others. A side queue has room for 24 cells
beyond its ready threshold, which covers the burst that is already on its way when
the bit clears. If it fills anyway, the input register waits, which stalls the
input until link 3 frees a slot.

3.4 Control cells
-----------------

Control cells pass a two-cell input register into the control FIFO of the link
that pk_ctl chose, or into the loopback control queue. Each link sends the head of
its control FIFO ahead of any data cell when the link holds a control credit, so
control has strict priority on every link with its own credits. A control cell for
a link outside the build is dropped.

3.5 Loopback
------------

Cells for the own device leave on ``o_lb`` at up to one per cycle, control ahead of
data. The loopback has its own credits, ``FRX_DATA_CELLS`` (16) data and
``FRX_CTRL_CELLS`` (4) control cells, which are exactly pk_frx's loopback staging.
A credit comes back with each ``i_lb_*_return`` pulse. Loopback cells carry no CRC.

4 Reachability table
====================

In the fabric build the table (pk_ftx_reach) holds one bit per device and link in
flops. A
reachability update from pk_frx rewrites one link's whole column in one cycle, so a
lookup sees either the old or the new column. A link ages out when it has not
announced for ``cfg.reach_age`` cycles (0 disables aging), and its column is
cleared when the link goes down. The mesh build routes by ``cfg.mesh_peer`` and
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

5 Link transmitter
==================

5.1 Serializer and CRC
----------------------

Each link has an output register that moves a word when ``o_tx_valid`` and
``i_tx_ready`` are high and loads the next one in the same cycle. A cell's words go
out back to back. The CRC is computed one word per cycle as the words are loaded
(``pk_crc32_step``, 16 bytes, 12 for the last word) and placed in the last 4 bytes
as the last word is loaded. The next frame is chosen when the previous one has
been loaded, without an idle cycle: a credit frame, then a control cell, then a
data cell, by the rules below.

5.2 Link credits
----------------

The following table gives the counts kept per link, all modulo 256.

=====================  =========================================================
Count                  Moves when
=====================  =========================================================
data taken             a data cell enters the TX FIFO
data sent              the last word of a data cell is loaded
control taken          a control cell starts
control sent           the last word of a control cell is loaded
=====================  =========================================================

A data cell may enter the TX FIFO while data taken minus the peer's returned count
is below ``cfg.link_data_credits``, and a control cell may start while control
taken minus the peer's returned control count is below ``cfg.link_ctrl_credits``.
The peer's returned counts come from ``i_link_credit[l].peer_*``. The credit
registers must not exceed the peer's staging, ``FRX_DATA_CELLS`` (16) and
``FRX_CTRL_CELLS`` (4). Full link rate needs the round trip of a credit, in cells,
to stay within the credits: with 4-word cells at 65 % strobe rate, 16 credits cover
98 cycles.

5.3 Credit frames
-----------------

A credit frame carries the own device id, the returned counts to advertise
(``i_link_credit[l].own_*``) and the sent counts. A frame is due when any count
differs from the last frame, or when ``cfg.keepalive`` cycles have passed since it
(0 disables the keepalive). A frame for a changed returned count, or for the
keepalive, goes ahead of waiting cells, but never twice in a row while a cell
waits. A frame that only reports new sent counts waits for a slot with no cell, or
for the keepalive. Returned credits thus reach the peer within one cell time, and a
busy link spends at most one word per cell on frames.

6 Link down and discards
========================

When ``i_link_up`` falls the link leaves every mask in the same cycle. Its TX FIFO,
control FIFO and side queue are then emptied at one cell per cycle, each cell
counted in ``link_down_discard[l]``. A cell whose last word waits in the output
register is counted first. The link stays out of service until the queues are empty
and the link is up, and all its counts and the serializer restart then.

A group queue head cell whose device no live link of the group reaches is
discarded and counted in ``no_route_discard``, so that it cannot block the queue.
A side queue head cell whose device its link no longer reaches is discarded in the
same way. One discard is counted per cycle: group heads first, then side heads,
then a mesh cell with no peer at the input.

``o_usable_links[d]`` is the set of live links that reach device d. ``o_dev_ready[d]``
is set as the following table gives, one cycle after the state it reads.

=====================================  =====================================================
Device                                 Ready when
=====================================  =====================================================
own device                             loopback data queue holds at most 4 cells
no usable link                         never
fabric, reached by every live link     group queue holds at most ``cfg.spray_threshold``
fabric, reached by some live links     one of its links' side queues holds at most 8
mesh peer                              its group queue holds at most ``cfg.spray_threshold``
=====================================  =====================================================

7 Requests on one resource
==========================

A group queue and a side queue that want the same link in one cycle alternate, as
section 3.2 gives. Two group queues never share a link. A table write and a learned
column for the same link in one cycle both apply, the table write last. A control
cell for a link that is down enters its control FIFO and is discarded and counted
with the rest of that link's cells. The head discards of one cycle are counted one
at a time, in the order of section 6.

8 Statistics
============

The following table gives the event fields.

=====================  ===================================================
Field                  Pulse per
=====================  ===================================================
``cell_sent[l]``       data or control cell whose last word is loaded
``link_down_discard``  cell discarded from a link that went down
``no_route_discard``   cell discarded for lack of a usable link
=====================  ===================================================

9 Verification
==============

The link unit testbench (dv/unit/pk_link) connects two pk_ftx and pk_frx pairs
through a wire model with random strobes and a delay of 1 to 20 cycles per link,
and checks every frame's CRC with zlib. The ``side_queue`` test sets up the case of
section 3.3 in the reduced build: device 2 on all four links and device 5 on link 3
only, both offered more than the links carry. In the recorded run device 2 received
833 full cells against 681 cells of room on links 0 to 2, and device 5 received
122, so device 2 kept all its own links and part of link 3. The same test reads and
pins a ``TBL_REACH`` column. The ``no_route`` test removes a device from every link
with its cells queued, checks that they are discarded and counted while the cells
behind them keep moving, and then lets a silent link age out.

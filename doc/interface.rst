=====================================
Pukaki-FIC Interface Specification
=====================================

1 Overview
==========

Pukaki-FIC connects a packet processor (the host) to a cell fabric at 400 Gb/s in
each direction. Host packets arrive on a 1,024-bit AXI4-Stream, are stored once in a
paged ingress buffer under virtual output queues (VOQs), and leave only against
2 KiB credits issued by the egress scheduler of the destination device. They are
packed into cells of 64 to 256 bytes, sprayed over the fabric links, put back in
order per reorder context at the destination, reassembled, queued per egress port
and class, and sent to the host on the egress AXI4-Stream.

2 Builds
========

One source produces every build. ``pk_fic`` takes two parameters:
``TOPOLOGY`` (``TOPO_FABRIC`` or ``TOPO_MESH``) and ``PROFILE``
(``PROFILE_FULL`` or ``PROFILE_REDUCED``). The following table gives the sizes.

=========================================  ======================  ======================
Quantity                                   Full                    Reduced
=========================================  ======================  ======================
VOQ ports x classes                        1,024 x 8               128 x 8
Ingress buffer pages (256 bytes)           16,384                  1,024
Packet descriptors                         16,384                  1,024
Multicast groups / member entries          4,096 / 16,384          256 / 1,024
Fabric links (``LINKS``)                   12                      4
Peer devices                               128                     16
Reorder contexts                           1,024                   128
Reorder buffer slots (128 bytes)           2,048                   1,024
Egress buffer pages (256 bytes)            4,096                   1,024
Egress ports x classes                     32 x 8                  32 x 8
Reserved flows                             64                      16
=========================================  ======================  ======================

The fabric build sprays over fabric elements and learns reachability from them.
The mesh build groups the links four per peer (group g is links 4g to 4g+3) and
reaches only the device configured for that group. Identifier fields keep their
full width in every build. In the reduced profile only device ids 0 to 15 are
used.

3 Ports
=======

All ports except APB are synchronous to ``i_clk`` (600 MHz). The following table
lists them.

====================  =====  ==================  ==============================================
Port                  Dir    Width               Function
====================  =====  ==================  ==============================================
``i_clk``             in     1                   core clock
``i_rst_n``           in     1                   core reset, synchronous, active low
``i_ing_tvalid``      in     1                   ingress AXI4-Stream valid
``o_ing_tready``      out    1                   ingress ready
``i_ing_tdata``       in     1024                ingress data, byte k at bits [8k+7:8k]
``i_ing_tkeep``       in     128                 ingress byte enables
``i_ing_tlast``       in     1                   last beat of a packet
``i_ing_tuser``       in     33                  ingress sideband (section 4.1)
``o_egr_tvalid``      out    1                   egress AXI4-Stream valid
``i_egr_tready``      in     1                   egress ready
``o_egr_tdata``       out    1024                egress data
``o_egr_tkeep``       out    128                 egress byte enables
``o_egr_tlast``       out    1                   last beat of a packet
``o_egr_tuser``       out    20                  egress sideband (section 4.2)
``i_egr_xoff``        in     32                  per egress port transmit off
``o_tx_data``         out    LINKS x 128         link transmit word
``o_tx_valid``        out    LINKS               link transmit word valid
``i_tx_ready``        in     LINKS               PCS word strobe
``i_link_up``         in     LINKS               link status from the PCS
``i_rx_data``         in     LINKS x 128         link receive word
``i_rx_valid``        in     LINKS               link receive word valid
``i_pclk``            in     1                   APB clock
``i_presetn``         in     1                   APB reset, active low
``i_psel``            in     1                   APB select
``i_penable``         in     1                   APB enable
``i_pwrite``          in     1                   APB write
``i_paddr``           in     16                  APB byte address
``i_pwdata``          in     32                  APB write data
``i_pstrb``           in     4                   APB write strobes
``i_pprot``           in     3                   APB protection (ignored)
``o_prdata``          out    32                  APB read data
``o_pready``          out    1                   APB ready
``o_pslverr``         out    1                   APB error
``o_irq``             out    1                   interrupt, level, active high
====================  =====  ==================  ==============================================

A link word moves when ``o_tx_valid`` and ``i_tx_ready`` are both high. The strobe
runs at the link rate, about 65 % of cycles for 50 Gb/s. ``o_tx_valid`` never
depends on ``i_tx_ready``. The receive side has no backpressure. Words received
while ``i_link_up`` is low are ignored.

4 Host streams
==============

4.1 Ingress
-----------

A packet is 1 to 9,216 bytes, carried in beats of 128 bytes from byte 0. Every beat
but the last has ``i_ing_tkeep`` all ones. The last beat has ``i_ing_tkeep``
contiguous from bit 0. The sideband is taken from the first beat of a packet and
ignored on the others. The following table gives its fields.

=========  =======================  ===================================================
Bits       Field                    Meaning
=========  =======================  ===================================================
[11:0]     destination system port  destination device [11:5] and egress port [4:0]
[14:12]    class                    traffic class, 7 highest
[15]       multicast                1 selects the multicast group below
[27:16]    group                    multicast group
[32:28]    source port              host port the packet came from
=========  =======================  ===================================================

The block accepts one packet start per cycle. ``o_ing_tready`` is low while the
core is in reset and whenever the buffer write path is full. A packet refused by
admission is still consumed at full rate and counted.

4.2 Egress
----------

Each egress packet starts at byte 0 of a beat. ``o_egr_tkeep`` is all ones except on
the last beat, where it is contiguous from bit 0. The sideband is valid on every
beat of a packet. The following table gives its fields.

=========  =======================  ===================================================
Bits       Field                    Meaning
=========  =======================  ===================================================
[4:0]      egress port              host port of this device
[7:5]      class                    traffic class
[19:8]     source system port       source device [19:13] and source port [12:8]
=========  =======================  ===================================================

Ports are served round-robin among ports with a packet queued and ``i_egr_xoff``
low, and within a port the highest non-empty class goes first. A port whose xoff
bit is high is not chosen again. Packets already chosen for it before xoff was
seen, at most 15, still start, and a packet already started completes. Once
``o_egr_tvalid`` is high the beat stays until it is taken.

5 Link frames
=============

5.1 Framing
-----------

Each link carries a stream of 128-bit words. Byte k of a word is at bits
[8k+7:8k], and a frame's byte 16w+k is byte k of its word w. Byte 0 of the first
word of every frame is its type, and byte 1 its length in words. The following
table gives the frame types.

=======  ==============  ==========  ==========================================
Type     Name            Words       Use
=======  ==============  ==========  ==========================================
0x01     data cell       4 to 16     packet bytes of one reorder context
0x02     control cell    4           up to five control messages
0x03     credit frame    1           link-level credits and own device id
0x04     reachability    4           fabric element to device, link local
=======  ==============  ==========  ==========================================

The last 4 bytes of every frame hold a CRC-32 over all bytes before them. The CRC
uses the IEEE 802.3 polynomial, reflected, with initial value FFFFFFFF and final
inversion, which is the value of zlib's ``crc32``. It is stored least significant
byte first. A frame with a wrong CRC, an unknown type or a length outside its range
is dropped and counted on its link. The receiver then takes the next word as the
start of a frame.

5.2 Cell header
---------------

Word 0 of a data, control or reachability cell is the cell header. Multi-byte fields
are little-endian. The following table gives its layout.

==========  ========  ================  ==================================================
Bytes       Bits      Field             Meaning
==========  ========  ================  ==================================================
0           [7:0]     type              0x01, 0x02 or 0x04
1           [7:0]     words             cell length in 16-byte words
2           [6:0]     source device     sending device
3           [6:0]     destination       destination device
4           [2:0]     class             traffic class of the reorder context
5 to 6      [13:0]    sequence          per context, modulo 2^14
6           [7:6]     epoch             sender's epoch toward the destination
7           [7:0]     first offset      payload offset of the first packet header
                                        that starts in this cell, FF if none
8 to 9      [15:0]    packet index      context index of that header, or of the
                                        next header to start if none starts here
10          [7:0]     flags             bit 0: last cell of a burst
11          [7:0]     payload bytes     data: payload bytes used; control: messages
12 to 15              reserved          zero
==========  ========  ================  ==================================================

The header's remaining bits are reserved and sent as zero.

5.3 Data cells
--------------

A data cell is 4 to 16 words. Its payload runs from byte 16 to byte 16 x words - 5,
so it carries at most 236 bytes. The packets of a reorder context (source device,
destination device, class) form one byte stream, each packet preceded by its 8-byte
packet header. The stream is cut into cells in order, so a packet, and a packet
header, may straddle cells. A cell is closed when its payload is full, or when the
burst ends and no burst of the same context follows at once. A cell that is not
full is padded with zeros to a 16-byte boundary and to at least 4 words. The
payload bytes field tells where the padding starts.

Sequence numbers count the cells of a context from 0 and wrap at 2^14. The packet
index counts the packet headers of a context from 0 and wraps at 2^16. Both restart
when the two devices synchronize. The following table gives the packet header.

==========  ========  ================  ==================================================
Bytes       Bits      Field             Meaning
==========  ========  ================  ==================================================
0 to 1      [13:0]    length            packet length in bytes, 1 to 9,216
2           [4:0]     egress port       port at the destination device
3 to 4      [11:0]    source port       source system port (device [11:5], port [4:0])
5           [7:0]     flags             bit 0: multicast replica
6 to 7                reserved          zero
==========  ========  ================  ==================================================

5.4 Credit frames
-----------------

A credit frame is one word. Each side of a link sends one ahead of waiting cells
when a returned count has changed or the keepalive interval has expired, but never
two in a row while a cell waits. A change of a sent count alone waits for an idle
word or the keepalive. The following table gives its layout.

==========  ================  =========================================================
Bytes       Field             Meaning
==========  ================  =========================================================
0           type              0x03
1           words             1
2           source device     the sender's device id, its announcement on the link
3           flags             zero
4           data returned     cumulative data-cell buffers freed for the other side
5           data sent         cumulative data cells sent on this link
6           control returned  cumulative control-cell buffers freed
7           control sent      cumulative control cells sent
8 to 11     reserved          zero
12 to 15    CRC               over bytes 0 to 11
==========  ================  =========================================================

All counts are modulo 256. A sender may have at most its credit depth of cells of a
class outstanding, where outstanding is cells sent minus buffers returned. A
receiver that sees a sent count beyond the cells it received counts the difference
as received and freed, so a lost cell never leaks a credit. Every count of a link
restarts at zero when the link comes up. The credit depths are registers
(``LINK_CREDITS``), 16 data and 4 control cells at reset, which is also the most
that the receive staging holds, so larger values must not be programmed.

5.5 Reachability cells
----------------------

A fabric element sends a reachability cell on each link at least once per
reachability age interval. Word 1 is a 128-bit bitmap, bit d set when device d can
be reached through that plane. Words 2 and 3 are zero except for the CRC. A device
learns one bitmap per link, applies a new bitmap to the whole column at once, and
drops a link from every mask when it has not announced within ``REACH_AGE`` cycles.
Reachability cells take no link credit.

6 Control messages
==================

A control cell is 4 words: the cell header (type 0x02, payload bytes holding the
message count), up to five 8-byte messages from byte 16, and the CRC. Control cells
carry no sequence number and use the control class of link credits. Messages to one
destination are sent on one link, chosen by a hash over the links that reach the
destination and are up, so they stay in order while that set is stable. The
following table gives the message layout.

==========  ========  ================  ==================================================
Bytes       Bits      Field             Meaning
==========  ========  ================  ==================================================
0           [7:0]     type              message type
1           [4:0]     port              egress port at the scheduling device
2           [2:0]     class             traffic class
2           [3]       on                flow status: 1 ON, 0 OFF
3           [7:0]     tag               handshake tag
4 to 7      [31:0]    argument          depends on the type
==========  ========  ================  ==================================================

The following table gives the message types.

=======  =============  ===============================  ====================================
Type     Name           Direction                        Argument
=======  =============  ===============================  ====================================
1        flow status    source VOQ to egress scheduler   none
2        credit         egress scheduler to source VOQ   number of 2 KiB credits
3        setup          source to destination            rate [15:0], buffer minimum [30:16]
4        accept         destination to source            none
5        refuse         destination to source            none
6        release        source to destination            none
7        release ack    destination to source            none
8        sync request   device to peer                   zero
9        sync ack       peer to device                   epochs [3:0]
10       credit return  source VOQ to egress scheduler   bytes returned
=======  =============  ===============================  ====================================

The guaranteed-flow and Sync handshakes are specified in the control protocol
document (``doc/control_protocol.rst``).

7 Delivery and drops
====================

7.1 Delivery
------------

Every packet accepted at the ingress port is delivered exactly once, or counted as
dropped by exactly one cause of section 7.2. Packets with the same source port,
destination system port and class are delivered in the order they were accepted.
A delivered packet carries the bytes it was accepted with, the class it was sent
with, and its source system port.

A VOQ is (destination VOQ port, class). It sends only against credit. A credit is
2 KiB, and a packet costs its length plus the per-packet overhead register
(20 bytes at reset). A VOQ may send while its balance is positive, so one packet may
take the balance negative.

7.2 Drops
---------

Every drop is counted by cause. The following table gives the causes and counters.

==========================================  ===============================  =======================
Event                                       Action                           Counter
==========================================  ===============================  =======================
Unmapped system port                        packet consumed                  ``ING_DROP_UNMAPPED``
Empty multicast group                       packet consumed                  ``ING_DROP_MC_EMPTY``
Admission refused                           packet consumed                  ``ING_DROP_ADMISSION``
No packet descriptor                        packet consumed                  ``ING_DROP_NO_DESC``
Packet over 9,216 bytes                     truncated, pages freed           ``ING_DROP_OVERSIZE``
Frame CRC error                             frame dropped                    ``FRX_CRC_ERROR[l]``
Malformed frame                             frame dropped                    ``FRX_MALFORMED[l]``
Cell out of window                          cell dropped                     ``REO_DROP_WINDOW``
Cell with a stale epoch                     cell dropped                     ``REO_DROP_EPOCH``
Cell from an unsynchronized source          cell dropped                     ``REO_DROP_UNSYNCED``
Loss timeout                                partial and skipped packets      ``REO_LOSS_DROP[c]``
Link down                                   TX FIFO cells discarded          ``FTX_LINK_DOWN[l]``
Spray head cell with no usable link         cell discarded                   ``FTX_NO_ROUTE``
Egress buffer full                          packet dropped                   ``EGR_DROP_OVERFLOW``
VOQ flush                                   queued packets discarded         ``BUF_PKT_FLUSHED``
==========================================  ===============================  =======================

Admission decides once per packet at its first beat. A packet is admitted when its
VOQ's page count is below the VOQ's reserved minimum, or below the free shared pages
shifted right by the class exponent (``ALPHA``). A headroom of one maximum packet is
kept, so an admitted packet never runs out of pages.

8 Resets
========

While ``i_rst_n`` is low no port accepts a transfer: ``o_ing_tready``,
``o_egr_tvalid`` and every ``o_tx_valid`` are low, received link words are ignored,
and APB accesses complete with ``o_pslverr`` high and no effect. A core reset alone
clears all traffic state, tables, configuration and counters. The device then
synchronizes with every enabled peer before it sends data or flow status to it.
An APB reset alone leaves the core running with its configuration. An APB access
that the APB reset interrupts has no effect on the core. The first access after
either reset ends completes normally.

9 Registers
===========

The register map is given in the register document (``doc/registers.rst``) and in
the C header ``sw/pk_fic_regs.h``.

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
low, and within a port the highest non-empty class goes first. Both rules apply when
a packet is chosen from its queue, which is up to 14 packets ahead of the stream, so
a packet queued later, of any port and class, can start behind up to 14 packets
chosen before it. A packet starts in the first cycle in which ``o_egr_tvalid`` is
high with its first beat, and a packet that has started always completes. Once
``o_egr_tvalid`` is high the beat stays until it is taken.

``i_egr_xoff[p]`` is sampled at every rising edge of ``i_clk``. Let E be an edge at
which it is sampled high, and count the cycles from E, the cycle that begins at E
being the first. Then the following bound holds.

- At most 6 packets of port p that had not started before E start at or after E
  while ``i_egr_xoff[p]`` stays high. Their first beats are among the first 6 beats
  that appear on the egress stream at or after E, where a beat already presented
  before E is not counted.
- With ``i_egr_tready`` high in every cycle from E on, the last of them starts no
  later than the seventh cycle.

These are the packets whose first beat had already been read from the egress
buffer when xoff was sampled. Every other packet of port p, whether already chosen
or still queued, waits until ``i_egr_xoff[p]`` is sampled low and then starts in
its queue order.

4.3 Multicast
-------------

A packet with the multicast bit set is replicated to the VOQ ports named by
``MC_MEMBER`` entries base to base + count - 1 of its group's ``MC_GROUP`` entry,
each replica in the packet's class. Every replica is delivered as a packet of its
own, with bit 0 of its packet header flags set, and is ordered with the unicast
packets of its (source port, destination port, class). A group with a count of
zero, or a group number the build does not have, drops the packet
(``ING_DROP_MC_EMPTY``). The member VOQ ports of one group must lead to distinct
destination ports, because replicas on two VOQs keep no order between them.

Multicast is admitted against the per-class limits ``MC_PAGE_LIMIT`` and
``MC_DESC_LIMIT``, which are zero after reset, so software must set them before it
sends multicast. One multicast packet counts once in ``ING_PKT_ACCEPTED`` and once
per replica in ``BUF_PKT_DEQUEUED``, ``BUF_PKT_FLUSHED`` and ``SEG_PKT_DISCARDED``.

A group in use is changed by writing the new member list into ``MC_MEMBER``
entries that the old list does not use and then writing the ``MC_GROUP`` entry
once. Each packet to the group then goes to every member of the old list or to
every member of the new list, never to part of a list or to a mix of both. A
packet whose first beat is taken after the ``MC_GROUP`` write has completed goes to
the new list. An earlier packet may go to either list, and in the order in which
the packets are taken, every packet that goes to the old list comes before every
packet that goes to the new one. The entries of the old list may be written again
once a packet to the group, taken after the ``MC_GROUP`` write, has been delivered.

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

Sequence numbers count the cells of a context from 0 and wrap at 2^14, and restart
when the two devices synchronize. The packet index counts the packet headers of a
context and wraps at 2^16. It starts from 0 after a core reset of either device
and runs on across every other session change (section 7.1). Cells of one context may take different links,
but each link must deliver the cells of a context in the order they were sent on
it. A cell that arrives behind a later cell of its context on the same link is
handled as lost: the loss timeout skips it, and it is then dropped and counted out
of window (``REO_DROP_WINDOW``). The following table gives the packet header.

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
2           source device     the sender's ``DEV_ID``. A fabric element, which has no
                              device id, sends 127. A device ignores the field in
                              the frames it receives.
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
1           [6:5]     epoch             credit, credit return, credit settle: the
                                        sender's epoch (control protocol document)
2           [2:0]     class             traffic class
2           [3]       on                flow status: 1 ON, 0 OFF; credit: overdraft
                                        right (section 6.2)
2           [7:4]     count [11:8]      credit, credit settle: credit count, high bits
3           [7:0]     tag, count [7:0]  handshake tag, or the credit count's low bits
4 to 7      [31:0]    argument          depends on the type
==========  ========  ================  ==================================================

The following table gives the message types.

=======  =============  ===============================  ===============================================================
Type     Name           Direction                        Argument
=======  =============  ===============================  ===============================================================
1        flow status    source VOQ to egress scheduler   [0] one credit covers the lack (ON only)
2        credit         egress scheduler to source VOQ   credits added, 1, or 0 for a probe
3        setup          source to destination            rate [15:0], buffer minimum [30:16]
4        accept         destination to source            none
5        refuse         destination to source            none
6        release        source to destination            none
7        release ack    destination to source            none
8        sync request   device to peer                   [4] clean flag (control protocol, section 3.6), other bits zero
9        sync ack       peer to device                   epochs [3:0], [4] clean flag
10       credit return  source VOQ to egress scheduler   bytes returned, two's complement
11       credit settle  source VOQ to egress scheduler   balance in bytes, two's complement
=======  =============  ===============================  ===============================================================

The guaranteed-flow and Sync handshakes are specified in the control protocol
document (``doc/control_protocol.rst``), and so is the epoch that credit, credit
return and credit settle messages carry in byte 1 bits [6:5]. Section 6.1 gives the
rules of the credit messages at the scheduler, and sections 6.2 to 6.4 the rules at
the source.

6.1 Credit messages
-------------------

The egress scheduler counts, per source VOQ (egress port, class, source device),
the credits it has issued modulo 4,096, and every credit message carries that count
after the message in its count field (bytes 2 and 3). The argument holds 1 for a
credit and 0 for a probe, which adds no credit and asks the source for a settle.
Byte 2 bit 3 carries the overdraft right of section 6.2, and is zero in a probe. The
source keeps, per VOQ, the count of credits it has taken. A credit message with
count *n* gives the VOQ *g* = (*n* - count) mod 4,096 credits when *g* is 1 to
2,047, and sets its count to *n*. Otherwise it gives nothing. So a credit message
lost in a control cell is taken with the next message to the VOQ, and a duplicate
or an older message overtaken by a newer one adds nothing. Every other rule of a
credit (section 7.1) then applies to the *g* credits.

The source answers every probe at once with a settle: the VOQ's count in the count
field and its balance in bytes after the probe, two's complement, in the argument.
A settle needs a free message-queue entry and a synchronized peer, like a credit
return, and is not sent without them. No other event sends a settle. The count of a VOQ is cleared at core reset and
together with its balance when its destination device resets, by the same
mechanism, so that a credit of the new session that reaches the VOQ first finds
count zero.

The egress scheduler applies a settle ``SETTLE_WAIT`` cycles after it took it, when
everything the source sent before the settle has arrived or is lost. It lowers its
outstanding credit for the VOQ to the settle's balance plus 2,048 times the credits
issued and not yet taken (its count less the settle's), if that is less, and counts
the difference as settled. A settle whose count is ahead of the scheduler's by more
than 2,047 is dropped, and so is every settle of a device that the scheduler took
before a credit return with a negative argument from that device (section 7.1),
because the return has written off the balance that such a settle states.
``SETTLE_WAIT`` must exceed the largest control-cell delay
and the largest time from a packet's dequeue at a source to its arrival report at
the destination (fabric skew, ``LOSS_TIMEOUT``, one ``LOSS_TICK`` and the reorder
release backlog). The pk_egr_sched document, section 3, gives the bound within which
a lost charge is retired.

``PKT_OVERHEAD`` must be equal on every device, because a source and a destination
must count the same cost for a packet.

6.2 Flow status, credits and credit returns at the source
---------------------------------------------------------

A VOQ's flow status toward its destination device is ON while the VOQ holds a
packet and its balance is below two credits (4,096 bytes), and OFF otherwise. The
source sends ON when an enqueue finds the VOQ empty with a balance at or below zero,
and sends the new status when a burst changes it. A burst that leaves the VOQ
holding a packet at a balance at or below zero sends ON in every case. A credit that
leaves the status OFF sends OFF again. The status walker sends ON again for every VOQ that is ON, one
VOQ every ``STATUS_INTERVAL`` cycles. A VOQ whose VOQ port is not mapped toward a
synchronized peer sends nothing.

Bit 0 of the argument of an ON is set when one credit covers what the VOQ lacks,
that is when the cost of its packets, counted as their bytes plus 256 per packet,
less its balance is below 2,048 bytes. The count of 256 per packet covers any
``PKT_OVERHEAD``, so the bit is never set when one credit would not do. An OFF
carries argument zero, and so may an ON whose VOQ takes an enqueue in the cycle of
the decision.

A packet may take the balance to zero or below only when the latest credit that the
VOQ took carried the overdraft right. The latest credit is that of the latest
credit message that gave the VOQ at least one credit; a probe, a duplicate and an
older message overtaken by a newer one leave the right as it is. Otherwise a packet
is sent only when its cost is less than the balance. A burst that stops at a packet
whose cost is at least the balance, without the right, is decided again on the
balance and the right after it: when a credit taken meanwhile carried the right, or
raised the balance above the packet's cost, the VOQ sends on. Otherwise it returns
the whole balance in one credit return and sends ON, so a VOQ that waits for credit
holds none. A credit taken without the right after which the VOQ still lacks
credit, at a balance below two credits, sends ON. The following table gives the rule
of the egress scheduler.

=====================================  =============================================
Latest flow status of the VOQ          Credits sent to it
=====================================  =============================================
OFF                                    none
ON, bit 0 clear                        credits with the right, until the next flow
                                       status
ON, bit 0 set                          one credit without the right, then none until
                                       the next flow status
=====================================  =============================================

A credit of a reserved flow always carries the right, and a probe never does. One
credit without the right
lets the head packet go whenever bit 0 was set, and one credit with the right lets
any head packet go, so a VOQ that waits for credit is moved by its next credit.

A VOQ waits for credit while it holds a packet, its balance is at or below zero, its
peer is synchronized and, after a reset of the peer, the pass of section 6.4 has
reached it. A wait starts when the VOQ begins to wait, and again at
every credit taken, dequeue, flush or peer reset after which it still waits. A VOQ
whose wait has lasted the resend interval sends ON again, and once more after a
second interval, unless the wait has ended. The resend interval is the larger of
``RTT_INTERVAL`` and half ``SYNC_GUARD``, so it exceeds the largest control-cell
delay, counted from the status decision at the source. A resent ON therefore arrives
after every older flow status of the VOQ has arrived or been lost. This repairs an
ON lost in a control cell, and an ON that an older OFF overtook when the set of links
toward the destination changed, within one or two resend intervals. A wait whose
resends are spent, or that finds no room in the source's resend queue, is left to
the status walker.

An empty VOQ keeps at most one credit and returns the rest with a credit return
(type 10) whose argument is the bytes returned. A flush returns the whole positive
balance. A VOQ that stays empty with a positive balance for ``RTT_INTERVAL`` cycles
returns all of it, at once at the reset value of zero. The argument is two's
complement, and the scheduler lowers its outstanding credit for the VOQ by it. It is
negative only in the return that a ``VOQ_ATTR`` write sends to the old pair (section
7.1), and the scheduler then charges that credit as one that carried the right.

The source takes every credit message in the cycle it is offered, whatever the
state of its own outgoing messages. A flow status or a credit return that cannot
leave at once is owed: the return bytes count as returned at once, and the status
and the bytes are sent later in one message pair, as soon as the outgoing queue has
room. Consequently:

- A credit return may carry the bytes of several return decisions of one VOQ. The
  sum of the arguments of all returns sent for a VOQ equals its returned total less
  the bytes still owed (``VOQ_STATE`` words 5 and 6), less the balances written off
  without a message at peer resets and ``VOQ_ATTR`` writes (sections 6.4 and 7.1).
- An owed flow status is sent with the value the VOQ has when it leaves, which may
  differ from the one that was owed. Between two messages of one VOQ, the later one
  reflects the later state.
- A flow status can be sent twice with the same value.

At every credit-side change of a VOQ, credited = consumed + returned + balance
(``VOQ_STATE`` words 3, 4, 5 and 2), modulo 2^24.

6.3 Credit counts and settles at the source
-------------------------------------------

Each VOQ holds a 12-bit credit count K (``VOQ_STATE`` word 7), zero after reset
and after a peer reset (section 6.4). A credit message carries in its count field
(byte 2 bits [7:4] above byte 3) the number of credits the destination has issued
to the VOQ, modulo 4,096. The source takes g = (count - K) modulo 4,096 credits when
1 <= g <= 2,047: the balance and the credited total rise by 2,048 x g and K becomes
the count. Otherwise it takes nothing and K is kept (a repeated message, an older
message overtaken by a newer one, or a probe that brings nothing new). The argument
never sets the amount. A credit message lost on the way is therefore taken with the
next one. Every rule of section 6.2 for a credit then applies, with g credits taken,
including g = 0.

A VOQ takes credit messages only from the pair that its VOQ port names. A credit
message from device d for egress port p and class c goes to VOQ (v, c) when the
``MAP`` entry of system port (d, p) is valid with VOQ port v and the ``VOQ_ATTR``
entry of v names (d, p). Any other credit message changes no VOQ. The source
answers it with a flow status OFF for (d, p, c), and a probe also with a credit
settle whose count field is the probe's count and whose balance is zero, the OFF
first. Both are sent under the conditions of a settle given below. The OFF stops a
destination that still holds the pair as ON from issuing credit to it, and the
settle lets the destination retire what it issued toward the pair. The settle is
correct only while no ``VOQ_ATTR`` entry names the pair, which the order of section
7.1 ensures.

A ``VOQ_ATTR`` write leaves the count of each VOQ of its VOQ port unknown, because
the destination it names may have issued credit to that pair before. The first
credit message that such a VOQ takes sets K to its count and adds one credit, or
none for a probe. Later messages follow the rule above. A credit message of the pair
that is lost before that first one is not taken with it, and the destination
retires it with its next probe. While the count is unknown, ``VOQ_STATE`` word 1
bit 29 is set and word 7 reads zero. A peer reset of the named device sets K to
zero and known.

A credit message whose argument is zero is a probe. The source answers it with a
credit settle (type 11) whose count field is K and whose argument is the balance in
bytes, two's complement, both as they stand after the probe and any return it
caused. The settle follows that return and the flow status of the same
operation. It is sent only toward a synchronized peer, only when the balance lies
between -2^19 and 2^19 - 1, and only when the outgoing queue has room at once.
Otherwise it is not sent and is never owed, because the destination probes again.
Probes that reach the source in consecutive cycles for one VOQ, together with
credits between them, can be answered by one settle after all of them. No other
message is answered with a settle.

6.4 Peer reset at the source
----------------------------

When this device answers a Sync request with a full sync (control protocol,
section 3.1), the credit session with that peer restarts. The following rules hold
for every VOQ whose destination is that peer.

- The balance of the old session is written off without a message: it is added to
  the returned total (a negative balance lowers the total), and the credit count
  K becomes zero together with it. Nothing owed from the old session is sent, and no credit return or flow status decided before the full
  sync reaches the peer after it, except one already offered to the control plane.
- Every credit that the peer issues after its restart is added to the new balance.
  It is spent, returned or held, and is never written off. A credit message that
  the device took from the peer before the full sync, or before any other reset of
  the peer, adds nothing to the new balance, and a probe among such messages gets
  no settle.
- A burst started before the full sync and reported after it does not charge the
  new balance. Its cost is added to both the consumed and the credited total.
  It dequeues no packet after the full sync, and no packet of the old session
  crosses the fabric in the new one. Every packet it dequeued whose first beat
  is not yet packed into a cell is discarded before segmentation and counted in
  ``SEG_PKT_DISCARDED``. The remaining beats of a packet whose first beat is
  packed are discarded too, and the destination counts that packet from its
  packet index (section 7.1). The same holds at every other peer reset: the
  taking of a Sync ack and a peer-loss declaration.
- Enqueues, bursts and credits to every device continue without a pause. A pass
  over all VOQs completes within eight cycles per VOQ (8,192 cycles in the
  reduced profile, 65,536 in the full profile), and bursts to other devices lose
  at most one issue slot in eight while it runs.
- A VOQ that holds packets at the full sync and takes no enqueue before the pass
  or another credit-side operation reaches it is flushed, unless the eight-entry
  peer-reset flush queue is full at that moment: its packets are discarded and
  counted in ``BUF_PKT_FLUSHED``. Otherwise its packets are sent in the new
  session. A packet accepted after the full sync is discarded only when its VOQ
  is being flushed this way, and a VOQ that was empty at the full sync is never
  flushed for it.

7 Delivery and drops
====================

7.1 Delivery
------------

Every packet accepted at the ingress port is delivered exactly once, or counted as
dropped by exactly one cause of section 7.2. Packets with the same source port,
destination system port and class are delivered in the order they were accepted.
A delivered packet carries the bytes it was accepted with, the class it was sent
with, and its source system port.

A packet whose header the source has placed in a cell and that does not reach
the destination's egress buffer whole is counted once by the destination, in
``REO_LOSS_DROP`` of its class. The source counts only packets whose header never
entered a cell (``SEG_PKT_DISCARDED``, ``BUF_PKT_FLUSHED``). The destination counts
a packet in one of three places:

- the loss timeout, for a packet cut by a gap in its context or skipped behind it,
  and for a packet that its context holds open when no further cell of it arrives
  within the loss timeout,
- the flush of a continued peer reset (control protocol, section 3.6), for the
  packet that a reorder context holds open,
- the first packet header of the context after a peer reset, for the packets
  between the index it expected and the index of that header.

The third case covers packets lost at the end of a session, for example cells
discarded or lost in the fabric when the links fail, and packets whose cells the
flush dropped. It relies on the packet index running on across the session change.
The index restarts at 0 only at a Sync whose request or ack carries the clean flag
(control protocol, section 3.6), which a device sends until its traffic state
toward the peer leaves its reset value after a core reset. A context that carries
no packet after a session end keeps its count pending until its next packet.

Packets all of whose cells are lost at the tail of a context that then carries no
cell show no gap, so the destination counts them only at the context's next packet
header.

The count is the difference of two packet indexes modulo 2^16, so it is exact while
fewer than 32,768 packets of one context are neither delivered nor counted at a
session end. Those packets were all sent against credit that the destination
issued. The device check of pk_egr_sched keeps that credit below the egress buffer
in units of the packet cost times the page factor, and the page rule makes each
packet's share at least 256 bytes (pk_egr_sched document, sections 3.1 and 3.2).
With one overrun packet for each of the 32 VOQs that feed one context, the bound
per session is the egress buffer / 256 + 64 packets: 1,088 in the reduced profile
and 4,160 in the full profile. The bound holds per session. A context that
receives no cell through several session ends adds their losses up.

Two cases are counted nowhere or twice:

- packets that a device places in cells toward a peer between the peer's core
  reset and the Sync that restarts the index. Their destination lost its counters
  and its expected index with the reset.
- a packet that the egress buffer refused (``EGR_DROP_OVERFLOW``) while later
  cells of it were still held in the reorder buffer, when a continued peer reset
  or the loss timeout then ends it. It counts in ``REO_LOSS_DROP`` as well. This
  needs a full egress buffer, which the page rule prevents.

A VOQ is (destination VOQ port, class), and its number in ``FLUSH``, ``SETUP_VOQ``
and the entries of ``VOQ_MIN`` and ``VOQ_STATE`` is VOQ port x 8 + class. Each VOQ
port names one destination device and egress port in ``VOQ_ATTR``, and two VOQ ports
must not name the same pair, because the destination keeps one flow status and one
credit count per source device, egress port and class. The rule holds for every VOQ
port, also one that no ``MAP`` or ``MC_MEMBER`` entry names, because at each full
sync with the named device the VOQ port's VOQs send their flow status (OFF while
empty). ``VOQ_ATTR`` resets every VOQ port to device 0, port 0, so software writes
each unused VOQ port with a pair that no used VOQ port names. Unused VOQ ports may
share one such pair.

A ``VOQ_ATTR`` write renews the eight VOQs of its VOQ port before it completes.
Each balance is written off into the VOQ's returned total, the flushed and idle
marks are cleared and the credit count becomes unknown (section 6.3). A negative
balance and the owed return bytes go to the old pair in one credit return, whose
argument is their sum and may be negative. The return is sent only toward a
synchronized peer, in the session of that peer that the balance belongs to, and it
is never owed: the renewal waits until the outgoing message queue has room. A
positive balance is written off without a message, because a burst on the way may
still spend it, and the old destination retires what is left with its next probe.
A VOQ that holds packets then sends its flow status to the pair that the entry
names now. No burst starts while the write is performed, so each burst goes to the
pair named when it started, against that pair's balance. A write of the pair that
the entry already holds renews nothing: balances, counts and owed bytes stay, and
it is answered as soon as it is performed.

Software moves a VOQ port to another pair in the following order.

1. Stop the traffic to the old system port, remove the VOQ port from every
   ``MC_MEMBER`` entry and release its reserved flows.
2. Flush the eight VOQs and wait until ``VOQ_STATE`` shows each of them empty,
   with no positive balance and no owed bytes (words 1, 2 and 6).
3. Write the ``VOQ_ATTR`` entry.
4. Write the ``MAP`` entry of the new system port, then clear that of the old one.
5. Start the traffic to the new system port.

A ``MAP`` entry is cleared or rewritten only after the ``VOQ_ATTR`` entry of its
VOQ port has stopped naming the entry's pair. A pair that a ``VOQ_ATTR`` write stops
naming may be named again, by any VOQ port, only ``SYNC_GUARD`` cycles after that
write. ``SYNC_GUARD`` exceeds twice the largest control-cell delay, so every credit
message sent toward the pair's old VOQ port has arrived or is lost by then.

Credit messages of the old pair that are still on the way add nothing, and the old
destination retires them with its next probe (pk_egr_sched document, section 3.4).
With ``SETTLE_WAIT`` zero there are no probes, and each of these credits stays
charged at the old destination (pk_egr_sched document, section 3.1) until the next
peer reset between the two devices. The return of a negative balance raises the
old destination's outstanding credit for the pair by the debt, so that it counts
only these credits on the way.

A move return with a negative argument that is lost in a control cell leaves the
debt as a negative outstanding credit of the old pair at the old destination
until the next peer reset between the two devices, because a settle never raises
the outstanding credit. A VOQ port that names that pair again before the peer
reset holds up to that much more credit than the destination counts for the pair.

The following list gives what happens when the order or these rules are not kept.
In every case each packet is still delivered or counted as dropped.

- Written while the VOQ port holds packets, or while one of its bursts is in
  pk_buf: packets already handed to pk_buf leave for the old pair, and their cost
  does not charge the renewed balance unless the entry is written eight or more
  times before their report. A burst whose packets overrun the balance it was
  handed leaves up to one packet's cost as a negative outstanding credit at the old
  destination, as a lost move return does. Packets still queued leave for the new
  pair against its credit. The old destination stops issuing credit to the old pair
  when its next credit there is answered with OFF.
- A pair named again before ``SYNC_GUARD`` has passed: a credit message of the old
  VOQ port that arrives late can be taken a second time by the new one.
- A ``MAP`` entry changed while its VOQ port still names the pair: a probe of the
  pair gets a zero settle although the VOQ may hold credit, and the destination
  counts that VOQ's outstanding credit short by at most its balance.

A VOQ sends only against credit. A credit is 2 KiB, and a packet costs its length
plus the per-packet overhead register (20 bytes at reset). A VOQ may send while its
balance is positive, so one packet may take the balance negative.

Credit is conserved per VOQ: credits issued equal credits consumed plus credits
returned plus credits outstanding. A packet is consumed when its first beat reaches
the egress buffer, also when the buffer refuses it (``EGR_DROP_OVERFLOW``) or the
loss timeout aborts it after that beat (``EGR_PKT_ABORTED``). Settles (section 6.1)
retire packets none of whose beats reached the egress buffer, and credit returns
lost on the way. A peer reset writes off what was outstanding toward the reset
device. At the end of a test in which every source has gone idle, the destination's
counters satisfy

  issued = consumed + settled + returned + written off + outstanding,

where returned sums the return arguments as signed values and outstanding is the
sum of the balances the sources still hold. Software reads
issued (``SCHED_CREDIT_ISSUED`` x 2,048), settled (``SCHED_SETTLED_BYTES``) and the
message counts of returns and settles. Consumed is the sum of the costs of the
packets whose first beat reached the egress buffer, and the balances are read
through the ``VOQ_STATE`` table of each source.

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
Lost between segmentation and reassembly    counted once by the loss         ``REO_LOSS_DROP[c]``
                                            timeout, a peer-reset flush or
                                            the next header (section 7.1)
Link down                                   TX FIFO cells discarded          ``FTX_LINK_DOWN[l]``
Spray head cell with no usable link         cell discarded                   ``FTX_NO_ROUTE``
Egress buffer full                          packet dropped                   ``EGR_DROP_OVERFLOW``
VOQ flush                                   queued packets discarded         ``BUF_PKT_FLUSHED``
Destination reset after the buffer read     packet discarded before its      ``SEG_PKT_DISCARDED``
                                            header is packed
==========================================  ===============================  =======================

A packet whose first beat was packed before the reset of its destination is not
counted at segmentation. Those of its cells that arrive after the destination's
flush carry the old session's epoch and count per cell (``REO_DROP_UNSYNCED`` or
``REO_DROP_EPOCH``), and the packet counts once at the destination
(``REO_LOSS_DROP``, section 7.1). ``REO_DROP_RESET`` counts the cells that a
peer-reset flush frees, for diagnosis, and is not part of the balance of
section 7.1.

Admission decides once per packet at its first beat. A packet is admitted when its
VOQ's page count is below the VOQ's reserved minimum, or below the free shared pages
shifted right by the class exponent (``ALPHA``). A headroom of one maximum packet is
kept, so an admitted packet never runs out of pages. While ``DEV_SHARE`` is set, a
unicast packet admitted through the shared pool also needs its VOQ's page count to be
below a port room shifted right by the class exponent. The room pages are the free
pages less the headroom, without the unused part of the reservations. The device room
is twice the room pages less the pages held by the unicast VOQs of the packet's
destination device. The port room is the smaller of the room pages and half the
device room, less the pages held by the unicast VOQs of the packet's VOQ port. Both rooms are
signed, and a port room of zero or less admits nothing through the shared pool.
Each destination device also has an excess count, which rises by one for each unicast
page admitted for it, falls by two for each unicast page released and by 36 for a
packet truncated at 9,216 bytes, and stays between 0 and 255. While the excess is 128
or more the device is not draining, and its packet is refused when the device holds
at least half the free shared pages and the packet's VOQ port holds at least 1/32 of
them.

8 Resets
========

While ``i_rst_n`` is low no port accepts a transfer: ``o_ing_tready``,
``o_egr_tvalid`` and every ``o_tx_valid`` are low, received link words are ignored,
and APB accesses complete with ``o_pslverr`` high and no effect. A core reset alone
clears all traffic state, tables, configuration and counters. It also clears the
link counts of section 5.4, which the far end keeps, so every link must be down at
both ends while the core is in reset. The counts of both ends then restart when the
link comes up. The device then synchronizes with every enabled peer before it sends
data or flow status to it.
An APB reset alone leaves the core running with its configuration. An APB access
that the APB reset interrupts has no effect on the core. The first access after
either reset ends completes normally.

A reset of either domain must start at least 16 ``i_pclk`` cycles after the end of
the previous reset of either domain, and ``i_pclk`` must be no faster than ``i_clk``.
The register crossings come up again within that time. A reset that starts while
a crossing is still coming up can lose an access handed to it between the two
resets: the access is taken by the crossing and then neither performed nor
answered with PSLVERR. Each crossing checks the rule with an assertion in
simulation.

9 Registers
===========

The register map is given in the register document (``doc/registers.rst``) and in
the C header ``sw/pk_fic_regs.h``.

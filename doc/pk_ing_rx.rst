========================================
pk_ing_rx: Host Receive and Admission
========================================

1 Function
==========

pk_ing_rx takes packets from the host AXI4-Stream, looks up each packet's VOQ at its
first beat, decides admission once per packet, and hands the beats of admitted
packets to pk_buf. When pk_buf reports the page chain of a finished packet, the unit
sends the enqueue request to pk_voq. Refused packets are consumed at full rate and
never reach the buffer. The unit owns the mapping table, the page totals of each VOQ
and each VOQ port, the unicast page and excess counts of each destination device, the reserved
minimums and a copy of the multicast group table.

The unit accepts one beat per cycle and one packet start per cycle. ``o_tready`` is
low from the first clock edge of reset, during the table clear that follows reset
(section 8), and when the beat RAM or the packet record space is full. It is a flop,
loaded with the value that these conditions take in the next cycle.

2 Ports
=======

The ports are those of the ``u_ing_rx`` instance in ``pk_fic``. The following table
lists them.

=========================  =====  ===================  ===========================================
Port                       Dir    Type                 Function
=========================  =====  ===================  ===========================================
``i_cfg``                  in     ``regs_cfg_t``       ``alpha``, ``dev_share``, ``mc_page_limit``,
                                                       ``mc_desc_limit``
``i_tbl_valid/i_tbl_req``  in     ``tbl_req_t``        table access, one cycle
``o_tbl_rsp``              out    ``tbl_rsp_t``        answers ``MAP`` and ``VOQ_MIN``, zero otherwise
``i_tvalid`` to            in     AXI4-Stream          host packets (interface specification 4.1)
``i_tuser``
``o_buf_wr*``              out    ``buf_wr_t``         beats of admitted packets, valid/ready
``i_buf_wr_done*``         in     ``buf_wr_done_t``    chain of each finished packet, in order
``i_free_pages``           in     15 bits              free buffer pages
``i_free_descs``           in     15 bits              free packet descriptors
``i_page_rel*``            in     ``page_rel_t``       one per descriptor popped, no ready
``o_enq*``                 out    ``enq_req_t``        enqueue request to pk_voq, valid/ready
``i_rsv/o_rsv_rsp``        both   ``rsv_req_t``        reserved minimum requests from pk_ctl
``o_stats``                out    ``ing_rx_stats_t``   one-cycle event pulses
=========================  =====  ===================  ===========================================

Every output comes straight from a flop. The enqueue FIFO keeps a copy of its head
in flops (``OUTPUT_FLOPS`` of ``pk_fifo_ram``) for ``o_enq``.

3 Pipeline
==========

Every accepted beat is written into the beat RAM and, in parallel, enters a lookup
pipeline that never stalls. The decision for each beat is pushed into a decision
FIFO. Beats are read from the RAM in order, each in the first cycle after its
decision is known in which the output stage has a credit. A refused beat is
dropped when its read data arrives and gives its credit back at once. An admitted
beat moves into the output register, or into a spare register behind it, and
waits there for ``i_buf_wr_ready``. ``o_buf_wr_valid`` and ``o_buf_wr`` come
straight from the output register.

The output stage holds three beats: the RAM output register, the output register
and the spare. A read lands two cycles after it is issued and reaches the output
register one cycle later, and the credit of a beat that pk_buf takes is returned
in the same cycle, so three credits sustain one beat per cycle. A beat is decided
six cycles after its acceptance, read one cycle later, and its RAM entry is seen
free by ``o_tready`` one cycle after that, so the beat RAM needs eight entries. The
following table gives the lookup stages.

=====  ==========================================================================
Stage  Work
=====  ==========================================================================
C0     beat registered, beat index counted, mapping and group reads issued
C1     byte count of ``tkeep``, first half
C2     mapping data gives the VOQ, VOQ and port total reads issued
C3     reserved-slot match, packet length, forwarding matches for the count,
       pages held by the port, device pages with those not yet counted, device
       draining
C4     forwarded admitted count, pages held = admitted - released, limits, class
       as one-hot, owed-descriptor step, port rooms shifted, device limit compares
C5     decision, count update, page counting, record of a finished packet
=====  ==========================================================================

C5 closes the loop from one decision to the next, so it holds only the compares
and the choice. Every count that a decision can change (the current VOQ's admitted
and held pages, the owed descriptors, and each class's multicast pages and
descriptors) is formed in C5 for both outcomes from flops, and the decision
selects one with gates. Each class compares its own multicast counts, and the
one-hot class of the packet picks the result.

A VOQ's pages held is the difference of two wrapping totals of 15 bits: the
admitted total, written by C5 at every page start of an admitted unicast packet,
and the released total, written by the release pipeline for each ``i_page_rel``.
Each side has its own one-read one-write table. Admission reads a copy of the
released totals, which may lag by a few cycles and so can only overstate the pages
held.

At the end of each admitted packet a record (VOQ, length, source port, descriptor
need and, for multicast, the member list base) is queued. ``i_buf_wr_done`` completes the oldest record with the
first page and page count, and the completed request waits in the enqueue FIFO
for ``i_enq_ready``. Up to 32 packets may be between acceptance and enqueue. A new
packet start waits while 32 are outstanding.

4 Admission
===========

4.1 Unicast
-----------

A unicast packet is admitted at its first beat when its destination is mapped, a
descriptor is available (section 4.5), and either condition below holds.

- Its VOQ holds a reserved minimum and the VOQ's pages held are below it.
- The VOQ's pages held are below the dynamic threshold, the shared free pages
  shifted right by ``alpha`` of the packet's class, and below the threshold of
  its port room, and its destination device is within its limit (section 4.2).

The shared free pages are computed every cycle as::

    shared = free - pending - set_aside - 36 - 8

``set_aside`` is the sum over the reserved slots (section 4.3), added two slots per
stage (six cycles full, four reduced). A release reaches the sum nine cycles later
in the full profile and seven in the reduced one (the release register, the slot
count, the slot reserve and the stages). ``free`` is ``i_free_pages`` delayed by the
same number of cycles, so a release never shows in ``free`` before it shows in the
set-aside. ``pending`` counts each page admitted at C5 until pk_buf has taken its
first beat and four more cycles plus that delay have passed, so an allocation is
counted once at least and never missed. 36 pages are the headroom of one maximum
packet, and 8 pages cover the packets decided while the thresholds (two further
stages) have not yet seen their pages. A threshold of zero or less admits nothing
through the shared pool.

Back-to-back packets to one VOQ see each other's pages. C5 keeps the running
count of the packet just decided, and the admitted-count read is forwarded from the
last three writes, so a packet decided one cycle after another on the same VOQ
counts all of its pages. C5 also keeps the released total of that VOQ and takes
every release written for it, so a VOQ that receives every packet for a long time
sees its pages fall as pk_buf frees them. The held pages of that VOQ take such a
release two cycles after it is written, which can only overstate them. The released
total read for a new packet is forwarded from the releases written while it is
read.

4.2 Device and port limits
--------------------------

While ``DEV_SHARE`` is set, a unicast packet admitted through the shared pool also
needs its VOQ's pages held to be below a threshold taken from two nested rooms, one
for its destination device and one for its VOQ port::

    device room = 2 x room - pages(device)
    port room   = min(room, device room / 2) - pages(port)

The threshold is the port room shifted right by ``alpha`` of the packet's class. The
rooms are signed, the halving rounds down, and a port room of zero or less admits
nothing. pages(device) counts the pages held by the unicast VOQs of the packet's
destination device, pages(port) those of the eight unicast VOQs of its VOQ port (the
VOQ number shifted right by three), and room is the free pages less the headroom,
``free - pending - 36 - 8`` of section 4.1, without the set-aside. The unused part
of a reservation is kept by the class threshold, while the pages that a reserved
VOQ holds are in its device and port pages like any others. The factor of two is ``DEV_SHIFT`` = 1 and the halving ``PORT_SHIFT`` = 1 in
pk_ing_rx_adm. With ``DEV_SHARE`` clear only the class threshold applies.

The VOQs of a port share the port room, and the ports of a device share half of the
device room each. Pages taken by a blocked port lower the threshold of the other
ports of its device rather than refusing them, and a port or device that holds
nothing meets the class threshold alone. A device stops taking pages once it holds
twice the room pages, so a single busy destination can take up to two thirds
of the pool, and *k* devices that release nothing after they were served leave about
980 / (2 *k* + 1) of the 980 shared pages of the reduced profile free, 327 for one
device and 196 for two, while no reservation sets pages aside.

A device that takes far more pages than it releases, as a blocked one does, meets a
further limit. Each device has an excess count, which rises by one for each admitted
page, falls by 36 for an abort and by two for each released page, stops at zero and
at 255, and is cleared with the device's page count. A device is draining while its
excess is below 128, that is, while pk_buf releases at least half of the pages
admitted for it, after a lead of 128 pages. The lead lets a served device take a
burst before its releases catch up. The excess never exceeds the page count, so a
device holding fewer than 128 pages is always draining. A packet to a device that is
not draining is refused when both of these hold:

============================  ====================================================
Level                         Condition for refusal
============================  ====================================================
device                        2 x pages(device) >= shared
VOQ port                      32 x pages(port) >= shared
============================  ====================================================

The factor of 32 is ``PORT_ESC`` = 5 in pk_ing_rx_adm. A port of such a device that
holds less than 1/32 of the free shared pages is still admitted, so the open ports of
a partly blocked device keep their traffic while the blocked ports take pages. A
device whose ports are all blocked before it is served stops near half the free
shared pages (16 VOQ ports of 1/32 each), plus up to one packet for each VOQ admitted
while its port was below its share. In the reduced profile such a device with 16 VOQ
ports of 1,500-byte packets at ``alpha`` 0 leaves 508 of 1,024 pages free.

Neither limit applies below a reserved minimum or to multicast. The limits leave
these cases open:

- A device keeps the pages it took while it was draining. Other destinations then
  meet class thresholds over the free pages that its room left, not over the whole
  pool.
- The room pages include the unused part of the reservations, which the shared
  pages exclude. Beside a large set-aside, a draining device can therefore take
  the whole shared pool before its block, and a destination that starts later then
  meets a class threshold of zero until the set-aside is used or released.
- An empty VOQ is admitted a whole packet while its port room is positive, so the
  blocked VOQs of a draining device can together take more than the device room.
  Once the pages of such a device exceed twice the room pages, every port of
  the device, the open ones included, is refused until the blocked pages are
  released.
- Every page taken by another destination or by multicast lowers the room pages and
  so each device room by two pages.
- A device that is not draining and maps more than 16 VOQ ports can hold more than
  half the free shared pages, 1/32 of them for each port, up to its device room.
- Pages held below a reserved minimum count in the device and port pages and in the
  excess, so a reserved flow lowers the rooms of the other classes of its port and
  device by what it holds, as a best-effort VOQ does.
- Multicast pages are not counted. A group with a member on a blocked device is
  limited only by ``mc_page_limit`` and the class threshold (section 4.4).

The device counts and excess counts are flops, one of each per device, with one more
count for all devices. Each takes an admitted page or an abort one cycle after C5
and a release a few cycles after ``i_page_rel``, with the steps of both formed ahead
as for the slot counts. The device of a release comes from a table of the device of
each VOQ port, written at every admitted unicast packet start. A VOQ port changes
device only once it is empty (interface specification, section 7.1), so every
release finds the device its pages were counted to. A multicast release touches
neither the table nor the counts. A VOQ port moved while it holds pages, or whose
pages are released after its move, leaves its old device's counts high and the new
one's low, and a count that would fall below zero stops at zero and clears the
excess. Every device count and excess is cleared in each cycle in which the total is
zero and no page is added or released, so such counts are put right whenever the
buffer holds no unicast page. Whether a device drains is registered from its excess.

The pages held by a VOQ port are the difference of two wrapping totals, as for a
VOQ. C5 writes the port's admitted total at every page of an admitted unicast packet
and keeps the total of the current packet's port, so a packet to the same port in
the next cycle continues from it. The released totals have a read-modify-write of
their own (section 6) and a copy that admission reads. Both port tables answer in
C3, which takes the two admitted writes that the read missed from the write history
and a release written during the read from C2. Releases written later are missed,
which only overstates the pages held.

C3 also counts the pages that the reads lack and adds them to the device count. The
device count lacks the pages of C5 in the last cycle, in the current one and in the
next, and the port totals the last two of these, which are added to the device
count twice, at the weight of the port pages in the device room. A unicast start
counts as a page whether or not it is admitted, and so does every even beat of the
current unicast packet, so back-to-back packets of one device or port see each
other's pages. Aborts and releases not yet counted are ignored. Each of these only
overstates the pages held. C3 also reads whether the device drains.

C4 forms the port room within the pool and within the device room from the room
pages of the same cycle as the class threshold, which pk_ing_rx_pool registers
beside the free shared pages, each with one three-input
subtract, and shifts them by ``alpha`` and by ``alpha`` + 1. C4 also compares twice
the device count and 32 times the port's pages held, with the missed pages, against
the free shared pages, and registers the refusal of a device that is not draining.
C5 compares the VOQ's pages held with the class threshold and both shifted rooms in
parallel, so the decision gains two compares and two AND inputs. The free shared
pages take an admitted page about three cycles after the counts, so the device room
may admit up to six pages more than stated, the port room up to three, and either
refusal condition up to three pages late. The class threshold and the headroom of
section 4.1 still hold. Each room fits in ``PAGE_W`` + 5 signed bits.

4.3 Reserved minimums
---------------------

A VOQ with a reserved minimum *m* sets aside, outside the shared pool, its minimum
plus 35 pages less the pages it holds, and never less than zero::

    set_aside(VOQ) = max(0, m + 35 - held)

A packet admitted below the minimum holds at most *m* - 1 pages before it starts,
and takes at most 36 pages, so it ends within *m* + 35 pages and uses only pages of
its own set-aside. A packet admitted through the shared pool meets the headroom of
section 4.1. Hence an admitted packet never finds the allocator empty.

The review case of two flows A and B, each with a minimum of 36 pages and holding 35,
runs as follows. Each sets aside 36 + 35 - 35 = 36 pages, 72 in all. The shared pool
refuses best-effort packets once free pages fall to 72 + 44 or fewer. A 9,216-byte
packet for A takes 36 pages from A's set-aside and one for B takes 36 from B's, and
both complete. The bring-up testbench runs this case with the pool filled to its
refusal point (90 pages free); both packets are admitted and 18 pages remain.

The held pages of a slot count from the moment it was allocated and stop at zero,
so pages the VOQ held before the reservation are never counted. The set-aside is
then at least as large as the rule above requires.

Minimums live in ``BUILD.rsv_flows`` slots (64 full, 16 reduced), one per VOQ. A
request comes from pk_ctl on ``i_rsv`` or from software as a ``VOQ_MIN`` write, and
both take the same path, one request at a time. The engine compares the VOQ with
every slot, then registers the matching slot and its minimum, and only then decides,
so a request is answered three or four cycles after it starts:

1. A release, a minimum of zero, or a smaller minimum applies at once.
2. A larger minimum is granted when the shared free pages cover the increase
   (the new minimum less the old one, or the new minimum plus 35 for a new slot).
   The increase is then held outside the set-aside sum until the sum includes it,
   and the slot becomes usable for admission six cycles after the answer, when the
   thresholds have seen it.
3. A request that finds no free slot is refused.

``o_rsv_rsp`` answers every ``i_rsv`` request with its flow number and ``granted``.

4.4 Multicast
-------------

A multicast packet is admitted when its group has replicas, the class's multicast
pages are below both ``mc_page_limit`` and the class's dynamic threshold, the class's
multicast descriptors plus the replica count stay within ``mc_desc_limit``, and the
descriptors are available (section 4.5). The replica count and the member list
base come from one read of this unit's copy of the group table at the first beat,
and the base travels in the enqueue request beside the count. pk_voq replicates
from that base, so a packet whose first and last beats fall on either side of an
``MC_GROUP`` write goes to exactly the list whose count admission charged. A group
number at or above ``BUILD.mc_groups`` counts as an empty group. Multicast pages are
counted per class and released when the last replica is read.

4.5 Descriptors
---------------

A unicast packet needs one descriptor and a multicast packet one per replica. The
unit counts the descriptors owed by packets admitted but not yet accepted by pk_voq,
and admits a packet only when::

    owed + need <= free_descs - (largest group + 32)

The largest group is the largest replica count written since reset. This headroom
covers one group being replicated inside pk_voq, the enqueue pipeline and the
descriptor FIFO toward pk_buf, and pk_buf's lag in ``o_free_descs``. The descriptors
of a request that pk_voq takes leave ``owed`` three cycles after the handshake. The
decrement passes one register more than the increment of an admission, so that each
outcome of the decision is a single add, and this only overstates ``owed``.

4.6 Oversize packets
--------------------

Beats 0 to 71 of a packet hold 9,216 bytes. When beat 71 is not the last, it is sent
with ``eop`` and ``discard`` set, the rest of the packet is dropped, its 36 pages are
taken off the counts at once, and ``drop_oversize`` is pulsed. pk_buf frees the chain
and answers ``aborted``; no enqueue follows.

4.7 Drop causes
---------------

Each refused packet pulses exactly one cause in ``o_stats``, checked in this order:
unmapped destination (device out of range, invalid entry, or VOQ port at or above
``BUILD.voq_ports``), empty group, no pages (``drop_admission``), no descriptor.
``pkt_accepted`` pulses when the enqueue request is taken, so packets received equal
accepted plus every drop.

5 Tables
========

The following table gives the tables of this unit and their words. Reads answer
within five cycles, writes two cycles after they are performed. The answers of the
tables are merged into one output register, which adds the last cycle.

=============  ===========  ===================================  =================================
Table          Address      Word                                 Storage
=============  ===========  ===================================  =================================
``MAP``        system port  [15] valid, [9:0] VOQ port           one-read one-write RAM,
                                                                 devices x 32 words of 11 bits
``VOQ_MIN``    VOQ          write [14:0] minimum pages, 0        flop slots
                            releases; read and write answer
                            [14:0] minimum
``MC_GROUP``   group        [13:0] member list base, [26:16]     one-read one-write RAM,
                            replica count, written only; pk_voq  groups x 25 bits
                            answers
=============  ===========  ===================================  =================================

A ``MAP`` read borrows the lookup read port in a cycle with no beat in C0, which the
input makes by holding ``o_tready`` low for one cycle. A write that meets a lookup of
the same entry gives the lookup either the old or the new entry. Replica counts above
1,024 are taken as 1,024, because a group names each VOQ port at most once.

The per-VOQ counts use three tables of ``BUILD.voqs`` words of 15 bits: the admitted
totals, the released totals and the copy of the released totals. The per-port counts
use three such tables of ``BUILD.voq_ports`` words.

6 Releases
==========

``i_page_rel`` carries one popped descriptor per cycle. For unicast, a release with
non-zero pages goes through a three-stage read-modify-write of the released totals
that takes missed writes from its own last three stages, and updates the matching
reserved slot. For multicast it lowers the class's multicast descriptors by one and
its multicast pages by the pages freed. The release register also forms the page
step of the release alone and combined with an admitted page (+1) or an abort
(-36), so that every slot count and multicast page count takes one adder. The
released-total write of the next cycle is published one cycle ahead, so that the
admission stages match it against their VOQs from flops. pk_ing_rx_port keeps the
released totals of each VOQ port with a read-modify-write of the same form and
writes the copy that admission reads.

7 Requests that meet
====================

- Two packets to one VOQ in consecutive cycles: the second sees the first's pages
  (section 4.1).
- An admission and a release on one VOQ in the same cycle: the admission may miss
  the release and sees more pages held than there are.
- An admission and a release for one device in the same cycle: the count takes both
  in one step, and the decision sees the release some cycles later.
- An admission and a release for one VOQ port in the same cycle: the admission
  misses the release and sees more pages held than there are.
- Two packets to one device or one VOQ port in consecutive cycles: the second
  counts the first's pages (section 4.2). The current VOQ of C5 sees a release two
  cycles after it is written.
- A reservation change and an admission decided in the same cycles: the admission
  uses the old minimum, and any change of a slot removes it from packets still in
  the pipeline.
- A table write and a lookup of the same entry: old or new entry, never a mix.
- A ``VOQ_MIN`` write and a pk_ctl request: the table write goes first.

8 Reset and table clear
=======================

After ``i_rst_n`` rises the unit writes zero into every table entry, one address per
cycle, for as many cycles as the largest table of this unit or pk_voq (16,384 in the
full profile, 1,024 reduced). Both units clear for the same number of cycles.
``o_tready`` stays low meanwhile, and a table access that arrives is held and
performed when the clear ends, so its answer may come up to that many cycles late.

9 Assumptions on neighbours
===========================

- pk_buf shows an allocated page in ``o_free_pages`` within four cycles of taking the
  page's first beat, and shows a freed page no earlier than the ``i_page_rel`` that
  releases it.
- pk_buf answers every ``eop`` with ``i_buf_wr_done`` in order. The discard beat is
  beat 71, the second beat of the packet's 36th page, so it needs no new page.
- pk_voq issues an accepted request's descriptors without queueing more than one
  group beyond the 32 held back.
- For a multicast request ``o_enq.refs`` carries the replica count that admission
  charged, ``o_enq.base`` the member list base read with it, and ``o_enq.voq`` the
  class in bits [2:0]. pk_voq replicates to member entries ``base`` to
  ``base + refs - 1`` and does not read its own group table for the request.

10 Assertions
=============

The unit checks, among others: an admitted page never finds ``i_free_pages`` at or
below the pages handed over in the last four cycles; every ``i_buf_wr_done`` matches a
record and its abort flag; no FIFO overflows; handshake payloads hold while stalled;
``tkeep`` is all ones before the last beat and contiguous on it; one table request
at a time; the unicast page total never falls below zero.

11 Storage
==========

The following table lists every array of the unit with its depth, the loop that
sets the depth, and where it is held. Sizes are given for the reduced and the
full profile. Arrays on macros sit behind ``pk_ram_1r1w``.

=====================  ====================  ==================================  ===================
Array                  Entries x bits        Depth set by                        Storage
=====================  ====================  ==================================  ===================
Beat RAM               8 x 1,024             acceptance to decision (6), read    macros
                                             (1), count seen free (1)
Output stage           3 x 1,024             RAM read to pop (3), credit         flops (pipeline and
                                             returned in the pop cycle           skid)
Decision FIFO          8 x 5                 as the beat RAM                     flops, 40 bits
Packet records         32 x 90               packets between acceptance and      macros
                                             ``i_buf_wr_done``
Enqueue requests       32 x 89               as the packet records               macros
``MAP``                512 / 4,096 x 11      system ports                        macros
Group entries          256 / 4,096 x 25      groups                              macros
Admitted totals        1,024 / 8,192 x 15    VOQs                                macros
Released totals        1,024 / 8,192 x 15    VOQs                                macros
Released copy          1,024 / 8,192 x 15    VOQs                                macros
Reserved slots         16 / 64 x 78          reserved flows, read all at once    flops
                                             by the set-aside sum and the
                                             admission match
Multicast counts       8 x 31                classes, updated in every cycle     flops
Device counts          16 / 128 x 15, and    devices, updated in every cycle     flops
                       one total of 15
Excess counts          16 / 128 x 8          devices, updated in every cycle     flops
Port admitted totals   128 / 1,024 x 15      VOQ ports                           macros
Port released totals   128 / 1,024 x 15      VOQ ports                           macros
Port released copy     128 / 1,024 x 15      VOQ ports                           macros
VOQ port devices       128 / 1,024 x 4 / 7   VOQ ports                           flops / macros
Reservation queue      4 x 36                requests from pk_ctl, one at a      flops
                                             time
=====================  ====================  ==================================  ===================

The record and enqueue FIFOs are ``pk_fifo_ram`` with ``FORCE_MACROS`` set, and the
group counts and the three port tables use ``FORCE_MACROS`` in the reduced profile,
where they are under the flop limit. The multicast counts stay in flops because an admission and a release
can change two classes in one cycle. The decision FIFO (40 bits) and the
reservation queue (144 bits) are small flop FIFOs.

12 Synthesis
============

The following table gives the figures of ``make synth UNIT=pk_ing_rx PROFILE=reduced``
and ``make synth UNIT=pk_ing_rx PROFILE=full``, timed at the slow corner. Cells count
standard cells and macros. Slack is the worst setup slack in picoseconds, as
synthesized and after ``repair_design``.

=========  ========  ======  ======  ==================  ==================  ======
Profile    Cells     Flops   Macros  Slack (netlist)     Slack (repaired)    Levels
=========  ========  ======  ======  ==================  ==================  ======
reduced    55,726    9,595   60      +391.2              +283.5              15
full       87,852    13,421  283     -2,746.0            +397.6              15
=========  ========  ======  ======  ==================  ==================  ======

Levels is the deepest of the ten worst register groups after repair. The full
profile row predates the device counts, the port totals and the rooms of section
4.2 and has not been run since. The reduced row is the unit as it stands.
In the full profile no register group had a path of more than 16 levels after
repair. In the reduced profile the worst paths after repair run from the
admission and release event registers into the excess counts and the device counts
(16 and 17 buffers), whose step selects reach every counter. The
negative netlist slack of the full profile is the unbuffered fanout of the table
clear flag into the write ports of the count tables, and no endpoint fails after
repair. The reduced profile meets the cell
target of about 60,000.

Before the present pipeline the full profile had +198.8 ps after repair and the
reduced one +273.6 ps. The decision then chose a class count through a multiplexer
and added to it, and the held pages were subtracted after the decision, in 23 and
24 levels. The set-aside sum added four slots per stage, in 24 levels.

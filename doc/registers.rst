=============================
Pukaki-FIC Register Reference
=============================

1 Access
========

The registers are 32 bits wide at word-aligned byte addresses on the APB4 port.
``i_pstrb`` selects the bytes a write changes. An access to an address that is not
listed or not word-aligned, and every access while the core is in reset, completes
with ``o_pslverr`` high, read data zero and no effect. Every access crosses into the
core clock domain, so ``o_pready`` stays low for a few cycles of both clocks (about
ten ``i_pclk`` cycles at 100 MHz). An access that finds the core in reset waits up to
16 ``i_pclk`` cycles for it to come up before it completes with ``o_pslverr``.

A write to a read-only register is ignored and completes without error. A write-only
register reads zero. In write-only and write-one-to-clear registers the bytes whose
strobe is low are taken as zero. Bits outside a register's field read zero and ignore
writes.

Configuration, tables and counters live in the core clock domain. A core reset
returns them to the reset values below. An APB reset alone changes none of them.
What each reset does to an access in flight is given in pk_regs Registers and
Statistics, section 4. The C header ``sw/pk_fic_regs.h`` gives the same map.

2 Configuration
===============

The following table lists the configuration registers. The access is RW unless
stated.

=======  =========================  ========  ===========  ==============================================
Offset   Name                       Bits      Reset        Function
=======  =========================  ========  ===========  ==============================================
0x0000   ``ID``                     [31:0]    0x504B4643   block identifier, RO
0x0004   ``BUILD``                  [31:0]    build        [0] mesh, [1] reduced, [11:8] links,
                                                           [23:16] devices, RO
0x0008   ``SCRATCH``                [31:0]    0            free for software
0x0010   ``DEV_ID``                 [6:0]     0            own device id
0x0014   ``PKT_OVERHEAD``           [7:0]     20           bytes added to each packet's credit cost
0x0018   ``STATUS_INTERVAL``        [15:0]    64           cycles between flow-status walker steps
0x001C   ``KEEPALIVE``              [15:0]    256          cycles between credit frames on a quiet link
0x0020   ``LINK_CREDITS``           [15:0]    0x0410       [7:0] data, [15:8] control cell credits
0x0024   ``SPRAY_THRESHOLD``        [7:0]     32           read and written, no effect
0x0028   ``REACH_AGE``              [15:0]    4096         cycles before a silent link ages out
0x002C   ``LOSS_TIMEOUT``           [15:0]    1200         reorder loss timeout in cycles
0x0030   ``LOSS_TICK``              [15:0]    200          reorder age tick in cycles
0x0034   ``SYNC_GUARD``             [15:0]    8192         sync guard time in cycles, above twice the
                                                           largest control-cell delay, the largest
                                                           data-cell lifetime and the peer-reset walks
                                                           (control protocol, section 4)
0x0038   ``SETUP_TIMEOUT``          [15:0]    16384        guaranteed-flow setup timeout in cycles
0x003C   ``RTT_INTERVAL``           [15:0]    0            cycles an empty VOQ keeps its credit before
                                                           it returns it, and the shortest flow-status
                                                           ON resend interval (interface, section 6.2)
0x0040   ``REO_QUOTA``              [15:0]    2048         bytes a reorder context releases per turn
0x0044   ``MESH_PEER``              [22:0]    0            mesh peer device of group 0 [6:0], 1 [14:8],
                                                           2 [22:16]; bits 7 and 15 read zero
0x0048   ``ALPHA``                  [31:0]    0x22222222   admission exponent of class c at [4c+3:4c]
0x004C   ``SETTLE_WAIT``            [15:0]    8192         cycles a credit settle waits before it is
                                                           applied, 0 turns probes and settles off
0x0050   ``PEER_ENABLE0..3``        [31:0]    0            peer device d enabled at bit d mod 32 of word
                                                           d / 32, stride 4
0x0060   ``PAGE_FACTOR``            [8:0]     0x002        egress page factor K = 2^a + 2^b: [3:0] a,
                                                           [7:4] b, both -3 to 4 in two's complement,
                                                           [8] enables the b term
0x0064   ``PEER_LOSS_TICK``         [15:0]    128          tick of the peer-loss timers in cycles, 0 turns
                                                           the declaration off
0x0068   ``DEV_SHARE``              [0]       1            limits the unicast VOQs of each destination
                                                           device and VOQ port to nested rooms taken
                                                           from the free pages, and a device
                                                           that does not drain to half of them
                                                           (interface, section 7.2)
0x0080   ``MC_PAGE_LIMIT0..7``      [14:0]    0            multicast page limit per class, stride 4
0x00A0   ``MC_DESC_LIMIT0..7``      [14:0]    0            multicast descriptor limit per class, stride 4
0x00C0   ``QUANTUM0..7``            [15:0]    2048         DWRR quantum per class in bytes, stride 4
0x0100   ``PORT_RATE0..31``         [15:0]    0x5355       credit rate per egress port in bytes per
                                                           cycle, 8.8 fixed point, stride 4
0x0180   ``PAUSE_THRESHOLD0..31``   [20:0]    262144       pause threshold per egress port in bytes,
                                                           stride 4. In the reduced profile the reset
                                                           value is the whole egress buffer and gives
                                                           no isolation between ports: for isolation
                                                           each port's threshold must be at most its
                                                           share of the buffer.
=======  =========================  ========  ===========  ==============================================

3 Commands and tables
=====================

The following table lists the command, table and status registers.

=======  =======================  ========  ===========  ==============================================
Offset   Name                     Bits      Reset        Function
=======  =======================  ========  ===========  ==============================================
0x0200   ``FLUSH``                [12:0]    0            write a VOQ number, VOQ port x 8 + class, to
                                                         flush that VOQ, WO
0x0210   ``SETUP_VOQ``            [12:0]    0            VOQ of a guaranteed-flow request
0x0214   ``SETUP_PEER``           [12:0]    0            destination of the request: [6:0] device,
                                                         [12:8] egress port; bit 7 reads zero
0x0218   ``SETUP_RATE``           [15:0]    0            rate, bytes per cycle, 8.8 fixed point
0x021C   ``SETUP_MIN``            [14:0]    0            buffer minimum in pages
0x0220   ``SETUP_CMD``            [8:0]     0            [5:0] flow, [8] 1 release, 0 setup, WO
0x0224   ``SETUP_STATUS``         [31:0]    0            [5:0] flow, [8] granted, [31] valid, RO
0x0300   ``TBL_ADDR``             [19:0]    0            [15:0] entry, [19:16] table
0x0304   ``TBL_WDATA``            [31:0]    0            write data of a table access
0x0308   ``TBL_CMD``              [1:0]     0            1 read, 2 write, WO; completes with the access
0x030C   ``TBL_RDATA``            [31:0]    0            read data of the last table access, RO
0x0400   ``IRQ_STATUS``           [7:0]     0            interrupt causes, write 1 to clear
0x0404   ``IRQ_ENABLE``           [7:0]     0            interrupt enables
0x0410   ``FREE_PAGES``           [14:0]    pages        free ingress buffer pages, RO
0x0414   ``FREE_DESCS``           [14:0]    descs        free packet descriptors, RO
0x0418   ``REO_FREE_SLOTS``       [11:0]    slots        free reorder slots, RO
0x041C   ``LINK_UP``              [11:0]    0            link status, RO
0x0420   ``PEER_SYNCED0..3``      [31:0]    0            synchronized peers, as PEER_ENABLE, own
                                                         device's bit zero, RO
=======  =======================  ========  ===========  ==============================================

A write to ``FLUSH`` of a VOQ that the build does not have (at or above 1,024 in the
reduced profile, 8,192 in the full profile) completes with ``o_pslverr`` and no
effect.

A flush discards the packets queued in its VOQ, and not yet taken by a burst, when
it reaches the dequeue engine of the ingress buffer, and every packet that joins
the VOQ after that until the flush finds the VOQ empty. The flush reaches the
engine behind every burst and flush already handed to it. With these paths idle it
arrives 11 core cycles after the write is performed, no later than 5 cycles after
the write completes. A packet joins its VOQ at the earliest 24 cycles after its last beat is
taken, later when the enqueue path is busy. With both paths idle, a packet of an
otherwise empty VOQ whose last beat is taken less than 13 cycles before the write
is performed is therefore sent. The flush discards at most one packet per cycle,
and once the engine's 16-entry packet queue is full no faster than the reader frees
the chains (two cycles per page). While it works through a backlog it therefore
also discards packets taken after the write has completed, as long as they join
the VOQ before it is empty. To discard a known set of packets, software stops the
traffic to the VOQ before the write.

A write to ``SETUP_CMD`` sends the request made of ``SETUP_VOQ``,
``SETUP_PEER``, ``SETUP_RATE``, ``SETUP_MIN`` and the flow and release bits of the
written value. The egress port names the port at the destination device that the
reserved flow leaves on, and it need not match the port bits of ``SETUP_VOQ``.
``SETUP_STATUS`` holds the last answer: bit 31 is set by every answer
and cleared by a ``SETUP_CMD`` write, and an answer in the same cycle as that write
keeps it set.

A write to ``TBL_CMD`` performs one access on the table named in ``TBL_ADDR``, and the
APB write completes when the table has answered. ``TBL_RDATA`` takes the answer of
reads and writes. A command other than 1 or 2, or a table number outside 1 to 7,
completes with ``o_pslverr`` and performs nothing. An access that gets no answer
within 2,048 core cycles (reduced profile) or 32,768 (full profile) completes with
``o_pslverr`` and leaves ``TBL_RDATA`` unchanged. A write that the table owner
refuses completes with ``o_pslverr`` and leaves the entry as it was, and ``TBL_RDATA``
takes the owner's answer. The bound is twice the table clear
that follows a core reset, during which the owners hold table accesses. The
following table gives the tables. The unit documents give each entry's word.

=====  =================  ==========================================================
Id     Table              Entry
=====  =================  ==========================================================
1      ``MAP``            system port to VOQ port: [15] valid, [9:0] VOQ port
2      ``VOQ_ATTR``       VOQ port to destination: [6:0] device, [12:8] port, one VOQ
                          port per destination port. A write renews the VOQ port's
                          eight VOQs (interface specification, section 7.1)
3      ``VOQ_MIN``        VOQ reserved minimum: [14:0] pages
4      ``MC_GROUP``       group: [13:0] member list base, [26:16] member count
5      ``MC_MEMBER``      member entry: [9:0] VOQ port
6      ``REACH``          reachability override per link (pk_ftx document)
7      ``VOQ_STATE``      VOQ backlog, balance and credit count, read only (pk_voq
                          document)
=====  =================  ==========================================================

``VOQ_MIN`` is the only table that refuses writes. A larger minimum is refused when
the shared free pages cannot cover the increase, and a minimum for a VOQ that has
none is refused when every reserved-flow slot is in use. A minimum of zero and a
smaller minimum are always kept. After a refused write, ``TBL_RDATA`` [14:0] holds
the minimum still in force, so software can retry with a smaller value or after
releasing another minimum. After a kept write it holds the new minimum, with bit 31
set when that minimum is not zero. A read answers [14:0] alone.

The interrupt causes are setup done (bit 0), setup refused or timed out (1), link
down (2), frame CRC error (3), loss drop (4) and egress overflow (5).
``o_irq`` is high while any enabled cause is set. The following table gives the
event that sets each cause.

====  ==========================  ==============================================================
Bit   Cause                       Set by
====  ==========================  ==============================================================
0     setup done                  every guaranteed-flow answer, the one ``SETUP_STATUS`` shows
1     setup refused or timed out  an event of ``CTL_SETUP_REFUSED`` or ``CTL_SETUP_TIMEOUT``
2     link down                   a link's status falling
3     frame CRC error             an event of any ``FRX_CRC_ERROR`` counter
4     loss drop                   an event of any ``REO_LOSS_DROP`` counter
5     egress overflow             an event of ``EGR_DROP_OVERFLOW``
====  ==========================  ==============================================================

A cause that is set in the same cycle as a write of one clears it stays set.
``LINK_UP`` bits of links and ``PEER_SYNCED`` bits of devices that the build does not
have read zero.

4 Counters
==========

Counters are 32 bits, read only, wrap at 2^32 and clear on core reset. An event is
counted two core cycles after it occurs, and every event is counted when many occur
in one cycle. The per-link counters of links that the build does not have read zero.
The following table lists them.

=======  ===========================  ==================================================
Offset   Name                         Event
=======  ===========================  ==================================================
0x1000   ``ING_PKT_ACCEPTED``         packet admitted
0x1004   ``ING_DROP_UNMAPPED``        unmapped system port
0x1008   ``ING_DROP_ADMISSION``       admission refused
0x100C   ``ING_DROP_NO_DESC``         no packet descriptor
0x1010   ``ING_DROP_OVERSIZE``        packet over 9,216 bytes
0x1014   ``ING_DROP_MC_EMPTY``        empty multicast group
0x1020   ``BUF_PKT_DEQUEUED``         packet read from the ingress buffer
0x1024   ``BUF_PKT_FLUSHED``          packet discarded by a flush
0x1030   ``VOQ_CREDIT_IN``            credit message received
0x1034   ``VOQ_CREDIT_RETURNED``      credit return sent, the return of a ``VOQ_ATTR``
                                      write included
0x1038   ``VOQ_STATUS_ON``            flow status ON sent
0x103C   ``VOQ_STATUS_OFF``           flow status OFF sent
0x1040   ``SCHED_BURST``              dequeue burst started
0x1044   ``SCHED_PARKED``             destination parked
0x1050   ``SEG_CELL_SENT``            data cell built
0x1054   ``SEG_PKT_DISCARDED``        packet discarded at segmentation before its
                                      header was packed, because its destination
                                      device was reset (peer reset at a Sync ack,
                                      at a full sync or at a peer-loss declaration)
                                      after it left the buffer
0x1060   ``FTX_NO_ROUTE``             spray head cell with no usable link
0x1070   ``REO_DROP_WINDOW``          cell out of window
0x1074   ``REO_DROP_EPOCH``           cell with a stale epoch
0x1078   ``REO_DROP_UNSYNCED``        cell from an unsynchronized source
0x107C   ``REO_PKT_RELEASED``         packet released to the egress buffer
0x1080   ``REO_LOSS_DROP0..7``        packets lost between segmentation and
                                      reassembly per class, counted by the loss
                                      timeout, a peer-reset flush or the first
                                      header after a peer reset (interface
                                      specification, section 7.1), stride 4
0x10A0   ``SCHED_CREDIT_ISSUED``      credit issued
0x10A4   ``SCHED_CREDIT_RETURNED``    credit return received, a negative one included
0x10A8   ``SCHED_CREDIT_SETTLED``     credit settle that retired credit
0x10AC   ``SCHED_SETTLE_DROPPED``     credit settle dropped: queue full, stale count,
                                      reset or negative credit return of its device,
                                      or ``SETTLE_WAIT`` zero
0x10B0   ``CTL_CELL_SENT``            control cell sent
0x10B4   ``CTL_CELL_RECEIVED``        control cell received
0x10B8   ``CTL_SETUP_REFUSED``        guaranteed-flow setup refused
0x10BC   ``CTL_SETUP_TIMEOUT``        guaranteed-flow setup timed out
0x10C0   ``CTL_SYNC_DONE``            peer synchronization completed
0x10C4   ``CTL_PROTOCOL_ERROR``       control message or cell that the protocol does
                                      not expect; traffic of a peer that is not
                                      enabled or not synchronized counts only for a
                                      malformed cell, a cell to another device id, a
                                      message of unknown type or a Sync message from
                                      the own id (control protocol, section 1)
0x10C8   ``CTL_NO_ROUTE``             control cell dropped with no usable link
0x10CC   ``CTL_PEER_LOST``            peer declared lost
0x10D0   ``EGR_PKT_SENT``             packet sent on the egress stream
0x10D4   ``EGR_DROP_OVERFLOW``        egress buffer full
0x10D8   ``EGR_PKT_ABORTED``          open egress packet freed by a drop beat
0x10E0   ``REO_DROP_RESET``           reorder cell flushed by a peer reset, for
                                      diagnosis only
0x10E4   ``SCHED_SETTLED_BYTES``      bytes of credit retired by settles, added per
                                      settle
0x1100   ``FTX_CELL_SENT0..11``       cells sent per link, stride 4
0x1140   ``FTX_LINK_DOWN0..11``       TX FIFO cells discarded at link down, stride 4
0x1180   ``FRX_CELL_RECEIVED0..11``   cells received per link, stride 4
0x11C0   ``FRX_CRC_ERROR0..11``       frames with a CRC error per link, stride 4
0x1200   ``FRX_MALFORMED0..11``       malformed frames per link, stride 4
0x1240   ``FRX_LOST_CELL0..11``       cells counted lost by credit resync, stride 4
=======  ===========================  ==================================================

==============================
Pukaki-FIC Design Review Table
==============================

1 Scope
=======

The architecture plan was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete cases
through it and reported the faults they could show. A second review of the plan
later added six cases (R1 to R6). This table keeps every fault with its severity,
the fix and the test or run that covers it. Where no test exists yet, the row says
so. Test names are top-level tests (``make test-top``, listed in
``dv/tb/tests.list``), unit tests (``make -C dv/unit/<unit>``) or model runs
(``make model``).

2 Ordinary operation
====================

The following table lists the faults found in ordinary operation.

====  ===================================================  ========  ====================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                   Covered by
====  ===================================================  ========  ====================================================  ===================================================
O1    One read-modify-write pipeline for all VOQ state     serious   pk_voq state split by writer (enqueue totals,         no throughput test at 64 bytes yet, listed in
      takes enqueues, credits and burst reports, over                credit-side totals), backlog and balance as           the known issues
      1.07 operations per cycle at 64-byte packets                   differences of wrapping totals
O2    One VOQ list with a two-cycle pointer read gives     serious   every VOQ list and egress queue kept as two           pk_buf ``rate_one_voq`` (one 64-byte packet per
      300 Mpkt/s                                                     interleaved sub-lists                                 cycle from one VOQ), ``rate_bursts``
O3    101-byte packets make one cell each, and a           serious   whole cell per cycle from pk_seg to pk_ftx and        pk_link ``seg_rate`` (one cell per cycle at 101
      144-byte cell is two beats on a one-beat path                  from pk_frx to pk_reo, two-slot cells written in      and 128 bytes), pk_reo ``throughput``
                                                                     one cycle
O4    A multicast group on a port in xoff takes 32         serious   replica count known at admission, per-class           top-level ``mc_xoff`` (unicast keeps at least half
      descriptors per page, so descriptors run out and               multicast descriptor limit with a headroom of one     its rate while a member port is held)
      unicast stops                                                  largest group
O5    Mesh traffic to ports on the own card has no link    serious   internal loopback from pk_ftx to pk_frx for the       top-level ``mesh_random`` (reduced mesh build)
                                                                     own device id in both builds
====  ===================================================  ========  ====================================================  ===================================================

3 Limits, errors and mode changes
=================================

The following table lists the faults found at limits, errors and mode changes.

====  ===================================================  ========  ====================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                   Covered by
====  ===================================================  ========  ====================================================  ===================================================
L1    A lost flow-status OFF keeps a source in the         serious   a credit that reaches a VOQ whose status is OFF       top-level ``status_off_lost``
      active bitmap for ever                                         resends OFF, and a walker resends ON
L2    A cell corrupted on the wire never returns its       serious   credit frames carry cumulative sent counts, and the   pk_link ``corrupt`` and ``flap``; top-level
      link credit                                                    receiver counts lost cells as freed                   ``crc_recovery`` fails (known issue)
L3    A reset device reuses its epoch, and a late Sync     serious   the answering peer owns and advances both epochs,     ``make model`` (pk_sync); top-level
      retry resets the pair twice                                    and a request within the guard time is a late         ``reset_core_one``
                                                                     retry
L4    A mesh source below the port rate banks credit and   serious   flow status OFF once the balance reaches two          not run: the reduced mesh build has one peer
      floods the egress buffer after a pause                         credits                                               group, and no test pauses a port behind it
L5    A lost cell holding several packets loses count of   serious   every cell header carries the packet index of its     pk_reo ``loss``
      the whole packets it held                                      first header, and skipped packets are counted
                                                                     from the index difference
L6    A Release that overtakes its Setup leaves the        minor     every Release leaves a tombstone for the guard        ``make model`` (pk_setup), top-level ``setup_cex``
      destination holding rate                                       time, and a late Setup is refused
L7    Whole-packet release lets partial packets fill the   minor     superseded by R1: in-order data leaves the reorder    pk_reo ``basic``
      reorder buffer                                                 buffer at once
L8    A flow-status ON that is lost on a failing link, or  serious   a VOQ that waits for credit with packets sends ON     top-level ``link_fail_one`` seeds 1 to 20 and 31,
      overtaken by an older OFF when the destination's               again after the larger of ``RTT_INTERVAL`` and half   of which 4, 8, 9, 12, 13, 15, 16, 18 and 20 failed
      link set changes, leaves the destination at OFF                ``SYNC_GUARD`` without a credit, dequeue or reset,    before; pk_voq unit resend cases
      while the source waits with packets, until the                 twice at most. Reviewed before its RTL, which moved
      status walker (65,536 cycles a round)                          the interval off ``RTT_INTERVAL`` alone and defined
                                                                     when a wait that an enqueue starts is current
====  ===================================================  ========  ====================================================  ===================================================

4 Budgets
=========

The following table lists the faults found against the budgets.

====  ===================================================  ========  ====================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                   Covered by
====  ===================================================  ========  ====================================================  ===================================================
B1    As O2: 64-byte packets reach 202 Gb/s                serious   as O2                                                 as O2
B2    Tables over 4,096 bits on one-port macros halve      serious   the one-read one-write wrapper maps to register-      ``make elab`` (macro mapping), pk_lib RAM tests
      every table's rate                                             file macros, and tables needing more ports are
                                                                     split
B3    As O1: 1.082 operations per packet                   serious   as O1                                                 as O1
B4    Releasing one packet per turn reads each shared      serious   a context releases up to 2 KiB per turn and holds     pk_reo ``throughput``
      beat twice                                                     a partly used beat
B5    A walker over 1,024 contexts notices a loss up to    serious   per-context age in flops on a common tick, 128-byte   pk_reo ``link_fail``
      1,023 cycles late                                              slots
B6    One scheduler decision per 25 cycles is below the    minor     at least one decision every 16 cycles                 pk_egr_sched unit test
      24.6 that a 400 Gb/s port needs
B7    Three-card mesh to two peers needs 216.7 Gb/s per    minor     none, because four links per peer are the             not measured yet, listed in the known issues
      peer and four links carry 199.7 Gb/s                           customer's
B8    Cells for a device that loses every link block the   serious   a spray head cell with no usable link is discarded    pk_link ``no_route``; ``link_loss_all`` passes
      single spray queue                                             and counted
====  ===================================================  ========  ====================================================  ===================================================

5 Second review
===============

The following table lists the cases of the second review.

====  ===================================================  ========  ====================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                   Covered by
====  ===================================================  ========  ====================================================  ===================================================
R1    Interleaved partial 9,216-byte packets from many     serious   in-order bytes move at once into an open page chain   pk_reo ``basic`` and ``link_fail``; the directed
      sources fill the reorder buffer, nothing completes,            per context in pk_egr_tx (cut-through), and the       many-source case is not written yet
      and the loss timeout drops intact packets                      packet is queued at its last byte
R2    Credit kept by empty VOQs escapes the pause rule     serious   an idle VOQ returns its whole balance with a credit   pk_egr_sched unit test (credit accounting); the
      and overflows the egress buffer                                return message, and pk_egr_sched charges each         directed top-level case is not written yet
                                                                     credit to its port until spent or returned
R3    After a link failure every lost cell costs a full    serious   cells are stamped with their arrival tick, and a      pk_reo ``link_fail`` (fails with the fix removed)
      loss timeout, and the reorder buffer fills                     gap is skipped once a cell held beyond it has
                                                                     waited the timeout
R4    A reserved flow admitted just below its minimum      serious   each reserved flow sets aside its minimum plus 35     top-level ``rsv_jumbo``
      runs out of pages in mid-packet                                pages outside the shared pool
R5    A device reachable over few links blocks the         serious   cells for devices that some links do not reach go     pk_link ``side_queue``; the side queues alone did
      shared spray queue for all others                              to per-link side queues, each with its own cell       not hold (row A13)
                                                                     pool (row A13)
R6    A second reset within the sync guard time is taken   serious   after reset a device holds off for twice the guard    ``make model`` (pk_sync); top-level
      for a late retry, and the peer keeps old state                 time before its first Sync request                    ``reset_core_twice``
====  ===================================================  ========  ====================================================  ===================================================

6 Changes after the first integration
=====================================

The first two-device runs and the synthesis of every unit showed the faults below.
Each fix that changes a message or a protocol rule was written up with worked cases
and reviewed by an engineer who had not written it, before its RTL. The following
table lists them.

====  ===================================================  ========  ====================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                   Covered by
====  ===================================================  ========  ====================================================  ===================================================
A1    A packet whose header was in a lost cell, or a       serious   credit messages carry a per-VOQ credit count, the     pk_egr_sched and pk_voq unit tests; top-level
      credit message lost in a control cell, leaves a                scheduler probes every VOQ it still charges, the      ``crc_recovery`` no longer hangs but still fails
      charge that never retires, so its port is paused               source answers with a settle (count and signed        on a loss count (known issue)
      for ever (``crc_recovery`` hung)                               balance), and the charge is lowered to what the
                                                                     settle proves can still arrive once every cell
                                                                     sent before it has arrived or is lost
A2    After a full sync an old credit with a high count    serious   credit, credit return and settle carry the pair's     top-level ``reset_core_one``, ``reset_core_twice``
      would be taken as many credits                                 epoch, and pk_ctl drops those of another epoch
A3    64-byte packets take a 256-byte page each, while     serious   egress occupancy counts allocated pages, and the      top-level ``egress_small``
      occupancy and credit counted bytes, so a port in               charge of outstanding credit is scaled by a page
      xoff overflows below its threshold                             factor K = 2^a + 2^b set by software
A4    Credit held by a device with no usable link fills    serious   a peer with no usable link for the loss time is       ``make model`` (pk_sync, peer loss); top-level
      the pause limit of the ports it was issued for,                declared lost and reset toward, and the pair          ``link_loss_all``, ``peer_loss_oneway`` and
      so the device's own ports stop                                 resynchronizes through Sync, with a hold-off first    ``reset_in_outage`` (with row A19)
A5    One peer's reset stalls every enqueue for a pass     serious   a per-device generation renews each VOQ of the        top-level ``reset_core_one``, ``reset_core_twice``
      over all VOQs                                                  reset device at its first operation, and a
                                                                     background pass reaches the rest
A6    Two VOQ ports that name one destination port share   minor     the specification allows one VOQ port per             top-level ``setup_port``
      one flow status and credit count at the                        destination device and egress port
      destination, so an idle VOQ's OFF stops the busy
      VOQ's credit
A7    A source reset that starts while the register        minor     the specification requires 16 ``i_pclk`` cycles       pk_lib ``cdc`` cases, second resets at the
      crossing comes up leaves a stale echo, and the next            between the end of one reset and the start of the     earliest point the rule allows
      word is discarded at the destination                           next, checked by an assertion
A10   Both devices declare each other lost and             minor     a declaration keeps both epochs, and the next full    ``make model`` (pk_sync,
      resynchronize, and the lower id answers from the               sync advances from them. Only core reset and a        ``RULE_LOSS_KEEPS_EPOCHS``); top-level
      reset epochs, so the new session repeats the epochs            disable set them to 0. The epochs can still repeat    ``peer_loss_twice`` (its epoch check; the test is a
      of the session before and only the hold-off keeps              when the answerer was reset, when a full sync whose   known failure on its credit checks)
      old messages out                                               ack was lost put the requester ahead, or after three
                                                                     lost acks wrap them, which the hold-off and guard
                                                                     time cover (control protocol, section 3.5)
A11   A packet dequeued toward a peer just before a        serious   pk_voq tags each burst with its device's              top-level ``peer_reboot_clear`` seed 108; pk_buf
      full sync crosses the fabric after it with the                 generation, pk_buf stops a burst of an older          ``peer_reset``; pk_seg ``discard`` and
      new epoch and is delivered in the new session,                 generation at the reset, and pk_seg discards          ``open_cell``; pk_voq generation case
      whose balance it never charged                                 beats of an older generation, empties a cell
                                                                     that holds bytes of the reset device and counts
                                                                     the packets in ``SEG_PKT_DISCARDED``
A12   A flow status or Setup of a peer's new session that  serious   session marks: a word per device with a mark per      pk_egr_sched ``new_session``; pk_ctl
      pk_egr_sched takes while the peer-reset walk of                port and class, set by each flow status taken after   ``setup_at_ack`` and ``status_at_loss``; top-level
      that device waits for the table clear after reset,             the device's latest reset, and a current-session      ``peer_reboot_clear`` seed 65
      or before the walk reaches its entry, is cleared by            flag per reserved flow; a walk keeps what they mark.
      the walk, so the session gets no credit until the              pk_ctl drains the destination's entries before it
      status walker sends ON again (65,536 cycles a                  looks up a message after a pulse, and holds a loss
      round) and loses its reserved flow                             pulse until the peer's queued messages have reached
                                                                     pk_egr_sched and the destination
A13   A device that some links do not reach fills its      serious   pk_buf reserves each packet's cells in a pool of      top-level ``reach_partial_rate`` seeds 61 to 63
      side queue with bursts already past the scheduler,             pk_ftx (group queue, side queue of one link, or       (device 3 within 0.4 %), ``reach_shared_link``,
      and the head of pk_ftx's input then waits for it,              loopback queue) before it pops the packet; pk_ftx     ``reach_stall_link``, ``reach_plane_drop``
      so the input stops for every device (device 3 loses            takes every cell in its cycle and returns a unit      seeds 91, 92, 94 and 96; pk_link ``pool_burst``,
      36 to 39 % of its rate in ``reach_partial_rate``);             for each cell that leaves, and pk_seg returns what    ``pool_surplus``, ``pool_link_down``,
      the same holds for the loopback, the shared store              a packet did not use. pk_ing_sched parks a lane       ``pool_move``, ``pool_plane``, ``pool_spread``,
      and the mesh group queues                                      short of room on its pool's own list and issues       ``pool_skew``; pk_buf ``pool`` and ``turn``;
                                                                     one lane a pool opening; a turn per pool keeps        pk_ing_sched ``shared``, ``closed``, ``device``,
                                                                     large packets from starving behind small ones. A      ``open_unready`` and ``move``. Partly reachable
                                                                     partly reachable device moves between link pools      devices moving between links are held too long,
                                                                     only within a skew bound of 11 cells. Worked          row A14
                                                                     through by a reviewer who did not write it, with
                                                                     cases of bursts larger than a pool, links stalled,
                                                                     lost and returning, peer reset and flush inside a
                                                                     turn, and moves under skew; every fault found was
                                                                     fixed but the one that the known issues list
A14   A device that some links do not reach is held after  serious   a burst on a link pool starts only while the pool is  top-level ``reach_plane_drop`` seeds 91 to 99
      every move between its link pools until its old                open (room for 41 cells) and stops adding packets     (seeds 97, 98, 407 and 408: two such devices at
      link has drained to within 11 cells of the new one,            once it has reserved 22 cells, its first packet       3,000, 6,000 and 9,216 bytes),
      because one burst of pk_buf fills the whole link               excepted, so a link pool holds at most 37 cells       ``reach_partial_rate``, ``reach_stall_link``,
      pool (56 cells), so the new link idles                         after a burst whose first packet takes at most 22     ``reach_shared_link``; pk_link ``pool_fewest``;
      (``reach_plane_drop`` seed 93: 51.1 and 33.8 of 60             cells. Worked through by a reviewer who did not       pk_buf ``link_burst`` and ``turn``; assertions
      Gb/s; seed 95 with two such devices: 38 to 45 Gb/s             write it, with cases of two devices sharing the       ``a_link_open_start``, ``a_link_burst_cap`` and
      each, and device 1 refuses packets)                            pools, 64-byte and 9,216-byte packets, returns of     ``a_sent_held``
                                                                     unused cells, links lost mid-burst, flush and peer
                                                                     reset, and the timing of the pop decision. A device
                                                                     is held for a move only when its pool is at its
                                                                     refill level or the move is safe at once, with
                                                                     occupancy compared with occupancy (pk_ftx document,
                                                                     section 3.3); this later change had no review of its
                                                                     own, nor had the later rule that a held device moves
                                                                     only to the better link with the fewest cells and
                                                                     waits until that move is safe
A15   A destination device with many backlogged VOQs (one  serious   a unicast packet through the shared pool also needs   top-level ``reach_retry_cost`` seeds 81 to 85 and
      link, or every port in xoff) takes 830 to 930 of               its VOQ below the device and port rooms of row A21    ``reach_block_all`` 101 and 102 (both states)
      the 1,024 pages of the reduced profile, because                (``DEV_SHARE``); device counts per device in
      each VOQ can end a packet over the class threshold,            pk_ing_rx, the device of a release from a table
      and traffic to other devices loses 27 to 88 % to               written at admission. A first limit of 2 x pages of
      admission refusals (``reach_retry_cost``,                      the device < free shared pages + pages of all
      ``reach_block_all``)                                           devices while two devices were busy was replaced by
                                                                     the rooms of row A21. Fixed caps of the free pages
                                                                     times a factor cost the loopback all-to-all up to
                                                                     half its rate and were dropped. The first limit was
                                                                     reviewed with worked cases by an engineer who did
                                                                     not write it
A16   A VOQ port moved to another pair by the procedure    serious   every ``VOQ_ATTR`` write renews the VOQ port's eight  top-level ``reach_remap`` seeds 111 to 118 (another
      of the interface specification, section 7.1, keeps             VOQs: a negative balance and owed bytes go to the     device, another port of the same device, a pair
      the credit count of its VOQs, so the new                       old pair in one signed credit return, a positive      served before, a write under traffic); pk_voq unit
      destination's first credits fall outside the                   balance is written off, and the count is learned      bench (move phase) and pk_egr_sched
      accepted window, its settles are dropped as stale              from the first credit message of the new pair. A      ``debt_return``; ``mesh_remap`` (mesh build)
      and the moved port's packets stay queued                       credit is taken only where ``MAP`` and ``VOQ_ATTR``
      (``reach_remap``, ``mesh_remap``); a pair named                name the same pair, any other is answered with OFF
      again keeps the old owner's debt                               and a probe also with a zero settle. A negative
                                                                     return fences the old destination's older settles.
                                                                     Software writes ``MAP`` after ``VOQ_ATTR`` and names
                                                                     a released pair again only ``SYNC_GUARD`` later.
                                                                     Worked through by two reviewers who did not write
                                                                     it, with cases of late and reordered credits, lost
                                                                     returns, writes in either order and under traffic,
                                                                     and peer resets during the move; every fault found
                                                                     was fixed but those the known issues list
A17   A VOQ port moved away from a device that is not      serious   an event that names another device for a queued lane  pk_ing_sched unit test ``remap``; no top-level test
      ready stays parked on that device's list in                    has the old device's list and its pool's list walked  yet, known issue
      pk_ing_sched, because an event on a queued lane                once to the end, as for a device that leaves its
      does not queue it again, so its packets wait for               pool
      good
A18   A peer declared lost before the loss timeout can     serious   the per-context packet index continues across peer    top-level link_loss_all (end check of every
      count the gaps, a reset flush that counts cells,               resets and restarts only when a Sync request or ack   admitted packet), pk_reo reset_keep and
      and cells lost after the last one a receiver saw               says its sender is clean (argument bit 4, from a      reset_keep_restart, pk_seg unit bench, make model
      leave packets in flight to a lost or reset peer                per-peer used flag), a reset flush counts the open    (pk_index); a tail on a context with no later
      neither delivered nor counted (link_loss_all: 4 and            packet and keeps the expected index, so the first     packet stays pending, known issues
      7 packets)                                                     header after the reset counts the gap in
                                                                     REO_LOSS_DROP, and SEG_PKT_DISCARDED counts only
                                                                     packets whose first beat was dropped
A19   The egress device check fills with charges rather    serious   a source overdraws its balance only with the          top-level ``link_loss_all`` (48,474 bytes in every
      than bytes: every VOQ that holds credit is charged             overdraft right, which a credit message carries       window at both devices, both states),
      a 9,216-byte last packet, an empty VOQ keeps a                 unless the VOQ's latest ON said that one credit       ``egress_small``, ``status_off_lost``; pk_voq unit
      credit for ``RTT_INTERVAL``, and a VOQ takes a                 covers its lack; the scheduler charges the last-      bench (right, unfit stop, stop in debt, credit
      credit at each turn until its OFF arrives, so about            packet term only while a credit with the right can    queue flag, same-pair ``VOQ_ATTR`` write); pk_buf
      twelve holders fill the reduced check while the                still land (flag P), and otherwise K x O with a       unit bench (fit stop and head cost); pk_egr_sched
      egress buffer is nearly empty (``link_loss_all``:              floor of one credit; an ON saying one credit does     ``single`` (single credit, clear, charge, negative
      own-port traffic changed by far more than 1 % when             gets one credit and a conditional clear of its bit;   return); assertion ``a_held_not_negative``
      the other device lost its links)                               a burst that stops at a head it may not pay returns
                                                                     its balance and asks again; ``RTT_INTERVAL`` resets
                                                                     to 0. Worked through by a reviewer who did not write
                                                                     it, with a model of one VOQ and its scheduler under
                                                                     loss, reordering, settles, moves and resets; every
                                                                     fault found was fixed
A20   A destination device whose ports are all blocked     serious   a device that releases less than half of the pages    top-level ``reach_block_all`` seeds 101 to 105,
      takes the pool while it is the only busy one and               admitted for it, by an excess count per device in     ``reach_block_later`` seeds 121 to 126,
      keeps it, so a later destination is refused by its             pk_ing_rx (admitted pages less twice the released     ``reach_retry_cost`` seeds 81 to 85 (both states);
      class threshold and never turns the share of row               ones, 128 or more), is refused while 2 x pages of     ``mesh_block_share`` seeds 361 to 364 (mesh build,
      A15 on (``reach_block_all`` seed 103: -63.6 %;                 the device >= free shared pages and 32 x pages of     both states)
      ``mesh_block_share``: the own ports carry nothing);            the packet's VOQ port >= free shared pages, beside
      two blocked destinations count each other's pages              the rooms of row A21. A first version, which counted
      (seed 104: -100 %)                                             a device as draining for 4,096 cycles after any
                                                                     release, was worked through by a reviewer who did
                                                                     not write it, with cases of one, two and k blocked
                                                                     devices, devices served and then blocked, partly
                                                                     blocked devices, the all-to-all runs, reserved
                                                                     minimums, multicast, moved VOQ ports, races in the
                                                                     pipeline, ``DEV_SHARE`` writes and core reset. The
                                                                     excess count answers the faults found there but
                                                                     multicast to a blocked device, which the known
                                                                     issues list. A device served at more than half its
                                                                     offer and then blocked and the open ports of a
                                                                     partly blocked device are row A21. Two bounds for a
                                                                     device served and then blocked were built and
                                                                     measured and are not in the design: a cap of eight
                                                                     times the free shared pages on every device
                                                                     (perf_tput seed 49 at 1,500 bytes -24.9 %,
                                                                     perf_isolation at ALPHA 0 -20.5 %) and a limit of
                                                                     half the free shared pages on the eight VOQs of each
                                                                     VOQ port (perf_fairness class 3 source 100.7 to 42.8
                                                                     Gb/s, perf_tput seed 49 -34.5 %). A reviewer who
                                                                     wrote neither worked cases through both, with a
                                                                     model of one source's admission and runs
A21   The limit of row A20 judges a device as a whole, so  serious   the share of row A15, with its busy test and          top-level ``port_block_open`` seeds 611 to 615
      with one egress port of a device blocked the device            4,096-cycle hold, is removed. While ``DEV_SHARE`` is  (fabric), 601 to 605 (mesh build) and 621 to 625
      stops draining and every packet of the device is               set, a unicast packet through the shared pool needs   (full profile), ``mesh_served_block`` seeds 365 to
      refused, those of its open ports included (one of              its VOQ's pages below the class threshold, below the  372 (mesh build), ``reach_served_block`` seeds 105
      four own ports blocked under a 64-byte load at 200             room pages less the pages of its VOQ port, and below  to 110, ``reach_slow_drain`` seeds 119, 120, 127
      Gb/s: the open ports carry 0 bytes, in the full                half the device room less the pages of its VOQ port,  and 130, ``reach_block_later`` seed 123 and
      profile 97.5 to 100 % less). A destination served              each shifted right by ``alpha``. The room pages are   ``perf_isolation`` seeds 456 and 457 (both states);
      at more than half its offer counts as draining,                the free pages less the headroom, without the         the tests of row A20. ``reach_block_later`` seed
      takes the pool while it is the only busy one and               set-aside of the reservations, and the device room    129 fails, known issues
      keeps it once blocked (``mesh_served_block``: the              is 2 x room pages less the pages of the destination
      own ports carry 0 packets at FREE_PAGES 40 to 46;              device. A device that is not draining is refused
      ``reach_served_block``: device 3 -88 to -100 %)                only while it holds half the free shared pages and
                                                                     the packet's VOQ port 1/32 of them (row A20), so the
                                                                     open ports of a partly blocked device keep their
                                                                     traffic. pk_ing_rx counts the pages of every VOQ
                                                                     port in three tables, with the last decisions
                                                                     forwarded (pk_ing_rx document, section 4.2). Worked
                                                                     through by an engineer who wrote none of it, with a
                                                                     per-packet model of one ingress over one and two
                                                                     blocked devices, devices served and then blocked,
                                                                     partly blocked devices with the load split among
                                                                     their ports in several ways, the isolation runs,
                                                                     reserved minimums and one busy destination, first
                                                                     before the RTL and then beside its results, and the
                                                                     RTL read against it. The later change that takes the
                                                                     rooms from the room pages rather than the free
                                                                     shared pages, for reserved minimums on a blocked
                                                                     device, was worked through by a second engineer who
                                                                     wrote none of it, who found that a draining device
                                                                     beside a large set-aside can then take the whole
                                                                     shared pool (``reach_block_later`` seed 129,
                                                                     listed). Four other rules were built and measured
                                                                     and are not in the design: the device room alone
                                                                     (``reach_block_all`` seed 105: 138 packets to device
                                                                     3 lost), the device and port rooms without the limit
                                                                     of row A20 (``perf_isolation`` seed 456: open ports
                                                                     -2.19 %), the rooms with that limit and a device
                                                                     room of 4 x free shared pages
                                                                     (``reach_served_block`` seed 110: 79 packets lost)
                                                                     and the rooms with the port room halved but without
                                                                     that limit (``reach_block_all`` seed 105: 27 packets
                                                                     lost). Open, known issues: one open port beside many
                                                                     blocked ports of a device, pages below a reserved
                                                                     minimum in the rooms, multicast pages in no count
====  ===================================================  ========  ====================================================  ===================================================

The protocol models found further faults, which the control protocol document lists
with their fixes: a source must release every tag it closes, also after Refuse, and
the guard time must exceed twice the largest control-cell delay and the largest
data-cell lifetime.

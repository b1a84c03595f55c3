========================
Pukaki-FIC Known Issues
========================

1 Failing tests
===============

A test listed here stays in the suite. It runs in ``make test``, and its list entry
gives a fixed text of the message that the test prints for the failure. A run that
fails with that message is reported as ``XFAIL`` with its reason, so it does not stop
the run. Any other failure of the same run, a crash or a time-out included, is reported
as ``FAIL``. The same reasons stand in ``dv/tb/tests.list``, ``dv/tb/mesh.list``,
``dv/tb/three.list``, ``dv/tb/perf.list``, ``dv/mutants/known.tsv`` and, for the
scheduler's fairness check, ``dv/unit/pk_egr_sched/Makefile``. The following table lists the tests
that fail on the design as it stands.

=========================  ==========================================================================
Test                       Reason
=========================  ==========================================================================
``reset_core_one`` seed    Device 1's own ports receive nothing in 2 of 9 windows of 2,000 cycles
35 (``+own_progress``)     while device 2 is in core reset and hold-off before its Sync, although
                           device 1's ingress takes every beat. Device 1's pk_egr_sched keeps giving
                           credit to device 2's VOQs, whose ON bits stay set until device 2's Sync
                           about 9,500 cycles after its reset (the hold-off of twice ``SYNC_GUARD``).
                           Every such credit is lost and keeps its charge, so device 2's charges rise
                           from 238 to 986 pages against the device check's 852, and no decision
                           starts for about 4,100 cycles. A limit on the charge of one source device,
                           tried in a scratch copy, passes this run but breaks seq_wrap seed 30 and
                           link_fail_one seed 31, and a reset notice sent at the start of the
                           hold-off would need a protocol change.
``peer_loss_tail`` seeds   A packet all of whose cells are lost at the tail of a context that carries
519 to 522                 no later cell is never counted, with or without a later outage of device
(``+keep_cells=0``)        2, because the destination sees neither a gap nor an open packet. The
                           interface specification, section 7.1, counts it only at the context's next
                           packet header. The receiver can learn of the loss only from something the
                           sender sends after the lost cells, so the fix needs a protocol change.
``reach_block_later``      With 8 pages reserved on 16 of device 2's VOQs and device 2 served for
seed 129 (``+min=8``       40,000 cycles before its ports go into xoff, device 3 gets 0.000 of 100.069
``+served=40000``)         Gb/s from both states and device 1 refuses 21,650 packets. The device
                           room counts the unused set-aside of the reservations as free (pk_ing_rx
                           document, section 4.2), so device 2 takes the shared pool while it drains
                           and keeps it when blocked. Rooms taken from the shared pages instead pass
                           this run but refuse 2,212 of device 3's packets in seed 123, where the
                           same reservations sit on a device blocked before it is served (96.015 of
                           99.981 Gb/s).
``perf_tput`` seed 53      Egress reaches 389.3 Gb/s at 1,500 bytes from zero state and 398.5 Gb/s at
(``make perf``)            9,216 bytes at device 2 from random state. An earlier run also saw a probe
                           leave with a credit count older than a credit sent before it, which has not
                           been checked again.
``perf_tput`` seed 41      Egress through the loopback reaches 238.0 to 238.2 Gb/s of 400 at 64 bytes
                           (65: 239.2 to 241.3, 101: 290.6 to 294.5, 128: 300.8 to 300.9, 256: 377.8
                           to 378.3, 257: 291.0 to 291.3, 1,500: 399.5 to 399.7, 9,216: 398.9 to
                           399.5, mix: 397.9 to 398.1, the lower device of the two from zero and
                           random state) with the ingress at 400 (section 2).
``perf_tput`` seed 42      129 and 146 bytes reach 217.0 to 217.3 and 238.2 to 240.8 Gb/s (the lower
                           device of the two from zero and random state), below the host-bus limits
                           of 357.6 and 398.4 Gb/s.
``perf_context``           Seed 43 carries one context through the loopback at 397.9 to 398.4 Gb/s
                           with 1,500-byte packets and at 194.9 to 195.4 Gb/s with 64-byte packets,
                           from both initial states (``make test``), so the run fails on the
                           1,500-byte line. The 64-byte rate is limited by the reorder parser, and
                           pk_buf holds no burst of the run for pool room.
``perf_isolation`` seed    Both devices send 150 Gb/s to five ports of device 2 in all eight classes,
451 (``+classes=8``)       80 VOQs. Device 2 delivers 59.6 to 60.7 Gb/s of the 60 offered to each
                           port before the block. With one port held in xoff the others change by
                           -0.68 to +0.24 % from zero state, but port 24 falls by 1.33 % (60.50 to
                           59.70 Gb/s) from random state, while each source refuses about 390
                           packets at admission. The random-state fall has not been analysed.
``perf_reserved``          Two devices load the port to 346.6 to 346.8 Gb/s through the loopback, so
                           it is not overloaded. The reserved flow of 80 Gb/s stays within 1,015
                           cycles against 820 + 1,200.
``perf_fairness``          The sources get about 350 Gb/s together, not 400, under 1.4:1 load, so the
                           class 0 and 1 sources get 15.5 to 15.7 and 30.8 to 31.0 Gb/s against
                           shares of 22.5 and 40 to 45 Gb/s, and device 2's class 2 source gets 75.0
                           to 75.8 Gb/s against 90, while the other class 2 and 3 sources come within
                           1.1 %.
``perf_tput`` seeds 47     All-to-all traffic through the loopback misses 400 Gb/s below 1,500 bytes
and 48                     (239.5 Gb/s at 64 bytes, 372.1 at 256), at the rates that the reorder
                           parser sets for 16 VOQs in seed 41. Each entry runs its sizes one after
                           another and measures each over one 6,000-cycle window from 3,000 cycles
                           after the size starts. Between two sizes the sources stop for one window
                           at most, which is shorter than the backlog of a size below 9,216 bytes
                           takes to drain, so each later size starts behind that backlog. The entries
                           measure short windows near the start of each size and not sustained rates,
                           which section 2 gives.
``perf_tput`` seed 49      All-to-all traffic to both devices (``+to_all``) misses 400 Gb/s at every
                           size (68.0 Gb/s at 64 bytes, 193.6 at 256, 260.6 at 1,500 and 359.5 at
                           9,216), with half of it crossing four links of 199.7 Gb/s, the egress
                           device check shared by both devices' VOQs and the device rooms of
                           admission (pk_ing_rx document, section 4.2); the part of each has not been
                           analysed. The entry measures its sizes as seeds 47 and 48 do, so its
                           figures are not sustained rates, and no sustained rate has been measured
                           for this traffic.
pk_egr_sched ``fairness``  In each of seven consecutive windows of 30,000 cycles the class 0 sources
                           get 20 or 21 credits against a share of 20.3, up to 3.2 % over. The
                           unit's Makefile lists the check as a known failure (section 2).
=========================  ==========================================================================

2 Targets not met
=================

The following table lists the targets of the requirements and of the timing plan
that are missed or not yet measured, with the best figure and the make target or
command that measured it. The top-level figures come from ``make test-top``
(reduced profile, through each device's loopback, because four links carry only
199.7 Gb/s) and from ``make perf`` (full profile, zero initial state), unless a
row names its command.

==========================================  ==================================================================
Target                                      State
==========================================  ==================================================================
Throughput, 400 Gb/s, 64 to 9,216 bytes,    missed. In ``perf_tput`` with ``+uniform`` each device offers 400
uniform all-to-all                          Gb/s at its ingress, counting every packet at its length plus 20
                                            bytes, and takes the 256 VOQs of the destination device in turn,
                                            class outer and port inner, with random source ports and every
                                            register at reset. The host bus takes at most 357.6 Gb/s of the
                                            offer at 129 bytes and 398.4 Gb/s at 146 bytes. The random mix
                                            (``+lens=0``) draws 35 % of its packets from 1 to 256 bytes and
                                            sends a draw below 64 as 64 bytes, 25 % from 257 to 2,048 bytes,
                                            15 % from 2,049 to 9,216 bytes, 10 % at 8 bytes less than 1 to 39
                                            cell payloads of 236 bytes, give or take 2 bytes, 10 % at 64 bytes
                                            and 5 % at 64, 128, 129 or 9,216 bytes. Each size is run alone
                                            from reset in zero state, so it starts with empty queues and no
                                            credit held. It is measured over two successive windows from
                                            33,000 cycles after the traffic starts, of 90,000 cycles each at
                                            the reduced profile and 30,000 cycles at the full profile. Each
                                            figure gives the lowest and the highest egress over both devices,
                                            both windows and the seeds run. Through the loopback at the
                                            reduced profile (``+to_own``, seeds 47 to 49) the egress carries
                                            15.4 to 17.8 Gb/s at 64 bytes, 28.4 to 32.0 at 129, 32.5 to 37.3
                                            at 146, 154.0 to 215.7 at 256, 140.1 to 179.2 at 1,500, 400.0 at
                                            9,216 and 105.5 to 125.3 for the mix. At the full profile it
                                            carries 238.4 to 238.6 Gb/s at 64 bytes, 214.6 to 215.0 at 129,
                                            235.5 to 236.3 at 146, 369.0 to 370.2 at 256, 383.2 to 420.0 at
                                            1,500, 398.2 to 401.2 at 9,216 and 383.9 to 415.0 for the mix
                                            across the fabric (seed 62), and 238.4 to 238.5 Gb/s at 64 bytes,
                                            214.9 to 215.1 at 129, 237.2 to 237.8 at 146, 371.6 to 373.3 at
                                            256, 397.7 to 416.4 at 1,500, 400.0 to 400.1 at 9,216 and 396.0 to
                                            409.0 for the mix through the loopback (``+to_own``, seed 67), so
                                            the lowest figures across the fabric also hold through the
                                            loopback, which carries as much or more at every size. The
                                            reduced-profile figures predate the overdraft right and single
                                            credits (interface specification, section 6.2), with which the
                                            list entries reach 239.5 Gb/s at 64 bytes and 372.1 at 256
                                            through the loopback (seeds 47 and 48, ``make test``); the
                                            sustained reduced rates have not been measured again. At 9,216
                                            bytes the windows that show 400.0 Gb/s (every window of the
                                            reduced profile and the first through the loopback at the full
                                            profile) are reported as misses by less than the 0.1 Gb/s that the
                                            test prints. A window can carry more than the 400 Gb/s offered
                                            while a backlog left by the cycles before it drains (1,500 and
                                            9,216 bytes and the mix at the full profile). Destinations drawn
                                            at random are not measured, because the test takes them in turn,
                                            and traffic to both devices (``+to_all``) is measured only by the
                                            list entries of section 1. The reduced runs are built with ``make
                                            -C dv/tb build`` and started as ``build/tb/rtl/Vtb_top
                                            +test=perf_tput +seed=47 +uniform +to_own +lens=64 +warmup=33000
                                            +window=90000 +verilator+rand+reset+0`` for each seed and size,
                                            and again with ``+warmup=123000`` for the second window. The
                                            full-profile runs are built with ``make -C dv/tb perf-build`` and
                                            started as ``build/tb/full/Vtb_top +test=perf_tput +seed=62
                                            +uniform +lens=64 +warmup=33000 +window=30000
                                            +verilator+rand+reset+0``, with ``+seed=67 +to_own`` through the
                                            loopback, and again with ``+warmup=63000``. The reduced runs of
                                            seed 47 with the second window and both full-profile runs through
                                            the loopback at 64 bytes were taken to their end checks, and every
                                            admitted packet arrived in them. The full-profile run with the
                                            later window fails the link count check, because device 1's
                                            ``FTX_CELL_SENT`` of link 2 reads 66 control cells where the
                                            fabric model counted 74 (device 2's ``FRX_CELL_RECEIVED`` of that
                                            link the same). The cause has not been analysed. The other runs
                                            were stopped after their window. Admission drops the excess, and
                                            every drop is counted.
Throughput over 16 VOQs                     missed at every size with four ports and four classes and the
                                            pause thresholds raised: 238.0 to 238.2 Gb/s at 64 bytes up to
                                            399.5 to 399.7 at 1,500 bytes and 398.9 to 399.5 at 9,216 bytes
                                            (``perf_tput`` seed 41, ``make test-top``). pk_reo's parser takes
                                            about 1.6 steps per 64-byte packet (one per header and one per
                                            slot a packet continues into), so it releases about 0.6 packets
                                            per cycle, and the credit loop follows that rate.
129- to 146-byte packets at 400 Gb/s        cannot be met on a 1,024-bit bus, which takes each packet in two
                                            beats (357.6 and 398.4 Gb/s at most). Measured over 16 VOQs: 217.0
                                            to 217.3 and 238.2 to 240.8 Gb/s. All-to-all at the full profile
                                            under the conditions of the throughput row: 214.6 to 215.0 and
                                            235.5 to 236.3 Gb/s across the fabric, and 214.9 to 215.1 and
                                            237.2 to 237.8 Gb/s through the loopback.
Fairness (1:2:4:8 within 3 % over 30,000-   missed in the scheduler unit test. Sixteen sources overload one
cycle windows)                              port, and in each of seven consecutive 30,000-cycle windows the
                                            class 0 sources get 20 or 21 credits against a share of 20.3,
                                            up to 3.2 % over, while the classes 1 to 3 stay within 3 %
                                            (``make -C dv/unit/pk_egr_sched``). A class 0 source is owed
                                            about 20 credits of 2 KiB in a window, so one credit is 5 % of
                                            its share. At the top level two devices give eight sources, and
                                            the port carries 385.7 Gb/s at the full profile over one
                                            30,000-cycle window (``make perf``), so the shares miss by 1.9
                                            to 4.9 %.
Reserved-flow latency                       two devices load a port 2:1 (full) or 1.4:1 (reduced), not 4:1.
                                            At the full profile a 200 Gb/s reserved flow reached 2,199 cycles
                                            against 439 + 1,200 (``make perf``).
Isolation (under 1 %)                       missed. It is met at 150 Gb/s per device in one class with one of
                                            five egress ports blocked and each port's ``PAUSE_THRESHOLD`` a
                                            fifth of the egress buffer (largest change 0.69 %,
                                            ``perf_isolation`` seed 44). At the reset threshold, the whole
                                            reduced egress buffer, one port in xoff slows every other port by
                                            far more than 1 % in the reduced profile; no make target measures
                                            that case. At 200 Gb/s per device the other ports rise by 15 % at
                                            the full profile, because the device delivers about 377 Gb/s of
                                            the 400 offered. With all eight classes sent to every port, a held
                                            port changes the others by at most 0.19 % at 40 Gb/s a port (seed
                                            453) and 0.31 % when both devices are busy destinations (seed
                                            452), but by up to 1.33 % from random state at 60 Gb/s a port
                                            (seed 451, ``perf_isolation``, ``make test``).
Single reorder context at 400 Gb/s          560 Gb/s (0.91 beats per cycle) in the pk_reo unit test
                                            (``make -C dv/unit/pk_reo``); at the top level
                                            397.9 to 398.4 Gb/s at 1,500 bytes and 194.9 to 195.4 Gb/s at 64
                                            bytes (``perf_context`` seed 43, ``make test``)
Three-card mesh bandwidth (design review    not measured. Four links per peer carry 199.7 Gb/s against the
B7)                                         216.7 Gb/s needed at 9,216 bytes.
Unit cells, about 60,000 at the reduced     missed by pk_reo (81,656); every other unit is within it
profile                                     (``make synth``, timing document section 4)
200 ps slack after repair at both           missed at the reduced profile with the present constraints by
profiles                                    pk_reo (+18.3, 21 levels from the link-table read into the
                                            walker's delta), pk_voq (+92.8, 14 levels from the forwarded
                                            credit word into the balance sum), pk_egr_sched (+152.4, 19
                                            levels from the accounting A4 forwarding hit into the arrival
                                            table write data), pk_egr_tx (+154.7, 17 levels on the queue
                                            occupancy level) and pk_buf (+184.5, 13 levels from ``i_burst``
                                            into the dequeue's burst check, under the estimated port
                                            budget). Every unit meets 600 MHz at the reduced profile. At the
                                            full profile with the present constraints pk_egr_sched keeps
                                            +98.5 (12 levels from the reservation request input into the
                                            registered port rate) and pk_ftx +194.7 (the free-slot
                                            search of its cell store), and pk_buf, pk_ing_sched
                                            and pk_seg meet the target. With
                                            the earlier constraints pk_reo misses the clock at the full
                                            profile (-14.2, 25 levels on the same walker path) (``make
                                            synth``, timing document section 4)
``pk_fic`` synthesized as a whole           not run, because pk_reo is over the unit cell target
Layout (``make pnr``)                       not run. ``make pnr UNIT=<unit>`` lays out one unit at the reduced
                                            profile through detailed route, an hour or more per unit, so
                                            routing, hold and the fast corner are not measured.
CI wall time, about ten minutes             missed: ``make ci`` took 4,202 s on 8 cores in a clean clone
                                            (``.ci/run``), with the whole mutant table, which alone took 2,763 s.
                                            The four mutant rows on the two-device testbench each rebuild it,
                                            and two rows run an equivalence proof (verification document,
                                            section 2.2).
Coverage and formal in CI                   not in CI. ``make model`` runs the protocol models outside CI.
==========================================  ==================================================================

3 Features not yet shown at the top level
=========================================

The reference-model peer devices are not built, so every top-level test has two
RTL devices, fairness has eight sources and multicast groups reach at most the
ports of two devices. The many-source case of review row R1, the 64-byte VOQ
rate of row O1 and the mesh flow-status cap of row L4 have no top-level test, and
the reduced mesh build has one peer group only.

4 Surviving mutants
===================

No mutant row survives without a waiver. Rows 3 and 18 are waived, and rows 36 and
39 are proved equivalent, each with its reason in the verification document,
section 7.3. Row 25 of the first draw did not come back to the table, because the
job of its line is gone from the RTL (verification document, section 7.2).

5 Weaknesses found in design and review
=======================================

The following list gives weaknesses that the designers found by reasoning or in
their own benches and that no test yet shows.

- At the reset page factor of 4, a port held in xoff that receives packets shorter
  than 44 bytes can overflow. A factor of 16 covers every length but multiplies the
  headroom each credit needs by four.
- The reset ``PAUSE_THRESHOLD`` is 262,144 bytes, the whole reduced egress buffer,
  so one port keeps 400 Gb/s up to a 704-cycle credit round trip at the full profile
  (574 cycles at the reduced one, where the device check binds first). In the reduced
  build a port held in xoff can fill the buffer up to the device check, and the other
  ports slow until it drains.
- A busy VOQ's lost charge is retired only once the VOQ is quiet for a probe round. A
  loss that leaves the destination's outstanding credit at or below zero is settled
  only after that VOQ's next credit. A variant of ``seq_wrap`` with short packets left
  one control cell queued 20,000 cycles after a lost cell from random state, which
  may be this weakness.
- Flow-status resends (pk_voq document, section 5.5): a wait for credit whose entry
  finds the resend queue or the enqueue side's four-entry queue full is not resent,
  and a wait whose two resends are both lost is left to the status walker, up to
  65,536 cycles (reduced profile) or 524,288 (full) at the reset ``STATUS_INTERVAL``.
  Neither drop is counted, so no test can show one.
- A peer reset does not flush every VOQ toward the reset peer: a VOQ that takes an
  enqueue of the new session before the background pass reaches it, or whose flush
  finds the flush queue full, sends its older packets in the new session, and a
  packet accepted after the sync can still be flushed in the short gap before its
  VOQ's flush reaches pk_buf. The 6-bit peer generation of pk_voq aliases only
  after 64 resets of one device within one pass.
- Peer loss: only the side that cannot reach the other declares it, so with one-way
  reachability the other side keeps its charges, although its own ports still pass
  the 1 % check of ``peer_loss_oneway``. Any outage longer than the loss time
  resets the pair, which drops reorder contexts and releases reservations. With every
  peer lost at once, charges are written off within 5,000 cycles (reduced, 15 peers) or
  34,680 cycles (full, 127 peers).
- pk_ftx: when a live link starts announcing a device that is on the group pool,
  pk_ftx_pool compares the new table with a set of live links two cycles old. The
  device is then moved to that link's pool and held not ready until the link's side
  queue drains, 1,082 to 1,319 cycles in ``silent_link`` (seeds 1 to 6, ``make -C
  dv/unit/pk_link``), although the pk_ftx document, section 3.3, keeps it on the group
  pool. The same should happen when a link comes back up, and at start-up. The test
  checks only that the device returns.
- pk_ftx: a control cell waiting for a busy link holds the shared control input.
  The queue heads' link masks trail the reachability table by one cycle, so a cell can
  go to a link one cycle after that link stopped reaching its device.
- Cell pools (pk_ftx document, section 3.3): a partly reachable device moves between
  its link pools only while the cells ahead of its last one on the old link are at
  most 11 more than those queued on the new one. That bounds the skew of its contexts
  only while both links drain their side queues at the same rate. A link pool holds
  at most 37 cells after a burst whose first packet takes at most 22 cells, and the
  move rule lets the old link hold up to 11 more than the new one. A link that
  alternates with the group queue (52 cycles a cell) beside one that does not (26),
  with 37 cells ahead on the old link and 26 on the new one, lets the device's first
  new cell leave 1,248 cycles before its last old one (28 and 28 cells give 728),
  above the 600 cycles that the fabric skew leaves of the loss timeout. A link short
  of data credit for less than the 1,024 stall cycles is the likelier source, and
  such a link also keeps its devices, while a stalled or dead one moves them at once.
  A device that some live links stop reaching loses its cells in the
  group queue (counted in ``no_route_discard`` and recovered by the loss timeout). A
  device that leaves a link pool while that link still reaches it waits until the
  cells ahead of its last one there have left, at most 56 cells of that link's time.
  Cells queued on a link when it stalls wait there until it moves again, and are
  normally lost to the loss timeout. While a device holds the turn of an open pool and
  has no lane on that pool's list, pk_ing_sched walks the other devices' lanes of the
  list and parks them again, which costs pick slots but no burst, for at most 512
  cycles of the open pool. A lane that comes back through the best-effort FIFO while
  its pool is open is issued ahead of the lanes still parked on the pool's list.
  ``SPRAY_THRESHOLD`` has no effect.
- ``reach_shared_link`` measures both devices over one window, but the link is still
  served in runs of bursts, so a window edge can fall a few packets into a run of one
  device. Replayed over window starts from 30,000 to 50,100 cycles, seed 71 from
  zero state fails at 8.9 % of the starts on the design before the cell pools and
  seed 72 from random state at 5.7 % with them, while the listed windows pass.
- pk_ing_sched's assertion ``a_lanes_placed`` reads the lane count of its parking
  submodule by a hierarchical name.
- Outputs not taken straight from a flop: pk_egr_sched's control-message ready and
  credit valid are a flop ANDed with the core reset. The external handshakes are
  gated once in ``pk_fic``. pk_egr_sched's credit valid is also low in the cycle of
  a peer-reset pulse that names the device of the waiting message, a compare of the
  pulse's device id between pk_ctl's flop and pk_ctl's input queue. pk_regs'
  interrupt output can stay high in the first cycle of a core reset.
- Packet accounting at a peer reset (interface specification, section 7.1): the
  packets of a context lost at a peer loss or reset are counted in ``REO_LOSS_DROP``
  at the first packet header of that context after the reset, so a context that
  carries no later packet keeps its count pending. Packets that a device places in
  cells toward a peer between that peer's core reset and the restart of the pair are
  counted nowhere. A packet that pk_egr_tx refused for a full egress buffer and that
  a reset flush then drops while it is still open is counted twice, which needs an
  egress buffer fuller than the page rule allows. One-way loss, a tail lost on an idle
  context and a core reset during an outage are tested by ``peer_loss_oneway``,
  ``peer_loss_tail`` and ``reset_in_outage``, of which only ``peer_loss_tail`` with
  no cell kept fails (section 1).
- A session can still repeat the epochs of the session before when the answering
  peer was reset, when a full sync whose ack was lost put the requester ahead, or
  after three lost acks wrap the 2-bit epochs (control protocol, section 3.5). The
  hold-off and the guard time keep old messages out in these cases.
- ``mesh_link_fail`` lists seeds 5, 7 and 43, which pass from both states. Seeds 8,
  9 and 20 stalled device 2's own-port traffic before the egress device check
  charged by the overdraft right and have not been run since, and seed 12 fails its
  own premise because its link went down with no cell on the wire. One admitted
  packet was once found neither delivered nor counted in this test, in no run of
  the lists, and its cause is not found.
- Mesh control traffic: when the link that carries a peer's control cells fails, the
  control moves to another link with 4 control credits against a credit round trip
  of about 1,200 cycles at the mesh skew bound, and the shared pk_ctl cell queue and
  pk_ftx control skid hold control for every destination, the loopback included,
  behind it.
- Isolation at the reset values: the egress device check charges a VOQ that holds
  one credit 8,192 bytes when its ON said that one credit covers its lack, and
  17,408 bytes when it holds credit with the overdraft right, which every backlogged
  VOQ takes. About 24 single-credit holders, or twelve with the right, fill the
  reduced check, so traffic spread over many backlogged VOQs can still be limited
  by the check rather than by the port rates. No test separates that limit from
  the reorder parser's and the fabric links' in ``perf_tput`` seed 49.
- Overdraft right and single credits (interface specification, section 6.2): a VOQ
  that lacks more than one credit takes credits with the right and is charged the
  last-packet term as before, so fan-in of many backlogged VOQs keeps the room it
  had. A source sends ON after each credit without the right that leaves it short
  and after each burst that leaves it waiting, and the control load this adds has
  not been measured. A scheduler built without these rules never sends the right,
  and a source of these rules then returns its balance at every head larger than
  it, so devices with and without the rules must not share a fabric.
- The page memory now takes a write into its bank or skid in the cycle it is
  accepted, so the write key reaches the bank enables and addresses in that cycle,
  and a macro output passes the row and bank select before the output register.
  pk_buf and pk_egr_tx meet the clock with it at both profiles (``make synth``).
- pk_reo: the input stops while any of the four slot banks has fewer than three free
  rows, so banks that drift apart stop it early (frees lift the stop).
- pk_voq: a VOQ set again while it is the owed candidate, or set in both owed banks,
  sends its flow status twice, the second carrying nothing owed.
- pk_voq: ``VOQ_STATE`` word 1 reads bit 31 (flushed and empty) from the stored
  mark, which only a write of the credit side clears, so a packet that joins a
  flushed empty VOQ reads 0x80000001 until the VOQ's next credit-side operation.
  Found in a unit-bench probe; no test in the lists checks it.
- pk_egr_tx takes no input for 256 cycles (reduced profile) or 1,024 cycles (full
  profile) after a core reset while its queue totals and context table are cleared.
- ``pk_cdc_req`` loses a word when a source reset starts while the crossing is coming
  up. The interface specification requires 16 ``i_pclk`` cycles between the end of
  one reset and the start of the next, and an assertion checks it approximately,
  because the destination reset is sampled on the source clock. pk_regs' own
  request and echo handshake has the same structure and was not analysed.
- ``status_off_lost`` keeps dropping the VOQ's OFF messages until the first credit
  for it passes, for at most 6,000 cycles. A scheduler that sends no credit in that
  time fails the test on that check, not on data.
- Three devices: every control cell toward a device takes one fabric link, whose
  data cells can then wait longer than the loss timeout, and the fabric-element
  model applies no backpressure at its output queues. ``peer_reset_rate`` seed 53
  (60 Gb/s each way between devices 1 and 2, ``make -C dv/tb run-three``) carries
  59.9 Gb/s and changes by at most 0.66 % through device 3's reset, but one device
  of the pair still counts one packet lost to the loss timeout with no fault
  injected (device 1 from zero state, device 2 from random state).
- Packets that a device accepts toward a peer before that peer's Sync after its core
  reset are dropped there as cells of an unsynchronized peer and counted per cell,
  not per packet.
- Peer reset and messages already offered: pk_ctl stamps the epoch as a message
  enters it, so a credit return or settle that pk_voq offers before a full sync
  while pk_ctl's input queue is full and that pk_ctl takes after it carries the new
  epoch, and the restarted peer's scheduler counts it against the new session.
  pk_voq cannot withdraw an offered message, and interface specification section 6.4
  allows one already offered to reach the peer, which control protocol section 3.4
  excludes for these types. Found by reading pk_voq and pk_ctl; no test shows it.
- Review of the peer-reset changes: the session marks of pk_egr_sched were reviewed
  with worked cases before they landed. The pk_ctl changes that the review led to
  (the setup destination's drain before a lookup, the loss pulse held until the
  peer's queued messages have left, the transmit filter that drops a credit, return
  or settle of an ended session), the pk_voq credit and ON generations and its
  6-bit device generation were tested by their unit and top-level cases but have
  had no review of their own (design review table, section 6).
- pk_reo serves expired contexts lowest index first, so a high-index context can wait
  behind lower ones when many expire together.
- VOQ port moves (interface specification, section 7.1): a negative move return lost
  in a control cell leaves the debt at the old destination until the next peer
  reset, and a VOQ port that names the pair again before it can hold that much more
  credit than the destination counts. A write made against the procedure while a
  burst is in pk_buf leaves up to one packet's cost in the same way. Settles that
  reach the old destination out of order across a change of its link set can escape
  the fence that a negative return sets. No test loses a move return or breaks the
  procedure this way. A destination keeps issuing to a moved pair while its bit is
  set, so when the flush's OFF is lost, a probe that overtakes a credit of the pair
  is answered with a zero settle, and the pair is named again before that credit
  arrives, the settle retires a credit that the source then takes and spends
  uncharged. This was found with a model of one VOQ and its scheduler; no test
  shows it.
- The answer to a ``VOQ_ATTR`` write now waits for the renewals of its eight VOQs
  and for room in pk_voq's message queue, and no bound against the table timeout of
  pk_regs has been derived. A move away from a device that is not ready is covered
  by the pk_ing_sched unit test ``remap`` only; no top-level test moves a VOQ port
  away from a device whose links are down.
- In ``reach_remap`` with ``+remap_held`` the per-pair credit check allows the
  consumed bytes to exceed the packets' bound by the destination's
  ``SCHED_SETTLED_BYTES``, because the fabric model still counts the credits that
  reach a pair nobody names as taken. The check is exact only where no such credit
  occurs. ``run_tests.sh`` cannot mark a run that stops on a simulator assertion as
  a known issue, because such a run prints no result line.
- In one ``mesh_remap`` run from random state (seed 353, second move) a VOQ read a
  balance of 0 at the procedure's poll and +2,048 about 1,000 cycles later with no
  credit taken meanwhile, and the write then wrote the 2,048 bytes off. It was seen
  on an earlier state of the move fix and in no other of 16 moves; the cause has not
  been found.
- Admission (pk_ing_rx document, section 4.2): a destination device keeps the pages
  it took while it was draining. Its device room stops it at twice the room pages,
  about two thirds of the pool, so one device that is blocked after it was served
  leaves about 327 of the 980 shared pages of the reduced profile free and two leave
  about 196, and a destination that starts later meets class thresholds over those
  pages only. The room pages include the unused set-aside of the reservations, so
  beside a large set-aside a draining device can take the whole shared pool
  (``reach_block_later`` seed 129, section 1). In ``mesh_served_block`` seed 372 the own ports keep 99.88 and 100.00
  % of their packets beside such a peer from zero and random state, with
  ``FREE_PAGES`` at 388. In ``reach_served_block`` seed 110, with device 1's own
  ports and device 2 served and then blocked, 244 pages stay free and device 3
  changes by -0.21 %. The design review's model gives the newcomer of
  ``reach_served_block`` seed 110 and of ``reach_block_later`` seed 123 a class
  threshold of 24 and 27 pages, near the 25 pages below which the rules that were
  measured and not taken failed, so both runs pass by a thin margin that depends on
  how long a packet stays in the buffer. The device room also limits a destination
  that is served and busy. In ``mesh_served_block`` seed 372 the peer, given credit
  for 111.4 Gb/s of the 160 offered, is served 93.3 and 95.4 Gb/s before its block,
  5 to 8 % less than the class thresholds alone allow. An empty VOQ is admitted a
  whole packet while its port room is positive, so the blocked VOQs of a partly
  blocked device can together take its whole device room. Every port of the device,
  the open ones included, is then refused until the blocked pages are released. In
  the design review's model of one open port of a device with 32 ports and
  1,500-byte packets, 73 % of the open port's packets are admitted with 12 ports
  blocked, 10 % with 14 and none with 16, and at ALPHA 0 60 % with 8 blocked. Every
  page that another destination takes lowers the room pages and so each device room
  by two pages, which brings this case nearer. Pages held below a reserved minimum
  count in the port and device pages and in the excess, so a reserved flow lowers
  the rooms of the other classes of its VOQ port and of its device by what it holds,
  as a best-effort VOQ does. Multicast pages are in no port or device count, but
  each lowers the room pages and so every device room by two pages. Multicast to a
  blocked port is limited only by its class threshold and ``MC_PAGE_LIMIT``. A
  device that is not draining and maps more than 16 VOQ ports can hold more than
  half the free shared pages, 1/32 of them for each port, up to its device room. A
  VOQ port moved while it holds pages leaves the device counts wrong until the
  buffer holds no unicast page. Apart from the tests named, these cases were worked
  in the design review; no test in the lists shows them.
- Testbench: ``plan_mapping`` picks the egress ports in use with the simulator's own
  shuffle, which ``+seed`` does not seed, so every run from zero state uses the same
  ports for a given port count (0x13, 0x18, 0x1A and 0x1D in every seed of
  ``reach_plane_drop``), and only the runs from random state vary them.

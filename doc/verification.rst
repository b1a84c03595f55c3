=================================
Pukaki-FIC Top-Level Verification
=================================

1 Testbench
===========

The top-level testbench joins two ``pk_fic`` devices of the fabric build at
the reduced size (4 links, 16 devices) through a model of the fabric
elements. It is written in SystemVerilog classes, runs under Verilator with
assertions on, and draws every random value from seeded streams in C, so a
run is fixed by its test name and seed. The devices take ids 1 and 2 through
APB. The expected behaviour comes from the interface specification, the
register reference and the control protocol document, never from the RTL.

The following table lists the parts of the testbench.

=======================  ==================================================================
Part                     Function
=======================  ==================================================================
``tb_top.sv``            clocks (core 600 MHz, APB 333 MHz with an unrelated phase), the two
                         devices, port assertions, and the edge at which the classes sample
                         and drive the ports
``tb_host.svh``          ingress driver with random sizes from 1 to 9,216 bytes, gaps and
                         bubbles, and egress monitor with random ``tready``, stalls and
                         per-port xoff
``tb_fabric.svh``        one fabric element per link index, the link peer of every device
``tb_link.svh``          link endpoint (framing, CRC, link credits, credit frames) and the
                         cell stream checker
``tb_scoreboard.svh``    expected packets per flow and the delivery checks
``tb_apb.svh``           APB4 master, able to start an access in the first cycle after a
                         reset
``tb_env.svh``           configuration, bring-up, drain and the end-of-test checks
``tb_tests.svh``         the tests
``tb_dpi.c``             random streams, packet payloads, FNV-1a hashes and zlib ``crc32``
``dv/cmodel``            transaction-level reference model of the configuration and of
                         where each packet is delivered
=======================  ==================================================================

1.1 Reference model
-------------------

The C model mirrors every APB write that completes without an error,
including table writes through ``TBL_CMD``, and returns to the reset values
on a core reset. It predicts every register read whose value follows from
the configuration. For each packet taken at the ingress port it predicts the
outcome: delivery (destination device, egress port, class, source system
port and bytes), or a drop as unmapped, empty multicast group or oversize.
Admission and descriptor refusals depend on timing, so they are matched to
the counters at the end of the test rather than predicted per packet. The
model has its own self-test (``make -C dv/tb cmodel``).

1.2 Fabric model
----------------

Each fabric element takes cells from a device against that device's link
credits, frees their buffers after a random delay of up to 40 cycles, and
queues them for the output link of the destination device with the plane's
skew. Skews are drawn per output link up to 600 cycles apart. The element
sends control cells ahead of data cells, returns credits in credit frames at
most every 8 cycles and at least every 200 cycles, announces the devices it
reaches in a reachability cell every 1,024 cycles and at once on a change,
and paces both directions of a link at 13 words in 20 cycles (65 %).

Every frame from a device is checked for type, length, CRC (zlib ``crc32``),
reserved bits and credit use. The sent counts in each credit frame must equal
the cells that arrived before it, less those the element dropped on purpose.
Data cells are put back in sequence order per reorder context, and the cell
format is checked against the packet stream: payload bytes and length in
words, zero padding, the burst-end flag on every cell that is not full, the
first packet-header offset, the packet index and every packet header. Each
packet found on the fabric must match a packet accepted at the source.

The fault hooks corrupt a data cell toward a device (one payload bit, so the
framing holds), drop a data cell from a device as if it were corrupted, drop
a control cell, send a word of unknown type between frames, hold the buffer
returns of a link, and fail a link for a time. A failed link goes down
between frames. The links of a device are held down while its core is in
reset.

1.3 Scoreboard
--------------

Packets are kept in order per flow (source system port, destination device,
egress port, class). A delivered packet must match, by length and hash, a
packet expected on its flow. Packets ahead of it in the flow count as dropped.
A delivered packet that matches nothing is an error, and its id field (bytes
0 to 3 of every packet of 4 bytes or more) names the flow where it was
expected. A duplicate, a reordered packet, a corrupted byte and a wrong port,
class or source all end the test at the packet.

2 Running
=========

``make -C dv/tb`` builds one simulator in ``build/tb`` and runs every entry of
``dv/tb/tests.list`` twice, once from the default state and once from random
initial state (``+verilator+rand+reset+2 +verilator+seed+N``), on all cores.
Each run prints one line, ``PASS <test> seed=<n>`` or ``FAIL <test> seed=<n>:
<reason>``, and the random-state runs carry ``/rinit`` after the test name. An
entry marked ``xfail:`` is a known issue. It is still run and reported as
``XFAIL`` with its reason, and does not change the exit status. The command
exits non-zero if any run fails, if the simulator does not build, or if the C
model self-test fails. One run is started by hand as
``build/tb/rtl/Vtb_top +test=<name> +seed=<n>``, with ``+verbose`` for a trace
and ``+scale=<percent>`` to change the packet counts.

``LINK_CREDITS`` is written only with values within the receive staging,
which the interface specification requires.

``make -C dv/tb selftest`` checks the testbench apart from the RTL. It runs the
tests against a behavioural device (``tb_stub_fic.sv``) that packs each
packet into its own cells, sprays them and reassembles them, with no
end-to-end credits, admission or control cells. It then injects nine faults
into that device, and every one of them must be caught. The following table
lists the faults and the check that catches each.

====================  ==============================================================
Fault                 Caught by
====================  ==============================================================
duplicate packet      scoreboard, packet matches no expected packet
lost packet           drop balance against the counters
reordered flow        scoreboard
corrupted byte        scoreboard, with the flow named by the id field
wrong egress port     scoreboard, with the expected flow named
wrong first offset    cell stream checker in the fabric model
bad frame CRC         fabric model
link credit overrun   fabric model, against the returns it has announced
no credits at all     credit balance
====================  ==============================================================

3 Checks
========

3.1 During the test
-------------------

The following table lists the checks made while traffic runs.

==============================================  ===================================================
Check                                           Source of the rule
==============================================  ===================================================
``o_ing_tready``, ``o_egr_tvalid`` and every    interface specification, section 8
``o_tx_valid`` low while the core is in reset
egress beat held until taken, ``tkeep`` full    interface specification, section 4.2
before the last beat and contiguous on it,
``tuser`` constant within a packet
at most 15 packets start on a port after its    interface specification, section 4.2
xoff bit rises, while it stays high
in-order, exactly-once delivery with the        interface specification, section 7.1
accepted bytes, class and source system port
frame format, CRC and link credits on every     interface specification, sections 5.1 to 5.4
link, cell format and packet stream
a credit frame on every link at least once per  interface specification, section 5.4
``KEEPALIVE`` cycles
every APB access completes within 4,000 APB     register reference, section 1
cycles, register reads equal the model
no progress for 20,000 cycles while packets     watchdog
are outstanding
==============================================  ===================================================

3.2 At the end of the test
--------------------------

The test ends by lifting all backpressure and waiting until nothing has moved
for 4,000 cycles (1,500 once every packet is delivered), long enough for a
loss timeout and for the credit frames to settle. The counters of both
devices are then read through APB. The following table lists the checks.

====================================================  =================================================
Check                                                 Rule
====================================================  =================================================
packets taken at each ingress port equal              every packet counted once
``ING_PKT_ACCEPTED`` plus the ingress drops
``ING_DROP_UNMAPPED`` and ``ING_DROP_MC_EMPTY``       reference model
equal the predicted drops
admitted packets less ``BUF_PKT_FLUSHED`` equal       delivered or counted by one cause
delivered packets plus ``REO_LOSS_DROP`` plus
``EGR_DROP_OVERFLOW``
``EGR_PKT_SENT``, ``REO_PKT_RELEASED`` and            scoreboard
``BUF_PKT_DEQUEUED`` agree with the deliveries
``FREE_PAGES``, ``FREE_DESCS`` and                    buffers conserved
``REO_FREE_SLOTS`` back at the values read after
reset, which must be the build's sizes
per link, ``FRX_CRC_ERROR``, ``FRX_LOST_CELL`` and     fault hooks
``FRX_MALFORMED`` equal the faults injected
per link, ``FTX_CELL_SENT`` and                       fabric model
``FRX_CELL_RECEIVED`` equal the cells the fabric
model took and delivered, ``LINK_UP`` equals the
links that are up
no cell queued and no link credit outstanding on      link credits conserved
any link
for each pair of devices, credit bytes issued less    credits issued equal consumed plus returned
returned less consumed lie between minus the cost     plus outstanding
of the last packet of each VOQ and one credit per
VOQ
``SCHED_CREDIT_ISSUED``, ``VOQ_CREDIT_IN``,           fabric model message counts (equal without
``VOQ_CREDIT_RETURNED`` and                           loopback traffic, at least otherwise)
``SCHED_CREDIT_RETURNED`` against the messages seen
``IRQ_STATUS`` bits 2 to 5 set exactly when their     register reference, section 3
cause occurred, ``o_irq`` equal to the enabled
causes
drop causes the test did not provoke stay at zero     interface specification, section 7.2
====================================================  =================================================

4 Tests
=======

Every test configures both devices through APB after reset: ``DEV_ID``,
``SYNC_GUARD`` (4,096, before the peers are enabled, which sets the hold-off
after reset), ``PEER_ENABLE`` for the other device, a ``MAP`` entry for every
system port in use pointing to a VOQ port from a random permutation,
``VOQ_ATTR`` for each of those VOQ ports and ``IRQ_ENABLE``. It then waits for
``PEER_SYNCED`` on both devices, for at most 60,000 cycles. The following
table lists the tests and their status in the last regression run against
the RTL in the tree. Each test runs from the default and from random initial
state, and takes at most a minute.

===================  ======================================================  ===========================  ======================
Test                 Stimulus and checks                                     Covers                       Status
===================  ======================================================  ===========================  ======================
``regs``             reset values of every configuration register, write     register reference,          fails: bit 31 set in
                     masks, byte strobes, unlisted addresses answered with   sections 1 to 3              ``VOQ_MIN`` reads,
                     ``pslverr``, table writes and reads                                                  other registers pass
``main_random``      600 random packets from each device to both devices,    interface specification,     fails on 3 of 4 runs:
                     1 % to unmapped ports, random sizes and gaps, egress    sections 4, 5 and 7          a loss timeout with
                     ``tready`` at 70 % with stalls, random xoff,                                         no cell lost
                     400-cycle skew and link credit holds of up to 200
                     cycles, which together stay within the 600-cycle
                     bound
``cell_boundary``    packets of 236k - 9 to 236k - 6 bytes, each alone in    corner case: a packet        passes
                     its context, then pairs whose second header straddles   ending one byte past a cell
                     a cell boundary                                         boundary
``b2b_64``           2,000 back-to-back 64-byte packets to one VOQ, across   architecture plan, section   passes
                     the fabric from one device and through the loopback     5.1 (forwarding of
                     on the other                                            back-to-back counts)
``jumbo``            9,216-byte packets in every direction                   interface specification,     passes
                                                                             section 4.1
``xoff_hold``        one port of device 2 held in xoff for 5,000 cycles      interface specification,     passes
                     while both devices send to it and to a second port.     section 4.2
                     At most 15 packets start on it, the second port keeps
                     flowing, and nothing overflows.
``oversize``         packets of 9,217 to 12,216 bytes among normal traffic   interface specification,     passes
                                                                             section 7.2
``crc_recovery``     data cells corrupted toward both devices (eight per     design review L2             fails: packets left
                     round on one link, over twice the link's credits),                                   in VOQs after the
                                                                                                          losses
                     cells from the devices dropped as corrupted, words of
                     unknown type. Afterwards every link must carry at
                     least 15 % of the data cells, and a sweep of one
                     packet per context lets the losses be counted.
``link_loss_all``    all four links of device 2 fail for 6,000 cycles        design review B8, corner     fails: loopback
                     with traffic queued toward it. Cells toward it must     case: a link failing with    traffic stalls, a
                     be counted as ``FTX_NO_ROUTE`` or ``FTX_LINK_DOWN``,    cells in flight              control credit is
                     loopback traffic must keep flowing, and traffic                                      never returned
                     resumes afterwards.
``reset_apb``        APB reset alone, four times in mid-traffic, cutting a   interface specification,     passes
                     write to ``SCRATCH``. The first access after the        section 8
                     reset completes normally, the cut write has no effect,
                     the configuration is kept and no packet is lost.
``reset_core_both``  core reset of both devices in the same cycle in         interface specification,     passes
                     mid-traffic. Accesses in reset fail with no effect,     section 8
                     the first access after it completes, every register
                     and counter is at its reset value, a packet held on
                     the ingress port through the reset is counted as
                     unmapped, and traffic resumes after reconfiguration.
``reset_core_one``   core reset of device 2 alone in mid-traffic, then       corner case: a peer device   known issue: needs
                     reconfiguration and Sync. Packets of the other device   reset under traffic          the Sync handshake
                     to its own ports must not be lost.
===================  ======================================================  ===========================  ======================

5 Assumptions
=============

The specification is silent or open on the points below, and the testbench
assumes what each row states.

====  =========================================================================
No.   Assumption
====  =========================================================================
1     A device's links are down while its core is in reset. Otherwise the
      link credit counts, which restart only when a link comes up, would not
      match after a core reset.
2     A fabric element announces device id 127 in its credit frames.
3     ``PEER_ENABLE`` holds the other devices only. Traffic to the device's
      own ports needs no enable.
4     ``FTX_CELL_SENT`` and ``FRX_CELL_RECEIVED`` count data and control
      cells, not credit frames or reachability cells. ``FRX_CELL_RECEIVED``
      leaves out frames with a CRC error.
5     ``ING_PKT_ACCEPTED`` and the ingress drop counters are disjoint, so an
      oversize packet is counted as ``ING_DROP_OVERSIZE`` only.
6     The sent counts of a credit frame never run ahead of the cells sent
      before it on that link, because frames do not interleave.
7     ``SCHED_CREDIT_ISSUED`` counts 2 KiB credits, and ``VOQ_CREDIT_IN``
      counts credit messages.
8     The skew bound between links is 600 cycles, as in the architecture
      plan.
9     Table reads return only the documented bits of an entry.
10    A cell on its way when the link of its destination goes down is lost
      in the fabric.
====  =========================================================================

6 Not yet covered
=================

The whole set builds in about 2.5 minutes and runs in about 1.5 minutes on 8
cores. Multicast, flush, guaranteed-flow setup, the mesh build, the throughput,
fairness, latency and isolation targets, and the remaining design review rows
come in later steps. The credit balance is bounded per VOQ, because the entry
format of ``VOQ_STATE`` is not yet specified. Once it is, the balance of
every VOQ will be read and the check made exact.

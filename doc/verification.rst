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
``tb_tests_perf.svh``    the target measurements (section 5)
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
a control cell, drop the control cells of a device that hold a flow status
OFF of one (port, class), send a word of unknown type between frames, hold
the buffer returns of a link, and fail a link for a time. A failed link goes
down between frames. The links of a device are held down while its core is
in reset. A plane can also limit its control class to one cell per given
number of cycles, both toward the devices and in the buffers it frees for
them. For the handshakes, the next control cells of a device that carry a
message of a given type can be dropped, or held back for a given number of
cycles while later cells of the plane overtake them.

The element records every control message by type and pair, with the credit
count of credit messages and the bytes of credit returns, and the messages it
lost. A Sync ack whose epochs differ from the last ack of the pair starts a
new session of the pair, and the credit figures of the pair restart there.

1.3 Mesh link model
-------------------

A second configuration, built with the ``TB_MESH`` define, joins two devices of
the reduced mesh build (4 links, one peer group) with no fabric element. Link l
of device 1 is wired to link l of device 2, and ``MESH_PEER`` of each device
names the other. Every word that a device sends on a strobe reaches the peer
after a fixed delay of 8 cycles plus the skew of that link direction, so the
order on a link is kept. Skews are drawn per link direction up to 600 cycles
apart. Strobes run at 13 words in 20 cycles as in the fabric model. Link-level
credits are exchanged by the two devices themselves, and the model only
watches them.

Every frame a device sends is checked for type, length, CRC and, for data and
control cells, source and destination (the peer only). Each credit frame must
carry the sender's id, and its returned counts never pass the cells delivered
to the sender on that link. A device may never have more cells of a class
outstanding on a link than its ``LINK_CREDITS`` allows, counted against the
returns delivered to it. Data cells feed the same cell stream checkers as in
the fabric model, and control messages the same books of messages, credits and
sessions. Cells sent to the own device take the internal loopback and never
appear on a link.

A link is up at both ends or at neither. It goes down at both ends when it is
failed on purpose, at any word, or while either device is in core reset, and
every word in flight is then lost. A lost control cell is booked as lost with
its messages. The link comes up at both ends a random 8 to 120 cycles after the
failure time ends or the last reset is released.

1.4 Scoreboard
--------------

Packets are kept in order per flow (source system port, destination device,
egress port, class). A delivered packet must match, by length and hash, a
packet expected on its flow. Packets ahead of it in the flow count as dropped.
A delivered packet that matches nothing is an error, and its id field (bytes
0 to 3 of every packet of 4 bytes or more) names the flow where it was
expected. A duplicate, a reordered packet, a corrupted byte and a wrong port,
class or source all end the test at the packet.

A multicast packet is expected once per replica that the reference model
predicts, on the flow of each member, and each replica seen on the fabric must
carry the multicast flag in its packet header. While a group is rewritten, the
packets to it are expected on both the old and the new list. At the end each of
them must have reached every member of one list and no member of the other, and
along the packets in the order they were taken the old list must give way to
the new one once. The reference model predicts both lists from the two group
entries.

2 Running
=========

``make -C dv/tb`` runs the C model self-test and then builds three simulators
at once, each grouped into 8 files per speed class: the fabric configuration
in ``build/tb/rtl``, the mesh configuration in ``build/tb/mesh`` (section 1.3)
and the fabric configuration on the macro models in ``build/tb/macros``
(section 2.1). Their compiles and runs share the job slots of the calling make
(``make -j``), or ``JOBS`` slots, every core by default, when it has none. Each
list starts as soon as its simulator is built. Every entry of
``dv/tb/tests.list`` runs twice, once from the default state and once from
random initial state (``+verilator+rand+reset+2 +verilator+seed+N``). The list holds
the longest tests first, so that a long run does not start last. Each run
prints one line, ``PASS <test> seed=<n>`` or ``FAIL <test> seed=<n>:
<reason>``, and the random-state runs carry ``/rinit`` after the test name. A
simulator that stops without either line is reported as ``FAIL`` with its exit
status. A known issue is listed as ``<test> <seeds> <plusargs> xfail
"<text>": <reason>``, where ``<text>`` is a fixed piece of the message that the
test itself prints in its ``FAIL`` line for that failure. A failure with two
possible messages is given two quoted texts. The run is reported as ``XFAIL``
with its reason, and does not change the exit status, only when its ``FAIL``
line contains one of the texts. Every other failure of the run is a ``FAIL``,
and so are the lines that the run script makes itself for a crash, a time-out,
a missing result line or a non-zero exit status. A simulator assertion or
``%Error`` in the log takes the place of the test's message, so it is a known
issue only when a text names it. A known issue that passes is reported as
``XPASS``, and an ``xfail`` entry without a quoted text is an error of the list
that fails the run. The command exits non-zero if any run fails, if a
simulator does not build, or if the C model self-test fails. The wall time of
every run is kept in ``times.txt`` in its log folder. One run is started by hand as
``build/tb/rtl/Vtb_top +test=<name> +seed=<n>``, with ``+verbose`` for a trace
and ``+scale=<percent>`` to change the packet counts.

``make -C dv/tb run-mesh`` builds the mesh configuration alone and runs
``dv/tb/mesh.list`` in the same way, with logs in ``build/tb/mesh_logs``. A
fabric list chosen with ``LIST=<file>`` runs alone, without the mesh and
macro-model lists. One mesh run is started by hand as ``build/tb/mesh/Vtb_top
+test=<name> +seed=<n>``.

``LINK_CREDITS`` is written only with values within the receive staging,
which the interface specification requires.

``make perf`` (or ``make -C dv/tb perf``) builds the same testbench with two
devices of the full profile (``+define+TB_FULL``, in ``build/tb/full``) and runs
``dv/tb/perf.list`` in the same way. It is not part of CI. The build takes
about 17 minutes on a loaded machine.

``make -C dv/tb selftest`` checks the testbench apart from the RTL. It runs the
tests against a behavioural device (``tb_stub_fic.sv``) that packs each
packet into its own cells, sprays them and reassembles them, with no
end-to-end credits, admission or control cells. Only in this build does
``+no_credit_check`` leave out the credit invariant, which the behavioural
device cannot meet. It then injects nine faults
into that device, and every one of them must be caught by its own check. The
entries of ``dv/tb/selftest_faults.list`` are known issues whose texts come from
that check's message, so a fault caught by another check, or not at all, fails.
The following table lists the faults and the check that catches each.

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
no credits at all     credit invariant
====================  ==============================================================

2.1 Macro models
----------------

Every RAM sits behind ``pk_ram_1r1w`` or ``pk_ram_sp``, which simulate as flop
arrays unless ``PK_MACRO_MODELS`` is defined. With the define they tile the
behavioural models of the ASAP7 macros listed in ``syn/asap7/macro_models.f``,
whose read data is unknown after a write or an idle cycle, so a design that
relies on a held read word fails there. ``make -C dv/tb run-macros`` builds the
reduced fabric configuration that way and runs ``dv/tb/macros.list`` from random
initial state only (``TB_INITS=rand``), with logs in ``build/tb/macros_logs``.
Its lines carry ``/macros`` between the test name and ``/rinit``. The list
holds one run of ``main_random`` on seed 1, the seed of the first flop-model
entry, so that a difference between the two builds points at a RAM wrapper or
at its use. The unit testbenches of the units that hold RAMs have a build on the
same models as well.

2.2 Continuous integration
--------------------------

``make ci`` runs ``test-top``, ``mutants``, ``elab``, ``test-units`` and
``lint``. ``.ci/run`` installs the Debian packages it uses (``zlib1g-dev``,
``make``, ``g++`` and ``ccache``), fails when Verilator, slang, Yosys, eqy or
ccache is missing, and calls ``make ci`` with ``-k``, ``--output-sync=target`` and one
job slot per core (``CI_JOBS=<n>`` gives another number). It then counts the
``PASS``, ``FAIL`` and ``XFAIL`` lines and prints the wall time of ``make ci``.

Every job of the run takes a slot of the job server of that one make, so the
machine is never loaded past its slots. Verilator's own make joins the job
server for the C++ compile of each model. The runs of the top-level lists and
the mutant rows are targets of makefiles that ``dv/tb/run_tests.sh`` and
``dv/mutants/run`` generate, and these join it as well. The unit Makefiles of
pk_lib, pk_page_mem and pk_egr_tx set a ``-j`` of their own, so ``make ci``
calls every unit Makefile with ``JOBS=1``, and those three build one model at a
time on two compile jobs. The top-level builds start first, because they and
their lists form the longest chain, then the mutant rows and the Yosys
elaboration, whose full builds are the longest single jobs.

Each Verilator build compiles through ccache, with the cache in
``build/ccache`` and paths hashed relative to the repository. The Verilator
runtime library, which every model compiles, and the C sources of the testbench
are then compiled once for each set of compiler flags, and a mutant copy takes
from the cache every file it shares with the tree. No model is compiled twice
in one run, because the unit testbenches, the three top-level simulators and
the mutant copies are all different models.

The top Makefile runs each unit testbench, the top-level testbench and the
mutant script through one wrapper, which keeps the output in
``build/test/<name>.log``. A simulator that crashes prints no result, so when
one of them exits non-zero without a ``FAIL`` line, the wrapper prints one that
names it, its exit status and the targets that make reported as failed, for
example ``FAIL pk_egr_sched: exited with status 2 and no result line, failed
run-macros (Error 1)``. ``.ci/run`` does the same for ``make ci`` as a whole.
``dv/tb/run_tests.sh`` fails a list when a run gives no result line at all.

The following table lists what runs in CI and what runs only in the longer
targets.

==========================  ====  ==============================================================
Target                      CI    Content and reason
==========================  ====  ==============================================================
``make test``               yes   every run of the unit Makefiles, and every entry of
                                  ``tests.list``, ``mesh.list`` and ``macros.list`` from both
                                  initial states, each at its full length
``make mutants``            yes   every row of the mutant table (section 7)
``make lint``               yes   Verilator and slang on the four builds
``make elab``               yes   Yosys on the four builds
``make perf``               no    two full-profile devices, whose build alone takes about 17
                                  minutes and whose runs take up to an hour
``make -C dv/tb selftest``  no    the testbench against a behavioural device, which checks the
                                  testbench rather than the RTL
``make model``              no    the rumur models of the control protocol
``make synth``              no    synthesis and timing of one unit
==========================  ====  ==============================================================

No test runs shorter in CI than outside it, so no longer target repeats a CI
test at a greater length. The longest runs of ``tests.list`` reach their
conditions only at their present lengths. ``seq_wrap`` must carry more than
2^14 cells of one context to wrap, ``perf_isolation`` needs its 60,000-cycle
window (section 5.3), and ``perf_fairness`` measures over the 30,000-cycle
window of the target.

The run before the shared job server, on 8 cores, took 2,359 s. Every make
then set a ``-j`` of its own, so up to about 40 processes shared the cores,
while the three top-level builds shared the three slots of their own make and
compiled about one file at a time. They took about 1,600 s each before their
lists could start. The pk_reo unit, started late, ended that run at 2,358 s.

The following table gives the processor time of the largest jobs, each
measured alone on the present tree.

=====================================  ==============  =========================================
Job                                    Processor time  Note
=====================================  ==============  =========================================
top-level build (one of three, and     about 480 s     57 MB of C++ in 16 grouped files and 41
one per top-level mutant row)                          support files
fabric list, 84 runs                   about 2,600 s   runs of 16 to 96 s, ``seq_wrap`` longest,
                                                       42 runs measured and the rest scaled
mesh list, 8 runs                      about 530 s     scaled from the wall times of the run
                                                       before
elaboration of a full build            about 265 s     one process
pk_reo build (one of three)            about 340 s     most of it one grouped file at ``-Os``
lint, four builds                      about 155 s
=====================================  ==============  =========================================

Before the whole mutant table joined CI, a run needed an estimated 12,000 s of
processor time, of which the four mutant rows on the two-device testbench took
about 2,500. The whole table adds 22 rows and two equivalence proofs. On a
machine with 8 cores and no other load, a clean clone with an empty compiler
cache took 3,063 s (``.ci/run``). The mutant table took 2,457 s of it, and the
tests of its 35 rows took 3,083 s of wall time added over the rows. In an
earlier run, where the row with the longer proof started last, the proof of row
36 alone took 1,157 s and ``make ci`` 3,368 s, so rows with a proof now start
first, beside the rows on the two-device testbench.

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
from an edge that samples a port's xoff bit     interface specification, section 4.2
high, while it stays high, at most 6 packets
of the port start, each on one of the first 6
beats presented from that edge, and with
``i_egr_tready`` high from the edge each
starts by the seventh cycle
a reset of either domain starts at least 16     interface specification, section 8
``i_pclk`` cycles after the end of the last
reset of that device (a check of the tests)
in-order, exactly-once delivery with the        interface specification, section 7.1
accepted bytes, class and source system port
frame format, CRC and link credits on every     interface specification, sections 5.1 to 5.4
link, cell format and packet stream
a credit frame on every link at least once per  interface specification, section 5.4
``KEEPALIVE`` cycles
control messages of types 1 to 11 only, with    interface specification, section 6, and
reserved bits zero, the epoch of the pair's     control protocol, section 3.4
session on credits, returns and settles, a
credit count 1 to 2,047 ahead of the VOQ's
last one on a credit, at most 2,047 ahead on a
probe, and a settle count never ahead of the
count sent to the VOQ
every APB access completes within 4,000 APB     register reference, sections 1 and 3
cycles (20,000 in the full profile, where a
table access may wait for the table clear),
register reads equal the model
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
``EGR_DROP_OVERFLOW``, where a multicast packet
counts once per replica. When admission refused
packets, a multicast packet with no replica seen
counts as none to all of its replicas.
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
returned less the balances of the pair's VOQs (read   plus outstanding, packets lost to the loss
through ``VOQ_STATE``) lie between the cost of the    timeout counted as consumed
packets delivered plus those seen whole on the
fabric, and the cost of all accepted packets of the
pair, in the pair's current session. Credit bytes
issued are the credits the source took, by its own
count rule applied to the credit messages that
reached it.
through the loopback, ``SCHED_CREDIT_ISSUED`` less    credits issued equal consumed plus returned
the credits seen on the fabric equals the VOQs'       plus outstanding
credited totals (or exceeds them when the device
discarded control cells, counted in ``CTL_NO_ROUTE``
or ``FTX_LINK_DOWN``), and their consumed totals lie
in the same bounds (modulo 2^24)
every VOQ in use holds at most one credit and owes    architecture plan, section 5.3, and the pk_voq
at most one packet once empty                         document, section 10
at each device with no device reset,                  interface specification, section 7.1: issued
``SCHED_CREDIT_ISSUED`` x 2,048 less the cost of the  equals consumed plus settled plus returned
packets delivered there, ``SCHED_SETTLED_BYTES``,     plus outstanding, with the tolerance of
the returns that arrived (over the fabric and,        assumption 14
modulo 2^24, through the loopback), the sources'
balances and the credits sent that no source took
is zero without losses, and otherwise lies between
zero and the cost of the packets and returns lost
on the way (no upper bound when the device
discarded control cells). After a lost cell or
control message the check waits 19,000 cycles, the
retirement bound at the reset ``SETTLE_WAIT``.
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

======================  ======================================================  ===========================  ======================
Test                    Stimulus and checks                                     Covers                       Status
======================  ======================================================  ===========================  ======================
``regs``                reset values of every configuration register, write     register reference,          passes
                        masks, byte strobes, unlisted addresses answered with   sections 1 to 3
                        ``pslverr``, table writes and reads. A ``VOQ_MIN``
                        write may be refused only when it raises the minimum,
                        and a minimum beyond the whole buffer must be. With
                        every reserved-flow slot taken by one-page minimums,
                        each of which must be granted on the empty buffer, a
                        minimum for a further VOQ is refused and its entry
                        reads zero, a raise and a smaller minimum are kept,
                        and once a slot is released the refused minimum is
                        granted. A refusal completes with ``pslverr``, keeps
                        the entry and leaves the minimum in force in
                        ``TBL_RDATA``.
``main_random``         600 random packets from each device to both devices,    interface specification,     passes
                        1 % to unmapped ports, random sizes and gaps, egress    sections 4, 5 and 7
                        ``tready`` at 70 % with stalls, random xoff,
                        400-cycle skew and link credit holds of up to 200
                        cycles, which together stay within the 600-cycle
                        bound
``cell_boundary``       packets of 236k - 9 to 236k - 6 bytes, each alone in    corner case: a packet        passes
                        its context, then pairs whose second header straddles   ending one byte past a cell
                        a cell boundary                                         boundary
``b2b_64``              2,000 back-to-back 64-byte packets to one VOQ, across   architecture plan, section   passes
                        the fabric from one device and through the loopback     5.1 (forwarding of
                        on the other                                            back-to-back counts)
``jumbo``               9,216-byte packets in every direction                   interface specification,     passes
                                                                                section 4.1
``xoff_hold``           one port of device 2 held in xoff for 5,000 cycles      interface specification,     passes: latest start
                        while both devices send to it and to a second port,     section 4.2                  on beat 6 and in cycle
                        both with ``PAUSE_THRESHOLD`` 65,536, then six rises                                 6
                        of xoff on it as egress ``tready`` returns after 1,500
                        cycles low, with more than 6 packets of 64 bytes
                        waiting at device 2 for the port. The bound of section
                        3.1 holds from every edge that samples the bit high
                        (packets, beats and cycles), the second port delivers
                        at least 100 packets in 4,000 cycles, and nothing
                        overflows.
``oversize``            packets of 9,217 to 12,216 bytes among normal traffic   interface specification,     passes
                                                                                section 7.2
``crc_recovery``        data cells corrupted toward both devices (eight per     design review L2 and A1;     passes from both
                        round on one link, over twice the link's credits),      interface specification,     states, 4,080 of 4,080
                        cells from the devices dropped as corrupted, words of   section 6.1                  bytes settled
                        unknown type. Afterwards every link must carry at
                        least 15 % of the data cells, and a sweep of one
                        packet per context lets the losses be counted. Once
                        earlier charges have settled, four packets of 1,000
                        bytes on a fresh VOQ from device 1 are corrupted on
                        their way into device 2 and a fifth exposes the gap.
                        ``REO_LOSS_DROP`` of their class must rise by four and
                        ``SCHED_SETTLED_BYTES`` of device 2 by exactly their
                        cost within the retirement bound.
``link_loss_all``       all four links of device 2 fail under traffic for       design review B8, corner     passes: both devices'
                        9,852 cycles (four stimulus periods and 1,500). A data  case: a link failing with    own ports carry 48,474
                        device 2 was sending or offering on a link as it went   cells in flight; isolation   bytes in both windows,
                        down must be counted as ``FTX_NO_ROUTE`` or             target                       from both states;
                        ``FTX_LINK_DOWN``, traffic resumes afterwards, and                                   every admitted packet
                        each device's traffic to its own ports, sent in a                                    is delivered or
                        fixed turn of ports and lengths, delivers within 1 %                                 counted
                        of the same bytes in a window of three stimulus
                        periods (6,264 cycles) that starts one period after
                        the failure, past the write-off bound, as in the
                        window four periods earlier. The flushes toward the
                        declared peer are expected, and every admitted packet
                        must be delivered or counted.
``reset_apb``           APB reset alone, four times in mid-traffic, cutting a   interface specification,     passes
                        write to ``SCRATCH``. The first access after the        section 8
                        reset completes normally, the cut write has no effect,
                        the configuration is kept and no packet is lost.
``reset_core_both``     core reset of both devices in the same cycle in         interface specification,     passes
                        mid-traffic. Accesses in reset fail with no effect,     section 8
                        the first access after it completes, every register
                        and counter is at its reset value, a packet held on
                        the ingress port through the reset is counted as
                        unmapped, and traffic resumes after reconfiguration.
``reset_core_one``      core reset of device 2 alone in mid-traffic, started    corner case: a peer device   passes, longest
                        16 ``i_pclk`` cycles after the end of an APB reset      reset under traffic;         ingress stall 0
                        with accesses in flight, and an APB reset 16            interface specification,     cycles;
                        ``i_pclk`` cycles after the end of the core reset,      sections 6.4 and 8           ``+own_progress``
                        cutting ``SCRATCH`` writes. Every access completes, a                                fails (2 of 9 windows
                        cut write has no effect and the first access after                                   empty before the Sync)
                        each reset completes normally. After reconfiguration
                        and Sync, device 1's ingress must not hold a beat
                        longer than twice its longest wait before the reset
                        (200 cycles at least) until 2,000 cycles after the
                        peer-reset pass. The entry with ``+own_progress`` also
                        requires device 1's own ports to receive traffic in
                        every 2,000-cycle window.
``reset_core_twice``    device 2 reset, synchronized, and reset again within    design review R6, control    passes
                        the guard time of that sync (checked), under traffic.   protocol section 3
                        The second sync must start a new session, and every
                        packet admitted after the second reset is delivered
                        exactly once and in order, except packets device 1
                        queued toward device 2 before its ack, which may be
                        flushed. The missing packets of each source may not
                        exceed its admission refusals since the reset plus,
                        for device 1, its ``BUF_PKT_FLUSHED`` since the ack,
                        because the peer-reset pass may flush a VOQ that
                        took a packet after the full sync.
``egress_small``        600 packets of 64 and 257 bytes from device 1 to one    architecture plan, section   passes, 319 of 600
                        port of device 2 held in xoff for 30,000 cycles, with   6.3; design review A3        packets reach the held
                        small packets to its other ports under random xoff, at                               port
                        the reset pause thresholds. The packets take 800
                        pages, so counted in pages the port must pause with
                        some of them still at device 1. ``EGR_DROP_OVERFLOW``
                        stays zero and the packets to the held port arrive in
                        order after the xoff. Those that wait at device 1 once
                        the port's threshold is reached may be refused at
                        admission, so no more may be missing than device 1
                        refused.
``saturate_ctrl``       both directions saturated with mixed sizes while the    architecture plan, section   passes
                        four planes limit their control class to one cell per   8 (control class)
                        16, 64, 128 and 256 cycles. Both devices deliver in
                        every 4,000-cycle window, and every admitted packet
                        is delivered.
``flush_voq``           four VOQs toward a port in xoff and one toward a port   corner case: a VOQ flush     passes, credit seen
                        that flows, flushed through ``FLUSH`` while they hold   while credits are            108 cycles before the
                        packets, as soon as a credit for the flowing VOQ is     outstanding                  flush
                        seen on the fabric. ``BUF_PKT_FLUSHED`` equals the
                        missing packets of those VOQs, no other VOQ loses a
                        packet, and the credit invariant holds.
``credit_wrap``         one VOQ of device 1 toward its own port at              interface specification,     passes
                        ``PORT_RATE`` 0xFFFF takes 9,216-byte packets at 400    sections 6.3 and 7.1
                        Gb/s until the scheduler has issued 5,120 credits to
                        it (about 130,000 cycles), so its credit count wraps
                        past 4,096. In every 4,000-cycle window after the
                        wrap ``SCHED_CREDIT_ISSUED`` must rise, the port must
                        deliver at least 85 % of its bytes per window before
                        the wrap, and the balance must stay above minus one
                        largest packet cost. Every packet is delivered in
                        order, and once idle the VOQ's count (``VOQ_STATE``
                        word 7) equals ``SCHED_CREDIT_ISSUED`` and its
                        credited total over 2,048, both modulo 4,096.
``flush_twice``         24 rounds on one VOQ of device 1 toward its own port    corner case: a VOQ flush     passes
                        at ``PORT_RATE`` 0x0600, which takes a packet of 44 to  while credits are
                        3,000 bytes every 30 to 300 cycles and 30 more at the   outstanding; pk_voq
                        start of each round, while both devices send 300 Gb/s   document, section 7;
                        to their other own ports. Each round writes ``FLUSH``   pk_egr_sched document,
                        for the VOQ twice, 0 to 400 cycles apart, after a       section 3.2
                        random wait. From 1,000 to 3,000 cycles after each
                        pair ``SCHED_CREDIT_ISSUED`` must rise and every port
                        of device 1 in use must deliver. A last fill that is
                        not flushed must arrive whole, the missing packets
                        of the VOQ lie between ``BUF_PKT_FLUSHED`` and that
                        count plus the admission refusals, and the credit
                        identity holds. The test runs in the mesh list too.
``flush_mark``          40 seeded rounds on the two-device build. A VOQ builds  corner case: a VOQ flush     passes (seeds 73 and
                        a backlog while its port's PORT_RATE is 0, then the     while credits are            74, both states)
                        rate is written back (device 1's own port or device 2)  outstanding; pk_voq
                        or a credit for it is seen on the fabric, and FLUSH     document, section 5.2
                        follows 0 to 160 cycles later, so that a credit
                        reaches the VOQ around the flush's report and a burst
                        starts behind it. Nothing joins after the FLUSH write.
                        VOQ_STATE word 1 must read bit 31 with no packet
                        within 4,000 cycles and keep it for 3,000 more, the
                        balance must not turn positive while flushed, every
                        queued packet is delivered, flushed or refused, and
                        toward device 2 the returned total matches the credit
                        returns seen on the fabric.
``setup_port``          a reserved flow whose VOQ port differs in its low five  interface specification,     passes from both
                        bits from its egress port, with the egress port         section 6; control protocol  states
                        written to ``SETUP_PEER`` [12:8]. The Setup must name   section 2
                        the egress port, a second flow to that port that would
                        exceed its rate together with the first must be
                        refused, and a flow of three quarters of the rate of
                        the port that the low bits name must be granted.
                        Packets on the first flow's VOQ are then delivered
                        across its teardown.
``status_off_lost``     every control cell of device 1 holding the flow status  design review L1             passes from both
                        OFF of one VOQ is dropped until its last packet has                                  states in the
                        arrived, with ``PAUSE_THRESHOLD`` 65,536 at the                                      last full run
                        VOQ's egress port. Credit must reach the VOQ after
                        the last lost OFF, OFF must be sent again, and no
                        credit may follow in the last 4,000 of 6,500 cycles.
``mc_mix``              unicast and multicast from both devices, 30 %           interface specification,     passes
                        multicast, to groups of 1, 2, 3, 5, 8, 13, 24 and 32    section 4.3
                        members drawn from every destination port of both
                        devices (the own device through the loopback), an
                        empty group, and three 9,216-byte packets to the
                        32-member group. Every replica the model predicts must
                        arrive once and in order, and ``ING_DROP_MC_EMPTY``
                        must equal the packets to the empty group.
``mc_xoff``             device 1 sends multicast to a group of every port of    design review O4             passes
                        device 2 and two of its own, and unicast to device 2,
                        while one member port is in xoff for 9,000 cycles.
                        Unicast delivered in 4,000 cycles of the hold must be
                        at least half of that in 4,000 cycles before it.
``mc_rewrite``          a group rewritten twice under traffic, first from 3 to  interface specification,     passes
                        3 other members and then to 6, by new member entries    section 4.3
                        and one ``MC_GROUP`` write, with packets to it every
                        30 to 120 cycles. Every packet of the window reaches
                        all of one list and nothing of the other, the change
                        happens once in packet order, packets taken after the
                        write reach the new list, and a packet of the window
                        that reaches no list needs a refusal counted
                        meanwhile.
``mc_switch``           a group of device 1 switched twelve times by single     interface specification,     passes
                        ``MC_GROUP`` writes between list A of three members     section 4.3
                        and list B of four, each written once into its own
                        member entries and followed by a trap entry whose VOQ
                        port is in neither list. Multicast of 44 to 300 bytes
                        in one class every few cycles, with three-beat packets
                        and idle beats around each write so that one straddles
                        it, and unicast from device 2. Every packet of a
                        window from 1,000 cycles before the write to 100 after
                        reaches all of one list and nothing of the other, no
                        trap port receives anything, a packet begun after the
                        write reaches the new list, and a packet that reaches
                        no list needs a refusal in its window. Each write
                        waits until a packet taken after the one before has
                        been delivered.
``mc_flush``            two member ports of device 2 in xoff while multicast    corner case: a VOQ flush     passes
                        to a group of four piles up, then the VOQ of one of     with other replicas of its
                        them flushed. ``BUF_PKT_FLUSHED`` equals the missing    pages pending
                        replicas of that VOQ, every other replica of the same
                        packets arrives intact after the xoff, and every page
                        comes back.
``setup_basic``         a reserved flow granted, one refused at the source for  control protocol, section    passes
                        a minimum beyond the buffer (no Setup sent), one        2; register reference,
                        refused at the destination for its rate (Refuse,        section 3
                        Release and Release ack seen), ``IRQ_STATUS`` bits 0
                        and 1, and after the teardown a flow of seven eighths
                        of the port rate granted
``setup_lost``          a Setup, an Accept, a Release and a Release ack         control protocol, sections   passes
                        dropped once each, an Accept held 1,500 cycles, and     2 and 6
                        every Accept dropped until the setup timeout with the   (RULE_RELEASE_RETRY)
                        first Release after it dropped. Each handshake
                        completes, and afterwards the port holds no rate.
``setup_cex``           the setup model's counterexamples as directed cases:    control protocol, section 6  passes
                        Setup copies held past their Release, a Refuse delayed
                        while a later copy is accepted, a Setup copy arriving
                        1,500 and 2,040 cycles after its first copy (behind
                        the teardown's Release), and ten quick setups and
                        teardowns of one flow with delayed answers. Late
                        copies must be refused, and the port must hold no rate
                        after each case.
``rsv_jumbo``           two reserved flows with a minimum of 80 pages take two  design review R4             passes
                        9,216-byte packets each while their ports are in xoff.
                        Filler traffic on 14 other VOQs, with ``ALPHA`` zero
                        so that one VOQ may take the whole shared pool, runs
                        until admission refuses every filler VOQ, and each
                        flow then takes a third 9,216-byte packet below its
                        minimum. All three packets of each flow are delivered
                        intact.
``peer_reset_mix``      core reset of device 2 under traffic while device 1     corner case: a peer device   passes, ingress stall
                        holds a reserved flow toward it, both devices send      reset under traffic          at most 1 cycle
                        multicast to groups with members on both, and credits
                        are outstanding. After Sync the flow is reported not
                        granted, a flow of seven eighths of the port is
                        granted, and traffic resumes. Device 1's ingress must
                        not hold a beat longer than twice its longest wait
                        before the reset (200 cycles at least) until 2,000
                        cycles after the peer-reset pass.
``seq_wrap``            one context from device 1 to device 2 carries over      corner case: sequence wrap   passes
                        17,000 cells (about 140,000 cycles) at the largest      inside a full reorder
                        skew, and a cell lost on the wire 120 cells before the  window
                        sequence wraps makes the receiver hold every later
                        cell across the wrap until the loss timeout, which
                        must count a drop
``link_fail_one``       link 2 of device 2 fails for 3,000 cycles with cells    corner case: a link failing  passes
                        in flight both ways, then returns. Some cell must have  with cells in flight
                        been in flight, every loss is counted, and the link
                        carries at least 15 % of the data cells toward device
                        2 afterwards.
``peer_reset_ctx``      device 1 sends on one reorder context only (one port    interface specification,     passes
                        and class of device 2, one packet of up to 200 bytes    section 5.3: sequence and
                        every 100 cycles) while device 2 takes a core reset.    packet index restart at
                        Every packet accepted after the Sync is delivered,      the Sync
                        device 2 counts no ``REO_LOSS_DROP`` and device 1 no
                        admission refusal after it. Packets accepted while
                        device 2 was down join the reset allowance.
``peer_reset_ctx_rev``  as ``peer_reset_ctx`` with the roles swapped: device    as ``peer_reset_ctx``        passes
                        1 takes the reset and device 2 sends
``reset_first_cycle``   an APB write and a waiting packet meet the first        interface specification,     passes
                        cycle after device 2's core reset under traffic. The    sections 7.2 and 8,
                        access completes normally and the packet is dropped     pk_ing_rx document,
                        as unmapped. A ``VOQ_MIN`` of the reset free pages      section 4.2
                        less 79 is granted and one page more is refused, and
                        a second minimum is refused. Six best-effort packets
                        are all refused while the minimum holds the shared
                        pool, the reserved VOQ takes its six, and after the
                        release six more are all admitted.
``peer_reboot_clear``   ``SYNC_GUARD`` 800, two ports in use and no skew.       interface specification,     passes
                        Device 2 takes a core reset under traffic and its       section 6.4; control
                        first Sync ack before its 4,096-cycle table clear       protocol section 3.1;
                        ends. Device 1 then reboots, timed so that its Sync     pk_egr_sched document,
                        request reaches device 2 ``+second_at`` cycles from     section 7
                        the end of the clear (-300, 4, 60 and 250, the last
                        with the roles swapped), and device 2 answers with a
                        full sync in the clear, the wait of its walk, the walk
                        or its last step. Device 2 sends only to device 1, and
                        these entries set ``STATUS_INTERVAL`` to 1. Afterwards
                        both devices must issue credit and every pair must
                        deliver within 6,000 cycles, every packet accepted
                        after the second sync must arrive, and the credit
                        checks and the design assertions must hold. Seed 65
                        runs at the reset ``STATUS_INTERVAL``, and seed 108
                        draws its timing at random.
``peer_reboot_walk``    device 1 takes a core reset, and a second one of 600    pk_egr_sched document,       passes
                        cycles ``+second_after`` cycles after its Sync request  section 7; control protocol
                        reaches device 2 (60, and 0 with ``PEER_LOSS_TICK`` 1   section 3.5
                        instead of 16 at device 2). Device 2 answers the
                        request with a full sync and declares device 1 lost
                        while its walk of the first pulse runs. It must
                        declare exactly once, the pair must synchronize again,
                        and the checks of ``peer_reboot_clear`` apply.
``peer_reboot_walk``    as ``peer_reboot_walk``, with a second reset of 100 or  interface specification,     passes
(``+second_hold``)      200 cycles at ``PEER_LOSS_TICK`` 400 at the answering   section 6.4; control
                        device, which must not declare the peer lost, so that   protocol sections 3.1 and
                        it answers the next request of the restarted peer with  3.5
                        a second full sync inside the VOQ pass of the first,
                        or of 2,000 and 5,000 cycles at ``PEER_LOSS_TICK`` 16,
                        which must be declared exactly once. Half of the
                        entries swap the roles (``+swap``).
``peer_reboot_walk``    as ``peer_reboot_walk``, with eight ``FLUSH`` writes    corner case: a VOQ flush     passes
(``+flush_at``)         by the answering device for its VOQs toward the peer    while credits are
                        that hold packets, from 0, 10 or 300 cycles after the   outstanding; interface
                        peer's request reaches it, so that they meet the full   specification, section 6.4
                        sync or the VOQ pass after it. The flushed packets
                        join the counted drops, and every other check of
                        ``peer_reboot_walk`` applies.
``peer_reboot_walk``    as ``peer_reboot_walk``, with a reserved flow of a      control protocol sections 2  passes
(``+setup_at``)         quarter of a port of device 2 requested by device 1,    and 3.1; interface
                        its command written 20 or 150 cycles after the peer's   specification, section 6.4
                        request reaches the answering device. Without
                        ``+swap`` device 1 is the restarted peer, its Setup
                        reaches device 2 inside the shortest walk of device 1
                        (264 cycles), and the second reset waits for the
                        checks. With ``+swap`` and a second reset of device 2
                        8,000 cycles later, the Setup follows the ack of the
                        full sync into device 2, and with one 60 cycles later
                        it crosses the second reset. A Setup written at least
                        100 cycles after the ack passed the fabric and
                        answered before the second reset must be granted, and
                        once every walk has ended a flow of seven eighths of
                        the port must be refused. Once the pair has
                        synchronized again, flow 0 must not be reported
                        granted and the port must take a flow of seven
                        eighths.
``peer_reboot_both``    ``SYNC_GUARD`` 800, six ports in use, no skew and       corner case: a peer device   passes
                        traffic both ways. Device 2 takes a core reset and      reset under traffic;
                        device 1 one ``+apart`` cycles later (4 and 1,400       interface specification,
                        cycles, and 60 and 1,550 with the roles swapped), so    section 6.4; control
                        that the later device is still in reset or hold-off     protocol sections 3.1 and
                        when the first requests Sync, and the pair              3.3
                        synchronizes while both credit schedulers still clear
                        their tables. Afterwards both devices must issue
                        credit and every pair must deliver within 6,000
                        cycles, every packet accepted after the sync must
                        arrive, and the credit checks and the design
                        assertions must hold. These entries run at the reset
                        ``STATUS_INTERVAL``, and further entries 4, 200, 1,450
                        and 1,550 cycles apart at ``STATUS_INTERVAL`` 1. Two
                        further entries at ``STATUS_INTERVAL`` 1 add
                        ``+setup_at``: once both devices are configured, about
                        1,000 cycles after the sync and while device 2 still
                        clears its tables, device 1 requests a reserved flow
                        of a quarter of a port of device 2. It must be granted
                        and keep its rate once every walk has ended, and after
                        its teardown the port must take a flow of seven
                        eighths.
``peer_loss_oneway``    every plane stops carrying cells from device 2 to       control protocol section     passes: both devices'
                        device 1 and leaves device 1 out of the reachability    3.5; corner case: peer loss  own ports carry 48,474
                        it sends to device 2 for 21,768 cycles, while device 1  in one direction; isolation  bytes in both windows,
                        still reaches device 2, under the stimulus of           target                       from both states
                        ``link_loss_all``. Device 2 alone must declare device
                        1 lost and device 1 must stay synchronized. Each
                        device's own ports must deliver within 1 % of the
                        bytes of a window of three stimulus periods before the
                        cut in a window that starts one period into it. Once
                        the way is open again, the pair must synchronize
                        within three guard ticks, 32 cycles and two
                        control-cell crossings of 1,000 cycles after device
                        2's hold-off, a packet accepted after the Sync must
                        arrive each way within 14,288 cycles (the peer-reset
                        pass, two resend intervals and two crossings), and
                        every admitted packet must be delivered or counted.
``peer_loss_tail``      one 1,500-byte packet alone in class 7 from device 1    interface specification      passes with 1 and 6
                        to device 2, on a context that carries no other         section 7.1; pk_reo          cells kept; fails
                        packet, loses every cell from its ``+keep_cells`` one   document section 5; corner   with none kept:
                        on (1 by default, 6 ends the kept bytes on a beat       case: lost tail on an idle   never counted
                        boundary, 0 loses the whole packet) in the fabric       context
                        (cells counted by sequence number), among about 60
                        Gb/s of class 0 to 5 traffic from each device. Device
                        2 must count it in ``REO_LOSS_DROP7`` within twice the
                        loss timeout and tick plus 800 cycles after its last
                        cell left device 1, or, with ``+outage``, where every
                        link of device 2 then fails for 8,000 cycles, within
                        the write-off bound and 500 cycles of the failure.
                        After a sweep of every other context the count must
                        still be one and every admitted packet must be
                        delivered or counted.
``reset_in_outage``     every link of device 2 fails for 9,852 cycles under     control protocol sections    passes: own ports of
                        the stimulus of ``link_loss_all``, and 1,500 cycles in  3.5 and 3.6; corner case:    the device not reset
                        (300 with ``+reset_at``) device 2, or device 1 with     core reset of a device       carry 48,474 bytes in
                        ``+reset_dev=1``, takes a core reset and is configured  during an outage; isolation  both windows, from
                        again. The device that was not reset must declare its   target                       both states
                        peer lost exactly once and the reset one never. Once
                        the links are back and both hold-offs have passed, the
                        pair must synchronize and resume within the bounds of
                        ``peer_loss_oneway``, the reset device must count no
                        lost packet, every admitted packet must be delivered
                        or counted within the reset allowance, and the own
                        ports of the device that was not reset must deliver
                        within 1 % as in ``link_loss_all``.
``port_block_open``     device 1 sends 64-byte packets at 200 Gb/s through its  requirements, isolation;     passes (seeds 611 to
                        loopback to four own ports, one VOQ port each, in a     interface specification,     615, both states, open
                        turn of ``+split`` packets per port (7, 1, 1, 1), with  section 7.2; pk_ing_rx       ports -0.20 to +0.27
                        the classes 0 to 7 in turn. The pause thresholds are a  document, section 4.2;       %)
                        quarter of the egress buffer, ``+alpha`` sets           design review row A21
                        ``ALPHA``, and every other register is at reset. From
                        3,000 cycles after a first delivery each port's bytes
                        (with 20 bytes of preamble and gap per packet) are
                        counted over ``+window`` cycles (30,000). The first
                        ``+held`` ports of the turn (1) are then held in xoff
                        for good under the same load, ``FREE_PAGES`` is read
                        every 2,000 cycles until four reads lie within 2 % of
                        the buffer while ``ING_DROP_ADMISSION`` rises, and the
                        bytes are counted over a second window. Every open
                        port must carry within 1 % of its bytes before the
                        block and 97 % of its offer before it, nothing may be
                        refused before the block, and no packet sent to an
                        open port in the second window may be refused. The
                        refusals are counted per port from the scoreboard,
                        because the blocked port's refusals also raise
                        ``ING_DROP_ADMISSION``, and every packet not delivered
                        must be counted in ``ING_DROP_ADMISSION`` or
                        ``ING_DROP_NO_DESC``. Seed 613 takes the turn 1, 3, 3,
                        3, seed 614 blocks two of four ports (4, 4, 1, 1) and
                        seed 615 runs at ``ALPHA`` 0.
======================  ======================================================  ===========================  ======================


4.1 Mesh build
--------------

The mesh tests configure both devices as above, with ``MESH_PEER`` group 0
set to the other device before the peers are enabled. Every test ends with
the checks of section 3.2, the per-link counters compared with the words on
the mesh wires instead of the fabric element's figures, and with every link
credit returned on every link that is up. The mesh model checks the id of every
credit frame against the configured ``DEV_ID``, so the reboot tests keep the
links of a device in core reset down until its ``DEV_ID`` is written. The
following table lists the tests of ``dv/tb/mesh.list`` and their status in the
last run of ``make -C dv/tb run-mesh JOBS=2``.

======================  ======================================================  ===========================  ======================
Test                    Stimulus and checks                                     Covers                       Status
======================  ======================================================  ===========================  ======================
``mesh_random``         500 packets from each device of random size to eight    mesh build, design review    passes
                        ports of both devices, so own ports go through the      row O5
                        loopback, 1 % to unmapped ports, egress backpressure
                        and random xoff, skews up to 600 cycles. Every pair
                        of devices, the loopback included, must deliver.
``mesh_link_fail``      one random link of the group fails for 1,000 to 3,000   corner case: a link failing  passes (seeds 5, 7
                        cycles under traffic both ways. A cell must have been   with cells in flight         and 43, both states)
                        on the wire, every pair must deliver while the link
                        is down, and the link must carry cells again within
                        4,000 cycles of its return. One packet on every
                        context then exposes a loss at the tail.
                        ``STATUS_INTERVAL`` is 16, and the drain waits for
                        18,000 quiet cycles, so the walker resends a flow
                        status ON lost with the link within the test.
``mesh_reset_one``      core reset of a random device under traffic both ways,  corner case: a peer device   passes
                        an access in the first cycle after it, then             reset under traffic
                        configuration and Sync again, and every pair must
                        deliver within 8,000 cycles of the restart
``flush_twice``         as in the fabric list (section 4), on seeds 75 and 79   corner case: a VOQ flush     passes
                                                                                while credits are
                                                                                outstanding
``peer_reboot_walk``    as in the fabric list (section 4): a second reset of    as in section 4              passes
                        600 cycles (seeds 271 and 321, and seed 272 at
                        ``PEER_LOSS_TICK`` 1), one of 200 cycles at
                        ``PEER_LOSS_TICK`` 400 without a declaration (273 and
                        323), ``+flush_at`` 0 with the roles swapped (274 and
                        324) and ``+setup_at`` 150 (275 and 325)
``peer_reboot_clear``   as in the fabric list, ``+second_at`` 60 at             as in section 4              passes
                        ``STATUS_INTERVAL`` 1, on seeds 279 and 329
``peer_reboot_both``    as in the fabric list, 300 cycles apart at the reset    as in section 4              passes
                        ``STATUS_INTERVAL`` (seeds 278 and 328) and at
                        ``STATUS_INTERVAL`` 1 (276 and 326), and 1,450 cycles
                        apart with the roles swapped at 1 (277 and 327)
``mesh_remap``          device 1 sends 1,500-byte or 2,028-byte packets to a    interface specification,     passes
                        port a of device 2 through VOQ port v, holding a in     sections 6.3 and 7.1;
                        xoff until v queues packets, until classes 0 and 1      design review row A16
                        have taken eight credits or more. v is then moved to
                        an unused port b of device 2 by the procedure of the
                        interface specification, section 7.1. After the
                        ``VOQ_ATTR`` write every VOQ must read its balance
                        written off into the returned total, its other totals
                        unchanged and its credit count unknown and zero.
                        ``+remap_again`` then moves another VOQ port onto port
                        a, ``SYNC_GUARD`` cycles after the write that released
                        it. Over 60,000 cycles after each move the moved port
                        and device 2 must each get 97 % of their offer of 20
                        Gb/s a port, every packet not queued at the flush must
                        arrive exactly once, the flushed ones must equal
                        ``BUF_PKT_FLUSHED``, and nothing may stay queued.
``mesh_block_share``    two mesh devices: four own ports and 16 ports of the    requirements, isolation;     passes (seeds 361 to
                        peer, one VOQ port each, ALPHA 0, SYNC_GUARD 2,500,     interface specification,     364, both states)
                        other registers at reset. From the Sync, 64-byte        section 7.2; design review
                        packets at 100 Gb/s to the own ports in random classes  row A20
                        for 26,000 cycles; then the peer's 16 ports are held
                        in xoff and 1,500-byte packets at 100 Gb/s go to them;
                        from cycle 66,000 the 64-byte load runs again beside
                        them. The own ports must carry at least 99 % as many
                        packets in cycles 72,000 to 92,000 as in 6,000 to
                        26,000, the first window 97 % of its offer, and every
                        packet not delivered must be one of device 1's
                        refusals.
``mesh_served_block``   the sequence of ``mesh_block_share``, with the peer     requirements, isolation;     passes (seeds 365 to
                        served before its block: its egress is ready in         interface specification,     372, both states)
                        ``+ready`` permille of cycles, or its 16 ports are      section 7.2; design review
                        rate limited to ``+served`` permille of the offer or    rows A20 and A21
                        to one 2 KiB credit every ``+credit_every`` cycles in
                        all, while 1,500-byte packets at ``+rate2`` Gb/s go to
                        it for ``+serve`` cycles. Every peer port is then held
                        in xoff, the offer to it changes to ``+rate_blocked``
                        Gb/s for ``+fill`` cycles, and the own 64-byte load
                        runs again beside it. The own ports must carry at
                        least 99 % as many packets in the window after the
                        block as alone. ``+alpha`` sets ``ALPHA`` (0 by
                        default). Seed 372 is the sequence at the reset
                        ``ALPHA``: 160 Gb/s with one credit every 77 cycles
                        from cycle 26,000, the block at 51,000 with the offer
                        down to 100 Gb/s, the own load again from 61,000 and
                        the window from 67,000 to 87,000.
``port_block_open``     as in the fabric list (section 4), on the mesh build:   requirements, isolation;     passes (seeds 601 to
                        the 7, 1, 1, 1 turn with one port blocked (seeds 601    interface specification,     605, both states, open
                        and 602), the 1, 3, 3, 3 turn (603), two of four ports  section 7.2; pk_ing_rx       ports -0.34 to +0.13
                        blocked (604) and ``ALPHA`` 0 (605), over windows of    document, section 4.2;       %)
                        30,000 cycles                                           design review row A21
======================  ======================================================  ===========================  ======================

4.2 Three-device build
----------------------

The specification requires that with three or more devices the traffic
between the healthy devices keeps its rate within 1 % through one peer's
reset, which two devices cannot show. The ``TB_THREE`` define builds the
same testbench with three reduced fabric devices (ids 1, 2 and 3) on the
fabric-element model, in ``build/tb/three``, and ``make -C dv/tb run-three``
runs ``dv/tb/three.list`` on it, with logs in ``build/tb/three_logs`` and
``/three`` after the test name. The two-device build does not change with
it. Every device is configured, checked and reset as in the two-device
tests, the fabric model and the scoreboard follow all three, and the end
checks of section 3.2 cover every pair.

The following table lists the tests.

======================  ======================================================  ===========================  ======================
Test                    Stimulus and checks                                     Covers                       Status
======================  ======================================================  ===========================  ======================
``peer_reset_rate``     devices 1 and 2 exchange paced traffic at               requirements, isolation      passes at 40 Gb/s
                        ``+peer_rate`` (40 Gb/s by default) each way over two   through a peer reset;        (seeds 51 and 52, both
                        ports, and device 3 sends half that rate to each of     interface specification,     states, changes -0.11
                        them and receives the same from each, in class 2 with   section 6.4                  to +0.61 %) and at 60
                        lengths of 64, 1,500, 300, 700 and 129 bytes in turn.                                Gb/s (seed 53, at most
                                                                                                             0.33 %)
                        Device 3 then takes a core reset and comes back
                        through Sync. The 1-to-2 and 2-to-1 rates are measured
                        at the egress between packet ends, in a window of
                        40,000 cycles before the reset (``+window``), one from
                        the reset to 20,000 cycles after the Sync (``+tail``),
                        which covers the peer-reset pass, and one of 40,000
                        cycles after that. Each must differ from the window
                        before by less than 1 %, the window before must carry
                        at least 97 % of the offered rate, and every packet
                        between 1 and 2 accepted from the window before on
                        must be delivered.
``reach_partial_rate``  the fabric elements of every link but one (random,      requirements, isolation;     passes (seeds 61 to
                        ``+reach_link``) leave device 2 out of their            pk_ftx document, section     63, both states,
                        announcements and have no route to it, and announce     3.3                          -0.44 to +0.23 %);
                        device 3 on all four. Device 1 sends 1,500-byte                                      passes with device 2
                        packets of class 0 or 1 at random to four ports of                                   on every link at 80
                        device 3 at 100 Gb/s (``+rate``), and after a window                                 Gb/s (seed 64, -0.11
                        alone the same load to four ports of device 2 in turn                                and +0.03 %)
                        with them. In each phase device 3's rate from device 1
                        is measured at its egress between packet ends over
                        40,000 cycles (``+window``) after 6,000 (``+settle``),
                        and must not fall by 1 % or more. The window alone
                        must carry 97 % of the offer, device 1's ingress must
                        take every beat, device 3 must be offered the same
                        packet count within one in both windows, device 2 must
                        get 45 to 101 % of the 46.4 Gb/s that one link
                        carries, and every packet to device 3 must arrive.
                        With ``+reach_link=-1`` device 2 is announced on every
                        link and must carry its offer.
``reach_shared_link``   the fabric elements of every link but one (random,      requirements, isolation;     passes (seeds 71 to
                        ``+reach_link``) leave devices 2 and 3 out of their     pk_ftx document, section     73, both states,
                        announcements and routes. Device 1 offers each of them  3.3; pk_ing_sched document,  device 2 33.03 to
                        60 % (``+share``) of the 46.4 Gb/s that the link        section 1                    33.62 % of the link
                        carries for 1,500-byte packets, in classes 0 and 1 at                                against parts of 32.87
                        random, to one port of device 2 and four of device 3                                 to 33.26 %); passes
                        (``+ports2``, ``+ports3``). After 40,000 cycles                                      with both devices on
                        (``+settle``) both rates from device 1 are measured at                               every link (seed 77)
                        the egress over the same 80,000 cycles (``+window``),
                        from the packets that end inside them, as parts of the
                        link. One packet is 0.6 % of device 2's part over the
                        window, a fifth of its tolerance. The scheduler serves
                        destination ports in turn, so device 3, whose ports
                        ask for less than an equal part, must get 97 % of its
                        offer and device 2 97 % of the rest. Together they
                        must get 80 % of the link and no more than it carries,
                        and each must receive packets in every 5,000 cycles
                        (``+slice``). With ``+reach_link=-1`` both are on
                        every link and must get 97 % of their offers.
``reach_stall_link``    the fabric elements announce device 2 on two links      requirements, isolation;     passes (seeds 72, 74
                        (random, ``+reach_link``, ``+other_link``) and device   pk_ftx document, sections    and 75, both states,
                        3 on all four. Device 1 sends 1,500-byte packets of     3.1 and 3.2                  device 3 -0.14 to
                        class 0 or 1 at 100 Gb/s to four ports of device 3                                   +0.26 %, device 2
                        (``+rate``) and at 20 Gb/s to four ports of device 2                                 19.93 to 20.15 of 20
                        (``+rate2``). After a window of 50,000 cycles                                        Gb/s); passes without
                        (``+window``) the fabric element of one of device 2's                                the stall (seed 78)
                        links frees no data buffer for 54,000 cycles
                        (``+stall``), so device 1 has no data credit on it,
                        and a second window runs from 4,000 cycles into the
                        stall (``+open``) to its end, once the loss timeout
                        has settled the packets whose cells were held on the
                        stalled link. Both windows are timed between packet
                        ends, and one packet is 0.7 % of device 2's offer over
                        a window, a quarter of its tolerance. Device 3's rate
                        must change by less than 1 %, the window before must
                        carry 97 % of both offers, device 2 must get 97 % of
                        its offer over its other link, every packet to device
                        3 must arrive, and so must every packet to device 2
                        accepted from 2,000 cycles into the stall on
                        (``+lead``). ``+no_stall`` measures the same windows
                        with no stall.
``reach_plane_drop``    the fabric element of one link (random,                 requirements, isolation;     passes (seeds 91 to
                        ``+drop_link``) leaves device 2 out of its              pk_ftx document, section     93; 95, 97 to 99, 407
                        announcements and routes, and every link announces      3.3                          and 408 with ``+both``
                        device 3. Device 1 sends 1,500-byte packets of class 0                               at 1,500, 3,000,
                        or 1 at random to four ports of device 3 at 100 Gb/s                                 6,000, 9,216 and 64
                        (``+rate``), and after a window alone also 60 Gb/s                                   bytes; both states),
                        (``+rate2``) to four ports of device 2 in the same                                   on every link (seed
                        turn. In each phase the rates are measured at the                                    94) and with the drop
                        egress between packet ends over windows that hold 500                                under load (seed 96)
                        of device 3's packets and last at least 40,000 cycles
                        (``+window``) after 6,000 (``+settle``). Device 3 must
                        stay within 1 % of its rate alone and device 2 within
                        3 % of its offer. The window alone must carry 97 % of
                        the offer, device 1's ingress must take every beat,
                        device 3 must be offered the same packet count within
                        one in both windows, and every packet to devices 2 and
                        3 must arrive. ``+both`` leaves device 3 out on the
                        same link, ``+drop_at`` drops device 2 that many
                        cycles into its load, after which its packets must
                        arrive from 2,000 cycles (``+lead``) on, and
                        ``+drop_link=-1`` keeps both devices on every link.
``reach_retry_cost``    the fabric elements announce device 2 on one link only  requirements, isolation;     passes (seeds 81 to
                        (random, ``+reach_link``) and device 3 on all four.     pk_ing_sched document,       85, both states,
                        Device 1 sends 64-byte packets (``+len``) at 100 Gb/s   section 1; pk_ftx document,  device 3 -0.30 to
                        (``+rate``) to two classes (``+classes``) of 16 ports   section 3.3                  -0.81 %)
                        (``+ports``) of device 3 in turn, 32 VOQs that hold a
                        packet or two each when their credit comes. After a
                        window alone the same paced turn also carries
                        1,500-byte packets (``+len2``) at 100.5 Gb/s
                        (``+rate2``) to all eight classes of the 16 ports of
                        device 2 (``+classes2``), 128 VOQs, and device 3's
                        offer stays exactly the same. In each phase the rates
                        are measured at the egress between packet ends over
                        40,000 cycles (``+window``) after 40,000
                        (``+settle``). Device 3 must stay within 1 % of its
                        rate alone, the window alone must carry 97 % of the
                        offer, device 1's ingress must take every beat, device
                        3's packet counts in the two windows may differ by 20
                        (one plus the 64-byte packets that a 1,500-byte one
                        stands for in the pace), device 2 must get 45 to 101 %
                        of the 46.4 Gb/s that its link carries, and every
                        packet to device 3 must arrive. With
                        ``+reach_link=-1`` device 2 is on every link and must
                        get 97 % of its offer.
``reach_block_all``     as ``reach_retry_cost``, but device 2 is announced on   requirements, isolation;     passes (seeds 101 and
                        every link and the 16 ports of device 2 in use are      pk_ing_rx document, section  102, both states,
                        held in xoff from the start of the loaded phase to the  4.2                          -0.12 to +0.22 %);
                        end. Device 3 must stay within 1 % of its rate alone,                                seeds 103
                        its rate alone must reach 97 % of its offer, device                                  (``+block_first``) and
                        1's ingress must take every beat, every packet to                                    104 (``+block_own``)
                        device 3 must arrive, and the packets not delivered                                  fail, known issues
                        must equal device 1's admission and descriptor
                        refusals. With ``+block_first`` device 2's ports go
                        into xoff after the window alone, and device 1 sends
                        only the 1,500-byte packets to device 2 for 40,000
                        cycles (``+fill``), which must end in admission
                        refusals, before device 3's load starts again. With
                        ``+block_own`` the 16 ports of device 1 are held in
                        xoff as well, and the 1,500-byte packets go to both
                        blocked devices, 256 VOQs. A window is lengthened
                        where needed to hold 400 packets to device 3, so one
                        packet moves the rate by a quarter of the tolerance at
                        most.
``reach_block_later``   as ``reach_block_all +block_first``, with the blocked   requirements, isolation;     passes (seeds 121 to
                        destinations filling the buffer in other ways: device   pk_ing_rx document, section  126, both states,
                        1's own ports blocked after device 2 has filled         4.2; design review row A20   device 3 -0.14 to
                        (``+stagger``), four of device 2's ports left open                                   +0.23 %); seed 129
                        (``+open=4``), reserved minimums of 8 pages on 16 of                                 (``+min=8``
                        device 2's VOQs (``+min=8``), multicast to groups on                                 ``+served=40000``)
                        blocked ports (``+mc=32``), device 2 draining slowly                                 fails, known issues
                        for 40,000 cycles before its block
                        (``+served=40000``), and one blocked port flushed and
                        loaded again (``+flush``). The checks are those of
                        ``reach_block_all``.
``reach_served_block``  device 3 alone as in ``reach_block_all``; then          requirements, isolation;     passes (seeds 105 to
                        1,500-byte packets at 400 Gb/s to all eight classes of  design review rows A20 and   110, both states)
                        device 2's 16 ports, which drain, for 20,000 cycles     A21
                        (``+serve``), so that device 2 is the only busy
                        destination and overloaded; then every port of device
                        2 is held in xoff, the load goes on for 10,000 cycles
                        (``+fill``), and device 3's load runs beside it.
                        ``+alpha`` sets ``ALPHA``, ``+len2`` and ``+rate2``
                        the load to device 2, ``+serve_ready`` the permille
                        of cycles in which the served egress is ready, and
                        ``+block_own`` serves and blocks device 1's own
                        ports through the loopback beside device 2. Device 2
                        must be served some of its load before the block.
                        The checks are those of ``reach_block_all``.
``reach_slow_drain``    device 3 alone as in ``reach_block_all``; then          requirements, isolation;     passes (seeds 119, 120,
                        1,500-byte packets at 100 Gb/s to all eight classes of  pk_ing_rx document, section  127 and 130, both
                        device 2's 16 ports for 80,000 cycles, with device 2's  4.2; design review rows A20  states)
                        egress ready in ``+ready`` permille of cycles (55) and  and A21
                        all but its first ``+open`` ports held in xoff with a
                        pause threshold of zero; then device 3's load runs
                        beside it. Device 2 must be served some of its load
                        but less than half. The checks are those of
                        ``reach_block_all``.
``reach_remap``         device 1 sends 1,500-byte packets at 160 Gb/s to four   interface specification,     passes (seeds 111 to
                        ports each of devices 2 and 3. One port of device 2 is  sections 6.3 and 7.1;        118, both states)
                        held in xoff until its VOQ port holds packets. The VOQ  registers, tables; design
                        port is then moved by the procedure of the interface    review rows A16 and A17
                        specification, section 7.1: traffic to it stops, its
                        eight VOQs are flushed, ``VOQ_STATE`` is read until
                        they are empty with no positive balance and nothing
                        owed, its ``VOQ_ATTR`` entry moves to an unused port
                        of device 3, the new ``MAP`` entry is written and the
                        old one cleared. Between the two writes each VOQ must
                        read its credit count unknown and zero, and at the end
                        each class that carried traffic must hold the count
                        its new destination last sent. ``+remap_port`` moves
                        it to an unused port of device 2 instead.
                        ``+remap_reuse`` first moves VOQ port u away from a
                        port of device 3 that it served, and ``SYNC_GUARD``
                        cycles later moves v onto that port. Over 30,000
                        cycles after the move devices 2 and 3 and the moved
                        port must each get 97 % of their offer with no
                        refusal, every packet must arrive, nothing may stay
                        queued, and the moved port's missing packets must lie
                        between ``BUF_PKT_FLUSHED`` and that count plus the
                        refusals. ``+remap_held`` writes the entry while the
                        VOQ port still holds packets and lets those packets
                        reach either device at most once or be counted.
======================  ======================================================  ===========================  ======================

Windows of 20,000 cycles gave changes of up to 0.96 % on a run that passes with
40,000-cycle windows (seed 51 from random state), so the list uses 40,000. Packets
that devices 1 and 2 accept toward device 3 before its Sync may leave on the old
session's credit and be dropped at device 3 as cells of an unsynchronized source,
which are counted per cell. They join the reset allowance of the drop balance, as
in ``peer_reset_ctx`` (140 to 144 packets in the passing runs).

In ``reach_partial_rate`` the packets take two classes, so the eight VOQs toward
device 3 stay within the dozen or so that the reduced egress buffer lets hold credit
at once and device 3's rate alone is steady from window to window. The figures in
its row were measured by ``make -C dv/tb run-three``.

In ``reach_shared_link`` device 3's ports ask for less than an equal part of the
link, and they get their offer only once their VOQs hold a full turn. After 6,000
cycles of settling device 3 received 95.1 to 98.0 % of its offer in the next 40,000
cycles, and after 40,000 cycles 98.3 to 101.5 %, so the test settles for 40,000
cycles. No packet toward device 3 was refused or lost, and device 1 refused 57 to 68
packets toward device 2 in the window. The parts are in bytes, which holds while the
bursts of both devices are alike. With 700-byte packets to two ports of device 2 and
9,000-byte packets to three of device 3 (seed 79, not listed), device 3 got 99.1 and
99.3 % of its offer and device 2 35.9 and 36.2 % of the link against a part of 38.2
and 38.4 %. A burst may overrun its balance by one packet (pk_voq document, section
1), which favours the longer packets.

``reach_stall_link`` raises the fabric model's wait at a sequence gap
(``stream_gap_wait``, 2,000 cycles otherwise) above the stall, because the cells
held on the stalled link reach the fabric only after it. The figures in both rows
were measured by ``make -C dv/tb run-three``.

In ``reach_plane_drop`` one link carries 46.4 Gb/s of 1,500-byte packets and the
four together 185.5 Gb/s, so device 2's 60 Gb/s needs two of its three links and the
160 Gb/s of both devices fits the fabric. With ``+both`` the two devices take 60 Gb/s
each of the 139.2 Gb/s of their three links. A drop under load can lose cells
toward device 2 that were queued before the change, and the loss timeout counts them,
so that run waits for the settles before its end checks.

In ``reach_retry_cost`` device 3's packets go to 32 VOQs, because the reduced egress
buffer lets only about a dozen VOQs hold credit at once (pk_egr_sched document,
section 3.2) and traffic spread more thinly is limited by that check. Each port's
``PAUSE_THRESHOLD`` is a quarter of the egress buffer, as with four ports, because a
sixteenth is less than one credit's charge and stops the port. The figures in both
rows were measured by ``make -C dv/tb run-three``.

5 Target measurements
=====================

5.1 Method
----------

The targets of the requirements are measured by the tests of
``tb_tests_perf.svh`` on the same two devices and with every check of section
3. A paced source gains its rate in bytes in every cycle and pays the length
of each packet plus 20 bytes of preamble and gap when the packet starts, so it
offers exactly its rate in line terms (400 Gb/s is 83.33 bytes per cycle at
600 MHz). Its budget holds at most one largest packet, so time lost to a low
``o_ing_tready`` is not made up later. Rates are counted the same way at the
ingress and at the egress, between the ends of two packets, so no partial
packet enters a figure and each end of a window is known to one cycle. A rate
meets 400 Gb/s when its bytes fill the window less those two cycles. Sizes are
measured one after another. Between two sizes the sources stop until every
packet sent has arrived or been counted as dropped and none has arrived for 500
cycles, but for one window at most, and no register is written. All-to-all
traffic below 9,216 bytes leaves a backlog in the ingress buffer that takes
longer than that to drain. In the runs of section 5.3 that were taken to their
end, the final drain of the test took 17,000 to 43,000 cycles after the window
at the reduced profile (under 5,000 at 9,216 bytes) and 38,000 cycles at 64
bytes at the full profile, so in the list entries each size after the first
starts behind the backlog of the one before.

The reset ``PAUSE_THRESHOLD`` lets a port hold one credit at a time (pk_egr_sched
document, section 3.2), so each test raises the thresholds of the ports it uses.
A test of one port gives it the whole egress buffer, the throughput test half of
it per port, and the isolation test an equal share per port, while the device
check of the scheduler keeps the sum within the buffer. ``PORT_RATE``,
``PAGE_FACTOR``, ``ALPHA`` and ``PKT_OVERHEAD`` stay at their reset values, which
give every port exactly the line rate and cover every length from 44 bytes. The
fabric skew is drawn up to 300 cycles, half the specification's bound. The
traffic waits until the scheduler has cleared its tables after reset (256 cycles
per device of the build). The plusargs ``+threshold``, ``+shares``,
``+page_factor``, ``+alpha`` and ``+skew`` override these settings for a run by
hand.

The reduced profile has four links, 199.7 Gb/s of fabric before cell overhead,
so traffic between the two devices cannot reach 400 Gb/s there. CI therefore
measures the rates through the loopback of each device (``+to_own``), and
``make perf`` measures them across the fabric with twelve links.

5.2 Tests
---------

The following table lists the tests. Each takes its sizes, windows and rates
from plusargs, and every figure it measures is printed on a line that starts
with ``RATE``. A test that measures a miss prints ``FAIL`` with the first miss
after its end checks.

===================  ===========================================================  ======================
Test                 Stimulus and measurement                                     Target
===================  ===========================================================  ======================
``perf_tput``        both devices send at 400 Gb/s, in turn over four ports of    throughput, 400 Gb/s
                     the other device (``+to_own``: of their own) and at random   in each direction
                     over four classes, for each size of ``+lens`` (0 is a
                     random mix from 64 to 9,216 bytes). Ingress and egress
                     rate of each device over ``+window`` cycles. For 129 to
                     146 bytes the host-bus limit is printed beside the target.
                     With ``+uniform`` the traffic is all-to-all: each device
                     sends in turn over every port and class of the other
                     device (``+to_own``: its own, ``+to_all``: both), class
                     outer and port inner, 256 VOQs a destination, with every
                     register at reset.
``perf_context``     device 1 sends at 400 Gb/s to one port and class, one VOQ    one reorder context
                     and one reorder context, then four single packets on the     at 400 Gb/s
                     idle VOQ, which admission must take
``perf_isolation``   both devices send at ``+rate`` each, in a fixed turn of      isolation, under 1 %
                     five ports of device 2 (``+ports=N``) and of the lengths
                     64, 1,500, 300 and 700. The first port of the turn (the
                     first N with ``+held=N``) is then held in xoff for good,
                     and the rate of every other port is compared with its
                     rate before it, each within 1 %. With ``+classes=N`` each
                     device sends every port in classes 0 to N-1, and with
                     ``+to_all`` to the ports of each device. ``+alpha`` sets
                     ``ALPHA`` on both devices. The held ports' packets are
                     still offered, or with ``+offer_held=0`` go to an
                     unmapped port. The admission refusals and ``FREE_PAGES``
                     of each source are printed for both windows.
``perf_reserved``    a reserved flow of ``+rsv`` Gb/s from device 1 (VOQ          reserved-flow latency
                     minimum 64 pages). Its zero-load latency is the mean over    within 1,200 cycles
                     16 packets of 512 bytes sent one at a time. Device 1 then
                     alternates reserved and best-effort packets at twice that
                     rate, and device 2 sends best effort at ``+rate`` to the
                     same port through its loopback. Every packet of the flow
                     must arrive within the zero-load latency plus 1,200
                     cycles, and the port must carry 400 Gb/s, or it was not
                     overloaded.
``perf_fairness``    classes 0 to 3 with quanta of 2, 4, 8 and 16 KiB, sent by    fairness, within 3 %
                     both devices to one port of device 2, which is eight         of the weighted
                     sources. Device 2 offers 400 Gb/s and device 1 ``+rate``.    max-min share
                     Each source's rate in every window of ``+window`` cycles
                     against its share from ``pkm_maxmin`` in the C model
``port_block_open``  as in the fabric list (section 4) at the full profile, over  isolation, under 1 %
                     windows of 12,000 cycles: device 1 sends 64-byte packets at
                     200 Gb/s to four own ports in a turn of ``+split`` packets
                     per port, the first ``+held`` ports are then held in xoff,
                     and once ``FREE_PAGES`` settles every open port must carry
                     within 1 % of its bytes before, with none of its packets
                     refused in the second window
===================  ===========================================================  ======================

Two devices can offer at most 800 Gb/s to one port, so ``perf_reserved``
loads the port 2:1 (1.4:1 in the reduced profile, where the fabric carries
less), not 4:1. ``perf_fairness`` has eight sources, not sixteen (section 5.4).

5.3 Results
-----------

The following table gives the figures of the reduced profile, measured in
``make test-top`` (entries of ``dv/tb/tests.list`` from zero state) through the
loopback. Rates are at the egress, with the ingress at the offered 400 Gb/s
unless stated.

==============================  ================================  ==========================================
Measurement                     Figure                            State
==============================  ================================  ==========================================
throughput, 64 / 65 bytes       238.6 / 241.0 Gb/s                missed
throughput, 101 / 128 bytes     292.6 / 293.3 Gb/s                missed
throughput, 256 / 257 bytes     357.3 / 290.2 Gb/s                missed
throughput, 1,500 / 9,216       393.5 / 398.0 Gb/s                missed
bytes
throughput, random mix          373.3 Gb/s                        missed
throughput, 129 / 146 bytes     219.0 / 237.4 Gb/s, host-bus      missed, below the bus limit too
                                limit 357.6 / 398.4 Gb/s
one context, 1,500 and 64       399.9 and 196.1 Gb/s, every       missed
bytes                           single packet on the idle VOQ
                                admitted
isolation, 150 Gb/s from each   largest change 0.44 % (0.32 %     met
device to five ports            from random state) over 60,000
                                cycles
isolation, eight classes, 150   other ports change by -0.68 to    missed from random state
Gb/s to five ports (seed 451)   +0.24 % (-1.33 % from random
                                state), 59.6 to 60.7 Gb/s of 60
                                offered before the block
isolation, eight classes, 100   largest change 0.19 % (0.10 %     met
Gb/s to five ports (seed 453)   from random state)
isolation, eight classes, 150   largest change 0.28 % (0.31 %     met
Gb/s to five ports of each      from random state)
device (seed 452)
reserved flow, 80 Gb/s          up to 540 cycles against a        not reached: the port carries 299.7 Gb/s,
                                zero-load mean of 328             so it is not overloaded
fairness, eight sources,        port total about 363 Gb/s,        missed: sources below their demand get
1.4:1                           classes 0 and 1 at 16.0 and 32.1  about 71 to 80 % of their share, while
                                Gb/s                              the ratios follow the weights
==============================  ================================  ==========================================

These figures were measured on the design with the admission fix, the page
memory that reads a beat in its write cycle and the reworked egress buffer, and
before the pipelined credit scheduler. The rate below 1,500 bytes is set by
pk_reo's parser, which takes one step per packet header and one more for each
128-byte slot a packet continues into (about 1.6 steps per 64-byte packet), and
the credit loop then settles at that rate.

Over 30,000-cycle windows the isolation test saw a change of 1.02 % from random
state, where the same run over 60,000 cycles sees 0.65 %. At 60 Gb/s per port a
window of 30,000 cycles holds about 180 credits of the port's sources, so
credit-sized steps in the backlog reach 1 %, and the CI entry uses 60,000
cycles.

The following table gives the figures of the full profile across the fabric,
measured with the entries of ``dv/tb/perf.list`` from zero state on the simulator
that ``make perf`` builds (the random-state runs were not made), on the design
before the admission fix and the probe-count fix. The 101-byte figure comes from
a run of seed 51 with that size alone.

==============================  ================================  ==========================================
Measurement                     Figure                            State
==============================  ================================  ==========================================
throughput, 64 / 65 bytes       239.3 / 238.4 Gb/s                missed
throughput, 101 / 128 bytes     292.1 / 307.7 Gb/s                missed
throughput, 256 / 257 bytes     348.4 / 294.0 Gb/s                missed
throughput, 1,500 / 9,216       384.3 / 386.2 Gb/s                missed
bytes
throughput, random mix          378.8 Gb/s                        missed
throughput, 129 / 146 bytes     215.5 / 237.2 Gb/s, host-bus      missed, below the bus limit too
                                limit 357.6 / 398.4 Gb/s
one context, 1,500 bytes        399.4 Gb/s                        missed by 0.15 %, and the idle VOQ
                                                                  refuses 2 of 4 single packets
isolation, 150 Gb/s from each   largest change 0.39 % over        met
device to five ports            25,000 cycles
isolation, 200 Gb/s from each   others rise from 75.3 to 86.6     missed, because the device delivers
device to five ports            Gb/s (15.0 %)                     about 377 of the 400 Gb/s offered
reserved flow, 200 Gb/s,        up to 2,199 cycles against a      missed, and 658 of 783 packets arrive
2:1 load                        zero-load mean of 439             in the 10,000-cycle window
fairness, eight sources,        port total 385.7 Gb/s, class 3    missed, the other sources 1.9 to 2.7 %
2:1 load                        4.9 % below its share of 100      below their shares
                                Gb/s
==============================  ================================  ==========================================

In the throughput runs of seeds 51 to 53 the fabric model also saw a probe
whose credit count was older than that of a credit the scheduler sent before it
for the same VOQ, which the interface specification, section 6.1, rules out. The
scheduler now sends such a probe after the credit (pk_egr_sched unit test
``probe_order``); the full-profile runs have not been repeated.

The following table gives the all-to-all figures of ``perf_tput`` with
``+uniform`` on the present design, under the conditions and with the commands
that the known issues, section 2, give. Each size was run alone from reset in
zero state, so it starts with empty queues and no credit held, and each entry
gives the lowest and the highest egress of the two devices over two successive
windows from 33,000 cycles after the traffic starts. The windows are 90,000
cycles at the reduced profile (seeds 47 to 49) and 30,000 cycles at the full
profile, which was run across the fabric with seed 62 and through the loopback
with seed 67.

==========================  ======================  ======================  ======================
Size                        Reduced, loopback       Full, across fabric     Full, loopback
==========================  ======================  ======================  ======================
64 bytes                    15.4 to 17.8 Gb/s       238.4 to 238.6 Gb/s     238.4 to 238.5 Gb/s
129 bytes                   28.4 to 32.0 Gb/s       214.6 to 215.0 Gb/s     214.9 to 215.1 Gb/s
146 bytes                   32.5 to 37.3 Gb/s       235.5 to 236.3 Gb/s     237.2 to 237.8 Gb/s
256 bytes                   154.0 to 215.7 Gb/s     369.0 to 370.2 Gb/s     371.6 to 373.3 Gb/s
1,500 bytes                 140.1 to 179.2 Gb/s     383.2 to 420.0 Gb/s     397.7 to 416.4 Gb/s
9,216 bytes                 400.0 Gb/s              398.2 to 401.2 Gb/s     400.0 to 400.1 Gb/s
random mix                  105.5 to 125.3 Gb/s     383.9 to 415.0 Gb/s     396.0 to 409.0 Gb/s
==========================  ======================  ======================  ======================

Every size misses 400 Gb/s in at least one window, at 9,216 bytes by less than
0.1 Gb/s at the reduced profile. Where a window carries more than 400 Gb/s, a
backlog left by the cycles before it drains. The reduced runs of seed 47 with
the second window and the full-profile runs through the loopback at 64 bytes
were taken to their end checks, which pass but for a link cell count in one of
them (known issues, section 2), and the other runs were stopped after their
window. These reduced-profile windows were measured before the overdraft right
and single credits (interface specification, section 6.2), when the egress
device check let about twelve VOQs hold a credit at once; the list entries now
reach 239.5 Gb/s at 64 bytes and 372.1 at 256 through the loopback. Destinations at random and traffic to both devices (``+to_all``) have not
been measured over such windows. The list entries (``tests.list`` seeds 47 to
49, ``perf.list`` seeds 62, 63, 66 and 67) measure their sizes one after
another, over one window of 6,000 or 10,000 cycles each (section 5.1), so their
figures are not sustained rates.

5.4 Reference-model peer devices
--------------------------------

Sixteen sources weighted 1:2:4:8 are four classes of four source devices, so
the fairness target needs two further source devices beside the two RTL
devices. They are not built yet. The plan is that the C model acts as these
devices behind the fabric model, one model device per extra device id, and
attaches to every plane as a device does. The following table gives what a
model device must send and answer, from the interface specification and the
control protocol document.

===========  ==============================================================  =========================
Layer        Behaviour of a model device                                     Source
===========  ==============================================================  =========================
link         a credit frame on each plane that carries its device id, at     interface specification,
             least once per keepalive interval, returning data and control   sections 5.1 and 5.4
             buffers for the cells it took, and cells sent only within the
             credit the plane announces
sync         after the hold-off, a Sync request to each RTL device with the  control protocol,
             retry rule, the epochs of the ack stamped on its data cells     sections 3.1 to 3.4
             and checked on the device's credits, and a request from a
             device answered by the rules of the actions table
flow status  ON while a VOQ holds a packet and its balance is below two      interface specification,
             credits, OFF otherwise, OFF again on a credit that leaves it    section 6.2
             OFF, and ON again every ``STATUS_INTERVAL``
credits      each credit message taken by the count rule, a probe answered   interface specification,
             at once by a settle, an idle balance above one credit returned  sections 6.1 and 6.3
data cells   the packets of each VOQ packed into cells of its reorder        interface specification,
             context with 8-byte packet headers, sequence numbers and        sections 5.2 and 5.3
             packet indexes from zero after the sync, the first offset,
             the burst-end flag and the CRC, sprayed round-robin over the
             planes that reach the destination, and sent only against
             end-to-end credit
===========  ==============================================================  =========================

A model device sends to the RTL devices only, so it need not reassemble cells.
Its packets enter the scoreboard like those of an RTL source, and the cost of
each packet enters the credit invariant of its pair. The ideal shares are
already part of the model: ``pkm_maxmin`` computes the weighted max-min share
of each source from the weights and the rates the sources offer, and
``perf_fairness`` uses it for the eight sources that two devices give.

6 Assumptions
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
10    A cell on its way when the link of its destination goes down, or sent
      before its source has applied the last reachability change of the
      plane (within 2,000 cycles of it), is lost in the fabric. A fabric
      element routes to a device only once the device has announced its id
      on the link since the link came up.
11    The credits of a pair count from the Sync ack that starts its session.
      The specification says that a full sync returns the answerer's credit
      toward the reset device, and that the reset device issues credit only
      after the ack, but not how the returned credit is seen. It is taken as
      returned without a message, so credits and returns before the ack do
      not enter the invariant.
12    The ``VOQ_STATE`` balance word is a signed byte count. A value with bit
      23 set and bits 31 to 24 clear is read as a negative 24-bit count.
13    A loss-timeout drop or egress overflow happens after the packet left
      the source whole, so its cost is consumed. A packet that never reached
      the fabric whole may have been flushed or refused, so it bounds the
      consumed credit from above only.
14    The interface specification states the credit identity exactly once
      every source is idle, but a lost charge of a VOQ whose outstanding
      credit is not above zero is only settled after its next credit
      (pk_egr_sched document, section 3.3). The identity is therefore
      checked exactly only in runs without losses.
15    In the mesh build, one device's core reset takes the links down at the
      peer too, because the link credit counts of both ends restart only
      when a link comes up. The peer's link-down counters and interrupt are
      therefore not compared after such a reset.
====  =========================================================================

7 Mutants
=========

7.1 Table and runs
------------------

The mutant table, ``dv/mutants/mutants.tsv``, holds one-line RTL faults that are
deliberate test bugs. ``dv/mutants/draw`` chose their lines with ``shuf`` from a
fixed random source, half of them in control logic, and took each fault from a
fixed list of operators. ``dv/mutants/run`` applies each row to a copy of the
repository, never to the product, and runs the test the row names. A row whose line
has moved is found by its text when that text occurs once in its file, and runs of
spaces count as one space, so a realigned column does not lose a row. A build
error or a wall-clock time-out never counts as a kill, and the testbench's cycle
watchdog does.

``make mutants`` runs every row and is part of ``make ci``. ``MUTANT_UNITS`` limits
it to the rows of the named units (rtl folder or testbench name), and
``dv/mutants/run --ids`` to the named rows. The script ends with one line of counts:
rows killed or proved equivalent, rows not killed, rows waived and survivors listed
as known issues.

The rows share the job slots of the calling make, or ``MUTANT_JOBS`` slots,
every core by default, when it has none. The rows on the two-device testbench
and the rows with an equivalence proof start first, because each of them builds
the whole testbench or runs a proof of many minutes. A row may take an hour
of wall clock (``MUTANT_TIMEOUT``) before it is stopped as a time-out. A row
whose test exits non-zero with no ``FAIL`` line in its simulation logs is
reported as ``FAIL`` with its exit status, never as a kill.

A survivor needs a new test, or a proof of equivalence by eqy, or one of at most two
waivers, each with its reason in the table. A survivor that still waits for its
test is listed with its reason in ``dv/mutants/known.tsv`` and in the known-issues
list, and it reports XFAIL until a test kills it.

7.2 History of the table
------------------------

The first draw gave rows 1 to 30. Rows 13, 19 and 22 to 25 then left the table
because their lines were gone from the RTL, and a second draw added rows 31 to 36.
Rows 17 and 20 left later for the same reason, and row 12 after them. Rows 17 and
20 had survived their tests when they left. No fault of a row that stayed was ever
rewritten. The test command of a row changes when a better test catches it.

The rows that left came back as extra rows, each with its original fault on the
line that now does the job of its old line. Row 25 did not come back, because the
job of its line, the zero padding of the refill list on an output port of
pk_reo_walk, is gone: the refill list no longer leaves the module. The following
table lists the rows that came back.

=====  ========  ============================================================================
Row    Earlier   Fault on the present line
=====  ========  ============================================================================
37     12        pk_egr_tx's context table clear writes all ones. The open flags it clears
                  were once the reset value of ``open_r``.
38     13        pk_ftx_lb admits a control cell to the loopback only when the far side's
                  control count is at or above its limit.
39     17        pk_ing_rx_pool's extra count resets to all ones instead of the headroom.
40     19        pk_reo_age sets the expired flag where a take or clear should clear it.
41     20        pk_reo_age's expired-context search starts at the highest context. The
                  earlier row set the reset value of the start register to all ones.
42     22        pk_reo_parse adds instead of subtracts the bytes taken from the packet length.
43     23        pk_reo_parse copies header bytes outside the window of the present beat.
44     24        pk_reo_parse steps the run when no data byte is taken.
=====  ========  ============================================================================

Row 36 names ``msg_room_r`` of pk_voq_credit, whose reset line gained a space
when the column was realigned. The text comparison of section 7.1 finds it again.

7.3 Results
-----------

The table has 35 rows, 19 in control logic and 16 in data logic. Every row was
run with its present test on the present tree. The following table gives the test
or proof that disposes of each row.

==========================================================  ========================
Test or proof                                               Rows
==========================================================  ========================
``make -C dv/unit/pk_lib RUNS=cdc_1_2``                     1
``make -C dv/unit/pk_page_mem RUNS=256_1_0``                2, 31
``make -C dv/unit/pk_buf``, random run, reduced profile     4 to 7
``make -C dv/unit/pk_ctl``                                  8, 9, 10, 32
``make -C dv/unit/pk_egr_tx RUNS=flops_1_0``                11, 37
``make -C dv/unit/pk_link``, test ``traffic``               27, 33, 38
``make -C dv/unit/pk_link``, test ``silent_link``           14
two-device testbench, ``dv/mutants/top.list``               15, 16, 34
``make -C dv/unit/pk_reo``, test ``basic`` and the macro    21, 40, 42, 43, 44
build's tests
``make -C dv/unit/pk_reo``, test ``tick``                   35
``make -C dv/unit/pk_reo``, test ``expire_order``           41
``make -C dv/unit/pk_seg``                                  26
``make -C dv/unit/pk_voq run-flops_1_0``                    28, 29, 30
eqy, ``dv/mutants/eqy/mutant-36.eqy``                       36 (equivalent)
eqy, ``dv/mutants/eqy/mutant-39.eqy``                       39 (equivalent)
waived, with the reason in the table                        3, 18
==========================================================  ========================

Rows 8, 9, 14, 28, 30, 35 and 41 survived their earlier tests and are killed by
tests added for them: the pk_ctl bench now answers buffer requests and runs a setup
request just after a core reset, the pk_voq bench reads a VOQ's attributes at their
reset value and checks the first credits of a mapped pair, ``silent_link`` keeps a
link up that announces nothing, ``tick`` checks the loss-timer period and
``expire_order`` the order of expired contexts. Rows 36 and 39 survived every test
and are proved equivalent. Row 36's flag differs from the design only in the first
cycle after a reset, when the table clear holds the one stage that reads it. Row
39's count differs only in the first cycle after a reset, when the free-page
pipeline still holds its reset zeros, so the shared count it lowers is below zero
in both designs and every reader clamps it. Each proof was also run against a
deliberately altered copy with a visible difference, and failed there. The eqy
strategy ``sat`` was seen to pass a flop whose next state differs, so the
partition that holds the changed flop is proved with PDR in both files.

Row 3 and row 18 keep their waivers. Row 3's walk index starts at all ones and
wraps to zero, so the table walk ends one cycle later and clears the same
entries, and the specification bounds readiness by the walk, not to the cycle.
Row 18 changes ``PRDATA`` outside a completed read, where APB4 does not define it.

8 Not yet covered
=================

The mesh build is run with one peer group only (the reduced profile), so the
spray queues of separate peers, three-card traffic (design review row B7) and
the flow-status cap with less link than port rate (row L4) are not run in it.
Multicast is driven from the two RTL devices only, not from reference-model
peers, and its groups reach at most the 32 destination ports in use. The targets
are measured with two devices only (section 5): fairness with eight sources
instead of sixteen, the reserved-flow latency at 2:1 instead of 4:1, and
isolation for one blocked port at a load that two devices can offer. The
reference-model peer devices are not built. The macro-model build runs one test
on one seed. The three-device build (section 4.2) runs one test, so no other
test sees a receiver that takes cells from two remote sources at once, and the
register crossing's own check of the reset spacing lies in the RTL, where the
testbench only keeps the rule and runs resets at its earliest point.

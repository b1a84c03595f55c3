========================
Pukaki-FIC Known Issues
========================

1 Failing tests
===============

A test listed here stays in the suite. It runs in ``make test`` and is reported as
``XFAIL`` with its reason, so it does not stop the run. The same reasons stand in
``dv/tb/tests.list``. The following table lists the top-level tests that fail on the
design as it stands (``make test-top``).

=======================  ==========================================================================
Test                     Reason
=======================  ==========================================================================
``regs``                 A ``VOQ_MIN`` write that the shared pool cannot cover, or that finds every
                         reserved-flow slot used, is not kept and reads back zero. The
                         specification does not yet say what such a write does.
``crc_recovery``         Packets lost to the loss timeout never retire their credit at
                         pk_egr_sched, so the exposure of the ports they were sent to stays above
                         the pause limit and those ports never get credit again.
``link_loss_all``        Credit held by the other device for ports it cannot reach fills the pause
                         limit of those ports, so traffic to the device's own ports stops while it
                         has no link. This breaks the isolation requirement for the B8 case.
=======================  ==========================================================================

2 Features and targets not yet shown
====================================

The following table lists what is built but not yet measured or tested, and what is
not built.

==========================================  ==================================================================
Item                                        State
==========================================  ==================================================================
Throughput target (400 Gb/s, 64 to 9,216    not measured: no full-size throughput test yet. The reduced
bytes)                                      profile has four links, 200 Gb/s of fabric.
129- to 146-byte packets at 400 Gb/s        cannot be met on a 1,024-bit bus, because each packet takes two
                                            beats (architecture plan, section 3). Not measured yet.
Fairness target (1:2:4:8 within 3 %)        the scheduler unit test meets it over 200,000 cycles. Over
                                            30,000-cycle windows one 2 KiB credit is about 5 % of the
                                            lowest-weight source's share, so the window target is at risk.
                                            No top-level fairness test yet.
Reserved-flow latency target                not measured
Isolation target                            not measured
Three-card mesh bandwidth (design review    not measured. Four links per peer carry 199.7 Gb/s against the
B7)                                         216.7 Gb/s needed at 9,216 bytes.
Multicast                                   structures built (group table, member lists, replica count,
                                            reference counts), no test drives multicast traffic
Mesh build                                  lint and elaboration only. The link unit test runs the reduced
                                            mesh build on request (``make -C dv/unit/pk_link mesh``).
Guaranteed-flow setup at the top level      built and model-checked, no top-level test yet
Coverage, formal, mutants in CI, synthesis  not in CI yet. ``make model`` runs the protocol models outside CI.
and layout
Review rows without a test                  see the design review table: O1, O4, O5, L1, L4, R1 (many-source
                                            case), R2 (top-level case), R4, R6 (top-level case)
==========================================  ==================================================================

3 Weaknesses found in design and review
=======================================

The following list gives weaknesses that the designers found by reasoning or in
their own benches and that no test yet shows.

- The Setup message carries the low five bits of the VOQ port as its egress port,
  because the reservation request has no destination port field. A reserved flow whose
  VOQ port differs from its egress port is set up on the wrong port.
- pk_voq takes credits only while its own outgoing message queue has room. A pair of
  saturated devices could in principle stall through pk_ctl and the links.
- After a peer reset, a credit that the restarted peer issued before a VOQ's flush was
  reported is cleared with the old balance, so that credit is lost at the peer's
  scheduler.
- Up to 15 packets already chosen for an egress port still start after its xoff rises.
- pk_egr_sched charges one worst-case packet for every source that holds credit, so the
  reset pause threshold of 32 KiB lets only two sources hold credit on an idle port.
- Egress occupancy is counted in bytes while the buffer is allocated in 256-byte pages,
  so many small packets can overflow the buffer below the byte threshold (counted as
  egress overflow).
- A single reorder context reaches 0.73 beats per cycle (about 450 Gb/s), below the
  one-slot-read-per-cycle bound of the design.
- Synthesis at 600 MHz, slow corner, reduced profile, without wire delay (``make synth``,
  see the timing document): pk_reo fails by 1,201.8 ps (header parse and the context and
  walk loop), pk_egr_sched passes by only 43.7 ps, and pk_fic as a whole was not timed.
  Six units need the flow's memory limit raised because wide flop FIFOs are inferred as
  memories.
- ``pk_realign`` stalls all stages together, so its ready depends combinationally on
  the downstream ready.
- A word crossing ``pk_cdc_req`` can be lost when two source resets come closer than one
  handshake round trip.

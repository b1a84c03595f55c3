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

====  ===================================================  ========  ==================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                 Covered by
====  ===================================================  ========  ==================================================  ===================================================
O1    One read-modify-write pipeline for all VOQ state     serious   pk_voq state split by writer (enqueue totals,       no throughput test at 64 bytes yet, listed in
      takes enqueues, credits and burst reports, over               credit-side totals), backlog and balance as         the known issues
      1.07 operations per cycle at 64-byte packets                  differences of wrapping totals
O2    One VOQ list with a two-cycle pointer read gives     serious   every VOQ list and egress queue kept as two          pk_buf ``rate_one_voq`` (one 64-byte packet per
      300 Mpkt/s                                                    interleaved sub-lists                               cycle from one VOQ), ``rate_bursts``
O3    101-byte packets make one cell each, and a           serious   whole cell per cycle from pk_seg to pk_ftx and from  pk_link ``seg_rate`` (one cell per cycle at 101
      144-byte cell is two beats on a one-beat path                 pk_frx to pk_reo, two-slot cells written in one     and 128 bytes), pk_reo ``throughput``
                                                                    cycle
O4    A multicast group on a port in xoff takes 32         serious   replica count known at admission, per-class          no test yet: multicast traffic is not driven by
      descriptors per page, so descriptors run out and              multicast descriptor limit with a headroom of one   the testbench, listed in the known issues
      unicast stops                                                 largest group
O5    Mesh traffic to ports on the own card has no link    serious   internal loopback from pk_ftx to pk_frx for the     no mesh top-level test yet, listed in the known
                                                                    own device id in both builds                        issues
====  ===================================================  ========  ==================================================  ===================================================

3 Limits, errors and mode changes
=================================

The following table lists the faults found at limits, errors and mode changes.

====  ===================================================  ========  ==================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                 Covered by
====  ===================================================  ========  ==================================================  ===================================================
L1    A lost flow-status OFF keeps a source in the         serious   a credit that reaches a VOQ whose status is OFF     no test yet (dropped control cell), listed in the
      active bitmap for ever                                        resends OFF, and a walker resends ON                known issues
L2    A cell corrupted on the wire never returns its       serious   credit frames carry cumulative sent counts, and the pk_link ``corrupt`` and ``flap``; top-level
      link credit                                                   receiver counts lost cells as freed                 ``crc_recovery`` fails (known issue)
L3    A reset device reuses its epoch, and a late Sync     serious   the answering peer owns and advances both epochs,   ``make model`` (pk_sync); top-level
      retry resets the pair twice                                   and a request within the guard time is a late       ``reset_core_one``
                                                                    retry
L4    A mesh source below the port rate banks credit and   serious   flow status OFF once the balance reaches two        no mesh top-level test yet, listed in the known
      floods the egress buffer after a pause                        credits                                             issues
L5    A lost cell holding several packets loses count of   serious   every cell header carries the packet index of its   pk_reo ``loss``
      the whole packets it held                                     first header, and skipped packets are counted
                                                                    from the index difference
L6    A Release that overtakes its Setup leaves the        minor     every Release leaves a tombstone for the guard      ``make model`` (pk_setup)
      destination holding rate                                      time, and a late Setup is refused
L7    Whole-packet release lets partial packets fill the   minor     superseded by R1: in-order data leaves the reorder  pk_reo ``basic``
      reorder buffer                                                buffer at once
====  ===================================================  ========  ==================================================  ===================================================

4 Budgets
=========

The following table lists the faults found against the budgets.

====  ===================================================  ========  ==================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                 Covered by
====  ===================================================  ========  ==================================================  ===================================================
B1    As O2: 64-byte packets reach 202 Gb/s                serious   as O2                                               as O2
B2    Tables over 4,096 bits on one-port macros halve      serious   the one-read one-write wrapper maps to register-    ``make elab`` (macro mapping), pk_lib RAM tests
      every table's rate                                            file macros, and tables needing more ports are
                                                                    split
B3    As O1: 1.082 operations per packet                   serious   as O1                                               as O1
B4    Releasing one packet per turn reads each shared      serious   a context releases up to 2 KiB per turn and holds   pk_reo ``throughput``
      beat twice                                                    a partly used beat
B5    A walker over 1,024 contexts notices a loss up to    serious   per-context age in flops on a common tick, 128-byte pk_reo ``link_fail``
      1,023 cycles late                                             slots
B6    One scheduler decision per 25 cycles is below the    minor     at least one decision every 16 cycles               pk_egr_sched unit test
      24.6 that a 400 Gb/s port needs
B7    Three-card mesh to two peers needs 216.7 Gb/s per    minor     none, because four links per peer are the           not measured yet, listed in the known issues
      peer and four links carry 199.7 Gb/s                          customer's
B8    Cells for a device that loses every link block the   serious   a spray head cell with no usable link is discarded  pk_link ``no_route``; ``link_loss_all`` fails
      single spray queue                                            and counted
====  ===================================================  ========  ==================================================  ===================================================

5 Second review
===============

The following table lists the cases of the second review.

====  ===================================================  ========  ==================================================  ===================================================
Row   Failing case                                         Severity  Fix                                                 Covered by
====  ===================================================  ========  ==================================================  ===================================================
R1    Interleaved partial 9,216-byte packets from many     serious   in-order bytes move at once into an open page chain pk_reo ``basic`` and ``link_fail``; the directed
      sources fill the reorder buffer, nothing completes,           per context in pk_egr_tx (cut-through), and the     many-source case is not written yet
      and the loss timeout drops intact packets                     packet is queued at its last byte
R2    Credit kept by empty VOQs escapes the pause rule     serious   an idle VOQ returns its whole balance with a credit pk_egr_sched unit test (credit accounting); the
      and overflows the egress buffer                               return message, and pk_egr_sched charges each       directed top-level case is not written yet
                                                                    credit to its port until spent or returned
R3    After a link failure every lost cell costs a full    serious   cells are stamped with their arrival tick, and a    pk_reo ``link_fail`` (fails with the fix removed)
      loss timeout, and the reorder buffer fills                    gap is skipped once a cell held beyond it has
                                                                    waited the timeout
R4    A reserved flow admitted just below its minimum      serious   each reserved flow sets aside its minimum plus 35   not tested yet, listed in the known issues
      runs out of pages in mid-packet                               pages outside the shared pool
R5    A device reachable over few links blocks the         serious   cells for devices that some links do not reach go   pk_link ``side_queue``
      shared spray queue for all others                             to per-link side queues, which also drive those
                                                                    devices' ready bits
R6    A second reset within the sync guard time is taken   serious   after reset a device holds off for twice the guard  ``make model`` (pk_sync); the top-level case is
      for a late retry, and the peer keeps old state                time before its first Sync request                  not written yet
====  ===================================================  ========  ==================================================  ===================================================

The protocol models found further faults, which the control protocol document lists
with their fixes: a source must release every tag it closes, also after Refuse, and
the guard time must exceed twice the largest control-cell delay and the largest
data-cell lifetime.

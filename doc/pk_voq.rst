==============================================
pk_voq: VOQ State, Credits and Flow Status
==============================================

1 Function
==========

pk_voq keeps the state of every VOQ: what was enqueued, what was dequeued, the
credits received, consumed and returned, and the balance. It turns enqueue requests
from pk_ing_rx into packet descriptors for pk_buf, replicating multicast packets over
their group's member list. It takes credits from peer schedulers, sends flow status
and credit returns to them, hands bursts and flushes to pk_buf, and tells pk_ing_sched
which VOQs are eligible.

A VOQ is eligible when it is non-empty and its balance is positive. A credit is
2,048 bytes, and a packet costs its length plus ``cfg.pkt_overhead``. A burst may take
the balance below zero by one packet at most.

2 Ports
=======

The ports are those of the ``u_voq`` instance in ``pk_fic``. The following table lists
them.

==============================  ======  ==================  ==========================================
Port                            Dir     Type                Function
==============================  ======  ==================  ==========================================
``i_cfg``                       in      ``regs_cfg_t``      ``status_interval``, ``rtt_interval``
``i_cmd``                       in      ``regs_cmd_t``      ``flush_valid``, ``flush_voq``
``i_tbl_valid/i_tbl_req``       in      ``tbl_req_t``       table access
``o_tbl_rsp``                   out     ``tbl_rsp_t``       answers ``VOQ_ATTR``, ``MC_GROUP``,
                                                            ``MC_MEMBER``, ``VOQ_STATE``
``i_enq*``                      in      ``enq_req_t``       enqueue requests, valid/ready
``o_desc*``                     out     ``desc_enq_t``      descriptors to pk_buf, valid/ready
``i_burst_req*``                in      ``burst_req_t``     burst requests from pk_ing_sched
``o_burst*``                    out     ``burst_t``         bursts and flushes to pk_buf
``i_rpt*``                      in      ``burst_rpt_t``     burst and flush reports, no ready
``o_elig*``                     out     ``elig_evt_t``      eligibility events, no ready
``i_ctl_msg*``                  in      ``peer_msg_t``      credits from pk_ctl
``o_ctl_msg*``                  out     ``peer_msg_t``      flow status and credit returns
``i_voq_rsv*``                  in      ``voq_rsv_t``       reserved-flow marks
``i_peer_synced``               in      one per device      peer synchronized
``i_peer_reset*``               in      device              a peer has reset
``o_stats``                     out     ``voq_stats_t``     one-cycle event pulses
==============================  ======  ==================  ==========================================

3 State
=======

The state is split by writer so that each read-modify-write pipeline takes at most
one operation per cycle. The enqueue side owns the enqueued totals. The credit side
owns the dequeued totals and the credit totals. Backlog and balance are differences
of wrapping totals, and each side reads a copy of the totals it does not own. The
following table gives the tables, all ``pk_ram_1r1w`` except where stated.

=====================  ===============  ======================================  ================
Table                  Words            Word                                    Written by
=====================  ===============  ======================================  ================
enqueued totals        VOQs x 40        packets 16, bytes 24                    enqueue side
copy for credit side   VOQs x 40        as above                                enqueue side
credit word            VOQs x 139       dequeued packets 16, dequeued bytes 24, credit side
                                        credited 24, consumed 24, returned 24,
                                        balance 24, flushed, idle mark, flush
                                        done toggle
copy for enqueue side  VOQs x 40        dequeued packets, balance               credit side
copy for burst path    VOQs x 25        balance, flush done toggle              credit side
flush issued toggle    VOQs x 1         one bit                                 burst path
VOQ attributes         VOQ ports x 12   three copies, one per reader            table
mapping copy           devices x 32     [15] valid, [9:0] VOQ port              table
                       x 11
group table            groups x 25      base 14, count 11                       table
member list            members x 10     VOQ port                                table
idle queue             min(VOQs, 2048)  VOQ, enqueued count, time stamp         credit side
                       entries          (``pk_fifo_ram``)
reserved marks         reserved flows   VOQ, in flops                           ``i_voq_rsv``
=====================  ===============  ======================================  ================

The credited, consumed and returned totals and the balance satisfy
credited = consumed + returned + balance, modulo 2^24, at every write.

4 Enqueue side
==============

A sequencer takes one request per cycle. A unicast request becomes one enqueue
operation. A multicast request reads its group's member base, then emits one
replica per cycle for entries base to base + count - 1 of the member list, each to
VOQ (member port, class). The replica count is the one pk_ing_rx admitted with,
carried in ``enq.refs``. ``o_enq_ready`` is low while replicas are
emitted, for two cycles per multicast request while the base is read, and whenever
the output FIFOs could not take every operation already in the pipeline.

Each operation passes four stages. E0 reads the enqueued totals, the copy of the
credit-side totals and the VOQ attributes. E2 adds the packet to the totals, using
the writes its read missed from its own last three stages and from the credit side
(section 9). E3 writes the totals and their copy, and then queues the descriptor,
so that pk_buf never dequeues a packet that the totals do not hold yet. The first
replica has ``set_refs`` with ``refs`` = the replica count; a unicast descriptor has
``set_refs`` with ``refs`` = 1.

An enqueue to an empty VOQ sends an eligible event if the balance is positive, and
flow status ON if the balance is below two credits and the peer is synchronized.

5 Credit side
=============

5.1 Operations
--------------

One operation per cycle enters the credit pipeline, in this priority: burst
reports, ``VOQ_STATE`` reads, the status walker, credits, idle checks. An operation
never follows one on the same VOQ in the next cycle, because the pipeline computes
over two stages (C2 and C3) and forwards only finished results (C4 to C6). Reports
wait in an 8-entry queue for that one cycle.

A credit message (type 2) from peer *d* for port *p* and class *c* is translated
through the mapping copy: system port (*d*, *p*) gives the VOQ port, and the VOQ is
(VOQ port, *c*). ``arg`` is the number of credits. A credit for an unmapped system
port is dropped. Other message types are consumed and ignored.

5.2 Rules
---------

Every operation is decided on the state after it, with *empty* meaning no backlog
after the operation. The following table gives what each operation does.

==============  ==================================================================
Operation       Effect
==============  ==================================================================
burst report    dequeued totals += packets and bytes, consumed += cost; if empty,
                return all but one credit; event with ``burst_done``, eligible when
                non-empty with a positive balance; flow status sent when it changes
flush report    dequeued totals += packets and bytes, cost ignored; return the whole
                positive balance; flow status sent (ON only if packets arrived after
                the flush and the balance is below two credits); event without
                ``burst_done``; mark the VOQ flushed if empty. In a peer reset pass
                a negative balance is cleared too and added to the credited total
credit          credited += 2,048 x ``arg``; if empty, return all of it when flushed,
                otherwise all but one credit; OFF resent whenever the status after
                the credit is OFF; eligible event when a non-empty VOQ's balance
                turns positive
walker          ON resent when non-empty and below two credits; an empty VOQ with a
                positive balance is marked, and returns it all at the next visit if
                still marked
idle check      returns the whole positive balance if the VOQ is still empty and its
                enqueued count equals the one recorded when it emptied
state read      no change; answers the word of section 10
==============  ==================================================================

Flow status is ON while the VOQ is non-empty and its balance is below two credits,
and OFF otherwise. A burst report compares the status before and after and sends
the new one when they differ; an enqueue to an empty VOQ sends ON (section 4).

5.3 Returning credit
--------------------

An empty VOQ keeps at most one credit and returns the rest at once, in one
``MSG_CREDIT_RET`` whose ``arg`` is the bytes returned. A VOQ left empty with a positive
balance enters the idle queue with its enqueued count and a time stamp. When
``cfg.rtt_interval`` cycles have passed, an idle check returns the whole balance if no
packet has been enqueued since. So an idle VOQ returns every byte of credit within
``rtt_interval`` cycles plus the queue delay, and a destination can account every
credit it issued as consumed, returned or held by a VOQ with traffic. This settles
the review case of 128 idle VOQs each keeping 1,964 bytes: after ``rtt_interval``
(2,048 cycles at reset) each returns its 1,964 bytes. If the idle queue is full, the
walker returns the balance within two walker rounds instead.

A return needs a free entry in the credit-side message queue and a synchronized
peer. Without them the credit stays, and the VOQ is checked again later (the idle
check queues the VOQ again). Flow status is skipped the same way; a lost ON is sent
again by the walker and a lost OFF by the next credit.

5.4 Walker
----------

The walker visits one VOQ every ``cfg.status_interval`` cycles (every cycle when the
register is zero), in VOQ order. A visit may wait while reports and state reads take
the issue slot. One round takes ``BUILD.voqs`` x ``status_interval`` cycles, 524,288 at
the reset value of 64 in the full profile.

6 Eligibility events
====================

Events from the credit side go to ``o_elig`` ahead of events from the enqueue side,
because the credit side cannot wait. An event says the VOQ's state at its decision:
an eligible event for a VOQ that is already eligible or in a burst can occur and
changes nothing. Every burst report gives exactly one event with ``burst_done``.
Events carry the destination device and the reserved mark of the VOQ.

7 Bursts and flushes
====================

A burst request reads the balance, the flush toggles and the attributes, and hands
pk_buf a burst with the balance. The balance is given as zero when a flush of the
VOQ is still on its way through pk_buf (its issued toggle differs from its done
toggle), when the peer is not synchronized, or when the balance is not positive, so
pk_buf then takes no packet and only reports. This keeps a burst queued behind a
flush from spending credit that the flush report returns.

A flush (``i_cmd.flush_valid``) is sent as a burst with ``flush`` set, after every burst
already handed over. Its report returns the balance and sends the flow status
(section 5.2). Register flushes queue four deep and are served before burst
requests.

8 Peers
=======

No flow status and no credit return is offered to a peer whose ``i_peer_synced`` bit
is low. A message already offered when the bit falls is still delivered. Bursts to
an unsynchronized device get a zero balance. A VOQ that turned ON while its peer was
not synchronized is announced by the walker once the peer is.

``i_peer_reset_valid`` adds the device to a walk set and starts a pass over all VOQs,
shared evenly with burst requests. Every VOQ whose destination device is in the set
is flushed. While a pass runs or any flush is outstanding, a credit return toward a
device in the set is silent: the balance is cleared and counted in the returned
total, and no message is sent, because the peer has restarted its scheduler. A
negative balance is cleared as well, because the restarted peer has written off the
debt of the packet that overdrew it. Kept, it would absorb the first credits of the
new session, which the peer counts as held by the VOQ. A credit that the restarted
peer issues before a VOQ's flush is reported is cleared with the old balance.

No flow status is sent toward a device in the set while the pass runs, because an
ON would draw credit from the restarted peer that the pass would then clear
without a message. The walker announces a non-empty VOQ once the pass has ended.

The enqueue side takes no new enqueue or replica into its pipeline while the walk
set is not empty, so ``o_enq_ready`` falls once one request is held. A packet
accepted after the peer reset therefore reaches its VOQ only after the flush, and
sends ON only when the old balance is gone. The stall lasts one pass, at most two
cycles per VOQ (2,048 cycles in the reduced profile, 16,384 in the full profile)
plus the last flush.

9 Operations that meet
======================

The two sides decide in a fixed order. Each side forwards its own writes that its
read missed. The enqueue side sees every credit-side decision made before its own
decision cycle, from the credit copy and the credit pipeline's last three stages.
The credit side sees every enqueue decided before its own decision cycle, from the
enqueue copy and the enqueue pipeline's last four stages. When both decide on the
same VOQ in the same cycle, the enqueue counts as first: the credit side computes
its outcome both as seen and as non-empty, and takes the second in its write stage.
Consequently:

- An enqueue and a report that empties the VOQ, in one cycle: the VOQ ends
  non-empty, and the report's event says eligible if the balance is positive.
- An enqueue and a credit that turns the balance positive, in one cycle: the credit
  side sends the eligible event.
- Two operations on one VOQ on the credit side are at least two cycles apart.
- A burst request and a flush of one VOQ: whichever reaches the burst path first is
  first to pk_buf.

10 Table words
==============

The following table gives the table words of this unit.

===============  =============  ==================================================
Table            Address        Word
===============  =============  ==================================================
``VOQ_ATTR``     VOQ port       [6:0] destination device, [12:8] destination port
``MC_GROUP``     group          [13:0] member list base, [26:16] member count
``MC_MEMBER``    entry          [9:0] VOQ port; member addresses wrap at the table
``VOQ_STATE``    [12:0] VOQ,    read only; [15:13] selects the word below
                 [15:13] word
``MAP``          system port    written together with pk_ing_rx, which answers
===============  =============  ==================================================

The following table gives the ``VOQ_STATE`` words. Totals wrap at 2^24.

=====  ======================================================================
Word   Content
=====  ======================================================================
0      backlog bytes
1      [15:0] backlog packets, [30] idle mark, [31] flushed and empty
2      balance in bytes, signed
3      credited total
4      consumed total
5      returned total
=====  ======================================================================

A state read is a credit-side operation and answers after five to eight cycles.
Other reads answer within five cycles, writes the cycle after.

11 Reset and table clear
========================

After ``i_rst_n`` rises the unit writes zero into every table, one address per cycle,
for as many cycles as its largest table or pk_ing_rx's (16,384 full, 1,024
reduced). All ready outputs stay low meanwhile, and a table access is held and
performed when the clear ends.

12 Statistics and assertions
============================

``credit_in`` pulses for each credit message taken, ``credit_returned`` for each
``MSG_CREDIT_RET`` sent, ``status_on_sent`` and ``status_off_sent`` for each flow status
sent.

The unit asserts at every credit-side write that credited equals consumed plus
returned plus balance, that the balance is never below minus one maximum packet
cost (9,216 + 255 bytes), that a VOQ that returns credit keeps at most one credit,
that the backlog never goes negative, and that no queue overflows and no stalled
output changes.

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
the balance to zero or below by one packet at most, and only when the latest credit
the VOQ took carried the overdraft right (interface specification, section 6.2).
Without the right a packet goes only when it costs less than the balance.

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

Every output comes straight from a flop. The enqueue and burst request inputs each
pass a one-entry skid (``pk_skid``), so their readies are flops too. A request taken
while the stage behind the skid cannot take it waits in the skid, and the input is
held until it leaves, so the skids change no rate.

3 State
=======

The state is split by writer so that each read-modify-write pipeline takes at most
one operation per cycle. The enqueue side owns the enqueued totals. The credit side
owns the dequeued totals and the credit totals. Backlog and balance are differences
of wrapping totals, and each side reads a copy of the totals it does not own. The
following table gives the tables, all ``pk_ram_1r1w`` except where stated.

=====================  ===============  ===========================================  ================
Table                  Words            Word                                         Written by
=====================  ===============  ===========================================  ================
enqueued totals        VOQs x 40        packets 16, bytes 24                         enqueue side
copy for credit side   VOQs x 46        as above, generation of the last enqueue     enqueue side
credit word            VOQs x 191       dequeued packets 16, dequeued bytes 24,      credit side
                                        credited 24, consumed 24, returned 24,
                                        balance 24, owed 24, credit count 12,
                                        count unknown, move count 3, generation 6,
                                        flushed, idle mark, credit taken,
                                        overdraft right, flush reports 5
copy for enqueue side  VOQs x 46        dequeued packets, balance, generation        credit side
copy for burst path    VOQs x 39        balance, flush reports, generation, move     credit side
                                        count, overdraft right
flushes issued         VOQs x 5         flushes handed to pk_buf                     burst path
VOQ attributes         VOQ ports x 12   three copies, one per reader                 table
mapping copy           devices x 32     [15] valid, [9:0] VOQ port                   table
                       x 11
group table            groups x 25      base 14, count 11                            table
member list            members x 10     VOQ port                                     table
idle queue             min(VOQs, 2048)  VOQ, enqueued count, time stamp              credit side
                       entries          (``pk_fifo_ram``)
resend queue           min(VOQs, 2048)  VOQ, wait snapshot 40, time stamp            both sides
                       entries          (``pk_fifo_ram``), behind a four-entry
                                        queue for the enqueue side
owed bitmap, 2 banks   VOQs / 64 x 64   one bit per VOQ, summary flop per word       one side each
reserved marks         reserved flows   VOQ, in flops                                ``i_voq_rsv``
peer generations       devices x 6      in flops                                     ``i_peer_reset``
=====================  ===============  ===========================================  ================

The credited, consumed and returned totals and the balance satisfy
credited = consumed + returned + balance, modulo 2^24, at every write. The owed
field holds credit-return bytes that are already counted as returned but whose
message has not left yet (section 5.3).

4 Enqueue side
==============

A sequencer takes one request per cycle. A unicast request becomes one enqueue
operation. A multicast request emits one replica per cycle for entries base to
base + count - 1 of the member list, each to VOQ (member port, class). The base
(``enq.base``) and the replica count (``enq.refs``) come from one read of
pk_ing_rx's group copy at the packet's first beat, so a packet taken around an
``MC_GROUP`` write goes to every member of one list. pk_voq's group table only
answers table reads. The sequencer takes no request while replicas are emitted,
and whenever the descriptor or event FIFO could not take every operation already
in the pipeline. A request that arrives then waits in the input skid, and ``o_enq_ready``
is low until the sequencer takes it.

Each operation passes four stages. E0 reads the enqueued totals, the copy of the
credit-side totals and the VOQ attributes. E2 adds the packet to the totals, using
the writes its read missed from its own last three stages and from the credit side
(section 9). E3 writes the totals and their copy, and then queues the descriptor,
so that pk_buf never dequeues a packet that the totals do not hold yet. The first
replica has ``set_refs`` with ``refs`` = the replica count; a unicast descriptor has
``set_refs`` with ``refs`` = 1.

An enqueue to an empty VOQ sends an eligible event if the balance is positive, and
flow status ON if the balance is at or below zero and the peer is synchronized. A
VOQ with a positive balance asks for nothing here, because its burst either takes
the packet or stops at it and asks then (section 5.2). The ON says that one credit
covers the lack when the packet's length plus 256, less the balance, is below 2,048
bytes. A balance of an older generation (section 8) counts as zero here. The ON goes to a
four-entry queue, and when that queue is full the VOQ's owed bit is set instead
(section 5.3), so flow status never holds an enqueue. An ON at a balance at or below
zero in a word of the current generation also starts a wait for credit (section 5.5).

5 Credit side
=============

5.1 Operations
--------------

One operation per cycle enters the credit pipeline. Credits go first, then the
renewals of a ``VOQ_ATTR`` write (section 5.6), then the peer-reset pass when it is
due (section 8). Burst reports and the other sources
(``VOQ_STATE`` reads, the status walker, owed messages, idle checks, resend checks,
in that order)
take turns when both wait. An operation never follows one on the same VOQ in the
next cycle, because the pipeline computes over two stages (C2 and C3) and forwards
only finished results (C4 to C6).

``o_ctl_msg_ready`` is high in every cycle from the one after the table clear ends
until the next reset, so a credit is taken in the cycle it arrives, whatever the state of the outgoing message
path. A credit message (type 2) from peer *d* for port *p* and class *c* is
translated through the mapping copy in three cycles: system port (*d*, *p*) gives
the VOQ port, and the VOQ is (VOQ port, *c*). The count field ({``reserved_tc``,
``tag``}) is the count of credits the destination has issued to the VOQ, and the
argument is zero for a probe (interface specification, section 6.3). A credit keeps
its pair (*d*, *p*) with it. A credit for an unmapped system port is queued with an
unmapped flag on the index of VOQ port 0 in its class, and only gets its answer
(section 5.6). Other message types are consumed and ignored. Translated credits wait
in a four-entry queue, and a credit for the VOQ and pair at its tail merges into
that entry, which keeps the count that is further on (by the modulo step rule), is
a probe if either was, and keeps the count before its first message (that count
for a probe, one less for a credit). A credit taken after a reset of its device, or
of another pair than the tail entry's, replaces the tail entry, because their counts
do not compare. Neighbouring mapped entries therefore never share a VOQ, the
same-VOQ rule holds the head back for one cycle at most, and the queue never fills
(asserted). Unmapped entries merge only with each other and are exempt from the
same-VOQ rule, because they write no word.

Reports have no ready. Every burst and flush handed to pk_buf yields exactly one
report, so the burst path starts a burst or flush only while the reports
outstanding plus those in its own four stages stay below 16, the depth of the
report queue. That depth covers the burst round trip (four burst stages, the
four-entry burst queue, pk_buf's acceptance, dequeue and report stages, and the
report queue itself), so the bound holds back bursts only while credits take
every issue slot.

5.2 Rules
---------

Every operation is decided on the state after it, with *empty* meaning no backlog
after the operation. The following table gives what each operation does.

==============  ==================================================================
Operation       Effect
==============  ==================================================================
burst report    dequeued totals += packets and bytes, consumed += cost; if empty,
                return all but one credit; event with ``burst_done``, eligible when
                non-empty with a positive balance; flow status sent when it
                changes, and ON whenever the VOQ is left non-empty at a balance at
                or below zero; a report that says the burst stopped at a head its
                balance does not cover (``unfit``) compares the head's cost with
                the balance after the report: when the VOQ holds no right and the
                cost is not below that balance, it returns the whole balance,
                sends ON and is not eligible, otherwise it is eligible
flush report    dequeued totals += packets and bytes, cost ignored; return the whole
                positive balance; flow status sent (ON only if packets arrived after
                the flush and the balance is below two credits); event without
                ``burst_done``; mark the VOQ flushed if empty
credit          only of the pair that the VOQ port names (section 5.6);
                g = count - K modulo 4,096, or with the count unknown the count
                less the count before the first merged message, and K := count;
                when 1 <= g <= 2,047, credited and balance += 2,048 x g, and
                the overdraft right becomes the message's; if empty, return all
                of it when flushed, otherwise all but one credit; OFF resent
                whenever the status after the credit is OFF; ON sent when the
                credit came without the right and the VOQ still lacks credit
                below two credits; eligible event when a non-empty VOQ's balance
                turns positive; a
                probe also sends a settle of K and the balance when the message
                queue has room and the balance fits 20 bits
unnamed credit  no word written; OFF to the credit's own pair, and for a probe a
                settle of its count and balance zero, when the queue has room
move            renewal of section 5.6; a negative balance and the owed bytes
                returned to the old pair; the flow status as it stands owed
                when the VOQ holds packets
walker          ON resent when non-empty and below two credits; an empty VOQ with a
                positive balance is marked, and returns it all at the next visit if
                still marked
resend check    ON resent when the VOQ still waits and its wait is current (section
                5.5); no other change
idle check      returns the whole positive balance if the VOQ is still empty and its
                enqueued count equals the one recorded when it emptied
owed message    sends the flow status as it stands (ON when non-empty and below
                two credits, OFF otherwise) and every owed return byte
pass            no change beyond the renewal of section 8
state read      no change; answers the word of section 10
==============  ==================================================================

C2 adds a credit to the balance and the credited total in the same three-operand
sums that take a report's cost. The credit's term is 2,048 times the arriving count
less 2,048 times K, where K is taken as K - 4,096 when the arriving count is below
it, so the term is 2,048 x g also when the count has wrapped. For a report C2 also
forms the balance after the report less the cost of the head that stopped the
burst, a three-operand sum beside the balance, so C3 compares only its sign.

Returns and flow status are decided only toward a synchronized peer. Before any of
these rules, an operation that finds the VOQ's generation older than its device's
renews the word (section 8).

Flow status is ON while the VOQ is non-empty and its balance is below two credits,
and OFF otherwise. A burst report compares the status before and after and sends
the new one when they differ, and sends ON whenever it leaves the VOQ non-empty at
a balance at or below zero, because the scheduler may have cleared its bit after a
credit without the right or taken an OFF that a credit sent while the VOQ was
empty. An enqueue to an empty VOQ at a balance at or below zero sends ON (section
4). Every ON of the credit side carries in its argument
whether one credit covers the lack: the backlog bytes plus 256 per packet, less
the balance after the operation, below 2,048 bytes. The sum is formed in C4 from
registers, beside the message queue's push. A VOQ lacks credit when that sum is
zero or more. An ON of an operation that met an enqueue of its VOQ says that one
credit does not do.

Every operation except a state read also writes the credit-taken bit as (non-empty
after the operation) and (the bit before, zero in a word of an older generation, or
a credit taken now), and starts a wait for credit (section 5.5) when the VOQ waits
after it and either did not wait before it or changed its dequeued count, its
credit count or its generation.

5.3 Returning credit
--------------------

An empty VOQ keeps at most one credit and returns the rest at once, in one
``MSG_CREDIT_RET`` whose ``arg`` is the bytes returned, sign-extended to 32 bits.
Only a move operation returns a negative amount (section 5.6). A VOQ left empty with a positive
balance enters the idle queue with its enqueued count and a time stamp. When
``cfg.rtt_interval`` cycles have passed (none at the reset value of zero), an idle
check returns the whole balance if no
packet has been enqueued since. So an idle VOQ returns every byte of credit within
``rtt_interval`` cycles plus the queue delay, and a destination can account every
credit it issued as consumed, returned or held by a VOQ with traffic. This settles
the review case of 128 idle VOQs each keeping 1,964 bytes: after ``rtt_interval``
(at once at reset) each returns its 1,964 bytes. If the idle queue is full, the
walker returns the balance within two walker rounds instead.

A return is decided whenever the rules call for it and the peer is synchronized.
The decision never waits for the message path. At C4 the operation's message
(flow status, return or both, with every byte owed before) enters the eight-entry
credit-side message queue if it has room. Otherwise the return bytes are added to
the owed field of the word, they count as returned at once, and the VOQ's bit is
set in the credit side's bank of the owed bitmap. An ON from the enqueue side that
finds its queue full sets the VOQ's bit in the enqueue side's bank.

The owed bitmap holds one bit per VOQ in two banks, one for each side, because each
side can set a bit in every cycle. Each bank is a RAM of 64-bit words (``VOQs / 64``
words, on a register-file macro at every size) with one summary flop per word. Its
pipeline does one read-modify-write per cycle in four stages (read, wait, modify,
write) and forwards the three writes ahead of it: a set ORs its bit in, and a scan
step takes the lowest set bit of a word out into the bank's candidate register.
Sets never wait. A scan starts when no set arrives, no scan is in flight and the
candidate is free. It picks the next word whose summary bit is set after the last
word served, so one bank finds a VOQ every fourth cycle at most. A summary flop
follows every write of its word.

The two candidates move in turn into an output register, which the issue stage
reads, so no path runs from the issue decision into a bank. The issue stage takes
the VOQ only while the message queue has room for the five operations between C0 and
C4. The owed-message operation then sends the current flow status with all owed
bytes in one entry, and sets the bit again if the queue has filled meanwhile. A VOQ
that is set again while it is a candidate, or set in both banks, is offered twice,
and the second operation sends its flow status again with nothing owed. Any later
message of the VOQ also carries its owed bytes. A flow status and a return that
leave late therefore describe the VOQ as it is when they leave, and no byte of a
return is lost or sent twice.

The output register sends the parts of a credit-side entry in the order return,
flow status, settle, one per cycle, ahead of the enqueue side's ON messages. A
settle is never owed: it enters the queue with its operation's other parts or not
at all.

5.4 Walker
----------

The walker visits one VOQ every ``cfg.status_interval`` cycles (every cycle when the
register is zero), in VOQ order. A visit may wait while reports and state reads take
the issue slot. One round takes ``BUILD.voqs`` x ``status_interval`` cycles, 524,288 at
the reset value of 64 in the full profile.

5.5 Resending ON
----------------

A VOQ waits for credit while it holds packets, its balance is at or below zero, its
peer is synchronized and its word is of the current generation. The resend interval
I is the larger of ``cfg.rtt_interval`` and half ``cfg.sync_guard``, taken from a flop
(4,096 cycles at reset), and the rule is that of the interface specification,
section 6.2. A wait that lasts I sends ON again, and one that lasts 2 x I sends it
once more.

A wait is an entry of the resend queue with its VOQ, a time stamp and a snapshot:
the generation of the device, the dequeued-packet count, the credit count K, a type
bit and a resent bit. The credit side pushes an entry from C4 when an operation
starts a wait (section 5.2), with the state after the operation. The enqueue side
pushes one at E3 for an ON at or below zero balance, with its own view of the
generation and the dequeued count. It does not know K, so its entry has the
enqueue type and relies on the credit-taken bit, which is zero whenever the credit
side last saw the VOQ empty. Enqueue-side entries wait in a four-entry queue of flops
and move into the resend queue in cycles without a credit-side push. An entry that
finds its queue full is dropped, and the status walker covers the VOQ.

When the head entry is I old it stays due until it is taken, and it is issued as a
walker operation that carries the snapshot in its ``amount`` and ``snap`` fields,
which walker visits leave unused. The operation is current when the device's
generation equals the snapshot's, the word is not of an older generation, the
dequeued count is unchanged, and K is unchanged (credit type) or the credit-taken
bit is clear (enqueue type). A current operation of a VOQ that still waits sends ON
through the credit-side message queue, owed when the queue has no room, and pushes
its entry back with the resent bit set, unless the bit was already set. It does no
walker marking. Any other check operation changes nothing but a renewal.

A credit-side wait starts only when the snapshot changes or the VOQ begins to wait,
and an enqueue-side wait only after an enqueue that finds the VOQ empty, which needs
a dequeue since any earlier wait. A credit taken sets the credit-taken bit. So at
most one entry of a VOQ is current, and resends are never doubled. When an enqueue
and a credit of one VOQ decide in the same cycle, the enqueue counts first (section
9): it starts an enqueue-type wait, and the credit, if it takes credit, sets the bit
and starts its own wait when the VOQ still waits.

The resend check has the lowest priority of the credit-side sources, so under load
it waits behind credits, reports and the other sources. Superseded entries stay
queued until checked, so the queue holds the waits started within the last I
cycles, about one per credit taken, so 164 at 400 Gb/s (a credit every 25 cycles)
and the reset interval. A wait costs one check operation, or two when it resends.
A VOQ that waits longer than 2 x I for every credit, which fan-in to a port can cause,
sends at most two extra ON messages per credit taken, 0.081 messages per cycle at
400 Gb/s (one control cell in 62 cycles). A wait of the old session sends nothing
after a peer reset, because its generation no longer matches. A check that finds the
word stale only renews it, the renewal starts the new session's wait, and a resend
already queued is dropped at the output with the other messages of the old session
(section 8).

5.6 Moving a VOQ port
---------------------

A ``VOQ_ATTR`` write holds the burst path from the cycle it arrives: no burst,
register flush or peer-reset flush starts. The write itself is performed two cycles
after the first three burst stages, which read the attributes, are empty, so every
burst reads either the old attributes and the old word or the new attributes and
the renewed word. In those two cycles the burst path's attribute copy is read at
the written entry, and the old pair it gives is kept for the renewals. The write
then starts eight move operations, one per class of the VOQ port, which take the
issue slots after credits. Each carries the old pair in its packet field and
renews the word as a peer reset does (section 8), and in addition marks the count
unknown, advances the word's 3-bit move count and sets the credit-taken bit when
the VOQ holds packets, so that no wait started before it is current any more. It
asks for no flush. The write is answered, and the burst path released, when the
eighth has passed C4, so a ``VOQ_STATE`` read after the answer shows the renewed
words. Operations of the VOQ port that decide between the write and the answer never
ask for a peer-reset flush, because their words look stale only through the new
device. A write of the pair that the entry already holds starts no move operation
and is answered, and the burst path released, in the cycle after it is performed.
Renewing then would make the count unknown while credits of the same pair are still
on their way, and the VOQ would take them as new credit against an outstanding count
that its destination has already lowered.

From the write's arrival to its answer the issue stage takes no operation of the
VOQ port other than credits and the move operations, and the report queue, the
walker, the owed bitmap, the idle queue, the resend queue and the peer-reset pass
wait while their next VOQ belongs to it. Otherwise an operation between the write
and the renewal of its VOQ would meet the new attributes with the old pair's word:
it could return credit to the new pair or write off the balance as stale.

A move operation returns the VOQ's negative balance, plus the owed bytes, to the
old pair in one ``MSG_CREDIT_RET``, so that the old destination no longer counts the
debt as outstanding. It sends it only toward a synchronized peer and only when the
word's generation is that peer's current one, and nothing when the sum is zero. A
positive balance is written off without a message, because a burst of the VOQ may
still be on the way and spend it. The return is never owed, because owed bytes leave
with the pair named when they are sent. The move operation therefore issues only
while the message queue holds at most one entry: the six operations that can push
ahead of it, the one in C4 when the room flag was sampled included, then leave it
room. The operation's own message slot carries the return, so the flow status of a
VOQ that holds packets is set owed and leaves with the next owed-message
operation.

A credit operation carries its pair, and C2 compares it with the attributes read at
C0. Only a credit whose pair the VOQ port names is taken. Any other writes no word,
sends no event and starts no wait. Its C4 pushes a flow status OFF for its own pair
and, for a probe, a settle of the probe's count and balance zero, only with room in
the message queue and only toward a synchronized peer in the session the credit was
taken in. Nothing of it is ever owed. The output register sends the OFF before the
settle.

A word whose count is unknown takes the first credit operation of its pair as the
count. The operation's count before its first message was set when it entered the
credit queue, and C1 subtracts it from the arrived count, so C2 adds the step in a
two-operand sum beside the three-operand ones. A single credit gives one credit, a
single probe none. A peer reset of the named device renews the word with count
zero and known.

Bursts and flushes carry the word's move count in their tag (section 7). A report
whose move count differs from the word's belongs to a burst handed out before a
``VOQ_ATTR`` write. It is an old report (section 8): its packets are dequeued, its
cost is added to the consumed and the credited total, and the balance is left as
it is. The count wraps after eight writes, so a report of a burst that waits in
pk_buf over eight or more writes of its entry is taken as current.

6 Eligibility events
====================

Events from the credit side go to ``o_elig`` ahead of events from the enqueue side,
because the credit side cannot wait. An event says the VOQ's state at its decision:
an eligible event for a VOQ that is already eligible or in a burst can occur and
changes nothing. Every burst report gives exactly one event with ``burst_done``.
Events carry the destination device and the reserved mark of the VOQ.

7 Bursts and flushes
====================

A burst request reads the balance, the flush counts and the attributes, and hands
pk_buf a burst with the balance. The balance is given as zero when a flush of the
VOQ is still on its way through pk_buf (the count of flushes handed over differs
from the count of flush reports taken), when the VOQ's generation is older than its
device's, when the peer is not synchronized, or when the balance is not positive,
so pk_buf then takes no packet and only reports. This keeps a burst queued behind
a flush from spending credit that the flush report returns, and keeps credit of a
session that the peer has restarted from being spent. Both counts are kept modulo
32, which exceeds the 16 reports that can be outstanding plus the flush reports in
the credit stages, so several flushes of one VOQ can be on the way at once. Each
burst and flush handed over is tagged, in a 16-entry queue, with its device's
generation at that time and the word's move count (section 5.6), and its report
takes the tag. The low three bits of the
same generation go to pk_buf in ``burst.gen``. pk_buf and pk_seg keep their own count of each
device's resets, so a burst that a reset overtakes pops nothing after the reset
and its packets that have not left pk_seg are discarded (pk_buf document,
section 5.2).

A flush (``i_cmd.flush_valid``) is sent as a burst with ``flush`` set, after every burst
already handed over. Its report returns the balance and sends the flow status
(section 5.2). Register flushes queue four deep and are served before peer-reset
flushes (section 8), which are served before burst requests.

8 Peers
=======

No flow status and no credit return is offered to a peer whose ``i_peer_synced`` bit
is low. A message already offered when the bit falls is still delivered. Bursts to
an unsynchronized device get a zero balance. A VOQ that turned ON while its peer was
not synchronized is announced by the walker once the peer is.

Each device has a 6-bit generation in flops, cleared at reset and advanced by every
``i_peer_reset_valid`` for it. Every VOQ word holds the generation it was last
written in. Nothing stalls at a peer reset: enqueues, bursts and credits to every
device continue, and each VOQ of the reset device is brought into the new session
by the first credit-side operation that touches it.

- Renewal. An operation that finds the word's generation older than the device's
  first writes off the balance of the old session into the returned total (a
  negative balance lowers it), without a message, clears the credit count, the
  owed bytes, the flushed flag and the idle mark, and stamps the new generation.
  It then applies its own rule and sends the flow status as it stands, because
  the restarted peer knows nothing of the VOQ. A credit that the restarted peer
  issued is therefore always added to a renewed balance and is never cleared with
  the old one.
- Old reports. A burst report whose tag is older than the device's generation
  belongs to the old session. Its packets and bytes are dequeued as usual, its
  cost is added to the consumed and to the credited total, and the balance is left
  as it is.
- Old messages. A message queued in the old session, a credit-side entry or an ON
  of the enqueue side, is dropped at the output instead of being offered to the
  restarted peer. Each keeps the generation of its decision. A message already in
  the output register has been offered and is sent.
- Old credits. A credit message keeps its device's generation, three bits, from
  the cycle in which it is taken. One that reaches C2 after a reset of its device
  counts as a repeated credit: it adds nothing, K is kept (zero after the renewal),
  and a probe gets no settle. This relies on pk_ctl, which hands over no credit of
  the new session before the cycle after the pulse and none of the old session
  after the cycle of the pulse.
- Bursts and enqueues. A burst of a VOQ whose word is of an older generation takes
  no packet, and an enqueue treats that balance as zero, so it may send ON and
  sends no eligible event.

``i_peer_reset_valid`` also starts a pass of the credit pipeline over all VOQs, one
operation per VOQ that does nothing but the renewal, so every VOQ of the device is
renewed within one pass. A second reset of any device restarts the pass. The pass
takes an issue slot that no other source wants, and one slot in eight cycles
after credits otherwise, so reports and the bursts behind them lose at most one
slot in eight during a pass, and only while every slot is in use. A pass lasts
between one and eight cycles per VOQ (1,024 to 8,192 cycles in the reduced
profile, 8,192 to 65,536 in the full profile).

The renewal also decides the fate of the packets queued for the reset peer. If the
VOQ holds packets and none of them was enqueued after the reset (the enqueue side
stamps the generation into its totals), the credit side asks the burst path for a
flush of the VOQ. These flushes wait in an eight-entry queue, behind register
flushes and ahead of burst requests, and are register flushes in every other
respect (section 5.2). A pass operation is issued only while that queue has room
for the five credit-side stages. When another operation renews a VOQ and finds the
queue without room, no flush is asked for. A VOQ that has taken an enqueue of the
new session before its renewal is not flushed either. In both cases its older
packets are sent in the new session against new credit. A packet enqueued after
the reset is therefore discarded only when its VOQ held older packets, had taken no
enqueue since the reset, and the flush was asked for but had not yet reached
pk_buf's dequeue engine.

A generation aliases only when one device resets 64 times while one of its VOQs
sees no credit-side operation. Every operation of a pass is such an operation, and
a restarted pass reaches every VOQ within one pass length. Two resets of one device
come closer than the guard time only as a sync followed by a loss declaration,
after which the device holds off for twice the guard time. So 64 resets take at
least 31 guard times, longer than the longest pass for any ``SYNC_GUARD`` above 300
cycles in the reduced profile and 2,200 cycles in the full profile. Eight resets
can come within one pass (three hold-offs, 5,427 cycles at a ``SYNC_GUARD`` of 800),
so the words need more bits than bursts do. Bursts carry only the low three bits,
which pk_buf and pk_seg compare while a burst and its packets are on the way.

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
1      [15:0] backlog packets, [29] credit count unknown, [30] idle mark,
       [31] flushed and empty
2      balance in bytes, signed
3      credited total
4      consumed total
5      returned total
6      owed return bytes
7      credit count K, zero while unknown
=====  ======================================================================

A state read is a credit-side operation and answers after six to nine cycles.
Other reads answer within six cycles, writes two cycles after. A ``VOQ_ATTR`` write
answers after its eight move operations have passed C4 (section 5.6). Each of them
waits until the credit-side message queue holds at most one entry, so the answer
comes later while pk_ctl takes messages slowly. The answers of the
three sides are merged into one output register, which adds the last cycle.
Every latency here counts from the cycle after the one in which pk_voq samples
the request.

11 Reset and table clear
========================

After ``i_rst_n`` rises the unit writes zero into every table, one address per cycle,
for as many cycles as its largest table or pk_ing_rx's (16,384 full, 1,024
reduced). ``o_ctl_msg_ready`` stays low meanwhile. Each input skid may take one
enqueue or burst request during the clear, which waits there until the clear ends,
and its ready stays low until then. A table access is held and performed when the
clear ends.

12 Statistics and assertions
============================

``credit_in`` pulses for each credit message taken, ``credit_returned`` for each
``MSG_CREDIT_RET`` sent, ``status_on_sent`` and ``status_off_sent`` for each flow status
sent.

The unit asserts at every credit-side write that credited equals consumed plus
returned plus balance, that a credit taken before the last reset of its device
changes neither the credited total nor the count, that a word whose count is
unknown holds balance and count zero, that a credit of an unnamed pair writes no
word and sends only OFF and a settle, that a move operation asks for no flush, that
its return is never owed and at most one maximum packet cost below zero, that only
credits and move operations of a VOQ port issue during its ``VOQ_ATTR`` write, that
the balance is never below minus one maximum packet
cost (9,216 + 255 bytes), that an unfit stop leaves no balance and asks for credit,
that a report that leaves a VOQ with packets at a balance at or below zero sends ON,
that a VOQ that returns credit keeps at most one credit,
and that the backlog never goes negative. For the resends it asserts that the
credit-taken bit is set only in the word of a VOQ that holds packets, that waits
start and resends leave only for a VOQ that waits toward a synchronized peer and
never both from one operation, that a resend check is issued only when due, and that
the enqueue side's wait queue empties into the resend queue in order. It also asserts that a return message
carries bytes, that the credit queue and the report queue never overflow, that the
reports outstanding never exceed the report queue, that no VOQ has more than 20
flushes on the way, that each owed bank runs one scan at a time, takes no set
during the table clear and never overwrites its candidate, that no table
request arrives during a ``VOQ_ATTR`` write, that the burst path starts nothing
while it holds, and that no stalled
output changes.

13 Storage
==========

Every per-VOQ and per-port table sits behind ``pk_ram_1r1w``, which maps an array
over 4,096 bits to the register-file macros and a smaller one to flops. The three
attribute copies are placed on macros at every size (``FORCE_MACROS``), because in
flops each costs 1,536 flops and their read multiplexer in the reduced profile. The
following table gives each array, the size that sets its depth and where it is
placed in the reduced (1,024 VOQs) and full (8,192 VOQs) profiles.

=========================  ==========  ============================================  ==============
Array                      Words x     Depth set by                                  Reduced / full
                           bits
=========================  ==========  ============================================  ==============
enqueued totals            VOQs x 40   one word per VOQ                              macro / macro
copy for credit side       VOQs x 46   one word per VOQ                              macro / macro
credit word                VOQs x 191  one word per VOQ                              macro / macro
copy for enqueue side      VOQs x 46   one word per VOQ                              macro / macro
copy for burst path        VOQs x 39   one word per VOQ                              macro / macro
flushes issued             VOQs x 5    one count per VOQ                             macro / macro
VOQ attributes (3 copies)  ports x 12  one word per VOQ port                         macro / macro
mapping copy               512 x 11    one word per system port                      macro / macro
group table                groups x    one word per group                            macro / macro
                           25
member list                members x   one word per member entry                     macro / macro
                           10
idle queue                 1,024 x 42  one entry per VOQ, at most 2,048              macro / macro
resend queue               1,024 x 66  one entry per VOQ, at most 2,048              macro / macro
enqueue-side wait queue    4 x 50      an entry that finds it full is dropped        flops / flops
owed bitmap, 2 banks       VOQs/64 x   one bit per VOQ, 64 to a word; one set per    macro / macro
                           64 each     side and cycle
owed summary, 2 banks      VOQs/64 x   scanned for work, read all at once            flops / flops
                           1
credit queue               4 x 51      merged tail: one entry held back one cycle,   flops / flops
                                       one arriving, two in the mapping stages
report and tag queues      16 x 93     burst round trip: four burst stages, four     flops / flops
                                       queued bursts, pk_buf's four pending bursts,
                                       its active burst and three report stages
credit-side messages       8 x 81      five credit stages between an owed send and   flops / flops
                                       its push, plus three entries of drain slack
credit-side events         4 x 23      popped every cycle ahead of the enqueue side  flops / flops
descriptor and event       16 each     six enqueue stages in flight plus pk_buf's    flops / flops
queues (enqueue side)                  descriptor stall
enqueue-side status queue  4 x 77      an ON that finds it full is owed instead      flops / flops
burst queue                4 x 50      four burst stages between the room check      flops / flops
                                       and the push
register and peer-reset    4, 8        register writes far apart; five credit        flops / flops
flush queues                           stages that can ask, plus three
=========================  ==========  ============================================  ==============

Only the owed summaries grow with the VOQ count in flops: one flop per 64 VOQs and
bank, 32 in the reduced profile and 256 in the full profile. The owed bits were
held in 8,192 flops in the full profile, each set or cleared by three indexed
writes, which made up most of the unit's logic and kept its full-profile synthesis
from finishing.

14 Synthesis
============

The following table gives the figures of ``make synth UNIT=pk_voq PROFILE=reduced``
with the present constraints (timing document, section 2), and of ``PROFILE=full``
with the earlier constraints of the timing document, section 4.2. The full profile
has not been synthesized since the banks moved their writes to a fourth stage, nor
with the resend queue. Neither profile has been synthesized with the VOQ port move
of section 5.6.

==========================  ==============  ==============================
Figure                      Reduced         Full
==========================  ==============  ==============================
Cells                       54,230          111,853
Macros                      107             746 ``fakeregfile_128x64``
Flops                       9,235           9,913
Setup slack, netlist        -179.1 ps       -9,026.1 ps
Setup slack, repaired       +92.8 ps        +218.5 ps
Failing endpoints           0               0
==========================  ==============  ==============================

The reduced profile meets 600 MHz and misses the 200 ps target. Its worst path
runs from the word that C2 forwards into the three-operand balance sum of
C3 (14 levels). The issue stage of the credit pipeline picks one of eight sources in
one cycle, the resend check among them, each checked against the VOQ of the previous
operation. C4 selects the return and the owed bytes for the credit word's write
data, which drives 64 macros per column in the full profile (22 levels and +218.5
ps full). Every output port comes straight from a flop (section 2).

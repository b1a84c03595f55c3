=============================
pk_egr_sched Credit Scheduler
=============================

1 Function
==========

pk_egr_sched issues the 2,048-byte credits that let peer VOQs send toward the 32
egress ports of this device. Each port has a shaper at ``cfg.port_rate``. When a port
may take a credit, the receiver is chosen in three levels: a reserved token-bucket
flow of the port that has a full credit of tokens, otherwise DWRR over the 8 classes
with active sources, and within the class round-robin over the active-source bitmap
after the class's pointer. Flow-status messages from the sources set and clear the
bitmap bits. A credit leaves as a ``MSG_CREDIT`` message to pk_ctl with ``peer`` the
source device, the port and class, the VOQ's credit count (section 3.3) and the
overdraft right in the ``on`` bit (section 3.1).

Every credit is charged to its port, in buffer bytes, until it is spent, returned or
settled, and a port takes a credit only while its buffer occupancy plus that charge
stays within its pause threshold and the whole buffer (section 3.2). Credit is spent
when pk_egr_tx reports the packet's arrival, returned by ``MSG_CREDIT_RET`` messages
from idle VOQs, and settled when a source's ``MSG_CREDIT_SETTLE`` proves that a packet
or a return was lost.

2 Ports
=======

The following table lists the ports.

==========================  ===  =========================  =========================================
Port                        Dir  Type                       Use
==========================  ===  =========================  =========================================
``i_cfg``                   in   ``regs_cfg_t``             ``port_rate``, ``pause_threshold``,
                                                            ``quantum``, ``pkt_overhead``,
                                                            ``page_factor``, ``settle_wait``
``i_port_occupancy``        in   32 x ``OCC_W``             buffer bytes per port (256 x pages held)
``i_reo_free_slots``        in   ``[SLOT_W:0]``             free reorder slots, from pk_reo
``i_arrival_valid``         in   pulse                      a packet reached the egress buffer
``i_arrival``               in   ``egr_arrival_t``          port, class, source device, length
``i_ctl_msg_valid/ready``   in   handshake                  messages from pk_ctl, one per cycle
``i_ctl_msg``               in   ``peer_msg_t``             flow status, credit returns, settles
``o_credit_valid/ready``    out  handshake                  credit messages to pk_ctl
``o_credit``                out  ``peer_msg_t``             ``MSG_CREDIT``, credits and probes
``i_rsv_valid``             in   pulse                      reservation setup or release
``i_rsv``                   in   ``rsv_req_t``              flow, port and class, source, rate
``o_rsv_rsp_valid``         out  pulse                      answer, two cycles after the request
``o_rsv_rsp``               out  ``rsv_rsp_t``              flow and ``granted``
``i_peer_reset_valid``      in   pulse                      a peer device has reset
``i_peer_reset_dev``        in   device id                  the device
``o_stats``                 out  ``egr_sched_stats_t``      credits issued, returns, settles
==========================  ===  =========================  =========================================

An arrival must be reported no earlier than the cycle in which ``i_port_occupancy``
first includes the packet. pk_egr_tx meets this by reporting in exactly that cycle.
Messages enter a two-entry queue, so ``o_ctl_msg_ready`` comes from a flop, and
each takes the reset generation of its device as it enters (section 7). Messages
of other types are consumed and ignored, as are messages and arrivals that name a
device at or above ``BUILD.devices``. While ``i_rst_n`` is low,
``o_ctl_msg_ready`` and ``o_credit_valid`` are low. ``o_credit_valid`` is also low
in the cycle of a peer-reset pulse that names the device of the waiting message
(section 7).

After reset the unit clears its VOQ tables, one entry per cycle, and issues no credit
until it is done: 256 x ``BUILD.devices`` cycles, 4,096 in the reduced and 32,768 in
the full profile. Flow-status messages and reservations are taken meanwhile.

3 Credit accounting
===================

3.1 Outstanding credit and charge
---------------------------------

A source VOQ sends while its balance is positive. Its last packet may take the
balance to zero or below by up to one packet, but only when the latest credit it
took carried the overdraft right. Otherwise every packet costs less than the balance
it is sent from (interface specification, section 6.2). For each source VOQ *v*
(port, class, source device) the unit keeps the outstanding credit

  O(v) = issued(v) - consumed(v) - returned(v) - settled(v),

where consumed counts the cost (length plus ``pkt_overhead``) of each reported
arrival, and an overdraft flag P(v). A credit issued with the right and a credit
return with a negative argument set P(v), and every other operation of the VOQ that
finds O(v) at or below zero, or leaves it there, clears it. While O(v) > 0 the
source can still cause packets of total cost below O(v) to arrive and, only while
P(v) is set, then one packet of any size. The last packet takes at most 36 pages,
9,216 bytes. An earlier packet of length *L* takes 256 x ceil(*L* / 256) bytes, at
most K times its cost if the page factor K = 2^a + 2^b (``PAGE_FACTOR``) satisfies

  256 x ceil(L / 256) <= K x (L + pkt_overhead)

for every packet length *L* the port can receive. The charge of *v* is therefore

  F(v) = ceil(K x O(v)) + 9,216         when O(v) > 0 and P(v) is set,
  F(v) = max(ceil(K x O(v)), 2,048)     when O(v) > 0 and P(v) is clear,
  F(v) = 0                              when O(v) <= 0,

and the charge of a port, S(p), is the sum of F over its VOQs. The floor of one
credit bounds the number of VOQs that hold a charge by the buffer (section 4.3). At
the reset factor 4 and overhead 20 the rule holds from 44 bytes. Packets of 1,500 bytes and more need
only 1.17. A port that can receive shorter packets needs a larger factor, and every
credit then costs more headroom (section 3.2).

Packets of one VOQ arrive in the order sent. While any of them is in flight, O(v) is
at least the balance the source had before its last packet, which was positive. So
O(v) <= 0 means that nothing is in flight and nothing more will be sent until new
credit arrives. The right in force at the source is that of the latest credit it
took, which was issued while P(v) was set if it carried the right, and P(v) stays
set while O(v) > 0. A packet that overdraws is therefore always charged with the
last-packet term until it lands.

A credit carries the right unless it is a shared credit to a source whose latest
ON said that one credit covers its lack (section 4.4). A reserved credit always
carries it, and a probe never does, so a source that takes lost credits through a
probe sends only packets that fit its balance.

A credit return lowers O(v) by its argument, which is two's complement. A negative
argument comes only from a ``VOQ_ATTR`` write at the source, which writes off the
VOQ's debt of at most one packet and returns it (interface specification, section
7.1). It raises O(v) by the debt, so that O(v) again counts only the credit on its
way to the source, which the source no longer takes. It also sets P(v), so that
this credit is charged with the last-packet term as long as O(v) > 0.

3.2 Pause rule and bound
------------------------

A credit adds at most Q = K x 2,048 + 9,216 to S(p), 17,408 bytes at the reset
factor, whether or not it carries the right. A credit without the right to a VOQ
that holds nothing adds max(K x 2,048, 2,048), 8,192 bytes at the reset factor. A
decision for port *p* starts only when

  occupancy(p) + S(p) + Q <= ``pause_threshold[p]``

and, over the whole device,

  sum of occupancy + sum of S + Q per decision in flight + 2 x Q <= egress buffer bytes.

Both checks count whole pages and round the occupancy and the charge up, so they are
stricter than written by at most three pages per port. The device check keeps a second
charge because its registered inputs may not yet include the decision started just
before. An arrival moves bytes from S(p) to the occupancy: a packet that leaves
O(v) > 0 lowers S(p) by K x cost, no less than its pages, and the packet that takes
O(v) to zero or below lowers it by K x O(v) + 9,216, no less than its pages. Apart
from a negative credit return, neither sum grows between decisions, so a port never
holds more buffer bytes than its pause threshold and the buffer never holds more
than its size. A negative return raises a charge only for credit that no packet will
spend (section 3.1), so it can pause a port until a probe retires that credit, but
it never lets more bytes arrive. The bound does not depend
on the round-trip time, on xoff, or on how long a source keeps an idle balance.

A threshold must cover K times the port's rate times the credit round trip, plus
9,216 for each source expected to hold credit with the right at once, plus Q and
three pages. A threshold below Q plus three pages stops the port. pk_voq returns an
idle balance after ``cfg.rtt_interval`` cycles, at once at the reset value of zero,
and the charge of that source then falls to zero.

The reset threshold is 262,144 bytes, the whole egress buffer of the reduced profile
and a quarter of the full one. With one source holding credit at the reset factor 4
it leaves (262,144 - 17,408 - 9,216 - 768) / 4 = 58,688 bytes of credit in flight,
which is the reset port rate of 83.3 bytes per cycle (400 Gb/s) for a credit round
trip of up to 704 cycles, at every packet size. In the reduced profile the device
check binds first: 852 pages less one decision's Q and one source's 9,216 bytes
leave 47,872 bytes, line rate up to a round trip of 574 cycles. Each further source
that holds credit with the right at once takes 9,216 bytes of that room, 2,304 bytes
of credit in flight. A VOQ that holds one credit with the right is charged 17,408
bytes at the reset factor, and one without it 8,192 bytes, so the reduced buffer
lets about 24 VOQs hold a credit each at once when their ON said that one credit
does. Sources of sporadic packets ask for single credits, and sources with a backlog
for credits with the right, which they use as before. The test ``line_rate``
(section 8) measures the port at the reset values and a round trip of 500 cycles,
and finds it at its line rate.

The reset values favour the rate of one port over isolation in the reduced profile.
A port held in xoff there can fill the buffer up to the device check, and the other
ports then share one decision's charge until it drains. In the full profile a held
port takes at most a quarter of the buffer, and the others keep line rate up to a
round trip of about 2,100 cycles.

3.3 Credit counts, probes and settles
-------------------------------------

The unit counts, per VOQ, the credits it has issued modulo 4,096 (N), and each credit
message carries the count after it. A source takes a credit message as the
difference between its count and its own, modulo 4,096, so a lost credit message is
taken with the next one. The interface specification, section 6.1, gives the message
rules.

Every VOQ with O(v) > 0 is probed once per probe round of ``settle_wait`` cycles: a
credit message that adds no credit and carries N. The source answers with a settle
holding its own count C and its balance B. The unit applies the settle
``settle_wait`` cycles after taking it. By then everything the source sent before
the settle has arrived or is lost, so what can still arrive from the source, or is
still held by it, is at most

  E = B + 2,048 x ((N - C) mod 4,096),

where N is the count when the settle is applied. If E < O(v), O(v) becomes E and the
difference is counted as settled. A settle never raises O(v), and it never retires
credit that the source holds or that is on its way to it, so it keeps the pause rule
sound. A settle whose count is ahead of N by more than 2,047 is dropped as stale.

A negative credit return drops every settle of its source device that the unit
took before the return and has not yet applied, by the fence that a peer reset sets
(section 7). Such a settle states a balance that the return has since written off,
so applying it would take the return back and leave the debt.

If the source sent nothing and took no credit between its settle and its
application, E is exactly what it holds and every lost charge of the VOQ is retired.
If it did, the charge stays too high by what it sent, never too low, and a later
probe retires the rest. A loss that leaves O(v) at or below zero charges nothing,
and is settled after the VOQ's next credit.

3.4 Retirement bound
--------------------

Once a source VOQ neither takes credit nor sends a packet or a return (it is idle, or
it waits for credit with a balance at or below zero), every charge of that VOQ left
by a lost cell or control message is retired within

  2 x ``settle_wait`` + C + 2 x (largest control-cell delay) + 4 x settle-queue depth

cycles, where C is one circulation of the holder queue (section 4.3), at most 1,024
cycles in the reduced and 4,096 in the full profile. A lost probe or settle adds one
``settle_wait``. A port that is paused only by lost charges issues no credit, its
sources go quiet within ``rtt_interval``, and the port resumes within the bound. At
reset values in the reduced profile this is about 18,400 cycles plus two control-cell
delays.

3.5 Invariant
-------------

For the whole unit, issued = consumed + returned + settled + written off +
outstanding, where outstanding is the sum of O over all VOQs and written off counts
what a peer reset discarded. The assertion ``a_credit_invariant`` checks it in every
cycle from wrapping 32-bit totals kept for checks only. The following table gives
the totals, which a testbench can read.

==================================  ============================================
Signal in ``u_account``             Content
==================================  ============================================
``issued_bytes_r``                  2,048 per credit committed
``consumed_bytes_r``                cost of every arrival of a known device
``returned_bytes_r``                bytes of every return, signed
``settled_bytes_r``                 bytes retired by settles
``written_off_r``                   outstanding discarded by peer resets
``outstanding_r``                   sum of O over all VOQs
``negative_held_r``                 operations that found a negative charge
``cancelled_issues_r``              credit decisions cancelled
``probes_r``                        probes sent
==================================  ============================================

``o_stats`` reports a credit issued, a return taken, a settle that retired credit, a
settle dropped (queue full, stale count, reset of its device, a negative return of
its device, or ``settle_wait`` zero), and the bytes a settle retired, for the
counters of the register block.

4 Microarchitecture
===================

4.1 Decisions
-------------

A decision starts at most every other cycle, for a port that has at least a credit
of shaper tokens, demand (an active class or a ready reserved flow), room under the
pause rule and no decision in flight. The eligibility, the global check and the
reorder check are registered, and starting only every other cycle keeps them
current. The port rule is checked for one port per cycle, in two stages, and kept
as a room flag per port. Between two decisions of a port its occupancy plus charge
never grows, so the flag stays true until the port's next decision, which clears
it. A released port is checked first, in the cycle after its commit reaches the
charge. Otherwise the check goes to the next port after the last one checked that
has no room and is not busy, so a paused port is checked again within as many cycles
as there are paused ports, 32 at most. A negative credit return can raise a port's
charge while its flag stays true, but only by credit that no packet will spend
(section 3.2). A check is written only for a port that was
not busy in either stage. The occupancy inputs come from flops of pk_egr_tx and are
summed over three stages for the device check. The check compares the port's
occupancy plus its charge plus Q, rounded up, and two pages, all in whole pages,
with its threshold, which it reads from the configuration. A lower ``pause_threshold`` takes
effect at the port's next check after its next decision. ``page_factor`` may change
only while no credit is outstanding, because the charges recorded per VOQ were
scaled with it. The occupancy reaches the check in the cycle it is reported, so an
occupancy increase reaches every check before the arrival that caused it lowers S.
The port is picked round-robin. The following table gives the stages.

=======  ======================================================================
Stage    Work
=======  ======================================================================
D0       port choice, the port is marked busy and the charge is reserved
D1       deficits of the port read
D2       active classes, ready reserved flows, next active class after the
         class pointer (flops)
D3       deficits at the pointer and at the next class, refund, quantum less
         a credit, reserved flow search
D4       quantum added in two sums, class picked, deficits and pointer
         written back
D5       bitmap and round-robin pointer of (port, class) read
D7       bitmap word with the updates of the two cycles before it
D8       first active source at or after the pointer, operation issued
         in the decision's slot
D16      commit: credit queued, tokens and round-robin pointer updated
D17      port and its reserved charge released, charge updated
D18      room check of the port, first stage
D19      room flag written
=======  ======================================================================

A port's next decision can start in D21, so one port takes a credit every 21 cycles,
468 Gb/s, and eight ports take one every 2.6 cycles (section 8).

DWRR serves the class at the pointer while its deficit covers a credit. Otherwise
the pointer moves to the next active class, which gains its quantum, and is served
if that covers a credit. A class without active sources has its deficit cleared.
With quanta of at least 2,048 bytes every decision yields a credit. The credit is
taken from the deficit in D4. A decision fails when no class or source is found,
when the source is under a peer reset, when the holder queue is full or when its
accounting operation is cancelled (section 6). A failed decision takes no shaper
tokens. When its class was picked in D4, the port keeps a refund flag with the class,
and the port's next decision adds the credit back to that deficit in D3 before it
picks, so a failure costs the class nothing. D4 forms the deficit of the next class
plus its quantum, and the same plus its quantum less a credit, at once. The sign of
the second picks the class and chooses the deficit written back, so no compare or
subtraction follows the add.

4.2 Accounting pipelines
------------------------

The per-VOQ state is split by writer, so that every arrival and every other
operation is taken in the cycle it comes. The arrival table holds, per VOQ, the
cost that arrived (A) and the charge the arrivals took from the port (P), and a
copy of it is written with it. The operation table holds, per VOQ, the credit
issued less returns, settles and write-offs (I), the charge base (G) and the count
N. So O = I - A, and the charge the VOQ still holds in S(p) is G - P.

An arrival passes five stages, A0 to A4, and takes one packet per cycle. It reads
the arrival table in A2 and writes both copies in A4, adding the cost and the
charge it takes: its pages, at most K times its cost. The ports' charges fall by
that amount one cycle later. The writes of the two cycles before A4 are forwarded.

Every other operation (credit, return, settle, sweep, reset write-off) passes eight
stages in one pipeline that takes one operation per cycle. The following table gives
them.

=======  ======================================================================
Stage    Work
=======  ======================================================================
E0       entry, operation table and arrival copy read
E2       both words, with the arrival writes of the two cycles before
E3       outstanding O and the held charge G - P, count difference of a settle
E4       new outstanding of a credit, return or reset, or the bound E of a settle
         and its comparison with O
E5       settle takes the lower value, the value kept scaled by K
E6       charge F (term while P, floor of a credit otherwise), settled bytes,
         new I
E7       change of the port charge F - (G - P), new base F + P, queue check
E8       commit of the operation table, the queue and the port charge
=======  ======================================================================

An operation sees every arrival committed before its E2 and counts the later ones
after itself. Those lower the charge it sets, which is what G = F + P at E2 records,
so an arrival and a credit of one VOQ in the same cycle, or in any order around E2,
leave S(p) equal to the VOQ's charge less the later arrivals' pages. Because a
charge only falls by at most K times the cost that arrived, the charge a VOQ holds is
never below F(O), and the next operation on the VOQ sets it to F(O) exactly.

Rates at 64-byte packets: one 400 Gb/s port receives 0.99 arrivals per cycle, within
the arrival pipeline's one per cycle, and needs a credit every 24.6 cycles, which
leaves the operation pipeline over 90 % of its cycles for returns, settles and
sweeps.

No two operations on one VOQ are in flight at once. A credit has a fixed slot, which
every decision with a class holds in D8 whether or not its source search succeeds.
The table reads of that cycle are therefore enabled before the search result is
known, and a decision that fails in D8 leaves its slot empty. A credit kills a sweep
of its VOQ in E1 to E7, which puts the VOQ back in the queue unchanged, and is
cancelled by any other operation of its VOQ. A sweep already in E8 is not killed, so
that the commit does not wait for the source search of the same cycle. It commits,
and the credit takes the committed word in E2 in place of the table read, which
missed that write. Other operations wait at the entry. In the cycles that no
decision holds, reset write-offs go first, then returns and settles take turns with
sweeps, so a sweep gets at least one cycle in four.

4.3 Holder queue and probes
---------------------------

Every VOQ that holds a charge is in the holder queue: once, or twice after a peer
reset wrote it off while it was queued. A credit that gives a charge to a VOQ that
held none puts it in the queue, and fails when the queue has no room. A negative
credit return can do the same and cannot fail, so it enters the pipeline only while
the queue has room for ten more holders: its own, one for each of the eight
operations that can commit ahead of it, and one because the count is registered. A sweep takes
the head, sets the VOQ's charge to F(O) and puts it back while F(O) > 0, so a VOQ
whose last packet took O(v) to zero leaves the port's charge within one circulation.
A sweep of a VOQ with O(v) > 0 sends its probe when the VOQ has not been probed in
the current probe round. The probe waits in a register and leaves when no credit
waits, and a sweep sends no probe while one waits. A credit of the same VOQ that
commits while the probe waits leaves before it, so the probe takes that credit's
count. No credit message then carries a count older than one sent before it. The
queue holds 2 x HOLDERS entries, where HOLDERS is the power of two
at or above the buffer size divided by 2,048 (128 reduced, 512 full): the pause rule
allows no more VOQs with O(v) > 0, because each is charged at least 2,048 bytes, and
the second half holds VOQs whose outstanding fell to zero since their last sweep.

Settles wait in arrival order in a queue of 2 x HOLDERS entries with their arrival
cycle and the reset generation of their device. A settle is applied through the
operation pipeline when it is due. One whose device was reset since it arrived is
dropped, and so is one that finds the queue full, because the next probe round asks
again. At most HOLDERS VOQs are probed in a round, and a settle waits one round, so
two rounds of settles fit. With ``settle_wait`` zero there are no probes, and every
settle is dropped. The queue also keeps a fence at the latest peer reset or negative
credit return (section 7).

4.4 Bitmaps
-----------

The active-source bitmaps, one ``BUILD.devices``-bit word per (port, class), sit in two
one-read one-write RAMs that take the same writes: one serves the
read-modify-write of updates, the other the decision reads. A three-stage pipeline
takes one update per cycle. It forwards the writes of the two cycles before its
data, and a word not written since reset reads as empty. A per-(port, class) active
flag in flops follows every write. The peer-reset walker clears bits through the
same pipeline and goes first, then refresh reads for new reserved flows, then
flow-status messages. Each word holds, beside every active bit, a single bit: set by
an ON whose argument says that one credit covers the source's lack, cleared by any
other flow status and by the walker with the active bit. The decision reads both
halves. A credit to a source whose single bit it read carries no right, and its
commit queues a conditional clear, which enters the pipeline ahead of the walker
and clears the active bit and the single bit only while the single bit is still
set. An ON with argument 0 that arrived since leaves the bit set. An ON with
argument 1 that arrived since is cleared with it, and the source asks again when it
takes the credit and still lacks. Commits come at most every other cycle, so a
walker step waits one cycle at most and the four-entry clear queue never fills
(asserted). A port's next decision reads the bitmap after the clear of its previous
commit has been written. A clear whose device has been reset since its commit is
dropped. The single bit of the source found is taken from a copy of the word one
cycle after the search, in D9, so the search stays the only logic in front of the
accounting's read. A third RAM holds the session marks of section 7, one 256-bit
word per device. It is read with the bitmap word, and a flow-status update writes it
back with its own mark set. The walker's write keeps the bit when the
mark read with it is set. The marks written in the two cycles before are forwarded
as in the bitmaps.

4.5 Reserved flows
------------------

A flow is granted when ``i_rsv.flow`` is below ``BUILD.rsv_flows``, the source is a known
device and the port's reserved rate plus the flow's rate does not exceed
``cfg.port_rate``. A setup for a flow that exists is granted again only if it repeats
the same port, class, source and rate. A release frees the flow if it names its
source. Each flow has a token bucket, capped at two credits, and the buckets are
filled in turn, one per cycle, each with ``BUILD.rsv_flows`` cycles of its rate. The
tokens count bytes in units of ``BUILD.rsv_flows`` / 256, so a fill adds the 8.8
rate as it is. A flow is ready when it has a credit of tokens and its source's
bit for (port, class) is set. A new flow learns that bit through a refresh read of
the bitmap, and every later update of the bit reaches it.

A fill selects the bucket and its rate in one cycle and adds and caps in the next.
A credit taken from the bucket in the first cycle is taken off the selected value,
and a bucket cleared for a new flow in that cycle skips the fill. A setup adds its
rate to the port's reserved rate, and to the value forwarded from the previous
commit, in parallel, and the forwarded sum is selected after the comparison.

4.6 Shapers and the reorder buffer
----------------------------------

Each port's shaper gains ``cfg.port_rate`` (bytes per cycle in 8.8) per cycle, capped
at two credits, and a credit takes 2,048 bytes of it. Four fill lanes serve eight
ports each in turn and add eight cycles' worth at once, so a shaper is filled every
eight cycles. A credit is not taken from the tokens at its commit. It marks the port's
shaper as spent, and the port's next fill takes the credit off before it adds, so each
shaper has one writer and a fill never waits. A port counts as having a credit of
tokens when it holds two credits, or one and none spent. The tokens count 1/32 bytes,
so a fill adds the rate register as it is. Reserved credits take shaper tokens too.

pk_reo forwards in-order bytes at once, so its buffer holds only cells waiting for an
earlier sequence number and the release backlog, and outstanding credit no longer
fills it with partial packets. The scheduler therefore keeps no per-device limit for
the reorder buffer. It starts no decision while ``i_reo_free_slots`` is below
``BUILD.reo_slots`` / 16, so that no more credit adds to a buffer that is filling
behind a loss.

5 Memories and sizes
====================

The following table gives the storage, for the full and the reduced profile, and the
loop that sets each depth. Tables read one entry at a time are RAMs behind
``pk_ram_1r1w``. The small ones are placed on macros with ``FORCE_MACROS``, because
the flops and their read multiplexers would cost more cells. The three VOQ tables
are built of banks of 128 words, one register-file macro and one wrapper each (32
banks in the reduced and 256 in the full profile). The bank of a read is registered
one-hot and selects the bank outputs through an AND-OR into the output register, so a
word is valid exactly two cycles after its read, as from the wrapper. The AND-OR maps
to fewer cells than the wrapper's binary row select over the same macro outputs.

=========================  ===============  ===============  ===========  ==========================================
Storage                    Full             Reduced          Kind         Depth set by
=========================  ===============  ===============  ===========  ==========================================
operation table            32,768 x 59      4,096 x 59       RAM          one word per VOQ
arrival table and copy     32,768 x 46, 2   4,096 x 46, 2    RAM          one word per VOQ
holder queue               1,024 x 16       256 x 13         RAM (FIFO)   2 x HOLDERS, section 4.3
settle queue               1,024 x 76       256 x 73         RAM (FIFO)   two probe rounds of HOLDERS settles
settle fence               128 + 3 x 9      16 + 3 x 7       flops        a bit per device, queue and fence counts
bitmaps, two copies        256 x 256        256 x 32         RAM          one word per (port, class), active
                                                                          and single bits
session marks              128 x 256        16 x 256         RAM          one word per device, so that a reset
                                                                          ages the device's marks at once
stale-mark flags           128              16               flops        one per device, section 7
DWRR deficits              32 x 136         32 x 136         RAM          one word per port
class pointers             32 x 3           32 x 3           flops        read in D2 to find the next active class
round-robin pointers       256 x 7          256 x 4          RAM          one per (port, class)
credit queue               8 x 30           8 x 27           flops        decisions in flight, one per two cycles
                                                                          over the 16 cycles to the commit
probe register             1 x 30           1 x 27           flops        no probe is sent while one waits
clear queue                4 x 16           4 x 13           flops        one commit per two cycles, each clear
                                                                          taken in the next cycle
message queue              2 x 73           2 x 73           flops        ready output from a flop, stale flag
return queue               4 x 47           4 x 44           flops        one return per cycle from pk_ctl
port charges               32 x 24          32 x 24          flops        read all at once by the pause checks
shapers and spent flags    32 x 19          32 x 19          flops        read all at once
reserved flows             64 x 49          16 x 51          flops        read all at once for readiness
current-session flags      64               16               flops        one per reserved flow, section 7
DWRR refunds               32 x 4           32 x 4           flops        one per port, written at the commit
active and written flags   2 x 256          2 x 256          flops        read all at once
=========================  ===============  ===============  ===========  ==========================================

6 Requests that meet
====================

The following table gives the outcome where requests meet on one resource.

===================================================  ==========================================
Case                                                 Outcome
===================================================  ==========================================
flow status and a decision read of the same word     either order, the decision fails if the
in the same cycle                                    bit it needed was cleared
conditional clear and a flow status of the same      the clear goes first; an ON with argument
source, port and class                               0 keeps the bit, one with argument 1 is
                                                     cleared and asked again by the source
conditional clear and a walker step or refresh       the clear goes first, the other waits a
                                                     cycle
two updates of one bitmap word in successive cycles  both applied, in arrival order
arrival and an operation of one VOQ in one cycle     the arrival counts before the operation
                                                     if it committed before the operation's
                                                     E2, after it otherwise (section 4.2)
credit and a sweep of the same VOQ                   the sweep is killed, its VOQ requeued,
                                                     unless it is in E8, where it commits
                                                     and the credit takes its word
credit of a VOQ whose probe waits                    the credit leaves first, the probe
                                                     takes its count
credit and a return, settle or write-off of the      the credit is cancelled
same VOQ in flight
return, settle or write-off meeting any operation    waits at the entry
on its VOQ
credit that gives a charge when the holder queue     the credit is cancelled
is full
settle of a device reset since it arrived            dropped, counted
two setups of one reserved flow in successive        the second sees the first (forwarded)
cycles
setup and release in one cycle                       the request goes first, the walker waits
peer reset of a device already being walked          walked again after the current walk,
                                                     blocked until that walk ends
flow status in the message queue or the bitmap       old session: dropped in the queue, no
pipeline and a reset of its device                   mark in the pipeline, bit cleared by
                                                     the walk
setup requested in the cycle of a reset of its       old session: released by the walk
source or in the cycle before
walk step and a flow status or setup of the new      the step keeps it
session for the same entry
peer reset and a credit for that device in flight    cancelled in E7, dropped at the output if
                                                     it commits in the cycle after the pulse
credit or probe of a device waiting at its reset     dropped, ``o_credit_valid`` low in the
                                                     cycle of the pulse (section 7)
===================================================  ==========================================

7 Peer reset
============

A reset of device *d* blocks every decision for *d* from the next cycle, flips the
reset generation of *d* so that its queued settles are dropped, and cancels credit
operations for *d* still before E8. A credit committed in the cycle after the reset
pulse, and every credit or probe of *d* that waits for pk_ctl at the pulse, is
dropped at the output, and the walk writes the credits off with the rest. After eight
cycles, so that arrivals already reported have landed, a walker takes 256 steps, one
per (port, class). Each step clears bit *d* of the bitmap word and its single bit
unless the current session of *d* wrote them, writes off the outstanding of VOQ
(port, class, *d*) and clears its overdraft flag, sets its count to zero and, in the first ``BUILD.rsv_flows`` steps, releases flow *step*
if its source is *d* and the current session of *d* did not set it up. A step takes
at least one cycle and more when the operation pipeline is busy. The block ends with the
last walk due for *d*. Flow-status messages wait while the walker uses the bitmap
port. A settle takes the generation of its device when it enters the message queue,
so one that arrived before the reset pulse is dropped even if it leaves the queue
after it.

A device may be reset again before its walk has ended, while the walk waits for
the table clear after reset (section 2), during its eight-cycle wait or during its
steps. The new pulse sets its pending bit again, and the device is walked once more
after the current walk. The last step of a walk lifts the block only when the
device is not pending, so the block lasts from the first pulse to the end of the
last walk due, and every credit of the new session is issued after the last
write-off. Two pulses restore the generation bit, so a settle queued before both
would match it again. The settle queue therefore keeps a fence at the latest pulse
(the count of settles queued up to it) and marks each device reset while the fence
stands. Until every settle ahead of the fence has left the queue, a settle of a
marked device is dropped. Because the fence moves to each new pulse, this can also
drop a settle of the new session of a device marked earlier, and its VOQ is then
probed again in the next round. A negative credit return sets the fence and marks
its device in the same way (section 3.3).

The current session of *d* starts with its latest reset. The unit keeps a word per
device with a mark per (port, class), set by every flow status of the device taken
since that reset, and a flag per reserved flow, set by a setup granted since the
latest reset of its source. A reset sets a stale flag of the device, which makes
the whole word read as empty, and clears the flags of the device's flows. The next
flow status of the device writes the word anew and clears the stale flag. A flow
status or setup of the new session is therefore kept by every walk of the device,
whether it arrives while the walk waits for the table clear, before the walk
reaches its port and class or after. State of an earlier session is cleared even
when the device is reset again before the walk reaches it. The VOQ accounts need no
mark, because no decision for the device starts before the block ends, and its
settles are dropped until then.

No credit or probe made before the pulse leaves the unit after it. pk_ctl stamps
the epoch as a message enters it (control protocol, section 3.4), so such a message
would carry the new session's epoch with a count of the old session, and the walk
then restarts the count at zero. Every entry of the credit queue and the probe
register keeps the reset generation of its device, and an entry is dropped when
that generation has changed, when its device is blocked or when the pulse names its
device. The output register is dropped in the cycle of the pulse when it holds a
message of the reset device, and ``o_credit_valid`` is then low in that cycle.

A flow status counts for the new session when it enters the message queue after
the cycle of the reset pulse. One that waited in the queue across a reset of its
device is dropped, and one that meets the reset in the bitmap pipeline sets no
mark, so the walk clears its bit. A setup counts for the new session when it is
requested after the cycle of the pulse. pk_ctl hands over every message and setup
of the old session before the pulse (pk_ctl document, sections 5.3 and 6.3).

8 Verification
==============

The unit testbench (``dv/unit/pk_egr_sched``) models the source VOQs (balance, credit
count, flow status ON below two credits, idle returns, settles in answer to probes),
the control and fabric delays and the egress buffer in whole pages, and sends
flow-status messages in every cycle, filling idle cycles with updates for
unscheduled ports. Expected values come from the model. ``make -C dv/unit/pk_egr_sched``
runs seed 1 from zero, seed 2 from random initial state and seed 3 with the macro
models behind the RAM wrappers, all with assertions on. The following table gives
the tests and what the reduced build measured with seed 1.

============  =====================================================  ====================================
Test          Check                                                  Measured
============  =====================================================  ====================================
fairness      16 sources, classes weighted 1:2:4:8, one port: each   class 0 sources 20 or 21 credits
              within 3 % of its weighted max-min share in each of    against 20.3, up to +3.2 % (known
              seven 30,000-cycle windows                             failure); classes 1 to 3 within 3 %
decision      8 ports without rate limit: at least one credit        7,620 credits in 20,000 cycles,
              every 16 cycles, no gap over 16 cycles                 longest gap 7 cycles
line_rate     one source of 64-byte packets at the reset rate,       4,069 credits in 100,000 cycles
              threshold and page factor, 60 cycles of control and    (4,068.9 at the port rate), peak
              440 of fabric delay, the buffer draining a packet per  1,144 buffer bytes
              cycle: at least 99 % of the port rate
pause         the review case on a 65,536-byte threshold with the    peak 55,296 bytes, every source
              port stopped, occupancy within the threshold, then     served after the port resumes
              every source finishes
accounting    random sizes, returns, credit backpressure and a peer  totals, outstanding and charge
              reset; totals and charges against the model            equal to the model
loss          random traffic losing 3 % of data packets and credits  44,398 bytes lost, 44,398 settled,
              and 5 % of returns, probes and settles; afterwards     no charge left over
              settled at most lost, the rest only where O <= 0, and
              every port's charge equal to the model
pages         64-byte and 257-byte packets from 8 sources to a port  peak 49,561 buffer bytes of 65,536
              in xoff at 65,536 bytes, factor 4: buffer bytes
              within the threshold, then every source finishes
reserved      a flow at a quarter of the port rate against an        1,523 credits, 610 needed; the
              overloading class; an excess flow refused              excess flow refused
probe_order   two sources on unlimited ports, probe rounds of 64     1,164 probes and 3,877 credits in
              cycles and the credit output ready a quarter of the    40,000 cycles, every count in order
              time: every probe and credit carries the VOQ's count
double_reset  one source reset twice before the first reset is       448 credits to the restarted
              handled, during the table clear after reset, during    source, counts from zero, totals
              the walk with a settle of the old session queued, and  and charges equal to the model
              with probe rounds of 64 cycles; the restarted source
              takes credits at once
new_session   one source reset twice in the table clear after reset  ON of the source taken twice in the
              with an ON and a setup in each session, then reset     clear and once ahead of the walk,
              under traffic with an ON and a setup of the new        100 credits to the restarted VOQ in
              session ahead of the walk: the current session's ON    10,000 cycles after the last walk,
              and flows outlive the walks, those of earlier          totals and charges equal to the
              sessions do not                                        model
debt_return   24 sources on two ports end random backlogs of         568 negative returns, nothing
              3,000-byte packets in debt and return it with a        settled, totals and charges equal
              negative argument while settles wait; nothing may be   to the model
              settled, and totals and charges equal the model
============  =====================================================  ====================================

Each test also checks, at every credit, that the model's occupancy plus the charge of
the port's true outstanding is within its threshold, and at every arrival that the
model's buffer is within its threshold and size.

9 Synthesis
===========

The unit was synthesized with ``make synth UNIT=pk_egr_sched PROFILE=reduced`` and
``make synth UNIT=pk_egr_sched PROFILE=full`` on the RTL of 8bc919d and timed at the
slow corner with ideal clocks and no wire load, with the constraints of the timing
document (section 2). The runs include the settle fence and the session marks of
section 7. The following table gives the results. The deepest path is the deepest of
the ten worst register groups after repair. Layout was not run.

=========================  ==========  ==========
Figure                     Reduced     Full
=========================  ==========  ==========
cells, macros included     57,192      112,687
flops                      9,560       13,889
macros                     114         791
area (um2)                 37,766      232,460
setup slack, synthesized   -1,729.2    -23,790.4
setup slack, repaired      +152.4      +98.5
failing endpoints          0           0
deepest path (levels)      21          20
=========================  ==========  ==========

Both builds meet 600 MHz after repair. The full build misses the 200 ps target by
101.5 ps and the reduced build by 47.6 ps (known issues, section 2).

In the full build the worst path after repair runs from the reservation request input
(``i_rsv_valid``) into the registered port rate of the request (12 levels, +98.5 ps).
The settle queue's head pointer into the read enables of the VOQ table macros (16
levels, +102.7 ps) and the shaper turn into the token registers (20 levels,
+128.4 ps) come next. The bitmap pipeline is not among the ten worst register
groups, of which the last has +181.6 ps. The repaired netlist of the same run,
reported on the bitmap alone, gives +678.0 ps into the active flags, +692.1 ps into
the write data of the bitmap RAMs and +738.4 ps from ``o_evt_on`` into the reserved
flows' status flags.

The bitmap reaches this because stage B2 takes its choices from flops. The forwarding
choice of the bitmap word, the stale flag of the device, the forwarding choice of the
mark word and the forwarded mark bit are all made in B1 against the writes that B2
will see, and B2 carries its queue and source one-hot. The walker's mark bit read from
the RAM and the source bit of the bitmap word are then AND-OR selects, and the active
flag is the OR of the word's other bits, taken beside the new bit. With a binary
select of the mark bit by ``b2_qid_r`` in B2 followed by the OR of the whole new word
(1ae7494), the same target gave -18.0 ps after repair at the full profile on that path
(20 levels, 140 failing endpoints).

In the reduced build the worst path runs from the forwarding hit of accounting stage
A4 (``a4_hit2_r``) into the write data of the arrival tables (19 levels, +152.4 ps),
then from the occupancy pair sums into the octet sums (21 levels, +194.2 ps). The
accounting RTL is the same as in the run on 1ae7494, where this path was not among
the ten worst register groups (all above +206.2 ps), so its slack moved with the
synthesis of the changed netlist and not with its RTL. The bitmap, reported alone,
gives +689.0 ps into the active flags.

With the earlier constraints of the timing document (section 4.2) the changes below
took the reduced build from 61,291 cells and the full one from 117,611, and the full
build from +164.4 ps to +290.4 ps after repair.

- Every decision with a class holds its slot in the operation pipeline (section 4.2),
  so the read enables and the bank selects of the VOQ tables no longer depend on the
  source search and the reset check of the source found. Only the word address
  within a bank, which is the source for the full profile and the class and source
  for the reduced one, still follows the search.
- Flop arrays read at a changing index are selected by AND-OR from a one-hot copy of
  the index: the port charges at a commit and at an arrival, the three words of the
  pause check, the shaper lanes, the port's flags in D2, and the entries, buckets and
  reserved rates of the reserved flows. A binary 32-way multiplexer took about 64
  cells per bit in these builds, and the AND-OR about 23.
- A credit's shaper tokens are taken at the port's next fill (section 4.6), so each
  shaper register has one source besides its hold.
- A settle compares its bound with the outstanding in E4, so E5 scales only the value
  it keeps, and a release reads the reserved rate of its flow's port through the same
  read as a setup.
- The occupancy sum adds pairs in its first stage, which takes the port inputs after
  their input delay.

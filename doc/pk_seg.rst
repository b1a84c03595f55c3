=====================
pk_seg Segmentation
=====================

1 Function
==========

pk_seg packs the packet beats of pk_buf into data cells and hands pk_ftx one whole
cell per cycle. Each packet is preceded by its 8-byte packet header, and the packets
of a reorder context (destination device, class) form one byte stream that is cut
into cells of up to 236 payload bytes. A packet, and a packet header, may straddle
two cells. The cell and packet header formats are those of the Pukaki-FIC
Interface Specification, section 5.

Beats of a packet that was dequeued toward a device before the device's last
peer reset are discarded and never reach a cell (section 6).

A cell is closed when its payload is full, or when the burst ends and the beat that
follows it is not the first beat of a burst of the same context and cell pool. "Follows at once"
means that this beat is already in the input register when the burst's last beat is
packed. A bubble after a burst end therefore closes the cell. A cell that is not
full is padded with zeros to a 16-byte boundary and to at least 4 words, so a
payload of P bytes gives max(4, ceil((P + 20) / 16)) words. The CRC bytes are left
zero for pk_ftx.

The header fields are set as follows.

=================  =============================================================
Field              Value
=================  =============================================================
type               ``CELL_DATA``
words              length of the cell in words, as above
source device      ``cfg.dev_id``
destination        ``dst_dev`` of the beats
class              ``tc`` of the beats
sequence           per context, 0 after reset or any peer reset, modulo 2^14
epoch              ``i_tx_epoch[dst_dev]`` one cycle before the cell's last chunk
                   is packed
first offset       payload offset of the first packet header that starts in the
                   cell, ``NO_FIRST_HEADER`` if none starts
packet index       per-context index of that header, or of the next header to
                   start when none starts here, modulo 2^16. 0 after reset or a
                   peer reset with ``i_peer_reset_restart``, and kept across
                   every other peer reset
flags              ``CELL_FLAG_BURST_END`` on a cell closed by a burst end
payload bytes      payload bytes used, 1 to 236
=================  =============================================================

The packet header carries the packet length, the egress port (``dst_port``), the
source system port {``cfg.dev_id``, ``src_port``} and ``PKT_FLAG_MC`` for a
multicast replica.

2 Ports
=======

The following table lists the ports.

=========================  ===  =======================  =========================================
Port                       Dir  Type                     Use
=========================  ===  =======================  =========================================
``i_cfg``                  in   ``regs_cfg_t``           ``dev_id``
``i_beat_valid/ready``     in   handshake                one beat per cycle from pk_buf
``i_beat``                 in   ``seg_beat_t``           bytes from byte 0, context and generation
                                                         on every beat
``o_cell_valid/ready``     out  handshake                one whole cell per cycle to pk_ftx
``o_cell``                 out  ``cell_t``               cell, word 0 at bits [127:0]
``o_cell_pool``            out  pool                     pool of the cell, with ``o_cell``
``o_pool_ret_valid/ret``   out  ``pool_ret_t``           pool cells a packet did not use, to pk_buf
``i_tx_epoch``             in   per device, 2 bits       epoch stamped on cells to each device
``i_peer_reset_valid``     in   pulse                    restart the contexts of one device
``i_peer_reset_dev``       in   device id                device of the restart
``i_peer_reset_restart``   in   with the pulse           restart the packet indexes too
``o_stats``                out  ``seg_stats_t``          ``cell_sent`` per cell handed over,
                                                         ``pkt_discarded`` packets discarded
=========================  ===  =======================  =========================================

Every beat except a packet's last carries 128 bytes, and ``burst_end`` is set only
with ``eop``. Every output is driven by a flop and by nothing else. ``o_cell`` is
defined only while ``o_cell_valid`` is asserted, because the cell register holds
the open cell in the other cycles. A synchronous reset clears ``o_beat_ready`` and
``o_cell_valid`` at the first clock edge of the reset, so in its first cycle they
can still hold their old values. pk_buf and pk_ftx take the same core reset, so a
transfer in that cycle has no effect on either side. ``o_stats.cell_sent`` follows
the handshake by one cycle.

3 Microarchitecture
===================

The unit is a pipeline that advances as a whole when the output register is empty
or taken. ``o_beat_ready`` is a register. It is set when the skid register will be
free in the next cycle, and a beat that arrives while the pipeline holds waits
there. The following table gives the stages.

=======  =====================================================================
Stage    Work
=======  =====================================================================
skid     beat that arrived while S0 was held
S0       input register, the read of the context state table, and the length
         of the chunk
P1       context state with forwarding, cell closing, headers, pool units, and
         the chunk with the fill at which it is placed
P2       chunk rotated to the fill and merged into the open cell, cell emitted
         into the cell register
=======  =====================================================================

A chunk is the beat with the packet header placed ahead of it on a packet's first
beat, at most 136 bytes. Bytes beyond the beat's count are cleared as the beat
moves from S0 to P1, and the chunk's length L and the fill 236 - L at which it
completes a cell are registered with it. P1 keeps the fill of the open cell (0 to
235 bytes) and compares it with 236 - L to find a full cell and an exact fill,
which keeps the addition of the chunk length off the paths into the sequence
numbers and the pool units. A chunk holds at least one byte, so it leaves the open
cell empty only when the fill equals 236 - L.

In the chunk that P1 hands to P2 the beat's data always starts at byte 8, behind
the packet header, whose bytes are zero on a beat other than a packet's first. Such
a beat is placed at the fill less 8 bytes (modulo 236), so its data still starts
at the fill and the zero bytes add nothing to the cell.

P2 rotates the chunk by whole bytes modulo the 236-byte payload, in eight steps of
1 to 128 bytes. Because a chunk is shorter than a payload, its bytes land from the
fill upwards and, when the chunk fills the cell, wrap to the bottom. P2 decodes
the fill into a mask of the bytes at and above it, keeps the masked bytes for the
open cell and takes the wrapped bytes below the fill as the start of the next cell.

The cell register holds the emitted cell while ``o_cell_valid`` is asserted and
the open cell in the other cycles. The wrapped bytes of a full cell, at most 135,
wait in the spill register until the cell is taken, and the open cell then starts
from them. A cell closed at a burst end leaves the open cell empty. When the open
cell is emptied at a peer reset, a flag marks the cell register as empty instead
of clearing it.

The context state table holds, per context, the 14-bit sequence number and the
16-bit packet index. The following table gives the storage of the unit.

===============================  =================  ==============  ==============================
Array                            Full               Reduced         Depth set by
===============================  =================  ==============  ==============================
Context state, ``pk_ram_1r1w``   1,024 x 30 bits    128 x 30 bits   one entry per context
Known-context flags, flops       2 x 1,024 bits     2 x 128 bits    two per context (sequence and
                                                                    index), cleared by device at
                                                                    once
Beat registers, flops            3 x 1,077 bits     3 x 1,077 bits  skid, S0 and P1 stages
Chunk length and fill, flops     16 bits            16 bits         P1 stage
Known flags of the beat, flops   2 bits             2 bits          P1 stage
Chunk, fill and shift, flops     1,104 bits         1,104 bits      P2 stage
Cell register, flops             2,016 bits         2,016 bits      output cell or open cell
Spill register, flops            1,080 bits         1,080 bits      start of the next cell
Generations, flops               128 x 3 bits       16 x 3 bits     one per device
Epochs, flops                    128 x 2 bits       16 x 2 bits     one per device
===============================  =================  ==============  ==============================

The table is mapped to a macro in both profiles through the wrapper's
``FORCE_MACROS`` parameter (one ``fakeregfile_128x64`` reduced, eight full). It is
read when a beat enters S0 and written when the beat is committed in P1, so it is a
read-modify-write loop over two registers of distance. A beat reaches P1 two cycles
after its read at the earliest. The read data lands in S0 or in P1, wherever the
beat is when it returns.

4 Rates
=======

One beat is taken and one cell is emitted per cycle. A beat can both fill a cell
and end a burst with bytes left over, which makes two cells. The second cell then
takes the next cycle, and the input waits one cycle. This happens at most once per
burst. A burst of one packet of up to 228 bytes always fits one cell, so packets of
101 to 128 bytes give one cell per cycle. Single-packet bursts of 229 to 256 bytes
take three cycles for their two beats. At 229 bytes that is 0.4 % below 400 Gb/s,
and from 230 bytes on it is within the line rate. Bursts of several packets meet the
extra cycle once per burst.

5 Requests on one resource
==========================

A beat's state read can miss the writes of the two beats ahead of it. P1 keeps the
last two writes and takes the newer of a matching write over the table data.

Each context has two known flags, one for its sequence number and one for its
packet index. A commit sets both, every peer reset of the device clears the
sequence flags, and only a restart (``i_peer_reset_restart``) clears the index
flags. P1 takes the sequence and the index from the table only while their flag
is set, and zero otherwise. The flags of the P1 beat's context sit in registers
next to the beat. They are loaded from the flags as the beat leaves S0, set when
the beat committed in that cycle has the same context, and cleared by the peer
resets that clear the context's flags, so they always equal the flags of the
context.

A peer reset clears the sequence of the kept writes of its device, and a restart
drops those writes, so the next read of the device's contexts yields sequence zero
and, after a restart, index zero. When a peer reset and a write of the same device
meet in one cycle, the reset wins over the sequence, and the beat committed in that
cycle keeps the numbers it was given. Its packet index still counts, so the
next header of the context takes the index after it. Cells that are already past
P1 keep their numbers too. They hold only bytes of the old session (section 6).

6 Peer resets
=============

The unit keeps a 3-bit generation per device in flops, cleared at reset and
advanced by every ``i_peer_reset_valid`` for the device, the same count as pk_voq
and pk_buf keep. Every beat carries the generation of its burst (``gen``), taken
by pk_voq when the burst started. The epochs are registered inside the unit, so
that the epoch of a device changes in the cycle after its reset pulse, together
with its generation and the restart of its contexts. A beat committed in the
cycle of the pulse belongs wholly to the old session, and every beat committed
later to the new one.

A beat is stale when its tag differs from its device's generation as it enters
S0, or when its device resets while the beat waits in S0 or P1. A stale beat is
dropped at P1 instead of being packed: it writes no state, places no chunk and
emits no cell.

The open cell may hold bytes of the device at its reset: ends of whole packets
and the start of a packet whose later beats are stale. Closing it then would give
old bytes the new epoch and sequence. The cell is emptied instead, in the next
cycle in which the pipeline advances, and P1 waits meanwhile as it waits for a
second cell. No beat of another context, device or generation is therefore packed
behind bytes of a reset device, and the first cell of each context of the device
after the reset starts with a packet header at offset zero.

A packet counts in ``pkt_discarded`` only when its first beat is dropped, because
its header then never enters a cell and it takes no packet index. The beats of a
packet arrive together and a tag only grows older, so every later beat of such a
packet is dropped too. A packet whose header is already in a cell, sent or in the
open cell that the reset empties, is not counted here. Its later beats are
dropped, and the destination counts it from the packet index (interface
specification, section 7.1). At most one packet counts per cycle. The field keeps
its 5-bit width of ``seg_stats_t``. The counter is ``SEG_PKT_DISCARDED``.

The tag aliases when a device resets eight times between the pop of a packet in
pk_buf and its beats' entry into S0, or between pk_voq's start of a burst and
pk_buf's check of its tag. Once a device has reset, every stage marks its beats
and bursts, so only these windows matter. Resets of one peer are at least one
guard time apart even when this device answers repeated full syncs whose acks
are lost (control protocol, section 3.5), so eight of them take about seven guard
times (57,344 cycles at the reset ``SYNC_GUARD``). pk_buf pops nothing for a reset
device after the pulse, and the packets it has popped drain at the output rate.
pk_ftx takes every cell in its cycle, so the windows stay short.

7 Cell pools
============

pk_buf reserves R cells in a pool of pk_ftx for every packet it pops (pk_buf
document, section 5.3), and the beats carry the pool and, with the first beat, R.
A cell is tagged with the pool of the beat that closes it (``o_cell_pool``), and
because a cell stays open across a burst end only for a burst of the same context
and pool, its bytes all belong to one pool. The unit returns the cells that a
packet does not use on ``o_pool_ret``, one return per cycle from a register. A
return is valid in the cycle after P1 takes the packet's last beat or empties the
open cell.

A count of held units belongs to the open byte stream. A packet's first beat adds
R to it, whether the beat is packed or dropped, and every cell emitted takes one
from it. At a packet's last beat, packed or dropped, every held unit but the one of
a cell left open goes back, and when an open cell is emptied at a peer reset its
unit goes back too. A packet that starts at fill f adds at most ceil((L + 8) / 236)
cells when f is zero, and at most one more when f is not, which the unit held for
the open cell, so the count never goes below the cells still to come. After a
packet's last beat it is 0 or 1. Assertions check both, and that a packet and an
open cell keep one pool.

8 Synthesis
===========

The following table gives the figures of ``make synth UNIT=pk_seg PROFILE=reduced``
and ``make synth UNIT=pk_seg PROFILE=full``, with the constraints of the timing
document (section 2). Slack is the worst setup slack in picoseconds at the slow
corner, as synthesized and after the repair step of the target.

=========  ==========  =======  ======  ===========  ==========
Profile    Cells       Flops    Macros  Slack        Slack
                                        (netlist)    (repaired)
=========  ==========  =======  ======  ===========  ==========
reduced    49,888      7,975    1       +624.6       +616.1
full       61,807      9,440    8       +389.5       +431.4
=========  ==========  =======  ======  ===========  ==========

Both profiles meet the 200 ps target after repair, and none of the ten worst
register groups of either profile has more than 10 levels. In both profiles the
worst repaired path runs from ``i_peer_reset_dev`` through the read and increment
of the device's generation into ``gen_r`` (7 levels), under the estimated port
budget. Between registers, the worst path at the full profile runs from the P1
beat's context through the compare with the two recent writes and the sequence
increment into the write data of the state RAM (+578.6 ps, 9 levels). At the
reduced profile it runs from the P1 beat into the close header register
(+685.6 ps, 10 levels). The rotation and merge of P2 take 8 to 9 levels, from the
fill of the job into the spill and cell registers (+696.0 ps full, +696.3 ps
reduced). The reduced profile is about 10,000 cells below the unit target of
about 60,000 (timing document, section 4).

9 Verification
==============

The link unit testbench (dv/unit/pk_link) drives random bursts of 1 to 9,216 byte
packets and checks every cell against a reference model of the byte stream per
context: payload bytes, zero padding, lengths, first offset, packet index, sequence
numbers, burst-end flags and that a short cell ends exactly at a burst end. A lone
instance takes 1,000 single-packet bursts of 101 bytes and 1,000 of 128 bytes
back to back and must emit 1,000 cells each with no input stall. Back-to-back
bursts of one context must give only full cells but the last. The ``peer_reset``
test checks that the sequence and packet index restart at zero after a restart.

The unit testbench ``dv/unit/pk_seg`` drives one segmenter with bursts of 1 to
9,216 byte packets to three devices and resets the devices under traffic, at
random times, while the output is held, twice for one device within three cycles
and for two devices in consecutive cycles. Its model keeps one byte stream per
device and generation, checks each cell against the stream of the session its
epoch names, and at the end requires every byte of each current session to have
been sent. One reset in three restarts the packet index. Each session starts its
index at 0 after a restart, and after a kept reset where the sessions before it
ended, plus between none and all of their headers that never left in a cell. A
last packet to every context before the end makes every such start visible. The
headers that never left are then split exactly between ``pkt_discarded`` and the
index steps, apart from those of sessions that a restart ended, which only bound
the split. Each burst carries its device's pool and the cells reserved for each
packet as pk_buf computes them, with the packet overhead at zero in half the
packets, and a device moves to another pool in one burst of four. Every byte of a
cell must come from a burst of that cell's pool, and per pool the cells sent plus
the units returned must never exceed the units reserved and must equal them at the
end. The ``open_cell`` test sends bursts of small packets so that the open cell
holds whole packets at the reset, and half of its bursts to the first device follow
each other directly, so that an open cell meets a change of pool. ``make`` there
runs both tests from zero and from random initial flops. The following table gives
the results.

=============  =============  ===============  ==============================================
Test           Initial flops  Resets (kept)    Result
=============  =============  ===============  ==============================================
``discard``    zero, random   417 (273)        pass, 5,701 packets discarded, none skipped in
                                               the index, 329 sessions
``open_cell``  zero, random   200 (139)        pass, 2,605 packets discarded, 483 skipped in
                                               the index, 203 sessions
=============  =============  ===============  ==============================================

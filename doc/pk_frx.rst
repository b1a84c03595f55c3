=========================
pk_frx Fabric Receive
=========================

1 Function
==========

pk_frx parses each link's word stream into frames, checks every frame's CRC, and
drops and counts any frame that fails. Good data and control cells are staged in
RAM word lanes, and whole cells are read out round-robin over the links and the
internal loopback, data cells to pk_reo and control cells to pk_ctl, one of each
per cycle. Reachability cells go to pk_ftx, and credit frames update the
link-level credits. The frame formats are those of the Pukaki-FIC Interface
Specification, section 5.

The links are taken in groups of four (``FRX_LANE_PHASES``). A group shares one
set of staging lanes, and the loopback has lanes of its own. The reduced build has
one group and the full build three.

2 Ports
=======

The following table lists the ports. Every output is driven by a register.

=========================  ===  ==========================  =========================================
Port                       Dir  Type                        Use
=========================  ===  ==========================  =========================================
``i_cfg``                  in   ``regs_cfg_t``              link credit fields, read by an assertion
``i_rx_data/valid``        in   per link                    received word, no backpressure
``i_link_up``              in   per link                    words are ignored while it is low
``i_lb_valid/cell``        in   ``lb_cell_t``               loopback cell, taken in its cycle
``o_cell_valid/ready``     out  handshake                   one data cell per cycle to pk_reo
``o_cell``                 out  ``rx_cell_t``               cell and its receive link
``o_ctrl_valid/ready``     out  handshake                   one control cell per cycle to pk_ctl
``o_ctrl``                 out  ``rx_ctrl_t``               control cell and its receive link
``o_link_credit``          out  ``link_credit_t`` per link  counts for pk_ftx, section 4
``o_lb_data_return``       out  pulse                       a loopback data cell left staging
``o_lb_ctrl_return``       out  pulse                       a loopback control cell left staging
``o_reach_valid/reach``    out  ``reach_upd_t``             one link's announced device bitmap
``o_stats``                out  ``frx_stats_t``             section 8
=========================  ===  ==========================  =========================================

Loopback cells carry ``link`` = ``LOOPBACK_LINK`` on ``o_cell`` and ``o_ctrl``. In
``o_cell`` the words past the cell's length are zero. The cell length of a
loopback cell is read from its header, so ``i_lb_cell.words`` is not used. A
synchronous reset clears ``o_cell_valid``, ``o_ctrl_valid`` and ``o_reach_valid``
at the first clock edge of the reset, so in its first cycle they can still hold
their old values. pk_reo, pk_ctl and pk_ftx take the same core reset, so a
transfer in that cycle has no effect on either side. ``i_cell_ready`` and
``i_ctrl_ready`` are used in the cycle they are presented.

3 Framing and CRC check
=======================

Each link's word and valid are registered at the input, and the parser works on
the registered word. Outside a frame every word is tried as a frame start. The
following table gives the starts that are accepted.

=================  ===============  ============================================
Type (byte 0)      Words (byte 1)   Frame
=================  ===============  ============================================
``CELL_DATA``      4 to 16          data cell
``CELL_CTRL``      4                control cell
``CELL_LINK``      1                credit frame
``CELL_REACH``     4                reachability cell
=================  ===============  ============================================

Any other word is dropped. The first such word after a frame counts one malformed
event, and the following words are tried as starts without further counts until a
start is accepted. A corrupted length can thus swallow the frames that follow, but
the CRC drops the false frame and parsing resynchronizes at the next start.

The CRC runs one word per cycle, 16 bytes per word and 12 bytes for the last word.
The last word's CRC and the stored CRC (bytes 12 to 15, least significant byte
first) are registered and compared in the next cycle, the check stage. A frame
that fails is dropped and counted as a CRC error. A data or control cell that
arrives while its staging is full breaks the credit rule. It is counted as
malformed when it starts, and it is not staged.

4 Link credits
==============

The following table gives the counts kept per link, all modulo 256.

=====================  ==========================================================
Count                  Moves when
=====================  ==========================================================
data received          a data cell passes its check, or by a lost-cell gap
data returned          a data cell leaves staging, or by a lost-cell gap
control received       as data received, for control cells
control returned       as data returned, for control cells
peer data returned     a credit frame passes its check (copied from byte 4)
peer control returned  a credit frame passes its check (copied from byte 6)
=====================  ==========================================================

When a credit frame passes, its sent count minus the received count of the same
class is the gap. A gap of 1 to 127 counts that many cells as received and freed at
once and is reported in ``lost_cell`` one per cycle. A larger gap is taken as stale
and ignored. A lost cell therefore never leaks a credit, and a lost frame is
corrected by the next. The returned counts are published as ``own_*_returned`` and
the peer's as ``peer_*_returned`` in ``o_link_credit[l]``. Every count of a link is
held at zero while the link is down, and the link's staging is cleared in the
first cycle the registered link status is up.

A staging slot is counted as taken from the check of its cell until the cell
leaves staging. A cell that starts while all ``FRX_DATA_CELLS`` (or
``FRX_CTRL_CELLS``) slots of its link are taken is the credit violation of
section 3.

5 Staging
=========

5.1 Word lanes
--------------

A group stages data cells in 16 word lanes and control cells in 4, each lane a
``pk_ram_1r1w`` of 128-bit words. The address of a lane is the link's index in the
group and the slot. Word k of a cell is written into lane base + k (modulo the
lane count), so a whole cell is read in one cycle from all lanes at one address
and rotated back by its base.

Every lane can take one write per cycle, and the four links of a group may deliver
a word in the same cycle. The lanes are therefore split into four classes by their
index modulo 4, and in cycle t link j may write only lanes of class t + j (modulo
4). Consecutive words of a cell fall into consecutive classes, so once a cell's
first word is written the words behind it follow one per cycle. The first word
takes the class its link owns in its write cycle, and that class is the cell's
base. It is kept per slot in a small table beside the lanes.

5.2 Delay line
--------------

A word is given its write cycle when it leaves the parser, one to four cycles
later, and waits for it in a four-stage delay line that shifts every cycle. A word
follows the word ahead of it when that word is still waiting. Otherwise the first
word of a cell leaves in the next cycle, and any other word in the next cycle that
its link owns the class of its lane, which is at most four cycles away. Words
arrive at most one per cycle, so no word waits longer, and the delay line needs no
flow control.

A cell is committed to its slot when its last word is written and its check has
passed. The check falls in the first cycle that word can be written. A failed or
malformed cell is not committed, and its slot is reused by the next cell.

5.3 Loopback
------------

Loopback cells are written whole into the loopback lanes (16 for data, 4 for
control) in the cycle they arrive and are committed at once, without a CRC check
and with a base of zero. pk_ftx sends them only against the loopback credits,
which equal the staging depths, so they always fit.

5.4 Storage and depths
----------------------

The following table lists every array of the unit, with the loop that sets its
depth. Macro counts are those that ``pk_ram_1r1w`` chooses, per group where the
array is per group.

=========================  ==================  ===========================  ==========================================
Array                      Words x bits        Form                         Depth set by
=========================  ==================  ===========================  ==========================================
data lanes, per group      16 x 64 x 128       32 ``fakeregfile_64x64``     4 links x ``FRX_DATA_CELLS``, section 5.5
control lanes, per group   4 x 16 x 128        12 ``fakeregfile_32x46``     4 links x ``FRX_CTRL_CELLS``, section 5.5
cell base, per link        16 x 2 and 4 x 2    flops                        one entry per slot
loopback data lanes        16 x 16 x 128       48 ``fakeregfile_32x46``     ``FRX_DATA_CELLS``, section 5.5
loopback control lanes     4 x 4 x 128         12 ``fakeregfile_32x46``     ``FRX_CTRL_CELLS``, section 5.5
delay line, per link       4 x 128             flops                        longest wait for a lane class
RAM output registers       one cell per stage  flops                        macro outputs registered
output register and skid   2 x 2,057 (data)    flops                        section 6
output register and skid   2 x 516 (control)   flops                        section 6
reachability bitmap        1 x 128 per link    flops                        one announcement waiting per link
=========================  ==================  ===========================  ==========================================

The reduced build has 104 macros and the full build 192.

5.5 Credit loops
----------------

A link's data depth is the number of cells the peer may have outstanding, and it
must cover the credit round trip at the link rate. At 50 Gb/s a link carries a
word in about 65 % of cycles, so ``FRX_DATA_CELLS`` = 16 cells last 394 cycles of
16-word cells and 98 cycles of 4-word cells. The following table gives the share
of the round trip spent in pk_frx when the output is free. The rest is the peer's
transmit queue, pk_ftx inserting the credit frame, and the PCS and wire in both
directions.

==========================================================  ===========
Step                                                        Cycles
==========================================================  ===========
last word of a cell at ``i_rx_data`` to its commit          2 to 5
commit to the cell reaching the output register             3
output register to ``own_data_returned`` moving             1
credit frame at ``i_rx_data`` to ``peer_data_returned``     3
==========================================================  ===========

``FRX_CTRL_CELLS`` = 4 control cells last 25 cycles at the full link rate, which
is less than the round trip, so a link that carries nothing but control cells is
paced by its control credits. Control cells are a small share of normal traffic.

The loopback loop runs from pk_ftx sending a cell to ``o_lb_data_return``
reaching pk_ftx. The cell is written in the cycle ``i_lb_valid`` is high, reaches
the output register three cycles later, and ``o_lb_data_return`` follows one cycle
after that. pk_frx thus holds the credit for four cycles and pk_ftx's registers
add at least one, so one loopback cell per cycle needs at least five credits. The
loopback staging holds ``FRX_DATA_CELLS`` because pk_ftx grants that many, and a
``fakeregfile_32x46`` holds 32 words whatever depth up to 32 is used.

6 Readout
=========

Data and control cells each have a readout of the same form. Each cycle a
round-robin choice among the links and the loopback with an unread staged cell
reads one whole cell. The data returns two cycles later in the RAM output
registers. It is rotated by its base, words past its length are cleared, and the
cell is loaded into the output register in that cycle.

A read does not free its slot. The cell leaves staging, and its credit is
returned, when it enters the output register or the skid behind it. Several
reads of one source can be in flight, at successive slots behind its head. The
round-robin choice goes out without regard to ``i_cell_ready``, which only
decides which cells are kept.

When a read returns and finds both the output register and the skid full, that
cell and the read behind it are dropped. In the same cycle the dropped cell is
read again from the head of its source, in place of the new read. While the
receiver stalls, the reads thus keep bringing back the cells that come next, and
when the stall ends the skid and the returning reads fill the output in every
cycle. A stall of any length therefore costs no cycle once it ends. Only the
read address select waits for the ready input. A link that comes up drops every
read in flight, because its slots restart, and nothing is read again in that
cycle.

A data cell reaches ``o_cell_valid`` six cycles after its last word arrives when
its words came back to back and no other cell waits: the input register, one
cycle of delay line, the commit, two cycles of RAM read and the output register. A
word that waits for its lane class adds up to three cycles. A loopback cell
reaches ``o_cell_valid`` four cycles after ``i_lb_valid``.

7 Reachability cells
====================

A reachability cell's word 1 is copied into a per-link holding register as it
arrives, and the bitmap is announced once the cell passes its check. One held
bitmap per cycle goes out on ``o_reach``, round-robin over the links. A newer
reachability cell on a link replaces a bitmap that is still waiting, and if the
newer cell then fails its check, neither is announced. The fabric element repeats
its announcement within the reachability age interval.

8 Statistics
============

The following table gives the event fields, each one bit per link and registered.

=====================  ===================================================
Field                  Pulse per
=====================  ===================================================
``cell_received[l]``   data or control cell that passed its check
``crc_error[l]``       frame dropped for a CRC mismatch
``malformed[l]``       run of words that are no frame start, or a cell that
                       found its staging full
``lost_cell[l]``       cell counted as lost from a credit frame's gap
=====================  ===================================================

9 Requests on one resource
==========================

The following table gives the outcome where two requests meet.

====================================================  ===================================================
Requests in one cycle                                 Outcome
====================================================  ===================================================
a cell's last word written, the next cell's first     the first word waits in the delay line and is
word parsed                                           written one or more cycles later, in the next slot
two links of a group with a word to write             each writes its own lane class, no conflict
commit and departure on one link's staging            both apply
credit frame gap and a departure on one link          both add to the returned count
departure of a link's cell and that link coming up    the cell is delivered, the slots restart, and no
                                                      credit is returned for it
loopback cell and a full loopback staging             cannot happen, pk_ftx holds the credit
====================================================  ===================================================

10 Synthesis
============

The following table gives the figures of ``make synth UNIT=pk_frx PROFILE=reduced``
and ``make synth UNIT=pk_frx PROFILE=full`` at the slow corner. Cells include the
macros, and slack is the worst setup slack as synthesized and after electrical
repair.

==========  ========  ======  ======  ==========  ==========  =========================================
Profile     Cells     Flops   Macros  Slack (ps)  Slack (ps)  Worst path after repair
                                      netlist     repaired
==========  ========  ======  ======  ==========  ==========  =========================================
reduced     57,774    14,909  104     -527.3      +444.4      ``i_cell_ready`` to the data stage base
                                                                  read, 13 levels
full        119,134   28,422  192     -2,679.2    +310.3      data stage base to ``o_cell``, 16 levels
==========  ========  ======  ======  ==========  ==========  =========================================

The report lists the worst paths of each register group, and none of them has
more than 18 levels. Paths outside that list have not been counted. The netlist
failures are the fanout of the read controls to the macros and of the format
selects, which repair buffers. The worst reduced paths after repair run from the
ready inputs through the read again of section 6 into the read address of the
staging lanes and their base tables. The full row was measured before the control
skid and the read again, and before reads stopped waiting for the ready inputs,
and has not been synthesized since.

11 Verification
===============

The link unit testbench (dv/unit/pk_link, ``make -C dv/unit/pk_link``) checks that
every cell and control cell arrives intact, exactly once and in order per link,
through random receive backpressure and link words at 65 % of cycles. The
``corrupt`` test flips bits in about one word in a hundred, then corrupts the type
byte of four data cells, and requires the CRC error and malformed counts to cover
them, every link credit to come back, and full link use afterwards. The ``flap``
test drops links under traffic and reconciles every cell as delivered, lost on the
wire, or counted as discarded. ``make -C dv/unit/pk_link mesh`` runs the mesh build,
and ``make -C dv/unit/pk_link macros`` runs ``seg_rate``, ``traffic``, ``flap`` and
``side_queue`` with every tiled RAM on the macro models (``PK_MACRO_MODELS``). The
``rx_stall`` test holds both receivers back in random runs of 1 to 8 cycles (1 to
12 for control) while cells arrive faster than they are taken, and requires a
data cell in every cycle in which the receiver is ready, and a control cell in
every ready cycle that follows three cycles with a staged cell waiting for its
read. The assertions of each module check the delay line (one word per write cycle, every word
in its lane class, one cell end waiting), the staging counts, the readout's
in-flight counts and a stable output under stall.

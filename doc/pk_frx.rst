=========================
pk_frx Fabric Receive
=========================

1 Function
==========

pk_frx parses each link's word stream into frames, checks every frame's CRC, and
drops and counts any frame that fails. Good data cells are staged per link as whole
cells and handed to pk_reo one per cycle, round-robin over the links and the
internal loopback. Control cells go to pk_ctl through their own staging and queue,
reachability cells go to pk_ftx, and credit frames update the link-level credits.
The frame formats are those of the Pukaki-FIC Interface Specification, section 5.

2 Ports
=======

The following table lists the ports.

=========================  ===  ==========================  =========================================
Port                       Dir  Type                        Use
=========================  ===  ==========================  =========================================
``i_cfg``                  in   ``regs_cfg_t``              not used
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
``o_stats``                out  ``frx_stats_t``             section 7
=========================  ===  ==========================  =========================================

Loopback cells carry ``link`` = ``LOOPBACK_LINK`` on ``o_cell`` and ``o_ctrl``. In
``o_cell`` the words past the cell's length are zero. While ``i_rst_n`` is low,
``o_cell_valid``, ``o_ctrl_valid`` and ``o_reach_valid`` are low.

3 Framing and CRC check
=======================

Outside a frame every word is tried as a frame start. The following table gives the
starts that are accepted.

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
arrives while its staging is full breaks the credit rule; it is counted as
malformed when it starts, and not staged.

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
once and is reported in ``lost_cell`` one per cycle; a larger gap is taken as stale
and ignored. A lost cell therefore never leaks a credit, and a lost frame is
corrected by the next. The returned counts are published as ``own_*_returned`` and
the peer's as ``peer_*_returned`` in ``o_link_credit[l]``. Every count of a link is
held at zero while ``i_link_up`` is low, and the link's staging is cleared when the
link comes up.

5 Staging and arbitration
=========================

Each link stages data cells whole in 16 word lanes of ``pk_ram_1r1w`` and control
cells in 4 lanes. A word is written into lane k of the tail slot as word k arrives,
and the slot is committed when the cell passes its check. A failed cell's slot is
reused by the next cell. The following table gives the staging of one link, and
the loopback has the same.

===============  =======  ====================================  ========================
Staging          Slots    Shape                                 Depth constant
===============  =======  ====================================  ========================
data             16       16 lanes of 16 x 128 bits             ``FRX_DATA_CELLS``
control          4        4 lanes of 4 x 128 bits               ``FRX_CTRL_CELLS``
===============  =======  ====================================  ========================

The credit registers (``cfg.link_data_credits``, ``cfg.link_ctrl_credits``) of the
peer must not exceed these depths.

Each cycle a round-robin choice among the links and the loopback with a staged data
cell reads one cell, all lanes at once. The read returns two cycles later and
enters a 4-cell output queue to pk_reo. A read is issued only while the reads in
flight and the queued cells number fewer than 4, so the queue never overflows and
one cell per cycle is sustained while pk_reo takes one per cycle. The cell's credit
is returned when its read is issued. Control cells have the same arbitration and a
queue of their own toward pk_ctl, so a stalled pk_reo never holds up control cells.

A data cell reaches ``o_cell_valid`` five cycles after its last word arrives when
no other cell waits: the check, the commit, the read issue, two cycles of read, and
the output queue.

Loopback cells are written whole into the loopback staging in the cycle they
arrive and are committed at once, without a CRC check. pk_ftx sends them only
against the loopback credits, which equal the staging depths, so they always fit.

6 Reachability cells
====================

A reachability cell that passes its check leaves its word 1 in a per-link holding
register. One held bitmap per cycle goes out on ``o_reach``, round-robin over the
links. A newer announcement on a link replaces one that is still waiting.

7 Statistics
============

The following table gives the event fields, each one bit per link.

=====================  ===================================================
Field                  Pulse per
=====================  ===================================================
``cell_received[l]``   data or control cell that passed its check
``crc_error[l]``       frame dropped for a CRC mismatch
``malformed[l]``       run of words that are no frame start, or a cell that
                       found its staging full
``lost_cell[l]``       cell counted as lost from a credit frame's gap
=====================  ===================================================

8 Requests on one resource
==========================

A cell that commits in the check stage and the next cell's first word meet in one
cycle. The new cell takes the slot after the committed one. A commit and a read of
the same staging in one cycle both apply. A credit frame's gap and a read in one
cycle both add to the returned count. A read and a link coming up in one cycle
meet on the staging pointers: the read still returns its cell, and the pointers
restart.

9 Verification
==============

The link unit testbench (dv/unit/pk_link) checks that every cell and control cell
arrives intact, exactly once and in order per link, through random receive
backpressure. The ``corrupt`` test flips bits in about one word in a hundred, then
corrupts the type byte of four data cells, and requires the CRC error and malformed
counts to cover them, every link credit to come back, and full link use afterwards.
The ``flap`` test drops links under traffic and reconciles every cell as delivered,
lost on the wire, or counted as discarded.

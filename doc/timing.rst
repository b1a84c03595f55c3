=======================
Pukaki-FIC Timing
=======================

1 Clocks
========

Pukaki-FIC runs its whole datapath on the core clock ``i_clk`` at 600 MHz on
ASAP7. The APB port has its own clock ``i_pclk``, and the only paths between the
two clocks are the request and acknowledge crossings of pk_regs. The following
table gives the clocks as ``syn/constraint.sdc`` declares them.

==============  ========  ===========  =========  =============================================
Clock           Port      Period       Frequency  Basis
==============  ========  ===========  =========  =============================================
``core_clock``  i_clk     1,667 ps     600 MHz    requirement for the ASAP7 reference flow
``apb_clock``   i_pclk    10,000 ps    100 MHz    APB rate of the register reference
==============  ========  ===========  =========  =============================================

A stage is designed to hold one 32-bit add and its muxing at the slow corner
(about 1.1 ns), so the period leaves about 0.5 ns for selection, setup and
clock uncertainty. The clock is never relaxed to make a unit pass. A path that
fails is fixed in the RTL.

2 Constraints
=============

2.1 Port delays
---------------

Every port other than the clocks carries a maximum and a minimum delay against
its own clock. The host, the PCS and the neighbouring units are assumed to
launch and capture in flops, so 20 % of the period is left outside the block
for their clock-to-output, setup and wiring. The minimum input delay is the
clock-to-output time of an ASAP7 flop at the fast corner (34 ps, rounded down),
and the minimum output delay takes the hold time of the receiving flop as zero.
The following table gives the values.

===========================================  ============  ===========  ===========
Ports                                        Clock         Maximum      Minimum
===========================================  ============  ===========  ===========
core inputs (all but the APB inputs)         core_clock    333 ps       30 ps
core outputs, ``o_irq`` included             core_clock    333 ps       0 ps
``i_presetn``, ``i_psel`` to ``i_pprot``     apb_clock     2,000 ps     30 ps
``o_prdata``, ``o_pready``, ``o_pslverr``    apb_clock     2,000 ps     0 ps
===========================================  ============  ===========  ===========

The same file serves ``pk_fic`` and every unit. Only ``pk_fic`` and pk_regs have
the APB clock, so every port of the other units is a core port. At unit level the port delays are an estimate,
because a path between units is timed in full only when ``pk_fic`` is
synthesized.

2.2 Exceptions
--------------

The constraints contain exactly one timing exception. The following table gives
it with its reason.

=====================================  ================================================================
Exception                              Reason
=====================================  ================================================================
``set_clock_groups -asynchronous``     The APB side reaches the core only through the pk_sync
between core_clock and apb_clock       request and acknowledge flops and the data word of pk_cdc_req.
                                       That word is held stable for the synchronizer latency before
                                       the destination samples it, so no path between the clocks needs
                                       single-cycle timing.
=====================================  ================================================================

There is no false path, multicycle path or delay override. The reset input
``i_rst_n`` is timed like any other input.

3 Measurement
=============

``make synth UNIT=<unit> PROFILE=reduced`` runs the OpenROAD flow up to
``1_synth`` with the slang front end, then times the netlist at the slow corner
(WC, ASAP7 SS libraries at 0.63 V and 100 C) with ideal clocks and no wire
load. A unit is built with its default ``BUILD``, which the target checks is the
reduced fabric build. The RAM wrappers choose ASAP7 macros, which stay black
boxes with their Liberty timing. The macros have one timing view, which serves
both corners. The summary goes to
``build/synth/<unit>/timing_fabric_reduced.rpt``.

Synthesis leaves single gates driving hundreds of loads, which placement
buffers, so the target gives two figures. The first is the netlist as
synthesized. The second follows gain-based buffering and sizing by
``repair_design -pre_placement``, which changes no logic function and removes
the missing buffer trees from the figure. A path that still fails after repair is too deep,
and is handed to the unit's designer. Neither figure includes wire delay, so a
unit with less than about 200 ps of slack after repair is at risk in layout.

The flow stops any inferred memory over 4,096 bits. Six units hold wider flop
arrays (section 5), so their figures were measured with
``SYNTH_MEMORY_MAX_BITS=65536`` given to ``make synth``. That setting only
lets those arrays through as flops, as they would be in any case. The plain
target fails on those units until their arrays are split or moved behind the
RAM wrappers.

4 Results
=========

The following table gives the units of the reduced fabric build, each measured
by ``make synth UNIT=<unit> PROFILE=reduced``. Cells count the standard cells
and macros of the synthesized netlist, and area is their total in square
micrometres. Slack is the worst setup slack in picoseconds at the slow corner.
The failing count is the number of endpoints with negative slack after repair.

=================  ==========  =======  =========  ===========  ==========  ========
Unit               Cells       Macros   Area       Slack        Slack       Failing
                                        (um2)      (netlist)    (repaired)
=================  ==========  =======  =========  ===========  ==========  ========
pk_ing_rx          111,246     28       22,752     +169.8       +160.3      0
pk_buf             210,558     136      143,875    +356.8       +624.1      0
pk_voq             56,612      78       28,941     -151.0       +345.7      0
pk_ing_sched       52,813      0        6,980      +340.6       +167.3      0
pk_seg             93,870      0        12,581     +683.2       +596.6      0
pk_ftx             534,432     213      97,938     -788.0       +133.5      0
pk_frx             1,073,803   0        152,440    +357.4       +261.0      0
pk_reo             226,505     40       80,460     -939.3       -1,201.8    15,427
pk_egr_tx          342,543     58       139,830    +430.2       +397.0      0
pk_egr_sched       154,068     32       28,355     -212.5       +43.7       0
pk_ctl             43,903      0        5,946      +613.2       +522.2      0
pk_regs            28,918      0        4,042      +836.1       +792.8      0
=================  ==========  =======  =========  ===========  ==========  ========

Flop storage dominates the two link units. pk_frx holds 212,170 flops, most of
them in the per-lane receive stage RAMs of 16 words by 128 bits, which stay
under the macro limit one lane at a time. pk_ftx holds 98,118 flops, most of
them in whole-cell FIFOs.

The library modules are timed inside their users. The worst path into
``pk_page_mem`` has +673.5 ps in pk_buf and +589.0 ps in pk_egr_tx after repair,
and the worst path out of it +699.7 ps in pk_buf. ``pk_crc32_step`` ends the
worst path of pk_ftx and pk_frx in the CRC register (+145.2 ps and +261.0 ps),
both from input ports. ``pk_realign`` has no user yet and has not been timed.

4.1 Failing and marginal paths
------------------------------

The following table lists the paths that fail after repair or pass by less
than 200 ps with a long register-to-register path. Levels count the cells
between the two flops, buffers excluded.

============  =============================  ============================  ======  ==========
Unit          Start                          End                           Levels  Slack (ps)
============  =============================  ============================  ======  ==========
pk_reo        ``u_fetch.u_items`` read side  ``u_parse.loss_pending_r``    44      -1,201.8
pk_reo        ``u_fetch.u_items`` read side  ``u_slots`` free list         26      -802.7
pk_reo        ``u_ctx`` state                ``u_ctx.rec_r`` via u_walk    25      -668.9
pk_reo        ``u_ctx`` state                ``u_ctx.abs_stamp_r``         22      -577.9
pk_egr_sched  ``d2_ptr_r``                   ``deficit_r``                 21      +43.7
pk_ing_rx     ``u_pool.hit_r``               ``u_pool.aside_r``            19      +160.3
pk_ing_sched  ``p2_r`` (``issue_voq``)       lane FIFOs ``g_lane.u_fifo``  16      +167.3
============  =============================  ============================  ======  ==========

In pk_reo, ``pk_reo_parse`` takes an item at the head of the fetch FIFO and in
the same cycle selects the byte window at its cursor from the 1,024-bit word,
decodes the packet header, compares the header offset against the cursor,
subtracts the packet indices for the loss count, and adds that count into
``loss_pending_r``. The free-list push of ``pk_reo_slots`` depends on the same
step. The second group runs from the context state through the walk decision of
``pk_reo_walk`` back into the context record in one cycle, and also fails at
``u_walk.pending_r`` (-534.5 ps). In pk_ing_rx the pool lookup encodes the
one-hot hit, selects the slot minimum, compares it and writes the slot with an
add in one stage. In pk_egr_sched the DWRR step selects the deficit at the
pointer, compares it, searches for the next active class, selects that deficit,
adds the quantum and writes the result into the 4,352-bit deficit array in one
stage.

5 Arrays over the flow limit
============================

The following table lists the flop arrays over 4,096 bits that stop the plain
``make synth``. None of them sits behind a RAM wrapper.

=============  ================================================  ============  =======
Unit           Array                                             Words x bits  Bits
=============  ================================================  ============  =======
pk_ing_rx      ``u_data.mem_r`` (pk_fifo)                        8 x 1,024     8,192
pk_buf         ``u_rd.u_out.mem_r`` (pk_fifo)                    8 x 1,070     8,560
pk_ftx         ``u_lb_queue.mem_r`` (pk_fifo)                    8 x 2,060     16,480
pk_ftx         ``slot_data_r`` of 5 pk_fifo_ram queues           4 x 2,060     8,240
pk_ftx         ``mem_r`` of 5 two-entry pk_fifo                  2 x 2,060     4,120
pk_frx         ``u_data_out.mem_r`` (pk_fifo)                    4 x 2,057     8,228
pk_reo         ``u_fetch.u_items.mem_r`` (pk_fifo)               4 x 1,240     4,960
pk_egr_tx      ``u_data_fifo.mem_r`` (pk_fifo)                   6 x 1,024     6,144
pk_egr_tx      ``u_read.u_out_fifo.mem_r`` (pk_fifo)             8 x 1,053     8,424
pk_egr_tx      ``u_queue.head_r``, ``u_queue.tail_r``            256 x 20      5,120
=============  ================================================  ============  =======

6 Not run
=========

The following items have not been measured.

==================================  ==============================================================
Item                                Reason
==================================  ==============================================================
``pk_fic``, reduced and full        The units of the reduced build add up to about 2.9 million
                                    cells. The one flat run reached 4.9 GB before the host ran out
                                    of memory, and the whole design needs more than the 8 GB
                                    allowed for one job.
Full profile of the units           A unit takes only its default build. The full profile is
                                    reached through ``pk_fic``.
Mesh build                          as for the full profile
Hold and the fast corner            need clock trees, so they belong to layout
Layout (``make pnr``)               not run. Every unit but pk_regs is over 40,000 cells.
==================================  ==============================================================

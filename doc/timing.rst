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

``make synth UNIT=<unit> PROFILE=<reduced|full>`` runs the OpenROAD flow up to
``1_synth`` with the slang front end, then times the netlist at the slow corner
(WC, ASAP7 SS libraries at 0.63 V and 100 C) with ideal clocks and no wire
load. A unit is built with its default ``BUILD``. The target defines
``PK_UNIT_PROFILE_FULL`` for the full profile, which makes that default the full
fabric build, and checks that the default is the fabric build of the profile asked
for. The RAM wrappers choose ASAP7 macros, which stay black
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

The target takes a lock in the build folder, so one synthesis runs at a time on a
machine, and caps its virtual memory at 16 GB (``SYNTH_MEMORY_KB``), so that a large
unit fails alone instead of exhausting the machine.

The flow stops any inferred memory over 4,096 bits. Every array of that size sits
behind the RAM wrappers, so every figure below comes from the plain target at the
flow's limit, which each summary states.

4 Results
=========

The following table gives every unit of the fabric build at both profiles, each
measured by ``make synth UNIT=<unit> PROFILE=<profile>``. Cells count the standard
cells and macros of the synthesized netlist. Slack is the worst setup slack in
picoseconds at the slow corner, as synthesized and after repair. The cell target
applies to the reduced profile (about 60,000, so that ``make pnr`` can take each unit
alone on one machine), and the slack target is 200 ps after repair at both profiles.
The remark says where a figure predates the unit's present RTL.

==============  =========  ======  ==========  ==========  =======  ======  ==========  ========================
Unit            Reduced    Macros  Slack       Slack       Full     Macros  Slack       Remark
                cells              (netlist)   (repaired)  cells    (full)  (full,
                                                                            repaired)
==============  =========  ======  ==========  ==========  =======  ======  ==========  ========================
pk_ing_rx       42,772     57      +400.7      +273.6      85,988   283     +198.8      full misses the slack
                                                                                        by 1.2 ps
pk_buf          64,709     268     -333.4      +530.3      169,578  1,889   +446.6      over the cell target;
                                                                                        full run on an
                                                                                        intermediate version
pk_voq          53,624     83      -41.7       +225.0      111,853  746     +218.5
pk_ing_sched    51,319     0       +669.0      +563.5      46,359   56      +335.0      full before the reset
                                                                                        gate was removed
pk_seg          57,784     1       +739.2      +656.4      63,462   8       +492.9      full before the reset
                                                                                        gates were removed
pk_ftx          54,210     49      +174.2      +377.3      178,649  113     +337.8
pk_frx          57,774     104     -527.3      +444.4      121,901  192     +321.2
pk_reo          93,398     106     -78.4       +240.1      not run                      over the cell target
pk_egr_tx       62,330     237     -568.4      +310.9      70,086   347     +313.3      just over the cell
                                                                                        target
pk_egr_sched    61,291     108     -1,658.1    +338.0      117,611  787     +164.4      just over the cell
                                                                                        target; full misses
                                                                                        the slack
pk_ctl          42,744     2       +599.3      +463.9      120,806  2       +264.6
pk_regs         30,395     0       +835.7      +792.6      41,008   0       +792.6
==============  =========  ======  ==========  ==========  =======  ======  ==========  ========================

Moving storage into macros took the reduced units from about 2.9 million cells to
about 0.67 million. pk_frx fell from 1,073,803 cells and pk_ftx from 534,432. pk_reo
went from 173,539 cells before its rework to 141,119 and now 93,398, with no path
over 20 logic levels after repair. The following table lists the
register groups whose worst path after repair has more than 20 logic levels.

==============  =======  ======  =======  ====================================================
Unit            Profile  Levels  Slack    Path and reason
==============  =======  ======  =======  ====================================================
pk_egr_sched    full     21      +164.4   second stage of the source search, through the
                                          reset check of the source found, to the read
                                          enables of the 768 table macros
pk_ing_rx       full     23, 24  +198.8   admission stage C5 (VOQ and user fields) into the
                                          multicast descriptor and page counts, and the pool
                                          tree (24 levels, +250.7); not yet analysed
pk_ing_rx       reduced  21      +273.6   pool leaf into the pool tree
pk_voq          full     22      +218.5   credit stage C4 into the credit table write data,
                                          and the forwarded word into the three-operand
                                          balance sum (+244.8), where the stage picks one
                                          of seven sources
pk_voq          reduced  21      +225.0   the forwarded word into the balance sum
==============  =======  ======  =======  ====================================================

Large negative slack as synthesized comes from unbuffered fanout of one register
to many macro pins or flops (for example the table-clear flags), which repair
buffers. Neither figure includes wire delay.

4.1 Misses
----------

The following table lists the units that miss a target, with the reason the
designers give. Each is also in the known-issues list.

==============  ====================================================================
Unit            Reason
==============  ====================================================================
pk_buf          a 1,027-bit skid on the write input, added so that the write ready
                comes from a flop, costs about 8,000 cells (64,709 against 56,719
                before). Its allocator offer depends on the read port, so the ready
                has no exact next-cycle form without it.
pk_reo          the 1,024-bit rotation and merge, the slot bank select, the
                per-context flags (about 14,500 cells, eight times more at the full
                profile), the context table pipeline with its turn entries (about
                16,000) and the walker (about 8,000). The turn entries (4 records)
                and the write history (3 records) stay in flops, because several
                ports update them in one cycle. The full profile has not been run.
pk_egr_tx       62,330 cells at the reduced profile. The shared page memory takes about
                19,000 of them, the 256 queue levels about 9,000 and the output and
                skid registers with their selects about 8,000. An intermediate
                version, in which the pop selection fed all 256 queue levels, missed
                200 ps at both profiles (+171.1 reduced, +128.8 full). That change
                was reverted, and the final RTL meets 200 ps at both profiles.
pk_ing_rx       at the full profile the admission stage C5 reaches the multicast
                descriptor and page counts in 23 and 24 levels (+198.8 ps), measured
                after the ready was computed from the next state of its conditions.
pk_egr_sched    61,291 cells at the reduced profile with banked VOQ tables. At the
                full profile the source search reaches the table read enables
                through the reset check in 21 levels (+164.4 ps). Reading the tables
                whenever a decision arrives, or a pipelined bank decode, is the
                likely fix.
==============  ====================================================================

5 Not run
=========

The following items have not been measured.

==================================  ==============================================================
Item                                Reason
==================================  ==============================================================
``pk_fic``, reduced and full        not run, because pk_reo, pk_egr_sched, pk_buf and pk_egr_tx
                                    are not yet within the unit targets
Full profile of pk_reo              not run, the reduced unit is over the cell target
Units after their last change       see the remarks in section 4
Mesh build                          reached only through ``pk_fic``
Hold and the fast corner            need clock trees, so they belong to layout
Layout (``make pnr``)               not run
==================================  ==============================================================

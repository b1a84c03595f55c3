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
A figure marked with a commit was measured on that commit, before the unit's last
change.

==============  =========  ======  ==========  ==========  =======  ======  ==========  ====================
Unit            Reduced    Macros  Slack       Slack       Full     Macros  Slack       Remark
                cells              (netlist)   (repaired)  cells    (full)  (full,
                                                                            repaired)
==============  =========  ======  ==========  ==========  =======  ======  ==========  ====================
pk_ing_rx       42,521     57      +61.5       +404.7      86,199   283     +335.5      both on fa99001
pk_buf          56,719     268     -530.1      +473.1      not run
pk_voq          53,809     83      -52.7       +352.3      111,977  746     +330.5      one full path of 21
                                                                                        levels
pk_ing_sched    52,112     0       +466.3      +342.0      46,359   56      +335.0      reduced on fa99001
pk_seg          57,734     1       +741.5      +616.7      63,462   8       +492.9
pk_ftx          63,486     49      -326.0      +333.7      201,732  113     +312.9      over the cell target
pk_frx          54,501     104     -1,043.3    +538.6      119,030  192     +375.1
pk_reo          173,539    49      +257.9      +236.2      not run                      reduced on fa99001,
                                                                                        over the cell target
pk_egr_tx       99,081     232     -103.1      +308.7      186,160  362     +203.9      full on d8e8fdf; over
                                                                                        the cell target
pk_egr_sched    63,956     109     -1,767.5    +300.7      171,357  788     +247.0      over the cell target
pk_ctl          44,270     0       +514.4      +447.9      stopped                      full stopped after
                                                                                        55 minutes
pk_regs         30,395     0       +835.7      +792.6      41,008   0       +792.6
==============  =========  ======  ==========  ==========  =======  ======  ==========  ====================

The earlier design added up to about 2.9 million cells at the reduced profile, with
pk_frx at 1,073,803 and pk_ftx at 534,432 cells, and pk_reo failed by 1,201.8 ps. The
units now add up to about 1.0 million cells, and every measured unit meets 600 MHz
with at least 200 ps after repair at both profiles. pk_voq has one path of 21
levels at the full profile (the credit word's issue stage into its balance sum,
+368.1 ps), where the stage picks one of seven sources.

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
pk_buf          meets the cell target with the page memory on fakeram7_2048x39, whose
                area is larger than the 256x256 macros it replaced. The full profile
                has not been run.
pk_ftx          per-link transmit prefetch, control buffer and CRC step, and the
                store's lane output registers and 16-to-1 lane select. The full
                profile meets the clock with each queue head registered with its
                device's link mask.
pk_reo          beat-wide registers and their selects: data queue, parser run
                register, aligner rotation, residue and output skid. The input skid
                now holds a record instead of the cell and the four bank output
                registers became one, which removes 6,868 flops. The new RTL has not
                been through ``make synth``.
pk_egr_tx       the page memory, the output FIFO of 1,024-bit words, and the 3-bit
                level per queue that the port selection reads all at once. The
                reduced profile fell from 269,330 to 99,081 cells and the full
                profile from 286,549 to 186,160.
pk_egr_sched    three VOQ tables split by writer, with the row select of each
                4,096-entry table over 32 macro rows.
pk_ctl          at the full profile the setup-source tables and the peer table are
                flops behind indexed selects (about 100,000 generic gates), and
                technology mapping did not finish in 55 minutes.
==============  ====================================================================

5 Not run
=========

The following items have not been measured.

==================================  ==============================================================
Item                                Reason
==================================  ==============================================================
``pk_fic``, reduced and full        not run. The units of the reduced build add up to about
                                    1.0 million cells, most of them in pk_egr_tx and pk_reo.
Full profile of pk_buf, pk_reo      see the table in section 4
and pk_ctl
Mesh build                          reached only through ``pk_fic``
Hold and the fast corner            need clock trees, so they belong to layout
Layout (``make pnr``)               not run
==================================  ==============================================================

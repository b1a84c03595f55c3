=======================
Pukaki-FIC Timing
=======================

1 Clocks
========

Pukaki-FIC runs its whole datapath on the core clock ``i_clk`` at 600 MHz on
ASAP7. The APB port has its own clock ``i_pclk``, which the specification allows
to run at any rate up to that of ``i_clk`` (interface specification, section 8).
The only paths between the two clocks are the crossings of pk_regs. The following
table gives the clocks as ``syn/constraint.sdc`` declares them.

==============  ========  ===========  =========  =============================================
Clock           Port      Period       Frequency  Basis
==============  ========  ===========  =========  =============================================
``core_clock``  i_clk     1,667 ps     600 MHz    requirement for the ASAP7 reference flow
``apb_clock``   i_pclk    1,667 ps     600 MHz    fastest ``i_pclk`` the specification allows
==============  ========  ===========  =========  =============================================

A stage is designed to hold one 32-bit add and its muxing at the slow corner. The
following table gives the budget of one period.

==================================  =========
Part of the period                  Budget
==================================  =========
32-bit add                          1,100 ps
Selection, clock-to-output, setup   400 ps
Clock uncertainty (setup)           167 ps
==================================  =========

The clock is never relaxed to make a unit pass. A path that fails is fixed in the
RTL.

2 Constraints
=============

2.1 Clocks
----------

Until layout builds the clock trees, each clock is ideal, with the uncertainty and
slew in the following table. The setup uncertainty is the share of the period
budget above, and it applies to every path within one clock. The hold uncertainty
and the slew are assumptions for a clock tree on ASAP7 and serve layout, because
``make synth`` times setup only.

==========================  ==========  ==============================================
Value                       Setting     Applies to
==========================  ==========  ==============================================
Setup uncertainty           167 ps      both clocks
Hold uncertainty            30 ps       both clocks
Clock slew at the flops     40 ps       both clocks, ideal
==========================  ==========  ==============================================

2.2 Ports
---------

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
``i_presetn``, ``i_psel`` to ``i_pprot``     apb_clock     333 ps       30 ps
``o_prdata``, ``o_pready``, ``o_pslverr``    apb_clock     333 ps       0 ps
===========================================  ============  ===========  ===========

Every input other than a clock is driven by an ASAP7 ``BUFx2_ASAP7_75t_R``, and
every output drives 2.0 fF, about four standard cell inputs.

The same file serves ``pk_fic`` and every unit. Only ``pk_fic`` and pk_regs have
the APB clock, so every port of the other units is a core port. At unit level the
port delays are an estimate, because a path between units is timed in full only
when ``pk_fic`` is synthesized.

2.3 Exceptions
--------------

The clocks are asynchronous. Each pk_cdc_req loads its data word in the same
source cycle as its request toggle, and the destination reads the word only after
the toggle has passed its synchronizer, at least three destination cycles later.
The word must therefore settle within that latency, and the bits that enter the
synchronizers must arrive within one cycle of each other. The following table
gives the exceptions with their reasons.

=============================================  ================================================================
Exception                                      Reason
=============================================  ================================================================
``set_max_delay 1667 -ignore_clock_latency``   Bounds every path from core_clock to apb_clock to one
from core_clock to apb_clock                   destination period, clock latency excluded, which keeps the
                                               response word and the synchronizer inputs within the
                                               synchronizer latency. OpenSTA has no ``-datapath_only``, and
                                               this is its equivalent.
``set_max_delay 1667 -ignore_clock_latency``   The same bound from apb_clock to core_clock, for the request
from apb_clock to core_clock                   word and the synchronizer inputs of the core side.
``set_false_path -hold``                       A hold check between edges of unrelated clocks has no meaning.
between the clocks, both ways                  The synchronizers take the metastability, and the data word
                                               is read only after them.
=============================================  ================================================================

There is no other false path, multicycle path or delay override. The reset input
``i_rst_n`` is timed like any other input. The clock pairs of the summary
(section 3) show the crossing paths with their bound.

3 Measurement
=============

``make synth UNIT=<unit> PROFILE=<reduced|full>`` runs the OpenROAD flow up to
``1_synth`` with the slang front end, then times the netlist at the slow corner
(WC, ASAP7 SS libraries at 0.63 V and 100 C) with ideal clocks and no wire
load, with the uncertainty, drive and load of section 2. A unit is built with its
default ``BUILD``. The target defines
``PK_UNIT_PROFILE_FULL`` for the full profile, which makes that default the full
fabric build, and checks that the default is the fabric build of the profile asked
for. The RAM wrappers choose ASAP7 macros, which stay black
boxes with their Liberty timing. The macros have one timing view, which serves
both corners. The summary goes to
``build/synth/<unit>/timing_fabric_reduced.rpt``.

Synthesis leaves single gates driving hundreds of loads, which placement
buffers, so the target gives two figures. The first is the netlist as
synthesized. The second follows the port buffers that the flow inserts before
placement (``buffer_ports``) and gain-based buffering and sizing by
``repair_design -pre_placement``, both without the platform's dont-use cells.
They change no logic function and together remove the missing buffer
trees from the figure. A path that still fails after repair is too deep,
and is handed to the unit's designer. Neither figure includes wire delay, so a
unit with less than about 200 ps of slack after repair is at risk in layout.
Where a design has both clocks, the summary also gives the endpoints and the
worst slack after repair for each pair of clocks, and the worst crossing path of
each direction in full.

The target takes a lock in the build folder, so one synthesis runs at a time on a
machine, and caps its virtual memory at 16 GB (``SYNTH_MEMORY_KB``), so that a large
unit fails alone instead of exhausting the machine.

The flow stops any inferred memory over 4,096 bits. Every array of that size sits
behind the RAM wrappers, so every figure below comes from the plain target at the
flow's limit, which each summary states.

4 Results
=========

Every figure below was measured by ``make synth UNIT=<unit> PROFILE=<profile>`` on the
fabric build. Cells count the standard cells and macros of the synthesized netlist,
flops the flip-flops among them. Slack is the worst setup slack in picoseconds at the
slow corner, as synthesized and after repair. The cell target applies to the reduced
profile (about 60,000, so that layout can take each unit alone on one machine), and
the slack target is 200 ps after repair at both profiles.

4.1 Present constraints
-----------------------

The following table gives every unit measured with the constraints of section 2 at
the reduced profile. The commit is the one whose RTL each run measured. Since then
pk_ctl was changed by 1ae7494 and fb5b7d2 and pk_regs by 2d67766, and the package and
the library by 2d67766, fb5b7d2 and 5e3ddba, so every row but those of pk_ing_rx,
pk_buf, pk_ing_sched, pk_seg and pk_ftx predates the present package. Every unit meets 600
MHz after repair, and five miss the 200 ps target (section 4.3).

==============  =======  =======  ======  ======  ==========  ==========  ==============================
Unit            Commit   Cells    Flops   Macros  Slack       Slack       Worst path after repair
                                                  (netlist)   (repaired)
==============  =======  =======  ======  ======  ==========  ==========  ==============================
pk_ing_rx       21e83f9  52,658   9,243   57      +365.5      +253.7      admission slot delta into the
                                                                          pool count, 10 levels
pk_buf          333700e  60,285   8,674   277     -295.4      +184.5      burst input into the dequeue's
                                                                          burst check, 13 levels
pk_voq          81605fb  54,230   9,235   107     -179.1      +92.8       forwarded C2 word into the C3
                                                                          balance sum, 14 levels
pk_ing_sched    b956d50  57,052   9,100   0       +512.4      +381.1      parking walker into the link
                                                                          RAM read word, 11 levels
pk_seg          5c9b148  49,888   7,975   1       +624.6      +616.1      peer reset input into the
                                                                          device generations, 7 levels
pk_ftx          fb71b6d  51,319   6,959   179     -39.5       +365.4      link ready input into the
                                                                          credit frame CRC, 12 levels
pk_frx          05d4c77  57,774   14,909  104     -691.6      +256.4      cell ready input into the
                                                                          rotation base, 13 levels
pk_reo          25641c9  81,656   11,138  106     -258.5      +18.3       link-table read data into the
                                                                          walker's delta, 21 levels
pk_egr_tx       a85cf2d  52,184   8,216   237     -243.7      +154.7      queue occupancy level into
                                                                          itself, 17 levels
pk_egr_sched    8bc919d  57,192   9,560   114     -1,729.2    +152.4      accounting A4 forwarding hit
                                                                          into the arrival table write
                                                                          data, 19 levels
pk_ctl          05d4c77  41,836   7,263   2       +420.3      +342.8      core reset input to the
                                                                          control valid output, 1 level
pk_regs         1d4a11b  30,297   5,075   0       +787.6      +704.1      statistics counter increment,
                                                                          10 levels
total                    646,371
==============  =======  =======  ======  ======  ==========  ==========  ==============================

The following table gives pk_regs by pair of clocks after repair. Every path within
the APB clock is timed at 1,667 ps, and every crossing path is timed against the
bound of section 2.3.

=============================  =========  ========  =============================================
Launch to capture              Endpoints  Slack     Worst path
=============================  =========  ========  =============================================
core_clock to core_clock       6,994      +704.1    statistics counter increment
apb_clock to apb_clock         205        +894.9    ``i_penable`` into the APB request register
apb_clock to core_clock        61         +1,311.4  request data word into the core side's decode
core_clock to apb_clock        39         +1,481.8  core up flag into its APB synchronizer
=============================  =========  ========  =============================================

The following table gives the units measured with the same constraints at the full
profile. Every one meets 600 MHz after repair, and pk_egr_sched misses the 200 ps
target (section 4.3).

==============  =======  =======  ======  ======  ==========  ==========  ==============================
Unit            Commit   Cells    Flops   Macros  Slack       Slack       Worst path after repair
                                                  (netlist)   (repaired)
==============  =======  =======  ======  ======  ==========  ==========  ==============================
pk_buf          333700e  183,501  10,490  1,889   -8,696.4    +219.1      burst input into the dequeue's
                                                                          burst check, 14 levels
pk_ing_sched    b956d50  72,970   8,755   56      -17.8       +380.6      stage 2 into the queued bits,
                                                                          13 levels
pk_seg          5c9b148  61,807   9,440   8       +389.5      +431.4      peer reset input into the
                                                                          device generations, 7 levels
pk_ftx          f1844d2  200,540  18,326  370     -669.3      +250.3      free slot map into itself
                                                                          (map clear), 14 levels
pk_egr_sched    8bc919d  112,687  13,889  791     -23,790.4   +98.5       reservation request input
                                                                          into the registered port
                                                                          rate, 12 levels
==============  =======  =======  ======  ======  ==========  ==========  ==============================

4.2 Earlier constraints
-----------------------

The figures of this section were measured before the constraints of section 2,
with the APB clock at 10,000 ps, the two clocks in asynchronous clock groups, and
no clock uncertainty, slew, input drive or output load. Their repair neither
buffered the ports nor kept out the dont-use cells. At the reduced profile the
figures of section 4.1 replace them. At the full profile they are the only figures
of every unit but those of the full-profile table of section 4.1. The following
table gives the reduced profile.

==============  =======  ======  ======  ===========  ==========  ==========  ==========================
Unit            Cells    Flops   Macros  Area (um2)   Slack       Slack       Remark
                                                      (netlist)   (repaired)
==============  =======  ======  ======  ===========  ==========  ==========  ==========================
pk_ing_rx       45,127   8,258   57      17,168.8     +20.6       +486.0
pk_buf          49,844   7,625   268     403,737.1    -118.1      +558.2
pk_voq          53,624   9,317   83      30,130.8     -41.7       +225.0      21 levels (table below)
pk_ing_sched    51,319   8,422   0       6,831.4      +669.0      +563.5
pk_seg          57,784   9,434   1       8,210.4      +739.2      +656.4
pk_ftx          54,210   10,570  49      18,707.4     +174.2      +377.3
pk_frx          57,774   14,909  104     23,214.8     -527.3      +444.4
pk_reo          81,918   11,148  106     68,601.5     -620.4      +237.9      over the cell target
pk_egr_tx       52,184   8,216   237     391,385.8    -62.4       +321.3
pk_egr_sched    50,981   8,431   108     36,393.1     -1,739.2    +287.6
pk_ctl          42,744   7,263   2       6,058.3      +599.3      +463.9
pk_regs         30,297   5,075   0       4,218.7      +958.6      +910.7
total           627,806
==============  =======  ======  ======  ===========  ==========  ==========  ==========================

The following table gives the full profile.

==============  =======  ======  ======  ===========  ==========  ==========  ==========================
Unit            Cells    Flops   Macros  Area (um2)   Slack       Slack       Remark
                                                      (netlist)   (repaired)
==============  =======  ======  ======  ===========  ==========  ==========  ==========================
pk_ing_rx       87,852   13,421  283     85,177.0     -2,746.0    +397.6
pk_buf          159,404  8,507   1,889   1,856,051.0  -7,629.9    +547.1
pk_voq          111,853  9,913   746     217,849.4    -9,026.1    +218.5      22 levels (table below)
pk_ing_sched    47,139   6,868   56      21,573.5     -55.6       +313.1
pk_seg          63,058   10,336  8       10,854.1     +281.9      +406.1
pk_ftx          178,649  24,437  113     46,480.4     +61.7       +337.8
pk_frx          121,901  28,939  192     50,693.5     -2,648.9    +321.2
pk_reo          201,219  24,789  265     166,839.6    -2,466.1    -14.2       misses the slack (table
                                                                              below)
pk_egr_tx       60,002   8,537   347     422,403.7    -1,669.2    +248.9
pk_egr_sched    103,591  12,367  787     230,089.5    -18,822.4   +290.4
pk_ctl          120,806  15,396  2       15,782.0     +426.0      +264.6
pk_regs         40,753   6,783   0       5,715.2      +988.1      +911.7
==============  =======  ======  ======  ===========  ==========  ==========  ==========================

The pk_ctl figures predate the change that keeps the epochs across a peer-loss
declaration, which removed two assignments. The figures of pk_ing_rx, pk_buf,
pk_voq, pk_seg, pk_reo and pk_egr_sched predate later changes to their RTL, among
them the member list base added to the enqueue request between pk_ing_rx and pk_voq. Moving storage into macros took the reduced units from about 2.9 million
cells to about 0.63 million. The following table lists the register groups whose worst
path after repair has more than 20 logic levels.

==============  =======  ======  =======  ====================================================
Unit            Profile  Levels  Slack    Path and reason
==============  =======  ======  =======  ====================================================
pk_reo          full     25      -14.2    link-table read data into the walker's delta; the
                                          loss search's any-expired flags reach the parser
                                          inputs in 21 levels (+83.2 to +124.6)
pk_voq          full     22      +218.5   credit stage C4 into the credit table write data,
                                          and the forwarded word into the three-operand
                                          balance sum (+244.8), where the stage picks one
                                          of seven sources
pk_voq          reduced  21      +225.0   the forwarded word into the balance sum
==============  =======  ======  =======  ====================================================

Large negative slack as synthesized comes from unbuffered fanout of one register
to many macro pins or flops (for example the table-clear flags), which repair
buffers. Neither figure includes wire delay.

4.3 Misses
----------

The following table lists the units that miss a target, with the failing path and
the reason the designers give where there is one. Figures are after repair. Each is
also in the known-issues list.

==============  ====================================================================
Unit            Path and reason
==============  ====================================================================
pk_reo          81,656 cells at the reduced profile after a second attempt (93,398
                before it). The aligner takes about 27,000 cells, of which the
                1,024-bit rotation is about 17,000, because each two-way select maps
                to about 2.4 cells per bit. The read side takes about 12,000, the
                context pipeline with its three turn entries and two history records
                about 11,000, the per-context flags about 10,000, the parser about
                8,000 and the walker about 7,000. The turn entries and the write
                history stay in flops because several ports update them in one
                cycle. Moving them into 1R1W RAMs with a bypass and a cheaper
                rotation are the next steps. With the present constraints the
                reduced profile keeps 18.3 ps of slack, short of the 200 ps target,
                on the path from the link-table read data into the walker's delta
                (21 levels), with the context pipeline's owner stage into the slot
                free list next (+74.6, 20 levels). At the full profile, with the
                earlier constraints, the unit has 201,219 cells and misses the clock
                by 14.2 ps on the same walker path (25 levels).
pk_egr_sched    98.5 ps at the full profile, from the reservation request input
                into the registered port rate (12 levels), with the settle queue's
                head pointer into the read enables of the VOQ table macros next
                (+102.7, 16 levels). The reduced profile keeps 152.4 ps, from the
                forwarding hit of accounting stage A4 into the arrival table write
                data (19 levels), a path whose RTL is unchanged since the run on
                1ae7494 that kept 206.2 ps. The bitmap's mark select, which missed
                the clock at the full profile by 18.0 ps on 1ae7494, now gives
                +678.0 ps into the active flags (pk_egr_sched document, section 9).
pk_buf          184.5 ps at the reduced profile, from the burst input into the
                dequeue's burst check (13 levels), which at unit level carries
                the estimated port budget of section 2.2.
pk_voq          92.8 ps at the reduced profile, from the forwarded C2 word
                (``u_credit.c2_fwd``) into the C3 balance sum (14 levels), of
                which about 500 ps is buffering of the forwarding select's
                fanout. The head pointer of the credit-in stage's idle queue
                (``u_cin.u_idle_q``) into the write pointer of the report queue
                follows (+109.8, 21 levels), and the resend queue's count has
                +155.8 (21 levels).
pk_egr_tx       154.7 ps at the reduced profile, on the update of the queue
                occupancy level (17 levels), with the level into the queue stage
                next (+163.7, 17 levels).
==============  ====================================================================

5 Not run
=========

The following items have not been measured.

==================================  ==============================================================
Item                                Reason
==================================  ==============================================================
``pk_fic``, reduced and full        not run, because pk_reo is not yet within the unit cell target
Mesh build                          reached only through ``pk_fic``
Present constraints, full profile   run only for the units of the full-profile table of section 4.1.
                                    The other figures of section 4.2 predate the constraints of
                                    section 2.
Hold and the fast corner            need clock trees, so they belong to layout
Layout (``make pnr``)               not run. ``make pnr UNIT=<unit>`` lays out one unit at the
                                    reduced profile with the stock OpenROAD flow, from the same
                                    configuration and constraints, through detailed route. A
                                    unit takes an hour or more and most of the machine's memory.
==================================  ==============================================================

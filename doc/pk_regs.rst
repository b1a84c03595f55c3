==================================
pk_regs Registers and Statistics
==================================

1 Function
==========

pk_regs is the APB4 slave of the block. It holds the configuration registers that
every unit reads, issues the VOQ flush and guaranteed-flow commands, reaches the
large tables of the other units through a table window, counts the statistics
events of every unit, and raises the interrupt. The register map is the one of the
Pukaki-FIC Register Reference, and the C header ``sw/pk_fic_regs.h`` gives the same
map to software.

The APB port runs on ``i_pclk`` and ``i_presetn``. Everything it controls lives in
the core domain (``i_clk``, ``i_rst_n``), so every access crosses into the core
domain, is performed there and crosses back. Configuration, counters and interrupt
state are reset by ``i_rst_n`` only.

2 Ports
=======

The ports are those of the ``u_regs`` instance in ``pk_fic``. The following table
lists them.

================================  ===  ======================  ==============================================
Port                              Dir  Type                    Use
================================  ===  ======================  ==============================================
``i_pclk``, ``i_presetn``         in   clock, reset            APB domain, synchronous active-low reset
``i_psel`` to ``i_pprot``         in   APB4                    ``i_pprot`` is ignored
``o_prdata``, ``o_pready``,       out  APB4                    registered, ``o_pready`` is a one-cycle pulse
``o_pslverr``
``o_irq``                         out  level, ``i_clk``        high while any enabled cause is set
``o_cfg``                         out  ``regs_cfg_t``          configuration registers, core domain flops
``o_cmd``                         out  ``regs_cmd_t``          one-cycle flush and setup commands
``o_tbl_valid``, ``o_tbl_req``    out  ``tbl_req_t``           one-cycle table access
``i_tbl_rsp``                     in   ``tbl_rsp_t``           first answer after the access is taken
``i_link_up``                     in   ``LINKS`` bits          ``LINK_UP`` and the link-down cause
``i_free_pages``,                 in   counts                  ``FREE_PAGES``, ``FREE_DESCS``,
``i_free_descs``,                                              ``REO_FREE_SLOTS``
``i_reo_free_slots``
``i_peer_synced``                 in   ``DEVICES`` bits        ``PEER_SYNCED``
``i_setup_rsp_valid/rsp``         in   ``rsv_rsp_t``           ``SETUP_STATUS`` and the setup-done cause
``i_*_stats``                     in   one struct per unit     event pulses, one counter per field
================================  ===  ======================  ==============================================

Every output is a flop or a constant. ``o_tbl_valid``, both command valids and
``o_irq`` are cleared at the first rising edge of ``i_clk`` at which ``i_rst_n`` is low,
and stay low until the reset ends. ``o_pready`` and ``o_pslverr`` are cleared at the
first rising edge of ``i_pclk`` at which ``i_presetn`` is low. A command or table pulse
in the cycle before that edge reaches units that share the core reset, and they
ignore it.

3 Microarchitecture
===================

3.1 Clock crossing
------------------

The APB side captures an access at its setup phase and hands it to a ``pk_cdc_req``
crossing as one 53-bit word (write, address, data, strobes). The core side performs
it and returns a 33-bit answer (error, read data) through a second ``pk_cdc_req``.
The APB side completes the access with ``o_pready`` when the answer arrives. One
access is in flight at a time, as APB allows. An access takes about ten
``i_pclk`` cycles at 100 MHz with the core at 600 MHz.

Each side also publishes an up flag, and the other side echoes it back. Every flag
and echo is a flop of its own domain read through a two-stage ``pk_sync``. The
following table gives the four crossing levels.

=================  =========  ==================================================================
Flag               Domain     Meaning
=================  =========  ==================================================================
``core_up_r``      core       low in core reset, rises only after the echo shows that the APB
                              side has seen it low
``core_seen_r``    APB        echo of ``core_up_r`` as the APB side sees it
``apb_up_r``       APB        low in APB reset, rises only after the echo shows that the core
                              has seen it low
``apb_seen_r``     core       echo of ``apb_up_r`` as the core sees it
=================  =========  ==================================================================

A side therefore never comes up before the other side has noticed its reset, even
if the reset was too short to be sampled. The echo synchronizers reset to one, so
only a low echo really sent by the other side counts.

3.2 APB side
------------

The APB state machine has four states. The following table gives them.

==========  =======================================================================
State       Action
==========  =======================================================================
IDLE        waits for a setup phase and captures the access
CHECK       waits until ``apb_up_r`` is high, then offers the access if the core is
            seen up, else waits up to 16 ``i_pclk`` cycles for it and then completes
            with PSLVERR
REQ         offers the access to the crossing; if the core goes down before the
            crossing takes it, the offer is withdrawn and the access returns to CHECK
WAIT        completes with the answer, or with PSLVERR if the core goes down first
==========  =======================================================================

``o_pready``, ``o_pslverr`` and ``o_prdata`` are registered. Read data is zero on
errors and on writes. An answer that arrives in IDLE belongs to an access that a core
reset already ended and is dropped.

3.3 Core side
-------------

The access engine takes one request at a time through five states. The following
table gives them.

==========  =======================================================================
State       Action
==========  =======================================================================
IDLE        takes a request while the core sees the APB side up; drops a request
            that arrives before ``core_up_r`` is high, because it was sent before a
            core reset
EXEC        one cycle: performs the write or the command, registers the read data
            of each register group, and issues a table access
RESULT      one cycle: merges the group read data and the error into the answer
TABLE       waits for ``i_tbl_rsp.valid`` or the table timeout
RESP        offers the answer to the crossing, or drops it (see section 4)
==========  =======================================================================

The request is held in a register for the whole access, so each stage decodes from
flops. A stage holds at most a 14-bit address compare with a byte merge, a 32-bit
increment, or one 160-to-1 read multiplexer, which fits the 600 MHz clock.

3.4 Register storage
--------------------

Every register is a flop. The following table gives the storage.

==============================  ==============  ==============  ==========================================
Group                           Full            Reduced         Storage
==============================  ==============  ==============  ==========================================
Configuration (``o_cfg``)       1,948 bits      1,948 bits      one word per register, writable bits only
Commands, table, IRQ, status    about 470 bits  about 350 bits  named registers
Counters                        113 x 32 bits   65 x 32 bits    41 unit counters and 6 per link
==============================  ==============  ==============  ==========================================

A write merges the bytes selected by ``i_pstrb`` into the old value and keeps only
the writable bits. Read-only words (``ID``, ``BUILD``) are constants.

3.5 Counters
------------

Every statistics field is a one-cycle pulse, so every counter sees at most one event
per cycle, and events of different counters never share an adder. The events are
registered on entry, and each counter adds one in the next cycle, so an event is
counted two cycles after its pulse and no event is lost when all of them fire in
the same cycle. Two fields carry an amount instead of a pulse, the settled bytes
of pk_egr_sched and the packets that pk_seg discarded, and their counters
(``SCHED_SETTLED_BYTES``, ``SEG_PKT_DISCARDED``) add it. Counters wrap at 2^32 and
clear on core reset. A counter read returns the count of the execute cycle.

Per-link counters exist for the links of the build. The words of the other links
read zero. The following counters are added to the register map for statistics
fields it lacked: ``CTL_PROTOCOL_ERROR``, ``CTL_NO_ROUTE``, ``EGR_PKT_ABORTED`` and
``REO_DROP_RESET``.

3.6 Table window
----------------

A write of 1 (read) or 2 (write) to ``TBL_CMD`` issues ``o_tbl_valid`` for one cycle
with the table and entry of ``TBL_ADDR`` and the data of ``TBL_WDATA``, in the cycle
after the execute cycle. The first ``i_tbl_rsp.valid`` after that ends the access and
its data goes to ``TBL_RDATA``. Answers while no table access waits are ignored.
Units answer within 16 cycles, except during the table clear after a core reset,
when they hold the access until the clear ends. The timeout of the Register
Reference, section 3, is therefore twice the longest clear (twice the larger of
``BUILD.descriptors`` and ``BUILD.voqs``). A timer counts the cycles of the wait and
ends it with an error.

3.7 Interrupts
--------------

The causes and the events that set them are those of the Register Reference,
section 3. Events are registered before they set a cause, so a cause is set two
cycles after its event. The link-down event is a bit of ``i_link_up`` falling, from
the previous cycle's copy. ``o_irq`` is a flop, high one cycle after a set cause meets
a set enable bit.

4 Resets
========

4.1 Rules
---------

The two domains are reset independently, and each reset alone gives the outcome of
the tables below, whatever its length. A request is never performed twice, and never
after the reset that ended its access. The rules assume that ``i_pclk`` is no faster
than ``i_clk`` and that every reset of either domain starts at least 16 ``i_pclk``
cycles after the previous reset of either domain ended, as the interface
specification requires. Within that time both ``pk_cdc_req`` crossings are up
again. A source reset of a crossing that is still coming up (its up flag raised,
the echo not yet back) can leave a stale echo in flight, which would let the next
source session hand over a word that the destination then discards. The
assertion ``a_src_reset_spacing`` of ``pk_cdc_req`` flags such a reset while the
destination is out of reset. A core reset must last at least four ``i_pclk`` cycles for an access that
starts in the first cycle after it to complete normally, because the APB side must
see the reset before it ends. After a shorter core reset such an access can end
with PSLVERR and no effect.

4.2 APB reset
-------------

The core sees an APB reset at the second rising edge of ``i_clk`` after the first
rising edge of ``i_pclk`` at which ``i_presetn`` is low. A request is performed at the
latest at that edge, so its effect (configuration change, command pulse or table
request) appears within three ``i_clk`` cycles of that ``i_pclk`` edge, or never.
The following table gives the outcome for each point of the access at which
``i_presetn`` can fall.

===================================================  ==========================================================
Point of the access                                  Outcome
===================================================  ==========================================================
before the setup phase, or in CHECK                  nothing has left the APB side, no effect
offered to the request crossing, not taken           the crossing is reset with the APB side, no effect
taken by the request crossing, not yet in the core   delivered at most once while the core still sees the APB
                                                     side up, else discarded by the crossing
delivered, core not yet taken it                     not taken once the core sees the reset, and withdrawn by
                                                     the crossing, no effect
taken by the core, before its execute cycle          performed only if the execute cycle comes before the
                                                     core sees the reset, else dropped with no effect
performed, table access waiting                      the table access ends normally or by timeout in the core,
                                                     ``TBL_RDATA`` is updated, the answer is dropped
answer waiting or offered to the answer crossing     dropped when the core sees the reset
answer taken by the answer crossing                  discarded by the crossing, whose APB side is in reset
answer delivered, ``o_pready`` due                   the APB side is reset and the master sees no completion
===================================================  ==========================================================

Configuration, tables, counters and interrupt state are kept. After the reset the
APB side waits until the core has seen it low (about two ``i_pclk`` and three
``i_clk`` cycles) and until the core has finished an abandoned table access. The
first access after the reset, even one whose setup phase is in the first cycle,
then completes normally.

4.3 Core reset
--------------

The APB side sees a core reset two or three ``i_pclk`` cycles after ``i_rst_n`` falls.
The following table gives the outcome for each point of an access at which
``i_rst_n`` can fall.

===================================================  ==========================================================
Point of the access                                  Outcome
===================================================  ==========================================================
before the setup phase, or in CHECK                  the access waits up to 16 ``i_pclk`` cycles for the core
                                                     and completes normally if it comes up, else PSLVERR, no
                                                     effect
offered to the request crossing, not taken           withdrawn and treated as in CHECK, so it is offered again
                                                     once the core is up, or ends with PSLVERR
taken by the request crossing, not yet in the core   discarded by the crossing's core side, which is in reset,
                                                     or dropped by the core before ``core_up_r`` rises,
                                                     PSLVERR
anywhere in the core, answer not yet sent            the engine is reset and every effect of the access is
                                                     cleared with the rest of the core state, PSLVERR
answer taken by the answer crossing                  delivered at most once within three ``i_pclk`` cycles,
                                                     else discarded: the access completes normally if the
                                                     answer arrives before the APB side sees the reset, else
                                                     PSLVERR, and the core state is reset either way
===================================================  ==========================================================

Every access made while the APB side sees the core in reset completes with PSLVERR
and has no effect. The core side comes up three ``i_clk`` cycles after ``i_rst_n``
rises, and the APB side sees it two or three ``i_pclk`` cycles later. An access that
starts in the first ``i_pclk`` cycle after ``i_rst_n`` rises waits for this and
completes normally. A table access in the table clear that follows a core reset
completes when the clear ends.

5 Requests that meet
====================

Accesses are serial, so two accesses never meet. The following cases meet a
register with an event from the core.

- A write of one to an ``IRQ_STATUS`` bit and an event of that cause in the same
  cycle: the bit stays set.
- A ``SETUP_CMD`` write and a setup answer in the same cycle: the answer is kept and
  ``SETUP_STATUS`` bit 31 is set.
- A counter read and events of that counter: the read returns the count of its
  execute cycle, which includes events up to two cycles earlier.
- A status read returns its input as it was one cycle before the execute cycle.
- A configuration write changes ``o_cfg`` in the cycle after its execute cycle, before
  the APB access completes.

6 Assertions
============

The unit checks that ``o_pready`` is a one-cycle pulse in an access phase, that
``o_pslverr`` comes only with it, that an offered request or answer does not change,
that a request is offered only while the APB side is up, that the core takes a
request only when idle and never answers an abandoned access, that a table request
is a single pulse issued in a table access, that one access gives at most one
command, and that no command, table request or interrupt leaves after the first
clock edge of a core reset.
Each ``pk_cdc_req`` checks the reset spacing of section 4.1.

7 Synthesis
===========

The following table gives the figures of ``make synth UNIT=pk_regs PROFILE=reduced``
and ``make synth UNIT=pk_regs PROFILE=full`` at 600 MHz, slow corner, without wire
delay. The full profile has per-link counters for twelve links instead of four and
synchronized status for 128 devices instead of 16.

==========================  ==============  ==============
Figure                      Reduced         Full
==========================  ==============  ==============
Cells                       30,297          40,753
Macros                      0               0
Flops                       5,075           6,783
Setup slack, netlist        +958.6 ps       +988.1 ps
Setup slack, repaired       +910.7 ps       +911.7 ps
Failing endpoints           0               0
Deepest register group      10 levels       9 levels
==========================  ==============  ==============

The worst paths after repair run from the access engine (``state_r``, ``req_r``)
into the configuration words and the read data, and the deepest is the counter
increment. In the reduced netlist every output bit is driven by exactly one flop
and by no input port, which was checked on the synthesized netlist with the
timing tool.

8 Verification
==============

The unit testbench (``dv/unit/pk_regs``) runs the unit under Verilator with a 600 MHz
core clock and a 100, 333 or 588 MHz APB clock of random phase, from random flop
values, against a model of the Register Reference written in the testbench. The
following table gives the tests.

==============  ==============================================================================
Test            Checks
==============  ==============================================================================
regs            reset values, random writes with random strobes, read back, ``o_cfg`` fields
                against the model, read-only and write-only registers, core reset
unmapped        random unmapped and misaligned offsets: PSLVERR, zero data, no effect
table           table window against a table owner model with 1 to 16 cycles of delay,
                refused commands and tables, the timeout and its bound, flush and setup
                commands, flushes beyond the build
counters        reads under load within the model's bounds, every field firing every
                cycle, exact counts after the load stops, status registers, core reset
irq             causes, enables, ``o_irq``, write-one-to-clear with strobes, a set and a
                clear in one cycle, ``SETUP_STATUS``
apb_reset       600 APB resets of one to eight cycles at random times during writes,
                commands, table accesses and reads, half of them while the core works
                on the access: at most once, never late, first access in the first
                cycle after the reset
core_reset      400 core resets from one core cycle long at random times: completion,
                PSLVERR, effects cleared, no effect after the reset unless the access
                completed normally; 40 resets of at least four APB cycles, each followed
                by an access in its first cycle; accesses during reset
==============  ==============================================================================

The reset tests count the state of each side that every reset meets, and fail if a
state was never met. With a 100 MHz APB clock a request reaches the core and
passes its execute and result states less than one APB cycle after it is sent, so
an APB reset meets those states, and the answer state, rarely or never. Only the
runs with a faster APB clock require them.
``make -C dv/unit/pk_regs`` makes 24 runs over both profiles, and all of them pass.
Counter wrap at 2^32 is not simulated.

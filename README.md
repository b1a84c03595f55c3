# Pukaki-FIC

Pukaki-FIC is a 400 Gb/s fabric interface controller in SystemVerilog. It sits on a
router line card between the packet processor and the fabric SerDes. Packets from a
1,024-bit AXI4-Stream are stored once in a paged ingress buffer under virtual output
queues, sent only against 2 KiB credits issued by the destination's egress scheduler,
packed into CRC-protected cells of 64 to 256 bytes and sprayed over the fabric links.
At the far end the cells are put back in order per reorder context, the packets are
reassembled and queued per egress port and class.

```
 host AXI4-S in                                                       LINKS x 128-bit TX
 ─────────────► pk_ing_rx ──► pk_buf ──► pk_seg ──► pk_ftx ───────────────────────►
                    │          ▲   ▲                  ▲  │ loopback
                    ▼          │   │                  │  ▼
                 pk_voq ──► pk_ing_sched            pk_ctl ◄──► pk_egr_sched
                    ▲                                 ▲              ▲
                    └──────────── credits ────────────┤              │ occupancy
 host AXI4-S out                                      │              │
 ◄───────────── pk_egr_tx ◄── pk_reo ◄── pk_frx ◄─────┴──────────────┴─────────────
                                                                      LINKS x 128-bit RX
 APB4 ──► pk_regs (configuration, tables, counters, interrupts) ──► every unit
```

## Builds

One source gives four builds, chosen by the `pk_fic` parameters `TOPOLOGY`
(0 fabric, 1 mesh) and `PROFILE` (0 full, 1 reduced). Each has a file list in
`rtl/`: `pk_fic_fabric_full.f`, `pk_fic_fabric_reduced.f`, `pk_fic_mesh_full.f`
and `pk_fic_mesh_reduced.f`. The full profile has 8,192 VOQs, a 4 MiB ingress
buffer, 12 links and 128 devices. The reduced profile has 1,024 VOQs, a 256 KiB
ingress buffer, 4 links and 16 devices, and is the profile of the top-level tests.

## Features

The following features are built and driven by the top-level tests, except where
the known issues say otherwise.

- Host AXI4-Stream ingress and egress at one packet start per cycle, per-port xoff
  with at most six packets of a port starting after its xoff is sampled.
- Mapping table, admission with dynamic per-class thresholds and nested rooms per
  destination device and VOQ port, reserved minimums with a set-aside pool, drops
  counted by cause.
- Paged ingress buffer on four banks of one-port macros, VOQ lists as interleaved
  sub-lists, reference-counted page chains for multicast replicas, dequeue bursts and
  VOQ flush.
- Multicast replicated at the ingress by group list, with a per-class descriptor
  limit, and groups rewritten under traffic.
- VOQ credit state split by writer, credits taken in the cycle they arrive by a
  per-VOQ credit count, owed flow status and returns, OFF repair and ON walker, idle
  credit return, peer resets without a stall through per-device generations.
- Two-level ingress scheduler with parking of devices that are not ready.
- Cell packing with packet headers across cell boundaries, per-context sequence
  numbers, epochs and packet indexes.
- Spraying over links with reachability learning, side queues for partly reachable
  devices, link-level credits with lost-cell resync, CRC-32, internal loopback.
  Cells are stored once in word-lane macros on both sides of the links.
- Reorder per context with cut-through release, loss timeout with arrival stamps,
  realignment to byte 0.
- Egress buffer with an open page chain per context, 32 x 8 port queues, occupancy
  counted in allocated pages.
- Credit scheduler with port shapers, pause, reserved token-bucket flows first, DWRR
  over classes, round-robin over a source bitmap, and credit accounting split by
  writer, with probes and settles that retire the charge of cells and credit messages
  lost on the way, a page factor that bounds the pages outstanding credit can take,
  and an overdraft right carried by the credit message, so that a VOQ is charged a
  whole last packet only while a packet may overdraw its balance.
- Control plane with coalesced control cells, the credit epoch, Sync with epochs,
  peer-loss declaration and resynchronization, and the guaranteed-flow setup, refuse
  and release handshake, all model-checked with rumur.
- Mesh build with four links per peer group and no fabric element.
- APB4 registers with a clock crossing, table window, counters and interrupts.
  The C header is `sw/pk_fic_regs.h`.

## Running

The test command is `make ci`, which runs `make lint`, `make elab`, `make test` and
`make mutants`. `.ci/run` installs the Debian packages it needs and calls it. The
tools are Verilator 5.052, slang, Yosys with `read_slang`, eqy, a C compiler with zlib,
and ccache, through which the Verilator builds of `make ci` compile.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on all four builds, waivers in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and the top-level testbench in `dv/tb/`: two fabric devices, two mesh devices, two devices on the macro models and three fabric devices |
| `make mutants` | every row of the mutant table `dv/mutants/mutants.tsv`, each applied to a copy and run against its test or proved equivalent by eqy |
| `make perf` | the target measurements at the full profile (not in CI, about half an hour to build) |
| `make model` | the rumur models in `dv/model/` (not in CI, needs the Debian package rumur) |
| `make synth UNIT=<unit>` | OpenROAD synthesis and timing of one unit at 600 MHz (not in CI), results in `doc/timing.rst` |
| `make pnr UNIT=<unit>` | OpenROAD layout of one unit at the reduced profile through detailed route (not in CI, not yet run) |

## Measured results

The targets are measured with two RTL devices; the reference-model peer devices are
not built. Each figure names the make target that measured it.

| Figure | Result | Measured by |
|---|---|---|
| Lint, all four builds | clean (Verilator `-Wall`, slang `-Weverything -Werror`) | `make lint` |
| Elaboration, all four builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Ingress buffer, one VOQ of 64-byte packets | one packet per cycle | `make -C dv/unit/pk_buf` |
| Egress buffer, one queue of 64- and 128-byte packets | 2,000 packets in 2,000 cycles | `make -C dv/unit/pk_egr_tx` |
| Egress xoff | at most 6 packets start after xoff, the last by the seventh cycle | `make -C dv/unit/pk_egr_tx` |
| Credit scheduler, one port at reset values | 4,069 credits in 100,000 cycles against 4,068.9 at the port rate | `make -C dv/unit/pk_egr_sched` |
| Credit scheduler, 16 sources at 1:2:4:8, seven windows of 30,000 cycles | class 0 sources get 20 or 21 credits against a share of 20.3, worst +3.2 % (target 3 %, missed, listed) | `make -C dv/unit/pk_egr_sched` |
| Throughput, all-to-all, reduced profile: each device offered 400 Gb/s counting length plus 20 bytes a packet, the 256 VOQs of its own ports and classes taken in turn (class outer, port inner), registers at reset, one 6,000-cycle window from 3,000 cycles | the lower device of the two, through the loopback: 239.5 Gb/s at 64 B, 238.0 at 65, 288.7 at 101, 304.7 at 128, 215.0 at 129, 245.2 at 146, 372.1 at 256, 291.5 at 257, 400.0 at 1,500, 400.0 at 9,216 and 400.1 for the random mix; to both devices: 68.0 at 64 B, 193.6 at 256, 260.6 at 1,500 and 359.5 at 9,216 (target 400, missed) | `make test-top` (`perf_tput` seeds 47 to 49) |
| Throughput over 16 VOQs (four ports, four classes, raised thresholds), through the loopback, reduced profile | the lower device of the two, from zero and random state: 238.0 to 238.2 Gb/s at 64 B, 300.8 to 300.9 at 128 B, 377.8 to 378.3 at 256 B, 399.5 to 399.7 at 1,500 B, 398.9 to 399.5 at 9,216 B, 397.9 to 398.1 for a random mix (target 400, missed) | `make test-top` (`perf_tput` seed 41) |
| 129 and 146 bytes over 16 VOQs | 217.0 to 217.3 and 238.2 to 240.8 Gb/s, the lower device of the two from zero and random state, against host-bus limits of 357.6 and 398.4 | `make test-top` (`perf_tput` seed 42) |
| One reorder context, through the loopback | 397.9 to 398.4 Gb/s at 1,500 B and 194.9 to 195.4 Gb/s at 64 B, from both initial states (target 400, missed) | `make test-top` (`perf_context` seed 43) |
| Isolation, one of five egress ports blocked, 150 Gb/s per device in one class, each port's `PAUSE_THRESHOLD` a fifth of the egress buffer (52,428 bytes) | largest change of another port 0.69 % from zero state and 0.30 % from random state (seed 44). With all eight classes sent to every port the others change by -0.68 % at 60 Gb/s a port from zero state but by -1.33 % from random state (seed 451, missed, listed), by at most 0.19 % at 40 Gb/s a port (seed 453) and 0.31 % with both devices busy destinations (seed 452) (target under 1 %). At the reset threshold, the whole reduced egress buffer, no make target measures isolation | `make test-top` (`perf_isolation`) |
| Peer reset beside a healthy pair, three devices, 40 and 60 Gb/s each way between the pair | the pair's rates change by -0.50 to +0.66 % at 40 Gb/s and by -0.05 to +0.66 % at 60 Gb/s during and after the third device's reset, from both states (target under 1 %, met) | `make test-top` (`peer_reset_rate` seeds 51 to 53, `three.list`) |
| Fairness, eight sources at 1:2:4:8, one 30,000-cycle window | the sources get about 350 Gb/s together; classes 0 and 1 get 68.4 to 77.6 % of their share and device 2's class 2 gets 83.3 to 84.2 % (target 3 %, missed) | `make test-top` (`perf_fairness`) |
| Reserved flow of 80 Gb/s under 1.4:1 load | within 1,015 cycles against 820 + 1,200, but the port carries 346.6 to 346.8 Gb/s, so it is not overloaded | `make test-top` (`perf_reserved`) |
| Throughput, all-to-all, full profile, the same traffic with two successive 30,000-cycle windows from 33,000 cycles, measured before the overdraft right | lowest to highest of both devices and both windows, across the fabric (seed 62): 238.4 to 238.6 Gb/s at 64 B, 214.6 to 215.0 at 129, 235.5 to 236.3 at 146, 369.0 to 370.2 at 256, 383.2 to 420.0 at 1,500, 398.2 to 401.2 at 9,216 and 383.9 to 415.0 for the random mix of known issues, section 2; through the loopback (seed 67): 238.4 to 238.5 Gb/s at 64 B, 214.9 to 215.1 at 129, 237.2 to 237.8 at 146, 371.6 to 373.3 at 256, 397.7 to 416.4 at 1,500, 400.0 to 400.1 at 9,216 and 396.0 to 409.0 for the mix (target 400, missed in at least one window at every size) | `make -C dv/tb perf-build`, then `build/tb/full/Vtb_top +test=perf_tput +seed=62 +uniform +lens=64 +warmup=33000 +window=30000 +verilator+rand+reset+0` (`+seed=67 +to_own` through the loopback), and again with `+warmup=63000` |
| Throughput over 16 VOQs across the fabric, full profile | 239 to 386 Gb/s from 64 to 9,216 B, measured before the admission fix | `make perf` (`perf_tput` seeds 51 to 53) |
| Protocol models | pk_setup 34,844 states, pk_sync 670,001, pk_index 442,598 and pk_credit 5,468,694, no error | `make model` |
| Units at 600 MHz, reduced profile, present constraints (APB clock at 600 MHz, 167 ps clock uncertainty, input drive, output load) | 646,371 cells in all; every unit meets 600 MHz after repair; pk_reo (+18.3), pk_voq (+92.8), pk_egr_sched (+152.4), pk_egr_tx (+154.7) and pk_buf (+184.5) miss the 200 ps target; pk_reo (81,656) is over the unit target of about 60,000 cells | `make synth`, `doc/timing.rst` |
| Units at 600 MHz, full profile | with the present constraints pk_buf (+219.1), pk_ing_sched (+380.6) and pk_seg (+431.4) meet the 200 ps target after repair, pk_egr_sched (+98.5) and pk_ftx (+194.7) miss it; with the earlier constraints every other unit but pk_reo has at least 200 ps (smallest +218.5), and pk_reo misses the clock by 14.2 ps (201,219 cells) | `make synth`, `doc/timing.rst` |
| Two devices on the ASAP7 macro models | `main_random` passes with every RAM wrapper on the macro models | `make test-top` (`macros.list`) |
| Mutants | 35 rows: 31 killed, 2 proved equivalent by eqy, 2 waived | `make mutants` |
| CI wall time | 4,202 s for `make ci` on 8 cores in a clean clone, 661 passed and 67 known failures, the whole mutant table included (aim ten minutes, missed) | `.ci/run` |

## Known issues

`doc/known_issues.rst` lists every failing test with its reason, the targets and
features not yet shown, the mutant waivers, and the weaknesses found in design and
review. The main ones are these:

- The throughput target is missed under all-to-all traffic. With 400 Gb/s offered to
  the 256 VOQs of a device in turn, every register at reset, the egress sustains
  239.5 Gb/s at 64 bytes through the loopback at the reduced profile and 68.0 Gb/s
  at 64 bytes when each device sends to both (known issues, section 2, gives the
  conditions and every size). pk_reo's parser limits 64 bytes to about 238 Gb/s. In
  30,000-cycle windows the scheduler unit test gives a class 0 source 21 credits
  against a share of 20.3 in some windows (+3.2 %), so the fairness target is
  missed. Fairness and reserved-flow latency are measured at the top level with two
  devices only, which cannot load a port 4:1, and the reference-model peer devices
  are not built.
- A destination device that was served and then blocked keeps the pages it took
  while it drained, up to about two thirds of the pool, and the open port of a
  device with many blocked ports can be refused once the first packets of the
  blocked VOQs fill the device's room (known issues, section 5).
- Packets lost at a peer loss or reset
  are counted at the next packet header of their context, so a context that carries
  no later packet keeps its count pending, and a packet lost whole at the tail of an
  idle context is never counted (`peer_loss_tail` seeds 519 to 522).
- Isolation in all eight classes at 60 Gb/s a port from random state
  (`perf_isolation` seed 451) and `reset_core_one` seed 35 miss.
- Synthesis (`make synth`): with the present constraints five units keep less
  than the 200 ps target after repair at the reduced profile, pk_reo least
  (+18.3), and pk_reo is over 60,000 cells. pk_reo misses the clock by 14.2 ps at
  the full profile, measured with the earlier constraints. The whole pk_fic has
  not been synthesized, and layout (`make pnr`) has not been run.

## Documents

The specification is `doc/interface.rst` with `doc/registers.rst` and
`doc/control_protocol.rst`. Each unit has its own document in `doc/`.
`doc/design_review.rst` keeps the design review, `doc/verification.rst` the test plan
and the target measurements, and `doc/timing.rst` the synthesis results.

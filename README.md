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

The following features are built. The known issues below say which of them a
test does not yet cover.

- Host AXI4-Stream ingress and egress at one packet start per cycle, per-port xoff.
- Mapping table, admission with dynamic per-class thresholds, reserved minimums with
  a set-aside pool, drops counted by cause.
- Paged ingress buffer on four banks of one-port macros, VOQ lists as interleaved
  sub-lists, reference-counted page chains, dequeue bursts and VOQ flush.
- VOQ credit state split by writer, flow status with OFF repair and ON walker, idle
  credit return.
- Two-level ingress scheduler with parking of devices that are not ready.
- Cell packing with packet headers across cell boundaries, per-context sequence
  numbers, epochs and packet indexes.
- Spraying over links with reachability learning, side queues for partly reachable
  devices, link-level credits with lost-cell resync, CRC-32, internal loopback.
- Reorder per context with cut-through release, loss timeout with arrival stamps,
  realignment to byte 0.
- Egress buffer with an open page chain per context and 32 x 8 port queues.
- Credit scheduler with port shapers, pause, DWRR over classes, round-robin over a
  source bitmap and credit accounting.
- Control plane with coalesced control cells, Sync with epochs and the
  guaranteed-flow setup handshake, both model-checked with rumur.
- APB4 registers with a clock crossing, table window, 32-bit counters and interrupts.
  The C header is `sw/pk_fic_regs.h`.

## Running

The test command is `make ci`, which runs `make lint`, `make elab` and `make test`.
`.ci/run` installs the Debian packages it needs and calls it. The tools are
Verilator 5.052, slang, Yosys with `read_slang`, and a C compiler with zlib.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on all four builds, waivers in `rtl/lint/waivers.vlt` and the Makefile |
| `make elab` | Yosys reads each build and fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit testbench in `dv/unit/` and the two-device testbench in `dv/tb/` |
| `make model` | the rumur models in `dv/model/` (not in CI, needs the Debian package rumur) |
| `make synth UNIT=<unit>` | OpenROAD synthesis and timing of one unit at 600 MHz (not in CI), results in `doc/timing.rst` |

## Measured results

The customer's targets (throughput, fairness, reserved-flow latency, isolation) are
not yet measured at the top level. The following figures come from the unit
testbenches and the last full run.

| Figure | Result | Measured by |
|---|---|---|
| Lint, all four builds | clean (Verilator `-Wall`, slang `-Weverything -Werror`) | `make lint` |
| Elaboration, all four builds | no latch, loop, undriven or multiply driven net | `make elab` |
| Page memory, one write and one read per cycle | 20,000 writes and 20,000 reads in 20,000 cycles | `make -C dv/unit/pk_page_mem` |
| Ingress buffer, one VOQ of 64-byte packets | 256 packets in 256 consecutive cycles | `make -C dv/unit/pk_buf` |
| pk_seg, 101-byte packets | one cell per cycle, 1,000 cells for 1,000 packets | `make -C dv/unit/pk_link` |
| Reorder, one context | 0.73 beats per cycle, about 450 Gb/s | `make -C dv/unit/pk_reo` |
| Reorder, eight lost cells on one link | recovered in 1,621 cycles | `make -C dv/unit/pk_reo` |
| Credit scheduler, 16 sources at 1:2:4:8 | every source within one credit of its share over 200,000 cycles | `make -C dv/unit/pk_egr_sched` |
| Credit scheduler decision rate | one credit every 2 cycles | `make -C dv/unit/pk_egr_sched` |
| Protocol models | pk_setup 34,844 states, pk_sync 569,039 states, no error | `make model` |
| Top-level tests | see the known issues for the tests that fail | `make test-top` |
| CI run time | about 9 minutes on 8 cores | `.ci/run` |

## Known issues

`doc/known_issues.rst` lists every failing test with its reason, the targets and
features not yet shown, and the weaknesses found in design and review. The main
ones are these:

- Three top-level tests fail and run as known failures: credit of packets lost to
  the loss timeout is never retired at the egress scheduler (`crc_recovery`), credit
  held for an unreachable device blocks its own ports (`link_loss_all`), and a table
  read-back rule the specification does not settle (`regs`).
- No target is measured at the top level yet, and the mesh build and multicast are
  not simulated at the top level.
- Synthesis at 600 MHz (`make synth`, reduced profile, no wire delay): pk_reo misses
  by 1.2 ns, and the whole pk_fic has not been timed.

## Documents

The specification is `doc/interface.rst` with `doc/registers.rst` and
`doc/control_protocol.rst`. Each unit has its own document in `doc/`.
`doc/design_review.rst` keeps the design review, and `doc/verification.rst` the test
plan.

# Normanton-TM

Normanton-TM is a hierarchical egress packet scheduler for one 400 GbE port
of a SmartNIC. It schedules 65,536 flows under 1,024 tenants under 8 traffic
classes, with exact smallest-ranked-eligible selection at every level from
ordered lists kept in SRAM, WF2Q+ tags, per-flow pacing and per-tenant token
buckets, at one grant every two cycles of a 425 MHz clock.

```
 backlog events ──► nmt_evt ──► nmt_flowtab ◄──► nmt_vtime / nmt_shaper
                       │             │
                       ▼             ▼
            nmt_release (olist) ──► nmt_olist (flows) ◄── refill ──┐
                                     │                             │
 XOFF[7:0] ─sync─► nmt_root ◄── nmt_olist (tenants) ◄── nmt_sched ─┘
                       │                                   │
                       └──────────────► grant FIFO ──► grants
 completions ──► nmt_evt (bytes in flight)      AXI4-Lite ──► nmt_csr ──► nmt_ctl
```

## Status

The block is under construction. The table below lists the units and where
each one stands. The top level (`rtl/nmt_top.sv`) carries the final ports and
instances the units that are finished; the event, grant and completion ports
accept nothing until the main path is in place. `doc/known_issues.rst` lists
every feature not yet built, every failing test and every missed target.

| Unit | State |
|---|---|
| nmt_olist, nmt_pool | Built, own testbench against a C sorted-list model |
| nmt_csr | Built, in the top, unit test and top-level register tests |
| nmt_ram_1r1w, nmt_fifo, nmt_sync | Built, unit tests |
| nmt_root, nmt_vtime, nmt_shaper, nmt_flowtab | Built on their own with unit tests, not yet in the top |
| nmt_release, nmt_sched, nmt_evt, nmt_ctl | Not built |

## Features

- Ordered-list engine with 64-entry sorted sublists, 32-slot descriptor rows
  with exact summaries, wrap-safe 24-bit keys, PUSH, DEQ with the clamp,
  PUSH_DEQ, EXTRACT through a location table and DEQ_HEAD, one request
  accepted per cycle.
- AXI4-Lite register file with the 64.16 ns time base, slew without step,
  class configuration, command and result queues, error status with
  interrupt, and counters.
- C reference model of the whole hierarchy and independent fluid-share and
  token-bucket checkers, called over DPI-C.

## Measured results

The results below were measured by the make target named in each row. The
rate targets of the specification are one request per cycle for the list
engine and one grant per slot for the block; the block figure cannot be
measured until the main path is built.

| Figure | Target | Result |
|---|---|---|
| List-engine requests per cycle, one parent | `make rate-olist` | 0.045 (8,000 in 176,843 cycles; 0 replays, 841 bank stalls, 168,842 hazard stalls), target missed |
| List-engine requests per cycle, 64 parents | `make rate-olist` | 0.390 (8,000 in 20,524 cycles; 0 replays, 64 bank stalls, 14,885 hazard stalls), target missed |
| Full top (register file, root), slow corner after synthesis | `make synth` | 14,682 cells, worst setup slack +710.0 ps at 425 MHz |
| Register file, slow corner after synthesis | `make synth-unit-csr` | 33,813 cells, +714.0 ps |
| Reduced flow-list engine, slow corner after synthesis | `make synth-unit-olist` | 770,304 cells, 320 macros, +121.1 ps |
| Tag unit (64 tenants), slow corner after synthesis | `make synth-unit-vtime` | 65,191 cells, +668 ps |
| Shaper unit (64 tenants), slow corner after synthesis | `make synth-unit-shaper` | 53,412 cells, +837 ps |
| Reduced build layout (register file and root) | `make pnr` | 14,533 cells, all nets routed, 0 DRC, setup +532.7 / +750.5 ps and hold +79.6 / +32.8 ps at the slow / fast corner |
| Planted faults | `make mutants` | 30 rows: 27 killed, 1 proved equivalent by eqy, 2 waived as equivalent |

`make pnr` lays out the whole reduced build (4,096 flows, 64 tenants) from
one configuration and constraint file. It holds only the units that are in
the top so far; the list engine is too large to lay out yet (see the known
issues).

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and a
C compiler. The OpenROAD flow is needed only for `make synth` and `make pnr`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds and every unit, and the document parse check |
| `make elab` | Yosys elaboration with checks for latches, loops and undriven or multiply driven nets |
| `make test` | Every self-checking unit and top-level test |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv` |
| `make synth` | Full-size synthesis and timing on ASAP7 |
| `make pnr` | Reduced-size layout on ASAP7 (outside CI) |

The test command is:

```
make lint elab test
```

The full build (65,536 flows, 1,024 tenants) is `rtl/nmt_full.f`, and the
reduced build (4,096 flows, 64 tenants) is `rtl/nmt_reduced.f`, which defines
`NMT_REDUCED`. Software sees the block through `sw/nmt_regs.h`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Block specification: ports, protocols, registers, commands, scheduling, visibility, reset |
| `doc/olist.rst` | Ordered-list engine specification |
| `doc/test_plan.rst` | Test plan |
| `doc/design_review.rst` | Design-review cases, fixes and covering tests |
| `doc/synthesis.rst` | Synthesis and layout flow and results |
| `doc/known_issues.rst` | Features not built, failing tests and missed targets |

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

The results below were measured by the make target named in each row.

| Figure | Target | Result |
|---|---|---|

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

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

The block is under construction. Events, commands and completions enter
through `rtl/nmt_top.sv` and grants leave it at both build sizes, checked
grant by grant against the C reference model by the top-level tests, with
pacing and tenant shaping through the release list. The main path is exact
but slow: the scheduler applies commands, refill outcomes and decisions in
logical order, with events and refills in units beside it, and the list
engine runs its pipeline of stages A to W without sending any operation
back, and overlaps operations on one parent only while that parent holds a
single sublist that they cannot fill or empty. The real-time
scheduler that replaces the sequencer is specified cycle by cycle in
`doc/scheduler.rst` and is not built yet, apart from its class pending set
and the bound-entry deferral test.
`doc/known_issues.rst` lists every feature not yet built, every failing test
and every missed target.

| Unit | State |
|---|---|
| nmt_evt | Built, in the top; events checked and coalesced in their visibility cycle |
| nmt_sched | Built, in the top; logical-order sequencer with an event lane and a refill unit beside it (the real-time paths of the scheduler design are not built) |
| nmt_sched_pending | Class pending set, in the top; each class decision carries the best pending tenant of its class, and gives its slot to a plain push of an older pending tenant of equal rank |
| nmt_ctl | Built, in the top; every command has its effect (in the scheduler's command job, and for a flow moved in service or waiting at its post-grant event or release in the event lane) |
| nmt_olist, nmt_pool | Built, in the top as flow and tenant lists and in the release list, own testbench against a C sorted-list model and SymbiYosys proofs at small sizes; stages A to W with up to six compare lanes, row edits by masks, PUSH_DEQ, the bound entry and the EXTRACT option in one pass, borrows by a repair operation, nothing sent back; operations on one parent overlap only while it holds one sublist that they cannot fill or empty |
| nmt_release | Built, in the top, own testbench |
| nmt_csr, nmt_root, nmt_flowtab | Built, in the top, unit tests |
| nmt_vtime, nmt_shaper | Built with several request ports, one used in the top, unit tests |
| nmt_ready_weight | Built with unit tests, not in the top: tenant ready weight and a pipelined reciprocal for sigma_t, ahead of the rule that uses it |
| nmt_ram_1r1w, nmt_fifo, nmt_sync | Built, unit tests |

The flat-port tops `nmt_olist_flat`, `nmt_release_flat`,
`nmt_ready_weight_flat` and `nmt_ctl_flat` are lint and synthesis wrappers with
no behaviour of their own. Their ports carry the signals of the unit's
interfaces, and `nmt_release_flat`, which leaves the list engine outside, also
carries the engine's request and answer signals. `nmt_ctl_flat` is only linted,
and the command unit's behaviour is defined only through `nmt_top`, by the
block specification. The list engine and the release list have specifications
of their own, and the ready weight unit is described in Normanton-TM Tag,
Shaper and Flow-Table Units, section 8.

## Features

- Three-level hierarchy: strict priority over eight classes with pause,
  class shaping and in-flight limits, WF2Q+ over tenants and over flows with
  the clamp, the lagged class key and one committed head per tenant, and the
  refill and deferral rules of the block specification.
- Ordered-list engine with 64-entry sorted sublists, 32-slot descriptor rows
  with exact summaries, wrap-safe 24-bit keys, PUSH, DEQ with the clamp,
  PUSH_DEQ, a bound entry and an EXTRACT option on DEQ and PUSH_DEQ, EXTRACT
  through a location table and DEQ_HEAD.
- Release list with per-group buffers and a two-stage group-head selector,
  placing paced flows and shaped tenants in the logical timeline of the
  scheduler.
- AXI4-Lite register file with the 64.16 ns time base, slew without step,
  class configuration, command and result queues with exact effect cycles,
  command checks (weight limit, sigma rule, rate ranges), error status with
  interrupt, counters and the starvation alarm.
- C reference model of the whole hierarchy and independent fluid-share and
  token-bucket checkers, called over DPI-C.

## Measured results

The results below were measured by the make target named in each row. The
rate targets of the specification are one operation per slot on one parent
and one per cycle over many parents for the list engine, and one grant per
slot for the block.

| Figure | Target | Result |
|---|---|---|
| Block grants per slot, 4,096 flows over 64 tenants, a class-0 tenant re-keyed every 1,000 cycles | `make rate-top` | 0.0340 uniform, 0.0343 one tenant, 0.0338 dominant, target 1.0 missed |
| Block grants per slot, a quarter of the flows paced | `make rate-top-paced` | 0.0300, target 1.0 missed |
| Block grants per slot, 4,096 flows over 64 tenants, list engines replaced by the engine model, one command per 1,000 cycles | `make rate-top-model-command` | 0.0240, target 1.0 missed |
| The same with NOPs in place of the commands | `make rate-top-model-nop` | 0.0252, target 1.0 missed |
| Decisions per slot, 64 backlogged tenants in class 0, or over classes 0 to 3, engine model | `make test-top-one-per-slot` | 0.0238 and 0.0240, 9,792 and 9,790 of 10,031 slots without a decision, 5,907 and 5,892 of them explained by the counters, target 1.0 missed |
| Block grants in a window of coalesced events, 64 flows | `make rate-evt-coalesced` | 346 grants, evt_ready low in 324 cycles |
| List-engine operations per cycle, one parent, mixed weights | `make rate-olist` | 0.166, target 0.5 missed |
| List-engine operations per cycle, one parent, clamp-heavy | `make rate-olist` | 0.500, target 0.5 met |
| List-engine operations per cycle, 64 parents | `make rate-olist` | 0.982, target 1.0 missed |
| List-engine operations per cycle, one parent, both decision options | `make rate-olist` | 0.111, target 0.5 missed; perf_replay zero in every stream |
| List-engine and pool proofs at small sizes | `make formal` | Pool conservation unbounded passes; the bounded list proofs (35 and 32 steps) reached their 1,800-second limit at step 29 with no counterexample, undecided, so failed (outside CI) |
| Line and branch coverage of the RTL, reduced build | `make coverage` | 94.9% of lines, 88.5% of branches, target 90% missed (outside CI) |
| Full-size block, slow corner after synthesis | `make synth` | Not completed (see doc/synthesis.rst, section 5) |
| Unit layouts, every net routed, no DRC, setup and hold at both corners | `make pnr` | Not met: `make pnr-unit-csr` and `make pnr-unit-shaper` pass (worst slack +26.0 ps and +41.6 ps, fast-corner hold), `make pnr-unit-root` and `make pnr-unit-flowtab` fail, the other units not completed or not run |
| Reduced flow-list engine after synthesis | `make synth-unit-olist` | Not completed, target 250,000 cells not measured |
| Units after synthesis, slow corner, at their layout sizes | `make synth-unit-<unit>` | Worst setup slack from +56.1 ps (release) to +1,118.2 ps (flowtab), every unit whose synthesis completed; doc/synthesis.rst, section 4.1 |
| Planted faults | `make mutants` | 45 rows; the target fails unless every row is killed by its test, proved equivalent by eqy (m021) or waived (m017, m060) |

`make synth` synthesizes and times the whole block at full size. The block
is far larger than the flow can lay out on one machine here, so `make pnr`
lays out every unit on its own, at reduced sizes where a unit passes 40,000
cells, each with the one flow configuration and constraint file in `syn/`
(`PNR_JOBS` layouts at a time). The units, their sizes and the figures are
given in `doc/synthesis.rst`.

## Build and test

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Verible and a
C compiler. The OpenROAD flow is needed only for `make synth` and `make pnr`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both shipped builds and every unit, and the document parse check |
| `make elab` | Yosys elaboration with checks for latches, loops and undriven or multiply driven nets |
| `make test` | Every self-checking unit and top-level test |
| `make mutants` | Planted-fault runs from `dv/mutants/mutants.tsv` |
| `make formal` | SymbiYosys proofs of the list engine and the pool at small sizes (outside CI) |
| `make coverage` | Line, branch and cover-point coverage of the passing tests (outside CI) |
| `make synth` | Full-size synthesis and timing on ASAP7 |
| `make pnr` | Layout of every unit on ASAP7 (outside CI) |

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
| `doc/scheduler.rst` | Real-time scheduler design, path by path and cycle by cycle (not built yet) |
| `doc/pending.rst` | Class pending set unit |
| `doc/scheduler_units.rst` | Tag, shaper and flow-table units: request ports, latency, order and forwarding |
| `doc/test_plan.rst` | Test plan |
| `doc/design_review.rst` | Design-review cases, fixes and covering tests |
| `doc/synthesis.rst` | Synthesis and layout flow and results |
| `doc/known_issues.rst` | Features not built, failing tests and missed targets |

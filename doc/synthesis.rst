==================================
Normanton-TM Synthesis and Timing
==================================

1. Flow
=======

Every build runs through the stock OpenROAD flow in ``$FLOW_HOME`` on the
ASAP7 PDK, with RVT cells and one clock, ``clk``, at 425 MHz (2,353 ps). One
flow configuration (``syn/config.mk``) and one constraint file
(``syn/constraints.sdc``) serve the top level and the unit builds. The make
targets are listed in the following table.

============= ===================== ==================================== ===================
Target        Top                   Sources and parameters               Flow stages
============= ===================== ==================================== ===================
synth         nmt_top               ``rtl/nmt_full.f``                   synthesis
pnr           every unit below      as pnr-unit-<unit>                   synthesis to finish
synth-unit-   the unit's top        ``syn/units.f`` (``olist.f`` for     synthesis
<unit>                              olist) with the unit's parameters
pnr-unit-     the unit's top        as synth-unit-<unit>                 synthesis to finish
<unit>
stat-unit-    nmt_olist_flat        as synth-unit-olist                  synthesis with the
olist                                                                    hierarchy kept
============= ===================== ==================================== ===================

The whole block is far past the size that the flow lays out on the build
machines (about 30,000 cells an hour, and about 8 GB for the detailed
routing of the 38,000 cells of pnr-unit-csr), so make pnr lays out every unit on its own, at the reduced
sizes that the requirements allow past 40,000 cells, and make synth times
the whole block at full size after synthesis. The units and their layout
sizes are listed in the following table. A unit whose size shrinks with a
parameter is laid out with fewer flows or tenants than the reduced build,
which keeps every structure and stage of the unit. The list engine is laid
out with 16-entry sublists, which its parameters allow (Normanton-TM
Ordered-List Engine, section 2), and make synth times it with 64.

======= ===================== ===============================================
Unit    Top                   Parameters
======= ===================== ===============================================
olist   nmt_olist_flat        PARENTS=64, POOL_SIZE=576, LOC_DEPTH=4096,
                              ENTRIES=16
csr     nmt_csr               NUM_FLOWS=4096, NUM_TENANTS=64
vtime   nmt_vtime             NUM_TENANTS=16, PORTS=1 (the top uses one port)
shaper  nmt_shaper            NUM_TENANTS=16, PORTS=1 (the top uses one port)
release nmt_release_flat      NUM_FLOWS=4096, NUM_TENANTS=16
weight  nmt_ready_weight_flat NUM_FLOWS=1024, NUM_TENANTS=16
root    nmt_root              none
ctl     nmt_ctl_flat          NUM_FLOWS=4096, NUM_TENANTS=64
flowtab nmt_flowtab           NUM_FLOWS=1024, NUM_TENANTS=16
evt     nmt_evt               NUM_FLOWS=1024
sched   nmt_sched             NUM_FLOWS=4096, NUM_TENANTS=64
======= ===================== ===============================================

A unit top with interface ports takes each interface at its default
parameters, which are at least as wide as in nmt_top (for nmt_sched, 8 context
bits where the top uses 3, and a tenant-list parent of 10 bits where the top
uses 3).

The flow is called once per target, with the top, the file list and the
parameters on the command line. ``syn/config.mk`` expands the file list
(nested ``-f`` lists, ``+incdir+`` and ``+define+``) into the flow's source,
include and define settings. After the flow, ``syn/report.tcl`` loads the
result and writes ``summary_synth.txt`` or ``summary_final.txt`` into the
build folder, and the target prints it. Every output is written under
``build/syn/<build>/``, and make pnr writes each layout's flow output to
``flow.log`` there. make pnr runs PNR_JOBS layouts at a time (3 by default,
each with SYN_CORES threads) and lists each unit's sign-off line at the end.
The flow reruns a step only when its inputs are newer than its results, so a
build folder must be removed after a change to the configuration.

A synthesis target fails when a path has negative setup slack at the slow
corner. A layout target fails unless every net is routed, the router reports
no DRC violation, and setup and hold slack are not negative at both corners.
make pnr fails when any unit's layout fails.

2. Settings
===========

The flow settings that differ from the platform defaults are listed in the
following table.

====================== ================================ ======================================
Setting                Value                            Reason
====================== ================================ ======================================
SYNTH_HDL_FRONTEND     slang                            The RTL uses packages and interfaces.
SYNTH_ARGS             ``-noabc``                       Cells are mapped by the flow's own ABC
                                                        step, which is given the clock period.
SYNTH_SLANG_ARGS       ``--allow-toplevel-iface-ports`` Unit tops such as nmt_csr have
                       ``--no-implicit-memories``       interface ports. The unpacked arrays
                                                        outside the RAM wrapper are pipeline
                                                        registers and would fail the flow's
                                                        memory size check.
VERILOG_DEFINES        ``NMT_ASAP7_MACROS`` and the     nmt_ram_1r1w maps arrays over 4,096
                       defines of the file list         bits to the register-file macros.
ADDITIONAL_LEFS, LIBS  fakeregfile_128x64, 64x64 and    The macros that nmt_ram_1r1w uses.
                       32x46
ADDER_MAP_FILE         empty                            Adders are not mapped to the
                                                        platform's full-adder cells.
CORNER, CORNERS        WC, then WC and BC               Slow corner for synthesis, both
                                                        corners for repair and sign-off.
CORE_UTILIZATION       40 %                             Leaves room for hold buffers and for
                                                        the routing of wide buses.
MACRO_PLACE_HALO       2 um by 2 um
GDS_ALLOW_EMPTY        ``fake.*``                       The macros have no layout view.
SYNTH_CANONICALIZE_TCL ``syn/canonicalize.tcl``         Cuts row-wide cells into 64-bit
                                                        slices (``syn/elab_split.v``), because
                                                        the check pass inside synthesis costs
                                                        the square of a cell's port width.
SKIP_CTS_REPAIR_TIMING 1, with ``syn/cts_repair.tcl``   The repair after the clock tree runs
and POST_CTS_TCL                                        with the flow's margins but may add
                                                        buffers up to 80 % of the instances,
                                                        not 20 %, for the hold delay of a
                                                        unit's inputs (section 3.1).
====================== ================================ ======================================

Each macro ships one Liberty view, characterized at 0.7 V and 25 C, and the
same view is used at both corners. Timing at a macro pin is therefore only as
good as that view.

3. Constraints
==============

3.1 Clock and ports
-------------------

The port budget assumes that every neighbour of the block registers its side
of each port. The constraints on every port other than ``clk`` and ``xoff``
are listed in the following table.

======================= ========= ==========================================
Constraint              Value     Meaning
======================= ========= ==========================================
Clock period            2,353 ps  425 MHz
Input delay, maximum    706 ps    30 % of the period is spent outside
Input delay, minimum    20 ps     Fastest clock to output of a neighbour
Output delay, maximum   706 ps    30 % of the period is spent outside
Output delay, minimum   -20 ps    Hold time of the receiving flop
Input drive             BUFx2     Every data input, ``rst_n`` included
Output load             2 fF      Every output
======================= ========= ==========================================

A unit laid out alone takes every input from a port whose minimum delay is
counted from the ideal clock edge, while its own flops see the propagated
clock, a few hundred picoseconds later. Each input bit that reaches a flop
therefore needs that much hold delay, which the repair after the clock tree
adds as buffers (14,651 in pnr-unit-root).

3.2 Exceptions
--------------

The only timing exception is listed in the following table.

============================= ======== ========================================
Exception                     Value    Reason
============================= ======== ========================================
Maximum delay from ``xoff``   2,353 ps The pause inputs are asynchronous, so
to the first stage of                  their input delays are zero and the
nmt_sync, ignoring clock               bound starts at the pin. Within one
latency                                period, a change at the pin is captured
                                       by the edge that ends its cycle or by
                                       the next one, which keeps the pause
                                       reaction time of the Normanton-TM Block
                                       Specification, section 3.5.
============================= ======== ========================================

The hold check from ``xoff`` is kept, with a minimum input delay of zero, so
that a change after an edge is never captured by that edge.

4. Results
==========

4.1 Synthesis
-------------

Synthesis leaves the ports and the high-fanout nets, among them the reset
and the addresses and enables of the RAM macros, unbuffered. Before a
synthesis report is made, the ports are buffered and the nets get buffer
trees without placement (``buffer_ports`` and ``repair_design
-pre_placement``), as the flow does at global placement, because a
160-pin macro address would otherwise show about 2.5 ns of delay. The
buffers exist only in the report session, so the cell counts are those of
the synthesized netlist. Timing is taken at the slow corner with ideal
clocks and no wire load. The figures are given in the following table,
with the sizes of section 1.

================== ========= ========== ====== ========== ============================
Target             Cells     Flip-flops Macros Worst      Note
                                               setup
                                               slack (ps)
================== ========= ========== ====== ========== ============================
synth              --        --         --     --         Not completed (section 5)
synth-unit-olist   --        --         --     --         Not completed (section 5)
synth-unit-csr     34,323    4,878      0      +602.4     ``rst_n`` to ``axil.bvalid``
synth-unit-ctl     51,434    5,413      34     +404.8     ``listing_lag`` to the
                                                          alarm flops
synth-unit-evt     86,833    14,647     8      +194.3
synth-unit-flowtab 23,112    2,066      224    +1,118.2
synth-unit-release 186,298   13,906     0      +56.1      list time to the group
                                                          buffer head, 58 cells
synth-unit-root    69,165    5,894      0      +313.3     ``rst_n`` to the in-flight
                                                          counts
synth-unit-sched   55,928    7,443      5      +132.0     refill head to the
                                                          flow-list request, 38 cells
synth-unit-shaper  53,324    13,195     0      +746.1
synth-unit-vtime   74,136    12,840     0      +548.6     ``rst_n`` to ``rsp_valid``
synth-unit-weight  39,089    4,039      16     +1,039.6
================== ========= ========== ====== ========== ============================

Every path has positive slack, but nmt_release (+56.1 ps) and nmt_sched
(+132.0 ps) leave less than the wire delay that a layout adds. In
nmt_release the list-time decision of the front still reaches the removal
choice of the group buffer in one cycle, and in nmt_sched the flow-list
request is computed from the refill head pointer in the cycle it leaves.
The register file and the command unit were taken after the starvation
alarm left nmt_ctl from a flop, and the scheduler after its pending-set
counter pulse did the same. The register file was not synthesized again
after that last change, which moved the counter's input flop into
nmt_sched. At 16 tenants
the tag and shaper tables stay below the macro threshold and are built from
flops.

4.2 Flow-list engine area
-------------------------

The reduced flow-list instance (synth-unit-olist) must synthesize to at most
250,000 standard cells plus RAM macros, with no negative setup slack at the
slow corner. Its cell count and slack are not known (section 5).

4.3 Layout
----------

Timing of a layout is taken on the routed design with extracted parasitics
and propagated clocks. The layouts that finished are given in the following
table. Every net is routed and the router reports no DRC violation in both.

=============== ======== ======== ======== ======== ======== ============
Target          WC setup WC hold  BC setup BC hold  Cells    Fill and tap
                (ps)     (ps)     (ps)     (ps)              cells
=============== ======== ======== ======== ======== ======== ============
pnr-unit-csr    +174.7   +53.3    +548.2   +26.0    38,103   52,202
pnr-unit-shaper +844.4   +85.5    +896.5   +41.6    51,432   93,889
=============== ======== ======== ======== ======== ======== ============

The worst setup paths of both run from ``rst_n`` to the reset-gated ready
and valid outputs. pnr-unit-csr was run before the starvation alarm left
nmt_ctl from a flop, which changed nmt_csr, and has not been run since.
Both were run before the flow's synthesis cut the row-wide cells and before
the repair after the clock tree took its larger share, neither of which
touches these units, which hold no row-wide cell and met hold with the
flow's own repair.

The other layouts failed or were not run, as section 5 gives.

5. Not run or not met
=====================

The following builds did not finish, failed or were not run.

=================== ==========================================================
Item                State
=================== ==========================================================
synth               Not completed. The first run was stopped after 20 minutes
                    in the check pass of synthesis on the full-size list
                    engines (the row-wide cells are now cut first), and the
                    second was killed out of memory after 17 minutes of
                    synthesis, at 10.6 GB, while layouts ran beside it. The
                    third read and cut the design in 20 minutes (3.8 GB)
                    and was stopped after 19 minutes of synthesis, in its
                    coarse optimization at 10.1 GB, to leave the memory to
                    the test runs of the landing.
pnr-unit-root       Failed. After the clock tree, 3,741 inputs needed up to
                    349 ps of hold delay. With the flow's repair the resizer
                    stopped at its share of buffers with -108.6 ps of hold
                    slack left. With the repair of ``syn/cts_repair.tcl``
                    hold was met with 14,651 buffers (+0.028 ps), and the
                    detailed placement that follows failed (DPL-0036).
pnr-unit-flowtab    Failed. The power grid could not be laid through the
                    channels between the 224 macros (PDN-0179) with a halo of
                    2 um, and with a halo of 5 um the cells no longer fit
                    beside the macros (MPL-0065). A run with a halo of 3 um
                    passed both, and after the clock tree 3,093 hold
                    violations were left at up to -834.3 ps on the flops
                    that take the macros' read data (stage1_data), which
                    the repair could not mend. The configuration keeps the
                    2 um halo.
pnr-unit-weight     Not completed. The detailed routing was killed out of
                    memory at 12.3 GB while other layouts ran beside it.
pnr-unit-olist,     Not run. Their synthesis did not complete (olist, killed
-release, -sched,   after 90 minutes in technology mapping) or failed its
-vtime, -evt, -ctl  timing when the layouts were started (release, sched),
                    or the layout did not fit the
                    machine's memory and time beside the others (vtime,
                    evt, ctl).
Gate-level test of  Not yet written.
the netlist
=================== ==========================================================

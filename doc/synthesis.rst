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

================== ===================== ============================ ===================
Target             Top                   Sources and parameters       Flow stages
================== ===================== ============================ ===================
synth              nmt_top               ``rtl/nmt_full.f``           synthesis
pnr                nmt_top               ``rtl/nmt_reduced.f``        synthesis to finish
synth-unit-olist   nmt_olist_flat        ``rtl/olist/olist.f``        synthesis
                                         with PARENTS=64,
                                         POOL_SIZE=192 and
                                         LOC_DEPTH=4096
synth-unit-csr     nmt_csr               ``rtl/csr/csr.f``            synthesis
synth-unit-vtime   nmt_vtime             ``rtl/vtime/vtime.f``        synthesis
                                         with NUM_TENANTS=64
                                         and two ports
synth-unit-shaper  nmt_shaper            ``rtl/shaper/shaper.f``      synthesis
                                         with NUM_TENANTS=64
                                         and two ports
synth-unit-weight  nmt_ready_weight_flat ``rtl/weight/weight_flat.f`` synthesis
                                         with NUM_FLOWS=4096
                                         and NUM_TENANTS=64
pnr-unit-olist     nmt_olist_flat        as synth-unit-olist          synthesis to finish
stat-unit-olist    nmt_olist_flat        as synth-unit-olist          synthesis with the
                                                                      hierarchy kept
pnr-unit-csr       nmt_csr               as synth-unit-csr            synthesis to finish
================== ===================== ============================ ===================

The flow is called once per target, with the top, the file list and the
parameters on the command line. ``syn/config.mk`` expands the file list
(nested ``-f`` lists, ``+incdir+`` and ``+define+``) into the flow's source,
include and define settings. After the flow, ``syn/report.tcl`` loads the
result and writes ``summary_synth.txt`` or ``summary_final.txt`` into the
build folder, and the target prints it. Every output is written under
``build/syn/<build>/``. The flow reruns a step only when its inputs are newer
than its results, so a build folder must be removed after a change to the
configuration. The layout targets use at most four threads (``SYN_CORES``).

A synthesis target prints its figures and succeeds whatever the slack, because
it is a measurement. A layout target fails unless every net is routed, the
router reports no DRC violation, and setup and hold slack are not negative at
both corners.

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

Synthesis leaves the drivers of high-fanout nets, among them the reset and
the enables of the RAM macros, at minimum size. Before a synthesis report is
made, these nets are repaired by ``repair_design`` without placement, as the
flow does after global placement, because a 64-pin macro enable would
otherwise show about 2 ns of delay. The repair exists only in the report
session, so the cell counts are those of the synthesized netlist. Timing is
taken at the slow corner with ideal clocks and no wire load. The figures are
given in the following table.

================== ========= ========== ====== ============ ============ ==========
Target             Cells     Flip-flops Macros Cell area    Macro area   Worst
                                               (um2)        (um2)        setup
                                                                         slack (ps)
================== ========= ========== ====== ============ ============ ==========
synth              14,682    2,363      0      1,977.2      0            710.0
synth-unit-csr     34,684    4,878      0      4,668.5      0            721.0
synth-unit-shaper  120,545   25,904     32     19,046.3     3,268.6      778.1
synth-unit-vtime   205,847   22,868     0      25,307.8     0            664.2
synth-unit-weight  75,173    6,131      64     9,163.2      17,977.3     571.1
================== ========= ========== ====== ============ ============ ==========

No path has negative slack in these builds. The top level holds the register
file and the root only. It is smaller than the nmt_csr unit build because the
register outputs that no unit reads yet are removed. In nmt_csr the worst
paths run from ``rst_n`` to the reset-gated ready and valid outputs. The worst
path between registers is in the multipliers of nmt_csr_sigma_check, with 28
cells and 944.8 ps of slack.

In the nmt_ready_weight build the worst paths run from the input ports to
the write ports of the flow weight macros (two copies of 32 macros of
128 x 64), and the one-cycle update of W_t and the digit stages of the
divider have more slack than this figure. At 64 tenants W_t takes 2,752
flip-flops and the divider about 3,000.

In the two-port nmt_vtime and nmt_shaper builds the worst paths also run
from ``rst_n`` to the ready and valid outputs, so the update stages with
their chains of two ports have more slack than these figures. At 64 tenants
the tag tables stay below the macro threshold and are built from flops.

4.2 Flow-list engine area
-------------------------

The reduced flow-list instance (synth-unit-olist) must synthesize to at most
250,000 standard cells plus RAM macros, with no negative setup slack at the
slow corner. Its RAM macros are set by the storage: the four sublist row
banks, the descriptor rows and the location table.

make synth-unit-olist and make stat-unit-olist have not been run on the
present engine, the pipeline of stages A to W of the Normanton-TM
Ordered-List Engine specification, section 7. Neither its cell count nor its
slack is known. The engine holds six rows in each of its four row-buffer
entries and seven edited rows in the W stage, and its minimum searches in
D, L and W are chains of compares in one stage (Normanton-TM Known Issues,
section 1).

4.3 Layout
----------

The layout of the reduced build (make pnr) holds the register file and the
root, as the other units are not yet in nmt_top. The die is 74.2 um square at
40 % utilization. Every net is routed and the router reports no DRC violation.
Timing is taken on the routed design with extracted parasitics and
propagated clocks, and the results are given in the following table.

====== ====== ============ ============ =================
Corner Check  Worst slack  Total neg.   Failing endpoints
              (ps)         slack (ps)
====== ====== ============ ============ =================
WC     setup  532.7        0            0
WC     hold   79.6         0            0
BC     setup  750.5        0            0
BC     hold   32.8         0            0
====== ====== ============ ============ =================

The routed design contains 14,533 standard cells (2,039.6 um2), among them
2,363 flip-flops, and 23,069 fill and tap cells. The worst setup path runs
from ``rst_n`` to ``s_axil_arready`` through 9 cells, because the ready and
valid outputs are gated by the reset. The flow took 26 minutes on three
threads.

5. Not run
==========

The following builds and checks were not run, and their figures are missing
from this document.

=========================== ================================================
Item                        Reason
=========================== ================================================
pnr-unit-olist              The reduced flow-list instance has not been
                            synthesized (section 4.2). The flow routes about
                            30,000 cells an hour and needs 18 GB for 60,000,
                            so a run of the full engine does not fit the
                            build machines.
pnr-unit-csr                The register file is laid out inside make pnr.
Timing of the ``xoff``      make synth and make pnr have not been run with
bound                       the bound of section 3.2, which replaced a false
                            path, so the figures of section 4 were taken
                            without it. The constraint file was read without
                            warning by OpenROAD's timer on a netlist of the
                            synchronizer alone.
Gate-level test of the      Not yet written.
routed netlist
=========================== ================================================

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
of each port. The constraints on every port other than ``clk`` are listed in
the following table.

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

======================== ======================== ==========================================
Exception                Where                    Reason
======================== ======================== ==========================================
False path from ``xoff`` ``syn/constraints.sdc``  The pause inputs are asynchronous and are
                                                  captured only by the nmt_sync wrapper.
======================== ======================== ==========================================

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
synth-unit-csr     33,813    4,745      0      4,544.4      0            714.0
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
slow corner. Its 320 RAM macros are set by the storage: 256 fakeregfile_64x64
for the four sublist row banks, 32 for the descriptor rows and 32
fakeregfile_128x64 for the location table.

make synth-unit-olist on the engine before the changes of section 4.3 did not
finish, so it gives no cell count and no slack. It was stopped after 109
minutes with SYN_CORES=2, 73 of them in the cell mapping step (ABC on the
flattened design), while other builds shared the machine.

The cells of the engine by module are given in the following table, for the
engine before the changes of section 4.3. They were taken with the steps of
make stat-unit-olist, which synthesizes the elaborated design of
synth-unit-olist again with its hierarchy kept. The counts are
Yosys generic gates before cell mapping, so they show the shares of the
modules rather than a cell count of the flow.

======================== ========= ========== ==================================
Module                   Gates     Flip-flops Content
======================== ========= ========== ==================================
nmt_olist_edit, 2 copies 224,500   0          Row edits by encoded positions, for
                                              the winner's and the pushed
                                              entry's sublist
nmt_olist_rows           201,134   24,585     Rows held for a bank wait and for a
                                              compare-stage wait, bank selects,
                                              bank write data
nmt_olist_held           160,595   32,789     16 held descriptor rows, their
                                              update and three read ports
nmt_olist_min_tree,      102,029   669        Two 64-key row trees and one
3 instances                                   32-slot descriptor tree
nmt_olist_hazard         57,183    0          Dirty marks and pushed-key checks
nmt_olist                54,754    22,077     Pipeline records and four
                                              descriptor copies from the summary
                                              to the plan stage
nmt_olist_stages         52,039    0          Summary compares over 32 slots,
                                              row compares over 64 entries
nmt_olist_order          37,681    18,832     Records of the 16 operations not
                                              past the plan stage
nmt_olist_desc_update    31,057    0          Held descriptor update by pointer
nmt_olist_row_path       24,624    24,576     Rows at the edit and waiting for
                                              the write
nmt_olist_writes         16,642    4,099      Pushed-id bits, location writes
Other modules            32,045    5,587      Acceptance, response, edit stage,
                                              issue, pool
RAM macros               320       0
Total                    994,603   133,214
======================== ========= ========== ==================================

Rows held in flops, the row edits and the multiplexers around them take about
45 % of the gates. nmt_olist_rows holds three rows for a read that waits on a
bank and three for an operation that waits in the compare stage, because one
stall signal holds every stage, and it selected each row from the four banks
twice, with the bank decoded from the pointer in the same cycle.
nmt_olist_held keeps 16 descriptor rows of 2,032 bits with three 16-way read
ports. The two copies of nmt_olist_edit (the winner's sublist and the pushed
entry's sublist) each shift three 4,096-bit rows by encoded positions. The
compare lanes are the summary compares over 32 slots and the row compares over
64 entries in nmt_olist_stages, and the minimum trees are the two row trees of
nmt_olist_finish and the descriptor tree of nmt_olist_stages.

4.3 Area changes
----------------

The changes in the following table keep every result and cycle of the engine.

======================= ======================================================
Module                  Change
======================= ======================================================
nmt_olist_rows          The bank of each read is registered one-hot with the
                        read, and one AND-OR select per row feeds both the
                        read-stage hold and the landing stage. The bank write
                        data is an AND-OR of the three rows under a one-hot
                        select.
nmt_olist_min_tree      Two-level trees take a small first group and a large
                        last one (4 then 16 for 64 keys, 4 then 8 for 32
                        slots), which needs 216 and 76 pair compares instead
                        of 252 and 118. The last group is at most twice the
                        radix.
======================= ======================================================

The engine tests and make rate-olist give the same results and the same
rates and stall counts with these changes. make synth-unit-olist and make
stat-unit-olist have not been run on the changed engine, so neither its cell
count nor the timing of the 16-member last group of the row trees is
measured.

4.4 Layout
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
pnr-unit-olist              The reduced flow-list instance has far more than
                            250,000 cells (section 4.2). The flow routes about
                            30,000 cells an hour and needs 18 GB for 60,000,
                            so the run does not fit the build machines.
pnr-unit-csr                The register file is laid out inside make pnr.
Gate-level test of the      Not yet written.
routed netlist
=========================== ================================================

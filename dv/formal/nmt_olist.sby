# ============================================================================
# nmt_olist.sby : ordered-list engine bounded proof
# ============================================================================
# init_done rises in step 11, the first request is accepted in step 12 and
# an idle engine answers 14 cycles later. The both task (depth 32) covers a
# push and a second request on the same parent two cycles later with both
# responses, when the second waits no more than 3 cycles. The dec task drives
# the decision port alone with four ids and 2-bit key offsets (depth 35, a
# wait of up to 6 cycles).

[tasks]
both
dec

[options]
mode bmc
both: depth 32
dec: depth 35

[engines]
abc bmc3

[script]
both: read_slang -DFORMAL --top nmt_olist_fv_harness -I . nmt_pkg.sv nmt_ram_1r1w.sv nmt_fifo_flop.sv nmt_fifo.sv nmt_olist_if.sv nmt_pool_if.sv nmt_pool.sv nmt_olist_desc_store.sv nmt_olist_arbiter.sv nmt_olist_summary.sv nmt_olist_lane_compare.sv nmt_olist_lanes.sv nmt_olist_lane_edit.sv nmt_olist_pick.sv nmt_olist_write.sv nmt_olist.sv nmt_olist_fv_model.sv nmt_olist_fv_harness.sv
dec: read_slang -DFORMAL --top nmt_olist_fv_harness -G MNT_EN=0 -G IDS=4 -G OFF_W=2 -I . nmt_pkg.sv nmt_ram_1r1w.sv nmt_fifo_flop.sv nmt_fifo.sv nmt_olist_if.sv nmt_pool_if.sv nmt_pool.sv nmt_olist_desc_store.sv nmt_olist_arbiter.sv nmt_olist_summary.sv nmt_olist_lane_compare.sv nmt_olist_lanes.sv nmt_olist_lane_edit.sv nmt_olist_pick.sv nmt_olist_write.sv nmt_olist.sv nmt_olist_fv_model.sv nmt_olist_fv_harness.sv
prep -flatten -top nmt_olist_fv_harness
memory_map
opt -fast

[files]
../../rtl/nmt_pkg.sv
../../rtl/common/nmt_ram_1r1w.sv
../../rtl/common/nmt_fifo_flop.sv
../../rtl/common/nmt_fifo.sv
../../rtl/if/nmt_olist_if.sv
../../rtl/if/nmt_pool_if.sv
../../rtl/olist/nmt_olist_types.svh
../../rtl/olist/nmt_pool.sv
../../rtl/olist/nmt_olist_desc_store.sv
../../rtl/olist/nmt_olist_arbiter.sv
../../rtl/olist/nmt_olist_summary.sv
../../rtl/olist/nmt_olist_lane_compare.sv
../../rtl/olist/nmt_olist_lanes.sv
../../rtl/olist/nmt_olist_lane_edit.sv
../../rtl/olist/nmt_olist_pick.sv
../../rtl/olist/nmt_olist_write.sv
../../rtl/olist/nmt_olist.sv
nmt_olist_fv_model.sv
nmt_olist_fv_harness.sv

+incdir+rtl/olist
rtl/nmt_pkg.sv
rtl/common/nmt_ram_1r1w.sv
rtl/common/nmt_fifo_flop.sv
rtl/common/nmt_fifo.sv
rtl/if/nmt_olist_if.sv
rtl/if/nmt_pool_if.sv
rtl/olist/nmt_pool.sv
rtl/olist/nmt_olist_desc_store.sv
rtl/olist/nmt_olist_arbiter.sv
rtl/olist/nmt_olist_summary.sv
rtl/olist/nmt_olist_lane_compare.sv
rtl/olist/nmt_olist_lanes.sv
rtl/olist/nmt_olist_lane_edit.sv
rtl/olist/nmt_olist_pick.sv
rtl/olist/nmt_olist_write.sv
rtl/olist/nmt_olist.sv
rtl/olist/nmt_olist_flat.sv

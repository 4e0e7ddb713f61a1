+incdir+rtl/olist
rtl/nmt_pkg.sv
rtl/common/nmt_ram_1r1w.sv
rtl/common/nmt_fifo_flop.sv
rtl/common/nmt_fifo.sv
rtl/if/nmt_olist_if.sv
rtl/if/nmt_pool_if.sv
rtl/olist/nmt_pool.sv
rtl/olist/nmt_olist_min_tree.sv
rtl/olist/nmt_olist_desc_store.sv
rtl/olist/nmt_olist_arbiter.sv
rtl/olist/nmt_olist_rows.sv
rtl/olist/nmt_olist_edit.sv
rtl/olist/nmt_olist_desc_update.sv
rtl/olist/nmt_olist_held.sv
rtl/olist/nmt_olist_hazard.sv
rtl/olist/nmt_olist_order.sv
rtl/olist/nmt_olist_stages.sv
rtl/olist/nmt_olist_accept.sv
rtl/olist/nmt_olist_issue.sv
rtl/olist/nmt_olist_edit_stage.sv
rtl/olist/nmt_olist_writes.sv
rtl/olist/nmt_olist_finish.sv
rtl/olist/nmt_olist_row_path.sv
rtl/olist/nmt_olist.sv
rtl/olist/nmt_olist_flat.sv

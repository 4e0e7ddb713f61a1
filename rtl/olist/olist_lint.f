-f rtl/olist/olist.f
rtl/chk/nmt_ram_chk.sv
rtl/chk/nmt_fifo_chk.sv
rtl/chk/nmt_pool_chk.sv
rtl/chk/nmt_olist_chk.sv

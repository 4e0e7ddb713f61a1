-f rtl/release/release.f
rtl/chk/nmt_ram_chk.sv
rtl/chk/nmt_fifo_chk.sv
rtl/chk/nmt_pool_chk.sv
rtl/chk/nmt_olist_chk.sv
rtl/chk/nmt_release_chk.sv
rtl/chk/nmt_release_front_chk.sv
dv/release/nmt_release_harness.sv

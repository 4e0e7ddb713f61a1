rtl/nmt_pkg.sv
rtl/common/nmt_fifo_flop.sv
rtl/if/nmt_olist_if.sv
rtl/release/nmt_release_pkg.sv
rtl/if/nmt_release_if.sv
rtl/release/nmt_release_min.sv
rtl/release/nmt_release_select.sv
rtl/release/nmt_release_buffer.sv
rtl/release/nmt_release_front.sv
rtl/release/nmt_release_timing.sv
rtl/release/nmt_release_core.sv
rtl/release/nmt_release_flat.sv

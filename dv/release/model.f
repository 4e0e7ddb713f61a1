rtl/nmt_pkg.sv
-f rtl/common/common.f
rtl/if/nmt_olist_if.sv
dv/release/nmt_olist_model.sv
rtl/release/nmt_release_pkg.sv
rtl/if/nmt_release_if.sv
rtl/release/nmt_release_min.sv
rtl/release/nmt_release_select.sv
rtl/release/nmt_release_buffer.sv
rtl/release/nmt_release_front.sv
rtl/release/nmt_release_timing.sv
rtl/release/nmt_release_core.sv
rtl/release/nmt_release.sv
rtl/chk/nmt_release_chk.sv
rtl/chk/nmt_release_front_chk.sv
dv/release/nmt_release_harness.sv
dv/release/nmt_release_tb.sv

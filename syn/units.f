rtl/nmt_pkg.sv
-f rtl/nmt_units.f
rtl/olist/nmt_olist_flat.sv
rtl/release/nmt_release_flat.sv
rtl/ctl/nmt_ctl_flat.sv
rtl/if/nmt_ready_weight_if.sv
rtl/weight/nmt_ready_weight_recip.sv
rtl/weight/nmt_ready_weight.sv
rtl/weight/nmt_ready_weight_flat.sv

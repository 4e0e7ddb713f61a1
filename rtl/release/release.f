-f rtl/olist/olist.f
-f rtl/release/release_core.f
rtl/release/nmt_release.sv

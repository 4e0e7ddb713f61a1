+define+NMT_REDUCED
rtl/nmt_pkg.sv
-f rtl/nmt_units.f
rtl/nmt_top.sv

-f rtl/flowtab/flowtab.f
rtl/chk/nmt_flowtab_chk.sv
dv/flowtab/nmt_flowtab_harness.sv

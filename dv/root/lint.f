-f rtl/root/root.f
rtl/chk/nmt_root_chk.sv
dv/root/nmt_root_harness.sv

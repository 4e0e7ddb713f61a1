-f rtl/weight/weight.f
rtl/chk/nmt_ready_weight_chk.sv
dv/weight/nmt_ready_weight_harness.sv

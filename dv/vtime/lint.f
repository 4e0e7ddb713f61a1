-f rtl/vtime/vtime.f
rtl/chk/nmt_fixed_latency_chk.sv
rtl/chk/nmt_vtime_chk.sv
dv/vtime/nmt_vtime_harness.sv

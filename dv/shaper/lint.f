-f rtl/shaper/shaper.f
rtl/chk/nmt_fixed_latency_chk.sv
rtl/chk/nmt_shaper_chk.sv
dv/shaper/nmt_shaper_harness.sv

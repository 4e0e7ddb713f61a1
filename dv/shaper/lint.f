-f rtl/shaper/shaper.f
rtl/chk/nmt_shaper_chk.sv
dv/shaper/nmt_shaper_harness.sv

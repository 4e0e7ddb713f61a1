-f dv/shaper/lint.f
dv/shaper/nmt_shaper_tb.sv

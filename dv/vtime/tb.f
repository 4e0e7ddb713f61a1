-f dv/vtime/lint.f
dv/vtime/nmt_vtime_tb.sv

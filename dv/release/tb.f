-f dv/release/lint.f
dv/release/nmt_release_tb.sv

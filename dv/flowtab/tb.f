-f dv/flowtab/lint.f
dv/flowtab/nmt_flowtab_tb.sv

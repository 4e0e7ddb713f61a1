-f dv/root/lint.f
dv/root/nmt_root_tb.sv

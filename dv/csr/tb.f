-f dv/csr/lint.f
dv/csr/nmt_csr_tb_if.sv
dv/csr/nmt_csr_tb.sv

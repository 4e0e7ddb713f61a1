-f rtl/csr/csr.f
rtl/chk/nmt_axil_chk.sv
rtl/chk/nmt_csr_chk.sv
dv/csr/nmt_csr_harness.sv

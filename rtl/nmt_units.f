-f rtl/common/common.f
rtl/if/nmt_olist_if.sv
rtl/if/nmt_axil_if.sv
rtl/if/nmt_csr_if.sv
rtl/csr/nmt_csr_timebase.sv
rtl/csr/nmt_csr_counters.sv
rtl/csr/nmt_csr_cmdq.sv
rtl/csr/nmt_csr_sigma_check.sv
rtl/csr/nmt_csr_axil.sv
rtl/csr/nmt_csr.sv
rtl/if/nmt_root_if.sv
rtl/root/nmt_root_regs.sv
rtl/root/nmt_root_bucket.sv
rtl/root/nmt_root_charges.sv
rtl/root/nmt_root_inflight.sv
rtl/root/nmt_root.sv
rtl/chk/nmt_axil_chk.sv
rtl/chk/nmt_csr_chk.sv
rtl/chk/nmt_root_chk.sv

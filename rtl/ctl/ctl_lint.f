rtl/nmt_pkg.sv
-f rtl/common/common.f
rtl/if/nmt_csr_if.sv
rtl/if/nmt_ctl_if.sv
rtl/if/nmt_root_if.sv
rtl/csr/nmt_csr_sigma_check.sv
-f rtl/ctl/ctl.f
rtl/chk/nmt_ctl_chk.sv
rtl/ctl/nmt_ctl_flat.sv

rtl/nmt_pkg.sv
-f rtl/common/common.f
rtl/if/nmt_root_if.sv
rtl/root/nmt_root_regs.sv
rtl/root/nmt_root_bucket.sv
rtl/root/nmt_root_charges.sv
rtl/root/nmt_root_inflight.sv
rtl/root/nmt_root.sv

rtl/nmt_pkg.sv
rtl/common/nmt_ram_1r1w.sv
rtl/chk/nmt_ram_chk.sv
rtl/if/nmt_ready_weight_if.sv
rtl/weight/nmt_ready_weight_recip.sv
rtl/weight/nmt_ready_weight.sv

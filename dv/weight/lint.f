-f rtl/weight/weight_flat.f
rtl/chk/nmt_ready_weight_chk.sv

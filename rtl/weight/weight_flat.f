-f rtl/weight/weight.f
rtl/weight/nmt_ready_weight_flat.sv

-f rtl/common/common.f
rtl/if/nmt_olist_if.sv

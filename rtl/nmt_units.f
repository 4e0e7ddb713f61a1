rtl/if/nmt_olist_if.sv

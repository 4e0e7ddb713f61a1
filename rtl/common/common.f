rtl/common/nmt_ram_1r1w.sv
rtl/common/nmt_sync.sv
rtl/common/nmt_fifo_flop.sv
rtl/common/nmt_fifo.sv
rtl/chk/nmt_ram_chk.sv
rtl/chk/nmt_fifo_chk.sv

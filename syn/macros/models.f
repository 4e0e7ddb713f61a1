+define+NMT_ASAP7_MACROS
-f rtl/common/common.f
syn/macros/nmt_regfile_model.sv
syn/macros/fakeregfile_128x64.sv
syn/macros/fakeregfile_64x64.sv
syn/macros/fakeregfile_32x46.sv

rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_sram_1p.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_reset_sync.sv
rtl/common/csl_fifo.sv
rtl/chk/csl_fifo_chk.sv
dv/macros/csl_macro_pkg.sv
dv/macros/csl_sram_model.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_64x64.sv

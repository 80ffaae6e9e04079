rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_fifo.sv
rtl/common/csl_reset_sync.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_sram_1p.sv
rtl/loop/csl_loop_disc_pkg.sv
rtl/loop/csl_loop_pkg.sv
dv/macros/csl_macro_pkg.sv
dv/macros/csl_sram_model.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_64x64.sv
rtl/loop/csl_loop_cordic.sv
rtl/loop/csl_loop_div.sv
rtl/loop/csl_loop_disc_power.sv
rtl/loop/csl_loop_disc_rotated.sv
rtl/loop/csl_loop_disc.sv
rtl/loop/csl_loop_mul.sv
rtl/loop/csl_loop_add.sv
rtl/loop/csl_loop_gain_select.sv
rtl/loop/csl_loop_sum_select.sv
rtl/loop/csl_loop_recip.sv
rtl/loop/csl_loop_step.sv
rtl/loop/csl_loop_calc.sv
rtl/loop/csl_loop_lock.sv
rtl/loop/csl_loop.sv
rtl/chk/csl_fifo_chk.sv
rtl/chk/csl_loop_disc_chk.sv
rtl/chk/csl_loop_chk.sv

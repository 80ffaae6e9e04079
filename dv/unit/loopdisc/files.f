rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
rtl/chk/csl_fifo_chk.sv
rtl/loop/csl_loop_disc_pkg.sv
rtl/loop/csl_loop_cordic.sv
rtl/loop/csl_loop_div.sv
rtl/loop/csl_loop_disc_power.sv
rtl/loop/csl_loop_disc_rotated.sv
rtl/loop/csl_loop_disc.sv
rtl/chk/csl_loop_disc_chk.sv

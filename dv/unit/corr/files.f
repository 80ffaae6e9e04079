rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
rtl/chk/csl_fifo_chk.sv
rtl/track/csl_codegen_pkg.sv
rtl/sync/csl_sync_pkg.sv
rtl/track/csl_corr_pkg.sv
rtl/track/csl_corr_wipe.sv
rtl/track/csl_corr_sum.sv
rtl/track/csl_corr_taps.sv
rtl/track/csl_corr_integ.sv
rtl/track/csl_dump_queue.sv
rtl/track/csl_meas_buffer.sv
rtl/chk/csl_corr_chk.sv
rtl/chk/csl_dump_queue_chk.sv
rtl/chk/csl_shape_fifo_chk.sv
rtl/chk/csl_meas_buffer_chk.sv
dv/unit/corr/csl_corr_unit_tb.sv

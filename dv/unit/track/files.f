rtl/csl_pkg.sv
rtl/track/csl_codegen_pkg.sv
rtl/sync/csl_sync_pkg.sv
rtl/track/csl_corr_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_sram_1p.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/macros/csl_macro_pkg.sv
dv/macros/csl_sram_model.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeregfile_64x64.sv
rtl/track/csl_nco_stage.sv
rtl/track/csl_codegen_step.sv
rtl/track/csl_codegen_replica.sv
rtl/track/csl_codegen_stage.sv
rtl/track/csl_code_mem.sv
rtl/track/csl_corr_wipe.sv
rtl/track/csl_corr_sum.sv
rtl/track/csl_corr_taps.sv
rtl/track/csl_corr_integ.sv
rtl/track/csl_dump_queue.sv
rtl/track/csl_meas_buffer.sv
rtl/track/csl_sched.sv
rtl/track/csl_cmd_check.sv
rtl/track/csl_lifecycle.sv
rtl/track/csl_ctx_store.sv
rtl/track/csl_commit_file.sv
rtl/track/csl_update_file.sv
rtl/track/csl_slot_prep.sv
rtl/track/csl_status_store.sv
rtl/track/csl_slot_delay.sv
rtl/track/csl_track.sv
rtl/chk/csl_fifo_chk.sv
rtl/chk/csl_nco_chk.sv
rtl/chk/csl_codegen_chk.sv
rtl/chk/csl_corr_chk.sv
rtl/chk/csl_dump_queue_chk.sv
rtl/chk/csl_shape_fifo_chk.sv
rtl/chk/csl_meas_buffer_chk.sv
rtl/chk/csl_track_chk.sv
rtl/chk/csl_ctx_store_chk.sv
rtl/chk/csl_lifecycle_chk.sv
rtl/chk/csl_cmd_check_chk.sv
dv/unit/track/csl_track_tb.sv

// Simulation build of csl_baseband: the synthesizable build, then the RAM macro
// models and the checkers. Keep the first part equal to csl_baseband.f.
rtl/csl_pkg.sv

// rtl/common
rtl/common/csl_sram_1p.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_reset_sync.sv
rtl/common/csl_fifo.sv

// rtl/front
rtl/front/csl_front.sv
rtl/front/csl_ic_dc.sv
rtl/front/csl_ic_hist.sv
rtl/front/csl_ic_packer.sv
rtl/front/csl_ic_requant.sv
rtl/front/csl_ic_servo.sv
rtl/front/csl_strobe_gen.sv
rtl/front/csl_timebase.sv

// rtl/track
rtl/track/csl_codegen_pkg.sv
rtl/track/csl_corr_pkg.sv
rtl/track/csl_code_mem.sv
rtl/track/csl_codegen_replica.sv
rtl/track/csl_codegen_stage.sv
rtl/track/csl_codegen_step.sv
rtl/track/csl_commit_file.sv
rtl/track/csl_corr_integ.sv
rtl/track/csl_corr_sum.sv
rtl/track/csl_corr_wipe.sv
rtl/track/csl_ctx_store.sv
rtl/track/csl_dump_queue.sv
rtl/track/csl_lifecycle.sv
rtl/track/csl_meas_buffer.sv
rtl/track/csl_nco_stage.sv
rtl/track/csl_sched.sv
rtl/track/csl_slot_delay.sv
rtl/track/csl_slot_prep.sv
rtl/track/csl_track.sv
rtl/track/csl_update_file.sv

// rtl/host
rtl/host/csl_axi_writer.sv
rtl/host/csl_axil_slave.sv
rtl/host/csl_host.sv
rtl/host/csl_host_irq.sv
rtl/host/csl_host_regs.sv
rtl/host/csl_host_stage.sv
rtl/host/csl_record_build.sv
rtl/host/csl_ring_ctrl.sv
rtl/host/csl_ring_writer.sv

// Top
rtl/csl_baseband.sv

// RAM macro models
dv/macros/csl_macro_pkg.sv
dv/macros/csl_sram_model.sv
dv/macros/csl_regfile_model.sv
dv/macros/fakeram7_128x64.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_64x256.sv
dv/macros/fakeregfile_128x64.sv
dv/macros/fakeregfile_64x64.sv

// Checkers
rtl/chk/csl_axi_wr_chk.sv
rtl/chk/csl_axil_chk.sv
rtl/chk/csl_codegen_chk.sv
rtl/chk/csl_corr_chk.sv
rtl/chk/csl_ctx_store_chk.sv
rtl/chk/csl_dump_queue_chk.sv
rtl/chk/csl_fifo_chk.sv
rtl/chk/csl_front_chk.sv
rtl/chk/csl_host_chk.sv
rtl/chk/csl_lifecycle_chk.sv
rtl/chk/csl_meas_buffer_chk.sv
rtl/chk/csl_nco_chk.sv
rtl/chk/csl_top_chk.sv
rtl/chk/csl_track_chk.sv

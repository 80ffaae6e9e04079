// Synthesizable build of csl_baseband, paths from the repository root.
// Each unit has its group below, packages first. A new file goes in its group.
rtl/csl_pkg.sv

// rtl/common
rtl/common/csl_ram_pkg.sv
rtl/common/csl_sram_1p.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_reset_sync.sv
rtl/common/csl_fifo.sv

// rtl/front
rtl/front/csl_front.sv
rtl/front/csl_ic_blank.sv
rtl/front/csl_ic_dc.sv
rtl/front/csl_ic_hist.sv
rtl/front/csl_ic_notch.sv
rtl/front/csl_ic_packer.sv
rtl/front/csl_ic_requant.sv
rtl/front/csl_ic_servo.sv
rtl/front/csl_strobe_gen.sv
rtl/front/csl_timebase.sv

// rtl/sync
rtl/sync/csl_sync_pkg.sv
rtl/sync/csl_sync.sv
rtl/sync/csl_sync_regs.sv
rtl/sync/csl_sync_rank.sv
rtl/sync/csl_sync_match.sv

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
rtl/track/csl_corr_taps.sv
rtl/track/csl_corr_wipe.sv
rtl/track/csl_ctx_store.sv
rtl/track/csl_dump_queue.sv
rtl/track/csl_cmd_check.sv
rtl/track/csl_lifecycle.sv
rtl/track/csl_meas_buffer.sv
rtl/track/csl_nco_stage.sv
rtl/track/csl_sched.sv
rtl/track/csl_slot_delay.sv
rtl/track/csl_slot_prep.sv
rtl/track/csl_status_store.sv
rtl/track/csl_track.sv
rtl/track/csl_update_file.sv

// rtl/loop
rtl/loop/csl_loop_disc_pkg.sv
rtl/loop/csl_loop_cordic.sv
rtl/loop/csl_loop_disc.sv
rtl/loop/csl_loop_disc_power.sv
rtl/loop/csl_loop_disc_rotated.sv
rtl/loop/csl_loop_div.sv
rtl/loop/csl_loop_pkg.sv
rtl/loop/csl_loop_mul.sv
rtl/loop/csl_loop_add.sv
rtl/loop/csl_loop_gain_select.sv
rtl/loop/csl_loop_sum_select.sv
rtl/loop/csl_loop_recip.sv
rtl/loop/csl_loop_step.sv
rtl/loop/csl_loop_lock.sv
rtl/loop/csl_loop_calc.sv
rtl/loop/csl_loop.sv

// rtl/acq
rtl/acq/csl_acq_pkg.sv
rtl/acq/csl_acq.sv
rtl/acq/csl_acq_capture.sv
rtl/acq/csl_acq_code_read.sv
rtl/acq/csl_acq_corr.sv
rtl/acq/csl_acq_ctrl.sv
rtl/acq/csl_acq_detect.sv
rtl/acq/csl_acq_feed.sv
rtl/acq/csl_acq_fill.sv
rtl/acq/csl_acq_mul.sv
rtl/acq/csl_acq_post.sv
rtl/acq/csl_acq_power.sv
rtl/acq/csl_acq_queue.sv
rtl/acq/csl_acq_regs.sv

// rtl/host
rtl/host/csl_axi_writer.sv
rtl/host/csl_axil_slave.sv
rtl/host/csl_host.sv
rtl/host/csl_host_chan.sv
rtl/host/csl_host_global.sv
rtl/host/csl_host_irq.sv
rtl/host/csl_host_regs.sv
rtl/host/csl_host_ring_regs.sv
rtl/host/csl_host_stage.sv
rtl/host/csl_host_win.sv
rtl/host/csl_record_build.sv
rtl/host/csl_ring_ctrl.sv
rtl/host/csl_ring_writer.sv

// Top
rtl/csl_baseband.sv

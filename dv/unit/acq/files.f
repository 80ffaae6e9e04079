rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_sram_1p.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/track/csl_codegen_pkg.sv
rtl/track/csl_codegen_step.sv
rtl/acq/csl_acq_pkg.sv
rtl/acq/csl_acq_regs.sv
rtl/acq/csl_acq_queue.sv
rtl/acq/csl_acq_code_read.sv
rtl/acq/csl_acq_fill.sv
rtl/acq/csl_acq_capture.sv
rtl/acq/csl_acq_feed.sv
rtl/acq/csl_acq_corr.sv
rtl/acq/csl_acq_power.sv
rtl/acq/csl_acq_detect.sv
rtl/acq/csl_acq_mul.sv
rtl/acq/csl_acq_post.sv
rtl/acq/csl_acq_ctrl.sv
rtl/acq/csl_acq.sv
rtl/chk/csl_acq_chk.sv
rtl/chk/csl_acq_queue_order_chk.sv
dv/unit/acq/csl_acq_unit_tb.sv

# Run from the repository root: sby -f -d WORK dv/formal/acq_queue/acq_push.sby
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_acq_pkg.sv csl_rf_1r1w_mask_low.sv csl_rf_1r1w.sv csl_acq_queue.sv csl_acq_regs.sv csl_acq_push_fv.sv --top csl_acq_push_fv
prep -top csl_acq_push_fv
async2sync

[files]
rtl/csl_pkg.sv
rtl/acq/csl_acq_pkg.sv
dv/formal/common/csl_rf_1r1w_mask_low.sv
rtl/common/csl_rf_1r1w.sv
rtl/acq/csl_acq_queue.sv
rtl/acq/csl_acq_regs.sv
dv/formal/acq_queue/csl_acq_push_fv.sv

# Run from the repository root: sby -f -d WORK dv/formal/commit_file/commit_file.sby
# The register files keep the tracked channel's word whole, other words read free.
[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_rf_1r1w_mask_one.sv csl_rf_1r1w.sv csl_commit_file.sv csl_commit_file_fv.sv --top csl_commit_file_fv
prep -top csl_commit_file_fv
async2sync

[files]
rtl/csl_pkg.sv
dv/formal/common/csl_rf_1r1w_mask_one.sv
rtl/common/csl_rf_1r1w.sv
rtl/track/csl_commit_file.sv
dv/formal/commit_file/csl_commit_file_fv.sv

# Run from the repository root: sby -f -d WORK dv/formal/slot_prep/slot_prep.sby
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_codegen_pkg.sv csl_slot_prep.sv csl_slot_prep_fv.sv csl_slot_prep_bind.sv --top csl_slot_prep
prep -top csl_slot_prep
async2sync

[files]
rtl/csl_pkg.sv
rtl/track/csl_codegen_pkg.sv
rtl/track/csl_slot_prep.sv
dv/formal/slot_prep/csl_slot_prep_fv.sv
dv/formal/slot_prep/csl_slot_prep_bind.sv

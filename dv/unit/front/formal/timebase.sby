# Proofs on csl_timebase. Run from this folder with a work folder outside the tree:
#   sby -f -d ../../../../build/front/formal/timebase timebase.sby
[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_timebase.sv count_prop.sv step_prop.sv timebase_bind.sv --top csl_timebase
prep -top csl_timebase
async2sync

[files]
../../../../rtl/csl_pkg.sv
../../../../rtl/front/csl_timebase.sv
count_prop.sv
step_prop.sv
timebase_bind.sv

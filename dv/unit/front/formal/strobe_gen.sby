# Proofs on csl_strobe_gen. Run from this folder with a work folder outside the tree:
#   sby -f -d ../../../../build/front/formal/strobe_gen strobe_gen.sby
[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_strobe_gen.sv step_prop.sv block_spacing.sv strobe_gen_bind.sv --top csl_strobe_gen
prep -top csl_strobe_gen
async2sync

[files]
../../../../rtl/csl_pkg.sv
../../../../rtl/front/csl_strobe_gen.sv
step_prop.sv
block_spacing.sv
strobe_gen_bind.sv

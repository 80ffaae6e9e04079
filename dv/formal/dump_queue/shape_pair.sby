# Run from the repository root: sby -f -d WORK dv/formal/dump_queue/shape_pair.sby
# Two places for dumps, two for markers, a two-entry chain behind the queue.
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_ram_pkg.sv csl_rf_1r1w_mask.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_dump_queue.sv csl_shape_pair_fv.sv --top csl_shape_pair_fv
prep -top csl_shape_pair_fv
async2sync

[files]
rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
rtl/track/csl_dump_queue.sv
dv/formal/dump_queue/csl_shape_pair_fv.sv

# Run from the repository root: sby -f -d WORK dv/formal/dump_queue/dump_queue.sby
# Two places for dumps and two for markers, markers three cycles behind their slot.
[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_ram_pkg.sv csl_rf_1r1w_mask.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_dump_queue.sv csl_dump_queue_fv.sv --top csl_dump_queue_fv
prep -top csl_dump_queue_fv
async2sync

[files]
rtl/csl_pkg.sv
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
rtl/track/csl_dump_queue.sv
dv/formal/dump_queue/csl_dump_queue_fv.sv

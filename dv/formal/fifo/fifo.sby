# Run from the repository root: sby -f -d WORK dv/formal/fifo/fifo.sby TASK
[tasks]
depth2
depth4
depth5

[options]
mode prove
depth 12

[engines]
smtbmc bitwuzla

[script]
depth2: read_slang csl_ram_pkg.sv csl_rf_1r1w_mask.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_fifo_fv.sv --top csl_fifo_fv -G DEPTH=2
depth4: read_slang csl_ram_pkg.sv csl_rf_1r1w_mask.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_fifo_fv.sv --top csl_fifo_fv -G DEPTH=4
depth5: read_slang csl_ram_pkg.sv csl_rf_1r1w_mask.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_fifo_fv.sv --top csl_fifo_fv -G DEPTH=5
prep -top csl_fifo_fv
async2sync

[files]
rtl/common/csl_ram_pkg.sv
rtl/common/csl_rf_1r1w_mask.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
dv/formal/fifo/csl_fifo_fv.sv

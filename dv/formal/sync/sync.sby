# Run from the repository root: sby -f -d WORK dv/formal/sync/sync.sby TASK
# The state SRAM and the FIFO storage are cut to free read data. The order
# of the two FIFOs is the fifo proof's, so this one proves the accounting.
[tasks]
order
progress

[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
order: read_slang csl_pkg.sv csl_sync_pkg.sv csl_sram_1p_cut.sv csl_rf_1r1w_mask_cut.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_sync_regs.sv csl_sync_rank.sv csl_sync_match.sv csl_sync.sv csl_sync_fv.sv csl_sync_bind.sv --top csl_sync
progress: read_slang -D CONSUMER_READY csl_pkg.sv csl_sync_pkg.sv csl_sram_1p_cut.sv csl_rf_1r1w_mask_cut.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_sync_regs.sv csl_sync_rank.sv csl_sync_match.sv csl_sync.sv csl_sync_fv.sv csl_sync_bind.sv --top csl_sync
prep -top csl_sync
async2sync

[files]
rtl/csl_pkg.sv
rtl/sync/csl_sync_pkg.sv
dv/formal/common/csl_sram_1p_cut.sv
dv/formal/common/csl_rf_1r1w_mask_cut.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
rtl/sync/csl_sync_regs.sv
rtl/sync/csl_sync_rank.sv
rtl/sync/csl_sync_match.sv
rtl/sync/csl_sync.sv
dv/formal/sync/csl_sync_fv.sv
dv/formal/sync/csl_sync_bind.sv

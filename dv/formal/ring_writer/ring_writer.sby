# Run from the repository root: sby -f -d WORK dv/formal/ring_writer/ring_writer.sby
# The record FIFO's storage is cut to free read data. Its order is the fifo
# proof's, and the bursts' order is the axi_writer proof's.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang csl_pkg.sv csl_rf_1r1w_mask_cut.sv csl_rf_1r1w.sv csl_fifo.sv csl_fifo_inv.sv csl_record_build.sv csl_ring_ctrl.sv csl_axi_writer.sv csl_ring_writer.sv csl_ring_writer_fv.sv csl_ring_writer_bind.sv --top csl_ring_writer
prep -top csl_ring_writer
async2sync

[files]
rtl/csl_pkg.sv
dv/formal/common/csl_rf_1r1w_mask_cut.sv
rtl/common/csl_rf_1r1w.sv
rtl/common/csl_fifo.sv
dv/formal/common/csl_fifo_inv.sv
rtl/host/csl_record_build.sv
rtl/host/csl_ring_ctrl.sv
rtl/host/csl_axi_writer.sv
rtl/host/csl_ring_writer.sv
dv/formal/ring_writer/csl_ring_writer_fv.sv
dv/formal/ring_writer/csl_ring_writer_bind.sv
